module akm_csr_checker
  import akm_pkg::*;
#(
    parameter int IndirectTimeout = 8
) (
    input logic clk,
    input logic rst,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    input logic req_valid,
    input logic rsp_valid,

    input ctrl_t       ctrl,
    input logic  [3:0] irq_status,
    input logic  [3:0] irq_enable,
    input logic        irq
);

  default clocking @(posedge clk);
  endclocking

  // nothing is accepted while in reset
  a_ready_low_in_reset :
  assert property (rst && $past(rst) |-> !pready);

  a_irq_low_in_reset :
  assert property (rst && $past(rst) |-> !irq);

  // apb4 protocol
  a_setup_then_access :
  assert property (disable iff (rst) psel && !penable |=> psel && penable);

  a_access_held_until_ready :
  assert property (disable iff (rst) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_ready_only_in_access :
  assert property (disable iff (rst) pready |-> psel && penable);

  a_error_only_with_ready :
  assert property (disable iff (rst) pslverr |-> pready);

  a_read_data_only_with_ready :
  assert property (disable iff (rst) !pready |-> prdata == '0);

  a_transfer_completes :
  assert property (disable iff (rst) psel && !penable |=> ##[0:IndirectTimeout+2] pready);

  // indirect requests are single pulses, one outstanding at a time
  a_request_pulse :
  assert property (disable iff (rst) req_valid |=> !req_valid [* 3]);

  a_response_two_cycles_late :
  assert property (disable iff (rst) rsp_valid |-> $past(req_valid, 2));

  // the units see enable and iterations change only at slot boundaries
  a_control_at_boundary :
  assert property (disable iff (rst) !$stable(
      ctrl.sched_enable
  ) || !$stable(
      ctrl.iterations_minus_one
  ) |-> slot_cycle == '0);

  // the units never see a resync timeout below its minimum
  a_resync_timeout_minimum :
  assert property (disable iff (rst) int'(ctrl.resync_timeout) >= MinResyncTimeout);

  a_mask_pulse :
  assert property (disable iff (rst) ctrl.mask_update |=> !ctrl.mask_update);

  a_irq_level :
  assert property (disable iff (rst) !$past(rst) |-> irq == $past(|(irq_status & irq_enable)));

  c_indirect_error :
  cover property (disable iff (rst) pready && pslverr && paddr == 16'h024);
  c_wait_states :
  cover property (disable iff (rst) psel && penable && !pready);
  c_irq :
  cover property (disable iff (rst) irq);

endmodule

bind akm_csr akm_csr_checker u_csr_checker (
    .clk       (clk),
    .rst       (rst),
    .slot_cycle(slot_cycle),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .req_valid (indirect.req_valid),
    .rsp_valid (indirect.rsp_valid),
    .ctrl      (control.ctrl),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq       (irq)
);
