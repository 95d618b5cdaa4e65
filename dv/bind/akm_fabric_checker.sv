module akm_fabric_checker
  import akm_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 8,
    parameter int K = 8,
    parameter int ResetSyncStages = 4,
    // read cycle of beat 0 to the first cycle in which the om pair count includes the cell
    parameter int OmCountDelay = ImToOmLatency + 2,
    parameter int PrintLimit = 20,
    localparam int P = N * K,
    localparam int Q = N * K
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [P-1:0]                s_axis_tvalid,
    input logic [P-1:0]                s_axis_tready,
    input logic [P-1:0][BeatWidth-1:0] s_axis_tdata,
    input logic [P-1:0]                s_axis_tlast,
    input logic [P-1:0]                m_axis_tvalid,
    input logic [P-1:0]                m_axis_tready,
    input logic [P-1:0][BeatWidth-1:0] m_axis_tdata,
    input logic [P-1:0]                m_axis_tlast,
    input logic [P-1:0]                m_axis_tuser,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [ 15:0]                paddr,
    input logic [ 31:0]                pwdata,
    input logic [  3:0]                pstrb,
    input logic [  2:0]                pprot,
    input logic [ 31:0]                prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq
);

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= PrintLimit) $error("fabric checker: %s", message);
  endfunction

  // reset as released by the synchronizer
  logic   [ResetSyncStages-1:0] reset_pipe;
  logic                         in_reset;
  logic   [ SlotCycleWidth-1:0] expected_cycle;
  logic   [      SlotWidth-1:0] expected_slot;
  longint                       cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_pipe <= '1;
    else reset_pipe <= {reset_pipe[ResetSyncStages-2:0], 1'b0};
  end

  assign in_reset = !rst_n || reset_pipe[ResetSyncStages-1];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_reset) begin
      expected_cycle <= '0;
      expected_slot  <= '0;
    end else begin
      expected_cycle <= expected_cycle + 1'b1;
      if (expected_cycle == SlotCycleWidth'(LastSlotCycle)) expected_slot <= expected_slot + 1'b1;
    end
  end

  initial cycle = 0;

  // ports during reset, from the first clock edge, because the state before it is unknown
  a_reset_quiet :
  assert property (@(posedge clk) in_reset && cycle > 0 |->
      !s_axis_tready && !m_axis_tvalid && !pready && !irq)
  else fail("tready, tvalid, pready or irq high during reset");

  // egress handshake
  for (genvar p = 0; p < P; p++) begin : g_check_egress
    a_hold :
    assert property (@(posedge clk) disable iff (in_reset)
        m_axis_tvalid[p] && !m_axis_tready[p] |=>
        m_axis_tvalid[p] && $stable(
        m_axis_tdata[p]
    ) && $stable(
        m_axis_tlast[p]
    ) && $stable(
        m_axis_tuser[p]
    ))
    else fail($sformatf("egress port %0d changed a beat that was not taken", p));

    a_known :
    assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
        m_axis_tvalid[p]
    ) && !$isunknown(
        s_axis_tready[p]
    ))
    else fail($sformatf("port %0d handshake unknown", p));
  end

  // slot timers against the reset release and each other
  for (genvar i = 0; i < K; i++) begin : g_check_timer
    wire [SlotCycleWidth-1:0] slot_cycle =
        g_im[i].u_input_module.u_voq_manager.u_slot_timer.slot_cycle;
    wire [SlotWidth-1:0] slot_number =
        g_im[i].u_input_module.u_voq_manager.u_slot_timer.slot_number;

    a_slot_cycle :
    assert property (@(posedge clk) disable iff (in_reset) slot_cycle == expected_cycle)
    else fail($sformatf("IM %0d slot cycle %0d, expected %0d", i, slot_cycle, expected_cycle));

    a_slot_number :
    assert property (@(posedge clk) disable iff (in_reset) slot_number == expected_slot)
    else fail($sformatf("IM %0d slot %0d, expected %0d", i, slot_number, expected_slot));
  end

  // pointer set of phase 1 in IM i during slot s against phase 2 in every CM during slot s+1
  logic [K-1:0] phase1_set;
  logic [K-1:0] phase1_set_before;
  logic [M-1:0] phase2_set;
  logic         phase1_seen;

  for (genvar i = 0; i < K; i++) begin : g_phase1_set
    assign phase1_set[i] = g_im[i].u_input_module.u_dispatch_matcher.phase1_set;
  end

  for (genvar r = 0; r < M; r++) begin : g_phase2_set
    assign phase2_set[r] = g_cm[r].u_central_module.u_central_arbiter.phase2_set;
  end

  always @(posedge clk) begin
    if (in_reset) begin
      phase1_seen <= 1'b0;
    end else if (expected_cycle == SlotCycleWidth'(LastSlotCycle)) begin
      phase1_seen       <= 1'b1;
      phase1_set_before <= phase1_set;
    end
  end

  for (genvar l = 0; l < K * M; l++) begin : g_check_pointer_set
    localparam int Im = l / M;
    localparam int Central = l % M;

    a_pointer_set_agrees :
    assert property (@(posedge clk) disable iff (in_reset)
        phase1_seen |-> phase2_set[Central] == phase1_set_before[Im])
    else
      fail($sformatf(
           "CM %0d serves pointer set %0d, IM %0d ran phase 1 on set %0d",
           Central,
           phase2_set[Central],
           Im,
           phase1_set_before[Im]
           ));
  end

  // one cell per link per slot, at the link's own phase
  for (genvar l = 0; l < K * M; l++) begin : g_check_im_link
    localparam int Im = l / M;
    localparam int Link = l % M;
    wire link_side_t side = im_link[l].side;
    wire [SlotCycleWidth-1:0] slot_cycle =
        g_im[Im].u_input_module.u_voq_manager.u_slot_timer.slot_cycle;

    a_cell_length :
    assert property (@(posedge clk) disable iff (in_reset)
        side.valid && side.first |=> (side.valid && !side.first) [* CellBeats - 1])
    else
      fail($sformatf("LI(%0d,%0d) cell shorter than 8 beats or a second cell in the slot", Im, Link
           ));

    // kept procedural, because the coverage simulator misjudged it as a property
    logic previous_valid;
    always @(posedge clk) begin
      if (!in_reset && side.valid && !side.first && !previous_valid) begin
        fail($sformatf("LI(%0d,%0d) beat outside a cell", Im, Link));
      end
      previous_valid <= !in_reset && side.valid;
    end

    a_cell_phase :
    assert property (@(posedge clk) disable iff (in_reset)
        side.valid && side.first |-> slot_cycle == SlotCycleWidth'((Link + ImToLinkLatency) % SlotCycles))
    else fail($sformatf("LI(%0d,%0d) cell started in slot cycle %0d", Im, Link, slot_cycle));
  end

  for (genvar l = 0; l < M * K; l++) begin : g_check_cm_link
    localparam int Central = l / K;
    localparam int Om = l % K;
    wire link_side_t side = cm_link[l].side;

    a_cell_length :
    assert property (@(posedge clk) disable iff (in_reset)
        side.valid && side.first |=> (side.valid && !side.first) [* CellBeats - 1])
    else
      fail($sformatf(
           "LC(%0d,%0d) cell shorter than 8 beats or a second cell in the slot", Central, Om));

    logic previous_valid;
    always @(posedge clk) begin
      if (!in_reset && side.valid && !side.first && !previous_valid) begin
        fail($sformatf("LC(%0d,%0d) beat outside a cell", Central, Om));
      end
      previous_valid <= !in_reset && side.valid;
    end

    a_cell_phase :
    assert property (@(posedge clk) disable iff (in_reset)
        side.valid && side.first |-> expected_cycle == SlotCycleWidth'((Central + ImToCmOutLatency) % SlotCycles))
    else fail($sformatf("LC(%0d,%0d) cell started in slot cycle %0d", Central, Om, expected_cycle));
  end

  // counters of every voq
  logic [K-1:0][             Q-1:0][            9:0] occupancy;
  logic [K-1:0][             Q-1:0][            1:0] inflight;
  logic [K-1:0][             Q-1:0][CreditWidth-1:0] credits;
  logic [K-1:0][             N-1:0]                  admit_valid;
  logic [K-1:0][             N-1:0][   VoqWidth-1:0] admit_voq;
  logic [K-1:0][             M-1:0]                  read_request;
  logic [K-1:0][             M-1:0][   VoqWidth-1:0] read_queue;
  logic [K-1:0][             M-1:0]                  accept_valid;
  logic [K-1:0][             M-1:0][ModuleWidth-1:0] accept_module;
  logic [K-1:0][SlotCycleWidth-1:0]                  im_cycle;

  for (genvar i = 0; i < K; i++) begin : g_check_voq
    assign im_cycle[i] = g_im[i].u_input_module.u_voq_manager.u_slot_timer.slot_cycle;
    for (genvar v = 0; v < Q; v++) begin : g_check_queue
      assign occupancy[i][v] = g_im[i].u_input_module.u_voq_manager.occupancy_count[v];
      assign inflight[i][v]  = g_im[i].u_input_module.u_voq_manager.inflight_count[v];
      assign credits[i][v]   = g_im[i].u_input_module.u_voq_manager.credit_count[v];

      a_backed :
      assert property (@(posedge clk) disable iff (in_reset) inflight[i][v] <= occupancy[i][v])
      else
        fail($sformatf(
             "IM %0d VOQ %0d has %0d in flight and %0d cells", i, v, inflight[i][v], occupancy[i][v]
             ));

      a_credit_limit :
      assert property (@(posedge clk) disable iff (in_reset) credits[i][v] <= OmCellsPerPair)
      else fail($sformatf("IM %0d VOQ %0d holds %0d credits", i, v, credits[i][v]));
    end
    for (genvar h = 0; h < N; h++) begin : g_check_admit
      assign admit_valid[i][h] = g_im[i].u_input_module.admit_port[h].valid;
      assign admit_voq[i][h]   = g_im[i].u_input_module.admit_port[h].voq;
    end
    for (genvar r = 0; r < M; r++) begin : g_check_read
      assign read_request[i][r] = g_im[i].u_input_module.read_port[r].request;
      assign read_queue[i][r] = g_im[i].u_input_module.read_port[r].queue;
      assign accept_valid[i][r] = sched_link[i*M+r].accept.valid;
      assign accept_module[i][r] = sched_link[i*M+r].accept.module_index;
    end
  end

  // om pair state and credit buses
  logic [K-1:0][N-1:0][K-1:0][CreditWidth-1:0] pending;
  logic [K-1:0][N-1:0][K-1:0][CreditWidth-1:0] pair_occupancy;
  credit_msg_t [P-1:0] message;

  for (genvar j = 0; j < K; j++) begin : g_check_om
    for (genvar h = 0; h < N; h++) begin : g_check_port
      for (genvar i = 0; i < K; i++) begin : g_check_pair
        assign pending[j][h][i] = g_om[j].u_output_module.u_credit_return.pending_count[h][i];
        assign pair_occupancy[j][h][i] =
            g_om[j].u_output_module.u_credit_return.pair_occupancy[h][i];

        a_pair_limit :
        assert property (@(posedge clk) disable iff (in_reset)
            pair_occupancy[j][h][i] <= OmCellsPerPair)
        else
          fail($sformatf(
               "OM %0d port %0d holds %0d cells of IM %0d", j, h, pair_occupancy[j][h][i], i));
      end
    end
  end

  // The IMs register every message at their inputs, and the checks below look
  // at that register. A message still on the bus counts as in flight.
  credit_msg_t [P-1:0] bus_message;

  for (genvar p = 0; p < P; p++) begin : g_check_credit
    assign bus_message[p] = credit_bus[p].message;
    always @(posedge clk) message[p] <= bus_message[p];
  end

  // cells written to each voq list, by the cycle of their beat-0 write
  longint                                 written            [K][Q] [$];
  // dispatched cells on their way to the om, by the cycle the om count includes them
  longint                                 wire_cells         [K][P] [$];
  int                                     bus_previous       [K][P];
  logic   [K-1:0][M-1:0]                  slot_accept_valid;
  logic   [K-1:0][M-1:0][ModuleWidth-1:0] slot_accept_module;
  bit                                     read_this_slot     [K][Q];

  bit                                     unresolved         [K][K];
  int                                     credit_checks = 0;

  function automatic int voq_of(int j, int h);
    return h * K + j;
  endfunction

  // a pair is under resynchronization from a bad credit message or the broadcast that
  // covers its port until two cycles after the reply of the port's newest epoch, and the
  // sum need not hold then
  logic        [P-1:0][EpochWidth-1:0] resync_epoch;
  logic        [P-1:0][         K-1:0] resync_active;
  int                                  resync_release   [P][K];

  // the IMs take credit messages at the rising edge, which is where corruption shows
  credit_msg_t [P-1:0]                 message_at_edge;
  logic        [P-1:0]                 bad_message_seen;

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      message_at_edge[p]  <= message[p];
      bad_message_seen[p] <= message[p].valid && (credit_parity(message[p]) != message[p].parity);
    end
  end

  function automatic bit resync_covers(int p);
    case (control.ctrl.resync_scope)
      ResyncPort:   return p == int'(control.ctrl.resync_index);
      ResyncModule: return p / N == int'(control.ctrl.resync_index);
      ResyncAll:    return 1'b1;
      default:      return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      resync_epoch  <= '0;
      resync_active <= '0;
      foreach (resync_release[p, i]) resync_release[p][i] = 0;
    end else begin
      for (int p = 0; p < P; p++) begin
        for (int i = 0; i < K; i++) begin
          if (resync_release[p][i] > 0) begin
            resync_release[p][i]--;
            if (resync_release[p][i] == 0) resync_active[p][i] <= 1'b0;
          end
        end
        if (message_at_edge[p].valid && message_at_edge[p].reply && !bad_message_seen[p]
            && int'(message_at_edge[p].source) < K
            && message_at_edge[p].epoch == resync_epoch[p]) begin
          resync_release[p][int'(message_at_edge[p].source)] = 2;
        end
        // a message with bad parity is lost and starts a resynchronization of its port
        if (bad_message_seen[p]) begin
          resync_active[p] <= '1;
          for (int i = 0; i < K; i++) resync_release[p][i] = 0;
        end
        if (control.ctrl.resync_update && resync_covers(p)) begin
          resync_epoch[p]  <= resync_epoch[p] + 1'b1;
          resync_active[p] <= '1;
          for (int i = 0; i < K; i++) resync_release[p][i] = 0;
        end
      end
    end
  end

  // credits held, in flight (reserved, granted, on a link, waiting in the om or on the bus)
  // and om occupancy add up to the reservation of every pair
  function automatic void check_credits();
    for (int i = 0; i < K; i++) begin
      for (int j = 0; j < K; j++) unresolved[i][j] = 0;
      // a cell counted as read at the end of cycle 0 shows its voq only in cycle r
      for (int r = 0; r < M; r++) begin
        if (slot_accept_valid[i][r] && im_cycle[i] != '0 && r >= int'(im_cycle[i])) begin
          unresolved[i][slot_accept_module[i][r]] = 1;
        end
      end
      for (int p = 0; p < P; p++) begin
        while (wire_cells[i][p].size() > 0 && wire_cells[i][p][0] <= cycle) begin
          void'(wire_cells[i][p].pop_front());
        end
      end
    end
    for (int j = 0; j < K; j++) begin
      for (int h = 0; h < N; h++) begin
        int p;
        p = j * N + h;
        for (int i = 0; i < K; i++) begin
          int v;
          int on_bus;
          int sum;
          if (unresolved[i][j] || resync_active[p][i]) continue;
          v = voq_of(j, h);
          on_bus = bus_previous[i][p];
          if (message[p].valid && !message[p].reply && int'(message[p].source) == i) begin
            on_bus += int'(message[p].count);
          end
          if (bus_message[p].valid && !bus_message[p].reply
              && int'(bus_message[p].source) == i) begin
            on_bus += int'(bus_message[p].count);
          end
          sum = int'(credits[i][v]) + int'(inflight[i][v]) + wire_cells[i][p].size() +
              int'(pending[j][h][i]) + on_bus + int'(pair_occupancy[j][h][i]);
          credit_checks++;
          if (sum != OmCellsPerPair) begin
            fail($sformatf(
                 {
                   "pair IM %0d port %0d: %0d credits + %0d in flight + %0d on links",
                   " + %0d waiting + %0d on the bus + %0d in the OM = %0d"
                 },
                 i,
                 p,
                 credits[i][v],
                 inflight[i][v],
                 wire_cells[i][p].size(),
                 pending[j][h][i],
                 on_bus,
                 pair_occupancy[j][h][i],
                 sum
                 ));
          end
        end
      end
    end
  endfunction

  // no read before the cell is in its list, one read per voq per data slot
  function automatic void track_cells();
    for (int i = 0; i < K; i++) begin
      for (int h = 0; h < N; h++) begin
        if (admit_valid[i][h]) begin
          int distance;
          distance = (h - int'(im_cycle[i]) + SlotCycles) % SlotCycles;
          if (distance == 0) distance = SlotCycles;
          written[i][admit_voq[i][h]].push_back(cycle + distance);
        end
      end
      if (im_cycle[i] == '0) begin
        for (int v = 0; v < Q; v++) read_this_slot[i][v] = 0;
      end
      for (int r = 0; r < M; r++) begin
        if (read_request[i][r]) begin
          int v;
          v = int'(read_queue[i][r]);
          if (v >= Q) begin
            fail($sformatf("IM %0d link %0d read of VOQ %0d outside the IM", i, r, v));
          end else begin
            if (written[i][v].size() == 0) begin
              fail($sformatf("IM %0d link %0d read of VOQ %0d with no cell admitted", i, r, v));
            end else begin
              if (written[i][v][0] >= cycle) begin
                fail($sformatf(
                     "IM %0d link %0d read of VOQ %0d before its cell was written", i, r, v));
              end
              void'(written[i][v].pop_front());
            end
            if (read_this_slot[i][v]) begin
              fail($sformatf("IM %0d VOQ %0d dispatched twice in one data slot", i, v));
            end
            read_this_slot[i][v] = 1;
            wire_cells[i][(v%K)*N+v/K].push_back(cycle + OmCountDelay);
          end
        end
      end
    end
    for (int p = 0; p < P; p++) begin
      for (int i = 0; i < K; i++) begin
        bus_previous[i][p] = (message[p].valid && !message[p].reply &&
                              int'(message[p].source) == i) ? int'(message[p].count) : 0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      foreach (written[i, v]) written[i][v].delete();
      foreach (wire_cells[i, p]) wire_cells[i][p].delete();
      foreach (bus_previous[i, p]) bus_previous[i][p] = 0;
      foreach (read_this_slot[i, v]) read_this_slot[i][v] = 0;
      slot_accept_valid <= '0;
    end else begin
      check_credits();
      track_cells();
      for (int i = 0; i < K; i++) begin
        if (im_cycle[i] == SlotCycleWidth'(LastSlotCycle)) begin
          slot_accept_valid[i]  <= accept_valid[i];
          slot_accept_module[i] <= accept_module[i];
        end
      end
    end
  end

  // every detection that starts a resync is pending in the fault manager four cycles later,
  // whatever became of its event
  localparam int ResyncRequestDelay = 4;

  for (genvar i = 0; i < K; i++) begin : g_check_port_resync
    for (genvar j = 0; j < K; j++) begin : g_om
      for (genvar h = 0; h < N; h++) begin : g_port
        wire detected = g_im[i].u_input_module.u_voq_manager.credit_error[h*K+j]
            || g_im[i].u_input_module.u_voq_manager.timeout_expired[h*K+j];
        wire pending = u_fault_manager.port_pending[j*N+h];

        a_port_resync_pending :
        assert property (@(posedge clk) disable iff (in_reset)
            detected |-> ##ResyncRequestDelay pending)
        else
          fail($sformatf("IM %0d requested a resync of port %0d that is not pending", i, j * N + h
               ));
      end
    end
  end

  for (genvar j = 0; j < K; j++) begin : g_check_module_resync
    for (genvar r = 0; r < M; r++) begin : g_link
      wire detected = g_om[j].u_output_module.g_receiver[r].u_link_receiver.unexpected
          || g_om[j].u_output_module.g_receiver[r].u_link_receiver.misaligned;
      wire pending = u_fault_manager.module_pending[j];

      a_module_resync_pending :
      assert property (@(posedge clk) disable iff (in_reset)
          detected |-> ##ResyncRequestDelay pending)
      else
        fail($sformatf("link %0d of OM %0d found an unexpected cell, and no resync is pending", r, j
             ));
    end
  end

  final begin
    $display("fabric checker: %0d pair checks, %0d errors", credit_checks, errors);
  end

endmodule
