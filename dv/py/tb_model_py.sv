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

  typedef struct {
    int bit_index;
    int split;
    int step;
    int llr[$];
    int parent[$];
    int bit_value[$];
    int pm[$];
    int flag[$];
  } py_select_t;

  typedef struct {
    int index;
    int a;
    int level;
    string kind;
    ff_rnti_t [NumRnti-1:0] rnti;
    byte e_llrs[$];
    int y[$];
    int l_full;
    int walk_leaf[$];
    int walk_step[$];
    py_select_t selects[$];
    int stop_bit;
    int steps;
    int length;
    int pass;
    int winner;
    int rnti_mask;
    int rnti_idx;
    bit [AMax-1:0] payload;
  } py_list_block_t;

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

  // totals over a list trace
  int num_selects;
  int num_frozen_leaves;
  int equal_pms;
  int late_winners;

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

  function automatic void read_list_block(output py_list_block_t b);
    int count;
    string key;
    b.index = read_int();
    b.a = read_int();
    b.level = read_int();
    void'($fscanf(fd, "%s", b.kind));
    where = $sformatf("list block %0d", b.index);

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
    expect_key("walk");
    b.l_full = read_int();
    count = read_int();
    repeat (count) begin
      b.walk_leaf.push_back(read_int());
      b.walk_step.push_back(read_int());
    end

    forever begin
      py_select_t sel;
      void'($fscanf(fd, "%s", key));
      if (key != "sel") break;
      sel.bit_index = read_int();
      sel.split = read_int();
      sel.step = read_int();
      count = read_int();
      repeat (count) sel.llr.push_back(read_int());
      count = read_int();
      repeat (count) begin
        sel.parent.push_back(read_int());
        sel.bit_value.push_back(read_int());
        sel.pm.push_back(read_int());
        sel.flag.push_back(read_int());
      end
      b.selects.push_back(sel);
    end

    if (key != "stop") $fatal(1, "trace %s: stop missing at %s", path, where);
    b.stop_bit = read_int();
    b.steps = read_int();
    b.length = read_int();
    b.pass = read_int();
    b.winner = read_int();
    void'($fscanf(fd, "%h", b.rnti_mask));
    b.rnti_idx = read_int();
    void'($fscanf(fd, "%h", b.payload));
  endfunction

  // every selection's slots, then the stop, winner and outcome
  function automatic void check_list_block(py_list_block_t b);
    ff_model_code code;
    ff_model_llrs_t y;
    ff_model_attempt at;
    int model_leaves;

    code = new(b.level, b.a);
    if (!code.valid) $fatal(1, "trace %s: list block %0d has no valid code", path, b.index);
    ff_model_rate_recover(code, b.e_llrs, y);
    same("channel LLR count", b.y.size(), code.n);
    foreach (b.y[n]) same($sformatf("channel LLR y_%0d", n), b.y[n], int'(y[n]));

    where = $sformatf("list block %0d walk", b.index);
    same("L_full", b.l_full, code.l_full_list);
    model_leaves = 0;
    for (int i = 0; i <= code.info_bits[code.k-1]; i++) if (!code.sched[i]) model_leaves++;
    same("list leaves", b.walk_leaf.size(), model_leaves);
    foreach (b.walk_leaf[j]) begin
      int leaf;
      leaf = b.walk_leaf[j];
      if (j > 0) same($sformatf("list leaf %0d after list leaf %0d", leaf, b.walk_leaf[j-1]), 1,
                      int'(leaf > b.walk_leaf[j-1]));
      same($sformatf("list leaf %0d in the schedule mask", leaf), 0, int'(code.sched[leaf]));
      same($sformatf("step of list leaf %0d", leaf), b.walk_step[j],
           code.list_step[leaf] + int'(SelectCycles));
      same($sformatf("length at list leaf %0d", leaf), b.walk_step[j] + 2, code.list_length(leaf));
    end

    at = ff_model_decode_list(code, y, b.rnti);
    for (int j = 0; j < b.selects.size() && j < at.selects.size(); j++) begin
      py_select_t p;
      ff_model_select_t m;
      p = b.selects[j];
      m = at.selects[j];
      where = $sformatf("list block %0d selection %0d (bit %0d)", b.index, j, p.bit_index);
      same("bit index", p.bit_index, int'(m.bit_index));
      same("split", p.split, int'(m.split));
      same("step", p.step, m.step);
      foreach (p.llr[q]) same($sformatf("leaf LLR of slot %0d", q), p.llr[q], int'(m.leaf_llr[q]));
      for (int r = 0; r < NumSlots; r++) begin
        bit live;
        live = r < p.parent.size();
        same($sformatf("slot %0d live", r), int'(live), int'(m.slot_live[r]));
        same($sformatf("slot %0d parent", r), live ? p.parent[r] : 0, int'(m.slot_parent[r]));
        same($sformatf("slot %0d bit", r), live ? p.bit_value[r] : 0, int'(m.slot_bit[r]));
        same($sformatf("slot %0d PM", r), live ? p.pm[r] : 0, int'(m.slot_pm[r]));
        same($sformatf("slot %0d flag", r), live ? p.flag[r] : 0, int'(m.slot_flag[r]));
      end
      if (!p.split) num_frozen_leaves++;
      for (int r = 1; r < p.pm.size(); r++) if (p.pm[r] == p.pm[r-1]) equal_pms++;
    end
    where = $sformatf("list block %0d", b.index);
    same("number of selections", b.selects.size(), at.selects.size());

    where = $sformatf("list block %0d stop", b.index);
    same("stop bit", b.stop_bit, at.stop_bit);
    same("step of the stop bit", b.steps, at.steps);
    same("attempt length", b.length, at.length);
    same("attempt length of the walk", b.length, code.list_length(b.stop_bit));
    same("pass", b.pass, int'(at.pass));
    if (b.pass) same("winner", b.winner, at.winner);
    same("RNTI mask", b.rnti_mask, int'(at.pass ? at.rnti_mask : '0));
    same("RNTI index", b.rnti_idx, at.pass ? at.rnti_idx : 0);
    same_payload("payload", b.payload, at.pass ? at.payload : '0);

    num_selects += at.selects.size();
    if (at.pass) num_found++;
    if (at.pass && at.winner != 0) late_winners++;
    if (!at.pass && at.stop_bit != code.info_bits[code.k-1]) begin
      if (code.role[at.stop_bit] - b.a < int'(CrcPlainBits)) parity_stops++;
      else mask_stops++;
    end
    if (kind_count.exists(b.kind)) kind_count[b.kind]++;
    else kind_count[b.kind] = 1;
  endfunction

  task automatic run_list(int expected);
    string key;
    if (expected == 0) $fatal(1, "trace %s holds no block", path);
    forever begin
      py_list_block_t b;
      if ($fscanf(fd, "%s", key) != 1) $fatal(1, "trace %s ends without end line", path);
      if (key == "end") break;
      if (key != "block") $fatal(1, "trace %s: unknown line %s after %s", path, key, where);
      read_list_block(b);
      check_list_block(b);
      num_blocks++;
    end
    $fclose(fd);
    same("number of blocks", expected, num_blocks);

    $display("%0d list blocks, %0d selections compared, %0d of them at frozen list leaves", num_blocks,
             num_selects, num_frozen_leaves);
    $display("%0d found, %0d won by a slot other than 0; %0d parity stops, %0d mask stops", num_found,
             late_winners, parity_stops, mask_stops);
    $display("%0d equal path metrics among kept slots", equal_pms);
    foreach (kind_count[kind]) $display("  %0d blocks of kind %s", kind_count[kind], kind);
    if (num_frozen_leaves == 0 || late_winners == 0 || equal_pms == 0 || parity_stops == 0 ||
        mask_stops == 0)
      $fatal(1, "trace %s misses a kind of selection or stop", path);
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic run_flip(int expected);
    string key;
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
  endtask

  initial begin
    string key;
    if (!$value$plusargs("TRACE=%s", path)) path = "trace.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "no trace file %s", path);
    where = "header";
    void'($fscanf(fd, "%s", key));
    if (key == "list_blocks") run_list(read_int());
    else if (key == "blocks") run_flip(read_int());
    else $fatal(1, "trace %s: expected blocks or list_blocks, read %s", path, key);
  end

endmodule
