module akm_csr
  import akm_pkg::*;
#(
    parameter  int N                  = 8,
    parameter  int M                  = 8,
    parameter  int K                  = 8,
    parameter  int Scheme             = 0,
    localparam int LinkThresholdWidth = 16,
    localparam int AutoLimitWidth     = 4
) (
    input logic clk,
    input logic rst,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

           akm_reg_if.master  indirect,
           akm_ctrl_if.master control,
    input  logic              event_logged,
    output logic              irq,

    output logic          [        MaxModules-1:0] software_mask,
    output logic          [        MaxModules-1:0] auto_mask_clear,
    output logic          [LinkThresholdWidth-1:0] link_threshold,
    output logic          [    AutoLimitWidth-1:0] auto_mask_limit,
    output logic                                   resync_request,
    output resync_scope_e                          resync_request_scope,
    output logic          [   FabricPortWidth-1:0] resync_request_index,
    input  logic          [        MaxModules-1:0] auto_mask,
    input  logic          [        MaxModules-1:0] effective_mask,
    input  logic                                   mask_update,
    input  logic          [        MaxModules-1:0] mask_value,
    input  logic                                   resync_update,
    input  resync_scope_e                          resync_scope,
    input  logic          [   FabricPortWidth-1:0] resync_index,
    input  logic                                   cm_masked,
    input  logic                                   threshold_crossed,
    input  logic                                   log_overflowed
);

  localparam int AddrWidth = 16;
  localparam int DataWidth = 32;

  // register addresses
  localparam logic [AddrWidth-1:0] AddrId = 16'h000;
  localparam logic [AddrWidth-1:0] AddrBuild = 16'h004;
  localparam logic [AddrWidth-1:0] AddrCtrl = 16'h008;
  localparam logic [AddrWidth-1:0] AddrStatus = 16'h00C;
  localparam logic [AddrWidth-1:0] AddrVoqLimit = 16'h010;
  localparam logic [AddrWidth-1:0] AddrIndAddr = 16'h020;
  localparam logic [AddrWidth-1:0] AddrIndData = 16'h024;
  localparam logic [AddrWidth-1:0] AddrIrqStatus = 16'h030;
  localparam logic [AddrWidth-1:0] AddrIrqEnable = 16'h034;
  localparam logic [AddrWidth-1:0] AddrCmMask = 16'h080;
  localparam logic [AddrWidth-1:0] AddrCmMaskAuto = 16'h084;
  localparam logic [AddrWidth-1:0] AddrCmMaskEffective = 16'h088;
  localparam logic [AddrWidth-1:0] AddrLinkThreshold = 16'h08C;
  localparam logic [AddrWidth-1:0] AddrAutoMaskLimit = 16'h090;
  localparam logic [AddrWidth-1:0] AddrWatchdogThreshold = 16'h094;
  localparam logic [AddrWidth-1:0] AddrResyncTimeout = 16'h098;
  localparam logic [AddrWidth-1:0] AddrResyncCtrl = 16'h09C;

  // values and fields
  localparam logic [DataWidth-1:0] IdValue = 32'h414B_4D01;
  localparam logic [DataWidth-1:0] BuildValue = DataWidth'({2'(Scheme), 4'(K), 4'(M), 4'(N)});
  localparam int CtrlEnableBit = 0;
  localparam int CtrlIterationsLsb = 4;
  localparam logic CtrlEnableReset = 1'b1;
  localparam logic [IterationWidth-1:0] CtrlIterationsReset = 2'd3;
  localparam logic [VoqLimitWidth-1:0] VoqLimitReset = 10'd128;
  localparam logic [LinkThresholdWidth-1:0] LinkThresholdReset = 16'd16;
  localparam logic [AutoLimitWidth-1:0] AutoMaskLimitReset = 4'd1;
  localparam logic [WatchdogWidth-1:0] WatchdogThresholdReset = 16'd1024;
  localparam logic [ResyncTimeoutWidth-1:0] ResyncTimeoutReset = 8'd16;
  localparam int ResyncIndexLsb = 0;
  localparam int ResyncScopeLsb = 8;
  localparam logic [MaxModules-1:0] BuildMask = MaxModules'((1 << M) - 1);

  // interrupt causes
  localparam int IrqEventBit = 0;
  localparam int IrqCmMaskedBit = 1;
  localparam int IrqThresholdBit = 2;
  localparam int IrqLogOverflowBit = 3;
  localparam int IrqCauses = 4;

  localparam int IndirectTimeout = 8;
  localparam int WaitCountWidth = $clog2(IndirectTimeout + 1);
  localparam int DrainBoundaries = 2;
  localparam int DrainCountWidth = $clog2(DrainBoundaries + 1);

  typedef enum logic [1:0] {
    StateIdle,
    StateWait,
    StateDone
  } state_e;

  state_e                          state;
  logic   [    WaitCountWidth-1:0] wait_count;
  logic   [         DataWidth-1:0] read_data;
  logic   [         DataWidth-1:0] response_data;
  logic                            response_error;
  logic                            address_mapped;
  logic                            address_indirect;
  logic                            write_done;
  logic                            response_ready;

  logic   [    SlotCycleWidth-1:0] slot_cycle;
  logic   [         SlotWidth-1:0] slot_number;
  logic                            slot_last;

  // registers
  logic                            ctrl_enable;
  logic   [    IterationWidth-1:0] ctrl_iterations;
  logic                            ctrl_enable_next;
  logic   [    IterationWidth-1:0] ctrl_iterations_next;
  logic                            sched_enable;
  logic   [    IterationWidth-1:0] sched_iterations;
  logic   [     VoqLimitWidth-1:0] voq_limit;
  logic   [      IndAddrWidth-1:0] ind_addr;
  logic   [         IrqCauses-1:0] irq_status;
  logic   [         IrqCauses-1:0] irq_enable;
  logic   [         IrqCauses-1:0] irq_set;
  logic   [         IrqCauses-1:0] irq_clear;
  logic                            irq_level;
  logic   [     WatchdogWidth-1:0] watchdog_threshold;
  logic   [ResyncTimeoutWidth-1:0] resync_timeout;
  logic   [   DrainCountWidth-1:0] disabled_boundaries;
  logic                            drained;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  // address decode
  always_comb begin
    address_mapped = 1'b1;
    read_data      = '0;
    case (paddr)
      AddrId: read_data = IdValue;
      AddrBuild: read_data = BuildValue;
      AddrCtrl: begin
        read_data[CtrlEnableBit] = ctrl_enable;
        read_data[CtrlIterationsLsb+:IterationWidth] = ctrl_iterations;
      end
      AddrStatus: read_data[0] = drained;
      AddrVoqLimit: read_data[VoqLimitWidth-1:0] = voq_limit;
      AddrIndAddr: read_data[IndAddrWidth-1:0] = ind_addr;
      AddrIndData: read_data = '0;
      AddrIrqStatus: read_data[IrqCauses-1:0] = irq_status;
      AddrIrqEnable: read_data[IrqCauses-1:0] = irq_enable;
      AddrCmMask: read_data[MaxModules-1:0] = software_mask;
      AddrCmMaskAuto: read_data[MaxModules-1:0] = auto_mask;
      AddrCmMaskEffective: read_data[MaxModules-1:0] = effective_mask;
      AddrLinkThreshold: read_data[LinkThresholdWidth-1:0] = link_threshold;
      AddrAutoMaskLimit: read_data[AutoLimitWidth-1:0] = auto_mask_limit;
      AddrWatchdogThreshold: read_data[WatchdogWidth-1:0] = watchdog_threshold;
      AddrResyncTimeout: read_data[ResyncTimeoutWidth-1:0] = resync_timeout;
      AddrResyncCtrl: read_data = '0;
      default: address_mapped = 1'b0;
    endcase
  end

  assign address_indirect = (paddr == AddrIndData);

  // transfer sequencing
  always_ff @(posedge clk) begin
    if (rst) begin
      state              <= StateIdle;
      response_data      <= '0;
      response_error     <= 1'b0;
      indirect.req_valid <= 1'b0;
      indirect.req_write <= 1'b0;
      indirect.req_addr  <= '0;
      indirect.req_wdata <= '0;
    end else begin
      indirect.req_valid <= 1'b0;
      case (state)
        StateIdle: begin
          if (psel && address_indirect) begin
            indirect.req_valid <= 1'b1;
            indirect.req_write <= pwrite;
            indirect.req_addr  <= ind_addr;
            indirect.req_wdata <= pwrite ? pwdata : '0;
            state              <= StateWait;
          end else if (psel) begin
            response_data  <= (pwrite || !address_mapped) ? '0 : read_data;
            response_error <= !address_mapped;
            state          <= StateDone;
          end
        end
        StateWait: begin
          if (indirect.rsp_valid) begin
            response_data  <= indirect.req_write ? '0 : indirect.rsp_rdata;
            response_error <= indirect.rsp_error;
            state          <= StateDone;
          end else if (int'(wait_count) == IndirectTimeout) begin
            response_data  <= '0;
            response_error <= 1'b1;
            state          <= StateDone;
          end
        end
        default: begin
          response_data  <= '0;
          response_error <= 1'b0;
          state          <= StateIdle;
        end
      endcase
    end
  end

  // The wait count is cleared in every other state, so that its update has
  // no branch that leaves it to an unknown default in synthesis.
  always_ff @(posedge clk) begin
    if (rst || state != StateWait) wait_count <= '0;
    else wait_count <= wait_count + 1'b1;
  end

  // The reset reaches this block asynchronously while its flops clear at the
  // next edge, so the completion is also held off by the reset itself.
  assign response_ready = (state == StateDone) && !rst;

  assign pready = response_ready;
  assign prdata = response_data;
  assign pslverr = response_ready && response_error;

  assign write_done = response_ready && psel && penable && pwrite && !response_error
      && !address_indirect;

  // register writes
  always_comb begin
    ctrl_enable_next     = ctrl_enable;
    ctrl_iterations_next = ctrl_iterations;
    if (write_done && paddr == AddrCtrl) begin
      ctrl_enable_next     = pwdata[CtrlEnableBit];
      ctrl_iterations_next = pwdata[CtrlIterationsLsb+:IterationWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_enable        <= CtrlEnableReset;
      ctrl_iterations    <= CtrlIterationsReset;
      voq_limit          <= VoqLimitReset;
      ind_addr           <= '0;
      irq_enable         <= '0;
      software_mask      <= '0;
      link_threshold     <= LinkThresholdReset;
      auto_mask_limit    <= AutoMaskLimitReset;
      watchdog_threshold <= WatchdogThresholdReset;
      resync_timeout     <= ResyncTimeoutReset;
    end else begin
      ctrl_enable     <= ctrl_enable_next;
      ctrl_iterations <= ctrl_iterations_next;
      if (write_done && paddr == AddrVoqLimit) voq_limit <= pwdata[VoqLimitWidth-1:0];
      if (write_done && paddr == AddrIndAddr) ind_addr <= pwdata[IndAddrWidth-1:0];
      if (write_done && paddr == AddrIrqEnable) irq_enable <= pwdata[IrqCauses-1:0];
      if (write_done && paddr == AddrCmMask) software_mask <= pwdata[MaxModules-1:0] & BuildMask;
      if (write_done && paddr == AddrLinkThreshold) begin
        link_threshold <= pwdata[LinkThresholdWidth-1:0];
      end
      if (write_done && paddr == AddrAutoMaskLimit) begin
        auto_mask_limit <= pwdata[AutoLimitWidth-1:0];
      end
      if (write_done && paddr == AddrWatchdogThreshold) begin
        watchdog_threshold <= pwdata[WatchdogWidth-1:0];
      end
      if (write_done && paddr == AddrResyncTimeout) begin
        resync_timeout <= pwdata[ResyncTimeoutWidth-1:0];
      end
    end
  end

  // automatic masks are cleared by writing 1, resyncs start from a write pulse
  always_ff @(posedge clk) begin
    if (rst) begin
      auto_mask_clear      <= '0;
      resync_request       <= 1'b0;
      resync_request_scope <= ResyncPort;
      resync_request_index <= '0;
    end else begin
      auto_mask_clear <= (write_done && paddr == AddrCmMaskAuto) ? pwdata[MaxModules-1:0] : '0;
      resync_request  <= write_done && (paddr == AddrResyncCtrl);
      if (write_done && paddr == AddrResyncCtrl) begin
        resync_request_scope <= resync_scope_e'(pwdata[ResyncScopeLsb+:2]);
        resync_request_index <= pwdata[ResyncIndexLsb+:FabricPortWidth];
      end
    end
  end

  // a new cause wins over a clearing write in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IrqEventBit] = event_logged;
    irq_set[IrqCmMaskedBit] = cm_masked;
    irq_set[IrqThresholdBit] = threshold_crossed;
    irq_set[IrqLogOverflowBit] = log_overflowed;
    irq_clear = (write_done && paddr == AddrIrqStatus) ? pwdata[IrqCauses-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_status <= '0;
      irq_level  <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_level  <= |(irq_status & irq_enable);
    end
  end

  assign irq = irq_level && !rst;

  // enable and iterations reach the units at slot boundaries
  always_ff @(posedge clk) begin
    if (rst) begin
      sched_enable     <= CtrlEnableReset;
      sched_iterations <= CtrlIterationsReset;
    end else if (slot_last) begin
      sched_enable     <= ctrl_enable_next;
      sched_iterations <= ctrl_iterations_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || sched_enable) begin
      disabled_boundaries <= '0;
    end else if (slot_last && !drained) begin
      disabled_boundaries <= disabled_boundaries + 1'b1;
    end
  end

  assign drained = (int'(disabled_boundaries) == DrainBoundaries) && !sched_enable;

  always_comb begin
    control.ctrl = '0;
    control.ctrl.sched_enable = sched_enable;
    control.ctrl.iterations_minus_one = sched_iterations;
    control.ctrl.voq_limit = voq_limit;
    control.ctrl.watchdog_threshold = watchdog_threshold;
    control.ctrl.resync_timeout       = (int'(resync_timeout) < MinResyncTimeout) ?
        ResyncTimeoutWidth'(MinResyncTimeout) : resync_timeout;
    control.ctrl.mask_update = mask_update;
    control.ctrl.mask_value = mask_value;
    control.ctrl.resync_update = resync_update;
    control.ctrl.resync_scope = resync_scope;
    control.ctrl.resync_index = resync_index;
  end

  logic unused_inputs;
  assign unused_inputs = ^{pstrb, pprot, slot_cycle, slot_number};

endmodule
