`timescale 1ns / 1ps

module tb_regs;

  import ff_pkg::*;

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrAbort = 12'h010;
  localparam logic [11:0] AddrErr = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h018;
  localparam logic [11:0] AddrIrqEnable = 12'h01C;
  localparam logic [11:0] AddrRetries = 12'h020;
  localparam logic [11:0] AddrDeadline = 12'h024;
  localparam logic [11:0] AddrHypCount = 12'h028;
  localparam logic [11:0] AddrMode = 12'h02C;
  localparam logic [31:0] ModeMask = 32'hFFFF_0001;
  localparam logic [11:0] AddrSize = 12'h040;
  localparam logic [11:0] AddrRnti = 12'h060;
  localparam logic [11:0] AddrCand = 12'h100;
  localparam logic [11:0] AddrRecord = 12'h200;

  localparam logic [31:0] IdValue = 32'h4646_0101;
  localparam logic [31:0] BuildValue = 32'h0008_2001;
  localparam logic [31:0] CandMask = 32'h000F_7F1F;
  localparam logic [31:0] SizeMask = 32'h8000_00FF;
  localparam logic [31:0] RntiMask = 32'h8000_FFFF;
  localparam logic [31:0] DeadlineReset = 32'h000F_FFFF;
  localparam logic [31:0] ModeReset = 32'h0020_0000;

  // err bits
  localparam int ErrPartial = 0;
  localparam int ErrOverflow = 1;
  localparam int ErrMarker = 2;
  localparam int ErrStray = 3;
  localparam int ErrArmRefused = 4;
  localparam int ErrAbortIgnored = 5;
  localparam int ErrFifoEmpty = 6;

  // irq bits
  localparam int IrqRecord = 0;
  localparam int IrqOccDone = 1;
  localparam int IrqError = 2;

  // bank states
  localparam logic [1:0] BankFree = 2'd0;
  localparam logic [1:0] BankFilling = 2'd1;
  localparam logic [1:0] BankFull = 2'd2;
  localparam logic [1:0] BankOwned = 2'd3;

  localparam int unsigned MaxBeats = NumCce * CceLlrs / BeatLlrs;
  localparam int unsigned RobDepth = CfgUe.rob_depth;

  logic         clk;
  logic         rst_n;
  ff_axis_req_t axis_req;
  ff_axis_rsp_t axis_rsp;
  ff_apb_req_t  apb_req;
  ff_apb_rsp_t  apb_rsp;
  ff_stamp_t    stamp;
  logic         irq;

  ff_scf_ue #(
      .Cfg(CfgUe)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .llr_req_i(axis_req),
      .llr_rsp_o(axis_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .stamp_i  (stamp),
      .irq_o    (irq)
  );

  // clock, cycle count and a stamp that changes every cycle
  int unsigned cyc;
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end
  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
  always @(posedge clk) stamp <= '{slot: 8'(cyc / 16), symbol: 4'(cyc)};

  int unsigned errors;
  int unsigned max_cycles;
  bit          debug;
  initial debug = $test$plusargs("debug");

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
  endfunction

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    wait (cyc >= max_cycles);
    $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // cycle helpers; every stimulus task is entered right after a rising edge
  // stimulus changes a little after the edge, so the cycle count is settled when read
  // stimulus uses blocking assignments in that slot because a return to idle and the next
  // transfer can fall in one time step, and Verilator orders nonblocking updates of one
  // step by their place in the source rather than by when they ran
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic step(input int unsigned n);
    repeat (n) tick();
  endtask

  function automatic int unsigned now();
    return cyc;
  endfunction

  // wait until the start of cycle n
  task automatic goto_cycle(input int unsigned n);
    if (cyc > n) fail($sformatf("stimulus late for cycle %0d", n));
    while (cyc < n) tick();
  endtask

  // register model
  logic        [31:0] m_cand         [ NumCand];
  logic        [31:0] m_size         [NumSizes];
  logic        [31:0] m_rnti         [ NumRnti];
  logic        [31:0] m_retries;
  logic        [31:0] m_deadline;
  logic        [31:0] m_mode;
  logic        [31:0] m_irq_enable;
  logic        [ 6:0] m_err;
  bit                 m_quiesce;
  int unsigned        m_quiesce_from;
  bit                 m_armed;
  int unsigned        m_armed_from;
  int                 m_armed_until;

  // ARMED as seen by an access in cycle a; it stays visible through the occasion start cycle
  function automatic bit armed_at(input int unsigned a);
    return (m_armed && a >= m_armed_from) || (!m_armed && int'(a) <= m_armed_until);
  endfunction

  function automatic void model_reset();
    foreach (m_cand[i]) m_cand[i] = '0;
    foreach (m_size[i]) m_size[i] = '0;
    foreach (m_rnti[i]) m_rnti[i] = '0;
    m_retries = '0;
    m_deadline = DeadlineReset;
    m_mode = ModeReset;
    m_irq_enable = '0;
    m_err = '0;
    m_quiesce = 1'b0;
    m_quiesce_from = 0;
    m_armed = 1'b0;
    m_armed_from = 0;
    m_armed_until = -1;
  endfunction

  function automatic int unsigned hyp_count();
    int unsigned count = 0;
    foreach (m_cand[i]) count += $countones(m_cand[i][19:16]);
    return count;
  endfunction

  function automatic bit any_rnti();
    foreach (m_rnti[i]) if (m_rnti[i][31]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit working_set(input logic [11:0] addr);
    return addr == AddrRetries || addr == AddrDeadline || addr == AddrMode || (addr >= AddrSize && addr < AddrSize + 16)
        || (addr >= AddrRnti && addr < AddrRnti + 32) || (addr >= AddrCand && addr < AddrCand + 256);
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    return addr <= AddrHypCount || working_set(
        addr
    ) || (addr >= AddrRecord && addr < AddrRecord + 32);
  endfunction

  function automatic bit read_only(input logic [11:0] addr);
    return addr inside {AddrId, AddrBuild, AddrStatus, AddrHypCount}
        || (addr >= AddrRecord && addr < AddrRecord + 32);
  endfunction

  // expected read value of a register without side effects; STATUS and the window are not modelled here
  function automatic logic [31:0] model_read(input logic [11:0] addr);
    if (addr == AddrId) return IdValue;
    if (addr == AddrBuild) return BuildValue;
    if (addr == AddrCtrl) return {30'b0, m_quiesce, m_armed};
    if (addr == AddrAbort) return '0;
    if (addr == AddrErr) return {25'b0, m_err};
    if (addr == AddrIrqEnable) return m_irq_enable;
    if (addr == AddrRetries) return m_retries;
    if (addr == AddrDeadline) return m_deadline;
    if (addr == AddrMode) return m_mode;
    if (addr == AddrHypCount) return 32'(hyp_count());
    if (addr >= AddrSize && addr < AddrSize + 16) return m_size[(addr-AddrSize)>>2];
    if (addr >= AddrRnti && addr < AddrRnti + 32) return m_rnti[(addr-AddrRnti)>>2];
    if (addr >= AddrCand && addr < AddrCand + 256) return m_cand[(addr-AddrCand)>>2];
    return '0;
  endfunction

  // APB master: one process drives every access and checks it against the model, so the
  // tasks that hand it an access stay small wherever they are called
  typedef enum int {
    OpPlain,
    OpWrite,
    OpReadCheck
  } apb_kind_e;

  int unsigned        last_access_cycle;
  bit                 apb_aborted;
  bit                 apb_pending;
  bit                 apb_write;
  apb_kind_e          apb_kind;
  logic        [11:0] apb_addr;
  logic        [31:0] apb_wdata;
  logic        [ 3:0] apb_strb;
  string              apb_where;
  logic        [31:0] apb_rdata;
  logic               apb_error;
  int unsigned        apb_waits;
  bit                 apb_setup_in_reset;
  bit                 rst_at_edge;

  // reset as the completer samples it at the edge that ends a setup phase
  always @(posedge clk) rst_at_edge = rst_n;

  initial begin
    apb_pending = 1'b0;
    forever begin
      wait (apb_pending);
      apb_drive();
      if (!apb_aborted) begin
        if (apb_write) apb_write_check();
        else apb_read_check();
      end
      apb_pending = 1'b0;
    end
  end

  task automatic apb_drive();
    ff_apb_req_t request;
    request = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: apb_write,
        paddr: apb_addr,
        pwdata: apb_wdata,
        pstrb: apb_write ? apb_strb : 4'h0,
        pprot: 3'($urandom_range(7))
    };
    apb_req = request;
    tick();
    apb_setup_in_reset = !rst_at_edge;
    request.penable = 1'b1;
    apb_req = request;
    apb_waits = 0;
    apb_aborted = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        apb_aborted = 1'b1;
        break;
      end
      if (apb_rsp.pready) break;
      apb_waits++;
      if (apb_waits > 8) $fatal(1, "apb: no PREADY at 0x%03h", apb_addr);
      tick();
    end
    apb_rdata = apb_rsp.prdata;
    apb_error = apb_rsp.pslverr;
    last_access_cycle = cyc;
    tick();
    apb_req = '0;
  endtask

  // a write with the model's expected response; the model follows an accepted write
  function automatic void apb_write_check();
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit expect_error;
    bit arm_write;
    int unsigned hyps;
    bit rntis;
    bit armed;

    addr = apb_addr;
    data = apb_wdata;
    strb = apb_strb;
    if (apb_kind != OpWrite) return;
    arm_write = addr == AddrCtrl && data[0];
    hyps = hyp_count();
    rntis = any_rnti();
    armed = armed_at(last_access_cycle);
    expect_error = strb != 4'hF || !mapped(addr) || read_only(addr) ||
        (working_set(addr) && armed) || (addr == AddrRetries && data[3:0] > 4'd8) ||
        (addr >= AddrSize && addr < AddrSize + 16 && data[31] &&
         (data[7:0] < 8'd12 || data[7:0] > 8'd140)) ||
        (arm_write && (armed || hyps > MaxHyp || !rntis));
    if (apb_waits != int'(apb_setup_in_reset)) begin
      fail($sformatf("write 0x%03h took %0d wait states", addr, apb_waits));
    end
    if (apb_error !== expect_error) begin
      fail($sformatf(
           "write 0x%03h = 0x%08h strb %b: PSLVERR %b, expected %b (armed %0b hyps %0d)",
           addr,
           data,
           strb,
           apb_error,
           expect_error,
           armed,
           hyps
           ));
    end
    if (expect_error) begin
      if (arm_write && strb == 4'hF) m_err[ErrArmRefused] = 1'b1;
      return;
    end
    if (addr == AddrCtrl) begin
      if (data[1] != m_quiesce) begin
        m_quiesce = data[1];
        m_quiesce_from = last_access_cycle + 1;
      end
      if (data[0]) begin
        m_armed = 1'b1;
        m_armed_from = last_access_cycle + 1;
        arm_snapshot();
      end
    end else if (addr == AddrAbort) m_err[ErrAbortIgnored] = 1'b1;
    else if (addr == AddrErr) m_err = m_err & ~data[6:0];
    else if (addr == AddrIrqEnable) m_irq_enable = data & 32'h7;
    else if (addr == AddrRetries) m_retries = data & 32'hF;
    else if (addr == AddrDeadline) m_deadline = data & DeadlineReset;
    else if (addr == AddrMode) m_mode = data & ModeMask;
    else if (addr >= AddrSize && addr < AddrSize + 16) m_size[(addr-AddrSize)>>2] = data & SizeMask;
    else if (addr >= AddrRnti && addr < AddrRnti + 32) m_rnti[(addr-AddrRnti)>>2] = data & RntiMask;
    else if (addr >= AddrCand && addr < AddrCand + 256)
      m_cand[(addr-AddrCand)>>2] = data & CandMask;
  endfunction

  function automatic void apb_read_check();
    logic [11:0] addr;
    logic [31:0] expected;
    addr = apb_addr;
    if (addr >= AddrRecord && addr < AddrRecord + 32 && addr[1:0] == 2'b00) begin
      if (apb_waits != 1) begin
        fail($sformatf("window read 0x%03h took %0d wait states", addr, apb_waits));
      end
    end else if (apb_waits != int'(apb_setup_in_reset)) begin
      fail($sformatf("read 0x%03h took %0d wait states", addr, apb_waits));
    end
    if (apb_error && apb_rdata !== '0) begin
      fail($sformatf("read 0x%03h with PSLVERR returned 0x%08h", addr, apb_rdata));
    end
    if (apb_kind != OpReadCheck) return;
    expected = model_read(addr);
    if (addr == AddrCtrl) expected[0] = armed_at(last_access_cycle);
    if (apb_error !== !mapped(addr)) begin
      fail($sformatf("%s: read 0x%03h PSLVERR %b", apb_where, addr, apb_error));
    end
    if (apb_rdata !== expected) begin
      fail($sformatf(
           "%s: read 0x%03h = 0x%08h, expected 0x%08h", apb_where, addr, apb_rdata, expected));
    end
  endfunction

  task automatic apb_run(input apb_kind_e kind, input bit write, input logic [11:0] addr,
                         input logic [31:0] wdata, input logic [3:0] strb, input string where);
    apb_kind = kind;
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_strb = strb;
    apb_where = where;
    apb_pending = 1'b1;
    wait (!apb_pending);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic error);
    apb_run(OpWrite, 1'b1, addr, data, strb, "");
    error = apb_error;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    apb_run(OpWrite, 1'b1, addr, data, 4'hF, "");
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output logic error);
    apb_run(OpPlain, 1'b0, addr, 32'h0, 4'h0, "");
    data  = apb_rdata;
    error = apb_error;
  endtask

  // read a register whose value the model knows
  task automatic rd_check(input logic [11:0] addr, input string where);
    apb_run(OpReadCheck, 1'b0, addr, 32'h0, 4'h0, where);
  endtask

  task automatic check_all_regs(input string where);
    foreach (m_size[i]) rd_check(AddrSize + 12'(4 * i), where);
    foreach (m_rnti[i]) rd_check(AddrRnti + 12'(4 * i), where);
    foreach (m_cand[i]) rd_check(AddrCand + 12'(4 * i), where);
    foreach (m_size[i]) rd_check(AddrSize + 12'(4 * i), where);
    rd_check(AddrId, where);
    rd_check(AddrBuild, where);
    rd_check(AddrCtrl, where);
    rd_check(AddrAbort, where);
    rd_check(AddrErr, where);
    rd_check(AddrIrqEnable, where);
    rd_check(AddrRetries, where);
    rd_check(AddrDeadline, where);
    rd_check(AddrMode, where);
    rd_check(AddrHypCount, where);
  endtask

  task automatic rd_status(output logic [31:0] status);
    logic error;
    rd(AddrStatus, status, error);
    if (error) fail("STATUS read with PSLVERR");
  endtask

  task automatic rd_irq_status(output logic [31:0] value);
    logic error;
    rd(AddrIrqStatus, value, error);
    if (error) fail("IRQ_STATUS read with PSLVERR");
  endtask

  task automatic clear_flags();
    wr(AddrErr, 32'h7F);
    wr(AddrIrqStatus, 32'h7);
  endtask

  // stream model and scheduler model
  typedef logic [RecordWords-1:0][31:0] rec_t;

  typedef struct {
    int unsigned number;
    ff_stamp_t   stamp;
    int unsigned beats;
    int unsigned num_cce;
    int unsigned full_from;
    bit          bank;
  } occ_t;

  typedef struct {
    logic [31:0] cand[NumCand];
    logic [31:0] size[NumSizes];
    logic [31:0] deadline;
  } set_t;

  typedef enum int {
    IntakeOutside,
    IntakeFilling,
    IntakeHolding
  } intake_e;

  intake_e            in_state;
  int unsigned        in_next;
  occ_t               in_occ;
  occ_t               held_occ;
  bit                 in_overflow;
  int unsigned        in_ready_from;
  logic        [ 1:0] bank_state         [NumBanks];
  int unsigned        bank_free_from     [NumBanks];
  occ_t               full_q             [       $];
  set_t               arm_q              [       $];
  bit                 stream_checks;

  // running occasion
  bit                 run_active;
  occ_t               run_occ;
  int unsigned        run_start;
  int unsigned        run_num_hyp;
  logic        [ 3:0] run_status         [  MaxHyp];
  logic        [31:0] run_word0          [  MaxHyp];
  logic        [31:0] run_word1          [  MaxHyp];
  bit                 run_any_valid;
  int unsigned        run_next_hyp;
  int unsigned        run_earliest;
  int                 rob_held;
  logic        [63:0] prep_log           [       $];
  logic        [63:0] write_log          [       $];
  int unsigned        first_accept_cycle;
  int unsigned        run_finished_from;
  int unsigned        run_release;
  bit                 run_released;
  bit                 run_unpredictable;
  int unsigned        occ_count;
  int unsigned        empty_occ_count;
  int unsigned        record_cycle_seen  [       $];

  // records expected in the FIFO, in order
  rec_t               exp_fifo           [       $];

  function automatic void arm_snapshot();
    set_t set;
    foreach (m_cand[i]) set.cand[i] = m_cand[i];
    foreach (m_size[i]) set.size[i] = m_size[i];
    set.deadline = m_deadline;
    arm_q.push_back(set);
  endfunction

  function automatic void stream_reset();
    in_state = IntakeOutside;
    in_next = 0;
    in_overflow = 1'b0;
    in_ready_from = 0;
    foreach (bank_state[b]) begin
      bank_state[b] = BankFree;
      bank_free_from[b] = 0;
    end
    full_q.delete();
    arm_q.delete();
    rob_held = 0;
    run_active = 1'b0;
    run_finished_from = 0;
    exp_fifo.delete();
  endfunction

  function automatic void err_event(input int bit_index);
    m_err[bit_index] = 1'b1;
  endfunction

  function automatic void start_occasion(input int unsigned c, input bit claim_bank);
    in_occ.number = in_next % 256;
    in_next++;
    in_occ.stamp = stamp;
    in_occ.beats = 1;
    in_occ.bank  = in_occ.number[0];
    in_overflow  = 1'b0;
    if (claim_bank) bank_state[in_occ.bank] = BankFilling;
  endfunction

  function automatic void close_occasion(input int unsigned c);
    int unsigned whole;
    int unsigned rest;
    whole = BeatLlrs * in_occ.beats / CceLlrs;
    rest = BeatLlrs * in_occ.beats - CceLlrs * whole;
    in_occ.num_cce = whole > NumCce ? NumCce : whole;
    if (rest >= BeatLlrs && whole < NumCce) err_event(ErrPartial);
    in_occ.full_from = c + 1;
    bank_state[in_occ.bank] = BankFull;
    full_q.push_back(in_occ);
  endfunction

  function automatic void intake_beat(input int unsigned c, input bit user, input bit last);
    case (in_state)
      IntakeOutside: begin
        if (user) begin
          start_occasion(c, 1'b1);
          in_state = IntakeFilling;
          if (last) begin
            close_occasion(c);
            in_state = IntakeOutside;
          end
        end else err_event(ErrStray);
      end
      IntakeFilling: begin
        if (user) begin
          close_occasion(c);
          err_event(ErrMarker);
          start_occasion(c, 1'b0);
          held_occ = in_occ;
          in_state = IntakeHolding;
          if (last) fail("testbench sends no held first beat with TLAST");
        end else begin
          if (in_occ.beats >= MaxBeats && !in_overflow) begin
            err_event(ErrOverflow);
            in_overflow = 1'b1;
          end
          in_occ.beats++;
          if (last) begin
            close_occasion(c);
            in_state = IntakeOutside;
          end
        end
      end
      default: fail("beat accepted while a first beat is held");
    endcase
  endfunction

  // expected TREADY outside an occasion and while holding a beat
  function automatic bit bank_free_at(input bit bank, input int unsigned c);
    return bank_state[bank] == BankFree && c >= bank_free_from[bank];
  endfunction

  // hypotheses of an occasion from its shadow set
  function automatic void expand(input set_t set, input occ_t occ);
    int unsigned h = 0;
    run_any_valid = 1'b0;
    for (int c = 0; c < NumCand; c++) begin
      for (int z = 0; z < NumSizes; z++) begin
        if (set.cand[c][16+z]) begin
          logic [4:0] level;
          logic [6:0] start;
          logic [7:0] a;
          bit         valid;
          level = set.cand[c][4:0];
          start = set.cand[c][14:8];
          a = set.size[z][7:0];
          valid = level_ok(level) && int'(start) + int'(level) <= int'(occ.num_cce) &&
              set.size[z][31] && !(level == 5'd1 && int'(a) + CrcLen > CceLlrs);
          if (valid) begin
            run_any_valid = 1'b1;
            if (set.deadline != 0) run_unpredictable = 1'b1;
          end
          run_status[h] = valid ? 4'd3 : 4'd6;
          run_word0[h]  = {level, 3'b0, 2'(z), 6'(h), 8'(occ.number), 4'd0, (valid ? 4'd3 : 4'd6)};
          run_word1[h]  = {7'b0, 9'b0, a, 1'b0, start};
          h++;
        end
      end
    end
    run_num_hyp = h;
  endfunction

  // registered outputs settle right after the edge, before the stimulus moves
  logic tready_early;
  logic irq_early;
  always @(posedge clk) begin
    #0.05;
    tready_early = axis_rsp.tready;
    irq_early = irq;
  end

  // per-cycle checks, sampled in the middle of each cycle
  always @(negedge clk) begin
    int unsigned c;
    bit start_cond;
    c = cyc;
    if ($time < 1) begin
    end else if (!rst_n) begin
      if (axis_rsp.tready !== 1'b0) fail("TREADY high in reset");
      if (apb_rsp.pready !== 1'b0) fail("PREADY high in reset");
      if (irq !== 1'b0) fail("irq_o high in reset");
    end else begin
      if (rst_n && $time > 2 && (axis_rsp.tready !== tready_early || irq !== irq_early)) begin
        fail("TREADY or irq_o changed after the stimulus in the same cycle");
      end

      // stream intake
      if (stream_checks && c >= in_ready_from) begin
        if (in_state == IntakeFilling && axis_rsp.tready !== 1'b1) fail("TREADY low while filling");
        if (in_state == IntakeOutside && axis_rsp.tready !== bank_free_at(in_next[0], c)) begin
          fail($sformatf(
               "TREADY %b outside an occasion, bank %0d free %b",
               axis_rsp.tready,
               in_next[0],
               bank_free_at(
                   in_next[0], c
               )
               ));
        end
        if (in_state == IntakeHolding && !bank_free_at(
                held_occ.bank, c
            ) && axis_rsp.tready !== 1'b0) begin
          fail("TREADY high while holding a first beat before its bank is free");
        end
        if (in_state == IntakeHolding && c > 0 && bank_free_at(
                held_occ.bank, c - 1
            ) && axis_rsp.tready !== 1'b1) begin
          fail("TREADY still low a cycle after the bank of a held first beat became free");
        end
      end
      if (in_state == IntakeHolding && axis_rsp.tready === 1'b1 && bank_free_at(
              held_occ.bank, c
          )) begin
        in_state = IntakeFilling;
        in_occ = held_occ;
        bank_state[in_occ.bank] = BankFilling;
      end
      if (axis_req.tvalid && axis_rsp.tready === 1'b1) begin
        if (debug)
          $display(
              "%0d: beat user %b last %b state %0d", c, axis_req.tuser, axis_req.tlast, in_state
          );
        if (axis_req.tuser) first_accept_cycle = c;
        intake_beat(c, axis_req.tuser, axis_req.tlast);
      end

      // occasion start
      start_cond = m_armed && c >= m_armed_from && full_q.size() != 0 && c >= full_q[0].full_from
          && !run_active && c >= run_finished_from && !(m_quiesce && c >= m_quiesce_from)
          && !(!m_quiesce && c < m_quiesce_from);
      if (dut.mon.sched.occ_start !== start_cond) begin
        fail($sformatf(
             "occasion start %b, expected %b (armed %0b full %0d running %0b quiesce %0b)",
             dut.mon.sched.occ_start,
             start_cond,
             m_armed,
             full_q.size(),
             run_active,
             m_quiesce
             ));
      end
      if (debug && (dut.mon.sched.occ_start === 1'b1 || dut.mon.sched.record_write === 1'b1 || dut.mon.sched.retire === 1'b1)) begin
        $display("%0d: start %b write %b hyp %0d retire %b held %0d", c, dut.mon.sched.occ_start,
                 dut.mon.sched.record_write, dut.mon.sched.record_hyp, dut.mon.sched.retire,
                 rob_held);
      end
      if (dut.mon.sched.occ_start === 1'b1 && full_q.size() != 0 && arm_q.size() != 0) begin
        run_occ = full_q.pop_front();
        bank_state[run_occ.bank] = BankOwned;
        run_unpredictable = 1'b0;
        expand(arm_q.pop_front(), run_occ);
        run_active = 1'b1;
        run_start = c;
        run_next_hyp = 0;
        run_earliest = c + 1;
        run_released = 1'b0;
        occ_count++;
        if (run_num_hyp == 0) empty_occ_count++;
        m_armed = 1'b0;
        m_armed_until = c;
        if (dut.mon.sched.record_write === 1'b1) fail("record written in the occasion start cycle");
      end else if (run_active) begin
        int unsigned oc;
        oc = c - run_start;
        if (dut.mon.sched.cycle !== cycle_t'(oc)) begin
          fail($sformatf("occasion counter %0d, expected %0d", dut.mon.sched.cycle, oc));
        end
        if (dut.mon.sched.occasion !== run_occ.number[7:0])
          fail("sched.occasion differs from the running occasion");
        if (dut.mon.sched.prep_start === 1'b1 && !run_unpredictable)
          fail("prep started for no valid hypothesis in time");
        if (dut.mon.core[0].attempt_start === 1'b1 && !run_unpredictable) fail("attempt started");

        // prep stage decisions
        if (!run_unpredictable && run_next_hyp < run_num_hyp) begin
          bit due;
          due = c >= run_earliest && rob_held < int'(RobDepth);
          if (dut.mon.sched.record_write !== due) begin
            fail($sformatf(
                 "hyp %0d: record write %b in occasion cycle %0d, expected %b (held %0d)",
                 run_next_hyp,
                 dut.mon.sched.record_write,
                 oc,
                 due,
                 rob_held
                 ));
          end
          if (dut.mon.sched.record_write === 1'b1) begin
            rec_t record;
            if (dut.mon.sched.record_hyp !== HypWidth'(run_next_hyp)) begin
              fail($sformatf(
                   "record of hyp %0d written, expected %0d", dut.mon.sched.record_hyp, run_next_hyp
                   ));
            end
            record = '0;
            record[0] = run_word0[run_next_hyp];
            record[1] = run_word1[run_next_hyp];
            record[2] = {4'b0, run_occ.stamp.symbol, run_occ.stamp.slot, 16'b0};
            record[7] = {20'(oc), 12'b0};
            exp_fifo.push_back(record);
            run_next_hyp++;
            run_earliest = c + 1;
            if (run_next_hyp == run_num_hyp) begin
              run_finished_from = c + 1;
              if (run_any_valid) begin
                run_release  = c;
                run_released = 1'b1;
              end
            end
          end
        end else if (!run_unpredictable && dut.mon.sched.record_write === 1'b1) begin
          fail("record written after the last hypothesis");
        end else if (run_unpredictable) begin
          // directed cases check these logs themselves
          if (dut.mon.sched.prep_start === 1'b1)
            prep_log.push_back({oc, 32'(dut.mon.sched.prep_hyp)});
          if (dut.mon.sched.record_write === 1'b1) begin
            write_log.push_back({oc, 32'(dut.mon.sched.record_hyp)});
            run_next_hyp = int'(dut.mon.sched.record_hyp) + 1;
            if (run_next_hyp == run_num_hyp) begin
              run_finished_from = c + 1;
              run_release = c;
              run_released = 1'b1;
            end
          end
        end

        // bank release and finish
        if (!run_any_valid && oc == 1) begin
          run_release  = c;
          run_released = 1'b1;
        end
        if (run_released && run_release == c) begin
          bank_state[run_occ.bank] = BankFree;
          bank_free_from[run_occ.bank] = c + 1;
        end
        if (run_num_hyp == 0 && oc == 1) run_finished_from = c + 1;
        if (run_next_hyp == run_num_hyp && c + 1 >= run_finished_from) begin
          run_active = 1'b0;
        end
      end else if (dut.mon.sched.record_write === 1'b1) begin
        fail("record written with no occasion running");
      end

      // reorder buffer occupancy, a record counted until the cycle it retires
      if (dut.mon.sched.record_write === 1'b1) rob_held++;
      if (dut.mon.sched.retire === 1'b1) rob_held--;
      if (rob_held < 0 && run_unpredictable) rob_held = 0;
      if (rob_held < 0) begin
        fail("retire without a record");
        rob_held = 0;
      end
    end
  end

  // stream driver
  task automatic send_beat(input bit user, input bit last);
    axis_req = '{
        tvalid: 1'b1,
        tdata: TdataWidth'({$urandom, $urandom}),
        tuser: user,
        tlast: last
    };
    forever begin
      @(negedge clk);
      if (axis_rsp.tready === 1'b1 && rst_n) begin
        tick();
        break;
      end
      tick();
    end
    axis_req = '0;
  endtask

  // an occasion of the given beats, optionally without the marker or TLAST
  task automatic send_occasion(input int unsigned beats, input bit first = 1'b1,
                               input bit last = 1'b1);
    for (int unsigned b = 0; b < beats; b++) begin
      send_beat(first && b == 0, last && b == beats - 1);
    end
  endtask

  function automatic int unsigned beats_of(input int unsigned cces);
    return (cces * CceLlrs + BeatLlrs - 1) / BeatLlrs;
  endfunction

  task automatic wait_quiet(input int unsigned limit = 20000);
    int unsigned start = cyc;
    while (run_active || full_q.size() != 0 && m_armed) begin
      tick();
      if (cyc - start > limit) begin
        fail("occasion did not finish");
        break;
      end
    end
    step(40);
  endtask

  // record window
  task automatic read_record(output rec_t record, output bit empty);
    logic error;
    empty = 1'b0;
    for (int w = 0; w < RecordWords; w++) begin
      rd(AddrRecord + 12'(4 * w), record[w], error);
      if (error) empty = 1'b1;
    end
  endtask

  task automatic pop_and_check(input string where);
    rec_t record;
    rec_t expected;
    bit empty;
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      rd_status(status);
      polls++;
      if (polls > 2000) begin
        fail($sformatf("%s: FIFO stays empty with %0d records expected", where, exp_fifo.size()));
        exp_fifo.delete();
        return;
      end
    end while (status[21:16] == 0);
    read_record(record, empty);
    if (exp_fifo.size() == 0) begin
      fail($sformatf("%s: record read with none expected", where));
      return;
    end
    expected = exp_fifo.pop_front();
    if (empty) begin
      fail($sformatf("%s: window read PSLVERR with a record expected", where));
      return;
    end
    for (int w = 0; w < RecordWords; w++) begin
      if (record[w] !== expected[w]) begin
        fail($sformatf(
             "%s: record occ %0d hyp %0d word %0d = 0x%08h, expected 0x%08h",
             where,
             expected[0][15:8],
             expected[0][21:16],
             w,
             record[w],
             expected[w]
             ));
      end
    end
  endtask

  task automatic drain_and_check(input string where);
    logic [31:0] status;
    while (exp_fifo.size() != 0) pop_and_check(where);
    step(4);
    rd_status(status);
    if (status[21:16] != 0)
      fail($sformatf("%s: FIFO level %0d after draining", where, status[21:16]));
  endtask

  task automatic expect_status(input logic [31:0] mask, input logic [31:0] value,
                               input string where);
    logic [31:0] status;
    rd_status(status);
    if ((status & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s: STATUS 0x%08h, expected 0x%08h under mask 0x%08h", where, status, value, mask));
    end
  endtask

  function automatic logic [31:0] status_value(input int next, input int level, input int last,
                                               input logic [1:0] bank1, input logic [1:0] bank0,
                                               input logic [2:0] flags);
    return {8'(next), 2'b0, 6'(level), 8'(last), bank1, bank0, 1'b0, flags};
  endfunction

  // reset
  task automatic do_reset(input int unsigned cycles = 5);
    rst_n = 1'b0;
    apb_req = '0;
    axis_req = '0;
    step(cycles);
    rst_n = 1'b1;
    model_reset();
    stream_reset();
    in_ready_from = cyc + 2;
  endtask

  `include "tb_regs_tests.svh"

  initial begin
    string name;
    errors = 0;
    occ_count = 0;
    empty_occ_count = 0;
    stream_checks = 1'b1;
    rst_n = 1'b1;
    apb_req = '0;
    axis_req = '0;
    model_reset();
    stream_reset();
    if (!$value$plusargs("test=%s", name)) name = "regmap";
    #0.5 rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    in_ready_from = 6;
    step(2);
    case (name)
      "regmap": test_regmap();
      "arm": test_arm();
      "w1c": test_w1c();
      "stream": test_stream();
      "window": test_window();
      "wrap": test_wrap();
      "reset": test_reset();
      "random_start": test_random_start();
      "mode": test_mode();
      "mode_values": test_mode_values();
      default: fail($sformatf("unknown test %s", name));
    endcase
    step(10);
    $display("%0d cycles, %0d occasions", cyc, occ_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
