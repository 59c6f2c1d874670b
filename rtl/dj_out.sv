module dj_out
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type out_axis_t = dj_out_axis_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     test_en_i,
    input  logic                                     adm_valid_i,
    // the job's limit, mode and early-termination bit are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dj_adm_t                                  adm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     adm_ready_o,
    input  logic                                     done_valid_i,
    input  dj_done_t                                 done_i,
    input  logic      [CFG.parts-1:0]                hd_we_i,
    input  logic      [CFG.parts-1:0][ HD_BUF_W-1:0] hd_buf_i,
    input  logic      [CFG.parts-1:0][    COL_W-1:0] hd_col_i,
    input  logic      [CFG.parts-1:0][CFG.lanes-1:0] hd_data_i,
    input  dj_code_t                                 code_i        [CFG.codes][2],
    output out_axis_t                                m_out_o,
    input  logic                                     m_out_ready_i,
    output logic                                     hd_free_o,
    output logic      [ HD_BUF_W-1:0]                hd_free_buf_o,
    output logic                                     cq_push_o,
    output dj_cpl_t                                  cq_entry_o,
    input  logic                                     cq_full_i,
    output logic                                     release_o,
    output logic      [   SLOT_W-1:0]                release_code_o,
    output logic                                     release_bank_o,
    output logic                                     stat_valid_o,
    output dj_cpl_t                                  stat_o,
    output logic                                     idle_o
);

  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned BUFS = CFG.hd_bufs;
  localparam int unsigned SLOTS = dj_col_slots(CFG);
  localparam int unsigned HD_DEPTH = BUFS * SLOTS;
  localparam int unsigned HD_ADDR_W = (HD_DEPTH > 1) ? $clog2(HD_DEPTH) : 1;
  localparam int unsigned PART_W = dj_clog2(PARTS);
  localparam int unsigned BUF_W = dj_clog2(BUFS);
  localparam int unsigned LIST_DEPTH = 2 * BUFS;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned COUNT_W = Z_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INFO,
    ST_FIX,
    ST_DRAIN
  } state_e;

  // local reset stage
  logic rst_n;

  // The reset net of this unit crosses a die sized to its macros and misses recovery when it is
  // buffered from the block synchronizer, so the unit is released by a flop of its own a cycle
  // later. Its outputs hold their reset values in that cycle.
  dj_rst_sync #(
      .STAGES(1)
  ) u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // admission capture
  logic                       adm_take;
  logic                       adm_held_q;
  dj_adm_t                    adm_q;
  logic                       adm_ready_q;
  logic                       list_valid;
  dj_adm_t                    list_head;
  logic                       list_ready;
  logic                       list_pop;
  logic    [LIST_COUNT_W-1:0] list_count;
  logic    [LIST_COUNT_W-1:0] list_count_next;

  // The admission leaves logic in dj_sched late in the cycle, so it is captured here and enters
  // the order list one cycle later. The record loads in every cycle and counts only with the
  // held bit, so each record bit meets one flop, and the valid meets only the held bit and the
  // ready flop. The hold padding of these inputs sits on those flops.
  assign adm_take = adm_valid_i && adm_ready_o;

  always_ff @(posedge clk_i) begin
    adm_q <= adm_i;
  end

  // The ready is a credit that counts the captured entry, so the capture always drains into the
  // list in the next cycle. It leaves a flop, and the late valid only selects between two
  // results prepared from the list count.
  assign list_count_next = list_count + LIST_COUNT_W'(adm_held_q) - LIST_COUNT_W'(list_pop);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      adm_held_q  <= 1'b0;
      adm_ready_q <= 1'b1;
    end else begin
      adm_held_q <= adm_take;
      if (adm_take) begin
        adm_ready_q <= (32'(list_count_next) < LIST_DEPTH - 1);
      end else begin
        adm_ready_q <= (32'(list_count_next) < LIST_DEPTH);
      end
    end
  end

  assign adm_ready_o = adm_ready_q;

  // order list
  dj_fifo #(
      .data_t(dj_adm_t),
      .DEPTH (LIST_DEPTH)
  ) u_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(adm_held_q),
      .push_ready_o(list_ready),
      .push_data_i (adm_q),
      .pop_valid_o (list_valid),
      .pop_ready_i (list_pop),
      .pop_data_o  (list_head),
      .count_o     (list_count)
  );

  // decode results per buffer
  logic [ BUFS-1:0]             done_q;
  logic [ BUFS-1:0][ITER_W-1:0] res_iters_q;
  logic [ BUFS-1:0]             res_pass_q;
  logic [ BUFS-1:0][FLIP_W-1:0] res_flips_q;
  logic [BUF_W-1:0]             done_buf;
  logic [BUF_W-1:0]             head_buf;
  logic [BUF_W-1:0]             free_buf;

  assign done_buf = done_i.hd_buf[BUF_W-1:0];
  assign head_buf = list_head.hd_buf[BUF_W-1:0];
  assign free_buf = hd_free_buf_o[BUF_W-1:0];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      if (hd_free_o) begin
        done_q[free_buf] <= 1'b0;
      end
      if (done_valid_i) begin
        done_q[done_buf] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      res_iters_q[done_buf] <= done_i.iters;
      res_pass_q[done_buf]  <= done_i.pass;
      res_flips_q[done_buf] <= done_i.flips;
    end
  end

  // hard-decision write stage
  // The writes of dj_part would reach the macro pins of all twelve macros straight from the
  // ports, where hold padding for the macros then eats the setup budget. Each partition's write
  // is registered here and lands one cycle later. A buffer is read no earlier than two cycles
  // after its done flag, so the last write has landed by then.
  logic [PARTS-1:0]                wr_en_q;
  logic [PARTS-1:0][HD_ADDR_W-1:0] wr_addr;
  logic [PARTS-1:0][    LANES-1:0] wr_data;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= '0;
    end else begin
      wr_en_q <= hd_we_i;
    end
  end

  // The stage takes the ungated clock, because a gated one reaches these flops after the
  // clock figure the write ports are timed from, and their inputs then need hold padding.
  for (genvar part = 0; part < PARTS; part++) begin : g_wr
    logic [HD_ADDR_W-1:0] addr_q;
    logic [    LANES-1:0] data_q;

    always_ff @(posedge clk_i) begin
      if (hd_we_i[part]) begin
        addr_q <= HD_ADDR_W'(hd_buf_i[part][BUF_W-1:0]) * HD_ADDR_W'(SLOTS)
            + HD_ADDR_W'(hd_col_i[part]);
        data_q <= hd_data_i[part];
      end
    end

    assign wr_addr[part] = addr_q;
    assign wr_data[part] = data_q;
  end

  // hard-decision buffers
  logic [PARTS-1:0]            rd_en;
  logic [HD_ADDR_W-1:0]        rd_addr;
  logic [PARTS-1:0][LANES-1:0] rd_data;

  for (genvar part = 0; part < PARTS; part++) begin : g_hd
    dj_ram_1r1w #(
        .DEPTH     (HD_DEPTH),
        .WIDTH     (LANES),
        .WRITE_MASK(1'b0)
    ) u_hd_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .re_i   (rd_en[part]),
        .raddr_i(rd_addr),
        .rdata_o(rd_data[part]),
        .we_i   (wr_en_q[part]),
        .waddr_i(wr_addr[part]),
        .wdata_i(wr_data[part]),
        .wmask_i('1)
    );
  end

  // job start and end
  logic     cq_push_q;
  logic     cq_late_q;
  state_e   state_q;
  logic     head_done;
  logic     start;
  logic     start_reject;
  logic     start_decode;
  logic     last_xfer;
  // only the fields that shape the information bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  dj_code_t head_code;
  /* verilator lint_on UNUSEDSIGNAL */
  dj_cpl_t  cpl_q;
  dj_cpl_t  head_cpl;

  assign head_done = list_head.job.reject || done_q[head_buf];

  // A completion job waits while a post is in flight, because cq_full_i need not count a post
  // until two cycles after it leaves, when dj_jobq takes its push through an input register.
  assign start = (state_q == ST_IDLE) && list_valid && head_done
      && (!list_head.job.cpl || (!cq_full_i && !cq_push_q && !cq_late_q));
  assign start_reject = start && list_head.job.reject;
  assign start_decode = start && !list_head.job.reject;
  assign head_code = code_i[list_head.job.code][list_head.job.bank];

  always_comb begin
    head_cpl             = '0;
    head_cpl.tag         = list_head.job.tag;
    head_cpl.short_frame = list_head.short_frame;
    head_cpl.long_frame  = list_head.long_frame;
    if (list_head.job.reject) begin
      head_cpl.reject = 1'b1;
    end else begin
      head_cpl.iters = res_iters_q[head_buf];
      head_cpl.pass  = res_pass_q[head_buf];
      head_cpl.flips = res_flips_q[head_buf];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '0;
    end else if (start) begin
      cpl_q <= head_cpl;
    end
  end

  // code shape of the current job
  logic     [      Z_W-1:0] z_q;
  logic     [      Z_W-1:0] kept_q;
  logic     [     NB_W-1:0] kb_q;
  logic     [     NB_W-1:0] kb_last_q;
  logic     [   NFIX_W-1:0] nfix_q;
  dj_fpos_t [ NFIX_MAX-1:0] fpos_q;
  logic     [HD_ADDR_W-1:0] base_q;
  logic                     shape_clk;

  dj_clkgate #(
      .BITS(2 * Z_W + 2 * NB_W + NFIX_W + NFIX_MAX * $bits(dj_fpos_t) + HD_ADDR_W)
  ) u_shape_gate (
      .clk_i    (clk_i),
      .en_i     (start_decode),
      .test_en_i(test_en_i),
      .clk_o    (shape_clk)
  );

  always_ff @(posedge shape_clk) begin
    z_q       <= head_code.z;
    kept_q    <= head_code.z - head_code.n_punct;
    kb_q      <= head_code.nb - NB_W'(head_code.mb);
    kb_last_q <= head_code.nb - NB_W'(head_code.mb) - 1'b1;
    nfix_q    <= head_code.n_fix;
    fpos_q    <= head_code.fpos;
    base_q    <= HD_ADDR_W'(head_buf) * HD_ADDR_W'(SLOTS);
  end

  // column walk
  logic     [    NB_W-1:0] col_q;
  logic     [NSHORT_W-1:0] short_left_q;
  logic     [  NFIX_W-1:0] fix_q;
  logic                    first_q;
  logic     [     Z_W-1:0] skip;
  dj_fpos_t                fix_pos;
  logic     [    NB_W-1:0] item_col;
  logic     [     Z_W-1:0] item_lo;
  logic     [ COUNT_W-1:0] item_count;
  logic                    item_last;
  logic                    item_valid;
  logic     [  PART_W-1:0] item_part;
  logic                    step;
  logic                    fire;
  logic                    b_valid_q;
  logic                    b_ready;

  // shortened lanes of this column, the first n_short kept bits overall
  assign skip = (short_left_q > NSHORT_W'(kept_q)) ? kept_q : short_left_q[Z_W-1:0];
  assign fix_pos = fpos_q[fix_q[$clog2(NFIX_MAX)-1:0]];

  always_comb begin
    item_col   = col_q;
    item_lo    = skip;
    item_count = z_q - skip;
    item_last  = (col_q == kb_last_q) && (nfix_q == '0);
    if (state_q == ST_FIX) begin
      item_col   = kb_q + NB_W'(fix_pos.col);
      item_lo    = fix_pos.lane;
      item_count = COUNT_W'(1);
      item_last  = (fix_q == nfix_q - 1'b1);
    end
  end

  assign item_valid = (state_q == ST_INFO) || (state_q == ST_FIX);
  assign item_part = item_col[PART_W-1:0];

  // a fully shortened column is stepped over without a read or a pipeline slot
  assign step = item_valid && ((item_count == '0) || !b_valid_q || b_ready);
  assign fire = step && (item_count != '0);
  assign rd_addr = base_q + HD_ADDR_W'(item_col >> PART_W);

  for (genvar part = 0; part < PARTS; part++) begin : g_rd_en
    assign rd_en[part] = fire && (item_part == PART_W'(part));
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      col_q        <= '0;
      short_left_q <= '0;
      fix_q        <= '0;
      first_q      <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_reject) begin
            state_q <= ST_DRAIN;
          end else if (start_decode) begin
            state_q      <= ST_INFO;
            col_q        <= '0;
            short_left_q <= head_code.n_short;
            fix_q        <= '0;
            first_q      <= 1'b1;
          end
        end
        ST_INFO: begin
          if (step) begin
            col_q        <= col_q + 1'b1;
            short_left_q <= short_left_q - NSHORT_W'(skip);
            first_q      <= first_q && !fire;
            if (col_q == kb_last_q) begin
              state_q <= (nfix_q == '0) ? ST_DRAIN : ST_FIX;
            end
          end
        end
        ST_FIX: begin
          if (step) begin
            fix_q <= fix_q + 1'b1;
            if (item_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (last_xfer) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // stage b, buffer word read
  logic [ PART_W-1:0] b_part_q;
  logic [ PART_W-1:0] w_part_q;
  logic [    Z_W-1:0] b_lo_q;
  logic [COUNT_W-1:0] b_count_q;
  logic               b_first_q;
  logic               b_last_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_part_q  <= '0;
      b_lo_q    <= '0;
      b_count_q <= '0;
      b_first_q <= 1'b0;
      b_last_q  <= 1'b0;
    end else if (!b_valid_q || b_ready) begin
      b_valid_q <= fire;
      if (fire) begin
        b_part_q  <= item_part;
        b_lo_q    <= item_lo;
        b_count_q <= item_count;
        b_first_q <= first_q;
        b_last_q  <= item_last;
      end
    end
  end

  // the word lands one cycle after stage b, so its partition is kept for stage w
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_part_q <= '0;
    end else if (b_valid_q && b_ready) begin
      w_part_q <= b_part_q;
    end
  end

  // alignment, gearbox and output beat
  logic                  beat_valid;
  logic [OUT_DATA_W-1:0] beat_data;
  logic                  beat_last;
  logic                  pack_idle;

  dj_beat_pack #(
      .LANES (LANES),
      .BEAT_W(OUT_DATA_W)
  ) u_pack (
      .clk_i       (clk_i),
      .test_en_i   (test_en_i),
      .rst_ni      (rst_n),
      .b_valid_i   (b_valid_q),
      .b_ready_o   (b_ready),
      .b_lo_i      (b_lo_q),
      .b_count_i   (b_count_q),
      .b_first_i   (b_first_q),
      .b_last_i    (b_last_q),
      .w_word_i    (rd_data[w_part_q]),
      .zero_beat_i (start_reject),
      .beat_valid_o(beat_valid),
      .beat_data_o (beat_data),
      .beat_last_o (beat_last),
      .beat_ready_i(m_out_ready_i),
      .idle_o      (pack_idle)
  );

  always_comb begin
    m_out_o        = '0;
    m_out_o.tvalid = beat_valid;
    m_out_o.tdata  = beat_data;
    m_out_o.tuser  = cpl_q;
    m_out_o.tlast  = beat_last;
  end

  // end of job
  assign last_xfer = beat_valid && m_out_ready_i && beat_last;
  assign list_pop = last_xfer;

  // Every post leaves a flop in the cycle after the last beat, because TREADY arrives too late
  // to reach the receiving units in the same cycle. The entry is taken from cpl_q, which holds
  // until the next start, and that comes no earlier than the cycle of the posts. The bank is
  // released exactly when the buffer is freed, so both share one flop.
  logic                hd_free_q;
  logic [HD_BUF_W-1:0] hd_free_buf_q;
  logic                stat_valid_q;
  logic [  SLOT_W-1:0] release_code_q;
  logic                release_bank_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hd_free_q      <= 1'b0;
      hd_free_buf_q  <= '0;
      cq_push_q      <= 1'b0;
      cq_late_q      <= 1'b0;
      stat_valid_q   <= 1'b0;
      release_code_q <= '0;
      release_bank_q <= 1'b0;
    end else begin
      hd_free_q    <= last_xfer && !list_head.job.reject;
      cq_push_q    <= last_xfer && list_head.job.cpl;
      cq_late_q    <= cq_push_q;
      stat_valid_q <= last_xfer;
      if (last_xfer) begin
        hd_free_buf_q  <= list_head.hd_buf;
        release_code_q <= list_head.job.code;
        release_bank_q <= list_head.job.bank;
      end
    end
  end

  assign hd_free_o = hd_free_q;
  assign hd_free_buf_o = hd_free_buf_q;
  assign cq_push_o = cq_push_q;
  assign cq_entry_o = cpl_q;
  assign stat_valid_o = stat_valid_q;
  assign stat_o = cpl_q;
  assign release_o = hd_free_q;
  assign release_code_o = release_code_q;
  assign release_bank_o = release_bank_q;

  // not idle while an admission is captured or the posts have not reached the queue and counters
  assign idle_o = (state_q == ST_IDLE) && !adm_held_q && !list_valid && !stat_valid_q && !cq_late_q;

`ifndef SYNTHESIS
  // buffers between the list push and free, and the one in the capture register
  logic [ BUFS-1:0] listed_q;
  logic [BUF_W-1:0] held_buf;
  logic             held_push;
  logic             held_owns;

  assign held_buf  = adm_q.hd_buf[BUF_W-1:0];
  assign held_push = adm_held_q && !adm_q.job.reject;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
    end else begin
      if (hd_free_o) begin
        listed_q[free_buf] <= 1'b0;
      end
      if (held_push) begin
        listed_q[held_buf] <= 1'b1;
      end
    end
  end

  assign held_owns = held_push && adm_q.hd_buf == done_i.hd_buf;

  // partitions whose write targets a buffer still open for results
  function automatic logic [PARTS-1:0] write_open();
    logic [PARTS-1:0] open;
    for (int unsigned part = 0; part < PARTS; part++) begin
      open[part] = (32'(hd_buf_i[part]) < BUFS) && (32'(hd_col_i[part]) < SLOTS)
          && !done_q[hd_buf_i[part][BUF_W-1:0]];
    end
    return open;
  endfunction

  initial begin
    assert (PARTS >= 2 && (PARTS & (PARTS - 1)) == 0);
    assert (NFIX_MAX == 2 ** $clog2(NFIX_MAX));
  end

  // an input taken while the stage still holds reset would be lost
  stage_inputs_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rst_n |-> !adm_valid_i && !done_valid_i && hd_we_i == '0);

  // the formatter breaks system calls inside properties
  // verilog_format: off
  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_out_o.tvalid && !m_out_ready_i |=> $stable(m_out_o));

  adm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      adm_valid_i && !adm_ready_o |=> adm_valid_i && $stable(adm_i));

  list_head_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      state_q != ST_IDLE |-> list_valid && $stable(list_head));
  // verilog_format: on

  adm_buf_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      adm_valid_i && !adm_i.job.reject |-> 32'(adm_i.hd_buf) < BUFS);

  held_buf_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n) held_push |-> 32'(adm_q.hd_buf) < BUFS);

  held_buf_unused :
  assert property (@(posedge clk_i) disable iff (!rst_n) held_push |-> !listed_q[held_buf]);

  capture_drains :
  assert property (@(posedge clk_i) disable iff (!rst_n) adm_held_q |-> list_ready);

  // verilog_format: off
  capture_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      adm_take |=> adm_held_q && adm_q == $past(adm_i) && !idle_o);
  // verilog_format: on

  list_pop_only_head :
  assert property (@(posedge clk_i) disable iff (!rst_n) list_pop |-> list_valid);

  list_not_over :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(list_count) + 32'(adm_held_q) <= LIST_DEPTH
      && (adm_ready_o == (32'(list_count) + 32'(adm_held_q) < LIST_DEPTH)));

  // a result may arrive while its admission still sits in the capture register
  result_for_listed :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      done_valid_i |-> 32'(done_i.hd_buf) < BUFS && (listed_q[done_buf] || held_owns)
          && !done_q[done_buf]);

  // verilog_format: off
  result_while_captured :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      done_valid_i && held_owns |=> listed_q[$past(done_buf)] && done_q[$past(done_buf)]);
  // verilog_format: on

  write_before_result :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      hd_we_i != '0 |-> (hd_we_i & ~write_open()) == '0);

  for (genvar part = 0; part < PARTS; part++) begin : g_wr_check
    // verilog_format: off
    read_after_last_write :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        rd_en[part] && wr_en_q[part]
        |-> wr_addr[part] < base_q || 32'(wr_addr[part]) >= 32'(base_q) + SLOTS);
    // verilog_format: on
  end

  read_only_done :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rd_en != '0 |-> !list_head.job.reject && done_q[head_buf] && listed_q[head_buf]);

  free_by_owner :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      hd_free_o |-> listed_q[free_buf] && done_q[free_buf]);

  cq_post_room :
  assert property (@(posedge clk_i) disable iff (!rst_n) cq_push_o |-> !cq_full_i);

  start_with_output_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) start |-> pack_idle);

  idle_pipeline_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      state_q == ST_IDLE |-> !b_valid_q && pack_idle);

  // verilog_format: off
  posts_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      last_xfer |=> stat_valid_o && hd_free_o == !$past(list_head.job.reject)
          && release_o == !$past(list_head.job.reject) && cq_push_o == $past(list_head.job.cpl)
          && hd_free_buf_o == $past(list_head.hd_buf) && cq_entry_o == $past(m_out_o.tuser));
  // verilog_format: on

  posts_only_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      hd_free_o || cq_push_o || stat_valid_o || release_o
      |-> state_q == ST_IDLE && $past(last_xfer));
`endif

endmodule
