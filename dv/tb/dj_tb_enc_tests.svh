class dj_enc_tests;
  dj_env env;
  dj_enc_env enc;
  dj_axil_host host;
  dj_enc_scoreboard sb;
  bit watching;
  longint unsigned write_wait_longest;
  longint unsigned accept_wait_longest;
  int unsigned write_waits;

  function new(dj_env env_in);
    env = env_in;
    host = env_in.host;
    enc = new(env_in);
    sb = enc.sb;
    enc_env = enc;
  endfunction

  task automatic run(string name);
    enc.start();
    case (name)
      "enc_idle": t_idle();
      "enc_codes": t_codes();
      "enc_loopback": t_loopback();
      "enc_backpressure": t_backpressure();
      "enc_b2b": t_b2b();
      "enc_commit": t_commit();
      "enc_r10": t_r10();
      "enc_length": t_length();
      "enc_slot": t_slot();
      "enc_stray": t_stray();
      "enc_reset": t_reset();
      "enc_reset_first": t_reset_first();
      "enc_reset_out": t_reset_out();
      "enc_throughput": t_throughput();
      default: tb_fail({"unknown test ", name});
    endcase
    enc.wait_done(100000, "end of test");
    $display("ENC %s codewords %0d out %0d dropped %0d strays %0d wrong_length %0d parity_checks %0d",
             name, sb.started, sb.outputs, sb.dropped, sb.strays, sb.wrong_lengths,
             sb.parity_checks);
  endtask

  function bit fits(string case_name, string overrides);
    tab_word_t words[$];
    dj_code_info info;
    env.model.image(case_name, overrides, words);
    info = new();
    info.from_image(words);
    return info.z <= int'(env.cfg.lanes) && info.nb >= 2 * int'(env.cfg.parts);
  endfunction

  function bit long_code_fits();
    return env.cfg.lanes >= 73;
  endfunction

  task automatic expect_enc_errors(bit length, bit code, bit stray, string what);
    logic [31:0] value;
    env.read_err(value);
    if (value[ERR_ENC_LEN] != length || value[ERR_ENC_CODE] != code
        || value[ERR_ENC_STRAY] != stray) begin
      tb_fail($sformatf("ERR_STATUS 0x%03x after %s, expected bits 7, 8, 10 = %0d, %0d, %0d", value,
                        what, length, code, stray));
    end
  endtask

  task automatic wait_until_bound(dj_enc_word word, int timeout = 20000);
    repeat (timeout) begin
      if (word.bound || word.dropped) return;
      env.wait_cycles(1);
    end
    tb_fail($sformatf("%s: first beat not taken after %0d cycles", word.name(), timeout));
  endtask

  task automatic wait_beats(int unsigned count, int timeout = 20000);
    repeat (timeout) begin
      if (enc.monitor.beats_seen >= count) return;
      env.wait_cycles(1);
    end
    tb_fail($sformatf("%0d encoder output beats after %0d cycles, waiting for %0d",
                      enc.monitor.beats_seen, timeout, count));
  endtask

  function void output_bits(dj_enc_word word, ref bit tx[]);
    tx = new[word.code.t];
    foreach (tx[n]) tx[n] = word.out.beats[n/ENC_DATA_W][n%ENC_DATA_W];
  endfunction

  // two codewords on each loaded slot in random order
  task automatic send_batch(ref int slots[$]);
    for (int round = 0; round < 2; round++) begin
      slots.shuffle();
      foreach (slots[n]) void'(enc.send_new(slots[n], chance(50) ? 20 : 0));
    end
    enc.wait_done();
    slots.delete();
  endtask

  // every project code that loads on the build, with shortened and punctured versions
  // (n_short=5 leaves the 2,048-bit code exactly 13 full input beats)
  task automatic t_codes();
    string names[$];
    string overrides[$];
    int loaded[$];
    names = '{"c2048", "c5256", "s8", "s4", "c1920", "w4", "z80", "c2048", "s8", "c2048", "c2048"};
    overrides = '{"", "", "", "", "", "", "", "n_short=300 q=5", "n_short=20 q=3", "n_short=5",
                  "n_short=100 q=40"};
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 70;
    foreach (names[n]) begin
      if (!fits(names[n], overrides[n])) begin
        $display("ENC %s %s does not load on %0d lanes and %0d partitions", names[n], overrides[n],
                 env.cfg.lanes, env.cfg.parts);
        continue;
      end
      env.load_code(loaded.size(), names[n], overrides[n]);
      loaded.push_back(loaded.size());
      if (loaded.size() == 8) send_batch(loaded);
    end
    send_batch(loaded);
    expect_enc_errors(0, 0, 0, "codewords of every code");
  endtask

  // encoder output through the channel into the decoder
  task automatic t_loopback();
    int slots[$];
    dj_enc_word words[$];
    dj_job jobs[$];
    env.load_code(0, env.case_short);
    slots = '{0};
    if (long_code_fits()) begin
      env.load_code(1, env.case_long);
      slots.push_back(1);
    end
    foreach (slots[s]) begin
      for (int mode = 1; mode <= 2; mode++) begin
        for (int n = 0; n < 2; n++) words.push_back(enc.send_new(slots[s], 10));
        enc.wait_done();
        for (int n = words.size() - 2; n < words.size(); n++) begin
          bit tx[];
          dj_job job;
          output_bits(words[n], tx);
          env.push(env.desc(slots[s], 8, mode, 1, 0), job);
          env.send(env.codeword_frame(words[n].code, words[n].info, tx, 7.0));
          jobs.push_back(job);
        end
      end
    end
    env.wait_done();
    foreach (jobs[n]) begin
      dj_cpl_t user;
      user = jobs[n].user;
      if (!user.pass) tb_fail($sformatf("%s: encoder codeword did not decode at 7 dB", jobs[n].name()));
      for (int b = 0; b < words[n].info.size(); b++) begin
        if (jobs[n].data[b] != words[n].info[b]) begin
          tb_fail($sformatf("%s: decoded bit %0d differs from the encoder input", jobs[n].name(), b));
        end
      end
    end
  endtask

  task automatic t_backpressure();
    int slots[$];
    env.load_code(0, env.case_short);
    env.load_code(1, env.smallest_case());
    slots = '{0, 1};

    // random stalls
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 40;
    for (int n = 0; n < 6; n++) void'(enc.send_new(slots[n%2], 0));
    enc.wait_done();

    // long holds and input gaps
    enc.monitor.mode = ENC_SINK_HOLD;
    enc.monitor.hold_cycles = 150;
    for (int n = 0; n < 6; n++) void'(enc.send_new(0, 30));
    enc.wait_done();

    // output held for several whole codewords
    enc.monitor.mode = ENC_SINK_GATED;
    enc.monitor.allowed_beats = 0;
    for (int n = 0; n < 4; n++) void'(enc.send_new(slots[n%2], 0));
    env.wait_cycles(400);
    if (!env.vif.m_enc.tvalid) tb_fail("encoder output not valid after 400 cycles with codewords sent");
    $display("ENC output held 400 cycles, %0d codewords still in the input", enc.driver.pending());
    enc.monitor.allowed_beats = 1000;
    enc.wait_done();
    enc.monitor.mode = ENC_SINK_ALWAYS;
    if (enc.monitor.holds == 0) tb_fail("no long hold of the encoder output");
    expect_enc_errors(0, 0, 0, "backpressure");
  endtask

  // codewords on two slots without a gap while one slot is committed twice
  task automatic t_b2b();
    dj_enc_word first;
    int refused;
    bit accepted;
    string small_case;
    small_case = env.smallest_case();
    env.load_code(0, env.case_short);
    env.load_code(1, small_case);
    env.write_image(1, small_case, "n_short=20 q=3", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 85;
    for (int n = 0; n < 6; n++) void'(enc.send_new(n % 2, 0));
    first = enc.send_new(0, 0);
    void'(enc.send_new(0, 0));

    for (int round = 0; round < 2; round++) begin
      wait_until_bound(first);
      env.commit(1, accepted);
      if (!accepted) tb_fail($sformatf("commit %0d of slot 1 refused", round));
      if (enc.driver.pending() == 0) tb_fail("input ran dry before the commit returned");
      for (int n = 0; n < 5; n++) void'(enc.send_new(1 - n % 2, 0));
      first = enc.send_new(0, 0);
      void'(enc.send_new(0, 0));
    end
    enc.wait_done();
    expect_enc_errors(0, 0, 0, "codewords across commits");
  endtask

  // a committed codeword keeps its bank, which stays busy to its last output beat
  task automatic t_commit();
    dj_enc_word held;
    tab_word_t word;
    int refused;
    bit accepted;
    int beats;
    env.load_code(0, env.case_short);
    env.write_image(0, "w4", "", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    enc.monitor.mode = ENC_SINK_GATED;
    enc.monitor.allowed_beats = 0;
    held = enc.send_new(0, 0);
    wait_until_bound(held);
    env.commit(0, accepted);
    if (!accepted) tb_fail("commit with a codeword in flight refused");
    env.expect_tab_status(0, 1, "commit with a codeword in flight");

    word.region = 0;
    word.index = 3;
    word.data = 0;
    env.write_words(0, '{word}, refused);
    if (refused != 1) tb_fail("model accepted a write to a shadow bound to a codeword");
    env.expect_err_bit(ERR_TAB_WRITE, 1, "a write to a shadow bound to a codeword");
    env.clear_err();
    void'(enc.send_new(0, 0));
    env.wait_cycles(300);

    // one beat short of the end the bank is still held
    beats = (held.code.t + ENC_DATA_W - 1) / ENC_DATA_W;
    enc.monitor.allowed_beats = beats - 1;
    wait_beats(beats - 1);
    env.wait_cycles(30);
    env.write_words(0, '{word}, refused);
    if (refused != 1) tb_fail("model accepted a write before the last output beat");
    env.expect_tab_status(0, 1, "one output beat left");
    env.expect_err_bit(ERR_TAB_WRITE, 1, "a write before the last output beat");

    enc.monitor.allowed_beats = 1;
    enc.wait_outputs(1);
    env.write_words(0, '{word}, refused);
    if (refused != 0) tb_fail("model refused a write after the last output beat");
    env.expect_tab_status(0, 0, "after the last output beat");
    enc.monitor.allowed_beats = 1000;
    enc.wait_done();
  endtask

  // cycles from both AW and W of a TAB_DATA write offered to its B response
  task automatic watch_table_writes();
    longint unsigned aw_offered;
    longint unsigned w_offered;
    longint unsigned aw_taken;
    longint unsigned w_taken;
    aw_offered = 0;
    w_offered = 0;
    aw_taken = 0;
    w_taken = 0;
    forever begin
      @(negedge env.vif.clk);
      if (!watching || env.vif.axil_req.aw.addr != REG_TAB_DATA) continue;
      if (env.vif.axil_req.aw_valid && aw_taken == 0) begin
        if (aw_offered == 0) aw_offered = env.vif.cycle;
        if (env.vif.axil_rsp.aw_ready) aw_taken = env.vif.cycle;
      end
      if (env.vif.axil_req.w_valid && w_taken == 0) begin
        if (w_offered == 0) w_offered = env.vif.cycle;
        if (env.vif.axil_rsp.w_ready) w_taken = env.vif.cycle;
      end
      if (aw_taken != 0 && w_taken != 0 && env.vif.axil_rsp.b_valid) begin
        longint unsigned wait_cycles;
        wait_cycles = env.vif.cycle - ((aw_offered > w_offered) ? aw_offered : w_offered);
        if (wait_cycles > write_wait_longest) write_wait_longest = wait_cycles;
        wait_cycles = ((aw_taken > w_taken) ? aw_taken : w_taken)
                      - ((aw_offered > w_offered) ? aw_offered : w_offered);
        if (wait_cycles > accept_wait_longest) accept_wait_longest = wait_cycles;
        write_waits++;
        aw_offered = 0;
        w_offered = 0;
        aw_taken = 0;
        w_taken = 0;
      end
    end
  endtask

  // generator and dense-row writes to another slot's shadow while the encoder streams
  task automatic t_r10();
    tab_word_t image[$];
    tab_word_t good[$];
    tab_word_t bad[$];
    int refused;
    bit accepted;
    int during;
    longint unsigned longest;
    string small_case;
    dj_code_info info;
    int unsigned target;
    small_case = env.smallest_case();
    env.load_code(0, env.case_short);

    // slot 1 shadow with some generator words and one dense-row word spoiled
    env.write_image(1, small_case, "", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    env.model.image(small_case, "", image);
    info = new();
    info.from_image(image);
    foreach (image[w]) begin
      if (image[w].region == 2 && image[w].index % 16 == 0 && chance(40) && good.size() < 8) begin
        tab_word_t spoiled;
        int unsigned flip;
        good.push_back(image[w]);
        spoiled = image[w];
        flip = 6 * urange(0, info.kb - 1);
        flip += urange(0, info.mb - 1);
        spoiled.data[flip] ^= 1'b1;
        bad.push_back(spoiled);
      end
    end
    if (good.size() < 4) tb_fail("too few generator words picked");
    target = 32 * urange(0, info.nfix - 1) + 4 * urange(0, info.mb - 1);
    foreach (image[w]) begin
      if (image[w].region == 3 && image[w].index == target) begin
        tab_word_t spoiled;
        int unsigned flip;
        good.push_back(image[w]);
        spoiled = image[w];
        flip = urange(0, info.z - 1);
        spoiled.data[flip] ^= 1'b1;
        bad.push_back(spoiled);
        break;
      end
    end
    foreach (bad[w]) begin
      env.write_words(1, '{bad[w]}, refused);
      if (refused != 0) tb_fail("spoiled generator word refused");
    end

    // the correct words go in while slot 0 streams
    fork
      watch_table_writes();
    join_none
    for (int n = 0; n < 4; n++) void'(enc.send_new(0, 0));
    wait_beats(enc.monitor.beats_seen + 1);
    during = 0;
    longest = 0;
    watching = 1;
    foreach (good[w]) begin
      longint unsigned start_cycle;
      bit busy;
      while (enc.driver.pending() < 3) void'(enc.send_new(0, 0));
      start_cycle = env.vif.cycle;
      env.write_words(1, '{good[w]}, refused);
      busy = enc.driver.active && sb.in_flight() > 0;
      if (refused != 0) tb_fail("model refused a table write to a free shadow");
      if (busy) during++;
      if (env.vif.cycle - start_cycle > longest) longest = env.vif.cycle - start_cycle;
    end
    watching = 0;
    enc.wait_done();
    $display("ENC table writes during encoding %0d of %0d, longest %0d cycles, AW and W wait %0d, B wait %0d",
             during, good.size(), longest, accept_wait_longest, write_wait_longest);
    if (during < good.size() - 1) tb_fail("table writes did not meet the encoder");
    if (write_waits != good.size()) tb_fail($sformatf("%0d TAB_DATA writes seen, %0d made", write_waits, good.size()));
    begin
      int unsigned slack;
      int unsigned bound;
      slack = (env.code_of(0).kb == 1) ? 16 : 6;
      bound = (env.code_of(0).z + slack > 18) ? env.code_of(0).z + slack : 18;
      if (write_wait_longest > 64'(bound)) begin
        tb_fail($sformatf("TAB_DATA write answered after %0d cycles, bound max(Z + %0d, 18) = %0d",
                          write_wait_longest, slack, bound));
      end
    end

    // slot 1 with the written words
    env.commit(1, accepted);
    if (!accepted) tb_fail("commit of slot 1 refused");
    for (int n = 0; n < 4; n++) void'(enc.send_new(1, 0));
    enc.wait_done();
    expect_enc_errors(0, 0, 0, "generator writes during encoding");
  endtask

  task automatic t_length();
    dj_code_info code;
    int beats;
    env.load_code(0, env.case_short);
    env.load_code(1, env.smallest_case());
    code = env.code_of(0);
    beats = (code.kout + ENC_DATA_W - 1) / ENC_DATA_W;
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 70;
    void'(enc.send_new(0, 0));
    void'(enc.send_new(1, 0));
    enc.wait_done();
    expect_enc_errors(0, 0, 0, "codewords of the right length");

    void'(enc.send_new(0, 20, -int'(urange(1, beats - 2))));
    void'(enc.send_new(0, 0));
    void'(enc.send_new(0, 20, int'(urange(1, 3))));
    void'(enc.send_new(0, 0, 1 - beats));
    void'(enc.send_new(1, 0, 2));
    void'(enc.send_new(1, 0));
    void'(enc.send_new(0, 0, 1));
    void'(enc.send_new(0, 0, -1));
    enc.wait_done();
    if (sb.wrong_lengths != 6) tb_fail($sformatf("%0d wrong lengths, expected 6", sb.wrong_lengths));
    expect_enc_errors(1, 0, 0, "short and long codewords");
    env.clear_err();
    void'(enc.send_new(0, 0));
    enc.wait_done();
    expect_enc_errors(0, 0, 0, "a right length after clearing");
  endtask

  task automatic t_slot();
    dj_enc_word word;
    env.load_code(0, env.case_short);
    host.write_expect(REG_IRQ_EN, 32'h100, RESP_OKAY, "IRQ_EN");
    void'(enc.send_new(0, 0));
    void'(enc.send_new(5, 0));
    void'(enc.send_new(0, 20));
    word = enc.make_word(3, 2, 20);
    word.random_user = 0;
    enc.send(word);
    void'(enc.send_new(0, 0));
    void'(enc.send_new(7, 0, 0));
    void'(enc.send_new(0, 0));
    enc.wait_done();
    expect_enc_errors(0, 1, 0, "codewords on slots never loaded");
    host.read_expect(REG_IRQ_STATUS, 32'h100, 32'h7ff, "IRQ_STATUS");
    if (env.vif.irq !== 1'b1) tb_fail("irq low with ERR_STATUS bit 8 enabled");
    host.write_expect(REG_ERR, 32'h100, RESP_OKAY, "ERR_STATUS clear");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) tb_fail("irq still high after ERR_STATUS bit 8 was cleared");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
  endtask

  task automatic t_stray();
    env.load_code(0, env.case_short);
    host.write_expect(REG_IRQ_EN, 32'h400, RESP_OKAY, "IRQ_EN");
    enc.send(enc.stray_word(3));
    enc.wait_done();
    env.wait_cycles(10);
    expect_enc_errors(0, 0, 1, "stray beats while idle");
    if (env.vif.irq !== 1'b1) tb_fail("irq low with ERR_STATUS bit 10 enabled");
    host.write_expect(REG_ERR, 32'h400, RESP_OKAY, "ERR_STATUS clear");
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) tb_fail("irq still high after ERR_STATUS bit 10 was cleared");

    // strays between codewords, start bits inside codewords ignored
    void'(enc.send_new(0, 0));
    enc.send(enc.stray_word(1));
    void'(enc.send_new(0, 20));
    enc.send(enc.stray_word(2));
    enc.send(enc.stray_word(1));
    void'(enc.send_new(0, 0));
    enc.wait_done();
    env.wait_cycles(10);
    expect_enc_errors(0, 0, 1, "stray beats between codewords");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
  endtask

  // reset in mid-codeword, the rest of it arrives as stray beats
  task automatic t_reset();
    env.load_code(0, env.case_short);
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 60;
    for (int round = 0; round < 3; round++) begin
      dj_enc_word word;
      int unsigned cut_before;
      int cut;
      void'(enc.send_new(0, 0));
      word = enc.make_word(0, 0, 40);
      word.random_user = 0;
      enc.send(word);
      cut = urange(2, word.driven.size() - 3);
      while (enc.driver.current != word || enc.driver.beats_taken < cut) env.wait_cycles(1);
      cut_before = enc.driver.cut_words;
      enc.reset_block(urange(1, 4));
      env.load_code(0, env.case_short);
      while (enc.driver.pending() != 0) env.wait_cycles(1);
      if (enc.driver.cut_words != cut_before + 1) tb_fail("the interrupted codeword was not finished");
      env.wait_cycles(10);
      expect_enc_errors(0, 0, 1, "the rest of a codeword after reset");
      env.clear_err();
      for (int n = 0; n < 2; n++) void'(enc.send_new(0, 10));
      enc.wait_done();
      expect_enc_errors(0, 0, 0, "codewords after reset");
    end
  endtask

  // an encoder beat waiting through reset is handled in the first cycle after it
  task automatic t_reset_first();
    // the driver thread clears the input pins when it first runs, so let it start before they are set
    env.wait_cycles(2);
    for (int round = 0; round < 2; round++) begin
      longint unsigned taken_cycle;
      bit taken;
      env.vif.s_enc.tdata = {tb_random(), tb_random(), tb_random(), tb_random()};
      env.vif.s_enc.tuser.start = (round == 0);
      env.vif.s_enc.tuser.code = 3'd2;
      env.vif.s_enc.tlast = 1;
      env.vif.s_enc.tvalid = 1;
      enc.reset_block(urange(2, 5));
      taken = 0;
      for (int cycle = 0; cycle < 50 && !taken; cycle++) begin
        @(negedge env.vif.clk);
        taken = env.vif.s_enc_ready && env.vif.s_enc.tvalid;
        taken_cycle = env.vif.cycle;
        @(posedge env.vif.clk);
        #1;
      end
      env.vif.s_enc.tvalid = 0;
      if (!taken) tb_fail("encoder beat held through reset not taken within 50 cycles");
      $display("ENC beat held through reset taken %0d cycles after reset", taken_cycle - env.reset_end_cycle);
      env.wait_cycles(100);
      if (round == 0) expect_enc_errors(0, 1, 0, "a start beat on a slot cleared by reset");
      else expect_enc_errors(0, 0, 1, "a stray beat held through reset");
    end
    env.load_code(0, env.case_short);
    for (int n = 0; n < 2; n++) void'(enc.send_new(0, 0));
    enc.wait_done();
  endtask

  // reset with a codeword part-way out of the encoder output
  task automatic t_reset_out();
    int beats;
    env.load_code(0, env.case_short);
    beats = (env.code_of(0).t + ENC_DATA_W - 1) / ENC_DATA_W;
    for (int round = 0; round < 3; round++) begin
      int unsigned seen_before;
      int unsigned base;
      int cut;
      enc.monitor.mode = ENC_SINK_RANDOM;
      enc.monitor.ready_percent = 50;
      cut = urange(1, beats - 2);
      base = enc.monitor.beats_seen;
      for (int cycle = 0; (enc.monitor.beats_seen - base) % beats != cut || !env.vif.m_enc.tvalid;
           cycle++) begin
        if (cycle > 40000) tb_fail("encoder output never stopped part-way through a codeword");
        if (enc.driver.pending() < 2) void'(enc.send_new(0, 10));
        env.wait_cycles(1);
      end

      // output ready from the reset on, and nothing left to send after it
      enc.monitor.mode = ENC_SINK_ALWAYS;
      seen_before = enc.monitor.beats_seen;
      enc.reset_block(urange(1, 4));
      env.wait_cycles(300);
      if (enc.monitor.beats_seen != seen_before) begin
        tb_fail($sformatf("%0d encoder output beats after reset", enc.monitor.beats_seen - seen_before));
      end
      while (enc.driver.pending() != 0) env.wait_cycles(1);
      env.wait_cycles(10);
      env.clear_err();
      env.load_code(0, env.case_short);
      for (int n = 0; n < 2; n++) void'(enc.send_new(0, 10));
      enc.wait_done();
      if (enc.monitor.beats_seen != seen_before + 2 * beats) begin
        tb_fail($sformatf("%0d encoder output beats for 2 codewords of %0d beats",
                          enc.monitor.beats_seen - seen_before, beats));
      end
      expect_enc_errors(0, 0, 0, "codewords after a reset during output");
    end
  endtask

  // steady-state cycles per codeword, input always valid, output always ready
  task automatic measure_rate(int slot, int count, output real rate, output longint activity);
    int start;
    longint start_activity;
    env.wait_cycles(10);
    start = sb.first_beat_cycles.size();
    start_activity = dj_act_total();
    for (int n = 0; n < count; n++) void'(enc.send_new(slot, 0));
    enc.wait_done();
    activity = dj_act_total() - start_activity;
    rate = real'(sb.first_beat_cycles[start+count-1] - sb.first_beat_cycles[start+4]) / real'(count - 5);
  endtask

  task automatic t_throughput();
    real rate;
    longint activity;
    env.load_code(0, env.case_short);
    measure_rate(0, 20, rate, activity);
    $display("METRIC enc_cycles_per_codeword_2048 %.2f limit 72", rate);
    if (activity <= 0) tb_fail("no encoder enable counted while encoding");
    if (rate > 72.0) tb_fail($sformatf("%.2f cycles per 2,048-bit codeword, target 72", rate));
    if (!long_code_fits()) begin
      $display("METRIC enc_cycles_per_codeword_5256 not applicable on %0d lanes", env.cfg.lanes);
      return;
    end
    env.load_code(1, env.case_long);
    measure_rate(1, 14, rate, activity);
    $display("METRIC enc_cycles_per_codeword_5256 %.2f limit 160", rate);
    if (rate > 160.0) tb_fail($sformatf("%.2f cycles per 5,256-bit codeword, target 160", rate));
  endtask

  // enables count while encoding and stop when the encoder is idle
  task automatic t_idle();
    longint idle_activity;
    longint after;
    env.load_code(0, env.case_short);
    env.wait_cycles(20);
    idle_activity = dj_act_total();
    env.wait_cycles(200);
    if (dj_act_total() != idle_activity) tb_fail("enables fired with the encoder idle");
    for (int n = 0; n < 3; n++) void'(enc.send_new(0, 10));
    enc.wait_done();
    env.wait_cycles(10);
    after = dj_act_total();
    if (after == idle_activity) tb_fail("no enable counted while encoding");
    $display("ENC activity per codeword %.0f", real'(after - idle_activity) / 3.0);
    env.wait_cycles(300);
    if (dj_act_total() != after) tb_fail("enables fired after the encoder finished");
    expect_enc_errors(0, 0, 0, "idle encoder");
  endtask
endclass
