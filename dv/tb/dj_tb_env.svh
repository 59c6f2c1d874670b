class dj_env;
  virtual dj_tb_if vif;
  dj_cfg_t cfg;
  dj_model model;
  dj_scoreboard sb;
  dj_axil_host host;
  dj_llr_driver driver;
  dj_out_sink sink;
  dj_cq_reader cq;

  // code tracking per slot and bank, mirrored from the model's replies
  dj_code_info bank_info[8][2];
  int active_bank[8];
  dj_code_info shadow_pending[8];

  string case_short = "c2048";
  string case_long = "c5256";
  real llr_scale = 0.0;
  int unsigned seed;
  int unsigned tag_counter;
  bit in_reset;
  longint unsigned reset_end_cycle;
  longint unsigned idle_violations;
  int unsigned silent_limit = 4000;

  function new(virtual dj_tb_if vif_in, dj_cfg_t cfg_in);
    vif = vif_in;
    cfg = cfg_in;
    model = new();
    sb = new(model, int'(cfg.parts));
    host = new(vif);
    driver = new(vif, sb);
    sink = new(vif, sb);
    sink.env = this;
    cq = new(host, sb);
    hd_monitor = new(int'(cfg.parts));
    sink.set_mode(SINK_ALWAYS);
    if (cfg.max_nb < 32) case_short = (cfg.max_mb < 6) ? "s4" : "s8";
    void'($value$plusargs("CASE_SHORT=%s", case_short));
    void'($value$plusargs("CASE_LONG=%s", case_long));
    void'($value$plusargs("LLR_SCALE=%f", llr_scale));
    void'($value$plusargs("SILENT_LIMIT=%d", silent_limit));
    forget_codes();
  endfunction

  function void forget_codes();
    foreach (active_bank[slot]) begin
      active_bank[slot] = 0;
      bank_info[slot][0] = null;
      bank_info[slot][1] = null;
      shadow_pending[slot] = null;
      sb.active_code[slot] = null;
    end
    if (hd_monitor != null) hd_monitor.forget_codes();
  endfunction

  function void start_model();
    string python;
    string command;
    python = "python3";
    void'($value$plusargs("PYTHON=%s", python));
    command = $sformatf("%s dv/model/dj_server.py --lanes %0d --parts %0d --msg-w %0d --cases dv/tests/cases",
                        python, cfg.lanes, cfg.parts, cfg.msg_w);
    void'($value$plusargs("MODEL_CMD=%s", command));
    model.open(command);
  endfunction

  function void start();
    fork
      driver.run();
      sink.run();
      cq.run();
      watch();
    join_none
  endfunction

  // the block leaves reset on the second rising edge after rst_n rises
  task automatic reset_block(int cycles = 5);
    in_reset = 1;
    vif.rst_n = 0;
    driver.on_reset();
    cq.enabled = 0;
    sb.clear();
    sb.clear_stats();
    repeat (cycles) @(posedge vif.clk);
    #1;
    vif.rst_n = 1;
    repeat (2) @(posedge vif.clk);
    #1;
    reset_end_cycle = vif.cycle;
    in_reset = 0;
    model.reset();
    forget_codes();
  endtask

  function int unsigned next_tag();
    tag_counter++;
    return (tag_counter * 40503) & 32'hffff;
  endfunction

  function logic [31:0] desc(int slot, int limit = 0, int mode = 0, bit et = 1, bit cpl = 0,
                             int tag = -1, int check = 0);
    dj_desc_t d;
    d = '0;
    d.code  = SLOT_W'(slot);
    d.limit = ITER_W'(limit);
    d.mode  = dj_mode_e'(mode);
    d.et    = et;
    d.cpl   = cpl;
    d.check = dj_check_e'(check);
    d.tag   = TAG_W'((tag < 0) ? next_tag() : tag);
    return d;
  endfunction

  // table loading through TAB_ADDR and TAB_DATA, expectations from the model
  task automatic write_words(int slot, tab_word_t words[$], output int refused);
    int next_region;
    int next_index;
    next_region = -1;
    next_index = -1;
    refused = 0;
    host.fast = words.size() > 16;
    foreach (words[w]) begin
      bit error;
      if (int'(words[w].region) != next_region || int'(words[w].index) != next_index) begin
        host.write_expect(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(words[w].region),
                                         12'(words[w].index)}, RESP_OKAY, "TAB_ADDR");
      end
      error = model.tab(slot, words[w]);
      host.write_expect(REG_TAB_DATA, words[w].data, error ? RESP_SLVERR : RESP_OKAY,
                        $sformatf("TAB_DATA slot %0d region %0d index %0d", slot,
                                  words[w].region, words[w].index));
      if (error) refused++;
      next_region = int'(words[w].region);
      next_index = int'(words[w].index) + 1;
    end
    host.fast = 0;
  endtask

  // The model writes every generator word of the largest build. A build with a narrower
  // generator holds fewer words per row and refuses the others, so they are left out here and
  // must be zero.
  function void drop_unheld(ref tab_word_t words[$]);
    int unsigned held;
    held = (cfg.max_nb * cfg.max_mb + 31) / 32;
    for (int w = words.size() - 1; w >= 0; w--) begin
      if (words[w].region != 32'(TAB_GEN) || words[w].index % 16 < held) continue;
      if (words[w].data != 0) begin
        tb_fail($sformatf("generator word %0d is not held by the build", words[w].index));
      end
      words.delete(w);
    end
  endfunction

  task automatic write_image(int slot, string case_name, string overrides, output int refused,
                             input bit params_only = 0);
    tab_word_t words[$];
    dj_code_info info;
    model.image(case_name, overrides, words);
    if (params_only) words = words.find(word) with (word.region == 0);
    drop_unheld(words);
    info = new();
    info.case_name = case_name;
    info.overrides = overrides;
    info.from_image(words);
    if (params_only && bank_info[slot][1-active_bank[slot]] != null) begin
      info.shift = bank_info[slot][1-active_bank[slot]].shift;
    end
    write_words(slot, words, refused);
    if (refused == 0) begin
      shadow_pending[slot] = info;
      bank_info[slot][1-active_bank[slot]] = info;
      hd_monitor.banks[slot][1-active_bank[slot]] = info;
    end
  endtask

  task automatic commit(int slot, output bit accepted);
    bit error;
    error = model.commit(slot);
    host.write_expect(REG_TAB_COMMIT, slot, error ? RESP_SLVERR : RESP_OKAY,
                      $sformatf("TAB_COMMIT slot %0d", slot));
    accepted = !error;
    if (accepted) begin
      active_bank[slot] = 1 - active_bank[slot];
      sb.active_code[slot] = bank_info[slot][active_bank[slot]];
    end
  endtask

  task automatic load_code(int slot, string case_name, string overrides = "",
                           bit must_commit = 1);
    int refused;
    bit accepted;
    write_image(slot, case_name, overrides, refused);
    if (refused != 0 && must_commit) begin
      tb_fail($sformatf("loading %s %s into slot %0d: %0d table writes refused", case_name,
                        overrides, slot, refused));
    end
    commit(slot, accepted);
    if (must_commit && !accepted) begin
      tb_fail($sformatf("commit of %s %s into slot %0d refused by the model", case_name,
                        overrides, slot));
    end
  endtask

  function dj_code_info code_of(int slot);
    return bank_info[slot][active_bank[slot]];
  endfunction

  // push, with the response the caller expects
  task automatic push(logic [31:0] descriptor, output dj_job job,
                      input dj_axil_resp_e wanted = RESP_OKAY);
    dj_axil_resp_e resp;
    host.write(REG_SQ_PUSH, descriptor, resp);
    if (resp != wanted) begin
      tb_fail($sformatf("push of 0x%08x: %s, expected %s (%0d jobs outstanding)", descriptor,
                        resp.name(), wanted.name(), sb.outstanding()));
    end
    job = null;
    if (resp != RESP_OKAY) return;
    job = new();
    job.desc = descriptor;
    job.slot = int'(descriptor[2:0]);
    job.limit = (descriptor[7:3] != 0) ? int'(descriptor[7:3]) : host.iter_limit;
    job.reject = model.push(descriptor);
    job.code = job.reject ? null : code_of(job.slot);
    if (!job.reject && job.code == null) begin
      tb_fail($sformatf("model accepted a job on slot %0d that the testbench never loaded",
                        job.slot));
    end
    sb.job_pushed(job);
  endtask

  // frames
  function real scale_for(dj_code_info code);
    if (llr_scale > 0.0) return llr_scale;
    return real'(1 << code.llr_shift);
  endfunction

  function dj_frame codeword_frame(dj_code_info code, bit info[], bit tx[], real ebn0_db,
                                   bit noiseless = 0);
    dj_frame frame;
    real ebn0;
    real sigma2;
    real sigma;
    real scale;
    frame = new();
    frame.kind = noiseless ? "noiseless codeword" : $sformatf("codeword at %.1f dB", ebn0_db);
    frame.noiseless = noiseless;
    frame.have_codeword = 1;
    frame.info = info;
    frame.tx = tx;
    frame.llr = new[tx.size()];
    ebn0 = 10.0 ** (ebn0_db / 10.0);
    sigma2 = 1.0 / (2.0 * code.rate() * ebn0);
    sigma = $sqrt(sigma2);
    scale = scale_for(code);
    foreach (tx[n]) begin
      real y;
      y = tx[n] ? -1.0 : 1.0;
      if (noiseless) begin
        frame.llr[n] = byte'(sat8(2.0 * y / sigma2 * scale));
      end else begin
        y = y + sigma * gauss();
        frame.llr[n] = byte'(sat8(2.0 * y / sigma2 * scale));
      end
    end
    return frame;
  endfunction

  function dj_frame encoded_frame(int slot, real ebn0_db, bit noiseless = 0, bit zero = 0);
    bit info[];
    bit tx[];
    dj_code_info code;
    code = code_of(slot);
    model.encode(slot, tb_random(), zero, info, tx);
    if (tx.size() != code.t || info.size() != code.kout) begin
      tb_fail($sformatf("model encode of slot %0d gave %0d/%0d bits, code %s", slot,
                        info.size(), tx.size(), code.describe()));
    end
    return codeword_frame(code, info, tx, ebn0_db, noiseless);
  endfunction

  // the all-zero codeword needs no generator, so it serves any shift set
  function dj_frame zero_codeword_frame(dj_code_info code, real ebn0_db);
    bit info[];
    bit tx[];
    dj_frame frame;
    info = new[code.kout];
    tx = new[code.t];
    frame = codeword_frame(code, info, tx, ebn0_db);
    return frame;
  endfunction

  function dj_frame constant_frame(int count, int value);
    dj_frame frame;
    frame = new();
    frame.kind = $sformatf("constant %0d", value);
    frame.all_zero = (value == 0);
    frame.llr = new[count];
    foreach (frame.llr[n]) frame.llr[n] = byte'(value);
    return frame;
  endfunction

  function dj_frame random_frame(int count, int magnitude);
    dj_frame frame;
    frame = new();
    frame.kind = "random";
    frame.llr = new[count];
    foreach (frame.llr[n]) frame.llr[n] = byte'(int'(urange(0, 2 * magnitude)) - magnitude);
    return frame;
  endfunction

  function void send(dj_frame frame, int gap_percent = 0);
    frame.gap_percent = gap_percent;
    driver.send(frame);
  endfunction

  // push one job and its frame
  task automatic job_with_frame(logic [31:0] descriptor, dj_frame frame, int gap_percent = 0);
    dj_job job;
    push(descriptor, job);
    send(frame, gap_percent);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.clk);
    #1;
  endtask

  // every pushed job out, checked, within a time-out
  task automatic wait_done(int timeout = 200000, string what = "");
    longint unsigned start;
    start = vif.cycle;
    while (sb.outputs != sb.pushed || driver.pending() != 0) begin
      @(posedge vif.clk);
      #1;
      if (vif.cycle - start > longint'(timeout)) begin
        tb_fail($sformatf("%s%0d jobs pushed, %0d out, %0d frames pending after %0d cycles",
                          (what == "") ? "" : {what, ": "}, sb.pushed, sb.outputs,
                          driver.pending(), timeout));
      end
    end

    // the specification makes a completion entry readable three cycles after the last beat
    repeat (3) @(posedge vif.clk);
    #1;
  endtask

  task automatic wait_outputs(int unsigned count, int timeout = 200000);
    longint unsigned start;
    start = vif.cycle;
    while (sb.outputs < count) begin
      @(posedge vif.clk);
      #1;
      if (vif.cycle - start > longint'(timeout)) begin
        tb_fail($sformatf("%0d outputs after %0d cycles, waiting for %0d", sb.outputs, timeout,
                          count));
      end
    end
  endtask

  // keep at most this many jobs pushed and not out
  task automatic throttle(int unsigned limit);
    while (sb.outstanding() >= limit) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  task automatic drain_cq();
    logic [31:0] status;
    host.read_value(REG_Q_STATUS, status);
    while (status[15:8] != 0) begin
      cq.pop_one();
      host.read_value(REG_Q_STATUS, status);
    end
    if (sb.cpl_q.size() != 0) begin
      tb_fail($sformatf("%0d completion entries never posted", sb.cpl_q.size()));
    end
  endtask

  // end of traffic: idle, queues empty
  task automatic check_idle();
    logic [31:0] status;
    wait_cycles(20);
    host.read_expect(REG_STATUS, 32'h1, 32'h1, "STATUS idle after traffic");
    host.read_value(REG_Q_STATUS, status);
    if (status[7:0] != 0) tb_fail($sformatf("submission queue count %0d when idle", status[7:0]));
  endtask

  task automatic expect_tab_status(int slot, bit busy, string what);
    logic [31:0] wanted;
    wanted = 32'({busy, 1'(active_bank[slot]), 1'b1}) << (4 * slot);
    host.read_expect(REG_TAB_STATUS, wanted, 32'h7 << (4 * slot), what);
  endtask

  function string smallest_case();
    return (cfg.parts == 2) ? "s4" : "s8";
  endfunction

  task automatic read_err(output logic [31:0] value);
    host.read_value(REG_ERR, value);
  endtask

  task automatic expect_err_bit(int bit_index, bit wanted, string what);
    logic [31:0] value;
    host.read_value(REG_ERR, value);
    if (value[bit_index] != wanted) begin
      tb_fail($sformatf("ERR_STATUS bit %0d is %0d after %s (0x%03x)", bit_index,
                        value[bit_index], what, value));
    end
  endtask

  task automatic clear_err();
    host.write_expect(REG_ERR, 32'h7ff, RESP_OKAY, "ERR_STATUS clear");
  endtask

  // statistics registers against the model results seen on the stream
  task automatic check_stats();
    host.read_expect(REG_STAT_FRAMES, sb.decoded, '1, "STAT_FRAMES");
    host.read_expect(REG_STAT_FAILS, sb.fails, '1, "STAT_FAILS");
    host.read_expect(REG_STAT_REJECTS, sb.rejects, '1, "STAT_REJECTS");
    host.read_expect(REG_STAT_CORRECTED, 32'(sb.corrected), '1, "STAT_CORRECTED");
    for (int n = 0; n < 32; n++) begin
      host.read_expect(REG_STAT_HIST + 12'(4 * n), sb.hist[n], '1, $sformatf("STAT_HIST[%0d]", n));
    end
  endtask

  // progress watchdog
  function bit work_waiting();
    return sb.outputs < sb.pushed && (sb.paired > sb.outputs || driver.pending() > 0);
  endfunction

  function bit cq_blocks(dj_job job);
    return job != null && job.desc[11] && sb.cpl_q.size() >= int'(cfg.cq_depth);
  endfunction

  // iterations at the pass lengths of both decoding slots, fixed latency, output beats
  function longint unsigned job_bound(dj_job job);
    int limit;
    int iteration;
    int beats;
    if (job.reject) return 64'd161;
    limit = (job.limit == 0) ? int'(MAX_ITER) : job.limit;
    iteration = job.code.passes(int'(cfg.parts)) + int'((cfg.max_nb + cfg.parts - 1) / cfg.parts)
                + 10;
    beats = (job.code.kout + int'(OUT_DATA_W) - 1) / int'(OUT_DATA_W);
    return 64'(limit * iteration + 160 + beats);
  endfunction

  task automatic watch();
    dj_job head;
    longint unsigned held;
    int unsigned silent;
    int unsigned last_done;
    head = null;
    silent = 0;
    forever begin
      bit moved;
      bit held_back;
      longint unsigned start;
      @(negedge vif.clk);
      if (!vif.rst_n || in_reset) begin
        host.iter_limit = DEFAULT_ITER;
        head = null;
        silent = 0;
        last_done = hd_monitor.done_count;
        continue;
      end

      // host reads do not count, because the completion reader polls all the time
      moved = (vif.s_llr.tvalid && vif.s_llr_ready) || (vif.m_out.tvalid && vif.m_out_ready)
              || (vif.s_enc.tvalid && vif.s_enc_ready) || (vif.m_enc.tvalid && vif.m_enc_ready)
              || (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready)
              || (vif.axil_req.w_valid && vif.axil_rsp.w_ready)
              || (vif.axil_rsp.b_valid && vif.axil_req.b_ready)
              || hd_monitor.done_count != last_done;
      last_done = hd_monitor.done_count;
      held_back = (vif.m_out.tvalid && !vif.m_out_ready)
                  || cq_blocks((sb.expect_q.size() > 0) ? sb.expect_q[0] : null);
      if (moved || !work_waiting()) silent = 0;
      else if (!held_back) silent++;
      if (silent >= silent_limit) begin
        tb_fail($sformatf({"watchdog: no transfer and no decode result for %0d cycles, ",
                           "%0d of %0d jobs out, %0d frames waiting, cycle %0d"}, silent,
                          sb.outputs, sb.pushed, driver.pending(), vif.cycle));
      end

      // the oldest job counts from its frame's last beat or from the job ahead leaving
      if (sb.expect_q.size() == 0) begin
        head = null;
        continue;
      end
      if (sb.expect_q[0] != head) begin
        head = sb.expect_q[0];
        held = 0;
      end
      start = head.frame.last_cycle;
      if (sb.last_output_cycle > start) start = sb.last_output_cycle;
      if (reset_end_cycle > start) start = reset_end_cycle;
      if (vif.cycle <= start) continue;
      if (!vif.m_out_ready || cq_blocks(head)) held++;
      if (vif.cycle - start > job_bound(head) + held) begin
        tb_fail($sformatf({"watchdog: %s not out %0d cycles after its frame and the job ahead, ",
                           "bound %0d for limit %0d plus %0d cycles held"}, head.name(),
                          vif.cycle - start, job_bound(head), head.limit, held));
      end
    end
  endtask
endclass
