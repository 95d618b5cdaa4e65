module tb_faults
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_scoreboard_pkg::*;
  import akm_regs_pkg::*;
  import akm_fault_pkg::*;
#(
    parameter int N = 4,
    parameter int M = 4,
    parameter int K = 4,
    parameter int Scheme = 0
);

  localparam int P = N * K;
  localparam int ResetSyncStages = 4;
  localparam int CrcVectors = 16;
  localparam int SlotsSettle = 16;
  localparam int SlotsMeasured = 64;
  localparam int WindowsShown = 4;
  localparam int MaskTargetLoad = 800;
  localparam int FullLoad = 1000;
  localparam int MaskWarmupSlots = 2000;
  localparam real SamplingTolerance = 0.01;
  localparam int ShippedSize = 8;
  localparam int HeldSlots = 100000;
  localparam int GrantFaultCharges = 2;
  localparam int VoqLimitMax = 1023;
  localparam int DefaultThreshold = 16;
  localparam int FailureSlots = 6;
  localparam int GrantChargeCycle = 5;
  localparam int AcceptChargeCycle = 7;
  localparam int LostChargeOffset = 5;
  localparam int ChargeToDecision = 4;
  localparam int DecisionToBroadcast = 2;
  localparam int MaskDelaySlots = 2;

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
      .ScheduleCheck(1),
      .ResetSyncStages(ResetSyncStages),
      .ControlFromFabric(1),
      .DefaultTest("grant_last_cell"),
      .WatchdogCycles(1_000_000)
  ) fabric (
      .rst_n(rst_n),
      .clk(clk),
      .cycle(cycle),
      .internal_reset(internal_reset),
      .irq(irq)
  );

  // time base and fabric activity
  logic [SlotWidth-1:0] slot_number;
  longint               slot0_cycle;

  assign slot_number = fabric.dut.g_im[0].u_input_module.u_voq_manager.u_slot_timer.slot_number;

  typedef struct {
    int slot;
    int im;
    int link;
    int om;
    int port;
  } dispatch_t;

  typedef struct {
    int slot;
    int scope;
    int index;
  } resync_t;

  typedef struct {
    int slot;
    int code;
    int location;
    int detail;
  } log_entry_t;

  int          mask_slots       [$];
  int          mask_values      [$];
  resync_t     resyncs          [$];
  dispatch_t   dispatches       [$];
  log_entry_t  log_entries      [$];
  bit          grant_open       [int];
  bit          grant_seen       [int];
  bit          accepted         [int];
  int          regular_grant_om [int];
  int          central_cells    [int];
  int          link_cells       [int];
  int          lost_tags        [int];
  int          bad_arrivals;
  int          frozen_checks;
  int          frozen_violations;

  function automatic int key_of(int slot, int im, int link);
    return (slot * MaxModules + im) * MaxModules + link;
  endfunction

  always @(negedge clk) begin
    if (internal_reset) begin
      slot0_cycle = -1;
    end else begin
      if (slot0_cycle < 0 && slot_number == 0 && fabric.im_slot_cycle[0] == 0) slot0_cycle = cycle;
      if (fabric.dut.control.ctrl.mask_update) begin
        mask_slots.push_back(int'(slot_number));
        mask_values.push_back(int'(fabric.dut.control.ctrl.mask_value));
      end
      if (fabric.dut.control.ctrl.resync_update) begin
        resync_t item;
        item.slot  = int'(slot_number);
        item.scope = int'(fabric.dut.control.ctrl.resync_scope);
        item.index = int'(fabric.dut.control.ctrl.resync_index);
        resyncs.push_back(item);
      end
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_sched_watch
    for (genvar r = 0; r < M; r++) begin : g_link
      always @(negedge clk) begin
        if (!internal_reset) begin
          if (fabric.im_slot_cycle[0] == SlotCycleWidth'(GrantCycle) &&
              fabric.dut.sched_link[i*M+r].grant.valid) begin
            grant_seen[key_of(int'(slot_number), i, r)] = 1;
            grant_open[key_of(int'(slot_number), i, r)] = fabric.dut.sched_link[i*M+r].grant.open;
            if (!fabric.dut.sched_link[i*M+r].grant.open) begin
              regular_grant_om[key_of(int'(slot_number), i, r)] =
                  int'(fabric.dut.sched_link[i*M+r].grant.module_index);
            end
          end
          if (fabric.im_slot_cycle[0] == SlotCycleWidth'(AcceptCycle) &&
              fabric.dut.sched_link[i*M+r].accept.valid) begin
            accepted[key_of(int'(slot_number), i, r)] = 1;
          end
          if (fabric.dut.im_link[i*M+r].side.valid && fabric.dut.im_link[i*M+r].side.first) begin
            link_cells[key_of((int'(slot_number) * SlotCycles + int'(fabric.im_slot_cycle[0]) - r -
                                   ImToLinkLatency) / SlotCycles, i, r)] = 1;
          end
        end
      end
    end
    for (genvar j = 0; j < K; j++) begin : g_notice
      always @(negedge clk) begin
        if (!internal_reset && fabric.im_slot_cycle[0] == '0) begin
          for (int r = 0; r < M; r++) begin
            if (fabric.dut.notice[i*K+j].valid[r]) begin
              dispatch_t item;
              item.slot = int'(slot_number);
              item.im   = i;
              item.link = r;
              item.om   = j;
              item.port = j * N + int'(fabric.dut.notice[i*K+j].port[r]);
              dispatches.push_back(item);
            end
          end
        end
      end
    end
  end

  for (genvar r = 0; r < M; r++) begin : g_central_watch
    for (genvar j = 0; j < K; j++) begin : g_output
      always @(negedge clk) begin
        if (!internal_reset && fabric.dut.cm_link[r*K+j].side.valid &&
            fabric.dut.cm_link[r*K+j].side.first) begin
          central_cells[int'(slot_number)*MaxModules+r] += 1;
        end
      end
    end
  end

  function automatic int cells_on_central(int central, int first_slot, int last_slot);
    int total;
    total = 0;
    for (int s = first_slot; s <= last_slot; s++) begin
      if (central_cells.exists(s * MaxModules + central))
        total += central_cells[s*MaxModules+central];
    end
    return total;
  endfunction

  // scoreboard feed; corrupted cells are taken out of the scoreboard's books
  akm_scoreboard scoreboard;
  int            delivered_in_slot[int];
  int            offered_in_slot  [int];
  int            tb_errors;

  // tests that check that every event was logged fail on a log overflow
  bit            require_full_log = 1;
  int            log_overflow = 0;

  initial begin
    scoreboard = new(N, K);
    tb_errors = 0;
    bad_arrivals = 0;
    frozen_checks = 0;
    frozen_violations = 0;
  end

  function automatic void forget(int tag);
    akm_cell_record record;
    int key;
    if (!scoreboard.records.exists(tag)) return;
    record = scoreboard.records[tag];
    key = record.item.ingress_port / N * (MaxPorts * MaxModules) + record.voq;
    for (int e = 0; e < scoreboard.voq_queue[key].size(); e++) begin
      if (scoreboard.voq_queue[key][e].tag == tag) begin
        scoreboard.voq_queue[key].delete(e);
        break;
      end
    end
    record.state = StateDropped;
    scoreboard.records.delete(tag);
  endfunction

  function automatic void mark_lost();
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (fabric.dut.u_fault_bfm.records[e].kind inside {FaultLinkCrc,
                                                  FaultLinkSource,
                                                  FaultLinkIdle}) begin
        if (!lost_tags.exists(fabric.dut.u_fault_bfm.records[e].tag)) begin
          lost_tags[fabric.dut.u_fault_bfm.records[e].tag] = 1;
          forget(fabric.dut.u_fault_bfm.records[e].tag);
        end
      end
    end
  endfunction

  always @(negedge clk) begin
    fabric.feed_ingress(scoreboard);
    mark_lost();
    for (int p = 0; p < P; p++) begin
      while (fabric.sink_control[p].received.size() > 0) begin
        akm_rx_cell rx;
        int tag;
        rx  = fabric.sink_control[p].received.pop_front();
        tag = tag_field(rx.data);
        if (slot0_cycle >= 0) count_in_slot(delivered_in_slot, rx.first_cycle);
        if (lost_tags.exists(tag) && rx.tuser) begin
          bad_arrivals++;
          scoreboard.egress_count[p]++;
          scoreboard.egress_user_count[p]++;
          forget(tag);
        end else begin
          scoreboard.egress(rx);
        end
      end
    end
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("tb: %s", message);
  endfunction

  // Ideal-mask model of the mask target. It takes the offered cells and the mask broadcasts and
  // nothing else from the run, and it is stepped on the cycles counted from slot 0.
  akm_model_pkg::akm_fabric_model ideal;
  int ideal_compared;
  int ideal_agreed;

  always @(posedge clk) begin
    if (ideal != null && !internal_reset && slot0_cycle >= 0) begin
      while (ideal.cycle < cycle - slot0_cycle) ideal.step();
      ideal.dispatch.control(fabric.dut.control.ctrl.mask_update === 1'b1,
                             akm_model_pkg::link_mask_t'(fabric.dut.control.ctrl.mask_value), 1'b0,
                             ResyncPort, 0);
      ideal.step();
    end
  end

  // dispatches of the ideal model that equal those of the checked model, a check of its feed
  always @(negedge clk) begin
    if (ideal != null && !internal_reset && slot0_cycle >= 0 && fabric.im_slot_cycle[0] == '0 &&
        mask_slots.size() == 0) begin
      for (int i = 0; i < K; i++) begin
        for (int r = 0; r < M; r++) begin
          ideal_compared++;
          if (ideal.dispatch.dispatch_queue[i][r] ==
              fabric.g_schedule.u_schedule_checker.model.dispatch_queue[i][r]) begin
            ideal_agreed++;
          end
        end
      end
    end
  end

  // stimulus
  int traffic_load;
  bit traffic_on;
  int hot_port;
  int hot_percent;

  initial begin
    traffic_on = 0;
    traffic_load = 0;
    hot_port = -1;
    hot_percent = 0;
  end

  task automatic send(int ingress_port, int egress_port, fault_e fault = FaultNone);
    akm_cell item;
    item = scoreboard.make_cell(ingress_port, egress_port / N, egress_port % N, fault);
    scoreboard.queued(item);
    fabric.source_control[ingress_port].pending.push_back(item);
    if (ideal != null) ideal.offer(ingress_port, egress_port, cycle - slot0_cycle);
  endtask

  always @(posedge clk) begin
    if (traffic_on && cycle % SlotCycles == 0) begin
      for (int p = 0; p < P; p++) begin
        if (int'($urandom_range(999)) < traffic_load) begin
          if (slot0_cycle >= 0) count_in_slot(offered_in_slot, cycle);
          if (hot_port >= 0 && int'($urandom_range(99)) < hot_percent) send(p, hot_port);
          else send(p, int'($urandom_range(P - 1)));
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_slots(int count);
    wait_cycles(count * SlotCycles);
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

  function automatic int outstanding_kept();
    int count;
    count = 0;
    foreach (scoreboard.voq_queue[q]) begin
      for (int e = 0; e < scoreboard.voq_queue[q].size(); e++) begin
        if (!lost_tags.exists(scoreboard.voq_queue[q][e].tag)) count++;
      end
    end
    return count;
  endfunction

  task automatic drain(int timeout_cycles);
    longint start;
    traffic_on = 0;
    start = cycle;
    forever begin
      wait_slots(1);
      if (sources_idle() && outstanding_kept() == 0 && scoreboard.waiting() == 0) break;
      if (cycle - start > timeout_cycles) begin
        tb_fail($sformatf(
                "drain timed out after %0d cycles with %0d cells admitted, %0d waiting",
                timeout_cycles,
                outstanding_kept(),
                scoreboard.waiting()
                ));
        break;
      end
    end
    wait_slots(8);
  endtask

  // registers
  task automatic reg_write(int unsigned address, logic [31:0] data);
    fabric.u_apb.write(16'(address), data);
  endtask

  task automatic reg_read(int unsigned address, output logic [31:0] data);
    fabric.u_apb.read(16'(address), data);
  endtask

  task automatic ind_read(int unsigned address, output logic [31:0] data);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.read(16'(AKM_IND_DATA), data);
  endtask

  task automatic ind_write(int unsigned address, logic [31:0] data);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.write(16'(AKM_IND_DATA), data);
  endtask

  function automatic int unsigned fault_address(int block, int item);
    return (AKM_SPACE_FAULT << AKM_IND_SPACE_SHIFT) | (block << AKM_IND_MODULE_SHIFT) | item;
  endfunction

  function automatic int unsigned link_address(int central, int om, int kind);
    return (AKM_SPACE_LINK << AKM_IND_SPACE_SHIFT) | (central << AKM_IND_MODULE_SHIFT) |
        (om << AKM_IND_LINK_OM_SHIFT) | kind;
  endfunction

  task automatic fault_counter(int item, output int value);
    logic [31:0] data;
    ind_read(fault_address(AKM_FAULT_COUNTERS, item), data);
    value = int'(data);
  endtask

  task automatic mask_count(int central, output int value);
    logic [31:0] data;
    ind_read(fault_address(AKM_FAULT_MASK_COUNTS, central), data);
    value = int'(data);
  endtask

  // move every logged entry into the testbench and release it
  task automatic collect_log();
    logic [31:0] count;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] overflow;
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_COUNT), count);
    for (int e = 0; e < int'(count); e++) begin
      log_entry_t entry;
      ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE + 2 * e), word0);
      ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE + 2 * e + 1), word1);
      entry.slot = int'((word0 & AKM_LOG_SLOT_MASK) >> AKM_LOG_SLOT_SHIFT);
      entry.code = int'((word0 & AKM_LOG_CODE_MASK) >> AKM_LOG_CODE_SHIFT);
      entry.location = int'((word0 & AKM_LOG_LOCATION_MASK) >> AKM_LOG_LOCATION_SHIFT);
      entry.detail = int'((word1 & AKM_LOG_DETAIL_MASK) >> AKM_LOG_DETAIL_SHIFT);
      log_entries.push_back(entry);
    end
    if (count != 0) ind_write(fault_address(AKM_FAULT_LOG, AKM_LOG_POP), count);
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_OVERFLOW), overflow);
    if (int'(overflow) != log_overflow && require_full_log) begin
      tb_fail($sformatf("error log overflowed %0d times, %0d entries held", overflow, count));
      log_summary();
    end
    log_overflow = int'(overflow);
  endtask

  function automatic void log_summary();
    int codes[int];
    foreach (log_entries[e]) begin
      if (codes.exists(log_entries[e].code)) codes[log_entries[e].code]++;
      else codes[log_entries[e].code] = 1;
    end
    foreach (codes[c]) $display("tb: %0d log entries of event code 0x%02h", codes[c], c);
  endfunction

  function automatic int logged(int code, int location = -1);
    int total;
    total = 0;
    foreach (log_entries[e]) begin
      if (log_entries[e].code == code && (location < 0 || log_entries[e].location == location))
        total++;
    end
    return total;
  endfunction

  function automatic int logged_lost_cells(int location = -1);
    int total;
    total = 0;
    foreach (log_entries[e]) begin
      if (log_entries[e].code == AKM_EV_LINK_LOST &&
          (location < 0 || log_entries[e].location == location)) begin
        total += $countones(log_entries[e].detail[7:0]);
      end
    end
    return total;
  endfunction

  task automatic expect_value(string what, int seen, int expected);
    $display("tb: %s %0d, expected %0d", what, seen, expected);
    if (seen != expected) tb_fail($sformatf("%s %0d, expected %0d", what, seen, expected));
  endtask

  task automatic expect_at_least(string what, int seen, int least);
    $display("tb: %s %0d, expected at least %0d", what, seen, least);
    if (seen < least) tb_fail($sformatf("%s %0d, expected at least %0d", what, seen, least));
  endtask

  function automatic int injected_on(int kind, int central);
    int total;
    total = 0;
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (int'(fabric.dut.u_fault_bfm.records[e].kind) == kind &&
          fabric.dut.u_fault_bfm.records[e].target / K == central) begin
        total++;
      end
    end
    return total;
  endfunction

  // cells of every fault that destroys a cell, each logged at its link
  task automatic check_lost_logged(int central);
    int crc_logged;
    int side_logged;
    int lost_logged;
    crc_logged  = 0;
    side_logged = 0;
    lost_logged = 0;
    for (int j = 0; j < K; j++) begin
      crc_logged  += logged(AKM_EV_LINK_CRC, central * 8 + j);
      side_logged += logged(AKM_EV_LINK_SIDEBAND, central * 8 + j);
      lost_logged += logged_lost_cells(central * 8 + j);
    end
    expect_value($sformatf("cells with a link crc fault on CM %0d logged as EvLinkCrc", central),
                 crc_logged, injected_on(FaultLinkCrc, central));
    expect_value($sformatf("cells with a sideband fault on CM %0d logged as EvLinkSideband",
                           central), side_logged,
                 injected_on(FaultLinkSource, central));
    expect_value($sformatf("cells of a held output of CM %0d logged as EvLinkLost", central),
                 lost_logged, injected_on(FaultLinkIdle, central));
  endtask

  task automatic finish(int timeout_cycles);
    int bad_discarded;
    logic [31:0] value;
    int corrupted;
    drain(timeout_cycles);
    foreach (lost_tags[tag]) forget(tag);
    scoreboard.final_check();
    bad_discarded = 0;
    for (int p = 0; p < P; p++) begin
      ind_read((AKM_SPACE_EGRESS << AKM_IND_SPACE_SHIFT) | (p << AKM_IND_PORT_SHIFT) |
                   AKM_EGRESS_BAD_DISCARDED, value);
      bad_discarded += int'(value);
    end
    corrupted = fabric.dut.u_fault_bfm.count(FaultLinkCrc) +
        fabric.dut.u_fault_bfm.count(FaultLinkSource);
    expect_value("bad cells discarded or sent with tuser", bad_discarded + bad_arrivals, corrupted);
  endtask

  // first slot at which the n-th mask broadcast takes effect
  function automatic int mask_boundary(int index);
    return mask_slots[index] + 2;
  endfunction

  task automatic wait_mask(int value, int timeout_slots);
    logic [31:0] effective;
    int waited;
    waited = 0;
    do begin
      wait_slots(1);
      waited++;
      reg_read(AKM_CM_MASK_EFFECTIVE, effective);
    end while (int'(effective) != value && waited < timeout_slots);
    if (int'(effective) != value) begin
      tb_fail($sformatf("CM_MASK_EFFECTIVE %02h after %0d slots, expected %02h", effective,
                        timeout_slots, value));
    end
  endtask

  // frozen ports send nothing from S+2 to S+4, and in S+1 only regular grants of matching S-1
  task automatic check_frozen();
    foreach (resyncs[e]) begin
      int first;
      first = resyncs[e].slot + 2;
      foreach (dispatches[d]) begin
        int slot;
        slot = dispatches[d].slot;
        if (slot < first + 1 || slot > first + 4) continue;
        if (!resync_covers(resyncs[e].scope, resyncs[e].index, dispatches[d].port)) continue;
        frozen_checks++;
        if (slot == first + 1) begin
          if (grant_open.exists(key_of(slot - 1, dispatches[d].im, dispatches[d].link)) &&
              grant_open[key_of(slot - 1, dispatches[d].im, dispatches[d].link)]) begin
            frozen_violations++;
            tb_fail($sformatf(
                    "IM %0d link %0d took an open grant for frozen port %0d in data slot %0d",
                    dispatches[d].im,
                    dispatches[d].link,
                    dispatches[d].port,
                    slot
                    ));
          end
        end else begin
          frozen_violations++;
          tb_fail($sformatf(
                  "IM %0d link %0d dispatched to frozen port %0d in data slot %0d, resync at %0d",
                  dispatches[d].im,
                  dispatches[d].link,
                  dispatches[d].port,
                  slot,
                  first
                  ));
        end
      end
    end
    $display("tb: %0d resyncs, %0d dispatches in their frozen slots checked", resyncs.size(),
             frozen_checks);
  endtask

  function automatic int delivered_to(int port);
    return int'(fabric.sink_control[port].cells);
  endfunction

  // tests
  task automatic test_grant_last_cell();
    int count_before;
    int grant_errors;
    int accept_mismatches;
    int count;
    int location;
    fabric.dut.u_fault_bfm.corrupt_grants({M{1'b1}}, 1);
    send(1, N + 1);
    wait_slots(40);
    expect_value("grant faults injected", fabric.dut.u_fault_bfm.count(
                 FaultGrant), 1);
    expect_value("cells delivered", int'(scoreboard.delivered), 1);
    finish(4000);
    fault_counter(AKM_FAULT_GRANT_PARITY, grant_errors);
    expect_value("grant parity errors counted", grant_errors, 1);
    fault_counter(AKM_FAULT_ACCEPT_MISMATCH, accept_mismatches);
    expect_value("regular grants without an accept", accept_mismatches, 1);
    collect_log();
    location = fabric.dut.u_fault_bfm.records[0].target;
    expect_value("EvGrantParity entries at IM 0 link", logged(AKM_EV_GRANT_PARITY, location), 1);
    foreach (log_entries[e]) begin
      if (log_entries[e].code == AKM_EV_GRANT_PARITY) begin
        expect_value("EvGrantParity slot stamp", log_entries[e].slot,
                     fabric.dut.u_fault_bfm.records[0].slot);
      end
    end
    mask_count(location % M, count);
    expect_value("masking count of the CM", count, 2);
    expect_value("lost cells logged", logged(AKM_EV_LINK_LOST), 0);
  endtask

  task automatic test_mask_in_flight();
    logic [31:0] value;
    int central;
    set_sinks(ReadyRandom, 95);
    traffic_load = 600;
    traffic_on = 1;
    wait_slots(60);
    for (int round = 0; round < 4; round++) begin
      int written;
      central = (round + 1) % M;
      wait_cycles(int'($urandom_range(SlotCycles - 1)));
      written = int'(slot_number);
      reg_write(AKM_CM_MASK, 32'(1 << central));
      reg_read(AKM_CM_MASK_EFFECTIVE, value);
      expect_value("CM_MASK_EFFECTIVE after the mask write", int'(value), 1 << central);
      wait_slots(60);
      expect_value($sformatf("cells through masked CM %0d from slot %0d", central, written + 5),
                   cells_on_central(central, written + 5, int'(slot_number)), 0);
      reg_write(AKM_CM_MASK, 32'h0);
      written = int'(slot_number);
      wait_slots(60);
      expect_at_least($sformatf("cells through CM %0d after the unmask", central),
                      cells_on_central(central, written + 5, int'(slot_number)), 1);
    end
    finish(40000);
    collect_log();
    expect_value("lost cells logged", logged(AKM_EV_LINK_LOST), 0);
    for (int r = 0; r < M; r++) begin
      for (int j = 0; j < K; j++) begin
        ind_read(link_address(r, j, AKM_LINK_LOST), value);
        if (value != 0) tb_fail($sformatf("LC(%0d,%0d) counted %0d lost cells", r, j, value));
      end
    end
  endtask

  // The fabric keeps (M-1)/M of its slot capacity from the boundary S, and from S+16 on it must
  // carry all that this capacity can carry: the offered load up to that share at 80%, and that
  // share of its own delivery before the mask at full load.
  task automatic measure_after_mask(string label, int boundary, int before_slot, bit full,
                                    output real figure);
    int first_slot;
    int windows;
    real kept;
    real offered;
    real earlier;
    real ideal_figure;
    real ideal_earlier;
    real bound;
    real ideal_bound;
    first_slot = boundary + SlotsSettle;
    kept = real'(M - 1) / M;
    // later windows only where the masked fabric is not overloaded
    windows = shipped_size() ? WindowsShown : 1;
    while (cycle < slot0_cycle + longint'(first_slot + windows * SlotsMeasured + 4) *
           SlotCycles) begin
      wait_cycles(SlotCycles);
      collect_log();
    end
    figure = window_share(delivered_in_slot, first_slot);
    offered = window_share(offered_in_slot, first_slot);
    earlier = window_share(delivered_in_slot, before_slot - SlotsMeasured);
    ideal_figure = ideal.share(first_slot, SlotsMeasured);
    ideal_earlier = ideal.share(before_slot - SlotsMeasured, SlotsMeasured);
    if (full) begin
      bound = kept * earlier - SamplingTolerance;
      ideal_bound = kept * ideal_earlier - SamplingTolerance;
    end else begin
      bound = (offered < kept ? offered : kept) - SamplingTolerance;
      ideal_bound = bound;
    end
    $display("tb: %s: boundary slot %0d, window slots %0d to %0d, before the mask slots %0d to %0d",
             label, boundary, first_slot, first_slot + SlotsMeasured - 1,
             before_slot - SlotsMeasured, before_slot - 1);
    $display("tb: %s: delivered %0.4f of slot capacity, offered %0.4f, delivered before %0.4f", label,
             figure, offered, earlier);
    $display("tb: %s: ideal-mask model %0.4f, before %0.4f, its bound %0.4f", label, ideal_figure,
             ideal_earlier, ideal_bound);
    for (int w = 1; w < windows; w++) begin
      $display("tb: %s: slots %0d to %0d, delivered %0.4f, offered %0.4f, ideal-mask model %0.4f",
               label, first_slot + w * SlotsMeasured, first_slot + (w + 1) * SlotsMeasured - 1,
               window_share(delivered_in_slot, first_slot + w * SlotsMeasured),
               window_share(offered_in_slot, first_slot + w * SlotsMeasured),
               ideal.share(first_slot + w * SlotsMeasured, SlotsMeasured));
    end
    // a gap to the ideal-mask model is a cost of the fault handling, not of the scheme
    if (shipped_size() && figure < ideal_figure - SamplingTolerance) begin
      tb_fail($sformatf("%s: delivered %0.4f below the ideal-mask model %0.4f by more than the tolerance",
                        label, figure, ideal_figure));
    end
    // the tag lets the regression tell a miss of the bound from any other failure
    if (!shipped_size()) begin
      $display("tb: [mask_throughput] %s: bound %0.4f, checked at %0d ports only", label, bound,
               ShippedSize * ShippedSize);
    end else if (figure < bound) begin
      tb_fail($sformatf(
              "[mask_throughput] %s: delivered %0.4f below the bound %0.4f", label, figure, bound));
    end else begin
      $display("tb: [mask_throughput] %s: delivered %0.4f meets the bound %0.4f", label, figure,
               bound);
    end
  endtask

  function automatic void count_in_slot(ref int counts[int], input longint at_cycle);
    int slot;
    slot = int'((at_cycle - slot0_cycle) / SlotCycles);
    if (counts.exists(slot)) counts[slot]++;
    else counts[slot] = 1;
  endfunction

  // cells per port and slot over the measured slots from first_slot
  function automatic real window_share(ref int counts[int], input int first_slot);
    longint total;
    total = 0;
    for (int s = first_slot; s < first_slot + SlotsMeasured; s++) begin
      if (counts.exists(s)) total += counts[s];
    end
    return real'(total) / (real'(P) * SlotsMeasured);
  endfunction

  function automatic bit shipped_size();
    return N == ShippedSize && M == ShippedSize && K == ShippedSize;
  endfunction

  // no cell of a data slot after the boundary is dispatched on the masked CM
  task automatic check_none_after(int central, int boundary);
    int late;
    late = 0;
    foreach (dispatches[d]) begin
      if (dispatches[d].link == central && dispatches[d].slot > boundary) late++;
    end
    expect_value($sformatf("cells dispatched on CM %0d after data slot %0d", central, boundary),
                 late, 0);
  endtask

  // cells lost on held outputs, each against its own EvLinkLost entry
  task automatic check_each_lost_cell(int central);
    bit used[int];
    int missing;
    int matched;
    int lost;
    missing = 0;
    matched = 0;
    lost = 0;
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      int link;
      int source;
      int stamp;
      bit found;
      if (fabric.dut.u_fault_bfm.records[e].kind != FaultLinkIdle) continue;
      link = fabric.dut.u_fault_bfm.records[e].target;
      if (link / K != central) continue;
      lost++;
      source = fabric.dut.u_fault_bfm.records[e].source;
      stamp = lost_stamp(fabric.dut.u_fault_bfm.records[e].data_slot, central);
      found = 0;
      foreach (log_entries[l]) begin
        if (used.exists(l) || log_entries[l].code != AKM_EV_LINK_LOST) continue;
        if (log_entries[l].location != (link / K) * 8 + link % K) continue;
        if (log_entries[l].slot != stamp || !log_entries[l].detail[source]) continue;
        used[l] = 1;
        found = 1;
        break;
      end
      if (found) begin
        matched++;
      end else begin
        missing++;
        tb_fail($sformatf("cell %0d of IM %0d lost on LC(%0d,%0d) in data slot %0d has no log entry",
                          fabric.dut.u_fault_bfm.records[e].tag, source, link / K, link % K,
                          fabric.dut.u_fault_bfm.records[e].data_slot));
      end
    end
    $display("tb: %0d cells lost on CM %0d, %0d with their own EvLinkLost entry", lost, central,
             matched);
  endtask

  // an OM detects a lost cell in the beat-0 cycle 8s + r + 5 of its link
  function automatic int lost_stamp(int data_slot, int central);
    return (data_slot * SlotCycles + central + ImToOmLatency) / SlotCycles;
  endfunction

  task automatic warm_up(int load, int slots);
    set_sinks(ReadyAlways, 100);
    reg_write(AKM_VOQ_LIMIT, VoqLimitMax);
    traffic_load = load;
    traffic_on = 1;
    for (int s = 0; s < slots; s++) begin
      wait_slots(1);
      if (s % 8 == 7) collect_log();
    end
  endtask

  // mask by software, or by a failed CM reaching the threshold, at 80% or full load
  task automatic test_mask_target();
    string mode;
    string load_name;
    bit full;
    real figure_software;
    real figure_auto;
    int central;
    int masks_before;
    int boundary;
    int failed_slot;
    int written;
    if (!$value$plusargs("mask=%s", mode)) mode = "both";
    if (!$value$plusargs("load=%s", load_name)) load_name = "80";
    full = load_name == "full";
    // at 16 ports and at full load the masked fabric is overloaded
    scoreboard.allow_limit_drops = 1;
    central = M - 1;
    figure_software = 0.0;
    figure_auto = 0.0;
    ideal = new(N, M, K, scheme_e'(Scheme), ImCellCapacity, VoqLimitMax);
    ideal.dispatch.ideal_mask = 1'b1;
    ideal_compared = 0;
    ideal_agreed = 0;
    warm_up(full ? FullLoad : MaskTargetLoad, MaskWarmupSlots);
    $display("tb: ideal-mask model equal to the checked model in %0d of %0d link slots before the mask",
             ideal_agreed, ideal_compared);
    if (ideal_compared == 0 || ideal_agreed != ideal_compared) begin
      tb_fail("the ideal-mask model does not follow the checked model before the mask");
    end

    if (mode != "auto") begin
      masks_before = mask_slots.size();
      wait_cycles(int'($urandom_range(SlotCycles - 1)));
      written = int'(slot_number);
      reg_write(AKM_CM_MASK, 32'(1 << central));
      wait_mask(1 << central, 8);
      if (mask_slots.size() == masks_before) begin
        tb_fail("no mask broadcast after the software mask");
      end else begin
        boundary = mask_boundary(masks_before);
        measure_after_mask("software mask", boundary, written, full, figure_software);
        check_none_after(central, boundary);
      end
      collect_log();
      expect_value("EvLinkLost entries after the software mask", logged(AKM_EV_LINK_LOST), 0);
      if (mode == "both") begin
        reg_write(AKM_CM_MASK, 32'h0);
        wait_mask(0, 8);
        wait_slots(100);
        collect_log();
      end
    end

    if (mode != "software") begin
      masks_before = mask_slots.size();
      failed_slot = int'(slot_number) + 2;
      fabric.dut.u_fault_bfm.hold_central_idle(central, failed_slot, int'(slot_number) + HeldSlots);
      for (int s = 0; s < 100 && mask_slots.size() == masks_before; s++) begin
        wait_slots(1);
        collect_log();
      end
      if (mask_slots.size() == masks_before) begin
        tb_fail("no automatic mask after the CM failed");
      end else begin
        boundary = mask_boundary(masks_before);
        measure_after_mask("automatic mask", boundary, failed_slot, full, figure_auto);
        check_none_after(central, boundary);
        check_failure_boundary(central, DefaultThreshold, boundary);
      end
      expect_value("EvCmMaskAuto entries", logged(AKM_EV_CM_MASK_AUTO, central), 1);
    end

    traffic_on = 0;
    finish(100000);
    collect_log();
    fabric.dut.u_fault_bfm.disarm();
    check_each_lost_cell(central);
    $display("tb: mask target figures at %s load: software %0.4f, automatic %0.4f", load_name,
             figure_software, figure_auto);
    $display("tb: ideal-mask model: %0d cells admitted, %0d dropped at a blocked VOQ, peak %0d cells in an IM",
             ideal.admitted, ideal.limit_drops, ideal.peak_im_cells);
  endtask

  // a failed CM under full load, with the error log read only after the run
  task automatic test_cm_failure_log();
    int central;
    int masks_before;
    int boundary;
    int count;
    logic [31:0] value;
    central = 2 % M;
    warm_up(FullLoad, 60);
    collect_log();
    log_entries.delete();
    masks_before = mask_slots.size();
    fabric.dut.u_fault_bfm.hold_central_idle(central, int'(slot_number) + 2,
                                      int'(slot_number) + HeldSlots);
    for (int s = 0; s < 100 && mask_slots.size() == masks_before; s++) wait_slots(1);
    if (mask_slots.size() == masks_before) begin
      tb_fail("no automatic mask after the CM failed");
      boundary = int'(slot_number);
    end else begin
      boundary = mask_boundary(masks_before);
    end
    wait_slots(30);
    traffic_on = 0;
    finish(200000);
    fabric.dut.u_fault_bfm.disarm();
    check_failure_boundary(central, DefaultThreshold, boundary);
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_COUNT), value);
    $display("tb: %0d log entries held after the run, log depth %0d, at most %0d for one CM",
             value, AKM_LOG_ENTRIES, failure_events());
    if (int'(value) > failure_events()) tb_fail("more log entries than one CM failure gives");
    collect_log();
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, count);
    expect_value("events lost before the log", count, 0);
    check_none_after(central, boundary);
    check_each_lost_cell(central);
    expect_value("EvCmMaskAuto entries", logged(AKM_EV_CM_MASK_AUTO, central), 1);
  endtask

  // at full load the count crosses with the cells of the second failed slot, at most six slots
  // lose cells, and the mask adds one event; otherwise fewer than a threshold of cells come
  // before the crossing slot and at most five slots follow
  function automatic int failure_events();
    if (shipped_size()) return FailureSlots * K + 1;
    return DefaultThreshold - 1 + (FailureSlots - 1) * K + 1;
  endfunction

  // the lost cells of the failed CM take its count to the threshold in a known cycle
  task automatic check_failure_boundary(int central, int threshold, int boundary);
    longint charge_cycle;
    int count;
    lost_crossing(central, threshold, charge_cycle, count);
    if (charge_cycle < 0) begin
      tb_fail($sformatf("lost cells of CM %0d did not reach the threshold %0d", central,
                        threshold));
    end else begin
      $display("tb: lost cells took CM %0d to %0d in cycle %0d", central, count, charge_cycle);
      expect_value("mask boundary slot after the failure", boundary,
                   boundary_of_charge(charge_cycle));
    end
  endtask

  // mask, unmask and mask one CM again, by software or by link errors
  task automatic test_remask();
    string mode;
    int central;
    int threshold;
    int count;
    logic [31:0] value;
    if (!$value$plusargs("mask=%s", mode)) mode = "software";
    central = 1;
    threshold = 6;
    warm_up(600, 40);
    reg_write(AKM_LINK_THRESHOLD, 32'(threshold));
    for (int round = 0; round < 2; round++) begin
      int masks_before;
      int boundary;
      int unmasked;
      int injected;
      masks_before = mask_slots.size();
      injected = injected_on(FaultLinkCrc, central);
      if (mode == "software") begin
        // a count below the threshold, so that the unmask has something to clear
        fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (central * K), threshold - 2);
        while (fabric.dut.u_fault_bfm.crc_budget != 0) wait_slots(1);
        wait_slots(4);
        mask_count(central, count);
        expect_value($sformatf("round %0d masking count of CM %0d before the mask", round,
                               central), count, threshold - 2);
        wait_cycles(int'($urandom_range(SlotCycles - 1)));
        reg_write(AKM_CM_MASK, 32'(1 << central));
        wait_mask(1 << central, 8);
      end else begin
        // exactly the threshold in errors, one short of it first
        fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (central * K), threshold - 1);
        while (fabric.dut.u_fault_bfm.crc_budget != 0) wait_slots(1);
        wait_slots(8);
        mask_count(central, count);
        expect_value($sformatf("round %0d masking count of CM %0d one short of the threshold",
                               round, central), count, threshold - 1);
        reg_read(AKM_CM_MASK_AUTO, value);
        expect_value($sformatf("round %0d CM_MASK_AUTO one short of the threshold", round),
                     int'(value), 0);
        fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (central * K), 1);
        wait_mask(1 << central, 40);
        reg_read(AKM_CM_MASK_AUTO, value);
        expect_value($sformatf("round %0d CM_MASK_AUTO at the threshold", round), int'(value),
                     1 << central);
      end
      if (mask_slots.size() == masks_before) begin
        tb_fail($sformatf("round %0d: no mask broadcast", round));
        continue;
      end
      boundary = mask_boundary(masks_before);
      wait_slots(40);
      collect_log();
      check_none_after(central, boundary);

      // unmask, and the counts of the CM start again from zero
      if (mode == "software") reg_write(AKM_CM_MASK, 32'h0);
      else reg_write(AKM_CM_MASK_AUTO, 32'(1 << central));
      wait_mask(0, 8);
      unmasked = int'(slot_number);
      mask_count(central, count);
      expect_value($sformatf("round %0d masking count of CM %0d after the unmask", round,
                             central), count, 0);
      for (int j = 0; j < K; j++) begin
        for (int kind = AKM_LINK_CRC; kind <= AKM_LINK_UNEXPECTED; kind++) begin
          ind_read(link_address(central, j, kind), value);
          if (value != 0) begin
            tb_fail($sformatf("round %0d LC(%0d,%0d) count %0d is %0d after the unmask", round,
                              central, j, kind, value));
          end
        end
      end
      wait_slots(40);
      collect_log();
      expect_at_least($sformatf("round %0d cells through CM %0d after the unmask", round,
                                central), cells_on_central(central, unmasked + 5,
                                                           int'(slot_number)), 1);
    end
    finish(60000);
    collect_log();
    check_lost_logged(central);
    expect_value("EvCmMaskAuto entries", logged(AKM_EV_CM_MASK_AUTO, central),
                 mode == "software" ? 0 : 2);
  endtask

  // open grants for an OM whose only cell of the IM took a regular grant in the same slot
  task automatic test_og_emptied();
    int covered;
    covered = 0;
    set_sinks(ReadyAlways, 100);
    if (Scheme != 2) tb_fail("og_emptied needs the CRRD-OG build");
    for (int round = 0; round < 120; round++) begin
      int first_slot;
      first_slot = int'(slot_number);
      send(0, N + int'($urandom_range(N - 1)));
      for (int h = 1; h < N; h++) send(h, int'($urandom_range(N - 1)));
      for (int p = N; p < P; p++) send(p, int'($urandom_range(N - 1)));
      wait_slots(30);
      for (int s = first_slot; s < int'(slot_number); s++) begin
        for (int r = 0; r < M; r++) begin
          int open_key;
          open_key = key_of(s, 0, r);
          if (!grant_open.exists(open_key) || !grant_open[open_key]) continue;
          for (int other = 0; other < M; other++) begin
            int other_key;
            other_key = key_of(s, 0, other);
            if (other == r || !regular_grant_om.exists(other_key)) continue;
            if (regular_grant_om[other_key] != 1) continue;
            if (!link_cells.exists(key_of(s + 1, 0, other))) continue;
            covered++;
            if (link_cells.exists(key_of(s + 1, 0, r))) begin
              foreach (dispatches[d]) begin
                if (dispatches[d].slot == s + 1 && dispatches[d].im == 0 &&
                    dispatches[d].link == r && dispatches[d].om == 1) begin
                  tb_fail($sformatf(
                  "open grant for OM 1 on link %0d in slot %0d moved a cell of an empty group",
                          r,
                          s
                          ));
                end
              end
            end
            if (accepted.exists(open_key) && link_cells.exists(key_of(s + 1, 0, r)) == 0) begin
              tb_fail($sformatf(
                      "IM 0 accepted an open grant on link %0d in slot %0d and sent nothing",
                                r, s));
            end
          end
        end
      end
    end
    $display("tb: %0d open grants met a group emptied by a regular grant of the same slot",
             covered);
    if (covered == 0) tb_fail("no open grant met an emptied group");
    finish(20000);
  endtask

  task automatic test_resync_race();
    int port;
    int resumed;
    // the hot port's VOQ limit drops are logged too and can fill the log
    require_full_log = 0;
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyRandom, 90);
    hot_port = int'($urandom_range(P - 1));
    hot_percent = 20;
    traffic_load = 700;
    traffic_on = 1;
    wait_slots(60);
    for (int round = 0; round < 12; round++) begin
      int count_before;
      port = round % 3 == 2 ? -1 : (round % 2 ? hot_port : int'($urandom_range(P - 1)));
      wait_cycles(int'($urandom_range(SlotCycles - 1)));
      count_before = delivered_to(port < 0 ? hot_port : port);
      if (port < 0) reg_write(AKM_RESYNC_CTRL, AKM_RESYNC_SCOPE_ALL << AKM_RESYNC_SCOPE_SHIFT);
      else reg_write(AKM_RESYNC_CTRL, 32'(port));
      wait_slots(40);
      resumed = delivered_to(port < 0 ? hot_port : port) - count_before;
      expect_at_least($sformatf("cells to port %0d within 40 slots of the resync", port < 0 ?
                                    hot_port : port), resumed, 1);
    end
    hot_port = -1;
    finish(100000);
    check_frozen();
    collect_log();
    expect_at_least("resync broadcasts", resyncs.size(), 12);
  endtask

  task automatic test_resync_parity();
    int port;
    int counted;
    int count_before;
    int restarts;
    set_sinks(ReadyAlways, 100);
    port = N + 2;
    traffic_load = 500;
    hot_port = port;
    hot_percent = 25;
    traffic_on = 1;
    wait_slots(40);
    fabric.dut.u_fault_bfm.corrupt_credits(P'(1) << port, 1);
    wait_slots(40);
    fault_counter(AKM_FAULT_CREDIT_PARITY, counted);
    expect_value("credit parity errors after a bad credit", counted, 1);
    expect_at_least("resyncs of the port after the bad credit", resyncs.size(), 1);
    count_before = delivered_to(port);
    wait_slots(40);
    expect_at_least("cells to the port after the resync", delivered_to(port) - count_before, 1);
    restarts = resyncs.size();
    fabric.dut.u_fault_bfm.corrupt_credits(P'(1) << port, 1,
                                           CreditReplyEpoch);
    reg_write(AKM_RESYNC_CTRL, 32'(port));
    wait_slots(60);
    collect_log();
    expect_value("replies corrupted to another epoch",
                 fabric.dut.u_fault_bfm.count(FaultCredit), 2);
    expect_at_least("EvResyncTimeout entries", logged(AKM_EV_RESYNC_TIMEOUT), 1);
    expect_at_least("resyncs after the timeout restart", resyncs.size() - restarts, 2);
    count_before = delivered_to(port);
    wait_slots(40);
    expect_at_least("cells to the port after the timeout restart", delivered_to(port
                    ) - count_before, 1);
    restarts = resyncs.size();
    fabric.dut.u_fault_bfm.corrupt_credits(P'(1) << port, 1,
                                           CreditReplyParity);
    reg_write(AKM_RESYNC_CTRL, 32'(port));
    wait_slots(60);
    fault_counter(AKM_FAULT_CREDIT_PARITY, counted);
    expect_value("credit parity errors after a bad reply", counted, 2);
    expect_at_least("resyncs after the bad reply", resyncs.size() - restarts, 2);
    count_before = delivered_to(port);
    wait_slots(40);
    expect_at_least("cells to the port after the bad reply", delivered_to(port) - count_before, 1);
    hot_port = -1;
    finish(100000);
    collect_log();
    expect_at_least("EvCreditParity entries at the port", logged(AKM_EV_CREDIT_PARITY, port), 2);
    check_frozen();
  endtask

  // Every lower egress port is resynchronized again as soon as its window ends, because each of
  // its replies has bad parity, and then the highest port sends one bad credit. A credit on the
  // bus in cycle x is detected in x + 1 and pending from x + 5, and a port request with no wider
  // request pending is broadcast within W + N*K + K - 2 cycles of that.
  localparam int FairWindowCycles = 56;
  localparam int FairDetectToPending = 4;
  localparam int FairBoundCycles = FairWindowCycles + N * K + K - 2;
  localparam int FairSettleSlots = 40;
  localparam int FairGiveUpSlots = 80;
  localparam int FairAfterSlots = 16;
  localparam int FairWindowSlots = 7;

  function automatic bit resync_covers(int scope, int index, int port);
    if (scope == AKM_RESYNC_SCOPE_PORT) return index == port;
    if (scope == AKM_RESYNC_SCOPE_OM) return index == port / N;
    return scope == AKM_RESYNC_SCOPE_ALL;
  endfunction

  function automatic bit credit_fault_on(int port, int first_slot, int last_slot);
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (fabric.dut.u_fault_bfm.records[e].kind == FaultCredit &&
          fabric.dut.u_fault_bfm.records[e].target == port &&
          fabric.dut.u_fault_bfm.records[e].slot >= first_slot &&
          fabric.dut.u_fault_bfm.records[e].slot <= last_slot) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic test_resync_fair();
    logic [P-1:0] lower;
    logic [31:0] value;
    int top;
    int request_slot;
    int request_cycle;
    int pending_cycle;
    int broadcast_cycle;
    int last_slot;
    int disarm_slot;
    int started;
    int rerequests;
    int missed;
    int in_wait;
    int short_pairs;
    bit served[int];
    require_full_log = 0;
    set_sinks(ReadyAlways, 100);
    top = P - 1;
    lower = '1;
    lower[top] = 1'b0;

    // one cell to every lower port, and every credit and reply of those ports with bad parity
    fabric.dut.u_fault_bfm.corrupt_credits(lower, -1, CreditEvery);
    for (int p = 0; p < top; p++) send(p + 1, p);
    wait_slots(FairSettleSlots);
    for (int p = 0; p < top; p++) begin
      if (!credit_fault_on(p, 0, int'(slot_number))) begin
        tb_fail($sformatf("no bad credit on port %0d after %0d slots", p, FairSettleSlots));
      end
    end

    // one cell to the highest port, whose credit message gets bad parity
    fabric.dut.u_fault_bfm.credit_ports[top] = 1'b1;
    send(0, top);
    request_slot = -1;
    started = int'(slot_number);
    while (request_slot < 0 && int'(slot_number) - started < FairGiveUpSlots) begin
      @(negedge clk);
      #0;
      if (credit_fault_on(top, started, int'(slot_number))) begin
        fabric.dut.u_fault_bfm.credit_ports[top] = 1'b0;
        request_slot = int'(slot_number);
        request_cycle = request_slot * SlotCycles + int'(fabric.im_slot_cycle[0]);
      end
    end
    if (request_slot < 0) begin
      tb_fail($sformatf("no credit message of port %0d within %0d slots", top, FairGiveUpSlots));
      fabric.dut.u_fault_bfm.disarm();
      return;
    end

    // the broadcast that covers the request, while the lower ports keep requesting
    pending_cycle = request_cycle + 1 + FairDetectToPending;
    broadcast_cycle = -1;
    while (broadcast_cycle < 0 && int'(slot_number) - request_slot < FairGiveUpSlots) begin
      @(negedge clk);
      if (fabric.dut.control.ctrl.resync_update &&
          resync_covers(int'(fabric.dut.control.ctrl.resync_scope),
                        int'(fabric.dut.control.ctrl.resync_index), top)) begin
        broadcast_cycle = int'(slot_number) * SlotCycles + int'(fabric.im_slot_cycle[0]);
      end
    end
    wait_slots(FairAfterSlots);
    last_slot = broadcast_cycle < 0 ? request_slot + FairGiveUpSlots - 1 :
        broadcast_cycle / SlotCycles;
    in_wait = 0;
    foreach (resyncs[e]) begin
      if (resyncs[e].slot >= pending_cycle / SlotCycles && resyncs[e].slot <= last_slot &&
          !resync_covers(resyncs[e].scope, resyncs[e].index, top)) begin
        in_wait++;
      end
    end
    if (broadcast_cycle < 0) begin
      tb_fail($sformatf(
              "port %0d request pending from cycle %0d (slot %0d) not broadcast by slot %0d, %0d other broadcasts meanwhile, bound %0d cycles",
              top, pending_cycle, pending_cycle / SlotCycles, last_slot, in_wait,
              FairBoundCycles));
    end else begin
      $display("tb: port %0d bad credit on the bus in cycle %0d, pending from cycle %0d (slot %0d), broadcast in cycle %0d (slot %0d), %0d other broadcasts in slots %0d to %0d",
               top, request_cycle, pending_cycle, pending_cycle / SlotCycles, broadcast_cycle,
               broadcast_cycle / SlotCycles, in_wait, pending_cycle / SlotCycles,
               broadcast_cycle / SlotCycles);
      $display("tb: port %0d waited %0d cycles and %0d slots, bound %0d cycles", top,
               broadcast_cycle - pending_cycle,
               broadcast_cycle / SlotCycles - pending_cycle / SlotCycles, FairBoundCycles);
      if (broadcast_cycle - pending_cycle > FairBoundCycles) begin
        tb_fail($sformatf("port %0d request pending from cycle %0d broadcast in cycle %0d, bound %0d cycles",
                          top, pending_cycle, broadcast_cycle, FairBoundCycles));
      end
    end
    disarm_slot = int'(slot_number);
    fabric.dut.u_fault_bfm.disarm();

    // every lower port asked again within the window of each of its broadcasts
    rerequests = 0;
    missed = 0;
    foreach (resyncs[e]) begin
      if (resyncs[e].scope != AKM_RESYNC_SCOPE_PORT || resyncs[e].index == top) continue;
      if (resyncs[e].slot + FairWindowSlots > disarm_slot) continue;
      served[resyncs[e].index] = 1;
      if (credit_fault_on(resyncs[e].index, resyncs[e].slot + 1,
                          resyncs[e].slot + FairWindowSlots - 1)) begin
        rerequests++;
      end else begin
        missed++;
        tb_fail($sformatf("port %0d broadcast in slot %0d with no bad reply in its window",
                          resyncs[e].index, resyncs[e].slot));
      end
    end
    $display("tb: %0d broadcasts of %0d lower ports each followed by a new request in its window",
             rerequests, served.size());
    expect_value("lower-port broadcasts without a new request", missed, 0);
    foreach (resyncs[e]) begin
      if (resyncs[e].scope != AKM_RESYNC_SCOPE_PORT) begin
        tb_fail($sformatf("resync of scope %0d in slot %0d", resyncs[e].scope, resyncs[e].slot));
      end
    end

    // pending requests end in clean replies, and no credit or cell is lost
    wait_slots(FairGiveUpSlots);
    finish(100000);
    check_frozen();
    short_pairs = 0;
    for (int im = 0; im < K; im++) begin
      for (int egress = 0; egress < P; egress++) begin
        voq_counter(im, AKM_VOQ_CREDITS, (egress % N) * K + egress / N, value);
        if (int'(value) != OmCellsPerPair) begin
          short_pairs++;
          tb_fail($sformatf("IM %0d holds %0d credits for port %0d after the drain", im, value,
                            egress));
        end
      end
    end
    expect_value("pairs without their credits after the drain", short_pairs, 0);
    collect_log();
  endtask

  task automatic test_r3_og_frozen();
    int port;
    int open_taken;
    // the hot port's VOQ limit drops are logged too and can fill the log
    require_full_log = 0;
    scoreboard.allow_limit_drops = 1;
    if (Scheme != 2) tb_fail("r3_og_frozen needs the CRRD-OG build");
    set_sinks(ReadyRandom, 95);
    port = 1;
    hot_port = port;
    hot_percent = 30;
    traffic_load = 800;
    traffic_on = 1;
    wait_slots(60);
    for (int round = 0; round < 16; round++) begin
      wait_cycles(int'($urandom_range(SlotCycles - 1)));
      if (round % 4 == 3)
        reg_write(AKM_RESYNC_CTRL, AKM_RESYNC_SCOPE_ALL << AKM_RESYNC_SCOPE_SHIFT);
      else reg_write(AKM_RESYNC_CTRL, 32'(port));
      wait_slots(int'($urandom_range(4, 20)));
    end
    hot_port = -1;
    finish(200000);
    check_frozen();
    open_taken = 0;
    foreach (dispatches[d]) begin
      if (dispatches[d].port == port && grant_open.exists(
              key_of(dispatches[d].slot - 1, dispatches[d].im, dispatches[d].link)
          ) && grant_open[key_of(dispatches[d].slot-1, dispatches[d].im, dispatches[d].link)]) begin
        open_taken++;
      end
    end
    expect_at_least("cells to the resynchronized port moved by open grants", open_taken, 1);
    collect_log();
  endtask

  task automatic test_r4_two_cms();
    logic [31:0] value;
    int count;
        set_sinks(ReadyAlways, 100);
    reg_write(AKM_IRQ_ENABLE, AKM_IRQ_THRESHOLD_MASK);
    for (int c = 0; c < 40; c++) begin
      for (int p = 0; p < P; p++) begin
        send(p, int'($urandom_range(P - 1)), (p == 3 && c % 2 == 0) ? FaultCrc : FaultNone);
      end
      wait_slots(2);
    end
    wait_slots(40);
    for (int r = 0; r < M; r++) begin
      mask_count(r, count);
      expect_value($sformatf("masking count of CM %0d after bad ingress cells", r), count, 0);
    end
    ind_read((AKM_SPACE_INGRESS << AKM_IND_SPACE_SHIFT) | (3 << AKM_IND_PORT_SHIFT) |
                 AKM_INGRESS_CRC_DROPS, value);
    expect_value("crc drops at ingress port 3", int'(value), 20);
    reg_write(AKM_LINK_THRESHOLD, 32'd4);
    traffic_load = 500;
    traffic_on = 1;
    fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (1 * K), 4);
    wait_slots(60);
    collect_log();
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after errors on CM 1", int'(value), 1 << 1);
    fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (2 * K), 4);
    wait_slots(60);
    collect_log();
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after errors on CM 2", int'(value), 1 << 1);
    reg_read(AKM_CM_MASK_EFFECTIVE, value);
    expect_value("CM_MASK_EFFECTIVE", int'(value), 1 << 1);
    expect_value("EvCmMaskAuto for CM 1", logged(AKM_EV_CM_MASK_AUTO, 1), 1);
    expect_value("EvCmThreshold for CM 2", logged(AKM_EV_CM_THRESHOLD, 2), 1);
    expect_value("EvCmMaskAuto for CM 2", logged(AKM_EV_CM_MASK_AUTO, 2), 0);
    reg_read(AKM_IRQ_STATUS, value);
    if ((value & AKM_IRQ_THRESHOLD_MASK) == 0) tb_fail("IRQ_STATUS.THRESHOLD clear");
    wait_cycles(2);
    if (irq !== 1'b1) tb_fail("irq low after a threshold crossing with its enable set");
    finish(60000);
    collect_log();
    check_lost_logged(1);
    check_lost_logged(2);
  endtask

  task automatic test_r5_sideband();
    logic [31:0] value;
    int central;
    central = 2;
    set_sinks(ReadyAlways, 100);
    reg_write(AKM_LINK_THRESHOLD, 32'd4);
    traffic_load = 500;
    traffic_on = 1;
    wait_slots(30);
    fabric.dut.u_fault_bfm.corrupt_link_source({K{1'b1}} << (central * K), 4);
    wait_slots(80);
    collect_log();
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after sideband faults", int'(value), 1 << central);
    finish(60000);
    collect_log();
    check_lost_logged(central);
  endtask

  task automatic test_r5_idle();
    logic [31:0] value;
    int central;
    int om;
    int first_slot;
    central = 1;
    om = 2;
    set_sinks(ReadyAlways, 100);
    reg_write(AKM_LINK_THRESHOLD, 32'd3);
    traffic_load = 600;
    hot_port = om * N;
    hot_percent = 40;
    traffic_on = 1;
    wait_slots(40);
    first_slot = int'(slot_number) + 2;
    fabric.dut.u_fault_bfm.hold_idle(central * K + om, first_slot, first_slot + 31);
    wait_slots(40);
    collect_log();
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after the held output", int'(value), 1 << central);
    expect_at_least("cells lost on the held output",
                    fabric.dut.u_fault_bfm.count(FaultLinkIdle), 3);
    hot_port = -1;
    wait_slots(40);
    finish(60000);
    collect_log();
    check_lost_logged(central);
  endtask

  task automatic test_c1_bad_grants();
    logic [31:0] value;
    int masks_before;
    int after_mask;
    int link_zero;
    set_sinks(ReadyAlways, 100);
    fabric.dut.u_fault_bfm.corrupt_grants(links_of_central_zero(), -1);
    traffic_load = 200;
    traffic_on = 1;
    for (int s = 0; s < 400; s++) begin
      if (s % 2 == 0) send(0, N + 1);
      wait_slots(1);
      if (s % 8 == 7) collect_log();
      if (mask_slots.size() > 0 && int'(slot_number) > mask_boundary(0) + 4) break;
    end
    fabric.dut.u_fault_bfm.disarm();
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after bad grants from CM 0", int'(value), 1);
    after_mask = 0;
    link_zero = 0;
    for (int s = 0; s < 60; s++) begin
      send(0, N + 1);
      wait_slots(1);
    end
    foreach (dispatches[d]) begin
      if (mask_slots.size() == 0 || dispatches[d].slot <= mask_boundary(0)) continue;
      if (dispatches[d].im == 0 && dispatches[d].port == N + 1) begin
        after_mask++;
        if (dispatches[d].link == 0) link_zero++;
      end
    end
    expect_at_least("cells of VOQ(0,1,1) moved after the mask", after_mask, 30);
    expect_value("cells of VOQ(0,1,1) moved on link 0 after the mask", link_zero, 0);
    finish(60000);
    collect_log();
    expect_value("EvCmMaskAuto for CM 0", logged(AKM_EV_CM_MASK_AUTO, 0), 1);
  endtask

  function automatic logic [K*M-1:0] links_of_central_zero();
    logic [K*M-1:0] links;
    links = '0;
    for (int i = 0; i < K; i++) links[i*M] = 1'b1;
    return links;
  endfunction

  task automatic test_c2_unexpected();
    logic [31:0] value;
    int central;
    int source_om;
    int target_om;
    int resync_before;
    bit om_resync;
    central = 0;
    source_om = 1;
    target_om = 3;
    set_sinks(ReadyAlways, 100);
    resync_before = resyncs.size();
    fabric.dut.u_fault_bfm.copy_cells(central * K + source_om, central * K + target_om, 1);
    for (int c = 0; c < 40 && fabric.dut.u_fault_bfm.copy_budget != 0; c++) begin
      send(c % P, source_om * N + c % N);
      wait_slots(6);
    end
    expect_value("cells copied", fabric.dut.u_fault_bfm.count(FaultLinkCopy),
                 1);
    wait_slots(30);
    om_resync = 0;
    for (int e = resync_before; e < resyncs.size(); e++) begin
      if (resyncs[e].scope == AKM_RESYNC_SCOPE_OM && resyncs[e].index == target_om) om_resync = 1;
    end
    if (!om_resync) tb_fail($sformatf("no resync of the ports of OM %0d", target_om));
    ind_read(link_address(central, target_om, AKM_LINK_UNEXPECTED), value);
    expect_value("unexpected cells counted at the target link", int'(value), 1);
    for (int c = 0; c < 20; c++) begin
      send(c % P, target_om * N + c % N);
      wait_slots(2);
    end
    finish(20000);
    collect_log();
    expect_value("EvLinkUnexpected at the target link",
                 logged(AKM_EV_LINK_UNEXPECTED, central * 8 + target_om), 1);
    for (int h = 0; h < N; h++) begin
      expect_at_least($sformatf("cells delivered to port %0d", target_om * N + h),
                      delivered_to(target_om * N + h), 1);
    end
  endtask

  task automatic test_sram_sbe();
    logic [31:0] value;
    set_sinks(ReadyRandom, 70);
    traffic_load = 700;
    traffic_on = 1;
    wait_slots(40);
    for (int round = 0; round < 20; round++) begin
      for (int row = 0; row < 256; row++) begin
        fabric.dut.u_fault_bfm.flip_im_bit(0, 2 * (round % CellBeats), row,
                                           (row * 7 + round) % 256);
      end
      wait_slots(4);
    end
    finish(40000);
    ind_read((AKM_SPACE_IM_BUFFER << AKM_IND_SPACE_SHIFT) | (0 << AKM_IND_MODULE_SHIFT) |
                 AKM_BUFFER_SBE, value);
    expect_at_least("corrected single-bit errors in IM 0", int'(value), 1);
    ind_read((AKM_SPACE_IM_BUFFER << AKM_IND_SPACE_SHIFT) | (0 << AKM_IND_MODULE_SHIFT) |
                 AKM_BUFFER_DBE, value);
    expect_value("uncorrectable words in IM 0", int'(value), 0);
  endtask

  function automatic logic [K*M-1:0] links_of_central(int central);
    logic [K*M-1:0] links;
    links = '0;
    for (int i = 0; i < K; i++) links[i*M+central] = 1'b1;
    return links;
  endfunction

  function automatic int grant_faults(int first_slot, int last_slot, int central = -1,
                                      int im = -1);
    int total;
    total = 0;
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (fabric.dut.u_fault_bfm.records[e].kind != FaultGrant) continue;
      if (fabric.dut.u_fault_bfm.records[e].slot < first_slot ||
          fabric.dut.u_fault_bfm.records[e].slot > last_slot)
        continue;
      if (central >= 0 && fabric.dut.u_fault_bfm.records[e].target % M != central) continue;
      if (im >= 0 && fabric.dut.u_fault_bfm.records[e].target / M != im) continue;
      total++;
    end
    return total;
  endfunction

  // first slot at which a mask change takes effect, from the cycle of the charge that crossed
  function automatic int boundary_of_charge(longint charge_cycle);
    return int'((charge_cycle + ChargeToDecision + DecisionToBroadcast) / SlotCycles) +
        MaskDelaySlots;
  endfunction

  // the IM charges a bad grant in cycle 5 of its phase-2 slot and the CM its missing accept
  // in cycle 7, so the cycle and count of the charge that takes the CM to the threshold
  function automatic void grant_crossing(int central, int first_slot, int last_slot, int start,
                                         int threshold, output longint charge_cycle,
                                         output int count);
    count = start;
    charge_cycle = -1;
    for (int s = first_slot; s <= last_slot; s++) begin
      int corrupted;
      corrupted = grant_faults(s, s, central);
      count += corrupted;
      if (count >= threshold) begin
        charge_cycle = longint'(s) * SlotCycles + GrantChargeCycle;
        return;
      end
      count += corrupted;
      if (count >= threshold) begin
        charge_cycle = longint'(s) * SlotCycles + AcceptChargeCycle;
        return;
      end
    end
  endfunction

  // cells lost on the outputs of a CM charge it in cycle x = 8s + r + 5 of their data slot
  function automatic void lost_crossing(int central, int threshold, output longint charge_cycle,
                                        output int count);
    int lost_in_slot[int];
    count = 0;
    charge_cycle = -1;
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (fabric.dut.u_fault_bfm.records[e].kind != FaultLinkIdle) continue;
      if (fabric.dut.u_fault_bfm.records[e].target / K != central) continue;
      if (lost_in_slot.exists(fabric.dut.u_fault_bfm.records[e].data_slot)) begin
        lost_in_slot[fabric.dut.u_fault_bfm.records[e].data_slot]++;
      end else begin
        lost_in_slot[fabric.dut.u_fault_bfm.records[e].data_slot] = 1;
      end
    end
    foreach (lost_in_slot[s]) begin
      count += lost_in_slot[s];
      if (count >= threshold) begin
        charge_cycle = longint'(s) * SlotCycles + central + LostChargeOffset;
        return;
      end
    end
  endfunction

  // every IM sends to its own OM, so every CM grants every IM in every slot
  task automatic identity_traffic(int slots);
    for (int s = 0; s < slots; s++) begin
      for (int p = 0; p < P; p++) send(p, p);
      wait_slots(1);
    end
  endtask

  // bursts of bad grants from one CM in consecutive slots, below and then across the threshold
  task automatic test_mask_count_burst();
    int central;
    int first_slot;
    int last_slot;
    int corrupted;
    int count;
    int threshold;
    int first_count;
    int crossed_count;
    longint charge_cycle;
    int masks_before;
    logic [31:0] value;
    central = 1;
    set_sinks(ReadyAlways, 100);
    reg_write(AKM_LINK_THRESHOLD, 32'd0);
    fork
      identity_traffic(120);
    join_none
    wait_slots(20);

    // below the threshold: every charge of simultaneous grants is counted
    first_slot = int'(slot_number) + 1;
    last_slot  = first_slot + 3;
    fabric.dut.u_fault_bfm.corrupt_grants_in_slots(links_of_central(central), first_slot, last_slot, 1);
    for (int s = 0; s < 12; s++) begin
      wait_slots(1);
      collect_log();
    end
    fabric.dut.u_fault_bfm.disarm();
    corrupted = grant_faults(first_slot, last_slot, central);
    expect_at_least("grants of the CM corrupted in the first burst", corrupted, 4 * K);
    mask_count(central, count);
    expect_value($sformatf("masking count of CM %0d after the first burst", central), count,
                 GrantFaultCharges * corrupted);
    for (int r = 0; r < M; r++) begin
      if (r == central) continue;
      mask_count(r, value);
      expect_value($sformatf("masking count of CM %0d", r), int'(value), 0);
    end

    // across the threshold: two slots of charges beyond the first burst
    first_count = count;
    threshold = count + GrantFaultCharges * 2 * K;
    reg_write(AKM_LINK_THRESHOLD, 32'(threshold));
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO below the threshold", int'(value), 0);
    masks_before = mask_slots.size();
    first_slot = int'(slot_number) + 1;
    last_slot  = first_slot + 5;
    fabric.dut.u_fault_bfm.corrupt_grants_in_slots(links_of_central(central), first_slot, last_slot, 1);
    for (int s = 0; s < 12; s++) begin
      wait_slots(1);
      collect_log();
    end
    fabric.dut.u_fault_bfm.disarm();
    grant_crossing(central, first_slot, last_slot, count, threshold, charge_cycle, crossed_count);
    $display("tb: threshold %0d reached by the charge of cycle %0d, count %0d", threshold,
             charge_cycle, crossed_count);
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO after the second burst", int'(value), 1 << central);
    if (charge_cycle < 0) begin
      tb_fail("the second burst did not reach the threshold");
    end else if (mask_slots.size() == masks_before) begin
      tb_fail("no mask broadcast after the crossing");
    end else begin
      expect_value("mask boundary slot", mask_boundary(masks_before),
                   boundary_of_charge(charge_cycle));
      check_grants_end(central, mask_boundary(masks_before));
    end
    mask_count(central, count);
    expect_value($sformatf("masking count of CM %0d after the second burst", central), count,
                 first_count + GrantFaultCharges * grant_faults(first_slot, last_slot, central));
    collect_log();
    expect_value("EvCmMaskAuto entries", logged(AKM_EV_CM_MASK_AUTO, central), 1);
    foreach (log_entries[e]) begin
      if (log_entries[e].code == AKM_EV_CM_MASK_AUTO) begin
        expect_value("EvCmMaskAuto detail, the masking count", log_entries[e].detail,
                     crossed_count);
        expect_value("EvCmMaskAuto slot stamp", log_entries[e].slot,
                     int'((charge_cycle + ChargeToDecision) / SlotCycles));
      end
    end
    check_event_total(GrantFaultCharges * grant_faults(0, int'(slot_number)) + 1);
    wait fork;
    finish(40000);
    collect_log();
  endtask

  // every event was collected, overflowed at the log or was lost on the way
  task automatic check_event_total(int events);
    int merge_lost;
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, merge_lost);
    $display("tb: %0d events collected, %0d overflowed at the log, %0d lost before it",
             log_entries.size(), log_overflow, merge_lost);
    expect_value("events collected, overflowed or lost", log_entries.size() + log_overflow +
                 merge_lost, events);
  endtask

  // CM(r) grants up to slot S-1 and never from S on
  task automatic check_grants_end(int central, int boundary);
    int late;
    int last;
    late = 0;
    last = -1;
    foreach (grant_seen[key]) begin
      int slot;
      slot = key / (MaxModules * MaxModules);
      if (key % MaxModules != central) continue;
      if (slot >= boundary) late++;
      else if (slot > last) last = slot;
    end
    expect_value($sformatf("grants of CM %0d from the boundary slot %0d on", central, boundary),
                 late, 0);
    $display("tb: last grant of CM %0d in slot %0d", central, last);
  endtask

  // every grant of IM 0 bad in consecutive slots while its event lane is busy with ingress
  // discards, so that a link's next grant error meets its previous one still waiting
  task automatic test_mask_count_pending();
    int burst_slots;
    int first_slot;
    int last_slot;
    int threshold;
    int total;
    int ingress_bad;
    int masked;
    int count;
    int overflow;
    int merge_lost;
    logic [31:0] value;
    burst_slots = 3;
    threshold = GrantFaultCharges * burst_slots;
    require_full_log = 0;
    set_sinks(ReadyAlways, 100);
    reg_write(AKM_AUTO_MASK_LIMIT, 32'(M));
    reg_write(AKM_LINK_THRESHOLD, 32'(threshold));
    ingress_bad = 0;

    // IM 0 alone: good cells from its odd ports and bad-CRC cells from its even ports
    first_slot = int'(slot_number) + 7;
    last_slot  = first_slot + burst_slots - 1;
    fabric.dut.u_fault_bfm.corrupt_grants_in_slots({M{1'b1}}, first_slot, last_slot, 1);
    for (int s = 0; s < burst_slots + 8; s++) begin
      for (int h = 0; h < N; h++) begin
        if (h % 2 == 1 || s < 6) begin
          send(h, int'($urandom_range(P - 1)));
        end else begin
          send(h, int'($urandom_range(P - 1)), FaultCrc);
          ingress_bad++;
        end
      end
      wait_slots(1);
    end
    wait_slots(12);
    fabric.dut.u_fault_bfm.disarm();

    total = 0;
    masked = 0;
    for (int r = 0; r < M; r++) begin
      int corrupted;
      corrupted = grant_faults(first_slot, last_slot, r, 0);
      total += corrupted;
      $display("tb: %0d grants of link LI(0,%0d) corrupted in slots %0d to %0d", corrupted, r,
               first_slot, last_slot);
      mask_count(r, count);
      expect_value($sformatf("masking count of CM %0d", r), count, GrantFaultCharges * corrupted);
      if (GrantFaultCharges * corrupted >= threshold) masked |= 1 << r;
    end
    expect_at_least("links with a bad grant in every slot of the burst", $countones(masked), 1);
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO, the CMs at the threshold", int'(value), masked);

    // every event is held or counted as lost
    log_state(count, overflow);
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, merge_lost);
    fault_counter(AKM_FAULT_GRANT_PARITY, value);
    $display("tb: %0d grant parity and %0d lost events counted", value, merge_lost);
    expect_value("events held, overflowed or lost on the way", count + overflow + merge_lost,
                 ingress_bad + GrantFaultCharges * total + $countones(masked));

    reg_write(AKM_CM_MASK_AUTO, 32'(masked));
    wait_mask(0, 8);
    finish(40000);
  endtask

  task automatic log_state(output int count, output int overflow);
    logic [31:0] value;
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_COUNT), value);
    count = int'(value);
    ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_OVERFLOW), value);
    overflow = int'(value);
  endtask

  // entries 0 to count-1 without popping them
  task automatic read_entries(int count, ref log_entry_t entries[$]);
    logic [31:0] word0;
    logic [31:0] word1;
    entries.delete();
    for (int e = 0; e < count; e++) begin
      log_entry_t entry;
      ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE + 2 * e), word0);
      ind_read(fault_address(AKM_FAULT_LOG, AKM_LOG_ENTRY_BASE + 2 * e + 1), word1);
      entry.slot = int'((word0 & AKM_LOG_SLOT_MASK) >> AKM_LOG_SLOT_SHIFT);
      entry.code = int'((word0 & AKM_LOG_CODE_MASK) >> AKM_LOG_CODE_SHIFT);
      entry.location = int'((word0 & AKM_LOG_LOCATION_MASK) >> AKM_LOG_LOCATION_SHIFT);
      entry.detail = int'((word1 & AKM_LOG_DETAIL_MASK) >> AKM_LOG_DETAIL_SHIFT);
      entries.push_back(entry);
    end
  endtask

  // bursts of simultaneous events from many sources, the log read only between them
  task automatic test_lost_events();
    int depth;
    int bad_slots;
    int first_slot;
    int events;
    int stored;
    int dropped;
    int count;
    int overflow;
    int popped;
    int per_port[int];
    int link_faults;
    int merge_lost;
    int lost_before;
    int reached;
    int held;
    log_entry_t entries[$];
    depth = AKM_LOG_ENTRIES;
    bad_slots = 6;
    require_full_log = 0;
    set_sinks(ReadyAlways, 100);
    // no mask or threshold events
    reg_write(AKM_LINK_THRESHOLD, 32'd0);
    wait_slots(4);
    log_state(count, overflow);
    expect_value("log entries before the bursts", count, 0);

    // every ingress port discards a bad-CRC cell in the same cycles
    first_slot = int'(slot_number);
    for (int b = 0; b < bad_slots; b++) begin
      for (int p = 0; p < P; p++) send(p, int'($urandom_range(P - 1)), FaultCrc);
      wait_slots(1);
    end
    wait_slots(20);
    events = P * bad_slots;
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, merge_lost);
    $display("tb: %0d ingress events, %0d lost before the log", events, merge_lost);
    reached = events - merge_lost;
    stored = reached < depth ? reached : depth;
    dropped = reached - stored;
    log_state(count, overflow);
    expect_value("log entries after the ingress burst", count, stored);
    expect_value("LOG_OVERFLOW after the ingress burst", overflow, dropped);
    read_entries(count, entries);
    foreach (entries[e]) begin
      if (entries[e].code != AKM_EV_INGRESS_CRC || entries[e].location >= P ||
          entries[e].slot < first_slot || entries[e].slot > first_slot + bad_slots + 2) begin
        tb_fail($sformatf("entry %0d: code 0x%02h location %0d slot %0d after the ingress burst",
                          e, entries[e].code, entries[e].location, entries[e].slot));
      end else begin
        per_port[entries[e].location] = per_port.exists(entries[e].location) ?
            per_port[entries[e].location] + 1 : 1;
      end
    end
    foreach (per_port[p]) begin
      if (per_port[p] > bad_slots) tb_fail($sformatf("port %0d logged %0d times", p, per_port[p]));
    end

    // release half of the log, then every link carries cells with a bad CRC
    popped = depth / 2 < count ? depth / 2 : count;
    held = count - popped;
    ind_write(fault_address(AKM_FAULT_LOG, AKM_LOG_POP), 32'(depth / 2));
    traffic_load = 600;
    traffic_on = 1;
    wait_slots(10);
    fabric.dut.u_fault_bfm.corrupt_link_crc('1, 4 * M * K);
    while (fabric.dut.u_fault_bfm.crc_budget != 0) wait_slots(1);
    traffic_on = 0;
    finish(40000);
    link_faults = fabric.dut.u_fault_bfm.count(FaultLinkCrc);
    // each bad cell gives EvLinkCrc at the OM link and EvEgressBadCell at the port
    events = 2 * link_faults;
    lost_before = merge_lost;
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, merge_lost);
    $display("tb: %0d link events, %0d lost before the log", events, merge_lost - lost_before);
    reached = events - (merge_lost - lost_before);
    stored = reached < depth - held ? reached : depth - held;
    dropped += reached - stored;
    log_state(count, overflow);
    expect_value("log entries after the link burst", count, held + stored);
    expect_value("LOG_OVERFLOW after the link burst", overflow, dropped);
    expect_at_least("events that found the log full", overflow, 1);
    for (int p = 0; p < P; p++) begin
      logic [31:0] value;
      ind_read((AKM_SPACE_INGRESS << AKM_IND_SPACE_SHIFT) | (p << AKM_IND_PORT_SHIFT) |
               AKM_INGRESS_CRC_DROPS, value);
      if (int'(value) != bad_slots) begin
        tb_fail($sformatf("port %0d counted %0d CRC drops, expected %0d", p, value, bad_slots));
      end
    end
  endtask

  // a stalled egress port reads two cells into its FIFO and output register
  localparam int EgressReadAhead = 2;

  // broadcasts covering one port are at least this many slots apart
  localparam int ResyncWindowSlots = 7;

  // ingress port of every cell that starts on one egress port
  int order_port = -1;
  int order_sources[$];
  int order_beats = 0;

  always @(negedge clk) begin
    if (order_port >= 0 && !internal_reset && fabric.m_axis_tvalid[order_port] &&
        fabric.m_axis_tready[order_port]) begin
      if (order_beats % CellBeats == 0) begin
        order_sources.push_back(int'(fabric.m_axis_tdata[order_port][8*SourceByte+:32]));
      end
      order_beats++;
    end
  end

  task automatic voq_counter(int im, int kind, int voq, output int value);
    logic [31:0] data;
    ind_read((AKM_SPACE_VOQ << AKM_IND_SPACE_SHIFT) | (im << AKM_IND_MODULE_SHIFT) |
                 (kind << AKM_IND_KIND_SHIFT) | voq, data);
    value = int'(data);
  endtask

  // a bad-CRC cell from every idle ingress port in every slot
  int busy_cells = 0;

  task automatic busy_lanes(int slots);
    for (int s = 0; s < slots; s++) begin
      for (int p = 0; p < P; p++) begin
        if (fabric.source_control[p].pending.size() == 0) begin
          send(p, int'($urandom_range(P - 1)), FaultCrc);
          busy_cells++;
        end
      end
      wait_slots(1);
    end
  endtask

  // cells sent from IM i to the port under test, none above the pair's 8 credits
  function automatic int resync_cells(int im);
    return im == 0 ? 6 : 1 + (im * 2) % 5;
  endfunction

  // two credit messages with bad parity, a slot apart, while the log is full and the ingress
  // discards of every port keep the event lanes busy, so that their events are lost and only the
  // request bits can start and restart the resync
  task automatic test_resync_lost_event();
    log_entry_t held[$];
    log_entry_t after[$];
    int port;
    int voq;
    int count;
    int overflow_before;
    int lost_before;
    int parity_before;
    int overflow;
    int lost;
    int parity;
    int resyncs_before;
    int value;
    int started;
    int bad_credits;
    int fault_slots[$];
    int window_end;
    require_full_log = 0;
    set_sinks(ReadyAlways, 100);
    if (N < 3) tb_fail("resync_lost_event needs at least 3 ports per module");
    port = N + N - 2;
    voq = (port % N) * K + port / N;
    order_port = port;

    // fill the error log with ingress discards and keep it full
    for (int round = 0; round < 16; round++) begin
      for (int p = 0; p < P; p++) send(p, int'($urandom_range(P - 1)), FaultCrc);
      wait_slots(4);
      log_state(count, overflow_before);
      if (count == AKM_LOG_ENTRIES) break;
    end
    expect_value("log entries before the bad credits", count, AKM_LOG_ENTRIES);
    read_entries(count, held);
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, lost_before);
    fault_counter(AKM_FAULT_CREDIT_PARITY, parity_before);
    resyncs_before = resyncs.size();

    // the first two cells at the stalled port are IM 0's, read into its egress FIFO a slot
    // apart, and both their credit messages are corrupted
    fabric.sink_control[port].mode = ReadyStalled;
    fabric.dut.u_fault_bfm.corrupt_credits(P'(1) << port, EgressReadAhead);
    fork
      busy_lanes(30);
    join_none
    wait_slots(2);
    for (int c = 0; c < resync_cells(0); c++) send(c % 2, port);
    wait_slots(4);
    for (int i = 1; i < K; i++) begin
      for (int c = 0; c < resync_cells(i); c++) send(i * N + c % 2, port);
    end
    started = int'(slot_number);
    while (fabric.dut.u_fault_bfm.count(FaultCredit) < EgressReadAhead &&
           int'(slot_number) - started < 60) begin
      wait_slots(1);
    end
    wait fork;
    wait_slots(40);

    // one resync per bad message, broadcast in its slot or the next, or when the window of the
    // previous broadcast ends
    foreach (fabric.dut.u_fault_bfm.records[e]) begin
      if (fabric.dut.u_fault_bfm.records[e].kind == FaultCredit) begin
        fault_slots.push_back(fabric.dut.u_fault_bfm.records[e].slot);
        expect_value("source IM of a bad credit", fabric.dut.u_fault_bfm.records[e].tag, 0);
      end
    end
    expect_value("bad credit messages injected", fault_slots.size(), EgressReadAhead);
    expect_value("resync broadcasts after the bad credits", resyncs.size() - resyncs_before,
                 fault_slots.size());
    for (int e = 0; e < fault_slots.size() && resyncs_before + e < resyncs.size(); e++) begin
      resync_t item;
      item = resyncs[resyncs_before+e];
      $display("tb: bad credit in slot %0d, resync of scope %0d index %0d broadcast in slot %0d",
               fault_slots[e], item.scope, item.index, item.slot);
      if (item.scope != AKM_RESYNC_SCOPE_PORT || item.index != port) begin
        tb_fail($sformatf("resync %0d of scope %0d index %0d, expected port %0d", e, item.scope,
                          item.index, port));
      end
      // a request for a port still in the window of its last broadcast waits for the window
      if (e > 0 && fault_slots[e] < window_end) begin
        if (item.slot != window_end) begin
          tb_fail($sformatf("resync broadcast in slot %0d for a bad credit in slot %0d, expected %0d",
                            item.slot, fault_slots[e], window_end));
        end
      end else if (item.slot < fault_slots[e] || item.slot > fault_slots[e] + 1) begin
        tb_fail($sformatf("resync broadcast in slot %0d for a bad credit in slot %0d", item.slot,
                          fault_slots[e]));
      end
      window_end = item.slot + ResyncWindowSlots;
    end

    // every event raised since the log filled is lost and counted
    log_state(count, overflow);
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, lost);
    fault_counter(AKM_FAULT_CREDIT_PARITY, parity);
    expect_value("log entries while the log is full", count, AKM_LOG_ENTRIES);
    $display("tb: %0d events lost on the way and %0d at the full log, %0d of %0d bad credit events reached the fault manager",
             lost - lost_before, overflow - overflow_before, parity - parity_before,
             fault_slots.size());
    bad_credits = fault_slots.size();
    expect_at_least("events lost since the log filled", lost - lost_before + overflow -
                    overflow_before, busy_cells + bad_credits);
    if (lost - lost_before + overflow - overflow_before > busy_cells + 2 * bad_credits) begin
      tb_fail("more events lost than the discards, the bad credits and the resyncs raised");
    end
    read_entries(count, after);
    foreach (after[e]) begin
      if (after[e].slot != held[e].slot || after[e].code != held[e].code ||
          after[e].location != held[e].location || after[e].detail != held[e].detail) begin
        tb_fail($sformatf("log entry %0d changed while the log was full", e));
        break;
      end
    end

    // every pair holds 8 credits less its cells in the OM, which the stalled port keeps
    for (int i = 0; i < K; i++) begin
      voq_counter(i, AKM_VOQ_CREDITS, voq, value);
      expect_value($sformatf("IM %0d credits for port %0d after the resync", i, port), value,
                   OmCellsPerPair - resync_cells(i) + (i == 0 ? EgressReadAhead : 0));
      voq_counter(i, AKM_VOQ_OCCUPANCY, voq, value);
      expect_value($sformatf("IM %0d cells waiting for port %0d", i, port), value, 0);
    end

    // the port runs again, its first two cells from IM 0, and carries more than its credits
    fabric.sink_control[port].mode = ReadyAlways;
    for (int i = 0; i < K; i++) begin
      for (int c = 0; c < 2 * OmCellsPerPair; c++) send(i * N + c % N, port);
    end
    finish(100000);
    if (order_sources.size() < EgressReadAhead) begin
      tb_fail("the port sent fewer than two cells after its release");
    end else begin
      for (int c = 0; c < EgressReadAhead; c++) begin
        expect_value($sformatf("IM of cell %0d on the released port", c), order_sources[c] / N, 0);
      end
    end
    expect_value("cells delivered to the port", delivered_to(port),
                 resync_total() + K * 2 * OmCellsPerPair);
    expect_value("resync broadcasts in the test", resyncs.size() - resyncs_before, bad_credits);
    check_frozen();
    for (int i = 0; i < K; i++) begin
      voq_counter(i, AKM_VOQ_CREDITS, voq, value);
      expect_value($sformatf("IM %0d credits for port %0d after the drain", i, port), value,
                   OmCellsPerPair);
    end
    collect_log();
  endtask

  function automatic int resync_total();
    int total;
    total = 0;
    for (int i = 0; i < K; i++) total += resync_cells(i);
    return total;
  endfunction

  // cells a stalled port holds in the OM, and cells left waiting for credits in the IM
  localparam int HeldCells = 6;
  localparam int WaitingCells = 4;

  // beats and code words corrected in each cell of the first SECDED round
  localparam int SbeBeats = 2;
  localparam int SbeWords = 3;

  // stored bits of an OM buffer bank, flipped in every row through the macro models
  localparam int OmLaneRows = K * N * OmCellsPerPair / 2;
  localparam int MacroPairRows = 256;
  localparam int OmMacroPairs = (OmLaneRows + MacroPairRows - 1) / MacroPairRows;

  int   om_flip_module = -1;
  int   om_flip_bank = 0;
  int   om_flip_column = 0;
  event om_flip_request;

  for (genvar j = 0; j < K; j++) begin : g_om_flip
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar pair = 0; pair < OmMacroPairs; pair++) begin : g_pair
        localparam int PairRows = OmLaneRows - pair * MacroPairRows < MacroPairRows ?
            OmLaneRows - pair * MacroPairRows : MacroPairRows;

        always @(om_flip_request) begin
          if (om_flip_module == j && om_flip_bank == b) begin
            for (int row = 0; row < PairRows; row++) begin
              fabric.dut.g_om[j].u_output_module.u_cell_buffer.gen_bank[b].u_ram.gen_pair[pair]
                  .gen_wide[0].gen_macro.u_macro.flip_bit(row, om_flip_column);
            end
          end
        end
      end
    end
  end

  // word bit of data bit d of a beat, as the buffer stores it in four (72,64) code words
  function automatic int word_bit(int data_bit);
    return data_bit / 64 * 72 + data_bit % 64;
  endfunction

  // both banks of one beat, so that every stored cell is hit whatever its lane
  task automatic flip_om_beat(int om, int beat, int data_bit);
    for (int lane = 0; lane < 2; lane++) begin
      om_flip_module = om;
      om_flip_bank = 2 * beat + lane;
      om_flip_column = word_bit(data_bit);
      ->om_flip_request;
      @(posedge clk);
    end
    om_flip_module = -1;
  endtask

  task automatic flip_im_beat(int im, int beat, int data_bit);
    for (int lane = 0; lane < 2; lane++) begin
      for (int row = 0; row < ImCellCapacity / 2; row++) begin
        fabric.dut.u_fault_bfm.flip_im_bit(im, 2 * beat + lane, row, word_bit(data_bit));
      end
    end
  endtask

  task automatic buffer_counter(int space, int index, int item, output int value);
    logic [31:0] data;
    ind_read((space << AKM_IND_SPACE_SHIFT) | (index << AKM_IND_MODULE_SHIFT) | item, data);
    value = int'(data);
  endtask

  task automatic egress_counter(int port, int item, output int value);
    logic [31:0] data;
    ind_read((AKM_SPACE_EGRESS << AKM_IND_SPACE_SHIFT) | (port << AKM_IND_PORT_SHIFT) | item, data);
    value = int'(data);
  endtask

  // traffic that leaves one IM and one OM alone
  bit secded_background = 0;

  task automatic background(int quiet_im, int quiet_om, int load);
    while (secded_background) begin
      for (int p = 0; p < P; p++) begin
        if (p / N != quiet_im && int'($urandom_range(999)) < load) begin
          int dest;
          do dest = int'($urandom_range(P - 1)); while (dest / N == quiet_om);
          send(p, dest);
        end
      end
      wait_slots(1);
    end
  endtask

  // the tags of cells of one round still held by the scoreboard
  function automatic int undelivered(ref int tags[$]);
    int count;
    count = 0;
    foreach (tags[e]) if (scoreboard.records.exists(tags[e])) count++;
    return count;
  endfunction

  // SECDED errors in the OM buffer under the cells of a stalled port, and in the IM buffer under
  // the cells that wait for its credits, while other ports carry traffic
  task automatic test_secded();
    int quiet_im;
    int om;
    int port;
    int tags[$];
    int value;
    int om_sbe;
    int om_dbe;
    int im_dbe;
    int discarded;
    int with_tuser;
    int masking;
    int poisoned;
    int lost;
    require_full_log = 1;
    quiet_im = K / 2;
    om = 1;
    port = om * N + 1;
    set_sinks(ReadyRandom, 90);
    secded_background = 1;
    fork
      background(quiet_im, om, 400);
    join_none
    wait_slots(20);

    // round 0 holds cells for ports N+1 and N+2, whose readers take beats 3 and 2 in the same
    // cycle, and flips one word of beat 2 and two words of beat 3, so that both readers correct
    // in one cycle; rounds 1 and 2 flip two bits of beat 0 and of beat 3 under the cells held
    // for port N+1; no round hits the two cells that a stalled port has read ahead
    for (int round = 0; round < 3; round++) begin
      int beat;
      int ports;
      beat  = round == 1 ? 0 : 3;
      ports = round == 0 ? 2 : 1;
      tags.delete();
      for (int q = 0; q < ports; q++) begin
        fabric.sink_control[port+q].mode = ReadyStalled;
        for (int c = 0; c < HeldCells; c++) begin
          akm_cell item;
          int source;
          source = (quiet_im + 1 + c % (K - 1)) % K * N + (c + q) % N;
          item = scoreboard.make_cell(source, om, (port + q) % N);
          scoreboard.queued(item);
          fabric.source_control[source].pending.push_back(item);
          tags.push_back(item.tag);
        end
      end
      wait_slots(30);
      if (round == 0) begin
        flip_om_beat(om, 2, 9);
        flip_om_beat(om, 3, 9);
        flip_om_beat(om, 3, 100);
      end else begin
        flip_om_beat(om, beat, 9);
        flip_om_beat(om, beat, 40);
      end
      if (round == 2) foreach (tags[e]) lost_tags[tags[e]] = 1;
      for (int q = 0; q < ports; q++) fabric.sink_control[port+q].mode = ReadyAlways;
      wait_slots(30);
      $display("tb: round %0d, %0d of %0d cells not delivered", round, undelivered(tags),
               ports * HeldCells);
      expect_value($sformatf("round %0d cells discarded", round), undelivered(tags),
                   round == 1 ? HeldCells - EgressReadAhead : 0);
      foreach (tags[e]) forget(tags[e]);
    end
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, lost);
    buffer_counter(AKM_SPACE_OM_BUFFER, om, AKM_BUFFER_SBE, om_sbe);
    buffer_counter(AKM_SPACE_OM_BUFFER, om, AKM_BUFFER_DBE, om_dbe);
    expect_value("single-bit errors corrected in OM 1", om_sbe,
                 2 * SbeWords * (HeldCells - EgressReadAhead));
    expect_at_least("events lost when two readers of OM 1 corrected in one cycle", lost, 1);
    expect_value("cells with an uncorrectable word in OM 1", om_dbe,
                 2 * (HeldCells - EgressReadAhead));
    egress_counter(port, AKM_EGRESS_BAD_DISCARDED, discarded);
    egress_counter(port, AKM_EGRESS_SENT_TUSER, with_tuser);
    expect_value("bad cells discarded at the port", discarded, HeldCells - EgressReadAhead);
    expect_value("cells sent with tuser at the port", with_tuser, HeldCells - EgressReadAhead);
    expect_value("cells with tuser seen at the port", bad_arrivals, HeldCells - EgressReadAhead);

    // in round 3 the quiet IM uses up the credits of the stalled port, and the cells left
    // waiting in its buffer get two bits of beat 0 flipped
    tags.delete();
    fabric.sink_control[port].mode = ReadyStalled;
    for (int c = 0; c < OmCellsPerPair + EgressReadAhead + WaitingCells; c++) begin
      akm_cell item;
      item = scoreboard.make_cell(quiet_im * N + c % N, om, port % N);
      scoreboard.queued(item);
      fabric.source_control[quiet_im*N+c%N].pending.push_back(item);
      tags.push_back(item.tag);
    end
    wait_slots(40);
    voq_counter(quiet_im, AKM_VOQ_OCCUPANCY, (port % N) * K + om, value);
    expect_value("cells waiting for credits in the IM", value, WaitingCells);
    flip_im_beat(quiet_im, 0, 17);
    flip_im_beat(quiet_im, 0, 18);
    fabric.sink_control[port].mode = ReadyAlways;
    wait_slots(40);
    expect_value("round 3 cells discarded", undelivered(tags), WaitingCells);
    foreach (tags[e]) forget(tags[e]);
    buffer_counter(AKM_SPACE_IM_BUFFER, quiet_im, AKM_BUFFER_DBE, im_dbe);
    expect_value($sformatf("cells with an uncorrectable word in IM %0d", quiet_im), im_dbe,
                 WaitingCells);
    egress_counter(port, AKM_EGRESS_BAD_DISCARDED, discarded);
    expect_value("bad cells discarded at the port", discarded,
                 HeldCells - EgressReadAhead + WaitingCells);

    secded_background = 0;
    wait fork;
    drain(100000);
    scoreboard.final_check();
    for (int r = 0; r < M; r++) begin
      mask_count(r, masking);
      expect_value($sformatf("masking count of CM %0d", r), masking, 0);
    end
    buffer_counter(AKM_SPACE_OM_BUFFER, om, AKM_BUFFER_SBE, value);
    expect_value("single-bit errors corrected in OM 1 at the end", value, om_sbe);
    collect_log();
    expect_value("EvBufferSbe entries and events lost", logged(AKM_EV_BUFFER_SBE) + lost,
                 2 * SbeBeats * (HeldCells - EgressReadAhead));
    fault_counter(AKM_FAULT_EVENT_OVERFLOW, value);
    expect_value("events lost in the test", value, lost);
    expect_value("EvBufferDbe entries", logged(AKM_EV_BUFFER_DBE),
                 2 * (HeldCells - EgressReadAhead) + WaitingCells);
    poisoned = 0;
    for (int r = 0; r < M; r++) poisoned += logged(AKM_EV_LINK_POISON, r * 8 + om);
    expect_value("EvLinkPoison entries at the links into OM 1", poisoned, WaitingCells);
    expect_value("EvEgressBadCell entries", logged(AKM_EV_EGRESS_BAD_CELL, port),
                 2 * (HeldCells - EgressReadAhead) + WaitingCells);
  endtask

  // A first resynchronization of a port, alone in its slot, and four more from the next slot
  // on, all before the first one's replies arrive. Afterwards every pair must hold its credits.
  task automatic test_resync_burst();
    localparam int Rounds = 6;
    localparam int BurstWrites = 4;
    localparam int PairCredits = 8;
    int port;
    int broadcasts;
    int held;
    int count_before;
    int short_pairs;
    logic [31:0] value;
    require_full_log = 0;
    scoreboard.allow_limit_drops = 1;
    set_sinks(ReadyRandom, 70);
    port = N + 1;
    hot_port = port;
    hot_percent = 20;
    traffic_load = 400;
    traffic_on = 1;
    wait_slots(40);

    for (int round = 0; round < Rounds; round++) begin
      int seen;
      int first_slot;
      seen = resyncs.size();
      reg_write(AKM_RESYNC_CTRL, 32'(port));
      while (resyncs.size() == seen) wait_cycles(1);
      first_slot = int'(slot_number);
      while (int'(slot_number) == first_slot) wait_cycles(1);
      repeat (BurstWrites) reg_write(AKM_RESYNC_CTRL, 32'(port));
      wait_slots(40);
      collect_log();
    end

    // the four writes of a round wait for the first broadcast's window of 7 slots
    broadcasts = resyncs.size();
    expect_at_least("resync broadcasts of the port", broadcasts, 2 * Rounds);
    held = 0;
    for (int e = 1; e < broadcasts; e++) begin
      if (resyncs[e].slot - resyncs[e-1].slot < ResyncWindowSlots) begin
        tb_fail($sformatf("resyncs of port %0d in slots %0d and %0d", port, resyncs[e-1].slot,
                          resyncs[e].slot));
      end
      if (resyncs[e].slot - resyncs[e-1].slot == ResyncWindowSlots) held++;
    end
    expect_value("resyncs broadcast as the window ends", held, Rounds);

    // the port still delivers, and every cell arrives
    count_before = delivered_to(port);
    wait_slots(40);
    expect_at_least("cells to the port after the bursts", delivered_to(port) - count_before, 1);
    hot_port = -1;
    finish(200000);
    check_frozen();

    // with the OMs empty every pair holds all of its credits
    short_pairs = 0;
    for (int im = 0; im < K; im++) begin
      for (int egress = 0; egress < P; egress++) begin
        ind_read((AKM_SPACE_VOQ << AKM_IND_SPACE_SHIFT) | (im << AKM_IND_MODULE_SHIFT)
                     | (AKM_VOQ_CREDITS << AKM_IND_KIND_SHIFT) | ((egress % N) * K + egress / N),
                 value);
        if (int'(value) != PairCredits) begin
          short_pairs++;
          tb_fail($sformatf("IM %0d holds %0d credits for port %0d after the drain, expected %0d",
                            im, value, egress, PairCredits));
        end
      end
    end
    expect_value("pairs without their credits after the drain", short_pairs, 0);
  endtask

  // a software mask and an automatic mask held together, then cleared one after the other
  task automatic test_mask_sources();
    int software_central;
    int auto_central;
    int threshold;
    int masks_before;
    int unmasked;
    logic [31:0] value;
    software_central = 0;
    auto_central = 1;
    threshold = 6;
    warm_up(600, 40);
    reg_write(AKM_LINK_THRESHOLD, 32'(threshold));

    reg_write(AKM_CM_MASK, 32'(1 << software_central));
    wait_mask(1 << software_central, 8);

    // the automatic mask comes on top of the software one
    masks_before = mask_slots.size();
    fabric.dut.u_fault_bfm.corrupt_link_crc({K{1'b1}} << (auto_central * K), threshold);
    wait_mask((1 << software_central) | (1 << auto_central), 40);
    reg_read(AKM_CM_MASK_AUTO, value);
    expect_value("CM_MASK_AUTO beside the software mask", int'(value), 1 << auto_central);
    reg_read(AKM_CM_MASK, value);
    expect_value("CM_MASK beside the automatic mask", int'(value), 1 << software_central);
    if (mask_slots.size() == masks_before) begin
      tb_fail("no mask broadcast for the automatic mask");
    end else begin
      wait_slots(40);
      collect_log();
      check_none_after(software_central, mask_boundary(masks_before));
      check_none_after(auto_central, mask_boundary(masks_before));
    end

    reg_write(AKM_CM_MASK, 32'h0);
    wait_mask(1 << auto_central, 8);
    reg_write(AKM_CM_MASK_AUTO, 32'(1 << auto_central));
    wait_mask(0, 8);
    unmasked = int'(slot_number);
    wait_slots(40);
    collect_log();
    for (int central = 0; central < 2; central++) begin
      expect_at_least($sformatf("cells through CM %0d after the unmask", central),
                      cells_on_central(central, unmasked + 5, int'(slot_number)), 1);
    end
    finish(60000);
    collect_log();
    check_lost_logged(auto_central);
    expect_value("EvCmMaskAuto entries", logged(AKM_EV_CM_MASK_AUTO, auto_central), 1);
    expect_value("EvCmMaskAuto entries of the software-masked CM",
                 logged(AKM_EV_CM_MASK_AUTO, software_central), 0);
  endtask

  task automatic check_crc_vectors();
    logic  [31:0] words [CrcVectors * CellBytes / 4];
    cell_t        data;
    $readmemh("dv/tests/cases/crc_vectors.hex", words);
    for (int v = 0; v < CrcVectors; v++) begin
      if ($isunknown(words[v*64])) begin
        tb_fail("crc reference cells missing");
        return;
      end
      for (int w = 0; w < CellBytes / 4; w++) data[32*w+:32] = words[v*64+w];
      if (cell_crc(data) !== stored_crc(data)) tb_fail($sformatf("crc of reference cell %0d", v));
    end
  endtask

  string test_name;

  initial begin
    int errors;
    test_name = fabric.requested_test();
    rst_n <= 1'b0;
    check_crc_vectors();
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(ResetSyncStages + 2);
    $display("tb: test %s N=%0d M=%0d K=%0d Scheme=%0d", test_name, N, M, K, Scheme);
    case (test_name)
      "grant_last_cell": test_grant_last_cell();
      "mask_in_flight":  test_mask_in_flight();
      "mask_target":     test_mask_target();
      "cm_failure_log":  test_cm_failure_log();
      "remask":          test_remask();
      "mask_count_burst": test_mask_count_burst();
      "lost_events":     test_lost_events();
      "mask_count_pending": test_mask_count_pending();
      "og_emptied":      test_og_emptied();
      "resync_race":     test_resync_race();
      "resync_parity":   test_resync_parity();
      "resync_fair":     test_resync_fair();
      "r3_og_frozen":    test_r3_og_frozen();
      "r4_two_cms":      test_r4_two_cms();
      "r5_sideband":     test_r5_sideband();
      "r5_idle":         test_r5_idle();
      "c1_bad_grants":   test_c1_bad_grants();
      "c2_unexpected":   test_c2_unexpected();
      "sram_sbe":        test_sram_sbe();
      "resync_lost_event": test_resync_lost_event();
      "secded":          test_secded();
      "resync_burst":    test_resync_burst();
      "mask_sources":    test_mask_sources();
      default:           tb_fail($sformatf("unknown test %s", test_name));
    endcase
    errors = tb_errors + scoreboard.errors + fabric.checker_errors();
    $display("tb: %0d cycles simulated, %0d faults injected", cycle,
             fabric.dut.u_fault_bfm.records.size());
    fabric.report_verdict(errors);
  end

endmodule
