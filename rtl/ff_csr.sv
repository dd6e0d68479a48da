module ff_csr
  import ff_pkg::*;
#(
    parameter ff_cfg_t Cfg = CfgUe,
    parameter type apb_req_t = ff_apb_req_t,
    parameter type apb_rsp_t = ff_apb_rsp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  apb_req_t                            apb_req_i,
    output apb_rsp_t                            apb_rsp_o,
    output logic                                armed_o,
    output logic                                quiesce_o,
    input  logic                                occ_start_i,
    output ff_set_t                             shadow_o,
    input  logic                                running_i,
    input  logic                                drained_i,
    input  logic            [OccWidth-1:0]      last_occasion_i,
    input  logic            [OccWidth-1:0]      next_stream_occasion_i,
    input  logic            [NumBanks-1:0][1:0] bank_state_i,
    input  logic            [         5:0]      fifo_level_i,
    input  logic            [         3:0]      stream_err_i,
    input  logic                                record_event_i,
    input  logic                                occ_done_event_i,
    output ff_win_req_t                         win_req_o,
    input  ff_win_rsp_t                         win_rsp_i,
    input  ff_occ_ref_t                         abortable_i,
    output ff_occ_ref_t                         abort_o,
    output ff_ring_cfg_t                        ring_cfg_o,
    input  ff_ring_status_t                     ring_status_i,
    output logic                                irq_o
);

  // identifier "FF" and release 1.1
  localparam logic [15:0] IdMagic = 16'h4646;
  localparam logic [7:0] IdMajor = 8'd1;
  localparam logic [7:0] IdMinor = 8'd1;
  localparam logic [31:0] IdValue = {IdMagic, IdMajor, IdMinor};
  localparam int unsigned NumErr = 8;
  localparam int unsigned NumIrq = 3;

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
  localparam logic [11:0] AddrRingBase = 12'h030;
  localparam logic [11:0] AddrRingSize = 12'h034;
  localparam logic [11:0] AddrRingRd = 12'h038;
  localparam logic [11:0] AddrRingWr = 12'h03C;

  localparam bit HasFifo = Cfg.sink == SinkFifo;
  localparam bit HasRing = Cfg.sink == SinkRing;

  localparam int unsigned ErrStreamPartial = 0;
  localparam int unsigned ErrArmRefused = 4;
  localparam int unsigned ErrAbortIgnored = 5;
  localparam int unsigned ErrFifoEmpty = 6;
  localparam int unsigned ErrRingError = 7;

  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqOccDone = 1;
  localparam int unsigned IrqError = 2;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegBuild,
    RegCtrl,
    RegStatus,
    RegAbort,
    RegErr,
    RegIrqStatus,
    RegIrqEnable,
    RegRetries,
    RegDeadline,
    RegHypCount,
    RegMode,
    RegRingBase,
    RegRingSize,
    RegRingRd,
    RegRingWr,
    RegSize,
    RegRnti,
    RegCand,
    RegRecord
  } reg_e;

  // working set and control state
  ff_set_t working_q;
  ff_set_t shadow_q;
  logic armed_q;
  logic quiesce_q;
  logic [HypCountWidth-1:0] hyp_count_q;
  logic [NumErr-1:0] err_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  ff_occ_ref_t abort_q;

  // ring registers, constant in a build without the ring
  logic [AxiAddrWidth-1:RecordBytesLog] ring_base_q;
  logic [RingLogSizeWidth-1:0] ring_log_size_q;
  logic [RingPtrWidth-1:0] ring_rd_q;

  // access phase tracking
  logic [31:0] rdata_q;
  logic window_wait_q;
  logic ready_q;

  // address decode
  logic [11:0] addr;
  reg_e reg_sel;
  logic [CandIdxWidth-1:0] cand_idx;
  logic [SizeIdxWidth-1:0] size_idx;
  logic [RntiIdxWidth-1:0] rnti_idx;

  logic unused_pprot;

  assign unused_pprot = ^apb_req_i.pprot;
  assign addr = apb_req_i.paddr;
  assign cand_idx = addr[2+:CandIdxWidth];
  assign size_idx = addr[2+:SizeIdxWidth];
  assign rnti_idx = addr[2+:RntiIdxWidth];

  always_comb begin
    reg_sel = RegNone;
    if (addr[1:0] == 2'b00) begin
      unique casez (addr)
        AddrId:             reg_sel = RegId;
        AddrBuild:          reg_sel = RegBuild;
        AddrCtrl:           reg_sel = RegCtrl;
        AddrStatus:         reg_sel = RegStatus;
        AddrAbort:          reg_sel = RegAbort;
        AddrErr:            reg_sel = RegErr;
        AddrIrqStatus:      reg_sel = RegIrqStatus;
        AddrIrqEnable:      reg_sel = RegIrqEnable;
        AddrRetries:        reg_sel = RegRetries;
        AddrDeadline:       reg_sel = RegDeadline;
        AddrHypCount:       reg_sel = RegHypCount;
        AddrMode:           reg_sel = RegMode;
        AddrRingBase:       reg_sel = HasRing ? RegRingBase : RegNone;
        AddrRingSize:       reg_sel = HasRing ? RegRingSize : RegNone;
        AddrRingRd:         reg_sel = HasRing ? RegRingRd : RegNone;
        AddrRingWr:         reg_sel = HasRing ? RegRingWr : RegNone;
        12'b0000_0100_????: reg_sel = RegSize;
        12'b0000_011?_????: reg_sel = RegRnti;
        12'b0001_????_????: reg_sel = RegCand;
        12'b0010_000?_????: reg_sel = HasFifo ? RegRecord : RegNone;
        default:            reg_sel = RegNone;
      endcase
    end
  end

  // read data, captured in the setup phase
  logic [31:0] status_word;
  logic [31:0] build_word;
  logic [31:0] read_word;
  logic [ 5:0] fifo_level;

  assign build_word = {
    4'd0,
    4'(Cfg.ring_outstanding),
    8'(Cfg.rob_depth),
    8'(Cfg.fifo_records),
    5'd0,
    HasRing,
    2'(Cfg.num_cores)
  };

  assign fifo_level = HasFifo ? fifo_level_i : '0;

  assign status_word = {
    next_stream_occasion_i,
    2'd0,
    fifo_level,
    last_occasion_i,
    bank_state_i[1],
    bank_state_i[0],
    1'b0,
    quiesce_q & drained_i,
    running_i,
    armed_q
  };

  always_comb begin
    read_word = '0;
    unique case (reg_sel)
      RegId:        read_word = IdValue;
      RegBuild:     read_word = build_word;
      RegCtrl:      read_word = {30'd0, quiesce_q, armed_q};
      RegStatus:    read_word = status_word;
      RegErr:       read_word = 32'(err_q);
      RegIrqStatus: read_word = 32'(irq_status_q);
      RegIrqEnable: read_word = 32'(irq_enable_q);
      RegRetries:   read_word = 32'(working_q.retries);
      RegDeadline:  read_word = 32'(working_q.deadline);
      RegHypCount:  read_word = 32'(hyp_count_q);
      RegMode: begin
        read_word[0] = working_q.mode;
        read_word[31-:PmWidth] = working_q.list_stop;
      end
      RegRingBase:  read_word = {ring_base_q, RecordBytesLog'(0)};
      RegRingSize:  read_word = 32'(ring_log_size_q);
      RegRingRd:    read_word = 32'(ring_rd_q);
      RegRingWr:    read_word = 32'(ring_status_i.wr_ptr);
      RegSize: begin
        read_word[31] = working_q.size[size_idx].valid;
        read_word[AWidth-1:0] = working_q.size[size_idx].a;
      end
      RegRnti: begin
        read_word[31] = working_q.rnti[rnti_idx].enable;
        read_word[RntiWidth-1:0] = working_q.rnti[rnti_idx].rnti;
      end
      RegCand: begin
        read_word[LevelWidth-1:0] = working_q.cand[cand_idx].level;
        read_word[8+:CceWidth] = working_q.cand[cand_idx].start_cce;
        read_word[16+:NumSizes] = working_q.cand[cand_idx].size_mask;
      end
      default:      read_word = '0;
    endcase
  end

  // access phase
  logic setup_phase;
  logic access;
  logic write_access;
  logic read_access;
  logic window_read;
  logic write_ok;
  logic write_error;
  logic read_error;
  logic working_reg;
  logic arm_request;
  logic arm_refused;
  logic [LevelWidth-1:0] pwdata_level;
  logic [AWidth-1:0] pwdata_a;
  logic any_rnti_enabled;
  logic [RingLogSizeWidth-1:0] pwdata_log_size;
  logic [RingPtrWidth-1:0] pwdata_ring_ptr;
  logic [RingPtrWidth-1:0] ring_unread;
  logic [RingPtrWidth-1:0] ring_rd_advance;
  logic ring_movable;

  assign setup_phase = apb_req_i.psel & ~apb_req_i.penable;
  assign access = apb_req_i.psel & apb_req_i.penable;
  assign write_access = access & ready_q & apb_req_i.pwrite;
  assign read_access = access & ~apb_req_i.pwrite;
  assign window_read = read_access & (reg_sel == RegRecord);

  assign working_reg = reg_sel inside {RegRetries, RegDeadline, RegMode, RegSize, RegRnti, RegCand};
  assign pwdata_level = apb_req_i.pwdata[LevelWidth-1:0];
  assign pwdata_a = apb_req_i.pwdata[AWidth-1:0];
  assign pwdata_log_size = apb_req_i.pwdata[RingLogSizeWidth-1:0];
  assign pwdata_ring_ptr = apb_req_i.pwdata[RingPtrWidth-1:0];

  // ring pointer checks, modulo the pointer width
  assign ring_unread = ring_status_i.wr_ptr - ring_rd_q;
  assign ring_rd_advance = pwdata_ring_ptr - ring_rd_q;

  // the ring may also move while RING_ERROR holds staged records back, once every burst has been
  // answered, so that a range that keeps failing can be left without a reset
  assign ring_movable = (ring_status_i.empty | (err_q[ErrRingError] & ring_status_i.bursts_idle))
      & (ring_status_i.wr_ptr == ring_rd_q);

  always_comb begin
    any_rnti_enabled = 1'b0;
    for (int r = 0; r < NumRnti; r++) begin
      any_rnti_enabled |= working_q.rnti[r].enable;
    end
  end

  assign arm_request = write_access & (reg_sel == RegCtrl) & apb_req_i.pwdata[0]
                       & (apb_req_i.pstrb == 4'hF);
  assign arm_refused = arm_request & (armed_q | (hyp_count_q > HypCountWidth'(MaxHyp))
                                      | ~any_rnti_enabled);

  always_comb begin
    write_error = 1'b0;
    if (apb_req_i.pstrb != 4'hF) begin
      write_error = 1'b1;
    end else begin
      unique case (reg_sel)
        RegNone, RegId, RegBuild, RegStatus, RegHypCount, RegRingWr, RegRecord: write_error = 1'b1;
        RegCtrl: write_error = arm_refused;
        RegRetries: write_error = armed_q | (apb_req_i.pwdata[3:0] > 4'(MaxRetries));
        RegSize:
        write_error = armed_q | (apb_req_i.pwdata[31] &
                                 ((pwdata_a < AWidth'(AMin)) | (pwdata_a > AWidth'(AMax))));
        RegDeadline, RegMode, RegRnti, RegCand: write_error = armed_q;
        RegRingBase: write_error = ~ring_movable;
        RegRingSize:
        write_error = ~ring_movable | (pwdata_log_size < RingLogSizeWidth'(RingLogSizeMin))
                      | (pwdata_log_size > RingLogSizeWidth'(RingLogSizeMax));
        RegRingRd: write_error = ring_rd_advance > ring_unread;
        default: write_error = 1'b0;
      endcase
    end
  end

  assign read_error = reg_sel == RegNone;
  assign write_ok   = write_access & ~write_error;

  // window read: one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_wait_q <= 1'b0;
    end else begin
      window_wait_q <= window_read & ~window_wait_q;
    end
  end

  assign win_req_o.valid = window_read & ~window_wait_q;
  assign win_req_o.word  = addr[4:2];

  // low in reset and high from the first edge after it, to keep the reset net off PREADY. Only a
  // transfer whose setup phase overlaps reset sees it low, as one wait state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  always_comb begin
    apb_rsp_o.pready  = ready_q & access & (~window_read | window_wait_q);
    apb_rsp_o.pslverr = 1'b0;
    apb_rsp_o.prdata  = '0;
    if (apb_rsp_o.pready) begin
      if (apb_req_i.pwrite) begin
        apb_rsp_o.pslverr = write_error;
      end else if (window_read) begin
        apb_rsp_o.pslverr = win_rsp_i.empty;
        apb_rsp_o.prdata  = win_rsp_i.empty ? '0 : win_rsp_i.data;
      end else begin
        apb_rsp_o.pslverr = read_error;
        apb_rsp_o.prdata  = read_error ? '0 : rdata_q;
      end
    end
  end

  // a setup phase in reset is read again in the wait state after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (setup_phase | (access & ~ready_q)) begin
      rdata_q <= read_word;
    end
  end

  // hypothesis count, kept up to date on every candidate write
  function automatic logic [2:0] mask_count(logic [NumSizes-1:0] mask);
    mask_count = '0;
    for (int z = 0; z < NumSizes; z++) begin
      mask_count += 3'(mask[z]);
    end
  endfunction

  logic cand_write;
  logic [NumSizes-1:0] new_mask;
  logic [NumSizes-1:0] old_mask;

  assign cand_write = write_ok & (reg_sel == RegCand);
  assign new_mask   = apb_req_i.pwdata[16+:NumSizes];
  assign old_mask   = working_q.cand[cand_idx].size_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hyp_count_q <= '0;
    end else if (cand_write) begin
      hyp_count_q <= hyp_count_q + HypCountWidth'(mask_count(new_mask)) -
          HypCountWidth'(mask_count(old_mask));
    end
  end

  // working set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= '0;
      working_q.deadline <= '1;
      working_q.list_stop <= ListStopReset;
    end else if (write_ok && working_reg) begin
      unique case (reg_sel)
        RegRetries: working_q.retries <= apb_req_i.pwdata[RetryWidth-1:0];
        RegDeadline: working_q.deadline <= apb_req_i.pwdata[CycleWidth-1:0];
        RegMode: begin
          working_q.mode <= mode_e'(apb_req_i.pwdata[0]);
          working_q.list_stop <= apb_req_i.pwdata[31-:PmWidth];
        end
        RegSize: begin
          working_q.size[size_idx].valid <= apb_req_i.pwdata[31];
          working_q.size[size_idx].a <= pwdata_a;
        end
        RegRnti: begin
          working_q.rnti[rnti_idx].enable <= apb_req_i.pwdata[31];
          working_q.rnti[rnti_idx].rnti   <= apb_req_i.pwdata[RntiWidth-1:0];
        end
        RegCand: begin
          working_q.cand[cand_idx].level <= pwdata_level;
          working_q.cand[cand_idx].start_cce <= apb_req_i.pwdata[8+:CceWidth];
          working_q.cand[cand_idx].size_mask <= new_mask;
        end
        default: ;
      endcase
    end
  end

  // shadow set, latched at occasion start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (occ_start_i) begin
      shadow_q <= working_q;
    end
  end

  // arm and quiesce
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      quiesce_q <= 1'b0;
    end else begin
      if (occ_start_i) begin
        armed_q <= 1'b0;
      end else if (arm_request && !arm_refused) begin
        armed_q <= 1'b1;
      end
      if (write_ok && reg_sel == RegCtrl) begin
        quiesce_q <= apb_req_i.pwdata[1];
      end
    end
  end

  // abort, accepted against the occasion running in the access cycle
  logic abort_write;
  logic abort_accept;

  assign abort_write = write_ok & (reg_sel == RegAbort);
  assign abort_accept = abort_write & abortable_i.valid
                        & (abortable_i.occasion == apb_req_i.pwdata[OccWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q.valid <= abort_accept;
      if (abort_accept) begin
        abort_q.occasion <= apb_req_i.pwdata[OccWidth-1:0];
      end
    end
  end

  // ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_log_size_q <= RingLogSizeWidth'(RingLogSizeMin);
      ring_rd_q <= '0;
    end else if (write_ok) begin
      unique case (reg_sel)
        RegRingBase: ring_base_q <= apb_req_i.pwdata[AxiAddrWidth-1:RecordBytesLog];
        RegRingSize: ring_log_size_q <= pwdata_log_size;
        RegRingRd: ring_rd_q <= pwdata_ring_ptr;
        default: ;
      endcase
    end
  end

  // error and interrupt status
  logic [NumErr-1:0] err_event;
  logic [NumErr-1:0] err_clear;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_enable_next;

  assign err_event[ErrStreamPartial+:4] = stream_err_i;
  assign err_event[ErrArmRefused] = arm_refused;
  assign err_event[ErrAbortIgnored] = abort_write & ~abort_accept;
  assign err_event[ErrFifoEmpty] = window_wait_q & win_rsp_i.valid & win_rsp_i.empty;
  assign err_event[ErrRingError] = HasRing & ring_status_i.error;
  assign err_clear = (write_ok && reg_sel == RegErr) ? apb_req_i.pwdata[NumErr-1:0] : '0;

  assign irq_event[IrqRecord] = record_event_i;
  assign irq_event[IrqOccDone] = occ_done_event_i;
  assign irq_event[IrqError] = |err_event;
  assign irq_clear = (write_ok && reg_sel == RegIrqStatus) ? apb_req_i.pwdata[NumIrq-1:0] : '0;
  assign irq_enable_next = (write_ok && reg_sel == RegIrqEnable) ? apb_req_i.pwdata[NumIrq-1:0]
                                                                 : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_event;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign armed_o = armed_q;
  assign quiesce_o = quiesce_q;
  assign shadow_o = shadow_q;
  assign irq_o = irq_q;
  assign abort_o = abort_q;

  assign ring_cfg_o = '{
          base: ring_base_q,
          log_size: ring_log_size_q,
          rd_ptr: ring_rd_q,
          halt: err_q[ErrRingError]
      };

`ifndef SYNTHESIS
  // the reset is in each antecedent because disable iff sees the reset after its release edge
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni & win_req_o.valid |=> win_rsp_i.valid)
  else $error("window read without a response");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_rsp_i.valid |-> window_wait_q)
  else $error("window response without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rst_ni & access & ~apb_rsp_o.pready |=> access & apb_rsp_o.pready)
  else $error("more than one wait state");
  a_wait_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access & ~apb_rsp_o.pready |-> window_read | ~ready_q)
  else $error("wait state outside the window and the first cycle after reset");
  a_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |=> ready_q)
  else $error("PREADY flop low after the first edge out of reset");

  // working set frozen while armed
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q & ~occ_start_i |=> $stable(
      working_q
  ))
  else $error("working set changed while armed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_start_i |-> armed_q)
  else $error("occasion start without an armed set");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hyp_count_q <= HypCountWidth'(NumCand * NumSizes))
  else $error("hypothesis count out of range");

  // interrupt and abort
  logic irq_pending;
  logic abort_named;

  assign irq_pending = |(irq_status_q & irq_enable_q);
  assign abort_named = abort_write & abortable_i.valid;

  a_irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |=> irq_o == $past(irq_pending))
  else $error("interrupt does not follow the enabled status");
  a_abort_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o.valid |-> $past(abort_named))
  else $error("abort of an occasion that was not running");
  a_abort_occasion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_o.valid |-> abort_o.occasion == $past(
      abortable_i.occasion
  ))
  else $error("abort names another occasion");

  // ring registers
  logic [AxiAddrWidth-RecordBytesLog+RingLogSizeWidth-1:0] ring_place;

  assign ring_place = {ring_base_q, ring_log_size_q};

  a_ring_size_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ring_log_size_q) inside {[RingLogSizeMin : RingLogSizeMax]})
  else $error("ring size out of range");
  a_ring_moved_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni & !ring_movable |=> ring_place == $past(
      ring_place
  ))
  else $error("ring moved while records or bursts were in flight");
`endif

endmodule
