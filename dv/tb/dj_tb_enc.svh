// shifts and list positions of one table image, for the parity check
class dj_enc_table;
  int shift[6][72];
  int fix_column[NFIX_MAX];
  int fix_lane[NFIX_MAX];

  function void from_image(tab_word_t words[$]);
    foreach (words[w]) begin
      int index;
      index = int'(words[w].index);
      if (words[w].region == 1 && index / 128 < 6 && index % 128 < 72) begin
        shift[index/128][index%128] = int'(words[w].data[6:0]);
      end
      if (words[w].region == 0 && index >= 8 && index < 8 + NFIX_MAX) begin
        fix_lane[index-8]   = int'(words[w].data[6:0]);
        fix_column[index-8] = int'(words[w].data[10:8]);
      end
    end
  endfunction
endclass

// one codeword as it left the encoder output
class dj_enc_out;
  logic [ENC_DATA_W-1:0] beats[$];
  bit flags[$];
  longint unsigned first_cycle;
  longint unsigned last_cycle;
endclass

// one encoder input codeword as the driver sends it
class dj_enc_word;
  int slot;
  bit start = 1;
  int beats;
  bit info[];
  int gap_percent;
  bit random_user = 1;
  logic [ENC_DATA_W-1:0] driven[];
  string kind = "codeword";

  int unsigned index;
  bit bound;
  bit dropped;
  dj_code_info code;
  dj_enc_table table_data;
  dj_enc_out out;
  bit wrong_length;
  bit tx[];
  bit effective[];
  int unsigned epoch;
  longint unsigned first_cycle;
  longint unsigned last_cycle;

  function string name();
    return $sformatf("encoder codeword %0d (%s, slot %0d%s)", index, kind, slot,
                     (code == null) ? "" : {", ", code.describe()});
  endfunction
endclass

typedef class dj_enc_env;

class dj_enc_scoreboard;
  dj_model model;
  dj_enc_env enc;
  dj_enc_word expect_q[$];
  int unsigned started;
  int unsigned bound;
  int unsigned dropped;
  int unsigned strays;
  int unsigned sent;
  int unsigned outputs;
  int unsigned wrong_lengths;
  int unsigned parity_checks;
  bit parity_probed;
  longint unsigned first_beat_cycles[$];
  dj_enc_out last_out;

  function new(dj_model model_in, dj_enc_env enc_in);
    model = model_in;
    enc = enc_in;
  endfunction

  function void clear();
    expect_q.delete();
    bound = 0;
    sent = 0;
    outputs = 0;
  endfunction

  function int unsigned in_flight();
    return bound - outputs;
  endfunction

  // a start beat binds the slot's active bank
  function void word_started(dj_enc_word word, dj_code_info code);
    word.index = started;
    started++;
    if (!word.start) begin
      strays++;
      return;
    end
    dj_line_begin($sformatf("enc_start %0d", word.slot));
    void'(model.send());
    if (dj_tok(0) == "drop") begin
      word.dropped = 1;
      dropped++;
      return;
    end
    model.expect_word("ok");
    if (code == null) tb_fail($sformatf("model bound slot %0d, which the testbench never loaded", word.slot));
    word.bound = 1;
    word.code = code;
    word.table_data = enc.table_of(code);
    bound++;
  endfunction

  // the model encodes the beats as they were sent
  function void word_sent(dj_enc_word word);
    int beats_wanted;
    if (!word.bound) return;
    dj_line_begin($sformatf("enc_data %0d", word.driven.size()));
    dj_hex_begin();
    foreach (word.driven[beat]) begin
      for (int part = 0; part < ENC_DATA_W / 32; part++) dj_hex_push(int'(word.driven[beat][32*part+:32]), 32);
    end
    dj_hex_end();
    void'(model.send());
    model.expect_word("ecw");
    word.wrong_length = dj_tok_dec(1) != 0;
    word.tx = new[int'(dj_tok_dec(2))];
    foreach (word.tx[n]) word.tx[n] = dj_tok_bit(3, n) == 1;
    beats_wanted = (word.code.kout + ENC_DATA_W - 1) / ENC_DATA_W;
    if (word.wrong_length != (word.driven.size() != beats_wanted)) begin
      tb_fail($sformatf("%s: model length flag %0d for %0d beats against %0d", word.name(),
                        word.wrong_length, word.driven.size(), beats_wanted));
    end
    if (word.tx.size() != word.code.t) begin
      tb_fail($sformatf("%s: model gave %0d transmitted bits", word.name(), word.tx.size()));
    end
    word.effective = new[word.code.kout];
    foreach (word.effective[n]) begin
      word.effective[n] = (n / ENC_DATA_W < word.driven.size()) ? word.driven[n/ENC_DATA_W][n%ENC_DATA_W]
                                                                : 1'b0;
    end
    if (word.wrong_length) wrong_lengths++;
    sent++;
    expect_q.push_back(word);
  endfunction

  // full codeword with shortened bits zero and punctured bits from the input
  function void rebuild(dj_enc_word word, bit tx[], ref bit codeword[]);
    dj_code_info code;
    int tx_index;
    int info_index;
    code = word.code;
    codeword = new[code.n];
    tx_index = 0;
    info_index = 0;
    for (int column = 0; column < code.nb; column++) begin
      for (int lane = 0; lane < code.z; lane++) begin
        int position;
        position = column * code.z + lane;
        if (column < code.kb && lane < code.shortened_lanes(column)) begin
          codeword[position] = 0;
        end else if (column < code.kb && lane >= code.z - code.q) begin
          codeword[position] = word.effective[info_index++];
        end else begin
          codeword[position] = tx[tx_index++];
          if (column < code.kb) info_index++;
        end
      end
    end
  endfunction

  // first failing row of H, or -1
  function int failing_row(dj_enc_word word, bit codeword[]);
    dj_code_info code;
    code = word.code;
    for (int row = 0; row < code.mb; row++) begin
      for (int lane = 0; lane < code.z; lane++) begin
        bit parity;
        parity = 0;
        for (int column = 0; column < code.nb; column++) begin
          parity ^= codeword[column*code.z+(lane+word.table_data.shift[row][column])%code.z];
        end
        if (parity) return row * code.z + lane;
      end
    end
    return -1;
  endfunction

  // first information bit the codeword does not carry, or -1
  function int missing_info(dj_enc_word word, bit codeword[]);
    dj_code_info code;
    int info_index;
    code = word.code;
    info_index = 0;
    for (int position = 0; position < code.kb * code.z; position++) begin
      if (position % code.z < code.shortened_lanes(position / code.z)) continue;
      if (codeword[position] != word.effective[info_index]) return info_index;
      info_index++;
    end
    for (int f = 0; f < code.nfix; f++) begin
      int position;
      position = (code.kb + word.table_data.fix_column[f]) * code.z + word.table_data.fix_lane[f];
      if (codeword[position] != word.effective[info_index]) return info_index;
      info_index++;
    end
    return -1;
  endfunction

  function void output_word(dj_enc_out out);
    dj_enc_word word;
    int beats_wanted;
    bit seen[];
    bit codeword[];
    int row;
    int info_bit;
    if (expect_q.size() == 0) begin
      tb_fail($sformatf("encoder output of %0d beats with no codeword sent (%0d sent, %0d out)",
                        out.beats.size(), sent, outputs));
    end
    word = expect_q.pop_front();
    word.out = out;
    last_out = out;

    // length, TLAST and the length flag
    beats_wanted = (word.code.t + ENC_DATA_W - 1) / ENC_DATA_W;
    if (out.beats.size() != beats_wanted) begin
      tb_fail($sformatf("%s: TLAST on output beat %0d, expected on beat %0d", word.name(),
                        out.beats.size() - 1, beats_wanted - 1));
    end
    foreach (out.flags[beat]) begin
      if (out.flags[beat] != word.wrong_length) begin
        tb_fail($sformatf("%s: output TUSER %0d on beat %0d, expected %0d", word.name(),
                          out.flags[beat], beat, word.wrong_length));
      end
    end

    // parity and information from the output alone
    seen = new[word.code.t];
    foreach (seen[n]) seen[n] = out.beats[n/ENC_DATA_W][n%ENC_DATA_W];
    rebuild(word, seen, codeword);
    row = failing_row(word, codeword);
    info_bit = missing_info(word, codeword);

    // data against the model, padding included
    for (int n = 0; n < beats_wanted * ENC_DATA_W; n++) begin
      bit wanted;
      wanted = (n < word.code.t) ? word.tx[n] : 1'b0;
      if (out.beats[n/ENC_DATA_W][n%ENC_DATA_W] !== wanted) begin
        tb_fail($sformatf("%s: output bit %0d (beat %0d) is %0d, model %0d%s; H·c of the output %s",
                          word.name(), n, n / ENC_DATA_W, out.beats[n/ENC_DATA_W][n%ENC_DATA_W],
                          wanted, (n >= word.code.t) ? " (padding)" : "",
                          (row < 0) ? "is zero" : $sformatf("fails at row %0d", row)));
      end
    end
    if (row >= 0) tb_fail($sformatf("%s: H·c fails at row %0d on the model's codeword too", word.name(), row));
    if (info_bit >= 0) tb_fail($sformatf("%s: information bit %0d not carried", word.name(), info_bit));

    // the check must see a single flipped bit
    if (!parity_probed) begin
      codeword[word.code.n-1] ^= 1'b1;
      if (failing_row(word, codeword) < 0) tb_fail("parity check passed a codeword with a flipped bit");
      parity_probed = 1;
    end
    parity_checks++;

    dj_line_begin("enc_done");
    void'(model.send());
    model.expect_word("ok");
    first_beat_cycles.push_back(out.first_cycle);
    outputs++;
  endfunction
endclass

class dj_enc_driver;
  virtual dj_tb_if vif;
  dj_enc_scoreboard sb;
  dj_env env;
  mailbox #(dj_enc_word) words;
  int unsigned epoch;
  bit active;
  dj_enc_word current;
  int beats_taken;
  int unsigned cut_words;
  longint unsigned last_taken_cycle;

  function new(virtual dj_tb_if vif_in, dj_enc_scoreboard sb_in, dj_env env_in);
    vif = vif_in;
    sb = sb_in;
    env = env_in;
    words = new();
  endfunction

  function int unsigned pending();
    return words.num() + (active ? 1 : 0);
  endfunction

  function void on_reset();
    dj_enc_word word;
    epoch++;
    while (words.try_get(word) > 0) begin
    end
  endfunction

  task automatic run();
    dj_enc_word word;
    vif.s_enc = '0;
    forever begin
      int unsigned start_epoch;
      bit started;
      bit dropped;
      vif.s_enc.tvalid = 0;
      words.get(word);
      active = 1;
      current = word;
      start_epoch = epoch;
      beats_taken = 0;
      started = 0;
      dropped = 0;
      for (int beat = 0; beat < word.driven.size() && !dropped; beat++) begin
        bit taken;
        while (word.gap_percent > 0 && chance(word.gap_percent)) begin
          vif.s_enc.tvalid = 0;
          @(posedge vif.clk);
          #1;
        end
        vif.s_enc.tdata = word.driven[beat];
        if (beat == 0) begin
          vif.s_enc.tuser.start = word.start;
          vif.s_enc.tuser.code  = SLOT_W'(word.slot);
        end else begin
          vif.s_enc.tuser = word.random_user ? 4'(tb_random()) : '0;
          if (!word.start) vif.s_enc.tuser.start = 0;
        end
        vif.s_enc.tlast  = (beat == word.driven.size() - 1);
        vif.s_enc.tvalid = 1;
        taken = 0;
        while (!taken) begin
          @(negedge vif.clk);
          if (epoch != start_epoch && !started) begin
            dropped = 1;
            break;
          end
          taken = vif.s_enc_ready && vif.rst_n;
          @(posedge vif.clk);
          #1;
        end
        if (!taken) break;
        last_taken_cycle = vif.cycle;
        beats_taken = beat + 1;
        if (beat == 0) begin
          started = 1;
          word.epoch = epoch;
          word.first_cycle = vif.cycle;
          sb.word_started(word, env.code_of(word.slot));
        end
      end
      vif.s_enc.tvalid = 0;
      word.last_cycle = vif.cycle;
      if (!dropped && epoch == start_epoch) sb.word_sent(word);
      else if (!dropped) cut_words++;
      active = 0;
    end
  endtask
endclass

typedef enum int {
  ENC_SINK_ALWAYS,
  ENC_SINK_RANDOM,
  ENC_SINK_HOLD,
  ENC_SINK_GATED
} dj_enc_sink_e;

class dj_enc_monitor;
  virtual dj_tb_if vif;
  dj_enc_scoreboard sb;
  dj_enc_sink_e mode = ENC_SINK_ALWAYS;
  int ready_percent = 60;
  int hold_cycles = 200;
  int hold_left;
  int unsigned allowed_beats;
  int unsigned beats_seen;
  int unsigned holds;
  longint unsigned stall_cycles;
  longint unsigned last_beat_cycle;

  function new(virtual dj_tb_if vif_in, dj_enc_scoreboard sb_in);
    vif = vif_in;
    sb = sb_in;
  endfunction

  function bit want_ready();
    case (mode)
      ENC_SINK_ALWAYS: return 1;
      ENC_SINK_RANDOM: return chance(ready_percent);
      ENC_SINK_HOLD: begin
        if (hold_left > 0) begin
          hold_left--;
          return 0;
        end
        if (chance(2)) begin
          hold_left = hold_cycles;
          holds++;
        end
        return chance(80);
      end
      default: return allowed_beats > 0;
    endcase
  endfunction

  task automatic run();
    dj_enc_out out;
    bit stalled;
    dj_enc_out_axis_t held;
    out = null;
    stalled = 0;
    forever begin
      vif.m_enc_ready = want_ready();
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        out = null;
        stalled = 0;
      end else begin
        if (stalled && (!vif.m_enc.tvalid || vif.m_enc.tdata !== held.tdata
                        || vif.m_enc.tuser !== held.tuser || vif.m_enc.tlast !== held.tlast)) begin
          tb_fail($sformatf("encoder output changed while stalled at cycle %0d", vif.cycle));
        end
        if (vif.m_enc.tvalid && !vif.m_enc_ready) stall_cycles++;
        if (vif.m_enc.tvalid && vif.m_enc_ready) begin
          if (out == null) begin
            if (sb.bound <= sb.outputs) begin
              tb_fail($sformatf("encoder output beat at cycle %0d with no codeword started",
                                vif.cycle));
            end
            out = new();
            out.first_cycle = vif.cycle;
          end
          out.beats.push_back(vif.m_enc.tdata);
          out.flags.push_back(vif.m_enc.tuser);
          beats_seen++;
          last_beat_cycle = vif.cycle;
          if (mode == ENC_SINK_GATED && allowed_beats > 0) allowed_beats--;
          if (out.beats.size() > 64) tb_fail("encoder output codeword longer than 64 beats");
          if (vif.m_enc.tlast) begin
            out.last_cycle = vif.cycle;
            sb.output_word(out);
            out = null;
          end
        end
        stalled = vif.m_enc.tvalid && !vif.m_enc_ready;
        held = vif.m_enc;
      end
      @(posedge vif.clk);
      #1;
    end
  endtask
endclass

class dj_enc_env;
  dj_env env;
  virtual dj_tb_if vif;
  dj_enc_scoreboard sb;
  dj_enc_driver driver;
  dj_enc_monitor monitor;
  dj_enc_table tables[string];
  bit running;
  longint unsigned last_offer_cycle;

  function new(dj_env env_in);
    env = env_in;
    vif = env_in.vif;
    sb = new(env_in.model, this);
    driver = new(vif, sb, env_in);
    monitor = new(vif, sb);
  endfunction

  function void start();
    if (running) return;
    running = 1;
    fork
      driver.run();
      monitor.run();
    join_none
  endfunction

  // the image is asked for again, so the shifts are those the testbench wrote
  function dj_enc_table table_of(dj_code_info code);
    string key;
    tab_word_t words[$];
    key = {code.case_name, " ", code.overrides};
    if (!tables.exists(key)) begin
      dj_enc_table entry;
      env.model.image(code.case_name, code.overrides, words);
      entry = new();
      entry.from_image(words);
      tables[key] = entry;
    end
    return tables[key];
  endfunction

  // random information on a slot, made short or long by beats_delta
  function dj_enc_word make_word(int slot, int beats_delta = 0, int gap_percent = 0);
    dj_enc_word word;
    dj_code_info code;
    int beats;
    code = env.code_of(slot);
    word = new();
    word.slot = slot;
    word.gap_percent = gap_percent;
    if (code == null) begin
      word.info = new[urange(1, 600)];
    end else begin
      word.info = new[code.kout];
    end
    foreach (word.info[n]) word.info[n] = chance(50);
    beats = (word.info.size() + ENC_DATA_W - 1) / ENC_DATA_W + beats_delta;
    if (beats < 1) tb_fail("encoder codeword of no beats");
    word.driven = new[beats];
    foreach (word.driven[beat]) begin
      for (int n = 0; n < ENC_DATA_W; n++) begin
        int position;
        position = beat * ENC_DATA_W + n;
        word.driven[beat][n] = (position < word.info.size()) ? word.info[position]
                                                             : 1'(tb_random());
      end
    end
    if (beats_delta < 0) word.kind = "short";
    if (beats_delta > 0) word.kind = "long";
    return word;
  endfunction

  function dj_enc_word stray_word(int beats);
    dj_enc_word word;
    word = new();
    word.start = 0;
    word.slot = urange(0, 7);
    word.kind = "stray";
    word.driven = new[beats];
    foreach (word.driven[beat]) begin
      word.driven[beat] = {tb_random(), tb_random(), tb_random(), tb_random()};
    end
    return word;
  endfunction

  function void send(dj_enc_word word);
    if (word.gap_percent < 0) word.gap_percent = 0;
    if (driver.words.try_put(word) == 0) tb_fail("encoder word mailbox full");
  endfunction

  function dj_enc_word send_new(int slot, int gap_percent = 0, int beats_delta = 0);
    dj_enc_word word;
    word = make_word(slot, beats_delta, gap_percent);
    send(word);
    return word;
  endfunction

  task automatic wait_done(int timeout = 100000, string what = "");
    longint unsigned start_cycle;
    start_cycle = vif.cycle;
    while (driver.pending() != 0 || sb.in_flight() != 0) begin
      @(posedge vif.clk);
      #1;
      if (vif.cycle - start_cycle > longint'(timeout)) begin
        tb_fail($sformatf("%s%0d encoder codewords bound, %0d out, %0d waiting after %0d cycles",
                          (what == "") ? "" : {what, ": "}, sb.bound, sb.outputs, driver.pending(),
                          timeout));
      end
    end
  endtask

  task automatic wait_outputs(int unsigned count, int timeout = 50000);
    longint unsigned start_cycle;
    start_cycle = vif.cycle;
    while (sb.outputs < count) begin
      @(posedge vif.clk);
      #1;
      if (vif.cycle - start_cycle > longint'(timeout)) begin
        tb_fail($sformatf("%0d encoder codewords out after %0d cycles, waiting for %0d", sb.outputs,
                          timeout, count));
      end
    end
  endtask

  // nothing offered, queued, in the encoder or on the output
  // the idle check calls this every cycle, so no offered beat is missed
  function bit idle();
    if (vif.s_enc.tvalid) last_offer_cycle = vif.cycle;
    return driver.pending() == 0 && sb.in_flight() == 0 && vif.cycle > last_offer_cycle + 4
        && vif.cycle > monitor.last_beat_cycle + 2;
  endfunction

  task automatic reset_block(int cycles = 5);
    driver.on_reset();
    env.reset_block(cycles);
    sb.clear();
  endtask
endclass

dj_enc_env enc_env;
