module akm_voq_order_formal
  import akm_pkg::*;
#(
    parameter  int Modules        = 2,
    parameter  int Ports          = 2,
    parameter  int Links          = 2,
    parameter  int Scheme         = 0,
    parameter  int BufferCapacity = 4,
    parameter  int SlotAdmissions = 0,
    parameter  bit CreditTraffic  = 1'b1,
    parameter  bit CheckReads     = 1'b0,
    localparam int Queues         = Modules * Ports
) (
    input logic                                          clk,
    input logic                                          rst_sync,
    input logic        [       Ports-1:0]                s_axis_tvalid,
    input logic        [       Ports-1:0][BeatWidth-1:0] s_axis_tdata,
    input logic        [       Ports-1:0]                s_axis_tlast,
    input grant_t      [       Links-1:0]                grant_message,
    input credit_msg_t [      Queues-1:0]                credit_message,
    input ctrl_t                                         ctrl,
    input logic                                          req_valid,
    input logic                                          req_write,
    input logic        [IndAddrWidth-1:0]                req_addr,
    input logic        [IndDataWidth-1:0]                req_wdata
);

  // The two marked cells carry these bits of the sequence number in their
  // first beat. Every other beat of every cell has both bits clear.
  localparam int MarkFirst = 8 * HdrSeqByte;
  localparam int MarkSecond = 8 * HdrSeqByte + 1;
  localparam int Marks = 2;

  logic [Ports-1:0] s_axis_tready;

  akm_link_if link[Links] ();
  akm_sched_if sched[Links] ();
  akm_notice_if #(.Links(Links)) notices[Modules] ();
  akm_credit_if credits[Modules*Ports] ();
  akm_ctrl_if control ();
  akm_event_if events ();
  akm_reg_if regs ();

  for (genvar r = 0; r < Links; r++) begin : g_link
    assign sched[r].grant = grant_message[r];
  end

  for (genvar p = 0; p < Modules * Ports; p++) begin : g_credit
    assign credits[p].message = credit_message[p];
  end

  assign control.ctrl   = ctrl;
  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr  = req_addr;
  assign regs.req_wdata = req_wdata;

  akm_input_module #(
      .Modules       (Modules),
      .Ports         (Ports),
      .Links         (Links),
      .Scheme        (Scheme),
      .BufferCapacity(BufferCapacity)
  ) dut (
      .clk          (clk),
      .rst_n        (1'b1),
      .rst_sync     (rst_sync),
      .module_index ('0),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .link         (link),
      .sched        (sched),
      .notices      (notices),
      .credits      (credits),
      .control      (control),
      .events       (events),
      .regs         (regs)
  );

  // start from reset
  logic reset_seen = 1'b0;
  logic rst;

  assign rst = dut.rst;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Reset is applied once, at the start. Register requests are left out, and
  // the register fields of the control word hold their value after reset.
  ctrl_t ctrl_start;

  always_ff @(posedge clk) begin
    ctrl_start <= ctrl;
  end

  always_comb begin
    if (!reset_seen) begin
      assume (rst_sync);
    end else begin
      assume (!rst_sync);
      assume (!req_valid);
      assume (ctrl.sched_enable == ctrl_start.sched_enable);
      assume (ctrl.iterations_minus_one == ctrl_start.iterations_minus_one);
      assume (ctrl.voq_limit == ctrl_start.voq_limit);
      assume (ctrl.watchdog_threshold == ctrl_start.watchdog_threshold);
      assume (ctrl.resync_timeout == ctrl_start.resync_timeout);
    end
  end

  logic [SlotCycleWidth-1:0] slot_cycle;

  always_ff @(posedge clk) begin
    if (rst) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // Grants answer the request of their link in the same slot, a regular one
  // naming the requested module and an open one (CRRD-OG only) another module.
  // Credit messages have good parity and never return more credits than the
  // VOQ has taken.
  request_t [Links-1:0] request_sent;

  always_ff @(posedge clk) begin
    for (int r = 0; r < Links; r++) begin
      if (rst) request_sent[r] <= '0;
      else if (slot_cycle == SlotCycleWidth'(RequestCycle)) begin
        request_sent[r] <= dut.u_voq_manager.request_message[r];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Links; r++) begin
      if (slot_cycle != SlotCycleWidth'(GrantCycle) || !grant_message[r].valid) begin
        assume (grant_message[r] == '0);
      end else begin
        assume (grant_parity(grant_message[r]) == grant_message[r].parity);
        assume (request_sent[r].valid);
        if (grant_message[r].open) begin
          assume (Scheme == int'(SchemeCrrdOg));
          assume (grant_message[r].module_index != request_sent[r].module_index);
          assume (int'(grant_message[r].module_index) < Modules);
        end else begin
          assume (grant_message[r].module_index == request_sent[r].module_index);
        end
      end
    end
    for (int j = 0; j < Modules; j++) begin
      for (int h = 0; h < Ports; h++) begin
        assume (credit_parity(credit_message[j*Ports+h]) == credit_message[j*Ports+h].parity);
        if (credit_message[j*Ports+h].valid && !credit_message[j*Ports+h].reply) begin
          assume (int'(credit_message[j*Ports+h].count)
                  + int'(dut.u_voq_manager.credit_count[h*Modules+j])
                  + int'(dut.u_voq_manager.arrival_count[h*Modules+j]) <= OmCellsPerPair);
        end
      end
    end
  end

  // Credit traffic covers credit messages, replies and resync requests.
  // Without it no VOQ is frozen. A VOQ takes at most one credit per slot, so
  // in 6 slots it keeps 2 of its 8 and a credit message could not change its
  // eligibility.
  always_comb begin
    if (!CreditTraffic) begin
      for (int q = 0; q < Queues; q++) assume (!credit_message[q].valid);
      assume (!ctrl.resync_update);
    end
  end

  // ingress decisions and the marks of the cells in staging
  logic [Ports-1:0] store_first;
  logic [Ports-1:0] store_other;
  logic [Ports-1:0] target_slot;
  logic [Ports-1:0] admit_fire;
  logic [Ports-1:0] candidate_slot;
  logic [Ports-1:0][VoqWidth-1:0] candidate_voq;
  logic [Ports-1:0][1:0][Marks-1:0] staged_mark;
  logic [Ports-1:0][Marks-1:0] admit_mark;
  logic [Ports-1:0][Marks-1:0] input_mark;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign store_first[p] = dut.g_ingress[p].u_ingress_port.store_beat
        && dut.g_ingress[p].u_ingress_port.target_beat == '0;
    assign store_other[p] = dut.g_ingress[p].u_ingress_port.store_beat
        && dut.g_ingress[p].u_ingress_port.target_beat != '0;
    assign target_slot[p] = dut.g_ingress[p].u_ingress_port.target_slot;
    assign admit_fire[p] = dut.g_ingress[p].u_ingress_port.admit_fire;
    assign candidate_slot[p] = dut.g_ingress[p].u_ingress_port.candidate_slot;
    assign candidate_voq[p] = dut.g_ingress[p].u_ingress_port.candidate_voq;
    assign input_mark[p] = {s_axis_tdata[p][MarkSecond], s_axis_tdata[p][MarkFirst]};
    assign admit_mark[p] = admit_fire[p] ? staged_mark[p][candidate_slot[p]] : '0;

    always_ff @(posedge clk) begin
      if (rst) staged_mark[p] <= '0;
      else if (store_first[p]) staged_mark[p][target_slot[p]] <= input_mark[p];
    end
  end

  // a limit of 0 leaves admissions free
  localparam int AdmissionCountWidth = PortWidth + 2;

  logic [AdmissionCountWidth-1:0] slot_admissions;

  always_ff @(posedge clk) begin
    if (rst || slot_cycle == SlotCycleWidth'(LastSlotCycle)) slot_admissions <= '0;
    else slot_admissions <= slot_admissions + AdmissionCountWidth'($countones(admit_fire));
  end

  always_comb begin
    if (SlotAdmissions > 0) begin
      assume (int'(slot_admissions) + $countones(admit_fire) <= SlotAdmissions);
    end
  end

  // buffer decisions at the writer's and the reader's beat 0, and the free at the last beat
  localparam int CellWidth = $clog2(BufferCapacity / 2) + 1;

  logic                 alloc_ok;
  logic [CellWidth-1:0] alloc_cell;
  logic                 read_ok;
  logic [CellWidth-1:0] read_cell;
  logic [ VoqWidth-1:0] read_queue;
  logic                 free_valid;
  logic [CellWidth-1:0] free_cell;

  assign alloc_ok   = dut.u_cell_buffer.alloc_ok;
  assign alloc_cell = dut.u_cell_buffer.alloc_cell;
  assign read_ok    = dut.u_cell_buffer.read_ok;
  assign read_cell  = dut.u_cell_buffer.head_cell;
  assign read_queue = dut.u_cell_buffer.head_queue;
  assign free_valid = dut.u_cell_buffer.free_valid;
  assign free_cell  = dut.u_cell_buffer.free_cell;

  // life of each marked cell, from admission to the free of its buffer cell
  typedef enum logic [2:0] {
    MarkIdle,
    MarkAdmitted,
    MarkQueued,
    MarkRead,
    MarkDone,
    MarkReused
  } mark_state_e;

  mark_state_e [Marks-1:0] state;
  logic [Marks-1:0] entered_first;
  logic [Marks-1:0][PortWidth-1:0] mark_port;
  logic [Marks-1:0][VoqWidth-1:0] mark_voq;
  logic [Marks-1:0][CellWidth-1:0] mark_cell;
  logic [Marks-1:0] admit_now;
  logic [Marks-1:0][PortWidth-1:0] admit_port;
  logic [Marks-1:0][VoqWidth-1:0] admit_voq;
  logic [Marks-1:0] enter_now;
  logic [Marks-1:0] read_now;
  logic [Marks-1:0] free_now;
  logic [Marks-1:0] entered;

  always_comb begin
    admit_now  = '0;
    admit_port = '0;
    admit_voq  = '0;
    for (int m = 0; m < Marks; m++) begin
      for (int p = 0; p < Ports; p++) begin
        if (admit_mark[p][m]) begin
          admit_now[m]  = 1'b1;
          admit_port[m] = PortWidth'(p);
          admit_voq[m]  = candidate_voq[p];
        end
      end
      enter_now[m] = state[m] == MarkAdmitted && slot_cycle == SlotCycleWidth'(mark_port[m]);
      entered[m]   = state[m] inside {MarkQueued, MarkRead, MarkDone, MarkReused};
      read_now[m]  = read_ok && read_cell == mark_cell[m];
      free_now[m]  = free_valid && free_cell == mark_cell[m];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= {Marks{MarkIdle}};
      entered_first <= '0;
      mark_port     <= '0;
      mark_voq      <= '0;
      mark_cell     <= '0;
    end else begin
      for (int m = 0; m < Marks; m++) begin
        if (admit_now[m]) begin
          state[m]     <= MarkAdmitted;
          mark_port[m] <= admit_port[m];
          mark_voq[m]  <= admit_voq[m];
        end
        if (enter_now[m]) begin
          state[m]         <= MarkQueued;
          mark_cell[m]     <= alloc_cell;
          entered_first[m] <= !entered[1-m];
        end
        if (state[m] == MarkQueued && read_now[m]) state[m] <= MarkRead;
        if (state[m] == MarkRead && free_now[m]) state[m] <= MarkDone;
        if (state[m] == MarkDone && alloc_ok && alloc_cell == mark_cell[m]) state[m] <= MarkReused;
      end
    end
  end

  // Wolper marks: each mark on at most one admitted cell, both cells of one
  // VOQ, and never on a beat other than the first
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      if (store_first[p]) assume (input_mark[p] != '1);
      if (store_other[p]) assume (input_mark[p] == '0);
    end
    for (int m = 0; m < Marks; m++) begin
      int admissions;
      admissions = 0;
      for (int p = 0; p < Ports; p++) admissions += int'(admit_mark[p][m]);
      assume (admissions <= 1);
      if (state[m] != MarkIdle) assume (!admit_now[m]);
    end
    if (admit_now[0] && state[1] != MarkIdle) assume (admit_voq[0] == mark_voq[1]);
    if (admit_now[1] && state[0] != MarkIdle) assume (admit_voq[1] == mark_voq[0]);
    if (admit_now[0] && admit_now[1]) assume (admit_voq[0] == admit_voq[1]);
  end

  // The port writes the admitted cell at its next beat-0 cycle into its VOQ.
  // The entry tasks prove this on a lone ingress port. The allocation of the
  // started cell is assumed from the cell buffer proof, because without it
  // this task stalls at 43 cycles.
  for (genvar p = 0; p < Ports; p++) begin : g_write
    logic                write_start;
    logic [VoqWidth-1:0] write_voq;
    logic [   Marks-1:0] write_mark;

    assign write_start = dut.g_ingress[p].u_ingress_port.write_start;
    assign write_voq   = dut.g_ingress[p].u_ingress_port.pending_voq;
    assign write_mark  = {dut.write_port[p].data[MarkSecond], dut.write_port[p].data[MarkFirst]};

    logic [Marks-1:0] write_expected;
    logic [Marks-1:0] write_taken;

    always_comb begin
      for (int m = 0; m < Marks; m++) begin
        write_expected[m] = !(enter_now[m] && int'(mark_port[m]) == p)
            || (write_start && write_voq == mark_voq[m] && write_mark[m] && alloc_ok);
        write_taken[m] = !(write_start && write_mark[m])
            || (enter_now[m] && int'(mark_port[m]) == p);
      end
    end

    always_comb begin
      if (reset_seen && !rst) begin
        assume (write_expected == '1);
        assume (write_taken == '1);
      end
    end
  end

  // A marked cell is read once, from its own VOQ, after the marked cell that
  // entered the VOQ before it. Its buffer cell is neither read nor allocated
  // again before it is freed.
  always_comb begin
    if (reset_seen && !rst) begin
      for (int m = 0; m < Marks; m++) begin
        if (state[m] == MarkQueued && read_now[m]) begin
          assert (read_queue == mark_voq[m]);
          if (entered[1-m] && entered_first[1-m]) begin
            assert (state[1-m] inside {MarkRead, MarkDone, MarkReused});
          end
        end
        if (state[m] inside {MarkRead, MarkDone}) assert (!read_now[m]);
        if (state[m] inside {MarkQueued, MarkRead}) begin
          assert (!(alloc_ok && alloc_cell == mark_cell[m]));
        end
      end
    end
  end

  // Every read request of a link reader names a VOQ that holds an admitted
  // cell not yet read. A scheme fault that dispatches the wrong VOQ keeps the
  // buffer order, so it shows here as a read of a VOQ with no cell.
  localparam int UnreadWidth = $clog2(BufferCapacity + 1) + 1;
  localparam int QueueIndexWidth = $clog2(Queues);

  logic [Links-1:0] read_request;
  logic [Links-1:0][VoqWidth-1:0] request_queue;
  logic [Queues-1:0][UnreadWidth-1:0] admitted_unread;

  for (genvar r = 0; r < Links; r++) begin : g_reader
    assign read_request[r]  = dut.read_port[r].request;
    assign request_queue[r] = dut.read_port[r].queue;
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < Queues; v++) begin
      if (rst) begin
        admitted_unread[v] <= '0;
      end else begin
        logic [UnreadWidth-1:0] count;
        count = admitted_unread[v];
        for (int p = 0; p < Ports; p++) begin
          if (admit_fire[p] && int'(candidate_voq[p]) == v) count = count + 1'b1;
        end
        for (int r = 0; r < Links; r++) begin
          if (read_request[r] && int'(request_queue[r]) == v) count = count - 1'b1;
        end
        admitted_unread[v] <= count;
      end
    end
  end

  always_comb begin
    if (CheckReads && reset_seen && !rst) begin
      for (int r = 0; r < Links; r++) begin
        if (read_request[r]) begin
          assert (int'(request_queue[r]) < Queues);
          assert (admitted_unread[QueueIndexWidth'(request_queue[r])] != '0);
        end
      end
    end
  end

  // both marked cells are read in order, the second one also from the other port
  always_comb begin
    if (reset_seen && !rst) begin
      cover (state[1] == MarkQueued && read_now[1] && state[0] == MarkDone && entered_first[0]);
      cover (state[0] == MarkQueued && read_now[0] && state[1] == MarkRead && entered_first[1]
             && mark_port[0] != mark_port[1]);
    end
  end

endmodule
