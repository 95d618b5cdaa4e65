module akm_fabric_harness
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_scoreboard_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int N = 4,
    parameter int M = 4,
    parameter int K = 4,
    parameter int Scheme = 0,
    parameter int ImCapacity = ImCellCapacity,
    parameter bit ScheduleCheck = 1,
    parameter int ResetSyncStages = 4,
    // the schedule model follows the control of the fabric itself, not the testbench's copy
    parameter bit ControlFromFabric = 0,
    parameter string DefaultTest = "",
    parameter longint WatchdogCycles = 1_000_000
) (
    input  logic   rst_n,
    output logic   clk,
    output longint cycle,
    output logic   internal_reset,
    output logic   irq
);

  localparam int P = N * K;

  logic [P-1:0]                s_axis_tvalid;
  logic [P-1:0]                s_axis_tready;
  logic [P-1:0][BeatWidth-1:0] s_axis_tdata;
  logic [P-1:0]                s_axis_tlast;
  logic [P-1:0]                m_axis_tvalid;
  logic [P-1:0]                m_axis_tready;
  logic [P-1:0][BeatWidth-1:0] m_axis_tdata;
  logic [P-1:0]                m_axis_tlast;
  logic [P-1:0]                m_axis_tuser;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [ 15:0]                paddr;
  logic [ 31:0]                pwdata;
  logic [  3:0]                pstrb;
  logic [  2:0]                pprot;
  logic [ 31:0]                prdata;
  logic                        pready;
  logic                        pslverr;

  // The fabric reset falls at time 1 and the clock starts at time 2, so that a fabric started
  // from random state sees the edge that asserts its reset before any clock edge, and no
  // process clocked on either edge runs with the reset unknown. Some simulators miss a fall at
  // time 0.
  logic                        power_on;
  logic                        fabric_rst_n;

  assign fabric_rst_n = rst_n || power_on;

  akm_fabric #(
      .N(N),
      .M(M),
      .K(K),
      .Scheme(Scheme),
      .ImCapacity(ImCapacity)
  ) dut (
      .clk(clk),
      .rst_n(fabric_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // clock, cycle count and the reset the synchronizer releases
  initial begin
    power_on = 1'b1;
    #1 power_on = 1'b0;
    #1 clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [ResetSyncStages-1:0] reset_pipe;

  always @(posedge clk or negedge fabric_rst_n) begin
    if (!fabric_rst_n) reset_pipe <= '1;
    else reset_pipe <= {reset_pipe[ResetSyncStages-2:0], 1'b0};
  end

  assign internal_reset = !fabric_rst_n || reset_pipe[ResetSyncStages-1];

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // port models
  akm_source_control source_control[P];
  akm_sink_control   sink_control  [P];

  for (genvar p = 0; p < P; p++) begin : g_port
    akm_axis_source_bfm #(
        .Port(p)
    ) u_source (
        .clk(clk),
        .rst_n(fabric_rst_n),
        .cycle(cycle),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tlast(s_axis_tlast[p]),
        .tdata(s_axis_tdata[p])
    );

    akm_axis_sink_bfm #(
        .Port(p)
    ) u_sink (
        .clk(clk),
        .rst_n(fabric_rst_n),
        .cycle(cycle),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .tlast(m_axis_tlast[p]),
        .tuser(m_axis_tuser[p]),
        .tdata(m_axis_tdata[p])
    );

    initial begin
      source_control[p] = u_source.control;
      sink_control[p]   = u_sink.control;
    end
  end

  akm_apb_bfm u_apb (
      .clk(clk),
      .rst_n(fabric_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // internal names the testbenches watch
  logic        [K-1:0][             N-1:0]               admit_valid;
  logic        [K-1:0][             N-1:0]               limit_valid;
  logic        [K-1:0][             N-1:0][VoqWidth-1:0] admit_voq;
  logic        [K-1:0][             M-1:0]               read_request;
  logic        [K-1:0][             M-1:0][VoqWidth-1:0] read_queue;
  request_t    [K-1:0][             M-1:0]               link_request;
  grant_t      [K-1:0][             M-1:0]               link_grant;
  accept_t     [K-1:0][             M-1:0]               link_accept;
  logic        [K-1:0][SlotCycleWidth-1:0]               im_slot_cycle;
  logic        [K-1:0][     SlotWidth-1:0]               im_slot_number;
  credit_msg_t [P-1:0]                                   credit_message;

  for (genvar i = 0; i < K; i++) begin : g_im_watch
    assign im_slot_cycle[i]  = dut.g_im[i].u_input_module.u_voq_manager.u_slot_timer.slot_cycle;
    assign im_slot_number[i] = dut.g_im[i].u_input_module.u_voq_manager.u_slot_timer.slot_number;
    for (genvar h = 0; h < N; h++) begin : g_admit
      assign admit_valid[i][h] = dut.g_im[i].u_input_module.admit_port[h].valid;
      assign limit_valid[i][h] = dut.g_im[i].u_input_module.g_ingress[h].u_ingress_port.limit_drop;
      assign admit_voq[i][h]   = dut.g_im[i].u_input_module.admit_port[h].voq;
    end
    for (genvar r = 0; r < M; r++) begin : g_link
      assign read_request[i][r] = dut.g_im[i].u_input_module.read_port[r].request;
      assign read_queue[i][r]   = dut.g_im[i].u_input_module.read_port[r].queue;
      assign link_request[i][r] = dut.sched_link[i*M+r].request;
      assign link_grant[i][r]   = dut.sched_link[i*M+r].grant;
      assign link_accept[i][r]  = dut.sched_link[i*M+r].accept;
    end
  end

  // the model takes credit messages as the IMs register them at their inputs
  for (genvar p = 0; p < P; p++) begin : g_credit_watch
    always @(posedge clk) credit_message[p] <= dut.credit_bus[p].message;
  end

  // CTRL as the units see it. A write that completes on the last edge of a slot takes effect at
  // that boundary, so the tracker takes the write from the bus and not from the testbench.
  logic [31:0] ctrl_written;
  logic [31:0] ctrl_in_force;
  logic        ctrl_write;
  logic        sched_enable;
  logic [ 1:0] iterations_minus_one;

  assign ctrl_write = psel && penable && pready && pwrite && (paddr == 16'(AKM_CTRL));

  always @(posedge clk) begin
    if (internal_reset) begin
      ctrl_written  <= AKM_CTRL_RESET;
      ctrl_in_force <= AKM_CTRL_RESET;
    end else begin
      if (ctrl_write) ctrl_written <= pwdata;
      if (int'(im_slot_cycle[0]) == LastSlotCycle) begin
        ctrl_in_force <= ctrl_write ? pwdata : ctrl_written;
      end
    end
  end

  if (ControlFromFabric) begin : g_fabric_control
    assign sched_enable = dut.control.ctrl.sched_enable;
    assign iterations_minus_one = dut.control.ctrl.iterations_minus_one;
  end else begin : g_tracked_control
    assign sched_enable = (ctrl_in_force & AKM_CTRL_ENABLE_MASK) != 0;
    assign iterations_minus_one =
        2'((ctrl_in_force & AKM_CTRL_ITERATIONS_MASK) >> AKM_CTRL_ITERATIONS_SHIFT);
  end

  // slot-accurate match check at the IM readers
  int schedule_mismatches;
  int schedule_stray_requests;
  int schedule_matched_cells;

  if (ScheduleCheck) begin : g_schedule
    akm_schedule_checker #(
        .N(N),
        .M(M),
        .K(K),
        .Scheme(scheme_e'(Scheme))
    ) u_schedule_checker (
        .clk(clk),
        .rst(internal_reset),
        .check_enable(1'b1),
        .sched_enable(sched_enable),
        .iterations_minus_one(iterations_minus_one),
        .slot_cycle(im_slot_cycle[0]),
        .admit_valid(admit_valid),
        .admit_voq(admit_voq),
        .credit_message(credit_message),
        .read_request(read_request),
        .read_queue(read_queue),
        .control(dut.control.ctrl),
        .request_message(link_request),
        .grant_message(link_grant)
    );

    assign schedule_mismatches = u_schedule_checker.mismatches;
    assign schedule_stray_requests = u_schedule_checker.stray_requests;
    assign schedule_matched_cells = u_schedule_checker.matched_cells;
  end else begin : g_no_schedule
    assign schedule_mismatches = 0;
    assign schedule_stray_requests = 0;
    assign schedule_matched_cells = 0;
  end

  // cells sent and admitted, fed between clock edges ahead of the egress side
  function automatic void feed_ingress(akm_scoreboard scoreboard);
    for (int p = 0; p < P; p++) begin
      while (source_control[p].completed.size() > 0) begin
        akm_cell item;
        item = source_control[p].completed.pop_front();
        scoreboard.sent(item);
      end
    end
    if (!internal_reset) begin
      for (int i = 0; i < K; i++) begin
        for (int h = 0; h < N; h++) begin
          if (limit_valid[i][h]) scoreboard.limit_drop(i, h);
          if (admit_valid[i][h]) begin
            scoreboard.admit(i, h, int'(admit_voq[i][h]), cycle, int'(im_slot_cycle[i]));
          end
        end
      end
    end
  endfunction

  // errors counted by the port models and checkers
  function automatic int checker_errors();
    return u_apb.errors + schedule_mismatches + schedule_stray_requests +
        dut.u_fabric_checker.errors;
  endfunction

  // test selection, verdict and cycle watchdog
  longint max_cycles;

  function automatic string requested_test();
    string name;
    if (!$value$plusargs("test=%s", name)) name = DefaultTest;
    return name;
  endfunction

  function automatic string run_label();
    return $sformatf("%s N=%0d M=%0d K=%0d Scheme=%0d", requested_test(), N, M, K, Scheme);
  endfunction

  task automatic report_verdict(int errors);
    if (errors == 0) $display("TEST PASSED: %s", run_label());
    else $display("TEST FAILED: %s, %0d errors", run_label(), errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = WatchdogCycles;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $error("harness: watchdog at %0d cycles", max_cycles);
      $display("TEST FAILED: %s, cycle watchdog", run_label());
      $finish;
    end
  end

endmodule
