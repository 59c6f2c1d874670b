// the package serves every build and unit, so any one lint run leaves some of it unused
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
package dj_pkg;

  // build configuration
  typedef struct packed {
    int unsigned lanes;
    int unsigned parts;
    int unsigned msg_w;
    int unsigned max_mb;
    int unsigned max_nb;
    int unsigned codes;
    int unsigned sq_depth;
    int unsigned cq_depth;
    int unsigned llr_bufs;
    int unsigned hd_bufs;
    int unsigned dense_rows;
  } dj_cfg_t;

  localparam dj_cfg_t DJ_CFG_SHIP = '{
      lanes: 80,
      parts: 4,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_P2 = '{
      lanes: 80,
      parts: 2,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_Z64 = '{
      lanes: 64,
      parts: 4,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_M4 = '{
      lanes: 80,
      parts: 2,
      msg_w: 4,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_M6 = '{
      lanes: 80,
      parts: 2,
      msg_w: 6,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_GATE = '{
      lanes: 32,
      parts: 2,
      msg_w: 5,
      max_mb: 3,
      max_nb: 8,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  // fixed field widths, sized for the largest build
  localparam int unsigned TAG_W = 16;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned Z_W = 7;
  localparam int unsigned NB_W = 7;
  localparam int unsigned MB_W = 3;
  localparam int unsigned K_W = 4;
  localparam int unsigned QSHIFT_W = 3;
  localparam int unsigned NSHORT_W = 13;
  localparam int unsigned NPUNCT_W = 7;
  localparam int unsigned NFIX_W = 4;
  localparam int unsigned NFIX_MAX = 8;
  localparam int unsigned COL_W = 6;
  localparam int unsigned FLIP_W = 16;
  localparam int unsigned LLR_BUF_W = 2;
  localparam int unsigned HD_BUF_W = 3;
  localparam int unsigned LLR_IN_W = 8;
  localparam int unsigned QCOUNT_W = 8;
  localparam int unsigned D_W = 5;
  localparam int unsigned MAX_ITER = 31;
  localparam int unsigned DEFAULT_ITER = 8;

  // external stream and bus widths
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned LLR_BEAT_LLRS = 64;
  localparam int unsigned LLR_DATA_W = LLR_BEAT_LLRS * LLR_IN_W;
  localparam int unsigned OUT_DATA_W = 128;
  localparam int unsigned ENC_DATA_W = 128;

  // derived widths
  function automatic int unsigned dj_clog2(input int unsigned value);
    int unsigned width;
    width = 0;
    while ((1 << width) < value) begin
      width++;
    end
    return (width == 0) ? 1 : width;
  endfunction

  function automatic int unsigned dj_col_slots(input dj_cfg_t cfg);
    return (cfg.max_nb + cfg.parts - 1) / cfg.parts;
  endfunction

  function automatic int unsigned dj_mag_w(input dj_cfg_t cfg);
    return cfg.msg_w - 1;
  endfunction

  function automatic int unsigned dj_msg_max(input dj_cfg_t cfg);
    return (1 << (cfg.msg_w - 1)) - 1;
  endfunction

  function automatic int unsigned dj_app_w(input dj_cfg_t cfg);
    return cfg.msg_w + dj_clog2(cfg.max_mb + 1);
  endfunction

  function automatic int unsigned dj_shift_w(input dj_cfg_t cfg);
    return dj_clog2(cfg.lanes);
  endfunction

  function automatic int unsigned dj_idx_w(input dj_cfg_t cfg);
    return dj_clog2(dj_col_slots(cfg));
  endfunction

  function automatic int unsigned dj_rows(input dj_cfg_t cfg);
    return cfg.max_mb * cfg.lanes;
  endfunction

  // code table regions
  typedef enum logic [2:0] {
    TAB_PARAM = 3'd0,
    TAB_SHIFT = 3'd1,
    TAB_GEN   = 3'd2,
    TAB_DENSE = 3'd3
  } dj_tab_region_e;

  localparam int unsigned TAB_INDEX_W = 12;

  // one position of the list F: parity block column and lane
  typedef struct packed {
    logic [MB_W-1:0] col;
    logic [Z_W-1:0]  lane;
  } dj_fpos_t;

  // parameters of one code bank, as committed
  typedef struct packed {
    logic [Z_W-1:0]              z;
    logic [NB_W-1:0]             nb;
    logic [MB_W-1:0]             mb;
    logic [K_W-1:0]              k_split;
    logic [K_W-1:0]              k_full;
    logic                        full_default;
    logic [D_W-1:0]              d_split;
    logic [D_W-1:0]              d_full;
    logic                        approx_default;
    logic [QSHIFT_W-1:0]         llr_shift;
    logic [NSHORT_W-1:0]         n_short;
    logic [NPUNCT_W-1:0]         n_punct;
    logic [NFIX_W-1:0]           n_fix;
    dj_fpos_t [NFIX_MAX-1:0]     fpos;
  } dj_code_t;

  // descriptor as written to SQ_PUSH
  typedef enum logic [1:0] {
    MODE_DEFAULT = 2'd0,
    MODE_SPLIT   = 2'd1,
    MODE_FULL    = 2'd2,
    MODE_RSVD    = 2'd3
  } dj_mode_e;

  // check node of a job, descriptor bits 13:12
  typedef enum logic [1:0] {
    CHECK_DEFAULT = 2'd0,
    CHECK_EXACT   = 2'd1,
    CHECK_APPROX  = 2'd2,
    CHECK_RSVD    = 2'd3
  } dj_check_e;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [1:0]        rsvd;
    dj_check_e         check;
    logic              cpl;
    logic              et;
    dj_mode_e          mode;
    logic [ITER_W-1:0] limit;
    logic [SLOT_W-1:0] code;
  } dj_desc_t;

  // job context, bound at push
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] code;
    logic              bank;
    logic [ITER_W-1:0] limit;
    logic              full;
    logic              approx;
    logic              et;
    logic              cpl;
    logic              reject;
  } dj_job_t;

  // loaded frame, intake to scheduler
  typedef struct packed {
    dj_job_t              job;
    logic [LLR_BUF_W-1:0] llr_buf;
    logic                 short_frame;
    logic                 long_frame;
  } dj_frame_t;

  // admitted frame, scheduler to output
  typedef struct packed {
    dj_job_t             job;
    logic [HD_BUF_W-1:0] hd_buf;
    logic                short_frame;
    logic                long_frame;
  } dj_adm_t;

  // decode result, scheduler to output
  typedef struct packed {
    logic [HD_BUF_W-1:0] hd_buf;
    logic [ITER_W-1:0]   iters;
    logic                pass;
    logic [FLIP_W-1:0]   flips;
  } dj_done_t;

  // completion entry and output status sideband
  typedef struct packed {
    logic [FLIP_W-1:0] flips;
    logic [TAG_W-1:0]  tag;
    logic [5:0]        rsvd_hi;
    logic              long_frame;
    logic              short_frame;
    logic              reject;
    logic              pass;
    logic              rsvd_lo;
    logic [ITER_W-1:0] iters;
  } dj_cpl_t;

  localparam int unsigned OUT_USER_W = $bits(dj_cpl_t);

  // pass issue, scheduler to partitions (stage I)
  typedef struct packed {
    logic                 valid;
    logic                 slot;
    logic [COL_W-1:0]     col;
    logic                 first_iter;
    logic                 first_col;
    logic                 last_col;
    logic [LLR_BUF_W-1:0] llr_buf;
    logic [HD_BUF_W-1:0]  hd_buf;
    logic [SLOT_W-1:0]    code;
    logic                 bank;
    logic [Z_W-1:0]       z;
    logic [MB_W-1:0]      mb;
    logic [K_W-1:0]       k;
    logic                 full;
    logic                 approx;
    logic [D_W-1:0]       d;
  } dj_issue_t;

  // host access to the code table
  typedef struct packed {
    logic                   commit;
    logic [SLOT_W-1:0]      code;
    dj_tab_region_e         region;
    logic [TAB_INDEX_W-1:0] index;
    logic [31:0]            data;
  } dj_tab_req_t;

  // error status bits
  typedef enum int unsigned {
    ERR_SQ_FULL   = 0,
    ERR_REJECT    = 1,
    ERR_LLR_LEN   = 2,
    ERR_LLR_STRAY = 3,
    ERR_TAB_WRITE = 4,
    ERR_COMMIT    = 5,
    ERR_CQ_EMPTY  = 6,
    ERR_ENC_LEN   = 7,
    ERR_ENC_CODE  = 8,
    ERR_ITER_ARG  = 9,
    ERR_ENC_STRAY = 10
  } dj_err_e;

  localparam int unsigned ERR_W = 11;

  // register map, byte addresses
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_EN = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ITER_LIMIT = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SQ_PUSH = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_Q_STATUS = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_HEAD0 = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_HEAD1 = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_POP = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_TAB_ADDR = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_TAB_DATA = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_TAB_COMMIT = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_TAB_STATUS = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_FRAMES = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_FAILS = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_REJECTS = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_CORRECTED = 12'h08C;
  localparam logic [AXIL_ADDR_W-1:0] REG_STAT_HIST = 12'h100;

  localparam logic [31:0] DJ_ID = 32'h444A_0101;

  // AXI4-Lite
  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [2:0]             prot;
  } dj_axil_addr_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0]   data;
    logic [AXIL_DATA_W/8-1:0] strb;
  } dj_axil_w_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_SLVERR = 2'b10
  } dj_axil_resp_e;

  typedef struct packed {
    dj_axil_addr_t aw;
    logic          aw_valid;
    dj_axil_w_t    w;
    logic          w_valid;
    logic          b_ready;
    dj_axil_addr_t ar;
    logic          ar_valid;
    logic          r_ready;
  } dj_axil_req_t;

  typedef struct packed {
    logic                   aw_ready;
    logic                   w_ready;
    dj_axil_resp_e          b_resp;
    logic                   b_valid;
    logic                   ar_ready;
    logic [AXIL_DATA_W-1:0] r_data;
    dj_axil_resp_e          r_resp;
    logic                   r_valid;
  } dj_axil_rsp_t;

  // AXI4-Stream
  typedef struct packed {
    logic                  tvalid;
    logic [LLR_DATA_W-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
  } dj_llr_axis_t;

  typedef struct packed {
    logic                  tvalid;
    logic [OUT_DATA_W-1:0] tdata;
    dj_cpl_t               tuser;
    logic                  tlast;
  } dj_out_axis_t;

  // encoder input sideband: start marks the first beat of a codeword, code names its slot
  typedef struct packed {
    logic              start;
    logic [SLOT_W-1:0] code;
  } dj_enc_user_t;

  typedef struct packed {
    logic                  tvalid;
    logic [ENC_DATA_W-1:0] tdata;
    dj_enc_user_t          tuser;
    logic                  tlast;
  } dj_enc_in_axis_t;

  typedef struct packed {
    logic                  tvalid;
    logic [ENC_DATA_W-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
  } dj_enc_out_axis_t;

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
