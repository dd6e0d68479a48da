module ff_tb_monitor
  import ff_pkg::*;
  import ff_tb_pkg::*;
#(
    parameter int unsigned NumCores = 1
) (
    input logic    clk_i,
    input logic    rst_ni,
    input ff_mon_t mon_i
);

  typedef struct {
    int unsigned     occ_index;
    longint unsigned cycle;
    int unsigned     hyp;
  } tb_event_t;

  typedef struct {
    int unsigned     occasion;
    longint unsigned cycle;
  } tb_start_t;

  typedef struct {
    int unsigned     occ_index;
    int unsigned     core;
    int unsigned     hyp;
    int unsigned     retry;
    longint unsigned start;
    longint unsigned stop;
    bit              closed;
    bit              aborted;
    bit              pass;
    int unsigned     stop_bit;
    tb_decision_t    decision[$];
    tb_select_t      selection[$];
  } tb_attempt_t;

  longint unsigned cycle;
  tb_start_t       starts  [       $];
  tb_event_t       preps   [       $];
  tb_event_t       writes  [       $];
  tb_event_t       aborts  [       $];
  longint unsigned retires [       $];
  tb_attempt_t     attempts[       $];
  int              open    [MaxCores];
  int unsigned     resets;

  initial begin
    cycle  = 0;
    open   = '{default: -1};
    resets = 0;
  end

  function automatic int unsigned current_occ();
    return starts.size() == 0 ? 0 : starts.size() - 1;
  endfunction

  function automatic longint unsigned occ_cycle();
    return starts.size() == 0 ? 0 : cycle - starts[$].cycle;
  endfunction

  always @(negedge rst_ni) begin
    foreach (open[c]) begin
      if (open[c] >= 0) attempts[open[c]].closed = 1'b1;
      open[c] = -1;
    end
    resets++;
  end

  // sampled at the rising edge, so every field is the value of the cycle that ends there
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (mon_i.sched.occ_start) begin
        tb_start_t s;
        s.occasion = mon_i.sched.occasion;
        s.cycle = cycle;
        starts.push_back(s);
      end
      if (mon_i.sched.prep_start) begin
        tb_event_t e;
        e.occ_index = current_occ();
        e.cycle = occ_cycle();
        e.hyp = mon_i.sched.prep_hyp;
        preps.push_back(e);
      end
      if (mon_i.sched.record_write) begin
        tb_event_t e;
        e.occ_index = current_occ();
        e.cycle = occ_cycle();
        e.hyp = mon_i.sched.record_hyp;
        writes.push_back(e);
      end
      if (mon_i.sched.occ_abort) begin
        tb_event_t e;
        e.occ_index = current_occ();
        e.cycle = occ_cycle();
        e.hyp = 0;
        aborts.push_back(e);
      end
      if (mon_i.sched.retire) retires.push_back(cycle);
      for (int c = 0; c < int'(NumCores); c++) watch_core(c, mon_i.core[c]);
    end
    cycle <= cycle + 1;
  end

  function automatic void watch_core(int c, ff_core_mon_t core);
    if (core.attempt_start) begin
      tb_attempt_t a;
      if (open[c] >= 0) begin
        $error("monitor: core %0d starts an attempt with hyp %0d open", c, attempts[open[c]].hyp);
      end
      a.occ_index = current_occ();
      a.core = c;
      a.hyp = core.hyp;
      a.retry = core.retry;
      a.start = occ_cycle();
      a.stop = 0;
      a.closed = 1'b0;
      a.aborted = 1'b0;
      a.pass = 1'b0;
      a.stop_bit = 0;
      attempts.push_back(a);
      open[c] = attempts.size() - 1;
    end

    // decisions of the abort cycle belong to no attempt
    if (core.decision && open[c] >= 0 && !core.attempt_abort) begin
      tb_decision_t d;
      d.bit_index = core.bit_index;
      d.bit_value = core.bit_value;
      d.bit_info = core.bit_info;
      d.magnitude = core.magnitude;
      d.cycle = occ_cycle();
      attempts[open[c]].decision.push_back(d);
    end

    if (core.list_select && open[c] >= 0 && !core.attempt_abort) begin
      tb_select_t s;
      s.bit_index = core.bit_index;
      s.slot_live = core.slot_live;
      s.slot_parent = core.slot_parent;
      s.slot_bit = core.slot_bit;
      s.slot_flag = core.slot_flag;
      s.slot_pm = core.slot_pm;
      s.cycle = occ_cycle();
      attempts[open[c]].selection.push_back(s);
    end

    if (core.attempt_abort) begin
      if (open[c] < 0) begin
        $error("monitor: core %0d shows an abort without an attempt", c);
      end else begin
        attempts[open[c]].stop = occ_cycle();
        attempts[open[c]].aborted = 1'b1;
        attempts[open[c]].closed = 1'b1;
        open[c] = -1;
      end
    end else if (core.attempt_stop) begin
      if (open[c] < 0) begin
        $error("monitor: core %0d shows a stop without an attempt", c);
      end else begin
        int i;
        i = open[c];
        attempts[i].stop = occ_cycle();
        attempts[i].pass = core.pass;
        attempts[i].stop_bit = core.stop_bit;
        attempts[i].closed = 1'b1;
        while (attempts[i].decision.size() != 0 &&
               attempts[i].decision[$].bit_index != core.stop_bit) begin
          void'(attempts[i].decision.pop_back());
        end
        open[c] = -1;
      end
    end
  endfunction

endmodule
