module ff_dup
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  ff_rec_t rec_i,
    input  logic    rec_valid_i,
    output logic    rec_ready_o,
    output ff_rec_t rec_o,
    output logic    rec_valid_o,
    input  logic    rec_ready_i,
    output logic    busy_o
);

  localparam int unsigned Entries = Cfg.dup_entries;
  localparam int unsigned EntryIdxWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned SpanWidth = CceWidth + 1;

  typedef enum logic [1:0] {
    DupEmpty,
    DupCompare,
    DupOffer
  } dup_state_e;

  typedef struct packed {
    logic [HypWidth-1:0]     hyp;
    logic [SizeIdxWidth-1:0] size_idx;
    logic [RntiIdxWidth-1:0] rnti_idx;
    logic [AMax-1:0]         payload;
    logic [LevelWidth-1:0]   level;
    logic [CceWidth-1:0]     start_cce;
  } entry_t;

  dup_state_e state_q;
  ff_rec_t held_q;

  entry_t [Entries-1:0] entry_q;
  logic [CountWidth-1:0] count_q;

  logic [Entries-1:0] hit_q;
  logic table_full_q;

  logic take;
  logic accept;

  assign take   = (state_q == DupEmpty) && rec_valid_i;
  assign accept = (state_q == DupOffer) && rec_ready_i;

  // compare stage, against the table as it stands before this record
  logic fresh;
  logic checked;
  logic [SpanWidth-1:0] held_end;
  logic [Entries-1:0] hit;

  assign fresh = held_q.record.hyp == '0;
  assign checked = held_q.record.status == StatusFound;
  assign held_end = SpanWidth'(held_q.record.start_cce) + SpanWidth'(held_q.record.level);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [SpanWidth-1:0] entry_end;
      logic overlap;
      entry_end = SpanWidth'(entry_q[e].start_cce) + SpanWidth'(entry_q[e].level);
      overlap = (SpanWidth'(entry_q[e].start_cce) < held_end) &&
          (SpanWidth'(held_q.record.start_cce) < entry_end);
      hit[e] = (CountWidth'(e) < count_q) && overlap && (entry_q[e].level != held_q.record.level) &&
          (entry_q[e].size_idx == held_q.record.size_idx) && (entry_q[e].rnti_idx == held_q.record.rnti_idx) &&
          (entry_q[e].payload == held_q.record.payload);
    end
  end

  // offer stage: the first matching entry in table order is the kept one
  logic [EntryIdxWidth-1:0] first_hit;
  logic duplicate;

  always_comb begin
    first_hit = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (hit_q[e]) first_hit = EntryIdxWidth'(e);
    end
  end

  // a match is taken even from a full table, and only an unmatched record goes unchecked
  assign duplicate = checked && (hit_q != '0);

  always_comb begin
    rec_o = held_q;
    if (checked && table_full_q && !duplicate) begin
      rec_o.record.unchecked = 1'b1;
    end
    if (duplicate) begin
      rec_o.record.status   = StatusDuplicate;
      rec_o.record.kept_hyp = entry_q[first_hit].hyp;
    end
  end

  assign rec_valid_o = state_q == DupOffer;
  assign rec_ready_o = state_q == DupEmpty;
  assign busy_o = state_q != DupEmpty;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DupEmpty;
      count_q <= '0;
      hit_q <= '0;
      table_full_q <= 1'b0;
    end else begin
      unique case (state_q)
        DupEmpty: begin
          if (take) state_q <= DupCompare;
        end
        DupCompare: begin
          state_q <= DupOffer;
          hit_q <= fresh ? '0 : hit;
          table_full_q <= !fresh && (count_q == CountWidth'(Entries));
          if (fresh) count_q <= '0;
        end
        DupOffer: begin
          if (accept) begin
            state_q <= DupEmpty;
            if (checked && !table_full_q && !duplicate) count_q <= count_q + 1'b1;
          end
        end
        default: state_q <= DupEmpty;
      endcase
    end
  end

  // record and table contents
  always_ff @(posedge clk_i) begin
    if (take) begin
      held_q <= rec_i;
    end
    if (accept && checked && !table_full_q && !duplicate) begin
      entry_q[count_q[EntryIdxWidth-1:0]] <= '{
          hyp: held_q.record.hyp,
          size_idx: held_q.record.size_idx,
          rnti_idx: held_q.record.rnti_idx,
          payload: held_q.record.payload,
          level: held_q.record.level,
          start_cce: held_q.record.start_cce
      };
    end
  end

  if (Entries < 2 || (1 << EntryIdxWidth) != Entries) begin : gen_entries_check
    $error("duplicate table entries must be a power of two");
  end

`ifndef SYNTHESIS
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {DupEmpty, DupCompare, DupOffer});
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Entries));
  a_offer_two_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> !rec_valid_o ##1 rec_valid_o);
  a_ready_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && rec_ready_i |=> rec_ready_o);
  a_kept_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && duplicate |-> entry_q[first_hit].hyp < held_q.record.hyp);
  a_only_found_changes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !checked |-> rec_o == held_q);
`endif

endmodule
