// a decodable job or an encoder codeword that holds one bank
class dj_soak_hold;
  int slot;
  int bank;
  dj_job job;
  dj_enc_word word;
  longint freed_at = -1;
endclass

// an encoder codeword as the soak sent it
class dj_soak_word;
  dj_enc_word word;
  longint unsigned sent_cycle;
  int commits;
  bit wrong_intended;
  bit held;
endclass

// a frame or codeword that may raise an ERR_STATUS bit
class dj_soak_event;
  dj_job job;
  dj_soak_word word;
  longint unsigned lo;
endclass

typedef enum int {
  HOOK_NONE,
  HOOK_TAB,
  HOOK_COMMIT,
  HOOK_LIMIT
} dj_soak_hook_e;

class dj_soak_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  dj_enc_env enc;
  dj_tab_tests tab;
  virtual dj_tb_if vif;

  int dec_slots[$] = '{0, 1, 2, 3, 6};
  int enc_slots[$] = '{4, 5};
  int bad_slot = 7;
  string cases[$];
  dj_tab_code base_code[string];

  longint unsigned stop_cycle;
  int unsigned threads_running;
  bit pause_pushes;
  bit enc_quiet;

  // bank view: image per bank, null when never written, and a word that spoils the shadow
  dj_tab_code image[8][2];
  bit valid[8];
  int commits_of[8];
  bit shadow_spoiled[8];
  tab_word_t spoil_word[8];
  logic [31:0] tab_addr;
  semaphore tab_lock;
  bit claimed[8];

  // holders and the cycle of every job's last output beat
  dj_soak_hold holds[$];
  dj_soak_word words[$];
  longint job_release[int unsigned];
  longint unsigned out_cycle[$];
  int unsigned finished_seen;
  int enc_z_max;
  int enc_slack = 6;

  // ERR_STATUS bits raised by host accesses since the last clear, and stream events
  bit host_err[11];
  dj_soak_event events[$];
  longint unsigned clear_accepted;
  longint unsigned clear_answered;

  // what the run reached
  int unsigned pushes;
  int unsigned reject_pushes;
  int unsigned wrong_frames;
  int unsigned enc_sent;
  int unsigned enc_wrong;
  int unsigned enc_dropped_sent;
  int unsigned enc_strays;
  int unsigned loads;
  int unsigned variants;
  int unsigned commits_ok;
  int unsigned commits_bound;
  int unsigned commits_refused;
  int unsigned second_commits;
  int unsigned probes;
  int unsigned probes_refused;
  int unsigned range_writes;
  int unsigned limit_writes;
  int unsigned reads;
  int unsigned status_busy_seen;
  int unsigned waits_checked;
  longint unsigned wait_longest;
  longint unsigned wait_total;
  int unsigned load_words;
  longint unsigned load_cycles;
  int unsigned err_clears;

  function new(dj_env env_in, dj_enc_tests enc_tests);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    enc = enc_tests.enc;
    vif = env_in.vif;
    tab = new(env_in, enc_tests);
    tab_lock = new(1);
  endfunction

  static task automatic start(dj_env env_in, dj_enc_tests enc_tests, string name);
    dj_soak_tests tests;
    tests = new(env_in, enc_tests);
    if (name != "soak") tb_fail({"unknown test ", name});
    tests.t_soak();
  endtask

  function bit is_enc_slot(int slot);
    foreach (enc_slots[n]) if (enc_slots[n] == slot) return 1;
    return 0;
  endfunction

  // host port

  // B is always ready. The model hears a table write at the rising edge after its AW and W are
  // both taken, and a commit at the falling edge of its first BVALID cycle. A last output beat
  // in the acceptance cycle has then been reported, and a start beat in the BVALID cycle binds
  // after the commit, as the specification orders them.
  task automatic write_reg(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, dj_soak_hook_e hook,
                           int slot, tab_word_t word, output dj_axil_resp_e resp,
                           output bit model_err, output longint unsigned accepted,
                           output longint unsigned answered);
    int aw_delay;
    int w_delay;
    int count;
    bit aw_done;
    bit w_done;
    bit b_done;
    bit heard;
    longint unsigned aw_at;
    longint unsigned w_at;
    host.lock.get(1);
    host.busy = 1;
    aw_delay = int'(urange(0, 2));
    w_delay = int'(urange(0, 2));
    aw_done = 0;
    w_done = 0;
    b_done = 0;
    model_err = 0;
    heard = hook == HOOK_NONE;
    if (hook == HOOK_LIMIT) begin
      model_err = env.model.limit(int'(data));
      heard = 1;
    end
    vif.axil_req.aw.addr = addr;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = data;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.b_ready = 1;
    count = 0;
    while (!b_done || !heard) begin
      vif.axil_req.aw_valid = !aw_done && count >= aw_delay;
      vif.axil_req.w_valid = !w_done && count >= w_delay;
      vif.axil_req.b_ready = !b_done;
      @(negedge vif.clk);
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid && !b_done) begin
        if (!(aw_done && w_done)) tb_fail($sformatf("AXI B valid before AW and W, address 0x%03x", addr));
        b_done = 1;
        resp = vif.axil_rsp.b_resp;
        answered = vif.cycle;
        if (hook == HOOK_COMMIT) begin
          model_err = env.model.commit(slot);
          heard = 1;
          commit_applied(slot, model_err);
        end
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) begin
        aw_done = 1;
        aw_at = vif.cycle;
      end
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) begin
        w_done = 1;
        w_at = vif.cycle;
      end
      @(posedge vif.clk);
      #1;
      count++;
      if (hook == HOOK_TAB && !heard && aw_done && w_done) begin
        model_err = env.model.tab(slot, word);
        heard = 1;
      end
      if (count > 2000) tb_fail($sformatf("AXI write to 0x%03x got no response", addr));
    end
    host.idle_outputs();
    host.accesses++;
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    accepted = (aw_at > w_at) ? aw_at : w_at;
    if (addr == REG_ITER_LIMIT && resp == RESP_OKAY) host.iter_limit = int'(data[4:0]);
    if (addr == REG_TAB_ADDR) tab_addr = data & 32'h0007_7fff;
    if (addr == REG_TAB_DATA) tab_addr[11:0] = tab_addr[11:0] + 12'd1;
    if (hook != HOOK_NONE && resp != (model_err ? RESP_SLVERR : RESP_OKAY)) begin
      host.lock.put(1);
      tb_fail($sformatf("write 0x%08x to 0x%03x (slot %0d, AW and W at cycle %0d): %s, the model expects %s",
                        data, addr, slot, accepted, resp.name(), model_err ? "SLVERR" : "OKAY"));
    end
    if (model_err) begin
      case (hook)
        HOOK_TAB: host_err[4] = 1;
        HOOK_COMMIT: host_err[5] = 1;
        HOOK_LIMIT: host_err[9] = 1;
        default: ;
      endcase
    end
    host.lock.put(1);
  endtask

  task automatic write_ok(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, string what);
    dj_axil_resp_e resp;
    bit model_err;
    longint unsigned accepted;
    longint unsigned answered;
    tab_word_t none;
    write_reg(addr, data, HOOK_NONE, 0, none, resp, model_err, accepted, answered);
    if (resp != RESP_OKAY) tb_fail($sformatf("%s: write 0x%08x to 0x%03x got %s", what, data, addr, resp.name()));
  endtask

  task automatic read_reg(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          output longint unsigned ar_cycle, output longint unsigned r_cycle);
    int ar_delay;
    int count;
    bit ar_done;
    bit r_done;
    host.lock.get(1);
    host.busy = 1;
    ar_delay = int'(urange(0, 2));
    ar_done = 0;
    r_done = 0;
    count = 0;
    vif.axil_req.ar.addr = addr;
    vif.axil_req.ar.prot = 3'b000;
    while (!r_done) begin
      vif.axil_req.ar_valid = !ar_done && count >= ar_delay;
      vif.axil_req.r_ready = ar_done && chance(70);
      @(negedge vif.clk);
      if (vif.axil_rsp.b_valid) tb_fail("AXI B valid with no write outstanding");
      if (vif.axil_rsp.r_valid && !ar_done) tb_fail($sformatf("AXI R valid before AR, address 0x%03x", addr));
      if (vif.axil_req.ar_valid && vif.axil_rsp.ar_ready) begin
        ar_done = 1;
        ar_cycle = vif.cycle;
      end
      if (vif.axil_req.r_ready && vif.axil_rsp.r_valid) begin
        r_done = 1;
        data = vif.axil_rsp.r_data;
        r_cycle = vif.cycle;
        if (vif.axil_rsp.r_resp != RESP_OKAY) begin
          tb_fail($sformatf("read of 0x%03x: %s", addr, vif.axil_rsp.r_resp.name()));
        end
      end
      @(posedge vif.clk);
      #1;
      count++;
      if (count > 2000) tb_fail($sformatf("AXI read of 0x%03x got no response", addr));
    end
    host.idle_outputs();
    host.accesses++;
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);
    reads++;
  endtask

  // bank bookkeeping

  function void commit_applied(int slot, bit refused);
    int shadow;
    shadow = 1 - env.active_bank[slot];
    if (refused) begin
      if (image[slot][shadow] != null && !shadow_spoiled[slot]) begin
        tb_fail($sformatf("model refused the commit of slot %0d with a complete valid shadow (%s)", slot,
                          image[slot][shadow].describe()));
      end
      commits_refused++;
      return;
    end
    if (image[slot][shadow] == null || shadow_spoiled[slot]) begin
      tb_fail($sformatf("model accepted the commit of slot %0d, whose shadow the testbench made invalid", slot));
    end
    refresh_holds();
    if (bank_held(slot, env.active_bank[slot], 64'(vif.cycle))) commits_bound++;
    env.active_bank[slot] = shadow;
    sb.active_code[slot] = env.bank_info[slot][shadow];
    valid[slot] = 1;
    commits_of[slot]++;
    commits_ok++;
  endfunction

  function void refresh_holds();
    while (finished_seen < sb.finished_q.size()) begin
      dj_job job;
      job = sb.finished_q[finished_seen];
      if (finished_seen + 1 < sb.finished_q.size()) begin
        tb_fail("two jobs left the decoded stream between two samples of the soak monitor");
      end
      job_release[job.index] = longint'(sb.last_output_cycle);
      out_cycle.push_back(sb.last_output_cycle);
      finished_seen++;
    end
    foreach (words[n]) begin
      dj_enc_word word;
      word = words[n].word;
      if (words[n].held || !word.bound) continue;
      words[n].held = 1;
      for (int bank = 0; bank < 2; bank++) begin
        if (env.bank_info[word.slot][bank] == word.code) begin
          dj_soak_hold hold;
          hold = new();
          hold.slot = word.slot;
          hold.bank = bank;
          hold.word = word;
          holds.push_back(hold);
        end
      end
      if (word.code.z > enc_z_max) enc_z_max = word.code.z;
      if (word.code.kb == 1) enc_slack = 16;
    end
    foreach (holds[n]) begin
      if (holds[n].freed_at >= 0) continue;
      if (holds[n].job != null && job_release.exists(holds[n].job.index)) begin
        holds[n].freed_at = job_release[holds[n].job.index];
      end
      if (holds[n].word != null && holds[n].word.out != null) begin
        holds[n].freed_at = longint'(holds[n].word.out.last_cycle);
      end
    end
  endfunction

  // busy as a TAB_STATUS read with its AR in the given cycle sees the bank
  function bit bank_held(int slot, int bank, longint at);
    foreach (holds[n]) begin
      if (holds[n].slot != slot || holds[n].bank != bank) continue;
      if (holds[n].freed_at < 0 || at <= holds[n].freed_at + 1) return 1;
    end
    return 0;
  endfunction

  function bit shadow_free(int slot);
    refresh_holds();
    foreach (holds[n]) begin
      if (holds[n].slot == slot && holds[n].bank == 1 - env.active_bank[slot] && holds[n].freed_at < 0) return 0;
    end
    return 1;
  endfunction

  function void prune();
    for (int n = holds.size() - 1; n >= 0; n--) begin
      if (holds[n].freed_at >= 0 && holds[n].freed_at + 20 < longint'(vif.cycle)) holds.delete(n);
    end
    for (int n = words.size() - 1; n >= 0; n--) begin
      if (words[n].word.last_cycle != 0 && words[n].word.last_cycle + 20 < clear_accepted
          && (words[n].held || !words[n].word.bound)) begin
        words.delete(n);
      end
    end
  endfunction

  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      #1;
      refresh_holds();
      if (vif.cycle % 256 == 0) prune();
    end
  endtask

  // codes

  function dj_tab_code base_of(string case_name);
    if (!base_code.exists(case_name)) base_code[case_name] = tab.image_of(case_name, "");
    return base_code[case_name];
  endfunction

  function string random_overrides(string case_name);
    dj_code_info info;
    int q;
    int n_short;
    int peel;
    info = base_of(case_name).info;
    peel = (info.z > 64) ? 2 : 4;
    q = chance(60) ? 0 : int'(urange(1, peel));
    n_short = chance(50) ? 0 : int'(urange(1, info.kb * (info.z - q) / 3));
    return $sformatf("n_short=%0d q=%0d llr_shift=%0d k_split=%0d k_full=%0d mode=%0d", n_short, q,
                     urange(0, 3), urange(1, 8), urange(1, 8), chance(30));
  endfunction

  function string random_case(bit encoder);
    int pick;
    pick = int'(urange(0, cases.size() - 1));
    // the long code only now and then, each frame costs the model about 20 ms
    if (cases[pick] == "c5256" && chance(encoder ? 60 : 50)) pick = int'(urange(0, cases.size() - 1));
    if (cases[pick] == "c5256" && chance(50)) pick = 0;
    return cases[pick];
  endfunction

  // a fresh info object per load, so that every bank holds its own
  function dj_code_info info_of(dj_tab_code code);
    dj_code_info info;
    dj_enc_table entry;
    info = new();
    info.case_name = code.case_name;
    info.overrides = code.overrides;
    info.from_image(code.words);
    entry = new();
    entry.from_image(code.words);
    enc.tables[{info.case_name, " ", info.overrides}] = entry;
    return info;
  endfunction

  // one table word through TAB_ADDR and TAB_DATA, the model's answer checked
  task automatic tab_word(int slot, tab_word_t word, string what, output bit refused);
    logic [31:0] location;
    dj_axil_resp_e resp;
    longint unsigned accepted;
    longint unsigned answered;
    location = {13'b0, 3'(slot), 1'b0, 3'(word.region), 12'(word.index)};
    tab_lock.get(1);
    if (tab_addr != location) write_ok(REG_TAB_ADDR, location, "TAB_ADDR");
    write_reg(REG_TAB_DATA, word.data, HOOK_TAB, slot, word, resp, refused, accepted, answered);
    tab_lock.put(1);
    if (word.region == 32'(TAB_GEN) || word.region == 32'(TAB_DENSE)) begin
      int bound;
      refresh_holds();
      bound = (enc_z_max + enc_slack > 18) ? enc_z_max + enc_slack : 18;
      if (answered - accepted > 64'(bound)) begin
        tb_fail($sformatf("%s: TAB_DATA slot %0d region %0d index %0d answered %0d cycles after AW and W, bound max(Z + %0d, 18) = %0d",
                          what, slot, word.region, word.index, answered - accepted, enc_slack, bound));
      end
      if (answered - accepted > wait_longest) wait_longest = answered - accepted;
      wait_total += answered - accepted;
      waits_checked++;
    end
  endtask

  // Every shift of the shape is written, because new parameters alone can bring a column out of
  // shortening.
  function bit word_needed(dj_tab_code code, tab_word_t word);
    if (word.region == 32'(TAB_SHIFT)) return word.index / 128 < 32'(code.info.mb) && word.index % 128 < 32'(code.info.nb);
    return tab.word_used(code, word);
  endfunction

  // The image into a free shadow, parameter words last. Generator and dense-row words that the
  // code does not read are left out to save host time, and model and block both keep what was
  // there.
  task automatic load(int slot, dj_tab_code code, bit params_only);
    int shadow;
    int waiting;
    bit quiet;
    longint unsigned start;
    tab_word_t order[$];
    shadow = 1 - env.active_bank[slot];
    foreach (code.words[w]) begin
      if (code.words[w].region != 32'(TAB_PARAM) && !params_only && word_needed(code, code.words[w])) begin
        order.push_back(code.words[w]);
      end
    end
    foreach (code.words[w]) if (code.words[w].region == 32'(TAB_PARAM)) order.push_back(code.words[w]);
    image[slot][shadow] = null;
    shadow_spoiled[slot] = 0;

    // Large loads hold new codewords back, because every generator and dense-row write waits
    // for a gap between codewords, and 1,000 of them under streaming take some 40,000 cycles.
    waiting = 0;
    foreach (order[w]) if (order[w].region == 32'(TAB_GEN) || order[w].region == 32'(TAB_DENSE)) waiting++;
    quiet = waiting > 64 || chance(50);
    start = vif.cycle;
    foreach (order[w]) begin
      bit refused;
      enc_quiet = quiet && (order[w].region == 32'(TAB_GEN) || order[w].region == 32'(TAB_DENSE));
      tab_word(slot, order[w], "load", refused);
      if (refused) begin
        tb_fail($sformatf("write %0d of %s into the free shadow of slot %0d refused", w, code.describe(), slot));
      end
    end
    enc_quiet = 0;
    load_words += order.size();
    load_cycles += vif.cycle - start;
    image[slot][shadow] = code;
    env.bank_info[slot][shadow] = info_of(code);
    hd_monitor.banks[slot][shadow] = env.bank_info[slot][shadow];
    if (params_only) variants++;
    else loads++;
  endtask

  task automatic commit(int slot, output bit refused);
    dj_axil_resp_e resp;
    longint unsigned accepted;
    longint unsigned answered;
    tab_word_t none;
    write_reg(REG_TAB_COMMIT, slot, HOOK_COMMIT, slot, none, resp, refused, accepted, answered);
  endtask

  // a parameter or list word that breaks one validation rule
  function tab_word_t invalid_word(dj_tab_code code);
    dj_code_info info;
    tab_word_t word;
    int rule;
    info = code.info;
    rule = int'(urange(0, 8));
    if (rule == 8 && info.nfix == 0) rule = 7;
    word = tab.param_word(code, (rule < 3) ? 0 : (rule < 5) ? 1 : (rule < 7) ? 2 : (rule == 7) ? 3 : 8 + int'(urange(0, info.nfix - 1)));
    case (rule)
      0: word.data[6:0] = chance(50) ? 7'd1 : 7'(env.cfg.lanes + 1);
      1: word.data[14:8] = chance(50) ? 7'(2 * env.cfg.parts - 1) : 7'd73;
      2: word.data[18:16] = chance(50) ? 3'd0 : 3'(info.nb < 7 ? info.nb : 7);
      3: word.data[3:0] = chance(50) ? 4'd0 : 4'(urange(9, 15));
      4: word.data[7:4] = chance(50) ? 4'd0 : 4'(urange(9, 15));
      5: word.data[22:16] = 7'(info.z);
      6: word.data[12:0] = 13'(info.kb * (info.z - info.q));
      7: word.data[3:0] = 4'(urange(9, 15));
      default: begin
        if (chance(50)) word.data[10:8] = 3'(info.mb);
        else word.data[6:0] = 7'(info.z);
      end
    endcase
    return word;
  endfunction

  task automatic wait_shadow_free(int slot, bit probing);
    for (int cycle = 0; !shadow_free(slot); cycle += 10) begin
      if (cycle > 100000) tb_fail($sformatf("shadow of slot %0d never freed", slot));
      if (probing && chance(30)) probe(slot, 1);
      else env.wait_cycles(10);
    end
  endtask

  // a new code or new parameters into the shadow, at times spoiled and refused first
  task automatic reload(int slot);
    dj_tab_code code;
    dj_tab_code shadow_image;
    bit params_only;
    bit refused;
    string case_name;
    wait_shadow_free(slot, 1);
    shadow_image = image[slot][1-env.active_bank[slot]];
    params_only = shadow_image != null && chance(65);
    if (params_only) case_name = shadow_image.case_name;
    else if (chance(valid[slot] ? 60 : 40)) case_name = env.smallest_case();
    else case_name = random_case(is_enc_slot(slot));
    code = tab.image_of(case_name, random_overrides(case_name));
    load(slot, code, params_only);
    if (chance(25)) begin
      tab_word_t bad;
      bad = invalid_word(code);
      shadow_spoiled[slot] = 1;
      spoil_word[slot] = tab.param_word(code, int'(bad.index));
      tab_word(slot, bad, "spoiled parameter", refused);
      if (refused) tb_fail($sformatf("spoiled parameter word of slot %0d refused", slot));
      if (chance(50)) env.wait_cycles(int'(urange(0, 200)));
      commit(slot, refused);
      if (!refused) tb_fail($sformatf("commit of slot %0d with word %0d = 0x%08x accepted", slot, bad.index, bad.data));
      tab_word(slot, spoil_word[slot], "repaired parameter", refused);
      if (refused) tb_fail($sformatf("repaired parameter word of slot %0d refused", slot));
      shadow_spoiled[slot] = 0;
    end
    if (chance(50)) env.wait_cycles(int'(urange(0, 100)));
    commit(slot, refused);
    if (refused) tb_fail($sformatf("commit of %s into slot %0d refused", code.describe(), slot));
    $display("SOAK cycle %0d slot %0d bank %0d now %s%s", vif.cycle, slot, env.active_bank[slot],
             code.describe(), params_only ? " (parameters only)" : "");
  endtask

  // words of the shadow written again with the data it holds, so that the bank keeps its
  // contents whether the write is taken or refused
  task automatic probe(int slot, int count);
    dj_tab_code code;
    code = image[slot][1-env.active_bank[slot]];
    if (code == null) return;
    for (int n = 0; n < count; n++) begin
      tab_word_t word;
      bit refused;
      word = code.words[urange(0, code.words.size() - 1)];
      if (shadow_spoiled[slot] && word.region == spoil_word[slot].region && word.index == spoil_word[slot].index) continue;
      tab_word(slot, word, "probe", refused);
      probes++;
      if (refused) probes_refused++;
      if (chance(50)) env.wait_cycles(int'(urange(0, 12)));
    end
  endtask

  // a commit while the old bank is bound, then at times a second one before it drains
  task automatic recommit(int slot);
    bit refused;
    bit expect_refused;
    bit was_bound;
    int shadow;
    shadow = 1 - env.active_bank[slot];
    expect_refused = image[slot][shadow] == null || shadow_spoiled[slot];
    commit(slot, refused);
    if (refused != expect_refused) tb_fail($sformatf("commit of slot %0d: refused %0d, expected %0d", slot, refused, expect_refused));
    if (refused) return;

    // the old bank is now the shadow, and while it is bound its words are refused
    refresh_holds();
    was_bound = bank_held(slot, 1 - env.active_bank[slot], 64'(vif.cycle));
    if (was_bound && chance(60)) probe(slot, int'(urange(1, 4)));
    if (chance(50)) begin
      env.wait_cycles(int'(urange(0, 40)));
      commit(slot, refused);
      if (refused) tb_fail($sformatf("second commit of slot %0d refused", slot));
      if (was_bound) second_commits++;
    end else if (chance(30)) begin
      probe(slot, int'(urange(1, 6)));
    end
  endtask

  task automatic out_of_range();
    tab_word_t word;
    bit refused;
    int slot;
    slot = int'(urange(0, 7));
    case (urange(0, 2))
      0: begin
        word.region = urange(4, 7);
        word.index = urange(0, 4095);
      end
      1: begin
        word.region = 32'(TAB_SHIFT);
        word.index = urange(0, 5) * 128 + urange(72, 127);
      end
      default: begin
        word.region = 32'(TAB_GEN);
        word.index = urange(env.cfg.lanes, 255) * 16 + urange(0, 13);
      end
    endcase
    word.data = tb_random();
    tab_word(slot, word, "out of range", refused);
    if (!refused) tb_fail($sformatf("model took the out-of-range write to region %0d index %0d", word.region, word.index));
    range_writes++;
  endtask

  task automatic limit_write();
    dj_axil_resp_e resp;
    bit refused;
    longint unsigned accepted;
    longint unsigned answered;
    tab_word_t none;
    int value;
    value = chance(15) ? 0 : int'(urange(1, 14));
    write_reg(REG_ITER_LIMIT, value, HOOK_LIMIT, 0, none, resp, refused, accepted, answered);
    limit_writes++;
  endtask

  // Slot 7 gets parameter words 0 to 2 only, so its commit is refused for word 3, which was
  // never written, and the slot never becomes valid.
  task automatic spoil_bad_slot();
    dj_tab_code code;
    bit refused;
    code = tab.image_of(env.smallest_case(), "");
    for (int index = 0; index < 3; index++) begin
      tab_word(bad_slot, tab.param_word(code, index), "parameter of slot 7", refused);
      if (refused) tb_fail("parameter write to slot 7 refused");
    end
    commit(bad_slot, refused);
    if (!refused) tb_fail("commit of slot 7 without word 3 accepted");
  endtask

  function int pick_slot();
    int slot;
    slot = chance(40) ? enc_slots[urange(0, enc_slots.size() - 1)] : dec_slots[urange(0, dec_slots.size() - 1)];
    foreach (dec_slots[n]) if (!valid[dec_slots[n]]) slot = dec_slots[n];
    foreach (enc_slots[n]) if (!valid[enc_slots[n]]) slot = enc_slots[n];
    return slot;
  endfunction

  // New codes go in one after the other, slots not yet loaded first. A full load takes
  // thousands of cycles, so the other table traffic runs beside it on the other slots.
  task automatic loader();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      int slot;
      slot = pick_slot();
      while (claimed[slot]) env.wait_cycles(1);
      claimed[slot] = 1;
      reload(slot);
      claimed[slot] = 0;
      env.wait_cycles(int'(urange(0, 400)));
    end
    threads_running--;
  endtask

  task automatic committer();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      int pick;
      int candidates[$];
      env.wait_cycles(int'(urange(50, 600)));
      if (vif.cycle >= stop_cycle) break;
      foreach (dec_slots[n]) if (valid[dec_slots[n]] && !claimed[dec_slots[n]]) candidates.push_back(dec_slots[n]);
      foreach (enc_slots[n]) if (valid[enc_slots[n]] && !claimed[enc_slots[n]]) candidates.push_back(enc_slots[n]);
      pick = int'(urange(0, 99));
      if (pick < 70 && candidates.size() == 0) pick = 70;
      if (pick < 70) begin
        int slot;
        slot = candidates[urange(0, candidates.size() - 1)];
        claimed[slot] = 1;
        if (pick < 45) recommit(slot);
        else probe(slot, int'(urange(1, 8)));
        claimed[slot] = 0;
      end else if (pick < 82) begin
        out_of_range();
      end else begin
        limit_write();
      end
    end
    threads_running--;
  endtask

  // decoder jobs

  function bit any_valid(int slots[$]);
    foreach (slots[n]) if (valid[slots[n]]) return 1;
    return 0;
  endfunction

  task automatic decoder_traffic();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      int depth;
      int slot;
      dj_job job;
      dj_frame frame;
      dj_code_info code;
      int kind;
      depth = int'(urange(2, 16));
      while ((sb.outstanding() >= depth || pause_pushes) && vif.cycle < stop_cycle) env.wait_cycles(1);
      if (vif.cycle >= stop_cycle) break;
      do slot = dec_slots[urange(0, dec_slots.size() - 1)]; while (!valid[slot]);

      // reject jobs, on the slot that never became valid or with mode 3
      if (chance(8)) begin
        if (chance(50)) slot = bad_slot;
        env.push(env.desc(slot, int'(urange(0, 12)), (slot == bad_slot) ? int'(urange(0, 3)) : 3, chance(50), chance(50)), job);
        if (!job.reject) tb_fail($sformatf("%s: the model decodes a job that must be rejected", job.name()));
        host_err[1] = 1;
        reject_pushes++;
        pushes++;
        env.send(env.random_frame(int'(urange(1, 200)), 30), chance(30) ? 20 : 0);
        continue;
      end

      env.push(env.desc(slot, chance(30) ? 0 : chance(7) ? int'(urange(13, 31)) : int'(urange(1, 12)),
                        int'(urange(0, 2)), chance(60), chance(50)), job);
      if (job.reject) tb_fail($sformatf("%s on slot %0d rejected by the model", job.name(), slot));
      pushes++;
      code = job.code;
      if (code != env.code_of(slot)) tb_fail("job not bound to the active bank");
      begin
        dj_soak_hold hold;
        hold = new();
        hold.slot = slot;
        hold.bank = env.active_bank[slot];
        hold.job = job;
        holds.push_back(hold);
      end

      // the frame right behind the push, so it is encoded on the bank the job is bound to
      kind = int'(urange(0, 99));
      if (kind < 20) frame = env.encoded_frame(slot, 0.0, 1);
      else if (kind < 75) frame = env.encoded_frame(slot, 2.0 + 0.5 * real'(urange(0, 12)));
      else if (kind < 83) frame = env.random_frame(code.t, int'(urange(1, 60)));
      else if (kind < 88) frame = env.constant_frame(code.t, 0);
      else begin
        frame = env.encoded_frame(slot, 3.0 + 0.5 * real'(urange(0, 8)));
        frame.beats = code.beats() + ((code.beats() > 1 && chance(50)) ? -1 : int'(urange(1, 2)));
        frame.kind = (frame.beats < code.beats()) ? "short codeword" : "long codeword";
        begin
          dj_soak_event event_entry;
          event_entry = new();
          event_entry.job = job;
          event_entry.lo = vif.cycle;
          events.push_back(event_entry);
        end
        wrong_frames++;
      end
      env.send(frame, chance(30) ? int'(urange(5, 30)) : 0);
      if (chance(30)) env.wait_cycles(int'(urange(0, 300)));
    end
    threads_running--;
  endtask

  // encoder codewords

  task automatic encoder_traffic();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      dj_soak_word entry;
      dj_enc_word word;
      int slot;
      int kind;
      while ((enc.driver.pending() >= 2 || enc_quiet) && vif.cycle < stop_cycle) env.wait_cycles(1);
      if (vif.cycle >= stop_cycle) break;
      if (!any_valid(enc_slots)) begin
        env.wait_cycles(50);
        continue;
      end
      do slot = enc_slots[urange(0, enc_slots.size() - 1)]; while (!valid[slot]);
      entry = new();
      kind = int'(urange(0, 99));
      if (kind < 3) begin
        word = enc.stray_word(int'(urange(1, 2)));
        enc_strays++;
      end else if (kind < 6) begin
        word = enc.make_word(bad_slot, 0, 0);
        enc_dropped_sent++;
      end else if (kind < 12) begin
        int beats;
        beats = (env.code_of(slot).kout + ENC_DATA_W - 1) / ENC_DATA_W;
        word = enc.make_word(slot, (beats > 1 && chance(50)) ? -1 : 1, 0);
        entry.wrong_intended = 1;
        enc_wrong++;
      end else begin
        word = enc.make_word(slot, 0, 0);
      end
      word.gap_percent = chance(40) ? int'(urange(5, 40)) : 0;
      entry.word = word;
      entry.sent_cycle = vif.cycle;
      entry.commits = commits_of[word.slot];
      words.push_back(entry);

      // a commit on its slot before its start beat can give even a normal codeword the wrong length
      begin
        dj_soak_event event_entry;
        event_entry = new();
        event_entry.word = entry;
        event_entry.lo = vif.cycle;
        events.push_back(event_entry);
      end
      enc.send(word);
      enc_sent++;
      if (chance(20)) env.wait_cycles(int'(urange(0, 200)));
    end
    threads_running--;
  endtask

  // backpressure on both output streams
  task automatic pressure();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      int pick;
      pick = int'(urange(0, 99));
      if (pick < 60) begin
        env.sink.set_mode(SINK_RANDOM);
        env.sink.ready_percent = int'(urange(20, 95));
      end else if (pick < 80) begin
        env.sink.hold_cycles = int'(urange(50, 600));
        env.sink.set_mode(SINK_LONG_HOLD);
      end else begin
        env.sink.set_mode(SINK_ALWAYS);
      end
      pick = int'(urange(0, 99));
      if (pick < 60) begin
        enc.monitor.mode = ENC_SINK_RANDOM;
        enc.monitor.ready_percent = int'(urange(20, 95));
      end else if (pick < 80) begin
        enc.monitor.hold_cycles = int'(urange(50, 400));
        enc.monitor.mode = ENC_SINK_HOLD;
      end else begin
        enc.monitor.mode = ENC_SINK_ALWAYS;
      end
      env.wait_cycles(int'(urange(500, 5000)));

      // A job that found the block idle is held to the latency bound with the stream always
      // ready, so the stream stays ready until every such job is out.
      if (env.sink.mode == SINK_ALWAYS) begin
        pause_pushes = 1;
        for (int cycle = 0; sb.outstanding() != 0 || env.driver.pending() != 0; cycle++) begin
          if (cycle > 100000) tb_fail("jobs not out with the decoded stream always ready");
          env.wait_cycles(1);
        end
        pause_pushes = 0;
      end
    end
    threads_running--;
  endtask

  // register reads

  // the statistics increment of one job for the register at addr
  function longint unsigned stat_step(logic [AXIL_ADDR_W-1:0] addr, logic [47:0] value);
    dj_cpl_t user;
    user = value;
    case (addr)
      REG_STAT_FRAMES: return 64'(!user.reject);
      REG_STAT_FAILS: return 64'(!user.reject && !user.pass);
      REG_STAT_REJECTS: return 64'(user.reject);
      REG_STAT_CORRECTED: return user.reject ? 0 : 64'(user.flips);
      default: return 64'(!user.reject && REG_STAT_HIST + 12'(4 * user.iters) == addr);
    endcase
  endfunction

  // counts of jobs out three cycles before the AR, and of every job whose frame is in
  task automatic check_stat(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, longint unsigned ar_cycle);
    longint unsigned low;
    longint unsigned high;
    refresh_holds();
    low = 0;
    high = 0;
    foreach (sb.finished_q[n]) begin
      longint unsigned step;
      step = stat_step(addr, sb.finished_q[n].seen_user);
      if (out_cycle[n] + 3 <= ar_cycle) low += step;
      high += step;
    end
    foreach (sb.expect_q[n]) high += stat_step(addr, sb.expect_q[n].user);
    if (64'(value) < low || 64'(value) > high) begin
      tb_fail($sformatf("read of 0x%03x with AR at cycle %0d: %0d, expected %0d to %0d", addr, ar_cycle, value, low, high));
    end
  endtask

  // bounds of the completion queue count at a read
  function void cq_bounds(longint unsigned ar_cycle, output int low, output int high);
    low = -int'(env.cq.popped);
    high = -int'(env.cq.popped);
    foreach (sb.finished_q[n]) begin
      if (!sb.finished_q[n].desc[11]) continue;
      if (out_cycle[n] + 3 <= ar_cycle) low++;
      high++;
    end
  endfunction

  // whether a stream event may have set, or must have set, its ERR_STATUS bit since the clear
  function void event_state(dj_soak_event entry, output int bit_index, output bit definite,
                            output longint hi);
    bit_index = -1;
    definite = 0;
    hi = -1;
    if (entry.job != null) begin
      dj_cpl_t user;
      bit_index = 2;
      if (!entry.job.paired) return;
      user = entry.job.user;
      if (!user.short_frame && !user.long_frame) begin
        bit_index = -1;
        return;
      end
      if (job_release.exists(entry.job.index)) begin
        definite = 1;
        hi = job_release[entry.job.index] + 3;
      end
      return;
    end
    if (entry.word.word.last_cycle == 0) begin
      if (!entry.word.word.start) bit_index = 10;
      else if (entry.word.word.slot == bad_slot) bit_index = 8;
      else if (entry.word.wrong_intended || commits_of[entry.word.word.slot] != entry.word.commits) bit_index = 7;
      return;
    end
    definite = 1;
    hi = longint'(entry.word.word.last_cycle) + 8;
    if (!entry.word.word.start) bit_index = 10;
    else if (entry.word.word.dropped) bit_index = 8;
    else if (entry.word.word.bound && entry.word.word.wrong_length) bit_index = 7;
  endfunction

  task automatic check_err(logic [31:0] value, longint unsigned ar_cycle, string what);
    bit possible[11];
    bit certain[11];
    foreach (events[n]) begin
      int bit_index;
      bit definite;
      longint hi;
      event_state(events[n], bit_index, definite, hi);
      if (bit_index < 0) continue;
      if (!definite || hi + 1 >= longint'(clear_accepted)) possible[bit_index] = 1;
      if (definite && events[n].lo > clear_answered + 1 && hi < longint'(ar_cycle)) certain[bit_index] = 1;
    end
    for (int b = 0; b < 11; b++) begin
      bit wanted_set;
      bit may_set;
      if (b == 2 || b == 7 || b == 8 || b == 10) begin
        wanted_set = certain[b];
        may_set = possible[b];
      end else begin
        wanted_set = host_err[b];
        may_set = host_err[b];
      end
      if (value[b] && !may_set) tb_fail($sformatf("%s bit %0d set at cycle %0d (0x%03x) with no event since the clear at cycle %0d",
                                                  what, b, ar_cycle, value[10:0], clear_answered));
      if (!value[b] && wanted_set) tb_fail($sformatf("%s bit %0d clear at cycle %0d (0x%03x) after its event",
                                                     what, b, ar_cycle, value[10:0]));
    end
  endtask

  task automatic read_random();
    logic [AXIL_ADDR_W-1:0] addr;
    logic [31:0] value;
    longint unsigned ar_cycle;
    longint unsigned r_cycle;
    int pick;
    pick = int'(urange(0, 13));
    case (pick)
      0: addr = REG_STATUS;
      1, 2: addr = REG_Q_STATUS;
      3, 4: addr = REG_ERR;
      5: addr = REG_IRQ_STATUS;
      6, 7: addr = REG_TAB_STATUS;
      8: addr = REG_TAB_ADDR;
      9: addr = REG_ITER_LIMIT;
      10: addr = REG_STAT_FRAMES + 12'(4 * urange(0, 3));
      11: addr = REG_STAT_HIST + 12'(4 * urange(0, 31));
      12: addr = REG_ID;
      default: addr = REG_BUILD;
    endcase
    read_reg(addr, value, ar_cycle, r_cycle);
    refresh_holds();
    case (addr)
      REG_STATUS: begin
        int in_block;
        if (value[31:1] != 0) tb_fail($sformatf("STATUS 0x%08x", value));
        in_block = int'(sb.pushed) - int'(finished_seen);
        foreach (out_cycle[n]) if (out_cycle[n] >= r_cycle) in_block++;
        if (value[0] && in_block > 0) begin
          tb_fail($sformatf("STATUS idle with AR at cycle %0d and R at %0d, %0d jobs pushed and not out",
                            ar_cycle, r_cycle, in_block));
        end
      end
      REG_Q_STATUS: begin
        int low;
        int high;
        int out_before;
        if (value[31:16] != 0) tb_fail($sformatf("Q_STATUS 0x%08x", value));
        cq_bounds(ar_cycle, low, high);
        if (int'(value[15:8]) < low || int'(value[15:8]) > high) begin
          tb_fail($sformatf("completion count %0d at cycle %0d, expected %0d to %0d", value[15:8], ar_cycle, low, high));
        end
        out_before = 0;
        foreach (out_cycle[n]) if (out_cycle[n] <= ar_cycle) out_before++;
        if (int'(value[7:0]) > int'(sb.pushed) - out_before || value[7:0] > 32) begin
          tb_fail($sformatf("submission count %0d at cycle %0d with %0d pushed and %0d out", value[7:0], ar_cycle, sb.pushed, out_before));
        end
      end
      REG_ERR: check_err(value, ar_cycle, "ERR_STATUS");
      REG_IRQ_STATUS: begin
        int low;
        int high;
        check_err(value, ar_cycle, "IRQ_STATUS");
        cq_bounds(ar_cycle, low, high);
        if ((value[16] && high == 0) || (!value[16] && low > 0) || value[31:17] != 0 || value[15:11] != 0) begin
          tb_fail($sformatf("IRQ_STATUS 0x%08x at cycle %0d, completion count %0d to %0d", value, ar_cycle, low, high));
        end
      end
      REG_TAB_STATUS: begin
        logic [31:0] wanted;
        wanted = 0;
        for (int slot = 0; slot < 8; slot++) begin
          wanted[4*slot] = valid[slot];
          wanted[4*slot+1] = 1'(env.active_bank[slot]);
          wanted[4*slot+2] = bank_held(slot, 1 - env.active_bank[slot], longint'(ar_cycle));
          if (wanted[4*slot+2]) status_busy_seen++;
        end
        if (value !== wanted) tb_fail($sformatf("TAB_STATUS 0x%08x with AR at cycle %0d, expected 0x%08x", value, ar_cycle, wanted));
      end
      REG_TAB_ADDR: if (value !== tab_addr) tb_fail($sformatf("TAB_ADDR 0x%08x, expected 0x%08x", value, tab_addr));
      REG_ITER_LIMIT: if (value !== 32'(host.iter_limit)) tb_fail($sformatf("ITER_LIMIT %0d, expected %0d", value, host.iter_limit));
      REG_ID: if (value !== SPEC_ID) tb_fail($sformatf("ID 0x%08x", value));
      REG_BUILD: begin
        logic [31:0] build;
        build = {8'h0, 4'(env.cfg.codes), 4'(env.cfg.hd_bufs), 4'(env.cfg.msg_w), 4'(env.cfg.parts), 8'(env.cfg.lanes)};
        if (value !== build) tb_fail($sformatf("BUILD 0x%08x, expected 0x%08x", value, build));
      end
      default: check_stat(addr, value, ar_cycle);
    endcase
  endtask

  task automatic clear_errors();
    dj_axil_resp_e resp;
    bit model_err;
    longint unsigned accepted;
    longint unsigned answered;
    tab_word_t none;
    write_reg(REG_ERR, 32'h7ff, HOOK_NONE, 0, none, resp, model_err, accepted, answered);
    if (resp != RESP_OKAY) tb_fail("ERR_STATUS clear not OKAY");
    foreach (host_err[b]) host_err[b] = 0;
    clear_accepted = accepted;
    clear_answered = answered;
    err_clears++;
    for (int n = events.size() - 1; n >= 0; n--) begin
      int bit_index;
      bit definite;
      longint hi;
      event_state(events[n], bit_index, definite, hi);
      if (definite && hi + 1 < longint'(clear_accepted)) events.delete(n);
      else if (bit_index < 0 && events[n].job != null && events[n].job.paired) events.delete(n);
    end
  endtask

  task automatic register_traffic();
    threads_running++;
    while (vif.cycle < stop_cycle) begin
      if (chance(8)) clear_errors();
      else read_random();
      env.wait_cycles(int'(urange(0, 60)));
    end
    threads_running--;
  endtask

  // the interrupt stays low, since IRQ_EN stays zero
  task automatic irq_watch();
    forever begin
      @(negedge vif.clk);
      if (vif.irq !== 1'b0) tb_fail($sformatf("irq high at cycle %0d with IRQ_EN zero", vif.cycle));
    end
  endtask

  task automatic t_soak();
    int length;
    bit refused;
    logic [31:0] value;
    longint unsigned ar_cycle;
    longint unsigned r_cycle;
    tab.bank_cases(cases);
    enc.start();
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    fork
      monitor();
      irq_watch();
    join_none

    length = int'(urange(50000, 90000));
    $display("SOAK seed %0d, %0d cycles of traffic", env.seed, length);
    stop_cycle = vif.cycle + 64'(length);

    // one slot of each kind first, the others load under traffic
    spoil_bad_slot();
    reload(dec_slots[0]);
    reload(enc_slots[0]);
    fork
      decoder_traffic();
      encoder_traffic();
      register_traffic();
      pressure();
      committer();
    join_none
    loader();

    // drain
    while (threads_running != 0) env.wait_cycles(1);
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 80;
    env.wait_done(200000, "soak drain");
    enc.wait_done(100000, "soak drain");
    env.cq.enabled = 0;
    env.wait_cycles(60);
    env.drain_cq();
    env.check_idle();
    env.check_stats();
    read_reg(REG_ERR, value, ar_cycle, r_cycle);
    check_err(value, ar_cycle, "ERR_STATUS after the drain");
    read_reg(REG_TAB_STATUS, value, ar_cycle, r_cycle);
    refresh_holds();
    for (int slot = 0; slot < 8; slot++) begin
      if (value[4*slot+2]) tb_fail($sformatf("slot %0d shadow busy after the drain (TAB_STATUS 0x%08x)", slot, value));
      if (value[4*slot] != valid[slot] || value[4*slot+1] != 1'(env.active_bank[slot])) begin
        tb_fail($sformatf("TAB_STATUS 0x%08x after the drain, slot %0d", value, slot));
      end
    end

    $display("SOAK jobs %0d (rejects %0d, wrong length %0d), encoder %0d sent, %0d out (wrong length %0d, slot 7 %0d, stray %0d)",
             pushes, reject_pushes, wrong_frames, enc_sent, enc.sb.outputs, enc_wrong, enc_dropped_sent, enc_strays);
    $display("SOAK loads %0d, parameter loads %0d, commits %0d (%0d with the old bank bound, %0d second before the drain), %0d refused",
             loads, variants, commits_ok, commits_bound, second_commits, commits_refused);
    $display("SOAK probes %0d (%0d refused), out of range %0d, ITER_LIMIT writes %0d, reads %0d (busy shadow seen %0d), ERR clears %0d",
             probes, probes_refused, range_writes, limit_writes, reads, status_busy_seen, err_clears);
    $display("SOAK %0d generator and dense-row writes answered at most %0d cycles after AW and W (%0d in all), encoder Z up to %0d",
             waits_checked, wait_longest, wait_total, enc_z_max);
    $display("SOAK loads wrote %0d words in %0d cycles", load_words, load_cycles);
    if (reject_pushes == 0 || wrong_frames == 0 || enc.sb.outputs == 0 || commits_bound == 0
        || commits_refused == 0 || probes_refused == 0 || probes == probes_refused) begin
      tb_fail("the soak missed a kind of traffic, see the SOAK lines");
    end
  endtask
endclass
