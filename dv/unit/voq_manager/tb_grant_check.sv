module tb_grant_check
  import akm_pkg::*;
#(
    parameter int Scheme = 0
);

  localparam int Modules = 8;
  localparam int Ports = 8;
  localparam int Links = 8;
  localparam int Queues = Modules * Ports;
  localparam int Slots = 40;
  localparam int ReasonLsb = 6;
  localparam int ReasonParity = 0;
  localparam int ReasonRegular = 1;
  localparam int ReasonOpen = 2;
  localparam logic [SlotCycleWidth-1:0] CaptureCycle = SlotCycleWidth'(GrantCycle);
  localparam logic [SlotCycleWidth-1:0] CheckCycle = SlotCycleWidth'(GrantCycle + 1);
  localparam logic [SlotCycleWidth-1:0] LastCycle = SlotCycleWidth'(LastSlotCycle);

  logic clk;
  logic rst;
  logic [SlotCycleWidth-1:0] slot_cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [Links-1:0] match_valid;
  logic [Links-1:0][VoqWidth-1:0] match_voq;
  logic [Links-1:0] grant_ok;
  logic [Links-1:0][VoqWidth-1:0] grant_voq;
  request_t [Links-1:0] request_message;
  grant_t [Links-1:0] grant_message;
  accept_t [Links-1:0] accept_message;
  logic [Links-1:0] dispatch_request;
  logic [Links-1:0][VoqWidth-1:0] dispatch_queue;
  logic [Modules-1:0][Links-1:0] notice_valid;
  logic [Modules-1:0][Links-1:0][PortWidth-1:0] notice_port;
  logic [Modules-1:0] notice_parity;
  logic [Queues-1:0] voq_lost;
  logic [Queues-1:0] voq_regular;
  logic [Queues-1:0] voq_open;
  logic [Queues-1:0] voq_drop;
  logic [Queues-1:0] voq_dispatched;
  logic [Links-1:0] grant_error;
  logic [Links-1:0][EventDetailWidth-1:0] grant_error_detail;

  akm_voq_phase2 #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .slot_cycle        (slot_cycle),
      .match_valid       (match_valid),
      .match_voq         (match_voq),
      .grant_ok          (grant_ok),
      .grant_voq         (grant_voq),
      .cells_one         ('1),
      .cells_two         ('1),
      .credits_one       ('1),
      .credits_two       ('1),
      .voq_frozen        ('0),
      .request_message   (request_message),
      .grant_message     (grant_message),
      .accept_message    (accept_message),
      .dispatch_request  (dispatch_request),
      .dispatch_queue    (dispatch_queue),
      .notice_valid      (notice_valid),
      .notice_port       (notice_port),
      .notice_parity     (notice_parity),
      .voq_lost          (voq_lost),
      .voq_regular       (voq_regular),
      .voq_open          (voq_open),
      .voq_drop          (voq_drop),
      .voq_dispatched    (voq_dispatched),
      .grant_error       (grant_error),
      .grant_error_detail(grant_error_detail)
  );

  // slot timer
  always_ff @(posedge clk) begin
    if (rst) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // expected outcome of each grant
  typedef struct {
    bit requested;
    int request_module;
    grant_t message;
  } link_case_t;

  link_case_t cases[Links];
  int errors;
  int checked;
  int raised;
  int reasons_seen[3];

  function automatic int expected_reason(link_case_t item);
    bit parity_good;
    parity_good = ((^{item.message.valid, item.message.open, item.message.module_index})
        == item.message.parity);
    if (!parity_good) return ReasonParity;
    if (!item.message.valid) return -1;
    if (!item.message.open) begin
      if (item.requested && item.request_module == int'(item.message.module_index)) return -1;
      return ReasonRegular;
    end
    if (Scheme == int'(SchemeCrrdOg) && item.requested) return -1;
    return ReasonOpen;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  task automatic draw_cases();
    for (int r = 0; r < Links; r++) begin
      int pick;
      cases[r].requested = ($urandom_range(1) == 1);
      cases[r].request_module = int'($urandom_range(Modules - 1));
      cases[r].message.valid = ($urandom_range(3) != 0);
      cases[r].message.open = ($urandom_range(2) == 0);
      pick = int'($urandom_range(2));
      cases[r].message.module_index = (pick == 0 && cases[r].requested)
          ? ModuleWidth'(cases[r].request_module) : ModuleWidth'($urandom_range(Modules - 1));
      cases[r].message.parity = ^{cases[r].message.valid, cases[r].message.open,
                                  cases[r].message.module_index};
      if ($urandom_range(3) == 0) cases[r].message.parity = !cases[r].message.parity;
    end
  endtask

  task automatic wait_cycle(logic [SlotCycleWidth-1:0] target);
    do @(negedge clk); while (slot_cycle != target);
  endtask

  // the VOQ of link r's request is v = h*k + j with j the requested module
  task automatic run_slot();
    draw_cases();
    wait_cycle(LastCycle);
    for (int r = 0; r < Links; r++) begin
      match_valid[r] = cases[r].requested;
      match_voq[r]   = VoqWidth'(r * Modules + cases[r].request_module);
    end
    @(negedge clk);
    match_valid = '0;
    wait_cycle(CaptureCycle);
    for (int r = 0; r < Links; r++) grant_message[r] = cases[r].message;
    @(negedge clk);
    grant_message = '0;
    if (slot_cycle != CheckCycle) fail("slot timer out of step");
    for (int r = 0; r < Links; r++) begin
      int reason;
      logic [EventDetailWidth-1:0] detail;
      reason = expected_reason(cases[r]);
      detail = '0;
      detail[5:0] = {
        cases[r].message.valid,
        cases[r].message.open,
        cases[r].message.module_index,
        cases[r].message.parity
      };
      detail[ReasonLsb+:2] = 2'(reason);
      checked++;
      if (grant_error[r] !== (reason >= 0)) begin
        fail($sformatf(
             "link %0d grant %b: error %b, expected %b",
             r,
             cases[r].message,
             grant_error[r],
             reason >= 0
             ));
      end else if (reason >= 0) begin
        raised++;
        reasons_seen[reason]++;
        if (grant_error_detail[r] !== detail) begin
          fail($sformatf(
               "link %0d grant %b: detail %h, expected %h (reason %0d)",
               r,
               cases[r].message,
               grant_error_detail[r],
               detail,
               reason
               ));
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    checked = 0;
    raised = 0;
    reasons_seen = '{default: 0};
    match_valid = '0;
    match_voq = '0;
    grant_message = '0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    for (int slot = 0; slot < Slots; slot++) run_slot();
    $display("tb: %0d grants checked, %0d errors raised (%0d parity, %0d regular, %0d open)",
             checked, raised, reasons_seen[ReasonParity], reasons_seen[ReasonRegular],
             reasons_seen[ReasonOpen]);
    if (reasons_seen[ReasonParity] == 0 || reasons_seen[ReasonRegular] == 0 ||
        reasons_seen[ReasonOpen] == 0) begin
      fail("not every reason was raised");
    end
    if (errors == 0) $display("TEST PASSED: grant_check Scheme=%0d", Scheme);
    else $display("TEST FAILED: grant_check Scheme=%0d, %0d errors", Scheme, errors);
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "tb: watchdog expired");
  end

endmodule
