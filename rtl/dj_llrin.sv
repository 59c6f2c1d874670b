module dj_llrin
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type llr_axis_t = dj_llr_axis_t,
    localparam int unsigned LLR_WORD_W = CFG.lanes * CFG.msg_w
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      test_en_i,
    input  llr_axis_t                                 s_llr_i,
    output logic                                      s_llr_ready_o,
    input  logic                                      job_valid_i,
    input  dj_job_t                                   job_i,
    output logic                                      job_ready_o,
    input  dj_code_t                                  code_i        [CFG.codes][2],
    output logic                                      frame_valid_o,
    output dj_frame_t                                 frame_o,
    input  logic                                      frame_ready_i,
    input  logic                                      llr_free_i,
    input  logic      [LLR_BUF_W-1:0]                 llr_free_buf_i,
    input  logic      [CFG.parts-1:0]                 llr_rd_en_i,
    input  logic      [LLR_BUF_W-1:0]                 llr_rd_buf_i,
    input  logic      [    COL_W-1:0]                 llr_rd_col_i,
    output logic      [CFG.parts-1:0][LLR_WORD_W-1:0] llr_rd_data_o,
    output logic                                      len_err_o,
    output logic                                      stray_err_o,
    output logic                                      idle_o
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned MSG_W = CFG.msg_w;
  localparam int unsigned BUFS = CFG.llr_bufs;
  localparam int unsigned SLOTS = dj_col_slots(CFG);
  localparam int unsigned DEPTH = BUFS * SLOTS;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PART_W = dj_clog2(PARTS);
  localparam int unsigned BEAT = LLR_BEAT_LLRS;
  localparam int unsigned AMOUNT_W = dj_clog2(BEAT + 1);
  localparam int unsigned TOTAL_W = NSHORT_W + 1;
  localparam int unsigned RECORD_W = $clog2(BUFS + 1);

  // RAM layout of the column slots of a buffer, with no extra region for a power of two
  localparam int unsigned LOW_W = $clog2(SLOTS + 1) - 1;
  localparam int unsigned EXTRA = SLOTS - (1 << LOW_W);
  localparam int unsigned EXTRA_W = dj_clog2(EXTRA);

  // a column takes up to LANES entries and a beat adds BEAT. Room for LANES - 1 entries plus
  // two beats keeps a beat coming every cycle whenever a column takes BEAT or more.
  localparam int unsigned CAP = LANES + 2 * BEAT;
  localparam int unsigned COUNT_W = dj_clog2(CAP + 1);
  localparam int unsigned APPEND_MAX = CAP - BEAT;
  localparam int unsigned TAKE_STEPS = dj_clog2(LANES + 1);
  localparam int unsigned BASE_STEPS = dj_clog2(APPEND_MAX + 1);
  localparam int unsigned MSG_MAX = dj_msg_max(CFG);

  typedef logic signed [MSG_W-1:0] msg_t;
  typedef msg_t [BEAT-1:0] beat_t;
  typedef msg_t [CAP-1:0] gear_t;
  typedef msg_t [LANES-1:0] word_t;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_DATA,
    STREAM_DROP
  } stream_e;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_LOAD,
    BUF_HELD
  } buf_e;

  typedef struct packed {
    logic [Z_W-1:0] sh;
    logic [Z_W-1:0] need;
    logic [Z_W-1:0] top;
    logic           last;
  } column_t;

  function automatic msg_t requantize(input logic signed [LLR_IN_W-1:0] llr,
                                      input logic [QSHIFT_W-1:0] shift);
    logic signed [LLR_IN_W:0] rounded;
    logic signed [LLR_IN_W:0] scaled;
    rounded = (LLR_IN_W + 1)'(llr);
    if (shift != '0) begin
      rounded = rounded + ((LLR_IN_W + 1)'(1) <<< (shift - 1'b1));
    end
    scaled = rounded >>> shift;
    if (scaled > $signed((LLR_IN_W + 1)'(MSG_MAX))) begin
      return msg_t'(MSG_MAX);
    end else if (scaled < -$signed((LLR_IN_W + 1)'(MSG_MAX))) begin
      return -msg_t'(MSG_MAX);
    end
    return scaled[MSG_W-1:0];
  endfunction

  // shortened lanes, entries taken and lane limit of a block column
  function automatic column_t column_shape(
      input logic [NB_W-1:0] col, input logic [NSHORT_W-1:0] short_left, input logic [Z_W-1:0] z,
      input logic [Z_W-1:0] zq, input logic [NB_W-1:0] kb, input logic [NB_W-1:0] nb);
    column_t shape;
    logic    info;
    info     = (col < kb);
    shape.sh = '0;
    if (info) begin
      shape.sh = (short_left >= NSHORT_W'(zq)) ? zq : Z_W'(short_left);
    end
    shape.need = info ? zq - shape.sh : z;
    shape.top  = info ? zq : z;
    shape.last = (col == nb - 1'b1);
    return shape;
  endfunction

  // head job, staged in two steps
  // the intake reads only the size, shortening, puncturing and shift fields of a code
  /* verilator lint_off UNUSEDSIGNAL */
  dj_code_t                  head_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      stage_a_q;
  dj_job_t                   a_job_q;
  logic      [      Z_W-1:0] a_z_q;
  logic      [      Z_W-1:0] a_zq_q;
  logic      [ NPUNCT_W-1:0] a_q_q;
  logic      [     NB_W-1:0] a_nb_q;
  logic      [     NB_W-1:0] a_kb_q;
  logic      [ NSHORT_W-1:0] a_short_q;
  logic      [ QSHIFT_W-1:0] a_shift_q;
  logic                      stage_b_q;
  dj_job_t                   b_job_q;
  logic      [      Z_W-1:0] b_z_q;
  logic      [      Z_W-1:0] b_zq_q;
  logic      [     NB_W-1:0] b_nb_q;
  logic      [     NB_W-1:0] b_kb_q;
  logic      [ NSHORT_W-1:0] b_short_q;
  logic      [ QSHIFT_W-1:0] b_shift_q;
  logic      [  TOTAL_W-1:0] b_total_q;

  // frame context
  logic                      ctx_valid_q;
  dj_job_t                   ctx_job_q;
  logic      [LLR_BUF_W-1:0] ctx_buf_q;
  logic      [LLR_BUF_W-1:0] ctx_ram_buf_q;
  logic      [      Z_W-1:0] ctx_z_q;
  logic      [      Z_W-1:0] ctx_zq_q;
  logic      [     NB_W-1:0] ctx_nb_q;
  logic      [     NB_W-1:0] ctx_kb_q;
  logic      [ QSHIFT_W-1:0] ctx_shift_q;
  logic                      ctx_short_q;
  logic                      ctx_long_q;
  logic                      ctx_closed_q;
  logic                      ctx_words_done_q;

  // stream side
  stream_e                   stream_q;
  logic      [  TOTAL_W-1:0] remaining_q;
  logic                      beat;
  logic                      open;
  logic                      stray;
  logic                      data_beat;
  logic                      closing;
  logic                      can_open;
  logic      [  TOTAL_W-1:0] remain;
  logic                      last_data;
  logic      [ AMOUNT_W-1:0] amount;
  logic                      short_set;
  logic                      long_set;
  logic      [ QSHIFT_W-1:0] shift;
  beat_t                     beat_requant;

  // requantized beat
  logic                      beat_valid_q;
  logic      [ AMOUNT_W-1:0] beat_amount_q;
  logic                      beat_last_q;
  logic                      beat_clk;
  beat_t                     beat_q;

  // gearbox, with the moves of each cycle decided in the cycle before
  logic      [  COUNT_W-1:0] count_q;
  logic                      data_done_q;
  logic                      pop_q;
  logic                      append_q;
  logic      [      Z_W-1:0] take_q;
  logic      [  COUNT_W-1:0] base_q;
  logic      [  COUNT_W-1:0] count_next;
  logic                      data_done_next;
  logic                      beat_valid_next;
  logic                      col_valid_next;
  logic      [      Z_W-1:0] need_next;
  logic                      enough_next;
  logic                      pop_next;
  logic                      append_next;
  gear_t                     shifted;
  gear_t                     placed;
  gear_t                     gear_next;
  logic                      gear_clk;
  gear_t                     gear_q;

  // column walker, one column ahead of the gearbox
  logic      [     NB_W-1:0] walk_col_q;
  logic      [ NSHORT_W-1:0] short_left_q;
  column_t                   walk_q;
  logic                      walk_pending;
  logic                      col_load;
  logic      [     NB_W-1:0] next_col;
  logic      [ NSHORT_W-1:0] next_short_left;
  logic                      col_valid_q;
  logic      [     NB_W-1:0] col_index_q;
  logic      [      Z_W-1:0] col_sh_q;
  logic      [      Z_W-1:0] col_need_q;
  logic      [      Z_W-1:0] col_end_q;
  logic                      col_last_q;

  // word placement
  word_t                     window;
  logic      [    LANES-1:0] window_valid;
  word_t                     lifted;
  logic      [    LANES-1:0] lifted_valid;
  word_t                     word;
  logic      [   PART_W-1:0] word_part;
  logic      [   ADDR_W-1:0] word_addr;

  // write stage beside the RAMs
  logic      [    PARTS-1:0] write_q;
  logic                      write_last_q;
  logic      [   ADDR_W-1:0] read_addr;

  // buffers and records
  buf_e                      buf_state_q      [BUFS];
  logic                      buf_avail;
  logic      [LLR_BUF_W-1:0] buf_pick;
  logic                      complete;
  dj_frame_t                 record;
  logic                      record_ready;
  // the scheduler needs only the head record, so the count is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ RECORD_W-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      handoff;
  logic                      len_err_q;
  logic                      stray_err_q;

  // head job staging
  // The head's parameters and frame length are registered over two cycles before TREADY can
  // rise, which keeps the table mux and the multiplies off the handshake path.
  assign head_code = code_i[job_i.code][job_i.bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_a_q <= 1'b0;
      stage_b_q <= 1'b0;
    end else if (job_ready_o) begin
      stage_a_q <= 1'b0;
      stage_b_q <= 1'b0;
    end else begin
      if (job_valid_i) begin
        stage_a_q <= 1'b1;
      end
      if (stage_a_q) begin
        stage_b_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && !stage_a_q) begin
      a_job_q   <= job_i;
      a_z_q     <= head_code.z;
      a_zq_q    <= head_code.z - Z_W'(head_code.n_punct);
      a_q_q     <= head_code.n_punct;
      a_nb_q    <= head_code.nb;
      a_kb_q    <= head_code.nb - NB_W'(head_code.mb);
      a_short_q <= head_code.n_short;
      a_shift_q <= head_code.llr_shift;
    end
    if (stage_a_q && !stage_b_q) begin
      b_job_q <= a_job_q;
      b_z_q <= a_z_q;
      b_zq_q <= a_zq_q;
      b_nb_q <= a_nb_q;
      b_kb_q <= a_kb_q;
      b_short_q <= a_short_q;
      b_shift_q <= a_shift_q;
      b_total_q <= TOTAL_W'(a_nb_q) * TOTAL_W'(a_z_q) - TOTAL_W'(a_q_q) * TOTAL_W'(a_kb_q)
          - TOTAL_W'(a_short_q);
    end
  end

  // stream handshake
  assign can_open = stage_b_q && !ctx_valid_q && (b_job_q.reject || buf_avail);

  always_comb begin
    unique case (stream_q)
      STREAM_IDLE: s_llr_ready_o = can_open;
      STREAM_DATA: s_llr_ready_o = !beat_valid_q || append_q;
      STREAM_DROP: s_llr_ready_o = 1'b1;
      default:     s_llr_ready_o = 1'b0;
    endcase
  end

  assign beat        = s_llr_i.tvalid && s_llr_ready_o;
  assign open        = beat && (stream_q == STREAM_IDLE) && s_llr_i.tuser;
  assign stray       = beat && (stream_q == STREAM_IDLE) && !s_llr_i.tuser;
  assign data_beat   = (open && !b_job_q.reject) || (beat && (stream_q == STREAM_DATA));
  assign closing     = (open || (beat && (stream_q != STREAM_IDLE))) && s_llr_i.tlast;
  assign job_ready_o = open;

  assign remain      = (stream_q == STREAM_IDLE) ? b_total_q : remaining_q;
  assign last_data   = (remain <= TOTAL_W'(BEAT));
  assign amount      = last_data ? AMOUNT_W'(remain) : AMOUNT_W'(BEAT);
  assign short_set   = data_beat && s_llr_i.tlast && !last_data;
  assign long_set    = data_beat && last_data && !s_llr_i.tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q    <= STREAM_IDLE;
      remaining_q <= '0;
    end else begin
      if (data_beat) begin
        remaining_q <= remain - TOTAL_W'(amount);
      end
      if (closing) begin
        stream_q <= STREAM_IDLE;
      end else if (open && b_job_q.reject) begin
        stream_q <= STREAM_DROP;
      end else if (data_beat) begin
        stream_q <= last_data ? STREAM_DROP : STREAM_DATA;
      end
    end
  end

  // requantization
  // the opening beat is requantized with the staged shift, so the data path never waits on TVALID
  assign shift = (stream_q == STREAM_IDLE) ? b_shift_q : ctx_shift_q;

  always_comb begin
    for (int lane = 0; lane < BEAT; lane++) begin
      beat_requant[lane] = requantize(s_llr_i.tdata[lane*LLR_IN_W+:LLR_IN_W], shift);
    end
  end

  dj_clkgate #(
      .BITS(BEAT * MSG_W)
  ) u_beat_gate (
      .clk_i    (clk_i),
      .en_i     (data_beat),
      .test_en_i(test_en_i),
      .clk_o    (beat_clk)
  );

  always_ff @(posedge beat_clk) begin
    beat_q <= beat_requant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_amount_q <= '0;
      beat_last_q   <= 1'b0;
    end else begin
      if (data_beat) begin
        beat_valid_q  <= 1'b1;
        beat_amount_q <= amount;
        beat_last_q   <= last_data || s_llr_i.tlast;
      end else if (append_q) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  // gearbox: pop one column from the head, append one beat behind what is left
  // The pop, take, base and append of the next cycle are decided from the next register values
  // and registered, so that the shifts and the placement start from flops. With the compare
  // and subtract in the same cycle as the shifts the gearbox missed setup by 1.857 ns in layout.
  assign count_next = base_q + (append_q ? COUNT_W'(beat_amount_q) : '0);
  assign beat_valid_next = data_beat || (beat_valid_q && !append_q);
  assign col_valid_next = col_load || (col_valid_q && !pop_q);
  assign need_next = col_load ? walk_q.need : col_need_q;

  always_comb begin
    data_done_next = data_done_q;
    if (open) begin
      data_done_next = 1'b0;
    end else if (append_q && beat_last_q) begin
      data_done_next = 1'b1;
    end
  end

  assign enough_next = (count_next >= COUNT_W'(need_next));
  assign pop_next = col_valid_next && (enough_next || data_done_next);
  assign append_next = beat_valid_next && (count_next <= COUNT_W'(APPEND_MAX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      data_done_q <= 1'b0;
      pop_q       <= 1'b0;
      append_q    <= 1'b0;
      take_q      <= '0;
      base_q      <= '0;
    end else begin
      count_q     <= count_next;
      data_done_q <= data_done_next;
      pop_q       <= pop_next;
      append_q    <= append_next;
      take_q      <= pop_next ? need_next : '0;
      if (!pop_next) begin
        base_q <= count_next;
      end else if (enough_next) begin
        base_q <= count_next - COUNT_W'(need_next);
      end else begin
        base_q <= '0;
      end
    end
  end

  always_comb begin
    shifted          = gear_q;
    placed           = '0;
    placed[BEAT-1:0] = beat_q;
    for (int step = 0; step < TAKE_STEPS; step++) begin
      if (take_q[step]) begin
        shifted = shifted >> ((1 << step) * MSG_W);
      end
    end
    for (int step = 0; step < BASE_STEPS; step++) begin
      if (base_q[step]) begin
        placed = placed << ((1 << step) * MSG_W);
      end
    end
    for (int entry = 0; entry < CAP; entry++) begin
      gear_next[entry] = (append_q && (COUNT_W'(entry) >= base_q)) ? placed[entry] : shifted[entry];
    end
  end

  dj_clkgate #(
      .BITS(CAP * MSG_W)
  ) u_gear_gate (
      .clk_i    (clk_i),
      .en_i     (append_q || pop_q),
      .test_en_i(test_en_i),
      .clk_o    (gear_clk)
  );

  always_ff @(posedge gear_clk) begin
    gear_q <= gear_next;
  end

  // column walker
  // The walker holds the shape of the column it loads next, so the need of a loaded column
  // comes from a flop.
  assign walk_pending = ctx_valid_q && !ctx_job_q.reject && (walk_col_q < ctx_nb_q);
  assign col_load = walk_pending && (!col_valid_q || pop_q);
  assign next_col = walk_col_q + 1'b1;
  assign next_short_left = short_left_q - NSHORT_W'(walk_q.sh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_col_q   <= '0;
      short_left_q <= '0;
      walk_q       <= '0;
      col_valid_q  <= 1'b0;
      col_index_q  <= '0;
      col_sh_q     <= '0;
      col_need_q   <= '0;
      col_end_q    <= '0;
      col_last_q   <= 1'b0;
    end else begin
      if (open) begin
        walk_col_q   <= '0;
        short_left_q <= b_short_q;
        walk_q       <= column_shape('0, b_short_q, b_z_q, b_zq_q, b_kb_q, b_nb_q);
      end else if (col_load) begin
        walk_col_q <= next_col;
        short_left_q <= next_short_left;
        walk_q <= column_shape(next_col, next_short_left, ctx_z_q, ctx_zq_q, ctx_kb_q, ctx_nb_q);
      end
      col_valid_q <= col_valid_next;
      if (col_load) begin
        col_index_q <= walk_col_q;
        col_sh_q    <= walk_q.sh;
        col_need_q  <= walk_q.need;
        col_end_q   <= walk_q.top;
        col_last_q  <= walk_q.last;
      end
    end
  end

  // word placement: lift the head entries above the shortened lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane]       = gear_q[lane];
      window_valid[lane] = (COUNT_W'(lane) < count_q);
    end
    lifted       = window;
    lifted_valid = window_valid;
    for (int step = 0; step < TAKE_STEPS; step++) begin
      if (col_sh_q[step]) begin
        lifted       = lifted << ((1 << step) * MSG_W);
        lifted_valid = lifted_valid << (1 << step);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (Z_W'(lane) < col_sh_q) begin
        word[lane] = msg_t'(MSG_MAX);
      end else if ((Z_W'(lane) < col_end_q) && lifted_valid[lane]) begin
        word[lane] = lifted[lane];
      end else begin
        word[lane] = '0;
      end
    end
  end

  // The read address must reach the macros in the issue cycle, so it is a bit multiplex and
  // not buffer times SLOTS plus slot. Slots below 2^LOW_W sit at {buffer, slot}, and the
  // rest of every buffer sits in the range of the unused buffer number BUFS.
  function automatic logic [ADDR_W-1:0] llr_addr(input logic [LLR_BUF_W-1:0] buffer,
                                                 input logic [COL_W-1:0] slot);
    if (EXTRA > 0 && slot[LOW_W]) begin
      return ADDR_W'(BUFS << LOW_W) | (ADDR_W'(buffer) << EXTRA_W) | ADDR_W'(slot[EXTRA_W-1:0]);
    end
    return ADDR_W'({buffer, slot[LOW_W-1:0]});
  endfunction

  assign word_part = col_index_q[PART_W-1:0];
  assign word_addr = llr_addr(ctx_ram_buf_q, COL_W'(col_index_q >> PART_W));
  assign read_addr = llr_addr(llr_rd_buf_i, llr_rd_col_i);

  // write stage
  // The placed word and its address are registered once more at each RAM, because the RAMs
  // stand in columns along the side edges, away from the gearbox. The record of a frame waits
  // for the write of its last column, so the scheduler never reads a column before it lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      write_last_q <= 1'b0;
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        write_q[part] <= pop_q && (word_part == PART_W'(part));
      end
      write_last_q <= pop_q && col_last_q;
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_ram
    logic               word_clk;
    word_t              word_q;
    logic  [ADDR_W-1:0] addr_q;

    dj_clkgate #(
        .BITS(LLR_WORD_W + ADDR_W)
    ) u_word_gate (
        .clk_i    (clk_i),
        .en_i     (pop_q && (word_part == PART_W'(part))),
        .test_en_i(test_en_i),
        .clk_o    (word_clk)
    );

    always_ff @(posedge word_clk) begin
      word_q <= word;
      addr_q <= word_addr;
    end

    dj_ram_1r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (LLR_WORD_W),
        .WRITE_MASK(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (llr_rd_en_i[part]),
        .raddr_i(read_addr),
        .rdata_o(llr_rd_data_o[part]),
        .we_i   (write_q[part]),
        .waddr_i(addr_q),
        .wdata_i(word_q),
        .wmask_i('1)
    );
  end

  // buffer pool
  always_comb begin
    buf_avail = 1'b0;
    buf_pick  = '0;
    for (int index = BUFS - 1; index >= 0; index--) begin
      if (buf_state_q[index] == BUF_FREE) begin
        buf_avail = 1'b1;
        buf_pick  = LLR_BUF_W'(index);
      end
    end
  end

  assign handoff = frame_valid_o && frame_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < BUFS; index++) begin
        buf_state_q[index] <= BUF_FREE;
      end
    end else begin
      for (int index = 0; index < BUFS; index++) begin
        if (open && !b_job_q.reject && (buf_pick == LLR_BUF_W'(index))) begin
          buf_state_q[index] <= BUF_LOAD;
        end else if (handoff && !frame_o.job.reject && (frame_o.llr_buf == LLR_BUF_W'(index))) begin
          buf_state_q[index] <= BUF_HELD;
        end else if (llr_free_i && (llr_free_buf_i == LLR_BUF_W'(index))) begin
          buf_state_q[index] <= BUF_FREE;
        end
      end
    end
  end

  // frame context
  assign complete = ctx_valid_q && ctx_closed_q
      && (ctx_job_q.reject || ctx_words_done_q || write_last_q)
      && record_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q      <= 1'b0;
      ctx_job_q        <= '0;
      ctx_buf_q        <= '0;
      ctx_ram_buf_q    <= '0;
      ctx_z_q          <= '0;
      ctx_zq_q         <= '0;
      ctx_nb_q         <= '0;
      ctx_kb_q         <= '0;
      ctx_shift_q      <= '0;
      ctx_short_q      <= 1'b0;
      ctx_long_q       <= 1'b0;
      ctx_closed_q     <= 1'b0;
      ctx_words_done_q <= 1'b0;
    end else begin
      if (open) begin
        ctx_valid_q      <= 1'b1;
        ctx_job_q        <= b_job_q;
        ctx_buf_q        <= b_job_q.reject ? '0 : buf_pick;
        ctx_ram_buf_q    <= buf_pick;
        ctx_z_q          <= b_z_q;
        ctx_zq_q         <= b_zq_q;
        ctx_nb_q         <= b_nb_q;
        ctx_kb_q         <= b_kb_q;
        ctx_shift_q      <= b_shift_q;
        ctx_short_q      <= 1'b0;
        ctx_long_q       <= 1'b0;
        ctx_closed_q     <= 1'b0;
        ctx_words_done_q <= 1'b0;
      end else if (complete) begin
        ctx_valid_q <= 1'b0;
      end
      if (short_set) begin
        ctx_short_q <= 1'b1;
      end
      if (long_set) begin
        ctx_long_q <= 1'b1;
      end
      if (closing) begin
        ctx_closed_q <= 1'b1;
      end
      if (write_last_q) begin
        ctx_words_done_q <= 1'b1;
      end
    end
  end

  // Records queue up to one per buffer. A single record register would hold a loaded frame back
  // while the head waits for admission, and the next frame could then not open into a free buffer.
  assign record = '{
          job: ctx_job_q,
          llr_buf: ctx_buf_q,
          short_frame: ctx_short_q,
          long_frame: ctx_long_q
      };

  dj_fifo #(
      .data_t(dj_frame_t),
      .DEPTH (BUFS)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(complete),
      .push_ready_o(record_ready),
      .push_data_i (record),
      .pop_valid_o (frame_valid_o),
      .pop_ready_i (frame_ready_i),
      .pop_data_o  (frame_o),
      .count_o     (record_count)
  );

  // error events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_err_q   <= 1'b0;
      stray_err_q <= 1'b0;
    end else begin
      len_err_q   <= short_set || long_set;
      stray_err_q <= stray;
    end
  end

  assign len_err_o   = len_err_q;
  assign stray_err_o = stray_err_q;
  assign idle_o      = !ctx_valid_q && !frame_valid_o;

`ifndef SYNTHESIS
  initial begin
    assert (BUFS < (1 << LLR_BUF_W) && (EXTRA == 0 || (BUFS << EXTRA_W) <= (1 << LOW_W)));
    assert ((BUFS << LOW_W) + ((EXTRA == 0) ? 0 : ((BUFS - 1) << EXTRA_W) + EXTRA) <= DEPTH);
  end

  logic [NB_W:0] words_q;
  logic [1:0] open_jobs_q;
  column_t walk_expected;

  assign walk_expected = column_shape(
      walk_col_q, short_left_q, ctx_z_q, ctx_zq_q, ctx_kb_q, ctx_nb_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q     <= '0;
      open_jobs_q <= '0;
    end else begin
      if (open) begin
        words_q <= '0;
      end else if (|write_q) begin
        words_q <= words_q + 1'b1;
      end
      open_jobs_q <= open_jobs_q + 2'(open) - 2'(complete);
    end
  end

  // verilog_format: off
  source_holds_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_llr_i.tvalid && !s_llr_ready_o |=> $stable(s_llr_i));

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_o && !frame_ready_i |=> $stable({frame_valid_o, frame_o}));

  job_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> $stable({job_valid_i, job_i}));
  // verilog_format: on

  job_taken_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ready_o |-> job_valid_i);

  staged_job_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_b_q |-> b_job_q == job_i);

  staged_code_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_a_q && !a_job_q.reject |-> a_z_q == head_code.z && a_nb_q == head_code.nb
      && a_short_q == head_code.n_short && a_shift_q == head_code.llr_shift);

  one_record_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_jobs_q == 2'(ctx_valid_q));

  open_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open |-> !ctx_valid_q && !beat_valid_q && count_q == '0 && !col_valid_q && !pop_q
      && !append_q && write_q == '0);

  alloc_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open && !b_job_q.reject |-> buf_state_q[buf_pick] == BUF_FREE);

  write_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |write_q |-> ctx_valid_q && !ctx_job_q.reject && buf_state_q[ctx_buf_q] == BUF_LOAD);

  read_held_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |llr_rd_en_i |-> buf_state_q[llr_rd_buf_i] == BUF_HELD
      || (handoff && frame_o.llr_buf == llr_rd_buf_i));

  free_held_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_free_i |-> buf_state_q[llr_free_buf_i] == BUF_HELD);

  word_count_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && !ctx_job_q.reject |-> words_q + (NB_W + 1)'(|write_q) == (NB_W + 1)'(ctx_nb_q));

  one_write_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_q));

  record_after_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && !ctx_job_q.reject |-> !pop_q && !col_valid_q
      && (ctx_words_done_q || (write_last_q && |write_q)));

  read_not_being_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |llr_rd_en_i && |write_q |-> ctx_ram_buf_q != llr_rd_buf_i);

  gearbox_empty_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && !ctx_job_q.reject |-> count_next == '0 && !beat_valid_q);

  gearbox_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= COUNT_W'(CAP));

  // the moves registered a cycle ahead against the registers they were decided for
  pop_decided_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_q == (col_valid_q && ((count_q >= COUNT_W'(col_need_q)) || data_done_q))
      && take_q == (pop_q ? col_need_q : '0));

  base_decided_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_q == (!pop_q ? count_q : (count_q >= COUNT_W'(col_need_q))
      ? count_q - COUNT_W'(col_need_q) : '0));

  append_decided_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_q == (beat_valid_q && (count_q <= COUNT_W'(APPEND_MAX))));

  walker_shape_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_pending |-> walk_q == walk_expected);

  quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o && !job_valid_i |-> !data_beat && !append_q && !pop_q && write_q == '0);

  not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_llr_ready_o && !frame_valid_o && !job_ready_o);
`endif

endmodule
