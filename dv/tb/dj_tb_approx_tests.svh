class dj_approx_tests;
  dj_env env;
  dj_axil_host host;
  dj_scoreboard sb;
  int top;

  // parameter word 4 of every bank loaded, by its code record
  dj_code_info loaded_q[$];
  logic [31:0] check_word_q[$];

  // finished jobs by check node and mode
  int unsigned reached[2][2];
  int unsigned decoded_seen;
  int unsigned rejects_seen;
  int tallied;
  int unsigned info_base;

  // jobs on one frame, compared in the model after they finish
  localparam int TWINS = 0;
  localparam int LOW_BITS = 1;
  localparam int OLD_DEFAULT = 2;
  localparam int NEW_DEFAULT = 3;
  typedef struct {
    dj_job first;
    dj_job second;
    int kind;
  } job_pair_t;
  job_pair_t pair_q[$];
  int unsigned apart[4][2];
  int unsigned alike[4][2];

  function new(dj_env env_in);
    env = env_in;
    host = env_in.host;
    sb = env_in.sb;
    top = int'(dj_msg_max(env_in.cfg));
    info_base = hd_monitor.info_checks;
  endfunction

  static task automatic start(dj_env env_in, string name);
    dj_approx_tests tests;
    tests = new(env_in);
    tests.run(name);
  endtask

  task automatic run(string name);
    case (name)
      "approx_interleave": t_interleave();
      "approx_offsets": t_offsets();
      "approx_ties": t_ties();
      "approx_reset": t_reset();
      "approx_random": t_random();
      default: tb_fail({"unknown test ", name});
    endcase
    tally();
    if (hd_monitor.info_checks - info_base != decoded_seen) begin
      tb_fail($sformatf("%0d decoded jobs, %0d checked by the hard-decision monitor", decoded_seen,
                        hd_monitor.info_checks - info_base));
    end
    $display("APPROX %s exact split %0d exact full %0d approximate split %0d approximate full %0d",
             name, reached[0][0], reached[0][1], reached[1][0], reached[1][1]);
    $display("APPROX %s rejects %0d twins apart split %0d full %0d, alike split %0d full %0d", name,
             rejects_seen, apart[TWINS][0], apart[TWINS][1], alike[TWINS][0], alike[TWINS][1]);
    for (int kind = LOW_BITS; kind <= NEW_DEFAULT; kind++) begin
      if (apart[kind][0] + apart[kind][1] + alike[kind][0] + alike[kind][1] == 0) continue;
      $display("APPROX %s %s pairs apart split %0d full %0d, alike split %0d full %0d", name,
               kind_name(kind), apart[kind][0], apart[kind][1], alike[kind][0], alike[kind][1]);
    end
  endtask

  // code loading
  function string overrides(int approx, int d_split = -1, int d_full = -1, string extra = "");
    string text;
    text = $sformatf("approx=%0d", approx);
    if (d_split >= 0) text = {text, $sformatf(" d_split=%0d", d_split)};
    if (d_full >= 0) text = {text, $sformatf(" d_full=%0d", d_full)};
    if (extra != "") text = {text, " ", extra};
    return text;
  endfunction

  function void remember(dj_code_info code, logic [31:0] word);
    loaded_q.push_back(code);
    check_word_q.push_back(word);
  endfunction

  function logic [31:0] image_check_word(string case_name, string text);
    tab_word_t words[$];
    env.model.image(case_name, text, words);
    foreach (words[w]) begin
      if (words[w].region == 32'(TAB_PARAM) && words[w].index == 4) return words[w].data;
    end
    tb_fail($sformatf("model image of %s %s has no parameter index 4", case_name, text));
    return '0;
  endfunction

  task automatic load(int slot, string case_name, int approx, int d_split = -1, int d_full = -1,
                      string extra = "");
    string text;
    text = overrides(approx, d_split, d_full, extra);
    env.load_code(slot, case_name, text);
    remember(env.code_of(slot), image_check_word(case_name, text));
  endtask

  // into the shadow bank only, for a commit with jobs in flight
  task automatic load_shadow(int slot, string case_name, int approx, int d_split, int d_full);
    string text;
    int refused;
    text = overrides(approx, d_split, d_full);
    env.write_image(slot, case_name, text, refused);
    if (refused != 0) begin
      tb_fail($sformatf("%0d writes to the shadow bank of slot %0d refused", refused, slot));
    end
    remember(env.bank_info[slot][1-env.active_bank[slot]], image_check_word(case_name, text));
  endtask

  // every word of the image but parameter index 4
  task automatic load_without_check_word(int slot, string case_name);
    tab_word_t words[$];
    dj_code_info info;
    int refused;
    bit accepted;
    env.model.image(case_name, "", words);
    words = words.find(word) with (!(word.region == 32'(TAB_PARAM) && word.index == 4));
    env.drop_unheld(words);
    info = new();
    info.case_name = case_name;
    info.overrides = "without index 4";
    info.from_image(words);
    env.write_words(slot, words, refused);
    if (refused != 0) tb_fail($sformatf("%0d table writes refused without index 4", refused));
    env.shadow_pending[slot] = info;
    env.bank_info[slot][1-env.active_bank[slot]] = info;
    hd_monitor.banks[slot][1-env.active_bank[slot]] = info;
    env.commit(slot, accepted);
    if (!accepted) tb_fail($sformatf("commit of %s without index 4 refused", case_name));
    remember(info, '0);
  endtask

  // choice of a job as resolved at its push
  function logic [31:0] check_word_of(dj_code_info code);
    foreach (loaded_q[n]) if (loaded_q[n] == code) return check_word_q[n];
    tb_fail({"no parameter index 4 known for ", code.describe()});
    return '0;
  endfunction

  function bit approx_default(int slot);
    logic [31:0] word;
    word = check_word_of(env.code_of(slot));
    return word[16];
  endfunction

  function bit approx_of(dj_job job);
    logic [31:0] word;
    word = check_word_of(job.code);
    return job.desc[13:12] == 2'd2 || (job.desc[13:12] == 2'd0 && word[16]);
  endfunction

  function bit full_of(dj_job job);
    return job.desc[9:8] == 2'd2 || (job.desc[9:8] == 2'd0 && job.code.full_default != 0);
  endfunction

  // check value for a choice, the slot default half the time when it gives the same
  function int check_for(int slot, bit approx);
    if (approx_default(slot) == approx && chance(50)) return 0;
    return approx ? 2 : 1;
  endfunction

  function void tally();
    for (int n = tallied; n < sb.finished_q.size(); n++) begin
      dj_job job;
      bit approx;
      bit full;
      job = sb.finished_q[n];
      if (job.reject) begin
        rejects_seen++;
      end else begin
        decoded_seen++;
        approx = approx_of(job);
        full = full_of(job);
        reached[approx][full]++;
      end
    end
    tallied = sb.finished_q.size();
  endfunction

  function string mode_name(bit full);
    if (full) return "full";
    return "split";
  endfunction

  function string check_name(bit approx);
    if (approx) return "approximate";
    return "exact";
  endfunction

  function void need(bit approx, bit full, int unsigned count);
    if (reached[approx][full] < count) begin
      tb_fail($sformatf("%0d %s %s-mode jobs decoded, the test needs %0d", reached[approx][full],
                        check_name(approx), mode_name(full), count));
    end
  endfunction

  // jobs and frames
  task automatic submit(logic [31:0] descriptor, dj_frame frame, output dj_job job,
                        input int gap_percent = 0);
    env.push(descriptor, job);
    env.send(frame, gap_percent);
  endtask

  function dj_frame copy(dj_frame frame);
    dj_frame twin;
    twin = new();
    twin.llr = frame.llr;
    twin.kind = frame.kind;
    twin.noiseless = frame.noiseless;
    twin.have_codeword = frame.have_codeword;
    twin.info = frame.info;
    twin.tx = frame.tx;
    twin.all_zero = frame.all_zero;
    return twin;
  endfunction

  function void pair_up(int kind, dj_job first, dj_job second);
    pair_q.push_back('{first: first, second: second, kind: kind});
  endfunction

  // the same frame as an exact and an approximate job of one mode
  task automatic twins(int slot, int limit, int mode, bit et, dj_frame frame, bit cpl = 0);
    dj_job exact;
    dj_job approx;
    submit(env.desc(slot, limit, mode, et, cpl, -1, check_for(slot, 0)), frame, exact);
    submit(env.desc(slot, limit, mode, et, cpl, -1, check_for(slot, 1)), copy(frame), approx);
    pair_up(TWINS, exact, approx);
  endtask

  // whether the model's results of two jobs differ anywhere but the tag
  function bit results_differ(dj_job first, dj_job second);
    if (first.user[47:32] != second.user[47:32] || first.user[15:0] != second.user[15:0]) return 1;
    if (first.data.size() != second.data.size()) return 1;
    foreach (first.data[n]) if (first.data[n] != second.data[n]) return 1;
    return 0;
  endfunction

  function string kind_name(int kind);
    case (kind)
      TWINS: return "twin";
      LOW_BITS: return "offset above M and its low bits";
      OLD_DEFAULT: return "old default and opposite";
      default: return "new default and opposite";
    endcase
  endfunction

  function void compare_pairs();
    while (pair_q.size() > 0) begin
      job_pair_t pair;
      bit full;
      pair = pair_q.pop_front();
      if (!pair.first.paired || !pair.second.paired) tb_fail("paired job never given its frame");
      full = full_of(pair.first);
      if (results_differ(pair.first, pair.second)) apart[pair.kind][full]++;
      else alike[pair.kind][full]++;
    end
  endfunction

  // a model result that differs within a pair, so that the stimulus can tell the two apart
  function void need_apart(int kind, bit full, int unsigned count);
    if (apart[kind][full] < count) begin
      tb_fail($sformatf("%0d of %0d %s-mode %s frames decode differently in the model, need %0d",
                        apart[kind][full], apart[kind][full] + alike[kind][full],
                        mode_name(full), kind_name(kind), count));
    end
  endfunction

  function int draw_mode();
    return int'(urange(0, 2));
  endfunction

  // Codeword signs with some errors and magnitudes of a few channel steps. Kind 0 has equal
  // magnitudes, kind 1 one or two steps, kind 2 one or two steps in one partition and two or
  // three in the others, so that the row minimum is often tied inside that partition alone.
  function dj_frame tie_frame(int slot, int kind, int error_percent);
    dj_frame frame;
    dj_code_info code;
    int unit;
    int parts;
    int low;
    bit wrong;
    code = env.code_of(slot);
    frame = env.encoded_frame(slot, 0.0, 1);
    unit = 1 << code.llr_shift;
    parts = int'(env.cfg.parts);
    low = int'(urange(0, parts - 1));
    wrong = 0;
    foreach (frame.llr[n]) begin
      int steps;
      bit error;
      case (kind)
        0: steps = 2;
        1: steps = int'(urange(1, 2));
        default: steps = ((n / code.z) % parts == low) ? int'(urange(1, 2)) : int'(urange(2, 3));
      endcase
      error = chance(error_percent);
      wrong |= error;
      frame.llr[n] = byte'((frame.tx[n] ^ error) ? -steps * unit : steps * unit);
    end

    // one wrong sign at least, so that the second iteration runs on the tied row states
    if (!wrong) frame.llr[0] = -frame.llr[0];
    frame.noiseless = 0;
    case (kind)
      0: frame.kind = "equal magnitudes";
      1: frame.kind = "magnitudes of one and two steps";
      default: frame.kind = $sformatf("one or two steps in partition %0d, two or three elsewhere",
                                      low);
    endcase
    return frame;
  endfunction

  // Row parts whose smallest magnitude is held twice within the part, rows whose smallest
  // magnitude is held by two partitions, and rows whose smallest magnitude is held twice by one
  // partition and by no other. Only for codes sent without shortening or puncturing, where
  // frame positions are codeword positions.
  function void count_ties(dj_code_info code, dj_frame frame, output int part_ties,
                           output int row_ties, output int owner_ties);
    int parts;
    parts = int'(env.cfg.parts);
    part_ties = 0;
    row_ties = 0;
    owner_ties = 0;
    for (int i = 0; i < code.mb; i++) begin
      for (int r = 0; r < code.z; r++) begin
        int row_min;
        int holders;
        int holder_hits;
        row_min = 256;
        holders = 0;
        holder_hits = 0;
        for (int p = 0; p < parts; p++) begin
          int smallest;
          int hits;
          smallest = 256;
          hits = 0;
          for (int j = p; j < code.nb; j += parts) begin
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
          if (hits > 1) part_ties++;
          if (smallest < row_min) begin
            row_min = smallest;
            holders = 1;
            holder_hits = hits;
          end else if (smallest == row_min) begin
            holders++;
          end
        end
        if (holders > 1) row_ties++;
        if (holders == 1 && holder_hits > 1) owner_ties++;
      end
    end
  endfunction

  task automatic finish(int timeout = 400000);
    env.wait_done(timeout);
    if (env.cq.enabled) begin
      env.cq.enabled = 0;
      env.wait_cycles(60);
      env.drain_cq();
    end
    env.check_idle();
    compare_pairs();
    tally();
  endtask

  task automatic reset(int cycles);
    tally();
    env.reset_block(cycles);
    tallied = 0;
    pair_q.delete();
  endtask

  // random jobs with every check value over the loaded slots
  task automatic traffic(int count, int slots[$], real snrs[$], int outstanding, bit rsvd_bits = 0,
                         int gap_percent = 0);
    for (int n = 0; n < count; n++) begin
      int slot;
      logic [31:0] descriptor;
      env.throttle(outstanding);
      slot = slots[urange(0, slots.size() - 1)];
      descriptor = env.desc(slot, chance(30) ? 0 : int'(urange(1, 12)), draw_mode(), chance(60),
                            env.cq.enabled && chance(50), -1, int'(urange(0, 2)));
      if (rsvd_bits) descriptor[15:14] = 2'(urange(0, 3));
      env.job_with_frame(descriptor, env.encoded_frame(slot, snrs[urange(0, snrs.size() - 1)]),
                         chance(20) ? gap_percent : 0);
    end
  endtask

  // exact and approximate partners in the two decoding slots
  task automatic t_interleave();
    bit slow_approx[4] = '{0, 1, 1, 0};
    int slow_mode[4] = '{1, 2, 1, 2};
    load(0, env.case_short, 0);
    load(1, "c1920", 1, -1, -1, "mode=1");

    // one partner ends at iteration 1 while the other runs to its limit
    for (int n = 0; n < 8; n++) begin
      dj_job slow;
      dj_job quick;
      int slow_slot;
      int quick_slot;
      dj_cpl_t slow_user;
      dj_cpl_t quick_user;
      slow_slot = int'(urange(0, 1));
      quick_slot = int'(urange(0, 1));
      submit(env.desc(slow_slot, 20, slow_mode[n%4], 1, 0, -1,
                      check_for(slow_slot, slow_approx[n%4])),
             env.encoded_frame(slow_slot, -1.0), slow);
      submit(env.desc(quick_slot, 20, 3 - slow_mode[n%4], 1, 0, -1,
                      check_for(quick_slot, !slow_approx[n%4])),
             env.encoded_frame(quick_slot, 0.0, 1), quick);
      env.wait_done();
      slow_user = slow.user;
      if (slow_user.iters != 20) begin
        tb_fail($sformatf("pair %0d: the noisy frame ends at iteration %0d in the model", n,
                          slow_user.iters));
      end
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
    tally();
    need(0, 0, 4);
    need(0, 1, 4);
    need(1, 0, 4);
    need(1, 1, 4);

    // Both partners noisy, the quick one stopping at a limit of 4, so that each choice shows in
    // its own result. Each frame then comes again under the other check node.
    for (int n = 0; n < 8; n++) begin
      dj_frame frames[2];
      dj_job first[2];
      dj_job again[2];
      int slots[2];
      int limits[2];
      int modes[2];
      bit choices[2];
      slots = '{n % 2, 1 - n % 2};
      limits = '{12, 4};
      modes = '{slow_mode[n%4], 3 - slow_mode[n%4]};
      choices = '{slow_approx[n%4], !slow_approx[n%4]};
      foreach (frames[k]) frames[k] = env.encoded_frame(slots[k], -1.0);
      foreach (first[k]) begin
        submit(env.desc(slots[k], limits[k], modes[k], 1, 0, -1, check_for(slots[k], choices[k])),
               frames[k], first[k]);
      end
      env.wait_done();
      foreach (again[k]) begin
        submit(env.desc(slots[k], limits[k], modes[k], 1, 0, -1, check_for(slots[k], !choices[k])),
               copy(frames[k]), again[k]);
      end
      env.wait_done();
      if (first[1].done_order > first[0].done_order || again[1].done_order > again[0].done_order)
      begin
        tb_fail($sformatf("noisy pair %0d: the job at limit 4 finished after its partner", n));
      end
      foreach (first[k]) pair_up(TWINS, first[k], again[k]);
    end
    finish();
    need_apart(TWINS, 0, 4);
    need_apart(TWINS, 1, 4);

    // both partners noisy, each frame under both check nodes
    for (int n = 0; n < 6; n++) begin
      int slot;
      slot = n % 2;
      twins(slot, 12, (n / 3) + 1, 1, env.encoded_frame(slot, 3.0));
    end
    finish();
    need_apart(TWINS, 0, 1);
    need_apart(TWINS, 1, 1);

    // random traffic over both slots and every check value
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    env.sink.set_mode(SINK_RANDOM);
    traffic(12, '{0, 1}, '{3.5, 4.5, 6.0}, 6, 0, 20);
    env.sink.set_mode(SINK_ALWAYS);
    traffic(12, '{0, 1}, '{3.0, 5.0, 7.0}, 2);
    finish();
  endtask

  // offsets at the ends of their range, the fourth check value, a commit with jobs in flight
  task automatic t_offsets();
    int d_values[4];
    env.cq.enabled = 1;
    sb.cpl_drained = 1;

    // 0, M, M + 1 and 31 in each mode, split and full offsets different
    d_values = '{0, top, (top < 31) ? top + 1 : 31, 31};
    for (int round = 0; round < 5; round++) begin
      int d_split;
      int d_full;
      int unsigned earlier[2];
      d_split = (round < 4) ? d_values[round] : int'(urange(1, 30));
      d_full = (round < 4) ? d_values[(round+1)%4] : int'(urange(1, 30));
      earlier[0] = apart[TWINS][0];
      earlier[1] = apart[TWINS][1];
      load(0, env.case_short, round % 2, d_split, d_full);
      for (int n = 0; n < 6; n++) begin
        twins(0, urange(4, 10), (n % 2) + 1, chance(50), env.encoded_frame(0, 3.0 + 0.25 * (n / 2)),
              chance(50));
      end
      env.job_with_frame(env.desc(0, 8, 0, 1, 1, -1, check_for(0, 1)), env.encoded_frame(0, 4.0));
      finish();
      env.cq.enabled = 1;
      if (apart[TWINS][0] == earlier[0] || apart[TWINS][1] == earlier[1]) begin
        tb_fail($sformatf("offsets %0d split and %0d full: %0d split and %0d full twins apart",
                          d_split, d_full, apart[TWINS][0] - earlier[0],
                          apart[TWINS][1] - earlier[1]));
      end
    end

    // M + 1 against 0, its value cut to the magnitude width, which a 6-bit build cannot express
    if (top < 31) begin
      load(0, env.case_short, 1, top + 1, top + 1);
      load(1, env.case_short, 1, 0, 0);
      for (int n = 0; n < 6; n++) begin
        dj_frame frame;
        dj_job above;
        dj_job cut;
        int limit;
        bit et;
        frame = env.encoded_frame(0, 3.0 + 0.25 * (n / 2));
        limit = int'(urange(4, 10));
        et = chance(50);
        submit(env.desc(0, limit, (n % 2) + 1, et, chance(50), -1, 2), frame, above);
        submit(env.desc(1, limit, (n % 2) + 1, et, chance(50), -1, 2), copy(frame), cut);
        pair_up(LOW_BITS, above, cut);
      end
      finish();
      env.cq.enabled = 1;
      need_apart(LOW_BITS, 0, 1);
      need_apart(LOW_BITS, 1, 1);
    end

    // the fourth check value alone, then among normal jobs in push order
    env.clear_err();
    for (int n = 0; n < 3; n++) begin
      env.job_with_frame(env.desc(0, 6, n, 1, 1, -1, n), env.encoded_frame(0, 5.0));
    end
    env.wait_done();
    env.expect_err_bit(ERR_REJECT, 0, "jobs with check values 0 to 2");
    env.job_with_frame(env.desc(0, 6, 1, 1, 1, -1, 3), env.random_frame(64 * urange(1, 40), 100));
    env.wait_done();
    env.expect_err_bit(ERR_REJECT, 1, "a job with check value 3");
    env.clear_err();
    env.sink.set_mode(SINK_RANDOM);
    for (int n = 0; n < 16; n++) begin
      env.throttle(8);
      case (urange(0, 3))
        0: env.job_with_frame(env.desc(0, 0, draw_mode(), chance(50), chance(50), -1, 3),
                              env.random_frame(64 * urange(1, 40), 100), 20);
        1: env.job_with_frame(env.desc(0, 0, 3, chance(50), chance(50), -1, urange(0, 3)),
                              env.random_frame(64 * urange(1, 40), 100), 20);
        default: env.job_with_frame(env.desc(0, urange(2, 8), draw_mode(), chance(50), chance(50),
                                             -1, urange(0, 2)), env.encoded_frame(0, 4.5), 20);
      endcase
    end
    env.job_with_frame(env.desc(0, 0, 1, 1, 1, -1, 3), env.random_frame(64, 100));
    env.job_with_frame(env.desc(0, 6, 2, 1, 1, -1, 2), env.encoded_frame(0, 4.0));
    finish();
    env.sink.set_mode(SINK_ALWAYS);
    env.expect_err_bit(ERR_REJECT, 1, "jobs with check value 3 among normal jobs");
    env.check_stats();
    if (rejects_seen < 2) tb_fail("fewer than two reject jobs ran");

    // a commit that changes the default and the offsets, both ways
    for (int round = 0; round < 2; round++) begin
      bit accepted;
      dj_job old_q[$];
      dj_frame frame_q[$];
      longint unsigned committed;
      int unsigned late;
      load(2, env.case_short, round, int'(urange(1, 6)), int'(urange(1, 6)));
      load_shadow(2, env.case_short, 1 - round, int'(urange(8, 31)), int'(urange(8, 31)));
      env.sink.set_mode(SINK_GATED);

      // default jobs on the old bank, each next to a job of the other choice
      for (int n = 0; n < 4; n++) begin
        dj_frame frame;
        dj_job plain;
        dj_job other;
        frame = env.encoded_frame(2, 3.0 + 0.25 * n);
        env.push(env.desc(2, 8, (n % 2) + 1, 1, 0, -1, 0), plain);
        env.push(env.desc(2, 8, (n % 2) + 1, 1, 0, -1, (round == 1) ? 1 : 2), other);
        pair_up(OLD_DEFAULT, plain, other);
        old_q.push_back(plain);
        frame_q.push_back(frame);
        frame_q.push_back(copy(frame));
      end

      // Only the first pair's frames go before the commit. The other old jobs are then
      // admitted after it, where a choice read from the active bank would be the new one.
      env.send(frame_q.pop_front());
      env.send(frame_q.pop_front());
      env.commit(2, accepted);
      committed = env.vif.cycle;
      if (!accepted) tb_fail("commit of slot 2 refused with the old bank bound");
      env.expect_tab_status(2, 1, "commit with jobs bound to the old bank");
      foreach (frame_q[n]) env.send(frame_q[n]);

      // the same on the new bank, in flight with the old jobs
      for (int n = 0; n < 4; n++) begin
        dj_frame frame;
        dj_job plain;
        dj_job other;
        frame = env.encoded_frame(2, 3.0 + 0.25 * n);
        submit(env.desc(2, 8, (n % 2) + 1, 1, 0, -1, 0), frame, plain);
        submit(env.desc(2, 8, (n % 2) + 1, 1, 0, -1, (round == 1) ? 2 : 1), copy(frame), other);
        pair_up(NEW_DEFAULT, plain, other);
      end
      env.sink.set_mode(SINK_RANDOM);
      finish();

      late = 0;
      foreach (old_q[n]) if (old_q[n].frame.last_cycle > committed) late++;
      if (late == 0) begin
        tb_fail($sformatf("commit round %0d: every old default job was in before it", round));
      end
    end
    env.sink.set_mode(SINK_ALWAYS);
    need_apart(OLD_DEFAULT, 0, 1);
    need_apart(OLD_DEFAULT, 1, 1);
    need_apart(NEW_DEFAULT, 0, 1);
    need_apart(NEW_DEFAULT, 1, 1);
    need(1, 0, 8);
    need(1, 1, 8);
  endtask

  // tied minima within and across partitions, exact and approximate twins
  task automatic t_ties();
    string cases[2];
    int totals[3];
    totals = '{0, 0, 0};
    cases = '{env.case_short, env.smallest_case()};
    foreach (cases[c]) begin
      int d_values[3];
      d_values = '{1, 3, int'(urange(2, 31))};
      foreach (d_values[v]) begin
        dj_code_info code;
        load(0, cases[c], v % 2, d_values[v], d_values[(v+1)%3]);
        code = env.code_of(0);
        if (code.n_short != 0 || code.q != 0) tb_fail({"tie frames need an unshortened code, not ",
                                                       code.describe()});
        for (int n = 0; n < 6; n++) begin
          dj_frame frame;
          int ties[3];
          frame = tie_frame(0, n / 2, int'(urange(3, 6)));
          count_ties(code, frame, ties[0], ties[1], ties[2]);
          if ((n < 4) ? (ties[0] == 0 || ties[1] == 0) : ties[2] == 0) begin
            tb_fail($sformatf({"%s frame on %s: %0d row parts tied within, %0d rows across, ",
                               "%0d rows tied inside one partition alone"}, frame.kind,
                              code.describe(), ties[0], ties[1], ties[2]));
          end
          foreach (ties[t]) totals[t] += ties[t];
          twins(0, urange(3, 10), (n % 2) + 1, chance(70), frame);
        end
      end
      finish();
    end
    $display("APPROX approx_ties ties within a part %0d, across parts %0d, in one part alone %0d",
             totals[0], totals[1], totals[2]);
    need_apart(TWINS, 0, 4);
    need_apart(TWINS, 1, 2);
    need(0, 0, 10);
    need(0, 1, 10);
    need(1, 0, 10);
    need(1, 1, 10);
  endtask

  function bit admitted(dj_job job);
    foreach (hd_monitor.admitted_q[n]) begin
      if (hd_monitor.admitted_q[n].tag == int'(job.desc[31:16])) return 1;
    end
    return 0;
  endfunction

  // reset with approximate jobs queued, held and decoding
  task automatic t_reset();
    dj_job job;
    dj_job held;
    logic [31:0] status;
    int unsigned decoded_before;
    int unsigned outputs_before;

    // both banks of slot 0 approximate by default
    load(0, env.case_short, 1, 2, 3);
    load(0, env.case_short, 1, top, 1);
    env.sink.set_mode(SINK_GATED);
    for (int n = 0; n < 6; n++) begin
      env.push(env.desc(0, 6, (n % 2) + 1, 1, 0, -1, (n % 3 == 0) ? 2 : 0), job);
    end
    for (int n = 0; n < 3; n++) env.send(env.encoded_frame(0, 4.0));
    while (env.sink.stall_run < 50) env.wait_cycles(1);
    host.read_value(REG_Q_STATUS, status);
    if (status[7:0] < 2) tb_fail($sformatf("only %0d jobs queued before the reset", status[7:0]));
    reset(3);
    env.sink.set_mode(SINK_ALWAYS);
    host.read_expect(REG_Q_STATUS, 0, '1, "Q_STATUS after reset");
    host.read_expect(REG_TAB_STATUS, 0, '1, "TAB_STATUS after reset");
    host.read_expect(REG_ERR, 0, '1, "ERR_STATUS after reset");
    host.read_expect(REG_STATUS, 1, '1, "STATUS after reset");
    env.wait_cycles(500);
    if (sb.outputs != 0) tb_fail("output after reset with nothing pushed");

    // index 4 unwritten since reset acts as zero: exact by default, offsets 0
    load_without_check_word(0, env.case_short);
    for (int n = 0; n < 4; n++) begin
      twins(0, 8, (n % 2) + 1, 1, env.encoded_frame(0, 3.0 + 0.25 * n));
    end
    env.job_with_frame(env.desc(0, 8, 1, 1, 0, -1, 0), env.encoded_frame(0, 4.0));
    env.job_with_frame(env.desc(0, 8, 2, 1, 0, -1, 0), env.encoded_frame(0, 4.0));
    finish();
    decoded_before = decoded_seen;

    // reset while an approximate job decodes, with more queued behind it
    outputs_before = sb.outputs;
    load(0, env.case_short, 1, top - 1, 2);
    env.push(env.desc(0, 31, 1, 0, 0, -1, 0), held);
    env.send(env.encoded_frame(0, -1.0));
    for (int n = 0; n < 3; n++) env.push(env.desc(0, 8, 2, 1, 0, -1, 2), job);
    env.send(env.encoded_frame(0, 4.0));
    for (int cycles = 0; !admitted(held); cycles++) begin
      if (cycles > 5000) tb_fail("the 31-iteration job was never admitted to decoding");
      env.wait_cycles(1);
    end
    env.wait_cycles(urange(20, 200));
    if (sb.outputs != outputs_before) tb_fail("the decoding job left before the reset");
    host.read_value(REG_Q_STATUS, status);
    if (status[7:0] == 0) tb_fail("no approximate job queued behind the decoding one");
    reset(urange(1, 4));
    env.wait_cycles(200);
    if (sb.outputs != 0) tb_fail("output after the second reset with nothing pushed");

    // approximate traffic after the reset
    load(0, env.case_short, 1);
    load(1, "w4", 0, 5, 6);
    env.cq.enabled = 1;
    sb.cpl_drained = 1;
    for (int n = 0; n < 12; n++) begin
      int slot;
      env.throttle(6);
      slot = n % 2;
      env.job_with_frame(env.desc(slot, urange(3, 10), (n / 2) % 3, chance(60), chance(50), -1,
                                  check_for(slot, n % 6 != 3)),
                         env.encoded_frame(slot, real'(urange(35, 60)) / 10.0));
    end
    finish();
    if (decoded_seen - decoded_before < 12) tb_fail("traffic after the reset did not decode");
    need(1, 0, 6);
    need(1, 1, 4);
    need_apart(TWINS, 0, 1);
    need_apart(TWINS, 1, 1);
  endtask

  // long random traffic over several codes, defaults and offsets
  task automatic t_random();
    string cases[$];
    int slots[$];
    cases = '{env.case_short, "c1920", "w4", env.smallest_case()};
    if (env.cfg.lanes >= 80) cases.push_back("z80");
    foreach (cases[n]) slots.push_back(n);
    for (int phase = 0; phase < 3; phase++) begin
      foreach (cases[n]) begin
        int d_split;
        int d_full;
        d_split = chance(50) ? -1 : int'(urange(0, 31));
        d_full = chance(50) ? -1 : int'(urange(0, 31));
        load(n, cases[n], int'(chance(50)), d_split, d_full, $sformatf("mode=%0d", chance(30)));
      end
      env.cq.enabled = 1;
      sb.cpl_drained = 1;
      env.sink.set_mode((phase == 1) ? SINK_ALWAYS : SINK_RANDOM);
      traffic(20, slots, '{3.0, 4.0, 5.0, 6.5, 8.0}, (phase == 1) ? 3 : 6, 1, 20);
      finish();
    end
    env.check_stats();
    need(0, 0, 3);
    need(0, 1, 3);
    need(1, 0, 3);
    need(1, 1, 3);
  endtask
endclass
