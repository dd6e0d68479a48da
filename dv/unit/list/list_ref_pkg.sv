package list_ref_pkg;

  import ff_pkg::*;

  localparam int unsigned CrcPoly = 24'hb2b117;
  localparam int ListStopOff = 16'hffff;

  typedef logic [RntiWidth-1:0] rnti_values_t[NumRnti];

  // path metrics and failed flags of the live slots
  typedef struct {
    int count;
    int pm[NumSlots];
    bit flag[NumSlots];
  } metrics_t;

  // the new state of every slot after one list leaf
  typedef struct {
    int cycle;
    bit [NumSlots-1:0] live;
    int parent[NumSlots];
    bit decided[NumSlots];
    bit flag[NumSlots];
    int pm[NumSlots];
    bit stop;
    bit pass;
    int winner;
  } outcome_t;

  // every decided bit of one path
  typedef struct {
    bit payload[AMax];
    bit [NumRnti-1:0] mask;
    bit leaf_bit[NMax];
    bit leaf_decided[NMax];
  } path_t;

  function automatic int leaf_penalty(int decided, int llr);
    int hard;
    hard = llr < 0 ? 1 : 0;
    if (decided == hard) return 0;
    return llr < 0 ? -llr : llr;
  endfunction

  function automatic void start_metrics(output metrics_t metrics);
    metrics.count = 1;
    for (int r = 0; r < NumSlots; r++) begin
      metrics.pm[r]   = 0;
      metrics.flag[r] = 1'b0;
    end
  endfunction

  // candidates are taken smallest first by (metric, index), one at a time; after a split or a
  // check the attempt goes on only while some kept slot is unflagged with a metric of at most
  // index + list_stop
  function automatic outcome_t select_leaf(inout metrics_t metrics, input bit split,
                                           input bit check, input bit last, input int llr[NumSlots],
                                           input bit [1:0] fail[NumSlots], input int index,
                                           input int list_stop);
    outcome_t out;
    int cand_pm[2*NumSlots];
    bit cand_flag[2*NumSlots];
    bit taken[2*NumSlots];
    int kept;

    out.cycle  = 0;
    out.live   = '0;
    out.stop   = 1'b0;
    out.pass   = 1'b0;
    out.winner = 0;
    for (int r = 0; r < NumSlots; r++) begin
      out.parent[r] = 0;
      out.decided[r] = 0;
      out.flag[r] = 0;
      out.pm[r] = 0;
    end

    if (!split) begin
      for (int p = 0; p < metrics.count; p++) begin
        metrics.pm[p] += leaf_penalty(0, llr[p]);
        out.live[p] = 1'b1;
        out.parent[p] = p;
        out.flag[p] = metrics.flag[p];
        out.pm[p] = metrics.pm[p];
      end
      return out;
    end

    for (int c = 0; c < 2 * metrics.count; c++) begin
      cand_pm[c] = metrics.pm[c/2] + leaf_penalty(c % 2, llr[c/2]);
      cand_flag[c] = metrics.flag[c/2] | fail[c/2][c%2];
      taken[c] = 1'b0;
    end

    // a check keeps the hard decision of every slot in place
    if (check) begin
      kept = metrics.count;
      for (int p = 0; p < kept; p++) begin
        int hard;
        hard = llr[p] < 0 ? 1 : 0;
        out.live[p] = 1'b1;
        out.parent[p] = p;
        out.decided[p] = hard[0];
        out.flag[p] = cand_flag[2*p+hard];
        out.pm[p] = cand_pm[2*p+hard];
      end
    end else begin
      kept = 2 * metrics.count < NumSlots ? 2 * metrics.count : NumSlots;
      for (int r = 0; r < kept; r++) begin
        int best;
        best = -1;
        for (int c = 0; c < 2 * metrics.count; c++) begin
          if (!taken[c] && (best < 0 || cand_pm[c] < cand_pm[best])) best = c;
        end
        taken[best] = 1'b1;
        out.live[r] = 1'b1;
        out.parent[r] = best / 2;
        out.decided[r] = best % 2;
        out.flag[r] = cand_flag[best];
        out.pm[r] = cand_pm[best];
      end
    end

    metrics.count = kept;
    for (int r = 0; r < NumSlots; r++) begin
      metrics.pm[r]   = out.pm[r];
      metrics.flag[r] = out.flag[r];
    end

    // stop and winner
    // frozen leaves and rate-0 steps after the last split leave the slots out of metric order
    out.stop   = last;
    out.winner = -1;
    for (int r = 0; r < kept; r++) begin
      if (!out.flag[r] && (out.winner < 0 || out.pm[r] < out.pm[out.winner])) out.winner = r;
    end
    if (out.winner >= 0 && out.pm[out.winner] > index + list_stop) out.winner = -1;
    if (out.winner < 0) out.stop = 1'b1;
    out.pass = last && out.winner >= 0;
    if (out.winner < 0) out.winner = 0;
    return out;
  endfunction

  function automatic void start_path(output path_t path, input bit [NumRnti-1:0] enabled);
    path.mask = enabled;
    for (int j = 0; j < AMax; j++) path.payload[j] = 1'b0;
    for (int j = 0; j < NMax; j++) begin
      path.leaf_bit[j] = 1'b0;
      path.leaf_decided[j] = 1'b0;
    end
  endfunction

  // parity bits p_0..p_23 of the 24 leading ones and the payload, undecided bits taken as 0
  function automatic bit [CrcLen-1:0] crc_parity(path_t path, int a);
    bit [CrcLen-1:0] remainder;
    bit [CrcLen-1:0] parity;
    remainder = '0;
    for (int m = 0; m < CrcLen + a; m++) begin
      bit message;
      bit feedback;
      message   = m < CrcLen ? 1'b1 : path.payload[m-CrcLen];
      feedback  = remainder[CrcLen-1] ^ message;
      remainder = remainder << 1;
      if (feedback) remainder = remainder ^ CrcLen'(CrcPoly);
    end
    for (int i = 0; i < CrcLen; i++) parity[i] = remainder[CrcLen-1-i];
    return parity;
  endfunction

  function automatic bit [NumRnti-1:0] mask_after(path_t path, int a, rnti_values_t rnti,
                                                  int crc_bit, bit decided);
    bit [ CrcLen-1:0] parity;
    bit [NumRnti-1:0] mask;
    parity = crc_parity(path, a);
    mask   = path.mask;
    if (crc_bit < CrcPlainBits) return mask;
    for (int r = 0; r < NumRnti; r++) begin
      if (rnti[r][15-(crc_bit-CrcPlainBits)] != (parity[crc_bit] ^ decided)) mask[r] = 1'b0;
    end
    return mask;
  endfunction

  function automatic bit child_fails(path_t path, int a, rnti_values_t rnti, int role, bit decided);
    bit [CrcLen-1:0] parity;
    int crc_bit;
    if (role < a) return 1'b0;
    crc_bit = role - a;
    parity  = crc_parity(path, a);
    if (crc_bit < CrcPlainBits) return parity[crc_bit] != decided;
    return mask_after(path, a, rnti, crc_bit, decided) == '0;
  endfunction

  // the path of a child: its parent's with one more decided leaf, which is an information or
  // crc bit of the given role when split is set
  function automatic path_t child_path(path_t parent, int a, rnti_values_t rnti, bit split,
                                       int role, int index, bit decided);
    path_t child;
    child = parent;
    if (split && role < a) child.payload[role] = decided;
    if (split && role >= a) child.mask = mask_after(parent, a, rnti, role - a, decided);
    child.leaf_bit[index] = decided;
    child.leaf_decided[index] = 1'b1;
    return child;
  endfunction

  function automatic int lowest_rnti(path_t path);
    for (int r = 0; r < NumRnti; r++) begin
      if (path.mask[r]) return r;
    end
    return -1;
  endfunction

  // partial sums of stage s: every decided leaf j in the stage-s node of the newest leaf adds its
  // bit to entry e when the low s - 1 bits of j cover e, worked out as a fold of the node onto
  // its low bits followed by a sum over supersets
  function automatic bit [NMax-2:0] partial_sums(path_t path, int newest);
    bit [NMax-2:0] sums;
    bit folded[NMax/2];
    sums = '0;
    for (int s = 1; s <= LogNMax; s++) begin
      int half;
      half = 1 << (s - 1);
      for (int m = 0; m < half; m++) folded[m] = 1'b0;
      for (int j = (newest >> s) << s; j <= newest; j++) begin
        if (path.leaf_decided[j] && path.leaf_bit[j]) folded[j%half] ^= 1'b1;
      end
      for (int b = 0; b < s - 1; b++) begin
        for (int m = 0; m < half; m++) begin
          if (((m >> b) & 1) == 0) folded[m] ^= folded[m|(1<<b)];
        end
      end
      for (int m = 0; m < half; m++) sums[half-1+m] = folded[m];
    end
    return sums;
  endfunction

endpackage
