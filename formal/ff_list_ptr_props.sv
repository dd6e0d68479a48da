module ff_list_ptr_props
  import ff_pkg::*;
#(
    parameter int unsigned Watched = NMax - 2,
    parameter int unsigned DataWidth = LlrWidth,
    localparam int unsigned StoredStages = LogNMax - 1,
    localparam int unsigned NarrowChunks = NMax / 2 / SlotPe,
    localparam int unsigned NarrowChunkWidth = $clog2(NarrowChunks),
    localparam int unsigned WideChunks = NMax / 2 / NumPe,
    localparam int unsigned EntryWidth = $clog2(NMax - 2)
) (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input logic                                                            start_i,
    input logic                                                            select_i,
    input logic                                                            next_valid_i,
    input logic                                                            next_wide_i,
    input logic                                                            next_root_i,
    input logic [           LogNMax:1]                                     next_src_i,
    input logic [           LogNMax:1]                                     next_read_src_i,
    input logic [NarrowChunkWidth-1:0]                                     next_chunk_i,
    input logic [        NumSlots-1:0][SlotIdxWidth-1:0]                   slot_parent_i,
    input logic [      StoredStages:1][NarrowChunks-1:0]                   read_narrow_i,
    input logic [      StoredStages:1][  WideChunks-1:0]                   read_wide_i,
    input logic [      StoredStages:1][NarrowChunks-1:0]                   write_narrow_i,
    input logic [      StoredStages:1][  WideChunks-1:0]                   write_wide_i,
    input logic [        NumSlots-1:0][  StoredStages:1][SlotIdxWidth-1:0] pointer_i,
    input logic [      EntryWidth-1:0]                                     watch_i,
    input logic [        NumSlots-1:0][     Watched-1:0][   DataWidth-1:0] stored_i,
    input logic [           NumPe-1:0][   DataWidth-1:0]                   pe_i
);

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [StoredStages:1][NarrowChunks-1:0] stage_read_t;

  // stage s holds 2^s llrs from entry 2^s - 2
  function automatic int unsigned alpha_offset(input int unsigned stage);
    return (1 << stage) - 2;
  endfunction

  // chunks of a step out of stage s on a given number of lanes
  function automatic int unsigned stage_chunks(input int unsigned stage, input int unsigned lanes);
    return (1 << (stage - 1)) > lanes ? (1 << (stage - 1)) / lanes : 1;
  endfunction

  typedef struct packed {
    logic [3:0] stage;
    logic [7:0] offset;
  } place_t;

  // stage and offset of a stage memory entry
  function automatic place_t place_of(input int unsigned entry);
    place_t place;
    place = '0;
    for (int unsigned s = 1; s <= StoredStages; s++) begin
      if (entry >= alpha_offset(s) && entry < alpha_offset(s + 1)) begin
        place.stage  = 4'(s);
        place.offset = 8'(entry - alpha_offset(s));
      end
    end
    return place;
  endfunction

  // at full size only the entries of a stage that the cycle writes or reads are visited, which
  // keeps the simulation fast, and the formal top checks its one entry in every cycle
  localparam bit Sparse = Watched > 1;
  localparam int unsigned WideChunkWidth = $clog2(WideChunks);

  // where each watched entry lies: stage, the chunks that write it and the chunks that read it
  logic [Watched-1:0][3:0] stage_of;
  logic [Watched-1:0][7:0] offset_of;
  logic [Watched-1:0][NarrowChunkWidth-1:0] narrow_of;
  logic [Watched-1:0][WideChunkWidth-1:0] wide_of;
  logic [Watched-1:0][NarrowChunkWidth-1:0] narrow_read_of;
  logic [Watched-1:0][WideChunkWidth-1:0] wide_read_of;

  always_comb begin
    for (int unsigned w = 0; w < Watched; w++) begin
      place_t place;
      logic [7:0] lane;
      place = place_of(int'(watch_i) + w);
      lane = place.offset % (8'(1) << (place.stage - 1'b1));
      stage_of[w] = place.stage;
      offset_of[w] = place.offset;
      narrow_of[w] = NarrowChunkWidth'(place.offset / SlotPe);
      wide_of[w] = WideChunkWidth'(place.offset / NumPe);
      narrow_read_of[w] = NarrowChunkWidth'(lane / SlotPe);
      wide_read_of[w] = WideChunkWidth'(lane / NumPe);
    end
  end

  // chunk count of the next step, from the stage it reads
  logic [NarrowChunkWidth:0] step_chunks;

  always_comb begin
    step_chunks = '0;
    for (int unsigned s = 1; s <= LogNMax; s++) begin
      if (next_src_i[s]) begin
        step_chunks |= (NarrowChunkWidth + 1)'(stage_chunks(s, next_wide_i ? NumPe : SlotPe));
      end
    end
  end

  // the reads and writes of a step as the step order gives them, which the walk rules below use
  // in place of the datapath's own enables, so that a fault there is not assumed away
  stage_read_t step_read_narrow;
  logic [StoredStages:1][WideChunks-1:0] step_read_wide;
  stage_read_t step_write_narrow_q;
  logic [StoredStages:1][WideChunks-1:0] step_write_wide_q;
  logic step_landing;

  always_comb begin
    step_read_narrow = '0;
    step_read_wide   = '0;
    for (int unsigned s = 1; s <= StoredStages; s++) begin
      if (next_read_src_i[s] && !next_root_i) begin
        if (next_wide_i) begin
          step_read_wide[s][next_chunk_i] = 1'b1;
        end else begin
          step_read_narrow[s][next_chunk_i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_write_narrow_q <= '0;
      step_write_wide_q   <= '0;
    end else begin
      step_write_narrow_q <= '0;
      step_write_wide_q   <= '0;
      // a step out of stage s + 1 writes stage s
      for (int unsigned s = 1; s <= StoredStages; s++) begin
        if (next_valid_i && next_src_i[s+1]) begin
          if (next_wide_i) begin
            step_write_wide_q[s][next_chunk_i] <= 1'b1;
          end else begin
            step_write_narrow_q[s][next_chunk_i] <= 1'b1;
          end
        end
      end
    end
  end

  assign step_landing = step_write_narrow_q != '0 || step_write_wide_q != '0;

  // ghost state: the slots that descend from slot 0 since the start, and the value that each slot
  // would see if it had a stage memory of its own and a selection copied its parent's
  logic [NumSlots-1:0] path_q;
  logic split_q;
  logic [NumSlots-1:0][Watched-1:0][DataWidth-1:0] own_q;
  logic [NumSlots-1:0][Watched-1:0][DataWidth-1:0] landed_q;
  logic [NumSlots-1:0][Watched-1:0][DataWidth-1:0] produced_q;
  logic [Watched-1:0] pending_q;
  logic [Watched-1:0] done_q;
  stage_read_t read_narrow_q;
  logic [StoredStages:1][WideChunks-1:0] read_wide_q;
  stage_read_t step_read_narrow_q;
  logic [StoredStages:1][WideChunks-1:0] step_read_wide_q;
  logic [StoredStages:1] landed_stage_q;

  // an entry written in the last cycle takes what the writing slot's own elements produced, so a
  // write that lands in another slice shows as a difference
  logic [NumSlots-1:0][Watched-1:0][DataWidth-1:0] own;
  logic [StoredStages:1] active;

  assign own = produced_q & landed_q | own_q & ~landed_q;

  always_comb begin
    for (int unsigned x = 1; x <= StoredStages; x++) begin
      active[x] = write_narrow_i[x] != '0 || write_wide_i[x] != '0 || read_narrow_q[x] != '0 ||
          read_wide_q[x] != '0 || step_write_narrow_q[x] != '0 || step_write_wide_q[x] != '0 ||
          step_read_narrow_q[x] != '0 || step_read_wide_q[x] != '0 || landed_stage_q[x] || !Sparse;
    end
  end

  // checks of the last cycle, held in registers so that the entries are visited once a cycle
  logic [Watched-1:0] overwritten_q;
  logic [Watched-1:0] named_after_write_q;
  logic [Watched-1:0] read_other_q;
  logic [Watched-1:0] reference_other_q;
  logic [Watched-1:0] not_own_q;
  logic [Watched-1:0] shared_read_q;
  logic [Watched-1:0] shared_write_q;
  logic [Watched-1:0] upper_q;
  logic [Watched-1:0] unsettled_q;
  logic [Watched-1:0] swapped_read_q;
  logic [Watched-1:0] freed_write_q;
  logic [Watched-1:0] late_chunk_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
      split_q <= 1'b0;
      landed_q <= '0;
      produced_q <= '0;
      landed_stage_q <= '0;
      pending_q <= '0;
      done_q <= '0;
      read_narrow_q <= '0;
      read_wide_q <= '0;
      step_read_narrow_q <= '0;
      step_read_wide_q <= '0;
      overwritten_q <= '0;
      named_after_write_q <= '0;
      read_other_q <= '0;
      reference_other_q <= '0;
      not_own_q <= '0;
      shared_read_q <= '0;
      shared_write_q <= '0;
      upper_q <= '0;
      unsettled_q <= '0;
      swapped_read_q <= '0;
      freed_write_q <= '0;
      late_chunk_read_q <= '0;
    end else begin
      read_narrow_q <= next_valid_i ? read_narrow_i : '0;
      read_wide_q <= next_valid_i ? read_wide_i : '0;
      step_read_narrow_q <= next_valid_i ? step_read_narrow : '0;
      step_read_wide_q <= next_valid_i ? step_read_wide : '0;
      landed_q <= '0;
      for (int unsigned x = 1; x <= StoredStages; x++) begin
        landed_stage_q[x] <= write_narrow_i[x] != '0 || write_wide_i[x] != '0;
      end
      overwritten_q <= '0;
      named_after_write_q <= '0;
      read_other_q <= '0;
      reference_other_q <= '0;
      not_own_q <= '0;
      shared_read_q <= '0;
      shared_write_q <= '0;
      upper_q <= '0;
      unsettled_q <= '0;
      swapped_read_q <= '0;
      freed_write_q <= '0;
      late_chunk_read_q <= '0;

      if (start_i) begin
        path_q  <= NumSlots'(1);
        split_q <= 1'b0;
      end else if (select_i) begin
        for (int unsigned r = 0; r < NumSlots; r++) begin
          path_q[r] <= path_q[slot_parent_i[r]];
        end
        split_q <= 1'b1;
      end

      for (int unsigned w = 0; w < Watched; w++) begin
        logic [3:0] x;
        logic [NumSlots-1:0] hit;
        logic step_hit;
        logic lower;
        logic above;
        logic read_narrow;
        logic read_wide;
        logic step_read;
        logic [NumSlots-1:0] named_by;
        x = stage_of[w];
        if (active[x]) begin
          hit = {NumSlots{write_narrow_i[x][narrow_of[w]]}};
          hit[0] |= write_wide_i[x][wide_of[w]];
          step_hit = step_write_narrow_q[x][narrow_of[w]] || step_write_wide_q[x][wide_of[w]];
          lower = 1'b0;
          above = 1'b0;
          for (int unsigned c = 0; c < NarrowChunks; c++) begin
            lower |= step_write_narrow_q[x][c] && c < narrow_of[w];
            above |= step_write_narrow_q[x][c] && c > narrow_of[w];
          end
          for (int unsigned c = 0; c < WideChunks; c++) begin
            lower |= step_write_wide_q[x][c] && c < wide_of[w];
            above |= step_write_wide_q[x][c] && c > wide_of[w];
          end
          read_narrow = read_narrow_q[x][narrow_read_of[w]];
          read_wide = read_wide_q[x][wide_read_of[w]];
          step_read = step_read_narrow_q[x][narrow_read_of[w]] ||
              step_read_wide_q[x][wide_read_of[w]];

          named_by = '0;
          for (int unsigned r = 0; r < NumSlots; r++) begin
            if (path_q[r]) named_by[pointer_i[r][x]] = 1'b1;
          end
          for (int unsigned r = 0; r < NumSlots; r++) begin
            slot_t named;
            logic  differs;
            named   = pointer_i[r][x];
            // an entry never written since reset matches its own unknown copy
            differs = stored_i[named][w] !== own[r][w];
            landed_q[r][w] <= {DataWidth{hit[r]}};
            produced_q[r][w] <= write_wide_i[x][wide_of[w]] ? pe_i[offset_of[w]%NumPe] :
                pe_i[r*SlotPe+offset_of[w]%SlotPe];
            if (path_q[r] && hit[named] && !hit[r]) overwritten_q[w] <= 1'b1;
            if (landed_q[named][w][0] && named != slot_t'(r)) named_after_write_q[w] <= 1'b1;
            if (path_q[r] && read_narrow && differs) read_other_q[w] <= 1'b1;
            if (path_q[r] && !pending_q[w] && differs) reference_other_q[w] <= 1'b1;
            if (done_q[w] && named != slot_t'(r)) not_own_q[w] <= 1'b1;
            if (path_q[r] && read_narrow && named != slot_t'(r)) shared_read_q[w] <= 1'b1;
            if (path_q[r] && hit[named] && named != slot_t'(r)) shared_write_q[w] <= 1'b1;
            if (path_q[r] && read_narrow && named != slot_t'(r) &&
                pointer_i[named][x] == slot_t'(r) && path_q[named]) begin
              swapped_read_q[w] <= 1'b1;
            end
            if (path_q[r] && read_narrow && named != slot_t'(r) && narrow_read_of[w] != '0) begin
              late_chunk_read_q[w] <= 1'b1;
            end
            if (split_q && hit[r] && !named_by[r]) freed_write_q[w] <= 1'b1;
          end
          if (path_q[0] && read_wide && stored_i[0][w] !== own[0][w]) read_other_q[w] <= 1'b1;
          if (above && !done_q[w]) upper_q[w] <= 1'b1;
          if (step_read && pending_q[w]) unsettled_q[w] <= 1'b1;

          if (!start_i && !select_i) begin
            if (step_hit) begin
              pending_q[w] <= 1'b0;
              done_q[w] <= 1'b1;
            end else if (lower) begin
              pending_q[w] <= 1'b1;
              done_q[w] <= 1'b0;
            end
          end
        end
      end

      if (start_i) begin
        pending_q <= '0;
        done_q <= '0;
      end else if (select_i) begin
        done_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      own_q <= stored_i;
    end else if (select_i) begin
      for (int unsigned r = 0; r < NumSlots; r++) begin
        own_q[r] <= own[slot_parent_i[r]];
      end
    end else begin
      own_q <= own;
    end
  end

  // walk side: the rules of the step order that the pointer table relies on, the last two
  // checked a cycle late
  m_start_quiet :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !step_landing && !select_i);
  m_select_quiet :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !select_i || !step_landing);
  m_wide_alone :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !split_q || step_write_wide_q == '0 && !(next_valid_i && next_wide_i && !start_i));
  m_step_in_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !next_valid_i || next_src_i != '0 && (next_src_i & (next_src_i - 1'b1)) == '0 &&
      next_chunk_i < step_chunks);
  m_chunk_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni) upper_q == '0);
  m_read_settled :
  assume property (@(posedge clk_i) disable iff (!rst_ni) unsettled_q == '0);

  // a slice entry that a slot's pointer names is written only together with that slot's own
  // slice, once written it is named by no other slot, and every read of a slot returns what its
  // own path wrote
  a_named_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overwritten_q == '0);
  a_written_owner_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) named_after_write_q == '0);
  a_read_own_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_other_q == '0);

  // only for the induction
  a_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reference_other_q == '0);
  a_own_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) not_own_q == '0);
  a_one_path_before_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_q || path_q[NumSlots-1:1] == '0 && pointer_i[0] == '0);

  // shared slices, swapped rows and freed areas
  c_shared_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_read_q != '0);
  c_shared_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_write_q != '0);
  c_swapped_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swapped_read_q != '0);
  c_freed_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) freed_write_q != '0);
  c_late_chunk_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_chunk_read_q != '0);

endmodule

// the formal top connects this module itself to one slice entry, and a netlist has no datapath
// to bind to; the rules hold for list attempts, so the module is held in reset from the first
// step cycle of an SC-flip attempt to the next start
`ifndef SYNTHESIS
`ifndef FF_TB_GATE
bind ff_sc_dp ff_list_ptr_props u_ptr_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni && (list_i || start_i)),
    .start_i        (start_i),
    .select_i       (select_i),
    .next_valid_i   (next_valid_i),
    .next_wide_i    (next_wide_i),
    .next_root_i    (next_root_i),
    .next_src_i     (next_src_i),
    .next_read_src_i(next_read_src_i),
    .next_chunk_i   (next_chunk_i),
    .slot_parent_i  (slot_parent_i),
    .read_narrow_i  (read_narrow),
    .read_wide_i    (read_wide),
    .write_narrow_i (write_narrow_q),
    .write_wide_i   (write_wide_q),
    .pointer_i      (pointer_q),
    .watch_i        ('0),
    .stored_i       (slice_q),
    .pe_i           (pe_out)
);
`endif
`endif
