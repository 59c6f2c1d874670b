// The cycle of a transfer is the cycle in which it is sampled at the falling edge, and an access
// offered in cycle c is driven right after the rising edge that starts c.
class dj_edge_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  virtual dj_tb_if vif;

  // transfers seen at the pins
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned b_rise_cycle;
  longint unsigned r_cycle;
  longint unsigned out_last_cycle;
  longint unsigned out_first_cycle;
  int unsigned out_jobs;
  bit b_seen;
  bit out_in_job;
  bit irq_at[longint unsigned];
  bit watching;
  bit overlap;

  // boundary offsets reached, by name
  int unsigned hits[string];

  function new(dj_env env_in);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    vif = env_in.vif;
  endfunction

  static task automatic start(dj_env env_in, string name);
    dj_edge_tests tests;
    tests = new(env_in);
    tests.run(name);
  endtask

  task automatic run(string name);
    start_watch();
    case (name)
      "edge_sq": t_sq();
      "edge_cq": t_cq();
      "edge_err": t_err();
      "edge_bank": t_bank();
      "edge_stats": t_stats();
      default: tb_fail({"unknown test ", name});
    endcase
    foreach (hits[key]) $display("EDGE %s %s %0d", name, key, hits[key]);
  endtask

  function void start_watch();
    if (watching) return;
    watching = 1;
    fork
      watch();
    join_none
  endfunction

  task automatic watch();
    forever begin
      @(negedge vif.clk);
      irq_at[vif.cycle] = vif.irq;
      if (irq_at.exists(vif.cycle - 4000)) irq_at.delete(vif.cycle - 4000);
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_cycle = vif.cycle;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_cycle = vif.cycle;
      if (vif.axil_rsp.b_valid && !b_seen) b_rise_cycle = vif.cycle;
      b_seen = vif.axil_rsp.b_valid && !vif.axil_req.b_ready;
      if (vif.m_out.tvalid && vif.m_out_ready) begin
        if (!out_in_job) out_first_cycle = vif.cycle;
        out_in_job = !vif.m_out.tlast;
        if (vif.m_out.tlast) begin
          out_last_cycle = vif.cycle;
          out_jobs++;
        end
      end
    end
  endtask

  function void hit(string key);
    if (!hits.exists(key)) hits[key] = 0;
    hits[key]++;
  endfunction

  function void need(string key, string what);
    if (!hits.exists(key)) tb_fail({"boundary case never reached: ", what});
  endfunction

  function string irq_trace(longint unsigned first, longint unsigned last);
    string text;
    text = "";
    for (longint unsigned cycle = first; cycle <= last; cycle++) begin
      text = {text, irq_at.exists(cycle) ? (irq_at[cycle] ? "1" : "0") : "?"};
    end
    return $sformatf("irq from cycle %0d: %s", first, text);
  endfunction

  function bit irq_seen(longint unsigned cycle);
    if (!irq_at.exists(cycle)) tb_fail($sformatf("no irq sample for cycle %0d", cycle));
    return irq_at[cycle];
  endfunction

  // the host port driven from this class, cycle by cycle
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

  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (vif.cycle < cycle) next_cycle();
  endtask

  // AW and W offered from the current cycle with B always ready, back in the cycle after B
  task automatic write_pins(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data,
                            output longint unsigned accepted, output dj_axil_resp_e resp,
                            output longint unsigned answered);
    bit aw_done;
    bit w_done;
    longint unsigned aw_at;
    longint unsigned w_at;
    aw_done = 0;
    w_done = 0;
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.aw_valid = 1;
    vif.axil_req.w_valid = 1;
    vif.axil_req.b_ready = 1;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid && !overlap) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("B valid before AW and W of 0x%03x", addr));
        resp = vif.axil_rsp.b_resp;
        answered = vif.cycle;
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
      if (count > 2000) tb_fail($sformatf("write to 0x%03x got no response", addr));
    end
    accepted = (aw_at > w_at) ? aw_at : w_at;
    host.accesses++;
  endtask

  // AR offered from the current cycle with R always ready, back in the cycle after R
  task automatic read_pins(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                           output longint unsigned accepted);
    bit ar_done;
    ar_done = 0;
    vif.axil_req.ar.addr = addr;
    vif.axil_req.ar.prot = 3'b000;
    vif.axil_req.ar_valid = 1;
    vif.axil_req.r_ready = 1;
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.axil_rsp.b_valid && !overlap) tb_fail("AXI B valid with no write outstanding");
      if (vif.axil_rsp.r_valid) begin
        if (!ar_done) tb_fail($sformatf("R valid before AR of 0x%03x", addr));
        if (vif.axil_rsp.r_resp != RESP_OKAY) tb_fail($sformatf("read of 0x%03x not OKAY", addr));
        data = vif.axil_rsp.r_data;
        r_cycle = vif.cycle;
        next_cycle();
        vif.axil_req.r_ready = 0;
        break;
      end
      if (vif.axil_req.ar_valid && vif.axil_rsp.ar_ready) begin
        ar_done = 1;
        accepted = vif.cycle;
      end
      next_cycle();
      if (ar_done) vif.axil_req.ar_valid = 0;
      if (count > 2000) tb_fail($sformatf("read of 0x%03x got no response", addr));
    end
    host.accesses++;
  endtask

  task automatic read_now(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] wanted, logic [31:0] mask,
                          string what);
    logic [31:0] data;
    longint unsigned accepted;
    read_pins(addr, data, accepted);
    if ((data & mask) !== (wanted & mask)) begin
      tb_fail($sformatf("%s: read of 0x%03x at cycle %0d gave 0x%08x, expected 0x%08x (mask 0x%08x)",
                        what, addr, accepted, data, wanted, mask));
    end
  endtask

  // a push with the scoreboard and model bookkeeping of env.push
  task automatic push_pins(logic [31:0] descriptor, dj_axil_resp_e wanted, string what,
                           output longint unsigned answered);
    dj_axil_resp_e resp;
    longint unsigned accepted;
    dj_job job;
    write_pins(REG_SQ_PUSH, descriptor, accepted, resp, answered);
    if (resp != wanted) begin
      tb_fail($sformatf("%s: push of 0x%08x accepted at cycle %0d got %s, expected %s", what,
                        descriptor, accepted, resp.name(), wanted.name()));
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

  // a pushed job decoded and waiting on the gated decoded stream
  task automatic wait_held(string what);
    for (int count = 0; ; count++) begin
      @(negedge vif.clk);
      if (vif.m_out.tvalid) break;
      if (count > 20000) tb_fail({what, ": no job waiting on the decoded stream"});
    end
    next_cycle();
  endtask

  // The gated sink raises TREADY in the cycle after allowed_jobs is set, so it is set at the
  // falling edge of the cycle before. A held job of one beat then leaves in cycle "at".
  task automatic release_at(longint unsigned at, int unsigned jobs = 1);
    wait_until(at - 1);
    @(negedge vif.clk);
    env.sink.allowed_jobs = jobs;
    next_cycle();
  endtask

  function logic [47:0] head_user();
    if (sb.expect_q.size() == 0) tb_fail("no paired job at the head of the decoded stream");
    return sb.expect_q[0].user;
  endfunction

  task automatic check_last_beat(longint unsigned at, string what);
    wait_until(at + 1);
    if (out_last_cycle != at) begin
      tb_fail($sformatf("%s: held job left at cycle %0d, released for cycle %0d", what,
                        out_last_cycle, at));
    end
  endtask

  task automatic held_job(int slot, bit cpl, string what, int limit = 2, bit noise = 0);
    longint unsigned answered;
    dj_frame frame;
    take_port();
    push_pins(env.desc(slot, limit, 0, 1, cpl), RESP_OKAY, what, answered);
    give_port();
    frame = noise ? env.random_frame(env.code_of(slot).t, 24) : env.encoded_frame(slot, 4.0);
    env.send(frame);
    wait_held(what);
  endtask

  // submission queue count, full status and the last free entry at the shortest spacing
  task automatic t_sq();
    longint unsigned answered;
    longint unsigned accepted;
    dj_axil_resp_e resp;
    logic [31:0] data;
    logic [31:0] extra;
    env.load_code(0, env.smallest_case());
    host.write_expect(REG_IRQ_EN, 32'h1, RESP_OKAY, "IRQ_EN");
    for (int round = 0; round < 2; round++) begin
      take_port();
      if (round == 1) begin
        push_pins(env.desc(5, 2, 0, 1, 0), RESP_OKAY, "reject push", answered);
        read_now(REG_ERR, 32'h2, 32'h2, "ERR_STATUS right after a push to an empty slot");
        read_now(REG_Q_STATUS, 1, 32'hff, "Q_STATUS right after the reject push");
      end
      for (int n = (round == 1) ? 1 : 0; n < 32; n++) begin
        bit read_after;
        push_pins(env.desc(0, urange(1, 3), 0, 1, 0), RESP_OKAY, $sformatf("push %0d", n + 1),
                  answered);
        read_after = (round == 1) || (n < 31 && chance(50));
        if (read_after) begin
          hit($sformatf("count read after push %0d", n + 1));
          if (n == 0) read_now(REG_STATUS, 0, 32'h1, "STATUS right after the first push");
          read_now(REG_Q_STATUS, n + 1, 32'hff, $sformatf("Q_STATUS right after push %0d", n + 1));
        end
      end

      // the next push, in the cycle after the last response, finds the queue full
      extra = env.desc(0, 2, 0, 1, 0);
      push_pins(extra, RESP_SLVERR, "push to a full queue", answered);
      if (round == 0) hit("refused push right after the push that filled the queue");
      else hit("refused push right after the count read");
      read_pins(REG_ERR, data, accepted);
      if (data[ERR_SQ_FULL] != 1'b1 || irq_seen(r_cycle) != 1'b1) begin
        tb_fail($sformatf("ERR_STATUS 0x%03x read at cycle %0d right after a refused push, %s",
                          data, accepted, irq_trace(answered, r_cycle)));
      end
      read_now(REG_Q_STATUS, 32, 32'hff, "Q_STATUS right after the refused push");
      write_pins(REG_ERR, 32'h1, accepted, resp, answered);
      read_now(REG_ERR, 0, 32'h1, "ERR_STATUS after its clear");
      give_port();
      for (int n = 0; n < 32; n++) env.send(env.encoded_frame(0, 6.0));
      env.wait_done();
    end
    env.check_idle();
  endtask

  // completion posts at the last beat against reads and pops in the cycles around it
  task automatic cq_count(int wanted, string what);
    read_now(REG_Q_STATUS, 32'(wanted) << 8, 32'hff00, what);
  endtask

  task automatic cq_head(string what);
    logic [47:0] wanted;
    if (sb.cpl_q.size() == 0) begin
      read_now(REG_CQ_HEAD0, 0, '1, {what, ", empty queue"});
      return;
    end
    wanted = sb.cpl_q[0];
    read_now(REG_CQ_HEAD0, wanted[31:0], '1, what);
    read_now(REG_CQ_HEAD1, 32'(wanted[47:32]), '1, what);
  endtask

  task automatic pop_checked(string what);
    longint unsigned accepted;
    longint unsigned answered;
    dj_axil_resp_e resp;
    cq_head(what);
    write_pins(REG_CQ_POP, 0, accepted, resp, answered);
    if (resp != RESP_OKAY) tb_fail({what, ": pop refused"});
    void'(sb.cpl_q.pop_front());
  endtask

  task automatic t_cq();
    longint unsigned t;
    longint unsigned accepted;
    longint unsigned answered;
    logic [31:0] data;
    dj_axil_resp_e resp;
    int offsets[$];
    env.load_code(0, env.smallest_case());
    host.write_expect(REG_IRQ_EN, 32'h1_0000, RESP_OKAY, "IRQ_EN");
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;

    // Empty queue: the entry is posted in the cycle after the last beat and is seen by a read or a
    // pop three cycles after that beat.
    for (int kind = 0; kind < 5; kind++) begin
      logic [47:0] entry;
      held_job(0, 1, "job into an empty completion queue");
      entry = head_user();
      take_port();
      t = vif.cycle + 3;
      release_at(t);
      wait_until(t + 3);
      case (kind)
        0: begin
          read_pins(REG_Q_STATUS, data, accepted);
          if (accepted == t + 3) hit("count read three cycles after the last beat");
          if (data[15:8] != 1) begin
            tb_fail($sformatf("Q_STATUS read at cycle %0d, last beat at %0d: completion count %0d, expected 1",
                              accepted, t, data[15:8]));
          end
        end
        1: begin
          read_pins(REG_CQ_HEAD0, data, accepted);
          if (accepted == t + 3) hit("head read three cycles after the last beat");
          if (data != entry[31:0]) begin
            tb_fail($sformatf("CQ_HEAD0 read at cycle %0d, last beat at %0d: 0x%08x, expected 0x%08x",
                              accepted, t, data, entry[31:0]));
          end
        end
        2: begin
          read_pins(REG_IRQ_STATUS, data, accepted);
          if (accepted == t + 3) hit("IRQ_STATUS read three cycles after the last beat");
          if (data[16] != 1'b1) begin
            tb_fail($sformatf("IRQ_STATUS read at cycle %0d, last beat at %0d: 0x%08x, bit 16 clear",
                              accepted, t, data));
          end
          if (irq_seen(r_cycle) != 1'b1) tb_fail({"irq low with an entry posted, ", irq_trace(t, r_cycle)});
        end
        default: begin
          write_pins(REG_CQ_POP, 0, accepted, resp, answered);
          if (accepted == t + 3) hit("pop three cycles after the last beat");
          if (resp != RESP_OKAY) begin
            tb_fail($sformatf("CQ_POP accepted at cycle %0d, entry posted at %0d: %s", accepted, t,
                              resp.name()));
          end
          void'(sb.cpl_q.pop_front());
          read_now(REG_ERR, 0, 32'h40, "ERR_STATUS after the pop right after the post");
          cq_count(0, "Q_STATUS after the pop right after the post");
          if (irq_seen(r_cycle) != 1'b0) begin
            tb_fail({"irq high after the only entry was popped, ", irq_trace(t, r_cycle)});
          end
        end
      endcase
      check_last_beat(t, "empty queue");
      if (kind < 3) begin
        if (irq_seen(r_cycle) != 1'b1) tb_fail({"irq low after the post, ", irq_trace(t, r_cycle)});
        pop_checked("pop of the only entry");
        cq_count(0, "Q_STATUS after the only entry was popped");
      end
      give_port();
    end
    need("count read three cycles after the last beat", "Q_STATUS read three cycles after a last beat");
    need("head read three cycles after the last beat", "CQ_HEAD0 read three cycles after a last beat");
    need("pop three cycles after the last beat", "CQ_POP three cycles after the last beat");

    // one entry queued: a pop before, with and after the post
    offsets = '{-2, -1, 0, 1, 2};
    foreach (offsets[n]) begin
      held_job(0, 1, "first entry");
      env.sink.allowed_jobs = 1;
      env.wait_outputs(sb.pushed);
      held_job(0, 1, "second entry");
      take_port();
      cq_count(1, "Q_STATUS with one entry");
      t = vif.cycle + 4;
      fork
        release_at(t);
        begin
          wait_until(t + longint'(offsets[n]));
          write_pins(REG_CQ_POP, 0, accepted, resp, answered);
        end
      join
      check_last_beat(t, "one entry queued");
      wait_until(t + 3);
      hit($sformatf("pop at offset %0d from the post", int'(accepted - t)));
      if (resp != RESP_OKAY) begin
        tb_fail($sformatf("CQ_POP at cycle %0d with one entry, post at %0d: %s", accepted, t,
                          resp.name()));
      end
      void'(sb.cpl_q.pop_front());
      cq_count(1, $sformatf("Q_STATUS after a pop %0d cycles from the post", int'(accepted - t)));
      cq_head("head after the pop around the post");
      pop_checked("drain");
      give_port();
    end
    need("pop at offset 0 from the post", "CQ_POP in the cycle of the post");

    // 31 entries: the post fills the queue and the next job waits for a pop
    env.sink.allowed_jobs = 31;
    for (int n = 0; n < 31; n++) begin
      env.throttle(4);
      env.job_with_frame(env.desc(0, 2, 0, 1, 1), env.encoded_frame(0, 6.0));
    end
    env.wait_done();
    env.sink.allowed_jobs = 0;
    env.wait_cycles(2);
    take_port();
    cq_count(31, "Q_STATUS with 31 entries");
    give_port();
    held_job(0, 1, "job that fills the completion queue");
    env.job_with_frame(env.desc(0, 2, 0, 1, 1), env.encoded_frame(0, 6.0));
    env.wait_cycles(300);
    take_port();
    t = vif.cycle + 3;
    release_at(t, 2);
    wait_until(t + 3);
    read_pins(REG_Q_STATUS, data, accepted);
    check_last_beat(t, "the post that fills the queue");
    if (accepted == t + 3) hit("count read three cycles after the queue filled");
    if (data[15:8] != 32) begin
      tb_fail($sformatf("Q_STATUS read at cycle %0d after the 32nd post at %0d: count %0d", accepted,
                        t, data[15:8]));
    end
    repeat (300) begin
      next_cycle();
      if (out_jobs != sb.pushed - 1) begin
        tb_fail($sformatf("a job with a completion entry left at cycle %0d with the completion queue full",
                          out_last_cycle));
      end
    end
    cq_head("head of the full queue");
    write_pins(REG_CQ_POP, 0, accepted, resp, answered);
    if (resp != RESP_OKAY) tb_fail("pop of a full completion queue refused");
    void'(sb.cpl_q.pop_front());
    give_port();
    env.wait_outputs(sb.pushed, 4000);
    if (out_first_cycle < accepted) begin
      tb_fail($sformatf("job waiting for room began at cycle %0d, the pop was accepted at %0d",
                        out_first_cycle, accepted));
    end
    env.wait_cycles(2);
    take_port();
    cq_count(32, "Q_STATUS after the waiting job posted");

    // 31 entries again: a pop around the post that would fill the queue
    offsets = '{0, 1, -1, 2};
    pop_checked("pop to 31 entries");
    foreach (offsets[n]) begin
      give_port();
      env.sink.allowed_jobs = 0;
      held_job(0, 1, "job posting at 31 entries");
      take_port();
      cq_count(31, "Q_STATUS at 31 entries");
      t = vif.cycle + 4;
      fork
        release_at(t);
        begin
          wait_until(t + longint'(offsets[n]));
          write_pins(REG_CQ_POP, 0, accepted, resp, answered);
        end
      join
      check_last_beat(t, "post at 31 entries");
      wait_until(t + 3);
      hit($sformatf("pop at offset %0d from a post at 31 entries", int'(accepted - t)));
      if (resp != RESP_OKAY) tb_fail("pop at 31 entries refused");
      void'(sb.cpl_q.pop_front());
      cq_count(31, $sformatf("Q_STATUS after a pop %0d cycles from the post at 31 entries",
                             int'(accepted - t)));
      cq_head("head after a pop around the post at 31 entries");
      read_now(REG_ERR, 0, 32'h40, "ERR_STATUS after pops around posts");
    end
    need("pop at offset 0 from a post at 31 entries", "CQ_POP in the cycle of the 32nd post");
    give_port();
    env.sink.set_mode(SINK_ALWAYS);
    env.drain_cq();
    env.check_idle();
  endtask

  // Stray beats against reads and ERR_STATUS clears in the cycles around them. An encoder stray
  // beat sets bit 10 and an LLR stray beat bit 3, each in the cycle of its transfer.
  task automatic stray_at(bit llr, longint unsigned at, output longint unsigned taken);
    wait_until(at);
    if (llr) begin
      for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) vif.s_llr.tdata[8*lane+:8] = 8'(tb_random());
      vif.s_llr.tuser = 0;
      vif.s_llr.tlast = chance(50);
      vif.s_llr.tvalid = 1;
    end else begin
      vif.s_enc.tdata = {tb_random(), tb_random(), tb_random(), tb_random()};
      vif.s_enc.tuser = '0;
      vif.s_enc.tlast = chance(50);
      vif.s_enc.tvalid = 1;
    end
    for (int count = 0; ; count++) begin
      bit done;
      @(negedge vif.clk);
      done = llr ? vif.s_llr_ready : vif.s_enc_ready;
      if (done) taken = vif.cycle;
      next_cycle();
      if (done) break;
      if (count > 1000) tb_fail("stray beat not taken");
    end
    vif.s_llr.tvalid = 0;
    vif.s_llr.tlast = 0;
    vif.s_enc.tvalid = 0;
    vif.s_enc.tlast = 0;
  endtask

  // ERR_STATUS bit of each stray beat offset from the clear, one entry per offset
  task automatic stray_sweep(bit llr, ref bit seen[int], ref int response[int]);
    int offsets[$];
    int bit_index;
    string source;
    bit_index = llr ? ERR_LLR_STRAY : ERR_ENC_STRAY;
    source = llr ? "LLR" : "encoder";

    // a read in the cycle after the stray beat
    for (int n = 0; n < 4; n++) begin
      longint unsigned at;
      longint unsigned taken;
      longint unsigned accepted;
      longint unsigned answered;
      dj_axil_resp_e resp;
      logic [31:0] data;
      at = vif.cycle + 3;
      fork
        stray_at(llr, at, taken);
        begin
          wait_until(at + ((n % 2 == 1) ? 2 : 1));
          read_pins(REG_ERR, data, accepted);
        end
      join
      if (accepted == taken + 1) hit($sformatf("%s read in the cycle after a stray beat", source));
      $display("EDGE %s stray beat: ERR_STATUS read %0d cycles after it shows bit %0d", source,
               int'(accepted - taken), data[bit_index]);
      if (irq_seen(r_cycle) != data[bit_index]) begin
        tb_fail($sformatf("ERR_STATUS 0x%03x read at cycle %0d, stray %s beat at %0d, bit enabled, %s",
                          data, accepted, source, taken, irq_trace(taken, r_cycle)));
      end
      if (data[bit_index] != 1'b1) begin
        read_pins(REG_ERR, data, accepted);
        if (data[bit_index] != 1'b1) begin
          tb_fail($sformatf("ERR_STATUS 0x%03x read at cycle %0d, %0d cycles after a stray %s beat",
                            data, accepted, int'(accepted - taken), source));
        end
      end
      write_pins(REG_ERR, 32'h1 << bit_index, accepted, resp, answered);
      read_now(REG_ERR, 0, 32'h7ff, "ERR_STATUS right after its clear");
      if (irq_seen(r_cycle) != 1'b0) tb_fail({"irq high after ERR_STATUS was cleared, ", irq_trace(taken, r_cycle)});
    end

    // a clear before, with and after the stray beat
    offsets = '{-4, -3, -2, -1, 0, 1, 2, 3, 4, 0, 1, -1};
    foreach (offsets[n]) begin
      longint unsigned at;
      longint unsigned taken;
      longint unsigned accepted;
      longint unsigned answered;
      longint unsigned read_at;
      dj_axil_resp_e resp;
      logic [31:0] data;
      int offset;
      at = vif.cycle + 5;
      fork
        begin
          wait_until(at);
          write_pins(REG_ERR, 32'h1 << bit_index, accepted, resp, answered);
        end
        stray_at(llr, at + longint'(offsets[n]), taken);
      join

      // the bit is read once the event has surely reached it
      wait_until(taken + 8);
      read_pins(REG_ERR, data, read_at);
      offset = int'(taken - accepted);
      hit($sformatf("%s stray beat at offset %0d from the clear", source, offset));
      $display("EDGE %s stray beat at offset %0d from the clear (response at %0d): bit %0d", source,
               offset, int'(answered - accepted), data[bit_index]);
      if (seen.exists(offset) && seen[offset] != data[bit_index]) begin
        tb_fail($sformatf("%s stray beat at offset %0d from the clear gave bit %0d once and %0d once",
                          source, offset, seen[offset], data[bit_index]));
      end
      seen[offset] = data[bit_index];
      response[offset] = int'(answered - accepted);
      if (irq_seen(r_cycle) != data[bit_index]) begin
        tb_fail($sformatf("ERR_STATUS 0x%03x read after a clear at cycle %0d and a stray beat at %0d, %s",
                          data, accepted, taken, irq_trace(accepted - 4, r_cycle)));
      end
      write_pins(REG_ERR, 32'h1 << bit_index, accepted, resp, answered);
      read_now(REG_ERR, 0, 32'h7ff, "ERR_STATUS after the last clear");
    end
    need($sformatf("%s read in the cycle after a stray beat", source),
         "ERR_STATUS read right after a stray beat");
    need($sformatf("%s stray beat at offset 0 from the clear", source),
         "stray beat in the cycle of the clear");
    need($sformatf("%s stray beat at offset -1 from the clear", source),
         "stray beat in the cycle before the clear");
  endtask

  // The clear takes effect in one cycle from its acceptance to its response, and the bit stays
  // set for an event in that cycle or later. So a beat from the response on is kept, and for each
  // source the bit switches from cleared to kept at one offset. The cycle in which a stray beat
  // reaches ERR_STATUS is not specified, so the offsets of the two sources are printed only.
  task automatic check_sweep(string source, ref bit seen[int], ref int response[int]);
    int first_kept;
    first_kept = 99;
    foreach (seen[offset]) begin
      if (offset >= response[offset] && !seen[offset]) begin
        tb_fail($sformatf("%s stray beat at offset %0d from the clear, at or after its response, was lost",
                          source, offset));
      end
      if (seen[offset] && offset < first_kept) first_kept = offset;
    end
    foreach (seen[offset]) begin
      if (offset > first_kept && !seen[offset]) begin
        tb_fail($sformatf("%s stray beats: offset %0d kept and offset %0d cleared", source, first_kept,
                          offset));
      end
    end
    $display("EDGE %s stray beats from offset %0d on survive the clear", source, first_kept);
  endtask

  task automatic t_err();
    bit enc_seen[int];
    bit llr_seen[int];
    int enc_response[int];
    int llr_response[int];
    dj_job job;
    env.load_code(0, env.smallest_case());
    host.write_expect(REG_IRQ_EN, 32'h408, RESP_OKAY, "IRQ_EN");
    take_port();
    stray_sweep(0, enc_seen, enc_response);
    give_port();

    // the LLR stream takes beats only with a descriptor queued
    env.push(env.desc(0, 2, 0, 1, 0), job);
    take_port();
    stray_sweep(1, llr_seen, llr_response);
    give_port();
    env.send(env.encoded_frame(0, 6.0));
    env.wait_done();

    check_sweep("encoder", enc_seen, enc_response);
    check_sweep("LLR", llr_seen, llr_response);
    host.write_expect(REG_IRQ_EN, 0, RESP_OKAY, "IRQ_EN");
  endtask

  // decoder bank release at the last beat against TAB_STATUS reads, shadow writes and commits
  task automatic commit_pins(int slot, output longint unsigned accepted,
                             output longint unsigned answered);
    bit error;
    dj_axil_resp_e resp;
    error = env.model.commit(slot);
    write_pins(REG_TAB_COMMIT, slot, accepted, resp, answered);
    if (resp != (error ? RESP_SLVERR : RESP_OKAY)) begin
      tb_fail($sformatf("commit of slot %0d at cycle %0d: %s, the model says %s", slot, accepted,
                        resp.name(), error ? "refused" : "accepted"));
    end
    if (!error) begin
      env.active_bank[slot] = 1 - env.active_bank[slot];
      sb.active_code[slot] = env.bank_info[slot][env.active_bank[slot]];
    end
  endtask

  function logic [31:0] tab_status(int slot, bit busy);
    return 32'({busy, 1'(env.active_bank[slot]), 1'b1}) << (4 * slot);
  endfunction

  task automatic t_bank();
    string kinds[$];
    int offsets[$];
    int latency;
    tab_word_t word;
    env.load_code(0, env.smallest_case());
    env.load_code(0, env.smallest_case());
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;
    word.region = 0;
    word.index = 4;
    word.data = 0;
    kinds = '{"status", "status", "status", "write", "write", "write", "write", "commit",
              "commit", "commit", "commit", "commit", "commit"};
    offsets = '{1, 2, 3, -1, 0, 1, 2, -2, -1, 0, 1, 2, 3};
    latency = -1;
    foreach (kinds[n]) begin
      int refused;
      bit accepted_commit;
      longint unsigned t;
      longint unsigned accepted;
      longint unsigned answered;
      dj_axil_resp_e resp;
      dj_axil_resp_e wanted;
      logic [31:0] data;
      bit error;
      int old_bank;

      // a job on the active bank held at the output, then a commit that leaves it the shadow
      held_job(0, 0, "job on the old bank");
      old_bank = env.active_bank[0];
      env.write_image(0, env.smallest_case(), (n % 2 == 1) ? "k_split=5" : "", refused, 1);
      if (refused != 0) tb_fail("parameter writes to the free shadow refused");
      env.commit(0, accepted_commit);
      if (!accepted_commit) tb_fail("commit of the free shadow refused");
      if (latency < 0) latency = int'(b_rise_cycle - ((aw_cycle > w_cycle) ? aw_cycle : w_cycle));
      env.expect_tab_status(0, 1, "commit while a job holds the old bank");
      host.write_expect(REG_TAB_ADDR, {13'b0, 3'd0, 1'b0, 3'd0, 12'd4}, RESP_OKAY, "TAB_ADDR");
      take_port();
      t = vif.cycle + 4 + longint'(latency);
      case (kinds[n])
        "status": begin
          fork
            release_at(t);
            begin
              wait_until(t + longint'(offsets[n]));
              read_pins(REG_TAB_STATUS, data, accepted);
            end
          join
          check_last_beat(t, "job on the old bank");
          hit($sformatf("TAB_STATUS read at offset %0d from the release", int'(accepted - t)));
          if (data[2] != (accepted <= t + 1)) begin
            tb_fail($sformatf("TAB_STATUS 0x%08x read at cycle %0d, last job on the shadow left at %0d",
                              data, accepted, t));
          end
        end
        "write": begin
          fork
            release_at(t);
            begin
              wait_until(t + longint'(offsets[n]));

              // The model is asked after the sink has taken the beats of the write's cycle,
              // because a write taken in the cycle of the last beat finds the bank free.
              fork
                begin
                  @(negedge vif.clk);
                  #1;
                  error = env.model.tab(0, word);
                end
              join_none
              write_pins(REG_TAB_DATA, word.data, accepted, resp, answered);
            end
          join
          check_last_beat(t, "job on the old bank");
          if (accepted != t + longint'(offsets[n])) tb_fail("shadow write not accepted in the cycle offered");
          hit($sformatf("shadow write at offset %0d from the release", int'(accepted - t)));
          if (error != (accepted < t)) begin
            tb_fail($sformatf({"model answer to a TAB_DATA write accepted at cycle %0d, last job on ",
                               "the bank at %0d"}, accepted, t));
          end
          wanted = error ? RESP_SLVERR : RESP_OKAY;
          if (resp != wanted) begin
            tb_fail($sformatf({"TAB_DATA write to the shadow accepted at cycle %0d, last job on it ",
                               "left at %0d: %s, expected %s"}, accepted, t, resp.name(),
                              wanted.name()));
          end
        end
        default: begin
          fork
            release_at(t);
            begin
              wait_until(t + longint'(offsets[n]) - longint'(latency));
              commit_pins(0, accepted, answered);
            end
          join
          hit($sformatf("commit response at offset %0d from the release", int'(b_rise_cycle - t)));
          read_now(REG_TAB_STATUS, tab_status(0, 0), 32'h7,
                   $sformatf("TAB_STATUS right after a commit answered %0d cycles from the release",
                             int'(b_rise_cycle - t)));
          check_last_beat(t, "job on the old bank");
          if (env.active_bank[0] != old_bank) tb_fail("second commit did not restore the old bank");

          // a job on the restored bank, and the other bank free for writes
          give_port();
          env.sink.allowed_jobs = 0;
          held_job(0, 0, "job on the restored bank");
          env.expect_tab_status(0, 0, "job on the restored active bank");
          take_port();
          error = env.model.tab(0, word);
          write_pins(REG_TAB_DATA, word.data, accepted, resp, answered);
          if (error || resp != RESP_OKAY) begin
            tb_fail($sformatf("write to the free shadow after the second commit: %s, the model says %s",
                              resp.name(), error ? "refused" : "accepted"));
          end
          give_port();
          env.write_image(0, env.smallest_case(), "", refused, 1);
          if (refused != 0) tb_fail("parameter writes to the free shadow refused");
          env.commit(0, accepted_commit);
          env.expect_tab_status(0, 1, "commit with a job on the restored bank");
          env.sink.allowed_jobs = 1;
          env.wait_outputs(sb.pushed);
          env.wait_cycles(2);
          env.expect_tab_status(0, 0, "the job on the restored bank left");
          take_port();
        end
      endcase
      give_port();
      env.wait_outputs(sb.pushed);
    end
    need("commit response at offset 0 from the release", "commit answered in the cycle of the release");
    need("TAB_STATUS read at offset 1 from the release", "TAB_STATUS read right after the release");
    need("TAB_STATUS read at offset 2 from the release", "TAB_STATUS read two cycles after the release");
    need("shadow write at offset 0 from the release", "shadow write in the cycle of the release");
    need("shadow write at offset 1 from the release", "shadow write right after the release");

    // a refused commit and its error bit at the next read
    begin
      int refused;
      longint unsigned accepted;
      longint unsigned answered;
      env.write_image(0, env.smallest_case(), "z=1", refused, 1);
      take_port();
      commit_pins(0, accepted, answered);
      read_now(REG_ERR, 32'h20, 32'h20, "ERR_STATUS right after a refused commit");
      read_now(REG_TAB_STATUS, tab_status(0, 0), 32'h7, "TAB_STATUS right after a refused commit");
      give_port();
    end
    env.sink.set_mode(SINK_ALWAYS);
    env.job_with_frame(env.desc(0), env.encoded_frame(0, 6.0));
    env.wait_done();
  endtask

  // statistics reads right after a job leaves, back to back and against writes in one cycle
  task automatic stat_burst(logic [AXIL_ADDR_W-1:0] addrs[$], logic [31:0] wanted[$],
                            bit gaps, string what);
    int issued;
    int answered;
    issued = 0;
    answered = 0;
    vif.axil_req.ar.addr = addrs[0];
    vif.axil_req.ar.prot = 3'b000;
    vif.axil_req.ar_valid = 1;
    vif.axil_req.r_ready = 1;
    for (int count = 0; answered < addrs.size(); count++) begin
      bit ar_now;
      @(negedge vif.clk);
      ar_now = vif.axil_req.ar_valid && vif.axil_rsp.ar_ready;
      if (vif.axil_rsp.r_valid) begin
        if (answered >= issued) tb_fail({what, ": R valid with no read outstanding"});
        if (vif.axil_rsp.r_resp != RESP_OKAY || vif.axil_rsp.r_data !== wanted[answered]) begin
          tb_fail($sformatf("%s: read %0d of 0x%03x gave 0x%08x %s, expected 0x%08x", what,
                            answered, addrs[answered], vif.axil_rsp.r_data,
                            vif.axil_rsp.r_resp.name(), wanted[answered]));
        end
        answered++;
      end
      next_cycle();
      if (ar_now) begin
        issued++;
        if (issued < addrs.size()) vif.axil_req.ar.addr = addrs[issued];
        vif.axil_req.ar_valid = issued < addrs.size() && (!gaps || chance(60));
      end else if (!vif.axil_req.ar_valid && issued < addrs.size()) begin
        vif.axil_req.ar_valid = chance(60);
      end
      if (count > 10000) tb_fail({what, ": reads not answered"});
    end
    vif.axil_req.ar_valid = 0;
    vif.axil_req.r_ready = 0;
    host.accesses += addrs.size();
  endtask

  task automatic all_registers(ref logic [AXIL_ADDR_W-1:0] addrs[$], ref logic [31:0] wanted[$]);
    logic [31:0] build;
    addrs.delete();
    wanted.delete();
    build = {8'h0, 4'(env.cfg.codes), 4'(env.cfg.hd_bufs), 4'(env.cfg.msg_w), 4'(env.cfg.parts),
             8'(env.cfg.lanes)};
    addrs = '{REG_STAT_FRAMES, REG_ID, REG_STAT_FAILS, REG_STAT_REJECTS, REG_BUILD,
              REG_STAT_CORRECTED, REG_ITER_LIMIT, REG_Q_STATUS};
    wanted = '{sb.decoded, SPEC_ID, sb.fails, sb.rejects, build, 32'(sb.corrected),
               32'(host.iter_limit), 0};
    for (int n = 0; n < 32; n++) begin
      addrs.push_back(REG_STAT_HIST + 12'(4 * n));
      wanted.push_back(sb.hist[n]);
      if (n % 8 == 3) begin
        addrs.push_back(REG_ID);
        wanted.push_back(SPEC_ID);
      end
    end
  endtask

  task automatic t_stats();
    logic [AXIL_ADDR_W-1:0] addrs[$];
    logic [31:0] wanted[$];
    logic [AXIL_ADDR_W-1:0] kinds[$];
    env.load_code(0, env.smallest_case());
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;

    // A counter read in the cycle after a job's last beat is printed only, because the cycle in
    // which a frame is counted is not specified. Once a read shows the job's completion entry,
    // the next read of the counter must include the job.
    kinds = '{REG_STAT_FRAMES, REG_STAT_HIST, REG_STAT_CORRECTED, REG_STAT_FAILS, REG_STAT_REJECTS,
              REG_STAT_FRAMES, REG_STAT_HIST, REG_STAT_REJECTS};
    foreach (kinds[n]) begin
      longint unsigned t;
      longint unsigned accepted;
      logic [31:0] data;
      logic [31:0] early;
      logic [31:0] expected;
      logic [AXIL_ADDR_W-1:0] addr;
      dj_cpl_t user;
      bit reject;
      reject = kinds[n] == REG_STAT_REJECTS;
      if (reject) begin
        dj_job job;
        env.push(env.desc(6, 2, 0, 1, 1), job);
        env.send(env.random_frame(64, 20));
        wait_held("reject job");
      end else begin
        held_job(0, 1, "job counted in the statistics", (n % 2 == 1) ? 8 : 3, n == 2 || n == 3);
      end
      user = head_user();
      addr = (kinds[n] == REG_STAT_HIST) ? REG_STAT_HIST + 12'(4 * user.iters) : kinds[n];
      take_port();
      t = vif.cycle + 3;
      release_at(t);
      wait_until(t + 1);
      read_pins(addr, early, accepted);
      check_last_beat(t, "job counted in the statistics");
      cq_count(1, "Q_STATUS right after the job's last beat");
      read_pins(addr, data, accepted);
      case (kinds[n])
        REG_STAT_FRAMES: expected = sb.decoded;
        REG_STAT_FAILS: expected = sb.fails;
        REG_STAT_REJECTS: expected = sb.rejects;
        REG_STAT_CORRECTED: expected = 32'(sb.corrected);
        default: expected = sb.hist[user.iters];
      endcase
      $display("EDGE read of 0x%03x in the cycle after the last beat: %0d, %0d after the completion read",
               addr, early, data);
      hit($sformatf("statistics read at offset %0d from the last beat", int'(accepted - t)));
      if (data != expected) begin
        tb_fail($sformatf("read of 0x%03x at cycle %0d after the last beat at %0d and the completion read: %0d, expected %0d",
                          addr, accepted, t, data, expected));
      end
      pop_checked("completion of the counted job");
      give_port();
    end
    if (sb.fails == 0 || sb.corrected == 0) begin
      tb_fail($sformatf("statistics reads ran with %0d fails and %0d flips counted", sb.fails,
                        sb.corrected));
    end

    // back-to-back reads, each answered with its own register
    take_port();
    all_registers(addrs, wanted);
    stat_burst(addrs, wanted, 0, "back-to-back reads");
    stat_burst(addrs, wanted, 1, "reads with gaps");

    // a read offered with a write, before it and after it
    for (int offset = -1; offset <= 2; offset++) begin
      longint unsigned write_accepted;
      longint unsigned write_answered;
      longint unsigned read_accepted;
      dj_axil_resp_e resp;
      logic [31:0] data;
      logic [31:0] old_limit;
      int new_limit;
      longint unsigned at;
      old_limit = 32'(host.iter_limit);
      new_limit = (host.iter_limit % 30) + 1;
      if (env.model.limit(new_limit)) tb_fail("model refused a nonzero ITER_LIMIT");
      at = vif.cycle + 3;
      overlap = 1;
      fork
        begin
          wait_until(at);
          write_pins(REG_ITER_LIMIT, 32'(new_limit), write_accepted, resp, write_answered);
        end
        begin
          wait_until(at + longint'(offset));
          read_pins(REG_ITER_LIMIT, data, read_accepted);
        end
      join
      overlap = 0;
      host.iter_limit = new_limit;
      hit($sformatf("ITER_LIMIT read at offset %0d from its write", int'(read_accepted - write_accepted)));
      if (read_accepted <= write_accepted && data != old_limit) begin
        tb_fail($sformatf("ITER_LIMIT read at cycle %0d, write of %0d accepted at %0d: %0d, expected %0d",
                          read_accepted, new_limit, write_accepted, data, old_limit));
      end
      if (read_accepted > write_answered && data != 32'(new_limit)) begin
        tb_fail($sformatf("ITER_LIMIT read at cycle %0d after the write response at %0d: %0d",
                          read_accepted, write_answered, data));
      end
    end
    need("ITER_LIMIT read at offset 0 from its write", "ITER_LIMIT read and write in one cycle");

    for (int offset = 0; offset <= 1; offset++) begin
      longint unsigned write_accepted;
      longint unsigned write_answered;
      longint unsigned read_accepted;
      dj_axil_resp_e resp;
      logic [31:0] data;
      longint unsigned at;
      at = vif.cycle + 3;
      overlap = 1;
      fork
        begin
          wait_until(at);
          write_pins(REG_CTRL, 1, write_accepted, resp, write_answered);
        end
        begin
          wait_until(at + longint'(offset));
          read_pins(REG_STAT_FRAMES, data, read_accepted);
        end
      join
      overlap = 0;
      hit($sformatf("STAT_FRAMES read at offset %0d from a clear", int'(read_accepted - write_accepted)));
      if (read_accepted <= write_accepted && data != sb.decoded) begin
        tb_fail($sformatf("STAT_FRAMES read at cycle %0d, clear accepted at %0d: %0d, expected %0d",
                          read_accepted, write_accepted, data, sb.decoded));
      end
      if (read_accepted > write_answered && data != 0) begin
        tb_fail($sformatf("STAT_FRAMES read at cycle %0d after the clear response at %0d: %0d",
                          read_accepted, write_answered, data));
      end
      sb.clear_stats();
      all_registers(addrs, wanted);
      stat_burst(addrs, wanted, 0, "reads right after the clear");
      if (offset == 0) begin
        give_port();
        env.sink.allowed_jobs = 0;
        held_job(0, 0, "job counted after the clear", 3);
        env.sink.allowed_jobs = 1;
        env.wait_outputs(sb.pushed);
        take_port();
      end
    end
    need("STAT_FRAMES read at offset 0 from a clear", "statistics read in the cycle of a clear");
    give_port();
    env.sink.set_mode(SINK_ALWAYS);
    env.wait_done();
  endtask
endclass
