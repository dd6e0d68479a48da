module ff_tb_apb_master (
    input  logic                clk_i,
    input  logic                rst_ni,
    output ff_pkg::ff_apb_req_t req_o,
    input  ff_pkg::ff_apb_rsp_t rsp_i
);

  int unsigned        max_waits = 16;
  int unsigned        accesses;
  bit                 busy;
  bit                 aborted;
  bit                 hold;
  bit                 setup_in_reset;
  bit                 last_setup_in_reset;
  int unsigned        resets;
  logic               rst_at_edge;

  // the transfer in progress, run by the process below so that each caller stays small
  bit                 cmd_write;
  logic        [11:0] cmd_addr;
  logic        [31:0] cmd_wdata;
  logic        [ 3:0] cmd_strb;
  logic        [31:0] cmd_rdata;
  logic               cmd_error;
  int unsigned        cmd_waits;
  bit                 cmd_pending;
  event               cmd_done;

  initial begin
    req_o = '0;
    busy = 1'b0;
    cmd_pending = 1'b0;
    hold = 1'b0;
    setup_in_reset = 1'b0;
    last_setup_in_reset = 1'b0;
    accesses = 0;
    resets = 0;
  end

  always @(negedge rst_ni) resets++;

  // reset as the completer samples it, for a setup phase that lies in reset
  always @(posedge clk_i) rst_at_edge <= rst_ni;

  // the bus is driven at the falling edge, half a cycle ahead of the completer's sampling edge,
  // so a transfer that follows another in the same cycle never races with its idle value
  initial begin
    forever begin
      @(negedge clk_i);
      if (!cmd_pending) begin
        req_o = '0;
        continue;
      end
      cmd_pending = 1'b0;
      req_o = '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: cmd_write,
          paddr: cmd_addr,
          pwdata: cmd_write ? cmd_wdata : 32'h0,
          pstrb: cmd_write ? cmd_strb : 4'h0,
          pprot: 3'($urandom_range(7))
      };
      @(negedge clk_i);
      req_o.penable = 1'b1;
      last_setup_in_reset = !rst_at_edge;

      cmd_waits = 0;
      aborted = 1'b0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          aborted = 1'b1;
          break;
        end
        if (rsp_i.pready) break;
        cmd_waits++;
        if (cmd_waits > max_waits) begin
          $fatal(1, "apb: no PREADY after %0d wait states at 0x%03h", cmd_waits, cmd_addr);
        end
      end
      cmd_rdata = rsp_i.prdata;
      cmd_error = rsp_i.pslverr;
      accesses++;
      ->cmd_done;
    end
  end

  // callers enter right after a rising edge; the setup phase starts in that cycle
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                         output int unsigned waits);
    int unsigned resets_seen;
    resets_seen = resets;
    while (busy || hold || (!rst_ni && !setup_in_reset)) @(posedge clk_i);

    // a transfer asked for before a reset is dropped, as its requester has moved on
    if (resets != resets_seen) begin
      aborted = 1'b1;
      error   = 1'b1;
      rdata   = '0;
      waits   = 0;
      return;
    end
    busy = 1'b1;
    cmd_write = write;
    cmd_addr = addr;
    cmd_wdata = wdata;
    cmd_strb = strb;
    cmd_pending = 1'b1;
    @(cmd_done);
    rdata = cmd_rdata;
    error = cmd_error;
    waits = cmd_waits;
    busy  = 1'b0;
  endtask

endmodule
