module tb_model_py;

  import ff_pkg::*;
  import ff_model_pkg::*;

  typedef struct {
    int bit_index;
    int bit_value;
    int bit_info;
    int magnitude;
    int step;
  } py_decision_t;

  typedef struct {
    int flip_bit;
    py_decision_t decisions[$];
    int stop_bit;
    int steps;
    int length;
    int pass;
    int rnti_mask;
    int rnti_idx;
    bit [AMax-1:0] payload;
  } py_attempt_t;

  typedef struct {
    int index;
    int a;
    int level;
    int retries;
    string kind;
    ff_rnti_t [NumRnti-1:0] rnti;
    byte e_llrs[$];
    int y[$];
    int list_bit[$];
    int list_mag[$];
    py_attempt_t attempts[$];
    int status;
    int num_attempts;
    int rnti_idx;
    int stop_bit;
    int flip_bit;
    bit [AMax-1:0] payload;
  } py_block_t;

  int fd;
  string path;
  string where;

  // totals over the trace
  int num_blocks;
  int num_attempts;
  int num_decisions;
  int num_found;
  int found_on_retry;
  int mask_stops;
  int parity_stops;
  int short_lists;
  int kind_count[string];

  function automatic void differ(string item, int python, int model);
    $display("first difference at %s: %s is %0d in the Python trace and %0d in the model", where,
             item, python, model);
    $display("TEST FAILED");
    $fatal(1, "trace %s differs from the model", path);
  endfunction

  function automatic void same(string item, int python, int model);
    if (python != model) differ(item, python, model);
  endfunction

  function automatic void same_payload(string item, bit [AMax-1:0] python, bit [AMax-1:0] model);
    if (python != model) begin
      $display("first difference at %s: %s is %h in the Python trace and %h in the model", where,
               item, python, model);
      $display("TEST FAILED");
      $fatal(1, "trace %s differs from the model", path);
    end
  endfunction

  function automatic void expect_key(string want);
    string key;
    if ($fscanf(fd, "%s", key) != 1 || key != want)
      $fatal(1, "trace %s: expected %s at %s, read %s", path, want, where, key);
  endfunction

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "trace %s: number missing at %s", path, where);
    return value;
  endfunction

  function automatic void read_block(output py_block_t b);
    int count;
    string key;
    b.index = read_int();
    b.a = read_int();
    b.level = read_int();
    b.retries = read_int();
    void'($fscanf(fd, "%s", b.kind));
    where = $sformatf("block %0d", b.index);

    for (int r = 0; r < NumRnti; r++) begin
      int entry;
      int enable;
      int value;
      expect_key("rnti");
      void'($fscanf(fd, "%d %d %h", entry, enable, value));
      b.rnti[entry].enable = enable[0];
      b.rnti[entry].rnti   = RntiWidth'(value);
    end

    expect_key("e");
    count = read_int();
    repeat (count) b.e_llrs.push_back(byte'(read_int()));
    expect_key("y");
    count = read_int();
    repeat (count) b.y.push_back(read_int());
    expect_key("list");
    count = read_int();
    repeat (count) begin
      b.list_bit.push_back(read_int());
      b.list_mag.push_back(read_int());
    end

    forever begin
      py_attempt_t at;
      void'($fscanf(fd, "%s", key));
      if (key != "attempt") break;
      void'(read_int());
      at.flip_bit = read_int();
      count = read_int();
      repeat (count) begin
        py_decision_t d;
        expect_key("d");
        d.bit_index = read_int();
        d.bit_value = read_int();
        d.bit_info = read_int();
        d.magnitude = read_int();
        d.step = read_int();
        at.decisions.push_back(d);
      end
      expect_key("stop");
      at.stop_bit = read_int();
      at.steps = read_int();
      at.length = read_int();
      at.pass = read_int();
      void'($fscanf(fd, "%h", at.rnti_mask));
      at.rnti_idx = read_int();
      void'($fscanf(fd, "%h", at.payload));
      b.attempts.push_back(at);
    end

    if (key != "outcome") $fatal(1, "trace %s: outcome missing at %s", path, where);
    b.status = read_int();
    b.num_attempts = read_int();
    b.rnti_idx = read_int();
    b.stop_bit = read_int();
    b.flip_bit = read_int();
    void'($fscanf(fd, "%h", b.payload));
  endfunction

  function automatic void compare_attempt(py_attempt_t p, ff_model_attempt m);
    same("flipped bit", p.flip_bit, m.flip_bit);
    for (int i = 0; i < p.decisions.size() && i < m.decisions.size(); i++) begin
      string item;
      item = $sformatf("decision %0d", i);
      same({item, " bit index"}, p.decisions[i].bit_index, int'(m.decisions[i].bit_index));
      same({item, " value"}, p.decisions[i].bit_value, int'(m.decisions[i].bit_value));
      same({item, " information flag"}, p.decisions[i].bit_info, int'(m.decisions[i].bit_info));
      same({item, " magnitude"}, p.decisions[i].magnitude, int'(m.decisions[i].magnitude));
      same({item, " step"}, p.decisions[i].step, m.decisions[i].step);
    end
    same("number of decisions", p.decisions.size(), m.decisions.size());
    same("stop bit", p.stop_bit, m.stop_bit);
    same("step of the stop bit", p.steps, m.steps);
    same("attempt length", p.length, m.length);
    same("pass", p.pass, int'(m.pass));
    same("RNTI mask", p.rnti_mask, int'(m.rnti_mask));
    same("RNTI index", p.rnti_idx, m.rnti_idx);
    same_payload("payload", p.payload, m.payload);
  endfunction

  // rate recovery, the first attempt and its flip list, then the retries by the rules of Flip list
  function automatic void check_block(py_block_t b);
    ff_model_code code;
    ff_model_llrs_t y;
    ff_model_attempt first;
    ff_model_attempt at;
    int made;
    int status;
    int flipped;

    code = new(b.level, b.a);
    if (!code.valid) $fatal(1, "trace %s: block %0d has no valid code", path, b.index);
    ff_model_rate_recover(code, b.e_llrs, y);
    same("channel LLR count", b.y.size(), code.n);
    foreach (b.y[n]) same($sformatf("channel LLR y_%0d", n), b.y[n], int'(y[n]));

    first = ff_model_decode(code, y, b.rnti, -1, b.retries);
    for (int r = 0; r < b.list_bit.size() && r < first.flip_idx.size(); r++) begin
      same($sformatf("flip list entry %0d bit", r + 1), b.list_bit[r], first.flip_idx[r]);
      same($sformatf("flip list entry %0d magnitude", r + 1), b.list_mag[r], first.flip_mag[r]);
    end
    same("flip list length", b.list_bit.size(), first.flip_idx.size());

    at   = first;
    made = 0;
    forever begin
      made++;
      where = $sformatf("block %0d attempt %0d", b.index, made);
      if (made > b.attempts.size()) same("attempts made", b.attempts.size(), made);
      compare_attempt(b.attempts[made-1], at);
      num_decisions += at.decisions.size();
      if (!at.pass && at.stop_bit != code.info_bits[code.k-1]) begin
        if (code.role[at.stop_bit] - b.a < int'(CrcPlainBits)) parity_stops++;
        else mask_stops++;
      end
      if (at.pass || made > b.retries || made > first.flip_idx.size()) break;
      at = ff_model_decode(code, y, b.rnti, first.flip_idx[made-1], 0);
    end

    where = $sformatf("block %0d outcome", b.index);
    same("attempts made", b.num_attempts, made);
    status  = at.pass ? int'(StatusFound) : int'(StatusFailed);
    flipped = made == 1 ? 0 : at.flip_bit;
    same("status", b.status, status);
    same("stop bit", b.stop_bit, at.stop_bit);
    same("flipped bit", b.flip_bit, flipped);
    same("RNTI index", b.rnti_idx, at.pass ? at.rnti_idx : 0);
    same_payload("payload", b.payload, at.pass ? at.payload : '0);

    num_attempts += made;
    if (at.pass) num_found++;
    if (at.pass && made > 1) found_on_retry++;
    if (first.flip_idx.size() < b.retries) short_lists++;
    if (kind_count.exists(b.kind)) kind_count[b.kind]++;
    else kind_count[b.kind] = 1;
  endfunction

  initial begin
    string key;
    int expected;
    if (!$value$plusargs("TRACE=%s", path)) path = "trace.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "no trace file %s", path);
    where = "header";
    expect_key("blocks");
    expected = read_int();
    if (expected == 0) $fatal(1, "trace %s holds no block", path);

    forever begin
      py_block_t b;
      if ($fscanf(fd, "%s", key) != 1) $fatal(1, "trace %s ends without end line", path);
      if (key == "end") break;
      if (key != "block") $fatal(1, "trace %s: unknown line %s after %s", path, key, where);
      read_block(b);
      check_block(b);
      num_blocks++;
    end
    $fclose(fd);
    same("number of blocks", expected, num_blocks);

    $display("%0d blocks, %0d attempts, %0d decisions compared", num_blocks, num_attempts,
             num_decisions);
    $display(
        "%0d found, %0d of them on a retry; %0d parity stops, %0d mask stops before the last bit",
        num_found, found_on_retry, parity_stops, mask_stops);
    $display("%0d flip lists shorter than T", short_lists);
    foreach (kind_count[kind]) $display("  %0d blocks of kind %s", kind_count[kind], kind);
    $display("TEST PASSED");
    $finish;
  end

endmodule
