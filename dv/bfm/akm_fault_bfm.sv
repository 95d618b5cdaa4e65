module akm_fault_bfm
  import akm_pkg::*;
  import akm_fault_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 8,
    parameter int K = 8,
    parameter int ImCapacity = ImCellCapacity,
    localparam int P = N * K,
    localparam int SchedLinks = K * M,
    localparam int CentralLinks = M * K,
    localparam int Notices = K * K,
    localparam int TagBit = 16 * 8,
    localparam int ResetSyncStages = 4
) (
    input logic clk,
    input logic rst_n
);

  typedef struct {
    fault_kind_e kind;
    int          target;
    int          slot;
    int          tag;
    int          source;
    int          data_slot;
  } fault_record_t;

  fault_record_t                        records              [$];

  // armed faults, a budget of -1 never runs out
  int                                   request_budget = 0;
  logic          [  SchedLinks-1:0]     request_links = '0;
  int                                   grant_budget = 0;
  logic          [  SchedLinks-1:0]     grant_links = '0;
  bit                                   grant_regular_only = 0;
  int                                   grant_first_slot = 0;
  int                                   grant_last_slot = -1;
  int                                   accept_budget = 0;
  logic          [  SchedLinks-1:0]     accept_links = '0;
  int                                   notice_budget = 0;
  logic          [     Notices-1:0]     notice_targets = '0;
  int                                   credit_budget = 0;
  logic          [           P-1:0]     credit_ports = '0;
  credit_mode_e                         credit_mode = CreditAny;
  int                                   crc_budget = 0;
  logic          [CentralLinks-1:0]     crc_links = '0;
  int                                   source_budget = 0;
  logic          [CentralLinks-1:0]     source_links = '0;
  logic          [CentralLinks-1:0]     idle_links = '0;
  int                                   idle_first_slot = 0;
  int                                   idle_last_slot = 0;
  int                                   copy_budget = 0;
  int                                   copy_source = -1;
  int                                   copy_target = -1;

  // time base of IM 0
  logic          [SlotCycleWidth-1:0]   slot_cycle;
  logic          [     SlotWidth-1:0]   slot_number;
  logic          [ResetSyncStages-1:0]  reset_pipe;
  logic                                 in_reset;

  assign slot_cycle  = g_im[0].u_input_module.u_voq_manager.u_slot_timer.slot_cycle;
  assign slot_number = g_im[0].u_input_module.u_voq_manager.u_slot_timer.slot_number;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_pipe <= '1;
    else reset_pipe <= {reset_pipe[ResetSyncStages-2:0], 1'b0};
  end

  assign in_reset = !rst_n || reset_pipe[ResetSyncStages-1];

  function automatic int absolute_cycle();
    return int'(slot_number) * SlotCycles + int'(slot_cycle);
  endfunction

  function automatic bit take(ref int budget);
    if (budget == 0) return 0;
    if (budget > 0) budget--;
    return 1;
  endfunction

  function automatic void note(fault_kind_e kind, int target, int tag, int source = -1,
                              int data_slot = -1);
    fault_record_t record;
    record.kind = kind;
    record.target = target;
    record.slot = int'(slot_number);
    record.tag = tag;
    record.source = source;
    record.data_slot = data_slot;
    records.push_back(record);
  endfunction

  function automatic int count(fault_kind_e kind);
    int total;
    total = 0;
    foreach (records[e]) if (records[e].kind == kind) total++;
    return total;
  endfunction

  function automatic bit grant_slot_armed();
    return int'(slot_number) >= grant_first_slot &&
        (grant_last_slot < 0 || int'(slot_number) <= grant_last_slot);
  endfunction

  task automatic disarm();
    request_budget = 0;
    grant_budget   = 0;
    grant_first_slot = 0;
    grant_last_slot = -1;
    accept_budget  = 0;
    notice_budget  = 0;
    credit_budget  = 0;
    crc_budget     = 0;
    source_budget  = 0;
    copy_budget    = 0;
    idle_links     = '0;
  endtask

  task automatic corrupt_requests(logic [SchedLinks-1:0] links, int budget);
    request_links  = links;
    request_budget = budget;
  endtask

  task automatic corrupt_grants(logic [SchedLinks-1:0] links, int budget, bit regular_only = 0);
    grant_links = links;
    grant_regular_only = regular_only;
    grant_first_slot = 0;
    grant_last_slot = -1;
    grant_budget = budget;
  endtask

  // every grant on the links in phase-2 slots first to last
  task automatic corrupt_grants_in_slots(logic [SchedLinks-1:0] links, int first_slot,
                                         int last_slot, bit regular_only = 0);
    grant_links = links;
    grant_regular_only = regular_only;
    grant_first_slot = first_slot;
    grant_last_slot = last_slot;
    grant_budget = -1;
  endtask

  task automatic corrupt_accepts(logic [SchedLinks-1:0] links, int budget);
    accept_links  = links;
    accept_budget = budget;
  endtask

  task automatic corrupt_notices(logic [Notices-1:0] targets, int budget);
    notice_targets = targets;
    notice_budget  = budget;
  endtask

  task automatic corrupt_credits(logic [P-1:0] ports, int budget, credit_mode_e mode = CreditAny);
    credit_ports  = ports;
    credit_mode   = mode;
    credit_budget = budget;
  endtask

  task automatic corrupt_link_crc(logic [CentralLinks-1:0] links, int budget);
    crc_links  = links;
    crc_budget = budget;
  endtask

  task automatic corrupt_link_source(logic [CentralLinks-1:0] links, int budget);
    source_links  = links;
    source_budget = budget;
  endtask

  // LC(r,j) carries nothing for the cells of data slots first to last
  task automatic hold_idle(int link, int first_slot, int last_slot);
    hold_idle_links(CentralLinks'(1) << link, first_slot, last_slot);
  endtask

  // every output of CM(r) idle, a failed central module
  task automatic hold_central_idle(int central, int first_slot, int last_slot);
    hold_idle_links({K{1'b1}} << (central * K), first_slot, last_slot);
  endtask

  task automatic hold_idle_links(logic [CentralLinks-1:0] links, int first_slot, int last_slot);
    idle_first_slot = first_slot;
    idle_last_slot = last_slot;
    idle_links = links;
  endtask

  // the next cells on LC(r,j) also appear on the idle LC(r,j')
  task automatic copy_cells(int source, int target, int budget);
    copy_source = source;
    copy_target = target;
    copy_budget = budget;
  endtask

  // one stored bit of an IM buffer bank, through the macro model
  int flip_module = -1;
  int flip_bank = 0;
  int flip_row = 0;
  int flip_column = 0;
  event flip_request;

  task automatic flip_im_bit(int module_index, int bank, int row, int column);
    flip_module = module_index;
    flip_bank = bank;
    flip_row = row;
    flip_column = column;
    ->flip_request;
    #0;
    flip_module = -1;
  endtask

  // a bank of more than 256 rows is a column of 256-row macro pairs
  localparam int FlipPairRows = 256;
  localparam int FlipPairs = (ImCapacity / 2 + FlipPairRows - 1) / FlipPairRows;

  for (genvar i = 0; i < K; i++) begin : g_flip_module
    for (genvar b = 0; b < Banks; b++) begin : g_flip_bank
      for (genvar pair = 0; pair < FlipPairs; pair++) begin : g_flip_pair
        always @(flip_request) begin
          if (flip_module == i && flip_bank == b && flip_row / FlipPairRows == pair) begin
            g_im[i].u_input_module.u_cell_buffer.gen_bank[b].u_ram.gen_pair[pair].gen_wide[0]
                .gen_macro.u_macro.flip_bit(flip_row % FlipPairRows, flip_column);
          end
        end
      end
    end
  end

  // scheduling messages, each in its own cycle of the phase-2 slot
  for (genvar l = 0; l < SchedLinks; l++) begin : g_sched
    request_t request_bad;
    grant_t   grant_bad;
    accept_t  accept_bad;

    always @(negedge clk) begin
      if (!in_reset && slot_cycle == SlotCycleWidth'(RequestCycle) && request_links[l] &&
          sched_link[l].request.valid && take(request_budget)) begin
        request_bad = sched_link[l].request;
        request_bad.parity = !request_bad.parity;
        note(FaultRequest, l, 0);
        force sched_link[l].request = request_bad;
        @(posedge clk);
        #0 release sched_link[l].request;
      end
    end

    always @(negedge clk) begin
      if (!in_reset && slot_cycle == SlotCycleWidth'(GrantCycle) && grant_links[l] &&
          sched_link[l].grant.valid && !(grant_regular_only && sched_link[l].grant.open) &&
          grant_slot_armed() && take(grant_budget)) begin
        grant_bad = sched_link[l].grant;
        grant_bad.parity = !grant_bad.parity;
        note(FaultGrant, l, 0);
        force sched_link[l].grant = grant_bad;
        @(posedge clk);
        #0 release sched_link[l].grant;
      end
    end

    always @(negedge clk) begin
      if (!in_reset && slot_cycle == SlotCycleWidth'(AcceptCycle) && accept_links[l] &&
          sched_link[l].accept.valid && take(accept_budget)) begin
        accept_bad = sched_link[l].accept;
        accept_bad.parity = !accept_bad.parity;
        note(FaultAccept, l, 0);
        force sched_link[l].accept = accept_bad;
        @(posedge clk);
        #0 release sched_link[l].accept;
      end
    end
  end

  // dispatch notices in cycle 0 of the data slot
  for (genvar n = 0; n < Notices; n++) begin : g_notice
    logic parity_bad;

    always @(negedge clk) begin
      if (!in_reset && slot_cycle == '0 && notice_targets[n] && |notice[n].valid &&
          take(notice_budget)) begin
        parity_bad = !notice[n].parity;
        note(FaultNotice, n, 0);
        force notice[n].parity = parity_bad;
        @(posedge clk);
        #0 release notice[n].parity;
      end
    end
  end

  // credit and reply messages
  for (genvar p = 0; p < P; p++) begin : g_credit
    credit_msg_t message_bad;

    always @(negedge clk) begin
      if (!in_reset && credit_ports[p] && credit_bus[p].message.valid &&
          (credit_mode == CreditEvery ||
           (credit_mode == CreditAny ? !credit_bus[p].message.reply : credit_bus[p].message.reply)) &&
          take(credit_budget)) begin
        message_bad = credit_bus[p].message;
        if (credit_mode == CreditReplyEpoch) begin
          message_bad.epoch  = message_bad.epoch + 1'b1;
          message_bad.parity = credit_parity(message_bad);
        end else begin
          message_bad.parity = !message_bad.parity;
        end
        note(FaultCredit, p, int'(message_bad.source));
        force credit_bus[p].message = message_bad;
        @(posedge clk);
        #0 release credit_bus[p].message;
      end
    end
  end

  // cm output links LC(r,j), index r*K + j
  logic       [BeatWidth-1:0] link_data[CentralLinks];
  link_side_t                 link_side[CentralLinks];

  for (genvar l = 0; l < CentralLinks; l++) begin : g_link_watch
    assign link_data[l] = cm_link[l].data;
    assign link_side[l] = cm_link[l].side;
  end

  // A copied cell is taken from the crossbar output registers, not from cm_link, because a
  // force whose value is read through the forced interface array does not build in Verilator.
  logic       [BeatWidth-1:0] crossbar_data[CentralLinks];
  link_side_t                 crossbar_side[CentralLinks];

  for (genvar r = 0; r < M; r++) begin : g_crossbar_watch
    for (genvar j = 0; j < K; j++) begin : g_output
      assign crossbar_data[r*K+j] = g_cm[r].u_central_module.u_crossbar.out_data[j];
      assign crossbar_side[r*K+j] = g_cm[r].u_central_module.u_crossbar.out_side[j];
    end
  end

  for (genvar l = 0; l < CentralLinks; l++) begin : g_link
    localparam int Central = l / K;
    localparam int Om = l % K;
    logic       [BeatWidth-1:0] data_bad;
    link_side_t                 side_bad;
    int                         start;
    int                         stop;

    // one payload bit of beat 2, so only the crc check sees it
    always @(negedge clk) begin
      if (!in_reset && crc_links[l] && link_side[l].valid && link_side[l].first &&
          !link_side[l].poison && take(crc_budget)) begin
        note(FaultLinkCrc, l, int'(link_data[l][TagBit+:32]));
        repeat (2) @(negedge clk);
        data_bad = link_data[l];
        data_bad[5] = !data_bad[5];
        force cm_link[l].data = data_bad;
        @(posedge clk);
        #0 release cm_link[l].data;
      end
    end

    // source bit 0 of beat 3, parity kept good
    always @(negedge clk) begin
      if (!in_reset && source_links[l] && link_side[l].valid && link_side[l].first &&
          take(source_budget)) begin
        note(FaultLinkSource, l, int'(link_data[l][TagBit+:32]));
        repeat (3) @(negedge clk);
        side_bad = link_side[l];
        side_bad.source[0] = !side_bad.source[0];
        side_bad.parity = link_side_parity(side_bad);
        force cm_link[l].side = side_bad;
        @(posedge clk);
        #0 release cm_link[l].side;
      end
    end

    // whole cell times of the link, from beat 0 of the first slot to beat 7 of the last
    always @(negedge clk) begin
      if (!in_reset && idle_links[l]) begin
        start = idle_first_slot * SlotCycles + Central + ImToCmOutLatency;
        stop  = idle_last_slot * SlotCycles + Central + ImToCmOutLatency + CellBeats - 1;
        // force from the rising edge that opens the first cell time, so that every
        // sampler sees whole idle cell times
        if (absolute_cycle() == start - 1) begin
          @(posedge clk);
          #0;
          force cm_link[l].side = '0;
          force cm_link[l].data = '0;
          while (absolute_cycle() != stop && idle_links[l]) @(negedge clk);
          @(posedge clk);
          #0;
          release cm_link[l].side;
          release cm_link[l].data;
          idle_links[l] = 1'b0;
        end
      end
    end

    // the target mirrors the source from the cycle before its cell time, so the copy lines up
    // with the beats that every sampler sees
    always @(negedge clk) begin
      if (!in_reset && copy_target == l && copy_source >= 0 && copy_budget != 0 &&
          slot_cycle == SlotCycleWidth'((Central + ImToCmOutLatency + SlotCycles - 1) % SlotCycles))
      begin
        force cm_link[l].data = crossbar_data[copy_source];
        force cm_link[l].side = crossbar_side[copy_source];
        @(negedge clk);
        if (link_side[copy_source].valid && link_side[copy_source].first && take(copy_budget)) begin
          note(FaultLinkCopy, l, int'(link_data[copy_source][TagBit+:32]));
          repeat (CellBeats - 1) @(negedge clk);
        end
        @(posedge clk);
        #0;
        release cm_link[l].data;
        release cm_link[l].side;
      end
    end
  end

  // cells lost on a held link, from the IM link that feeds it
  for (genvar i = 0; i < K; i++) begin : g_idle_watch
    for (genvar r = 0; r < M; r++) begin : g_link
      always @(negedge clk) begin
        int slot;
        int om;
        if (!in_reset && im_link[i*M+r].side.valid && im_link[i*M+r].side.first) begin
          slot = (absolute_cycle() - r - ImToLinkLatency) / SlotCycles;
          om = int'(im_link[i*M+r].data[5:3]);
          if (om < K && idle_links[r*K+om] && slot >= idle_first_slot && slot <= idle_last_slot)
          begin
            note(FaultLinkIdle, r * K + om, int'(im_link[i*M+r].data[TagBit+:32]), i, slot);
          end
        end
      end
    end
  end

endmodule
