module ff_dup_props
  import ff_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input logic    clk_i,
    input logic    rst_ni,
    input ff_rec_t rec_i,
    input logic    rec_valid_i,
    input logic    rec_ready_o,
    input ff_rec_t rec_o,
    input logic    rec_valid_o,
    input logic    rec_ready_i,
    input logic    busy_o,

    // check state, for the inductive proof
    input logic    [                  1:0] check_state,
    input ff_rec_t                         check_held,
    input logic    [$clog2(Entries+1)-1:0] check_count,
    input logic                            check_full
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned TallyWidth = 4;
  // state codes of the check
  localparam logic [1:0] StateEmpty = 2'd0;
  localparam logic [1:0] StateOffer = 2'd2;

  typedef logic [CountWidth-1:0] count_t;

  logic take;
  logic accept;
  logic found;
  logic fresh;
  count_t entries_before;
  logic full;
  logic entered;

  // history of the ports, kept to the rules of the duplicate check
  logic [TallyWidth-1:0] taken_q;
  logic [TallyWidth-1:0] passed_q;
  ff_rec_t record_q;
  count_t entries_q;
  logic seen_q;
  logic took_q;
  logic took_earlier_q;

  assign take = rec_valid_i && rec_ready_o;
  assign accept = rec_valid_o && rec_ready_i;
  assign found = record_q.record.status == StatusFound;
  assign fresh = record_q.record.hyp == '0;
  assign entries_before = fresh ? '0 : entries_q;
  assign full = entries_before == count_t'(Entries);
  assign entered = found && !full && rec_o.record.status == StatusFound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      passed_q <= '0;
      entries_q <= '0;
      seen_q <= 1'b0;
      took_q <= 1'b0;
      took_earlier_q <= 1'b0;
    end else begin
      taken_q <= taken_q + TallyWidth'(take);
      passed_q <= passed_q + TallyWidth'(accept);
      took_q <= take;
      took_earlier_q <= took_q && !accept;
      if (accept) begin
        seen_q <= 1'b1;
        entries_q <= entries_before + count_t'(entered);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) record_q <= rec_i;
  end

  // nothing lost or duplicated
  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_q - passed_q == TallyWidth'(busy_o) && rec_ready_o == !busy_o &&
      (!rec_valid_o || busy_o));
  a_offer_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!took_q || !rec_valid_o) && (!took_earlier_q || rec_valid_o));

  // the record passes with only status, kept hypothesis and unchecked flag changed
  ff_rec_t unchanged;
  ff_rec_t expected;

  always_comb begin
    unchanged = rec_o;
    unchanged.record.status = record_q.record.status;
    unchanged.record.kept_hyp = record_q.record.kept_hyp;
    unchanged.record.unchecked = record_q.record.unchecked;
    expected = record_q;
    expected.record.unchecked = 1'b1;
  end

  a_record_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_valid_o || unchanged == record_q);
  a_only_found_changes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_valid_o || found || rec_o == record_q);
  a_found_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_valid_o || !found || ((rec_o.record.status == StatusDuplicate) ?
      rec_o.record.unchecked == record_q.record.unchecked : (full ? rec_o == expected :
      rec_o == record_q)));

  // table size
  a_table_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entries_q <= count_t'(Entries) && (seen_q || entries_q == '0));

  // check state against the history, which makes the proof inductive
  a_state_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o == (check_state != StateEmpty) && rec_valid_o == (check_state == StateOffer) &&
      (!busy_o || check_held == record_q) &&
      ((check_state == StateOffer) ? (check_count == entries_before && check_full == full) :
      check_count == entries_q));

  c_duplicate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && found && rec_o.record.status == StatusDuplicate);
  c_table_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && found && full);
  c_full_duplicate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && found && full && rec_o.record.status == StatusDuplicate);
  c_new_occasion :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && seen_q && fresh && entries_q != '0);

endmodule

bind ff_dup ff_dup_props #(
    .Entries(Entries)
) u_dup_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rec_i      (rec_i),
    .rec_valid_i(rec_valid_i),
    .rec_ready_o(rec_ready_o),
    .rec_o      (rec_o),
    .rec_valid_o(rec_valid_o),
    .rec_ready_i(rec_ready_i),
    .busy_o     (busy_o),
    .check_state(state_q),
    .check_held (held_q),
    .check_count(count_q),
    .check_full (table_full_q)
);
