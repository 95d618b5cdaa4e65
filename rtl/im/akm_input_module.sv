module akm_input_module
  import akm_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int Links = 8,
    parameter int Scheme = 0,
    parameter int BufferCapacity = ImCellCapacity,
    localparam int Queues = Modules * Ports
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync,
    input logic [ModuleWidth-1:0] module_index,

    input  logic [Ports-1:0]                s_axis_tvalid,
    output logic [Ports-1:0]                s_axis_tready,
    input  logic [Ports-1:0][BeatWidth-1:0] s_axis_tdata,
    input  logic [Ports-1:0]                s_axis_tlast,

    akm_link_if.tx      link   [        Links],
    akm_sched_if.im     sched  [        Links],
    akm_notice_if.im    notices[      Modules],
    akm_credit_if.im    credits[Modules*Ports],
    akm_ctrl_if.unit    control,
    akm_event_if.source events,
    akm_reg_if.slave    regs
);

  if (notices[0].Links != Links) begin : g_notice_width_check
    $error("notice ports carry %0d links where the module has %0d", notices[0].Links, Links);
  end

  localparam int BufferRowWidth = $clog2(BufferCapacity / 2);
  localparam int EventSources = Ports + 2;
  localparam int RegSlaves = Ports + 3;

  akm_buf_wr_if #(
      .QueueWidth(VoqWidth),
      .TagWidth  (1)
  ) write_port[Ports] ();

  akm_buf_rd_if #(
      .QueueWidth(VoqWidth),
      .TagWidth  (1)
  ) read_port[Links] ();

  akm_admit_if #(.Queues(Queues)) admit_port[Ports] ();
  akm_buf_status_if #(.RowWidth(BufferRowWidth)) buffer_status ();
  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_event_if unit_events[EventSources] ();
  akm_reg_if unit_regs[RegSlaves] ();
  akm_ctrl_if unit_control ();

  logic                          rst;
  logic [EventLocationWidth-1:0] voq_location;

  assign voq_location = EventLocationWidth'(module_index * MaxPorts);

  akm_reset_stage u_reset_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .rst_sync(rst_sync),
      .rst     (rst)
  );

  // Threshold stage. It loads during reset as well, so it holds the reset
  // values of the register block when the reset is released.
  logic [     VoqLimitWidth-1:0] voq_limit;
  logic [     WatchdogWidth-1:0] watchdog_threshold;
  logic [ResyncTimeoutWidth-1:0] resync_timeout;

  always_ff @(posedge clk) begin
    voq_limit          <= control.ctrl.voq_limit;
    watchdog_threshold <= control.ctrl.watchdog_threshold;
    resync_timeout     <= control.ctrl.resync_timeout;
  end

  always_comb begin
    unit_control.ctrl                    = control.ctrl;
    unit_control.ctrl.voq_limit          = voq_limit;
    unit_control.ctrl.watchdog_threshold = watchdog_threshold;
    unit_control.ctrl.resync_timeout     = resync_timeout;
  end

  // ingress ports
  for (genvar port = 0; port < Ports; port++) begin : g_ingress
    akm_ingress_port #(
        .Modules  (Modules),
        .Ports    (Ports),
        .PortIndex(port)
    ) u_ingress_port (
        .clk          (clk),
        .rst          (rst),
        .module_index (module_index),
        .s_axis_tvalid(s_axis_tvalid[port]),
        .s_axis_tready(s_axis_tready[port]),
        .s_axis_tdata (s_axis_tdata[port]),
        .s_axis_tlast (s_axis_tlast[port]),
        .buffer_write (write_port[port]),
        .admit        (admit_port[port]),
        .events       (unit_events[port]),
        .regs         (unit_regs[port])
    );
  end

  akm_voq_manager #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_voq_manager (
      .clk          (clk),
      .rst          (rst),
      .module_index (module_index),
      .location     (voq_location),
      .admit        (admit_port),
      .buffer_status(buffer_status),
      .match        (match),
      .sched        (sched),
      .dispatch     (read_port),
      .notices      (notices),
      .credits      (credits),
      .control      (unit_control),
      .events       (unit_events[Ports]),
      .regs         (unit_regs[Ports])
  );

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_dispatch_matcher (
      .clk         (clk),
      .rst         (rst),
      .module_index(module_index),
      .match       (match),
      .control     (unit_control),
      .regs        (unit_regs[Ports+1])
  );

  akm_cell_buffer #(
      .Writers          (Ports),
      .Readers          (Links),
      .Queues           (Queues),
      .Capacity         (BufferCapacity),
      .TagWidth         (1),
      .OutputMode       (1'b0),
      .WriterPhaseOffset(0),
      .ReaderPhaseOffset(0),
      .IndSpace         (IndImBuffer)
  ) u_cell_buffer (
      .clk           (clk),
      .rst           (rst),
      .location      (EventLocationWidth'(module_index)),
      .instance_index(module_index),
      .write_port    (write_port),
      .read_port     (read_port),
      .status        (buffer_status),
      .events        (unit_events[Ports+1]),
      .regs          (unit_regs[Ports+2])
  );

  // link registers
  for (genvar link_index = 0; link_index < Links; link_index++) begin : g_link
    link_side_t side_next;

    always_comb begin
      side_next        = '0;
      side_next.valid  = read_port[link_index].valid;
      side_next.first  = read_port[link_index].first;
      side_next.source = module_index;
      side_next.poison = read_port[link_index].bad;
      side_next.parity = link_side_parity(side_next);
      if (!read_port[link_index].valid) side_next = '0;
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        link[link_index].side <= '0;
        link[link_index].data <= '0;
      end else begin
        link[link_index].side <= side_next;
        link[link_index].data <= read_port[link_index].valid ? read_port[link_index].data : '0;
      end
    end
  end

  // the buffer charges no cm and requests no resync
  assign unit_events[Ports+1].charge        = '0;
  assign unit_events[Ports+1].resync_ports  = '0;
  assign unit_events[Ports+1].resync_module = 1'b0;

  akm_event_merge #(
      .Sources(EventSources)
  ) u_event_merge (
      .clk    (clk),
      .rst    (rst),
      .sources(unit_events),
      .merged (events)
  );

  akm_reg_fanout #(
      .Slaves(RegSlaves)
  ) u_reg_fanout (
      .upstream  (regs),
      .downstream(unit_regs)
  );

endmodule
