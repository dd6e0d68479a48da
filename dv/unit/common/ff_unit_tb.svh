logic clk = 1'b0;
logic rst_n = 1'b1;
int   errors = 0;
int   seed = 1;
int   cycle = 0;

always #5 clk = ~clk;
initial #1 rst_n = 1'b0;

function automatic void fail(input string msg);
  errors++;
  $error("%s", msg);
endfunction

task automatic step();
  @(posedge clk);
  #1;
endtask

// called once an edge by the testbench's own checker, before it reads cycle
function automatic void count_cycle();
  cycle++;
  if (cycle > WatchdogCycles) begin
    fail("watchdog expired");
    $finish;
  end
endfunction

// seed, then three cycles in reset
task automatic start_test();
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  repeat (3) step();
  rst_n = 1'b1;
endtask

task automatic finish_test();
  if (errors == 0) $display("TEST PASSED");
  $finish;
endtask

function automatic ff_rec_t random_record();
  ff_rec_t r;
  for (int w = 0; w < RecordWords; w++) r.record[32*w+:32] = $urandom;
  r.last = $urandom_range(3) == 0;
  return r;
endfunction
