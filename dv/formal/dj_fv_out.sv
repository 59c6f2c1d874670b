module dj_fv_out
  import dj_pkg::*;
#(
    parameter int unsigned BUFS = 4,
    localparam int unsigned LIST_COUNT_W = $clog2(2 * BUFS + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          adm_valid_i,
    input dj_adm_t                       adm_i,
    input logic                          adm_ready_o,
    input logic                          done_valid_i,
    input dj_done_t                      done_i,
    input logic                          out_valid,
    input logic                          out_last,
    input dj_cpl_t                       out_user,
    input logic                          m_out_ready_i,
    input logic                          hd_free_o,
    input logic     [      HD_BUF_W-1:0] hd_free_buf_o,
    input logic                          cq_push_o,
    input dj_cpl_t                       cq_entry_o,
    input logic                          release_o,
    input logic     [        SLOT_W-1:0] release_code_o,
    input logic                          release_bank_o,
    input logic     [          BUFS-1:0] done_q,
    input logic                          capture_held,
    input dj_adm_t                       capture_entry,
    input logic     [  LIST_COUNT_W-1:0] list_count,
    input dj_adm_t                       list_entries  [2*BUFS],
    input logic     [$clog2(2*BUFS)-1:0] list_rd
);

  localparam int unsigned LIST_DEPTH = 2 * BUFS;
  localparam int unsigned HELD_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned INDEX_W = (BUFS > 1) ? $clog2(BUFS) : 1;

  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_seq;
  assign pick = pick_seq;
`else
  always_ff @(posedge clk_i) pick <= 1'($urandom);
`endif

  logic              admit;
  logic              job_end;
  logic [HELD_W-1:0] held_q;

  assign admit   = adm_valid_i && adm_ready_o;
  assign job_end = out_valid && m_out_ready_i && out_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(admit) - HELD_W'(job_end);
    end
  end

  // buffers between admission and free, and those whose result is in
  logic [BUFS-1:0] listed_q;
  logic [BUFS-1:0] result_q;
  logic            adm_in_range;
  logic            done_in_range;
  logic            free_in_range;

  assign adm_in_range  = 32'(adm_i.hd_buf) < BUFS;
  assign done_in_range = 32'(done_i.hd_buf) < BUFS;
  assign free_in_range = 32'(hd_free_buf_o) < BUFS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
      result_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
        if (hd_free_o && 32'(hd_free_buf_o) == buffer) begin
          listed_q[buffer] <= 1'b0;
          result_q[buffer] <= 1'b0;
        end
        if (admit && !adm_i.job.reject && 32'(adm_i.hd_buf) == buffer) begin
          listed_q[buffer] <= 1'b1;
        end
        if (done_valid_i && 32'(done_i.hd_buf) == buffer) begin
          result_q[buffer] <= 1'b1;
        end
      end
    end
  end

  // one tracked job, from admission to its last beat
  logic                 job_q;
  dj_adm_t              job_want_q;
  logic    [HELD_W-1:0] job_ahead_q;
  logic                 job_result_q;
  logic                 job_early_q;
  logic                 job_beats_q;
  logic                 job_fresh_q;
  logic                 job_captured_q;
  logic                 job_head;
  logic                 job_leaves;
  logic                 job_freed;

  assign job_head = job_q && job_ahead_q == '0;
  assign job_leaves = job_head && job_end;
  assign job_freed  = job_q && !job_want_q.job.reject && hd_free_o
      && hd_free_buf_o == job_want_q.hd_buf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q          <= 1'b0;
      job_ahead_q    <= '0;
      job_result_q   <= 1'b0;
      job_early_q    <= 1'b0;
      job_beats_q    <= 1'b0;
      job_fresh_q    <= 1'b0;
      job_captured_q <= 1'b0;
    end else begin
      job_fresh_q <= admit && pick && !job_q;
      if (admit && pick && !job_q) begin
        job_q          <= 1'b1;
        job_ahead_q    <= held_q - HELD_W'(job_end);
        job_result_q   <= 1'b0;
        job_early_q    <= 1'b0;
        job_beats_q    <= 1'b0;
        job_captured_q <= 1'b0;
      end else if (job_leaves) begin
        job_q <= 1'b0;
      end else if (job_q) begin
        job_ahead_q <= job_ahead_q - HELD_W'(job_end);
        if (done_valid_i && !job_want_q.job.reject && done_i.hd_buf == job_want_q.hd_buf) begin
          job_result_q   <= 1'b1;
          job_early_q    <= job_ahead_q != '0;
          job_captured_q <= job_fresh_q;
        end
        if (job_head && out_valid && m_out_ready_i) begin
          job_beats_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit && pick && !job_q) begin
      job_want_q <= adm_i;
    end
  end

  // the job that ended in the previous cycle, whose posts leave now
  logic    end_q;
  logic    job_left_q;
  dj_adm_t end_head_q;
  dj_cpl_t end_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q      <= 1'b0;
      job_left_q <= 1'b0;
    end else begin
      end_q      <= job_end;
      job_left_q <= job_leaves;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_end) begin
      end_head_q <= list_entries[list_rd];
      end_user_q <= out_user;
    end
  end

  // The admission order runs through the list from its read pointer and ends in the capture
  // register, whose entry is the last one when held.
  function automatic dj_adm_t entry_at(input int unsigned place);
    if (place < 32'(list_count)) begin
      return list_entries[(32'(list_rd)+place)%LIST_DEPTH];
    end
    return capture_entry;
  endfunction

  // listed jobs against the buffers held
  logic entries_ok;

  always_comb begin
    dj_adm_t entry;
    dj_adm_t other;
    entries_ok = 1'b1;
    for (int unsigned place = 0; place < LIST_DEPTH; place++) begin
      entry = entry_at(place);
      if (place < 32'(held_q)) begin
        if (!entry.job.reject) begin
          entries_ok = entries_ok && 32'(entry.hd_buf) < BUFS && listed_q[INDEX_W'(entry.hd_buf)];
        end
        if (job_q && place == 32'(job_ahead_q)) begin
          entries_ok = entries_ok && entry == job_want_q;
        end
      end
      for (int unsigned later = place + 1; later < LIST_DEPTH; later++) begin
        other = entry_at(later);
        if (later < 32'(held_q) && !entry.job.reject && !other.job.reject) begin
          entries_ok = entries_ok && entry.hd_buf != other.hd_buf;
        end
      end
    end
  end

`ifdef FORMAL
  // dj_sched admits a decodable frame into a free buffer and returns one result per buffer
  adm_into_free_buffer :
  assume property (@(posedge clk_i) !rst_ni || !adm_valid_i || adm_i.job.reject
      || (adm_in_range && !listed_q[INDEX_W'(adm_i.hd_buf)]));
  result_for_listed :
  assume property (@(posedge clk_i) !rst_ni || !done_valid_i
      || (done_in_range && listed_q[INDEX_W'(done_i.hd_buf)] && !result_q[INDEX_W'(done_i.hd_buf)]));

  // order
  out_beat_of_head :
  assert property (@(posedge clk_i) !rst_ni || !job_head || !out_valid
      || (out_user.tag == job_want_q.job.tag && out_user.reject == job_want_q.job.reject));
  out_after_result :
  assert property (@(posedge clk_i) !rst_ni || !job_head || !out_valid || job_want_q.job.reject
      || job_result_q);

  // buffer freed, bank released and entry posted once, in the cycle after the last beat
  out_free_after_end :
  assert property (@(posedge clk_i) !rst_ni || !job_freed);
  out_end_frees :
  assert property (@(posedge clk_i) !rst_ni || !job_left_q
      || (hd_free_o == !job_want_q.job.reject
          && (job_want_q.job.reject || hd_free_buf_o == job_want_q.hd_buf)));
  out_free_only_after_end :
  assert property (@(posedge clk_i) !rst_ni
      || (hd_free_o == (end_q && !end_head_q.job.reject)
          && (!hd_free_o || hd_free_buf_o == end_head_q.hd_buf)));
  out_release_after_end :
  assert property (@(posedge clk_i) !rst_ni
      || release_o == (end_q && !end_head_q.job.reject));
  out_release_own :
  assert property (@(posedge clk_i) !rst_ni || !release_o
      || (release_code_o == end_head_q.job.code && release_bank_o == end_head_q.job.bank));
  out_left_releases :
  assert property (@(posedge clk_i) !rst_ni || !job_left_q || job_want_q.job.reject
      || (release_o && release_code_o == job_want_q.job.code
          && release_bank_o == job_want_q.job.bank));
  out_end_posts :
  assert property (@(posedge clk_i) !rst_ni || !job_left_q
      || (cq_push_o == job_want_q.job.cpl && cq_entry_o.tag == job_want_q.job.tag));
  out_post_only_after_end :
  assert property (@(posedge clk_i) !rst_ni
      || (cq_push_o == (end_q && end_head_q.job.cpl) && (!cq_push_o || cq_entry_o == end_user_q)));
  out_free_listed :
  assert property (@(posedge clk_i) !rst_ni || !hd_free_o
      || (free_in_range && listed_q[INDEX_W'(hd_free_buf_o)] && result_q[INDEX_W'(hd_free_buf_o)]));

  // admission capture, an entry taken in one cycle is the last in order in the next and finds
  // room in the list, and the ready admits exactly while the list and the register have room
  out_capture_holds_admission :
  assert property (@(posedge clk_i) !rst_ni || !job_fresh_q || (capture_held
      && capture_entry == job_want_q && 32'(job_ahead_q) == 32'(list_count)));
  out_capture_room :
  assert property (@(posedge clk_i) !rst_ni || !capture_held || 32'(list_count) < LIST_DEPTH);
  out_ready_credit :
  assert property (@(posedge clk_i) !rst_ni || adm_ready_o == (32'(held_q) < LIST_DEPTH));

  // induction invariants
  out_list_entries :
  assert property (@(posedge clk_i) !rst_ni || entries_ok);
  out_result_flags :
  assert property (@(posedge clk_i) !rst_ni || done_q == result_q);
  out_list_count :
  assert property (@(posedge clk_i) !rst_ni || 32'(list_count) + 32'(capture_held) == 32'(held_q));
  out_job_listed :
  assert property (@(posedge clk_i) !rst_ni || !job_q || (job_ahead_q < held_q
      && (job_want_q.job.reject || (32'(job_want_q.hd_buf) < BUFS
          && listed_q[INDEX_W'(job_want_q.hd_buf)]
          && job_result_q == result_q[INDEX_W'(job_want_q.hd_buf)]))));

  out_leaves_after_overtaken :
  cover property (@(posedge clk_i) rst_ni && job_leaves && job_early_q && job_beats_q);
  out_reject_leaves :
  cover property (@(posedge clk_i) rst_ni && job_leaves && job_want_q.job.reject
      && job_want_q.job.cpl && 32'(job_ahead_q) == 0 && held_q > 1);
  out_left_released :
  cover property (@(posedge clk_i) rst_ni && job_left_q && !job_want_q.job.reject && release_o
      && held_q != '0);
  out_result_while_captured :
  cover property (@(posedge clk_i) rst_ni && job_leaves && job_captured_q && job_beats_q);
  out_fill_through_capture :
  cover property (@(posedge clk_i) rst_ni && admit && 32'(held_q) == LIST_DEPTH - 1);
`else
  adm_into_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_valid_i && !adm_i.job.reject |-> adm_in_range && !listed_q[INDEX_W'(adm_i.hd_buf)]);
  result_for_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> done_in_range && listed_q[INDEX_W'(done_i.hd_buf)] && !result_q[INDEX_W'(done_i.hd_buf)]);

  out_beat_of_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_head && out_valid
      |-> out_user.tag == job_want_q.job.tag && out_user.reject == job_want_q.job.reject);
  out_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_head && out_valid && !job_want_q.job.reject |-> job_result_q);

  out_free_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_freed);
  out_end_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_left_q |-> hd_free_o == !job_want_q.job.reject);
  out_end_frees_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_left_q && !job_want_q.job.reject
      |-> hd_free_buf_o == job_want_q.hd_buf);
  out_free_only_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_free_o == (end_q && !end_head_q.job.reject));
  out_free_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_free_o |-> hd_free_buf_o == end_head_q.hd_buf);
  out_release_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o == (end_q && !end_head_q.job.reject));
  out_release_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o |-> release_code_o == end_head_q.job.code && release_bank_o == end_head_q.job.bank);
  out_left_releases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_left_q && !job_want_q.job.reject
      |-> release_o && release_code_o == job_want_q.job.code
          && release_bank_o == job_want_q.job.bank);
  out_end_posts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_left_q |-> cq_push_o == job_want_q.job.cpl && cq_entry_o.tag == job_want_q.job.tag);
  out_post_only_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_push_o == (end_q && end_head_q.job.cpl));
  out_post_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_push_o |-> cq_entry_o == end_user_q);
  out_free_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_free_o |-> free_in_range && listed_q[INDEX_W'(hd_free_buf_o)] && result_q[INDEX_W'(hd_free_buf_o)]);

  out_capture_holds_admission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fresh_q |-> capture_held
      && capture_entry == job_want_q && 32'(job_ahead_q) == 32'(list_count));
  out_capture_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_held |-> 32'(list_count) < LIST_DEPTH);
  out_ready_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_ready_o == (32'(held_q) < LIST_DEPTH));

  out_list_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_ok);
  out_result_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q == result_q);
  out_list_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(list_count) + 32'(capture_held) == 32'(held_q));
  out_job_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_q |-> job_ahead_q < held_q
      && (job_want_q.job.reject || (32'(job_want_q.hd_buf) < BUFS
          && listed_q[INDEX_W'(job_want_q.hd_buf)]
          && job_result_q == result_q[INDEX_W'(job_want_q.hd_buf)])));
`endif

endmodule
