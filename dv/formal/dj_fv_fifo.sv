module dj_fv_fifo #(
    parameter int unsigned DATA_W  = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned PTR_W   = 2,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_valid_i,
    input logic               push_ready_o,
    input logic [ DATA_W-1:0] push_data_i,
    input logic               pop_valid_o,
    input logic               pop_ready_i,
    input logic [ DATA_W-1:0] pop_data_o,
    input logic [COUNT_W-1:0] count_o,
    input logic [ DATA_W-1:0] entries_q   [DEPTH],
    input logic [  PTR_W-1:0] wr_ptr_q,
    input logic [  PTR_W-1:0] rd_ptr_q
);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held_q;
  logic               pick_first;
  logic               pick_second;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // the solver chooses the tracked pushes, simulation draws them
`ifdef FORMAL
  (* anyseq *)logic pick_first_seq;
  (* anyseq *)logic pick_second_seq;
  assign pick_first  = pick_first_seq;
  assign pick_second = pick_second_seq;
`else
  logic [1:0] draw_q;
  always_ff @(posedge clk_i) draw_q <= 2'($urandom);
  assign pick_first  = draw_q[0];
  assign pick_second = draw_q[1];
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // two tracked entries, the second pushed after the first
  logic               first_q;
  logic               second_q;
  logic [ DATA_W-1:0] first_data_q;
  logic [ DATA_W-1:0] second_data_q;
  logic [COUNT_W-1:0] first_ahead_q;
  logic [COUNT_W-1:0] second_ahead_q;
  logic [COUNT_W-1:0] first_waits_q;
  logic [COUNT_W-1:0] second_waits_q;
  logic               first_leaves;
  logic               second_leaves;
  logic               take_first;
  logic               take_second;
  logic [COUNT_W-1:0] ahead_now;

  assign first_leaves = first_q && pop && (first_ahead_q == '0);
  assign second_leaves = second_q && pop && (second_ahead_q == '0);
  assign take_first = push && pick_first && !first_q && !second_q;
  assign take_second = push && pick_second && first_q && !first_leaves && !second_q;
  assign ahead_now = held_q - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q        <= 1'b0;
      second_q       <= 1'b0;
      first_ahead_q  <= '0;
      second_ahead_q <= '0;
      first_waits_q  <= '0;
      second_waits_q <= '0;
    end else begin
      if (take_first) begin
        first_q       <= 1'b1;
        first_ahead_q <= ahead_now;
        first_waits_q <= '0;
      end else if (first_leaves) begin
        first_q <= 1'b0;
      end else if (first_q) begin
        first_ahead_q <= first_ahead_q - COUNT_W'(pop);
        first_waits_q <= first_waits_q + COUNT_W'(pop_ready_i);
      end

      if (take_second) begin
        second_q       <= 1'b1;
        second_ahead_q <= ahead_now;
        second_waits_q <= '0;
      end else if (second_leaves) begin
        second_q <= 1'b0;
      end else if (second_q) begin
        second_ahead_q <= second_ahead_q - COUNT_W'(pop);
        second_waits_q <= second_waits_q + COUNT_W'(pop_ready_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_first) begin
      first_data_q <= push_data_i;
    end
    if (take_second) begin
      second_data_q <= push_data_i;
    end
  end

  logic [PTR_W-1:0] first_slot;
  logic [PTR_W-1:0] second_slot;
  logic [PTR_W-1:0] write_slot;

  function automatic logic [PTR_W-1:0] slot_after(input logic [PTR_W-1:0] base,
                                                  input logic [COUNT_W-1:0] offset);
    logic [COUNT_W+PTR_W-1:0] sum;
    sum = (COUNT_W + PTR_W)'(base) + (COUNT_W + PTR_W)'(offset);
    return PTR_W'((sum >= (COUNT_W + PTR_W)'(DEPTH)) ? sum - (COUNT_W + PTR_W)'(DEPTH) : sum);
  endfunction

  assign first_slot  = slot_after(rd_ptr_q, first_ahead_q);
  assign second_slot = slot_after(rd_ptr_q, second_ahead_q);
  assign write_slot  = slot_after(rd_ptr_q, held_q);

`ifdef FORMAL
  // order, nothing lost or duplicated
  fifo_first_in_place :
  assert property (@(posedge clk_i) !rst_ni || !first_leaves || pop_data_o == first_data_q);
  fifo_second_in_place :
  assert property (@(posedge clk_i) !rst_ni || !second_leaves || pop_data_o == second_data_q);

  // flags against the transfers seen
  fifo_count :
  assert property (@(posedge clk_i) !rst_ni || count_o == held_q);
  fifo_ready :
  assert property (@(posedge clk_i) !rst_ni || push_ready_o == (32'(held_q) < DEPTH));
  fifo_valid :
  assert property (@(posedge clk_i) !rst_ni || pop_valid_o == (held_q != '0));

  // progress
  fifo_first_drains :
  assert property (@(posedge clk_i) !rst_ni || !first_q || 32'(first_waits_q) + 32'(first_ahead_q) < DEPTH);
  fifo_second_drains :
  assert property (@(posedge clk_i) !rst_ni || !second_q || 32'(second_waits_q) + 32'(second_ahead_q) < DEPTH);

  // induction invariants
  fifo_pointers :
  assert property (@(posedge clk_i) !rst_ni || (32'(rd_ptr_q) < DEPTH && wr_ptr_q == write_slot));
  fifo_first_stored :
  assert property (@(posedge clk_i) !rst_ni || !first_q
      || (first_ahead_q < held_q && entries_q[first_slot] == first_data_q));
  fifo_second_stored :
  assert property (@(posedge clk_i) !rst_ni || !second_q
      || ((!first_q || first_ahead_q < second_ahead_q) && second_ahead_q < held_q
          && entries_q[second_slot] == second_data_q));

  fifo_pair_out :
  cover property (@(posedge clk_i) rst_ni && second_leaves && second_data_q != first_data_q
      && 32'(held_q) == DEPTH);
  fifo_longest_wait :
  cover property (@(posedge clk_i) rst_ni && first_leaves && 32'(first_waits_q) == DEPTH - 1);
`else
  fifo_first_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_leaves |-> pop_data_o == first_data_q);
  fifo_second_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_leaves |-> pop_data_o == second_data_q);

  fifo_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == held_q);
  fifo_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (32'(held_q) < DEPTH));
  fifo_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (held_q != '0));

  fifo_first_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q |-> 32'(first_waits_q) + 32'(first_ahead_q) < DEPTH);
  fifo_second_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q |-> 32'(second_waits_q) + 32'(second_ahead_q) < DEPTH);

  fifo_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(rd_ptr_q) < DEPTH && wr_ptr_q == write_slot);
  fifo_first_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_q |-> first_ahead_q < held_q && entries_q[first_slot] == first_data_q);
  fifo_second_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_q |-> (!first_q || first_ahead_q < second_ahead_q) && second_ahead_q < held_q
      && entries_q[second_slot] == second_data_q);
`endif

endmodule
