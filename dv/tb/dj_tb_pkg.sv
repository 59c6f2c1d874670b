package dj_tb_pkg;
  import dj_pkg::*;

  // model bridge
  import "DPI-C" function int dj_model_open(input string command);
  import "DPI-C" function int dj_model_close();
  import "DPI-C" function void dj_line_begin(input string text);
  import "DPI-C" function void dj_line_add(input string text);
  import "DPI-C" function void dj_hex_begin();
  import "DPI-C" function void dj_hex_push(input int value, input int bits);
  import "DPI-C" function void dj_hex_end();
  import "DPI-C" function int dj_line_send();
  import "DPI-C" function int dj_reply_next();
  import "DPI-C" function string dj_request_text();
  import "DPI-C" function int dj_tok_count();
  import "DPI-C" function string dj_tok(input int index);
  import "DPI-C" function longint dj_tok_dec(input int index);
  import "DPI-C" function int dj_tok_bit(input int index, input int bit_index);
  import "DPI-C" function void dj_act_add(input int bits);
  import "DPI-C" function longint dj_act_total();

  // test result
  string test_name = "none";
  bit test_over;

  function automatic void tb_fail(string reason);
    if (!test_over) begin
      test_over = 1;
      $display("TEST %s FAIL %s", test_name, reason);
      void'(dj_model_close());
    end
    $fatal(1, "test failed");
  endfunction

  function automatic void tb_pass();
    if (test_over) return;
    test_over = 1;
    if (dj_model_close() != 0) begin
      $display("TEST %s FAIL model process did not exit cleanly", test_name);
      $fatal(1, "test failed");
    end
    $display("TEST %s PASS", test_name);
    $finish;
  endfunction

  // a test whose check does not apply to this build ends as skipped, never as passed
  function automatic void tb_skip(string reason);
    test_over = 1;
    void'(dj_model_close());
    $display("TEST %s SKIP %s", test_name, reason);
    $finish;
  endfunction

  // The testbench draws from a generator of its own (SplitMix64). The checkers bound into the
  // RTL draw from $urandom every cycle and the netlist has none of them, so with $urandom the
  // stimulus of one seed would differ between the RTL and the netlist.
  longint unsigned random_state;

  function automatic void tb_seed(int unsigned seed);
    random_state = 64'(seed);
  endfunction

  function automatic int unsigned tb_random();
    longint unsigned mixed;
    random_state += 64'h9e37_79b9_7f4a_7c15;
    mixed = random_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + (tb_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (tb_random() % 100) < percent;
  endfunction

  // standard normal sample, Box-Muller
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'(tb_random()) + 1.0) / 4294967297.0;
    u2 = real'(tb_random()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int sat8(real value);
    int rounded;
    if (value > 127.0) return 127;
    if (value < -127.0) return -127;
    rounded = int'(value);
    return rounded;
  endfunction

  typedef struct {
    int unsigned region;
    int unsigned index;
    logic [31:0] data;
  } tab_word_t;

  typedef class dj_env;

  // code parameters as loaded into one bank
  class dj_code_info;
    string case_name;
    string overrides;
    int z;
    int nb;
    int mb;
    int kb;
    int k_split;
    int k_full;
    int full_default;
    int llr_shift;
    int n_short;
    int q;
    int nfix;
    int n;
    int t;
    int kout;
    int shift[6][72];
    int fix_lane[NFIX_MAX];
    int fix_col[NFIX_MAX];

    function void from_image(tab_word_t words[$]);
      foreach (words[w]) begin
        if (words[w].region == 1) begin
          if (words[w].index % 128 < 72 && words[w].index / 128 < 6) begin
            shift[words[w].index/128][words[w].index%128] = int'(words[w].data[6:0]);
          end
          continue;
        end
        if (words[w].region != 0) continue;
        if (words[w].index >= 8 && words[w].index < 8 + NFIX_MAX) begin
          fix_lane[words[w].index-8] = int'(words[w].data[6:0]);
          fix_col[words[w].index-8]  = int'(words[w].data[10:8]);
        end
        case (words[w].index)
          0: begin
            z  = int'(words[w].data[6:0]);
            nb = int'(words[w].data[14:8]);
            mb = int'(words[w].data[18:16]);
          end
          1: begin
            k_split      = int'(words[w].data[3:0]);
            k_full       = int'(words[w].data[7:4]);
            full_default = int'(words[w].data[8]);
            llr_shift    = int'(words[w].data[14:12]);
          end
          2: begin
            n_short = int'(words[w].data[12:0]);
            q       = int'(words[w].data[22:16]);
          end
          3: nfix = int'(words[w].data[3:0]);
          default: ;
        endcase
      end
      kb   = nb - mb;
      n    = nb * z;
      t    = n - n_short - q * kb;
      kout = kb * z - n_short + nfix;
    endfunction

    function int passes(int parts);
      return (nb + parts - 1) / parts;
    endfunction

    function int beats();
      return (t + LLR_BEAT_LLRS - 1) / LLR_BEAT_LLRS;
    endfunction

    function int shortened_lanes(int column);
      int left;
      left = n_short - column * (z - q);
      if (left < 0) left = 0;
      return (left < z - q) ? left : z - q;
    endfunction

    function real rate();
      return real'(kout) / real'(t);
    endfunction

    function string describe();
      return $sformatf("%s%s (Z %0d, Nb %0d, Mb %0d, T %0d, Kout %0d)", case_name,
                       (overrides == "") ? "" : {" ", overrides}, z, nb, mb, t, kout);
    endfunction
  endclass

  // reference model process
  class dj_model;
    function void open(string command);
      if (dj_model_open(command) != 0) tb_fail({"cannot start the model: ", command});
    endfunction

    function int send();
      int count;
      count = dj_line_send();
      if (count < 0) tb_fail($sformatf("model gave no reply to '%.80s'", dj_request_text()));
      if (count == 0) tb_fail($sformatf("model gave an empty reply to '%.80s'", dj_request_text()));
      if (dj_tok(0) == "error") begin
        tb_fail($sformatf("model error '%s %s %s %s' on '%.80s'", dj_tok(1), dj_tok(2), dj_tok(3),
                          dj_tok(4), dj_request_text()));
      end
      return count;
    endfunction

    function void expect_word(string word);
      if (dj_tok(0) != word) begin
        tb_fail($sformatf("model replied '%s' to '%.80s', expected '%s'", dj_tok(0),
                          dj_request_text(), word));
      end
    endfunction

    function bit ok_or_err();
      if (dj_tok(0) == "ok") return 0;
      if (dj_tok(0) == "err") return 1;
      tb_fail($sformatf("model replied '%s' to '%.80s'", dj_tok(0), dj_request_text()));
      return 1;
    endfunction

    function void reset();
      dj_line_begin("reset");
      void'(send());
      expect_word("ok");
    endfunction

    function void image(string case_name, string overrides, ref tab_word_t words[$]);
      longint count;
      words.delete();
      dj_line_begin({"image ", case_name});
      if (overrides != "") dj_line_add(overrides);
      void'(send());
      count = dj_tok_dec(0);
      if (count <= 0) tb_fail($sformatf("model image of %s has %0d words", case_name, count));
      for (longint line = 0; line < count; line++) begin
        tab_word_t word;
        if (dj_reply_next() < 3) tb_fail($sformatf("model image of %s ended early", case_name));
        word.region = 32'(dj_tok_dec(0));
        word.index  = 32'(dj_tok_dec(1));
        if ($sscanf(dj_tok(2), "%h", word.data) != 1) tb_fail("model image word not hex");
        words.push_back(word);
      end
    endfunction

    function bit tab(int slot, tab_word_t word);
      dj_line_begin($sformatf("tab %0d %0d %0d %08x", slot, word.region, word.index, word.data));
      void'(send());
      return ok_or_err();
    endfunction

    function bit commit(int slot);
      dj_line_begin($sformatf("commit %0d", slot));
      void'(send());
      return ok_or_err();
    endfunction

    function bit limit(int value);
      dj_line_begin($sformatf("limit %0d", value));
      void'(send());
      return ok_or_err();
    endfunction

    function bit push(logic [31:0] desc);
      dj_line_begin($sformatf("push %08x", desc));
      void'(send());
      expect_word("ok");
      return dj_tok_dec(1) != 0;
    endfunction

    function void done(int tag);
      dj_line_begin($sformatf("done %0d", tag));
      void'(send());
      expect_word("ok");
    endfunction

    function bit check(int slot, bit codeword[]);
      dj_line_begin($sformatf("check %0d %0d", slot, codeword.size()));
      dj_hex_begin();
      foreach (codeword[position]) dj_hex_push(int'(codeword[position]), 1);
      dj_hex_end();
      void'(send());
      expect_word("ok");
      return dj_tok_dec(1) != 0;
    endfunction

    // random information bits and their transmitted codeword bits
    function void encode(int slot, int unsigned seed, bit zero, ref bit info[], ref bit tx[]);
      int info_bits;
      int tx_bits;
      dj_line_begin($sformatf("encode %0d %0d%s", slot, seed, zero ? " zero" : ""));
      void'(send());
      expect_word("cw");
      info_bits = int'(dj_tok_dec(1));
      tx_bits   = int'(dj_tok_dec(3));
      info      = new[info_bits];
      tx        = new[tx_bits];
      foreach (info[position]) info[position] = dj_tok_bit(2, position) == 1;
      foreach (tx[position]) tx[position] = dj_tok_bit(4, position) == 1;
    endfunction
  endclass

  // one LLR frame as the driver sends it
  class dj_frame;
    byte llr[];
    int beats;
    int gap_percent;
    bit first_user = 1;
    string kind = "random";
    bit noiseless;
    bit have_codeword;
    bit info[];
    bit tx[];
    byte driven[];
    longint unsigned last_cycle;
    bit block_idle;
    bit all_zero;
  endclass

  // one pushed job and, once its frame is sent, its expected result
  class dj_job;
    int unsigned index;
    logic [31:0] desc;
    bit reject;
    int slot;
    dj_code_info code;
    dj_frame frame;
    bit paired;
    int tag;
    logic [47:0] user;
    int nbits;
    bit data[];
    bit latency_checked;
    int limit;
    logic [47:0] seen_user;
    int unsigned done_order;

    function string name();
      return $sformatf("job %0d (tag 0x%04x)", index, desc[31:16]);
    endfunction
  endclass

  // one job as it left the decoded stream
  class dj_out_job;
    logic [OUT_DATA_W-1:0] beats[$];
    logic [47:0] user;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  endclass

  // ID value of the interface specification, release 1.0
  localparam logic [31:0] SPEC_ID = 32'h444A_0101;
  localparam int unsigned HD_WORD_W = 80;
  localparam int unsigned HD_BUFS_MAX = 1 << HD_BUF_W;

  // one admitted job as the hard-decision monitor sees it
  class dj_hd_record;
    int tag;
    int slot;
    int bank;
    bit reject;
    int hd_buf;
    dj_code_info code;
    bit done;
    bit pass;
    bit syndrome_zero;
    int unsigned done_order;
    int bad_row;
    int bad_lane;
    bit hd[];
  endclass

  // hard decisions written into the output buffers, against H·c and the delivered bits
  class dj_hd_monitor;
    int parts;
    dj_code_info banks[8][2];
    logic [HD_WORD_W-1:0] columns[HD_BUFS_MAX][72];
    bit written[HD_BUFS_MAX][72];
    dj_hd_record admitted_q[$];
    int unsigned done_count;
    int unsigned pass_checks;
    int unsigned info_checks;

    function new(int parts_in);
      parts = parts_in;
    endfunction

    function void forget_codes();
      foreach (banks[slot, bank]) banks[slot][bank] = null;
    endfunction

    function void reset();
      admitted_q.delete();
      foreach (written[buffer, column]) written[buffer][column] = 0;
    endfunction

    function void write(int part, int buffer, int slot, logic [HD_WORD_W-1:0] data);
      int column;
      column = slot * parts + part;
      if (column >= 72) tb_fail($sformatf("hard decisions written to column slot %0d of part %0d",
                                          slot, part));
      columns[buffer][column] = data;
      written[buffer][column] = 1;
    endfunction

    function void admit(dj_adm_t adm);
      dj_hd_record record;
      record = new();
      record.tag = int'(adm.job.tag);
      record.slot = int'(adm.job.code);
      record.bank = int'(adm.job.bank);
      record.reject = adm.job.reject;
      record.hd_buf = int'(adm.hd_buf);
      if (!record.reject) begin
        record.code = banks[record.slot][record.bank];
        if (record.code == null) begin
          tb_fail($sformatf("job tag 0x%04x admitted on slot %0d bank %0d, never loaded",
                            record.tag, record.slot, record.bank));
        end
      end
      admitted_q.push_back(record);
    endfunction

    // shortened bits count as 0 whatever the buffer holds
    function void done(dj_done_t result);
      dj_hd_record record;
      dj_code_info code;
      logic [HD_WORD_W-1:0] mask;
      logic [HD_WORD_W-1:0] rows[6];
      record = null;
      foreach (admitted_q[n]) begin
        if (!admitted_q[n].reject && !admitted_q[n].done
            && admitted_q[n].hd_buf == int'(result.hd_buf)) begin
          record = admitted_q[n];
          break;
        end
      end
      if (record == null) begin
        tb_fail($sformatf("decode result for hard-decision buffer %0d with no job admitted to it",
                          result.hd_buf));
      end
      code = record.code;
      mask = (HD_WORD_W'(1) << code.z) - 1;
      record.hd = new[code.n];
      foreach (rows[i]) rows[i] = '0;
      for (int j = 0; j < code.nb; j++) begin
        logic [HD_WORD_W-1:0] word;
        if (!written[record.hd_buf][j]) begin
          tb_fail($sformatf("job tag 0x%04x: block column %0d never written to buffer %0d",
                            record.tag, j, record.hd_buf));
        end
        word = columns[record.hd_buf][j] & mask;
        if (j < code.kb) word &= ~((HD_WORD_W'(1) << code.shortened_lanes(j)) - 1);
        for (int lane = 0; lane < code.z; lane++) record.hd[j*code.z+lane] = word[lane];
        for (int i = 0; i < code.mb; i++) begin
          int s;
          s = code.shift[i][j] % code.z;
          rows[i] ^= ((word >> s) | (word << (code.z - s))) & mask;
        end
      end
      record.syndrome_zero = 1;
      record.bad_row = -1;
      for (int i = 0; i < code.mb && record.syndrome_zero; i++) begin
        for (int lane = 0; lane < code.z; lane++) begin
          if (rows[i][lane]) begin
            record.syndrome_zero = 0;
            record.bad_row = i;
            record.bad_lane = lane;
            break;
          end
        end
      end
      for (int j = 0; j < 72; j++) written[record.hd_buf][j] = 0;
      record.done = 1;
      record.pass = result.pass;
      record.done_order = done_count++;
      if (result.pass != record.syndrome_zero) begin
        tb_fail($sformatf("job tag 0x%04x: decode result pass %0d, H·c of its hard decisions %s",
                          record.tag, result.pass, describe(record)));
      end
    endfunction

    function bit codeword_zero(dj_code_info code, bit codeword[]);
      for (int i = 0; i < code.mb; i++) begin
        for (int r = 0; r < code.z; r++) begin
          bit parity;
          parity = 0;
          for (int j = 0; j < code.nb; j++) begin
            parity ^= codeword[j*code.z+(r+code.shift[i][j])%code.z];
          end
          if (parity) return 0;
        end
      end
      return 1;
    endfunction

    function string describe(dj_hd_record record);
      if (record.syndrome_zero) return "is zero";
      return $sformatf("fails block row %0d row %0d", record.bad_row, record.bad_lane);
    endfunction

    // information positions in information order
    function void info_positions(dj_code_info code, ref int positions[$]);
      positions.delete();
      for (int j = 0; j < code.kb; j++) begin
        for (int lane = code.shortened_lanes(j); lane < code.z; lane++) begin
          positions.push_back(j * code.z + lane);
        end
      end
      for (int f = 0; f < code.nfix; f++) begin
        positions.push_back((code.kb + code.fix_col[f]) * code.z + code.fix_lane[f]);
      end
    endfunction

    // called for every job that leaves the decoded stream, in order
    function dj_hd_record output_job(dj_out_job out);
      dj_hd_record record;
      dj_cpl_t user;
      int positions[$];
      user = out.user;
      if (admitted_q.size() == 0) begin
        tb_fail($sformatf("job tag 0x%04x left the decoded stream without an admission",
                          user.tag));
      end
      record = admitted_q.pop_front();
      if (record.tag != int'(user.tag) || record.reject != user.reject) begin
        tb_fail($sformatf("job tag 0x%04x (reject %0d) out, admitted next was 0x%04x (reject %0d)",
                          user.tag, user.reject, record.tag, record.reject));
      end
      if (record.reject) return record;
      if (!record.done) tb_fail($sformatf("job tag 0x%04x left the stream before its decode result",
                                          record.tag));
      if (user.pass != record.syndrome_zero) begin
        tb_fail($sformatf("job tag 0x%04x: pass %0d on the stream, H·c of its hard decisions %s",
                          record.tag, user.pass, describe(record)));
      end
      pass_checks++;
      info_positions(record.code, positions);
      if (positions.size() != record.code.kout) tb_fail("information position count");
      foreach (positions[n]) begin
        bit seen;
        seen = out.beats[n/OUT_DATA_W][n%OUT_DATA_W];
        if (seen !== record.hd[positions[n]]) begin
          tb_fail($sformatf("job tag 0x%04x: information bit %0d is %0d, hard decision %0d is %0d",
                            record.tag, n, seen, positions[n], record.hd[positions[n]]));
        end
      end
      info_checks++;
      return record;
    endfunction
  endclass

  dj_hd_monitor hd_monitor;

  class dj_scoreboard;
    dj_model model;
    int parts;
    dj_job pushed_q[$];
    dj_frame frame_q[$];
    dj_job expect_q[$];
    dj_job finished_q[$];
    dj_code_info active_code[8];
    logic [47:0] cpl_q[$];
    int unsigned pushed;
    int unsigned paired;
    int unsigned outputs;
    longint unsigned first_beat_cycles[$];
    longint unsigned last_output_cycle;
    bit sink_always_ready;
    bit cpl_drained;
    int unsigned latency_checks;
    int unsigned clean_checks;
    int unsigned codeword_checks;
    int unsigned decoded;
    int unsigned fails;
    int unsigned rejects;
    longint unsigned corrected;
    int unsigned iteration_sum;
    int unsigned hist[32];

    function new(dj_model model_in, int parts_in);
      model = model_in;
      parts = parts_in;
    endfunction

    function void clear();
      pushed_q.delete();
      frame_q.delete();
      expect_q.delete();
      finished_q.delete();
      cpl_q.delete();
      pushed  = 0;
      paired  = 0;
      outputs = 0;
    endfunction

    function void clear_stats();
      decoded = 0;
      fails = 0;
      rejects = 0;
      corrected = 0;
      iteration_sum = 0;
      foreach (hist[n]) hist[n] = 0;
    endfunction

    function int unsigned outstanding();
      return pushed - outputs;
    endfunction

    function void job_pushed(dj_job job);
      job.index = pushed;
      pushed++;
      pushed_q.push_back(job);
      pair();
    endfunction

    function void frame_sent(dj_frame frame);
      frame.block_idle = (expect_q.size() == 0) && (frame_q.size() == 0) && sink_always_ready;
      frame_q.push_back(frame);
      pair();
    endfunction

    // a frame is reported to the model only after its job's push
    function void pair();
      while (pushed_q.size() > 0 && frame_q.size() > 0) begin
        dj_job   job;
        dj_frame frame;
        job   = pushed_q.pop_front();
        frame = frame_q.pop_front();
        job.frame = frame;
        dj_line_begin($sformatf("frame %0d", frame.driven.size()));
        dj_hex_begin();
        foreach (frame.driven[n]) dj_hex_push(int'(frame.driven[n]), 8);
        dj_hex_end();
        void'(model.send());
        model.expect_word("exp");
        job.tag = int'(dj_tok_dec(1));
        if ($sscanf(dj_tok(2), "%h", job.user) != 1) tb_fail("model frame reply has no user field");
        job.nbits = int'(dj_tok_dec(3));
        job.data = new[job.nbits];
        foreach (job.data[n]) job.data[n] = dj_tok_bit(4, n) == 1;
        if (job.user[31:16] != job.desc[31:16]) begin
          tb_fail($sformatf("%s: model expects tag 0x%04x, the push had 0x%04x", job.name(),
                            job.user[31:16], job.desc[31:16]));
        end
        job.paired = 1;
        paired++;
        expect_q.push_back(job);
      end
    endfunction

    function string field_diff(logic [47:0] seen, logic [47:0] wanted);
      dj_cpl_t s;
      dj_cpl_t w;
      string text;
      s = seen;
      w = wanted;
      text = "";
      if (s.iters != w.iters) text = {text, $sformatf(" iters %0d/%0d", s.iters, w.iters)};
      if (s.pass != w.pass) text = {text, $sformatf(" pass %0d/%0d", s.pass, w.pass)};
      if (s.reject != w.reject) text = {text, $sformatf(" reject %0d/%0d", s.reject, w.reject)};
      if (s.short_frame != w.short_frame) begin
        text = {text, $sformatf(" short %0d/%0d", s.short_frame, w.short_frame)};
      end
      if (s.long_frame != w.long_frame) begin
        text = {text, $sformatf(" long %0d/%0d", s.long_frame, w.long_frame)};
      end
      if (s.flips != w.flips) text = {text, $sformatf(" flips %0d/%0d", s.flips, w.flips)};
      if (s.tag != w.tag) text = {text, $sformatf(" tag 0x%04x/0x%04x", s.tag, w.tag)};
      if (s.rsvd_hi != w.rsvd_hi || s.rsvd_lo != w.rsvd_lo) text = {text, " reserved bits"};
      return {text, " (seen/expected)"};
    endfunction

    // full codeword from the encoder's information and transmitted bits
    function void codeword_of(dj_code_info code, bit info[], bit tx[], ref bit codeword[]);
      int tx_index;
      int info_index;
      codeword   = new[code.n];
      tx_index   = 0;
      info_index = 0;
      for (int column = 0; column < code.nb; column++) begin
        for (int lane = 0; lane < code.z; lane++) begin
          int position;
          position = column * code.z + lane;
          if (column < code.kb && lane < code.shortened_lanes(column)) begin
            codeword[position] = 0;
          end else if (column < code.kb && lane >= code.z - code.q) begin
            codeword[position] = info[info_index++];
          end else begin
            codeword[position] = tx[tx_index++];
            if (column < code.kb) info_index++;
          end
        end
      end
    endfunction

    // the failing job's stimulus, so the model alone can replay it
    function void dump_job(dj_job job, dj_out_job out);
      string path;
      int file;
      if (!$value$plusargs("FAIL_DUMP=%s", path)) return;
      file = $fopen(path, "w");
      if (file == 0) return;
      $fdisplay(file, "job %0d desc %08x slot %0d code %s", job.index, job.desc, job.slot,
                (job.code == null) ? "none" : job.code.describe());
      $fdisplay(file, "seen user %012x expected %012x", out.user, job.user);
      $fwrite(file, "push %08x\nframe %0d ", job.desc, job.frame.driven.size());
      for (int n = job.frame.driven.size() - 1; n >= 0; n--) begin
        $fwrite(file, "%02x", job.frame.driven[n]);
      end
      $fwrite(file, "\n");
      $fclose(file);
    endfunction

    function void output_job(dj_out_job out, dj_env env);
      dj_job job;
      dj_cpl_t user;
      int beats_expected;
      pair();
      if (expect_q.size() == 0) begin
        tb_fail($sformatf("output job with tag 0x%04x and no pending job (%0d pushed, %0d out)",
                          out.user[31:16], pushed, outputs));
      end
      job  = expect_q.pop_front();
      user = out.user;

      // status and order
      if (out.user[31:16] != job.user[31:16]) begin
        tb_fail($sformatf("%s: tag 0x%04x on the output, job lost, duplicated or reordered",
                          job.name(), out.user[31:16]));
      end
      if (out.user !== job.user) begin
        dump_job(job, out);
        tb_fail($sformatf("%s: TUSER %012x, model %012x:%s", job.name(), out.user, job.user,
                          field_diff(out.user, job.user)));
      end

      // data
      beats_expected = (job.nbits == 0) ? 1 : (job.nbits + OUT_DATA_W - 1) / OUT_DATA_W;
      if (out.beats.size() != beats_expected) begin
        tb_fail($sformatf("%s: %0d beats, expected %0d", job.name(), out.beats.size(),
                          beats_expected));
      end
      for (int n = 0; n < beats_expected * OUT_DATA_W; n++) begin
        bit seen;
        bit wanted;
        seen   = out.beats[n/OUT_DATA_W][n%OUT_DATA_W];
        wanted = (n < job.nbits) ? job.data[n] : 1'b0;
        if (seen !== wanted) begin
          dump_job(job, out);
          tb_fail($sformatf("%s: data bit %0d (beat %0d) is %0d, expected %0d%s", job.name(), n,
                            n / OUT_DATA_W, seen, wanted, (n >= job.nbits) ? " (padding)" : ""));
        end
      end

      // hard decisions as written into the output buffer
      begin
        dj_hd_record record;
        record = hd_monitor.output_job(out);
        job.done_order = record.done_order;
      end

      // an all-zero frame is the all-zero codeword, which passes at once
      if (job.frame.all_zero && !job.reject) begin
        if (!user.pass || user.flips != 0 || (job.desc[10] && user.iters != 1)
            || out.beats.size() == 0) begin
          tb_fail($sformatf("%s: all-zero frame gave pass %0d, %0d iterations, %0d flips",
                            job.name(), user.pass, user.iters, user.flips));
        end
        foreach (out.beats[n]) begin
          if (out.beats[n] != 0) tb_fail({job.name(), ": all-zero frame gave a one"});
        end
      end

      // the first iteration decides every bit by its channel value
      if (!job.reject && user.iters == 1 && user.flips != 0) begin
        tb_fail($sformatf("%s: %0d flipped bits after one iteration", job.name(), user.flips));
      end

      // a noiseless codeword decodes at once to its own information bits
      if (job.frame.noiseless && job.frame.have_codeword && !job.reject && job.code.q == 0) begin
        if (!user.pass || (job.desc[10] && user.iters != 1)) begin
          tb_fail($sformatf("%s: noiseless codeword gave pass %0d after %0d iterations",
                            job.name(), user.pass, user.iters));
        end
        foreach (job.frame.info[n]) begin
          if (job.data[n] != job.frame.info[n]) begin
            tb_fail($sformatf("%s: noiseless codeword, information bit %0d differs", job.name(),
                              n));
          end
        end
        clean_checks++;
      end

      // pass means H·c = 0, checked on the full codeword when it is known
      if (job.frame.have_codeword && user.pass && !job.reject && !out.user[8] && !out.user[9])
      begin
        bit same;
        same = 1;
        foreach (job.frame.info[n]) if (job.data[n] != job.frame.info[n]) same = 0;
        if (same) begin
          bit codeword[];
          codeword_of(job.code, job.frame.info, job.frame.tx, codeword);
          // the model checks against the slot's active bank, which a commit may have replaced
          if (job.code == active_code[job.slot] ? !model.check(job.slot, codeword)
              : !hd_monitor.codeword_zero(job.code, codeword)) begin
            tb_fail($sformatf("%s: pass reported but H·c is not zero for the sent codeword",
                              job.name()));
          end
          codeword_checks++;
        end
      end

      // latency of a job that found the block idle
      if (job.frame.block_idle && (!job.desc[11] || cpl_drained)) begin
        longint unsigned bound;
        int passes;
        int partner;
        int iteration;
        passes = job.reject ? 0 : job.code.passes(parts);

        // the longest pass of the later jobs whose frames are in before this first beat
        partner = 0;
        foreach (expect_q[n]) begin
          if (!expect_q[n].reject && expect_q[n].frame.last_cycle < out.first_cycle
              && expect_q[n].code.passes(parts) > partner) begin
            partner = expect_q[n].code.passes(parts);
          end
        end
        iteration = passes + partner + 10;
        bound = 64'(int'(user.iters) * iteration + 160);
        if (out.first_cycle - job.frame.last_cycle > bound) begin
          tb_fail($sformatf("%s: first beat %0d cycles after the frame, bound %0d", job.name(),
                            out.first_cycle - job.frame.last_cycle, bound));
        end
        latency_checks++;
      end

      if (job.desc[11]) cpl_q.push_back(out.user);
      model.done(job.tag);
      first_beat_cycles.push_back(out.first_cycle);
      job.seen_user = out.user;
      finished_q.push_back(job);
      last_output_cycle = out.last_cycle;
      outputs++;

      if (user.reject) begin
        rejects++;
      end else begin
        decoded++;
        if (!user.pass) fails++;
        corrected += 64'(user.flips);
        iteration_sum += 32'(user.iters);
        hist[user.iters]++;
      end
    endfunction
  endclass

  class dj_axil_host;
    virtual dj_tb_if vif;
    semaphore lock;
    int max_delay = 3;
    bit fast;
    longint unsigned last_busy_cycle;
    bit busy;
    int unsigned accesses;
    int iter_limit = DEFAULT_ITER;

    function new(virtual dj_tb_if vif_in);
      vif  = vif_in;
      lock = new(1);
    endfunction

    function void idle_outputs();
      vif.axil_req.aw_valid = 0;
      vif.axil_req.w_valid  = 0;
      vif.axil_req.b_ready  = 0;
      vif.axil_req.ar_valid = 0;
      vif.axil_req.r_ready  = 0;
    endfunction

    task automatic write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data,
                         output dj_axil_resp_e resp);
      int aw_delay;
      int w_delay;
      bit aw_done;
      bit w_done;
      bit b_done;
      bit stalled;
      dj_axil_resp_e stalled_resp;
      int count;
      lock.get(1);
      busy = 1;
      aw_delay = urange(0, fast ? 1 : max_delay);
      w_delay = urange(0, fast ? 1 : max_delay);
      aw_done = 0;
      w_done = 0;
      b_done = 0;
      stalled = 0;
      count = 0;
      vif.axil_req.aw.addr = addr;
      vif.axil_req.aw.prot = 3'b000;
      vif.axil_req.w.data = data;
      vif.axil_req.w.strb = 4'hf;
      while (!b_done) begin
        vif.axil_req.aw_valid = !aw_done && count >= aw_delay;
        vif.axil_req.w_valid  = !w_done && count >= w_delay;
        vif.axil_req.b_ready  = aw_done && w_done && (fast || chance(70));
        @(negedge vif.clk);
        if (stalled && (!vif.axil_rsp.b_valid || vif.axil_rsp.b_resp != stalled_resp)) begin
          tb_fail($sformatf("AXI B response changed while stalled, address 0x%03x", addr));
        end
        if (vif.axil_rsp.b_valid && !(aw_done && w_done)) begin
          tb_fail($sformatf("AXI B valid before AW and W were taken, address 0x%03x", addr));
        end
        if (vif.axil_rsp.r_valid) tb_fail("AXI R valid with no read outstanding");
        if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1;
        if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1;
        if (vif.axil_req.b_ready && vif.axil_rsp.b_valid) begin
          b_done = 1;
          resp   = vif.axil_rsp.b_resp;
        end
        stalled = vif.axil_rsp.b_valid && !vif.axil_req.b_ready;
        stalled_resp = vif.axil_rsp.b_resp;
        @(posedge vif.clk);
        #1;
        count++;
        if (count > 2000) tb_fail($sformatf("AXI write to 0x%03x got no response", addr));
      end
      if (addr == REG_ITER_LIMIT && resp == RESP_OKAY) iter_limit = int'(data[4:0]);
      idle_outputs();
      accesses++;
      busy = 0;
      last_busy_cycle = vif.cycle;
      lock.put(1);
    endtask

    task automatic read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                        output dj_axil_resp_e resp);
      int ar_delay;
      bit ar_done;
      bit r_done;
      bit stalled;
      logic [31:0] stalled_data;
      dj_axil_resp_e stalled_resp;
      int count;
      lock.get(1);
      busy = 1;
      ar_delay = urange(0, max_delay);
      ar_done = 0;
      r_done = 0;
      stalled = 0;
      count = 0;
      vif.axil_req.ar.addr = addr;
      vif.axil_req.ar.prot = 3'b000;
      while (!r_done) begin
        vif.axil_req.ar_valid = !ar_done && count >= ar_delay;
        vif.axil_req.r_ready  = ar_done && chance(70);
        @(negedge vif.clk);
        if (stalled && (!vif.axil_rsp.r_valid || vif.axil_rsp.r_data != stalled_data
                        || vif.axil_rsp.r_resp != stalled_resp)) begin
          tb_fail($sformatf("AXI R response changed while stalled, address 0x%03x", addr));
        end
        if (vif.axil_rsp.r_valid && !ar_done) begin
          tb_fail($sformatf("AXI R valid before AR was taken, address 0x%03x", addr));
        end
        if (vif.axil_rsp.b_valid) tb_fail("AXI B valid with no write outstanding");
        if (vif.axil_req.ar_valid && vif.axil_rsp.ar_ready) ar_done = 1;
        if (vif.axil_req.r_ready && vif.axil_rsp.r_valid) begin
          r_done = 1;
          data   = vif.axil_rsp.r_data;
          resp   = vif.axil_rsp.r_resp;
        end
        stalled = vif.axil_rsp.r_valid && !vif.axil_req.r_ready;
        stalled_data = vif.axil_rsp.r_data;
        stalled_resp = vif.axil_rsp.r_resp;
        @(posedge vif.clk);
        #1;
        count++;
        if (count > 2000) tb_fail($sformatf("AXI read of 0x%03x got no response", addr));
      end
      idle_outputs();
      accesses++;
      busy = 0;
      last_busy_cycle = vif.cycle;
      lock.put(1);
    endtask

    task automatic write_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data,
                                dj_axil_resp_e wanted, string what = "");
      dj_axil_resp_e resp;
      write(addr, data, resp);
      if (resp != wanted) begin
        tb_fail($sformatf("write 0x%08x to 0x%03x%s: %s, expected %s", data, addr,
                          (what == "") ? "" : {" (", what, ")"}, resp.name(), wanted.name()));
      end
    endtask

    task automatic read_value(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
      dj_axil_resp_e resp;
      read(addr, data, resp);
      if (resp != RESP_OKAY) tb_fail($sformatf("read of 0x%03x: %s", addr, resp.name()));
    endtask

    task automatic read_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] wanted,
                               logic [31:0] mask = '1, string what = "");
      logic [31:0] data;
      read_value(addr, data);
      if ((data & mask) !== (wanted & mask)) begin
        tb_fail($sformatf("read of 0x%03x%s: 0x%08x, expected 0x%08x (mask 0x%08x)", addr,
                          (what == "") ? "" : {" (", what, ")"}, data, wanted, mask));
      end
    endtask
  endclass

  class dj_llr_driver;
    virtual dj_tb_if vif;
    dj_scoreboard sb;
    mailbox #(dj_frame) frames;
    int unsigned epoch;
    bit active;
    int unsigned sent;
    int unsigned stray_beats;
    int beats_taken;
    int beats_total;

    function new(virtual dj_tb_if vif_in, dj_scoreboard sb_in);
      vif = vif_in;
      sb = sb_in;
      frames = new();
    endfunction

    function void send(dj_frame frame);
      if (frames.try_put(frame) == 0) tb_fail("LLR frame mailbox full");
    endfunction

    function int unsigned pending();
      return frames.num() + (active ? 1 : 0);
    endfunction

    // a reset drops queued frames; a frame already begun is finished as stray beats
    function void on_reset();
      dj_frame frame;
      epoch++;
      while (frames.try_get(frame) > 0) begin
      end
    endfunction

    task automatic run();
      dj_frame frame;
      vif.s_llr.tvalid = 0;
      vif.s_llr.tuser = 0;
      vif.s_llr.tlast = 0;
      vif.s_llr.tdata = '0;
      forever begin
        int beats;
        int unsigned start_epoch;
        bit started;
        bit dropped;
        vif.s_llr.tvalid = 0;
        frames.get(frame);
        active = 1;
        start_epoch = epoch;
        beats = (frame.beats > 0) ? frame.beats
                                  : (frame.llr.size() + LLR_BEAT_LLRS - 1) / LLR_BEAT_LLRS;
        if (beats == 0) beats = 1;
        beats_taken = 0;
        beats_total = beats;
        frame.driven = new[beats * LLR_BEAT_LLRS];
        foreach (frame.driven[n]) begin
          frame.driven[n] = (n < frame.llr.size()) ? frame.llr[n] : byte'(tb_random());
        end
        started = 0;
        dropped = 0;
        for (int beat = 0; beat < beats && !dropped; beat++) begin
          bit taken;
          while (frame.gap_percent > 0 && chance(frame.gap_percent)) begin
            vif.s_llr.tvalid = 0;
            @(posedge vif.clk);
            #1;
          end
          for (int lane = 0; lane < LLR_BEAT_LLRS; lane++) begin
            vif.s_llr.tdata[8*lane+:8] = frame.driven[beat*LLR_BEAT_LLRS+lane];
          end
          vif.s_llr.tuser  = (beat == 0) && frame.first_user;
          vif.s_llr.tlast  = (beat == beats - 1);
          vif.s_llr.tvalid = 1;
          taken = 0;
          while (!taken) begin
            @(negedge vif.clk);
            if (epoch != start_epoch && !started) begin
              dropped = 1;
              break;
            end
            taken = vif.s_llr_ready && vif.rst_n;
            @(posedge vif.clk);
            #1;
          end
          if (taken) begin
            started = 1;
            beats_taken = beat + 1;
          end
          if (taken && beat == beats - 1) frame.last_cycle = vif.cycle;
        end
        vif.s_llr.tvalid = 0;
        if (!dropped && epoch == start_epoch) begin
          sent++;
          sb.frame_sent(frame);
        end else if (!dropped) begin
          stray_beats++;
        end
        active = 0;
      end
    endtask
  endclass

  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_LONG_HOLD,
    SINK_GATED
  } dj_sink_mode_e;

  class dj_out_sink;
    virtual dj_tb_if vif;
    dj_scoreboard sb;
    dj_env env;
    dj_sink_mode_e mode = SINK_ALWAYS;
    int ready_percent = 60;
    int hold_cycles = 400;
    int unsigned allowed_jobs;
    int unsigned beats_seen;
    longint unsigned stall_cycles;
    longint unsigned stall_run;
    longint unsigned longest_stall;
    longint unsigned last_beat_cycle;
    int hold_left;

    function new(virtual dj_tb_if vif_in, dj_scoreboard sb_in);
      vif = vif_in;
      sb = sb_in;
    endfunction

    function void set_mode(dj_sink_mode_e new_mode);
      mode = new_mode;
      sb.sink_always_ready = (new_mode == SINK_ALWAYS);
    endfunction

    function bit want_ready();
      case (mode)
        SINK_ALWAYS: return 1;
        SINK_RANDOM: return chance(ready_percent);
        SINK_LONG_HOLD: begin
          if (hold_left > 0) begin
            hold_left--;
            return 0;
          end
          if (chance(2)) hold_left = hold_cycles;
          return chance(80);
        end
        default: return allowed_jobs > 0;
      endcase
    endfunction

    task automatic run();
      dj_out_job job;
      bit stalled;
      dj_out_axis_t held;
      job = null;
      stalled = 0;
      forever begin
        vif.m_out_ready = want_ready();
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          job = null;
          stalled = 0;
        end else begin
          if (stalled && (!vif.m_out.tvalid || vif.m_out.tdata !== held.tdata
                          || vif.m_out.tuser !== held.tuser || vif.m_out.tlast !== held.tlast))
          begin
            tb_fail($sformatf("decoded stream changed while stalled at cycle %0d", vif.cycle));
          end
          if (vif.m_out.tvalid && !vif.m_out_ready) begin
            stall_cycles++;
            stall_run++;
            if (stall_run > longest_stall) longest_stall = stall_run;
          end else begin
            stall_run = 0;
          end
          if (vif.m_out.tvalid && vif.m_out_ready) begin
            if (job == null) begin
              job = new();
              job.user = vif.m_out.tuser;
              job.first_cycle = vif.cycle;
            end else if (vif.m_out.tuser !== job.user) begin
              tb_fail($sformatf("decoded stream TUSER changed inside a job (0x%012x, then 0x%012x)",
                                job.user, vif.m_out.tuser));
            end
            job.beats.push_back(vif.m_out.tdata);
            beats_seen++;
            last_beat_cycle = vif.cycle;
            if (job.beats.size() > 64) tb_fail("decoded job longer than 64 beats");
            if (vif.m_out.tlast) begin
              job.last_cycle = vif.cycle;
              if (mode == SINK_GATED && allowed_jobs > 0) allowed_jobs--;
              sb.output_job(job, env);
              job = null;
            end
          end
          stalled = vif.m_out.tvalid && !vif.m_out_ready;
          held = vif.m_out;
        end
        @(posedge vif.clk);
        #1;
      end
    endtask
  endclass

  // completion queue reader, every entry against the stream's TUSER
  class dj_cq_reader;
    dj_axil_host host;
    dj_scoreboard sb;
    bit enabled;
    int unsigned popped;

    function new(dj_axil_host host_in, dj_scoreboard sb_in);
      host = host_in;
      sb = sb_in;
    endfunction

    task automatic pop_one();
      logic [31:0] head0;
      logic [31:0] head1;
      logic [47:0] entry;
      logic [47:0] wanted;
      host.read_value(REG_CQ_HEAD0, head0);
      host.read_value(REG_CQ_HEAD1, head1);
      entry = {head1[15:0], head0};
      if (head1[31:16] != 0) tb_fail("CQ_HEAD1 bits 31:16 not zero");
      if (sb.cpl_q.size() == 0) begin
        tb_fail($sformatf("completion entry 0x%012x with no completed job that asked for one",
                          entry));
      end
      wanted = sb.cpl_q.pop_front();
      if (entry !== wanted) begin
        tb_fail($sformatf("completion entry %0d is 0x%012x, the stream's TUSER was 0x%012x%s",
                          popped, entry, wanted, sb.field_diff(entry, wanted)));
      end
      host.write_expect(REG_CQ_POP, 0, RESP_OKAY, "CQ_POP");
      popped++;
    endtask

    task automatic run();
      forever begin
        logic [31:0] status;
        if (!enabled) begin
          @(posedge host.vif.clk);
          #1;
          continue;
        end
        host.read_value(REG_Q_STATUS, status);
        if (status[15:8] > 32) tb_fail($sformatf("completion queue count %0d", status[15:8]));
        if (status[15:8] != 0) begin
          pop_one();
        end else begin
          repeat (20) @(posedge host.vif.clk);
          #1;
        end
      end
    endtask
  endclass

  // statistics counter preloads, taken by dj_tb_stats_preload between clock edges
  typedef struct {
    int unsigned counter;
    logic [31:0] value;
  } stat_preload_t;

  stat_preload_t stat_preload_q[$];
  bit stat_preload_bound;

  `include "dj_tb_env.svh"
  `include "dj_tb_enc.svh"
  `include "dj_tb_enc_tests.svh"
  `include "dj_tb_tab_tests.svh"
  `include "dj_tb_landing_tests.svh"
  `include "dj_tb_edge_tests.svh"
  `include "dj_tb_spec_tests.svh"
  `include "dj_tb_soak_tests.svh"
  `include "dj_tb_probe_tests.svh"
  `include "dj_tb_probe_enc_tests.svh"
  `include "dj_tb_approx_tests.svh"
  `include "dj_tb_tests.svh"

endpackage

`ifndef DJ_GATE
// Counters 0 to 3 are FRAMES, FAILS, REJECTS and CORRECTED, counter 4 + n is histogram bin n. The
// value is written straight into the RTL flops, so that saturation is reached without 2^32 frames.
module dj_tb_stats_preload (
    input logic clk_i
);
  import dj_tb_pkg::*;

  initial stat_preload_bound = 1;

  always @(negedge clk_i) begin
    while (stat_preload_q.size() != 0) begin
      stat_preload_t request;
      request = stat_preload_q.pop_front();
      case (request.counter)
        0: dj_tb_top.u_dut.u_stats.frames_q = request.value;
        1: dj_tb_top.u_dut.u_stats.fails_q = request.value;
        2: dj_tb_top.u_dut.u_stats.rejects_q = request.value;
        3: dj_tb_top.u_dut.u_stats.corrected_q = request.value;
        default: dj_tb_top.u_dut.u_stats.hist_q[request.counter-4] = request.value;
      endcase
    end
  end
endmodule

bind dj_tb_top dj_tb_stats_preload u_stats_preload (.clk_i(clk));
`endif
