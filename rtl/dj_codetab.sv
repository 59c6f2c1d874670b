module dj_codetab
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned CODES = CFG.codes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tab_req_valid_i,
    input dj_tab_req_t tab_req_i,
    output logic tab_req_ready_o,
    output logic tab_rsp_err_o,
    output dj_code_t code_o[CODES][2],
    output logic [CODES-1:0] valid_o,
    output logic [CODES-1:0] active_o,
    output logic [CODES-1:0] busy_o,
    input logic acquire_i,
    input logic [SLOT_W-1:0] acquire_code_i,
    input logic acquire_bank_i,
    input logic release_i,
    input logic [SLOT_W-1:0] release_code_i,
    input logic release_bank_i,
    input logic enc_acquire_i,
    input logic [SLOT_W-1:0] enc_acquire_code_i,
    input logic enc_acquire_bank_i,
    input logic enc_release_i,
    input logic [SLOT_W-1:0] enc_release_code_i,
    input logic enc_release_bank_i,
    input logic enc_busy_i,
    output logic enc_hold_o,
    output logic ram_wr_valid_o,
    output logic [SLOT_W-1:0] ram_wr_code_o,
    output logic ram_wr_bank_o,
    output dj_tab_region_e ram_wr_region_o,
    output logic [TAB_INDEX_W-1:0] ram_wr_index_o,
    output logic [31:0] ram_wr_data_o
);

  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned MAX_MB = CFG.max_mb;
  localparam int unsigned MAX_NB = CFG.max_nb;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned REF_W = 8;
  localparam int unsigned PROD_W = NB_W + Z_W;

  // words of a generator row and of a dense row, as dj_codetab_ram stores them
  localparam int unsigned GEN_WORDS = (MAX_NB * MAX_MB + WORD_W - 1) / WORD_W;
  localparam int unsigned DENSE_ROWS = CFG.dense_rows;
  localparam int unsigned DENSE_WORDS = 4;

  // parameter region indices
  localparam int unsigned PARAM_SHAPE = 0;
  localparam int unsigned PARAM_DECODE = 1;
  localparam int unsigned PARAM_LENGTH = 2;
  localparam int unsigned PARAM_NFIX = 3;
  localparam int unsigned PARAM_CHECK = 4;
  localparam int unsigned PARAM_FPOS = 8;
  localparam int unsigned PARAM_LAST = PARAM_FPOS + NFIX_MAX - 1;

  localparam int unsigned K_MAX = 8;

  // written flags: words 0 to 3, then one per list position
  localparam int unsigned PARAM_WORDS = PARAM_NFIX + 1 + NFIX_MAX;

  dj_code_t                   code_q        [CODES] [2];
  logic     [        D_W-1:0] d_split_q     [CODES] [2];
  logic     [        D_W-1:0] d_full_q      [CODES] [2];
  logic                       approx_default_q[CODES] [2];
  logic     [            1:0] bank_valid_q  [CODES];
  logic     [            1:0] bank_valid_d  [CODES];
  logic     [PARAM_WORDS-1:0] written_q     [CODES] [2];
  logic     [      CODES-1:0] active_q;
  logic     [      CODES-1:0] active_d;
  logic     [      REF_W-1:0] ref_q         [CODES] [2];

  // request register and answer
  logic                       req_take;
  logic                       req_valid_q;
  dj_tab_req_t                req_q;
  logic                       ready_q;
  logic                       err_q;
  logic                       hold_q;

  // request decode
  logic     [     SLOT_W-1:0] req_code;
  logic                       req_bank;
  logic                       req_busy;
  logic                       req_in_range;
  logic                       req_ram;
  logic                       req_enc_ram;
  logic                       req_commit;
  logic                       req_write;
  logic                       req_answer;
  logic                       req_err;
  logic                       commit_ok;
  logic                       commit_check_q;
  logic     [      CODES-1:0] commit_sel_q  [2];
  dj_code_t                   commit_code_d;
  logic     [PARAM_WORDS-1:0] commit_written_d;
  dj_code_t                   commit_code_q;
  logic     [PARAM_WORDS-1:0] commit_written_q;
  logic                       commit_flip;
  logic                       write_any;
  logic                       write_param;
  logic     [      CODES-1:0] param_we_q    [2];
  logic                       write_shift;
  logic                       write_gen;
  logic                       write_dense;
  logic                       ram_offer;
  logic                       ram_offer_q;

  // index fields
  logic     [            4:0] shift_row;
  logic     [       NB_W-1:0] shift_col;
  logic     [        Z_W-1:0] shift_value;
  logic     [            7:0] gen_lane;
  logic     [            3:0] gen_word;
  logic     [            6:0] dense_row;
  logic     [            2:0] dense_col;
  logic     [            1:0] dense_word;

  // the mode and the LLR shift take any value, so validation does not read them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic params_ok(input dj_code_t code);
    logic              ok;
    logic [  NB_W-1:0] kb;
    logic [   Z_W-1:0] z_kept;
    logic [PROD_W-1:0] info_bits;
    ok = (code.z >= Z_W'(2)) && (32'(code.z) <= LANES);
    ok &= (32'(code.nb) >= 2 * PARTS) && (32'(code.nb) <= MAX_NB);
    ok &= (code.mb >= MB_W'(1)) && (32'(code.mb) <= MAX_MB) && (NB_W'(code.mb) < code.nb);
    ok &= (code.k_split >= K_W'(1)) && (32'(code.k_split) <= K_MAX);
    ok &= (code.k_full >= K_W'(1)) && (32'(code.k_full) <= K_MAX);
    ok &= (code.n_punct < code.z);
    kb = code.nb - NB_W'(code.mb);
    z_kept = code.z - code.n_punct;
    info_bits = PROD_W'(kb) * PROD_W'(z_kept);
    ok &= (PROD_W'(code.n_short) < info_bits);
    ok &= (32'(code.n_fix) <= NFIX_MAX);
    for (int unsigned f = 0; f < NFIX_MAX; f++) begin
      if (NFIX_W'(f) < code.n_fix) begin
        ok &= (code.fpos[f].col < code.mb) && (code.fpos[f].lane < code.z);
      end
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // every word a commit reads: 0 to 3 and the listed positions
  function automatic logic words_written(input logic [PARAM_WORDS-1:0] written,
                                         input logic [NFIX_W-1:0] n_fix);
    logic ok;
    ok = &written[PARAM_NFIX:PARAM_SHAPE];
    for (int unsigned f = 0; f < NFIX_MAX; f++) begin
      if (NFIX_W'(f) < n_fix) begin
        ok &= written[PARAM_NFIX+1+f];
      end
    end
    return ok;
  endfunction

  function automatic int unsigned word_index(input int unsigned word);
    return (word <= PARAM_NFIX) ? word : PARAM_FPOS + word - (PARAM_NFIX + 1);
  endfunction

  // The request is captured once and held until the cycle after its answer, which is the
  // cycle dj_regs sees the ready. dj_regs still drives the same request in that cycle, so
  // the capture waits for the valid bit to clear.
  assign req_take = tab_req_valid_i && !req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_take || (req_valid_q && !ready_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      req_q <= tab_req_i;
    end
  end

  // request decode
  assign req_code = req_q.code;
  assign req_bank = !active_q[req_code];
  assign req_busy = (ref_q[req_code][req_bank] != '0);
  assign req_commit = req_valid_q && req_q.commit;
  assign req_write = req_valid_q && !req_q.commit;

  assign shift_row = req_q.index[11:7];
  assign shift_col = req_q.index[6:0];
  assign shift_value = req_q.data[Z_W-1:0];
  assign gen_lane = req_q.index[11:4];
  assign gen_word = req_q.index[3:0];
  assign dense_row = req_q.index[11:5];
  assign dense_col = req_q.index[4:2];
  assign dense_word = req_q.index[1:0];

  // region checks
  always_comb begin
    req_in_range = 1'b0;
    req_enc_ram  = 1'b0;
    unique case (req_q.region)
      TAB_PARAM: req_in_range = (32'(req_q.index) <= PARAM_LAST);
      TAB_SHIFT: begin
        req_in_range = (32'(shift_row) < MAX_MB) && (32'(shift_col) < MAX_NB)
            && (32'(shift_value) < LANES);
      end
      TAB_GEN: begin
        req_in_range = (32'(gen_lane) < LANES) && (32'(gen_word) < GEN_WORDS);
        req_enc_ram  = 1'b1;
      end
      TAB_DENSE: begin
        req_in_range = (32'(dense_row) < DENSE_ROWS) && (32'(dense_col) < MAX_MB)
            && (32'(dense_word) < DENSE_WORDS) && (32'(dense_word) * WORD_W < LANES);
        req_enc_ram  = 1'b1;
      end
      default:   ;
    endcase
  end

  assign req_ram = req_enc_ram || (req_q.region == TAB_SHIFT);

  // The commit check runs over three cycles. The request register holds the slot, the next
  // cycle registers the shadow's parameters and written flags behind the bank select, and the
  // third validates them into the answer flops. The select and the multiply in one cycle behind
  // the request port missed timing after clock tree synthesis.
  assign commit_ok = params_ok(commit_code_q)
      && words_written(commit_written_q, commit_code_q.n_fix);

  // The 16-way bank select is decoded from the port into one-hot flops beside the request
  // register, so that each select leg starts at a flop. Decoded from the request register, the
  // select and its fanout across the parameter registers missed setup by 0.45 ns in layout. No
  // bank flips between the capture and the commit's second cycle: a flip needs an answer, and a
  // request is taken only when none is pending.
  always_ff @(posedge clk_i) begin
    if (req_take) begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        commit_sel_q[0][slot] <= (tab_req_i.code == SLOT_W'(slot)) && active_q[slot];
        commit_sel_q[1][slot] <= (tab_req_i.code == SLOT_W'(slot)) && !active_q[slot];
      end
    end
  end

  always_comb begin
    commit_code_d = '0;
    commit_written_d = '0;
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (commit_sel_q[bank][slot]) begin
          commit_code_d = commit_code_d | code_q[slot][bank];
          commit_written_d = commit_written_d | written_q[slot][bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_commit && !commit_check_q) begin
      commit_code_q    <= commit_code_d;
      commit_written_q <= commit_written_d;
    end
  end

  // An erroneous write is answered at once. A good write to an encoder RAM is offered to
  // dj_codetab_ram in a cycle with enc_busy_i low and answered in the next cycle if enc_busy_i
  // is still low, which dj_codetab_ram sees as well and writes the RAM one cycle later. The
  // second look is needed because a codeword can move into the fix register in the cycle after
  // the offer and read its first dense row in the landing cycle.
  always_comb begin
    req_err = 1'b0;
    req_answer = 1'b0;
    if (req_commit && !ready_q) begin
      req_err = !commit_ok;
      req_answer = commit_check_q;
    end else if (req_write && !ready_q) begin
      req_err = !req_in_range || req_busy;
      req_answer = req_err || !req_enc_ram || (ram_offer_q && !enc_busy_i);
    end
  end

  assign ram_offer = req_write && !ready_q && !req_err && req_enc_ram && !req_answer && !enc_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_check_q <= 1'b0;
      ready_q        <= 1'b0;
      err_q          <= 1'b0;
      hold_q         <= 1'b0;
      ram_offer_q    <= 1'b0;
    end else begin
      commit_check_q <= req_commit && !ready_q && !commit_check_q;
      ready_q        <= req_answer;
      err_q          <= req_answer && req_err;
      hold_q         <= req_write && !ready_q && !req_err && req_enc_ram && !req_answer;
      ram_offer_q    <= ram_offer;
    end
  end

  assign tab_req_ready_o = ready_q;
  assign tab_rsp_err_o = err_q;

  // A good write to an encoder RAM asks the encoder for a gap between codewords from the cycle
  // after its range and busy checks up to the cycle of its answer. The hold in the answer cycle
  // keeps the encoder from starting there, so that its first generator read comes after the
  // landing cycle. Every other read in the landing cycle follows a cycle with enc_busy_i high.
  assign enc_hold_o = hold_q;

  // A write is decided a cycle ahead of its answer. A commit flips the bank in the cycle of its
  // answer, so that the flip shows at the ports with the response.
  assign commit_flip = ready_q && req_q.commit && !err_q;
  assign write_any = req_write && req_answer && !req_err;
  assign write_param = write_any && (req_q.region == TAB_PARAM);
  assign write_shift = write_any && (req_q.region == TAB_SHIFT);
  assign write_gen = write_any && (req_q.region == TAB_GEN);
  assign write_dense = write_any && (req_q.region == TAB_DENSE);

  // The parameter registers are written one cycle after acceptance, from registers, so that no
  // parameter register enable waits for the accept decision. The request register still holds
  // the write's index and data in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_we_q <= '{default: '0};
    end else begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        param_we_q[0][slot] <= write_param && (req_code == SLOT_W'(slot)) && !req_bank;
        param_we_q[1][slot] <= write_param && (req_code == SLOT_W'(slot)) && req_bank;
      end
    end
  end

  // RAM write port. These registers drive only the port, so that they can be placed at the pins.
  // The valid bit carries an accepted shift write and every offer of a generator or dense-row
  // write, and the fields load while a write to a RAM is held. The bank is the one that was
  // inactive at the decision, and no commit can flip it before the write lands in
  // dj_codetab_ram, because the request until then is the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_valid_o <= 1'b0;
    end else begin
      ram_wr_valid_o <= write_shift || ram_offer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_write && !ready_q && req_ram) begin
      ram_wr_code_o   <= req_code;
      ram_wr_bank_o   <= req_bank;
      ram_wr_region_o <= req_q.region;
      ram_wr_index_o  <= req_q.index;
      ram_wr_data_o   <= req_q.data;
    end
  end

  // bank state
  always_comb begin
    active_d = active_q;
    bank_valid_d = bank_valid_q;
    if (commit_flip) begin
      active_d[req_code] = req_bank;
      bank_valid_d[req_code][req_bank] = 1'b1;
    end
    if (write_any) begin
      bank_valid_d[req_code][req_bank] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        bank_valid_q[slot] <= '0;
      end
    end else begin
      if (commit_flip) begin
        active_q <= active_d;
      end
      bank_valid_q <= bank_valid_d;
    end
  end

  // Parameters. The banks have no reset, because a commit refuses a bank with a word that was
  // not written since reset. They are also the code_o port registers. The check-node word
  // (index 4) is the exception below.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (param_we_q[bank][slot]) begin
          if (req_q.index == TAB_INDEX_W'(PARAM_SHAPE)) begin
            code_q[slot][bank].z  <= req_q.data[6:0];
            code_q[slot][bank].nb <= req_q.data[14:8];
            code_q[slot][bank].mb <= req_q.data[18:16];
          end
          if (req_q.index == TAB_INDEX_W'(PARAM_DECODE)) begin
            code_q[slot][bank].k_split      <= req_q.data[3:0];
            code_q[slot][bank].k_full       <= req_q.data[7:4];
            code_q[slot][bank].full_default <= req_q.data[8];
            code_q[slot][bank].llr_shift    <= req_q.data[14:12];
          end
          if (req_q.index == TAB_INDEX_W'(PARAM_LENGTH)) begin
            code_q[slot][bank].n_short <= req_q.data[12:0];
            code_q[slot][bank].n_punct <= req_q.data[22:16];
          end
          if (req_q.index == TAB_INDEX_W'(PARAM_NFIX)) begin
            code_q[slot][bank].n_fix <= req_q.data[3:0];
          end
          for (int unsigned f = 0; f < NFIX_MAX; f++) begin
            if (req_q.index == TAB_INDEX_W'(PARAM_FPOS + f)) begin
              code_q[slot][bank].fpos[f].lane <= req_q.data[6:0];
              code_q[slot][bank].fpos[f].col  <= req_q.data[10:8];
            end
          end
        end
      end
    end
  end

  // The check-node word is not required by a commit and is zero until it is written, which the
  // reset gives without a written flag. These 11 bits per bank add loads to the reset tree only,
  // because every flop of the library has a reset pin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          d_split_q[slot][bank]        <= '0;
          d_full_q[slot][bank]         <= '0;
          approx_default_q[slot][bank] <= 1'b0;
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (param_we_q[bank][slot] && req_q.index == TAB_INDEX_W'(PARAM_CHECK)) begin
            d_split_q[slot][bank]        <= req_q.data[4:0];
            d_full_q[slot][bank]         <= req_q.data[12:8];
            approx_default_q[slot][bank] <= req_q.data[16];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        code_o[slot][bank]                = code_q[slot][bank];
        code_o[slot][bank].d_split        = d_split_q[slot][bank];
        code_o[slot][bank].d_full         = d_full_q[slot][bank];
        code_o[slot][bank].approx_default = approx_default_q[slot][bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        written_q[slot][0] <= '0;
        written_q[slot][1] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          for (int unsigned word = 0; word < PARAM_WORDS; word++) begin
            if (param_we_q[bank][slot] && req_q.index == TAB_INDEX_W'(word_index(word))) begin
              written_q[slot][bank][word] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Bank references. Every source may hit the same counter in one cycle. The job binding and
  // the encoder release valid arrive late, so the counter and the early changes are added ahead
  // and those two hits only select among the base and its neighbours. The keep attributes stop
  // synthesis, which sees no input arrival times, from folding the select back into the adder.
  (* keep *) logic [REF_W-1:0] ref_base       [CODES][2];
  (* keep *) logic [REF_W-1:0] ref_inc        [CODES][2];
  (* keep *) logic [REF_W-1:0] ref_dec        [CODES][2];
  (* keep *) logic             acquire_hit    [CODES][2];
  (* keep *) logic             enc_release_hit[CODES][2];

  always_comb begin
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        ref_base[slot][bank] = ref_q[slot][bank]
            + REF_W'(hits(enc_acquire_i, enc_acquire_code_i, enc_acquire_bank_i, slot, bank))
            - REF_W'(hits(release_i, release_code_i, release_bank_i, slot, bank));
        ref_inc[slot][bank] = ref_base[slot][bank] + REF_W'(1);
        ref_dec[slot][bank] = ref_base[slot][bank] - REF_W'(1);
        acquire_hit[slot][bank] = hits(acquire_i, acquire_code_i, acquire_bank_i, slot, bank);
        enc_release_hit[slot][bank] = hits(enc_release_i, enc_release_code_i, enc_release_bank_i,
                                           slot, bank);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        ref_q[slot][0] <= '0;
        ref_q[slot][1] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (acquire_hit[slot][bank]) begin
            ref_q[slot][bank] <= enc_release_hit[slot][bank] ? ref_base[slot][bank]
                : ref_inc[slot][bank];
          end else begin
            ref_q[slot][bank] <= enc_release_hit[slot][bank] ? ref_dec[slot][bank]
                : ref_base[slot][bank];
          end
        end
      end
    end
  end

  function automatic logic hits(input logic valid, input logic [SLOT_W-1:0] code, input logic bank,
                                input int unsigned slot, input int unsigned slot_bank);
    return valid && (32'(code) == slot) && (32'(bank) == slot_bank);
  endfunction

  // Port registers. These outputs leave flops that drive nothing inside the unit, so that they
  // can be placed at the pins. Each loads the next state of the registers behind it and
  // therefore shows the same value in the same cycle. They are loaded in every cycle and need
  // no reset. The active bank keeps an internal copy under an enable of its own to avoid
  // synthesis merging the two. Busy compares every counter candidate with zero ahead, so the
  // late hits again only select.
  (* keep *) logic ref_base_zero[CODES][2];
  (* keep *) logic ref_inc_zero [CODES][2];
  (* keep *) logic ref_dec_zero [CODES][2];
  logic            ref_zero_d   [CODES][2];

  always_comb begin
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        ref_base_zero[slot][bank] = (ref_base[slot][bank] == '0);
        ref_inc_zero[slot][bank] = (ref_inc[slot][bank] == '0);
        ref_dec_zero[slot][bank] = (ref_dec[slot][bank] == '0);
        if (acquire_hit[slot][bank]) begin
          ref_zero_d[slot][bank] = enc_release_hit[slot][bank] ? ref_base_zero[slot][bank]
              : ref_inc_zero[slot][bank];
        end else begin
          ref_zero_d[slot][bank] = enc_release_hit[slot][bank] ? ref_dec_zero[slot][bank]
              : ref_base_zero[slot][bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    active_o <= active_d;
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      valid_o[slot] <= bank_valid_d[slot][active_d[slot]];
      busy_o[slot]  <= !ref_zero_d[slot][!active_d[slot]];
    end
  end

`ifndef SYNTHESIS
  shadow_never_written_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_any |-> ref_q[req_code][req_bank] == '0);

  // verilog_format: off
  commit_flips_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q != $past(active_q) |-> $past(commit_flip)
      && (active_q ^ $past(active_q)) == (CODES'(1) << $past(req_code)));

  request_held_until_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q |-> tab_req_valid_i && tab_req_i == req_q);

  answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tab_req_ready_o |-> req_valid_q ##1 !req_valid_q && !tab_req_ready_o);

  commit_held_through_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_check_q |-> req_commit && !tab_req_ready_o);

  committed_bank_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_flip |=> valid_o[$past(req_code)]);
  // verilog_format: on

  error_only_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tab_rsp_err_o |-> tab_req_ready_o);

  // verilog_format: off
  hold_only_for_waiting_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_hold_o |-> req_write && !tab_req_ready_o && req_in_range && !req_busy
      && (req_q.region == TAB_GEN || req_q.region == TAB_DENSE));
  // verilog_format: on

  encoder_owns_gen_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_gen |-> enc_hold_o && ram_offer_q && !enc_busy_i);

  encoder_owns_dense_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_dense |-> enc_hold_o && ram_offer_q && !enc_busy_i);

  // verilog_format: off
  offer_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_offer |-> req_in_range && !req_busy && !enc_busy_i
      && (req_q.region == TAB_GEN || req_q.region == TAB_DENSE));
  // verilog_format: on

  hold_through_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_offer |=> enc_hold_o);

  // verilog_format: off
  ram_port_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_wr_valid_o == $past(write_shift || ram_offer));
  // verilog_format: on

  // verilog_format: off
  ram_port_holds_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_wr_valid_o |-> req_valid_q && !req_q.commit && ram_wr_code_o == req_code
      && ram_wr_bank_o == req_bank && ram_wr_region_o == req_q.region
      && ram_wr_index_o == req_q.index && ram_wr_data_o == req_q.data);
  // verilog_format: on

  offer_answered_or_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_offer_q |-> (write_gen || write_dense) == !enc_busy_i);

  write_lands_before_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_wr_valid_o || $past(ram_wr_valid_o) || param_we_q[0] != '0 || param_we_q[1] != '0
      |-> !commit_flip);

  param_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_param |=> req_valid_q && req_q == $past(req_q)
      && param_we_q[$past(req_bank)] == (CODES'(1) << $past(req_code))
      && param_we_q[!$past(req_bank)] == '0);

  param_write_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      param_we_q[0] != '0 || param_we_q[1] != '0 |-> $past(write_param));

  commit_select_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_commit && !commit_check_q |-> commit_sel_q[req_bank] == (CODES'(1) << req_code)
      && commit_sel_q[!req_bank] == '0);

  for (genvar slot = 0; slot < CODES; slot++) begin : g_port_checks
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      valid_bank_written_and_checked :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_valid_q[slot][bank] |-> words_written(written_q[slot][bank], code_q[slot][bank].n_fix)
          && params_ok(code_q[slot][bank]));
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_landing
      param_lands_in_free_shadow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          param_we_q[bank][slot] |-> active_q[slot] != 1'(bank) && ref_q[slot][bank] == '0
          && !bank_valid_q[slot][bank]);
    end

    valid_port_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o[slot] == bank_valid_q[slot][active_q[slot]]);

    busy_port_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_o[slot] == (ref_q[slot][!active_q[slot]] != '0));
  end

  active_port_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_o == active_q);

  acquire_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_i |-> bank_valid_q[acquire_code_i][acquire_bank_i]);

  // summed changes per counter and the counter they give
  logic [      1:0] ref_up      [CODES][2];
  logic [      1:0] ref_down    [CODES][2];
  logic [REF_W-1:0] ref_expect_q[CODES][2];

  always_comb begin
    for (int unsigned slot = 0; slot < CODES; slot++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        ref_up[slot][bank] = 2'(hits(acquire_i, acquire_code_i, acquire_bank_i, slot, bank)) +
            2'(hits(enc_acquire_i, enc_acquire_code_i, enc_acquire_bank_i, slot, bank));
        ref_down[slot][bank] = 2'(hits(release_i, release_code_i, release_bank_i, slot, bank)) +
            2'(hits(enc_release_i, enc_release_code_i, enc_release_bank_i, slot, bank));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        ref_expect_q[slot][0] <= '0;
        ref_expect_q[slot][1] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < CODES; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          ref_expect_q[slot][bank] <= ref_q[slot][bank] + REF_W'(ref_up[slot][bank])
              - REF_W'(ref_down[slot][bank]);
        end
      end
    end
  end

  for (genvar slot = 0; slot < CODES; slot++) begin : g_ref_checks
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      ref_update :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ref_q[slot][bank] == ref_expect_q[slot][bank]);

      ref_no_underflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(ref_q[slot][bank]) + 32'(ref_up[slot][bank]) >= 32'(ref_down[slot][bank]));

      ref_no_overflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(ref_q[slot][bank]) + 32'(ref_up[slot][bank]) < (1 << REF_W));
    end
  end
`endif

endmodule
