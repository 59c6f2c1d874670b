module dj_fv_llrin
  import dj_pkg::*;
#(
    parameter int unsigned BUFS = 3,
    localparam int unsigned RECORD_W = $clog2(BUFS + 1),
    localparam int unsigned POINTER_W = (BUFS > 1) ? $clog2(BUFS) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      job_valid_i,
    input dj_job_t                   job_i,
    input logic                      job_ready_o,
    input logic                      frame_valid_o,
    input dj_frame_t                 frame_o,
    input logic                      frame_ready_i,
    input logic                      llr_free_i,
    input logic      [LLR_BUF_W-1:0] llr_free_buf_i,
    input logic      [LLR_BUF_W-1:0] buf_pick,
    input logic                      stage_a,
    input logic                      stage_b,
    input dj_job_t                   a_job,
    input dj_job_t                   b_job,
    input logic      [ BUFS-1:0][1:0] buf_state,
    input logic                      ctx_valid,
    input dj_job_t                   ctx_job,
    input logic      [LLR_BUF_W-1:0] ctx_buf,
    input logic      [ RECORD_W-1:0] record_count,
    input dj_frame_t                 records       [BUFS],
    input logic      [POINTER_W-1:0] record_rd
);

  localparam int unsigned HELD_W = $clog2(BUFS + 2);

  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_seq;
  assign pick = pick_seq;
`else
  always_ff @(posedge clk_i) pick <= 1'($urandom);
`endif

  // a frame opens when its job is taken, and leaves as a record to the scheduler
  logic              open;
  logic              alloc;
  logic              handoff;
  logic [HELD_W-1:0] loaded_q;

  assign open    = job_ready_o;
  assign alloc   = open && !job_i.reject;
  assign handoff = frame_valid_o && frame_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= loaded_q + HELD_W'(open) - HELD_W'(handoff);
    end
  end

  // buffers from allocation to free, and those the scheduler holds
  logic [BUFS-1:0] owned_q;
  logic [BUFS-1:0] handed_q;
  logic [BUFS-1:0] freed_q;
  logic            pick_free;
  logic            free_handed;

  assign pick_free   = 32'(buf_pick) < BUFS && !owned_q[buf_pick];
  assign free_handed = 32'(llr_free_buf_i) < BUFS && handed_q[llr_free_buf_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q  <= '0;
      handed_q <= '0;
      freed_q  <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
        if (llr_free_i && 32'(llr_free_buf_i) == buffer) begin
          owned_q[buffer]  <= 1'b0;
          handed_q[buffer] <= 1'b0;
          freed_q[buffer]  <= 1'b1;
        end
        if (handoff && !frame_o.job.reject && 32'(frame_o.llr_buf) == buffer) begin
          handed_q[buffer] <= 1'b1;
        end
        if (alloc && 32'(buf_pick) == buffer) begin
          owned_q[buffer] <= 1'b1;
        end
      end
    end
  end

  // one tracked frame from its opening to its record
  logic                    frame_q;
  logic    [   HELD_W-1:0] frame_ahead_q;
  dj_job_t                 frame_job_q;
  logic    [LLR_BUF_W-1:0] frame_buf_q;
  logic                    frame_leaves;

  assign frame_leaves = frame_q && handoff && frame_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= 1'b0;
      frame_ahead_q <= '0;
    end else if (open && pick && !frame_q) begin
      frame_q       <= 1'b1;
      frame_ahead_q <= loaded_q - HELD_W'(handoff);
    end else if (frame_leaves) begin
      frame_q <= 1'b0;
    end else if (frame_q) begin
      frame_ahead_q <= frame_ahead_q - HELD_W'(handoff);
    end
  end

  always_ff @(posedge clk_i) begin
    if (open && pick && !frame_q) begin
      frame_job_q <= job_i;
      frame_buf_q <= buf_pick;
    end
  end

  // the submission queue holds its head until it is taken
  logic    hold_q;
  dj_job_t held_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= job_valid_i && !job_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    held_job_q <= job_i;
  end

  // buffer states against ownership, and the frames loaded against the records and the context
  localparam logic [1:0] BUF_FREE = 2'd0;
  localparam logic [1:0] BUF_LOAD = 2'd1;
  localparam logic [1:0] BUF_HELD = 2'd2;

  logic staged_ok;
  logic states_ok;
  logic records_ok;
  logic tracked_ok;

  assign staged_ok = hold_q == stage_a && (!stage_a || a_job == held_job_q)
      && (!stage_b || (stage_a && b_job == held_job_q));

  always_comb begin
    states_ok = 1'b1;
    for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
      states_ok = states_ok && buf_state[buffer] != 2'd3
          && owned_q[buffer] == (buf_state[buffer] != BUF_FREE)
          && handed_q[buffer] == (buf_state[buffer] == BUF_HELD);
    end
  end

  function automatic logic loading(input logic [LLR_BUF_W-1:0] buffer);
    return 32'(buffer) < BUFS && buf_state[buffer] == BUF_LOAD;
  endfunction

  always_comb begin
    dj_frame_t entry;
    dj_frame_t other;
    other = '0;
    records_ok = 32'(loaded_q) == 32'(ctx_valid) + 32'(record_count)
        && (!ctx_valid || ctx_job.reject || loading(ctx_buf));
    for (int unsigned place = 0; place < BUFS; place++) begin
      entry = records[(32'(record_rd)+place)%BUFS];
      if (place < 32'(record_count) && !entry.job.reject) begin
        records_ok = records_ok && loading(entry.llr_buf)
            && (!ctx_valid || ctx_job.reject || entry.llr_buf != ctx_buf);
        for (int unsigned later = place + 1; later < BUFS; later++) begin
          other = records[(32'(record_rd)+later)%BUFS];
          if (later < 32'(record_count) && !other.job.reject) begin
            records_ok = records_ok && entry.llr_buf != other.llr_buf;
          end
        end
      end
    end
  end

  always_comb begin
    dj_frame_t entry;
    entry = records[(32'(record_rd)+32'(frame_ahead_q))%BUFS];
    if (!frame_q) begin
      tracked_ok = 1'b1;
    end else if (32'(frame_ahead_q) < 32'(record_count)) begin
      tracked_ok = entry.job == frame_job_q && (frame_job_q.reject || entry.llr_buf == frame_buf_q);
    end else begin
      tracked_ok = 32'(frame_ahead_q) == 32'(record_count) && ctx_valid && ctx_job == frame_job_q
          && (frame_job_q.reject || ctx_buf == frame_buf_q);
    end
  end

`ifdef FORMAL
  // the queue head is stable until taken, and dj_sched frees only a buffer it was handed
  job_head_stable :
  assume property (@(posedge clk_i) !rst_ni || !hold_q || (job_valid_i && job_i == held_job_q));
  free_only_handed :
  assume property (@(posedge clk_i) !rst_ni || !llr_free_i || free_handed);

  // exclusive ownership
  llrin_alloc_free_buffer :
  assert property (@(posedge clk_i) !rst_ni || !alloc || pick_free);
  llrin_record_in_order :
  assert property (@(posedge clk_i) !rst_ni || !frame_leaves
      || (frame_o.job == frame_job_q && (frame_job_q.reject || frame_o.llr_buf == frame_buf_q)));

  // induction invariants
  llrin_staged_head :
  assert property (@(posedge clk_i) !rst_ni || staged_ok);
  llrin_buffer_states :
  assert property (@(posedge clk_i) !rst_ni || states_ok);
  llrin_records_loaded :
  assert property (@(posedge clk_i) !rst_ni || records_ok);
  llrin_tracked_queued :
  assert property (@(posedge clk_i) !rst_ni || tracked_ok);

  llrin_all_held :
  cover property (@(posedge clk_i) rst_ni && frame_leaves && !frame_job_q.reject && owned_q == '1);
  llrin_buffer_reused :
  cover property (@(posedge clk_i) rst_ni && alloc && pick_free && freed_q[buf_pick]);
  llrin_reject_record :
  cover property (@(posedge clk_i) rst_ni && frame_leaves && frame_job_q.reject && loaded_q > 1);
  llrin_pool_full :
  cover property (@(posedge clk_i) rst_ni && owned_q == '1 && handed_q == '0
      && 32'(record_count) == BUFS && ctx_valid && ctx_job.reject);
`else
  job_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> job_valid_i && job_i == held_job_q);
  free_only_handed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_free_i |-> free_handed);

  llrin_alloc_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> pick_free);
  llrin_record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_leaves
      |-> frame_o.job == frame_job_q && (frame_job_q.reject || frame_o.llr_buf == frame_buf_q));

  llrin_staged_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_ok);
  llrin_buffer_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) states_ok);
  llrin_records_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_ok);
  llrin_tracked_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_ok);
`endif

endmodule
