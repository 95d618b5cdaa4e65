module tb_registers
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_scoreboard_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int N = 4,
    parameter int M = 4,
    parameter int K = 4,
    parameter int Scheme = 0
);

  localparam int P = N * K;
  localparam int ResetSyncStages = 4;
  localparam int IndirectWaitStates = 3;
  localparam int TimeoutWaitStates = 9;
  localparam int PairCredits = 8;
  localparam int IrqBits = 4;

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
      .DefaultTest("registers"),
      .WatchdogCycles(400_000)
  ) fabric (
      .rst_n(rst_n),
      .clk(clk),
      .cycle(cycle),
      .internal_reset(internal_reset),
      .irq(irq)
  );

  int tb_errors;

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("registers: %s", message);
  endfunction

  // nothing is taken while the fabric is in reset
  int reset_transfers;

  always @(negedge clk) begin
    if (internal_reset && cycle > 0) begin
      if (fabric.s_axis_tready != '0 || fabric.m_axis_tvalid != '0 || fabric.pready || irq) begin
        tb_fail($sformatf(
                "in reset at cycle %0d (rst_n %b): tready %h, tvalid %h, pready %b, irq %b",
                cycle,
                rst_n,
                fabric.s_axis_tready,
                fabric.m_axis_tvalid,
                fabric.pready,
                irq
                ));
      end
      if ((fabric.s_axis_tvalid & fabric.s_axis_tready) != '0 ||
          (fabric.m_axis_tvalid & fabric.m_axis_tready) != '0 ||
          (fabric.psel && fabric.penable && fabric.pready)) begin
        reset_transfers++;
        tb_fail($sformatf("a transfer completed during reset at cycle %0d", cycle));
      end
    end
  end

  // scoreboard feed
  akm_scoreboard scoreboard;

  initial begin
    scoreboard = new(N, K);
    tb_errors = 0;
    reset_transfers = 0;
  end

  always @(negedge clk) begin
    fabric.feed_ingress(scoreboard);
    for (int p = 0; p < P; p++) begin
      while (fabric.sink_control[p].received.size() > 0) begin
        scoreboard.egress(fabric.sink_control[p].received.pop_front());
      end
    end
  end

  // stimulus
  int traffic_load;
  bit traffic_on;

  initial begin
    traffic_on   = 0;
    traffic_load = 0;
  end

  task automatic send(int ingress_port, int egress_port, fault_e fault = FaultNone);
    akm_cell item;
    item = scoreboard.make_cell(ingress_port, egress_port / N, egress_port % N, fault);
    scoreboard.queued(item);
    fabric.source_control[ingress_port].pending.push_back(item);
  endtask

  always @(posedge clk) begin
    if (traffic_on && cycle % SlotCycles == 0) begin
      for (int p = 0; p < P; p++) begin
        if (int'($urandom_range(999)) < traffic_load) send(p, int'($urandom_range(P - 1)));
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit sources_idle();
    for (int p = 0; p < P; p++) begin
      if (fabric.source_control[p].pending.size() > 0 || fabric.source_control[p].busy) return 0;
    end
    return 1;
  endfunction

  task automatic drain(int timeout_cycles);
    longint start;
    traffic_on = 0;
    start = cycle;
    while (!(sources_idle() && scoreboard.outstanding() == 0 && scoreboard.waiting() == 0)) begin
      wait_cycles(SlotCycles);
      if (cycle - start > timeout_cycles) begin
        tb_fail($sformatf(
                "drain timed out with %0d cells admitted, %0d waiting",
                scoreboard.outstanding(),
                scoreboard.waiting()
                ));
        break;
      end
    end
    wait_cycles(4 * SlotCycles);
  endtask

  // register access with the outcome and the wait states checked
  task automatic access (input bit write, input int unsigned address, input logic [31:0] data,
                         output logic [31:0] read_data, input bit expect_error,
                         input int expect_waits);
    if (write) fabric.u_apb.write(16'(address), data, expect_error);
    else fabric.u_apb.read(16'(address), read_data, expect_error);
    if (expect_waits >= 0 && fabric.u_apb.last_wait_states != expect_waits) begin
      tb_fail($sformatf(
              "%s of 0x%04h took %0d wait states, expected %0d",
              write ? "write" : "read",
              address,
              fabric.u_apb.last_wait_states,
              expect_waits
              ));
    end
  endtask

  task automatic reg_write(int unsigned address, logic [31:0] data);
    logic [31:0] unused;
    access (1, address, data, unused, 0, 0);
  endtask

  task automatic reg_read(int unsigned address, output logic [31:0] data);
    access (0, address, '0, data, 0, 0);
  endtask

  task automatic reg_expect(int unsigned address, logic [31:0] expected, string what);
    logic [31:0] value;
    reg_read(address, value);
    if (value !== expected) begin
      tb_fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, value, expected
              ));
    end
  endtask

  task automatic ind_read(int unsigned address, output logic [31:0] data);
    logic [31:0] unused;
    access (1, AKM_IND_ADDR, address, unused, 0, 0);
    access (0, AKM_IND_DATA, '0, data, 0, IndirectWaitStates);
  endtask

  task automatic ind_write(int unsigned address, logic [31:0] data);
    logic [31:0] unused;
    access (1, AKM_IND_ADDR, address, unused, 0, 0);
    access (1, AKM_IND_DATA, data, unused, 0, IndirectWaitStates);
  endtask

  // register map of the register reference
  typedef enum int {
    AccessRO,
    AccessRW,
    AccessW1C,
    AccessWO
  } access_e;

  typedef struct {
    string       name;
    int unsigned address;
    access_e     kind;
    logic [31:0] reset;
    logic [31:0] fields;
  } register_t;

  register_t registers[$];

  function automatic logic [31:0] cm_bits();
    return 32'((1 << M) - 1);
  endfunction

  function automatic logic [31:0] irq_bits();
    return AKM_IRQ_EVENT_MASK | AKM_IRQ_CM_MASKED_MASK | AKM_IRQ_THRESHOLD_MASK |
        AKM_IRQ_LOG_OVERFLOW_MASK;
  endfunction

  function automatic void add_register(string name, int unsigned address, access_e kind,
                                       logic [31:0] reset, logic [31:0] fields);
    register_t item;
    item.name = name;
    item.address = address;
    item.kind = kind;
    item.reset = reset;
    item.fields = fields;
    registers.push_back(item);
  endfunction

  function automatic void build_map();
    logic [31:0] build;
    build = 32'((N << AKM_BUILD_N_SHIFT) | (M << AKM_BUILD_M_SHIFT) | (K << AKM_BUILD_K_SHIFT) |
                (Scheme << AKM_BUILD_SCHEME_SHIFT));
    registers.delete();
    add_register("ID", AKM_ID, AccessRO, AKM_ID_VALUE, '1);
    add_register("BUILD", AKM_BUILD, AccessRO, build,
                 AKM_BUILD_N_MASK | AKM_BUILD_M_MASK | AKM_BUILD_K_MASK | AKM_BUILD_SCHEME_MASK);
    add_register("CTRL", AKM_CTRL, AccessRW, AKM_CTRL_RESET,
                 AKM_CTRL_ENABLE_MASK | AKM_CTRL_ITERATIONS_MASK);
    add_register("STATUS", AKM_STATUS, AccessRO, 32'h0, AKM_STATUS_DRAINED_MASK);
    add_register("VOQ_LIMIT", AKM_VOQ_LIMIT, AccessRW, AKM_VOQ_LIMIT_RESET, AKM_VOQ_LIMIT_MASK);
    add_register("IND_ADDR", AKM_IND_ADDR, AccessRW, AKM_IND_ADDR_RESET, AKM_IND_ADDR_MASK);
    add_register("IRQ_STATUS", AKM_IRQ_STATUS, AccessW1C, AKM_IRQ_STATUS_RESET, irq_bits());
    add_register("IRQ_ENABLE", AKM_IRQ_ENABLE, AccessRW, AKM_IRQ_ENABLE_RESET, irq_bits());
    add_register("CM_MASK", AKM_CM_MASK, AccessRW, AKM_CM_MASK_RESET, cm_bits());
    add_register("CM_MASK_AUTO", AKM_CM_MASK_AUTO, AccessW1C, 32'h0, cm_bits());
    add_register("CM_MASK_EFFECTIVE", AKM_CM_MASK_EFFECTIVE, AccessRO, 32'h0, cm_bits());
    add_register("LINK_THRESHOLD", AKM_LINK_THRESHOLD, AccessRW, AKM_LINK_THRESHOLD_RESET,
                 AKM_LINK_THRESHOLD_MASK);
    add_register("AUTO_MASK_LIMIT", AKM_AUTO_MASK_LIMIT, AccessRW, AKM_AUTO_MASK_LIMIT_RESET,
                 AKM_AUTO_MASK_LIMIT_MASK);
    add_register("WATCHDOG_THRESHOLD", AKM_WATCHDOG_THRESHOLD, AccessRW,
                 AKM_WATCHDOG_THRESHOLD_RESET, AKM_WATCHDOG_THRESHOLD_MASK);
    add_register("RESYNC_TIMEOUT", AKM_RESYNC_TIMEOUT, AccessRW, AKM_RESYNC_TIMEOUT_RESET,
                 AKM_RESYNC_TIMEOUT_MASK);
    add_register("RESYNC_CTRL", AKM_RESYNC_CTRL, AccessWO, 32'h0,
                 AKM_RESYNC_INDEX_MASK | AKM_RESYNC_SCOPE_MASK);
  endfunction

  function automatic bit listed(int unsigned address);
    foreach (registers[r]) if (registers[r].address == address) return 1;
    return address == AKM_IND_DATA;
  endfunction

  // every register at its reset value, each read without wait states
  task automatic check_reset_values(string what);
    foreach (registers[r]) begin
      reg_expect(registers[r].address, registers[r].reset, $sformatf(
                 "%s, %s reset value", what, registers[r].name));
    end
  endtask

  // every pair holds its credits, every VOQ is empty and every pointer of both sets is 0
  task automatic check_reset_state(string what);
    logic [31:0] value;
    int          wrong;
    wrong = 0;
    for (int i = 0; i < K; i++) begin
      for (int v = 0; v < N * K; v++) begin
        ind_read(akm_regs_ind_voq(i, AKM_VOQ_CREDITS, v), value);
        if (value != PairCredits) wrong++;
        ind_read(akm_regs_ind_voq(i, AKM_VOQ_OCCUPANCY, v), value);
        if (value != 0) wrong++;
      end
    end
    for (int set = 0; set < int'(AKM_POINTER_SETS); set++) begin
      for (int i = 0; i < K; i++) begin
        for (int v = 0; v < N * K; v++) begin
          ind_read(akm_regs_ind_matcher(set, i, AKM_MATCHER_VOQ_POINTER, v), value);
          if (value != 0) wrong++;
        end
        for (int r = 0; r < M; r++) begin
          ind_read(akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, r), value);
          if (value != 0) wrong++;
        end
      end
      for (int r = 0; r < M; r++) begin
        for (int j = 0; j < K; j++) begin
          ind_read(akm_regs_ind_central(set, r, j), value);
          if (value != 0) wrong++;
        end
      end
    end
    if (wrong != 0) tb_fail($sformatf("%s: %0d credits, occupancies or pointers off", what, wrong));
    else $display("registers: %s, credits, occupancies and pointers at their reset values", what);
  endtask

  task automatic wait_irq_status(logic [31:0] bits, string what);
    logic [31:0] value;
    for (int poll = 0; poll < 64; poll++) begin
      reg_read(AKM_IRQ_STATUS, value);
      if ((value & bits) == bits) return;
      wait_cycles(SlotCycles);
    end
    tb_fail($sformatf("%s: IRQ_STATUS 0x%08h never showed 0x%08h", what, value, bits));
  endtask

  // irq is the registered OR of the enabled status bits: unchanged right after the write that
  // changes it, and at its new level one cycle later
  task automatic check_irq(logic expected, logic previous, string what);
    @(negedge clk);
    if (irq !== previous) begin
      tb_fail($sformatf("%s: irq %b in the cycle after the write, expected %b", what, irq, previous
              ));
    end
    @(negedge clk);
    if (irq !== expected) tb_fail($sformatf("%s: irq %b, expected %b", what, irq, expected));
    @(posedge clk);
  endtask

  // tests
  task automatic test_registers();
    logic        [31:0] value;
    logic        [31:0] expected;
    logic        [31:0] unused;
    int                 unmapped;
    int unsigned        address;
    int unsigned        probes   [$];

    build_map();
    check_reset_values("after reset");

    // plain registers without wait states, and the outcome of every kind of write
    foreach (registers[r]) begin
      register_t item;
      logic [31:0] patterns[3];
      item = registers[r];
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C};
      case (item.kind)
        AccessRW: begin
          foreach (patterns[t]) begin
            reg_write(item.address, patterns[t]);
            reg_expect(item.address, patterns[t] & item.fields, $sformatf(
                       "%s after writing 0x%08h", item.name, patterns[t]));
          end
          reg_write(item.address, item.reset);
          reg_expect(item.address, item.reset, $sformatf("%s restored", item.name));
        end
        AccessRO: begin
          reg_write(item.address, 32'hFFFF_FFFF);
          reg_expect(item.address, item.reset, $sformatf("%s after a write of ones", item.name));
          reg_write(item.address, 32'h0);
          reg_expect(item.address, item.reset, $sformatf("%s after a write of zero", item.name));
        end
        AccessW1C: begin
          reg_write(item.address, 32'hFFFF_FFFF);
          reg_expect(item.address, 32'h0, $sformatf("%s after writing ones to clear bits", item.name
                     ));
        end
        AccessWO: begin
          // scope 3 starts nothing
          reg_write(item.address, AKM_RESYNC_SCOPE_MASK | AKM_RESYNC_INDEX_MASK);
          reg_expect(item.address, 32'h0, $sformatf("%s read after a write", item.name));
        end
      endcase
    end

    // the effective mask follows CM_MASK, bits M and above are zero
    reg_write(AKM_CM_MASK, 32'hFFFF_FFFF);
    reg_expect(AKM_CM_MASK_EFFECTIVE, cm_bits(), "CM_MASK_EFFECTIVE with every CM masked");
    reg_write(AKM_CM_MASK, 32'h1);
    reg_expect(AKM_CM_MASK_EFFECTIVE, 32'h1, "CM_MASK_EFFECTIVE with CM 0 masked");
    reg_write(AKM_CM_MASK, 32'h0);
    reg_expect(AKM_CM_MASK_EFFECTIVE, 32'h0, "CM_MASK_EFFECTIVE with no CM masked");

    // pstrb and pprot are ignored
    fabric.u_apb.write_strobe = 4'b0001;
    reg_write(AKM_VOQ_LIMIT, 32'h0000_02AB);
    reg_expect(AKM_VOQ_LIMIT, 32'h0000_02AB, "VOQ_LIMIT written with pstrb 0001");
    fabric.u_apb.write_strobe = 4'b0000;
    reg_write(AKM_VOQ_LIMIT, 32'h0000_0155);
    reg_expect(AKM_VOQ_LIMIT, 32'h0000_0155, "VOQ_LIMIT written with pstrb 0000");
    fabric.u_apb.write_strobe = 4'hF;
    for (int prot = 0; prot < 8; prot++) begin
      fabric.u_apb.protection = 3'(prot);
      reg_write(AKM_LINK_THRESHOLD, 32'(prot + 1));
      reg_expect(AKM_LINK_THRESHOLD, 32'(prot + 1), $sformatf("LINK_THRESHOLD with pprot %0d", prot
                 ));
      reg_expect(AKM_ID, AKM_ID_VALUE, $sformatf("ID with pprot %0d", prot));
    end
    fabric.u_apb.protection = 3'b000;
    reg_write(AKM_VOQ_LIMIT, AKM_VOQ_LIMIT_RESET);
    reg_write(AKM_LINK_THRESHOLD, AKM_LINK_THRESHOLD_RESET);

    // unmapped and misaligned addresses: PSLVERR, read data zero and no effect
    for (int unsigned a = 0; a < 32'h400; a += 4) probes.push_back(a);
    foreach (registers[r]) begin
      for (int b = 2; b < 16; b++) probes.push_back(registers[r].address ^ (32'h1 << b));
    end
    for (int b = 2; b < 16; b++) probes.push_back(AKM_IND_DATA ^ (32'h1 << b));
    for (int e = 0; e < 256; e++) probes.push_back(32'($urandom_range(16'hFFFF)) & 32'hFFFC);
    unmapped = 0;
    foreach (probes[e]) begin
      address = probes[e] & 32'hFFFF;
      if (listed(address)) continue;
      unmapped++;
      access (0, address, '0, value, 1, -1);
      if (value !== 32'h0) begin
        tb_fail($sformatf("unmapped read of 0x%04h returned 0x%08h", address, value));
      end
      access (1, address, 32'hFFFF_FFFF, unused, 1, -1);
    end
    foreach (registers[r]) begin
      for (int offset = 1; offset < 4; offset++) begin
        access (0, registers[r].address + offset, '0, value, 1, -1);
        if (value !== 32'h0) begin
          tb_fail($sformatf(
                  "misaligned read of 0x%04h returned 0x%08h", registers[r].address + offset, value
                  ));
        end
        access (1, registers[r].address + offset, 32'h0, unused, 1, -1);
      end
    end
    check_reset_values("after unmapped and misaligned accesses");
    $display("registers: %0d unmapped addresses and %0d misaligned ones refused", unmapped,
             3 * registers.size());

    // indirect access: three wait states, and nine with PSLVERR where no unit answers
    ind_read(akm_regs_ind_ingress(0, AKM_INGRESS_ACCEPTED), value);
    if (value !== 32'h0) tb_fail($sformatf("accepted counter of port 0 reads %0d", value));
    access (1, AKM_IND_ADDR, akm_regs_ind_ingress(0, AKM_INGRESS_ACCEPTED), unused, 0, 0);
    access (1, AKM_IND_DATA, 32'h1234, unused, 1, IndirectWaitStates);
    access (1, AKM_IND_ADDR, 32'h0, unused, 0, 0);
    access (0, AKM_IND_DATA, '0, value, 1, TimeoutWaitStates);
    if (value !== 32'h0) tb_fail($sformatf("indirect read that timed out returned 0x%08h", value));
    access (1, AKM_IND_DATA, 32'h1, unused, 1, TimeoutWaitStates);
    reg_write(AKM_IND_ADDR, AKM_IND_ADDR_RESET);

    test_interrupts();
    drain(4000);
    scoreboard.final_check();
  endtask

  // IRQ_STATUS set by hardware and cleared by writing 1, irq the OR of the enabled bits
  task automatic test_interrupts();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] pattern;
    logic        level;

    scoreboard.allow_limit_drops = 0;
    send(0, P - 1, FaultCrc);
    wait_irq_status(AKM_IRQ_EVENT_MASK, "after a cell with a bad CRC");
    reg_read(AKM_IRQ_STATUS, status);
    if (status !== AKM_IRQ_EVENT_MASK) begin
      tb_fail($sformatf("IRQ_STATUS 0x%08h after one ingress event", status));
    end
    if (irq !== 1'b0) tb_fail("irq set with IRQ_ENABLE at zero");

    // writes of 0 and of other bits keep the bit
    reg_write(AKM_IRQ_STATUS, 32'h0);
    reg_expect(AKM_IRQ_STATUS, AKM_IRQ_EVENT_MASK, "IRQ_STATUS after writing 0");
    reg_write(AKM_IRQ_STATUS, irq_bits() & ~AKM_IRQ_EVENT_MASK);
    reg_expect(AKM_IRQ_STATUS, AKM_IRQ_EVENT_MASK, "IRQ_STATUS after writing 1 to other bits");

    // fill the error log past its size, so that LOG_OVERFLOW is set too
    // one bad cell per slot, since events of many ports in one cycle can be merged away
    for (int c = 0; c < int'(AKM_LOG_ENTRIES) + 8; c++) begin
      send(c % P, (c * 5) % P, FaultCrc);
      wait_cycles(2 * SlotCycles);
    end
    wait_irq_status(AKM_IRQ_EVENT_MASK | AKM_IRQ_LOG_OVERFLOW_MASK, "after filling the error log");
    drain(4000);
    reg_read(AKM_IRQ_STATUS, status);
    if (status !== (AKM_IRQ_EVENT_MASK | AKM_IRQ_LOG_OVERFLOW_MASK)) begin
      tb_fail($sformatf("IRQ_STATUS 0x%08h after filling the error log", status));
    end

    // every enable pattern, irq the registered OR of the enabled status bits
    level = 1'b0;
    for (int enable = 0; enable < (1 << IrqBits); enable++) begin
      pattern = 32'(enable);
      reg_write(AKM_IRQ_ENABLE, pattern);
      check_irq(|(status & pattern), level, $sformatf("IRQ_ENABLE 0x%0h", pattern));
      level = |(status & pattern);
    end

    // clear one cause at a time with every cause enabled
    reg_write(AKM_IRQ_ENABLE, irq_bits());
    check_irq(1'b1, level, "every cause enabled");
    reg_write(AKM_IRQ_STATUS, AKM_IRQ_EVENT_MASK);
    check_irq(1'b1, 1'b1, "EVENT cleared, LOG_OVERFLOW left");
    reg_expect(AKM_IRQ_STATUS, AKM_IRQ_LOG_OVERFLOW_MASK, "IRQ_STATUS after clearing EVENT");
    reg_write(AKM_IRQ_STATUS, AKM_IRQ_LOG_OVERFLOW_MASK);
    check_irq(1'b0, 1'b1, "every cause cleared");
    reg_expect(AKM_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every cause");

    // release the log and put the enables back
    ind_read(akm_regs_ind_log(AKM_LOG_COUNT), value);
    if (value != AKM_LOG_ENTRIES) tb_fail($sformatf("LOG_COUNT %0d with the log full", value));
    ind_write(akm_regs_ind_log(AKM_LOG_POP), AKM_LOG_ENTRIES);
    ind_read(akm_regs_ind_log(AKM_LOG_COUNT), value);
    if (value != 0) tb_fail($sformatf("LOG_COUNT %0d after popping every entry", value));
    reg_write(AKM_IRQ_ENABLE, AKM_IRQ_ENABLE_RESET);
  endtask

  // rst_n low for a few cycles in mid-traffic, and optionally a cell presented during it and an
  // APB transfer either held across it or set up in the first cycle after it
  task automatic reset_in_traffic(int hold_cycles, bit present, bit apb_across, string what);
    akm_cell        first;
    longint         released;
    longint         free_cycle;
    longint         apb_done;
    logic    [31:0] value;

    traffic_load = 500;
    traffic_on   = 1;
    wait_cycles(40 * SlotCycles + int'($urandom_range(SlotCycles - 1)));
    traffic_on = 0;

    // everything inside the block and in the port models is dropped
    rst_n <= 1'b0;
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

    if (present) begin
      first = scoreboard.make_cell(1 % P, (P - 2) / N, (P - 2) % N);
      scoreboard.queued(first);
      fabric.source_control[1%P].pending.push_back(first);
    end

    // right after an edge, cycle still holds the number of the cycle that the edge ended
    free_cycle = -1;
    fork
      begin
        wait_cycles(hold_cycles);
        rst_n <= 1'b1;
        released = cycle;
        do @(negedge clk); while (internal_reset);
        free_cycle = cycle;
      end
      if (apb_across) begin
        wait_cycles(hold_cycles - 3);
        fabric.u_apb.write(16'(AKM_VOQ_LIMIT), 32'h0000_01F0);
        apb_done = cycle;
      end
    join

    // a transfer whose setup phase fell into reset is served with one wait state
    if (apb_across) begin
      if (apb_done != free_cycle + 1) begin
        tb_fail($sformatf(
                "%s: APB transfer held across the reset completed in cycle %0d, expected %0d",
                what,
                apb_done,
                free_cycle + 1
                ));
      end
      reg_expect(AKM_VOQ_LIMIT, 32'h0000_01F0, $sformatf("%s: VOQ_LIMIT written across reset", what
                 ));
      reg_write(AKM_VOQ_LIMIT, AKM_VOQ_LIMIT_RESET);
    end

    // an access set up in the first cycle after reset has no wait states
    if (present && !apb_across) begin
      access (0, AKM_ID, '0, value, 0, 0);
      apb_done = cycle;
      if (apb_done - 1 != free_cycle) begin
        tb_fail($sformatf(
                "%s: APB read set up in cycle %0d, the first after reset is %0d",
                what,
                apb_done - 1,
                free_cycle
                ));
      end
      if (value !== AKM_ID_VALUE) tb_fail($sformatf("%s: ID read 0x%08h after reset", what, value));
    end

    if (present) begin
      wait_cycles(2 * SlotCycles);
      if (!first.sent) begin
        tb_fail($sformatf("%s: cell presented during reset never taken", what));
      end else if (first.first_cycle != free_cycle) begin
        tb_fail($sformatf(
                "%s: first beat taken in cycle %0d, the first after reset is %0d",
                what,
                first.first_cycle,
                free_cycle
                ));
      end
    end
    $display("registers: %s, rst_n low %0d cycles, first free cycle %0d cycles after it rose",
             what, hold_cycles + 2, free_cycle - released);
  endtask

  task automatic test_reset();
    logic [31:0] value;
    build_map();
    scoreboard.allow_limit_drops = 0;

    reset_in_traffic(10, 1, 1, "reset with a cell and an APB write held across it");
    drain(20000);
    scoreboard.final_check();

    reset_in_traffic(6 + int'($urandom_range(6)), 0, 0, "reset alone");
    check_reset_values("after reset alone");
    check_reset_state("after reset alone");

    reset_in_traffic(6 + int'($urandom_range(6)), 1, 0,
                     "reset with a cell held across it and an APB read right after it");
    traffic_load = 500;
    traffic_on   = 1;
    wait_cycles(100 * SlotCycles);
    drain(20000);
    scoreboard.final_check();
    for (int p = 0; p < P; p++) begin
      ind_read(akm_regs_ind_ingress(p, AKM_INGRESS_ACCEPTED), value);
      if (value !== 32'(scoreboard.ingress_count[p][DropAccepted])) begin
        tb_fail($sformatf(
                "port %0d accepted counter %0d after reset, scoreboard %0d",
                p,
                value,
                scoreboard.ingress_count[p][DropAccepted]
                ));
      end
    end
    $display("registers: %0d cells delivered after the last reset, %0d transfers during reset",
             scoreboard.delivered, reset_transfers);
  endtask

  // irq high going into a reset in mid-traffic
  task automatic test_reset_irq();
    build_map();
    scoreboard.allow_limit_drops = 0;
    reg_write(AKM_IRQ_ENABLE, AKM_IRQ_EVENT_MASK);
    send(2 % P, 0, FaultCrc);
    wait_irq_status(AKM_IRQ_EVENT_MASK, "before reset");
    wait_cycles(4);
    if (irq !== 1'b1) tb_fail("irq low with EVENT set and enabled");
    reset_in_traffic(6 + int'($urandom_range(6)), 0, 0, "reset with irq high");
    check_reset_values("after a reset with irq high");
    traffic_load = 500;
    traffic_on   = 1;
    wait_cycles(40 * SlotCycles);
    drain(20000);
    scoreboard.final_check();
  endtask

  // control paths: indirect map edges, error log words, watchdog and software resyncs
  localparam int Queues = N * K;
  localparam int RefusedKind = 3;

  int unsigned ev_watchdog = header_value("AKM_EV_WATCHDOG");

  function automatic int unsigned ind_address(int unsigned space, int unsigned upper,
                                              int unsigned lower);
    return (space << AKM_IND_SPACE_SHIFT) | (upper << AKM_IND_MODULE_SHIFT) | lower;
  endfunction

  function automatic int unsigned fault_word(int unsigned block, int unsigned offset);
    return ind_address(AKM_SPACE_FAULT, block, offset);
  endfunction

  // one indirect access with its outcome, wait states and, for a read, its data
  task automatic ind_expect(bit write, int unsigned address, logic [31:0] data, bit refused,
                            logic [31:0] expected, string what);
    logic [31:0] value;
    logic [31:0] unused;
    int          errors_before;
    errors_before = fabric.u_apb.errors;
    access (1, AKM_IND_ADDR, address, unused, 0, 0);
    access (write, AKM_IND_DATA, data, value, refused, IndirectWaitStates);
    if (fabric.u_apb.errors != errors_before) begin
      tb_fail($sformatf(
              "%s: indirect %s of 0x%04h, PSLVERR expected %b",
              what,
              write ? "write" : "read",
              address,
              refused
              ));
    end
    if (!write && value !== expected) begin
      tb_fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, value, expected
              ));
    end
  endtask

  // an address that no unit owns times out
  task automatic ind_unowned(int unsigned address, string what);
    logic [31:0] value;
    logic [31:0] unused;
    access (1, AKM_IND_ADDR, address, unused, 0, 0);
    access (0, AKM_IND_DATA, '0, value, 1, TimeoutWaitStates);
    if (value !== 32'h0) tb_fail($sformatf("%s: 0x%04h reads 0x%08h", what, address, value));
  endtask

  task automatic set_scheduler(bit enable);
    logic [31:0] value;
    reg_write(AKM_CTRL, enable ? AKM_CTRL_RESET : (AKM_CTRL_RESET & ~AKM_CTRL_ENABLE_MASK));
    if (!enable) begin
      for (int poll = 0; poll < 8; poll++) begin
        reg_read(AKM_STATUS, value);
        if ((value & AKM_STATUS_DRAINED_MASK) != 0) return;
        wait_cycles(SlotCycles);
      end
      tb_fail("STATUS.DRAINED never set after the scheduler was disabled");
    end
  endtask

  task automatic test_voq_space();
    int unsigned kind_shift;
    kind_shift = AKM_IND_KIND_SHIFT;
    for (int i = 0; i < K; i++) begin
      ind_expect(0, akm_regs_ind_voq(i, AKM_VOQ_OCCUPANCY, Queues - 1), '0, 0, 0, $sformatf(
                 "IM %0d occupancy", i));
      ind_expect(0, akm_regs_ind_voq(i, AKM_VOQ_CREDITS, i), '0, 0, PairCredits, $sformatf(
                 "IM %0d credits", i));
      ind_expect(0, akm_regs_ind_voq(i, AKM_VOQ_IN_FLIGHT, 0), '0, 0, 0, $sformatf(
                 "IM %0d in flight", i));
      ind_expect(0, ind_address(AKM_SPACE_VOQ, i, (RefusedKind << kind_shift) | 1), '0, 1, 0,
                 $sformatf("IM %0d VOQ kind 3", i));
      if (Queues < 64) begin
        ind_expect(0, akm_regs_ind_voq(i, AKM_VOQ_CREDITS, Queues), '0, 1, 0, $sformatf(
                   "IM %0d VOQ beyond the last", i));
      end
      ind_expect(1, akm_regs_ind_voq(i, AKM_VOQ_CREDITS, 0), 32'h3, 1, 0, $sformatf(
                 "IM %0d credit write", i));
    end
    ind_expect(0, akm_regs_ind_voq(0, AKM_VOQ_CREDITS, 0), '0, 0, PairCredits,
               "IM 0 credits after a refused write");
    if (K < 16) ind_unowned(akm_regs_ind_voq(K, AKM_VOQ_CREDITS, 0), "VOQ space of IM K");
  endtask

  // pointer range of P_L or P_ML, of P_V and of P_SL
  function automatic int link_pointer_range();
    return (Scheme == 1) ? K : Queues;
  endfunction

  task automatic test_matcher_space();
    int unsigned kind_shift;
    int          last_voq;
    kind_shift = AKM_IND_KIND_SHIFT;
    last_voq   = Queues - 1;

    // reads while the scheduler runs, refusals of addresses that hold nothing
    for (int i = 0; i < K; i++) begin
      for (int set = 0; set < int'(AKM_POINTER_SETS); set++) begin
        ind_expect(0, akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, M - 1), '0, 0, 0,
                   $sformatf("IM %0d set %0d P_L", i, set));
        ind_expect(0, ind_address(AKM_SPACE_MATCHER, set * 8 + i, RefusedKind << kind_shift), '0, 1,
                   0, $sformatf("IM %0d set %0d pointer kind 3", i, set));
      end
      if (M < 64) begin
        ind_expect(0, akm_regs_ind_matcher(0, i, AKM_MATCHER_LINK_POINTER, M), '0, 1, 0, $sformatf(
                   "IM %0d link pointer M", i));
      end
      if (Queues < 64) begin
        ind_expect(0, akm_regs_ind_matcher(1, i, AKM_MATCHER_VOQ_POINTER, Queues), '0, 1, 0,
                   $sformatf("IM %0d VOQ pointer Q", i));
      end
      if (Scheme == 1) begin
        ind_expect(0, akm_regs_ind_matcher(0, i, AKM_MATCHER_SLAVE_POINTER, (K - 1) * 8 + M - 1),
                   '0, 0, 0, $sformatf("IM %0d P_SL of the last group and link", i));
        if (K < 8) begin
          ind_expect(0, akm_regs_ind_matcher(0, i, AKM_MATCHER_SLAVE_POINTER, K * 8), '0, 1, 0,
                     $sformatf("IM %0d P_SL of group K", i));
        end
        if (M < 8) begin
          ind_expect(0, akm_regs_ind_matcher(1, i, AKM_MATCHER_SLAVE_POINTER, M), '0, 1, 0,
                     $sformatf("IM %0d P_SL of link M", i));
        end
      end else begin
        ind_expect(0, akm_regs_ind_matcher(0, i, AKM_MATCHER_SLAVE_POINTER, 0), '0, 1, 0, $sformatf(
                   "IM %0d P_SL outside CMSD", i));
      end
    end
    if (K < 8) ind_unowned(akm_regs_ind_matcher(0, K, AKM_MATCHER_LINK_POINTER, 0), "matcher K");

    // a write before the scheduler has drained is refused and leaves the pointer
    ind_expect(1, akm_regs_ind_matcher(0, 0, AKM_MATCHER_LINK_POINTER, 0), 32'h1, 1, 0,
               "P_L write while the scheduler runs");
    ind_expect(0, akm_regs_ind_matcher(0, 0, AKM_MATCHER_LINK_POINTER, 0), '0, 0, 0,
               "P_L after the refused write");

    set_scheduler(0);
    for (int i = 0; i < K; i++) begin
      for (int set = 0; set < int'(AKM_POINTER_SETS); set++) begin
        int other;
        other = 1 - set;
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, 0),
                   32'(link_pointer_range()), 1, 0, "P_L write beyond its range");
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_VOQ_POINTER, last_voq), 32'(M), 1, 0,
                   "P_V write beyond its range");
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, M - 1),
                   32'(link_pointer_range() - 1), 0, 0, "P_L write while drained");
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_VOQ_POINTER, last_voq), 32'(M - 1),
                   0, 0, "P_V write while drained");
        ind_expect(0, akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, M - 1), '0, 0,
                   32'(link_pointer_range() - 1), "P_L read back");
        ind_expect(0, akm_regs_ind_matcher(set, i, AKM_MATCHER_VOQ_POINTER, last_voq), '0, 0,
                   32'(M - 1), "P_V read back");
        ind_expect(0, akm_regs_ind_matcher(other, i, AKM_MATCHER_LINK_POINTER, M - 1), '0, 0, 0,
                   "P_L of the other set");
        ind_expect(0, akm_regs_ind_matcher(other, i, AKM_MATCHER_VOQ_POINTER, last_voq), '0, 0, 0,
                   "P_V of the other set");
        if (Scheme == 1) begin
          ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_SLAVE_POINTER, 8 + M - 1), 32'(N),
                     1, 0, "P_SL write beyond its range");
          ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_SLAVE_POINTER, 8 + M - 1),
                     32'(N - 1), 0, 0, "P_SL write while drained");
          ind_expect(0, akm_regs_ind_matcher(set, i, AKM_MATCHER_SLAVE_POINTER, 8 + M - 1), '0, 0,
                     32'(N - 1), "P_SL read back");
          ind_expect(0, akm_regs_ind_matcher(other, i, AKM_MATCHER_SLAVE_POINTER, 8 + M - 1), '0, 0,
                     0, "P_SL of the other set");
          ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_SLAVE_POINTER, 8 + M - 1), '0, 0,
                     0, "P_SL restored");
        end
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_LINK_POINTER, M - 1), '0, 0, 0,
                   "P_L restored");
        ind_expect(1, akm_regs_ind_matcher(set, i, AKM_MATCHER_VOQ_POINTER, last_voq), '0, 0, 0,
                   "P_V restored");
      end
    end
    set_scheduler(1);
    wait_cycles(2 * SlotCycles);
    reg_expect(AKM_STATUS, 32'h0, "STATUS after the scheduler was enabled again");
  endtask

  task automatic test_fault_space();
    int unsigned om_shift;
    om_shift = AKM_IND_LINK_OM_SHIFT;

    // link error counts
    ind_expect(0, ind_address(AKM_SPACE_LINK, M - 1, ((K - 1) << om_shift) | AKM_LINK_UNEXPECTED),
               '0, 0, 0, "link count of the last CM and OM");
    if (M < 16) begin
      ind_expect(0, ind_address(AKM_SPACE_LINK, M, AKM_LINK_CRC), '0, 1, 0, "link count of CM M");
    end
    if (K < 16) begin
      ind_expect(0, ind_address(AKM_SPACE_LINK, 0, K << om_shift), '0, 1, 0, "link count of OM K");
    end
    ind_expect(0, ind_address(AKM_SPACE_LINK, 0, 4), '0, 1, 0, "link count kind 4");
    ind_expect(1, ind_address(AKM_SPACE_LINK, 0, AKM_LINK_CRC), 32'h5, 1, 0, "link count write");

    // event counters, masking counts and the log's own words
    for (int class_index = 0; class_index <= int'(AKM_FAULT_EVENT_OVERFLOW); class_index++) begin
      ind_expect(0, fault_word(AKM_FAULT_COUNTERS, class_index), '0, 0, 0, $sformatf(
                 "fault counter %0d", class_index));
    end
    ind_expect(0, fault_word(AKM_FAULT_COUNTERS, AKM_FAULT_EVENT_OVERFLOW + 1), '0, 1, 0,
               "fault counter beyond the last");
    ind_expect(1, fault_word(AKM_FAULT_COUNTERS, AKM_FAULT_GRANT_PARITY), 32'h1, 1, 0,
               "fault counter write");
    for (int r = 0; r < M; r++) begin
      ind_expect(0, fault_word(AKM_FAULT_MASK_COUNTS, r), '0, 0, 0, $sformatf(
                 "masking count of CM %0d", r));
    end
    ind_expect(0, fault_word(AKM_FAULT_MASK_COUNTS, M), '0, 1, 0, "masking count of CM M");
    ind_expect(0, fault_word(3, 0), '0, 1, 0, "fault block 3");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_POP + 1), '0, 1, 0, "log offset 3");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE - 1), '0, 1, 0, "log offset 0x3F");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE + 2 * AKM_LOG_ENTRIES), '0, 1, 0,
               "log offset past the last entry");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_POP), '0, 0, 0, "LOG_POP read");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_OVERFLOW), '0, 0, 0, "LOG_OVERFLOW");
    ind_expect(1, fault_word(AKM_FAULT_LOG, AKM_LOG_COUNT), 32'h1, 1, 0, "LOG_COUNT write");
    ind_expect(0, fault_word(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE), '0, 0, 0,
               "entry 0 of an empty log");
  endtask

  function automatic int unsigned log_field(logic [31:0] word, int unsigned mask,
                                            int unsigned shift);
    return (word & mask) >> shift;
  endfunction

  task automatic read_log(output logic [31:0] words[$]);
    logic [31:0] count;
    logic [31:0] value;
    words.delete();
    ind_read(akm_regs_ind_log(AKM_LOG_COUNT), count);
    for (int e = 0; e < int'(count); e++) begin
      ind_read(akm_regs_ind_log(AKM_LOG_ENTRY_BASE + 2 * e), value);
      words.push_back(value);
      ind_read(akm_regs_ind_log(AKM_LOG_ENTRY_BASE + 2 * e + 1), value);
      words.push_back(value);
    end
  endtask

  task automatic pop_log();
    logic [31:0] count;
    ind_read(akm_regs_ind_log(AKM_LOG_COUNT), count);
    if (count != 0) ind_write(akm_regs_ind_log(AKM_LOG_POP), count);
  endtask

  // entries in arrival order, entries at and past LOG_COUNT zero, pops of one and of too many
  task automatic test_log_words();
    localparam int BadCells = 6;
    logic [31:0] words[$];
    logic [31:0] value;
    int unsigned previous_slot;

    for (int c = 0; c < BadCells; c++) begin
      send((3 * c) % P, (c + 1) % P, FaultCrc);
      wait_cycles(2 * SlotCycles);
    end
    wait_cycles(4 * SlotCycles);
    read_log(words);
    if (words.size() != 2 * BadCells) begin
      tb_fail($sformatf("%0d log entries after %0d bad cells", words.size() / 2, BadCells));
    end else begin
      for (int e = 0; e < BadCells; e++) begin
        int unsigned code;
        int unsigned location;
        int unsigned slot;
        code = log_field(words[2*e], AKM_LOG_CODE_MASK, AKM_LOG_CODE_SHIFT);
        location = log_field(words[2*e], AKM_LOG_LOCATION_MASK, AKM_LOG_LOCATION_SHIFT);
        slot = log_field(words[2*e], AKM_LOG_SLOT_MASK, AKM_LOG_SLOT_SHIFT);
        if (code != AKM_EV_INGRESS_CRC || location != 32'((3 * e) % P)) begin
          tb_fail($sformatf(
                  "log entry %0d: code 0x%02h at %0d, expected 0x%02h at %0d",
                  e,
                  code,
                  location,
                  AKM_EV_INGRESS_CRC,
                  (3 * e) % P
                  ));
        end
        if (e > 0 && slot <= previous_slot) begin
          tb_fail($sformatf("log entry %0d stamped slot %0d after slot %0d", e, slot, previous_slot
                  ));
        end
        if (words[2*e+1][31:16] != '0) begin
          tb_fail($sformatf("log entry %0d word 1 is 0x%08h", e, words[2*e+1]));
        end
        previous_slot = slot;
      end
    end
    ind_expect(0, akm_regs_ind_log(AKM_LOG_ENTRY_BASE + 2 * BadCells), '0, 0, 0,
               "entry at LOG_COUNT");
    ind_expect(0, akm_regs_ind_log(AKM_LOG_ENTRY_BASE + 2 * AKM_LOG_ENTRIES - 1), '0, 0, 0,
               "word 1 of the last entry");

    ind_write(akm_regs_ind_log(AKM_LOG_POP), 2);
    ind_expect(0, akm_regs_ind_log(AKM_LOG_COUNT), '0, 0, BadCells - 2,
               "LOG_COUNT after a pop of 2");
    if (words.size() == 2 * BadCells) begin
      ind_expect(0, akm_regs_ind_log(AKM_LOG_ENTRY_BASE), '0, 0, words[4], "entry 0 after the pop");
      ind_expect(0, akm_regs_ind_log(AKM_LOG_ENTRY_BASE + 1), '0, 0, words[5],
                 "entry 0 word 1 after the pop");
    end
    ind_write(akm_regs_ind_log(AKM_LOG_POP), 1000);
    ind_expect(0, akm_regs_ind_log(AKM_LOG_COUNT), '0, 0, 0, "LOG_COUNT after popping too many");
    ind_expect(0, akm_regs_ind_log(AKM_LOG_ENTRY_BASE), '0, 0, 0, "entry 0 after the log emptied");
    ind_read(akm_regs_ind_log(AKM_LOG_OVERFLOW), value);
    if (value != 0) tb_fail($sformatf("LOG_OVERFLOW %0d with a short log", value));
  endtask

  // With every CM masked no VOQ is granted, so each waiting VOQ reports once at the threshold.
  task automatic test_watchdog();
    localparam int Waiting = 4;
    logic        [31:0] words            [      $];
    int unsigned        expected_location[      $];
    int                 found            [Waiting];
    int                 ingress;
    int                 egress;

    pop_log();
    reg_write(AKM_CM_MASK, cm_bits());
    wait_cycles(4 * SlotCycles);
    for (int w = 0; w < Waiting; w++) begin
      int i;
      int j;
      int h;
      i       = w % K;
      ingress = i * N + (w % N);
      egress  = ((w + 1) % K) * N + ((w + 2) % N);
      j       = egress / N;
      h       = egress % N;
      expected_location.push_back(32'(64 * i + h * K + j));
      send(ingress, egress);
    end
    wait_cycles(12 * SlotCycles);
    ind_expect(0, akm_regs_ind_log(AKM_LOG_COUNT), '0, 0, 0, "log below the watchdog threshold");

    reg_write(AKM_WATCHDOG_THRESHOLD, 0);
    wait_cycles(4 * SlotCycles);
    ind_expect(0, akm_regs_ind_log(AKM_LOG_COUNT), '0, 0, 0, "log with the watchdog off");

    // a threshold below the running count reports at the next waiting slot
    reg_write(AKM_WATCHDOG_THRESHOLD, 4);
    wait_cycles(3 * SlotCycles);
    read_log(words);
    found = '{default: 0};
    for (int e = 0; e < words.size() / 2; e++) begin
      int unsigned code;
      int unsigned location;
      int          matched;
      code = log_field(words[2*e], AKM_LOG_CODE_MASK, AKM_LOG_CODE_SHIFT);
      location = log_field(words[2*e], AKM_LOG_LOCATION_MASK, AKM_LOG_LOCATION_SHIFT);
      matched = -1;
      foreach (expected_location[w]) if (expected_location[w] == location) matched = w;
      if (code != ev_watchdog || matched < 0) begin
        tb_fail($sformatf("watchdog: log entry code 0x%02h at %0d", code, location));
      end else begin
        found[matched]++;
        if (words[2*e+1] != location % 64) begin
          tb_fail($sformatf("watchdog: entry at %0d has detail 0x%08h", location, words[2*e+1]));
        end
      end
    end
    foreach (found[w]) begin
      if (found[w] != 1) begin
        tb_fail($sformatf("watchdog: %0d reports for location %0d", found[w], expected_location[w]
                ));
      end
    end

    // one report until the next grant
    wait_cycles(10 * SlotCycles);
    ind_expect(0, akm_regs_ind_log(AKM_LOG_COUNT), '0, 0, words.size() / 2,
               "log after ten more waiting slots");
    pop_log();

    reg_write(AKM_CM_MASK, 32'h0);
    drain(4000);
    reg_write(AKM_WATCHDOG_THRESHOLD, AKM_WATCHDOG_THRESHOLD_RESET);
    $display("registers: watchdog, %0d log entries for %0d waiting VOQs", words.size() / 2,
             Waiting);
  endtask

  // resyncs of every scope written back to back and apart under traffic
  task automatic test_software_resync();
    logic        [31:0] words     [$];
    logic        [31:0] value;
    int                 wrong;
    int unsigned        om_scope;
    int unsigned        all_scope;
    om_scope  = AKM_RESYNC_SCOPE_OM << AKM_RESYNC_SCOPE_SHIFT;
    all_scope = AKM_RESYNC_SCOPE_ALL << AKM_RESYNC_SCOPE_SHIFT;

    pop_log();
    traffic_load = 400;
    traffic_on   = 1;
    wait_cycles(20 * SlotCycles);
    reg_write(AKM_RESYNC_CTRL, 32'(P / 2 + 1));
    reg_write(AKM_RESYNC_CTRL, om_scope | 32'(K / 2));
    reg_write(AKM_RESYNC_CTRL, all_scope);
    reg_write(AKM_RESYNC_CTRL, 32'(P / 2 + 1));
    reg_write(AKM_RESYNC_CTRL, om_scope | 32'(K - 1));
    reg_write(AKM_RESYNC_CTRL, om_scope | 32'(K - 1));
    reg_write(AKM_RESYNC_CTRL, 32'(P - 1));
    wait_cycles(30 * SlotCycles);
    for (int step = 0; step < K; step++) begin
      reg_write(AKM_RESYNC_CTRL, 32'(step * N + step % N));
      wait_cycles(3 * SlotCycles);
      reg_write(AKM_RESYNC_CTRL, om_scope | 32'(step));
      wait_cycles(2 * SlotCycles);
    end
    wait_cycles(30 * SlotCycles);
    drain(20000);

    wrong = 0;
    for (int i = 0; i < K; i++) begin
      for (int v = 0; v < Queues; v++) begin
        ind_read(akm_regs_ind_voq(i, AKM_VOQ_CREDITS, v), value);
        if (value != PairCredits) wrong++;
        ind_read(akm_regs_ind_voq(i, AKM_VOQ_IN_FLIGHT, v), value);
        if (value != 0) wrong++;
        ind_read(akm_regs_ind_voq(i, AKM_VOQ_OCCUPANCY, v), value);
        if (value != 0) wrong++;
      end
    end
    if (wrong != 0)
      tb_fail($sformatf("resync: %0d credits, in-flight or occupancy counts off", wrong));

    read_log(words);
    for (int e = 0; e < words.size() / 2; e++) begin
      int unsigned code;
      code = log_field(words[2*e], AKM_LOG_CODE_MASK, AKM_LOG_CODE_SHIFT);
      if (code == AKM_EV_RESYNC_TIMEOUT || code == AKM_EV_CREDIT_PARITY) begin
        tb_fail($sformatf("resync: log entry code 0x%02h", code));
      end
    end
    pop_log();
    $display("registers: software resyncs of every scope, %0d cells delivered",
             scoreboard.delivered);
  endtask

  task automatic test_control_paths();
    scoreboard.allow_limit_drops = 0;
    test_voq_space();
    test_matcher_space();
    test_fault_space();
    test_log_words();
    test_watchdog();
    test_software_resync();
    drain(20000);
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
    $display("registers: test %s N=%0d M=%0d K=%0d Scheme=%0d", test_name, N, M, K, Scheme);
    case (test_name)
      "registers":     test_registers();
      "reset":         test_reset();
      "reset_irq":     test_reset_irq();
      "control_paths": test_control_paths();
      default:         tb_fail($sformatf("unknown test %s", test_name));
    endcase
    errors = tb_errors + scoreboard.errors + fabric.checker_errors();
    $display("registers: %0d cycles simulated, %0d register accesses", cycle,
             fabric.u_apb.accesses);
    fabric.report_verdict(errors);
  end

endmodule
