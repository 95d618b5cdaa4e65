module tb_examples
  import akm_pkg::*;
  import akm_cell_pkg::*;
  import akm_model_pkg::*;
  import akm_regs_pkg::*;
#(
    parameter int Scheme = 0
);

  localparam int N = 3;
  localparam int M = 3;
  localparam int K = 3;
  localparam int P = N * K;
  localparam int Q = N * K;
  localparam int ResetSyncStages = 4;
  localparam int DrainPolls = 64;
  localparam int DeliveryTimeout = 4000;
  localparam int SlaveStride = 8;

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
      .DefaultTest("crrd_example"),
      .WatchdogCycles(200_000)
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
    $error("examples: %s", message);
  endfunction

  // pointer state of the whole fabric
  class pointer_set;
    int link[K][M];
    int queue[K][Q];
    int slave[K][K][M];
    int central[M][K];

    function new();
      foreach (link[i, r]) link[i][r] = 0;
      foreach (queue[i, v]) queue[i][v] = 0;
      foreach (slave[i, j, r]) slave[i][j][r] = 0;
      foreach (central[r, j]) central[r][j] = 0;
    endfunction

    function pointer_set copy();
      pointer_set other;
      other = new();
      other.link = link;
      other.queue = queue;
      other.slave = slave;
      other.central = central;
      return other;
    endfunction
  endclass

  // message log of the scheduling links and the buffer readers
  bit    recording;
  int    slot_origin;
  string seen           [$];
  int    admitted_cells;

  function automatic string slot_text(int slot);
    return $sformatf("slot W+%0d", slot - slot_origin);
  endfunction

  function automatic string request_text(int slot, int i, int r, int om);
    return $sformatf("%s: IM %0d link %0d requests OM %0d", slot_text(slot), i, r, om);
  endfunction

  function automatic string grant_kind(bit open);
    return open ? "open" : "regular";
  endfunction

  function automatic string grant_text(int slot, int i, int r, bit open, int om);
    string where;
    where = slot_text(slot);
    return $sformatf(
        "%s: IM %0d link %0d gets %s grant for OM %0d", where, i, r, grant_kind(open), om
    );
  endfunction

  function automatic string accept_text(int slot, int i, int r, bit open, int om);
    string where;
    where = slot_text(slot);
    return $sformatf(
        "%s: IM %0d link %0d accepts %s grant for OM %0d", where, i, r, grant_kind(open), om
    );
  endfunction

  function automatic string read_text(int slot, int slot_cycle, int i, int r, int voq);
    return $sformatf("%s cycle %0d: IM %0d link %0d reads VOQ %0d", slot_text(slot), slot_cycle, i,
                     r, voq);
  endfunction

  initial begin
    recording = 0;
    slot_origin = 0;
    admitted_cells = 0;
  end

  always @(negedge clk) begin
    if (!internal_reset) begin
      int      slot;
      int      slot_cycle;
      grant_t  grant;
      accept_t accept;
      slot = int'(fabric.im_slot_number[0]);
      slot_cycle = int'(fabric.im_slot_cycle[0]);
      foreach (fabric.admit_valid[i, h]) if (fabric.admit_valid[i][h]) admitted_cells++;
      if (recording) begin
        for (int i = 0; i < K; i++) begin
          for (int r = 0; r < M; r++) begin
            if (slot_cycle == RequestCycle && fabric.link_request[i][r].valid) begin
              seen.push_back(request_text(slot, i, r, int'(fabric.link_request[i][r].module_index)
                             ));
            end
            if (slot_cycle == GrantCycle && fabric.link_grant[i][r].valid) begin
              grant = fabric.link_grant[i][r];
              seen.push_back(grant_text(slot, i, r, grant.open, int'(grant.module_index)));
            end
            if (slot_cycle == AcceptCycle && fabric.link_accept[i][r].valid) begin
              accept = fabric.link_accept[i][r];
              seen.push_back(accept_text(slot, i, r, accept.open, int'(accept.module_index)));
            end
            if (fabric.read_request[i][r]) begin
              seen.push_back(read_text(slot, slot_cycle, i, r, int'(fabric.read_queue[i][r])));
            end
          end
        end
      end
    end
  end

  // every message expected, none other
  function automatic void compare_messages(string label, string expected[$]);
    string remaining[$];
    int    matched;
    remaining = seen;
    matched   = 0;
    foreach (expected[e]) begin
      int found;
      found = -1;
      foreach (remaining[s]) begin
        if (found < 0 && remaining[s] == expected[e]) found = s;
      end
      if (found < 0) begin
        tb_fail($sformatf("%s: missing \"%s\"", label, expected[e]));
      end else begin
        remaining.delete(found);
        matched++;
      end
    end
    foreach (remaining[s]) tb_fail($sformatf("%s: unexpected \"%s\"", label, remaining[s]));
    $display("examples: %s, %0d of %0d expected messages seen, %0d unexpected", label, matched,
             expected.size(), remaining.size());
  endfunction

  // cells sent and delivered
  akm_cell sent_cells      [int];
  bit      delivered_tags  [int];
  int      next_tag;
  int      delivered_cells;

  initial begin
    next_tag = 1;
    delivered_cells = 0;
  end

  function automatic akm_cell make_cell(int ingress_port, int egress_port);
    akm_cell item;
    item = new();
    item.ingress_port = ingress_port;
    item.egress_port = egress_port;
    item.dest_module = egress_port / N;
    item.dest_port = egress_port % N;
    item.tag = next_tag++;
    item.sequence_number = item.tag;
    item.fault = FaultNone;
    item.data = build_data(item.dest_module, item.dest_port, item.sequence_number, 0, item.tag,
                           ingress_port);
    return item;
  endfunction

  function automatic akm_cell send_cell(int ingress_port, int egress_port);
    akm_cell item;
    item = make_cell(ingress_port, egress_port);
    sent_cells[item.tag] = item;
    fabric.source_control[ingress_port].pending.push_back(item);
    return item;
  endfunction

  // VOQ v of IM i reaches egress port j*N + h with v = h*K + j
  function automatic int voq_port(int voq);
    return (voq % K) * N + voq / K;
  endfunction

  function automatic void send_to_voq(int im, int ingress_offset, int voq);
    akm_cell unused;
    unused = send_cell(im * N + ingress_offset, voq_port(voq));
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < P; p++) begin
      while (fabric.sink_control[p].received.size() > 0) begin
        akm_rx_cell rx;
        int         tag;
        rx  = fabric.sink_control[p].received.pop_front();
        tag = tag_field(rx.data);
        if (!sent_cells.exists(tag)) begin
          tb_fail($sformatf("egress port %0d delivered a cell with unknown tag %0d", p, tag));
        end else if (delivered_tags.exists(tag)) begin
          tb_fail($sformatf("egress port %0d delivered cell %0d twice", p, tag));
        end else begin
          akm_cell item;
          item = sent_cells[tag];
          delivered_tags[tag] = 1;
          delivered_cells++;
          if (rx.egress_port != item.egress_port) begin
            tb_fail(
                $sformatf(
                "cell %0d for egress port %0d left port %0d", tag, item.egress_port, rx.egress_port
                ));
          end
          if (rx.beats != CellBeats || rx.tuser !== 1'b0) begin
            tb_fail($sformatf("cell %0d left with %0d beats and tuser %b", tag, rx.beats, rx.tuser
                    ));
          end
          if (rx.data !== item.data) begin
            tb_fail($sformatf(
                    "cell %0d from port %0d changed on its way to port %0d",
                    tag,
                    item.ingress_port,
                    rx.egress_port
                    ));
          end
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // returns at the falling edge inside the named slot cycle, so a transfer started now has its
  // setup phase in that cycle
  task automatic wait_slot_cycle(int slot_cycle);
    do begin
      @(negedge clk);
    end while (int'(fabric.im_slot_cycle[0]) != slot_cycle);
  endtask

  function automatic int current_slot();
    return int'(fabric.im_slot_number[0]);
  endfunction

  // slot count of the specification, from slot 0 in the first cycle after reset
  longint first_cycle;

  always @(negedge clk) if (internal_reset) first_cycle = cycle + 1;

  task automatic check_slot_count(string label);
    int expected_slot;
    expected_slot = int'((cycle - first_cycle) / SlotCycles);
    if (expected_slot != current_slot()) begin
      tb_fail($sformatf(
              "%s: slot %0d counted from reset, the IMs are in slot %0d",
              label,
              expected_slot,
              current_slot()
              ));
    end
  endtask

  task automatic wait_delivered(string label);
    longint start;
    start = cycle;
    while (delivered_cells < sent_cells.size() && cycle - start < DeliveryTimeout) wait_cycles(1);
    wait_cycles(4 * SlotCycles);
    if (delivered_cells != sent_cells.size()) begin
      tb_fail($sformatf("%s: %0d of %0d cells delivered", label, delivered_cells, sent_cells.size()
              ));
    end else begin
      $display("examples: %s, all %0d cells delivered intact to their egress ports", label,
               delivered_cells);
    end
  endtask

  task automatic wait_admitted(int expected_cells, string label);
    longint start;
    start = cycle;
    while (admitted_cells < expected_cells && cycle - start < 200) wait_cycles(1);
    wait_cycles(2);
    if (admitted_cells != expected_cells) begin
      tb_fail($sformatf(
              "%s: %0d cells admitted, expected %0d", label, admitted_cells, expected_cells));
    end
  endtask

  // registers
  function automatic logic [31:0] ctrl_word(bit enable, int iterations);
    return 32'(((iterations - 1) << AKM_CTRL_ITERATIONS_SHIFT) | enable);
  endfunction

  task automatic reg_write(int unsigned address, logic [31:0] data);
    fabric.u_apb.write(16'(address), data);
  endtask

  task automatic ind_write(int unsigned address, logic [31:0] data, bit expect_error);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.write(16'(AKM_IND_DATA), data, expect_error);
  endtask

  task automatic ind_read(int unsigned address, output logic [31:0] data,
                          input bit expect_error = 0);
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(address));
    fabric.u_apb.read(16'(AKM_IND_DATA), data, expect_error);
  endtask

  function automatic int unsigned matcher_address(int im, int kind, int index, int set_index = 0);
    return (AKM_SPACE_MATCHER << AKM_IND_SPACE_SHIFT) | (set_index << AKM_IND_SET_SHIFT) |
        (im << AKM_IND_POINTER_MODULE_SHIFT) | (kind << AKM_IND_KIND_SHIFT) | index;
  endfunction

  function automatic int unsigned central_address(int cm, int om, int set_index = 0);
    return (AKM_SPACE_CENTRAL << AKM_IND_SPACE_SHIFT) | (set_index << AKM_IND_SET_SHIFT) |
        (cm << AKM_IND_POINTER_MODULE_SHIFT) | om;
  endfunction

  function automatic int unsigned occupancy_address(int im, int voq);
    return (AKM_SPACE_VOQ << AKM_IND_SPACE_SHIFT) | (im << AKM_IND_MODULE_SHIFT) |
        (AKM_VOQ_OCCUPANCY << AKM_IND_KIND_SHIFT) | voq;
  endfunction

  function automatic bit master_slave();
    return Scheme == AKM_SCHEME_CMSD;
  endfunction

  // legal ranges of the pointer values
  function automatic int link_range();
    return master_slave() ? K : Q;
  endfunction

  task automatic read_status(output bit drained);
    logic [31:0] value;
    fabric.u_apb.read(16'(AKM_STATUS), value);
    drained = value[AKM_STATUS_DRAINED_SHIFT];
  endtask

  task automatic wait_drained(string label);
    bit drained;
    drained = 0;
    for (int poll = 0; poll < DrainPolls && !drained; poll++) read_status(drained);
    if (!drained) tb_fail($sformatf("%s: STATUS.DRAINED not set", label));
  endtask

  // write every pointer of one set, or of both alike, and tell the model
  task automatic write_pointers(pointer_set state, int set_index = EverySet);
    for (int set = 0; set < PointerSets; set++) begin
      if (set_index != EverySet && set != set_index) continue;
      for (int i = 0; i < K; i++) begin
        for (int r = 0; r < M; r++) begin
          ind_write(matcher_address(i, PointerKindLink, r, set), 32'(state.link[i][r]), 0);
          fabric.g_schedule.u_schedule_checker.preload_matcher(i, PointerKindLink, r,
                                                               state.link[i][r], set);
        end
        for (int v = 0; v < Q; v++) begin
          ind_write(matcher_address(i, PointerKindQueue, v, set), 32'(state.queue[i][v]), 0);
          fabric.g_schedule.u_schedule_checker.preload_matcher(i, PointerKindQueue, v,
                                                               state.queue[i][v], set);
        end
        if (master_slave()) begin
          for (int j = 0; j < K; j++) begin
            for (int r = 0; r < M; r++) begin
              ind_write(matcher_address(i, PointerKindSlave, j * SlaveStride + r, set),
                        32'(state.slave[i][j][r]), 0);
              fabric.g_schedule.u_schedule_checker.preload_matcher(
                  i, PointerKindSlave, j * SlaveStride + r, state.slave[i][j][r], set);
            end
          end
        end
      end
      for (int r = 0; r < M; r++) begin
        for (int j = 0; j < K; j++) begin
          ind_write(central_address(r, j, set), 32'(state.central[r][j]), 0);
          fabric.g_schedule.u_schedule_checker.preload_central(r, j, state.central[r][j], set);
        end
      end
    end
  endtask

  task automatic check_pointer(string label, string name, int unsigned address, int expected);
    logic [31:0] value;
    ind_read(address, value);
    if (value !== 32'(expected)) begin
      tb_fail($sformatf("%s: %s reads %0d, expected %0d", label, name, value, expected));
    end
  endtask

  task automatic check_pointers(pointer_set expected, string label, int set_index);
    int errors_before;
    errors_before = tb_errors;
    label = $sformatf("%s, set %0d", label, set_index);
    for (int i = 0; i < K; i++) begin
      for (int r = 0; r < M; r++) begin
        check_pointer(label, $sformatf("%s(%0d,%0d)", master_slave() ? "P_ML" : "P_L", i, r),
                      matcher_address(i, PointerKindLink, r, set_index), expected.link[i][r]);
      end
      for (int v = 0; v < Q; v++) begin
        check_pointer(label, $sformatf("P_V(%0d,%0d)", i, v), matcher_address(
                      i, PointerKindQueue, v, set_index), expected.queue[i][v]);
      end
      if (master_slave()) begin
        for (int j = 0; j < K; j++) begin
          for (int r = 0; r < M; r++) begin
            check_pointer(label, $sformatf("P_SL(%0d,%0d,%0d)", i, j, r), matcher_address(
                          i, PointerKindSlave, j * SlaveStride + r, set_index),
                          expected.slave[i][j][r]);
          end
        end
      end
    end
    for (int r = 0; r < M; r++) begin
      for (int j = 0; j < K; j++) begin
        check_pointer(label, $sformatf("P_C(%0d,%0d)", r, j), central_address(r, j, set_index),
                      expected.central[r][j]);
      end
    end
    $display("examples: %s, pointers read back with %0d mismatches", label,
             tb_errors - errors_before);
  endtask

  task automatic check_both_sets(pointer_set expected, string label);
    for (int set = 0; set < PointerSets; set++) check_pointers(expected, label, set);
  endtask

  function automatic pointer_set model_pointers(int set_index);
    pointer_set state;
    state = new();
    foreach (state.link[i, r]) begin
      state.link[i][r] = fabric.g_schedule.u_schedule_checker.model.link_pointer[set_index][i][r];
    end
    foreach (state.queue[i, v]) begin
      state.queue[i][v] = fabric.g_schedule.u_schedule_checker.model.queue_pointer[set_index][i][v];
    end
    if (master_slave()) begin
      foreach (state.slave[i, j, r]) begin
        state.slave[i][j][r] = fabric.g_schedule.u_schedule_checker.model.slave_pointer[set_index][i][j][r];
      end
    end
    foreach (state.central[r, j]) begin
      state.central[r][j] = fabric.g_schedule.u_schedule_checker.model.central_pointer[set_index][r][j];
    end
    return state;
  endfunction

  task automatic check_against_model(string label);
    for (int set = 0; set < PointerSets; set++) begin
      check_pointers(model_pointers(set), {label, ", against the model"}, set);
    end
  endtask

  // the figure's VOQs hold their cells and every other VOQ is empty
  task automatic check_occupancy(int expected[K][Q], string label);
    logic [31:0] value;
    for (int i = 0; i < K; i++) begin
      for (int v = 0; v < Q; v++) begin
        ind_read(occupancy_address(i, v), value);
        if (value !== 32'(expected[i][v])) begin
          tb_fail(
              $sformatf(
              "%s: VOQ(%0d,%0d) holds %0d cells, expected %0d", label, i, v, value, expected[i][v]
              ));
        end
      end
    end
  endtask

  // worked examples
  typedef enum int {
    ExampleCrrd,
    ExampleCmsd,
    ExampleOpenGrant
  } example_e;

  string expected_messages[$];

  function automatic string example_title(example_e example);
    case (example)
      ExampleCrrd: return "CRRD example";
      ExampleCmsd: return "CMSD example";
      default:     return "CRRD-OG example";
    endcase
  endfunction

  function automatic void expect_dispatch(int phase2_slot, int i, int r, int request_om, bit open,
                                          int grant_om, int voq);
    expected_messages.push_back(request_text(phase2_slot, i, r, request_om));
    expected_messages.push_back(grant_text(phase2_slot, i, r, open, grant_om));
    expected_messages.push_back(accept_text(phase2_slot, i, r, open, grant_om));
    expected_messages.push_back(read_text(phase2_slot + 1, r, i, r, voq));
  endfunction

  // one pass: preload, load the figure's cells, enable for the figure's samples, compare, flush
  task automatic run_example(example_e example, int iterations, bit wrapped, bit late_cell,
                             int cells = 1);
    pointer_set preload;
    pointer_set expected;
    pointer_set expected_other;
    int         occupancy      [K][Q];
    int         samples;
    int         phase2_slot;
    int         matching_set;
    string      label;
    int         cells_before;
    akm_cell    late;
    longint     slot_start;
    label = $sformatf(
        "%s, %0d iteration%s%s%s%s",
        example_title(
            example
        ),
        iterations,
        iterations > 1 ? "s" : "",
        wrapped ? ", wrapped pointers" : "",
        late_cell ? ", VOQ(1,8) one slot later" : "",
        cells > 1 ? $sformatf(
            ", %0d cells per VOQ", cells
        ) : ""
    );

    reg_write(AKM_CTRL, ctrl_word(0, iterations));
    wait_drained(label);

    // pointers the figures imply, every other pointer 0, in both sets
    preload = new();
    case (example)
      ExampleCrrd: begin
        preload.link[0][2] = wrapped ? 1 : 3;
        if (wrapped) begin
          preload.link[0][0]  = 7;
          preload.link[0][1]  = 8;
          preload.queue[0][0] = 2;
        end
      end
      ExampleCmsd: begin
        preload.link[0][2] = 1;
        preload.slave[0][1][2] = 2;
        if (wrapped) begin
          preload.link[0][0] = 2;
          preload.link[0][1] = 2;
          preload.slave[0][0][0] = 2;
          preload.slave[0][0][1] = 2;
          preload.queue[0][0] = 2;
        end
      end
      default: begin
        preload.central[0][1] = 2;
      end
    endcase
    write_pointers(preload);
    check_both_sets(preload, {label, ", after the preload"});

    // the figure's cells
    foreach (occupancy[i, v]) occupancy[i][v] = 0;
    cells_before = admitted_cells;
    case (example)
      ExampleCrrd: begin
        for (int copy = 0; copy < cells; copy++) begin
          send_to_voq(0, 0, 0);
          send_to_voq(0, 1, 3);
          send_to_voq(0, 2, 4);
          send_to_voq(0, 0, 6);
        end
        occupancy[0][0] = cells;
        occupancy[0][3] = cells;
        occupancy[0][4] = cells;
        occupancy[0][6] = cells;
      end
      ExampleCmsd: begin
        send_to_voq(0, 0, 0);
        send_to_voq(0, 1, 3);
        send_to_voq(0, 2, 7);
        occupancy[0][0] = 1;
        occupancy[0][3] = 1;
        occupancy[0][7] = 1;
      end
      default: begin
        send_to_voq(0, 0, 3);
        send_to_voq(1, 0, 6);
        send_to_voq(2, 0, 7);
        occupancy[0][3] = 1;
        occupancy[1][6] = 1;
        occupancy[2][7] = 1;
        if (!late_cell) begin
          send_to_voq(1, 1, 8);
          occupancy[1][8] = 1;
        end
      end
    endcase
    wait_admitted(
        cells_before + (example == ExampleCrrd ? 4 * cells : example == ExampleCmsd ? 3 :
                                  late_cell ? 3 : 4),
        label);
    check_occupancy(occupancy, label);

    // the enable covers one slot sample, two for the open-grant example whose VOQ(1,8) is taken
    // from the sample after the figure's phase 1, and three for three cells per VOQ
    samples = example == ExampleOpenGrant ? 2 : cells > 1 ? 3 : 1;
    seen.delete();
    wait_slot_cycle(2);
    slot_origin = current_slot();
    check_slot_count(label);
    slot_start = cycle - 2;
    recording  = 1;
    reg_write(AKM_CTRL, ctrl_word(1, iterations));
    if (late_cell) begin
      wait_until(slot_origin + 1, 2, label);
      late = send_cell(1 * N + 1, voq_port(8));
    end
    wait_until(slot_origin + samples, 2, label);
    reg_write(AKM_CTRL, ctrl_word(0, iterations));
    wait_drained(label);
    wait_cycles(2 * SlotCycles);
    recording = 0;
    if (late_cell && (late.last_cycle < slot_start + SlotCycles + LastSlotCycle ||
                      late.last_cycle > slot_start + 2 * SlotCycles + LastSlotCycle - 1)) begin
      tb_fail($sformatf(
              "%s: last beat of the VOQ(1,8) cell in cycle %0d, outside the window",
              label,
              late.last_cycle
              ));
    end

    // the units see the enable in W+1, so the first sample is taken at its end, phase 1 runs in
    // W+2 on set (W+2) mod 2, phase 2 in W+3 and the cells move in W+4
    phase2_slot  = slot_origin + 3;
    matching_set = (slot_origin + 2) % PointerSets;
    expected_messages.delete();
    expected = preload.copy();
    case (example)
      ExampleCrrd: begin
        expect_dispatch(phase2_slot, 0, 0, 0, 0, 0, 0);
        expect_dispatch(phase2_slot, 0, 2, 0, 0, 0, 3);
        expected.link[0][0] = 1;
        expected.queue[0][0] = 1;
        expected.link[0][2] = 4;
        expected.queue[0][3] = 0;
        expected.central[0][0] = 1;
        expected.central[2][0] = 1;
        if (iterations > 1) begin
          expect_dispatch(phase2_slot, 0, 1, 1, 0, 1, 4);
          expected.link[0][1] = 5;
          expected.queue[0][4] = 2;
          expected.central[1][1] = 1;
        end
      end
      ExampleCmsd: begin
        expect_dispatch(phase2_slot, 0, 0, 0, 0, 0, 0);
        expect_dispatch(phase2_slot, 0, 2, 1, 0, 1, 7);
        expected.link[0][0] = 1;
        expected.slave[0][0][0] = 1;
        expected.queue[0][0] = 1;
        expected.link[0][2] = 2;
        expected.slave[0][1][2] = 0;
        expected.queue[0][7] = 0;
        expected.central[0][0] = 1;
        expected.central[2][1] = 1;
        if (iterations > 1) begin
          expect_dispatch(phase2_slot, 0, 1, 0, 0, 0, 3);
          expected.link[0][1] = 1;
          expected.slave[0][0][1] = 2;
          expected.queue[0][3] = 2;
          expected.central[1][0] = 1;
        end
      end
      default: begin
        expect_dispatch(phase2_slot, 0, 0, 0, 0, 0, 3);
        expect_dispatch(phase2_slot, 1, 0, 0, 1, 2, 8);
        expect_dispatch(phase2_slot, 2, 0, 1, 0, 1, 7);
        expected.link[0][0] = 4;
        expected.queue[0][3] = 1;
        expected.link[2][0] = 8;
        expected.queue[2][7] = 1;
        expected.central[0][0] = 1;
        expected.central[0][1] = 0;
      end
    endcase

    // with three cells per VOQ the other set repeats the figure in W+3, and the figure's set
    // runs its second matching in W+4 on its own moves, where L(0,1) takes VOQ(0,0)
    expected_other = preload;
    if (cells > 1) begin
      expected_other = expected.copy();
      expect_dispatch(phase2_slot + 1, 0, 0, 0, 0, 0, 0);
      expect_dispatch(phase2_slot + 1, 0, 2, 0, 0, 0, 3);
      expect_dispatch(phase2_slot + 2, 0, 0, 0, 0, 0, 3);
      expect_dispatch(phase2_slot + 2, 0, 1, 0, 0, 0, 0);
      expect_dispatch(phase2_slot + 2, 0, 2, 1, 0, 1, 4);
      expected.link[0][0] = 4;
      expected.queue[0][3] = 1;
      expected.link[0][1] = 1;
      expected.queue[0][0] = 2;
      expected.link[0][2] = 5;
      expected.queue[0][4] = 0;
      expected.central[1][0] = 1;
      expected.central[2][1] = 1;
    end
    compare_messages(label, expected_messages);
    check_pointers(expected, {label, ", after the matching"}, matching_set);
    check_pointers(expected_other, {label, ", the other set"}, 1 - matching_set);
    check_against_model(label);

    // the cells the figure leaves behind go out under the normal schedule
    reg_write(AKM_CTRL, ctrl_word(1, iterations));
    wait_delivered(label);
  endtask

  task automatic test_example(example_e example);
    case (example)
      ExampleOpenGrant: begin
        run_example(example, 1, 0, 0);
        run_example(example, 4, 0, 1);
      end
      ExampleCrrd: begin
        run_example(example, 1, 0, 0);
        run_example(example, 2, 0, 0);
        run_example(example, 4, 1, 0);
        run_example(example, 1, 0, 0, 3);
      end
      default: begin
        run_example(example, 1, 0, 0);
        run_example(example, 2, 0, 0);
        run_example(example, 4, 1, 0);
      end
    endcase
  endtask

  // two consecutive matchings, one iteration, on sets preloaded differently. IMs 0 and 1 hold
  // two cells in VOQ 0 (OM 0) and two in VOQ 1 (OM 1). The first set has P_L(i,1) = 1 and
  // P_C(1,1) = 1, the second P_L(i,0) = P_L(i,2) = 1, P_V(i,1) = 2 and P_C(1,0) = 1.
  task automatic run_alternation(int first_set);
    pointer_set first;
    pointer_set second;
    int         occupancy    [K][Q];
    int         cells_before;
    int         phase2_slot;
    string      label;
    label = $sformatf("set alternation, first matching on set %0d", first_set);

    reg_write(AKM_CTRL, ctrl_word(0, 1));
    wait_drained(label);
    first  = new();
    second = new();
    for (int i = 0; i < 2; i++) begin
      first.link[i][1]   = 1;
      second.link[i][0]  = 1;
      second.link[i][2]  = 1;
      second.queue[i][1] = 2;
    end
    first.central[1][1]  = 1;
    second.central[1][0] = 1;
    write_pointers(first, first_set);
    write_pointers(second, 1 - first_set);
    check_pointers(first, {label, ", after the preload"}, first_set);
    check_pointers(second, {label, ", after the preload"}, 1 - first_set);

    foreach (occupancy[i, v]) occupancy[i][v] = 0;
    cells_before = admitted_cells;
    for (int i = 0; i < 2; i++) begin
      send_to_voq(i, 0, 0);
      send_to_voq(i, 1, 0);
      send_to_voq(i, 2, 1);
      send_to_voq(i, 0, 1);
      occupancy[i][0] = 2;
      occupancy[i][1] = 2;
    end
    wait_admitted(cells_before + 8, label);
    check_occupancy(occupancy, label);

    // enable in a slot W whose W+2 has the parity of the first set, for two samples
    seen.delete();
    wait_slot_cycle(2);
    if ((current_slot() + 2) % PointerSets != first_set) wait_slot_cycle(2);
    slot_origin = current_slot();
    check_slot_count(label);
    recording = 1;
    reg_write(AKM_CTRL, ctrl_word(1, 1));
    wait_until(slot_origin + 2, 2, label);
    reg_write(AKM_CTRL, ctrl_word(0, 1));
    wait_drained(label);
    wait_cycles(2 * SlotCycles);
    recording   = 0;

    // first matching: L0 and L2 grant VOQ 0 and L1 VOQ 1, VOQ 0 accepts L0. LC(0,0) takes IM 0
    // from P_C(0,0) = 0, LC(1,1) takes IM 1 from P_C(1,1) = 1.
    phase2_slot = slot_origin + 3;
    expected_messages.delete();
    expect_dispatch(phase2_slot, 0, 0, 0, 0, 0, 0);
    expected_messages.push_back(request_text(phase2_slot, 0, 1, 1));
    expected_messages.push_back(request_text(phase2_slot, 1, 0, 0));
    expect_dispatch(phase2_slot, 1, 1, 1, 0, 1, 1);

    // second matching: L0 and L2 grant VOQ 1 and L1 VOQ 0, VOQ 1 accepts L2. LC(1,0) takes
    // IM 1 from P_C(1,0) = 1, LC(2,1) takes IM 0 from P_C(2,1) = 0.
    expected_messages.push_back(request_text(phase2_slot + 1, 0, 1, 0));
    expect_dispatch(phase2_slot + 1, 0, 2, 1, 0, 1, 1);
    expect_dispatch(phase2_slot + 1, 1, 1, 0, 0, 0, 0);
    expected_messages.push_back(request_text(phase2_slot + 1, 1, 2, 1));
    compare_messages(label, expected_messages);

    // each matching moved its own set only
    first.link[0][0] = 1;
    first.queue[0][0] = 1;
    first.link[1][1] = 2;
    first.queue[1][1] = 2;
    first.central[0][0] = 1;
    first.central[1][1] = 2;
    second.link[0][2] = 2;
    second.queue[0][1] = 0;
    second.link[1][1] = 1;
    second.queue[1][0] = 2;
    second.central[1][0] = 2;
    second.central[2][1] = 1;
    check_pointers(first, {label, ", after the matchings"}, first_set);
    check_pointers(second, {label, ", after the matchings"}, 1 - first_set);
    check_against_model(label);

    reg_write(AKM_CTRL, ctrl_word(1, 1));
    wait_delivered(label);
  endtask

  task automatic test_set_alternation();
    run_alternation(1);
    run_alternation(0);
  endtask

  // pointer access
  task automatic early_write(int unsigned address, logic [31:0] data, string what);
    ind_write(address, data, 1);
    $display("examples: write of %s refused in slot %0d", what, current_slot());
  endtask

  task automatic wait_until(int slot, int slot_cycle, string label);
    while (current_slot() < slot || int'(fabric.im_slot_cycle[0]) != slot_cycle) begin
      @(negedge clk);
      if (current_slot() > slot) begin
        tb_fail($sformatf("%s: slot %0d passed before its check", label, slot));
        return;
      end
    end
  endtask

  task automatic test_pointer_access();
    pointer_set        state;
    pointer_set        other;
    pointer_set        untouched;
    pointer_set        expected;
    logic       [31:0] value;
    int                request_set;
    bit                drained;
    bit                seen_request;
    int                disable_slot;
    int                link_value;
    int                om_value;

    // running after reset
    read_status(drained);
    if (drained) tb_fail("STATUS.DRAINED set while the scheduler runs");
    early_write(matcher_address(1, PointerKindLink, 2), 1, "P_L(1,2) while running");
    early_write(matcher_address(0, PointerKindQueue, 5), 2, "P_V(0,5) while running");
    early_write(central_address(2, 1), 1, "P_C(2,1) while running");
    if (master_slave()) begin
      early_write(matcher_address(0, PointerKindSlave, 1 * SlaveStride + 2), 1,
                  "P_SL(0,1,2) while running");
    end
    early_write(matcher_address(2, PointerKindQueue, 1, 1), 1, "P_V(2,1) of set 1 while running");
    expected  = new();
    untouched = new();
    check_both_sets(expected, "after writes while running");

    // disable in the phase-2 slot of one cell, then write before the drain
    send_to_voq(0, 0, 4);
    seen_request = 0;
    for (int wait_count = 0; wait_count < 40 * SlotCycles && !seen_request; wait_count++) begin
      @(negedge clk);
      seen_request = int'(fabric.im_slot_cycle[0]) == RequestCycle &&
          fabric.link_request[0][0].valid;
    end
    if (!seen_request) tb_fail("no request on link 0 of IM 0 for the VOQ(0,4) cell");
    request_set = (current_slot() - 1) % PointerSets;
    wait_slot_cycle(2);
    disable_slot = current_slot();
    reg_write(AKM_CTRL, ctrl_word(0, 4));
    link_value = master_slave() ? 1 : 7;
    early_write(matcher_address(0, PointerKindLink, 0), 32'(link_value),
                "P_L(0,0) in the phase-2 slot");
    early_write(central_address(0, 1), 2, "P_C(0,1) in the phase-2 slot");
    if (current_slot() >= disable_slot + 3) tb_fail("early writes ran into the drained state");
    wait_drained("after the phase-2 disable");

    // the grant moved the pointers and the early writes did not
    om_value = 1;
    if (master_slave()) begin
      expected.link[0][0] = om_value + 1;
      expected.slave[0][om_value][0] = (1 + 1) % N;
    end else begin
      expected.link[0][0] = 4 + 1;
    end
    expected.queue[0][4] = 1;
    expected.central[0][om_value] = 1;
    check_pointers(expected, "after the drain", request_set);
    check_pointers(untouched, "after the drain", 1 - request_set);
    check_against_model("after the drain");

    // every pointer of each set written while drained, the sets differently, and read back
    state = new();
    foreach (state.link[i, r]) state.link[i][r] = (i * 5 + r * 2 + 1) % link_range();
    foreach (state.queue[i, v]) state.queue[i][v] = (i + v * 2 + 2) % M;
    if (master_slave()) begin
      foreach (state.slave[i, j, r]) state.slave[i][j][r] = (i + j + r * 2 + 1) % N;
    end
    foreach (state.central[r, j]) state.central[r][j] = (r * 2 + j + 1) % K;
    other = new();
    foreach (other.link[i, r]) other.link[i][r] = (i * 3 + r + 2) % link_range();
    foreach (other.queue[i, v]) other.queue[i][v] = (i * 2 + v + 1) % M;
    if (master_slave()) begin
      foreach (other.slave[i, j, r]) other.slave[i][j][r] = (i * 2 + j + r + 2) % N;
    end
    foreach (other.central[r, j]) other.central[r][j] = (r + j * 2 + 2) % K;
    write_pointers(state, 0);
    write_pointers(other, 1);
    check_pointers(state, "after writes while drained", 0);
    check_pointers(other, "after writes while drained", 1);

    // values out of range, illegal indices and unowned addresses
    ind_write(matcher_address(0, PointerKindLink, 0), 32'(link_range()), 1);
    ind_write(matcher_address(1, PointerKindLink, 2), 32'h8000_0001, 1);
    ind_write(matcher_address(2, PointerKindQueue, 0), 32'(M), 1);
    ind_write(matcher_address(0, PointerKindQueue, Q - 1), 32'hFFFF_FFFF, 1);
    ind_write(matcher_address(0, PointerKindLink, M), 0, 1);
    ind_write(matcher_address(0, PointerKindLink, 63), 0, 1);
    ind_write(matcher_address(1, PointerKindQueue, Q), 0, 1);
    ind_write(matcher_address(0, 3, 0), 0, 1);
    if (master_slave()) begin
      ind_write(matcher_address(0, PointerKindSlave, 1 * SlaveStride + 2), 32'(N), 1);
      ind_write(matcher_address(0, PointerKindSlave, K * SlaveStride), 0, 1);
      ind_write(matcher_address(0, PointerKindSlave, M), 0, 1);
    end else begin
      ind_write(matcher_address(0, PointerKindSlave, 0), 0, 1);
    end
    ind_write(central_address(0, K), 0, 1);
    ind_write(central_address(1, 0), 32'(K), 1);
    ind_write(central_address(2, 2), 32'h8000_0000, 1);
    ind_write(central_address(0, 0) | 32'h8, 0, 1);
    ind_write(matcher_address(K, PointerKindLink, 0), 0, 1);
    ind_write(central_address(M, 0), 0, 1);
    ind_write(matcher_address(1, PointerKindLink, 0, 1), 32'(link_range()), 1);
    ind_write(central_address(2, 0, 1), 32'(K), 1);
    ind_read(matcher_address(0, 3, 0), value, 1);
    check_pointers(state, "after refused writes", 0);
    check_pointers(other, "after refused writes", 1);

    // enabled again: refused once the next slot has begun
    reg_write(AKM_CTRL, ctrl_word(1, 4));
    wait_slot_cycle(0);
    wait_slot_cycle(2);
    read_status(drained);
    if (drained) tb_fail("STATUS.DRAINED still set a slot after the enable");
    early_write(matcher_address(2, PointerKindLink, 1), 32'((state.link[2][1] + 1) % link_range()),
                "P_L(2,1) after the enable");
    early_write(central_address(1, 2), 32'((state.central[1][2] + 1) % K),
                "P_C(1,2) after the enable");

    // a write early in each slot after a disable with nothing in flight, taken from the third
    // boundary on; the address is written beforehand so that each probe fits in its slot
    wait_slot_cycle(2);
    disable_slot = current_slot();
    reg_write(AKM_CTRL, ctrl_word(0, 4));
    fabric.u_apb.write(16'(AKM_IND_ADDR), 32'(matcher_address(1, PointerKindQueue, 5)));
    for (int offset = 1; offset <= 3; offset++) begin
      bit taken;
      taken = offset == 3;
      wait_until(disable_slot + offset, 1, "drain probe");
      fabric.u_apb.write(16'(AKM_IND_DATA), 32'(offset - 1), !taken);
      read_status(drained);
      if (drained != taken) begin
        tb_fail($sformatf(
                "STATUS.DRAINED %0d in slot disable+%0d, expected %0d", drained, offset, taken));
      end
      $display("examples: pointer write in slot disable+%0d %s", offset,
               taken ? "taken" : "refused");
    end
    fabric.u_apb.read(16'(AKM_IND_DATA), value);
    if (value !== 32'd2) tb_fail($sformatf("P_V(1,5) reads %0d after the drain probes", value));
    state.queue[1][5] = 2;
    fabric.g_schedule.u_schedule_checker.preload_matcher(1, PointerKindQueue, 5, 2, 0);
    check_pointers(state, "after the drain probes", 0);
    check_pointers(other, "after the drain probes", 1);

    // traffic on the written pointers, matched cell by cell against the model
    reg_write(AKM_CTRL, ctrl_word(1, 4));
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < P; p++) begin
        akm_cell unused;
        unused = send_cell(p, (p * 4 + round * 5 + 1) % P);
      end
      wait_cycles(2 * SlotCycles);
    end
    wait_delivered("traffic on the written pointers");
    reg_write(AKM_CTRL, ctrl_word(0, 4));
    wait_drained("final drain");
    check_against_model("after the traffic");
  endtask

  string test_name;

  initial begin
    int errors;
    tb_errors = 0;
    test_name = fabric.requested_test();
    rst_n <= 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(ResetSyncStages + 2);
    $display("examples: test %s N=%0d M=%0d K=%0d Scheme=%0d", test_name, N, M, K, Scheme);
    case (test_name)
      "crrd_example": begin
        if (Scheme != AKM_SCHEME_CRRD) tb_fail("crrd_example needs Scheme=0");
        else test_example(ExampleCrrd);
      end
      "cmsd_example": begin
        if (Scheme != AKM_SCHEME_CMSD) tb_fail("cmsd_example needs Scheme=1");
        else test_example(ExampleCmsd);
      end
      "crrd_og_example": begin
        if (Scheme != AKM_SCHEME_CRRD_OG) tb_fail("crrd_og_example needs Scheme=2");
        else test_example(ExampleOpenGrant);
      end
      "pointer_access": test_pointer_access();
      "set_alternation": begin
        if (Scheme != AKM_SCHEME_CRRD) tb_fail("set_alternation needs Scheme=0");
        else test_set_alternation();
      end
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    if (fabric.schedule_matched_cells == 0) tb_fail("no dispatch compared with the model");
    fabric.g_schedule.u_schedule_checker.report();
    errors = tb_errors + fabric.checker_errors();
    $display("examples: %0d cycles simulated, %0d cells sent, %0d delivered", cycle,
             sent_cells.size(), delivered_cells);
    fabric.report_verdict(errors);
  end

endmodule
