// The cycle of a transfer is the cycle in which it is sampled at the falling edge, and a signal
// driven right after the rising edge that starts cycle c is seen in cycle c.
typedef enum int {
  RACE_HOOK_NONE,
  RACE_HOOK_TAB,
  RACE_HOOK_COMMIT
} dj_race_hook_e;

class dj_race_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  dj_enc_env enc;
  dj_tab_tests tab;
  virtual dj_tb_if vif;

  // race_admit
  int quick_slot;
  int unsigned quick_pushed;
  int unsigned long_pushed;
  int unsigned reject_pushed;
  int unsigned cpl_pushed;

  // race_intake
  int unsigned short_frames;
  int unsigned long_frames;
  int unsigned stray_beats;
  int unsigned tight_frames;
  longint unsigned first_taken;

  // race_table
  semaphore bind_lock;
  bit feeding;
  bit enc_pause;
  int unsigned feeders_running;
  int enc_slots[$];
  int dec_slots[$];
  logic [31:0] tab_location;
  int wait_bound;
  int unsigned table_words;
  int unsigned busy_refusals;
  int unsigned words_with_jobs;
  int unsigned words_with_codewords;
  int unsigned waits_checked;
  longint unsigned wait_longest;
  int unsigned commits_bound;
  int unsigned second_commits;
  int commit_latency;
  int unsigned start_offsets[int];

  function new(dj_env env_in, dj_enc_tests enc_tests);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    enc = enc_tests.enc;
    vif = env_in.vif;
    tab = new(env_in, enc_tests);
    bind_lock = new(1);
  endfunction

  static task automatic start(dj_env env_in, dj_enc_tests enc_tests, string name);
    dj_race_tests tests;
    tests = new(env_in, enc_tests);
    tests.run(name);
  endtask

  task automatic run(string name);
    case (name)
      "race_admit": t_admit();
      "race_intake": t_intake();
      "race_table": t_table();
      default: tb_fail({"unknown test ", name});
    endcase
  endtask

  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  function int parts();
    return int'(env.cfg.parts);
  endfunction

  // a case loads when its circulant, block columns and block rows fit the build
  function bit case_fits(dj_code_info info);
    return info.z <= int'(env.cfg.lanes) && info.nb >= 2 * parts() && info.nb <= int'(env.cfg.max_nb)
        && info.mb <= int'(env.cfg.max_mb);
  endfunction

  function int iterations_of(dj_job job);
    dj_cpl_t user;
    user = job.seen_user;
    return int'(user.iters);
  endfunction

  // race_admit

  // Quick jobs end right after admission: a noiseless codeword with early termination stops at
  // iteration 1, a limit of 1 stops there too, and a reject job never decodes.
  task automatic admit_job(int kind, bit cpl, int gap_percent);
    logic [31:0] descriptor;
    dj_frame frame;
    int slot;
    case (kind)
      0: begin
        slot = chance(50) ? 0 : quick_slot;
        descriptor = env.desc(slot, urange(1, 31), urange(0, 2), 1, cpl);
        frame = env.encoded_frame(slot, 0.0, 1);
        quick_pushed++;
      end
      1: begin
        slot = chance(50) ? 0 : quick_slot;
        descriptor = env.desc(slot, 1, urange(0, 2), chance(50), cpl);
        frame = env.encoded_frame(slot, real'(urange(20, 60)) / 10.0);
        quick_pushed++;
      end
      2: begin
        case (urange(0, 2))
          0: descriptor = env.desc(5, urange(0, 31), 0, chance(50), cpl);
          1: descriptor = env.desc(0, urange(1, 31), 3, 1, cpl);
          default: descriptor = env.desc(quick_slot, urange(1, 31), 1, 1, cpl, -1, 3);
        endcase
        frame = env.random_frame(int'(urange(1, 3)) * LLR_BEAT_LLRS, 40);
        reject_pushed++;
      end
      default: begin
        descriptor = env.desc(0, urange(16, 31), urange(1, 2), chance(70), cpl);
        frame = env.encoded_frame(0, real'(urange(0, 15)) / 10.0);
        long_pushed++;
      end
    endcase
    if (cpl) cpl_pushed++;
    env.job_with_frame(descriptor, frame, gap_percent);
  endtask

  function int pick_kind();
    int roll;
    roll = int'(urange(0, 99));
    if (roll < 30) return 0;
    if (roll < 50) return 1;
    if (roll < 70) return 2;
    return 3;
  endfunction

  task automatic wait_cq_reader_stopped();
    env.cq.enabled = 0;
    while (host.busy) next_cycle();
    env.wait_cycles(60);
  endtask

  task automatic t_admit();
    int unsigned checks_before;
    int unsigned groups;
    int unsigned held_index;
    int unsigned quick_done;
    int unsigned long_done;
    int unsigned quick_ahead;
    logic [31:0] status;
    quick_slot = 1;
    env.load_code(0, env.case_short);
    env.load_code(quick_slot, env.smallest_case());
    env.cq.enabled = 1;
    sb.cpl_drained = 1;

    // a job that finds the block idle, with quick jobs admitted beside it in the other decoding slot
    env.sink.set_mode(SINK_ALWAYS);
    checks_before = sb.latency_checks;
    groups = 8;
    for (int group = 0; group < int'(groups); group++) begin
      env.wait_done();
      if (group % 2 == 0) begin
        int quick;
        quick = int'(urange(0, 2));
        admit_job(3, chance(50), 0);
        admit_job(int'(urange(0, 1)), chance(50), 0);
        for (int n = 0; n < quick; n++) admit_job(int'(urange(0, 2)), chance(50), 0);
      end else begin
        admit_job(int'(urange(0, 1)), chance(50), 0);
        admit_job(3, chance(50), 0);
        admit_job(int'(urange(0, 2)), chance(50), 0);
      end
    end
    env.wait_done();
    if (sb.latency_checks - checks_before < groups) begin
      tb_fail($sformatf("%0d latency checks for %0d groups that found the block idle",
                        sb.latency_checks - checks_before, groups));
    end

    // random mix under decoded-stream backpressure and completion pops
    env.sink.set_mode(SINK_RANDOM);
    for (int n = 0; n < 48; n++) begin
      env.sink.ready_percent = int'(urange(30, 95));
      env.throttle(urange(2, 10));
      admit_job(pick_kind(), chance(50), chance(30) ? 30 : 0);
    end
    env.wait_done();

    // The completion queue is filled, and the first job that needs one more entry holds the
    // decoded stream while admissions go on behind it.
    wait_cq_reader_stopped();
    env.drain_cq();
    env.sink.set_mode(SINK_ALWAYS);
    for (int n = 0; n < 34; n++) begin
      env.throttle(20);
      admit_job(chance(30) ? 2 : int'(urange(0, 1)), n != 5 && n != 17, chance(20) ? 30 : 0);
    end
    held_index = sb.pushed;
    admit_job(0, 1, 0);
    for (int n = 0; n < 8; n++) begin
      env.throttle(24);
      admit_job(pick_kind(), chance(50), 0);
    end
    env.wait_outputs(held_index);
    env.wait_cycles(2500);
    if (sb.outputs != held_index) begin
      tb_fail($sformatf("%0d jobs out with a full completion queue, the job at index %0d needs an entry",
                        sb.outputs, held_index));
    end
    host.read_value(REG_Q_STATUS, status);
    if (status[15:8] != 8'(env.cfg.cq_depth)) begin
      tb_fail($sformatf("completion queue count %0d while the head job waits for room", status[15:8]));
    end
    env.sink.set_mode(SINK_RANDOM);
    env.cq.enabled = 1;
    env.wait_done();
    wait_cq_reader_stopped();
    env.drain_cq();
    env.check_idle();

    // every kind was seen finishing, and quick jobs overtook long ones in decoding
    quick_done = 0;
    long_done = 0;
    quick_ahead = 0;
    foreach (sb.finished_q[n]) begin
      dj_job job;
      job = sb.finished_q[n];
      if (job.reject) continue;
      if (iterations_of(job) == 1) quick_done++;
      if (iterations_of(job) >= 16) begin
        long_done++;
        if (n + 1 < sb.finished_q.size() && !sb.finished_q[n+1].reject
            && iterations_of(sb.finished_q[n+1]) == 1
            && sb.finished_q[n+1].done_order < job.done_order) begin
          quick_ahead++;
        end
      end
    end
    $display("RACE admit pushed %0d quick %0d long %0d reject %0d with completion %0d; decoded at iteration 1 %0d, at 16 or more %0d, quick decodes ahead of the long job before them %0d, popped %0d, latency checks %0d",
             sb.pushed, quick_pushed, long_pushed, reject_pushed, cpl_pushed, quick_done, long_done,
             quick_ahead, env.cq.popped, sb.latency_checks);
    if (quick_done < 20 || long_done < 8 || sb.rejects < 10) begin
      tb_fail($sformatf("%0d one-iteration, %0d long and %0d reject jobs out", quick_done, long_done,
                        sb.rejects));
    end
    if (quick_ahead < 2) tb_fail($sformatf("a quick job finished decoding ahead of a long job %0d times",
                                           quick_ahead));
    if (env.cq.popped != cpl_pushed) tb_fail($sformatf("%0d completion entries popped for %0d jobs",
                                                       env.cq.popped, cpl_pushed));
  endtask

  // race_intake

  // Beats at the pins in order, TLAST on the last, each beat after a random gap. The frame is
  // handed to the scoreboard after its last beat.
  task automatic drive_frame(dj_frame frame, int beats, int gap_percent);
    frame.driven = new[beats * LLR_BEAT_LLRS];
    foreach (frame.driven[n]) begin
      frame.driven[n] = (n < frame.llr.size()) ? frame.llr[n] : byte'(tb_random());
    end
    for (int beat = 0; beat < beats; beat++) begin
      bit taken;
      while (gap_percent > 0 && chance(gap_percent)) begin
        vif.s_llr.tvalid = 0;
        next_cycle();
      end
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) begin
        vif.s_llr.tdata[8*lane+:8] = frame.driven[beat*LLR_BEAT_LLRS+lane];
      end
      vif.s_llr.tuser = (beat == 0);
      vif.s_llr.tlast = (beat == beats - 1);
      vif.s_llr.tvalid = 1;
      taken = 0;
      for (int count = 0; !taken; count++) begin
        @(negedge vif.clk);
        taken = vif.s_llr_ready;
        if (taken && beat == 0) first_taken = vif.cycle;
        if (taken && beat == beats - 1) frame.last_cycle = vif.cycle;
        next_cycle();
        if (count > 20000) tb_fail($sformatf("LLR beat %0d of %0d not taken", beat, beats));
      end
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tuser = 0;
    vif.s_llr.tlast = 0;
    sb.frame_sent(frame);
  endtask

  task automatic drive_stray(int beats);
    for (int beat = 0; beat < beats; beat++) begin
      bit taken;
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) vif.s_llr.tdata[8*lane+:8] = 8'(tb_random());
      vif.s_llr.tuser = 0;
      vif.s_llr.tlast = chance(50);
      vif.s_llr.tvalid = 1;
      taken = 0;
      for (int count = 0; !taken; count++) begin
        @(negedge vif.clk);
        taken = vif.s_llr_ready;
        next_cycle();
        if (count > 20000) tb_fail("stray LLR beat not taken");
      end
      stray_beats++;
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tlast = 0;
  endtask

  // Intake with the source always valid and the decoder idle, from the first beat's transfer to
  // the last one's, against one frame's decode time at 8 iterations.
  task automatic intake_rate(int slot, string name);
    dj_code_info code;
    dj_frame frame;
    dj_job job;
    longint unsigned worst;
    int budget;
    code = env.code_of(slot);
    budget = code.passes(parts()) * 8;
    worst = 0;
    for (int n = 0; n < 3; n++) begin
      longint unsigned cycles;
      env.wait_done();
      env.wait_cycles(10);
      env.push(env.desc(slot, 8, 1, 0), job);
      frame = env.encoded_frame(slot, 6.0);
      drive_frame(frame, code.beats(), 0);
      cycles = frame.last_cycle - first_taken;
      if (cycles > worst) worst = cycles;
    end
    env.wait_done();
    $display("METRIC intake_cycles_%s %0d for %0d beats, limit below %0d (%0d passes of 8 iterations at %0d partitions)",
             name, worst, code.beats(), budget, code.passes(parts()), parts());
    if (worst >= longint'(budget)) begin
      tb_fail($sformatf("intake of a %s frame took %0d cycles, the decode time at 8 iterations is %0d",
                        name, worst, budget));
    end
  endtask

  task automatic t_intake();
    string cases[$];
    string overrides[$];
    int slots[$];
    int loaded;
    logic [31:0] errors;
    cases = '{env.case_short, "c1920", env.case_long, "s4", "s8", "w4", "z80", env.case_short,
              env.smallest_case()};
    overrides = '{"", "", "", "", "", "", "", "n_short=37 q=2", "n_short=9 q=2"};
    loaded = 0;
    foreach (cases[n]) begin
      dj_tab_code image;
      if (loaded == 8) break;
      image = tab.image_of(cases[n], overrides[n]);
      if (!case_fits(image.info)) begin
        $display("RACE intake: %s does not load on this build", image.describe());
        continue;
      end
      env.load_code(loaded, cases[n], overrides[n]);
      slots.push_back(loaded);
      loaded++;
    end

    // intake rate on the two reference codes
    foreach (slots[n]) begin
      dj_code_info code;
      code = env.code_of(slots[n]);
      if (code.overrides != "") continue;
      if (code.case_name == env.case_short) intake_rate(slots[n], "2048");
      if (code.case_name == env.case_long) intake_rate(slots[n], "5256");
    end

    // Batches of jobs pushed ahead of their frames, so the frames can follow each other without a
    // gap. The first batch holds a short frame, a long one and stray beats.
    for (int batch = 0; batch < 6; batch++) begin
      int jobs;
      int order[$];
      dj_frame frames[$];
      jobs = int'(urange(4, 8));
      env.sink.set_mode((batch % 2 == 1) ? SINK_RANDOM : SINK_ALWAYS);
      for (int n = 0; n < jobs; n++) order.push_back(slots[(batch * 8 + n) % slots.size()]);
      foreach (order[n]) begin
        dj_job job;
        dj_code_info code;
        code = env.code_of(order[n]);
        env.push(env.desc(order[n], urange(1, 8), urange(0, 2), 1), job);
        frames.push_back(env.encoded_frame(order[n], real'(urange(40, 80)) / 10.0, chance(20)));
      end
      foreach (frames[n]) begin
        dj_code_info code;
        int beats;
        int kind;
        int gap;
        code = env.code_of(order[n]);
        beats = code.beats();
        kind = (batch == 0 && n < 2) ? n + 1 : int'(urange(0, 5));
        if (kind == 1 && beats > 1) begin
          beats = int'(urange(1, beats - 1));
          frames[n].noiseless = 0;
          short_frames++;
        end else if (kind == 2) begin
          beats += int'(urange(1, 4));
          long_frames++;
        end
        gap = chance(40) ? int'(urange(10, 60)) : 0;
        if (gap == 0) tight_frames++;
        drive_frame(frames[n], beats, gap);
        if (n + 1 < frames.size() && ((batch == 0 && n == 0) || chance(25))) begin
          drive_stray(int'(urange(1, 3)));
        end
      end
      if (batch % 3 == 2) env.wait_done();
    end
    env.sink.set_mode(SINK_ALWAYS);
    env.wait_done();
    env.check_idle();

    env.read_err(errors);
    $display("RACE intake slots %0d, frames %0d, short %0d, long %0d, back to back %0d, stray beats %0d, ERR_STATUS 0x%03x",
             slots.size(), sb.outputs, short_frames, long_frames, tight_frames, stray_beats, errors);
    if (!errors[ERR_LLR_LEN] || !errors[ERR_LLR_STRAY]) begin
      tb_fail($sformatf("ERR_STATUS 0x%03x after short, long and stray LLR beats", errors));
    end
    if ((errors & ~((32'(1) << ERR_LLR_LEN) | (32'(1) << ERR_LLR_STRAY))) != 0) begin
      tb_fail($sformatf("ERR_STATUS 0x%03x has bits other than the LLR length and stray bits", errors));
    end
  endtask

  // race_table

  // One write at the pins, B always ready. A table write is put to the model at the rising edge
  // after its AW and W are both taken, so a last output beat in that cycle has been reported. A
  // commit is put to the model at the falling edge of its first BVALID cycle.
  task automatic access(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, dj_race_hook_e hook,
                        int slot, tab_word_t word, output bit model_err, output dj_axil_resp_e resp,
                        output longint unsigned accepted, output longint unsigned answered);
    bit aw_done;
    bit w_done;
    bit heard;
    longint unsigned aw_at;
    longint unsigned w_at;
    aw_done = 0;
    w_done = 0;
    model_err = 0;
    heard = hook != RACE_HOOK_TAB;
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.aw_valid = 1;
    vif.axil_req.w_valid = 1;
    vif.axil_req.b_ready = 1;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("AXI B valid before AW and W of 0x%03x", addr));
        resp = vif.axil_rsp.b_resp;
        answered = vif.cycle;
        if (hook == RACE_HOOK_COMMIT) begin
          model_err = env.model.commit(slot);
          if (!model_err) tab.committed(slot);
        end
        next_cycle();
        vif.axil_req.b_ready = 0;
        break;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) begin
        aw_done = 1;
        aw_at = vif.cycle;
      end
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) begin
        w_done = 1;
        w_at = vif.cycle;
      end
      next_cycle();
      if (aw_done) vif.axil_req.aw_valid = 0;
      if (w_done) vif.axil_req.w_valid = 0;
      if (!heard && aw_done && w_done) begin
        model_err = env.model.tab(slot, word);
        heard = 1;
      end
      if (count > 2000) tb_fail($sformatf("write to 0x%03x got no response", addr));
    end
    accepted = (aw_at > w_at) ? aw_at : w_at;
    if (addr == REG_TAB_ADDR) tab_location = data & 32'h0007_7fff;
    if (addr == REG_TAB_DATA) tab_location[11:0] = tab_location[11:0] + 12'd1;
    if (hook != RACE_HOOK_NONE && resp != (model_err ? RESP_SLVERR : RESP_OKAY)) begin
      tb_fail($sformatf("write 0x%08x to 0x%03x (slot %0d) with AW and W at cycle %0d: %s, the model says %s",
                        data, addr, slot, accepted, resp.name(), model_err ? "SLVERR" : "OKAY"));
    end
    host.accesses++;
  endtask

  task automatic take_port();
    host.lock.get(1);
    host.busy = 1;
    host.idle_outputs();
  endtask

  function void give_port();
    host.idle_outputs();
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);
  endfunction

  // one word into the shadow, retried while the shadow is busy
  task automatic table_word(int slot, tab_word_t word);
    logic [31:0] location;
    location = {13'b0, 3'(slot), 1'b0, 3'(word.region), 12'(word.index)};
    for (int attempt = 0; ; attempt++) begin
      bit model_err;
      dj_axil_resp_e resp;
      longint unsigned accepted;
      longint unsigned answered;
      tab_word_t none;
      bit jobs;
      bit codewords;
      take_port();
      if (tab_location != location) begin
        access(REG_TAB_ADDR, location, RACE_HOOK_NONE, slot, none, model_err, resp, accepted, answered);
        if (resp != RESP_OKAY) tb_fail($sformatf("TAB_ADDR write: %s", resp.name()));
      end
      jobs = sb.outstanding() > 0;
      codewords = enc.sb.in_flight() > 0;
      access(REG_TAB_DATA, word.data, RACE_HOOK_TAB, slot, word, model_err, resp, accepted, answered);
      give_port();
      if (word.region == 32'(TAB_GEN) || word.region == 32'(TAB_DENSE)) begin
        if (answered - accepted > 64'(wait_bound)) begin
          tb_fail($sformatf("TAB_DATA slot %0d region %0d index %0d answered %0d cycles after AW and W, bound %0d",
                            slot, word.region, word.index, answered - accepted, wait_bound));
        end
        if (answered - accepted > wait_longest) wait_longest = answered - accepted;
        waits_checked++;
      end
      if (!model_err) begin
        table_words++;
        if (jobs) words_with_jobs++;
        if (codewords) words_with_codewords++;
        return;
      end
      busy_refusals++;
      if (attempt > 400) tb_fail($sformatf("shadow of slot %0d still busy after %0d writes", slot, attempt));
      env.wait_cycles(int'(urange(5, 40)));
    end
  endtask

  // Every word the target code reads, in runs of random order, one chosen word held back. Every
  // shift of the shape is written, shortened columns included, because the decoder reads them.
  function bit word_needed(dj_tab_code code, tab_word_t word);
    if (word.region != 32'(TAB_SHIFT)) return tab.word_used(code, word);
    return word.index / 128 < 32'(code.info.mb) && word.index % 128 < 32'(code.info.nb);
  endfunction

  function void image_words(dj_tab_code code, tab_word_t last, ref tab_word_t words[$]);
    words.delete();
    foreach (code.words[w]) begin
      if (!word_needed(code, code.words[w])) continue;
      if (code.words[w].region == last.region && code.words[w].index == last.index) continue;
      words.push_back(code.words[w]);
    end
    tab.shuffle_runs(words);
  endfunction

  task automatic dec_feeder();
    feeders_running++;
    while (feeding) begin
      dj_job job;
      dj_frame frame;
      int slot;
      env.throttle(6);
      if (!feeding) break;
      slot = dec_slots[urange(0, dec_slots.size() - 1)];
      bind_lock.get(1);
      env.push(env.desc(slot, urange(2, 8), urange(0, 2), chance(70)), job);
      frame = env.encoded_frame(slot, real'(urange(35, 80)) / 10.0, chance(20));
      bind_lock.put(1);
      env.send(frame, chance(30) ? 20 : 0);
      env.wait_cycles(int'(urange(0, 30)));
    end
    feeders_running--;
  endtask

  task automatic enc_feeder();
    feeders_running++;
    while (feeding) begin
      if (!enc_pause && enc.driver.pending() < 2) begin
        void'(enc.send_new(enc_slots[urange(0, enc_slots.size() - 1)], chance(30) ? 15 : 0));
      end
      env.wait_cycles(int'(urange(1, 60)));
    end
    feeders_running--;
  endtask

  // a codeword on the given code, sized for it
  function dj_enc_word word_for(int slot, dj_code_info code);
    dj_enc_word word;
    word = new();
    word.slot = slot;
    word.info = new[code.kout];
    foreach (word.info[n]) word.info[n] = chance(50);
    word.driven = new[(code.kout + ENC_DATA_W - 1) / ENC_DATA_W];
    foreach (word.driven[beat]) begin
      for (int n = 0; n < ENC_DATA_W; n++) begin
        int position;
        position = beat * ENC_DATA_W + n;
        word.driven[beat][n] = (position < code.kout) ? word.info[position] : 1'(tb_random());
      end
    end
    return word;
  endfunction

  // The last word, then the commit in the cycle after its response, a push offered in the
  // cycle of the commit's response and a start beat offered at the given offset from it. The
  // offset is reached through the commit latency measured before, or in the response cycle itself
  // when BVALID is seen right after the rising edge.
  task automatic commit_race(int slot, tab_word_t last, int offset, bit with_push,
                             dj_code_info old_code, dj_code_info new_code);
    bit model_err;
    dj_axil_resp_e resp;
    longint unsigned accepted;
    longint unsigned answered;
    longint unsigned commit_taken;
    longint unsigned response;
    longint unsigned push_taken;
    longint unsigned start_at;
    bit aw_done;
    bit w_done;
    bit push_aw;
    bit push_w;
    bit pushing;
    bit push_answered;
    dj_enc_word word;
    dj_job job;
    logic [31:0] descriptor;
    logic [31:0] status;
    int bank;

    take_port();
    if (tab_location != {13'b0, 3'(slot), 1'b0, 3'(last.region), 12'(last.index)}) begin
      tab_word_t none;
      access(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(last.region), 12'(last.index)}, RACE_HOOK_NONE,
             slot, none, model_err, resp, accepted, answered);
    end
    access(REG_TAB_DATA, last.data, RACE_HOOK_TAB, slot, last, model_err, resp, accepted, answered);
    if (model_err) tb_fail($sformatf("last word of the image into slot %0d refused", slot));
    table_words++;

    // the commit from the cycle after the last word's response
    descriptor = env.desc(slot, urange(2, 8), urange(0, 2), 1);
    vif.axil_req.aw.addr = REG_TAB_COMMIT;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = 32'(slot);
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.aw_valid = 1;
    vif.axil_req.w_valid = 1;
    vif.axil_req.b_ready = 1;
    aw_done = 0;
    w_done = 0;
    commit_taken = 0;
    response = 0;
    push_taken = 0;
    pushing = 0;
    push_aw = 0;
    push_w = 0;
    push_answered = !with_push;
    word = null;
    job = null;
    start_at = 0;
    for (int count = 0; ; count++) begin
      bit early;
      bit predicted;

      // BVALID seen right after the rising edge starts the response cycle
      early = response == 0 && vif.axil_rsp.b_valid && aw_done && w_done;
      if (early && with_push && !pushing) begin
        pushing = 1;
        vif.axil_req.aw.addr = REG_SQ_PUSH;
        vif.axil_req.w.data = descriptor;
        vif.axil_req.aw_valid = 1;
        vif.axil_req.w_valid = 1;
      end
      predicted = commit_taken != 0 && commit_latency > 0 && offset <= 0
                  && longint'(vif.cycle) >= longint'(commit_taken) + longint'(commit_latency) + longint'(offset);
      if (word == null && (predicted || (offset == 0 && early)
                           || (offset > 0 && response != 0 && vif.cycle >= response + longint'(offset))))
      begin
        word = word_for(slot, (offset < 0) ? old_code : new_code);
        start_at = vif.cycle;
        enc.send(word);
      end

      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid) begin
        if (response == 0) begin
          if (!(aw_done && w_done)) tb_fail("AXI B valid before the commit's AW and W");
          if (vif.axil_rsp.b_resp != RESP_OKAY) begin
            tb_fail($sformatf("commit of slot %0d: %s", slot, vif.axil_rsp.b_resp.name()));
          end
          response = vif.cycle;
          if (env.model.commit(slot)) tb_fail($sformatf("model refused the commit of slot %0d", slot));
          tab.committed(slot);
        end else if (push_taken != 0 && !push_answered) begin
          if (vif.axil_rsp.b_resp != RESP_OKAY) begin
            tb_fail($sformatf("push behind the commit: %s", vif.axil_rsp.b_resp.name()));
          end
          push_answered = 1;
        end else begin
          tb_fail($sformatf("AXI B valid at cycle %0d with no write outstanding", vif.cycle));
        end
      end
      if (!(aw_done && w_done)) begin
        if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
        if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
        if (aw_done && w_done) commit_taken = vif.cycle;
      end else if (pushing && push_taken == 0) begin
        if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) push_aw = 1;
        if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) push_w = 1;
        if (push_aw && push_w) begin
          push_taken = vif.cycle;
          if (response == 0 || push_taken <= response) begin
            tb_fail($sformatf("push taken at cycle %0d, the commit answered at cycle %0d", push_taken,
                              response));
          end
          job = new();
          job.desc = descriptor;
          job.slot = slot;
          job.limit = int'(descriptor[7:3]);
          job.reject = env.model.push(descriptor);
          job.code = env.code_of(slot);
          if (job.reject) tb_fail("model rejects the push behind the commit");
          sb.job_pushed(job);
        end
      end
      next_cycle();
      if (!pushing) begin
        if (aw_done) vif.axil_req.aw_valid = 0;
        if (w_done) vif.axil_req.w_valid = 0;
      end else begin
        if (push_aw) vif.axil_req.aw_valid = 0;
        if (push_w) vif.axil_req.w_valid = 0;
      end

      // a push not offered in the response cycle goes up in the cycle after it
      if (response != 0 && with_push && !pushing) begin
        pushing = 1;
        vif.axil_req.aw.addr = REG_SQ_PUSH;
        vif.axil_req.w.data = descriptor;
        vif.axil_req.aw_valid = 1;
        vif.axil_req.w_valid = 1;
      end
      if (response != 0 && push_answered && (word != null || commit_latency == 0)) break;
      if (count > 4000) tb_fail("commit race not finished after 4000 cycles");
    end
    vif.axil_req.b_ready = 0;
    host.accesses += with_push ? 2 : 1;
    give_port();
    if (commit_latency == 0) commit_latency = int'(response - commit_taken);

    // a start beat offered before the commit was taken, when the latency is short
    if (word == null) begin
      word = word_for(slot, new_code);
      start_at = vif.cycle;
      enc.send(word);
    end
    if (job != null) env.send(env.encoded_frame(slot, real'(urange(40, 80)) / 10.0, chance(50)));
    for (int cycle = 0; !word.bound; cycle++) begin
      if (word.dropped) tb_fail({word.name(), ": dropped"});
      if (cycle > 20000) tb_fail("start beat around the commit not taken");
      env.wait_cycles(1);
    end

    // the bind rule at the response cycle, and the bank the testbench bound
    begin
      dj_code_info wanted;
      longint unsigned taken;
      int at;
      taken = word.first_cycle - 1;
      at = int'(longint'(taken) - longint'(response));
      wanted = (taken >= response) ? new_code : old_code;
      if (!start_offsets.exists(at)) start_offsets[at] = 0;
      start_offsets[at]++;
      $display("RACE table commit taken at cycle %0d, answered at %0d, start beat offered at %0d and taken at %0d, push taken at %0d",
               commit_taken, response, start_at, taken, push_taken);
      if (word.code != wanted) begin
        tb_fail($sformatf("start beat taken %0d cycles from the commit's response bound to %s, the rule gives %s",
                          at, word.code.describe(), wanted.describe()));
      end
      if (job != null && (push_taken <= response || job.code != new_code)) begin
        tb_fail($sformatf("push taken at cycle %0d with the commit answered at %0d", push_taken, response));
      end
    end

    // active bank and valid bit from the response on
    bank = env.active_bank[slot];
    host.read_value(REG_TAB_STATUS, status);
    if (status[4*slot] != 1'b1 || status[4*slot+1] != 1'(bank)) begin
      tb_fail($sformatf("TAB_STATUS 0x%08x after the commit of slot %0d, active bank %0d", status, slot,
                        bank));
    end
  endtask

  task automatic second_commit(int slot);
    bit model_err;
    dj_axil_resp_e resp;
    longint unsigned accepted;
    longint unsigned answered;
    tab_word_t none;
    take_port();
    access(REG_TAB_COMMIT, slot, RACE_HOOK_COMMIT, slot, none, model_err, resp, accepted, answered);
    give_port();
    if (model_err) tb_fail($sformatf("model refused the second commit of slot %0d", slot));
    second_commits++;
  endtask

  function bit old_bank_bound(int slot);
    dj_code_info active;
    active = env.code_of(slot);
    foreach (sb.expect_q[n]) if (!sb.expect_q[n].reject && sb.expect_q[n].code == active) return 1;
    foreach (sb.pushed_q[n]) if (!sb.pushed_q[n].reject && sb.pushed_q[n].code == active) return 1;
    return 0;
  endfunction

  task automatic t_table();
    string names[3];
    dj_tab_code codes[3];
    int current;
    int slot;
    int z_max;
    int slack;
    logic [31:0] errors;
    slot = 0;
    enc.start();
    names = '{env.smallest_case(), (parts() == 2) ? "s8" : "w4", env.case_short};
    foreach (names[n]) begin
      codes[n] = tab.image_of(names[n], "");
      if (!case_fits(codes[n].info)) tb_fail({"race_table needs ", codes[n].describe()});
    end
    env.load_code(slot, names[2]);
    env.load_code(1, env.smallest_case());
    env.load_code(2, "w4");
    enc_slots = '{0, 1};
    dec_slots = '{0, 2};

    // the encoder streams codes of up to 64 lanes, with one information column on the smallest
    z_max = 0;
    slack = 6;
    foreach (enc_slots[n]) begin
      dj_code_info code;
      code = env.code_of(enc_slots[n]);
      if (code.z > z_max) z_max = code.z;
      if (code.kb == 1) slack = 16;
    end
    foreach (codes[n]) if (codes[n].info.z > z_max) z_max = codes[n].info.z;
    wait_bound = (z_max + slack > 18) ? z_max + slack : 18;
    tab_location = '1;

    env.sink.set_mode(SINK_RANDOM);
    env.sink.ready_percent = 70;
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 70;
    feeding = 1;
    fork
      dec_feeder();
      enc_feeder();
    join_none

    current = 2;
    for (int round = 0; round < 6; round++) begin
      int target;
      dj_tab_code code;
      tab_word_t last;
      tab_word_t words[$];
      dj_code_info old_code;
      dj_code_info new_code;
      int offsets[4];
      int offset;
      target = (round == 2) ? 2 : round % 2;
      if (target == current) target = (target + 1) % 3;
      code = tab.image_of(codes[target].case_name, "");

      // the image goes into the shadow while both feeders run, parameter word 0 or a shift last
      last = (round % 2 == 0) ? tab.param_word(code, 0) : tab.pick_word(code, int'(TAB_SHIFT));
      image_words(code, last, words);
      foreach (words[w]) table_word(slot, words[w]);
      tab.set_shadow(slot, code);

      // between jobs, with jobs bound to the old bank, or committed twice before it drains
      offsets = '{0, -1, 1, 0};
      offset = offsets[round % 4];
      bind_lock.get(1);
      enc_pause = 1;
      while (enc.driver.pending() != 0 || enc.sb.in_flight() != 0) env.wait_cycles(1);
      if (round % 3 == 1) env.wait_done(200000, "jobs out before a commit between jobs");
      if (old_bank_bound(slot)) commits_bound++;
      old_code = env.code_of(slot);
      new_code = code.info;
      commit_race(slot, last, offset, 1, old_code, new_code);
      current = target;
      if (round % 3 == 2) begin
        second_commit(slot);
        current = (old_code.case_name == codes[0].case_name) ? 0
                  : (old_code.case_name == codes[1].case_name) ? 1 : 2;
      end
      enc_pause = 0;
      bind_lock.put(1);
      env.wait_cycles(int'(urange(200, 600)));
    end

    feeding = 0;
    while (feeders_running != 0) env.wait_cycles(1);
    enc.wait_done(200000, "end of test");
    env.wait_done();
    env.wait_cycles(4);
    env.expect_tab_status(slot, 0, "every job and codeword out");
    env.check_idle();

    env.read_err(errors);
    $display("RACE table words %0d (%0d with jobs in flight, %0d with codewords), refused while busy %0d, generator and dense-row waits %0d (longest %0d, bound %0d), commits with the old bank bound %0d, second commits %0d, jobs %0d, codewords %0d, ERR_STATUS 0x%03x",
             table_words, words_with_jobs, words_with_codewords, busy_refusals, waits_checked,
             wait_longest, wait_bound, commits_bound, second_commits, sb.outputs, enc.sb.outputs,
             errors);
    foreach (start_offsets[at]) $display("RACE table start beats at %0d cycles from the response: %0d", at,
                                         start_offsets[at]);
    if (busy_refusals != 0 && !errors[ERR_TAB_WRITE]) tb_fail("ERR_STATUS bit 4 clear after refused writes");
    if (errors[ERR_TAB_WRITE] && busy_refusals == 0) tb_fail("ERR_STATUS bit 4 set with no refused write");
    if (errors[ERR_COMMIT] || errors[ERR_ENC_CODE] || errors[ERR_LLR_LEN] || errors[ERR_LLR_STRAY]) begin
      tb_fail($sformatf("ERR_STATUS 0x%03x after the table race", errors));
    end
    if (words_with_jobs == 0 || words_with_codewords == 0 || commits_bound == 0 || enc.sb.outputs < 20) begin
      tb_fail("table writes did not meet jobs, codewords or a bound old bank");
    end
    if (!start_offsets.exists(0) || !start_offsets.exists(-1)) begin
      tb_fail("no start beat in the cycle of a commit's response or in the cycle before it");
    end
  endtask
endclass
