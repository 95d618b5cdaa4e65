module akm_csr
  import akm_pkg::*;
#(
    parameter int N      = 8,
    parameter int M      = 8,
    parameter int K      = 8,
    parameter int Scheme = 0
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
    output logic              irq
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

  // values and fields
  localparam logic [DataWidth-1:0] IdValue = 32'h414B_4D01;
  localparam logic [DataWidth-1:0] BuildValue = DataWidth'({2'(Scheme), 4'(K), 4'(M), 4'(N)});
  localparam int CtrlEnableBit = 0;
  localparam int CtrlIterationsLsb = 4;
  localparam logic CtrlEnableReset = 1'b1;
  localparam logic [IterationWidth-1:0] CtrlIterationsReset = 2'd3;
  localparam logic [VoqLimitWidth-1:0] VoqLimitReset = 10'd128;
  localparam int IrqEventBit = 0;

  localparam int IndirectTimeout = 8;
  localparam int WaitCountWidth = $clog2(IndirectTimeout + 1);
  localparam int DrainBoundaries = 2;
  localparam int DrainCountWidth = $clog2(DrainBoundaries + 1);

  typedef enum logic [1:0] {
    StateIdle,
    StateWait,
    StateDone
  } state_e;

  state_e                       state;
  logic   [ WaitCountWidth-1:0] wait_count;
  logic   [      DataWidth-1:0] read_data;
  logic   [      DataWidth-1:0] response_data;
  logic                         response_error;
  logic                         address_mapped;
  logic                         address_indirect;
  logic                         write_done;

  logic   [ SlotCycleWidth-1:0] slot_cycle;
  logic   [      SlotWidth-1:0] slot_number;
  logic                         slot_last;

  // registers
  logic                         ctrl_enable;
  logic   [ IterationWidth-1:0] ctrl_iterations;
  logic                         ctrl_enable_next;
  logic   [ IterationWidth-1:0] ctrl_iterations_next;
  logic                         sched_enable;
  logic   [ IterationWidth-1:0] sched_iterations;
  logic   [  VoqLimitWidth-1:0] voq_limit;
  logic   [   IndAddrWidth-1:0] ind_addr;
  logic                         irq_status;
  logic                         irq_enable;
  logic   [DrainCountWidth-1:0] disabled_boundaries;
  logic                         drained;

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
      AddrIrqStatus: read_data[IrqEventBit] = irq_status;
      AddrIrqEnable: read_data[IrqEventBit] = irq_enable;
      default: address_mapped = 1'b0;
    endcase
  end

  assign address_indirect = (paddr == AddrIndData);

  // transfer sequencing
  always_ff @(posedge clk) begin
    if (rst) begin
      state              <= StateIdle;
      wait_count         <= '0;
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
            wait_count         <= '0;
            state              <= StateWait;
          end else if (psel) begin
            response_data  <= (pwrite || !address_mapped) ? '0 : read_data;
            response_error <= !address_mapped;
            state          <= StateDone;
          end
        end
        StateWait: begin
          wait_count <= wait_count + 1'b1;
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

  assign pready = (state == StateDone);
  assign prdata = response_data;
  assign pslverr = (state == StateDone) && response_error;

  assign write_done = (state == StateDone) && psel && penable && pwrite && !response_error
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
      ctrl_enable     <= CtrlEnableReset;
      ctrl_iterations <= CtrlIterationsReset;
      voq_limit       <= VoqLimitReset;
      ind_addr        <= '0;
      irq_enable      <= 1'b0;
    end else begin
      ctrl_enable     <= ctrl_enable_next;
      ctrl_iterations <= ctrl_iterations_next;
      if (write_done && paddr == AddrVoqLimit) voq_limit <= pwdata[VoqLimitWidth-1:0];
      if (write_done && paddr == AddrIndAddr) ind_addr <= pwdata[IndAddrWidth-1:0];
      if (write_done && paddr == AddrIrqEnable) irq_enable <= pwdata[IrqEventBit];
    end
  end

  // a new event wins over a clearing write in the same cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      irq_status <= 1'b0;
      irq        <= 1'b0;
    end else begin
      if (event_logged) begin
        irq_status <= 1'b1;
      end else if (write_done && paddr == AddrIrqStatus && pwdata[IrqEventBit]) begin
        irq_status <= 1'b0;
      end
      irq <= irq_status && irq_enable;
    end
  end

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
    control.ctrl                      = '0;
    control.ctrl.sched_enable         = sched_enable;
    control.ctrl.iterations_minus_one = sched_iterations;
    control.ctrl.voq_limit            = voq_limit;
  end

  logic unused_inputs;
  assign unused_inputs = ^{pstrb, pprot, slot_cycle, slot_number};

endmodule
