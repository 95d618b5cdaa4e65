module akm_voq_manager_formal
  import akm_pkg::*;
#(
    parameter  int Modules         = 2,
    parameter  int Ports           = 2,
    parameter  int Links           = 2,
    parameter  int Scheme          = 0,
    localparam int Queues          = Modules * Ports,
    localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int BufferRowWidth  = $clog2(ImCellCapacity / 2),
    localparam int CountWidth      = $clog2(ImCellCapacity + 1) + 1
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic        [       Ports-1:0]               admit_valid,
    input logic        [       Ports-1:0][VoqWidth-1:0] admit_voq,
    input logic        [BufferRowWidth:0]               free_rows_min,
    input grant_t      [       Links-1:0]               grant_message,
    input credit_msg_t [      Queues-1:0]               credit_message,
    input ctrl_t                                        ctrl,
    input logic                                         req_valid,
    input logic                                         req_write,
    input logic        [IndAddrWidth-1:0]               req_addr,
    input logic        [IndDataWidth-1:0]               req_wdata
);

  akm_admit_if #(.Queues(Queues)) admit[Ports] ();
  akm_buf_status_if #(.RowWidth(BufferRowWidth)) buffer_status ();
  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_sched_if sched[Links] ();
  akm_buf_rd_if #(
      .QueueWidth(VoqWidth),
      .TagWidth  (1)
  ) dispatch[Links] ();
  akm_notice_if #(.Links(Links)) notices[Modules] ();
  akm_credit_if credits[Modules*Ports] ();
  akm_ctrl_if control ();
  akm_event_if events ();
  akm_reg_if manager_regs ();
  akm_reg_if matcher_regs ();

  logic [Queues-1:0] blocked;
  logic [Links-1:0] dispatch_request;
  logic [Links-1:0][VoqWidth-1:0] dispatch_queue;

  for (genvar port = 0; port < Ports; port++) begin : g_admit
    assign admit[port].valid = admit_valid[port];
    assign admit[port].voq   = admit_voq[port];
  end

  assign blocked = admit[0].blocked;

  for (genvar link = 0; link < Links; link++) begin : g_link
    assign sched[link].grant      = grant_message[link];
    assign dispatch[link].grant   = dispatch[link].request;
    assign dispatch_request[link] = dispatch[link].request;
    assign dispatch_queue[link]   = dispatch[link].queue;
  end

  // credit bus of egress port j*Ports+h feeds VOQ h*Modules+j
  for (genvar j = 0; j < Modules; j++) begin : g_credit_module
    for (genvar h = 0; h < Ports; h++) begin : g_credit_port
      assign credits[j*Ports+h].message = credit_message[h*Modules+j];
    end
  end

  assign buffer_status.free_rows_min = free_rows_min;
  assign control.ctrl                = ctrl;
  assign manager_regs.req_valid      = req_valid;
  assign manager_regs.req_write      = req_write;
  assign manager_regs.req_addr       = req_addr;
  assign manager_regs.req_wdata      = req_wdata;
  assign matcher_regs.req_valid      = req_valid;
  assign matcher_regs.req_write      = req_write;
  assign matcher_regs.req_addr       = req_addr;
  assign matcher_regs.req_wdata      = req_wdata;

  akm_voq_manager #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .module_index ('0),
      .location     ('0),
      .admit        (admit),
      .buffer_status(buffer_status),
      .match        (match),
      .sched        (sched),
      .dispatch     (dispatch),
      .notices      (notices),
      .credits      (credits),
      .control      (control),
      .events       (events),
      .regs         (manager_regs)
  );

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) matcher (
      .clk         (clk),
      .rst         (rst),
      .module_index('0),
      .match       (match),
      .control     (control),
      .regs        (matcher_regs)
  );

  // start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Ingress admits only into a VOQ of the module that is not blocked, one cell per port and
  // cycle. Grants, credit messages, control and register requests are free.
  always_comb begin
    if (!reset_seen) assume (rst);
    for (int port = 0; port < Ports; port++) begin
      if (admit_valid[port]) begin
        assume (int'(admit_voq[port]) < Queues);
        assume (!blocked[QueueIndexWidth'(admit_voq[port])]);
      end
    end
  end

  // cells admitted and not yet read, per VOQ
  logic [Queues-1:0][CountWidth-1:0] cells;
  logic [Queues-1:0][CountWidth-1:0] admitted_now;
  logic [Queues-1:0] read_now;

  always_comb begin
    admitted_now = '0;
    read_now     = '0;
    for (int v = 0; v < Queues; v++) begin
      for (int port = 0; port < Ports; port++) begin
        if (admit_valid[port] && int'(admit_voq[port]) == v) admitted_now[v] += 1'b1;
      end
      for (int link = 0; link < Links; link++) begin
        if (dispatch_request[link] && int'(dispatch_queue[link]) == v) read_now[v] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) cells <= '0;
    else
      for (int v = 0; v < Queues; v++) begin
        cells[v] <= cells[v] + admitted_now[v] - CountWidth'(read_now[v]);
      end
  end

  // no VOQ is read beyond its cells, at most one read per cycle
  always_comb begin
    if (reset_seen && !rst) begin
      assert ($countones(dispatch_request) <= 1);
      for (int link = 0; link < Links; link++) begin
        if (dispatch_request[link]) begin
          assert (int'(dispatch_queue[link]) < Queues);
          assert (cells[QueueIndexWidth'(dispatch_queue[link])] != '0);
        end
      end
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      cover (dispatch_request[1] && cells[QueueIndexWidth'(dispatch_queue[1])] == 1);
      if (Scheme == int'(SchemeCrrdOg)) cover (dut.open_now != '0);
    end
  end

endmodule
