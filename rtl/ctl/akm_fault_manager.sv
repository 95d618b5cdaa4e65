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

           akm_event_if.sink               events      [Sources],
    input  logic             [Sources-1:0] overflow,
           akm_reg_if.slave                regs,
    output logic                           event_logged,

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
  localparam int ImLane = 0;
  localparam int CmLane = Modules;
  localparam int OmLane = Modules + Links;
  localparam int LinkKinds = 4;
  localparam int LinkKindWidth = 2;
  localparam int LinkCounters = Links * LinkKinds;
  localparam int LinkIndexWidth = ModuleWidth + LinkKindWidth;
  localparam int ChargeWidth = $clog2(2 * Modules + 2);
  localparam int MaskCountWidth = LinkThresholdWidth;

  localparam int Classes = 7;
  localparam int OverflowClass = 6;
  localparam int CounterWidth = 32;
  localparam int IncrementWidth = $clog2(Sources + 2);
  localparam int LogEntries = 32;
  localparam int LogIndexWidth = $clog2(LogEntries);
  localparam int LogCountWidth = LogIndexWidth + 1;
  localparam int RegOffsetWidth = 8;

  // indirect layout inside space 9
  localparam logic [3:0] RegCounters = 4'h0;
  localparam logic [3:0] RegLog = 4'h1;
  localparam logic [3:0] RegMaskCounts = 4'h2;
  localparam logic [RegOffsetWidth-1:0] RegLogCount = 8'h00;
  localparam logic [RegOffsetWidth-1:0] RegLogOverflow = 8'h01;
  localparam logic [RegOffsetWidth-1:0] RegLogPop = 8'h02;
  localparam logic [1:0] RegLogEntryTag = 2'b01;

  // grant without accept in the detail of EvAcceptMismatch
  localparam int GrantWithoutAcceptBit = 15;

  typedef logic [CounterWidth-1:0] counter_t;

  typedef struct packed {
    logic [EventLocationWidth-1:0] location;
    event_code_e                   code;
    logic [SlotWidth-1:0]          slot;
  } log_head_t;

  function automatic event_code_e class_code(input int class_index);
    case (class_index)
      0: return EvRequestParity;
      1: return EvGrantParity;
      2: return EvAcceptParity;
      3: return EvAcceptMismatch;
      4: return EvNoticeParity;
      5: return EvCreditParity;
      default: return EvNone;
    endcase
  endfunction

  logic   [SlotCycleWidth-1:0] slot_cycle;
  logic   [     SlotWidth-1:0] slot_number;
  logic                        slot_last;

  logic   [       Sources-1:0] arrive;
  event_t [       Sources-1:0] arrive_info;

  // merged lane of the log
  akm_event_if merged ();
  logic                                       merge_overflow;

  // per-class counters
  logic     [Classes-1:0][IncrementWidth-1:0] increment_next;
  logic     [Classes-1:0][IncrementWidth-1:0] increment;
  counter_t [Classes-1:0]                     class_count;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign arrive[source]      = events[source].valid;
    assign arrive_info[source] = events[source].event_info;
  end

  // class counters count every lane, before the merge can lose an event
  always_comb begin
    increment_next = '0;
    for (int class_index = 0; class_index < OverflowClass; class_index++) begin
      for (int source = 0; source < Sources; source++) begin
        if (arrive[source] && arrive_info[source].code == class_code(class_index)) begin
          increment_next[class_index] = increment_next[class_index] + 1'b1;
        end
      end
    end
    for (int source = 0; source < Sources; source++) begin
      if (overflow[source]) begin
        increment_next[OverflowClass] = increment_next[OverflowClass] + 1'b1;
      end
    end
    if (merge_overflow) begin
      increment_next[OverflowClass] = increment_next[OverflowClass] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      increment   <= '0;
      class_count <= '0;
    end else begin
      increment <= increment_next;
      for (int class_index = 0; class_index < Classes; class_index++) begin
        class_count[class_index] <= class_count[class_index] + CounterWidth'(increment[class_index]);
      end
    end
  end

  // link events of each OM lane, decoded and registered
  logic [   Modules-1:0][   ModuleWidth-1:0]                   link_cm_next;
  logic [   Modules-1:0]                                       link_event_next;
  logic [   Modules-1:0][LinkIndexWidth-1:0]                   link_event_index_next;
  logic [   Modules-1:0]                                       link_event;
  logic [   Modules-1:0][LinkIndexWidth-1:0]                   link_event_index;
  logic [   Modules-1:0][  LinkCounters-1:0][CounterWidth-1:0] link_count;
  logic [   Modules-1:0][  CounterWidth-1:0]                   link_count_next;
  logic [MaxModules-1:0]                                       clear_cm;

  always_comb begin
    for (int om = 0; om < Modules; om++) begin
      link_cm_next[om] = arrive_info[OmLane+om].location[ModuleWidth+:ModuleWidth];
      link_event_next[om] = arrive[OmLane+om] && (arrive_info[OmLane+om].code >= EvLinkCrc)
          && (arrive_info[OmLane+om].code <= EvLinkUnexpected) && (int'(link_cm_next[om]) < Links);
      link_event_index_next[om] = LinkIndexWidth'({
        link_cm_next[om], LinkKindWidth'(arrive_info[OmLane+om].code - EvLinkCrc)
      });
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_event       <= '0;
      link_event_index <= '0;
    end else begin
      link_event       <= link_event_next;
      link_event_index <= link_event_index_next;
    end
  end

  // one incrementer per OM, the counters of an unmasked CM restart at zero
  always_comb begin
    for (int om = 0; om < Modules; om++) begin
      link_count_next[om] = '0;
      for (int counter = 0; counter < LinkCounters; counter++) begin
        if (int'(link_event_index[om]) == counter) begin
          link_count_next[om] = link_count[om][counter] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_count <= '0;
    end else begin
      for (int om = 0; om < Modules; om++) begin
        for (int counter = 0; counter < LinkCounters; counter++) begin
          if (clear_cm[counter/LinkKinds]) begin
            link_count[om][counter] <= '0;
          end else if (link_event[om] && int'(link_event_index[om]) == counter) begin
            link_count[om][counter] <= link_count_next[om];
          end
        end
      end
    end
  end

  // masking count per CM: link errors, bad grants of its links, grants without an accept
  logic [Links-1:0][   ChargeWidth-1:0] charge_next;
  logic [Links-1:0][   ChargeWidth-1:0] charge;
  logic [Links-1:0][MaskCountWidth-1:0] mask_count;
  logic [Links-1:0][  MaskCountWidth:0] mask_sum;

  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      charge_next[cm] = '0;
      for (int om = 0; om < Modules; om++) begin
        if (link_event_next[om] && int'(link_cm_next[om]) == cm) begin
          charge_next[cm] = charge_next[cm] + 1'b1;
        end
      end
      for (int im = 0; im < Modules; im++) begin
        if (arrive[ImLane+im] && arrive_info[ImLane+im].code == EvGrantParity
            && int'(arrive_info[ImLane+im].location[ModuleWidth-1:0]) == cm) begin
          charge_next[cm] = charge_next[cm] + 1'b1;
        end
      end
      if (arrive[CmLane+cm] && arrive_info[CmLane+cm].code == EvAcceptMismatch
          && arrive_info[CmLane+cm].detail[GrantWithoutAcceptBit]) begin
        charge_next[cm] = charge_next[cm] + 1'b1;
      end
    end
  end

  // the count saturates, so a crossing is never missed by a wrap
  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      mask_sum[cm] = {1'b0, mask_count[cm]} + (MaskCountWidth + 1)'(charge[cm]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      charge     <= '0;
      mask_count <= '0;
    end else begin
      charge <= charge_next;
      for (int cm = 0; cm < Links; cm++) begin
        if (clear_cm[cm]) begin
          mask_count[cm] <= '0;
        end else if (mask_sum[cm][MaskCountWidth]) begin
          mask_count[cm] <= '1;
        end else begin
          mask_count[cm] <= mask_sum[cm][MaskCountWidth-1:0];
        end
      end
    end
  end

  // threshold crossings, one decided per cycle in CM order
  logic   [         Links-1:0] crossed;
  logic   [         Links-1:0] cross_pending;
  logic   [         Links-1:0] cross_new;
  logic                        serve_valid;
  logic   [   ModuleWidth-1:0] serve_cm;
  logic   [AutoLimitWidth-1:0] auto_count;
  logic                        serve_masks;
  logic   [    MaxModules-1:0] effective_previous;
  event_t                      own_info;
  logic                        own_valid;

  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      cross_new[cm] = !crossed[cm] && !clear_cm[cm] && (link_threshold != '0)
          && (mask_count[cm] >= link_threshold);
    end
    serve_valid = 1'b0;
    serve_cm    = '0;
    for (int cm = Links - 1; cm >= 0; cm--) begin
      if (cross_pending[cm]) begin
        serve_valid = 1'b1;
        serve_cm    = ModuleWidth'(cm);
      end
    end
    auto_count = '0;
    for (int cm = 0; cm < Links; cm++) begin
      auto_count = auto_count + AutoLimitWidth'(auto_mask[cm]);
    end
    serve_masks = serve_valid && !effective_mask[serve_cm] && (auto_count < auto_mask_limit);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      crossed            <= '0;
      cross_pending      <= '0;
      auto_mask          <= '0;
      effective_previous <= '0;
      own_valid          <= 1'b0;
      own_info           <= '0;
      cm_masked          <= 1'b0;
      threshold_crossed  <= 1'b0;
    end else begin
      effective_previous <= effective_mask;
      for (int cm = 0; cm < Links; cm++) begin
        if (clear_cm[cm]) begin
          crossed[cm]       <= 1'b0;
          cross_pending[cm] <= 1'b0;
        end else begin
          crossed[cm] <= crossed[cm] || cross_new[cm];
          cross_pending[cm] <= (cross_pending[cm] && !(serve_valid && int'(serve_cm) == cm))
              || cross_new[cm];
        end
      end
      auto_mask <= auto_mask & ~auto_mask_clear;
      if (serve_masks) auto_mask[serve_cm] <= 1'b1;

      own_valid         <= serve_valid;
      cm_masked         <= serve_masks;
      threshold_crossed <= serve_valid && !serve_masks;
      own_info          <= '0;
      if (serve_valid) begin
        own_info.code     <= serve_masks ? EvCmMaskAuto : EvCmThreshold;
        own_info.location <= EventLocationWidth'(serve_cm);
        own_info.detail   <= EventDetailWidth'(mask_count[serve_cm]);
        own_info.slot     <= slot_number;
      end
    end
  end

  // only the CMs of the build can be masked
  assign effective_mask = (software_mask | auto_mask) & MaxModules'((1 << Links) - 1);
  assign clear_cm = effective_previous & ~effective_mask;

  // mask broadcast, at most one per slot
  logic mask_sent;

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_update <= 1'b0;
      mask_value  <= '0;
      mask_sent   <= 1'b0;
    end else begin
      mask_update <= 1'b0;
      if (!mask_sent && (effective_mask != mask_value)) begin
        mask_update <= 1'b1;
        mask_value  <= effective_mask;
      end
      mask_sent <= !slot_last && (mask_sent || (effective_mask != mask_value));
    end
  end

  // resync requests, queued as pending ports, modules and all
  logic          [    FabricPorts-1:0] port_new;
  logic          [        Modules-1:0] module_new;
  logic                                all_new;
  logic          [    FabricPorts-1:0] port_pending;
  logic          [        Modules-1:0] module_pending;
  logic                                all_pending;
  logic          [    FabricPorts-1:0] port_served;
  logic          [        Modules-1:0] module_served;
  logic                                send_valid;
  resync_scope_e                       send_scope;
  logic          [FabricPortWidth-1:0] send_index;

  always_comb begin
    port_new   = '0;
    module_new = '0;
    all_new    = 1'b0;
    for (int im = 0; im < Modules; im++) begin
      if (arrive[ImLane+im] && ((arrive_info[ImLane+im].code == EvCreditParity)
          || (arrive_info[ImLane+im].code == EvResyncTimeout))) begin
        for (int port = 0; port < FabricPorts; port++) begin
          if (int'(arrive_info[ImLane+im].location) == port) port_new[port] = 1'b1;
        end
      end
    end
    for (int om = 0; om < Modules; om++) begin
      if (arrive[OmLane+om] && arrive_info[OmLane+om].code == EvLinkUnexpected) begin
        module_new[om] = 1'b1;
      end
    end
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

  // all first, then modules, then ports, each lowest index first
  always_comb begin
    send_valid    = 1'b0;
    send_scope    = ResyncPort;
    send_index    = '0;
    port_served   = '0;
    module_served = '0;
    if (all_pending) begin
      send_valid    = 1'b1;
      send_scope    = ResyncAll;
      port_served   = '1;
      module_served = '1;
    end else if (module_pending != '0) begin
      send_valid = 1'b1;
      send_scope = ResyncModule;
      for (int om = Modules - 1; om >= 0; om--) begin
        if (module_pending[om]) send_index = FabricPortWidth'(om);
      end
      for (int om = 0; om < Modules; om++) begin
        module_served[om] = (int'(send_index) == om);
        for (int port = 0; port < Ports; port++) begin
          port_served[om*Ports+port] = (int'(send_index) == om);
        end
      end
    end else if (port_pending != '0) begin
      send_valid = 1'b1;
      for (int port = FabricPorts - 1; port >= 0; port--) begin
        if (port_pending[port]) send_index = FabricPortWidth'(port);
      end
      for (int port = 0; port < FabricPorts; port++) begin
        port_served[port] = (int'(send_index) == port);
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
      all_pending    <= all_new;
      resync_update  <= send_valid;
      resync_scope   <= send_valid ? send_scope : ResyncPort;
      resync_index   <= send_valid ? send_index : '0;
    end
  end

  // one event per cycle from the lanes into the log, plus the manager's own
  log_head_t [   LogEntries-1:0]                       log_head;
  logic      [   LogEntries-1:0][EventDetailWidth-1:0] log_detail;
  logic      [LogIndexWidth-1:0]                       log_first;
  logic      [LogCountWidth-1:0]                       log_count;
  logic      [LogIndexWidth-1:0]                       log_tail;
  logic      [LogIndexWidth-1:0]                       log_own_tail;
  logic                                                log_push;
  logic                                                log_own_push;
  logic      [LogCountWidth-1:0]                       log_pop;
  logic      [              1:0]                       log_drops;
  counter_t                                            log_overflow;

  akm_event_merge #(
      .Sources(Sources)
  ) u_event_merge (
      .clk     (clk),
      .rst     (rst),
      .sources (events),
      .merged  (merged),
      .overflow(merge_overflow)
  );

  assign log_tail = log_first + LogIndexWidth'(log_count);
  assign log_own_tail = log_tail + LogIndexWidth'(log_push);
  assign log_push = merged.valid && (int'(log_count) < LogEntries);
  assign log_own_push = own_valid && (int'(log_count) + int'(log_push) < LogEntries);
  assign log_drops = 2'(merged.valid && !log_push) + 2'(own_valid && !log_own_push);

  always_ff @(posedge clk) begin
    if (rst) begin
      log_first      <= '0;
      log_count      <= '0;
      log_overflow   <= '0;
      event_logged   <= 1'b0;
      log_overflowed <= 1'b0;
    end else begin
      log_first <= log_first + LogIndexWidth'(log_pop);
      log_count <= log_count - log_pop + LogCountWidth'(log_push) + LogCountWidth'(log_own_push);
      event_logged <= merged.valid || own_valid;
      log_overflowed <= (log_drops != '0);
      log_overflow <= log_overflow + CounterWidth'(log_drops);
    end
  end

  // entries keep the slot stamp of the source
  always_ff @(posedge clk) begin
    if (log_push) begin
      log_head[log_tail].location <= merged.event_info.location;
      log_head[log_tail].code     <= merged.event_info.code;
      log_head[log_tail].slot     <= merged.event_info.slot;
      log_detail[log_tail]        <= merged.event_info.detail;
    end
    if (log_own_push) begin
      log_head[log_own_tail].location <= own_info.location;
      log_head[log_own_tail].code     <= own_info.code;
      log_head[log_own_tail].slot     <= own_info.slot;
      log_detail[log_own_tail]        <= own_info.detail;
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
      && (int'(reg_stage_offset[7:4]) < Modules) && (int'(reg_stage_offset[3:0]) < LinkKinds);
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
      && (reg_stage_offset[RegOffsetWidth-1:RegOffsetWidth-2] == RegLogEntryTag);
  assign reg_entry = reg_stage_offset[LogIndexWidth:1];
  assign reg_entry_slot = log_first + reg_entry;
  assign reg_entry_held = (LogCountWidth'(reg_entry) < log_count);

  // reads are refused nowhere inside the map, writes everywhere but LOG_POP
  assign reg_error = reg_stage_valid
      && (!(reg_is_link || reg_is_counter || reg_is_mask_count || reg_is_count || reg_is_overflow
            || reg_is_pop || reg_is_entry)
          || (reg_stage_write && !reg_is_pop));

  always_comb begin
    reg_rdata = '0;
    if (reg_stage_valid && !reg_stage_write) begin
      if (reg_is_link) begin
        for (int om = 0; om < Modules; om++) begin
          for (int counter = 0; counter < LinkCounters; counter++) begin
            if (int'(reg_stage_offset[7:4]) == om
                && int'(reg_stage_block) * LinkKinds + int'(reg_stage_offset[3:0]) == counter) begin
              reg_rdata = link_count[om][counter];
            end
          end
        end
      end else if (reg_is_counter) begin
        for (int class_index = 0; class_index < Classes; class_index++) begin
          if (int'(reg_stage_offset) == class_index) begin
            reg_rdata = class_count[class_index];
          end
        end
      end else if (reg_is_mask_count) begin
        for (int cm = 0; cm < Links; cm++) begin
          if (int'(reg_stage_offset) == cm) begin
            reg_rdata = IndDataWidth'(mask_count[cm]);
          end
        end
      end else if (reg_is_count) begin
        reg_rdata = IndDataWidth'(log_count);
      end else if (reg_is_overflow) begin
        reg_rdata = log_overflow;
      end else if (reg_is_entry && reg_entry_held) begin
        reg_rdata = reg_stage_offset[0] ?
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

  logic unused_timer;
  assign unused_timer = ^slot_cycle;

endmodule
