// list occasions of DCIs under RNTIs that differ from the one enabled entry in their last bits

localparam logic [15:0] PagingRnti = 16'hFFFE;
localparam int unsigned NeighbourXors = 7;
localparam int unsigned NeighbourLevels[3] = '{4, 8, 16};
localparam int unsigned NeighbourSizes[2] = '{40, 64};

typedef struct {
  int unsigned     occ_index;
  int unsigned     level;
  int unsigned     start;
  int unsigned     size_idx;
  logic [15:0]     rnti;
  logic [AMax-1:0] payload;
} tb_sent_t;

// the "sent" lines that follow the end of a vector file, which the loader does not read
function automatic void read_sent(string path, int unsigned occ_index, ref tb_sent_t sent[$]);
  int    fd;
  int    got;
  bit    tail;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  tail = 1'b0;
  got  = $fgets(line, fd);
  while (got != 0) begin
    tb_sent_t s;
    int       fields;
    s.occ_index = occ_index;
    fields = $sscanf(line, "sent %d %d %d %h %h", s.level, s.start, s.size_idx, s.rnti, s.payload);
    if (line == "end\n") tail = 1'b1;
    if (tail && fields == 5) sent.push_back(s);
    got = $fgets(line, fd);
  end
  $fclose(fd);
endfunction

// every hypothesis carries one sent DCI: the enabled entry's on candidate 0, a neighbour on the others
task automatic test_list_neighbour();
  tb_occasion  plan             [$];
  tb_sent_t    sent             [$];
  int          entry            [$];
  int unsigned neighbours       [string];

  int unsigned own_found;
  int unsigned neighbour_failed;
  int unsigned own_total;
  int unsigned si_count;
  int unsigned total;

  plan_vectors(plan);
  foreach (plan[i]) begin
    int sent_before;
    int enabled;
    enabled = -1;
    foreach (plan[i].set.rnti[j]) begin
      if (!plan[i].set.rnti[j].enable) continue;
      if (enabled >= 0) $fatal(1, "%s enables more than one RNTI entry", plan[i].label);
      enabled = j;
    end
    if (enabled < 0 || plan[i].set.mode != ModeList || plan[i].set.list_stop != ListStopReset ||
        plan[i].set.retries != 0 || plan[i].set.deadline != 20'hFFFFF) begin
      $fatal(1, "%s is not a list occasion with one entry, T = 0 and LIST_STOP at reset",
             plan[i].label);
    end
    sent_before = sent.size();
    read_sent(plan[i].label, i, sent);
    if (sent.size() - sent_before != plan[i].hyps()) begin
      $fatal(1, "%s sends %0d DCIs for %0d hypotheses", plan[i].label, sent.size() - sent_before,
             plan[i].hyps());
    end
    plan[i].must_find = 1'b1;
    entry.push_back(enabled);
  end

  run_plan(plan, plan_records(plan));

  // records against the sent RNTI, apart from the model
  own_found = 0;
  own_total = 0;
  neighbour_failed = 0;
  si_count = 0;
  foreach (plan[i]) begin
    tb_hyp_t  hyp [$];
    ff_rnti_t own;
    own = plan[i].set.rnti[entry[i]];
    expand(plan[i].set, hyp);
    foreach (hyp[h]) begin
      ff_record_t       records [$];
      tb_sent_t         s;
      int               matched;
      logic       [2:0] xored;
      matched = -1;
      foreach (sent[k]) begin
        if (sent[k].occ_index == i && sent[k].level == hyp[h].level &&
            sent[k].start == hyp[h].start_cce && sent[k].size_idx == hyp[h].size_idx)
          matched = k;
      end
      if (matched < 0) $fatal(1, "%s: no DCI sent for hyp %0d", plan[i].label, h);
      s = sent[matched];
      xored = 3'(s.rnti ^ own.rnti);
      if ((s.rnti ^ own.rnti) >> 3 != 0) begin
        $fatal(1, "%s: hyp %0d sent under %04h, not a neighbour of %04h", plan[i].label, h, s.rnti,
               own.rnti);
      end
      if (xored == 0) begin
        if (hyp[h].cand != 0) $fatal(1, "%s: a later candidate under the entry", plan[i].label);
        own_total++;
      end else if (own.rnti == PagingRnti) begin
        if (s.rnti != 16'hFFFF) $fatal(1, "%s: P-RNTI beside %04h", plan[i].label, s.rnti);
        si_count++;
      end else begin
        string key;
        key = $sformatf("L %0d A %0d", hyp[h].level, hyp[h].a);
        if (!neighbours.exists(key)) neighbours[key] = 0;
        neighbours[key]++;
      end

      // one line a wrong record and one failure at the end, so the simulator's error limit
      // leaves the whole count in the log
      rv_records(plan[i].number, h, records);
      if (records.size() != 1) begin
        fail($sformatf("occasion %0d hyp %0d has %0d records", plan[i].number, h, records.size()));
      end else if (xored == 0) begin
        if (records[0].status == StatusFound && int'(records[0].rnti_idx) == entry[i] &&
            records[0].payload == s.payload) begin
          own_found++;
        end else begin
          $display("DCI under enabled RNTI %04h (entry %0d) not FOUND: %s", own.rnti, entry[i],
                   record_text(records[0]));
        end
      end else if (records[0].status == StatusFailed) begin
        neighbour_failed++;
      end else begin
        $display("DCI under %04h (%04h xor %0d) not FAILED: %s", s.rnti, own.rnti, xored,
                 record_text(records[0]));
      end
    end
  end

  // the case as specified: d from 1 to 7 at L = 4, 8 and 16 and A = 40 and 64, and one SI-RNTI DCI
  foreach (NeighbourLevels[l]) begin
    foreach (NeighbourSizes[z]) begin
      string key;
      key = $sformatf("L %0d A %0d", NeighbourLevels[l], NeighbourSizes[z]);
      if (!neighbours.exists(key)) neighbours[key] = 0;
      if (neighbours[key] != NeighbourXors) begin
        $fatal(1, "%0d neighbours at %s, expected %0d", neighbours[key], key, NeighbourXors);
      end
    end
  end
  if (neighbours.size() != $size(NeighbourLevels) * $size(NeighbourSizes) || si_count != 1) begin
    $fatal(1, "neighbours at %0d codes and %0d SI-RNTI DCIs", neighbours.size(), si_count);
  end
  total = $size(NeighbourLevels) * $size(NeighbourSizes) * NeighbourXors + si_count;
  $display("neighbours FAILED %0d of %0d, DCIs under the enabled entry FOUND %0d of %0d",
           neighbour_failed, total, own_found, own_total);
  if (own_total != plan.size()) begin
    fail($sformatf("%0d DCIs under the enabled entry in %0d occasions", own_total, plan.size()));
  end
  if (neighbour_failed != total) begin
    fail($sformatf("%0d of %0d neighbour DCIs not FAILED", total - neighbour_failed, total));
  end
  if (own_found != own_total) begin
    fail($sformatf("%0d of %0d own DCIs not FOUND", own_total - own_found, own_total));
  end
endtask
