module akm_fault_manager
  import akm_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Links = 8,
    parameter int Ports = 8,
    parameter int Sources = Modules + Links + Modules,
    localparam int LinkThresholdWidth = 16,
    localparam int AutoLimitWidth = 4
) (
    input logic clk,
    input logic rst,

           akm_event_if.sink events      [Sources],
           akm_reg_if.slave  regs,
    output logic             event_logged,

    input  logic          [        MaxModules-1:0] software_mask,
    input  logic          [        MaxModules-1:0] auto_mask_clear,
    input  logic          [LinkThresholdWidth-1:0] link_threshold,
    input  logic          [    AutoLimitWidth-1:0] auto_mask_limit,
    input  logic                                   resync_request,
    input  resync_scope_e                          resync_request_scope,
    input  logic          [   FabricPortWidth-1:0] resync_request_index,
    output logic          [        MaxModules-1:0] auto_mask,
    output logic          [        MaxModules-1:0] effective_mask,
    output logic                                   mask_update,
    output logic          [        MaxModules-1:0] mask_value,
    output logic                                   resync_update,
    output resync_scope_e                          resync_scope,
    output logic          [   FabricPortWidth-1:0] resync_index,
    output logic                                   cm_masked,
    output logic                                   threshold_crossed,
    output logic                                   log_overflowed
);

  localparam int FabricPorts = Modules * Ports;
  localparam int PortIndexWidth = (FabricPorts > 1) ? $clog2(FabricPorts) : 1;
  localparam int ModuleIndexWidth = (Modules > 1) ? $clog2(Modules) : 1;
  localparam int ImLane = 0;
  localparam int CmLane = Modules;
  localparam int OmLane = Modules + Links;
  localparam int LinkKindWidth = 2;

  // broadcast in slot t, freeze at S = t + 2, last reply applied in slot S + 4
  localparam int ResyncBusySlots = 7;
  localparam int ResyncBusyWidth = $clog2(ResyncBusySlots + 1);

  localparam int Classes = 7;
  localparam int OverflowClass = 6;
  localparam int CounterWidth = 32;
  localparam int IncrementWidth = $clog2(Sources + 1);
  localparam int RegOffsetWidth = 8;

  // the lanes reach the log through two merges, each with half of the oms
  localparam int LaneDepth = 2;
  localparam int LowOms = Modules / 2;
  localparam int HighOms = Modules - LowOms;
  localparam int LowLanes = Modules + LowOms;
  localparam int HighLanes = Links + HighOms + 1;
  localparam int OwnLane = HighLanes - 1;

  localparam int LogEntries = 64;
  localparam int LogIndexWidth = $clog2(LogEntries);
  localparam int LogCountWidth = LogIndexWidth + 1;
  localparam int LogDropWidth = 2;

  // indirect layout inside space 9
  localparam logic [3:0] RegCounters = 4'h0;
  localparam logic [3:0] RegLog = 4'h1;
  localparam logic [3:0] RegMaskCounts = 4'h2;
  localparam logic [RegOffsetWidth-1:0] RegLogCount = 8'h00;
  localparam logic [RegOffsetWidth-1:0] RegLogOverflow = 8'h01;
  localparam logic [RegOffsetWidth-1:0] RegLogPop = 8'h02;
  localparam int RegLogEntryBase = 'h40;

  typedef logic [CounterWidth-1:0] counter_t;

  typedef struct packed {
    logic [EventLocationWidth-1:0] location;
    event_code_e                   code;
    logic [SlotWidth-1:0]          slot;
  } log_head_t;

  // event code of each counted class
  localparam event_code_e ClassCode[OverflowClass] = '{
      EvRequestParity,
      EvGrantParity,
      EvAcceptParity,
      EvAcceptMismatch,
      EvNoticeParity,
      EvCreditParity
  };

  logic    [SlotCycleWidth-1:0]                   slot_cycle;
  logic    [     SlotWidth-1:0]                   slot_number;
  logic                                           slot_last;

  logic    [       Sources-1:0]                   arrive;
  event_t  [       Sources-1:0]                   arrive_info;
  charge_t [       Sources-1:0][  MaxModules-1:0] lane_charge;
  logic    [       Sources-1:0][DroppedWidth-1:0] lane_dropped;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign arrive[source]       = events[source].valid;
    assign arrive_info[source]  = events[source].event_info;
    assign lane_charge[source]  = events[source].charge;
    assign lane_dropped[source] = events[source].dropped;
  end

  // The lost counts cross the die from every module into an adder in front of
  // the merge registers, so they are registered here first. A loss reaches the
  // overflow class one cycle later and is still counted once.
  logic [Sources-1:0][DroppedWidth-1:0] source_dropped;

  always_ff @(posedge clk) begin
    if (rst) source_dropped <= '0;
    else source_dropped <= lane_dropped;
  end

  // lanes into the two merges, the manager's own events last
  akm_event_if low_lanes[LowLanes] ();
  akm_event_if high_lanes[HighLanes] ();
  akm_event_if low_merged ();
  akm_event_if high_merged ();

  logic   own_valid;
  event_t own_info;

  for (genvar lane = 0; lane < LowLanes; lane++) begin : g_low_lane
    localparam int Source = (lane < Modules) ? ImLane + lane : OmLane + lane - Modules;
    assign low_lanes[lane].valid         = events[Source].valid;
    assign low_lanes[lane].event_info    = events[Source].event_info;
    assign low_lanes[lane].dropped       = source_dropped[Source];
    assign low_lanes[lane].charge        = '0;
    assign low_lanes[lane].resync_ports  = '0;
    assign low_lanes[lane].resync_module = 1'b0;
  end

  for (genvar lane = 0; lane < OwnLane; lane++) begin : g_high_lane
    localparam int Source = (lane < Links) ? CmLane + lane : OmLane + LowOms + lane - Links;
    assign high_lanes[lane].valid         = events[Source].valid;
    assign high_lanes[lane].event_info    = events[Source].event_info;
    assign high_lanes[lane].dropped       = source_dropped[Source];
    assign high_lanes[lane].charge        = '0;
    assign high_lanes[lane].resync_ports  = '0;
    assign high_lanes[lane].resync_module = 1'b0;
  end

  assign high_lanes[OwnLane].valid         = own_valid;
  assign high_lanes[OwnLane].event_info    = own_info;
  assign high_lanes[OwnLane].dropped       = '0;
  assign high_lanes[OwnLane].charge        = '0;
  assign high_lanes[OwnLane].resync_ports  = '0;
  assign high_lanes[OwnLane].resync_module = 1'b0;

  akm_event_merge #(
      .Sources(LowLanes),
      .Depth  (LaneDepth)
  ) u_low_merge (
      .clk    (clk),
      .rst    (rst),
      .sources(low_lanes),
      .merged (low_merged)
  );

  akm_event_merge #(
      .Sources(HighLanes),
      .Depth  (LaneDepth)
  ) u_high_merge (
      .clk    (clk),
      .rst    (rst),
      .sources(high_lanes),
      .merged (high_merged)
  );

  logic unused_merged_side;
  assign unused_merged_side = ^{
      low_merged.charge,
      high_merged.charge,
      low_merged.resync_ports,
      high_merged.resync_ports,
      low_merged.resync_module,
      high_merged.resync_module
  };

  // events lost before the log, every lane and both merges
  logic [DroppedWidth:0] dropped;

  assign dropped = {1'b0, low_merged.dropped} + {1'b0, high_merged.dropped};

  // per-class counters count every lane, before the merges can lose an event
  logic     [   Classes-1:0][IncrementWidth-1:0] increment_next;
  logic     [   Classes-1:0][IncrementWidth-1:0] increment;
  logic     [DroppedWidth:0]                     lost_increment;
  counter_t [   Classes-1:0]                     class_count;

  always_comb begin
    increment_next = '0;
    for (int class_index = 0; class_index < OverflowClass; class_index++) begin
      for (int source = 0; source < Sources; source++) begin
        if (arrive[source] && arrive_info[source].code == ClassCode[class_index]) begin
          increment_next[class_index] = increment_next[class_index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      increment      <= '0;
      lost_increment <= '0;
      class_count    <= '0;
    end else begin
      increment      <= increment_next;
      lost_increment <= dropped;
      for (int class_index = 0; class_index < OverflowClass; class_index++) begin
        class_count[class_index] <= class_count[class_index] + CounterWidth'(increment[class_index]);
      end
      class_count[OverflowClass] <= class_count[OverflowClass] + CounterWidth'(lost_increment);
    end
  end

  // masking counts, link error counts, crossings and the mask broadcast
  logic        [       ModuleWidth-1:0] read_cm;
  logic        [       ModuleWidth-1:0] read_om;
  link_error_e                          read_kind;
  counter_t                             read_link_count;
  logic        [LinkThresholdWidth-1:0] read_mask_count;

  akm_fault_masking #(
      .Modules(Modules),
      .Links  (Links),
      .Sources(Sources)
  ) u_masking (
      .clk              (clk),
      .rst              (rst),
      .slot_number      (slot_number),
      .slot_last        (slot_last),
      .lane_charge      (lane_charge),
      .software_mask    (software_mask),
      .auto_mask_clear  (auto_mask_clear),
      .link_threshold   (link_threshold),
      .auto_mask_limit  (auto_mask_limit),
      .auto_mask        (auto_mask),
      .effective_mask   (effective_mask),
      .mask_update      (mask_update),
      .mask_value       (mask_value),
      .cm_masked        (cm_masked),
      .threshold_crossed(threshold_crossed),
      .own_valid        (own_valid),
      .own_info         (own_info),
      .read_cm          (read_cm),
      .read_om          (read_om),
      .read_kind        (read_kind),
      .read_link_count  (read_link_count),
      .read_mask_count  (read_mask_count)
  );

  // resync requests, queued as pending ports, modules and all. The units request on lanes of
  // their own beside the events, because an event can be lost on its way here. The lanes
  // cross the die from every module, so they are registered here before any logic.
  logic [Modules-1:0][MaxModules * MaxPorts - 1:0] im_resync;
  logic [Modules-1:0]                              om_resync;

  for (genvar module_index = 0; module_index < Modules; module_index++) begin : g_resync_lane
    always_ff @(posedge clk) begin
      if (rst) begin
        im_resync[module_index] <= '0;
        om_resync[module_index] <= 1'b0;
      end else begin
        im_resync[module_index] <= events[ImLane+module_index].resync_ports;
        om_resync[module_index] <= events[OmLane+module_index].resync_module;
      end
    end
  end

  logic unused_resync_lanes;
  assign unused_resync_lanes = ^im_resync;

  logic          [    FabricPorts-1:0] port_new;
  logic          [        Modules-1:0] module_new;
  logic                                all_new;
  logic          [    FabricPorts-1:0] port_pending;
  logic          [        Modules-1:0] module_pending;
  logic                                all_pending;
  logic          [    FabricPorts-1:0] port_served;
  logic          [        Modules-1:0] module_served;
  logic                                all_served;
  logic          [    FabricPorts-1:0] port_busy;
  logic          [        Modules-1:0] module_busy;
  logic                                any_busy;
  logic          [    FabricPorts-1:0] port_ready;
  logic          [        Modules-1:0] module_ready;
  logic                                all_ready;
  logic                                send_valid;
  resync_scope_e                       send_scope;
  logic          [FabricPortWidth-1:0] send_index;

  always_comb begin
    port_new   = '0;
    module_new = '0;
    all_new    = 1'b0;
    for (int im = 0; im < Modules; im++) begin
      port_new = port_new | im_resync[im][FabricPorts-1:0];
    end
    module_new = om_resync;
    if (resync_request) begin
      case (resync_request_scope)
        ResyncAll: all_new = 1'b1;
        ResyncModule: begin
          for (int om = 0; om < Modules; om++) begin
            if (int'(resync_request_index) == om) module_new[om] = 1'b1;
          end
        end
        ResyncPort: begin
          for (int port = 0; port < FabricPorts; port++) begin
            if (int'(resync_request_index) == port) port_new[port] = 1'b1;
          end
        end
        default:   all_new = 1'b0;
      endcase
    end
  end

  // A port stays busy from a broadcast that covers it until every IM has applied that
  // broadcast's reply, and no other broadcast may cover it meanwhile. A second one inside
  // the window would advance the 2-bit epoch while replies are still on the credit bus,
  // and four of them bring an IM back to the epoch of a stale reply.
  logic [FabricPorts-1:0][ResyncBusyWidth-1:0] busy_slots;
  logic                                        broadcast_slot_ends;

  // the window counts slots of the broadcast cycle, which is the cycle after the send
  assign broadcast_slot_ends = (slot_cycle == SlotCycleWidth'(LastSlotCycle - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      busy_slots <= '0;
    end else begin
      for (int port = 0; port < FabricPorts; port++) begin
        if (port_served[port]) begin
          busy_slots[port] <= broadcast_slot_ends ?
              ResyncBusyWidth'(ResyncBusySlots - 1) : ResyncBusyWidth'(ResyncBusySlots);
        end else if (broadcast_slot_ends && busy_slots[port] != '0) begin
          busy_slots[port] <= busy_slots[port] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < FabricPorts; port++) begin
      port_busy[port] = (busy_slots[port] != '0);
    end
    for (int om = 0; om < Modules; om++) begin
      module_busy[om] = (port_busy[om*Ports+:Ports] != '0);
    end
    any_busy = (port_busy != '0);
  end

  // A waiting wider request holds back the narrower ones that it covers, so that their
  // windows run out and it cannot starve.
  always_comb begin
    all_ready = all_pending && !any_busy;
    for (int om = 0; om < Modules; om++) begin
      module_ready[om] = module_pending[om] && !module_busy[om] && !all_pending;
      for (int port = 0; port < Ports; port++) begin
        port_ready[om*Ports+port] = port_pending[om*Ports+port] && !port_busy[om*Ports+port]
            && !module_pending[om] && !all_pending;
      end
    end
  end

  // the fabric first, then modules, then ports, each scope round robin
  logic [         Modules-1:0] module_grant;
  logic [ModuleIndexWidth-1:0] module_grant_index;
  logic                        module_grant_valid;
  logic [ModuleIndexWidth-1:0] module_pointer;
  logic [     FabricPorts-1:0] port_grant;
  logic [  PortIndexWidth-1:0] port_grant_index;
  logic                        port_grant_valid;
  logic [  PortIndexWidth-1:0] port_pointer;
  logic                        module_send;
  logic                        port_send;

  akm_rr_arbiter #(
      .Width(Modules)
  ) u_module_arbiter (
      .request    (module_ready),
      .pointer    (module_pointer),
      .grant_valid(module_grant_valid),
      .grant      (module_grant),
      .grant_index(module_grant_index)
  );

  akm_rr_arbiter #(
      .Width(FabricPorts)
  ) u_port_arbiter (
      .request    (port_ready),
      .pointer    (port_pointer),
      .grant_valid(port_grant_valid),
      .grant      (port_grant),
      .grant_index(port_grant_index)
  );

  assign module_send = !all_ready && module_grant_valid;
  assign port_send   = !all_ready && !module_grant_valid && port_grant_valid;

  always_comb begin
    send_valid    = all_ready || module_send || port_send;
    send_scope    = ResyncPort;
    send_index    = '0;
    port_served   = '0;
    module_served = '0;
    all_served    = all_ready;
    if (all_ready) begin
      send_scope    = ResyncAll;
      port_served   = '1;
      module_served = '1;
    end else if (module_send) begin
      send_scope    = ResyncModule;
      send_index    = FabricPortWidth'(module_grant_index);
      module_served = module_grant;
      for (int om = 0; om < Modules; om++) begin
        port_served[om*Ports+:Ports] = {Ports{module_grant[om]}};
      end
    end else if (port_send) begin
      send_index  = FabricPortWidth'(port_grant_index);
      port_served = port_grant;
    end
  end

  // each pointer moves past the request its scope last sent
  always_ff @(posedge clk) begin
    if (rst) begin
      module_pointer <= '0;
      port_pointer   <= '0;
    end else begin
      if (module_send) begin
        module_pointer <= (int'(module_grant_index) == Modules - 1) ?
            '0 : module_grant_index + 1'b1;
      end
      if (port_send) begin
        port_pointer <= (int'(port_grant_index) == FabricPorts - 1) ? '0 : port_grant_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      port_pending   <= '0;
      module_pending <= '0;
      all_pending    <= 1'b0;
      resync_update  <= 1'b0;
      resync_scope   <= ResyncPort;
      resync_index   <= '0;
    end else begin
      port_pending   <= (port_pending & ~port_served) | port_new;
      module_pending <= (module_pending & ~module_served) | module_new;
      all_pending    <= (all_pending & !all_served) | all_new;
      resync_update  <= send_valid;
      resync_scope   <= send_valid ? send_scope : ResyncPort;
      resync_index   <= send_valid ? send_index : '0;
    end
  end

  // up to two events per cycle into the log, the low merge's first
  log_head_t [   LogEntries-1:0]                       log_head;
  logic      [   LogEntries-1:0][EventDetailWidth-1:0] log_detail;
  logic      [LogIndexWidth-1:0]                       log_first;
  logic      [LogCountWidth-1:0]                       log_count;
  logic      [LogIndexWidth-1:0]                       log_tail;
  logic      [LogIndexWidth-1:0]                       log_second_tail;
  logic                                                log_push;
  logic                                                log_second_push;
  logic      [LogCountWidth-1:0]                       log_pop;
  logic      [ LogDropWidth-1:0]                       log_drops;
  counter_t                                            log_overflow;

  assign log_tail = log_first + LogIndexWidth'(log_count);
  assign log_second_tail = log_tail + LogIndexWidth'(log_push);
  assign log_push = low_merged.valid && (int'(log_count) < LogEntries);
  assign log_second_push = high_merged.valid && (int'(log_count) + int'(log_push) < LogEntries);
  assign log_drops = LogDropWidth'(low_merged.valid && !log_push)
      + LogDropWidth'(high_merged.valid && !log_second_push);

  always_ff @(posedge clk) begin
    if (rst) begin
      log_first      <= '0;
      log_count      <= '0;
      log_overflow   <= '0;
      event_logged   <= 1'b0;
      log_overflowed <= 1'b0;
    end else begin
      log_first <= log_first + LogIndexWidth'(log_pop);
      log_count <= log_count - log_pop + LogCountWidth'(log_push) + LogCountWidth'(log_second_push);
      event_logged <= low_merged.valid || high_merged.valid;
      log_overflowed <= (log_drops != '0) || (dropped != '0);
      log_overflow <= log_overflow + CounterWidth'(log_drops);
    end
  end

  // entries keep the slot stamp of the source
  always_ff @(posedge clk) begin
    if (log_push) begin
      log_head[log_tail].location <= low_merged.event_info.location;
      log_head[log_tail].code     <= low_merged.event_info.code;
      log_head[log_tail].slot     <= low_merged.event_info.slot;
      log_detail[log_tail]        <= low_merged.event_info.detail;
    end
    if (log_second_push) begin
      log_head[log_second_tail].location <= high_merged.event_info.location;
      log_head[log_second_tail].code     <= high_merged.event_info.code;
      log_head[log_second_tail].slot     <= high_merged.event_info.slot;
      log_detail[log_second_tail]        <= high_merged.event_info.detail;
    end
  end

  // indirect access to spaces 8 and 9, answered two cycles after the request
  logic                      reg_hit;
  logic                      reg_stage_valid;
  logic                      reg_stage_write;
  logic                      reg_stage_link;
  logic [               3:0] reg_stage_block;
  logic [RegOffsetWidth-1:0] reg_stage_offset;
  logic [  IndDataWidth-1:0] reg_stage_wdata;
  logic                      reg_is_link;
  logic                      reg_is_counter;
  logic                      reg_is_mask_count;
  logic                      reg_is_entry;
  logic                      reg_is_count;
  logic                      reg_is_overflow;
  logic                      reg_is_pop;
  logic [   LogIndexWidth:0] reg_entry_offset;
  logic [ LogIndexWidth-1:0] reg_entry;
  logic [ LogIndexWidth-1:0] reg_entry_slot;
  logic                      reg_entry_held;
  logic                      reg_error;
  logic [  IndDataWidth-1:0] reg_rdata;

  assign reg_hit = regs.req_valid
      && ((regs.req_addr[15:12] == IndFault) || (regs.req_addr[15:12] == IndLink));

  always_ff @(posedge clk) begin
    if (rst) begin
      reg_stage_valid  <= 1'b0;
      reg_stage_write  <= 1'b0;
      reg_stage_link   <= 1'b0;
      reg_stage_block  <= '0;
      reg_stage_offset <= '0;
      reg_stage_wdata  <= '0;
    end else begin
      reg_stage_valid  <= reg_hit;
      reg_stage_write  <= reg_hit && regs.req_write;
      reg_stage_link   <= reg_hit && (regs.req_addr[15:12] == IndLink);
      reg_stage_block  <= reg_hit ? regs.req_addr[11:8] : '0;
      reg_stage_offset <= reg_hit ? regs.req_addr[RegOffsetWidth-1:0] : '0;
      reg_stage_wdata  <= reg_hit ? regs.req_wdata : '0;
    end
  end

  // in space 8 the block is the CM and the offset holds the OM and the kind
  assign reg_is_link = reg_stage_link && (int'(reg_stage_block) < Links)
      && (int'(reg_stage_offset[7:4]) < Modules) && (int'(reg_stage_offset[3:0]) < LinkErrorKinds);
  assign reg_is_counter = !reg_stage_link && (reg_stage_block == RegCounters)
      && (int'(reg_stage_offset) < Classes);
  assign reg_is_mask_count = !reg_stage_link && (reg_stage_block == RegMaskCounts)
      && (int'(reg_stage_offset) < Links);
  assign reg_is_count = !reg_stage_link && (reg_stage_block == RegLog)
      && (reg_stage_offset == RegLogCount);
  assign reg_is_overflow = !reg_stage_link && (reg_stage_block == RegLog)
      && (reg_stage_offset == RegLogOverflow);
  assign reg_is_pop = !reg_stage_link && (reg_stage_block == RegLog)
      && (reg_stage_offset == RegLogPop);
  assign reg_is_entry = !reg_stage_link && (reg_stage_block == RegLog)
      && (int'(reg_stage_offset) >= RegLogEntryBase)
      && (int'(reg_stage_offset) < RegLogEntryBase + 2 * LogEntries);
  assign reg_entry_offset = (LogIndexWidth + 1)'(reg_stage_offset - RegOffsetWidth'(RegLogEntryBase));
  assign reg_entry = reg_entry_offset[LogIndexWidth:1];
  assign reg_entry_slot = log_first + reg_entry;
  assign reg_entry_held = (LogCountWidth'(reg_entry) < log_count);

  assign read_cm = reg_stage_link ? ModuleWidth'(reg_stage_block) : ModuleWidth'(reg_stage_offset);
  assign read_om = ModuleWidth'(reg_stage_offset[7:4]);
  assign read_kind = link_error_e'(reg_stage_offset[LinkKindWidth-1:0]);

  // reads are refused nowhere inside the map, writes everywhere but LOG_POP
  assign reg_error = reg_stage_valid
      && (!(reg_is_link || reg_is_counter || reg_is_mask_count || reg_is_count || reg_is_overflow
            || reg_is_pop || reg_is_entry)
          || (reg_stage_write && !reg_is_pop));

  always_comb begin
    reg_rdata = '0;
    if (reg_stage_valid && !reg_stage_write) begin
      if (reg_is_link) begin
        reg_rdata = read_link_count;
      end else if (reg_is_counter) begin
        for (int class_index = 0; class_index < Classes; class_index++) begin
          if (int'(reg_stage_offset) == class_index) begin
            reg_rdata = class_count[class_index];
          end
        end
      end else if (reg_is_mask_count) begin
        reg_rdata = IndDataWidth'(read_mask_count);
      end else if (reg_is_count) begin
        reg_rdata = IndDataWidth'(log_count);
      end else if (reg_is_overflow) begin
        reg_rdata = log_overflow;
      end else if (reg_is_entry && reg_entry_held) begin
        reg_rdata = reg_entry_offset[0] ?
            IndDataWidth'(log_detail[reg_entry_slot]) : IndDataWidth'(log_head[reg_entry_slot]);
      end
    end
  end

  always_comb begin
    log_pop = '0;
    if (reg_stage_valid && reg_stage_write && reg_is_pop) begin
      log_pop = (reg_stage_wdata >= IndDataWidth'(log_count)) ?
          log_count : LogCountWidth'(reg_stage_wdata);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_error <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= reg_stage_valid;
      regs.rsp_error <= reg_error;
      regs.rsp_rdata <= reg_rdata;
    end
  end

endmodule
