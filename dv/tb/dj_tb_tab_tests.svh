// one register write of a burst, with the response the model expects
class dj_reg_write;
  logic [AXIL_ADDR_W-1:0] addr;
  logic [31:0] data;
  dj_axil_resp_e wanted;
  int region = -1;
  string what;
endclass

// a code's table image as the build holds it
class dj_tab_code;
  string case_name;
  string overrides;
  dj_code_info info;
  tab_word_t words[$];

  function string describe();
    return info.describe();
  endfunction
endclass

class dj_tab_tests;
  dj_env env;
  dj_axil_host host;
  dj_enc_env enc;
  virtual dj_tb_if vif;

  // the running burst
  longint unsigned accept_cycles[$];
  int unsigned table_writes;
  int unsigned with_codeword;
  int unsigned with_stall;
  int unsigned with_idle_encoder;
  int unsigned with_job;

  // totals over the test
  int unsigned streamed_writes;
  int unsigned streamed_with_codeword;
  int unsigned stalled_writes;
  int unsigned idle_writes;
  int unsigned decoding_writes;
  int unsigned decoding_with_job;
  int unsigned races;
  longint unsigned race_gap_min = 64'hffff_ffff;
  longint unsigned race_gap_max;
  longint unsigned first_bind_max;

  // generator and dense-row write waits, checked while wait_z is set
  int wait_z;
  int wait_slack;
  longint unsigned wait_longest;
  int unsigned waits_checked;

  // tab_commit_bind, one entry per commit
  typedef struct {
    bit decoder;
    int delay;
    int taken;
    int response;
    bit bound_new;
  } bind_trial_t;
  bind_trial_t bind_trials[$];
  dj_reg_write bind_spoil[$];
  longint unsigned bind_cycle;

  // tab_written, the testbench view of TAB_STATUS
  bit slot_valid[8];
  bit shadow_busy[8];

  // tab_banks, the image each shadow gets next and the parameter words it must not get yet
  dj_tab_code bank_next[8];
  bit [15:0] bank_skip[8];
  int unsigned early_words;
  int unsigned refused_commits;
  int unsigned refused_writes;
  int unsigned follow_writes;
  dj_enc_word bank_enc_words[$];
  dj_code_info bank_enc_codes[$];

  bit feeding;
  bit feeder_running;
  bit traffic_on;
  bit traffic_running;
  int unsigned bound_at_commit;
  int unsigned pushed_at_commit;

  function new(dj_env env_in, dj_enc_tests enc_tests);
    env = env_in;
    host = env_in.host;
    enc = enc_tests.enc;
    vif = env_in.vif;
  endfunction

  task automatic run(string name);
    case (name)
      "tab_traffic_enc": t_enc();
      "tab_traffic_dec": t_dec();
      "tab_commit_bind": t_bind();
      "tab_written": t_written();
      "tab_banks": t_banks();
      default: tb_fail({"unknown test ", name});
    endcase
  endtask

  // Writes are offered back to back: the next AW and W go up in the cycle after the previous pair
  // was taken and B is always ready, so the spacing is set by the block alone. A word can be sent
  // to the encoder input right after a chosen write is answered.
  task automatic burst(dj_reg_write writes[$], dj_enc_word after_word = null, int after_index = -1);
    int issued;
    int answered;
    int waited;
    bit offering;
    bit aw_done;
    bit w_done;
    bit taken;
    bit answered_now;
    dj_axil_resp_e resp;
    longint unsigned taken_at[$];
    if (writes.size() == 0) return;
    host.lock.get(1);
    host.busy = 1;
    accept_cycles.delete();
    table_writes = 0;
    with_codeword = 0;
    with_stall = 0;
    with_idle_encoder = 0;
    with_job = 0;
    issued = 0;
    answered = 0;
    waited = 0;
    offering = 0;
    aw_done = 0;
    w_done = 0;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.b_ready = 1;
    while (answered < writes.size()) begin
      if (!offering && issued < writes.size()) begin
        offering = 1;
        aw_done = 0;
        w_done = 0;
        vif.axil_req.aw.addr = writes[issued].addr;
        vif.axil_req.w.data = writes[issued].data;
      end
      vif.axil_req.aw_valid = offering && !aw_done;
      vif.axil_req.w_valid = offering && !w_done;
      @(negedge vif.clk);
      answered_now = 0;
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
      if (vif.axil_rsp.b_valid) begin
        answered_now = answered == after_index;
        if (answered >= issued) begin
          tb_fail($sformatf("AXI B valid at cycle %0d with %0d writes taken and %0d answered",
                            vif.cycle, issued, answered));
        end
        resp = vif.axil_rsp.b_resp;
        if (resp != writes[answered].wanted) begin
          tb_fail($sformatf("write 0x%08x to 0x%03x (%s): %s, expected %s", writes[answered].data,
                            writes[answered].addr, writes[answered].what, resp.name(),
                            writes[answered].wanted.name()));
        end
        check_wait(writes[answered], vif.cycle - taken_at[answered]);
        answered++;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
      taken = offering && aw_done && w_done;
      if (taken) begin
        note_accept(writes[issued]);
        taken_at.push_back(vif.cycle);
      end
      @(posedge vif.clk);
      #1;
      waited++;
      if (after_word != null && answered_now) enc.send(after_word);
      if (taken) begin
        accept_cycles.push_back(vif.cycle);
        offering = 0;
        issued++;
        waited = 0;
      end
      if (waited > 2000) begin
        tb_fail($sformatf("write %0d of a burst (%s) not taken or answered after 2000 cycles",
                          answered, writes[answered].what));
      end
    end
    host.idle_outputs();
    host.accesses += writes.size();
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);
  endtask

  function void check_wait(dj_reg_write write, longint unsigned cycles);
    int bound;
    if (wait_z == 0 || write.addr != REG_TAB_DATA) return;
    if (write.region != int'(TAB_GEN) && write.region != int'(TAB_DENSE)) return;
    bound = (wait_z + wait_slack > 18) ? wait_z + wait_slack : 18;
    if (cycles > 64'(bound)) begin
      tb_fail($sformatf("%s answered %0d cycles after its AW and W, bound max(Z + %0d, 18) = %0d with Z = %0d",
                        write.what, cycles, wait_slack, bound, wait_z));
    end
    if (cycles > wait_longest) wait_longest = cycles;
    waits_checked++;
  endfunction

  // what the encoder and decoder were doing in the cycle a table word was taken
  function void note_accept(dj_reg_write write);
    if (write.addr != REG_TAB_DATA) return;
    table_writes++;
    if (enc.sb.in_flight() > 0) with_codeword++;
    if (vif.m_enc.tvalid && !vif.m_enc_ready && vif.s_enc.tvalid && !vif.s_enc_ready) with_stall++;
    if (enc.sb.in_flight() == 0 && enc.driver.pending() == 0 && !vif.s_enc.tvalid) with_idle_encoder++;
    if (env.sb.outstanding() > 0) with_job++;
  endfunction

  function dj_reg_write reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, string what,
                                  int region = -1);
    dj_reg_write write;
    write = new();
    write.addr = addr;
    write.data = data;
    write.wanted = RESP_OKAY;
    write.what = what;
    write.region = region;
    return write;
  endfunction

  // TAB_ADDR only where the index does not follow on; the model is told in write order
  function void add_words(ref dj_reg_write writes[$], input int slot, input tab_word_t words[$],
                          ref int next_region, ref int next_index);
    foreach (words[w]) begin
      if (int'(words[w].region) != next_region || int'(words[w].index) != next_index) begin
        writes.push_back(reg_write(REG_TAB_ADDR, {13'b0, 3'(slot), 1'b0, 3'(words[w].region),
                                                  12'(words[w].index)}, "TAB_ADDR"));
      end
      if (env.model.tab(slot, words[w])) begin
        tb_fail($sformatf("model refused a write to the free shadow of slot %0d, region %0d index %0d",
                          slot, words[w].region, words[w].index));
      end
      writes.push_back(reg_write(REG_TAB_DATA, words[w].data,
                                 $sformatf("TAB_DATA slot %0d region %0d index %0d", slot,
                                           words[w].region, words[w].index),
                                 int'(words[w].region)));
      next_region = int'(words[w].region);
      next_index = int'(words[w].index) + 1;
    end
  endfunction

  // chunks of one to max_chunk words back to back, with short random pauses between them
  task automatic write_chunks(int slot, tab_word_t words[$], int max_chunk, int max_pause,
                              output int unsigned taken, output int unsigned met_codeword,
                              output int unsigned met_stall, output int unsigned met_idle,
                              output int unsigned met_job);
    int next_region;
    int next_index;
    int position;
    next_region = -1;
    next_index = -1;
    position = 0;
    taken = 0;
    met_codeword = 0;
    met_stall = 0;
    met_idle = 0;
    met_job = 0;
    while (position < words.size()) begin
      dj_reg_write writes[$];
      tab_word_t chunk[$];
      int count;
      count = int'(urange(1, max_chunk));
      for (int n = 0; n < count && position < words.size(); n++) chunk.push_back(words[position++]);
      add_words(writes, slot, chunk, next_region, next_index);
      burst(writes);
      taken += table_writes;
      met_codeword += with_codeword;
      met_stall += with_stall;
      met_idle += with_idle_encoder;
      met_job += with_job;
      if (max_pause > 0 && chance(50)) env.wait_cycles(int'(urange(1, max_pause)));
    end
  endtask

  // random order in runs of one to four consecutive words, so that writes both follow a TAB_ADDR
  // and ride on the index increment
  function void shuffle_runs(ref tab_word_t words[$]);
    int starts[$];
    int order[$];
    tab_word_t shuffled[$];
    int position;
    position = 0;
    while (position < words.size()) begin
      int length;
      starts.push_back(position);
      length = int'(urange(1, 4));
      for (int n = 1; n < length && position + 1 < words.size(); n++) begin
        if (words[position+1].region != words[position].region
            || words[position+1].index != words[position].index + 1) begin
          break;
        end
        position++;
      end
      position++;
    end
    foreach (starts[n]) order.push_back(n);
    for (int n = order.size() - 1; n > 0; n--) begin
      int pick;
      int held;
      pick = int'(urange(0, n));
      held = order[n];
      order[n] = order[pick];
      order[pick] = held;
    end
    foreach (order[n]) begin
      int last;
      last = (order[n] + 1 < starts.size()) ? starts[order[n]+1] : words.size();
      for (int w = starts[order[n]]; w < last; w++) shuffled.push_back(words[w]);
    end
    words = shuffled;
  endfunction

  function dj_tab_code image_of(string case_name, string overrides);
    dj_tab_code code;
    code = new();
    code.case_name = case_name;
    code.overrides = overrides;
    env.model.image(case_name, overrides, code.words);
    env.drop_unheld(code.words);
    code.info = new();
    code.info.case_name = case_name;
    code.info.overrides = overrides;
    code.info.from_image(code.words);
    return code;
  endfunction

  function bit in_region(tab_word_t word, int regions[$]);
    foreach (regions[n]) if (int'(word.region) == regions[n]) return 1;
    return 0;
  endfunction

  // Words of the given regions in image order, one word left out. This is a loop, because a
  // with clause under Verilator 5.052 reads word.index as the position in the queue, not the field.
  function void select(dj_tab_code code, int regions[$], tab_word_t skip, ref tab_word_t words[$]);
    words.delete();
    foreach (code.words[w]) begin
      if (!in_region(code.words[w], regions)) continue;
      if (code.words[w].region == skip.region && code.words[w].index == skip.index) continue;
      words.push_back(code.words[w]);
    end
  endfunction

  // A generator word matters only for rows below Z and the bits of j < Kb, m < Mb. A shift
  // matters only where its block column has a bit that is not shortened.
  function bit word_used(dj_tab_code code, tab_word_t word);
    dj_code_info info;
    int index;
    info = code.info;
    index = int'(word.index);
    case (word.region)
      32'(TAB_GEN): return index / 16 < info.z && 32 * (index % 16) <= (info.kb - 1) * 6 + info.mb - 1;
      32'(TAB_DENSE): return index / 32 < info.nfix && (index / 4) % 8 < info.mb;
      32'(TAB_SHIFT): begin
        if (index / 128 >= info.mb || index % 128 >= info.nb) return 0;
        return index % 128 >= info.kb || info.shortened_lanes(index % 128) < info.z;
      end
      default: return index < 4 || (index >= 8 && index < 8 + info.nfix);
    endcase
  endfunction

  function tab_word_t pick_word(dj_tab_code code, int region, int row = -1);
    tab_word_t picks[$];
    int pick;
    foreach (code.words[w]) begin
      if (int'(code.words[w].region) != region || !word_used(code, code.words[w])) continue;
      if (row >= 0 && int'(code.words[w].index) / 16 != row) continue;
      picks.push_back(code.words[w]);
    end
    if (picks.size() == 0) tb_fail($sformatf("no word of region %0d to pick in %s", region,
                                            code.describe()));
    pick = int'(urange(0, picks.size() - 1));
    return picks[pick];
  endfunction

  // A spoiled word differs from the image wherever the code reads it. An invalid parameter word
  // makes a commit fail, so a late or lost last write shows as SLVERR.
  function tab_word_t spoiled(dj_tab_code code, tab_word_t word, bit invalid = 0);
    tab_word_t bad;
    dj_code_info info;
    info = code.info;
    bad = word;
    case (word.region)
      32'(TAB_SHIFT): bad.data = 32'((int'(word.data[6:0]) + int'(urange(1, info.z - 1))) % info.z);
      32'(TAB_GEN), 32'(TAB_DENSE): bad.data = ~word.data;
      default: begin
        if (word.index != 2) tb_fail("only parameter word 2 is spoiled");
        if (invalid) bad.data[22:16] = 7'(info.z);
        else bad.data[12:0] = 13'(info.n_short + int'(urange(1, 8)));
      end
    endcase
    return bad;
  endfunction

  function tab_word_t param_word(dj_tab_code code, int index);
    foreach (code.words[w]) begin
      if (code.words[w].region == 32'(TAB_PARAM) && int'(code.words[w].index) == index) begin
        return code.words[w];
      end
    end
    tb_fail($sformatf("parameter word %0d missing from the image", index));
    return code.words[0];
  endfunction

  // K used words of the given regions, the race word left out
  function void pick_spoils(dj_tab_code code, int regions[$], int count, tab_word_t race,
                            ref tab_word_t good[$]);
    tab_word_t pool[$];
    good.delete();
    foreach (code.words[w]) begin
      if (!in_region(code.words[w], regions) || !word_used(code, code.words[w])) continue;
      if (code.words[w].region == race.region && code.words[w].index == race.index) continue;
      pool.push_back(code.words[w]);
    end
    for (int n = 0; n < count && pool.size() > 0; n++) begin
      int pick;
      pick = int'(urange(0, pool.size() - 1));
      good.push_back(pool[pick]);
      pool.delete(pick);
    end
    shuffle_runs(good);
  endfunction

  // testbench view of the banks
  function void set_shadow(int slot, dj_tab_code code);
    int shadow;
    shadow = 1 - env.active_bank[slot];
    env.bank_info[slot][shadow] = code.info;
    hd_monitor.banks[slot][shadow] = code.info;
  endfunction

  function void committed(int slot);
    env.active_bank[slot] = 1 - env.active_bank[slot];
    env.sb.active_code[slot] = env.bank_info[slot][env.active_bank[slot]];
  endfunction

  // burst with the race word, the commit and the first request on the new code behind it
  function void race_writes(ref dj_reg_write writes[$], input int slot, input tab_word_t race);
    int next_region;
    int next_index;
    next_region = -1;
    next_index = -1;
    add_words(writes, slot, '{race}, next_region, next_index);
    if (env.model.commit(slot)) tb_fail($sformatf("model refused the commit of slot %0d", slot));
    writes.push_back(reg_write(REG_TAB_COMMIT, slot, $sformatf("TAB_COMMIT slot %0d", slot)));
    committed(slot);
  endfunction

  function void note_race(int commit_index, string what);
    longint unsigned gap;
    gap = accept_cycles[commit_index] - accept_cycles[commit_index-1];
    if (gap < race_gap_min) race_gap_min = gap;
    if (gap > race_gap_max) race_gap_max = gap;
    races++;
    $display("TAB race %0d: last %s word taken at cycle %0d, commit %0d cycles later", races, what,
             accept_cycles[commit_index-1], gap);
  endfunction

  // encoder side
  task automatic feed(int slot);
    feeder_running = 1;
    while (feeding) begin
      if (enc.driver.pending() < 2) void'(enc.send_new(slot, 10));
      env.wait_cycles(1);
    end
    feeder_running = 0;
  endtask

  task automatic start_feed(int slot);
    if (feeding) return;
    feeding = 1;
    fork
      feed(slot);
    join_none
    env.wait_cycles(1);
  endtask

  // every start beat taken, so none can bind between the model's commit and the block's
  task automatic stop_feed();
    feeding = 0;
    while (feeder_running) env.wait_cycles(1);
    for (int cycle = 0; enc.driver.pending() != 0; cycle++) begin
      if (cycle > 50000) tb_fail("encoder input not drained");
      env.wait_cycles(1);
    end
  endtask

  task automatic wait_enc_shadow_free();
    for (int cycle = 0; enc.sb.outputs < bound_at_commit; cycle++) begin
      if (cycle > 50000) tb_fail("codewords on the old bank not out");
      env.wait_cycles(1);
    end
    env.wait_cycles(2);
  endtask

  // Information bit of list position f set against c0 at that position, so that dense row f is
  // added to this codeword.
  function void force_dense_row(dj_enc_word word, dj_tab_code code, int f);
    logic [31:0] gen[int];
    dj_code_info info;
    int column;
    int lane;
    int position;
    bit c0;
    info = code.info;
    foreach (code.words[w]) begin
      if (code.words[w].region == 32'(TAB_GEN)) gen[int'(code.words[w].index)] = code.words[w].data;
    end
    column = info.fix_col[f];
    lane = info.fix_lane[f];
    c0 = 0;
    position = 0;
    for (int j = 0; j < info.kb; j++) begin
      for (int t = info.shortened_lanes(j); t < info.z; t++) begin
        if (word.info[position]) begin
          int row;
          int bit_index;
          row = (lane - t + info.z) % info.z;
          bit_index = j * 6 + column;
          if (gen.exists(row * 16 + bit_index / 32)) c0 ^= gen[row*16+bit_index/32][bit_index%32];
        end
        position++;
      end
    end
    position = info.kout - info.nfix + f;
    word.info[position] = !c0;
    word.driven[position/ENC_DATA_W][position%ENC_DATA_W] = !c0;
    word.kind = $sformatf("codeword with dense row %0d", f);
  endfunction

  task automatic enc_race(int slot, tab_word_t race, dj_tab_code code, string what);
    dj_reg_write writes[$];
    dj_enc_word first;
    int commit_index;
    stop_feed();
    wait_z = env.code_of(slot).z;
    race_writes(writes, slot, race);
    commit_index = writes.size() - 1;
    bound_at_commit = enc.sb.bound;
    first = enc.make_word(slot, 0, 0);
    first.kind = "first codeword after the commit";
    if (race.region == 32'(TAB_DENSE)) force_dense_row(first, code, int'(race.index) / 32);
    burst(writes, first, commit_index);
    note_race(commit_index, what);
    for (int cycle = 0; !first.bound; cycle++) begin
      if (cycle > 20000) tb_fail("first codeword after the commit not taken");
      env.wait_cycles(1);
    end
    if (first.first_cycle <= accept_cycles[commit_index]) tb_fail("first codeword taken before the commit");
    if (first.first_cycle - accept_cycles[commit_index] > first_bind_max) begin
      first_bind_max = first.first_cycle - accept_cycles[commit_index];
    end
    if (first.code != code.info) tb_fail({first.name(), ": not bound to the committed code"});
  endtask

  // a whole image of another code into the shadow of the slot that streams, then seven commits
  // alternating the two codes, each with a few words spoiled and written again
  task automatic t_enc();
    dj_tab_code codes[2];
    dj_tab_code target;
    tab_word_t words[$];
    tab_word_t race;
    dj_reg_write writes[$];
    int next_region;
    int next_index;
    int unsigned taken;
    int unsigned met_codeword;
    int unsigned met_stall;
    int unsigned met_idle;
    int unsigned met_job;
    int phases[6];
    int regions[6];
    logic [31:0] errors;
    enc.start();
    codes[0] = image_of(env.smallest_case(), "");
    codes[1] = image_of((env.cfg.lanes >= 73) ? env.case_long : env.case_short, "n_short=37 q=1");
    $display("TAB streaming %s, writing %s (%0d words)", codes[0].describe(), codes[1].describe(),
             codes[1].words.size());
    env.load_code(0, codes[0].case_name, codes[0].overrides);

    // shadow filled with the complement of the new generator and dense rows while idle
    foreach (codes[1].words[w]) begin
      if (in_region(codes[1].words[w], '{int'(TAB_GEN), int'(TAB_DENSE)})) begin
        words.push_back(spoiled(codes[1], codes[1].words[w]));
      end
    end
    next_region = -1;
    next_index = -1;
    add_words(writes, 0, words, next_region, next_index);
    burst(writes);
    if (with_idle_encoder != table_writes) tb_fail("encoder not idle while the shadow was filled");

    // the whole image in random order while the encoder streams, all but one generator word of row 0
    set_shadow(0, codes[1]);
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 90;
    wait_slack = (codes[0].info.kb == 1 || codes[1].info.kb == 1) ? 16 : 6;
    wait_z = env.code_of(0).z;
    start_feed(0);
    race = pick_word(codes[1], int'(TAB_GEN), 0);
    select(codes[1], '{0, 1, 2, 3}, race, words);
    shuffle_runs(words);
    write_chunks(0, words, 24, 6, taken, met_codeword, met_stall, met_idle, met_job);
    streamed_writes += taken;
    streamed_with_codeword += met_codeword;
    enc_race(0, race, codes[1], "generator");

    // each round writes the shadow while the encoder is stalled, idle or streaming
    phases = '{0, 1, 2, 0, 1, 2};
    regions = '{int'(TAB_DENSE), int'(TAB_PARAM), int'(TAB_GEN), int'(TAB_DENSE), int'(TAB_PARAM),
               int'(TAB_GEN)};
    foreach (phases[round]) begin
      tab_word_t good[$];
      tab_word_t bad[$];
      string what;
      target = codes[round % 2];
      start_feed(0);
      wait_enc_shadow_free();
      wait_z = env.code_of(0).z;

      if (regions[round] == int'(TAB_PARAM)) begin
        race = param_word(target, 2);
        what = "parameter";
      end else begin
        race = pick_word(target, regions[round], (round == 2) ? 0 : -1);
        what = (regions[round] == int'(TAB_GEN)) ? "generator" : "dense-row";
      end
      pick_spoils(target, '{int'(TAB_GEN), int'(TAB_DENSE)}, 12, race, good);
      foreach (good[w]) bad.push_back(spoiled(target, good[w]));
      bad.push_back(spoiled(target, race, round == 1));
      write_chunks(0, bad, 4, 6, taken, met_codeword, met_stall, met_idle, met_job);
      streamed_writes += taken;
      streamed_with_codeword += met_codeword;
      set_shadow(0, target);

      case (phases[round])
        0: begin
          int held;
          enc.monitor.mode = ENC_SINK_GATED;
          enc.monitor.allowed_beats = 0;
          held = 0;
          for (int cycle = 0; held < 64; cycle++) begin
            if (cycle > 20000) tb_fail("encoder input never held by the output stall");
            env.wait_cycles(1);
            held = (vif.s_enc.tvalid && !vif.s_enc_ready) ? held + 1 : 0;
          end
          write_chunks(0, good, 4, 3, taken, met_codeword, met_stall, met_idle, met_job);
          if (met_stall != taken) begin
            tb_fail($sformatf("%0d of %0d table writes taken with the output stalled", met_stall, taken));
          end
          stalled_writes += taken;
          enc.monitor.mode = ENC_SINK_RANDOM;
        end
        1: begin
          stop_feed();
          enc.wait_done(100000, "encoder idle before table writes");
          env.wait_cycles(int'(urange(0, 8)));
          write_chunks(0, good, 8, 0, taken, met_codeword, met_stall, met_idle, met_job);
          if (met_idle != taken) begin
            tb_fail($sformatf("%0d of %0d table writes taken with the encoder idle", met_idle, taken));
          end
          idle_writes += taken;
        end
        default: begin
          write_chunks(0, good, 4, 6, taken, met_codeword, met_stall, met_idle, met_job);
          streamed_writes += taken;
          streamed_with_codeword += met_codeword;
        end
      endcase
      enc_race(0, race, target, what);
      for (int n = 0; n < 3; n++) void'(enc.send_new(0, 20));
    end

    start_feed(0);
    env.wait_cycles(300);
    stop_feed();
    enc.wait_done(100000, "end of test");
    $display("%s", $sformatf({"TAB encoder: %0d codewords out, %0d table writes while streaming (%0d ",
                              "with a codeword in flight), %0d with the output stalled, %0d with the ",
                              "encoder idle"}, enc.sb.outputs, streamed_writes, streamed_with_codeword,
                             stalled_writes, idle_writes));
    $display("TAB races %0d, commit %0d to %0d cycles after the last word, first codeword at most %0d cycles after the commit",
             races, race_gap_min, race_gap_max, first_bind_max);
    $display("TAB %0d generator and dense-row writes while codewords were encoded, answered at most %0d cycles after AW and W",
             waits_checked, wait_longest);
    wait_z = 0;
    if (waits_checked == 0) tb_fail("no generator or dense-row write checked against its wait bound");
    if (streamed_with_codeword * 10 < streamed_writes * 9) begin
      tb_fail("fewer than 9 in 10 table writes while streaming met a codeword in flight");
    end
    env.read_err(errors);
    if (errors != 0) tb_fail($sformatf("ERR_STATUS 0x%03x after the test", errors));
  endtask

  // decoder side
  task automatic traffic(int slot);
    traffic_running = 1;
    while (traffic_on) begin
      dj_frame frame;
      bit noiseless;
      if (env.sb.outstanding() >= 6) begin
        env.wait_cycles(1);
        continue;
      end
      noiseless = chance(30);
      frame = env.encoded_frame(slot, 4.0 + 0.5 * real'(urange(0, 7)), noiseless);
      env.job_with_frame(env.desc(slot, chance(30) ? 0 : int'(urange(2, 12)), int'(urange(0, 2)),
                                  chance(70)), frame, chance(30) ? 20 : 0);
    end
    traffic_running = 0;
  endtask

  task automatic start_traffic(int slot);
    if (traffic_on) return;
    traffic_on = 1;
    fork
      traffic(slot);
    join_none
    env.wait_cycles(1);
  endtask

  task automatic stop_traffic();
    traffic_on = 0;
    while (traffic_running) env.wait_cycles(1);
  endtask

  task automatic wait_dec_shadow_free();
    for (int cycle = 0; env.sb.outputs < pushed_at_commit; cycle++) begin
      if (cycle > 100000) tb_fail("jobs on the old bank not out");
      env.wait_cycles(1);
    end
    env.wait_cycles(2);
  endtask

  // the race word, the commit and a push of a noiseless frame on the new code, back to back
  task automatic dec_race(int slot, tab_word_t race, dj_tab_code code, string what);
    dj_reg_write writes[$];
    dj_job job;
    dj_frame frame;
    logic [31:0] descriptor;
    int commit_index;
    stop_traffic();
    race_writes(writes, slot, race);
    commit_index = writes.size() - 1;
    pushed_at_commit = env.sb.pushed;
    frame = env.encoded_frame(slot, 0.0, 1);
    frame.kind = "noiseless codeword, first after the commit";
    descriptor = env.desc(slot, 8, int'(urange(0, 2)), 1);
    job = new();
    job.desc = descriptor;
    job.slot = slot;
    job.limit = 8;
    job.reject = env.model.push(descriptor);
    if (job.reject) tb_fail("model rejects the first job after the commit");
    job.code = env.code_of(slot);
    writes.push_back(reg_write(REG_SQ_PUSH, descriptor, "SQ_PUSH"));
    env.send(frame);
    burst(writes);
    env.sb.job_pushed(job);
    note_race(commit_index, what);
    if (job.code != code.info) tb_fail({job.name(), ": not bound to the committed code"});
  endtask

  // shifts and parameters of another code into the shadow of the slot that decodes, then six
  // commits alternating the two codes, each with a few shifts or a parameter spoiled and written
  // again
  task automatic t_dec();
    dj_tab_code codes[2];
    dj_tab_code target;
    tab_word_t words[$];
    tab_word_t race;
    tab_word_t none;
    dj_reg_write writes[$];
    int next_region;
    int next_index;
    int unsigned taken;
    int unsigned met_codeword;
    int unsigned met_stall;
    int unsigned met_idle;
    int unsigned met_job;
    int unsigned frames_new;
    codes[0] = image_of(env.case_short, "");
    none.region = 7;
    none.index = 0;
    none.data = 0;
    codes[1] = image_of("c1920", "n_short=30");
    $display("TAB decoding %s, writing %s", codes[0].describe(), codes[1].describe());
    env.load_code(0, codes[0].case_name, codes[0].overrides);

    // while idle, the new code's generator and dense rows, and its shifts spoiled
    select(codes[1], '{int'(TAB_GEN), int'(TAB_DENSE)}, none, words);
    foreach (codes[1].words[w]) begin
      if (codes[1].words[w].region == 32'(TAB_SHIFT)) words.push_back(spoiled(codes[1], codes[1].words[w]));
    end
    next_region = -1;
    next_index = -1;
    add_words(writes, 0, words, next_region, next_index);
    burst(writes);
    set_shadow(0, codes[1]);

    // shifts and parameters in random order while frames decode
    env.sink.set_mode(SINK_RANDOM);
    env.sink.ready_percent = 80;
    start_traffic(0);
    env.wait_cycles(200);
    race = pick_word(codes[1], int'(TAB_SHIFT));
    select(codes[1], '{int'(TAB_SHIFT), int'(TAB_PARAM)}, race, words);
    shuffle_runs(words);
    write_chunks(0, words, 16, 40, taken, met_codeword, met_stall, met_idle, met_job);
    decoding_writes += taken;
    decoding_with_job += met_job;
    dec_race(0, race, codes[1], "shift");

    for (int round = 0; round < 6; round++) begin
      tab_word_t good[$];
      tab_word_t bad[$];
      bit shift_race;
      target = codes[round % 2];
      shift_race = round % 3 != 0;
      start_traffic(0);
      wait_dec_shadow_free();
      race = shift_race ? pick_word(target, int'(TAB_SHIFT)) : param_word(target, 2);
      pick_spoils(target, '{int'(TAB_SHIFT)}, 24, race, good);
      foreach (good[w]) bad.push_back(spoiled(target, good[w]));
      bad.push_back(spoiled(target, race, round == 3));
      write_chunks(0, bad, 8, 30, taken, met_codeword, met_stall, met_idle, met_job);
      decoding_writes += taken;
      decoding_with_job += met_job;
      set_shadow(0, target);
      write_chunks(0, good, 8, 30, taken, met_codeword, met_stall, met_idle, met_job);
      decoding_writes += taken;
      decoding_with_job += met_job;
      dec_race(0, race, target, shift_race ? "shift" : "parameter");
    end

    start_traffic(0);
    wait_dec_shadow_free();
    stop_traffic();
    env.wait_done();
    env.check_idle();
    frames_new = 0;
    foreach (env.sb.finished_q[n]) if (env.sb.finished_q[n].code.case_name == "c1920") frames_new++;
    $display("TAB decoder: %0d frames (%0d on c1920), %0d table writes while decoding (%0d with a job in the block)",
             env.sb.outputs, frames_new, decoding_writes, decoding_with_job);
    $display("TAB races %0d, commit %0d to %0d cycles after the last word", races, race_gap_min,
             race_gap_max);
    if (decoding_with_job * 10 < decoding_writes * 9) begin
      tb_fail("fewer than 9 in 10 table writes met a job in the block");
    end
    if (env.sb.clean_checks < 7) tb_fail($sformatf("%0d noiseless frames checked", env.sb.clean_checks));
    begin
      logic [31:0] errors;
      env.read_err(errors);
      if (errors != 0) tb_fail($sformatf("ERR_STATUS 0x%03x after the test", errors));
    end
  endtask

  // The commit is applied to the model and the testbench view at the falling edge of its first
  // BVALID cycle, so that a start beat or push transferred at the following rising edge binds
  // after it. The start word or the push goes up delay cycles after the commit's AW and W.
  task automatic bind_burst(int slot, dj_reg_write writes[$], int commit_index, int delay,
                            dj_enc_word word, dj_job job, output longint unsigned commit_cycle,
                            output longint unsigned response_cycle, output dj_frame fresh);
    int issued;
    int answered;
    int waited;
    int since;
    bit offering;
    bit aw_done;
    bit w_done;
    bit taken;
    bit responded;
    bit word_offered;
    dj_axil_resp_e resp;
    host.lock.get(1);
    host.busy = 1;
    issued = 0;
    answered = 0;
    waited = 0;
    since = -1;
    offering = 0;
    aw_done = 0;
    w_done = 0;
    word_offered = 0;
    commit_cycle = 0;
    response_cycle = 0;
    fresh = null;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.strb = 4'hf;
    vif.axil_req.b_ready = 1;
    while (answered < writes.size()) begin
      if (!offering && issued < writes.size() && (issued <= commit_index || since >= delay)) begin
        offering = 1;
        aw_done = 0;
        w_done = 0;
        vif.axil_req.aw.addr = writes[issued].addr;
        vif.axil_req.w.data = writes[issued].data;
        if (issued == commit_index) since = 0;
      end
      if (word != null && !word_offered && since == delay) begin
        enc.send(word);
        word_offered = 1;
      end
      vif.axil_req.aw_valid = offering && !aw_done;
      vif.axil_req.w_valid = offering && !w_done;
      @(negedge vif.clk);
      responded = 0;
      if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");

      // the response first, then a push taken in the same cycle
      if (vif.axil_rsp.b_valid) begin
        if (answered >= issued) begin
          tb_fail($sformatf("AXI B valid at cycle %0d with %0d writes taken and %0d answered",
                            vif.cycle, issued, answered));
        end
        resp = vif.axil_rsp.b_resp;
        if (resp != writes[answered].wanted) begin
          tb_fail($sformatf("write 0x%08x to 0x%03x (%s): %s, expected %s", writes[answered].data,
                            writes[answered].addr, writes[answered].what, resp.name(),
                            writes[answered].wanted.name()));
        end
        if (answered == commit_index) begin
          responded = 1;
          if (env.model.commit(slot)) tb_fail($sformatf("model refused the commit of slot %0d", slot));
          committed(slot);
          if (job != null) begin
            fresh = env.encoded_frame(slot, 0.0, 1);
            fresh.kind = "noiseless codeword on the committed bank";
          end
        end
        answered++;
      end
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
      taken = offering && aw_done && w_done;
      if (taken && job != null && issued == commit_index + 1) begin
        job.reject = env.model.push(job.desc);
        job.code = env.code_of(slot);
      end

      @(posedge vif.clk);
      #1;
      waited++;
      if (since >= 0) since++;
      if (responded) response_cycle = vif.cycle;
      if (taken) begin
        if (issued == commit_index) commit_cycle = vif.cycle;
        if (issued == commit_index + 1) bind_cycle = vif.cycle;
        offering = 0;
        issued++;
        waited = 0;
      end
      if (waited > 2000) begin
        tb_fail($sformatf("write %0d of a burst (%s) not taken or answered after 2000 cycles",
                          answered, writes[answered].what));
      end
    end
    host.idle_outputs();
    host.accesses += writes.size();
    host.busy = 0;
    host.last_busy_cycle = vif.cycle;
    host.lock.put(1);
    if (word != null && !word_offered) begin
      env.wait_cycles(delay - since);
      enc.send(word);
    end
  endtask

  // the race word spoiled in the shadow, then written again ahead of the commit
  function void bind_writes(ref dj_reg_write writes[$], input dj_tab_code target, input int region);
    tab_word_t race;
    int next_region;
    int next_index;
    race = pick_word(target, region);
    next_region = -1;
    next_index = -1;
    writes.delete();
    add_words(writes, 0, '{spoiled(target, race)}, next_region, next_index);
    bind_spoil = writes;
    writes.delete();
    next_region = -1;
    next_index = -1;
    add_words(writes, 0, '{race}, next_region, next_index);
    writes.push_back(reg_write(REG_TAB_COMMIT, 0, "TAB_COMMIT slot 0"));
  endfunction

  // the loader keeps its own record of a code, so codes are told apart by name
  function dj_tab_code shadow_code(dj_tab_code codes[2]);
    return (env.code_of(0).describe() == codes[0].describe()) ? codes[1] : codes[0];
  endfunction

  function string offset(int cycles);
    return (cycles < 0) ? $sformatf("c-%0d", -cycles) : $sformatf("c+%0d", cycles);
  endfunction

  function void bind_record(bit decoder, int delay, longint unsigned commit_cycle,
                            longint unsigned response_cycle, longint unsigned transfer_cycle,
                            dj_code_info old_code, dj_tab_code target, dj_code_info seen,
                            string what);
    bind_trial_t trial;
    dj_code_info wanted;
    string bank;
    trial.decoder = decoder;
    trial.delay = delay;
    trial.taken = int'(longint'(transfer_cycle) - longint'(commit_cycle));
    trial.response = int'(longint'(response_cycle) - longint'(commit_cycle));
    wanted = (transfer_cycle >= response_cycle) ? target.info : old_code;
    trial.bound_new = wanted == target.info;
    bind_trials.push_back(trial);
    bank = trial.bound_new ? "committed" : "old";
    $display("TAB bind %s offered %0d cycles after the commit: commit taken at cycle c = %0d, BVALID at %s, transferred at %s, expected on the %s bank",
             what, delay, commit_cycle, offset(trial.response), offset(trial.taken), bank);
    if (seen != wanted) begin
      tb_fail($sformatf("testbench bound the %s at %s to %s, the rule gives %s", what,
                        offset(trial.taken), seen.describe(), wanted.describe()));
    end
  endfunction

  task automatic enc_bind(dj_tab_code codes[2], int delay);
    dj_reg_write writes[$];
    dj_tab_code target;
    dj_code_info old_code;
    dj_enc_word word;
    dj_frame fresh;
    longint unsigned commit_cycle;
    longint unsigned response_cycle;
    enc.wait_done(100000, "encoder idle before a commit");
    env.wait_cycles(2);
    old_code = env.code_of(0);
    target = shadow_code(codes);
    bind_writes(writes, target, int'(TAB_GEN));
    burst(bind_spoil);
    set_shadow(0, target);
    word = enc.make_word(0);
    bind_burst(0, writes, writes.size() - 1, delay, word, null, commit_cycle, response_cycle, fresh);
    for (int cycle = 0; !word.bound; cycle++) begin
      if (word.dropped) tb_fail({word.name(), ": dropped"});
      if (cycle > 20000) tb_fail("start beat after the commit not taken");
      env.wait_cycles(1);
    end
    word.kind = $sformatf("start beat at %s, BVALID at %s",
                          offset(int'(longint'(word.first_cycle) - longint'(commit_cycle))),
                          offset(int'(longint'(response_cycle) - longint'(commit_cycle))));
    bind_record(0, delay, commit_cycle, response_cycle, word.first_cycle, old_code, target, word.code,
                "start beat");
    enc.wait_done(100000, "codeword after a commit");
  endtask

  task automatic dec_bind(dj_tab_code codes[2], int delay);
    dj_reg_write writes[$];
    dj_tab_code target;
    dj_code_info old_code;
    dj_job job;
    dj_frame stale;
    dj_frame fresh;
    longint unsigned commit_cycle;
    longint unsigned response_cycle;
    env.wait_done(200000, "jobs out before a commit");
    env.wait_cycles(2);
    old_code = env.code_of(0);
    target = shadow_code(codes);
    bind_writes(writes, target, int'(TAB_SHIFT));
    burst(bind_spoil);
    set_shadow(0, target);
    stale = env.encoded_frame(0, 0.0, 1);
    stale.kind = "noiseless codeword on the old bank";
    job = new();
    job.desc = env.desc(0, 8, int'(urange(0, 2)), 1);
    job.slot = 0;
    job.limit = 8;
    writes.push_back(reg_write(REG_SQ_PUSH, job.desc, "SQ_PUSH"));
    bind_burst(0, writes, writes.size() - 2, delay, null, job, commit_cycle, response_cycle, fresh);
    if (job.reject) tb_fail("model rejects the job pushed around the commit");
    env.sb.job_pushed(job);
    env.send((job.code == target.info) ? fresh : stale);
    bind_record(1, delay, commit_cycle, response_cycle, bind_cycle, old_code, target, job.code,
                "push");
    env.wait_done(200000, "job after a commit");
  endtask

  // The delay is counted from the cycle the commit is offered, and the block may take it and answer
  // it several cycles later, so the delays go on until the latest trial reaches two cycles past
  // the response.
  function int bind_reach(bit decoder);
    int reach;
    reach = 9;
    foreach (bind_trials[n]) begin
      int needed;
      if (bind_trials[n].decoder != decoder) continue;
      needed = bind_trials[n].delay - bind_trials[n].taken + bind_trials[n].response + 2;
      if (needed > reach) reach = needed;
    end
    if (reach > 40) tb_fail($sformatf("bind trials need a delay of %0d cycles", reach));
    return reach;
  endfunction

  // Every offset from the commit's acceptance to two cycles after its response must be reached by
  // a start beat. A push shares the write channel with the commit and is offered in the first
  // cycle after the commit is taken, so its offsets start where the block first takes it.
  function void bind_coverage(bit decoder);
    int responses[$];
    int first;
    string what;
    what = decoder ? "push" : "start beat";
    first = decoder ? 1000 : 0;
    foreach (bind_trials[n]) begin
      if (bind_trials[n].decoder != decoder) continue;
      if (bind_trials[n].response < 1) tb_fail($sformatf("commit answered at %s", offset(bind_trials[n].response)));
      if (decoder && bind_trials[n].taken < first) first = bind_trials[n].taken;
      responses.push_back(bind_trials[n].response);
    end
    if (responses.size() == 0) tb_fail({"no commit with a ", what, " in the bind test"});
    if (decoder && first < 1) tb_fail($sformatf("push taken at %s, with the commit", offset(first)));
    responses = responses.unique();
    foreach (responses[r]) begin
      int missing[$];
      int earlier;
      int later;
      earlier = 0;
      later = 0;
      if (first > responses[r] + 2) begin
        tb_fail($sformatf("first push taken at %s, after the last offset checked", offset(first)));
      end
      for (int cycle = first; cycle <= responses[r] + 2; cycle++) begin
        bit hit;
        hit = 0;
        foreach (bind_trials[n]) begin
          if (bind_trials[n].decoder == decoder && bind_trials[n].response == responses[r]
              && bind_trials[n].taken == cycle) begin
            hit = 1;
          end
        end
        if (!hit) missing.push_back(cycle);
        else if (cycle < responses[r]) earlier++;
        else later++;
      end
      $display("TAB bind %s: BVALID at %s, earliest at %s, %0d offsets before BVALID and %0d from it reached, %0d missed",
               what, offset(responses[r]), offset(first), earlier, later, missing.size());
      foreach (missing[m]) begin
        tb_fail($sformatf("no %s transferred at %s with the commit answered at %s", what,
                          offset(missing[m]), offset(responses[r])));
      end
    end
  endfunction

  // a start beat, then a push, at each offset around a commit's write response
  task automatic t_bind();
    dj_tab_code codes[2];
    tab_word_t words[$];
    tab_word_t none;
    dj_reg_write writes[$];
    int next_region;
    int next_index;
    logic [31:0] errors;
    logic [31:0] wanted;
    enc.start();
    codes[0] = image_of(env.smallest_case(), "");
    codes[1] = image_of(env.case_short, "n_short=37 q=1");
    $display("TAB binding across commits of %s and %s", codes[0].describe(), codes[1].describe());
    env.load_code(0, codes[0].case_name, codes[0].overrides);
    none.region = 7;
    none.index = 0;
    none.data = 0;
    select(codes[1], '{0, 1, 2, 3}, none, words);
    next_region = -1;
    next_index = -1;
    add_words(writes, 0, words, next_region, next_index);
    burst(writes);
    set_shadow(0, codes[1]);

    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 90;
    for (int delay = 0; delay <= bind_reach(0); delay++) begin
      for (int n = 0; n < 2; n++) enc_bind(codes, delay);
    end
    for (int delay = 0; delay <= bind_reach(1); delay++) begin
      for (int n = 0; n < 2; n++) dec_bind(codes, delay);
    end
    enc.wait_done(100000, "end of test");
    env.wait_done();
    env.check_idle();
    bind_coverage(0);
    bind_coverage(1);

    // a start beat on the other code than the word was sized for has the wrong length
    wanted = (enc.sb.wrong_lengths != 0) ? 32'(1) << ERR_ENC_LEN : 0;
    env.read_err(errors);
    if (errors != wanted) tb_fail($sformatf("ERR_STATUS 0x%03x after the test, expected 0x%03x", errors,
                                            wanted));
  endtask

  function bit listed(int value, int values[$]);
    foreach (values[n]) if (values[n] == value) return 1;
    return 0;
  endfunction

  // the image without the parameter words in skip, or its parameter words alone
  function void image_part(dj_tab_code code, int skip[$], bit params_only, ref tab_word_t words[$]);
    words.delete();
    foreach (code.words[w]) begin
      if (code.words[w].region == 32'(TAB_PARAM)) begin
        if (listed(int'(code.words[w].index), skip)) continue;
      end else if (params_only) begin
        continue;
      end
      words.push_back(code.words[w]);
    end
  endfunction

  function tab_word_t written_word(int unsigned region, int unsigned index, logic [31:0] data);
    tab_word_t word;
    word.region = region;
    word.index = index;
    word.data = data;
    return word;
  endfunction

  task automatic write_free(int slot, tab_word_t words[$], string what);
    int refused;
    env.write_words(slot, words, refused);
    if (refused != 0) tb_fail($sformatf("%s: model refused %0d writes to slot %0d", what, refused, slot));
  endtask

  function logic [31:0] written_status();
    logic [31:0] value;
    value = 0;
    for (int slot = 0; slot < 8; slot++) begin
      value |= 32'({shadow_busy[slot], 1'(env.active_bank[slot]), slot_valid[slot]}) << (4 * slot);
    end
    return value;
  endfunction

  task automatic written_reset();
    env.wait_done(200000, "jobs out before the reset");
    env.reset_block(4);
    foreach (slot_valid[slot]) begin
      slot_valid[slot] = 0;
      shadow_busy[slot] = 0;
    end
    host.read_expect(REG_TAB_STATUS, 0, '1, "TAB_STATUS after reset");
  endtask

  // The rule decides the answer and the model must agree. ERR_STATUS must hold bit 5 for a
  // refused commit, the bits in also, and nothing else.
  task automatic written_commit(int slot, bit refuse, string what, logic [31:0] also = 0);
    bit error;
    logic [31:0] errors;
    logic [31:0] wanted;
    error = env.model.commit(slot);
    if (error && !refuse) tb_fail($sformatf("%s: model refused the commit of slot %0d", what, slot));
    if (!error && refuse) tb_fail($sformatf("%s: model accepted the commit of slot %0d", what, slot));
    host.write_expect(REG_TAB_COMMIT, slot, refuse ? RESP_SLVERR : RESP_OKAY,
                      $sformatf("TAB_COMMIT slot %0d, %s", slot, what));
    if (!refuse) begin
      committed(slot);
      slot_valid[slot] = 1;
    end
    wanted = (32'(refuse) << ERR_COMMIT) | also;
    env.read_err(errors);
    if (errors != wanted) tb_fail($sformatf("%s: ERR_STATUS 0x%03x, expected 0x%03x", what, errors, wanted));
    if (errors != 0) env.clear_err();
    host.read_expect(REG_TAB_STATUS, written_status(), '1, {"TAB_STATUS after ", what});
    if (refuse) $display("TAB written: %s, commit of slot %0d refused", what, slot);
    else $display("TAB written: %s, commit of slot %0d accepted", what, slot);
  endtask

  // a slot without a valid active bank turns a push into a reject job
  task automatic written_reject(int slot, string what);
    env.job_with_frame(env.desc(slot), env.random_frame(64, 40));
    env.wait_done(200000, what);
    env.expect_err_bit(ERR_REJECT, 1, what);
    env.clear_err();
  endtask

  task automatic written_decode(int slot, string what);
    int rejects;
    rejects = env.sb.rejects;
    env.job_with_frame(env.desc(slot, 8, int'(urange(1, 2)), 1), env.encoded_frame(slot, 0.0, 1));
    env.job_with_frame(env.desc(slot, int'(urange(2, 10)), int'(urange(0, 2)), chance(50)),
                       env.encoded_frame(slot, 3.0 + 0.5 * real'(urange(0, 6))));
    env.wait_done(200000, what);
    if (env.sb.rejects != rejects) tb_fail({what, ": a job was rejected"});
  endtask

  // Commits after reset need every parameter word they use written since the reset. Both banks
  // of every slot first get a valid image, so that after the reset only the written flags can
  // refuse a commit.
  task automatic t_written();
    dj_tab_code codes[2];
    dj_tab_code fewer;
    dj_tab_code none_listed;
    tab_word_t words[$];
    tab_word_t last;
    int nfix;
    int decoded;
    codes[0] = image_of(env.smallest_case(), "");
    codes[1] = image_of(env.smallest_case(), "k_split=5 llr_shift=1");
    nfix = codes[0].info.nfix;
    if (nfix < 2) tb_fail($sformatf("%s lists %0d positions, the test needs two", codes[0].describe(), nfix));
    fewer = image_of(env.smallest_case(), $sformatf("nfix=%0d", nfix - 1));
    none_listed = image_of(env.smallest_case(), "nfix=0");
    last = param_word(codes[0], 8 + nfix - 1);
    $display("TAB written flags on %s", codes[0].describe());

    for (int slot = 0; slot < 8; slot++) begin
      write_free(slot, codes[0].words, "image before the reset");
      set_shadow(slot, codes[0]);
      written_commit(slot, 0, "image before the reset");
      write_free(slot, codes[1].words, "second image before the reset");
      set_shadow(slot, codes[1]);
    end
    written_reset();

    // every slot written before any commit, so flags shared between slots show
    for (int slot = 0; slot < 4; slot++) begin
      image_part(codes[0], '{slot}, 1, words);
      write_free(slot, words, "parameter words but one");
    end
    for (int slot = 0; slot < 4; slot++) begin
      written_commit(slot, 1, $sformatf("word %0d not written since reset", slot));
    end
    for (int slot = 0; slot < 4; slot++) written_reject(slot, "push after a refused commit");

    for (int slot = 0; slot < 4; slot++) begin
      image_part(codes[0], '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}, 0, words);
      words.push_front(param_word(codes[0], slot));
      write_free(slot, words, "missing word and the other regions");
      set_shadow(slot, codes[0]);
      written_commit(slot, 0, $sformatf("word %0d written", slot));
    end

    // the other bank of the same slots
    for (int slot = 0; slot < 4; slot++) begin
      image_part(codes[1], '{slot}, 1, words);
      write_free(slot, words, "parameter words but one of the other bank");
    end
    for (int slot = 0; slot < 4; slot++) begin
      written_commit(slot, 1, $sformatf("word %0d of the other bank not written since reset", slot));
      written_decode(slot, "jobs on the bank kept");
    end

    // the last listed position
    image_part(codes[0], '{8 + nfix - 1}, 0, words);
    write_free(4, words, "image without the last list word");
    written_commit(4, 1, $sformatf("list word %0d not written since reset", 8 + nfix - 1));
    written_reject(4, "push after a refused commit");
    write_free(4, '{last}, "last list word");
    set_shadow(4, codes[0]);
    written_commit(4, 0, "last list word written");
    written_decode(4, "jobs after the last list word");

    // reserved indices and unlisted positions left out
    image_part(fewer, '{4, 5, 6, 7}, 0, words);
    write_free(5, words, "image without indices 4 to 7");
    set_shadow(5, fewer);
    written_commit(5, 0, $sformatf("|F| = %0d, list word %0d and indices 4 to 7 not written", nfix - 1,
                                   8 + nfix - 1));
    written_decode(5, "jobs on a code with fewer listed positions");
    image_part(none_listed, '{4, 5, 6, 7}, 0, words);
    write_free(6, words, "image without list words");
    set_shadow(6, none_listed);
    written_commit(6, 0, "|F| = 0, no list word and indices 4 to 7 not written");
    written_decode(6, "jobs on a code with no listed positions");

    // both banks of a slot fully written before the reset
    written_commit(7, 1, "nothing written since reset");
    image_part(codes[0], '{8, 9, 10, 11, 12, 13, 14, 15}, 1, words);
    write_free(7, words, "parameter words 0 to 7");
    written_commit(7, 1, "list words not written since reset");
    write_free(7, codes[0].words, "whole image again");
    set_shadow(7, codes[0]);
    written_commit(7, 0, "whole image written again");
    written_commit(7, 1, "other bank not written since reset");
    write_free(7, codes[1].words, "whole image of the other bank again");
    set_shadow(7, codes[1]);
    written_commit(7, 0, "other bank written again");
    written_decode(7, "jobs after the rewrite");

    // refused writes: out of range, next to each omitted word, and into a busy bank
    written_reset();
    for (int slot = 0; slot < 4; slot++) begin
      tab_word_t stray[$];
      int refused;
      stray.push_back(written_word(32'(TAB_PARAM), 16 + slot, param_word(codes[0], slot).data));
      stray.push_back(written_word(32'(TAB_PARAM), 4080 + slot, param_word(codes[0], slot).data));
      stray.push_back(written_word(4 + slot, slot, param_word(codes[0], slot).data));
      foreach (stray[w]) begin
        env.write_words(slot, '{stray[w]}, refused);
        if (refused != 1) tb_fail($sformatf("model took an out-of-range write to region %0d index %0d",
                                            stray[w].region, stray[w].index));
      end
      image_part(codes[0], '{slot}, 1, words);
      write_free(slot, words, "parameter words but one");
      written_commit(slot, 1, $sformatf("word %0d written only out of range", slot), 32'(1) << ERR_TAB_WRITE);
      image_part(codes[0], '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}, 0, words);
      words.push_front(param_word(codes[0], slot));
      write_free(slot, words, "missing word and the other regions");
      set_shadow(slot, codes[0]);
      written_commit(slot, 0, $sformatf("word %0d written in range", slot));
    end
    written_decode(0, "jobs after the out-of-range writes");

    write_free(5, fewer.words, "image with one position fewer");
    set_shadow(5, fewer);
    written_commit(5, 0, $sformatf("|F| = %0d", nfix - 1));
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;
    decoded = env.sb.outputs;
    env.job_with_frame(env.desc(5, 2, 0, 1), env.encoded_frame(5, 0.0, 1));
    write_free(5, codes[1].words, "image of the other bank");
    set_shadow(5, codes[1]);
    shadow_busy[5] = 1;
    written_commit(5, 0, "commit while the old bank holds a job");
    begin
      int refused;
      env.write_words(5, '{param_word(codes[0], 3), last}, refused);
      if (refused != 2) tb_fail($sformatf("model took %0d writes to a busy bank", 2 - refused));
      env.expect_err_bit(ERR_TAB_WRITE, 1, "writes to a busy bank");
      env.clear_err();
    end
    env.sink.allowed_jobs = 1;
    env.wait_outputs(decoded + 1);
    env.wait_done(200000, "job on the busy bank");
    env.sink.set_mode(SINK_ALWAYS);
    shadow_busy[5] = 0;
    host.read_expect(REG_TAB_STATUS, written_status(), '1, "TAB_STATUS after the job left");
    write_free(5, '{param_word(codes[0], 3)}, "|F| written once the bank is free");
    written_commit(5, 1, $sformatf("list word %0d written only while the bank was busy", 8 + nfix - 1));
    write_free(5, '{last}, "last list word once the bank is free");
    set_shadow(5, codes[0]);
    written_commit(5, 0, "last list word written to the free bank");
    written_decode(5, "jobs after the busy writes");

    env.check_idle();
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after the test");
  endtask

  // cases that load on the build, in the order the sixteen banks take them
  function void bank_cases(ref string cases[$]);
    cases.delete();
    if (env.cfg.parts == 2) cases.push_back("s4");
    cases.push_back("s8");
    cases.push_back("c1920");
    cases.push_back("c2048");
    cases.push_back("w4");
    if (env.cfg.lanes >= 80) cases.push_back("z80");
    if (env.cfg.lanes >= 73) cases.push_back("c5256");
  endfunction

  // n_short is the code's number, so codes of one case never share it
  function string bank_overrides(int k, int q);
    return $sformatf("n_short=%0d q=%0d llr_shift=%0d k_split=%0d k_full=%0d mode=%0d", k, q,
                     (3 * k) % 4, 2 + (3 * k) % 7, 2 + (5 * k) % 7, (k % 3 == 2) ? 1 : 0);
  endfunction

  // The encoder check reads its shifts and list by code name, so every code of this test is
  // entered under its own name before a codeword can bind it.
  function void bank_register(dj_tab_code code);
    dj_enc_table entry;
    entry = new();
    entry.from_image(code.words);
    enc.tables[{code.info.case_name, " ", code.info.overrides}] = entry;
  endfunction

  // Shifts of information column j move by an offset of their own, and the generator rows move
  // with them, so the lanes of that column are relabelled. The code keeps its shape, list and
  // dense rows, and the generator stays exact, but H is not the case's H.
  function void rotate_columns(dj_tab_code code, int rotation);
    logic [31:0] gen[int];
    int offset[72];
    dj_code_info info;
    info = code.info;
    for (int j = 0; j < info.kb; j++) offset[j] = int'(urange(1, info.z - 1));
    foreach (code.words[w]) begin
      if (code.words[w].region == 32'(TAB_GEN)) gen[int'(code.words[w].index)] = code.words[w].data;
    end
    foreach (code.words[w]) begin
      tab_word_t word;
      int row;
      int column;
      word = code.words[w];
      row = int'(word.index) / 16;
      column = int'(word.index) % 128;
      if (word.region == 32'(TAB_SHIFT) && int'(word.index) / 128 < info.mb && column < info.kb) begin
        word.data = 32'((int'(word.data[6:0]) + offset[column]) % info.z);
      end
      if (word.region == 32'(TAB_GEN) && row < info.z) begin
        for (int b = 0; b < 32; b++) begin
          int position;
          int source;
          position = 32 * (int'(word.index) % 16) + b;
          if (position / 6 >= info.kb || position % 6 >= info.mb) continue;
          source = ((row + offset[position/6]) % info.z) * 16 + int'(word.index) % 16;
          word.data[b] = gen.exists(source) ? gen[source][b] : 1'b0;
        end
      end
      code.words[w] = word;
    end
    code.info = new();
    code.info.case_name = code.case_name;
    code.info.overrides = $sformatf("%s, columns rotated (%0d)", code.overrides, rotation);
    code.info.from_image(code.words);
  endfunction

  function dj_tab_code bank_code(string case_name, string overrides, int rotation);
    dj_tab_code code;
    code = image_of(case_name, overrides);
    if (rotation > 0) rotate_columns(code, rotation);
    if (code.info.n_short >= code.info.kb * (code.info.z - code.info.q)) begin
      tb_fail({"n_short too large for ", code.describe()});
    end
    bank_register(code);
    return code;
  endfunction

  // new parameter words over the shifts, generator and dense rows of base
  function dj_tab_code bank_variant(dj_tab_code base, string overrides);
    dj_tab_code code;
    tab_word_t params[$];
    string rotation;
    env.model.image(base.case_name, overrides, params);
    code = new();
    code.case_name = base.case_name;
    code.overrides = overrides;
    foreach (params[w]) if (params[w].region == 32'(TAB_PARAM)) code.words.push_back(params[w]);
    foreach (base.words[w]) if (base.words[w].region != 32'(TAB_PARAM)) code.words.push_back(base.words[w]);
    rotation = base.info.overrides.substr(base.overrides.len(), base.info.overrides.len() - 1);
    code.info = new();
    code.info.case_name = code.case_name;
    code.info.overrides = {overrides, rotation};
    code.info.from_image(code.words);
    bank_register(code);
    return code;
  endfunction

  function bit same_shifts(dj_code_info a, dj_code_info b);
    if (a.z != b.z || a.nb != b.nb || a.mb != b.mb) return 0;
    for (int i = 0; i < a.mb; i++) begin
      for (int j = 0; j < a.nb; j++) if (a.shift[i][j] != b.shift[i][j]) return 0;
    end
    return 1;
  endfunction

  // parameter words of a code in index order, or its other words, skipped indices left out
  function void bank_part(dj_tab_code code, bit params, bit [15:0] skip, ref tab_word_t words[$]);
    words.delete();
    foreach (code.words[w]) begin
      if ((code.words[w].region == 32'(TAB_PARAM)) != params) continue;
      if (params && code.words[w].index < 16 && skip[code.words[w].index]) continue;
      words.push_back(code.words[w]);
    end
  endfunction

  function void bank_segment(ref dj_reg_write writes[$], input int slot, input tab_word_t words[$]);
    int next_region;
    int next_index;
    next_region = -1;
    next_index = -1;
    add_words(writes, slot, words, next_region, next_index);
  endfunction

  // words 0 to 2 of the image another slot's shadow gets next, which leave that shadow without
  // word 3 in the first round and complete once it has been loaded
  function void bank_early(ref dj_reg_write writes[$], input int other);
    tab_word_t words[$];
    if (bank_next[other] == null) return;
    bank_part(bank_next[other], 1, bank_skip[other] | 16'hfff8, words);
    bank_segment(writes, other, words);
    early_words += words.size();
  endfunction

  function void bank_commit(ref dj_reg_write writes[$], input int slot, input bit refuse,
                            input string what);
    dj_reg_write write;
    bit error;
    error = env.model.commit(slot);
    if (error != refuse) begin
      tb_fail($sformatf("%s: model %s the commit of slot %0d", what, error ? "refused" : "accepted",
                        slot));
    end
    write = reg_write(REG_TAB_COMMIT, slot, $sformatf("TAB_COMMIT slot %0d, %s", slot, what));
    if (refuse) begin
      write.wanted = RESP_SLVERR;
      refused_commits++;
    end else begin
      committed(slot);
      slot_valid[slot] = 1;
    end
    writes.push_back(write);
  endfunction

  // TAB_DATA with no TAB_ADDR ahead of it, so it goes to the index after the last word written
  function void bank_follow(ref dj_reg_write writes[$], input int slot, input tab_word_t word,
                            input bit refuse, input string what);
    dj_reg_write write;
    bit error;
    error = env.model.tab(slot, word);
    if (error != refuse) begin
      tb_fail($sformatf("%s: model %s the write to slot %0d index %0d", what,
                        error ? "refused" : "accepted", slot, word.index));
    end
    write = reg_write(REG_TAB_DATA, word.data, $sformatf("TAB_DATA slot %0d index %0d, %s", slot,
                                                         word.index, what), int'(word.region));
    if (refuse) begin
      write.wanted = RESP_SLVERR;
      refused_writes++;
    end
    follow_writes++;
    writes.push_back(write);
  endfunction

  // valid and active bits of every slot, and the busy bit of one slot
  task automatic bank_check(string what, logic [31:0] errors_wanted, int busy_slot = -1);
    logic [31:0] wanted;
    logic [31:0] mask;
    logic [31:0] errors;
    wanted = 0;
    mask = 0;
    for (int slot = 0; slot < 8; slot++) begin
      mask |= 32'h3 << (4 * slot);
      wanted |= 32'({1'(env.active_bank[slot]), slot_valid[slot]}) << (4 * slot);
    end
    if (busy_slot >= 0) begin
      mask |= 32'h4 << (4 * busy_slot);
      wanted |= 32'h4 << (4 * busy_slot);
    end
    host.read_expect(REG_TAB_STATUS, wanted, mask, {"TAB_STATUS after ", what});
    env.read_err(errors);
    if (errors != errors_wanted) begin
      tb_fail($sformatf("%s: ERR_STATUS 0x%03x, expected 0x%03x", what, errors, errors_wanted));
    end
    if (errors != 0) env.clear_err();
  endtask

  function bit slot_has_jobs(int slot);
    foreach (env.sb.pushed_q[n]) if (env.sb.pushed_q[n].slot == slot) return 1;
    foreach (env.sb.expect_q[n]) if (env.sb.expect_q[n].slot == slot) return 1;
    return 0;
  endfunction

  // no codeword in the encoder and no job left on the given slots
  task automatic bank_drain(int slots[$]);
    enc.wait_done(100000, "encoder idle before a table burst");
    for (int cycle = 0; ; cycle++) begin
      bit waiting;
      waiting = 0;
      foreach (slots[n]) if (slot_has_jobs(slots[n])) waiting = 1;
      if (!waiting) break;
      if (cycle > 200000) tb_fail("jobs on a slot about to be written not out");
      env.wait_cycles(1);
    end
    env.wait_cycles(3);
  endtask

  // The SNR is set per symbol, because Eb/N0 alone leaves the LLRs of the low-rate shortened codes
  // near zero after requantization, and a noiseless frame of them would decode to all zeros.
  task automatic bank_jobs(int slot, bit noiseless);
    real rate_db;
    rate_db = 10.0 * $log10(env.code_of(slot).rate());
    env.job_with_frame(env.desc(slot, int'(urange(4, 12)), int'(urange(0, 2)), chance(60)),
                       env.encoded_frame(slot, 1.0 + 0.5 * real'(urange(0, 4)) - rate_db),
                       chance(30) ? 20 : 0);
    if (noiseless) begin
      env.job_with_frame(env.desc(slot, 8, int'(urange(0, 2)), 1),
                         env.encoded_frame(slot, 3.0 - rate_db, 1));
    end
  endtask

  function void bank_codeword(int slot);
    bank_enc_words.push_back(enc.send_new(slot, chance(30) ? 20 : 0));
    bank_enc_codes.push_back(env.code_of(slot));
  endfunction

  // Sixteen codes in the eight slots, each slot with two shapes and every code with parameters
  // of its own, then the parameters of every bank changed once. A code that repeats a case
  // gets its information columns rotated, so that no two banks share an H.
  task automatic t_banks();
    dj_tab_code first[8];
    dj_tab_code second[8];
    dj_tab_code third[8];
    dj_tab_code fourth[8];
    dj_tab_code all[$];
    string cases[$];
    int missing[8];
    int none[$];
    enc.start();
    env.sink.set_mode(SINK_RANDOM);
    env.sink.ready_percent = 70;
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 80;

    bank_cases(cases);
    for (int k = 0; k < 16; k++) begin
      string case_name;
      int reuse;
      int q;
      dj_tab_code code;
      case_name = cases[k % cases.size()];
      reuse = k / cases.size();
      q = (k % 4 == 1) ? 1 : 0;
      code = bank_code(case_name, bank_overrides(k, q), reuse);
      if (k % 2 == 0) first[k/2] = code;
      else second[k/2] = code;
    end
    for (int slot = 0; slot < 8; slot++) begin
      third[slot] = bank_variant(first[slot], bank_overrides(16 + slot, first[slot].info.q));
      fourth[slot] = bank_variant(second[slot], bank_overrides(24 + slot, second[slot].info.q));
    end
    foreach (first[slot]) all.push_back(first[slot]);
    foreach (second[slot]) all.push_back(second[slot]);
    foreach (third[slot]) all.push_back(third[slot]);
    foreach (fourth[slot]) all.push_back(fourth[slot]);

    // every bank must tell itself apart from every other by its shifts or shape and by word 0 or 2
    foreach (all[a]) begin
      for (int b = a + 1; b < all.size(); b++) begin
        bit params_differ;
        params_differ = param_word(all[a], 0).data != param_word(all[b], 0).data
                        || param_word(all[a], 2).data != param_word(all[b], 2).data;
        if (!params_differ) tb_fail({"same shape and n_short: ", all[a].describe(), " and ", all[b].describe()});
        if (a < 16 && b < 16 && same_shifts(all[a].info, all[b].info)) begin
          tb_fail({"same H: ", all[a].describe(), " and ", all[b].describe()});
        end
      end
    end

    // the word each second bank leaves out: parameter words, the first, second and last list words
    missing = '{0, 1, 2, 3, 8, 7 + second[5].info.nfix, 1, 9};
    foreach (missing[slot]) begin
      if (missing[slot] >= 8 + second[slot].info.nfix) tb_fail({"too few list words in ", second[slot].describe()});
      if (slot % 2 == 0 && missing[slot] + 1 >= 8 + first[slot].info.nfix) begin
        tb_fail({"too few list words in ", first[slot].describe()});
      end
    end
    foreach (all[n]) $display("TAB banks: code %0d %s", n, all[n].describe());

    // first banks, each image with its parameter words last
    foreach (first[slot]) bank_next[slot] = first[slot];
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      tab_word_t words[$];
      int other;
      other = (slot + 1) % 8;
      bank_drain(none);
      bank_part(first[slot], 0, 0, words);
      bank_segment(writes, slot, words);
      bank_part(first[slot], 1, 0, words);
      bank_segment(writes, slot, words);
      set_shadow(slot, first[slot]);
      if (slot % 2 == 1) bank_early(writes, other);
      bank_commit(writes, slot, 0, "first bank");
      burst(writes);
      bank_check($sformatf("first commit of slot %0d", slot), 0);
      bank_next[slot] = second[slot];
      bank_skip[slot] = 16'(1) << missing[slot];
      bank_jobs(slot, 1);
      if (slot % 3 == 0) bank_codeword(slot);
    end

    // second banks with one word never written, then that word and the commit
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      tab_word_t words[$];
      tab_word_t word;
      bit hold;
      hold = slot % 2 == 0;
      if (slot % 2 == 1) bank_drain('{slot - 1});
      else bank_drain(none);
      bank_part(second[slot], 0, 0, words);
      bank_segment(writes, slot, words);
      bank_part(second[slot], 1, bank_skip[slot], words);
      bank_segment(writes, slot, words);
      set_shadow(slot, second[slot]);
      if (slot % 2 == 1) bank_early(writes, slot - 1);
      bank_commit(writes, slot, 1, $sformatf("word %0d never written", missing[slot]));
      burst(writes);
      bank_check($sformatf("commit of slot %0d without word %0d", slot, missing[slot]),
                 32'(1) << ERR_COMMIT);
      bank_jobs(slot, 0);

      // a job holds the old bank while the word after the missing one is written to it
      writes.delete();
      if (hold) begin
        env.wait_done(200000, "jobs out before the held job");
        env.sink.set_mode(SINK_GATED);
        env.sink.allowed_jobs = 0;
        env.job_with_frame(env.desc(slot, 12, int'(urange(0, 2)), 0),
                           env.encoded_frame(slot, 2.0 - 10.0 * $log10(env.code_of(slot).rate())));
      end
      word = param_word(second[slot], missing[slot]);
      bank_segment(writes, slot, '{word});
      bank_commit(writes, slot, 0, $sformatf("word %0d written", missing[slot]));
      if (hold) begin
        word = param_word(first[slot], missing[slot] + 1);
        word.data ^= 32'h1;
        bank_follow(writes, slot, word, 1, "old bank held by a job");
      end
      burst(writes);
      bank_check($sformatf("commit of slot %0d with word %0d", slot, missing[slot]),
                 hold ? 32'(1) << ERR_TAB_WRITE : 0, hold ? slot : -1);
      bank_next[slot] = third[slot];
      bank_skip[slot] = 0;
      bank_jobs(slot, 1);
      if (hold) begin
        env.sink.set_mode(SINK_RANDOM);
        bank_drain('{slot});
        for (int n = 0; n < 2; n++) begin
          writes.delete();
          bank_commit(writes, slot, 0, (n == 0) ? "old bank again" : "second bank again");
          burst(writes);
          bank_check($sformatf("commit %0d of slot %0d after the refused write", n + 2, slot), 0);
          bank_jobs(slot, n == 0);
        end
      end
      if (slot % 3 == 1) bank_codeword(slot);
    end

    // new parameters in the first banks; on even slots the next word goes to the new shadow
    // right behind the commit
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      tab_word_t words[$];
      int other;
      other = (slot + 1) % 8;
      bank_drain('{slot, other});
      if (slot % 2 == 0) begin
        bank_part(third[slot], 1, 16'h2, words);
        bank_segment(writes, slot, words);
        bank_segment(writes, slot, '{param_word(third[slot], 1)});
        set_shadow(slot, third[slot]);
        bank_commit(writes, slot, 0, "new parameters in the first bank");
        bank_follow(writes, slot, param_word(fourth[slot], 2), 0, "new shadow right after the commit");
      end else begin
        bank_part(third[slot], 1, 0, words);
        bank_segment(writes, slot, words);
        set_shadow(slot, third[slot]);
        bank_early(writes, other);
        bank_commit(writes, slot, 0, "new parameters in the first bank");
      end
      burst(writes);
      bank_check($sformatf("third commit of slot %0d", slot), 0);
      bank_next[slot] = fourth[slot];
      bank_skip[slot] = (slot % 2 == 0) ? 16'h4 : 16'h0;
      bank_jobs(slot, slot % 2 == 1);
      if (slot % 3 == 2) bank_codeword(slot);
    end

    // new parameters in the second banks, word 2 of the even slots already there
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      tab_word_t words[$];
      if (slot < 7) bank_drain('{slot, slot + 1});
      else bank_drain('{slot});
      bank_part(fourth[slot], 1, bank_skip[slot], words);
      bank_segment(writes, slot, words);
      set_shadow(slot, fourth[slot]);
      if (slot % 2 == 1 && slot < 7) bank_early(writes, slot + 1);
      bank_commit(writes, slot, 0, "new parameters in the second bank");
      burst(writes);
      bank_check($sformatf("fourth commit of slot %0d", slot), 0);
      bank_next[slot] = null;
      bank_jobs(slot, 1);
      bank_codeword(slot);
    end

    enc.wait_done(100000, "end of test");
    env.wait_done(200000, "end of test");
    env.check_idle();
    bank_check("the test", 0);

    // every code decoded at least once and every codeword bound to the code of its commit
    foreach (env.sb.finished_q[n]) begin
      if (env.sb.finished_q[n].reject) tb_fail({env.sb.finished_q[n].name(), ": rejected"});
    end
    foreach (all[n]) begin
      int jobs;
      jobs = 0;
      foreach (env.sb.finished_q[m]) if (env.sb.finished_q[m].code == all[n].info) jobs++;
      if (jobs == 0) tb_fail({"no job decoded on ", all[n].describe()});
    end
    foreach (bank_enc_words[n]) begin
      if (!bank_enc_words[n].bound || bank_enc_words[n].out == null) begin
        tb_fail({bank_enc_words[n].name(), ": not out"});
      end
      if (bank_enc_words[n].code != bank_enc_codes[n]) begin
        tb_fail({bank_enc_words[n].name(), ": not bound to ", bank_enc_codes[n].describe()});
      end
    end
    $display("TAB banks: %0d codes, %0d jobs and %0d codewords, %0d commits refused, %0d writes right after a commit (%0d refused), %0d words to another slot ahead of a commit",
             all.size(), env.sb.outputs, bank_enc_words.size(), refused_commits, follow_writes,
             refused_writes, early_words);
  endtask
endclass
