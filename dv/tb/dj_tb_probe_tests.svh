// Pin-level helpers come from the edge and spec test classes, so a transfer belongs to the cycle in
// which it is sampled at the falling edge.
class dj_probe_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  virtual dj_tb_if vif;
  dj_edge_tests edges;
  dj_spec_tests spec;

  // last beats on the decoded stream
  longint unsigned post_cycles[$];
  bit posts_watched;

  function new(dj_env env_in);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    vif = env_in.vif;
    edges = new(env_in);
    spec = new(env_in);
  endfunction

  static task automatic start(dj_env env_in, string name);
    dj_probe_tests tests;
    tests = new(env_in);
    tests.run(name);
  endtask

  task automatic run(string name);
    edges.start_watch();
    case (name)
      "spec_axi_map": begin
        t_axi_map();
        t_axi_strobes();
      end
      "spec_axi_hold": t_axi_hold();
      "spec_stream_len": t_stream_len();
      "spec_stream_cq": t_stream_cq();
      "spec_iter_edges": t_iter_edges();
      "spec_stats_clear": t_stats_clear();
      default: tb_fail({"unknown test ", name});
    endcase
    foreach (edges.hits[key]) $display("PROBE %s %s %0d", name, key, edges.hits[key]);
  endtask

  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  // register map
  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_WO,
    KIND_RW
  } reg_kind_e;

  function reg_kind_e reg_kind(logic [AXIL_ADDR_W-1:0] addr);
    if (addr >= REG_STAT_HIST && addr < REG_STAT_HIST + 12'd128 && addr[1:0] == 0) return KIND_RO;
    case (addr)
      REG_ID, REG_BUILD, REG_STATUS, REG_IRQ_STATUS, REG_Q_STATUS, REG_CQ_HEAD0, REG_CQ_HEAD1,
      REG_TAB_STATUS, REG_STAT_FRAMES, REG_STAT_FAILS, REG_STAT_REJECTS, REG_STAT_CORRECTED:
      return KIND_RO;
      REG_CTRL, REG_SQ_PUSH, REG_CQ_POP, REG_TAB_DATA, REG_TAB_COMMIT: return KIND_WO;
      REG_ERR, REG_IRQ_EN, REG_ITER_LIMIT, REG_TAB_ADDR: return KIND_RW;
      default: return KIND_NONE;
    endcase
  endfunction

  // state the test has set up, and what every readable register must show with the block idle
  logic [31:0] err_now;
  logic [31:0] irq_en_now;
  logic [31:0] tab_addr_now;

  function logic [31:0] tab_status_now();
    logic [31:0] value;
    value = 0;
    for (int slot = 0; slot < 8; slot++) begin
      if (sb.active_code[slot] != null) value[4*slot] = 1'b1;
      value[4*slot+1] = 1'(env.active_bank[slot]);
    end
    return value;
  endfunction

  function logic [31:0] idle_value(logic [AXIL_ADDR_W-1:0] addr);
    logic [47:0] head;
    head = (sb.cpl_q.size() == 0) ? 48'h0 : sb.cpl_q[0];
    if (addr >= REG_STAT_HIST && addr < REG_STAT_HIST + 12'd128) return sb.hist[(addr - REG_STAT_HIST) / 4];
    case (addr)
      REG_ID: return SPEC_ID;
      REG_BUILD: return {8'h0, 4'(env.cfg.codes), 4'(env.cfg.hd_bufs), 4'(env.cfg.msg_w),
                         4'(env.cfg.parts), 8'(env.cfg.lanes)};
      REG_STATUS: return 32'h1;
      REG_ERR: return err_now;
      REG_IRQ_EN: return irq_en_now;
      REG_IRQ_STATUS: return err_now | ((sb.cpl_q.size() != 0) ? 32'h1_0000 : 32'h0);
      REG_ITER_LIMIT: return 32'(host.iter_limit);
      REG_Q_STATUS: return 32'(sb.cpl_q.size()) << 8;
      REG_CQ_HEAD0: return head[31:0];
      REG_CQ_HEAD1: return 32'(head[47:32]);
      REG_TAB_ADDR: return tab_addr_now;
      REG_TAB_STATUS: return tab_status_now();
      REG_STAT_FRAMES: return sb.decoded;
      REG_STAT_FAILS: return sb.fails;
      REG_STAT_REJECTS: return sb.rejects;
      REG_STAT_CORRECTED: return 32'(sb.corrected);
      default: return 0;
    endcase
  endfunction

  // every word address read, readable registers against their idle values
  task automatic sweep_reads(string what);
    for (int word = 0; word < 1024; word++) begin
      logic [AXIL_ADDR_W-1:0] addr;
      logic [31:0] data;
      dj_axil_resp_e resp;
      reg_kind_e kind;
      addr = AXIL_ADDR_W'(4 * word);
      kind = reg_kind(addr);
      host.read(addr, data, resp);
      if (kind == KIND_NONE) begin
        if (resp != RESP_SLVERR || data != 0) begin
          tb_fail($sformatf("%s: read of unmapped 0x%03x gave %s data 0x%08x, expected SLVERR and zero",
                            what, addr, resp.name(), data));
        end
      end else begin
        logic [31:0] wanted;
        wanted = (kind == KIND_WO) ? 32'h0 : idle_value(addr);
        if (resp != RESP_OKAY || data !== wanted) begin
          tb_fail($sformatf("%s: read of 0x%03x gave %s data 0x%08x, expected OKAY and 0x%08x", what,
                            addr, resp.name(), data, wanted));
        end
      end
    end
  endtask

  // a read and a write of one register offered in the same cycle and around it
  task automatic read_with_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] old_value,
                                 logic [31:0] new_value, int offset, string what);
    longint unsigned write_accepted;
    longint unsigned write_answered;
    longint unsigned read_accepted;
    longint unsigned at;
    dj_axil_resp_e resp;
    logic [31:0] data;
    edges.take_port();
    at = vif.cycle + 3;
    edges.overlap = 1;
    fork
      begin
        edges.wait_until(at);
        edges.write_pins(addr, value, write_accepted, resp, write_answered);
      end
      begin
        edges.wait_until(at + longint'(offset));
        edges.read_pins(addr, data, read_accepted);
      end
    join
    edges.overlap = 0;
    edges.give_port();
    if (resp != RESP_OKAY) tb_fail($sformatf("%s: write of 0x%08x got %s", what, value, resp.name()));
    edges.hit($sformatf("%s read at offset %0d from its write", what, int'(read_accepted - write_accepted)));
    if (read_accepted <= write_accepted && data !== old_value) begin
      tb_fail($sformatf("%s: read at cycle %0d, write of 0x%08x accepted at %0d: 0x%08x, expected 0x%08x",
                        what, read_accepted, value, write_accepted, data, old_value));
    end
    if (read_accepted > write_answered && data !== new_value) begin
      tb_fail($sformatf("%s: read at cycle %0d after the write response at %0d: 0x%08x, expected 0x%08x",
                        what, read_accepted, write_answered, data, new_value));
    end
    if (read_accepted > write_accepted && read_accepted <= write_answered && data !== old_value
        && data !== new_value) begin
      tb_fail($sformatf("%s: read at cycle %0d inside the write: 0x%08x, neither 0x%08x nor 0x%08x", what,
                        read_accepted, data, old_value, new_value));
    end
  endtask

  // every word address read and every unmapped or read-only one written, with counters, entries,
  // errors and enables away from their reset values
  task automatic t_axi_map();
    logic [31:0] limit_value;
    env.load_code(0, env.smallest_case());
    env.load_code(2, env.smallest_case(), "k_split=5");
    for (int n = 0; n < 4; n++) begin
      env.job_with_frame(env.desc((n == 3) ? 2 : 0, 3 + n, n % 3, n % 2 == 1, 1),
                         env.encoded_frame((n == 3) ? 2 : 0, 0.5 * real'(n)));
    end
    env.job_with_frame(env.desc(6, 0, 0, 1, 1), env.random_frame(128, 30));
    env.wait_done();
    if (sb.corrected == 0 || sb.decoded != 4) begin
      tb_fail($sformatf("setup traffic gave %0d decoded jobs and %0d flips", sb.decoded, sb.corrected));
    end
    if (!env.model.limit(0)) tb_fail("model accepted ITER_LIMIT 0");
    host.write_expect(REG_ITER_LIMIT, 0, RESP_SLVERR, "ITER_LIMIT 0");
    if (env.model.limit(13)) tb_fail("model refused ITER_LIMIT 13");
    host.write_expect(REG_ITER_LIMIT, 13, RESP_OKAY, "ITER_LIMIT 13");
    err_now = 32'h202;
    irq_en_now = 32'h1_0004;
    tab_addr_now = 32'h0005_2123;
    host.write_expect(REG_IRQ_EN, irq_en_now, RESP_OKAY, "IRQ_EN");
    host.write_expect(REG_TAB_ADDR, tab_addr_now, RESP_OKAY, "TAB_ADDR");
    env.wait_cycles(4);
    if (vif.irq !== 1'b1) tb_fail("irq low with completion entries queued and enabled");
    sweep_reads("first sweep");

    // unmapped writes answer SLVERR, read-only writes OKAY, and neither changes anything
    host.fast = 1;
    for (int word = 0; word < 1024; word++) begin
      logic [AXIL_ADDR_W-1:0] addr;
      reg_kind_e kind;
      addr = AXIL_ADDR_W'(4 * word);
      kind = reg_kind(addr);
      if (kind == KIND_NONE) begin
        host.write_expect(addr, (word % 2 == 0) ? 32'hffff_ffff : 32'h0000_0001, RESP_SLVERR,
                          "unmapped address");
      end else if (kind == KIND_RO) begin
        host.write_expect(addr, ~idle_value(addr), RESP_OKAY, "read-only register");
        host.write_expect(addr, 32'h0, RESP_OKAY, "read-only register");
      end
    end
    host.fast = 0;
    if (vif.irq !== 1'b1) tb_fail("irq changed by writes to unmapped and read-only addresses");
    sweep_reads("sweep after writes to unmapped and read-only addresses");

    // same-cycle read and write of the read-write registers
    for (int offset = -1; offset <= 2; offset++) begin
      logic [31:0] next_value;
      next_value = tb_random() & 32'h0001_07ff;
      read_with_write(REG_IRQ_EN, next_value | 32'hfffe_f800, irq_en_now, next_value, offset, "IRQ_EN");
      irq_en_now = next_value;
      next_value = tb_random() & 32'h0007_7fff;
      read_with_write(REG_TAB_ADDR, next_value, tab_addr_now, next_value, offset, "TAB_ADDR");
      tab_addr_now = next_value;
      read_with_write(REG_ERR, 32'h200, err_now, err_now & ~32'h200, offset, "ERR_STATUS");
      err_now &= ~32'h200;
      if (!env.model.limit(0)) tb_fail("model accepted ITER_LIMIT 0");
      host.write_expect(REG_ITER_LIMIT, 0, RESP_SLVERR, "ITER_LIMIT 0");
      err_now |= 32'h200;
    end
    edges.need("IRQ_EN read at offset 0 from its write", "IRQ_EN read and write in one cycle");
    edges.need("TAB_ADDR read at offset 0 from its write", "TAB_ADDR read and write in one cycle");
    edges.need("ERR_STATUS read at offset 0 from its write", "ERR_STATUS read and clear in one cycle");
    limit_value = 32'(host.iter_limit);
    host.read_expect(REG_ITER_LIMIT, limit_value, '1, "ITER_LIMIT after the refused writes");
    sweep_reads("sweep after same-cycle accesses");

    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
    host.write_expect(REG_ERR, 32'h7ff, RESP_OKAY, "ERR_STATUS clear");
    env.drain_cq();
    env.check_idle();
  endtask

  // writes at the pins with chosen strobes
  function logic [3:0] any_strobe();
    logic [3:0] picks[6];
    picks = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h0};
    return chance(40) ? picks[urange(0, 5)] : 4'(tb_random());
  endfunction

  task automatic strobe_push(logic [31:0] descriptor, logic [3:0] strb, dj_axil_resp_e wanted = RESP_OKAY);
    dj_axil_resp_e resp;
    dj_job job;
    spec.strobe_write(REG_SQ_PUSH, descriptor, strb, resp);
    if (resp != wanted) begin
      tb_fail($sformatf("push of 0x%08x with strobes 0x%01x: %s, expected %s", descriptor, strb,
                        resp.name(), wanted.name()));
    end
    if (resp != RESP_OKAY) return;
    job = new();
    job.desc = descriptor;
    job.slot = int'(descriptor[2:0]);
    job.limit = (descriptor[7:3] != 0) ? int'(descriptor[7:3]) : host.iter_limit;
    job.reject = env.model.push(descriptor);
    job.code = job.reject ? null : env.code_of(job.slot);
    sb.job_pushed(job);
  endtask

  task automatic strobe_commit(int slot, logic [3:0] strb);
    bit error;
    error = env.model.commit(slot);
    spec.strobe_write_expect(REG_TAB_COMMIT, 32'(slot), strb, error ? RESP_SLVERR : RESP_OKAY,
                             $sformatf("TAB_COMMIT slot %0d", slot));
    if (!error) begin
      env.active_bank[slot] = 1 - env.active_bank[slot];
      sb.active_code[slot] = env.bank_info[slot][env.active_bank[slot]];
    end
  endtask

  // a whole image through TAB_ADDR and TAB_DATA, each write with its own strobes
  task automatic strobe_load(int slot, string case_name, string overrides);
    tab_word_t words[$];
    int next_region;
    int next_index;
    env.model.image(case_name, overrides, words);
    env.drop_unheld(words);
    spec.note_shadow(slot, case_name, overrides, words);
    next_region = -1;
    next_index = -1;
    foreach (words[w]) begin
      bit error;
      if (int'(words[w].region) != next_region || int'(words[w].index) != next_index) begin
        spec.strobe_write_expect(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(words[w].region),
                                                12'(words[w].index)}, any_strobe(), RESP_OKAY, "TAB_ADDR");
      end
      error = env.model.tab(slot, words[w]);
      if (error) tb_fail($sformatf("model refused image word %0d of %s", w, case_name));
      spec.strobe_write_expect(REG_TAB_DATA, words[w].data, any_strobe(), RESP_OKAY,
                               $sformatf("TAB_DATA region %0d index %0d", words[w].region, words[w].index));
      next_region = int'(words[w].region);
      next_index = int'(words[w].index) + 1;
    end
  endtask

  // SQ_PUSH, TAB_ADDR, TAB_DATA, TAB_COMMIT, ERR_STATUS, CQ_POP and ITER_LIMIT with partial strobes
  task automatic t_axi_strobes();
    logic [3:0] strobes[$];
    logic [31:0] data;
    dj_axil_resp_e resp;
    int unsigned decoded;
    int unsigned rejects;
    decoded = sb.decoded;
    rejects = sb.rejects;
    strobe_load(0, env.case_short, "n_short=50");
    strobe_commit(0, 4'h0);
    env.expect_tab_status(0, 0, "commit with strobes 0");
    strobe_load(1, env.smallest_case(), "mode=1");
    strobe_commit(1, 4'h2);
    env.expect_tab_status(1, 0, "commit with strobes 0x2");

    // every field of the descriptor, whatever the strobes
    strobes = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hc, 4'h6, 4'h9, 4'he, 4'h7, 4'h0};
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    foreach (strobes[n]) begin
      int slot;
      slot = n % 2;
      env.throttle(6);
      strobe_push(env.desc(slot, (n % 4 == 0) ? 0 : int'(urange(2, 12)), n % 3, n % 2 == 0, n % 3 != 1),
                  strobes[n]);
      env.send(env.encoded_frame(slot, (n < 2) ? 0.0 : 2.0 + 0.5 * real'(n % 5), n < 2));
    end
    strobe_push(env.desc(0, 4, 3, 1, 1), 4'h0);
    env.send(env.random_frame(128, 30));
    strobe_push(env.desc(4, 4, 0, 1, 0), 4'h1);
    env.send(env.random_frame(64, 30));
    env.wait_done();
    env.cq.enabled = 0;
    env.wait_cycles(60);
    env.drain_cq();
    if (sb.rejects != rejects + 2) tb_fail($sformatf("%0d reject jobs, expected 2", sb.rejects - rejects));
    if (sb.decoded != decoded + 12) tb_fail($sformatf("%0d decoded jobs, expected 12", sb.decoded - decoded));
    host.read_expect(REG_ERR, 32'h2, '1, "ERR_STATUS after pushes with partial strobes");

    // errors raised and cleared through writes with partial strobes
    strobe_commit(3, 4'h0);
    spec.strobe_write_expect(REG_CQ_POP, 0, 4'h0, RESP_SLVERR, "CQ_POP on an empty queue");
    if (!env.model.limit(32'h0000_0fe0)) tb_fail("model accepted ITER_LIMIT bits 4:0 = 0");
    spec.strobe_write_expect(REG_ITER_LIMIT, 32'h0000_0fe0, 4'h2, RESP_SLVERR, "ITER_LIMIT bits 4:0 zero");
    host.read_expect(REG_ERR, 32'h262, '1, "ERR_STATUS after errors raised with partial strobes");
    spec.strobe_write_expect(REG_ERR, 32'h0000_0020, 4'h0, RESP_OKAY, "ERR_STATUS bit 5");
    host.read_expect(REG_ERR, 32'h242, '1, "ERR_STATUS after a clear with strobes 0");
    spec.strobe_write_expect(REG_ERR, 32'h0000_0240, 4'h1, RESP_OKAY, "ERR_STATUS bits 6 and 9");
    host.read_expect(REG_ERR, 32'h002, '1, "ERR_STATUS after a clear with strobes 0x1");
    spec.strobe_write_expect(REG_ERR, 32'h0000_0002, 4'h8, RESP_OKAY, "ERR_STATUS bit 1");
    host.read_expect(REG_ERR, 32'h0, '1, "ERR_STATUS after a clear with strobes 0x8");
    host.read_expect(REG_ITER_LIMIT, host.iter_limit, '1, "ITER_LIMIT after a refused write");

    // completion pops with partial strobes
    for (int n = 0; n < 3; n++) env.job_with_frame(env.desc(0, 3, 0, 1, 1), env.encoded_frame(0, 6.0));
    env.wait_done();
    strobes = '{4'h0, 4'h4, 4'h8};
    foreach (strobes[n]) begin
      logic [47:0] wanted;
      wanted = sb.cpl_q[0];
      host.read_expect(REG_CQ_HEAD0, wanted[31:0], '1, "CQ_HEAD0 before a pop with partial strobes");
      host.read_expect(REG_CQ_HEAD1, 32'(wanted[47:32]), '1, "CQ_HEAD1 before a pop with partial strobes");
      spec.strobe_write_expect(REG_CQ_POP, 32'hffff_ffff, strobes[n], RESP_OKAY, "CQ_POP");
      void'(sb.cpl_q.pop_front());
      host.read_value(REG_Q_STATUS, data);
      if (data[15:8] != 8'(sb.cpl_q.size())) begin
        tb_fail($sformatf("completion count %0d after a pop with strobes 0x%01x, expected %0d", data[15:8],
                          strobes[n], sb.cpl_q.size()));
      end
    end
    host.read(REG_CQ_HEAD0, data, resp);
    if (resp != RESP_OKAY || data != 0) tb_fail("CQ_HEAD0 of the emptied queue");
    host.read_expect(REG_ERR, 32'h0, '1, "ERR_STATUS at the end");
    env.check_stats();
    env.check_idle();
  endtask

  // A read or write response held for a long stretch while the register under it changes. The
  // payload must stay put, and a count read must be no older than its AR transfer allows.
  task automatic watch_posts();
    if (posts_watched) return;
    posts_watched = 1;
    fork
      forever begin
        @(negedge vif.clk);
        if (vif.m_out.tvalid && vif.m_out_ready && vif.m_out.tlast) begin
          post_cycles.push_back(vif.cycle);
        end
      end
    join_none
  endtask

  function int posts_by(longint unsigned cycle);
    int count;
    count = 0;
    foreach (post_cycles[n]) if (post_cycles[n] <= cycle) count++;
    return count;
  endfunction

  task automatic read_held(logic [AXIL_ADDR_W-1:0] addr, int hold, output logic [31:0] data,
                           output longint unsigned ar_at, output longint unsigned r_at);
    bit ar_done;
    int held;
    logic [31:0] first_data;
    dj_axil_resp_e first_resp;
    bit r_seen;
    ar_done = 0;
    held = 0;
    r_seen = 0;
    vif.axil_req.ar.addr = addr;
    vif.axil_req.ar.prot = 3'b000;
    vif.axil_req.ar_valid = 1;
    vif.axil_req.r_ready = 0;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.b_valid) tb_fail("AXI B valid with no write outstanding");
      if (r_seen) begin
        if (!vif.axil_rsp.r_valid) tb_fail($sformatf("R valid of 0x%03x dropped after %0d held cycles", addr, held));
        if (vif.axil_rsp.r_data !== first_data || vif.axil_rsp.r_resp != first_resp) begin
          tb_fail($sformatf("R of 0x%03x changed from 0x%08x to 0x%08x after %0d held cycles", addr,
                            first_data, vif.axil_rsp.r_data, held));
        end
      end else if (vif.axil_rsp.r_valid) begin
        if (!ar_done) tb_fail($sformatf("R valid before AR of 0x%03x", addr));
        r_seen = 1;
        first_data = vif.axil_rsp.r_data;
        first_resp = vif.axil_rsp.r_resp;
      end
      if (vif.axil_req.r_ready && vif.axil_rsp.r_valid) begin
        if (vif.axil_rsp.r_resp != RESP_OKAY) tb_fail($sformatf("read of 0x%03x not OKAY", addr));
        data = vif.axil_rsp.r_data;
        r_at = vif.cycle;
        next_cycle();
        vif.axil_req.r_ready = 0;
        break;
      end
      if (vif.axil_req.ar_valid && vif.axil_rsp.ar_ready) begin
        ar_done = 1;
        ar_at = vif.cycle;
      end
      if (r_seen) held++;
      next_cycle();
      if (ar_done) vif.axil_req.ar_valid = 0;
      vif.axil_req.r_ready = r_seen && held >= hold;
      if (count > hold + 2000) tb_fail($sformatf("read of 0x%03x got no response", addr));
    end
    host.accesses++;
  endtask

  task automatic write_held(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, int hold,
                            output dj_axil_resp_e resp);
    bit aw_done;
    bit w_done;
    bit b_seen;
    int held;
    dj_axil_resp_e first_resp;
    aw_done = 0;
    w_done = 0;
    b_seen = 0;
    held = 0;
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.aw_valid = 1;
    vif.axil_req.w_valid = 1;
    vif.axil_req.b_ready = 0;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (b_seen) begin
        if (!vif.axil_rsp.b_valid) tb_fail($sformatf("B valid of 0x%03x dropped after %0d held cycles", addr, held));
        if (vif.axil_rsp.b_resp != first_resp) tb_fail($sformatf("B of 0x%03x changed while held", addr));
      end else if (vif.axil_rsp.b_valid) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("B valid before AW and W of 0x%03x", addr));
        b_seen = 1;
        first_resp = vif.axil_rsp.b_resp;
      end
      if (vif.axil_req.b_ready && vif.axil_rsp.b_valid) begin
        resp = vif.axil_rsp.b_resp;
        next_cycle();
        vif.axil_req.b_ready = 0;
        break;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
      if (b_seen) held++;
      next_cycle();
      if (aw_done) vif.axil_req.aw_valid = 0;
      if (w_done) vif.axil_req.w_valid = 0;
      vif.axil_req.b_ready = b_seen && held >= hold;
      if (count > hold + 2000) tb_fail($sformatf("write to 0x%03x got no response", addr));
    end
    host.accesses++;
  endtask

  // AW and W offered far apart, in either order
  task automatic write_split(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, bit aw_first, int gap,
                             output dj_axil_resp_e resp);
    bit aw_done;
    bit w_done;
    aw_done = 0;
    w_done = 0;
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.aw_valid = aw_first;
    vif.axil_req.w_valid = !aw_first;
    vif.axil_req.b_ready = 1;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("B valid before AW and W of 0x%03x", addr));
        resp = vif.axil_rsp.b_resp;
        next_cycle();
        vif.axil_req.b_ready = 0;
        break;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
      next_cycle();
      vif.axil_req.aw_valid = !aw_done && (aw_first || count >= gap);
      vif.axil_req.w_valid = !w_done && (!aw_first || count >= gap);
      if (count > gap + 2000) tb_fail($sformatf("write to 0x%03x got no response", addr));
    end
    host.accesses++;
  endtask

  task automatic t_axi_hold();
    logic [AXIL_ADDR_W-1:0] addrs[$];
    int jobs;
    int reads;
    int changed;
    watch_posts();
    env.load_code(0, env.case_short);
    jobs = 14;
    for (int n = 0; n < jobs; n++) begin
      env.job_with_frame(env.desc(0, int'(urange(2, 6)), n % 3, n % 2 == 1, 1),
                         env.encoded_frame(0, 3.0 + real'(n % 4)));
    end

    // reads held while the jobs leave and post their entries
    addrs = '{REG_Q_STATUS, REG_CQ_HEAD0, REG_STAT_FRAMES, REG_IRQ_STATUS, REG_STATUS, REG_Q_STATUS,
              REG_STAT_HIST, REG_Q_STATUS, REG_CQ_HEAD1, REG_STAT_CORRECTED};
    reads = 0;
    changed = 0;
    while (sb.outputs < jobs || reads < addrs.size()) begin
      logic [AXIL_ADDR_W-1:0] addr;
      logic [31:0] data;
      logic [31:0] again;
      longint unsigned ar_at;
      longint unsigned r_at;
      longint unsigned other_ar;
      longint unsigned other_r;
      int hold;
      addr = addrs[reads % addrs.size()];
      if (addr == REG_STAT_HIST) addr = REG_STAT_HIST + 12'(4 * urange(2, 6));
      hold = (reads % 4 == 0) ? int'(urange(1, 8)) : int'(urange(80, 400));
      edges.take_port();
      read_held(addr, hold, data, ar_at, r_at);
      read_held(addr, 0, again, other_ar, other_r);
      edges.give_port();
      if (again != data) changed++;
      if (addr == REG_Q_STATUS) begin
        int low;
        int high;
        low = posts_by(ar_at - 3);
        high = posts_by(r_at);
        if (int'(data[15:8]) < low || int'(data[15:8]) > high) begin
          tb_fail($sformatf({"Q_STATUS read with AR at cycle %0d and R held to %0d: %0d entries, ",
                             "%0d posted three cycles before the AR and %0d by the R"}, ar_at, r_at,
                            data[15:8], low, high));
        end
        if (data[7:0] > 8'(jobs)) tb_fail($sformatf("submission count %0d", data[7:0]));
      end
      if (addr == REG_STAT_FRAMES && data > sb.decoded) begin
        tb_fail($sformatf("STAT_FRAMES %0d with %0d jobs out of the stream", data, sb.decoded));
      end
      reads++;
      if (reads > 400) tb_fail("jobs did not finish under the held reads");
    end
    $display("PROBE %0d held reads, %0d read a new value right after", reads, changed);
    if (changed == 0) tb_fail("no held read saw its register change under it");
    env.wait_done();

    // write responses held, an accepted and a refused push
    begin
      dj_axil_resp_e resp;
      dj_job job;
      logic [31:0] descriptor;
      for (int n = 0; n < 32; n++) begin
        descriptor = env.desc(0, 2, 0, 1, 0);
        edges.take_port();
        if (n == 1 || n == 2) write_split(REG_SQ_PUSH, descriptor, n == 1, int'(urange(100, 200)), resp);
        else write_held(REG_SQ_PUSH, descriptor, (n % 8 == 0) ? int'(urange(100, 300)) : 0, resp);
        edges.give_port();
        if (resp != RESP_OKAY) tb_fail($sformatf("push %0d with its response held: %s", n, resp.name()));
        if (n == 1 || n == 2) begin
          host.read_expect(REG_Q_STATUS, n + 1, 32'hff, $sformatf("submission count after a push with %s first",
                                                                 (n == 1) ? "AW" : "W"));
        end
        job = new();
        job.desc = descriptor;
        job.slot = 0;
        job.limit = 2;
        job.reject = env.model.push(descriptor);
        job.code = env.code_of(0);
        sb.job_pushed(job);
      end
      edges.take_port();
      write_held(REG_SQ_PUSH, env.desc(0, 2, 0, 1, 0), 250, resp);
      if (resp != RESP_SLVERR) tb_fail($sformatf("push to a full queue with its response held: %s", resp.name()));
      write_held(REG_CQ_POP, 0, 200, resp);
      edges.give_port();
      if (resp != RESP_OKAY) tb_fail($sformatf("pop with its response held: %s", resp.name()));
      void'(sb.cpl_q.pop_front());
      host.read_expect(REG_Q_STATUS, (32'(sb.cpl_q.size()) << 8) | 32'd32, '1, "Q_STATUS after held responses");
      host.read_expect(REG_ERR, 32'h1, 32'h7ff, "ERR_STATUS after a refused push with its response held");
      edges.take_port();
      write_split(REG_ERR, 32'h1, 0, 150, resp);
      edges.give_port();
      host.read_expect(REG_ERR, 32'h0, 32'h7ff, "ERR_STATUS after a clear with W first");

      // TAB_DATA to parameter words 4 and 5 and CQ_POP with AW and W apart, each taking effect once
      host.write_expect(REG_TAB_ADDR, {13'b0, 3'd5, 1'b0, 3'd0, 12'd4}, RESP_OKAY, "TAB_ADDR");
      for (int n = 0; n < 2; n++) begin
        tab_word_t word;
        word.region = 0;
        word.index = 4 + n;
        word.data = tb_random();
        if (env.model.tab(5, word)) tb_fail($sformatf("model refused parameter word %0d", 4 + n));
        edges.take_port();
        write_split(REG_TAB_DATA, word.data, n == 0, int'(urange(100, 200)), resp);
        edges.give_port();
        if (resp != RESP_OKAY) tb_fail($sformatf("TAB_DATA with AW and W apart: %s", resp.name()));
        host.read_expect(REG_TAB_ADDR, {13'b0, 3'd5, 1'b0, 3'd0, 12'(5 + n)}, '1,
                         "TAB_ADDR after a split TAB_DATA write");
        edges.take_port();
        write_split(REG_CQ_POP, 0, n == 1, int'(urange(100, 200)), resp);
        edges.give_port();
        if (resp != RESP_OKAY) tb_fail($sformatf("CQ_POP with AW and W apart: %s", resp.name()));
        void'(sb.cpl_q.pop_front());
        host.read_expect(REG_Q_STATUS, (32'(sb.cpl_q.size()) << 8) | 32'd32, '1, "Q_STATUS after a split pop");
      end
      for (int n = 0; n < 32; n++) env.send(env.encoded_frame(0, 6.0));
      env.wait_done();
    end
    env.drain_cq();
    env.check_stats();
    env.check_idle();
  endtask

  // LLR beats at the pins with a TUSER of their own each, TLAST on the last
  task automatic drive_beats(dj_frame frame, bit users[$]);
    int beats;
    beats = users.size();
    frame.driven = new[beats * LLR_BEAT_LLRS];
    foreach (frame.driven[n]) begin
      frame.driven[n] = (n < frame.llr.size()) ? frame.llr[n] : byte'(tb_random());
    end
    for (int beat = 0; beat < beats; beat++) begin
      bit taken;
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) begin
        vif.s_llr.tdata[8*lane+:8] = frame.driven[beat*LLR_BEAT_LLRS+lane];
      end
      vif.s_llr.tuser = users[beat];
      vif.s_llr.tlast = (beat == beats - 1);
      vif.s_llr.tvalid = 1;
      taken = 0;
      for (int count = 0; !taken; count++) begin
        @(negedge vif.clk);
        taken = vif.s_llr_ready;
        next_cycle();
        if (count > 20000) tb_fail($sformatf("LLR beat %0d of %0d not taken", beat, beats));
      end
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tuser = 0;
    vif.s_llr.tlast = 0;
    frame.last_cycle = vif.cycle;
  endtask

  function void user_pattern(int beats, int later_from, int later_every, ref bit users[$]);
    users.delete();
    for (int beat = 0; beat < beats; beat++) begin
      users.push_back(beat == 0 || (later_every > 0 && beat >= later_from && (beat - later_from) % later_every == 0));
    end
  endfunction

  task automatic frame_for_job(logic [31:0] descriptor, dj_frame frame, bit users[$]);
    dj_job job;
    env.push(descriptor, job);
    drive_beats(frame, users);
    sb.frame_sent(frame);
  endtask

  // Frames of reject jobs get no length check, extra beats of a long frame are dropped whatever
  // their TUSER, stray beats are not taken as the frame of a queued reject job, and both streams
  // end exactly at their beat boundaries.
  task automatic t_stream_len();
    dj_code_info code;
    bit users[$];
    int lengths[$];
    int exact;
    env.load_code(0, env.case_short);
    code = env.code_of(0);
    exact = code.beats();
    env.sink.set_mode(SINK_RANDOM);

    // reject frames of every length between decoded jobs
    lengths = '{1, 2, exact - 1, exact, exact + 1, exact + 9, 3 * exact, exact + 270};
    foreach (lengths[n]) begin
      bit mode3;
      mode3 = n % 2 == 1;
      user_pattern(lengths[n], (n % 3 == 0) ? 1 : exact, (n % 3 == 2) ? 0 : 2, users);
      frame_for_job(env.desc(mode3 ? 0 : 5, 4, mode3 ? 3 : 0, 1, 0), env.random_frame(lengths[n] * 64, 60),
                    users);
      user_pattern(exact, 0, 0, users);
      frame_for_job(env.desc(0, 6, n % 3, 1, 0), env.encoded_frame(0, 3.5 + 0.5 * real'(n % 4)), users);
    end
    env.wait_done();
    host.read_expect(REG_ERR, 32'h2, '1, "ERR_STATUS after reject frames of every length");
    env.clear_err();

    // long frames whose extra beats carry TUSER, each followed by an exact frame
    for (int n = 0; n < 7; n++) begin
      int extra;
      extra = (n < 2) ? 1 : int'(urange(2, 6));
      if (n == 6) extra = 130;
      user_pattern(exact + extra, (n % 2 == 0) ? exact : exact + extra - 1, 1, users);
      if (n >= 4) foreach (users[beat]) users[beat] = 1;
      frame_for_job(env.desc(0, 6, n % 3, 1, n % 2 == 1), env.encoded_frame(0, 4.0 + 0.5 * real'(n % 3)), users);
      user_pattern(exact, 0, 0, users);
      frame_for_job(env.desc(0, 6, n % 3, 1, 0), env.encoded_frame(0, 4.0 + 0.5 * real'(n % 3)), users);
      env.wait_done();
      host.read_expect(REG_ERR, 32'h4, '1, $sformatf("ERR_STATUS after long frame %0d and an exact frame", n));
      env.clear_err();
    end
    begin
      int long_jobs;
      long_jobs = 0;
      foreach (sb.finished_q[n]) begin
        dj_cpl_t user;
        user = sb.finished_q[n].seen_user;
        if (user.long_frame) long_jobs++;
        if (user.short_frame) tb_fail({sb.finished_q[n].name(), ": short flag on a frame of at least its length"});
      end
      if (long_jobs != 7) tb_fail($sformatf("%0d jobs flagged long, expected 7", long_jobs));
    end

    // stray beats with only a reject job queued, then its frame and a decoded job
    for (int n = 0; n < 2; n++) begin
      dj_job job;
      dj_frame frame;
      env.push(env.desc(5, 3, 0, 1, 1), job);
      for (int beat = 0; beat < 3; beat++) begin
        users = '{0};
        drive_beats(env.random_frame(64, 50), users);
      end
      env.wait_cycles(10);
      host.read_expect(REG_ERR, 32'h0a, '1, "ERR_STATUS after stray beats with a reject job queued");
      user_pattern(n + 1, 1, 1, users);
      frame = env.random_frame(64 * (n + 1), 50);
      drive_beats(frame, users);
      sb.frame_sent(frame);
      user_pattern(exact, 0, 0, users);
      frame_for_job(env.desc(0, 5, 0, 1, 1), env.encoded_frame(0, 5.0), users);
      env.wait_done();
      host.read_expect(REG_ERR, 32'h0a, '1, "ERR_STATUS after the reject frame behind the stray beats");
      env.clear_err();
    end

    // a beat right behind the frame of the last queued job waits for the next push
    for (int round = 0; round < 4; round++) begin
      dj_frame frame;
      dj_job job;
      bit next_user;
      int taken_early;
      next_user = round % 2 == 0;
      for (int n = 0; n <= round % 3; n++) env.push(env.desc(0, 4, n % 3, 1, 0), job);
      for (int n = 0; n <= round % 3; n++) begin
        frame = env.encoded_frame(0, 4.0 + real'(n));
        user_pattern((round == 3 && n == 0) ? exact - 2 : exact, 0, 0, users);
        drive_beats(frame, users);
        sb.frame_sent(frame);
      end
      frame = next_user ? env.encoded_frame(0, 5.0) : env.random_frame(64, 40);
      users.delete();
      users.push_back(next_user);
      if (next_user) user_pattern(exact, 0, 0, users);
      taken_early = 0;
      fork
        drive_beats(frame, users);
        begin
          repeat (300) begin
            @(negedge vif.clk);
            if (vif.s_llr.tvalid && vif.s_llr_ready) taken_early++;
            next_cycle();
          end
          if (taken_early != 0) begin
            tb_fail($sformatf("%0d LLR beats taken with every pushed job's frame in, beat %s TUSER %0d",
                              taken_early, (round == 3) ? "behind a short frame with" : "with", next_user));
          end
          host.read_expect(REG_ERR, (round == 3) ? 32'h4 : 32'h0, '1,
                           "ERR_STATUS with a beat held behind the last frame");
          env.push(env.desc(0, 4, round % 3, 1, 0), job);
        end
      join
      if (next_user) begin
        sb.frame_sent(frame);
      end else begin
        env.wait_cycles(10);
        host.read_expect(REG_ERR, (round == 3) ? 32'h0c : 32'h08, '1, "ERR_STATUS after the held stray beat");
        user_pattern(exact, 0, 0, users);
        frame = env.encoded_frame(0, 5.0);
        drive_beats(frame, users);
        sb.frame_sent(frame);
      end
      env.wait_done();
      env.clear_err();
    end

    // Kout at 128k - 1, 128k and 128k + 1, T at 64k and 64k + 1, each frame exact and one beat off
    begin
      int base_kout;
      int at128;
      int at64;
      int shortened[5];
      base_kout = code.kb * code.z + code.nfix;
      at128 = base_kout % 128;
      if (at128 < 2) at128 += 128;
      at64 = (code.n - 1) % 64 + 64;
      shortened = '{at128, at128 - 1, at128 + 1, at64, at64 + 1};
      foreach (shortened[n]) begin
        dj_code_info boundary;
        env.load_code(n + 1, env.case_short, $sformatf("n_short=%0d", shortened[n]));
        boundary = env.code_of(n + 1);
        if (n < 3 && (boundary.kout + 1) % 128 > 2) begin
          tb_fail($sformatf("Kout %0d not at a beat boundary", boundary.kout));
        end
        if (n >= 3 && boundary.t % 64 > 1) tb_fail($sformatf("T %0d not at a beat boundary", boundary.t));
      end
      for (int round = 0; round < 3; round++) begin
        for (int slot = 1; slot <= 5; slot++) begin
          dj_frame frame;
          frame = env.encoded_frame(slot, 4.5 + real'(round));
          frame.beats = env.code_of(slot).beats() + round - 1;
          env.job_with_frame(env.desc(slot, 4, (slot + round) % 3, 1, round == 1), frame, (slot % 2 == 0) ? 20 : 0);
        end
      end
      env.wait_done();
      host.read_expect(REG_ERR, 32'h4, '1, "ERR_STATUS after frames one beat short and one beat long");
      env.clear_err();
    end
    env.sink.set_mode(SINK_ALWAYS);
    env.drain_cq();
    env.check_stats();
    if (sb.rejects != 10) tb_fail($sformatf("%0d reject jobs out, expected 10", sb.rejects));
    env.check_idle();
  endtask

  // with the completion queue full, jobs without a completion entry still leave, and a job with
  // one holds itself and every job behind it until a pop
  task automatic wait_out_count(int unsigned count, int timeout, string what);
    for (int cycle = 0; sb.outputs < count; cycle++) begin
      if (cycle > timeout) begin
        tb_fail($sformatf("%s: %0d of %0d jobs out after %0d cycles", what, sb.outputs, count, timeout));
      end
      next_cycle();
    end
  endtask

  task automatic expect_still(int unsigned count, int cycles, string what);
    repeat (cycles) begin
      next_cycle();
      if (sb.outputs != count) tb_fail($sformatf("%s: job %0d left with the completion queue full", what, sb.outputs));
    end
  endtask

  task automatic pop_pins(output longint unsigned accepted);
    longint unsigned answered;
    dj_axil_resp_e resp;
    edges.take_port();
    edges.write_pins(REG_CQ_POP, 0, accepted, resp, answered);
    edges.give_port();
    if (resp != RESP_OKAY) tb_fail($sformatf("CQ_POP with a full queue: %s", resp.name()));
    void'(sb.cpl_q.pop_front());
  endtask

  task automatic t_stream_cq();
    logic [47:0] first_entry;
    longint unsigned popped_at;
    env.load_code(0, env.smallest_case());
    host.write_expect(REG_IRQ_EN, 32'h1_0000, RESP_OKAY, "IRQ_EN");
    for (int n = 0; n < 32; n++) begin
      env.throttle(6);
      env.job_with_frame(env.desc(0, 2, n % 3, 1, 1), env.encoded_frame(0, 5.0));
    end
    env.wait_done();
    host.read_expect(REG_Q_STATUS, 32'h2000, '1, "Q_STATUS with 32 entries");
    first_entry = sb.cpl_q[0];

    // decoded and reject jobs without an entry pass the full queue
    for (int n = 0; n < 8; n++) begin
      if (n % 4 == 3) env.job_with_frame(env.desc((n == 3) ? 6 : 0, 2, (n == 3) ? 0 : 3, 1, 0),
                                         env.random_frame(64, 30));
      else env.job_with_frame(env.desc(0, int'(urange(1, 5)), n % 3, n % 2 == 1, 0),
                              env.encoded_frame(0, 3.0 + real'(n)));
    end
    wait_out_count(40, 20000, "jobs without a completion entry behind a full queue");
    host.read_expect(REG_Q_STATUS, 32'h2000, '1, "Q_STATUS after jobs without entries");
    host.read_expect(REG_CQ_HEAD0, first_entry[31:0], '1, "CQ_HEAD0 after jobs without entries");
    host.read_expect(REG_IRQ_STATUS, 32'h1_0002, '1, "IRQ_STATUS with the queue full");
    if (vif.irq !== 1'b1) tb_fail("irq low with the completion queue full and enabled");

    // a job with an entry waits and holds the jobs behind it
    env.job_with_frame(env.desc(0, 3, 0, 1, 1), env.encoded_frame(0, 5.0));
    env.job_with_frame(env.desc(0, 3, 1, 1, 0), env.encoded_frame(0, 5.0));
    env.job_with_frame(env.desc(7, 3, 0, 1, 1), env.random_frame(128, 30));
    env.job_with_frame(env.desc(0, 3, 2, 0, 0), env.encoded_frame(0, 5.0));
    for (int cycle = 0; env.driver.pending() != 0; cycle++) begin
      if (cycle > 20000) tb_fail("LLR frames behind a job waiting for a full completion queue not taken");
      next_cycle();
    end
    expect_still(40, 1500, "job with an entry at a full queue");
    pop_pins(popped_at);
    wait_out_count(42, 4000, "job with an entry after a pop");
    if (sb.first_beat_cycles[40] < popped_at) begin
      tb_fail($sformatf("job with an entry began at cycle %0d, the pop that made room was accepted at %0d",
                        sb.first_beat_cycles[40], popped_at));
    end
    expect_still(42, 1000, "reject job with an entry at a full queue");
    host.read_expect(REG_Q_STATUS, 32'h2000, '1, "Q_STATUS after the waiting job posted");
    pop_pins(popped_at);
    wait_out_count(44, 4000, "reject job with an entry after a pop");
    if (sb.first_beat_cycles[42] < popped_at) begin
      tb_fail($sformatf("reject job with an entry began at cycle %0d, the pop was accepted at %0d",
                        sb.first_beat_cycles[42], popped_at));
    end
    host.read_expect(REG_Q_STATUS, 32'h2000, '1, "Q_STATUS after the reject job posted");
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
    env.clear_err();
    env.drain_cq();
    env.check_stats();
    env.check_idle();
  endtask

  // iteration limits at 1 and 31 from the register and the descriptor, the register written right
  // before and right after a push, and early termination at iteration 1
  task automatic set_limit(int value, bit refused = 0);
    if (env.model.limit(value) != refused) tb_fail($sformatf("model answer for ITER_LIMIT 0x%08x", value));
    host.write_expect(REG_ITER_LIMIT, value, refused ? RESP_SLVERR : RESP_OKAY, $sformatf("ITER_LIMIT 0x%08x", value));
  endtask

  function int iters_of(int index);
    dj_cpl_t user;
    user = sb.finished_q[index].seen_user;
    return int'(user.iters);
  endfunction

  task automatic t_iter_edges();
    int wanted[$];
    env.load_code(0, env.case_short);

    // register limits 1 and 31 without early termination
    set_limit(32'hffff_ffe1);
    for (int n = 0; n < 3; n++) begin
      env.job_with_frame(env.desc(0, 0, n % 3, 0, 0), env.encoded_frame(0, 1.0 + real'(n)));
      wanted.push_back(1);
    end
    set_limit(32'h0000_003f);
    for (int n = 0; n < 2; n++) begin
      env.job_with_frame(env.desc(0, 0, n + 1, 0, 0), env.encoded_frame(0, 2.0));
      wanted.push_back(31);
    end
    set_limit(0, 1);
    env.job_with_frame(env.desc(0, 0, 0, 0, 0), env.encoded_frame(0, 2.0));
    wanted.push_back(31);
    env.wait_done();

    // the register written in the cycles right before and right after a push
    for (int n = 0; n < 4; n++) begin
      longint unsigned accepted;
      longint unsigned answered;
      dj_axil_resp_e resp;
      logic [31:0] descriptor;
      int old_value;
      int new_value;
      dj_job job;
      old_value = (n % 2 == 0) ? 1 : 31;
      new_value = (n % 2 == 0) ? 31 : 1;
      if (env.model.limit(old_value)) tb_fail("model refused a nonzero ITER_LIMIT");
      edges.take_port();
      edges.write_pins(REG_ITER_LIMIT, old_value, accepted, resp, answered);
      if (resp != RESP_OKAY) tb_fail("ITER_LIMIT write refused");
      host.iter_limit = old_value;
      descriptor = env.desc(0, 0, n % 3, 0, 0);
      edges.write_pins(REG_SQ_PUSH, descriptor, accepted, resp, answered);
      if (resp != RESP_OKAY) tb_fail("push refused");
      job = new();
      job.desc = descriptor;
      job.slot = 0;
      job.limit = old_value;
      job.reject = env.model.push(descriptor);
      job.code = env.code_of(0);
      sb.job_pushed(job);
      if (env.model.limit(new_value)) tb_fail("model refused a nonzero ITER_LIMIT");
      edges.write_pins(REG_ITER_LIMIT, new_value, accepted, resp, answered);
      if (resp != RESP_OKAY) tb_fail("ITER_LIMIT write refused");
      host.iter_limit = new_value;
      if (n == 3) edges.write_pins(REG_ITER_LIMIT, 0, accepted, resp, answered);
      if (n == 3 && resp != RESP_SLVERR) tb_fail("ITER_LIMIT 0 right after a push not refused");
      if (n == 3 && !env.model.limit(0)) tb_fail("model accepted ITER_LIMIT 0");
      edges.give_port();
      env.send(env.encoded_frame(0, 2.0));
      wanted.push_back(old_value);
    end
    env.wait_done();

    // descriptor limits 1 and 31 over a register value of 1, early termination at iteration 1
    set_limit(1);
    for (int n = 0; n < 3; n++) begin
      env.job_with_frame(env.desc(0, 31, n % 3, 0, 0), env.encoded_frame(0, 1.5));
      wanted.push_back(31);
      env.job_with_frame(env.desc(0, 31, n % 3, 1, 1), env.encoded_frame(0, 0.0, 1));
      wanted.push_back(1);
      env.job_with_frame(env.desc(0, 1, n % 3, 1, 0), env.encoded_frame(0, -1.0));
      wanted.push_back(1);
      env.job_with_frame(env.desc(0, 0, n % 3, 1, 1), env.constant_frame(code_t(), 0));
      wanted.push_back(1);
    end
    env.wait_done();
    env.drain_cq();

    foreach (wanted[n]) begin
      if (iters_of(n) != wanted[n]) begin
        tb_fail($sformatf("%s ran %0d iterations, expected %0d", sb.finished_q[n].name(), iters_of(n), wanted[n]));
      end
    end
    if (sb.hist[31] == 0 || sb.hist[1] == 0) tb_fail("bins 1 and 31 not both reached");
    host.read_expect(REG_ERR, 32'h200, '1, "ERR_STATUS after the refused limits");
    env.clear_err();
    env.check_stats();
    env.check_idle();
  endtask

  function int code_t();
    return env.code_of(0).t;
  endfunction
  // A CTRL clear swept across the last beat of a held job. Each counter must read either zero or
  // the job alone, all counters alike, and once the clear lands behind the job it does so for every
  // later offset. The job ahead leaves the counters nonzero, so a clear lost to the increment shows.
  // The cycle in which a job is counted is not specified, so the sweep only has to cross it.
  task automatic t_stats_clear();
    bit counted[int];
    int first_cleared;
    int last_counted;
    env.load_code(0, env.smallest_case());
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;
    for (int round = 0; round < 26; round++) begin
      int offset;
      longint unsigned t;
      longint unsigned accepted;
      longint unsigned answered;
      dj_axil_resp_e resp;
      dj_cpl_t user;
      logic [31:0] frames;
      logic [31:0] fails;
      logic [31:0] corrected;
      logic [31:0] hist;
      bit kept;
      offset = (round % 13) - 4 + ((round >= 13) ? 1 : 0) * int'(urange(0, 6));
      env.sink.allowed_jobs = 1;
      env.job_with_frame(env.desc(0, 2, 0, 1, 0), env.encoded_frame(0, 2.0));
      env.wait_done();
      env.sink.allowed_jobs = 0;
      edges.held_job(0, 0, "job counted across a clear", int'(urange(1, 4)), round % 2 == 1);
      user = edges.head_user();
      edges.take_port();
      t = vif.cycle + 8;
      fork
        edges.release_at(t);
        begin
          edges.wait_until(t + longint'(offset));
          edges.write_pins(REG_CTRL, 1, accepted, resp, answered);
        end
      join
      edges.check_last_beat(t, "job counted across a clear");
      edges.wait_until(t + 40);
      edges.give_port();
      if (resp != RESP_OKAY) tb_fail("CTRL clear refused");
      offset = int'(accepted) - int'(t);
      host.read_value(REG_STAT_FRAMES, frames);
      host.read_value(REG_STAT_FAILS, fails);
      host.read_value(REG_STAT_CORRECTED, corrected);
      host.read_value(REG_STAT_HIST + 12'(4 * user.iters), hist);
      kept = frames != 0;
      $display({"PROBE clear at offset %0d from the last beat (response at %0d): frames %0d fails %0d ",
                "corrected %0d hist[%0d] %0d"}, offset, int'(answered) - int'(t), frames, fails, corrected,
               user.iters, hist);
      if (frames > 1 || hist != 32'(kept) || fails != 32'(kept && !user.pass)
          || corrected != (kept ? 32'(user.flips) : 32'h0)) begin
        tb_fail($sformatf({"clear accepted %0d cycles from the last beat of a job with %0d iterations, pass %0d ",
                           "and %0d flips: STAT_FRAMES %0d, STAT_FAILS %0d, STAT_CORRECTED %0d, STAT_HIST[%0d] %0d"},
                          offset, user.iters, user.pass, user.flips, frames, fails, corrected, user.iters, hist));
      end
      if (counted.exists(offset) && counted[offset] != kept) begin
        tb_fail($sformatf("clear at offset %0d kept the job once and removed it once", offset));
      end
      counted[offset] = kept;
      if (kept) edges.hit($sformatf("clear at offset %0d kept the job", offset));
      else edges.hit($sformatf("clear at offset %0d removed the job", offset));

      // the next round starts from cleared counters
      sb.clear_stats();
      host.write_expect(REG_CTRL, 1, RESP_OKAY, "CTRL clear between rounds");
      if (sb.outputs != sb.pushed) tb_fail("held job not counted as out");
    end
    first_cleared = 99;
    last_counted = -99;
    foreach (counted[offset]) begin
      if (!counted[offset] && offset < first_cleared) first_cleared = offset;
      if (counted[offset] && offset > last_counted) last_counted = offset;
    end
    $display("PROBE last offset that kept the job %0d, first that removed it %0d", last_counted, first_cleared);
    if (first_cleared == 99 || last_counted == -99) begin
      tb_fail("boundary case never reached: the clear never crossed the job's increment");
    end
    if (last_counted > first_cleared) begin
      tb_fail($sformatf("a clear at offset %0d removed the job and one at offset %0d kept it", first_cleared,
                        last_counted));
    end
    env.sink.set_mode(SINK_ALWAYS);
    env.check_stats();
    env.check_idle();
  endtask
endclass
