package ff_frozen_pkg;

  import ff_pkg::*;
  import ff_tables_pkg::*;

  localparam int unsigned ScanLanes = 16;
  localparam int unsigned ScanSets = 2;
  localparam int unsigned ScanCountWidth = $clog2(NMax / ScanLanes);
  localparam int unsigned MaskLanes = SetupDataWidth;
  localparam int unsigned MaskWordWidth = $clog2(MaskWords);
  localparam int unsigned RelSeqLen = 1024;
  localparam int unsigned SubblockBlocks = 32;
  localparam int unsigned SubblockWidth = $clog2(SubblockBlocks);
  localparam int unsigned BoundWidth = BitIdxWidth + 1;

  typedef logic [BitIdxWidth-1:0] pos_t;
  typedef logic [BitIdxWidth-1:0] rank_t;
  typedef logic [NMax-1:0][BitIdxWidth-1:0] pos_table_t;
  typedef logic [SubblockBlocks-1:0][SubblockWidth-1:0] block_table_t;

  // bit m is pre-frozen when J^-1(m) < j_low, J^-1(m) >= j_high or m < m_low
  typedef struct packed {
    logic [BoundWidth-1:0] j_low;
    logic [BoundWidth-1:0] j_high;
    logic [BoundWidth-1:0] m_low;
  } prefreeze_t;

  // constant functions, evaluated at elaboration only
  // verilator coverage_off

  // positions below n, least reliable first
  function automatic pos_table_t reliability_order(int unsigned n);
    pos_table_t  order;
    int unsigned count;
    order = '0;
    count = 0;
    for (int unsigned i = 0; i < RelSeqLen; i++) begin
      if (int'(FF_REL_SEQ[i]) < n) begin
        order[count] = pos_t'(FF_REL_SEQ[i]);
        count++;
      end
    end
    return order;
  endfunction

  // rank of every position below n
  function automatic pos_table_t reliability_rank(int unsigned n);
    pos_table_t order;
    pos_table_t rank;
    order = reliability_order(n);
    rank  = '0;
    for (int unsigned r = 0; r < n; r++) begin
      rank[order[r]] = rank_t'(r);
    end
    return rank;
  endfunction

  function automatic block_table_t subblock_inverse();
    block_table_t inverse;
    inverse = '0;
    for (int unsigned i = 0; i < SubblockBlocks; i++) begin
      inverse[FF_SUBBLOCK_PATTERN[i]] = SubblockWidth'(i);
    end
    return inverse;
  endfunction

  // verilator coverage_on

  localparam pos_table_t Order128 = reliability_order(128);
  localparam pos_table_t Order256 = reliability_order(256);
  localparam pos_table_t Order512 = reliability_order(512);
  localparam block_table_t SubblockInverse = subblock_inverse();

  // per mask lane: rank and J^-1 of bit 64 w + lane, indexed by {log2 N - 7, w}
  localparam int unsigned SizeSelWidth = 2;
  localparam int unsigned LaneRomDepth = (1 << SizeSelWidth) * MaskWords;

  typedef struct packed {
    rank_t rank;
    logic [BitIdxWidth-1:0] n;
  } lane_entry_t;

  typedef lane_entry_t [LaneRomDepth-1:0] lane_rom_t;
  typedef lane_rom_t [MaskLanes-1:0] mask_rom_t;

  // verilator coverage_off
  function automatic mask_rom_t mask_rom();
    mask_rom_t rom;
    for (int unsigned sel = 0; sel < (1 << SizeSelWidth); sel++) begin
      int unsigned n;
      int unsigned part;
      pos_table_t  rank;
      n = 128 << sel;
      part = n / SubblockBlocks;
      rank = (n <= NMax) ? reliability_rank(n) : '0;
      for (int unsigned w = 0; w < MaskWords; w++) begin
        for (int unsigned lane = 0; lane < MaskLanes; lane++) begin
          int unsigned m;
          m = MaskLanes * w + lane;
          rom[lane][sel*MaskWords+w].rank = '0;
          rom[lane][sel*MaskWords+w].n = '0;
          if (n <= NMax && m < n) begin
            rom[lane][sel*MaskWords+w].rank = rank[m];
            rom[lane][sel*MaskWords+w].n =
                BitIdxWidth'(int'(SubblockInverse[m/part]) * part + m % part);
          end
        end
      end
    end
    return rom;
  endfunction

  // verilator coverage_on

  localparam mask_rom_t MaskRom = mask_rom();

  // rate-matching index n of codeword bit m, the inverse of J(n)
  function automatic logic [BitIdxWidth-1:0] subblock_index(pos_t m, logic [LogNWidth-1:0] log_n);
    unique case (log_n)
      LogNWidth'(7): return BitIdxWidth'({SubblockInverse[m[6:2]], m[1:0]});
      LogNWidth'(8): return BitIdxWidth'({SubblockInverse[m[7:3]], m[2:0]});
      default: return {SubblockInverse[m[8:4]], m[3:0]};
    endcase
  endfunction

  function automatic logic prefrozen_at(pos_t m, logic [BitIdxWidth-1:0] n, prefreeze_t bounds);
    return (BoundWidth'(n) < bounds.j_low) || (BoundWidth'(n) >= bounds.j_high) ||
        (BoundWidth'(m) < bounds.m_low);
  endfunction

  function automatic logic prefrozen(pos_t m, logic [LogNWidth-1:0] log_n, prefreeze_t bounds);
    return prefrozen_at(m, subblock_index(m, log_n), bounds);
  endfunction

  // bounds of TS 38.212 clause 5.3.1.2 for one rate-matching case
  function automatic prefreeze_t prefreeze_bounds(logic [LogNWidth-1:0] log_n, logic [EWidth-1:0] e,
                                                  rm_mode_e mode);
    prefreeze_t bounds;
    logic [EWidth+1:0] n;
    n = (EWidth + 2)'(1) << log_n;
    bounds.j_low = '0;
    bounds.j_high = BoundWidth'(n);
    bounds.m_low = '0;
    unique case (mode)
      RmPuncturing: begin
        if ({e, 2'b00} >= (n << 1) + n) begin
          bounds.m_low = BoundWidth'(((n << 1) - (n >> 1) - (EWidth + 2)'(e) + (EWidth + 2)'(1)) >> 1);
        end else begin
          bounds.m_low = BoundWidth'(((n << 1) + (n >> 2) - (EWidth + 2)'(e) + (EWidth + 2)'(3)) >> 2);
        end
        bounds.j_low = BoundWidth'(n - (EWidth + 2)'(e));
      end
      RmShortening: begin
        bounds.j_high = BoundWidth'(e);
      end
      default: begin
      end
    endcase
    return bounds;
  endfunction

endpackage
