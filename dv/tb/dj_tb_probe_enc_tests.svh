// Beats driven here by hand go straight to the pins while the encoder driver is idle, and the
// scoreboard is told of each codeword as the driver would tell it.
class dj_probe_enc_tests;
  dj_env env;
  dj_enc_tests enc_tests;
  dj_enc_env enc;
  dj_enc_scoreboard sb;
  dj_axil_host host;
  virtual dj_tb_if vif;

  // generator and dense rows of the code being built, lane last
  bit gen_bits[72][6][80];
  bit dense_bits[8][6][80];
  int built;

  function new(dj_env env_in, dj_enc_tests enc_tests_in);
    env = env_in;
    enc_tests = enc_tests_in;
    enc = enc_tests_in.enc;
    sb = enc.sb;
    host = env_in.host;
    vif = env_in.vif;
  endfunction

  static task automatic start(dj_env env_in, dj_enc_tests enc_tests, string name);
    dj_probe_enc_tests tests;
    tests = new(env_in, enc_tests);
    tests.run(name);
  endtask

  task automatic run(string name);
    enc.start();
    case (name)
      "enc_length_flag": t_length_flag();
      "enc_list_ends": t_list_ends();
      "enc_short_punct": t_short_punct();
      "enc_shared_slot": t_shared_slot();
      "enc_stall_beats": t_stall_beats();
      default: tb_fail({"unknown test ", name});
    endcase
    enc.wait_done(100000, "end of test");
    $display("ENC %s codewords %0d out %0d dropped %0d strays %0d wrong_length %0d parity_checks %0d",
             name, sb.started, sb.outputs, sb.dropped, sb.strays, sb.wrong_lengths,
             sb.parity_checks);
  endtask

  // pins

  task automatic next_cycle();
    @(posedge vif.clk);
    #1;
  endtask

  task automatic drive_beat(logic [ENC_DATA_W-1:0] data, bit start_bit, int code, bit last,
                            int timeout = 4000);
    vif.s_enc.tdata = data;
    vif.s_enc.tuser.start = start_bit;
    vif.s_enc.tuser.code = SLOT_W'(code);
    vif.s_enc.tlast = last;
    vif.s_enc.tvalid = 1;
    for (int cycle = 0; ; cycle++) begin
      bit taken;
      @(negedge vif.clk);
      taken = vif.s_enc_ready && vif.rst_n;
      next_cycle();
      if (taken) break;
      if (cycle > timeout) tb_fail($sformatf("encoder input beat not taken within %0d cycles", timeout));
    end
  endtask

  task automatic release_pins();
    vif.s_enc.tvalid = 0;
    vif.s_enc.tlast = 0;
  endtask

  // Beats first to last - 1 of a codeword. The start beat binds the bank, and the last beat
  // driven with TLAST hands the codeword to the model. Later beats carry start with another slot.
  task automatic drive_part(dj_enc_word word, int first, int last, bit ends, int other_slot);
    for (int beat = first; beat < last; beat++) begin
      bit is_last;
      is_last = ends && beat == last - 1;
      if (beat == 0) drive_beat(word.driven[beat], 1, word.slot, is_last);
      else drive_beat(word.driven[beat], 1, other_slot, is_last);
      if (beat == 0) sb.word_started(word, env.code_of(word.slot));
    end
    if (ends) begin
      release_pins();
      sb.word_sent(word);
    end
  endtask

  task automatic wait_input_idle();
    int cycles;
    cycles = 0;
    while (enc.driver.pending() != 0) begin
      next_cycle();
      if (++cycles > 50000) tb_fail("encoder driver still busy after 50,000 cycles");
    end
    next_cycle();
  endtask

  task automatic expect_err(logic [31:0] wanted, string what);
    logic [31:0] value;
    env.wait_cycles(12);
    env.read_err(value);
    if (value != wanted) begin
      tb_fail($sformatf("ERR_STATUS 0x%03x after %s, expected 0x%03x", value, what, wanted));
    end
  endtask

  function int out_beats(dj_code_info code);
    return (code.t + ENC_DATA_W - 1) / ENC_DATA_W;
  endfunction

  function int in_beats(dj_code_info code);
    return (code.kout + ENC_DATA_W - 1) / ENC_DATA_W;
  endfunction

  // ERR_STATUS bit 7 on the beat the specification names, and once per codeword
  task automatic t_length_flag();
    dj_enc_word word;
    int beats;
    int exact;
    int refused;
    int long_beats[4];
    string small_case;
    long_beats = '{64, 65, 130, 200};
    small_case = env.smallest_case();
    env.load_code(0, env.case_short);
    env.load_code(1, env.case_short, "n_short=5");
    env.load_code(2, small_case);
    beats = in_beats(env.code_of(0));
    exact = in_beats(env.code_of(1));
    if (env.code_of(1).kout != exact * ENC_DATA_W) tb_fail("slot 1 does not fill its last input beat");
    if (in_beats(env.code_of(2)) != 1) tb_fail("slot 2 is not a single-beat code");
    next_cycle();

    // Long input, flag on the first extra beat and not again at TLAST. The pause after the last
    // needed beat outlasts the parity, so an output that starts then must already carry the flag.
    word = enc.make_word(0, 3);
    drive_part(word, 0, beats, 0, 2);
    release_pins();
    env.wait_cycles(400);
    expect_err(0, "a full input without TLAST");
    drive_part(word, beats, beats + 1, 0, 2);
    release_pins();
    expect_err(32'h80, "the first extra beat of a long input");
    env.clear_err();
    drive_part(word, beats + 1, beats + 3, 1, 2);
    expect_err(0, "the TLAST of a long input flagged on its first extra beat");

    // long by one beat on a code that fills its last beat, TLAST on the extra beat
    word = enc.make_word(1, 1);
    drive_part(word, 0, exact, 0, 0);
    release_pins();
    env.wait_cycles(400);
    expect_err(0, "a full input of a code that fills its last beat");
    drive_part(word, exact, exact + 1, 1, 0);
    void'(enc.send_new(0, 0));
    wait_input_idle();
    expect_err(32'h80, "one extra beat with TLAST");
    env.clear_err();
    expect_err(0, "a clear after a long input and a codeword behind it");

    // short input, flag at its TLAST
    word = enc.make_word(0, -2);
    drive_part(word, 0, beats - 3, 0, 1);
    release_pins();
    expect_err(0, "a short input before its TLAST");
    drive_part(word, beats - 3, beats - 2, 1, 1);
    expect_err(32'h80, "the TLAST of a short input");
    env.clear_err();

    // right length with a pause before TLAST
    word = enc.make_word(0, 0);
    drive_part(word, 0, beats - 1, 0, 1);
    release_pins();
    expect_err(0, "a right-length input before its TLAST");
    drive_part(word, beats - 1, beats, 1, 1);
    expect_err(0, "a right-length input");

    // single-beat code, right and long by one
    word = enc.make_word(2, 0);
    drive_part(word, 0, 1, 1, 0);
    expect_err(0, "a single-beat input");
    word = enc.make_word(2, 1);
    drive_part(word, 0, 1, 0, 0);
    release_pins();
    expect_err(0, "the first beat of a two-beat input on a single-beat code");
    drive_part(word, 1, 2, 1, 0);
    expect_err(32'h80, "the second beat of a two-beat input on a single-beat code");
    env.clear_err();

    // one beat with TLAST on a long code
    word = enc.make_word(0, 1 - beats);
    drive_part(word, 0, 1, 1, 2);
    expect_err(32'h80, "a one-beat input on a code of several beats");
    env.clear_err();

    // long inputs past 64 beats, each followed at once by a right-length codeword
    foreach (long_beats[n]) begin
      int slot;
      int right;
      slot = (n % 2 == 0) ? 2 : 0;
      right = in_beats(env.code_of(slot));
      word = enc.make_word(slot, long_beats[n] - right);
      drive_part(word, 0, right + 1, 0, slot);
      release_pins();
      expect_err(32'h80, $sformatf("the first extra beat of a %0d-beat input", long_beats[n]));
      env.clear_err();
      drive_part(word, right + 1, long_beats[n], 1, slot);
      void'(enc.send_new(slot, 0));
      wait_input_idle();
      expect_err(0, $sformatf("the TLAST of a %0d-beat input and a codeword behind it", long_beats[n]));
    end

    enc.wait_done(100000, "length flags");
    if (sb.wrong_lengths != 9) tb_fail($sformatf("%0d wrong lengths, expected 9", sb.wrong_lengths));
    expect_err(0, "the outputs of every input");

    // slots with a written shadow and no valid active bank drop any length without bit 7
    env.load_code(3, env.case_short, $sformatf("q=%0d", env.code_of(0).z), 0);
    env.write_image(4, env.case_short, "", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    env.clear_err();
    word = enc.make_word(3, 0);
    word.driven = new[150];
    foreach (word.driven[beat]) word.driven[beat] = {tb_random(), tb_random(), tb_random(), tb_random()};
    drive_part(word, 0, word.driven.size(), 1, 0);
    word = enc.make_word(4, 0);
    drive_part(word, 0, 1, 1, 0);
    void'(enc.send_new(0, 0));
    enc.wait_done(100000, "inputs on slots without a valid bank");
    if (sb.dropped != 2) tb_fail($sformatf("%0d inputs dropped, expected 2", sb.dropped));
    expect_err(32'h100, "long and short inputs on slots without a valid active bank");
  endtask

  // code construction

  function int wrap(int value, int z);
    return ((value % z) + z) % z;
  endfunction

  // Mb = 1 has no rank deficiency and so no list. Parity lane l of column kb sees every row
  // r = l - s(0,kb), so the information one at lane 0 of column j lands on lane s(0,kb) - s(0,j).
  function void build_single_row(int z, int nb, ref int shifts[6][72]);
    int kb;
    kb = nb - 1;
    foreach (gen_bits[j, m, t]) gen_bits[j][m][t] = 0;
    for (int j = 0; j < nb; j++) shifts[0][j] = int'(urange(0, z - 1));
    for (int j = 0; j < kb; j++) gen_bits[j][0][wrap(shifts[0][kb] - shifts[0][j], z)] = 1;
  endfunction

  // Mb = 2 with s(1,j) - s(0,j) a multiple of 8 on the information columns and parity columns
  // (a, a) and (b, b + 8). Row 0 minus row 1 leaves P1 + P1 shifted by 8 = y, which fixes P1 on
  // each residue class of lanes mod 8 up to one free bit, so rank deficiency is exactly 8 and
  // one listed position per class is free. P0 and P1 are the parity columns in row lane order.
  function void solve_two_rows(int z, int kb, int shifts[6][72], int fix_col[8], int fix_lane[8],
                               bit info[], bit fixed[8], ref bit p0[], ref bit p1[]);
    bit a_sum[];
    bit y[];
    bit row0[];
    bit row1[];
    int alpha;
    int beta;
    alpha = shifts[0][kb];
    beta = shifts[0][kb+1];
    a_sum = new[z];
    y = new[z];
    row0 = new[z];
    row1 = new[z];
    for (int r = 0; r < z; r++) begin
      for (int j = 0; j < kb; j++) begin
        row0[r] ^= info[j*z+(r+shifts[0][j])%z];
        row1[r] ^= info[j*z+(r+shifts[1][j])%z];
      end
      a_sum[r] = row0[r];
      y[r] = row0[r] ^ row1[r];
    end
    p0 = new[z];
    p1 = new[z];
    for (int f = 0; f < 8; f++) begin
      int anchor;
      int r;
      anchor = (fix_col[f] == 1) ? wrap(fix_lane[f] - beta, z) : wrap(fix_lane[f] - alpha, z);
      p1[anchor] = (fix_col[f] == 1) ? fixed[f] : fixed[f] ^ a_sum[anchor];
      r = anchor;
      for (int k = 0; k < z / 8 - 1; k++) begin
        p1[(r+8)%z] = p1[r] ^ y[r];
        r = (r + 8) % z;
      end
    end
    foreach (p0[r]) p0[r] = p1[r] ^ a_sum[r];
  endfunction

  function void build_two_rows(int z, int nb, ref int shifts[6][72], ref int fix_col[8],
                               ref int fix_lane[8]);
    int kb;
    int classes[$];
    bit info[];
    bit fixed[8];
    bit p0[];
    bit p1[];
    kb = nb - 2;
    foreach (gen_bits[j, m, t]) gen_bits[j][m][t] = 0;
    foreach (dense_bits[f, m, t]) dense_bits[f][m][t] = 0;
    for (int j = 0; j < kb; j++) begin
      shifts[0][j] = int'(urange(0, z - 1));
      shifts[1][j] = (shifts[0][j] + 8 * int'(urange(0, z / 8 - 1))) % z;
    end
    shifts[0][kb] = int'(urange(0, z - 1));
    shifts[1][kb] = shifts[0][kb];
    shifts[0][kb+1] = int'(urange(0, z - 1));
    shifts[1][kb+1] = (shifts[0][kb+1] + 8) % z;

    // one listed position per lane class, in shuffled list order, in either parity column
    for (int f = 0; f < 8; f++) classes.push_back(f);
    classes.shuffle();
    foreach (classes[f]) begin
      int row_lane;
      row_lane = classes[f] + 8 * int'(urange(0, z / 8 - 1));
      fix_col[f] = int'(urange(0, 1));
      fix_lane[f] = (row_lane + shifts[0][kb+fix_col[f]]) % z;
    end

    // generator columns with zeros on the list, then the dense rows
    info = new[kb * z];
    for (int j = 0; j < kb; j++) begin
      foreach (info[n]) info[n] = 0;
      info[j*z] = 1;
      foreach (fixed[f]) fixed[f] = 0;
      solve_two_rows(z, kb, shifts, fix_col, fix_lane, info, fixed, p0, p1);
      for (int l = 0; l < z; l++) begin
        gen_bits[j][0][l] = p0[wrap(l - shifts[0][kb], z)];
        gen_bits[j][1][l] = p1[wrap(l - shifts[0][kb+1], z)];
      end
    end
    foreach (info[n]) info[n] = 0;
    for (int f = 0; f < 8; f++) begin
      foreach (fixed[g]) fixed[g] = (g == f);
      solve_two_rows(z, kb, shifts, fix_col, fix_lane, info, fixed, p0, p1);
      for (int l = 0; l < z; l++) begin
        dense_bits[f][0][l] = p0[wrap(l - shifts[0][kb], z)];
        dense_bits[f][1][l] = p1[wrap(l - shifts[0][kb+1], z)];
      end
    end
  endfunction

  // H·c of one stored generator column or dense row, independent of the construction
  function bit stored_row_ok(int z, int nb, int mb, int shifts[6][72], int column, int row);
    bit word[];
    int kb;
    kb = nb - mb;
    word = new[nb * z];
    if (column >= 0) word[column*z] = 1;
    for (int m = 0; m < mb; m++) begin
      for (int l = 0; l < z; l++) begin
        word[(kb+m)*z+l] = (column >= 0) ? gen_bits[column][m][l] : dense_bits[row][m][l];
      end
    end
    for (int i = 0; i < mb; i++) begin
      for (int r = 0; r < z; r++) begin
        bit parity;
        parity = 0;
        for (int j = 0; j < nb; j++) parity ^= word[j*z+(r+shifts[i][j])%z];
        if (parity) return 0;
      end
    end
    return 1;
  endfunction

  // Table image of the built code. With spoil set, every location that the specification leaves
  // unused gets random data: generator rows at or above Z, generator bits of columns at or above
  // Kb or parity columns at or above Mb, dense rows past |F|, parity columns at or above Mb and
  // lanes at or above Z, list words past |F| and unused parameter bits. Words 4 to 7 are written
  // as zero: the check-node word as exact by default with offsets 0, the reserved ones as software
  // must.
  function void image_words(int z, int nb, int mb, int shifts[6][72], int nfix, int fix_col[8],
                            int fix_lane[8], int n_short, int q, bit spoil, ref tab_word_t words[$]);
    int kb;
    int lanes;
    tab_word_t word;
    kb = nb - mb;
    lanes = int'(env.cfg.lanes);
    words.delete();
    word.region = 32'(TAB_SHIFT);
    for (int i = 0; i < mb; i++) begin
      for (int j = 0; j < nb; j++) begin
        word.index = 32'(i * 128 + j);
        word.data = 32'(shifts[i][j]);
        words.push_back(word);
      end
    end
    word.region = 32'(TAB_GEN);
    for (int t = 0; t < (spoil ? lanes : z); t++) begin
      for (int w = 0; w < 14; w++) begin
        word.index = 32'(t * 16 + w);
        word.data = 0;
        for (int b = 0; b < 32; b++) begin
          int j;
          int m;
          j = (32 * w + b) / 6;
          m = (32 * w + b) % 6;
          if (t < z && j < kb && m < mb) word.data[b] = gen_bits[j][m][t];
          else if (spoil) word.data[b] = 1'(tb_random());
        end
        words.push_back(word);
      end
    end
    word.region = 32'(TAB_DENSE);
    for (int f = 0; f < (spoil ? 8 : nfix); f++) begin
      for (int m = 0; m < (spoil ? 6 : mb); m++) begin
        for (int w = 0; w < 3 && 32 * w < (spoil ? lanes : z); w++) begin
          word.index = 32'(f * 32 + m * 4 + w);
          word.data = 0;
          for (int b = 0; b < 32; b++) begin
            if (f < nfix && m < mb && 32 * w + b < z) word.data[b] = dense_bits[f][m][32*w+b];
            else if (spoil) word.data[b] = 1'(tb_random());
          end
          words.push_back(word);
        end
      end
    end
    word.region = 32'(TAB_PARAM);
    for (int index = 0; index < 8 + (spoil ? 8 : nfix); index++) begin
      logic [31:0] noise;
      noise = spoil ? tb_random() : 32'h0;
      word.index = 32'(index);
      case (index)
        0: word.data = 32'(z) | (32'(nb) << 8) | (32'(mb) << 16) | (noise & 32'hfff8_8080);
        1: word.data = 32'h0000_1064 | (noise & 32'hffff_8e00);
        2: word.data = 32'(n_short) | (32'(q) << 16) | (noise & 32'hff80_e000);
        3: word.data = 32'(nfix) | (noise & 32'hffff_fff0);
        4, 5, 6, 7: word.data = 0;
        default: begin
          if (index - 8 < nfix) begin
            word.data = 32'(fix_lane[index-8]) | (32'(fix_col[index-8]) << 8) | (noise & 32'hffff_f880);
          end else begin
            word.data = noise;
          end
        end
      endcase
      words.push_back(word);
    end
  endfunction

  // The encoder check finds shifts and list by code name, so each built code is entered under a
  // name of its own before a codeword binds it.
  task automatic load_built(int slot, string name, tab_word_t words[$]);
    dj_code_info info;
    dj_enc_table entry;
    int refused;
    bit accepted;
    int shadow;
    info = new();
    info.case_name = name;
    info.overrides = "";
    info.from_image(words);
    entry = new();
    entry.from_image(words);
    enc.tables[{name, " "}] = entry;
    env.write_words(slot, words, refused);
    if (refused != 0) tb_fail($sformatf("%0d writes of %s refused", refused, info.describe()));
    shadow = 1 - env.active_bank[slot];
    env.shadow_pending[slot] = info;
    env.bank_info[slot][shadow] = info;
    hd_monitor.banks[slot][shadow] = info;
    env.commit(slot, accepted);
    if (!accepted) tb_fail($sformatf("commit of %s refused", info.describe()));
  endtask

  task automatic build_and_load(int slot, int z, int nb, int mb, int n_short, int q, bit spoil);
    int shifts[6][72];
    int fix_col[8];
    int fix_lane[8];
    int nfix;
    tab_word_t words[$];
    string name;
    foreach (fix_col[f]) begin
      fix_col[f] = 0;
      fix_lane[f] = 0;
    end
    if (mb == 1) begin
      build_single_row(z, nb, shifts);
      nfix = 0;
    end else begin
      build_two_rows(z, nb, shifts, fix_col, fix_lane);
      nfix = 8;
    end
    for (int j = 0; j < nb - mb; j++) begin
      if (!stored_row_ok(z, nb, mb, shifts, j, 0)) tb_fail($sformatf("built generator column %0d fails H·c", j));
    end
    for (int f = 0; f < nfix; f++) begin
      if (!stored_row_ok(z, nb, mb, shifts, -1, f)) tb_fail($sformatf("built dense row %0d fails H·c", f));
    end
    image_words(z, nb, mb, shifts, nfix, fix_col, fix_lane, n_short, q, spoil, words);
    name = $sformatf("built%0d_mb%0d%s n_short=%0d q=%0d", built++, mb, spoil ? "_spoiled" : "",
                     n_short, q);
    load_built(slot, name, words);
  endtask

  // |F| = 0 (Mb = 1, up to the largest Kout) and |F| = 8 (Mb = 2), clean and with every unused
  // table location spoiled
  task automatic t_list_ends();
    int lanes;
    int small_nb;
    int slots[$];
    dj_enc_word words[$];
    dj_job job;
    int pushed;
    pushed = 0;
    lanes = int'(env.cfg.lanes);
    small_nb = 2 * int'(env.cfg.parts);
    build_and_load(0, lanes, 72, 1, 0, 0, 0);
    build_and_load(1, lanes, small_nb, 1, 7, 5, 0);
    build_and_load(2, lanes, 20, 2, 0, 0, 0);
    build_and_load(3, lanes, small_nb, 2, 11, 2, 0);
    build_and_load(4, lanes - 8, 72, 1, 0, 0, 1);
    build_and_load(5, lanes - 8, small_nb + 1, 1, 3, lanes - 9, 1);
    build_and_load(6, lanes - 8, 20, 2, 0, 0, 1);
    build_and_load(7, lanes - 8, small_nb, 2, 11, 2, 1);
    expect_err(0, "loading the built codes");
    for (int slot = 0; slot < 8; slot++) $display("ENC slot %0d %s", slot, env.code_of(slot).describe());
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 70;

    // clean tables first, so that a spoiled-table failure stands apart
    for (int round = 0; round < 2; round++) begin
      slots = '{0, 1, 2, 3};
      slots.shuffle();
      foreach (slots[n]) words.push_back(enc.send_new(slots[n], chance(50) ? 15 : 0));
    end
    enc.wait_done(200000, "built codes");
    expect_err(0, "codewords of the built codes");
    for (int round = 0; round < 2; round++) begin
      slots = '{4, 5, 6, 7};
      slots.shuffle();
      foreach (slots[n]) words.push_back(enc.send_new(slots[n], chance(50) ? 15 : 0));
    end
    enc.wait_done(200000, "built codes with spoiled unused locations");
    expect_err(0, "codewords of the spoiled tables");

    // the unpunctured codewords decoded noiseless, list bits delivered in list order
    foreach (words[n]) begin
      bit tx[];
      if (words[n].code.q != 0) continue;
      tx = new[words[n].code.t];
      foreach (tx[b]) tx[b] = words[n].out.beats[b/ENC_DATA_W][b%ENC_DATA_W];
      env.push(env.desc(words[n].slot, 8, 1 + pushed % 2, 1, 0), job);
      env.send(env.codeword_frame(words[n].code, words[n].info, tx, 0.0, 1));
      pushed++;
    end
    env.wait_done(200000, "noiseless codewords of the built codes");
    if (env.sb.clean_checks != 8) tb_fail($sformatf("%0d noiseless decodes checked, expected 8", env.sb.clean_checks));
  endtask

  // largest n_short at q = 0 and at q = Z - 1, q = Z - 1 alone, n_short at a column boundary,
  // and n_short with bit 12 set, then the first refused value of each limit
  task automatic t_short_punct();
    string cases[$];
    int puncture[$];
    int shorten[$];
    int slots[$];
    dj_code_info code;
    logic [31:0] value;
    cases = '{"c2048", "c2048", "c2048", env.smallest_case(), "w4"};
    puncture = '{63, 63, 0, -1, 10};
    shorten = '{0, -1, -1, -1, 162};
    if (env.cfg.lanes >= 73) begin
      cases = '{cases[0], cases[1], cases[2], cases[3], cases[4], "c5256", "c5256", "c5256"};
      puncture = '{puncture[0], puncture[1], puncture[2], puncture[3], puncture[4], 0, 72, 1};
      shorten = '{shorten[0], shorten[1], shorten[2], shorten[3], shorten[4], -1, -1, 4096};
    end else begin
      cases = '{cases[0], cases[1], cases[2], cases[3], cases[4], "c1920", "c1920"};
      puncture = '{puncture[0], puncture[1], puncture[2], puncture[3], puncture[4], 0, 63};
      shorten = '{shorten[0], shorten[1], shorten[2], shorten[3], shorten[4], -1, -1};
    end

    // -1 puncture is Z - 1, -1 shortening the largest the commit takes
    foreach (cases[slot]) begin
      tab_word_t words[$];
      dj_code_info plain;
      int q;
      int n_short;
      env.model.image(cases[slot], "", words);
      plain = new();
      plain.from_image(words);
      q = (puncture[slot] < 0) ? plain.z - 1 : puncture[slot];
      n_short = (shorten[slot] < 0) ? plain.kb * (plain.z - q) - 1 : shorten[slot];
      env.load_code(slot, cases[slot], $sformatf("n_short=%0d q=%0d", n_short, q));
      code = env.code_of(slot);
      $display("ENC slot %0d %s", slot, code.describe());
      slots.push_back(slot);
    end
    expect_err(0, "loading the shortened and punctured codes");

    // one past each limit is refused and the active bank is kept
    code = env.code_of(1);
    env.load_code(1, cases[1], $sformatf("n_short=%0d q=%0d", code.kb * (code.z - code.q), code.q), 0);
    code = env.code_of(2);
    env.load_code(2, cases[2], $sformatf("n_short=0 q=%0d", code.z), 0);
    env.read_err(value);
    if (value != 32'h20) tb_fail($sformatf("ERR_STATUS 0x%03x after two refused commits", value));
    env.clear_err();

    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 60;
    for (int round = 0; round < 3; round++) begin
      slots.shuffle();
      foreach (slots[n]) void'(enc.send_new(slots[n], chance(50) ? 20 : 0));
    end
    enc.wait_done(200000, "shortened and punctured codes");
    expect_err(0, "codewords at the shortening and puncturing limits");
  endtask

  // the next write to the shadow of slot 0, a reserved word that changes no code
  task automatic shadow_write(bit refused_wanted, string what);
    tab_word_t word;
    int refused;
    word.region = 32'(TAB_PARAM);
    word.index = 5;
    word.data = 0;
    env.write_words(0, '{word}, refused);
    if (refused != int'(refused_wanted)) begin
      tb_fail($sformatf("model %s the shadow write %s", (refused != 0) ? "refused" : "took", what));
    end
    env.expect_tab_status(0, refused_wanted, what);
    if (refused_wanted) begin
      env.expect_err_bit(ERR_TAB_WRITE, 1, what);
      env.clear_err();
    end
  endtask

  task automatic push_noiseless(int count);
    for (int n = 0; n < count; n++) begin
      env.job_with_frame(env.desc(0, 8, 0, 1, 0), env.encoded_frame(0, 0.0, 1));
    end
  endtask

  // encoder codewords and jobs on one slot at once, the bank held by either alone
  task automatic t_shared_slot();
    dj_enc_word word;
    dj_enc_word held[$];
    dj_job job;
    bit accepted;
    int beats;
    int unsigned base;
    int refused;
    env.load_code(0, env.case_short);
    env.write_image(0, "w4", "", refused);
    if (refused != 0) tb_fail("writes to a free shadow refused");
    next_cycle();

    // commit in the middle of an input, the codeword keeps the old code and length
    word = enc.make_word(0, 0);
    drive_part(word, 0, 5, 0, 0);
    release_pins();
    env.commit(0, accepted);
    if (!accepted) tb_fail("commit of slot 0 refused");
    env.expect_tab_status(0, 1, "a commit in the middle of an input");
    drive_part(word, 5, word.driven.size(), 1, 0);
    void'(enc.send_new(0, 0));
    enc.wait_done(20000, "codewords across a commit in the middle of an input");
    if (sb.wrong_lengths != 0) tb_fail("the codeword across the commit was given a wrong length");
    env.wait_cycles(3);
    env.expect_tab_status(0, 0, "codewords across a commit drained");

    // both held on the new bank, then a commit, decoder released first
    enc.monitor.mode = ENC_SINK_GATED;
    enc.monitor.allowed_beats = 0;
    env.sink.set_mode(SINK_GATED);
    env.sink.allowed_jobs = 0;
    for (int n = 0; n < 2; n++) held.push_back(enc.send_new(0, 0));
    push_noiseless(2);
    foreach (held[n]) enc_tests.wait_until_bound(held[n]);
    while (env.driver.pending() != 0) next_cycle();
    env.wait_cycles(200);
    env.commit(0, accepted);
    if (!accepted) tb_fail("second commit of slot 0 refused");
    env.expect_tab_status(0, 1, "encoder and decoder both holding the shadow");
    shadow_write(1, "with encoder and decoder holding the shadow");
    void'(enc.send_new(0, 0));
    push_noiseless(1);
    env.sink.allowed_jobs = 2;
    env.wait_outputs(2);
    env.wait_cycles(5);
    shadow_write(1, "with only the encoder holding the shadow");
    beats = out_beats(held[0].code);
    base = enc.monitor.beats_seen;
    enc.monitor.allowed_beats = 2 * beats - 1;
    enc_tests.wait_beats(base + 2 * beats - 1);
    env.wait_cycles(30);
    shadow_write(1, "one encoder output beat before the end");
    enc.monitor.allowed_beats = 1;
    enc.wait_outputs(sb.outputs + 1);
    env.wait_cycles(2);
    shadow_write(0, "after the last encoder output beat");
    enc.monitor.allowed_beats = 1000;
    env.sink.allowed_jobs = 1000;
    enc.wait_done(50000, "encoder after the first release");
    env.wait_done(50000, "decoder after the first release");

    // both held again, encoder released first
    enc.monitor.allowed_beats = 0;
    env.sink.allowed_jobs = 0;
    held.delete();
    for (int n = 0; n < 2; n++) held.push_back(enc.send_new(0, 0));
    push_noiseless(2);
    foreach (held[n]) enc_tests.wait_until_bound(held[n]);
    while (env.driver.pending() != 0) next_cycle();
    env.wait_cycles(200);
    env.commit(0, accepted);
    if (!accepted) tb_fail("third commit of slot 0 refused");
    shadow_write(1, "with both holding the shadow again");
    enc.monitor.allowed_beats = 1000;
    enc.wait_done(50000, "encoder release");
    env.wait_cycles(5);
    shadow_write(1, "with only the decoder holding the shadow");
    env.sink.allowed_jobs = 1;
    env.wait_outputs(sb_jobs_out() + 1);
    env.wait_cycles(5);
    shadow_write(1, "with one job left on the shadow");
    env.sink.allowed_jobs = 1;
    env.wait_outputs(sb_jobs_out() + 1);
    env.wait_cycles(2);
    shadow_write(0, "after the last job on the shadow");
    env.sink.allowed_jobs = 1000;
    env.wait_done(50000, "decoder release");

    // encoder output decoded on the same slot while the encoder keeps streaming
    enc.monitor.mode = ENC_SINK_RANDOM;
    enc.monitor.ready_percent = 60;
    env.sink.set_mode(SINK_RANDOM);
    held.delete();
    for (int n = 0; n < 8; n++) held.push_back(enc.send_new(0, 10));
    foreach (held[n]) begin
      bit tx[];
      int cycles;
      cycles = 0;
      while (held[n].out == null) begin
        next_cycle();
        if (++cycles > 50000) tb_fail($sformatf("%s never left the encoder", held[n].name()));
      end
      tx = new[held[n].code.t];
      foreach (tx[b]) tx[b] = held[n].out.beats[b/ENC_DATA_W][b%ENC_DATA_W];
      env.push(env.desc(0, 8, urange(1, 2), 1, 0), job);
      env.send(env.codeword_frame(held[n].code, held[n].info, tx, 0.0, 1));
    end
    env.wait_done(100000, "loopback on the shared slot");
    env.sink.set_mode(SINK_ALWAYS);
    expect_err(0, "encoder and decoder on one slot");
  endtask

  function int unsigned sb_jobs_out();
    return env.sb.outputs;
  endfunction

  // output held at every beat position of a codeword, once for a long stretch
  task automatic t_stall_beats();
    int beats;
    int long_position;
    dj_enc_word word;
    env.load_code(0, env.case_short);
    env.load_code(1, env.smallest_case());
    beats = out_beats(env.code_of(0));
    long_position = int'(urange(0, beats - 1));
    enc.monitor.mode = ENC_SINK_GATED;
    enc.monitor.allowed_beats = 0;
    for (int position = 0; position < beats; position++) begin
      int unsigned base;
      int hold;
      base = enc.monitor.beats_seen;
      enc.monitor.allowed_beats = position;
      word = enc.send_new(0, 0);
      if (position == long_position) begin
        for (int n = 0; n < 4; n++) void'(enc.send_new(n % 2, 0));
      end
      enc_tests.wait_beats(base + position);
      while (!vif.m_enc.tvalid) next_cycle();
      hold = (position == long_position) ? 3000 : int'(urange(1, 40));
      env.wait_cycles(hold);
      if (enc.monitor.beats_seen != base + position || !vif.m_enc.tvalid) begin
        tb_fail($sformatf("encoder output moved while held at beat %0d", position));
      end
      if (position == long_position) begin
        $display("ENC output held %0d cycles at beat %0d: %0d codewords inside, %0d waiting, input ready %0d",
                 hold, position, sb.in_flight(), enc.driver.pending(), vif.s_enc_ready);
      end

      // the rest one beat at a time with gaps
      while (word.out == null) begin
        enc.monitor.allowed_beats = 1;
        env.wait_cycles(int'(urange(1, 4)));
      end
      enc.monitor.allowed_beats = 1000;
      enc.wait_done(50000, $sformatf("codewords held at beat %0d", position));
      enc.monitor.allowed_beats = 0;
    end
    enc.monitor.mode = ENC_SINK_ALWAYS;
    expect_err(0, "output held at every beat");

    // reset with the output held part-way and the input blocked, then codes of another shape
    begin
      int unsigned base;
      int unsigned seen_before;
      base = enc.monitor.beats_seen;
      enc.monitor.mode = ENC_SINK_GATED;
      enc.monitor.allowed_beats = urange(1, beats - 2);
      for (int n = 0; n < 4; n++) void'(enc.send_new(0, 0));
      enc_tests.wait_beats(base + enc.monitor.allowed_beats);
      env.wait_cycles(300);
      enc.monitor.mode = ENC_SINK_ALWAYS;
      seen_before = enc.monitor.beats_seen;
      enc.reset_block(urange(1, 4));
      env.wait_cycles(300);
      if (enc.monitor.beats_seen != seen_before) tb_fail("encoder output beats after reset");
      wait_input_idle();
      env.wait_cycles(10);
      env.clear_err();
      env.load_code(0, env.smallest_case());
      env.load_code(1, env.case_short, "n_short=300 q=5");
      for (int n = 0; n < 4; n++) void'(enc.send_new(n % 2, 10));
      enc.wait_done(50000, "codewords after a reset with the output held");
      expect_err(0, "codewords after a reset with the output held");
    end
  endtask
endclass
