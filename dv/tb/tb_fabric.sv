module tb_fabric
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_scoreboard_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int N = 4,
    parameter int M = 4,
    parameter int K = 4,
    parameter int Scheme = 0,
    parameter int ImCapacity = ImCellCapacity
);

  localparam int P = N * K;
  localparam int ResetSyncStages = 4;
  localparam int LatencyLimit = 56;
  localparam int ThroughputWarmupSlots = 2000;
  localparam int ThroughputSlots = 20000;
  localparam int ThroughputLoad = 950;
  localparam int ThroughputTarget = 940;
  localparam int CrcVectors = 16;
  localparam int EgressReadAhead = 2;

  // control register as written
  logic [31:0] ctrl_value;

  logic clk;
  logic rst_n;
  longint cycle;
  logic internal_reset;
  logic irq;

  akm_fabric_harness #(
      .N(N),
      .M(M),
      .K(K),
      .Scheme(Scheme),
      .ImCapacity(ImCapacity),
      .ResetSyncStages(ResetSyncStages),
      .DefaultTest("single"),
      .WatchdogCycles(2_000_000)
  ) fabric (
      .rst_n(rst_n),
      .clk(clk),
      .cycle(cycle),
      .internal_reset(internal_reset),
      .irq(irq)
  );

  // cells whose latency and IM link are recorded one by one
  localparam int ProbeQueues = MaxPorts * MaxModules;

  akm_cell probed         [int];
  longint  probe_latency  [int];
  int      probe_link     [int];
  int      probe_queue_tag[int];

  function automatic void probe_delivered(akm_rx_cell rx);
    int tag;
    tag = tag_field(rx.data);
    probe_latency[tag] = rx.first_cycle - probed[tag].first_cycle;
  endfunction

  always @(negedge clk) begin
    if (!internal_reset && probe_queue_tag.size() > 0) begin
      for (int i = 0; i < K; i++) begin
        for (int r = 0; r < M; r++) begin
          int key;
          key = i * ProbeQueues + int'(fabric.read_queue[i][r]);
          if (fabric.read_request[i][r] && probe_queue_tag.exists(key)) begin
            probe_link[probe_queue_tag[key]] = r;
            probe_queue_tag.delete(key);
          end
        end
      end
    end
  end

  // scoreboard feed between clock edges, one process so that a cell is seen sent before it is
  // admitted
  akm_scoreboard scoreboard;
  longint        window_start;
  longint        window_end;
  longint        window_cells;
  int            tb_errors;

  initial begin
    scoreboard = new(N, K);
    window_start = -1;
    window_end = -1;
    window_cells = 0;
    tb_errors = 0;
  end

  always @(negedge clk) begin
    fabric.feed_ingress(scoreboard);
    for (int p = 0; p < P; p++) begin
      while (fabric.sink_control[p].received.size() > 0) begin
        akm_rx_cell rx;
        rx = fabric.sink_control[p].received.pop_front();
        if (rx.first_cycle >= window_start && rx.first_cycle < window_end) window_cells++;
        if (probed.exists(tag_field(rx.data))) probe_delivered(rx);
        scoreboard.egress(rx);
      end
    end
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("tb: %s", message);
  endfunction

  // stimulus
  int traffic_load;
  bit traffic_on;
  int hot_port;
  int hot_percent;
  bit [P-1:0] dest_disabled;
  bit [P-1:0] source_disabled;
  longint offered[P];

  initial begin
    traffic_on = 0;
    traffic_load = 0;
    hot_port = -1;
    hot_percent = 0;
    dest_disabled = '0;
    source_disabled = '0;
    foreach (offered[p]) offered[p] = 0;
  end

  task automatic send(int ingress_port, int dest_module, int dest_port, fault_e fault = FaultNone);
    akm_cell item;
    item = scoreboard.make_cell(ingress_port, dest_module, dest_port, fault);
    scoreboard.queued(item);
    offered[item.egress_port<P?item.egress_port : 0] += (fault == FaultNone);
    fabric.source_control[ingress_port].pending.push_back(item);
  endtask

  task automatic send_to(int ingress_port, int egress_port);
    send(ingress_port, egress_port / N, egress_port % N);
  endtask

  function automatic int pick_dest();
    int dest;
    if (hot_port >= 0 && int'($urandom_range(99)) < hot_percent) return hot_port;
    for (int attempt = 0; attempt < 64; attempt++) begin
      dest = int'($urandom_range(P - 1));
      if (!dest_disabled[dest]) return dest;
    end
    return -1;
  endfunction

  // bernoulli arrivals, one draw per input per slot
  always @(posedge clk) begin
    if (traffic_on && cycle % SlotCycles == 0) begin
      for (int p = 0; p < P; p++) begin
        if (!source_disabled[p] && int'($urandom_range(999)) < traffic_load) begin
          int dest;
          dest = pick_dest();
          if (dest >= 0) send_to(p, dest);
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_slot_cycle(int slot_cycle);
    do begin
      @(negedge clk);
    end while (int'(fabric.im_slot_cycle[0]) != slot_cycle);
    @(posedge clk);
  endtask

  task automatic set_sinks(ready_mode_e mode, int percent);
    for (int p = 0; p < P; p++) begin
      fabric.sink_control[p].mode = mode;
      fabric.sink_control[p].ready_percent = percent;
    end
  endtask

  function automatic bit sources_idle();
    for (int p = 0; p < P; p++) begin
      if (fabric.source_control[p].pending.size() > 0 || fabric.source_control[p].busy) return 0;
    end
    return 1;
  endfunction

  // wait until every admitted cell has left; cells still waiting may be limit drops
  task automatic drain(int timeout_cycles);
    longint start;
    longint quiet_since;
    int     last_delivered;
    traffic_on = 0;
    start = cycle;
    quiet_since = cycle;
    last_delivered = -1;
    forever begin
      wait_cycles(SlotCycles);
      if (scoreboard.delivered != last_delivered) begin
        last_delivered = int'(scoreboard.delivered);
        quiet_since = cycle;
      end
      if (sources_idle() && scoreboard.outstanding() == 0 &&
          (scoreboard.waiting() == 0 || cycle - quiet_since > 400)) begin
        break;
      end
      if (cycle - start > timeout_cycles) begin
        tb_fail($sformatf(
                "drain timed out after %0d cycles with %0d cells admitted, %0d waiting",
                timeout_cycles,
                scoreboard.outstanding(),
                scoreboard.waiting()
                ));
        break;
      end
    end
    wait_cycles(4 * SlotCycles);
  endtask

  // registers
  task automatic reg_write(int unsigned address, logic [31:0] data);
    fabric.u_apb.write(16'(address), data);
    if (address == AKM_CTRL) ctrl_value = data;
  endtask

  task automatic ind_read(int unsigned address, output logic [31:0] data,
                          input bit expect_error = 0);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.read(16'(AKM_IND_DATA), data, expect_error);
  endtask

  task automatic ind_write(int unsigned address, logic [31:0] data, input bit expect_error = 0);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.write(16'(AKM_IND_DATA), data, expect_error);
  endtask

  task automatic wait_drained();
    logic [31:0] value;
    for (int poll = 0; poll < 16; poll++) begin
      fabric.u_apb.read(16'(AKM_STATUS), value);
      if ((value & AKM_STATUS_DRAINED_MASK) != 0) return;
      wait_cycles(SlotCycles);
    end
    tb_fail("STATUS.DRAINED not set after the scheduler was disabled");
  endtask

  // P_V(i,v) of both pointer sets alike, in the fabric and in the schedule model
  task automatic preload_queue_pointer(int im, int voq, int value);
    for (int set = 0; set < int'(AKM_POINTER_SETS); set++) begin
      ind_write(akm_regs_ind_matcher(set, im, AKM_MATCHER_VOQ_POINTER, voq), value);
    end
    fabric.g_schedule.u_schedule_checker.preload_matcher(im, akm_model_pkg::PointerKindQueue, voq,
                                                         value);
  endtask

  function automatic int unsigned ingress_address(int port, int item);
    return akm_regs_ind_ingress(port, item);
  endfunction

  function automatic int unsigned egress_address(int port, int item);
    return akm_regs_ind_egress(port, item);
  endfunction

  function automatic int unsigned voq_address(int im, int kind, int voq);
    return akm_regs_ind_voq(im, kind, voq);
  endfunction

  // every ingress and egress counter against the scoreboard
  task automatic compare_counters();
    logic [31:0] value;
    string names[6] = '{"accepted", "framing", "parity", "crc", "destination", "limit"};
    int mismatches;
    mismatches = 0;
    for (int p = 0; p < P; p++) begin
      for (int item = 0; item < 6; item++) begin
        ind_read(ingress_address(p, item), value);
        if (value !== 32'(scoreboard.ingress_count[p][item])) begin
          tb_fail($sformatf(
                  "ingress port %0d %s counter %0d, scoreboard %0d",
                  p,
                  names[item],
                  value,
                  scoreboard.ingress_count[p][item]
                  ));
          mismatches++;
        end
      end
      ind_read(egress_address(p, AKM_EGRESS_SENT), value);
      if (value !== 32'(scoreboard.egress_count[p])) begin
        tb_fail(
            $sformatf(
            "egress port %0d sent counter %0d, scoreboard %0d", p, value, scoreboard.egress_count[p]
            ));
        mismatches++;
      end
      ind_read(egress_address(p, AKM_EGRESS_SENT_TUSER), value);
      if (value !== 32'(scoreboard.egress_user_count[p])) begin
        tb_fail($sformatf(
                "egress port %0d tuser counter %0d, scoreboard %0d",
                p,
                value,
                scoreboard.egress_user_count[p]
                ));
        mismatches++;
      end
      ind_read(egress_address(p, AKM_EGRESS_BAD_DISCARDED), value);
      if (value !== 0) begin
        tb_fail($sformatf("egress port %0d discarded %0d bad cells, none injected", p, value));
        mismatches++;
      end
    end
    $display("tb: %0d counters compared, %0d mismatches", P * 9, mismatches);
  endtask

  task automatic finish_traffic(int timeout_cycles);
    drain(timeout_cycles);
    scoreboard.final_check();
    compare_counters();
  endtask

  // rst_n changes where the port models drive, at the falling edge with +drive_falling
  bit drive_falling;

  initial drive_falling = $test$plusargs("drive_falling");

  task automatic drive_reset(logic value);
    if (drive_falling) @(negedge clk);
    rst_n <= value;
  endtask

  // everything inside the block and in the port models is dropped
  task automatic do_reset(int cycles);
    drive_reset(1'b0);
    for (int p = 0; p < P; p++) begin
      fabric.source_control[p].pending.delete();
      fabric.source_control[p].abort_request = 1;
    end
    wait_cycles(2);
    for (int p = 0; p < P; p++) begin
      fabric.source_control[p].abort_request = 0;
      fabric.source_control[p].completed.delete();
      fabric.sink_control[p].received.delete();
    end
    scoreboard.reset_all();
    ctrl_value = AKM_CTRL_RESET;
    wait_cycles(cycles - 2);
    drive_reset(1'b1);
  endtask

  task automatic report_traffic(string label);
    $display("tb: %s offered %0d cells, delivered %0d, worst latency %0d, mean latency %0.1f",
             label, scoreboard.next_tag - 1, scoreboard.delivered, scoreboard.latency_worst,
             scoreboard.delivered ? real'(scoreboard.latency_sum) / scoreboard.delivered : 0.0);
  endtask

  // tests
  task automatic test_single();
    longint worst;
    int     worst_port;
    int     worst_phase;
    worst = 0;
    worst_port = 0;
    worst_phase = 0;
    for (int p = 0; p < P; p++) begin
      for (int phase = 0; phase < SlotCycles; phase++) begin
        longint delivered_before;
        longint start;
        int     dest;
        dest = (p * 5 + phase * 3 + 1) % P;
        delivered_before = scoreboard.delivered;
        wait_slot_cycle((phase + SlotCycles - 2) % SlotCycles);
        send_to(p, dest);
        start = cycle;
        while (scoreboard.delivered == delivered_before && cycle - start < 400) wait_cycles(1);
        if (scoreboard.delivered == delivered_before) begin
          tb_fail($sformatf(
                  "single cell from port %0d to port %0d not delivered in 400 cycles", p, dest));
        end else if (scoreboard.latency_worst > worst) begin
          worst = scoreboard.latency_worst;
          worst_port = p;
          worst_phase = phase;
        end
        wait_cycles(2 * SlotCycles);
      end
    end
    $display("tb: zero-load latency worst %0d cycles (limit %0d), from port %0d, phase %0d", worst,
             LatencyLimit, worst_port, worst_phase);
    if (worst > LatencyLimit) begin
      tb_fail($sformatf("zero-load latency %0d above %0d", worst, LatencyLimit));
    end
    finish_traffic(2000);
  endtask

  // Zero-load latency with the IM link of every cell forced through P_V. Each (link, egress
  // port h, arrival phase) triple gets one cell, and cells of different IMs to different OMs
  // run side by side, since they share no arbiter output, link or egress port.
  task automatic test_latency();
    int      triples;
    int      rounds;
    int      cells;
    longint  worst;
    akm_cell worst_cell;
    int      worst_link;
    int      worst_phase;
    longint  link_worst  [MaxModules];
    bit      covered     [int];
    longint  origin;

    triples = M * SlotCycles;
    rounds = (triples + K * K - 1) / (K * K);
    cells = 0;
    worst = -1;
    worst_link = -1;
    worst_phase = -1;
    foreach (link_worst[r]) link_worst[r] = -1;
    set_sinks(ReadyAlways, 100);

    do @(negedge clk); while (int'(fabric.im_slot_cycle[0]) != 0);
    origin = cycle;

    for (int round = 0; round < rounds; round++) begin
      int link_of [int];
      int phase_of[int];

      // triple q = link * 8 + phase goes to IM q mod K and OM (q / K) mod K
      reg_write(AKM_CTRL, ctrl_value & ~AKM_CTRL_ENABLE_MASK);
      wait_drained();
      for (int h = 0; h < N; h++) begin
        for (int j = 0; j < K; j++) begin
          for (int i = 0; i < K; i++) begin
            int q;
            q = round * K * K + j * K + i;
            if (q < triples) begin
              link_of[(i*K+j)*N+h]  = q / SlotCycles;
              phase_of[(i*K+j)*N+h] = q % SlotCycles;
              preload_queue_pointer(i, h * K + j, q / SlotCycles);
            end
          end
        end
      end
      reg_write(AKM_CTRL, ctrl_value | AKM_CTRL_ENABLE_MASK);
      wait_cycles(2 * SlotCycles);

      // batch b sends from every IM i to OM (i + b) mod K
      for (int h = 0; h < N; h++) begin
        for (int b = 0; b < K; b++) begin
          akm_cell batch      [$];
          int      batch_phase[$];
          longint  start;
          bit      done;
          for (int i = 0; i < K; i++) begin
            int j;
            j = (i + b) % K;
            if (link_of.exists((i * K + j) * N + h)) begin
              akm_cell item;
              item = scoreboard.make_cell(i * N + (h + j) % N, j, h);
              scoreboard.queued(item);
              probed[item.tag] = item;
              probe_queue_tag[i*ProbeQueues+h*K+j] = item.tag;
              batch.push_back(item);
              batch_phase.push_back(phase_of[(i*K+j)*N+h]);
            end
          end
          if (batch.size() == 0) continue;

          // a cell handed over at slot cycle c has its first beat taken at c + 1
          do @(negedge clk); while (int'(fabric.im_slot_cycle[0]) != LastSlotCycle);
          for (int offset = 0; offset < SlotCycles; offset++) begin
            foreach (batch[c]) begin
              if (batch_phase[c] == offset) begin
                fabric.source_control[batch[c].ingress_port].pending.push_back(batch[c]);
              end
            end
            @(negedge clk);
          end

          start = cycle;
          do begin
            wait_cycles(1);
            done = 1;
            foreach (batch[c]) if (!probe_latency.exists(batch[c].tag)) done = 0;
          end while (!done && cycle - start < 400);

          foreach (batch[c]) begin
            akm_cell item;
            int      phase;
            int      link;
            int      expected_link;
            item = batch[c];
            expected_link = link_of[(item.ingress_port/N*K+item.dest_module)*N+item.dest_port];
            if (!probe_latency.exists(item.tag)) begin
              tb_fail($sformatf(
                      "cell from port %0d to port %0d not delivered in 400 cycles",
                      item.ingress_port,
                      item.egress_port
                      ));
              continue;
            end
            phase = int'((item.first_cycle - origin) % SlotCycles);
            link  = probe_link.exists(item.tag) ? probe_link[item.tag] : -1;
            if (link != expected_link) begin
              tb_fail($sformatf(
                      "cell from port %0d to port %0d left on IM link %0d, P_V preloaded to %0d",
                      item.ingress_port,
                      item.egress_port,
                      link,
                      expected_link
                      ));
              continue;
            end
            if (phase != batch_phase[c]) begin
              tb_fail($sformatf(
                      "cell from port %0d first beat at slot cycle %0d, planned %0d",
                      item.ingress_port,
                      phase,
                      batch_phase[c]
                      ));
            end
            covered[(link*SlotCycles+phase)*P+item.egress_port] = 1;
            cells++;
            if (probe_latency[item.tag] > link_worst[link])
              link_worst[link] = probe_latency[item.tag];
            if (probe_latency[item.tag] > worst) begin
              worst = probe_latency[item.tag];
              worst_cell = item;
              worst_link = link;
              worst_phase = phase;
            end
            if (probe_latency[item.tag] > LatencyLimit) begin
              tb_fail($sformatf(
                      "zero-load latency %0d above %0d: port %0d to port %0d, IM link %0d, phase %0d",
                      probe_latency[item.tag],
                      LatencyLimit,
                      item.ingress_port,
                      item.egress_port,
                      link,
                      phase
                      ));
            end
          end
          wait_cycles(2 * SlotCycles);
        end
      end
    end

    // every link, egress port h and phase, and every egress port, at least once
    for (int r = 0; r < M; r++) begin
      for (int phase = 0; phase < SlotCycles; phase++) begin
        for (int h = 0; h < N; h++) begin
          bit seen;
          seen = 0;
          for (int j = 0; j < K; j++)
          if (covered.exists((r * SlotCycles + phase) * P + j * N + h)) seen = 1;
          if (!seen)
            tb_fail($sformatf(
                    "no cell on IM link %0d at phase %0d to egress port h %0d", r, phase, h));
        end
      end
      $display("tb: zero-load latency worst %0d cycles over the cells on IM link %0d",
               link_worst[r], r);
    end
    for (int p = 0; p < P; p++) begin
      bit seen;
      seen = 0;
      foreach (covered[key]) if (key % P == p) seen = 1;
      if (!seen) tb_fail($sformatf("no cell to egress port %0d", p));
    end
    if (worst_cell != null) begin
      $display(
          "tb: zero-load latency worst %0d cycles (limit %0d) over %0d cells, port %0d to port %0d on IM %0d link %0d, arrival phase %0d",
          worst, LatencyLimit, cells, worst_cell.ingress_port, worst_cell.egress_port,
          worst_cell.ingress_port / N, worst_link, worst_phase);
    end
    finish_traffic(4000);
  endtask

  task automatic run_traffic(int load, int slots, string label);
    traffic_load = load;
    traffic_on   = 1;
    wait_cycles(slots * SlotCycles);
    traffic_on = 0;
    report_traffic(label);
  endtask

  task automatic test_uniform(int slots);
    set_sinks(ReadyRandom, 90);
    run_traffic(300, slots, "load 30%");
    drain(20000);
    run_traffic(700, slots, "load 70%");
    finish_traffic(40000);
  endtask

  task automatic test_egress_backpressure(int slots);
    set_sinks(ReadyRandom, 50);
    run_traffic(600, slots, "load 60% with tready high in half the cycles");
    finish_traffic(40000);
  endtask

  task automatic test_hotspot(int slots);
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyRandom, 90);
    hot_port = P / 2 + 1;
    hot_percent = 25;
    run_traffic(400, slots, "hotspot 40% with 25% to one port");
    hot_port = -1;
    finish_traffic(200000);
  endtask

  task automatic test_stall(int slots);
    int     stalled;
    longint running_before;
    longint running_after;
    longint running_offered;
    stalled = P / 2 + 1;
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyRandom, 90);
    fabric.sink_control[stalled].mode = ReadyStalled;
    running_before = 0;
    foreach (fabric.sink_control[p])
      if (p != stalled) running_before += fabric.sink_control[p].cells;
    running_offered = 0;
    foreach (offered[p]) if (p != stalled) running_offered -= offered[p];
    run_traffic(500, slots, "uniform 50% with one port stalled");
    wait_cycles(40 * SlotCycles);
    running_after = 0;
    foreach (fabric.sink_control[p])
      if (p != stalled) running_after += fabric.sink_control[p].cells;
    foreach (offered[p]) if (p != stalled) running_offered += offered[p];
    $display("tb: running ports received %0d of %0d cells offered during the stall",
             running_after - running_before, running_offered);
    if (running_after - running_before < running_offered - 2 * P) begin
      tb_fail($sformatf(
              "running ports received %0d of %0d cells during the stall",
              running_after - running_before,
              running_offered
              ));
    end
    if (fabric.sink_control[stalled].cells != 0) tb_fail("stalled port delivered a cell");
    fabric.sink_control[stalled].mode = ReadyRandom;
    finish_traffic(400000);
  endtask

  // a destination module or port past the build, or bits 7:6 of byte 0 set
  task automatic send_bad_destination(int ingress_port, int dest);
    int choice;
    choice = int'($urandom_range(2));
    if (choice == 0 && K < MaxModules) begin
      send(ingress_port, K + int'($urandom_range(MaxModules - 1 - K)), dest % N, FaultDest);
    end else if (choice == 1 && N < MaxPorts) begin
      send(ingress_port, dest / N, N + int'($urandom_range(MaxPorts - 1 - N)), FaultDest);
    end else begin
      send(ingress_port, MaxModules + int'($urandom_range(23)), dest % N, FaultDest);
    end
  endtask

  task automatic test_errors(int cells_per_port);
    logic [31:0] value;
    set_sinks(ReadyRandom, 80);
    fabric.u_apb.check(16'(AKM_ID), AKM_ID_VALUE, "ID");
    fabric.u_apb.check(16'(AKM_BUILD), 32'(N | (M << 4) | (K << 8) | (Scheme << 12)), "BUILD");
    fabric.u_apb.check(16'(AKM_CTRL), AKM_CTRL_RESET, "CTRL reset");
    fabric.u_apb.check(16'(AKM_VOQ_LIMIT), AKM_VOQ_LIMIT_RESET, "VOQ_LIMIT reset");
    fabric.u_apb.read(16'h3FC, value, 1);
    fabric.u_apb.write(16'h800, 32'h1, 1);
    fabric.u_apb.read(16'(AKM_CTRL | 2), value, 1);
    ind_read(32'hF000, value, 1);
    reg_write(AKM_IRQ_ENABLE, 32'h1);
    if (irq !== 1'b0) tb_fail("irq set before any error");
    for (int c = 0; c < cells_per_port; c++) begin
      for (int p = 0; p < P; p++) begin
        int dest;
        int pick;
        dest = int'($urandom_range(P - 1));
        pick = int'($urandom_range(9));
        case (pick)
          0: send(p, dest / N, dest % N, FaultCrc);
          1: send(p, dest / N, dest % N, FaultParity);
          2: send(p, dest / N, dest % N, FaultFraming);
          3: begin
            akm_cell item;
            item = scoreboard.make_cell(p, dest / N, dest % N);
            item.fault = FaultFraming;
            item.framing_beats = CellBeats + 1 + int'($urandom_range(3));
            scoreboard.queued(item);
            fabric.source_control[p].pending.push_back(item);
          end
          4: send_bad_destination(p, dest);
          default: send(p, dest / N, dest % N);
        endcase
      end
      wait_cycles(SlotCycles);
    end
    foreach (fabric.source_control[p]) fabric.source_control[p].gap_percent = 0;
    finish_traffic(20000);
    if (irq !== 1'b1) tb_fail("irq not set after error cells with IRQ_ENABLE set");
    fabric.u_apb.read(16'(AKM_IRQ_STATUS), value);
    if ((value & AKM_IRQ_EVENT_MASK) == 0) tb_fail("IRQ_STATUS event bit clear after errors");
    reg_write(AKM_IRQ_STATUS, AKM_IRQ_EVENT_MASK);
    wait_cycles(4);
    fabric.u_apb.read(16'(AKM_IRQ_STATUS), value);
    if ((value & AKM_IRQ_EVENT_MASK) != 0) tb_fail("IRQ_STATUS event bit set after clear");
    if (irq !== 1'b0) tb_fail("irq still set after IRQ_STATUS was cleared");
  endtask

  // free rows of each lane of the IM 0 buffer, from the reference model of its bound checker
  bit     lane_watch;
  int     lane_free_min    [2];
  longint lane_full_cycles;

  initial begin
    lane_watch = 0;
    lane_full_cycles = 0;
  end

  always @(negedge clk) begin
    if (lane_watch && !internal_reset) begin
      for (int lane = 0; lane < 2; lane++) begin
        int free_rows;
        free_rows = int'(fabric.dut.g_im[0].u_input_module.u_cell_buffer.u_checker.model_free[lane]);
        if (free_rows < lane_free_min[lane]) lane_free_min[lane] = free_rows;
        if (free_rows == 0) lane_full_cycles++;
      end
    end
  end

  function automatic int stalled_port(int index, int stalled_ports);
    return P - stalled_ports + index % stalled_ports;
  endfunction

  // IM 0 held as full as the lane-headroom rule allows by the VOQs of the stalled upper half of
  // the egress ports, while it takes cells for the running ports at full rate
  task automatic test_fill(int slots);
    logic   [31:0] value;
    int            stalled_ports;
    int            held;
    int            bound;
    longint        start;
    longint        from_im0_before;
    longint        from_im0_after;

    scoreboard.allow_limit_drops = 1;
    reg_write(AKM_VOQ_LIMIT, AKM_VOQ_LIMIT_MASK);
    set_sinks(ReadyAlways, 100);
    stalled_ports = (K - K / 2) * N;
    for (int p = P - stalled_ports; p < P; p++) begin
      fabric.sink_control[p].mode = ReadyStalled;
      dest_disabled[p] = 1;
    end
    lane_free_min = '{ImCellCapacity, ImCellCapacity};
    lane_full_cycles = 0;
    lane_watch = 1;

    // every port of IM 0 sends round robin over the stalled ports, more than the buffer holds
    // beside the cells that the credits let into the OMs and their egress FIFOs
    for (
        int c = 0; c < (ImCellCapacity + stalled_ports * 2 * OmCellsPerPair) * 5 / 4 / N; c++
    ) begin
      for (int h = 0; h < N; h++) send_to(h, stalled_port(c * N + h, stalled_ports));
    end
    start = cycle;
    while (!sources_idle() && cycle - start < 400000) wait_cycles(SlotCycles);
    wait_cycles(20 * SlotCycles);

    // a stalled VOQ is blocked once it holds as many cells as the fuller lane has free rows, so
    // the stalled VOQs stop near Capacity * S / (S + 2) with balanced lanes
    held = 0;
    for (int p = P - stalled_ports; p < P; p++) begin
      ind_read(voq_address(0, AKM_VOQ_OCCUPANCY, (p % N) * K + p / N), value);
      held += int'(value);
    end
    bound = ImCellCapacity * stalled_ports / (stalled_ports + 2);
    $display(
        "tb: IM 0 holds %0d cells for %0d stalled ports (capacity %0d, headroom rule bound %0d), fewest free rows per lane %0d and %0d",
        held, stalled_ports, ImCellCapacity, bound, lane_free_min[0], lane_free_min[1]);
    if (held < bound * 97 / 100 || held > ImCellCapacity) begin
      tb_fail($sformatf("IM 0 holds %0d cells for the stalled ports, bound %0d", held, bound));
    end

    // running ports at 30% load from every other IM, and at full rate from IM 0
    from_im0_before = 0;
    foreach (scoreboard.ingress_count[p]) begin
      if (p < N) from_im0_before += scoreboard.ingress_count[p][DropAccepted];
    end
    for (int h = 0; h < N; h++) source_disabled[h] = 1;
    traffic_load = 300;
    traffic_on   = 1;
    for (int s = 0; s < slots; s++) begin
      for (int h = 0; h < N; h++) begin
        if (s % 4 == 0) send_to(h, stalled_port(s * N + h, stalled_ports));
        else send_to(h, pick_dest());
      end
      wait_cycles(SlotCycles);
    end
    traffic_on = 0;
    for (int h = 0; h < N; h++) source_disabled[h] = 0;
    from_im0_after = 0;
    foreach (scoreboard.ingress_count[p]) begin
      if (p < N) from_im0_after += scoreboard.ingress_count[p][DropAccepted];
    end
    held = 0;
    for (int p = P - stalled_ports; p < P; p++) begin
      ind_read(voq_address(0, AKM_VOQ_OCCUPANCY, (p % N) * K + p / N), value);
      held += int'(value);
    end
    $display(
        "tb: with the running ports IM 0 admitted %0d more cells and holds %0d for the stalled ports, fewest free rows per lane %0d and %0d, %0d lane-cycles full",
        from_im0_after - from_im0_before, held, lane_free_min[0], lane_free_min[1],
        lane_full_cycles);
    if (from_im0_after == from_im0_before)
      tb_fail("IM 0 admitted nothing beside the stalled cells");
    report_traffic("fill");

    lane_watch = 0;
    for (int p = P - stalled_ports; p < P; p++) begin
      fabric.sink_control[p].mode = ReadyAlways;
      dest_disabled[p] = 0;
    end
    finish_traffic(400000);
  endtask

  task automatic test_reset(int slots);
    longint  released;
    akm_cell first;
    set_sinks(ReadyRandom, 90);
    run_traffic(500, slots, "before reset");
    traffic_on = 1;
    wait_cycles(int'($urandom_range(7)) + 3 * SlotCycles);
    traffic_on = 0;
    do_reset(10);
    released = cycle;
    // an ingress beat and an apb read from the first cycle after the release
    first = scoreboard.make_cell(1 % P, (P - 1) / N, (P - 1) % N);
    scoreboard.queued(first);
    fabric.source_control[1%P].pending.push_back(first);
    fabric.u_apb.check(16'(AKM_ID), AKM_ID_VALUE, "ID right after reset");
    $display("tb: APB read after reset completed %0d cycles after rst_n rose", cycle - released);
    if (cycle - released > ResetSyncStages + 3) tb_fail("APB read after reset was late");
    wait_cycles(2 * SlotCycles);
    if (!first.sent) begin
      tb_fail("cell presented at the reset release not taken");
    end else begin
      $display("tb: first ingress beat after reset taken %0d cycles after rst_n rose",
               first.first_cycle - released);
      if (first.first_cycle - released > ResetSyncStages + 1) begin
        tb_fail($sformatf(
                "first ingress beat taken %0d cycles after rst_n rose, limit %0d",
                first.first_cycle - released,
                ResetSyncStages + 1
                ));
      end
    end
    run_traffic(500, slots, "after reset");
    finish_traffic(40000);
  endtask

  task automatic test_throughput(int warmup_slots, int measure_slots, bit full);
    real         figure;
    logic [31:0] value;
    int          iterations;
    // a fabric below the offered load fills its buffers, so limit drops are allowed here
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyAlways, 100);
    fabric.u_apb.read(16'(AKM_CTRL), value);
    iterations = int'((value & AKM_CTRL_ITERATIONS_MASK) >> AKM_CTRL_ITERATIONS_SHIFT) + 1;
    if ((value & AKM_CTRL_ENABLE_MASK) == 0 || iterations != 4) begin
      tb_fail($sformatf(
              "CTRL 0x%08h, the target needs the scheduler enabled with 4 iterations", value));
    end
    traffic_load = ThroughputLoad;
    traffic_on   = 1;
    wait_cycles(warmup_slots * SlotCycles);
    window_start = cycle;
    window_end   = cycle + longint'(measure_slots) * SlotCycles;
    window_cells = 0;
    // a cell is counted when its last beat arrives, so the cells that start at the end of the
    // window are waited for
    wait_cycles(measure_slots * SlotCycles + 2 * SlotCycles);
    traffic_on = 0;
    figure = real'(window_cells) / (real'(P) * measure_slots);
    $display(
        "tb: throughput %0.4f of slot capacity (%0d cells over %0d slots after %0d warm-up slots, %0d ports, load %0.2f, %0d iterations, target %0.2f)",
        figure, window_cells, measure_slots, warmup_slots, P, ThroughputLoad / 1000.0, iterations,
        ThroughputTarget / 1000.0);
    if (full && figure < ThroughputTarget / 1000.0) begin
      tb_fail($sformatf("throughput %0.4f below %0.2f", figure, ThroughputTarget / 1000.0));
    end
    report_traffic("throughput");
    finish_traffic(40000);
  endtask

  // each iteration count under heavy load, changed in mid-traffic, every slot checked by the
  // transaction model
  task automatic test_iterations(int slots);
    int            counts           [$];
    int            matched_before;
    longint        delivered_before;
    logic   [31:0] value;
    counts = '{1, 2, 3, 4, 3, 1, 2};
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyAlways, 100);
    traffic_load = 900;
    traffic_on   = 1;
    foreach (counts[step]) begin
      // a write that ends mid-slot, so the testbench image and the fabric change at one boundary
      wait_slot_cycle(1);
      reg_write(AKM_CTRL,
                (ctrl_value & ~AKM_CTRL_ITERATIONS_MASK) |
                32'((counts[step] - 1) << AKM_CTRL_ITERATIONS_SHIFT));
      fabric.u_apb.read(16'(AKM_CTRL), value);
      if (int'((value & AKM_CTRL_ITERATIONS_MASK) >> AKM_CTRL_ITERATIONS_SHIFT) + 1 !=
          counts[step]) begin
        tb_fail($sformatf("CTRL 0x%08h after writing %0d iterations", value, counts[step]));
      end
      wait_cycles(2 * SlotCycles);
      matched_before   = fabric.schedule_matched_cells;
      delivered_before = scoreboard.delivered;
      wait_cycles(slots * SlotCycles);
      $display(
          "tb: %0d iterations: %0d dispatches matched by the model, %0d cells delivered in %0d slots",
          counts[step], fabric.schedule_matched_cells - matched_before,
          scoreboard.delivered - delivered_before, slots);
      if (fabric.schedule_matched_cells - matched_before < slots * P / 2) begin
        tb_fail($sformatf(
                "%0d iterations: only %0d dispatches compared in %0d slots",
                counts[step],
                fabric.schedule_matched_cells - matched_before,
                slots
                ));
      end
    end
    traffic_on = 0;
    report_traffic("iterations");
    finish_traffic(400000);
  endtask

  // cycles in which an ingress port of IM 0 offers a beat that is not taken
  bit     ingress_watch = 0;
  longint ingress_stall_cycles = 0;

  always @(negedge clk) begin
    if (ingress_watch && !internal_reset) begin
      for (int h = 0; h < N; h++) begin
        if (fabric.s_axis_tvalid[h] && !fabric.s_axis_tready[h]) ingress_stall_cycles++;
      end
    end
  end

  // IM 0 offered half again its buffer, gap-free, while every egress port is stalled. Filling
  // together, the VOQs are blocked near Capacity * P / (P + 2), far from a full lane, so every
  // cell is admitted or dropped at once and tready stays high.
  task automatic test_ingress_full();
    logic   [31:0] value;
    int            held;
    int            offered;
    int            bound;
    int            dropped;
    longint        start;
    scoreboard.allow_limit_drops = 1;
    reg_write(AKM_VOQ_LIMIT, AKM_VOQ_LIMIT_MASK);
    set_sinks(ReadyStalled, 0);
    ingress_watch = 1;
    offered = ImCellCapacity * 3 / 2;
    for (int c = 0; c < offered / N; c++) begin
      for (int h = 0; h < N; h++) send_to(h, (c * N + h) % P);
    end
    start = cycle;
    while (!sources_idle() && cycle - start < 200000) wait_cycles(SlotCycles);
    wait_cycles(20 * SlotCycles);
    ingress_watch = 0;

    held = 0;
    for (int v = 0; v < P; v++) begin
      ind_read(voq_address(0, AKM_VOQ_OCCUPANCY, v), value);
      held += int'(value);
    end
    dropped = 0;
    for (int h = 0; h < N; h++) dropped += int'(scoreboard.ingress_count[h][DropLimit]);
    bound = ImCellCapacity * P / (P + 2);
    $display(
        "tb: IM 0 holds %0d of %0d cells offered (headroom rule bound %0d), %0d dropped at the limit, %0d cycles with an ingress beat not taken",
        held, offered, bound, dropped, ingress_stall_cycles);
    if (held < bound * 97 / 100 || held > ImCellCapacity) begin
      tb_fail($sformatf("IM 0 holds %0d cells, bound %0d", held, bound));
    end
    expect_cells("cells offered, less those held and those past IM 0", offered - held,
                 dropped + P * (OmCellsPerPair + EgressReadAhead));
    if (ingress_stall_cycles != 0) begin
      tb_fail($sformatf("%0d cycles with an ingress beat of IM 0 not taken", ingress_stall_cycles));
    end

    set_sinks(ReadyAlways, 100);
    finish_traffic(400000);
  endtask

  task automatic expect_cells(string what, int seen, int expected);
    $display("tb: %s %0d, expected %0d", what, seen, expected);
    if (seen != expected) tb_fail($sformatf("%s %0d, expected %0d", what, seen, expected));
  endtask

  // cycles in which a lane of the OM 1 buffer has no free row, from its checker's own model
  bit     om_lane_watch = 0;
  longint om_lane_full_cycles = 0;

  always @(negedge clk) begin
    if (om_lane_watch && !internal_reset) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (fabric.dut.g_om[1].u_output_module.u_cell_buffer.u_checker.model_free[lane] == 0) begin
          om_lane_full_cycles++;
        end
      end
    end
  end

  // every port of OM 1 stalled under uniform load until the OM holds its whole reservation, then
  // released one at a time, so that links write into a full lane while a port starts reading
  task automatic test_om_full(int slots);
    longint running_before;
    longint running_after;
    longint running_offered;
    longint stalled_delivered;
    int     om;
    om = 1;
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyRandom, 90);
    for (int h = 0; h < N; h++) fabric.sink_control[om*N+h].mode = ReadyStalled;
    om_lane_full_cycles = 0;
    om_lane_watch = 1;
    running_before = 0;
    running_offered = 0;
    foreach (fabric.sink_control[p]) begin
      if (p / N != om) begin
        running_before += fabric.sink_control[p].cells;
        running_offered -= offered[p];
      end
    end
    traffic_load = 500;
    traffic_on   = 1;
    wait_cycles(slots * SlotCycles);
    stalled_delivered = 0;
    for (int h = 0; h < N; h++) stalled_delivered += fabric.sink_control[om*N+h].cells;
    if (stalled_delivered != 0)
      tb_fail($sformatf("stalled ports delivered %0d cells", stalled_delivered));
    $display("tb: %0d lane-cycles of OM %0d full after %0d slots with its ports stalled",
             om_lane_full_cycles, om, slots);

    // release one port every 40 slots, each taking half the cycles at first
    for (int h = 0; h < N; h++) begin
      fabric.sink_control[om*N+h].mode = ReadyRandom;
      fabric.sink_control[om*N+h].ready_percent = 50;
      wait_cycles(40 * SlotCycles);
    end
    traffic_on = 0;
    wait_cycles(40 * SlotCycles);
    running_after = 0;
    foreach (fabric.sink_control[p]) begin
      if (p / N != om) begin
        running_after += fabric.sink_control[p].cells;
        running_offered += offered[p];
      end
    end
    $display("tb: other ports received %0d of %0d cells offered, %0d lane-cycles of OM %0d full",
             running_after - running_before, running_offered, om_lane_full_cycles, om);
    if (running_after - running_before < running_offered - 2 * P) begin
      tb_fail(
          $sformatf(
          "other ports received %0d of %0d cells", running_after - running_before, running_offered
          ));
    end
    if (om_lane_full_cycles == 0) tb_fail($sformatf("no lane of OM %0d became full", om));
    om_lane_watch = 0;
    set_sinks(ReadyAlways, 100);
    finish_traffic(400000);
  endtask

  localparam int BackpressureExtraCells = 3;

  // ingress port 0: beats refused outside reset, beats taken, and the hold rule of its source
  bit                     hold_watch = 0;
  longint                 refused_cycles = 0;
  longint                 taken_beats = 0;
  bit                     refused_before = 0;
  logic   [BeatWidth-1:0] refused_data;
  logic                   refused_last;

  always @(negedge clk) begin
    if (hold_watch && !internal_reset) begin
      if (refused_before && (!fabric.s_axis_tvalid[0] || fabric.s_axis_tdata[0] !== refused_data ||
                             fabric.s_axis_tlast[0] !== refused_last)) begin
        tb_fail("ingress port 0 changed a beat that was not taken");
      end
      refused_before = fabric.s_axis_tvalid[0] && !fabric.s_axis_tready[0];
      if (refused_before) begin
        refused_cycles++;
        refused_data = fabric.s_axis_tdata[0];
        refused_last = fabric.s_axis_tlast[0];
      end
      if (fabric.s_axis_tvalid[0] && fabric.s_axis_tready[0]) taken_beats++;
    end else begin
      refused_before = 0;
    end
  end

  // the egress port of VOQ v of IM 0
  function automatic int voq_port(int voq);
    return (voq % K) * N + voq / K;
  endfunction

  // one-after-another fill of IM 0 from port 0, planned from the admission rules alone. Each
  // cell of the port is checked after its previous cell has taken its row, so with no reads the
  // lanes stay balanced. A cell waits while either lane has no free row, and is otherwise dropped
  // once its VOQ holds as many cells as the fuller lane has free rows. When the previous cell
  // starts in the cycle of the check, the registered free row count is one short, so a cell is
  // planned for admission only at two or more below it (or into an empty VOQ) and for a drop only
  // at or above it.
  int plan_voq  [ $];
  bit plan_admit[ $];
  int plan_held [];

  function automatic int fuller_lane_rows(int held);
    return ImCapacity / 2 - held / 2;
  endfunction

  function automatic int emptier_lane_rows(int held);
    return ImCapacity / 2 - (held + 1) / 2;
  endfunction

  function automatic int plan_fill();
    int held;
    int voq;
    held = 0;
    plan_voq.delete();
    plan_admit.delete();
    plan_held = new[P];
    foreach (plan_held[v]) plan_held[v] = 0;
    for (voq = 0; voq < P && emptier_lane_rows(held) > 0; voq++) begin
      while (emptier_lane_rows(
          held
      ) > 0 && (plan_held[voq] <= fuller_lane_rows(
          held
      ) - 2 || plan_held[voq] == 0)) begin
        plan_voq.push_back(voq);
        plan_admit.push_back(1);
        plan_held[voq]++;
        held++;
      end
      if (voq > 0 && emptier_lane_rows(
              held
          ) > 0 && plan_held[voq-1] >= fuller_lane_rows(
              held
          )) begin
        plan_voq.push_back(voq - 1);
        plan_admit.push_back(0);
      end
    end
    return emptier_lane_rows(held) > 0 ? -1 : voq;
  endfunction

  // IM 0 filled one VOQ after another until a lane has no free row, so that port 0 is refused
  // beats. The credits of IM 0 are used up first, so the fill stays in its buffer.
  task automatic test_ingress_backpressure();
    logic   [31:0] value;
    int            first_free;
    int            planned_drops;
    int            planned_admits;
    int            port0_before;
    int            port0_cells;
    int            mismatches;
    int            free_rows      [2];
    longint        start;

    scoreboard.allow_limit_drops = 1;
    reg_write(AKM_VOQ_LIMIT, AKM_VOQ_LIMIT_MASK);
    set_sinks(ReadyStalled, 0);

    // every VOQ of IM 0 spends its credits, 8 into the OM and 2 read ahead by the stalled port
    for (int c = 0; c < (OmCellsPerPair + EgressReadAhead) * P / N; c++) begin
      for (int h = 0; h < N; h++) send_to(h, (c * N + h) % P);
    end
    start = cycle;
    while (!sources_idle() && cycle - start < 100000) wait_cycles(SlotCycles);
    wait_cycles(200 * SlotCycles);
    mismatches = 0;
    for (int v = 0; v < P; v++) begin
      ind_read(voq_address(0, AKM_VOQ_OCCUPANCY, v), value);
      if (value != 0) mismatches++;
      ind_read(voq_address(0, AKM_VOQ_CREDITS, v), value);
      if (value != 0) mismatches++;
    end
    if (mismatches != 0) begin
      tb_fail(
          $sformatf(
          "%0d occupancy or credit counts of IM 0 not zero after the credits were spent", mismatches
          ));
    end
    ind_read(ingress_address(0, AKM_INGRESS_ACCEPTED), value);
    port0_before = int'(value);
    expect_cells("port 0 admissions while the credits were spent", port0_before,
                 (OmCellsPerPair + EgressReadAhead) * P / N);

    // the planned fill, then cells for empty VOQs that must wait in staging
    first_free = plan_fill();
    if (first_free < 0 || first_free + BackpressureExtraCells > P) begin
      tb_fail("the admission rules leave no lane empty with the VOQs of one IM");
      return;
    end
    planned_drops = 0;
    foreach (plan_admit[s]) planned_drops += !plan_admit[s];
    planned_admits = plan_voq.size() - planned_drops;
    $display("tb: fill planned over %0d VOQs, %0d cells admitted and %0d dropped", first_free,
             planned_admits, planned_drops);
    refused_cycles = 0;
    taken_beats = 0;
    hold_watch = 1;
    foreach (plan_voq[s]) send_to(0, voq_port(plan_voq[s]));
    for (int e = 0; e < BackpressureExtraCells; e++) send_to(0, voq_port(first_free + e));
    port0_cells = plan_voq.size() + BackpressureExtraCells;

    start = cycle;
    while ((fabric.source_control[0].pending.size() > 0 || refused_cycles < 50 * SlotCycles) &&
           cycle - start < port0_cells * SlotCycles * 2) begin
      wait_cycles(SlotCycles);
    end
    $display("tb: port 0 refused a beat in %0d cycles, %0d cells waiting in staging",
             refused_cycles, scoreboard.pending[0].size());
    if (refused_cycles == 0) tb_fail("s_axis_tready of port 0 never low with the lanes used up");
    expect_cells("cells of port 0 waiting in staging", scoreboard.pending[0].size(),
                 BackpressureExtraCells - 1);
    for (int lane = 0; lane < 2; lane++) begin
      free_rows[lane] =
          int'(fabric.dut.g_im[0].u_input_module.u_cell_buffer.u_checker.model_free[lane]);
    end
    $display("tb: IM 0 lanes have %0d and %0d free rows", free_rows[0], free_rows[1]);
    if (free_rows[0] + free_rows[1] != ImCapacity - planned_admits ||
        (free_rows[0] != 0 && free_rows[1] != 0)) begin
      tb_fail($sformatf(
              "IM 0 lanes have %0d and %0d free rows, planned one lane full and %0d rows",
              free_rows[0],
              free_rows[1],
              ImCapacity - planned_admits
              ));
    end

    // each VOQ holds what the plan admitted
    mismatches = 0;
    for (int v = 0; v < P; v++) begin
      ind_read(voq_address(0, AKM_VOQ_OCCUPANCY, v), value);
      if (int'(value) != plan_held[v]) begin
        tb_fail($sformatf("IM 0 VOQ %0d holds %0d cells, planned %0d", v, value, plan_held[v]));
        mismatches++;
      end
    end
    $display("tb: %0d VOQ occupancies of IM 0 compared with the plan, %0d mismatches", P,
             mismatches);
    ind_read(ingress_address(0, AKM_INGRESS_ACCEPTED), value);
    expect_cells("port 0 admissions during the fill", int'(value) - port0_before, planned_admits);
    ind_read(ingress_address(0, AKM_INGRESS_LIMIT_DROPS), value);
    expect_cells("port 0 limit drops during the fill", int'(value), planned_drops);

    // released, the staged cells are admitted into their empty VOQs and everything leaves
    set_sinks(ReadyAlways, 100);
    finish_traffic(400000);
    hold_watch = 0;
    ind_read(ingress_address(0, AKM_INGRESS_ACCEPTED), value);
    expect_cells("port 0 admissions after the release", int'(value) - port0_before,
                 planned_admits + BackpressureExtraCells);
    ind_read(ingress_address(0, AKM_INGRESS_LIMIT_DROPS), value);
    expect_cells("port 0 limit drops after the release", int'(value), planned_drops);
    expect_cells("beats taken on port 0", int'(taken_beats), port0_cells * CellBeats);
  endtask

  // crc routine against the generated reference cells
  task automatic check_crc_vectors();
    logic  [31:0] words [CrcVectors * CellBytes / 4];
    cell_t        data;
    int           count;
    $readmemh("dv/tests/cases/crc_vectors.hex", words);
    count = 0;
    for (int v = 0; v < CrcVectors; v++) begin
      if ($isunknown(words[v*64])) begin
        tb_fail("crc reference cells missing");
        return;
      end
      for (int w = 0; w < CellBytes / 4; w++) data[32*w+:32] = words[v*64+w];
      if (cell_crc(data) !== stored_crc(data)) begin
        tb_fail($sformatf(
                "crc of reference cell %0d is %08h, zlib gives %08h",
                v,
                cell_crc(
                    data
                ),
                stored_crc(
                    data
                )
                ));
      end
      count++;
    end
    $display("tb: crc routine matches %0d reference cells", count);
  endtask

  // software resyncs under traffic, each broadcast once to the units as written
  int resync_scope_seen[$];
  int resync_index_seen[$];

  always @(posedge clk) begin
    if (!internal_reset && fabric.dut.control.ctrl.resync_update === 1'b1) begin
      resync_scope_seen.push_back(int'(fabric.dut.control.ctrl.resync_scope));
      resync_index_seen.push_back(int'(fabric.dut.control.ctrl.resync_index));
    end
  end

  task automatic test_resync_software(int slots);
    int scopes[$];
    int indexes[$];
    int expected_scope[$];
    int expected_index[$];
    scopes = '{0, 1, 2, 0, 1, 3, 0, 0};
    indexes = '{
        $urandom_range(P - 1),
        $urandom_range(K - 1),
        0,
        P + $urandom_range(63 - P),
        K,
        $urandom_range(P - 1),
        1,
        2
    };
    set_sinks(ReadyRandom, 90);
    traffic_load = 600;
    traffic_on   = 1;
    wait_cycles(slots * SlotCycles);
    foreach (scopes[r]) begin
      reg_write(AKM_RESYNC_CTRL, 32'((scopes[r] << AKM_RESYNC_SCOPE_SHIFT) | indexes[r]));
      // an index past the fabric and scope 3 start nothing
      if ((scopes[r] == 0 && indexes[r] < P) || (scopes[r] == 1 && indexes[r] < K)
          || scopes[r] == 2) begin
        expected_scope.push_back(scopes[r]);
        expected_index.push_back(indexes[r]);
      end
      // the last two requests are written back to back
      if (r != scopes.size() - 2) wait_cycles(slots * SlotCycles);
    end
    traffic_on = 0;
    report_traffic("software resyncs under 60% load");
    finish_traffic(40000);
    $display("tb: %0d resync broadcasts seen, %0d expected", resync_scope_seen.size(),
             expected_scope.size());
    if (resync_scope_seen.size() != expected_scope.size()) begin
      tb_fail($sformatf(
              "%0d resync broadcasts, expected %0d", resync_scope_seen.size(), expected_scope.size()
              ));
    end
    foreach (expected_scope[r]) begin
      if (r >= resync_scope_seen.size()) break;
      if (resync_scope_seen[r] != expected_scope[r] || resync_index_seen[r] != expected_index[r]) begin
        tb_fail($sformatf(
                "resync broadcast %0d with scope %0d index %0d, expected %0d %0d",
                r,
                resync_scope_seen[r],
                resync_index_seen[r],
                expected_scope[r],
                expected_index[r]
                ));
      end
    end
  endtask

  string test_name;

  initial begin
    int slots;
    int errors;
    test_name = fabric.requested_test();
    if (!$value$plusargs("slots=%d", slots)) slots = 0;
    ctrl_value = AKM_CTRL_RESET;
    rst_n <= 1'b0;
    check_crc_vectors();
    wait_cycles(8);
    drive_reset(1'b1);
    wait_cycles(ResetSyncStages + 2);
    $display("tb: test %s N=%0d M=%0d K=%0d Scheme=%0d, inputs driven at the %s edge", test_name,
             N, M, K, Scheme, drive_falling ? "falling" : "rising");
    case (test_name)
      "single":               test_single();
      "latency":              test_latency();
      "uniform":              test_uniform(slots ? slots : 600);
      "egress_backpressure":  test_egress_backpressure(slots ? slots : 600);
      "hotspot":              test_hotspot(slots ? slots : 600);
      "stall":                test_stall(slots ? slots : 600);
      "errors":               test_errors(slots ? slots : 40);
      "fill":                 test_fill(slots ? slots : 200);
      "reset":                test_reset(slots ? slots : 300);
      "throughput":           test_throughput(ThroughputWarmupSlots, ThroughputSlots, 1);
      "speed":                test_throughput(slots ? slots / 4 : 50, slots ? slots : 200, 0);
      "iterations":           test_iterations(slots ? slots : 150);
      "ingress_full":         test_ingress_full();
      "om_full":              test_om_full(slots ? slots : 300);
      "ingress_backpressure": test_ingress_backpressure();
      "resync_software":      test_resync_software(slots ? slots : 30);
      default:                tb_fail($sformatf("unknown test %s", test_name));
    endcase
    errors = tb_errors + scoreboard.errors + fabric.checker_errors();
    $display("tb: %0d cycles simulated", cycle);
    fabric.report_verdict(errors);
  end

endmodule
