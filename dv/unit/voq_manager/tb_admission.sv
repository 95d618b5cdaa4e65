module tb_admission
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_scoreboard_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int N = 3,
    parameter int M = 3,
    parameter int K = 3,
    parameter int Scheme = 0
);

  localparam int P = N * K;
  localparam int ResetSyncStages = 4;
  localparam int Limit = 3;
  localparam int Excess = 2;

  logic   clk;
  logic   rst_n;
  longint cycle;
  logic   internal_reset;
  logic   irq;

  akm_fabric_harness #(
      .N(N),
      .M(M),
      .K(K),
      .Scheme(Scheme),
      .ResetSyncStages(ResetSyncStages),
      .DefaultTest("voq_limit"),
      .WatchdogCycles(200_000)
  ) fabric (
      .rst_n(rst_n),
      .clk(clk),
      .cycle(cycle),
      .internal_reset(internal_reset),
      .irq(irq)
  );

  akm_scoreboard scoreboard;
  int tb_errors;

  initial begin
    scoreboard = new(N, K);
    tb_errors  = 0;
  end

  always @(negedge clk) begin
    fabric.feed_ingress(scoreboard);
    for (int p = 0; p < P; p++) begin
      while (fabric.sink_control[p].received.size() > 0) begin
        scoreboard.egress(fabric.sink_control[p].received.pop_front());
      end
    end
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("tb: %s", message);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send(int ingress_port, int egress_port);
    akm_cell item;
    item = scoreboard.make_cell(ingress_port, egress_port / N, egress_port % N);
    scoreboard.queued(item);
    fabric.source_control[ingress_port].pending.push_back(item);
  endtask

  function automatic bit sources_idle();
    for (int p = 0; p < P; p++) begin
      if (fabric.source_control[p].pending.size() > 0 || fabric.source_control[p].busy) return 0;
    end
    return 1;
  endfunction

  task automatic wait_sources(int timeout_cycles);
    longint start;
    start = cycle;
    while (!sources_idle()) begin
      wait_cycles(SlotCycles);
      if (cycle - start > timeout_cycles) begin
        tb_fail("ingress sources still busy");
        break;
      end
    end
    wait_cycles(4 * SlotCycles);
  endtask

  task automatic reg_write(int unsigned address, logic [31:0] data);
    fabric.u_apb.write(16'(address), data);
  endtask

  task automatic ind_read(int unsigned address, output logic [31:0] data);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.read(16'(AKM_IND_DATA), data);
  endtask

  function automatic int unsigned ingress_address(int port, int item);
    return (AKM_SPACE_INGRESS << AKM_IND_SPACE_SHIFT) | (port << AKM_IND_PORT_SHIFT) | item;
  endfunction

  function automatic int unsigned fault_address(int block, int item);
    return (AKM_SPACE_FAULT << AKM_IND_SPACE_SHIFT) | (block << AKM_IND_MODULE_SHIFT) | item;
  endfunction

  task automatic expect_value(string what, int seen, int expected);
    $display("tb: %s %0d, expected %0d", what, seen, expected);
    if (seen != expected) tb_fail($sformatf("%s %0d, expected %0d", what, seen, expected));
  endtask

  // no event is logged and no interrupt is raised by a reset alone
  task automatic test_quiet_reset();
    logic [31:0] value;
    for (int round = 0; round < 2; round++) begin
      if (round > 0) begin
        rst_n <= 1'b0;
        wait_cycles(8);
        rst_n <= 1'b1;
        wait_cycles(ResetSyncStages + 4 * SlotCycles);
      end
      ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_COUNT), value);
      expect_value("log entries after reset", int'(value), 0);
      fabric.u_apb.read(16'(AKM_IRQ_STATUS), value);
      expect_value("IRQ_STATUS after reset", int'(value), 0);
    end
  endtask

  // with the scheduler stopped a VOQ holds every admitted cell, so exactly Limit are taken
  task automatic test_voq_limit();
    logic [31:0] value;
    int source;
    int target;
    source = 1;
    target = P - 2;
    scoreboard.allow_limit_drops = 1;
    reg_write(AKM_VOQ_LIMIT, 32'(Limit));
    reg_write(AKM_CTRL, AKM_CTRL_RESET & ~AKM_CTRL_ENABLE_MASK);
    wait_cycles(4 * SlotCycles);
    for (int c = 0; c < Limit + Excess; c++) send(source, target);
    wait_sources(4000);
    ind_read(ingress_address(source, AKM_INGRESS_ACCEPTED), value);
    expect_value("cells admitted below the limit", int'(value), Limit);
    ind_read(ingress_address(source, AKM_INGRESS_LIMIT_DROPS), value);
    expect_value("cells dropped at the limit", int'(value), Excess);
    expect_value("cells delivered while stopped", int'(scoreboard.delivered), 0);

    // released, the held cells leave and the limit admits again
    reg_write(AKM_CTRL, AKM_CTRL_RESET);
    wait_cycles(40 * SlotCycles);
    expect_value("cells delivered after enable", int'(scoreboard.delivered), Limit);
    send(source, target);
    wait_sources(4000);
    wait_cycles(40 * SlotCycles);
    ind_read(ingress_address(source, AKM_INGRESS_ACCEPTED), value);
    expect_value("cells admitted in all", int'(value), Limit + 1);
    expect_value("cells delivered in all", int'(scoreboard.delivered), Limit + 1);
    scoreboard.final_check();
  endtask

  // a fault-free run logs nothing, also when open grants go unused
  task automatic test_clean_log(int slots);
    logic [31:0] value;
    int sent;
    longint start;
    sent = 0;
    for (int slot = 0; slot < slots; slot++) begin
      for (int p = 0; p < 2 * N; p++) begin
        if ($urandom_range(1) == 1) begin
          send(p, int'($urandom_range(N - 1)));
          sent++;
        end
      end
      wait_cycles(SlotCycles);
    end
    wait_sources(4000);
    start = cycle;
    while (scoreboard.delivered < sent && cycle - start < 8000) wait_cycles(SlotCycles);
    expect_value("cells delivered", int'(scoreboard.delivered), sent);
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_COUNT), value);
    expect_value("log entries", int'(value), 0);
    fabric.u_apb.read(16'(AKM_IRQ_STATUS), value);
    expect_value("IRQ_STATUS", int'(value), 0);
    scoreboard.final_check();
  endtask

  string test_name;

  initial begin
    int errors;
    test_name = fabric.requested_test();
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(ResetSyncStages + 2);
    $display("tb: test %s N=%0d M=%0d K=%0d Scheme=%0d", test_name, N, M, K, Scheme);
    case (test_name)
      "quiet_reset": test_quiet_reset();
      "voq_limit": test_voq_limit();
      "clean_log": test_clean_log(60);
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    errors = tb_errors + scoreboard.errors + fabric.checker_errors();
    $display("tb: %0d cycles simulated", cycle);
    fabric.report_verdict(errors);
  end

endmodule
