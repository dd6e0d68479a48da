package ff_tb_pkg;

  import ff_pkg::*;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegAbort = 12'h010;
  localparam logic [11:0] RegErr = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegIrqEnable = 12'h01C;
  localparam logic [11:0] RegRetries = 12'h020;
  localparam logic [11:0] RegDeadline = 12'h024;
  localparam logic [11:0] RegHypCount = 12'h028;
  localparam logic [11:0] RegSize = 12'h040;
  localparam logic [11:0] RegRnti = 12'h060;
  localparam logic [11:0] RegCand = 12'h100;
  localparam logic [11:0] RegRecord = 12'h200;

  localparam logic [31:0] IdValue = 32'h4646_0101;

  // error flags
  localparam int unsigned ErrPartial = 0;
  localparam int unsigned ErrOverflow = 1;
  localparam int unsigned ErrMarker = 2;
  localparam int unsigned ErrStray = 3;
  localparam int unsigned ErrArmRefused = 4;
  localparam int unsigned ErrAbortIgnored = 5;
  localparam int unsigned ErrFifoEmpty = 6;
  localparam int unsigned ErrRing = 7;

  // bank states of STATUS
  localparam logic [1:0] BankFree = 2'd0;
  localparam logic [1:0] BankFilling = 2'd1;
  localparam logic [1:0] BankFull = 2'd2;
  localparam logic [1:0] BankOwned = 2'd3;

  // found DCIs the duplicate check keeps per occasion
  localparam int unsigned DupEntries = 16;

  localparam logic [23:0] Crc24cPoly = 24'hB2B117;

  typedef logic [RecordBits-1:0] record_bits_t;

  typedef struct {
    int unsigned cand;
    int unsigned size_idx;
    int unsigned level;
    int unsigned start_cce;
    int unsigned a;
    bit          size_valid;
  } tb_hyp_t;

  typedef struct {
    int unsigned     bit_index;
    bit              bit_value;
    bit              bit_info;
    int unsigned     magnitude;
    longint unsigned cycle;
  } tb_decision_t;

  // one list selection as the monitor shows it, with the new state of every slot
  typedef struct {
    int unsigned                           bit_index;
    logic [NumSlots-1:0]                   slot_live;
    logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
    logic [NumSlots-1:0]                   slot_bit;
    logic [NumSlots-1:0]                   slot_flag;
    pm_t [NumSlots-1:0]                    slot_pm;
    longint unsigned                       cycle;
  } tb_select_t;

  // expected codeword of one candidate and size, from the vector file
  typedef struct {
    bit              valid;
    int unsigned     rnti_idx;
    logic [AMax-1:0] payload;
  } tb_word_t;


  function automatic int unsigned popcount4(logic [NumSizes-1:0] mask);
    int unsigned count = 0;
    for (int i = 0; i < NumSizes; i++) count += mask[i];
    return count;
  endfunction

  function automatic int unsigned hyp_count(ff_set_t set);
    int unsigned count = 0;
    for (int c = 0; c < NumCand; c++) count += popcount4(set.cand[c].size_mask);
    return count;
  endfunction

  function automatic void expand(ff_set_t set, ref tb_hyp_t hyp[$]);
    hyp.delete();
    for (int c = 0; c < NumCand; c++) begin
      for (int z = 0; z < NumSizes; z++) begin
        if (set.cand[c].size_mask[z]) begin
          tb_hyp_t h;
          h.cand = c;
          h.size_idx = z;
          h.level = set.cand[c].level;
          h.start_cce = set.cand[c].start_cce;
          h.a = set.size[z].a;
          h.size_valid = set.size[z].valid;
          hyp.push_back(h);
        end
      end
    end
  endfunction

  // crc24c of 24 ones followed by the payload, CRC bit i in result bit 23-i
  function automatic logic [23:0] crc24c_ones(logic [AMax-1:0] payload, int unsigned a);
    logic [23:0] r;
    logic        b;
    logic        feedback;
    r = '0;
    for (int unsigned i = 0; i < CrcLen + a; i++) begin
      b = (i < CrcLen) ? 1'b1 : payload[i-CrcLen];
      feedback = r[23] ^ b;
      r = {r[22:0], 1'b0};
      if (feedback) r ^= Crc24cPoly;
    end
    return r;
  endfunction

  // transmitted CRC bits c_(A+i) in bit i, the last 16 scrambled by the RNTI
  function automatic logic [23:0] crc_field(logic [AMax-1:0] payload, int unsigned a,
                                            logic [15:0] rnti);
    logic [23:0] r;
    logic [23:0] c;
    r = crc24c_ones(payload, a);
    for (int i = 0; i < CrcLen; i++) begin
      c[i] = r[23-i];
      if (i >= CrcPlainBits) c[i] ^= rnti[15-(i-CrcPlainBits)];
    end
    return c;
  endfunction

  // dci interleaver of TS 38.212 clause 5.3.1.1 for this K
  function automatic void dci_pi(int unsigned k, ref int unsigned pi[$]);
    pi.delete();
    for (int m = 0; m < KMax; m++) begin
      if (int'(ff_tables_pkg::FF_DCI_ILV[m]) >= int'(KMax - k)) begin
        pi.push_back(ff_tables_pkg::FF_DCI_ILV[m] - (KMax - k));
      end
    end
  endfunction

  // coded bits e_0 to e_(E-1) of one DCI under an RNTI, with the code parameters of the model
  function automatic void encode_dci(input ff_model_pkg::ff_model_code code,
                                     input logic [AMax-1:0] payload, input logic [15:0] rnti,
                                     ref bit coded[$]);
    bit          u   [NMax];
    logic [23:0] crc;
    crc = crc_field(payload, code.a, rnti);
    foreach (u[i]) u[i] = 1'b0;
    foreach (code.info_bits[k]) begin
      int role;
      role = code.role[code.info_bits[k]];
      u[code.info_bits[k]] = role < code.a ? payload[role] : crc[role-code.a];
    end

    // x = u G_N
    for (int h = 1; h < code.n; h *= 2) begin
      for (int i = 0; i < code.n; i += 2 * h) begin
        for (int j = i; j < i + h; j++) u[j] ^= u[j+h];
      end
    end

    // rate matching, e_k carries d_J(n) of its rate-matching index n
    coded.delete();
    for (int k = 0; k < code.e; k++) begin
      int n;
      case (code.mode)
        RmRepetition: n = k % code.n;
        RmPuncturing: n = k + code.n - code.e;
        default: n = k;
      endcase
      coded.push_back(u[code.jn[n]]);
    end
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // 6-bit LLRs of coded bits over AWGN, with a mean magnitude in LLR steps of a quarter and the
  // deviation of a consistent Gaussian LLR at that scale
  function automatic void transmit(input bit coded[$], input real mean, ref llr_in_t llr[$]);
    real sigma;
    sigma = $sqrt(8.0 * mean);
    llr.delete();
    foreach (coded[i]) begin
      real value;
      int  q;
      value = (coded[i] ? -mean : mean) + sigma * gauss();
      q = value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
      if (q > 31) q = 31;
      if (q < -32) q = -32;
      llr.push_back(llr_in_t'(q));
    end
  endfunction

  function automatic string status_name(int unsigned code);
    case (code)
      1: return "FOUND";
      2: return "FAILED";
      3: return "DEADLINE_SKIPPED";
      4: return "RETRIES_CUT";
      5: return "ABORTED";
      6: return "INVALID";
      7: return "DUPLICATE";
      default: return $sformatf("STATUS_%0d", code);
    endcase
  endfunction

  function automatic string record_text(record_bits_t bits);
    ff_record_t r;
    r = ff_record_t'(bits);
    return $sformatf(
        "%s occ %0d hyp %0d L %0d cce %0d size %0d A %0d rnti %0d att %0d stop %0d cycle %0d",
        status_name(
            r.status
        ),
        r.occasion,
        r.hyp,
        r.level,
        r.start_cce,
        r.size_idx,
        r.a,
        r.rnti_idx,
        r.attempts,
        r.stop_bit,
        r.cycle
    );
  endfunction

  // one occasion as the stream sends it and the intake sees it
  class tb_occasion;
    ff_set_t                set;
    llr_in_t                llr          [      $];
    bit                     no_last;
    bit                     no_first;
    int unsigned            gap_after;
    string                  label;

    // filled by the stream source
    bit                     sent;
    bit                     begun;
    int unsigned            number;
    int unsigned            beats;
    int unsigned            num_cce;
    bit                     partial;
    bit                     overflow;
    ff_stamp_t              stamp;

    // filled by the test or the vector file
    tb_word_t               word         [NumCand] [NumSizes];
    bit                     must_find;
    bit                     has_peer;
    int unsigned            peer_status  [ MaxHyp];
    int unsigned            peer_rnti    [ MaxHyp];
    int unsigned            peer_attempts[ MaxHyp];
    int unsigned            peer_flip    [ MaxHyp];
    int unsigned            peer_stop    [ MaxHyp];
    int unsigned            peer_full    [ MaxHyp];
    int unsigned            peer_length  [ MaxHyp];
    logic        [AMax-1:0] peer_payload [ MaxHyp];

    function new();
      set = '0;
      set.deadline = 20'hFFFFF;
      must_find = 1'b0;
      has_peer = 1'b0;
      no_first = 1'b0;
      no_last = 1'b0;
      gap_after = 0;
      sent = 1'b0;
      begun = 1'b0;
      foreach (word[c, z]) word[c][z].valid = 1'b0;
    endfunction

    function automatic tb_occasion copy();
      tb_occasion c;
      c = new();
      c.set = set;
      c.llr = llr;
      c.no_last = no_last;
      c.no_first = no_first;
      c.gap_after = gap_after;
      c.label = label;
      c.word = word;
      c.must_find = must_find;
      return c;
    endfunction

    function automatic int unsigned hyps();
      return hyp_count(set);
    endfunction

    // noise-only llrs of whole CCEs
    function automatic void noise(int unsigned cces, int unsigned span = 32);
      llr.delete();
      for (int i = 0; i < int'(cces) * CceLlrs; i++) begin
        int value;
        value = int'($urandom_range(2 * span - 1)) - int'(span);
        llr.push_back(llr_in_t'(value));
      end
    endfunction

    function automatic void enable_rntis(int unsigned count);
      for (int i = 0; i < NumRnti; i++) begin
        set.rnti[i].enable = i < int'(count);
        set.rnti[i].rnti   = 16'($urandom);
      end
    endfunction

    // random candidates over the first cces CCEs, some made invalid on purpose
    function automatic void random_set(int unsigned cces, int unsigned max_hyp,
                                       int unsigned invalid_percent);
      int unsigned levels[5] = '{1, 2, 4, 8, 16};
      int unsigned sizes [8] = '{12, 23, 24, 40, 64, 70, 71, 140};
      int unsigned total;
      set.retries = RetryWidth'($urandom_range(8));
      for (int z = 0; z < NumSizes; z++) begin
        set.size[z].valid = $urandom_range(9) != 0;
        set.size[z].a = AWidth'(sizes[$urandom_range(7)]);
      end
      set.size[0].valid = 1'b1;
      enable_rntis($urandom_range(NumRnti, 1));
      total = 0;
      for (int c = 0; c < NumCand; c++) begin
        int unsigned level;
        int unsigned mask;
        int unsigned count;
        if (total >= max_hyp) break;
        level = levels[$urandom_range(4)];
        if (level > cces) level = 1;
        mask  = $urandom_range(15, 1);
        count = popcount4(NumSizes'(mask));
        if (total + count > max_hyp) break;
        set.cand[c].level = LevelWidth'(level);
        set.cand[c].start_cce = CceWidth'(level * $urandom_range(cces / level - 1));
        set.cand[c].size_mask = NumSizes'(mask);
        if ($urandom_range(99) < invalid_percent) begin
          case ($urandom_range(
              2
          ))
            0: set.cand[c].level = LevelWidth'($urandom_range(1) ? 3 : 12);
            1: set.cand[c].start_cce = CceWidth'(cces);
            default: set.cand[c].level = 5'd0;
          endcase
        end
        total += count;
      end
    endfunction
  endclass

endpackage
