`include "dj_tb_race_tests.svh"

class dj_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  dj_enc_tests enc_tests;

  // transfers seen at the pins by the reset tests
  int unsigned aw_transfers;
  int unsigned w_transfers;
  int unsigned b_transfers;
  int unsigned ar_transfers;
  int unsigned r_transfers;
  int unsigned llr_transfers;
  int unsigned out_transfers;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned first_llr_cycle;
  bit llr_frame_done;
  logic [31:0] r_data_seen;
  dj_axil_resp_e b_resp_seen;
  dj_axil_resp_e r_resp_seen;
  bit pins_watched;

  function new(dj_env env_in);
    env = env_in;
    host = env.host;
    sb = env.sb;
    enc_tests = new(env_in);
  endfunction

  function int parts();
    return int'(env.cfg.parts);
  endfunction

  function bit long_code_fits();
    return env.cfg.lanes >= 73;
  endfunction

  task automatic run(string name);
    case (name)
      "regs": t_regs();
      "regs_ro_wo": t_regs_ro_wo();
      "clean": t_clean();
      "random": t_random();
      "b2b": t_b2b();
      "sq_full": t_sq_full();
      "cq_full": t_cq_full();
      "reject": t_reject();
      "commit_busy": t_commit_busy();
      "tab_range": t_tab_range();
      "commit_invalid": t_commit_invalid();
      "commit_twice": t_commit_twice();
      "zero_llr": t_zero_llr();
      "tied": t_tied();
      "interleave": t_interleave();
      "out_stall": t_out_stall();
      "out_stall_full": t_out_stall_full();
      "reset_queued": t_reset_queued();
      "reset_traffic": t_reset_traffic();
      "reset_first": t_reset_first();
      "reset_axi": t_reset_axi();
      "reset_llr": t_reset_llr();
      "reset_out": t_reset_out();
      "et_shift": t_et_shift();
      "small_code": t_small_code();
      "z_codes": t_z_codes();
      "shortened": t_shortened();
      "limits": t_limits();
      "puncture": t_puncture();
      "short_long": t_short_long();
      "nfix_zero": t_nfix_zero();
      "slots_high": t_slots_high();
      "et_limit": t_et_limit();
      "enc_idle", "enc_codes", "enc_loopback", "enc_backpressure", "enc_b2b", "enc_commit", "enc_r10",
          "enc_length", "enc_slot", "enc_stray", "enc_reset", "enc_reset_first",
          "enc_reset_out", "enc_throughput":
      enc_tests.run(name);
      "stats": t_stats();
      "throughput": t_throughput(0);
      "throughput_full": t_throughput(1);
      "throughput_long": t_throughput_long();
      "activity": t_activity();
      "activity_approx": t_activity_approx();
      "full_mode": t_full_mode();
      "stats_sat": t_stats_sat();
      "r13": t_r13();
      "tab_traffic_enc", "tab_traffic_dec", "tab_commit_bind", "tab_written", "tab_banks":
      t_tab_traffic(name);
      "soak": dj_soak_tests::start(env, enc_tests, name);
      "edge_sq", "edge_cq", "edge_err", "edge_bank", "edge_stats": dj_edge_tests::start(env, name);
      "tab_landing": dj_landing_tests::start(env, enc_tests, name);
      "spec_regs", "spec_irq", "spec_reset", "spec_llr", "spec_tab_bits", "spec_axi_order":
      dj_spec_tests::start(env, name);
      "spec_axi_map", "spec_axi_hold", "spec_stream_len", "spec_stream_cq", "spec_iter_edges",
          "spec_stats_clear":
      dj_probe_tests::start(env, name);
      "enc_length_flag", "enc_list_ends", "enc_short_punct", "enc_shared_slot", "enc_stall_beats":
      dj_probe_enc_tests::start(env, enc_tests, name);
      "approx_interleave", "approx_offsets", "approx_ties", "approx_reset", "approx_random":
      dj_approx_tests::start(env, name);
      "race_admit", "race_intake", "race_table": dj_race_tests::start(env, enc_tests, name);
      default: tb_fail({"unknown test ", name});
    endcase
  endtask

  // random traffic on the loaded slots
  task automatic traffic(int count, int slots[$], real snrs[$], int et_choice, bit random_mode,
                         int gap_percent, int outstanding = 8, bit random_cpl = 0,
                         bit random_limit = 1);
    for (int n = 0; n < count; n++) begin
      int slot;
      real snr;
      bit et;
      int mode;
      int limit;
      bit cpl;
      dj_frame frame;
      env.throttle(outstanding);
      slot = slots[urange(0, slots.size() - 1)];
      snr = snrs[urange(0, snrs.size() - 1)];
      et = (et_choice == 2) ? chance(50) : et_choice[0];
      mode = random_mode ? urange(0, 2) : 0;
      limit = random_limit ? (chance(30) ? 0 : urange(1, 12)) : 0;
      cpl = random_cpl && chance(50);
      frame = env.encoded_frame(slot, snr);
      env.job_with_frame(env.desc(slot, limit, mode, et, cpl), frame, gap_percent);
    end
  endtask

  task automatic finish_traffic(int timeout = 400000);
    env.wait_done(timeout);
    if (env.cq.enabled) begin
      env.cq.enabled = 0;
      env.wait_cycles(60);
      env.drain_cq();
    end
    env.check_idle();
  endtask

  // reset values and register access
  task automatic t_regs();
    logic [31:0] build;
    logic [31:0] unmapped[$];
    int limits[3] = '{31, 1, 17};
    bit error;
    build = {8'h0, 4'(env.cfg.codes), 4'(env.cfg.hd_bufs), 4'(env.cfg.msg_w), 4'(env.cfg.parts),
             8'(env.cfg.lanes)};
    host.read_expect(REG_ID, SPEC_ID, '1, "ID");
    host.read_expect(REG_BUILD, build, '1, "BUILD");
    host.read_expect(REG_STATUS, 32'h1, '1, "STATUS");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS");
    host.read_expect(REG_IRQ_EN, 0, '1, "IRQ_EN");
    host.read_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
    host.read_expect(REG_ITER_LIMIT, 8, '1, "ITER_LIMIT");
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS");
    host.read_expect(REG_CQ_HEAD0, 0, '1, "CQ_HEAD0");
    host.read_expect(REG_CQ_HEAD1, 0, '1, "CQ_HEAD1");
    host.read_expect(REG_TAB_STATUS, 0, '1, "TAB_STATUS");
    host.read_expect(REG_STAT_FRAMES, 0, '1, "STAT_FRAMES");
    host.read_expect(REG_STAT_FAILS, 0, '1, "STAT_FAILS");
    host.read_expect(REG_STAT_REJECTS, 0, '1, "STAT_REJECTS");
    host.read_expect(REG_STAT_CORRECTED, 0, '1, "STAT_CORRECTED");
    for (int n = 0; n < 32; n++) begin
      host.read_expect(REG_STAT_HIST + 12'(4 * n), 0, '1, $sformatf("STAT_HIST[%0d]", n));
    end
    if (env.vif.irq !== 1'b0) tb_fail("irq high after reset");

    // read-write fields
    host.write_expect(REG_IRQ_EN, '1, RESP_OKAY, "IRQ_EN");
    host.read_expect(REG_IRQ_EN, 32'h0001_07ff, '1, "IRQ_EN all ones");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
    host.read_expect(REG_IRQ_EN, 0, '1, "IRQ_EN zero");
    host.write_expect(REG_TAB_ADDR, '1, RESP_OKAY, "TAB_ADDR");
    host.read_expect(REG_TAB_ADDR, 32'h0007_7fff, '1, "TAB_ADDR all ones");
    host.write_expect(REG_TAB_ADDR, 32'h0003_2abc, RESP_OKAY, "TAB_ADDR");
    host.read_expect(REG_TAB_ADDR, 32'h0003_2abc, '1, "TAB_ADDR pattern");

    // iteration limit, 0 refused
    foreach (limits[n]) begin
      int value;
      value = limits[n];
      error = env.model.limit(value);
      if (error) tb_fail($sformatf("model refused ITER_LIMIT %0d", value));
      host.write_expect(REG_ITER_LIMIT, value, RESP_OKAY, "ITER_LIMIT");
      host.read_expect(REG_ITER_LIMIT, value, '1, "ITER_LIMIT");
    end
    error = env.model.limit(0);
    host.write_expect(REG_ITER_LIMIT, 0, error ? RESP_SLVERR : RESP_OKAY, "ITER_LIMIT 0");
    if (!error) tb_fail("model accepted ITER_LIMIT 0");
    host.read_expect(REG_ITER_LIMIT, 17, '1, "ITER_LIMIT after a refused 0");
    host.read_expect(REG_ERR, 32'h200, '1, "ERR_STATUS after ITER_LIMIT 0");
    host.read_expect(REG_IRQ_STATUS, 32'h200, '1, "IRQ_STATUS after ITER_LIMIT 0");
    if (env.vif.irq !== 1'b0) tb_fail("irq high with IRQ_EN clear");

    // interrupt level
    host.write_expect(REG_IRQ_EN, 32'h200, RESP_OKAY, "IRQ_EN");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) tb_fail("irq low with ERR_STATUS bit 9 enabled");
    host.write_expect(REG_ERR, 32'h200, RESP_OKAY, "ERR_STATUS clear");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) tb_fail("irq still high after ERR_STATUS bit 9 was cleared");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after clear");

    // pop of an empty completion queue
    host.write_expect(REG_CQ_POP, 0, RESP_SLVERR, "CQ_POP on empty");
    host.read_expect(REG_ERR, 32'h40, '1, "ERR_STATUS after empty pop");
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS after empty pop");
    host.write_expect(REG_ERR, 32'h40, RESP_OKAY, "ERR_STATUS clear");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");

    // unmapped addresses
    unmapped = '{32'h034, 32'h038, 32'h03c, 32'h050, 32'h07c, 32'h090, 32'h0fc, 32'h180, 32'h200,
                 32'h800, 32'hffc};
    foreach (unmapped[n]) begin
      logic [31:0] data;
      dj_axil_resp_e resp;
      host.read(unmapped[n][11:0], data, resp);
      if (resp != RESP_SLVERR || data != 0) begin
        tb_fail($sformatf("read of unmapped 0x%03x: %s data 0x%08x", unmapped[n], resp.name(),
                          data));
      end
      host.write_expect(unmapped[n][11:0], '1, RESP_SLVERR, "unmapped");
    end
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after unmapped accesses");
    host.write_expect(REG_CTRL, 1, RESP_OKAY, "CTRL");
    host.read_expect(REG_STATUS, 32'h1, '1, "STATUS at the end");
  endtask

  // read of write-only and write of read-only registers
  task automatic t_regs_ro_wo();
    logic [AXIL_ADDR_W-1:0] write_only[$];
    logic [AXIL_ADDR_W-1:0] read_only[$];
    write_only = '{REG_CTRL, REG_SQ_PUSH, REG_CQ_POP, REG_TAB_DATA, REG_TAB_COMMIT};
    read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_IRQ_STATUS, REG_Q_STATUS, REG_CQ_HEAD0,
                  REG_CQ_HEAD1, REG_TAB_STATUS, REG_STAT_FRAMES, REG_STAT_HIST};
    foreach (write_only[n]) begin
      host.read_expect(write_only[n], 0, '1, "write-only register");
    end
    foreach (read_only[n]) begin
      logic [31:0] previous;
      host.read_value(read_only[n], previous);
      host.write_expect(read_only[n], ~previous, RESP_OKAY, "read-only register");
      host.read_expect(read_only[n], previous, '1, "read-only register after a write");
    end
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS after reading SQ_PUSH");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS");
  endtask

  task automatic t_clean();
    dj_frame frame;
    env.load_code(0, env.case_short);
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    frame = env.encoded_frame(0, 0.0, 1);
    env.job_with_frame(env.desc(0, 0, 0, 1, 1), frame);
    frame = env.encoded_frame(0, 0.0, 1);
    env.job_with_frame(env.desc(0, 8, 1, 0, 1), frame);
    finish_traffic();
    if (sb.clean_checks != 2) tb_fail("clean frames not checked");
    if (sb.codeword_checks < 1) tb_fail("no codeword check ran");
    if (sb.latency_checks < 1) tb_fail("no latency check ran");
  endtask

  task automatic t_random();
    int slots[$];
    env.load_code(0, env.case_short);
    slots = '{0};
    if (long_code_fits()) begin
      env.load_code(1, env.case_long);
      slots.push_back(1);
    end
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    traffic(8, slots, '{4.5, 6.0, 7.5}, 1, 1, 20, 6, 1);
    traffic(8, slots, '{4.5, 6.0, 7.5}, 0, 1, 0, 6, 1);
    env.sink.set_mode(SINK_ALWAYS);
    traffic(8, slots, '{3.0, 5.5, 8.0}, 2, 1, 0, 2, 1);
    finish_traffic();
  endtask

  // back-to-back jobs on two codes, and a commit of one slot while its old bank is bound
  task automatic t_b2b();
    int refused;
    bit accepted;
    int old_code;
    int new_code;
    env.load_code(0, env.case_short);
    env.load_code(1, "w4");
    env.write_image(0, "c1920", "", refused);
    if (refused != 0) tb_fail("writes to the free shadow of slot 0 refused");

    // jobs on the old bank held in the block across the commit
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 6; n++) begin
      env.job_with_frame(env.desc(n % 2, urange(2, 8), urange(0, 2), chance(50)),
                         env.encoded_frame(n % 2, 6.0));
    end
    env.commit(0, accepted);
    if (!accepted) tb_fail("commit of slot 0 refused");
    env.expect_tab_status(0, 1, "commit with jobs bound to the old bank");
    for (int n = 0; n < 6; n++) begin
      env.job_with_frame(env.desc(n % 2, urange(2, 8), urange(0, 2), chance(50)),
                         env.encoded_frame(n % 2, 6.0));
    end
    env.sink.set_mode(SINK_RANDOM);
    env.sink.ready_percent = 70;
    traffic(12, '{0, 1}, '{5.5, 7.0}, 2, 1, 0, 20, 0, 0);
    finish_traffic();

    old_code = 0;
    new_code = 0;
    foreach (sb.finished_q[n]) begin
      if (sb.finished_q[n].slot != 0) continue;
      if (sb.finished_q[n].code.case_name == env.case_short) old_code++;
      if (sb.finished_q[n].code.case_name == "c1920") new_code++;
    end
    if (old_code < 3 || new_code < 3) begin
      tb_fail($sformatf("slot 0 decoded %0d jobs before the commit and %0d after", old_code,
                        new_code));
    end
  endtask

  task automatic t_sq_full();
    dj_job job;
    logic [31:0] extra;
    env.load_code(0, env.case_short);
    for (int n = 0; n < 32; n++) env.push(env.desc(0, urange(1, 4), 0, 1, 0), job);
    host.read_expect(REG_Q_STATUS, 32, 32'hff, "submission count with 32 queued");
    extra = env.desc(0, 2, 0, 1, 0);
    env.push(extra, job, RESP_SLVERR);
    env.expect_err_bit(0, 1, "a push to a full queue");
    host.read_expect(REG_Q_STATUS, 32, 32'hff, "submission count after a refused push");
    for (int n = 0; n < 32; n++) env.send(env.encoded_frame(0, 6.0), (n % 3 == 0) ? 20 : 0);

    // the refused descriptor is retried once there is room
    env.wait_outputs(1);
    env.push(extra, job);
    env.send(env.encoded_frame(0, 6.0));
    finish_traffic();
  endtask

  task automatic t_cq_full();
    logic [31:0] status;
    dj_job job;
    env.load_code(0, env.case_short);
    for (int n = 0; n < 32; n++) begin
      env.throttle(16);
      env.job_with_frame(env.desc(0, 2, 0, 1, 1), env.encoded_frame(0, 7.0));
    end
    env.wait_done();
    host.read_expect(REG_Q_STATUS, 32'h2000, 32'hff00, "completion count with 32 posted");

    // the 33rd job waits for room
    env.job_with_frame(env.desc(0, 2, 0, 1, 1), env.encoded_frame(0, 7.0));
    env.job_with_frame(env.desc(0, 2, 0, 1, 0), env.encoded_frame(0, 7.0));
    env.wait_cycles(1500);
    if (sb.outputs != 32) tb_fail($sformatf("%0d jobs out with a full completion queue", sb.outputs));
    host.read_expect(REG_Q_STATUS, 32'h2000, 32'hff00, "completion count still 32");
    env.cq.pop_one();
    env.wait_outputs(34, 4000);
    env.drain_cq();
    host.read_value(REG_Q_STATUS, status);
    if (status[15:8] != 0) tb_fail("completion queue not empty after draining");
    env.check_idle();
  endtask

  // reject jobs between valid ones, every later job checked
  task automatic t_reject();
    env.load_code(0, env.case_short);
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    for (int n = 0; n < 24; n++) begin
      env.throttle(8);
      case (urange(0, 3))
        0: env.job_with_frame(env.desc(5, 0, 0, 1, chance(50)),
                              env.random_frame(64 * urange(1, 40), 100), 20);
        1: env.job_with_frame(env.desc(0, 0, 3, 1, chance(50)),
                              env.random_frame(64 * urange(1, 40), 100), 20);
        default: env.job_with_frame(env.desc(0, 0, 0, 1, chance(50)),
                                    env.encoded_frame(0, 6.0), 20);
      endcase
    end
    finish_traffic();
    env.expect_err_bit(1, 1, "reject jobs");
    if (sb.rejects == 0) tb_fail("no reject job ran");
  endtask

  // a commit while the old bank is bound, busy and reference counts
  task automatic t_commit_busy();
    logic [31:0] status;
    int refused;
    bit accepted;
    tab_word_t word;
    env.load_code(0, env.case_short);
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 3; n++) env.job_with_frame(env.desc(0, 3, 0, 1, 0), env.encoded_frame(0, 6.0));
    env.wait_cycles(600);

    // the shadow is free, so a new version loads and commits
    env.write_image(0, env.case_short, "llr_shift=2 k_split=5", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    env.commit(0, accepted);
    if (!accepted) tb_fail("commit of a valid shadow refused");
    env.expect_tab_status(0, 1, "commit with bound jobs");
    for (int n = 0; n < 2; n++) env.job_with_frame(env.desc(0, 3, 0, 1, 0), env.encoded_frame(0, 6.0));

    // the old bank is busy until its last job leaves
    word.region = 0;
    word.index = 3;
    word.data = 0;
    env.write_words(0, '{word}, refused);
    if (refused != 1) tb_fail("model accepted a write to a busy shadow");
    env.expect_err_bit(4, 1, "a write to a busy shadow");
    env.sink.allowed_jobs = 2;
    env.wait_outputs(2);
    env.wait_cycles(30);
    env.write_words(0, '{word}, refused);
    if (refused != 1) tb_fail("model accepted a write while one bound job remains");
    host.read_expect(REG_TAB_STATUS, 32'h4, 32'h4, "shadow busy with one bound job left");
    env.sink.allowed_jobs = 1;
    env.wait_outputs(3);
    env.wait_cycles(30);
    host.read_expect(REG_TAB_STATUS, 32'h0, 32'h4, "shadow free after its jobs left");
    env.write_words(0, '{word}, refused);
    if (refused != 0) tb_fail("model refused a write to a free shadow");
    env.sink.set_mode(SINK_ALWAYS);
    finish_traffic();
  endtask

  // table writes out of range, including the index increment past the end
  task automatic t_tab_range();
    tab_word_t words[$];
    int refused;
    int total;
    int unsigned addresses[$];
    env.load_code(0, env.case_short);
    addresses = '{0 << 12 | 16, 0 << 12 | 4095, 1 << 12 | 72, 1 << 12 | 127, 1 << 12 | 768,
                  2 << 12 | 14, 2 << 12 | 15, 2 << 12 | 80 * 16, 3 << 12 | 3, 3 << 12 | 256,
                  4 << 12 | 0, 5 << 12 | 1, 7 << 12 | 0};
    total = 0;
    foreach (addresses[n]) begin
      tab_word_t word;
      word.region = addresses[n] >> 12;
      word.index = addresses[n] & 32'hfff;
      word.data = tb_random();
      env.write_words(1, '{word}, refused);
      total += refused;
    end
    if (total < 10) tb_fail($sformatf("model refused only %0d of the out-of-range writes", total));
    env.expect_err_bit(4, 1, "out-of-range table writes");

    // the index increments across the end of the list
    words.delete();
    for (int n = 13; n < 18; n++) begin
      tab_word_t word;
      word.region = 0;
      word.index = n;
      word.data = 0;
      words.push_back(word);
    end
    env.write_words(1, words, refused);
    if (refused == 0) tb_fail("model accepted writes past the end of the parameter region");

    // slot 0 still decodes with its active bank
    env.job_with_frame(env.desc(0), env.encoded_frame(0, 6.0));
    finish_traffic();
  endtask

  // commit validation, the active bank kept
  task automatic t_commit_invalid();
    string bad[$];
    int lanes;
    lanes = int'(env.cfg.lanes);
    env.load_code(0, env.case_short);
    bad = '{$sformatf("nb=%0d", 2 * parts() - 1), "nb=73", "z=1", $sformatf("z=%0d", lanes + 1),
            "mb=0", "mb=7", "k_split=0", "k_split=9", "k_full=0", "k_full=9", "q=64", "nfix=9",
            "n_short=1664"};
    if (lanes < 73) bad.push_back("z=73");
    foreach (bad[n]) begin
      int refused;
      bit accepted;
      env.write_image(0, env.case_short, bad[n], refused, 1);
      env.commit(0, accepted);
      if (accepted) tb_fail($sformatf("model accepted a commit with %s", bad[n]));
      env.expect_err_bit(5, 1, {"a commit with ", bad[n]});
      env.clear_err();
      env.expect_tab_status(0, 0, "active bank kept");
      env.job_with_frame(env.desc(0, 3), env.encoded_frame(0, 6.5));
      env.wait_done();
    end

    // the smallest legal block column count commits
    env.load_code(2, env.smallest_case());
    env.job_with_frame(env.desc(2, 4), env.encoded_frame(2, 6.0));
    finish_traffic();
  endtask

  // a second commit previous the old bank drains makes it active again
  task automatic t_commit_twice();
    bit accepted;
    env.load_code(0, env.case_short);
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 2; n++) env.job_with_frame(env.desc(0, 4, 0, 1), env.encoded_frame(0, 6.0));
    env.load_code(0, env.case_short, "llr_shift=1 k_split=7 k_full=6");
    env.expect_tab_status(0, 1, "after the first commit");
    for (int n = 0; n < 2; n++) env.job_with_frame(env.desc(0, 4, 0, 1), env.encoded_frame(0, 6.0));
    env.commit(0, accepted);
    if (!accepted) tb_fail("second commit previous the old bank drained refused");
    env.expect_tab_status(0, 1, "after the second commit");
    for (int n = 0; n < 2; n++) env.job_with_frame(env.desc(0, 4, 0, 1), env.encoded_frame(0, 6.0));
    env.wait_cycles(300);
    env.sink.set_mode(SINK_ALWAYS);
    finish_traffic();
  endtask

  task automatic t_zero_llr();
    dj_code_info code;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    env.job_with_frame(env.desc(0, 0, 0, 1), env.constant_frame(code.t, 0));
    env.job_with_frame(env.desc(0, 5, 0, 0), env.constant_frame(code.t, 0));
    env.job_with_frame(env.desc(0, 5, 2, 0), env.constant_frame(code.t, 0));
    env.load_code(2, env.case_short, "n_short=300 q=2");
    env.job_with_frame(env.desc(2, 4, 1, 0), env.constant_frame(env.code_of(2).t, 0));
    env.job_with_frame(env.desc(2, 4, 2, 1), env.constant_frame(env.code_of(2).t, 0));
    if (long_code_fits()) begin
      env.load_code(1, env.case_long);
      env.job_with_frame(env.desc(1, 3, 0, 1), env.constant_frame(env.code_of(1).t, 0));
    end
    finish_traffic();
    if (sb.decoded != sb.pushed || sb.fails != 0) tb_fail("an all-zero frame did not pass");
  endtask

  // magnitudes from a small set, so minima tie inside a partition
  task automatic t_tied();
    dj_code_info code;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    for (int n = 0; n < 12; n++) begin
      dj_frame frame;
      int magnitude;
      magnitude = urange(1, 3) * (1 << code.llr_shift);
      frame = env.constant_frame(code.t, magnitude);
      foreach (frame.llr[m]) begin
        if (chance(12)) frame.llr[m] = byte'(-magnitude);
        if (chance(5)) frame.llr[m] = byte'(2 * magnitude);
      end
      frame.kind = "tied magnitudes";
      if (tied_parts(code, frame) == 0) tb_fail("no row part starts with tied minima");
      env.job_with_frame(env.desc(0, urange(2, 10), (n % 2) + 1, n % 3 != 0), frame);
    end
    finish_traffic();
  endtask

  // row parts whose smallest input magnitude is held by two or more edges
  function int tied_parts(dj_code_info code, dj_frame frame);
    int count;
    count = 0;
    for (int i = 0; i < code.mb; i++) begin
      for (int r = 0; r < code.z; r++) begin
        for (int p = 0; p < parts(); p++) begin
          int smallest;
          int hits;
          smallest = 256;
          hits = 0;
          for (int j = p; j < code.nb; j += parts()) begin
            int magnitude;
            magnitude = int'(frame.llr[j*code.z+(r+code.shift[i][j])%code.z]);
            if (magnitude < 0) magnitude = -magnitude;
            if (magnitude < smallest) begin
              smallest = magnitude;
              hits = 1;
            end else if (magnitude == smallest) begin
              hits++;
            end
          end
          if (hits > 1) count++;
        end
      end
    end
    return count;
  endfunction

  // one frame ends at iteration 1 while its partner runs to the limit
  task automatic t_interleave();
    env.load_code(0, env.case_short);
    for (int n = 0; n < 8; n++) begin
      int mode;
      dj_job slow;
      dj_job quick;
      dj_cpl_t slow_user;
      dj_cpl_t quick_user;
      mode = (n < 4) ? 1 : 2;
      env.job_with_frame(env.desc(0, 20, mode, 1), env.encoded_frame(0, -1.0));
      env.job_with_frame(env.desc(0, 20, mode, 1), env.encoded_frame(0, 0.0, 1));
      env.wait_done();
      slow = sb.finished_q[sb.finished_q.size()-2];
      quick = sb.finished_q[sb.finished_q.size()-1];
      slow_user = slow.seen_user;
      quick_user = quick.seen_user;
      if (quick_user.iters != 1 || slow_user.iters != 20) begin
        tb_fail($sformatf("pair %0d ran %0d and %0d iterations, not 20 and 1", n, slow_user.iters,
                          quick_user.iters));
      end
      if (quick.done_order > slow.done_order) begin
        tb_fail($sformatf("pair %0d: the one-iteration frame finished after its partner", n));
      end
    end
    for (int n = 0; n < 6; n++) begin
      env.job_with_frame(env.desc(0, 12, 0, 1), env.encoded_frame(0, (n % 2 == 1) ? 8.0 : -1.0));
    end
    finish_traffic();
  endtask

  task automatic t_out_stall();
    env.load_code(0, env.case_short);

    // the first job held on the stream while the frames behind it decode
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 4; n++) env.job_with_frame(env.desc(0, 8, 0, 0), env.encoded_frame(0, 6.0));
    while (env.sink.stall_run < 1000) env.wait_cycles(1);
    host.read_expect(REG_STATUS, 32'h0, 32'h1, "STATUS busy with the output held");
    env.sink.allowed_jobs = 1;
    env.wait_outputs(1);
    env.wait_cycles(300);
    env.sink.set_mode(SINK_ALWAYS);
    env.wait_done();

    env.sink.set_mode(SINK_LONG_HOLD);
    env.sink.hold_cycles = 800;
    env.sink.hold_left = 800;
    traffic(10, '{0}, '{6.0}, 2, 0, 0, 10, 0, 0);
    finish_traffic();
    if (env.sink.longest_stall < 1000) tb_fail("the output was never held for a whole frame");
  endtask

  // output held until every LLR and hard-decision buffer holds a frame
  task automatic t_out_stall_full();
    int held;
    int jobs;
    int stuck;
    logic [31:0] status;
    held = int'(env.cfg.llr_bufs + env.cfg.hd_bufs);
    jobs = held + 3;
    env.load_code(0, env.case_short);
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < jobs; n++) begin
      env.job_with_frame(env.desc(0, urange(2, 6), urange(1, 2), chance(50)),
                         env.encoded_frame(0, real'(urange(50, 80)) / 10.0));
    end

    // intake stopped and the first job stalled on the stream
    stuck = 0;
    for (int cycle = 0; stuck < 600; cycle++) begin
      if (cycle > 40000) tb_fail("the LLR stream never stopped with the output held");
      env.wait_cycles(1);
      if (env.vif.s_llr.tvalid && !env.vif.s_llr_ready && env.sink.stall_run > 0) stuck++;
      else stuck = 0;
    end
    if (env.driver.sent != held || env.driver.beats_taken != 0) begin
      tb_fail($sformatf("%0d frames and %0d beats taken with %0d buffers (%0d admitted, %0d decoded)",
                        env.driver.sent, env.driver.beats_taken, held,
                        hd_monitor.admitted_q.size(), hd_monitor.done_count));
    end
    host.read_value(REG_Q_STATUS, status);
    if (int'(status[7:0]) < jobs - held - 1) begin
      tb_fail($sformatf("submission queue count %0d with %0d jobs pushed", status[7:0], jobs));
    end

    env.sink.set_mode(SINK_RANDOM);
    finish_traffic();
    if (sb.decoded != jobs) tb_fail($sformatf("%0d of %0d jobs decoded", sb.decoded, jobs));
  endtask

  // reset with jobs queued, then normal traffic
  task automatic t_reset_queued();
    dj_job job;
    logic [31:0] status;
    env.load_code(0, env.case_short);
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 6; n++) env.push(env.desc(0, 4), job);
    for (int n = 0; n < 3; n++) env.send(env.encoded_frame(0, 6.0));
    while (env.sink.stall_run < 50) env.wait_cycles(1);
    host.read_value(REG_Q_STATUS, status);
    if (status[7:0] < 2) tb_fail($sformatf("only %0d jobs queued before the reset", status[7:0]));
    env.reset_block(3);
    env.sink.set_mode(SINK_ALWAYS);
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS after reset");
    host.read_expect(REG_TAB_STATUS, 0, '1, "TAB_STATUS after reset");
    host.read_expect(REG_ITER_LIMIT, 8, '1, "ITER_LIMIT after reset");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after reset");
    host.read_expect(REG_STATUS, 1, '1, "STATUS after reset");
    env.wait_cycles(500);
    if (sb.outputs != 0) tb_fail("output after reset with nothing pushed");
    env.load_code(0, env.case_short);
    traffic(4, '{0}, '{6.0}, 1, 0, 0, 4, 0, 0);
    finish_traffic();
  endtask

  // reset in mid-frame, the rest of the frame arrives as stray beats
  task automatic t_reset_traffic();
    env.load_code(0, env.case_short);
    for (int round = 0; round < 3; round++) begin
      dj_frame frame;
      dj_job job;
      dj_code_info code;
      int strays;
      int cut;
      code = env.code_of(0);
      traffic(3, '{0}, '{6.0}, 1, 0, 0, 4, 0, 0);
      frame = env.encoded_frame(0, 6.0);
      env.push(env.desc(0, 4), job);
      env.send(frame, 40);
      cut = urange(2, code.beats() - 3);
      while (env.driver.frames.num() != 0 || !env.driver.active || frame.driven.size() == 0
             || env.driver.beats_taken < cut) begin
        env.wait_cycles(1);
      end
      strays = env.driver.stray_beats;
      env.reset_block(urange(1, 4));
      env.load_code(0, env.case_short);
      env.clear_err();
      traffic(2, '{0}, '{6.0}, 1, 0, 0, 4, 0, 0);
      env.wait_done();
      if (env.driver.stray_beats != strays + 1) tb_fail("the interrupted frame was not finished");
      env.expect_err_bit(3, 1, "stray beats after reset");
    end
    finish_traffic();
  endtask

  // every port in the first cycle after reset
  task automatic t_reset_first();
    dj_job job;
    logic [31:0] descriptor;
    bit aw_taken;
    bit w_taken;
    dj_frame frame;
    env.host.lock.get(1);
    descriptor = env.desc(3, 2, 0, 1, 0);

    // write and encoder input held through reset
    env.in_reset = 1;
    env.vif.rst_n = 0;
    env.driver.on_reset();
    env.sb.clear();
    env.vif.axil_req.aw.addr = REG_SQ_PUSH;
    env.vif.axil_req.aw_valid = 1;
    env.vif.axil_req.w.data = descriptor;
    env.vif.axil_req.w.strb = 4'hf;
    env.vif.axil_req.w_valid = 1;
    env.vif.axil_req.b_ready = 1;
    env.vif.s_enc.tvalid = 1;
    env.vif.s_enc.tdata = '1;
    env.vif.s_enc.tuser = 0;
    env.vif.s_enc.tlast = 1;
    env.vif.m_enc_ready = 1;
    frame = env.random_frame(64, 50);
    env.send(frame);
    env.wait_cycles(4);
    env.vif.rst_n = 1;
    env.wait_cycles(2);
    env.reset_end_cycle = env.vif.cycle;
    env.in_reset = 0;
    env.model.reset();
    env.forget_codes();
    @(negedge env.vif.clk);
    aw_taken = env.vif.axil_rsp.aw_ready;
    w_taken = env.vif.axil_rsp.w_ready;
    if (!aw_taken || !w_taken) begin
      tb_fail($sformatf("write not taken in the first cycle after reset (AW ready %0d, W ready %0d)",
                        aw_taken, w_taken));
    end
    @(posedge env.vif.clk);
    #1;
    env.vif.axil_req.aw_valid = 0;
    env.vif.axil_req.w_valid = 0;
    while (!env.vif.axil_rsp.b_valid) env.wait_cycles(1);
    if (env.vif.axil_rsp.b_resp != RESP_OKAY) tb_fail("push in the first cycle not OKAY");
    env.wait_cycles(1);
    env.vif.axil_req.b_ready = 0;
    job = new();
    job.desc = descriptor;
    job.slot = 3;
    job.reject = env.model.push(descriptor);
    if (!job.reject) tb_fail("model took a push to an unloaded slot as valid");
    sb.job_pushed(job);

    // read in the first cycle after a second reset
    env.wait_done(2000, "reject job after reset");
    env.in_reset = 1;
    env.vif.rst_n = 0;
    env.vif.axil_req.ar.addr = REG_ID;
    env.vif.axil_req.ar_valid = 1;
    env.vif.axil_req.r_ready = 1;
    env.wait_cycles(3);
    env.vif.rst_n = 1;
    env.wait_cycles(2);
    env.reset_end_cycle = env.vif.cycle;
    env.in_reset = 0;
    env.model.reset();
    env.forget_codes();
    @(negedge env.vif.clk);
    if (!env.vif.axil_rsp.ar_ready) tb_fail("read not taken in the first cycle after reset");
    @(posedge env.vif.clk);
    #1;
    env.vif.axil_req.ar_valid = 0;
    while (!env.vif.axil_rsp.r_valid) env.wait_cycles(1);
    if (env.vif.axil_rsp.r_data != SPEC_ID || env.vif.axil_rsp.r_resp != RESP_OKAY) begin
      tb_fail("read in the first cycle after reset returned the wrong ID");
    end
    env.wait_cycles(1);
    env.vif.axil_req.r_ready = 0;
    env.vif.s_enc.tvalid = 0;
    env.host.lock.put(1);
    env.load_code(0, env.case_short);
    env.job_with_frame(env.desc(0), env.encoded_frame(0, 6.0));
    finish_traffic();
  endtask

  // every transfer on the host, LLR and decoded ports, none while the block is in reset
  task automatic watch_pins();
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.axil_req.aw_valid && env.vif.axil_rsp.aw_ready) begin
        if (env.in_reset) tb_fail($sformatf("AW transfer accepted in reset at cycle %0d", env.vif.cycle));
        aw_transfers++;
        aw_cycle = env.vif.cycle;
      end
      if (env.vif.axil_req.w_valid && env.vif.axil_rsp.w_ready) begin
        if (env.in_reset) tb_fail($sformatf("W transfer accepted in reset at cycle %0d", env.vif.cycle));
        w_transfers++;
        w_cycle = env.vif.cycle;
      end
      if (env.vif.axil_rsp.b_valid && env.vif.axil_req.b_ready) begin
        if (env.in_reset) tb_fail($sformatf("B transfer in reset at cycle %0d", env.vif.cycle));
        b_transfers++;
        b_resp_seen = env.vif.axil_rsp.b_resp;
      end
      if (env.vif.axil_req.ar_valid && env.vif.axil_rsp.ar_ready) begin
        if (env.in_reset) tb_fail($sformatf("AR transfer accepted in reset at cycle %0d", env.vif.cycle));
        ar_transfers++;
      end
      if (env.vif.axil_rsp.r_valid && env.vif.axil_req.r_ready) begin
        if (env.in_reset) tb_fail($sformatf("R transfer in reset at cycle %0d", env.vif.cycle));
        r_transfers++;
        r_data_seen = env.vif.axil_rsp.r_data;
        r_resp_seen = env.vif.axil_rsp.r_resp;
      end
      if (env.vif.s_llr.tvalid && env.vif.s_llr_ready) begin
        if (env.in_reset) tb_fail($sformatf("LLR beat accepted in reset at cycle %0d", env.vif.cycle));
        llr_transfers++;
      end
      if (env.vif.m_out.tvalid && env.vif.m_out_ready) begin
        if (env.in_reset) tb_fail($sformatf("decoded beat sent in reset at cycle %0d", env.vif.cycle));
        out_transfers++;
      end
    end
  endtask

  function void start_watch();
    if (pins_watched) return;
    pins_watched = 1;
    fork
      watch_pins();
    join_none
  endfunction

  // reset asserted now, with the pins left as the caller drives them
  function void start_reset(int cycles);
    fork
      env.reset_block(cycles);
    join_none
  endfunction

  // returns early in the first cycle after reset, before its rising edge
  task automatic wait_reset_end();
    do begin
      @(posedge env.vif.clk);
      #2;
    end while (env.in_reset);
    if (env.vif.cycle != env.reset_end_cycle) tb_fail("reset end missed");
  endtask

  task automatic wait_pins(int cycles);
    repeat (cycles) begin
      @(posedge env.vif.clk);
      #2;
    end
  endtask

  // some cycles with each VALID dropped after its transfer
  task automatic settle(int cycles, int unsigned aw_old, int unsigned w_old);
    repeat (cycles) begin
      wait_pins(1);
      if (aw_transfers != aw_old) env.vif.axil_req.aw_valid = 0;
      if (w_transfers != w_old) env.vif.axil_req.w_valid = 0;
    end
  endtask

  // each VALID dropped after its transfer, until the write response
  task automatic finish_write(int unsigned aw_old, int unsigned w_old, int unsigned b_old, string what);
    for (int cycle = 0; b_transfers == b_old; cycle++) begin
      if (cycle > 100) tb_fail($sformatf("no write response to %s within 100 cycles", what));
      wait_pins(1);
      if (aw_transfers != aw_old) env.vif.axil_req.aw_valid = 0;
      if (w_transfers != w_old) env.vif.axil_req.w_valid = 0;
    end
    if (b_resp_seen != RESP_OKAY || aw_transfers != aw_old + 1 || w_transfers != w_old + 1) begin
      tb_fail($sformatf("%s: %s with %0d AW and %0d W transfers", what, b_resp_seen.name(),
                        aw_transfers - aw_old, w_transfers - w_old));
    end
  endtask

  function void axi_pins_idle();
    env.vif.axil_req.aw_valid = 0;
    env.vif.axil_req.w_valid = 0;
    env.vif.axil_req.b_ready = 0;
    env.vif.axil_req.ar_valid = 0;
    env.vif.axil_req.r_ready = 0;
  endfunction

  function void axi_write_pins(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    env.vif.axil_req.aw.addr = addr;
    env.vif.axil_req.aw.prot = 3'b000;
    env.vif.axil_req.w.data = data;
    env.vif.axil_req.w.strb = 4'hf;
  endfunction

  // AXI4-Lite transactions cut by reset at each step, and accesses in the first cycle after it
  task automatic t_reset_axi();
    int unsigned aw_before;
    int unsigned b_before;
    int unsigned r_before;
    int unsigned w_before;
    int unsigned seen_before;
    start_watch();
    env.wait_cycles(2);

    // address of an ITER_LIMIT write offered alone, its data held back until reset
    env.host.lock.get(1);
    axi_write_pins(REG_ITER_LIMIT, 32'h0000_0003);
    env.vif.axil_req.aw_valid = 1;
    env.vif.axil_req.b_ready = 1;
    seen_before = aw_transfers;
    for (int cycle = 0; cycle < 20 && aw_transfers == seen_before; cycle++) wait_pins(1);
    env.vif.axil_req.aw_valid = 0;
    if (aw_transfers == seen_before) $display("RESET write address not taken ahead of its data");
    wait_pins(urange(0, 2));
    aw_before = aw_transfers;
    b_before = b_transfers;
    w_before = w_transfers;
    start_reset(urange(2, 4));
    env.vif.axil_req.w.data = 32'h0000_0005;
    env.vif.axil_req.w_valid = 1;
    wait_reset_end();

    // first cycle: data alone, its address two cycles later
    settle(2, aw_before, w_before);
    if (b_transfers != b_before) tb_fail("B response after reset for a write whose address came before it");
    env.vif.axil_req.aw.addr = REG_IRQ_EN;
    env.vif.axil_req.aw_valid = 1;
    finish_write(aw_before, w_before, b_before, "the first write after reset");
    axi_pins_idle();
    env.host.lock.put(1);
    host.read_expect(REG_ITER_LIMIT, 8, '1, "ITER_LIMIT after a write address cut by reset");
    host.read_expect(REG_IRQ_EN, 5, '1, "IRQ_EN written by data offered in reset");

    // data of an ITER_LIMIT write offered alone, then reset
    env.host.lock.get(1);
    axi_write_pins(REG_ITER_LIMIT, 32'h0000_0007);
    env.vif.axil_req.w_valid = 1;
    env.vif.axil_req.b_ready = 1;
    seen_before = w_transfers;
    for (int cycle = 0; cycle < 20 && w_transfers == seen_before; cycle++) wait_pins(1);
    env.vif.axil_req.w_valid = 0;
    if (w_transfers == seen_before) $display("RESET write data not taken ahead of its address");
    wait_pins(urange(0, 2));
    aw_before = aw_transfers;
    b_before = b_transfers;
    w_before = w_transfers;
    start_reset(urange(1, 4));
    axi_write_pins(REG_TAB_ADDR, 32'h0001_2345);
    env.vif.axil_req.aw_valid = 1;
    wait_reset_end();

    // first cycle: address alone, its data two cycles later
    settle(2, aw_before, w_before);
    if (b_transfers != b_before) tb_fail("B response after reset for a write whose data came before it");
    env.vif.axil_req.w_valid = 1;
    finish_write(aw_before, w_before, b_before, "the first write after reset");
    axi_pins_idle();
    env.host.lock.put(1);
    host.read_expect(REG_TAB_ADDR, 32'h0001_2345, '1, "TAB_ADDR written after reset");
    host.read_expect(REG_ITER_LIMIT, 8, '1, "ITER_LIMIT after write data cut by reset");

    // write response held at reset with the interrupt high, a new write offered through it
    host.write_expect(REG_IRQ_EN, 32'h200, RESP_OKAY, "IRQ_EN");
    if (!env.model.limit(0)) tb_fail("model accepted ITER_LIMIT 0");
    host.write_expect(REG_ITER_LIMIT, 0, RESP_SLVERR, "ITER_LIMIT 0");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) tb_fail("irq low with ERR_STATUS bit 9 enabled");
    env.host.lock.get(1);
    axi_write_pins(REG_IRQ_EN, 32'h0000_07ff);
    env.vif.axil_req.aw_valid = 1;
    env.vif.axil_req.w_valid = 1;
    seen_before = aw_transfers;
    w_before = w_transfers;
    for (int cycle = 0; !env.vif.axil_rsp.b_valid; cycle++) begin
      if (cycle > 50) tb_fail("no write response to hold");
      wait_pins(1);
      if (aw_transfers != seen_before) env.vif.axil_req.aw_valid = 0;
      if (w_transfers != w_before) env.vif.axil_req.w_valid = 0;
    end
    env.vif.axil_req.aw_valid = 0;
    env.vif.axil_req.w_valid = 0;
    wait_pins(urange(0, 3));
    b_before = b_transfers;
    w_before = w_transfers;
    start_reset(urange(1, 4));
    axi_write_pins(REG_IRQ_EN, 32'h0000_0003);
    env.vif.axil_req.aw_valid = 1;
    env.vif.axil_req.w_valid = 1;
    env.vif.axil_req.b_ready = 1;
    wait_reset_end();
    @(negedge env.vif.clk);
    if (env.vif.irq !== 1'b0) tb_fail("irq high in the first cycle after reset");
    if (!env.vif.axil_rsp.aw_ready || !env.vif.axil_rsp.w_ready) begin
      tb_fail($sformatf("write not taken in the first cycle after reset (AW ready %0d, W ready %0d)",
                        env.vif.axil_rsp.aw_ready, env.vif.axil_rsp.w_ready));
    end
    @(posedge env.vif.clk);
    #2;
    env.vif.axil_req.aw_valid = 0;
    env.vif.axil_req.w_valid = 0;
    wait_pins(40);
    if (b_transfers != b_before + 1 || b_resp_seen != RESP_OKAY) begin
      tb_fail($sformatf("%0d write responses after reset for one write, the last %s",
                        b_transfers - b_before, b_resp_seen.name()));
    end
    axi_pins_idle();
    env.host.lock.put(1);
    if (env.vif.irq !== 1'b0) tb_fail("irq high after reset with ERR_STATUS clear");
    host.read_expect(REG_IRQ_EN, 3, '1, "IRQ_EN written in the first cycle after reset");

    // read data held at reset, a new read offered through it
    host.write_expect(REG_ITER_LIMIT, 21, RESP_OKAY, "ITER_LIMIT");
    env.host.lock.get(1);
    env.vif.axil_req.ar.addr = REG_ITER_LIMIT;
    env.vif.axil_req.ar.prot = 3'b000;
    env.vif.axil_req.ar_valid = 1;
    seen_before = ar_transfers;
    for (int cycle = 0; !env.vif.axil_rsp.r_valid; cycle++) begin
      if (cycle > 50) tb_fail("no read data to hold");
      wait_pins(1);
      if (ar_transfers != seen_before) env.vif.axil_req.ar_valid = 0;
    end
    env.vif.axil_req.ar_valid = 0;
    wait_pins(urange(0, 3));
    r_before = r_transfers;
    start_reset(urange(1, 4));
    env.vif.axil_req.ar_valid = 1;
    env.vif.axil_req.r_ready = 1;
    wait_reset_end();
    @(negedge env.vif.clk);
    if (!env.vif.axil_rsp.ar_ready) tb_fail("read not taken in the first cycle after reset");
    @(posedge env.vif.clk);
    #2;
    env.vif.axil_req.ar_valid = 0;
    wait_pins(40);
    if (r_transfers != r_before + 1 || r_data_seen != 8 || r_resp_seen != RESP_OKAY) begin
      tb_fail($sformatf("%0d read responses after reset for one read, the last 0x%08x %s",
                        r_transfers - r_before, r_data_seen, r_resp_seen.name()));
    end
    axi_pins_idle();
    env.host.lock.put(1);
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after the reads and writes");
    env.load_code(0, env.case_short);
    env.job_with_frame(env.desc(0), env.encoded_frame(0, 6.0));
    finish_traffic();
  endtask

  // the beats of one frame at the pins, the first of them possibly offered already
  task automatic drive_llr(dj_frame frame, int beats);
    llr_frame_done = 0;
    for (int beat = 0; beat < beats; beat++) begin
      bit taken;
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) begin
        env.vif.s_llr.tdata[8*lane+:8] = frame.driven[beat*LLR_BEAT_LLRS+lane];
      end
      env.vif.s_llr.tuser = (beat == 0) && frame.first_user;
      env.vif.s_llr.tlast = (beat == beats - 1);
      env.vif.s_llr.tvalid = 1;
      taken = 0;
      while (!taken) begin
        @(negedge env.vif.clk);
        taken = env.vif.s_llr_ready;
        if (taken && beat == 0) first_llr_cycle = env.vif.cycle;
        @(posedge env.vif.clk);
        #1;
      end
    end
    env.vif.s_llr.tvalid = 0;
    frame.last_cycle = env.vif.cycle;
    llr_frame_done = 1;
  endtask

  function void fill_driven(dj_frame frame, int beats, logic [LLR_BEAT_LLRS*8-1:0] first);
    frame.driven = new[beats * LLR_BEAT_LLRS];
    foreach (frame.driven[n]) begin
      if (n < LLR_BEAT_LLRS) frame.driven[n] = byte'(first[8*n+:8]);
      else frame.driven[n] = (n < frame.llr.size()) ? frame.llr[n] : 8'sd0;
      if (n < frame.llr.size()) frame.llr[n] = frame.driven[n];
    end
  endfunction

  task automatic wait_llr_frame();
    for (int cycle = 0; !llr_frame_done; cycle++) begin
      if (cycle > 5000) tb_fail("LLR frame held at the pins not taken");
      env.wait_cycles(1);
    end
  endtask

  // LLR beats held through reset wait for the first push
  task automatic t_reset_llr();
    dj_frame frame;
    dj_job job;
    logic [LLR_BEAT_LLRS*8-1:0] held;
    int unsigned seen_before;
    start_watch();
    env.wait_cycles(2);

    // a start beat offered through reset and through the table load
    for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) held[8*lane+:8] = 8'(tb_random());
    env.vif.s_llr.tdata = held;
    env.vif.s_llr.tuser = 1;
    env.vif.s_llr.tlast = 0;
    env.vif.s_llr.tvalid = 1;
    seen_before = llr_transfers;
    start_reset(urange(1, 4));
    wait_reset_end();
    env.load_code(0, env.case_short);
    env.wait_cycles(20);
    if (llr_transfers != seen_before) tb_fail("LLR beat taken with the submission queue empty");
    env.expect_err_bit(3, 0, "a start beat held with the submission queue empty");

    // the rest of an encoded frame behind the held beat
    frame = env.encoded_frame(0, 6.0);
    frame.kind = "codeword behind a beat held through reset";
    fill_driven(frame, env.code_of(0).beats(), held);
    fork
      drive_llr(frame, env.code_of(0).beats());
    join_none
    env.push(env.desc(0, 8, 0, 1), job);
    wait_llr_frame();
    if (first_llr_cycle <= aw_cycle || first_llr_cycle <= w_cycle) begin
      tb_fail($sformatf("held LLR beat taken at cycle %0d, the push at cycles %0d and %0d",
                        first_llr_cycle, aw_cycle, w_cycle));
    end
    sb.frame_sent(frame);
    env.wait_done();

    // a stray beat offered through reset is neither taken nor counted while the queue is empty
    for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) held[8*lane+:8] = 8'(tb_random());
    frame = env.random_frame(LLR_BEAT_LLRS, 60);
    frame.first_user = 0;
    fill_driven(frame, 1, held);
    env.vif.s_llr.tdata = held;
    env.vif.s_llr.tuser = 0;
    env.vif.s_llr.tlast = 1;
    env.vif.s_llr.tvalid = 1;
    seen_before = llr_transfers;
    start_reset(urange(1, 4));
    wait_reset_end();
    env.wait_cycles(40);
    if (llr_transfers != seen_before) tb_fail("stray LLR beat taken with the submission queue empty");
    env.expect_err_bit(3, 0, "a stray beat held with the submission queue empty");
    fork
      drive_llr(frame, 1);
    join_none
    env.push(env.desc(5, 3, 0, 1), job);
    wait_llr_frame();
    env.expect_err_bit(3, 1, "a stray beat taken after the push");
    env.send(env.random_frame(3 * LLR_BEAT_LLRS, 60));
    finish_traffic();
    if (sb.rejects != 1) tb_fail("reject job behind the stray beat not delivered");
  endtask

  // reset with a job part-way out of the decoded stream
  task automatic t_reset_out();
    int beats;
    env.load_code(0, env.case_short);
    beats = (env.code_of(0).kout + int'(OUT_DATA_W) - 1) / int'(OUT_DATA_W);
    start_watch();
    for (int round = 0; round < 3; round++) begin
      int unsigned seen_before;
      int unsigned base;
      int cut;
      env.sink.set_mode(SINK_RANDOM);
      env.sink.ready_percent = 50;
      cut = urange(1, beats - 2);
      base = env.sink.beats_seen;
      for (int cycle = 0; (env.sink.beats_seen - base) % beats != cut || !env.vif.m_out.tvalid;
           cycle++) begin
        if (cycle > 40000) tb_fail("decoded stream never stopped part-way through a job");
        if (sb.outstanding() < 2) env.job_with_frame(env.desc(0, urange(2, 6)), env.encoded_frame(0, 6.0));
        env.wait_cycles(1);
      end

      // output ready from the reset on, and nothing left to send after it
      env.sink.set_mode(SINK_ALWAYS);
      env.reset_block(urange(1, 4));
      seen_before = out_transfers;
      env.wait_cycles(300);
      if (out_transfers != seen_before) tb_fail($sformatf("%0d decoded beats after reset", out_transfers - seen_before));
      host.read_expect(REG_STATUS, 1, '1, "STATUS idle after a reset during output");
      env.load_code(0, env.case_short);
      traffic(3, '{0}, '{6.0}, 1, 0, 0, 4, 0, 0);
      env.wait_done();
      if (out_transfers != seen_before + 3 * beats) begin
        tb_fail($sformatf("%0d decoded beats for 3 jobs of %0d beats", out_transfers - seen_before, beats));
      end
    end
    finish_traffic();
  endtask

  // early termination and the LLR shift changed between pushes under traffic
  task automatic t_et_shift();
    env.load_code(0, env.case_short);
    env.sink.set_mode(SINK_RANDOM);
    for (int round = 0; round < 4; round++) begin
      logic [31:0] status;
      int refused;
      bit accepted;
      traffic(6, '{0}, '{5.0, 6.5}, 2, 1, 10, 6, 0, 1);
      host.read_value(REG_TAB_STATUS, status);
      while (status[2]) begin
        env.wait_cycles(20);
        host.read_value(REG_TAB_STATUS, status);
      end
      env.write_image(0, env.case_short, $sformatf("llr_shift=%0d", urange(0, 5)), refused);
      if (refused != 0) tb_fail("table writes refused with the shadow free");
      env.commit(0, accepted);
      if (!accepted) tb_fail("commit refused");
    end
    traffic(6, '{0}, '{5.0, 6.5}, 2, 1, 10, 6, 0, 1);
    finish_traffic();
  endtask

  // smallest legal code and block column counts that P does not divide
  task automatic t_small_code();
    env.load_code(0, env.smallest_case());
    env.load_code(1, "c1920");
    env.load_code(2, env.case_short, "nb=31");
    for (int n = 0; n < 12; n++) begin
      int slot;
      dj_frame frame;
      slot = n % 3;
      frame = (slot == 2) ? env.zero_codeword_frame(env.code_of(slot), 4.0 + real'(n % 4))
                          : env.encoded_frame(slot, 4.0 + real'(n % 4));
      env.job_with_frame(env.desc(slot, urange(2, 8), urange(0, 2), chance(50)), frame);
    end
    env.job_with_frame(env.desc(0, 3), env.random_frame(env.code_of(0).t, 60));
    finish_traffic();
  endtask

  // circulants below the lane count, column weight 4
  task automatic t_z_codes();
    int slots[$];
    env.load_code(0, env.case_short);
    env.load_code(2, "w4");
    slots = '{0, 2};
    if (long_code_fits()) begin
      env.load_code(1, env.case_long);
      slots.push_back(1);
    end
    if (env.cfg.lanes >= 80) begin
      env.load_code(3, "z80");
      slots.push_back(3);
    end
    for (int n = 0; n < 3; n++) begin
      foreach (slots[m]) begin
        env.job_with_frame(env.desc(slots[m], 0, 0, 1), env.encoded_frame(slots[m], 0.0, 1));
        env.job_with_frame(env.desc(slots[m], 6, n % 3, 1), env.encoded_frame(slots[m], 6.0));
      end
    end
    finish_traffic();
  endtask

  // heavy shortening at low SNR
  task automatic t_shortened();
    dj_code_info code;
    int n_short;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    n_short = code.kb * code.z - 3 * code.z - 5;
    env.load_code(1, env.case_short, $sformatf("n_short=%0d", n_short));
    env.load_code(2, env.case_short, $sformatf("n_short=%0d q=4", n_short / 2));
    for (int n = 0; n < 10; n++) begin
      int slot;
      slot = (n % 2) + 1;
      env.job_with_frame(env.desc(slot, 10, urange(0, 2), n % 3 == 0),
                         env.encoded_frame(slot, (n < 5) ? -1.0 : 1.0));
    end
    finish_traffic();
  endtask

  // limits 0 (register), 1 and 31
  task automatic t_limits();
    bit error;
    env.load_code(0, env.case_short);
    error = env.model.limit(3);
    host.write_expect(REG_ITER_LIMIT, 3, error ? RESP_SLVERR : RESP_OKAY, "ITER_LIMIT 3");
    env.job_with_frame(env.desc(0, 0, 0, 0), env.encoded_frame(0, 0.5));
    env.job_with_frame(env.desc(0, 0, 1, 0), env.encoded_frame(0, 0.5));
    env.wait_cycles(5);
    error = env.model.limit(5);
    host.write_expect(REG_ITER_LIMIT, 5, error ? RESP_SLVERR : RESP_OKAY, "ITER_LIMIT 5");
    env.job_with_frame(env.desc(0, 0, 0, 0), env.encoded_frame(0, 0.5));
    for (int n = 0; n < 3; n++) begin
      env.job_with_frame(env.desc(0, 1, n % 3, 0), env.encoded_frame(0, 0.5));
      env.job_with_frame(env.desc(0, 31, n % 3, 0), env.encoded_frame(0, 0.5));
      env.job_with_frame(env.desc(0, 31, n % 3, 1), env.encoded_frame(0, -2.0));
    end
    finish_traffic();
  endtask

  // several punctured lanes per information column, moderate SNR
  task automatic t_puncture();
    int passes;
    env.load_code(0, env.case_short, "q=6");
    // full min-sum mode sees punctured bits as erasures, so it must decode most frames
    for (int n = 0; n < 10; n++) begin
      env.job_with_frame(env.desc(0, 12, 2, 1), env.encoded_frame(0, 7.0));
    end
    finish_traffic();
    passes = int'(sb.decoded) - int'(sb.fails);
    $display("METRIC puncture_pass %0d of %0d", passes, sb.decoded);
    if (passes < 8) tb_fail($sformatf("only %0d of 10 punctured frames decoded", passes));
    // split mode loses much more to puncturing, so it is only compared with the model
    for (int n = 0; n < 4; n++) begin
      env.job_with_frame(env.desc(0, 12, 1, 1), env.encoded_frame(0, 7.0));
    end
    finish_traffic();
  endtask

  task automatic t_short_long();
    dj_code_info code;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    for (int n = 0; n < 8; n++) begin
      dj_frame frame;
      frame = env.encoded_frame(0, 6.0);
      case (n % 4)
        0: frame.beats = code.beats() - urange(1, code.beats() - 1);
        1: frame.beats = code.beats() + urange(1, 5);
        2: frame.beats = 1;
        default: frame.beats = 0;
      endcase
      env.job_with_frame(env.desc(0, 6, 0, 1), frame, (n % 2 == 1) ? 25 : 0);
    end
    finish_traffic();
    env.expect_err_bit(2, 1, "short and long frames");
  endtask

  // codes with no listed positions, so a job ends with its information block columns
  task automatic t_nfix_zero();
    string small_case;
    small_case = env.smallest_case();
    env.load_code(0, env.case_short, "nfix=0");
    env.load_code(1, env.case_short, "nfix=0 n_short=5");
    env.load_code(2, small_case, "nfix=0");
    env.load_code(3, small_case, "nfix=0 n_short=9 q=2");
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    for (int n = 0; n < 16; n++) begin
      int slot;
      slot = n % 4;
      env.job_with_frame(env.desc(slot, urange(2, 8), urange(0, 2), chance(50), chance(50)),
                         env.encoded_frame(slot, (n < 4) ? 0.0 : 5.5, n < 4), 10);
    end
    finish_traffic();
    foreach (sb.finished_q[n]) begin
      dj_job job;
      job = sb.finished_q[n];
      if (job.nbits != job.code.kb * job.code.z - job.code.n_short) begin
        tb_fail($sformatf("%s: %0d information bits on a code with no listed positions", job.name(),
                          job.nbits));
      end
    end
    if (sb.decoded != 16) tb_fail($sformatf("%0d of 16 jobs decoded", sb.decoded));
  endtask

  // jobs on all eight code slots
  task automatic t_slots_high();
    string cases[8];
    string overrides[8];
    int order[8];
    int decoded[8];
    int reloaded;
    int refused;
    bit accepted;
    cases = '{env.case_short, "w4", env.smallest_case(), "c1920", "c1920", env.case_short, "w4",
              env.case_short};
    overrides = '{"", "", "", "", "mode=1 k_full=6", "n_short=200 llr_shift=1", "q=2",
                  "q=1 n_short=50"};
    if (long_code_fits()) begin
      cases[7] = env.case_long;
      overrides[7] = "";
    end
    for (int slot = 7; slot >= 0; slot--) env.load_code(slot, cases[slot], overrides[slot]);
    for (int slot = 0; slot < 8; slot++) env.expect_tab_status(slot, 0, "after loading every slot");

    // rounds in random slot order
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    for (int round = 0; round < 4; round++) begin
      foreach (order[n]) order[n] = n;
      for (int n = 7; n > 0; n--) begin
        int pick;
        int held;
        pick = int'(urange(0, n));
        held = order[n];
        order[n] = order[pick];
        order[pick] = held;
      end
      foreach (order[n]) begin
        int slot;
        slot = order[n];
        env.throttle(8);
        env.job_with_frame(env.desc(slot, (round == 0) ? 0 : urange(2, 12), urange(0, 2),
                                    round == 0 || chance(50), chance(50)),
                           env.encoded_frame(slot, 4.5 + 0.5 * real'(urange(0, 5)), round == 0),
                           10);
      end

      // new code on slot 5 with jobs bound
      if (round == 1) begin
        env.write_image(5, "w4", "n_short=64", refused);
        if (refused != 0) tb_fail("writes to the free shadow of slot 5 refused");
        env.commit(5, accepted);
        if (!accepted) tb_fail("commit of slot 5 refused");
      end
    end
    finish_traffic();

    foreach (decoded[slot]) decoded[slot] = 0;
    reloaded = 0;
    foreach (sb.finished_q[n]) begin
      dj_job job;
      job = sb.finished_q[n];
      if (job.reject) continue;
      decoded[job.slot]++;
      if (job.slot == 5 && job.code.case_name == "w4") reloaded++;
    end
    foreach (decoded[slot]) begin
      if (decoded[slot] != 4) begin
        tb_fail($sformatf("slot %0d decoded %0d of 4 jobs", slot, decoded[slot]));
      end
    end
    if (reloaded != 2) begin
      tb_fail($sformatf("slot 5 decoded %0d jobs on its new code, not 2", reloaded));
    end
    for (int slot = 0; slot < 8; slot++) env.expect_tab_status(slot, 0, "after the traffic");
  endtask

  // The model pairs a frame with the oldest job that waits for one, so it is asked only while no
  // pushed job waits. The job is pushed, decoded and retired in the model alone.
  function logic [47:0] model_result(int slot, int limit, int mode, dj_frame frame);
    logic [31:0] descriptor;
    logic [47:0] user;
    if (sb.pushed_q.size() != 0) tb_fail("model asked about a frame while a job waits for one");
    descriptor = env.desc(slot, limit, mode, 1);
    if (env.model.push(descriptor)) tb_fail($sformatf("model rejects a job on slot %0d", slot));
    dj_line_begin($sformatf("frame %0d", frame.llr.size()));
    dj_hex_begin();
    foreach (frame.llr[n]) dj_hex_push(int'(frame.llr[n]), 8);
    dj_hex_end();
    void'(env.model.send());
    env.model.expect_word("exp");
    if ($sscanf(dj_tok(2), "%h", user) != 1) tb_fail("model frame reply has no user field");
    env.model.done(int'(dj_tok_dec(1)));
    return user;
  endfunction

  // search for a pass at a given iteration
  function dj_frame frame_passing_at(int iters, int slot, int limit, int mode, real snrs[$],
                                     int bound);
    for (int n = 0; n < bound; n++) begin
      dj_frame frame;
      dj_cpl_t user;
      frame = env.encoded_frame(slot, snrs[n%snrs.size()]);
      user = model_result(slot, limit, mode, frame);
      if (user.pass && user.iters == 5'(iters)) begin
        $display("METRIC et_limit_search iters %0d limit %0d mode %0d found after %0d frames at %.2f dB",
                 iters, limit, mode, n + 1, snrs[n%snrs.size()]);
        frame.kind = {frame.kind, $sformatf(", passes at iteration %0d", iters)};
        return frame;
      end
    end
    tb_fail($sformatf("no frame passing at iteration %0d in %0d tries (limit %0d, mode %0d)",
                      iters, bound, limit, mode));
    return null;
  endfunction

  // early termination at iterations 7 and 8
  task automatic t_et_limit();
    int limits[5] = '{12, 12, 31, 0, 12};
    int modes[5] = '{1, 1, 2, 0, 1};
    int iters[5] = '{8, 8, 8, 8, 7};
    dj_frame frames[5];
    int tags[$];
    int found;
    env.load_code(0, env.case_short);
    host.read_expect(REG_ITER_LIMIT, 8, '1, "ITER_LIMIT before the search");

    // These SNRs lie near the waterfall of each mode, where a few frames in a hundred pass at
    // iteration 8.
    foreach (frames[n]) begin
      real snrs[$];
      if (modes[n] == 2) snrs = '{3.25, 3.5, 3.75, 4.0, 4.25};
      else snrs = '{4.0, 4.25, 4.5, 4.75, 5.0};
      frames[n] = frame_passing_at(iters[n], 0, limits[n], modes[n], snrs, 400);
    end

    // each behind a quicker frame
    env.sink.set_mode(SINK_RANDOM);
    foreach (frames[n]) begin
      logic [31:0] descriptor;
      env.job_with_frame(env.desc(0, 12, 1, 1), env.encoded_frame(0, 6.0), 10);
      descriptor = env.desc(0, limits[n], modes[n], 1);
      tags.push_back(int'(descriptor[31:16]));
      env.job_with_frame(descriptor, frames[n], 10);
    end
    finish_traffic();

    found = 0;
    foreach (sb.finished_q[n]) begin
      dj_cpl_t user;
      int wanted;
      user = sb.finished_q[n].seen_user;
      wanted = -1;
      foreach (tags[m]) if (int'(user.tag) == tags[m]) wanted = m;
      if (wanted < 0) continue;
      found++;
      if (!user.pass || user.iters != 5'(iters[wanted])) begin
        tb_fail($sformatf("%s: pass %0d after %0d iterations, the model passes it at %0d",
                          sb.finished_q[n].name(), user.pass, user.iters, iters[wanted]));
      end
    end
    if (found != 5) tb_fail($sformatf("%0d of 5 searched frames delivered", found));
  endtask

  task automatic t_stats();
    env.load_code(0, env.case_short);
    env.job_with_frame(env.desc(7, 0, 0, 1), env.random_frame(64, 10));
    traffic(10, '{0}, '{4.0, 7.0}, 2, 1, 0, 6, 0, 1);
    finish_traffic();
    env.check_stats();
    host.write_expect(REG_CTRL, 1, RESP_OKAY, "CTRL clear");
    sb.clear_stats();
    env.check_stats();
  endtask

  // full mode against split mode on one code
  task automatic t_full_mode();
    env.load_code(0, env.case_short);
    env.load_code(1, env.case_short, "mode=1 k_full=7");
    for (int n = 0; n < 6; n++) begin
      dj_frame frame;
      frame = env.encoded_frame(0, 5.5);
      env.job_with_frame(env.desc(0, 8, 2, n % 2 == 1), frame);
      env.wait_done();
      env.job_with_frame(env.desc(1, 8, 0, n % 2 == 1), env.encoded_frame(1, 5.5));
    end
    traffic(8, '{0, 1}, '{5.0, 6.5}, 2, 1, 0, 4, 0, 1);
    finish_traffic();
  endtask

  // steady-state cycles per frame, 8 fixed iterations, no backpressure
  task automatic measure_rate(int slot, int mode, int count, output real rate, input int check = 0);
    longint unsigned first;
    longint unsigned last;
    int start;
    start = sb.first_beat_cycles.size();
    for (int n = 0; n < count; n++) begin
      env.throttle(30);
      env.job_with_frame(env.desc(slot, 8, mode, 0, 0, -1, check), env.encoded_frame(slot, 3.0));
    end
    env.wait_done();
    first = sb.first_beat_cycles[start+4];
    last = sb.first_beat_cycles[start+count-1];
    rate = real'(last - first) / real'(count - 5);
  endtask

  task automatic t_throughput(bit full);
    real rate;
    real approx_rate;
    string target;
    string mode_name;

    // a string from a conditional operator is padded to the longer operand
    mode_name = "split";
    if (full) mode_name = "full";
    env.load_code(0, env.case_short);
    measure_rate(0, full ? 2 : 1, 40, rate);
    target = parts() == 4 ? "limit 72" : $sformatf("no target at %0d partitions", parts());
    $display("METRIC cycles_per_frame_2048_%s %.2f %s", mode_name, rate, target);

    // the same measurement with the approximate check node
    measure_rate(0, full ? 2 : 1, 40, approx_rate, 2);
    $display("METRIC cycles_per_frame_2048_%s_approx %.2f %s", mode_name, approx_rate, target);

    // the targets are stated for 4 partitions, where a pass of this code is 8 cycles
    if (parts() == 4 && rate > 72.0) tb_fail($sformatf("%.2f cycles per 2,048-bit frame, target 72", rate));
    if (parts() == 4 && approx_rate > 72.0) begin
      tb_fail($sformatf("%.2f cycles per 2,048-bit frame with the approximate check node, target 72",
                        approx_rate));
    end

    // no cycles lost to the approximate check node, on every build
    if (approx_rate > rate) begin
      tb_fail($sformatf("%.2f cycles per 2,048-bit frame with the approximate check node, %.2f exact",
                        approx_rate, rate));
    end
    env.check_idle();
  endtask

  task automatic t_throughput_long();
    string target;
    if (!long_code_fits()) begin
      tb_skip($sformatf("the 5,256-bit code needs 73 lanes, the build has %0d", env.cfg.lanes));
      return;
    end
    env.load_code(1, env.case_long);
    target = parts() == 4 ? "limit 160" : $sformatf("no target at %0d partitions", parts());

    // split and full mode, each with both check nodes
    for (int mode = 1; mode <= 2; mode++) begin
      real exact_rate;
      for (int check = 1; check <= 2; check++) begin
        real rate;
        string name;
        name = (mode == 2) ? "full" : "split";
        if (check == 2) name = {name, "_approx"};
        measure_rate(1, mode, 24, rate, check);
        $display("METRIC cycles_per_frame_5256_%s %.2f %s", name, rate, target);
        if (parts() == 4 && rate > 160.0) begin
          tb_fail($sformatf("%.2f cycles per 5,256-bit frame (%s), target 160", rate, name));
        end
        if (check == 1) begin
          exact_rate = rate;
        end else if (rate > exact_rate) begin
          tb_fail($sformatf("%.2f cycles per 5,256-bit frame (%s), %.2f exact", rate, name,
                            exact_rate));
        end
      end
    end
    env.check_idle();
  endtask

  // activity per frame with early termination against 8 fixed iterations
  task automatic activity_run(bit et, real snr, int count, output real per_frame,
                              output real mean_iters);
    longint start;
    int unsigned iters_before;
    int unsigned decoded_before;
    env.wait_cycles(10);
    start = dj_act_total();
    iters_before = sb.iteration_sum;
    decoded_before = sb.decoded;
    for (int n = 0; n < count; n++) begin
      env.throttle(30);
      env.job_with_frame(env.desc(0, 8, 0, et, 0), env.encoded_frame(0, snr));
    end
    env.wait_done();
    env.wait_cycles(10);
    per_frame = real'(dj_act_total() - start) / real'(count);
    mean_iters = real'(sb.iteration_sum - iters_before) / real'(sb.decoded - decoded_before);
  endtask

  task automatic t_activity();
    real fixed;
    real early;
    real fixed_iters;
    real early_iters;
    real ratio;
    real snr;
    snr = 7.5;
    void'($value$plusargs("ACT_SNR=%f", snr));
    env.load_code(0, env.case_short);
    activity_run(0, snr, 16, fixed, fixed_iters);
    activity_run(1, snr, 16, early, early_iters);
    if (fixed <= 0.0) tb_fail("no activity measured; are the monitors bound?");
    ratio = early / fixed;
    $display("METRIC activity_per_frame fixed8 %.0f early %.0f ratio %.3f mean_iters %.2f limit 0.45",
             fixed, early, ratio, early_iters);
    if (early_iters > 3.0) begin
      tb_fail($sformatf("model averages %.2f iterations at %.1f dB, more than 3", early_iters, snr));
    end
    if (ratio > 0.45) tb_fail($sformatf("activity ratio %.3f, target 0.45", ratio));
    env.check_idle();
  endtask

  function dj_frame copy_frame(dj_frame frame);
    dj_frame copy;
    copy = new();
    copy.llr = frame.llr;
    copy.kind = frame.kind;
    copy.noiseless = frame.noiseless;
    copy.have_codeword = frame.have_codeword;
    copy.info = frame.info;
    copy.tx = frame.tx;
    copy.all_zero = frame.all_zero;
    return copy;
  endfunction

  // The generator is set to the same state before every run, so host delays and the padding of
  // the last beat repeat, and two runs of the same frames differ only in the check node.
  task automatic activity_window(int slot, int mode, bit et, int checks[$], dj_frame frames[$],
                                 longint unsigned state, output longint total,
                                 output real mean_iters);
    longint start;
    int unsigned iters_before;
    int unsigned decoded_before;
    random_state = state;
    env.wait_cycles(10);
    start = dj_act_total();
    iters_before = sb.iteration_sum;
    decoded_before = sb.decoded;
    foreach (frames[n]) begin
      env.throttle(30);
      env.job_with_frame(env.desc(slot, 8, mode, et, 0, -1, checks[n%checks.size()]),
                         copy_frame(frames[n]));
    end
    env.wait_done();
    env.wait_cycles(10);
    total = dj_act_total() - start;
    mean_iters = real'(sb.iteration_sum - iters_before) / real'(sb.decoded - decoded_before);
  endtask

  // Every accumulator update of an approximate pass leaves the min2 gate of each used block row
  // off, which is LANES * (W - 1) bits. A pass makes Nb updates over all partitions.
  function longint min2_bits_per_frame(dj_code_info code);
    return 64'(8 * code.nb * code.mb) * 64'(env.cfg.lanes) * 64'(env.cfg.msg_w - 1);
  endfunction

  task automatic activity_fixed(int slot, int mode, int count);
    dj_code_info code;
    dj_frame frames[$];
    real snrs[4] = '{7.5, 2.5, 4.0, 5.5};
    longint unsigned state;
    longint saving;
    longint exact;
    longint approx;
    longint repeated;
    longint mixed;
    real iters;
    string what;
    int approx_jobs;
    string mode_name;
    code = env.code_of(slot);
    approx_jobs = (count + 1) / 2;
    saving = min2_bits_per_frame(code);
    mode_name = "split";
    if (mode == 2) mode_name = "full";
    what = $sformatf("%s %s mode", code.case_name, mode_name);
    for (int n = 0; n < count; n++) frames.push_back(env.encoded_frame(slot, snrs[n%4]));
    state = random_state;

    // each frame alone
    foreach (frames[n]) begin
      activity_window(slot, mode, 0, '{1}, '{frames[n]}, state, exact, iters);
      activity_window(slot, mode, 0, '{2}, '{frames[n]}, state, approx, iters);
      if (exact - approx != saving) begin
        tb_fail($sformatf({"%s, frame %0d (%s): activity %0d exact, %0d approximate, ",
                           "difference %0d, expected D = %0d"}, what, n, frames[n].kind, exact,
                          approx, exact - approx, saving));
      end
    end

    // back to back, then with both choices in the two decoding slots at once
    activity_window(slot, mode, 0, '{1}, frames, state, exact, iters);
    activity_window(slot, mode, 0, '{2}, frames, state, approx, iters);
    activity_window(slot, mode, 0, '{1}, frames, state, repeated, iters);
    activity_window(slot, mode, 0, '{2, 1}, frames, state, mixed, iters);
    $display("METRIC activity_approx_fixed8 %s %s per_frame exact %.0f approx %.0f difference %.0f D %0d",
             code.case_name, mode_name, real'(exact) / real'(count),
             real'(approx) / real'(count), real'(exact - approx) / real'(count), saving);
    if (repeated != exact) begin
      tb_fail($sformatf("%s: %0d frames exact gave activity %0d, then %0d on a second run", what,
                        count, exact, repeated));
    end
    if (exact - approx != 64'(count) * saving) begin
      tb_fail($sformatf({"%s, %0d frames back to back: activity %0d exact, %0d approximate, ",
                         "%.1f per frame fewer, expected D = %0d"}, what, count, exact, approx,
                        real'(exact - approx) / real'(count), saving));
    end
    if (exact - mixed != longint'(approx_jobs) * saving) begin
      tb_fail($sformatf({"%s, %0d frames alternating approximate and exact: activity %0d, ",
                         "all exact %0d, difference %0d, expected %0d"}, what, count, mixed,
                        exact, exact - mixed, longint'(approx_jobs) * saving));
    end
  endtask

  task automatic t_activity_approx();
    string cases[$];
    dj_frame frames[$];
    longint unsigned state;
    longint exact;
    longint approx;
    longint idle_start;
    real exact_iters;
    real approx_iters;
    real snr;
    snr = 7.5;
    void'($value$plusargs("ACT_SNR=%f", snr));
    cases.push_back(env.case_short);
    if (long_code_fits()) cases.push_back(env.case_long);
    foreach (cases[slot]) env.load_code(slot, cases[slot]);

    // 8 fixed iterations
    foreach (cases[slot]) begin
      activity_fixed(slot, 1, 4);
      activity_fixed(slot, 2, 4);
    end

    // no enable while idle after approximate jobs
    env.wait_cycles(10);
    idle_start = dj_act_total();
    env.wait_cycles(200);
    if (dj_act_total() != idle_start) begin
      tb_fail($sformatf("%0d enable bits in 200 idle cycles after approximate jobs",
                        dj_act_total() - idle_start));
    end

    // early termination at the SNR of the activity test
    for (int n = 0; n < 16; n++) frames.push_back(env.encoded_frame(0, snr));
    state = random_state;
    activity_window(0, 0, 1, '{1}, frames, state, exact, exact_iters);
    activity_window(0, 0, 1, '{2}, frames, state, approx, approx_iters);
    $display("METRIC activity_approx_early %s %.1f dB per_frame exact %.0f approx %.0f ratio %.3f mean_iters exact %.2f approx %.2f",
             cases[0], snr, real'(exact) / 16.0, real'(approx) / 16.0, real'(approx) / real'(exact),
             exact_iters, approx_iters);
    env.check_idle();
  endtask

  // statistics counters written near all ones, so that they saturate
  task automatic preload_stats(logic [31:0] values[$]);
    if (!stat_preload_bound) tb_fail("the statistics counters cannot be preloaded in this build");
    foreach (values[n]) stat_preload_q.push_back('{n, values[n]});
    env.wait_cycles(3);
    if (stat_preload_q.size() != 0) tb_fail("statistics preload not taken");
  endtask

  // preload plus the count seen on the stream, held at all ones
  task automatic expect_stat(logic [11:0] address, logic [31:0] preload, longint unsigned count,
                             string what);
    longint unsigned sum;
    logic [31:0] wanted;
    sum = 64'(preload) + count;
    wanted = (sum > 64'hffff_ffff) ? '1 : 32'(sum);
    host.read_expect(address, wanted, '1, $sformatf("%s, preload 0x%08x and %0d counted", what,
                                                    preload, count));
  endtask

  task automatic expect_stats_from(logic [31:0] preload[$]);
    expect_stat(REG_STAT_FRAMES, preload[0], 64'(sb.decoded), "STAT_FRAMES");
    expect_stat(REG_STAT_FAILS, preload[1], 64'(sb.fails), "STAT_FAILS");
    expect_stat(REG_STAT_REJECTS, preload[2], 64'(sb.rejects), "STAT_REJECTS");
    expect_stat(REG_STAT_CORRECTED, preload[3], sb.corrected, "STAT_CORRECTED");
    for (int n = 0; n < 32; n++) begin
      expect_stat(REG_STAT_HIST + 12'(4 * n), preload[4+n], 64'(sb.hist[n]),
                  $sformatf("STAT_HIST[%0d]", n));
    end
  endtask

  // Noise frames never converge, so they fail at their limit. The preload is a state that
  // traffic can reach: every earlier frame failed at iteration 3. Phase one leaves every counter
  // but STAT_REJECTS below all ones and phase two takes each one past it.
  task automatic t_stats_sat();
    localparam logic [31:0] TOP = '1;
    dj_code_info code;
    dj_frame noise[5];
    longint unsigned flips[5];
    longint unsigned later_flips;
    logic [31:0] preload[$];
    env.load_code(0, env.case_short);
    code = env.code_of(0);

    // flips of the noise frames from the model
    foreach (noise[n]) begin
      dj_cpl_t user;
      noise[n] = env.random_frame(code.t, 24);
      noise[n].kind = "noise";
      user = model_result(0, 3, 0, noise[n]);
      if (user.pass || user.iters != 5'd3) begin
        tb_fail($sformatf("noise frame %0d: pass %0d after %0d iterations in the model", n,
                          user.pass, user.iters));
      end
      flips[n] = 64'(user.flips);
    end
    later_flips = flips[1] + flips[2] + flips[3] + flips[4];
    if (later_flips < 2) tb_fail($sformatf("noise frames flip only %0d bits", later_flips));

    preload = '{TOP - 4, TOP - 4, TOP - 1, 32'(64'(TOP) - flips[0] - (later_flips + 1) / 2)};
    for (int n = 0; n < 32; n++) preload.push_back((n == 3) ? TOP - 4 : 0);
    preload_stats(preload);
    expect_stats_from(preload);

    // phase one: iterations 1 and 3, one reject
    env.sink.set_mode(SINK_RANDOM);
    env.job_with_frame(env.desc(7, 0, 0, 1), env.random_frame(64, 10));
    env.job_with_frame(env.desc(0, 31, 0, 1), env.encoded_frame(0, 0.0, 1));
    env.job_with_frame(env.desc(0, 3, 0, 1), noise[0]);
    finish_traffic();
    if (sb.corrected != flips[0]) tb_fail("phase one flip count differs from the model");
    expect_stats_from(preload);
    host.read_expect(REG_STAT_REJECTS, TOP, '1, "STAT_REJECTS at the top");

    // phase two: four more at iteration 3, two at iteration 1, two rejects
    for (int n = 0; n < 2; n++) begin
      env.job_with_frame(env.desc(7, 0, 0, 1), env.random_frame(64, 10));
      env.job_with_frame(env.desc(0, 31, 0, 1), env.encoded_frame(0, 0.0, 1));
    end
    for (int n = 1; n < 5; n++) env.job_with_frame(env.desc(0, 3, 0, 1), noise[n]);
    finish_traffic();
    if (sb.decoded != 8 || sb.fails != 5 || sb.hist[3] != 5 || sb.rejects != 3) begin
      tb_fail($sformatf("%0d frames, %0d fails, %0d at iteration 3 and %0d rejects counted",
                        sb.decoded, sb.fails, sb.hist[3], sb.rejects));
    end
    expect_stats_from(preload);
    host.read_expect(REG_STAT_FRAMES, TOP, '1, "STAT_FRAMES saturated");
    host.read_expect(REG_STAT_FAILS, TOP, '1, "STAT_FAILS saturated");
    host.read_expect(REG_STAT_REJECTS, TOP, '1, "STAT_REJECTS saturated");
    host.read_expect(REG_STAT_CORRECTED, TOP, '1, "STAT_CORRECTED saturated");
    host.read_expect(REG_STAT_HIST + 12'(12), TOP, '1, "STAT_HIST[3] saturated");

    // clear, then counting again from zero
    host.write_expect(REG_CTRL, 1, RESP_OKAY, "CTRL clear");
    sb.clear_stats();
    env.check_stats();
    env.job_with_frame(env.desc(7, 0, 0, 1), env.random_frame(64, 10));
    env.job_with_frame(env.desc(0, 31, 0, 1), env.encoded_frame(0, 0.0, 1));
    env.job_with_frame(env.desc(0, 3, 0, 1), noise[0]);
    finish_traffic();
    env.check_stats();
  endtask

  // decode results by result order, with the cycle each was seen
  longint unsigned result_cycle[int unsigned];

  task automatic record_results();
    int unsigned seen;
    seen = hd_monitor.done_count;
    forever begin
      @(negedge env.vif.clk);
      while (seen != hd_monitor.done_count) result_cycle[seen++] = env.vif.cycle;
    end
  endtask

  // One group of jobs, an optional head frame at limit 31 that never converges and then
  // one-iteration frames. The cycles run from the first push to the last output beat.
  task automatic r13_group(bit head, int quick, output longint unsigned cycles,
                           output int unsigned first);
    longint unsigned start;
    env.wait_done();
    env.wait_cycles(20);
    first = sb.finished_q.size();
    start = env.vif.cycle;
    if (head) begin
      dj_frame frame;
      frame = env.random_frame(env.code_of(0).t, 24);
      frame.kind = "noise";
      env.job_with_frame(env.desc(0, 31, 0, 1), frame);
    end
    for (int n = 0; n < quick; n++) begin
      env.job_with_frame(env.desc(0, 31, 0, 1), env.encoded_frame(0, 0.0, 1));
    end
    env.wait_done();
    cycles = sb.last_output_cycle - start;
  endtask

  // result cycles of jobs first to first + count - 1, from the first result to the last
  function longint unsigned result_span(int unsigned first, int count);
    longint unsigned low;
    longint unsigned high;
    low = '1;
    high = 0;
    for (int n = 0; n < count; n++) begin
      longint unsigned at;
      at = result_cycle[sb.finished_q[first+n].done_order];
      if (at < low) low = at;
      if (at > high) high = at;
    end
    return high - low;
  endfunction

  // A long head frame keeps its hard-decision buffer while the partner slot's results fill the
  // others, and the partner then waits for the head's output. Without that wait the group would
  // take no less than the head frame alone followed by the quick frames' output at the rate of
  // frames that wait in full buffers, which is the bound the loss is taken against.
  task automatic t_r13();
    localparam int QUICK = 12;
    localparam int GROUPS = 3;
    longint unsigned quick_cycles;
    longint unsigned quick_span;
    longint unsigned head_cycles;
    longint unsigned mixed_cycles;
    longint unsigned mixed_span;
    longint unsigned output_gaps;
    real mixed;
    real bound;
    real gap;
    int unsigned first;
    int hd_bufs;
    int offset;
    hd_bufs = int'(env.cfg.hd_bufs);
    if (hd_bufs < 3) tb_fail($sformatf("%0d hard-decision buffers, the test needs 3", hd_bufs));
    env.load_code(0, env.case_short);
    fork
      record_results();
    join_none

    r13_group(0, QUICK, quick_cycles, first);
    quick_span = result_span(first, QUICK);
    r13_group(1, 0, head_cycles, first);
    if (sb.finished_q[first].seen_user[4:0] != 5'd31) tb_fail("head frame alone ended before its limit");

    mixed_cycles = 0;
    mixed_span = 0;
    output_gaps = 0;
    for (int group = 0; group < GROUPS; group++) begin
      longint unsigned cycles;
      dj_job head_job;
      int ahead;
      r13_group(1, QUICK, cycles, first);
      mixed_cycles += cycles;
      mixed_span += result_span(first + 1, QUICK);
      head_job = sb.finished_q[first];
      if (head_job.seen_user[4:0] != 5'd31) tb_fail($sformatf("%s ended before its limit", head_job.name()));

      // every buffer but the head's holds a finished quick frame before the head's result
      ahead = 0;
      for (int n = 1; n <= QUICK; n++) begin
        if (sb.finished_q[first+n].done_order < head_job.done_order) ahead++;
      end
      if (ahead != hd_bufs - 1) begin
        tb_fail($sformatf("group %0d: %0d quick results before the head's, %0d buffers", group,
                          ahead, hd_bufs));
      end

      // first beats of the quick frames that waited in full buffers
      offset = sb.first_beat_cycles.size() - sb.finished_q.size();
      output_gaps += sb.first_beat_cycles[offset+first+hd_bufs-1]
                     - sb.first_beat_cycles[offset+first+1];
    end
    env.check_idle();

    mixed = real'(mixed_cycles) / GROUPS;
    gap = real'(output_gaps) / (GROUPS * (hd_bufs - 2));
    bound = real'(head_cycles) + QUICK * gap;
    $display("METRIC r13_cycles quick_alone %0d head_alone %0d mixed %.1f for %0d quick frames",
             quick_cycles, head_cycles, mixed, QUICK);
    $display("METRIC r13_partner_wait %.1f cycles per head frame, %0d quick results spread over %0d cycles alone and %.1f behind the head",
             real'(mixed_span) / GROUPS - real'(quick_span), QUICK, quick_span,
             real'(mixed_span) / GROUPS);
    $display("METRIC r13_loss %.1f cycles per head frame (%.1f%%), group %.1f cycles against a bound of %.1f, buffered output %.1f cycles per frame",
             mixed - bound, 100.0 * (mixed - bound) / bound, mixed, bound, gap);
    $display("METRIC r13_cycles_per_frame mixed %.1f bound %.1f quick_alone %.1f",
             mixed / (QUICK + 1), bound / (QUICK + 1), real'(quick_cycles) / QUICK);
  endtask

  // code-table writes under encoder and decoder traffic
  task automatic t_tab_traffic(string name);
    dj_tab_tests tab_tests;
    tab_tests = new(env, enc_tests);
    tab_tests.run(name);
  endtask
endclass
