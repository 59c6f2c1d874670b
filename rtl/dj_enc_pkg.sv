// not every unit of the encoder reads every field
/* verilator lint_off UNUSEDPARAM */
package dj_enc_pkg;
  import dj_pkg::*;

  // information buffers in flight: intake, parity engines, output
  localparam int unsigned ENC_BUFS = 3;
  localparam int unsigned ENC_BUF_W = 2;

  // information bits of one codeword, and the input beats they fill
  localparam int unsigned KOUT_W = 13;
  localparam int unsigned ENC_BEAT_BITS = $clog2(ENC_DATA_W);
  localparam int unsigned ENC_BEATS_W = KOUT_W - ENC_BEAT_BITS;

  // one codeword between the encoder stages, with its code shape
  typedef struct packed {
    logic [SLOT_W-1:0]       code;
    logic                    bank;
    logic [ENC_BUF_W-1:0]    buffer;
    logic                    len_err;
    logic [Z_W-1:0]          z;
    logic [Z_W-1:0]          keep;
    logic [NB_W-1:0]         kb;
    logic [MB_W-1:0]         mb;
    logic [NSHORT_W-1:0]     n_short;
    logic [NFIX_W-1:0]       n_fix;
    dj_fpos_t [NFIX_MAX-1:0] fpos;
    logic [NFIX_MAX-1:0]     fbits;
  } dj_enc_word_t;

  // information column write, intake to the engines' staging and the output buffer
  typedef struct packed {
    logic [ENC_BUF_W-1:0] buffer;
    logic [NB_W-1:0]      col;
  } dj_enc_col_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
