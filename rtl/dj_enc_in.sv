module dj_enc_in
  import dj_pkg::*;
  import dj_enc_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type enc_in_axis_t = dj_enc_in_axis_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_en_i,
    input  enc_in_axis_t                 s_enc_i,
    output logic                         s_enc_ready_o,
    input  dj_code_t                     code_i        [CFG.codes][2],
    input  logic         [CFG.codes-1:0] valid_i,
    input  logic         [CFG.codes-1:0] active_i,
    output logic                         acquire_o,
    output logic         [   SLOT_W-1:0] acquire_code_o,
    output logic                         acquire_bank_o,
    output logic                         col_valid_o,
    output dj_enc_col_t                  col_o,
    output logic         [CFG.lanes-1:0] col_data_o,
    output logic                         word_valid_o,
    output dj_enc_word_t                 word_o,
    input  logic                         word_ready_i,
    output logic                         stray_err_o,
    output logic                         code_err_o,
    output logic                         len_err_o
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BEAT_W = ENC_DATA_W;
  localparam int unsigned HOLD_W = BEAT_W + LANES;
  localparam int unsigned FILL_W = $clog2(HOLD_W + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DROP,
    ST_OPEN
  } state_e;

  state_e                     state_q;
  logic                       xfer;
  logic                       first_beat;
  logic                       stray;
  logic                       open_bad;
  logic                       open_word;
  logic                       idle_free;
  logic                       beat_offered;

  // shape of the codeword named on a start beat
  logic     [     SLOT_W-1:0] new_slot;
  logic                       new_bank;
  // the decoder fields of the code are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  dj_code_t                   new_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [       NB_W-1:0] new_kb;
  logic     [     KOUT_W-1:0] new_kout;
  logic     [ENC_BEATS_W-1:0] new_beats;

  assign xfer = s_enc_i.tvalid && s_enc_ready_o;
  assign first_beat = xfer && (state_q == ST_IDLE);
  assign new_slot = s_enc_i.tuser.code;
  assign new_bank = active_i[new_slot];
  assign new_code = code_i[new_slot][new_bank];
  assign new_kb = new_code.nb - NB_W'(new_code.mb);
  assign new_kout = KOUT_W'(new_kb) * KOUT_W'(new_code.z) - KOUT_W'(new_code.n_short)
      + KOUT_W'(new_code.n_fix);
  assign new_beats = ENC_BEATS_W'((new_kout + KOUT_W'(BEAT_W - 1)) >> ENC_BEAT_BITS);

  assign stray = first_beat && !s_enc_i.tuser.start;
  assign open_bad = first_beat && s_enc_i.tuser.start && !valid_i[new_slot];
  assign open_word = first_beat && s_enc_i.tuser.start && valid_i[new_slot];

  // codeword shape, fixed for the codeword
  dj_enc_word_t                   word_q;
  logic                           len_err_q;
  logic         [   NFIX_MAX-1:0] fbits_q;
  logic         [  ENC_BUF_W-1:0] buffer_q;
  logic         [ENC_BEATS_W-1:0] beats_exp_q;
  logic                           shape_clk;

  dj_clkgate #(
      .BITS($bits(dj_enc_word_t) + ENC_BEATS_W)
  ) u_shape_gate (
      .clk_i    (clk_i),
      .en_i     (s_enc_i.tvalid && idle_free && s_enc_i.tuser.start && valid_i[new_slot]),
      .test_en_i(test_en_i),
      .clk_o    (shape_clk)
  );

  always_ff @(posedge shape_clk) begin
    word_q         <= '0;
    word_q.code    <= new_slot;
    word_q.bank    <= new_bank;
    word_q.buffer  <= buffer_q;
    word_q.z       <= new_code.z;
    word_q.keep    <= new_code.z - new_code.n_punct;
    word_q.kb      <= new_kb;
    word_q.mb      <= new_code.mb;
    word_q.n_short <= new_code.n_short;
    word_q.n_fix   <= new_code.n_fix;
    word_q.fpos    <= new_code.fpos;
    beats_exp_q    <= new_beats;
  end

  // gearbox state
  logic [     HOLD_W-1:0] hold_q;
  logic [     FILL_W-1:0] fill_q;
  logic [ENC_BEATS_W-1:0] beats_q;
  logic                   closed_q;
  logic                   fix_phase_q;
  logic                   done_q;
  logic [       NB_W-1:0] col_q;
  logic [   NSHORT_W-1:0] short_left_q;
  logic                   word_valid_q;

  logic [        Z_W-1:0] skip_q;
  logic [     FILL_W-1:0] need_q;
  logic                   ready_q;
  logic                   can_take_q;
  logic                   more;
  logic                   can_take;
  logic                   take_col;
  logic                   take_fix;
  logic [     FILL_W-1:0] take;
  logic [     FILL_W-1:0] rest;
  logic                   append;
  logic                   extra;
  logic                   handoff;
  logic                   short_err;
  logic                   long_err;
  logic                   acquire_q;
  logic                   len_event_q;
  logic                   stray_q;
  logic                   open_bad_q;

  // gearbox state of the next cycle
  logic                   last_col;
  logic [     FILL_W-1:0] fill_next;
  logic [ENC_BEATS_W-1:0] beats_next;
  logic                   closed_next;
  logic                   more_next;
  logic                   fix_phase_take;
  logic                   fix_phase_next;
  logic                   done_next;
  logic [   NSHORT_W-1:0] short_left_take;
  logic [   NSHORT_W-1:0] short_left_next;
  logic [        Z_W-1:0] skip_take;
  logic [        Z_W-1:0] skip_next;
  logic [     FILL_W-1:0] need_take;
  logic [     FILL_W-1:0] need_next;
  logic                   ready_next;
  logic                   can_take_next;
  logic [        Z_W-1:0] open_skip;
  logic [     FILL_W-1:0] open_need;
  logic                   open_more;
  logic                   open_ready;
  logic                   open_take;

  // shortened lanes of a column, the first n_short kept bits overall
  function automatic logic [Z_W-1:0] skip_of(logic [NSHORT_W-1:0] short_left, logic [Z_W-1:0] keep);
    return (short_left > NSHORT_W'(keep)) ? keep : short_left[Z_W-1:0];
  endfunction

  function automatic logic [FILL_W-1:0] need_of(logic fix_phase, logic [NFIX_W-1:0] n_fix,
                                                logic [Z_W-1:0] z, logic [Z_W-1:0] skip);
    return fix_phase ? FILL_W'(n_fix) : FILL_W'(z - skip);
  endfunction

  // TREADY of an open codeword. The room check fill - take + BEAT_W <= HOLD_W is rearranged
  // so that no subtraction sits in series with the compare.
  function automatic logic ready_of(logic [FILL_W-1:0] fill, logic [FILL_W-1:0] need,
                                    logic beats_due, logic closed, logic done);
    logic take_any;
    take_any = !done && (fill >= need);
    if (!beats_due) begin
      return !closed;
    end
    return take_any ? (32'(fill) <= 32'(need) + LANES) : (32'(fill) <= LANES);
  endfunction

  function automatic logic take_of(logic [FILL_W-1:0] fill, logic [FILL_W-1:0] need,
                                   logic beats_due, logic done);
    return !done && (!beats_due || (fill >= need));
  endfunction

  // once every expected beat is in, or the codeword closed early, missing bits read as zero
  assign more = !closed_q && (beats_q != beats_exp_q);
  assign can_take = can_take_q;
  assign take_col = can_take && !fix_phase_q;
  assign take_fix = can_take && fix_phase_q;
  assign take = can_take ? need_q : '0;
  assign rest = !can_take ? fill_q : (fill_q > need_q) ? fill_q - need_q : '0;

  // the reset term keeps TREADY low while the block is in reset
  always_comb begin
    unique case (state_q)
      ST_IDLE: s_enc_ready_o = rst_ni && !word_valid_q;
      ST_DROP: s_enc_ready_o = 1'b1;
      ST_OPEN: s_enc_ready_o = ready_q;
      default: s_enc_ready_o = 1'b0;
    endcase
  end

  // The store and shape gates take the beat ahead of TREADY's reset term, and the store gate also
  // ahead of the start and code checks, which arrive late. A beat refused by those checks leaves
  // the bit store as it was, and loads the shape only in reset, where it is never read.
  assign idle_free = (state_q == ST_IDLE) && !word_valid_q;
  assign beat_offered = s_enc_i.tvalid && (idle_free || ((state_q == ST_OPEN) && ready_q));

  assign append = xfer && (state_q == ST_OPEN) && more;
  assign extra = xfer && (state_q == ST_OPEN) && !more;
  assign handoff = (state_q == ST_OPEN) && done_q && closed_q;

  // next cycle of an open codeword
  assign last_col = (col_q == word_q.kb - 1'b1);
  assign fill_next = rest + (append ? FILL_W'(BEAT_W) : '0);
  assign beats_next = beats_q + ENC_BEATS_W'(append);
  assign closed_next = closed_q || (xfer && s_enc_i.tlast);
  assign more_next = !closed_next && (beats_next != beats_exp_q);
  assign done_next = done_q || take_fix || (take_col && last_col && (word_q.n_fix == '0));

  // column shape after a take, worked out in parallel with the take itself
  assign fix_phase_take = last_col ? (word_q.n_fix != '0) : fix_phase_q;
  assign short_left_take = short_left_q - NSHORT_W'(skip_q);
  assign skip_take = skip_of(short_left_take, word_q.keep);
  assign need_take = need_of(fix_phase_take, word_q.n_fix, word_q.z, skip_take);
  assign fix_phase_next = take_col ? fix_phase_take : fix_phase_q;
  assign short_left_next = take_col ? short_left_take : short_left_q;
  assign skip_next = take_col ? skip_take : skip_q;
  assign need_next = take_col ? need_take : need_q;
  assign ready_next = ready_of(fill_next, need_next, more_next, closed_next, done_next);
  assign can_take_next = take_of(fill_next, need_next, more_next, done_next);

  // first cycle of a new codeword, one beat in
  assign open_skip = skip_of(new_code.n_short, new_code.z - new_code.n_punct);
  assign open_need = need_of(1'b0, new_code.n_fix, new_code.z, open_skip);
  assign open_more = !s_enc_i.tlast && (new_beats != ENC_BEATS_W'(1));
  assign open_ready = ready_of(FILL_W'(BEAT_W), open_need, open_more, s_enc_i.tlast, 1'b0);
  assign open_take = take_of(FILL_W'(BEAT_W), open_need, open_more, 1'b0);

  assign short_err = (open_word && s_enc_i.tlast && (new_beats != ENC_BEATS_W'(1)))
      || (append && s_enc_i.tlast && (beats_q + 1'b1 != beats_exp_q));
  assign long_err = extra && !len_err_q;

  // bit store
  logic hold_clk;

  dj_clkgate #(
      .BITS(HOLD_W)
  ) u_hold_gate (
      .clk_i    (clk_i),
      .en_i     (beat_offered || can_take),
      .test_en_i(test_en_i),
      .clk_o    (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    if (open_word) begin
      hold_q <= HOLD_W'(s_enc_i.tdata);
    end else if (append) begin
      hold_q <= (hold_q >> take) | (HOLD_W'(s_enc_i.tdata) << rest);
    end else begin
      hold_q <= hold_q >> take;
    end
  end

  // column word, shortened lanes at the bottom
  logic [LANES-1:0] take_mask;
  logic [LANES-1:0] col_word;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      take_mask[lane] = (FILL_W'(lane) < need_q);
    end
  end

  assign col_word = (hold_q[LANES-1:0] & take_mask) << skip_q;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      fill_q       <= '0;
      beats_q      <= '0;
      closed_q     <= 1'b0;
      fix_phase_q  <= 1'b0;
      done_q       <= 1'b0;
      col_q        <= '0;
      short_left_q <= '0;
      skip_q       <= '0;
      need_q       <= '0;
      ready_q      <= 1'b0;
      can_take_q   <= 1'b0;
      len_err_q    <= 1'b0;
      buffer_q     <= '0;
      word_valid_q <= 1'b0;
      acquire_q    <= 1'b0;
      len_event_q  <= 1'b0;
      stray_q      <= 1'b0;
      open_bad_q   <= 1'b0;
    end else begin
      acquire_q   <= open_word;
      len_event_q <= short_err || long_err;
      stray_q     <= stray;
      open_bad_q  <= open_bad;
      if (word_ready_i) begin
        word_valid_q <= 1'b0;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (open_word) begin
            state_q      <= ST_OPEN;
            fill_q       <= FILL_W'(BEAT_W);
            beats_q      <= ENC_BEATS_W'(1);
            closed_q     <= s_enc_i.tlast;
            fix_phase_q  <= 1'b0;
            done_q       <= 1'b0;
            col_q        <= '0;
            short_left_q <= new_code.n_short;
            skip_q       <= open_skip;
            need_q       <= open_need;
            ready_q      <= open_ready;
            can_take_q   <= open_take;
            len_err_q    <= short_err;
            buffer_q     <= (buffer_q == ENC_BUF_W'(ENC_BUFS - 1)) ? '0 : buffer_q + 1'b1;
          end else if (open_bad && !s_enc_i.tlast) begin
            state_q <= ST_DROP;
          end
        end
        ST_DROP: begin
          if (xfer && s_enc_i.tlast) begin
            state_q <= ST_IDLE;
          end
        end
        ST_OPEN: begin
          fill_q       <= fill_next;
          beats_q      <= beats_next;
          closed_q     <= closed_next;
          fix_phase_q  <= fix_phase_next;
          done_q       <= done_next;
          short_left_q <= short_left_next;
          skip_q       <= skip_next;
          need_q       <= need_next;
          ready_q      <= ready_next;
          can_take_q   <= can_take_next;
          if (short_err || long_err) begin
            len_err_q <= 1'b1;
          end
          if (take_col) begin
            col_q <= col_q + 1'b1;
          end
          if (handoff) begin
            state_q      <= ST_IDLE;
            word_valid_q <= 1'b1;
          end
        end
        default: begin
          state_q    <= ST_IDLE;
          can_take_q <= 1'b0;
        end
      endcase
    end
  end

  // trailing bits of the list F
  logic fbits_clk;

  dj_clkgate #(
      .BITS(NFIX_MAX)
  ) u_fbits_gate (
      .clk_i    (clk_i),
      .en_i     (take_fix),
      .test_en_i(test_en_i),
      .clk_o    (fbits_clk)
  );

  always_ff @(posedge fbits_clk) begin
    fbits_q <= hold_q[NFIX_MAX-1:0] & take_mask[NFIX_MAX-1:0];
  end

  // column write, one cycle after the take
  logic                    col_valid_q;
  dj_enc_col_t             col_meta_q;
  logic        [LANES-1:0] col_data_q;
  logic                    col_clk;

  dj_clkgate #(
      .BITS($bits(dj_enc_col_t) + LANES)
  ) u_col_gate (
      .clk_i    (clk_i),
      .en_i     (take_col),
      .test_en_i(test_en_i),
      .clk_o    (col_clk)
  );

  always_ff @(posedge col_clk) begin
    col_meta_q.buffer <= word_q.buffer;
    col_meta_q.col    <= col_q;
    col_data_q        <= col_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= take_col;
    end
  end

  assign col_valid_o = col_valid_q;
  assign col_o = col_meta_q;
  assign col_data_o = col_data_q;

  always_comb begin
    word_o         = word_q;
    word_o.len_err = len_err_q;
    word_o.fbits   = fbits_q;
  end

  assign word_valid_o = word_valid_q;
  // The bank is bound from flops one cycle after the start beat. A commit in the start beat's
  // cycle makes that bank the shadow, but its write response keeps the next table write out
  // for two more cycles, so the reference count is up before a write can be checked against it.
  assign acquire_o = acquire_q;
  assign acquire_code_o = word_q.code;
  assign acquire_bank_o = word_q.bank;
  assign stray_err_o = stray_q;
  assign code_err_o = open_bad_q;
  assign len_err_o = len_event_q;

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= NFIX_MAX);
    assert (HOLD_W < (1 << FILL_W));
  end

  // verilog_format: off
  word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && !word_ready_i |=> word_valid_o && $stable(word_o));
  // verilog_format: on

  ready_only_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append |-> 32'(rest) + BEAT_W <= HOLD_W);

  fill_in_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_q) <= HOLD_W);

  column_in_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_col |-> col_q < word_q.kb && 32'(need_q) <= LANES);

  // verilog_format: off
  shape_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_OPEN |->
      skip_q == skip_of(short_left_q, word_q.keep)
      && need_q == need_of(fix_phase_q, word_q.n_fix, word_q.z, skip_q));

  ready_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ST_OPEN |->
      ready_q == (more ? 32'(rest) + BEAT_W <= HOLD_W : !closed_q));
  // verilog_format: on

  take_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      can_take_q == ((state_q == ST_OPEN) && !done_q && (!more || (fill_q >= need_q))));

  handoff_after_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff |-> !take_col);

  // verilog_format: off
  acquire_after_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_word |=> acquire_o
      && acquire_code_o == $past(new_slot) && acquire_bank_o == $past(new_bank));
  // verilog_format: on

  acquire_only_after_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acquire_o |-> $past(open_word));

  open_only_with_stage_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_word |-> !word_valid_q);

  ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_enc_ready_o && !word_valid_o && !acquire_o);
`endif

endmodule
