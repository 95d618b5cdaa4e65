module tb_fabric_gate
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int N = 4,
    parameter int K = 4
);

  localparam int P = N * K;
  localparam int ResetCycles = 16;
  localparam int SinkReadyPercent = 90;
  localparam int DrainLimit = 40000;

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;

  logic   [P-1:0]                s_axis_tvalid;
  logic   [P-1:0]                s_axis_tready;
  logic   [P-1:0][BeatWidth-1:0] s_axis_tdata;
  logic   [P-1:0]                s_axis_tlast;
  logic   [P-1:0]                m_axis_tvalid;
  logic   [P-1:0]                m_axis_tready;
  logic   [P-1:0][BeatWidth-1:0] m_axis_tdata;
  logic   [P-1:0]                m_axis_tlast;
  logic   [P-1:0]                m_axis_tuser;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic   [ 15:0]                paddr;
  logic   [ 31:0]                pwdata;
  logic   [  3:0]                pstrb;
  logic   [  2:0]                pprot;
  logic   [ 31:0]                prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  // the synthesized netlist, which carries no parameters
  akm_fabric dut (
      .clk(clk),
      .rst_n(rst_n),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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
        .rst_n(rst_n),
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
        .rst_n(rst_n),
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
      .rst_n(rst_n),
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

  int errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("tb: %s", message);
  endfunction

  // control outputs known from the release of reset on
  bit released;
  int unknown_cycles;

  always @(negedge clk) begin
    if (released && $isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq})) begin
      unknown_cycles++;
      if (unknown_cycles <= 5) begin
        fail($sformatf(
             "cycle %0d: unknown control output tready %b tvalid %b pready %b pslverr %b irq %b",
             cycle,
             s_axis_tready,
             m_axis_tvalid,
             pready,
             pslverr,
             irq
             ));
      end
    end
  end

  // cells of one ingress port to one egress port leave in the order they were sent
  akm_cell expected[P][P][$];
  int sequence_number[P][P];
  int next_tag;
  longint sent;
  longint delivered;

  task automatic send(int ingress_port, int egress_port);
    akm_cell item;
    item = new();
    item.ingress_port = ingress_port;
    item.egress_port = egress_port;
    item.dest_module = egress_port / N;
    item.dest_port = egress_port % N;
    item.tag = next_tag++;
    item.sequence_number = sequence_number[ingress_port][egress_port];
    sequence_number[ingress_port][egress_port] = (item.sequence_number + 1) % 65536;
    item.fault = FaultNone;
    item.framing_beats = CellBeats;
    item.data = build_data(item.dest_module, item.dest_port, item.sequence_number, 0, item.tag,
                           ingress_port);
    expected[ingress_port][egress_port].push_back(item);
    source_control[ingress_port].pending.push_back(item);
    sent++;
  endtask

  function automatic void received(akm_rx_cell rx);
    int ingress_port;
    akm_cell item;
    ingress_port = int'(rx.data[8*SourceByte+:32]);
    if (rx.beats != CellBeats || rx.tuser !== 1'b0) begin
      fail($sformatf("egress port %0d: cell of %0d beats, tuser %b", rx.egress_port, rx.beats,
                     rx.tuser));
    end
    if (ingress_port < 0 || ingress_port >= P) begin
      fail($sformatf("egress port %0d: cell from unknown port %0d", rx.egress_port, ingress_port));
      return;
    end
    if (expected[ingress_port][rx.egress_port].size() == 0) begin
      fail($sformatf("egress port %0d: unexpected cell from port %0d (tag %0d)", rx.egress_port,
                     ingress_port, tag_field(rx.data)));
      return;
    end
    item = expected[ingress_port][rx.egress_port].pop_front();
    if (item.data !== rx.data) begin
      fail($sformatf("egress port %0d: cell tag %0d from port %0d differs from the next expected tag %0d",
                     rx.egress_port, tag_field(rx.data), ingress_port, item.tag));
    end
    delivered++;
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < P; p++) begin
      source_control[p].completed.delete();
      while (sink_control[p].received.size() > 0) received(sink_control[p].received.pop_front());
    end
  end

  // bernoulli arrivals, one draw per input per slot
  int traffic_load;
  bit traffic_on;

  always @(posedge clk) begin
    if (traffic_on && cycle % SlotCycles == 0) begin
      for (int p = 0; p < P; p++) begin
        if (int'($urandom_range(999)) < traffic_load) send(p, int'($urandom_range(P - 1)));
      end
    end
  end

  task automatic run_traffic(int load, int slots);
    traffic_load = load;
    traffic_on = 1;
    repeat (slots * SlotCycles) @(posedge clk);
    traffic_on = 0;
    $display("tb: load %0d per mille for %0d slots, %0d cells sent, %0d delivered", load, slots,
             sent, delivered);
  endtask

  task automatic drain();
    longint start;
    start = cycle;
    while (delivered < sent && cycle - start < DrainLimit) @(posedge clk);
    if (delivered < sent) begin
      fail($sformatf("%0d of %0d cells not delivered %0d cycles after the traffic stopped",
                     sent - delivered, sent, DrainLimit));
    end
  endtask

  initial begin
    int slots;
    logic [31:0] value;
    if (!$value$plusargs("slots=%d", slots)) slots = 600;
    errors = 0;
    unknown_cycles = 0;
    released = 0;
    next_tag = 1;
    sent = 0;
    delivered = 0;
    traffic_on = 0;
    traffic_load = 0;
    foreach (sequence_number[i, e]) sequence_number[i][e] = 0;

    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n = 1'b1;
    released = 1;
    repeat (8) @(posedge clk);

    u_apb.read(16'(AKM_CTRL), value);
    if (value !== 32'(AKM_CTRL_RESET)) begin
      fail($sformatf("control register reads %h after reset, not %h", value, AKM_CTRL_RESET));
    end

    for (int p = 0; p < P; p++) begin
      sink_control[p].mode = ReadyRandom;
      sink_control[p].ready_percent = SinkReadyPercent;
    end
    run_traffic(300, slots);
    drain();
    run_traffic(700, slots);
    drain();

    errors += u_apb.errors;
    $display("tb: %0d cycles, %0d cells delivered, %0d cycles with an unknown control output",
             cycle, delivered, unknown_cycles);
    if (errors == 0 && delivered > 0) begin
      $display("TEST PASSED: gate-level uniform N=%0d K=%0d", N, K);
    end else begin
      $error("TEST FAILED: gate-level uniform N=%0d K=%0d, %0d errors", N, K, errors);
    end
    $finish;
  end

endmodule
