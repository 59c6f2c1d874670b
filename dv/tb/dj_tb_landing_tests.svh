// commits at the shortest spacing behind parameter words
class dj_landing_tests extends dj_tab_tests;
  int unsigned behind_refused;
  int unsigned behind_accepted;
  int unsigned neighbour_commits;
  int behind_at[$];
  longint unsigned gap_min = 64'hffff_ffff;
  longint unsigned gap_max;

  function new(dj_env env_in, dj_enc_tests enc_tests);
    super.new(env_in, enc_tests);
  endfunction

  static task automatic start(dj_env env_in, dj_enc_tests enc_tests, string name);
    dj_landing_tests tests;
    tests = new(env_in, enc_tests);
    case (name)
      "tab_landing": tests.t_landing();
      default: tb_fail({"unknown test ", name});
    endcase
  endtask

  function string landing_overrides(int slot, int round, int n_short);
    return $sformatf("n_short=%0d q=0 llr_shift=%0d k_split=%0d k_full=%0d mode=%0d", n_short,
                     (slot + round) % 4, 2 + (3 * slot + round) % 7, 2 + (5 * slot + round) % 7,
                     (slot + round) % 2);
  endfunction

  // one field set so that validation refuses the bank
  function tab_word_t invalid_word(dj_tab_code code, int index);
    tab_word_t word;
    word = param_word(code, index);
    case (index)
      0: word.data[6:0] = 7'd1;
      1: word.data[3:0] = 4'd0;
      2: word.data[22:16] = 7'd127;
      3: word.data[3:0] = 4'd9;
      default: word.data[10:8] = 3'd7;
    endcase
    return word;
  endfunction

  function void commit_now(ref dj_reg_write writes[$], input int slot, input bit refuse,
                           input string what);
    if (writes.size() > 0 && writes[writes.size()-1].addr == REG_TAB_DATA) begin
      behind_at.push_back(writes.size());
      if (refuse) behind_refused++;
      else behind_accepted++;
    end
    bank_commit(writes, slot, refuse, what);
  endfunction

  // cycles from the acceptance of each word to that of the commit behind it
  task automatic landing_burst(dj_reg_write writes[$], string what, logic [31:0] errors_wanted);
    burst(writes);
    foreach (behind_at[n]) begin
      longint unsigned gap;
      gap = accept_cycles[behind_at[n]] - accept_cycles[behind_at[n]-1];
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
    behind_at.delete();
    bank_check(what, errors_wanted);
  endtask

  task automatic t_landing();
    dj_tab_code codes[8][2];
    dj_tab_code variant[8];
    int words[6] = '{0, 1, 2, 3, 8, 9};
    int spoilt[8];
    enc.start();
    env.sink.set_mode(SINK_RANDOM);
    env.sink.ready_percent = 70;
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 80;

    for (int slot = 0; slot < 8; slot++) begin
      for (int round = 0; round < 2; round++) begin
        codes[slot][round] = bank_code("s8", landing_overrides(slot, round, 4 * slot + 2 * round + 1),
                                       2 * slot + round + 1);
        if (codes[slot][round].info.nfix < 2) tb_fail({"too few list words in ", codes[slot][round].describe()});
      end
      variant[slot] = bank_variant(codes[slot][0], landing_overrides(slot, 0, 4 * slot + 21));
    end

    // Rounds 0 and 1 load bank 1, then bank 0, of every slot, the first time with the word at
    // index first invalid and last. The valid word then goes in right ahead of the accepted
    // commit, on odd slots with the same word made invalid for the next slot in between. The new
    // shadow then gets the word at index second invalid right ahead of a refused commit, on
    // even slots with the valid word for the next slot in between. In round 1 that shadow holds
    // the whole round 0 image, so only the invalid word can refuse it.
    for (int round = 0; round < 2; round++) begin
      for (int slot = 0; slot < 8; slot++) begin
        dj_reg_write writes[$];
        tab_word_t part[$];
        dj_tab_code code;
        int first;
        int second;
        int next;
        next = (slot + 1) % 8;
        code = codes[slot][round];
        first = words[(2 * slot + round) % 6];
        second = words[(slot + 5 * round) % 6];
        spoilt[slot] = second;

        bank_drain('{slot, next});
        bank_part(code, 0, 0, part);
        bank_segment(writes, slot, part);
        bank_part(code, 1, 16'(1) << first, part);
        bank_segment(writes, slot, part);
        bank_segment(writes, slot, '{invalid_word(code, first)});
        set_shadow(slot, code);
        commit_now(writes, slot, 1, $sformatf("round %0d, word %0d invalid", round, first));
        landing_burst(writes, $sformatf("round %0d, slot %0d with word %0d invalid", round, slot, first),
                      32'(1) << ERR_COMMIT);

        writes.delete();
        bank_segment(writes, slot, '{param_word(code, first)});
        if (slot % 2 == 1) begin
          bank_segment(writes, next, '{invalid_word(code, first)});
          neighbour_commits++;
        end
        commit_now(writes, slot, 0, $sformatf("round %0d, word %0d written", round, first));
        bank_segment(writes, slot, '{invalid_word(codes[slot][0], second)});
        if (slot % 2 == 0) begin
          bank_segment(writes, next, '{param_word(codes[slot][0], second)});
          neighbour_commits++;
        end
        commit_now(writes, slot, 1, $sformatf("round %0d, word %0d of the new shadow invalid", round,
                                              second));
        landing_burst(writes, $sformatf("round %0d, slot %0d with word %0d written", round, slot, first),
                      32'(1) << ERR_COMMIT);
        bank_jobs(slot, round == 1);
      end
    end

    // Round 2 brings back every round 0 bank with a new n_short, the spoilt word last. Round 3
    // returns to the round 1 banks, unchanged on odd slots, and on even slots behind a refused
    // and a restored word.
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      tab_word_t part[$];
      bank_drain('{slot});
      bank_part(variant[slot], 1, 16'(1) << spoilt[slot], part);
      bank_segment(writes, slot, part);
      bank_segment(writes, slot, '{param_word(variant[slot], spoilt[slot])});
      set_shadow(slot, variant[slot]);
      commit_now(writes, slot, 0, $sformatf("round 0 bank with word %0d written", spoilt[slot]));
      landing_burst(writes, $sformatf("round 2, slot %0d", slot), 0);
      bank_jobs(slot, 1);
      if (slot % 2 == 0) bank_codeword(slot);
    end
    for (int slot = 0; slot < 8; slot++) begin
      dj_reg_write writes[$];
      int third;
      third = words[(slot + 3) % 6];
      bank_drain('{slot});
      if (slot % 2 == 0) begin
        bank_segment(writes, slot, '{invalid_word(codes[slot][1], third)});
        commit_now(writes, slot, 1, $sformatf("round 1 bank with word %0d invalid", third));
        bank_segment(writes, slot, '{param_word(codes[slot][1], third)});
      end
      commit_now(writes, slot, 0, "round 1 bank again");
      landing_burst(writes, $sformatf("round 3, slot %0d", slot),
                    (slot % 2 == 0) ? 32'(1) << ERR_COMMIT : 0);
      bank_jobs(slot, 0);
      if (slot % 2 == 1) bank_codeword(slot);
    end

    enc.wait_done(100000, "end of test");
    env.wait_done(200000, "end of test");
    env.check_idle();
    bank_check("the test", 0);

    // every code decoded and every codeword bound to the code of its commit
    foreach (env.sb.finished_q[n]) begin
      if (env.sb.finished_q[n].reject) tb_fail({env.sb.finished_q[n].name(), ": rejected"});
    end
    foreach (variant[slot]) begin
      dj_code_info used[3];
      used = '{codes[slot][0].info, codes[slot][1].info, variant[slot].info};
      foreach (used[k]) begin
        int jobs;
        jobs = 0;
        foreach (env.sb.finished_q[m]) if (env.sb.finished_q[m].code == used[k]) jobs++;
        if (jobs == 0) tb_fail({"no job decoded on ", used[k].describe()});
      end
    end
    foreach (bank_enc_words[n]) begin
      if (!bank_enc_words[n].bound || bank_enc_words[n].out == null) begin
        tb_fail({bank_enc_words[n].name(), ": not out"});
      end
      if (bank_enc_words[n].code != bank_enc_codes[n]) begin
        tb_fail({bank_enc_words[n].name(), ": not bound to ", bank_enc_codes[n].describe()});
      end
    end
    $display("TAB landing: %0d commits right behind a word (%0d refused, %0d accepted), %0d of them behind a word to the next slot, %0d to %0d cycles after the word, %0d jobs, %0d codewords",
             behind_refused + behind_accepted, behind_refused, behind_accepted, neighbour_commits,
             gap_min, gap_max, env.sb.outputs, bank_enc_words.size());
  endtask
endclass
