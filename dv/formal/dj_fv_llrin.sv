module dj_fv_llrin
  import dj_pkg::*;
#(
    parameter int unsigned BUFS = 3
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
    input logic      [LLR_BUF_W-1:0] buf_pick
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

  llrin_all_held :
  cover property (@(posedge clk_i) rst_ni && frame_leaves && !frame_job_q.reject && owned_q == '1);
  llrin_buffer_reused :
  cover property (@(posedge clk_i) rst_ni && alloc && pick_free && freed_q[buf_pick]);
  llrin_reject_record :
  cover property (@(posedge clk_i) rst_ni && frame_leaves && frame_job_q.reject && loaded_q > 1);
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
`endif

endmodule
