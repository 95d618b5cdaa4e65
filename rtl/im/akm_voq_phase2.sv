module akm_voq_phase2
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    parameter  int Links   = 8,
    parameter  int Scheme  = 0,
    localparam int Queues  = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    // phase-1 matches, cycle 7
    input  logic [Links-1:0]               match_valid,
    input  logic [Links-1:0][VoqWidth-1:0] match_voq,
    output logic [Links-1:0]               grant_ok,
    output logic [Links-1:0][VoqWidth-1:0] grant_voq,

    // live levels for open grants
    input logic [Queues-1:0] cells_one,
    input logic [Queues-1:0] cells_two,
    input logic [Queues-1:0] credits_one,
    input logic [Queues-1:0] credits_two,
    input logic [Queues-1:0] voq_frozen,

    // scheduling messages
    output request_t [Links-1:0] request_message,
    input  grant_t   [Links-1:0] grant_message,
    output accept_t  [Links-1:0] accept_message,

    // data slot
    output logic [  Links-1:0]                              dispatch_request,
    output logic [  Links-1:0][VoqWidth-1:0]                dispatch_queue,
    output logic [Modules-1:0][   Links-1:0]                notice_valid,
    output logic [Modules-1:0][   Links-1:0][PortWidth-1:0] notice_port,
    output logic [Modules-1:0]                              notice_parity,

    // counter changes
    output logic [Queues-1:0] voq_lost,
    output logic [Queues-1:0] voq_regular,
    output logic [Queues-1:0] voq_open,
    output logic [Queues-1:0] voq_drop,
    output logic [Queues-1:0] voq_dispatched,

    // grant errors, cycle 5
    output logic [Links-1:0]                       grant_error,
    output logic [Links-1:0][EventDetailWidth-1:0] grant_error_detail
);

  localparam int TableSize = 1 << VoqWidth;
  localparam int ReasonWidth = 2;
  localparam logic [ReasonWidth-1:0] ReasonParity = ReasonWidth'(0);
  localparam logic [ReasonWidth-1:0] ReasonRegular = ReasonWidth'(1);
  localparam logic [ReasonWidth-1:0] ReasonOpen = ReasonWidth'(2);
  localparam logic [SlotCycleWidth-1:0] CaptureCycle = SlotCycleWidth'(GrantCycle);
  localparam logic [SlotCycleWidth-1:0] CheckCycle = SlotCycleWidth'(GrantCycle + 1);
  localparam logic [SlotCycleWidth-1:0] ResolveCycle = SlotCycleWidth'(GrantCycle + 2);
  localparam logic [SlotCycleWidth-1:0] LastCycle = SlotCycleWidth'(LastSlotCycle);

  typedef logic [TableSize-1:0][ModuleWidth-1:0] module_table_t;
  typedef logic [TableSize-1:0][PortWidth-1:0] port_table_t;

  function automatic module_table_t build_module_table();
    module_table_t table_value;
    table_value = '0;
    for (int v = 0; v < Queues; v++) table_value[v] = ModuleWidth'(v % Modules);
    return table_value;
  endfunction

  function automatic port_table_t build_port_table();
    port_table_t table_value;
    table_value = '0;
    for (int v = 0; v < Queues; v++) table_value[v] = PortWidth'(v / Modules);
    return table_value;
  endfunction

  localparam module_table_t ModuleOfVoq = build_module_table();
  localparam port_table_t PortOfVoq = build_port_table();

  logic                                                    slot_last;

  logic    [TableSize-1:0]                                 drop_lookup;
  logic    [    Links-1:0]                                 match_kept;
  logic    [    Links-1:0]                                 request_valid;
  logic    [    Links-1:0][   VoqWidth-1:0]                request_voq;
  logic    [    Links-1:0][ModuleWidth-1:0]                request_module;

  grant_t  [    Links-1:0]                                 grant_q;
  logic    [    Links-1:0]                                 parity_good;
  logic    [    Links-1:0]                                 grant_good;
  logic    [    Links-1:0]                                 link_regular;
  logic    [    Links-1:0]                                 link_open;
  logic    [    Links-1:0]                                 link_regular_q;

  logic    [   Queues-1:0]                                 voq_requested;
  logic    [   Queues-1:0]                                 voq_granted;
  logic    [   Queues-1:0]                                 voq_granted_q;

  logic    [    Links-1:0]                                 link_taken;
  logic    [    Links-1:0][   VoqWidth-1:0]                link_voq;

  accept_t [    Links-1:0]                                 accept_next;
  logic    [    Links-1:0][   VoqWidth-1:0]                cell_voq_q;
  logic    [    Links-1:0]                                 dispatch_valid_q;
  logic    [    Links-1:0][   VoqWidth-1:0]                dispatch_voq_q;

  logic    [  Modules-1:0][      Links-1:0]                notice_valid_next;
  logic    [  Modules-1:0][      Links-1:0][PortWidth-1:0] notice_port_next;

  assign slot_last = (slot_cycle == LastCycle);

  // requests of the next phase 2
  always_comb begin
    drop_lookup = '0;
    drop_lookup[Queues-1:0] = voq_drop;
    for (int r = 0; r < Links; r++) begin
      match_kept[r] = match_valid[r] & !drop_lookup[match_voq[r]];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid   <= '0;
      request_voq     <= '0;
      request_module  <= '0;
      request_message <= '0;
    end else begin
      request_message <= '0;
      if (slot_last) begin
        request_valid <= match_kept;
        for (int r = 0; r < Links; r++) begin
          request_voq[r]    <= match_kept[r] ? match_voq[r] : '0;
          request_module[r] <= match_kept[r] ? ModuleOfVoq[match_voq[r]] : '0;
          if (match_kept[r]) begin
            request_message[r].valid        <= 1'b1;
            request_message[r].module_index <= ModuleOfVoq[match_voq[r]];
            request_message[r].parity       <= ^{1'b1, ModuleOfVoq[match_voq[r]]};
          end
        end
      end
    end
  end

  // grant capture
  always_ff @(posedge clk) begin
    if (rst) grant_q <= '0;
    else if (slot_cycle == CaptureCycle) grant_q <= grant_message;
  end

  // grant check
  always_comb begin
    voq_requested = '0;
    voq_granted   = '0;
    for (int r = 0; r < Links; r++) begin
      parity_good[r] = (grant_parity(grant_q[r]) == grant_q[r].parity);
      grant_good[r] = grant_q[r].valid & parity_good[r];
      link_regular[r] = grant_good[r] & !grant_q[r].open & request_valid[r] &
          (grant_q[r].module_index == request_module[r]);
      link_open[r] = (Scheme == int'(SchemeCrrdOg)) & grant_good[r] & grant_q[r].open & request_valid[r];
      grant_error[r] = (slot_cycle == CheckCycle) &
          (!parity_good[r] | (grant_good[r] & !link_regular[r] & !link_open[r]));
      grant_error_detail[r] = '0;
      grant_error_detail[r][$bits(grant_t)-1:0] = grant_q[r];
      grant_error_detail[r][$bits(grant_t)+:ReasonWidth] = !parity_good[r] ?
          ReasonParity : (grant_q[r].open ? ReasonOpen : ReasonRegular);
      for (int v = 0; v < Queues; v++) begin
        if (request_valid[r] && request_voq[r] == VoqWidth'(v)) begin
          voq_requested[v] = 1'b1;
          if (link_regular[r]) voq_granted[v] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_regular_q <= '0;
      voq_granted_q  <= '0;
      voq_lost       <= '0;
    end else if (slot_cycle == CheckCycle) begin
      link_regular_q <= link_regular;
      voq_granted_q  <= voq_granted;
      voq_lost       <= voq_requested & ~voq_granted;
    end
  end

  // open grants
  if (Scheme == int'(SchemeCrrdOg)) begin : g_open
    logic [Links-1:0][ModuleWidth-1:0] link_module;

    always_comb begin
      for (int r = 0; r < Links; r++) link_module[r] = grant_q[r].module_index;
    end

    akm_voq_open_grant #(
        .Modules(Modules),
        .Ports  (Ports),
        .Links  (Links)
    ) u_open_grant (
        .clk        (clk),
        .rst        (rst),
        .slot_cycle (slot_cycle),
        .cells_one  (cells_one),
        .cells_two  (cells_two),
        .credits_one(credits_one),
        .credits_two(credits_two),
        .voq_frozen (voq_frozen),
        .link_open  (link_open),
        .link_module(link_module),
        .voq_lost   (voq_requested & ~voq_granted),
        .voq_granted(voq_granted),
        .link_taken (link_taken),
        .link_voq   (link_voq),
        .voq_taken  (voq_open),
        .voq_drop   (voq_drop)
    );
  end else begin : g_no_open
    logic unused_levels;

    assign unused_levels = ^{cells_one, cells_two, credits_one, credits_two, voq_frozen, link_open};
    assign link_taken = '0;
    assign link_voq = '0;
    assign voq_open = '0;
    assign voq_drop = '0;
  end

  assign voq_regular = voq_granted_q;

  // accepts and pointer update
  always_comb begin
    for (int r = 0; r < Links; r++) begin
      accept_next[r]              = '0;
      accept_next[r].valid        = link_regular_q[r] | link_taken[r];
      accept_next[r].open         = link_taken[r];
      accept_next[r].module_index = accept_next[r].valid ? grant_q[r].module_index : '0;
      accept_next[r].parity       = accept_parity(accept_next[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      accept_message <= '0;
      grant_ok       <= '0;
      grant_voq      <= '0;
      cell_voq_q     <= '0;
    end else begin
      accept_message <= '0;
      grant_ok       <= '0;
      grant_voq      <= '0;
      if (slot_cycle == ResolveCycle) begin
        accept_message <= accept_next;
        grant_ok       <= link_regular_q;
        for (int r = 0; r < Links; r++) begin
          grant_voq[r]  <= link_regular_q[r] ? request_voq[r] : '0;
          cell_voq_q[r] <= link_regular_q[r] ? request_voq[r] : link_voq[r];
        end
      end
    end
  end

  // dispatch commands and notices of the data slot
  always_comb begin
    for (int j = 0; j < Modules; j++) begin
      for (int r = 0; r < Links; r++) begin
        notice_valid_next[j][r] = accept_message[r].valid &
            (accept_message[r].module_index == ModuleWidth'(j));
        notice_port_next[j][r] = notice_valid_next[j][r] ? PortOfVoq[cell_voq_q[r]] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      dispatch_valid_q <= '0;
      dispatch_voq_q   <= '0;
      voq_dispatched   <= '0;
      notice_valid     <= '0;
      notice_port      <= '0;
      notice_parity    <= '0;
    end else begin
      notice_valid  <= '0;
      notice_port   <= '0;
      notice_parity <= '0;
      if (slot_last) begin
        voq_dispatched <= voq_granted_q | voq_open;
        for (int r = 0; r < Links; r++) begin
          dispatch_valid_q[r] <= accept_message[r].valid;
          dispatch_voq_q[r]   <= accept_message[r].valid ? cell_voq_q[r] : '0;
        end
        notice_valid <= notice_valid_next;
        notice_port  <= notice_port_next;
        for (int j = 0; j < Modules; j++) begin
          notice_parity[j] <= ^{notice_valid_next[j], notice_port_next[j]};
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < Links; r++) begin
      dispatch_request[r] = dispatch_valid_q[r] & (slot_cycle == SlotCycleWidth'(r));
      dispatch_queue[r]   = dispatch_request[r] ? dispatch_voq_q[r] : '0;
    end
  end

endmodule
