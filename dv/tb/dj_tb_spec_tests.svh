// A transfer belongs to the cycle in which it is sampled at the falling edge, as in the edge tests.
class dj_spec_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  virtual dj_tb_if vif;

  // first LLR beat of the frame driven at the pins
  longint unsigned first_taken;
  bit frame_done;

  function new(dj_env env_in);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    vif = env_in.vif;
  endfunction

  static task automatic start(dj_env env_in, string name);
    dj_spec_tests tests;
    tests = new(env_in);
    tests.run(name);
  endtask

  task automatic run(string name);
    case (name)
      "spec_regs": t_regs();
      "spec_irq": t_irq();
      "spec_reset": t_reset();
      "spec_llr": t_llr();
      "spec_tab_bits": t_tab_bits();
      "spec_axi_order": t_axi_order();
      default: tb_fail({"unknown test ", name});
    endcase
  endtask

  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  // one write at the pins with the given strobes, B always ready
  task automatic strobe_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                              output dj_axil_resp_e resp);
    bit aw_done;
    bit w_done;
    host.lock.get(1);
    host.busy = 1;
    aw_done = 0;
    w_done = 0;
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = strb;
    vif.axil_req.aw_valid = 1;
    vif.axil_req.w_valid = 1;
    vif.axil_req.b_ready = 1;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.b_valid) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("B valid before AW and W of 0x%03x", addr));
        resp = vif.axil_rsp.b_resp;
        next_cycle();
        break;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
      next_cycle();
      if (aw_done) vif.axil_req.aw_valid = 0;
      if (w_done) vif.axil_req.w_valid = 0;
      if (count > 2000) tb_fail($sformatf("write to 0x%03x got no response", addr));
    end
    vif.axil_req.w.strb = 4'hf;
    host.idle_outputs();
    host.accesses++;
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);
  endtask

  task automatic strobe_write_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data,
                                     logic [3:0] strb, dj_axil_resp_e wanted, string what);
    dj_axil_resp_e resp;
    strobe_write(addr, data, strb, resp);
    if (resp != wanted) begin
      tb_fail($sformatf("%s: write 0x%08x to 0x%03x with strobes 0x%01x got %s, expected %s", what,
                        data, addr, strb, resp.name(), wanted.name()));
    end
  endtask

  task automatic expect_irq(bit wanted, string what);
    env.wait_cycles(2);
    if (vif.irq !== wanted) begin
      tb_fail($sformatf("irq %0d %s, expected %0d", vif.irq, what, wanted));
    end
  endtask

  // testbench and scoreboard view of a shadow written from a clean image
  function void note_shadow(int slot, string case_name, string overrides, tab_word_t clean[$]);
    dj_code_info info;
    int bank;
    info = new();
    info.case_name = case_name;
    info.overrides = overrides;
    info.from_image(clean);
    bank = 1 - env.active_bank[slot];
    env.shadow_pending[slot] = info;
    env.bank_info[slot][bank] = info;
    hd_monitor.banks[slot][bank] = info;
  endfunction

  // The model is told the clean word and the block gets the written one.
  task automatic write_pairs(int slot, tab_word_t clean[$], tab_word_t written[$]);
    int next_region;
    int next_index;
    next_region = -1;
    next_index = -1;
    host.fast = 1;
    foreach (written[w]) begin
      bit error;
      if (int'(written[w].region) != next_region || int'(written[w].index) != next_index) begin
        host.write_expect(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(written[w].region),
                                         12'(written[w].index)}, RESP_OKAY, "TAB_ADDR");
      end
      error = (w < clean.size()) ? env.model.tab(slot, clean[w]) : 1'b0;
      host.write_expect(REG_TAB_DATA, written[w].data, error ? RESP_SLVERR : RESP_OKAY,
                        $sformatf("TAB_DATA slot %0d region %0d index %0d", slot,
                                  written[w].region, written[w].index));
      next_region = int'(written[w].region);
      next_index = int'(written[w].index) + 1;
    end
    host.fast = 0;
  endtask

  // a stray beat at the pins with the LLR or encoder driver idle
  task automatic stray_beat(bit llr);
    if (llr) begin
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) vif.s_llr.tdata[8*lane+:8] = 8'(tb_random());
      vif.s_llr.tuser = 0;
      vif.s_llr.tlast = 1;
      vif.s_llr.tvalid = 1;
    end else begin
      vif.s_enc.tdata = {tb_random(), tb_random(), tb_random(), tb_random()};
      vif.s_enc.tuser = '0;
      vif.s_enc.tlast = 1;
      vif.s_enc.tvalid = 1;
    end
    for (int count = 0; ; count++) begin
      bit done;
      @(negedge vif.clk);
      done = llr ? vif.s_llr_ready : vif.s_enc_ready;
      next_cycle();
      if (done) break;
      if (count > 2000) tb_fail("stray beat not taken");
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tlast = 0;
    vif.s_enc.tvalid = 0;
    vif.s_enc.tlast = 0;
  endtask

  // register fields: strobes, alignment, ITER_LIMIT width, CTRL and CQ_POP data
  task automatic t_regs();
    logic [3:0] strobes[$];
    logic [AXIL_ADDR_W-1:0] bases[$];
    logic [31:0] data;
    dj_axil_resp_e resp;
    dj_job job;
    int limit;
    env.load_code(0, env.smallest_case());

    // strobes are ignored, every write writes the whole register
    strobes = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h5, 4'ha, 4'he};
    foreach (strobes[n]) begin
      logic [31:0] value;
      value = tb_random();
      strobe_write_expect(REG_IRQ_EN, value, strobes[n], RESP_OKAY, "IRQ_EN");
      host.read_expect(REG_IRQ_EN, value & 32'h0001_07ff, '1,
                       $sformatf("IRQ_EN written with strobes 0x%01x", strobes[n]));
      value = tb_random();
      strobe_write_expect(REG_TAB_ADDR, value, strobes[n], RESP_OKAY, "TAB_ADDR");
      host.read_expect(REG_TAB_ADDR, value & 32'h0007_7fff, '1,
                       $sformatf("TAB_ADDR written with strobes 0x%01x", strobes[n]));
      limit = int'(urange(1, 31));
      if (env.model.limit(limit)) tb_fail("model refused a nonzero ITER_LIMIT");
      strobe_write_expect(REG_ITER_LIMIT, (tb_random() & 32'hffff_ffe0) | 32'(limit), strobes[n],
                          RESP_OKAY, "ITER_LIMIT");
      host.iter_limit = limit;
      host.read_expect(REG_ITER_LIMIT, limit, '1,
                       $sformatf("ITER_LIMIT written with strobes 0x%01x", strobes[n]));
    end
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");

    // ITER_LIMIT takes bits 4:0 only, and a write with bits 4:0 zero is refused whatever the rest
    if (env.model.limit(32'hffff_ffe3)) tb_fail("model refused ITER_LIMIT bits 4:0 = 3");
    host.write_expect(REG_ITER_LIMIT, 32'hffff_ffe3, RESP_OKAY, "ITER_LIMIT 0xffffffe3");
    host.read_expect(REG_ITER_LIMIT, 3, '1, "ITER_LIMIT after a write of 0xffffffe3");
    if (!env.model.limit(32'h0000_0020)) tb_fail("model accepted ITER_LIMIT bits 4:0 = 0");
    host.write_expect(REG_ITER_LIMIT, 32'h0000_0020, RESP_SLVERR, "ITER_LIMIT 0x20");
    host.read_expect(REG_ITER_LIMIT, 3, '1, "ITER_LIMIT after a refused write of 0x20");
    host.read_expect(REG_ERR, 32'h200, '1, "ERR_STATUS after a write of 0x20 to ITER_LIMIT");
    host.write_expect(REG_ERR, 32'h200, RESP_OKAY, "ERR_STATUS clear");
    if (env.model.limit(32'hffff_ffff)) tb_fail("model refused ITER_LIMIT bits 4:0 = 31");
    host.write_expect(REG_ITER_LIMIT, 32'hffff_ffff, RESP_OKAY, "ITER_LIMIT 0xffffffff");
    host.read_expect(REG_ITER_LIMIT, 31, '1, "ITER_LIMIT after a write of all ones");
    if (env.model.limit(4)) tb_fail("model refused ITER_LIMIT 4");
    host.write_expect(REG_ITER_LIMIT, 4, RESP_OKAY, "ITER_LIMIT 4");

    // unaligned addresses get SLVERR, read zero and change nothing
    host.write_expect(REG_IRQ_EN, 32'h0000_0421, RESP_OKAY, "IRQ_EN");
    host.write_expect(REG_TAB_ADDR, 32'h0002_1005, RESP_OKAY, "TAB_ADDR");
    bases = '{REG_ID, REG_IRQ_EN, REG_ITER_LIMIT, REG_TAB_ADDR, REG_ERR, REG_STAT_HIST + 12'd124};
    foreach (bases[n]) begin
      for (int offset = 1; offset < 4; offset++) begin
        logic [AXIL_ADDR_W-1:0] addr;
        addr = bases[n] + AXIL_ADDR_W'(offset);
        host.read(addr, data, resp);
        if (resp != RESP_SLVERR || data != 0) begin
          tb_fail($sformatf("read of unaligned 0x%03x: %s data 0x%08x", addr, resp.name(), data));
        end
        host.write_expect(addr, '1, RESP_SLVERR, "unaligned address");
      end
    end
    host.read_expect(REG_IRQ_EN, 32'h0000_0421, '1, "IRQ_EN after unaligned writes");
    host.read_expect(REG_TAB_ADDR, 32'h0002_1005, '1, "TAB_ADDR after unaligned writes");
    host.read_expect(REG_ITER_LIMIT, 4, '1, "ITER_LIMIT after unaligned writes");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after unaligned accesses");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");

    // a decoded job, a reject job and a completion entry
    env.push(env.desc(0, 0, 0, 1, 1), job);
    env.send(env.encoded_frame(0, 3.0));
    env.push(env.desc(4, 0, 0, 1, 0), job);
    env.send(env.random_frame(64, 30));
    env.wait_done();
    if (sb.decoded != 1 || sb.rejects != 1) tb_fail("statistics traffic did not run");
    env.check_stats();
    host.read_expect(REG_ERR, 32'h2, '1, "ERR_STATUS after a reject job");
    host.write_expect(REG_ERR, 32'h2, RESP_OKAY, "ERR_STATUS clear");

    // CTRL clears only with bit 0 set
    host.write_expect(REG_CTRL, 32'hffff_fffe, RESP_OKAY, "CTRL with bit 0 clear");
    env.check_stats();
    strobe_write_expect(REG_CTRL, 32'h0000_0001, 4'h0, RESP_OKAY, "CTRL bit 0 without strobes");
    sb.clear_stats();
    env.check_stats();

    // any data pops the completion head
    host.read_expect(REG_Q_STATUS, 32'h0100, 32'hff00, "completion count before the pop");
    host.write_expect(REG_CQ_POP, 32'hdead_beef, RESP_OKAY, "CQ_POP with data");
    void'(sb.cpl_q.pop_front());
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS after a pop with data");
    host.read_expect(REG_CQ_HEAD0, 0, '1, "CQ_HEAD0 of the emptied queue");
    host.read_expect(REG_CQ_HEAD1, 0, '1, "CQ_HEAD1 of the emptied queue");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS at the end");
    env.check_idle();
  endtask

  task automatic check_err(logic [31:0] wanted, string what);
    host.read_expect(REG_ERR, wanted, '1, {"ERR_STATUS ", what});
    host.read_expect(REG_IRQ_STATUS, wanted, '1, {"IRQ_STATUS ", what});
    if (vif.irq !== 1'b0) tb_fail({"irq high with IRQ_EN clear ", what});
  endtask

  // every ERR_STATUS bit raised by its own event, then the enables and clears bit by bit
  task automatic t_irq();
    logic [31:0] raised;
    logic [31:0] descriptor;
    int order[11];
    tab_word_t word;
    int refused;
    bit accepted;
    dj_job job;
    env.load_code(0, env.smallest_case());
    enc_env.start();
    raised = 0;

    host.write_expect(REG_ITER_LIMIT, 0, RESP_SLVERR, "ITER_LIMIT 0");
    if (!env.model.limit(0)) tb_fail("model accepted ITER_LIMIT 0");
    raised[ERR_ITER_ARG] = 1;
    check_err(raised, "after ITER_LIMIT 0");

    host.write_expect(REG_CQ_POP, 0, RESP_SLVERR, "CQ_POP on empty");
    raised[ERR_CQ_EMPTY] = 1;
    check_err(raised, "after an empty pop");

    word.region = 5;
    word.index = 0;
    word.data = tb_random();
    env.write_words(1, '{word}, refused);
    if (refused != 1) tb_fail("model accepted a write to region 5");
    raised[ERR_TAB_WRITE] = 1;
    check_err(raised, "after a write to region 5");

    env.commit(1, accepted);
    if (accepted) tb_fail("model accepted a commit of a slot never written");
    raised[ERR_COMMIT] = 1;
    check_err(raised, "after a commit of a slot never written");

    env.job_with_frame(env.desc(5, 2, 0, 1, 0), env.random_frame(64, 30));
    env.wait_done();
    raised[ERR_REJECT] = 1;
    check_err(raised, "after a reject job");

    begin
      dj_frame frame;
      frame = env.encoded_frame(0, 6.0);
      frame.beats = 1;
      env.job_with_frame(env.desc(0, 3, 0, 1, 0), frame);
      env.wait_done();
    end
    raised[ERR_LLR_LEN] = 1;
    check_err(raised, "after a short LLR frame");

    // an LLR stray beat needs a job queued to be taken
    env.push(env.desc(0, 3, 0, 1, 0), job);
    stray_beat(1);
    env.send(env.encoded_frame(0, 6.0));
    env.wait_done();
    raised[ERR_LLR_STRAY] = 1;
    check_err(raised, "after an LLR stray beat");

    enc_env.send(enc_env.stray_word(1));
    enc_env.wait_done();
    env.wait_cycles(10);
    raised[ERR_ENC_STRAY] = 1;
    check_err(raised, "after an encoder stray beat");

    void'(enc_env.send_new(6, 0));
    enc_env.wait_done();
    env.wait_cycles(10);
    raised[ERR_ENC_CODE] = 1;
    check_err(raised, "after an encoder codeword on a slot never loaded");

    void'(enc_env.send_new(0, 0, 1));
    enc_env.wait_done();
    env.wait_cycles(10);
    raised[ERR_ENC_LEN] = 1;
    check_err(raised, "after a long encoder codeword");

    for (int n = 0; n < 32; n++) env.push(env.desc(0, 1, 0, 1, 0), job);
    descriptor = env.desc(0, 1, 0, 1, 0);
    env.push(descriptor, job, RESP_SLVERR);
    raised[ERR_SQ_FULL] = 1;
    check_err(raised, "after a push to a full queue");
    for (int n = 0; n < 32; n++) env.send(env.encoded_frame(0, 6.0));
    env.wait_done();
    check_err(32'h7ff, "with every error raised");

    // one enable at a time, then the one-bit clears in random order
    for (int b = 0; b < 11; b++) begin
      host.write_expect(REG_IRQ_EN, 32'h1 << b, RESP_OKAY, "IRQ_EN one bit");
      expect_irq(1, $sformatf("with ERR_STATUS bit %0d set and enabled alone", b));
    end
    host.write_expect(REG_IRQ_EN, 32'h1_0000, RESP_OKAY, "IRQ_EN completion bit");
    expect_irq(0, "with only the completion bit enabled and the queue empty");
    foreach (order[n]) order[n] = n;
    for (int n = 10; n > 0; n--) begin
      int pick;
      int held;
      pick = int'(urange(0, n));
      held = order[n];
      order[n] = order[pick];
      order[pick] = held;
    end
    foreach (order[n]) begin
      int b;
      b = order[n];
      host.write_expect(REG_IRQ_EN, 32'h1 << b, RESP_OKAY, "IRQ_EN one bit");
      host.write_expect(REG_ERR, 32'hffff_f800, RESP_OKAY, "ERR_STATUS write above bit 10");
      host.write_expect(REG_ERR, 32'h1 << b, RESP_OKAY, "ERR_STATUS one-bit clear");
      raised[b] = 0;
      expect_irq(0, $sformatf("after ERR_STATUS bit %0d, the only one enabled, was cleared", b));
      host.read_expect(REG_ERR, raised, '1, $sformatf("ERR_STATUS after clearing bit %0d", b));
      host.read_expect(REG_IRQ_STATUS, raised, '1, $sformatf("IRQ_STATUS after clearing bit %0d", b));
      host.write_expect(REG_IRQ_EN, 32'h1_07ff, RESP_OKAY, "IRQ_EN all");
      expect_irq(raised != 0, $sformatf("with every source enabled after clearing bit %0d", b));
      if (raised != 0) begin
        host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN none");
        expect_irq(0, "after IRQ_EN was cleared with bits still set");
      end
    end

    // the completion bit follows the queue and is not cleared through ERR_STATUS
    host.write_expect(REG_IRQ_EN, 32'h0000_07ff, RESP_OKAY, "IRQ_EN errors");
    env.job_with_frame(env.desc(0, 3, 0, 1, 1), env.encoded_frame(0, 6.0));
    env.wait_done();
    host.read_expect(REG_IRQ_STATUS, 32'h1_0000, '1, "IRQ_STATUS with one entry");
    expect_irq(0, "with an entry posted and only the error bits enabled");
    host.write_expect(REG_IRQ_EN, 32'h1_0000, RESP_OKAY, "IRQ_EN completion bit");
    expect_irq(1, "with an entry posted and the completion bit enabled");
    host.write_expect(REG_ERR, 32'hffff_ffff, RESP_OKAY, "ERR_STATUS all ones");
    expect_irq(1, "after an ERR_STATUS write with the entry still queued");
    host.read_expect(REG_IRQ_STATUS, 32'h1_0000, '1, "IRQ_STATUS after an ERR_STATUS write");
    env.drain_cq();
    expect_irq(0, "after the entry was popped");
    host.read_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after the pop");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN none");
    env.check_idle();
  endtask

  task automatic expect_reset_values(string what);
    logic [31:0] build;
    build = {8'h0, 4'(env.cfg.codes), 4'(env.cfg.hd_bufs), 4'(env.cfg.msg_w), 4'(env.cfg.parts),
             8'(env.cfg.lanes)};
    host.read_expect(REG_ID, SPEC_ID, '1, {"ID ", what});
    host.read_expect(REG_BUILD, build, '1, {"BUILD ", what});
    host.read_expect(REG_STATUS, 1, '1, {"STATUS ", what});
    host.read_expect(REG_ERR, 0, '1, {"ERR_STATUS ", what});
    host.read_expect(REG_IRQ_EN, 0, '1, {"IRQ_EN ", what});
    host.read_expect(REG_IRQ_STATUS, 0, '1, {"IRQ_STATUS ", what});
    host.read_expect(REG_ITER_LIMIT, 8, '1, {"ITER_LIMIT ", what});
    host.read_expect(REG_Q_STATUS, 0, '1, {"Q_STATUS ", what});
    host.read_expect(REG_CQ_HEAD0, 0, '1, {"CQ_HEAD0 ", what});
    host.read_expect(REG_CQ_HEAD1, 0, '1, {"CQ_HEAD1 ", what});
    host.read_expect(REG_TAB_ADDR, 0, '1, {"TAB_ADDR ", what});
    host.read_expect(REG_TAB_STATUS, 0, '1, {"TAB_STATUS ", what});
    host.read_expect(REG_STAT_FRAMES, 0, '1, {"STAT_FRAMES ", what});
    host.read_expect(REG_STAT_FAILS, 0, '1, {"STAT_FAILS ", what});
    host.read_expect(REG_STAT_REJECTS, 0, '1, {"STAT_REJECTS ", what});
    host.read_expect(REG_STAT_CORRECTED, 0, '1, {"STAT_CORRECTED ", what});
    for (int n = 0; n < 32; n++) begin
      host.read_expect(REG_STAT_HIST + 12'(4 * n), 0, '1, $sformatf("STAT_HIST[%0d] %s", n, what));
    end
    if (vif.irq !== 1'b0) tb_fail({"irq high ", what});
  endtask

  // reset after use returns every register to its reset value and forgets every bank
  task automatic t_reset();
    dj_job job;
    tab_word_t words[$];
    tab_word_t first;
    int refused;
    bit accepted;
    env.load_code(0, env.smallest_case());
    env.load_code(3, env.smallest_case());

    // counters, completion entries, errors and enables away from their reset values
    for (int n = 0; n < 3; n++) begin
      env.job_with_frame(env.desc(0, 0, n % 3, 1, 1), env.encoded_frame(0, 2.5 + real'(n)));
    end
    env.job_with_frame(env.desc(6, 0, 0, 1, 1), env.random_frame(64, 40));
    env.wait_done();
    env.check_stats();
    host.read_expect(REG_Q_STATUS, 32'h0400, '1, "Q_STATUS with four entries");
    if (env.model.limit(21)) tb_fail("model refused ITER_LIMIT 21");
    host.write_expect(REG_ITER_LIMIT, 21, RESP_OKAY, "ITER_LIMIT 21");
    host.write_expect(REG_CQ_POP, 0, RESP_OKAY, "CQ_POP");
    void'(sb.cpl_q.pop_front());
    host.write_expect(REG_TAB_ADDR, 32'h0006_3a5c, RESP_OKAY, "TAB_ADDR");
    host.write_expect(REG_ITER_LIMIT, 0, RESP_SLVERR, "ITER_LIMIT 0");
    host.write_expect(REG_IRQ_EN, 32'h0001_07ff, RESP_OKAY, "IRQ_EN");
    expect_irq(1, "with errors and entries enabled before the reset");

    // the interrupt falls as soon as reset is asserted, with no clock edge in between
    fork
      env.reset_block(4);
    join_none
    #2;
    if (vif.rst_n !== 1'b0) tb_fail("reset not asserted");
    if (vif.irq !== 1'b0) tb_fail("irq still high right after reset was asserted");
    while (env.in_reset) next_cycle();
    expect_reset_values("after a reset that followed traffic");

    // both banks of every slot are not valid, so a push is a reject job
    env.job_with_frame(env.desc(0, 0, 0, 1, 0), env.random_frame(64, 40));
    env.job_with_frame(env.desc(3, 0, 0, 1, 0), env.random_frame(64, 40));
    env.wait_done();
    if (sb.rejects != 2 || sb.decoded != 0) begin
      tb_fail($sformatf("%0d rejects and %0d decoded jobs on slots loaded before the reset",
                        sb.rejects, sb.decoded));
    end
    env.clear_err();

    // TAB_ADDR is zero after reset, so a first TAB_DATA write lands on slot 0 parameter index 0
    env.model.image(env.smallest_case(), "", words);
    env.drop_unheld(words);
    note_shadow(0, env.smallest_case(), "", words);
    first = words.pop_front();
    if (first.region != 0 || first.index != 0) tb_fail("image does not begin with parameter index 0");
    if (env.model.tab(0, first)) tb_fail("model refused parameter index 0");
    host.write_expect(REG_TAB_DATA, first.data, RESP_OKAY, "TAB_DATA with TAB_ADDR at its reset value");
    env.write_words(0, words, refused);
    if (refused != 0) tb_fail("image writes after reset refused");
    env.commit(0, accepted);
    if (!accepted) tb_fail("model refused the commit after reset");
    env.expect_tab_status(0, 0, "after the load that followed the reset");

    // a limit of 0 takes ITER_LIMIT at its reset value 8
    env.job_with_frame(env.desc(0, 0, 1, 0, 0), env.encoded_frame(0, 1.0));
    env.wait_done();
    if (sb.finished_q[sb.finished_q.size()-1].seen_user[4:0] != 5'd8) begin
      tb_fail($sformatf("job without early termination after reset ran %0d iterations, not 8",
                        sb.finished_q[sb.finished_q.size()-1].seen_user[4:0]));
    end
    env.check_idle();
  endtask

  // the beats of one frame at the pins, with the TUSER of the first beat and of the later ones
  task automatic drive_frame(dj_frame frame, int beats, bit first_user, bit later_user);
    first_taken = 0;
    frame_done = 0;
    frame.driven = new[beats * LLR_BEAT_LLRS];
    foreach (frame.driven[n]) begin
      frame.driven[n] = (n < frame.llr.size()) ? frame.llr[n] : byte'(tb_random());
    end
    for (int beat = 0; beat < beats; beat++) begin
      bit taken;
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) begin
        vif.s_llr.tdata[8*lane+:8] = frame.driven[beat*LLR_BEAT_LLRS+lane];
      end
      vif.s_llr.tuser = (beat == 0) ? first_user : later_user;
      vif.s_llr.tlast = (beat == beats - 1);
      vif.s_llr.tvalid = 1;
      taken = 0;
      while (!taken) begin
        @(negedge vif.clk);
        taken = vif.s_llr_ready;
        if (taken && beat == 0) first_taken = vif.cycle;
        next_cycle();
      end
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tuser = 0;
    vif.s_llr.tlast = 0;
    frame.last_cycle = vif.cycle;
    frame_done = 1;
  endtask

  // the model is told the descriptor without bits 15:14
  task automatic push_reserved(logic [31:0] descriptor, logic [1:0] reserved);
    dj_axil_resp_e resp;
    dj_job job;
    host.write(REG_SQ_PUSH, descriptor | {16'h0, reserved, 14'h0}, resp);
    if (resp != RESP_OKAY) tb_fail($sformatf("push with reserved bits %0d: %s", reserved, resp.name()));
    job = new();
    job.desc = descriptor;
    job.slot = int'(descriptor[2:0]);
    job.limit = (descriptor[7:3] != 0) ? int'(descriptor[7:3]) : host.iter_limit;
    job.reject = env.model.push(descriptor);
    job.code = job.reject ? null : env.code_of(job.slot);
    sb.job_pushed(job);
  endtask

  // LLR frames offered before their push, TUSER high on every beat, reserved and check-node
  // descriptor bits
  task automatic t_llr();
    dj_code_info code;
    logic [1:0] reserved[$];
    logic [1:0] checks[$];
    int unsigned rejects_before;
    int unsigned rejects_wanted;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    env.job_with_frame(env.desc(0, 4, 0, 1, 0), env.encoded_frame(0, 5.0));
    env.wait_done();

    // with the submission queue empty no beat is taken, whatever its TUSER
    for (int round = 0; round < 4; round++) begin
      dj_frame frame;
      dj_job job;
      longint unsigned push_start;
      bit stray;
      stray = (round % 2 == 1);
      frame = stray ? env.random_frame(LLR_BEAT_LLRS, 40) : env.encoded_frame(0, 4.5);
      fork
        drive_frame(frame, stray ? 1 : code.beats(), !stray, round == 2);
      join_none
      env.wait_cycles(int'(urange(100, 300)));
      push_start = vif.cycle;
      if (first_taken != 0) begin
        tb_fail($sformatf("LLR beat taken at cycle %0d with the submission queue empty", first_taken));
      end
      env.expect_err_bit(ERR_LLR_STRAY, 0, "a beat held with the submission queue empty");
      env.push(env.desc(0, 6, round % 3, 1, 0), job);
      for (int count = 0; !frame_done; count++) begin
        if (count > 5000) tb_fail("LLR frame held at the pins not taken after the push");
        next_cycle();
      end
      if (first_taken <= push_start) begin
        tb_fail($sformatf("held LLR beat taken at cycle %0d, the push began at cycle %0d", first_taken,
                          push_start));
      end
      if (stray) begin
        env.expect_err_bit(ERR_LLR_STRAY, 1, "the held stray beat after a push");
        env.clear_err();
        frame = env.encoded_frame(0, 4.5);
        drive_frame(frame, code.beats(), 1, 0);
      end
      sb.frame_sent(frame);
      env.wait_done();
    end

    // TUSER inside an open frame is ignored, so these are exact frames with no length error
    env.clear_err();
    for (int n = 0; n < 4; n++) begin
      dj_frame frame;
      dj_job job;
      env.push(env.desc(0, 8, n % 3, n % 2 == 1, 0), job);
      frame = env.encoded_frame(0, 4.0 + real'(n));
      drive_frame(frame, code.beats(), 1, 1);
      sb.frame_sent(frame);
    end
    env.wait_done();
    foreach (sb.finished_q[n]) begin
      dj_cpl_t user;
      user = sb.finished_q[n].seen_user;
      if (user.short_frame || user.long_frame) tb_fail({sb.finished_q[n].name(), ": length flag set"});
    end
    env.expect_err_bit(ERR_LLR_LEN, 0, "frames with TUSER high on every beat");
    env.expect_err_bit(ERR_LLR_STRAY, 0, "frames with TUSER high on every beat");

    // descriptor bits 15:14 are ignored, bits 13:12 choose the check node and 3 is a reject job
    for (int n = 0; n < 16; n++) begin
      reserved.push_back(2'(n));
      checks.push_back(2'(n + n / 4));
    end
    rejects_before = sb.rejects;
    rejects_wanted = 0;
    env.clear_err();
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    foreach (reserved[n]) begin
      push_reserved(env.desc(0, (n % 3 == 0) ? 0 : int'(urange(2, 10)), n % 3, n % 2 == 1, n % 4 != 1,
                             -1, int'(checks[n])), reserved[n]);
      env.send(env.encoded_frame(0, 3.0 + 0.5 * real'(n % 5)));
      if (checks[n] == 2'd3) rejects_wanted++;
    end
    env.wait_done();
    env.cq.enabled = 0;
    env.wait_cycles(60);
    env.drain_cq();
    if (sb.rejects - rejects_before != rejects_wanted) begin
      tb_fail($sformatf("%0d reject jobs among %0d pushes, %0d had check node 3", sb.rejects - rejects_before,
                        reserved.size(), rejects_wanted));
    end
    env.expect_err_bit(ERR_REJECT, 1, "pushes with check node 3");
    env.clear_err();
    env.sink.set_mode(SINK_ALWAYS);
    env.check_idle();
  endtask

  // Unused bits of the parameter and shift words, and every bit of the reserved indices 5 to 7,
  // are written as random ones, and the model gets the clean image. Index 4 holds random offsets
  // and the approximate default of the slot, and the model is told the word as written.
  task automatic t_tab_bits();
    tab_word_t clean[$];
    tab_word_t written[$];
    tab_word_t tail[$];
    tab_word_t none[$];
    string overrides[2];
    bit accepted;
    int slot;
    overrides = '{"n_short=37 q=2 llr_shift=1", "mode=1 k_full=6 n_short=100"};
    enc_env.start();
    for (int n = 0; n < 2; n++) begin
      slot = 2 * n + 1;
      env.model.image(env.case_short, overrides[n], clean);
      env.drop_unheld(clean);
      written.delete();
      foreach (clean[w]) begin
        tab_word_t word;
        logic [31:0] unused;
        word = clean[w];
        unused = 0;
        if (word.region == 1) unused = 32'hffff_ff80;
        if (word.region == 0) begin
          case (word.index)
            0: unused = 32'hfff8_8080;
            1: unused = 32'hffff_8e00;
            2: unused = 32'hff80_e000;
            3: unused = 32'hffff_fff0;
            4: unused = 32'hfffe_e0e0;
            5, 6, 7: unused = 32'hffff_ffff;
            default: unused = 32'hffff_f880;
          endcase
        end
        word.data = (word.data & ~unused) | (tb_random() & unused);

        // slot 1 decodes approximately by default, slot 3 exactly
        if (word.region == 0 && word.index == 4) begin
          word.data[4:0] = 5'(tb_random());
          word.data[12:8] = 5'(tb_random());
          word.data[16] = (n == 0);
          clean[w] = word;
        end
        written.push_back(word);
      end

      // indices 5 to 7 are not in the image, so they go after index 4 and the block alone sees them
      tail.delete();
      for (int index = 5; index < 8; index++) begin
        tab_word_t word;
        word.region = 0;
        word.index = index;
        word.data = tb_random();
        tail.push_back(word);
      end
      write_pairs(slot, clean, written);
      write_pairs(slot, none, tail);
      note_shadow(slot, env.case_short, overrides[n], clean);
      env.commit(slot, accepted);
      if (!accepted) tb_fail("model refused the commit of the clean image");
      env.expect_tab_status(slot, 0, "after a load with unused bits set");

      // every TAB_DATA write moves the index, so TAB_ADDR reads the index after the last word
      host.write_expect(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'd0, 12'd5}, RESP_OKAY, "TAB_ADDR");
      write_pairs(slot, none, tail);
      host.read_expect(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(tail[$].region), 12'(tail[$].index + 1)},
                       '1, "TAB_ADDR after the unused parameter words");
    end

    // decoded and encoded against the model's banks, the later jobs with every check-node choice
    env.sink.set_mode(SINK_RANDOM);
    for (int n = 0; n < 12; n++) begin
      slot = (n % 2 == 0) ? 1 : 3;
      env.throttle(6);
      env.job_with_frame(env.desc(slot, (n < 4) ? 0 : int'(urange(2, 10)), (n / 2) % 3, n % 3 != 2, 0,
                                  -1, (n < 6) ? 0 : (n / 2) % 3),
                         env.encoded_frame(slot, (n < 2) ? 0.0 : 2.0 + 0.5 * real'(n % 6), n < 2));
      void'(enc_env.send_new(slot, 0));
    end
    env.wait_done();
    enc_env.wait_done();
    if (enc_env.sb.outputs != 12) tb_fail($sformatf("%0d of 12 encoder codewords out", enc_env.sb.outputs));
    env.sink.set_mode(SINK_ALWAYS);
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after loads with unused bits set");

    // a shift of L or more is out of range, a shift of L - 1 is stored
    begin
      int values[3];
      values = '{int'(env.cfg.lanes), 127, int'(env.cfg.lanes) - 1};
      foreach (values[n]) begin
        tab_word_t word;
        int refused;
        word.region = 1;
        word.index = 128 * urange(0, 5) + urange(0, 71);
        word.data = (tb_random() & 32'hffff_ff80) | 32'(values[n]);
        env.write_words(5, '{word}, refused);
        if (refused != ((values[n] >= int'(env.cfg.lanes)) ? 1 : 0)) begin
          tb_fail($sformatf("model answer for a shift of %0d", values[n]));
        end
        host.read_expect(REG_ERR, 32'(refused) << ERR_TAB_WRITE, '1,
                         $sformatf("ERR_STATUS after a shift of %0d", values[n]));
        env.clear_err();
      end
    end
    env.check_idle();
  endtask

  // Writes are offered back to back with B held off for a chosen number of cycles. The next AW
  // and W go up in the cycle after the previous pair was taken, so a block that took them before
  // the previous response shows it at once.
  task automatic t_axi_order();
    longint unsigned aw_at[$];
    longint unsigned w_at[$];
    longint unsigned b_at[$];
    int b_hold[$];
    int w_late[$];
    int values[$];
    int offered;
    int answered;
    int held;
    bit aw_done;
    bit w_done;
    int count;
    longint unsigned start_cycle;
    for (int n = 0; n < 40; n++) begin
      values.push_back(int'(urange(1, 31)));
      b_hold.push_back((n < 8) ? n : int'(urange(0, 6)));
      w_late.push_back((n % 5 == 3) ? int'(urange(1, 3)) : 0);
      if (env.model.limit(values[n])) tb_fail("model refused a nonzero ITER_LIMIT");
    end
    host.lock.get(1);
    host.busy = 1;
    offered = 0;
    answered = 0;
    held = 0;
    aw_done = 0;
    w_done = 0;
    count = 0;
    start_cycle = vif.cycle;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.strb = 4'hf;
    while (answered < values.size()) begin
      bit aw_now;
      bit w_now;
      if (offered < values.size()) begin
        vif.axil_req.aw.addr = REG_ITER_LIMIT;
        vif.axil_req.w.data = 32'(values[offered]);
      end
      vif.axil_req.aw_valid = offered < values.size() && !aw_done;
      vif.axil_req.w_valid = offered < values.size() && !w_done && count >= w_late[offered];
      vif.axil_req.b_ready = answered < offered && held >= b_hold[answered];
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      aw_now = vif.axil_req.aw_valid && vif.axil_rsp.aw_ready;
      w_now = vif.axil_req.w_valid && vif.axil_rsp.w_ready;
      if (vif.axil_rsp.b_valid) begin
        if (answered >= offered) tb_fail("B valid before the AW and W of its write were taken");
        if (vif.axil_rsp.b_resp != RESP_OKAY) tb_fail("ITER_LIMIT write not OKAY");
        if (vif.axil_req.b_ready) begin
          b_at.push_back(vif.cycle);
          answered++;
          held = 0;
        end else begin
          held++;
        end
      end
      if ((aw_now || w_now) && offered > 0 && b_at.size() < offered) begin
        tb_fail($sformatf({"write %0d: AW or W taken at cycle %0d while the response of write %0d ",
                           "was not yet transferred (held %0d cycles)"}, offered, vif.cycle,
                          offered - 1, b_hold[offered-1]));
      end
      if ((aw_now || w_now) && offered > 0 && vif.cycle <= b_at[offered-1]) begin
        tb_fail($sformatf("write %0d: AW or W taken at cycle %0d, the previous response at cycle %0d",
                          offered, vif.cycle, b_at[offered-1]));
      end
      if (aw_now) begin
        aw_done = 1;
        aw_at.push_back(vif.cycle);
      end
      if (w_now) begin
        w_done = 1;
        w_at.push_back(vif.cycle);
      end
      next_cycle();
      count++;
      if (aw_done && w_done) begin
        offered++;
        aw_done = 0;
        w_done = 0;
        count = 0;
      end
      if (vif.cycle > start_cycle + 20000) tb_fail("write sequence did not finish");
    end
    host.idle_outputs();
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);

    // the earliest acceptance must be reached for several hold lengths
    count = 0;
    for (int n = 1; n < values.size(); n++) begin
      longint unsigned later;
      later = (aw_at[n] > w_at[n]) ? aw_at[n] : w_at[n];
      if (w_late[n] == 0 && later == b_at[n-1] + 1) count++;
    end
    $display("SPEC %0d of %0d writes taken in the cycle after the previous response", count,
             values.size() - 1);
    if (count == 0) tb_fail("no write was taken in the cycle after the previous response");
    host.iter_limit = values[values.size()-1];
    host.read_expect(REG_ITER_LIMIT, values[values.size()-1], '1, "ITER_LIMIT after the last write");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after the writes");
  endtask
endclass
