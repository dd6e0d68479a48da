module ff_tb_monitor
  import ff_pkg::*;
  import ff_tb_pkg::*;
(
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
    int unsigned     hyp;
    int unsigned     retry;
    longint unsigned start;
    longint unsigned stop;
    bit              closed;
    bit              pass;
    int unsigned     stop_bit;
    tb_decision_t    decision[$];
  } tb_attempt_t;

  longint unsigned cycle;
  tb_start_t       starts  [$];
  tb_event_t       preps   [$];
  tb_event_t       writes  [$];
  longint unsigned retires [$];
  tb_attempt_t     attempts[$];
  bit              open;
  int unsigned     resets;

  initial begin
    cycle  = 0;
    open   = 1'b0;
    resets = 0;
  end

  function automatic int unsigned current_occ();
    return starts.size() == 0 ? 0 : starts.size() - 1;
  endfunction

  function automatic longint unsigned occ_cycle();
    return starts.size() == 0 ? 0 : cycle - starts[$].cycle;
  endfunction

  always @(negedge rst_ni) begin
    if (open) attempts[$].closed = 1'b1;
    open = 1'b0;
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
      if (mon_i.sched.retire) retires.push_back(cycle);

      if (mon_i.core[0].attempt_start) begin
        tb_attempt_t a;
        if (open) $error("monitor: attempt start with attempt of hyp %0d open", attempts[$].hyp);
        a.occ_index = current_occ();
        a.hyp = mon_i.core[0].hyp;
        a.retry = mon_i.core[0].retry;
        a.start = occ_cycle();
        a.stop = 0;
        a.closed = 1'b0;
        a.pass = 1'b0;
        a.stop_bit = 0;
        attempts.push_back(a);
        open = 1'b1;
      end
      if (mon_i.core[0].decision && open) begin
        tb_decision_t d;
        d.bit_index = mon_i.core[0].bit_index;
        d.bit_value = mon_i.core[0].bit_value;
        d.bit_info = mon_i.core[0].bit_info;
        d.magnitude = mon_i.core[0].magnitude;
        d.cycle = occ_cycle();
        attempts[$].decision.push_back(d);
      end
      if (mon_i.core[0].attempt_stop) begin
        if (!open) begin
          $error("monitor: attempt stop without an attempt");
        end else begin
          attempts[$].stop = occ_cycle();
          attempts[$].pass = mon_i.core[0].pass;
          attempts[$].stop_bit = mon_i.core[0].stop_bit;
          attempts[$].closed = 1'b1;
          while (attempts[$].decision.size() != 0 &&
                 attempts[$].decision[$].bit_index != mon_i.core[0].stop_bit) begin
            void'(attempts[$].decision.pop_back());
          end
          open = 1'b0;
        end
      end
    end
    cycle <= cycle + 1;
  end

endmodule
