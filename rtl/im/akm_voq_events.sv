module akm_voq_events
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    parameter  int Links   = 8,
    localparam int Queues  = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [       ModuleWidth-1:0] module_index,
    input logic [EventLocationWidth-1:0] location,

    input logic [SlotWidth-1:0] slot_number,

    input logic [ Links-1:0]                       grant_error,
    input logic [ Links-1:0][EventDetailWidth-1:0] grant_error_detail,
    input logic [Queues-1:0]                       credit_error,
    input logic [Queues-1:0]                       timeout_expired,
    input logic [Queues-1:0]                       starved,

    output logic                       event_found,
    output event_t                     event_next,
    output logic    [DroppedWidth-1:0] event_dropped,
    output charge_t [  MaxModules-1:0] event_charge
);

  localparam int Classes = 4;
  localparam int ClassWidth = 2;
  localparam int LinkIndexWidth = (Links > 1) ? $clog2(Links) : 1;
  localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1;
  localparam int ClassGrant = 0;
  localparam int ClassCredit = 1;
  localparam int ClassTimeout = 2;
  localparam int ClassWatchdog = 3;
  localparam int LinkLostWidth = $clog2(Links + 1);
  localparam int QueueLostWidth = $clog2(Queues + 1);

  logic [EventLocationWidth-1:0]                      watchdog_base;
  logic [           Classes-1:0]                      head_valid;
  logic [           Classes-1:0]                      head_taken;
  logic [           Classes-1:0][      SlotWidth-1:0] head_slot;
  logic [    LinkIndexWidth-1:0]                      grant_index;
  logic [  EventDetailWidth-1:0]                      grant_detail;
  logic [           Classes-1:0][QueueIndexWidth-1:0] queue_index;
  logic [        ClassWidth-1:0]                      class_pointer;
  logic                                               class_valid;
  logic [           Classes-1:0]                      class_pick;
  logic [        ClassWidth-1:0]                      class_index;
  logic [     LinkLostWidth-1:0]                      grant_lost;
  logic [           Classes-1:0][ QueueLostWidth-1:0] queue_lost;

  assign watchdog_base = EventLocationWidth'(module_index * MaxModules * MaxPorts);

  // grant errors per link
  akm_voq_event_class #(
      .Sources    (Links),
      .DetailWidth(EventDetailWidth)
  ) u_grant_class (
      .clk          (clk),
      .rst          (rst),
      .slot_number  (slot_number),
      .detect       (grant_error),
      .detect_detail(grant_error_detail),
      .head_valid   (head_valid[ClassGrant]),
      .head_index   (grant_index),
      .head_detail  (grant_detail),
      .head_slot    (head_slot[ClassGrant]),
      .head_taken   (head_taken[ClassGrant]),
      .lost_count   (grant_lost)
  );

  assign queue_index[ClassGrant] = '0;
  assign queue_lost[ClassGrant]  = '0;

  // credit parity, resync timeout and watchdog per queue
  for (genvar kind = ClassCredit; kind < Classes; kind++) begin : g_queue_class
    logic [Queues-1:0] detect;
    logic              unused_detail;

    if (kind == ClassCredit) begin : g_credit
      assign detect = credit_error;
    end else if (kind == ClassTimeout) begin : g_timeout
      assign detect = timeout_expired;
    end else begin : g_watchdog
      assign detect = starved;
    end

    akm_voq_event_class #(
        .Sources    (Queues),
        .DetailWidth(1)
    ) u_class (
        .clk          (clk),
        .rst          (rst),
        .slot_number  (slot_number),
        .detect       (detect),
        .detect_detail('0),
        .head_valid   (head_valid[kind]),
        .head_index   (queue_index[kind]),
        .head_detail  (unused_detail),
        .head_slot    (head_slot[kind]),
        .head_taken   (head_taken[kind]),
        .lost_count   (queue_lost[kind])
    );
  end

  // one class per cycle, round robin
  akm_rr_arbiter #(
      .Width(Classes)
  ) u_class_arbiter (
      .request    (head_valid),
      .pointer    (class_pointer),
      .grant_valid(class_valid),
      .grant      (class_pick),
      .grant_index(class_index)
  );

  assign head_taken  = class_pick;
  assign event_found = class_valid;

  always_ff @(posedge clk) begin
    if (rst) class_pointer <= '0;
    else if (class_valid) class_pointer <= class_index + ClassWidth'(1);
  end

  // lost events of all classes, and every grant error charged to the cm of its link
  always_comb begin
    event_dropped = DroppedWidth'(grant_lost);
    for (int kind = ClassCredit; kind < Classes; kind++) begin
      event_dropped = event_dropped + DroppedWidth'(queue_lost[kind]);
    end
    event_charge = '0;
    for (int link = 0; link < Links; link++) begin
      event_charge[link].message = ChargeWidth'(grant_error[link]);
    end
  end

  // egress port p = j*Ports + h of queue v = h*Modules + j
  function automatic logic [EventLocationWidth-1:0] port_of_queue(
      input logic [QueueIndexWidth-1:0] queue);
    logic [EventLocationWidth-1:0] port;
    port = '0;
    for (int j = 0; j < Modules; j++) begin
      for (int h = 0; h < Ports; h++) begin
        if (queue == QueueIndexWidth'(h * Modules + j)) port = EventLocationWidth'(j * Ports + h);
      end
    end
    return port;
  endfunction

  always_comb begin
    event_next = '0;
    unique case (class_index)
      ClassWidth'(ClassGrant): begin
        event_next.code     = EvGrantParity;
        event_next.location = location + EventLocationWidth'(grant_index);
        event_next.detail   = grant_detail;
      end
      ClassWidth'(ClassCredit): begin
        event_next.code     = EvCreditParity;
        event_next.location = port_of_queue(queue_index[ClassCredit]);
        event_next.detail   = EventDetailWidth'(module_index);
      end
      ClassWidth'(ClassTimeout): begin
        event_next.code     = EvResyncTimeout;
        event_next.location = port_of_queue(queue_index[ClassTimeout]);
        event_next.detail   = EventDetailWidth'(module_index);
      end
      default: begin
        event_next.code = EvWatchdog;
        event_next.location = watchdog_base + EventLocationWidth'(queue_index[ClassWatchdog]);
        event_next.detail = EventDetailWidth'(queue_index[ClassWatchdog]);
      end
    endcase
    event_next.slot = head_slot[class_index];
    if (!class_valid) event_next = '0;
  end

endmodule
