module akm_fault_manager
  import akm_pkg::*;
#(
    parameter int Sources = 24
) (
    input logic clk,
    input logic rst,

           akm_event_if.sink               events      [Sources],
    input  logic             [Sources-1:0] overflow,
           akm_reg_if.slave                regs,
    output logic                           event_logged
);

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
  localparam logic [RegOffsetWidth-1:0] RegLogCount = 8'h00;
  localparam logic [RegOffsetWidth-1:0] RegLogOverflow = 8'h01;
  localparam logic [RegOffsetWidth-1:0] RegLogPop = 8'h02;
  localparam logic [1:0] RegLogEntryTag = 2'b01;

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

  logic     [SlotCycleWidth-1:0]                     slot_cycle;
  logic     [     SlotWidth-1:0]                     slot_number;
  logic                                              slot_last;

  logic     [       Sources-1:0]                     arrive;
  event_t   [       Sources-1:0]                     arrive_info;

  // per-class counters
  logic     [       Classes-1:0][IncrementWidth-1:0] increment_next;
  logic     [       Classes-1:0][IncrementWidth-1:0] increment;
  counter_t [       Classes-1:0]                     class_count;

  // merged lane and log
  akm_event_if merged ();
  logic                                                 merge_overflow;
  log_head_t [    LogEntries-1:0]                       log_head;
  logic      [    LogEntries-1:0][EventDetailWidth-1:0] log_detail;
  logic      [ LogIndexWidth-1:0]                       log_first;
  logic      [ LogCountWidth-1:0]                       log_count;
  logic      [ LogIndexWidth-1:0]                       log_tail;
  logic                                                 log_push;
  logic      [ LogCountWidth-1:0]                       log_pop;
  counter_t                                             log_overflow;

  // indirect access
  logic                                                 reg_hit;
  logic                                                 reg_stage_valid;
  logic                                                 reg_stage_write;
  logic      [               3:0]                       reg_stage_block;
  logic      [RegOffsetWidth-1:0]                       reg_stage_offset;
  logic      [  IndDataWidth-1:0]                       reg_stage_wdata;
  logic                                                 reg_is_counter;
  logic                                                 reg_is_entry;
  logic                                                 reg_is_count;
  logic                                                 reg_is_overflow;
  logic                                                 reg_is_pop;
  logic      [ LogIndexWidth-1:0]                       reg_entry;
  logic      [ LogIndexWidth-1:0]                       reg_entry_slot;
  logic                                                 reg_entry_held;
  logic                                                 reg_error;
  logic      [  IndDataWidth-1:0]                       reg_rdata;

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

  // one event per cycle into the log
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
  assign log_push = merged.valid && (int'(log_count) < LogEntries);

  always_ff @(posedge clk) begin
    if (rst) begin
      log_first    <= '0;
      log_count    <= '0;
      log_overflow <= '0;
      event_logged <= 1'b0;
    end else begin
      log_first    <= log_first + LogIndexWidth'(log_pop);
      log_count    <= log_count - log_pop + LogCountWidth'(log_push);
      event_logged <= merged.valid;
      if (merged.valid && !log_push) begin
        log_overflow <= log_overflow + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (log_push) begin
      log_head[log_tail].location <= merged.event_info.location;
      log_head[log_tail].code     <= merged.event_info.code;
      log_head[log_tail].slot     <= slot_number;
      log_detail[log_tail]        <= merged.event_info.detail;
    end
  end

  // indirect access, answered two cycles after the request
  assign reg_hit = regs.req_valid && (regs.req_addr[15:12] == IndFault);

  always_ff @(posedge clk) begin
    if (rst) begin
      reg_stage_valid  <= 1'b0;
      reg_stage_write  <= 1'b0;
      reg_stage_block  <= '0;
      reg_stage_offset <= '0;
      reg_stage_wdata  <= '0;
    end else begin
      reg_stage_valid  <= reg_hit;
      reg_stage_write  <= reg_hit && regs.req_write;
      reg_stage_block  <= reg_hit ? regs.req_addr[11:8] : '0;
      reg_stage_offset <= reg_hit ? regs.req_addr[RegOffsetWidth-1:0] : '0;
      reg_stage_wdata  <= reg_hit ? regs.req_wdata : '0;
    end
  end

  assign reg_is_counter = (reg_stage_block == RegCounters) && (int'(reg_stage_offset) < Classes);
  assign reg_is_count = (reg_stage_block == RegLog) && (reg_stage_offset == RegLogCount);
  assign reg_is_overflow = (reg_stage_block == RegLog) && (reg_stage_offset == RegLogOverflow);
  assign reg_is_pop = (reg_stage_block == RegLog) && (reg_stage_offset == RegLogPop);
  assign reg_is_entry = (reg_stage_block == RegLog)
      && (reg_stage_offset[RegOffsetWidth-1:RegOffsetWidth-2] == RegLogEntryTag);
  assign reg_entry = reg_stage_offset[LogIndexWidth:1];
  assign reg_entry_slot = log_first + reg_entry;
  assign reg_entry_held = (LogCountWidth'(reg_entry) < log_count);

  // reads are refused nowhere inside the map, writes everywhere but LOG_POP
  assign reg_error = reg_stage_valid
      && (!(reg_is_counter || reg_is_count || reg_is_overflow || reg_is_pop || reg_is_entry)
          || (reg_stage_write && !reg_is_pop));

  always_comb begin
    reg_rdata = '0;
    if (reg_stage_valid && !reg_stage_write) begin
      if (reg_is_counter) begin
        reg_rdata = class_count[reg_stage_offset[$clog2(Classes)-1:0]];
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
  assign unused_timer = ^{slot_cycle, slot_last};

endmodule
