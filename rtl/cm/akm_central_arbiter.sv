module akm_central_arbiter
  import akm_pkg::*;
#(
    parameter  int Modules    = 8,
    parameter  int Scheme     = 0,
    localparam int IndexWidth = (Modules > 1) ? $clog2(Modules) : 1
) (
    input logic clk,
    input logic rst,

    input logic [       ModuleWidth-1:0] central_index,
    input logic [EventLocationWidth-1:0] location,

    akm_sched_if.cm         sched  [Modules],
    akm_xbar_cfg_if.arbiter xbar,
    akm_ctrl_if.unit        control,
    akm_event_if.source     events,
    akm_reg_if.slave        regs
);

  localparam int OpenSplit = (Modules + 1) / 2;
  localparam int EventSources = 2 * Modules;
  localparam int DrainBoundaries = 2;
  localparam int DrainCountWidth = $clog2(DrainBoundaries + 1);
  localparam int RegOffsetWidth = 8;
  localparam int RegSetBit = 11;
  localparam int RegInstanceLsb = 8;

  if (GrantCycle != RequestCycle + 4 || AcceptCycle != LastSlotCycle) begin : g_bad_schedule
    $error("central arbiter pipeline expects grants four cycles after requests");
  end

  typedef logic [Modules-1:0] im_mask_t;

  logic     [ SlotCycleWidth-1:0]                  slot_cycle;
  logic     [      SlotWidth-1:0]                  slot_number;
  logic                                            slot_last;

  request_t [        Modules-1:0]                  request_in;
  accept_t  [        Modules-1:0]                  accept_in;

  // requests
  logic     [        Modules-1:0]                  request_valid;
  logic     [        Modules-1:0][ModuleWidth-1:0] request_output;

  // regular grants per output, one-hot over IMs
  im_mask_t [        Modules-1:0]                  request_for_output;
  im_mask_t [        Modules-1:0]                  regular_pick;
  logic     [        Modules-1:0]                  regular_pick_valid;
  im_mask_t [        Modules-1:0]                  regular_grant;
  logic     [        Modules-1:0]                  output_requested;

  // open grants per output, one-hot over IMs
  im_mask_t [        Modules-1:0]                  open_grant;
  im_mask_t [        Modules-1:0]                  open_grant_next;

  // grants per IM
  grant_t   [        Modules-1:0]                  grant_issue;
  grant_t   [        Modules-1:0]                  grant_drive;
  grant_t   [        Modules-1:0]                  grant_issued;

  // pointer sets, active for this slot's phase 2 and standby for the next
  logic                                            phase2_set;
  logic     [        Modules-1:0][ IndexWidth-1:0] pointer;
  logic     [        Modules-1:0][ IndexWidth-1:0] pointer_standby;
  logic     [        Modules-1:0][ IndexWidth-1:0] pointer_moved;

  // checks and events per link
  logic     [        Modules-1:0]                  request_bad;
  logic     [        Modules-1:0]                  accept_bad;
  logic     [        Modules-1:0]                  accept_match;
  logic     [   EventSources-1:0]                  link_event_valid;
  event_t   [   EventSources-1:0]                  link_event_info;

  // indirect access
  logic                                            reg_hit;
  logic                                            reg_stage_valid;
  logic                                            reg_stage_write;
  logic                                            reg_stage_set;
  logic     [ RegOffsetWidth-1:0]                  reg_stage_offset;
  logic     [   IndDataWidth-1:0]                  reg_stage_wdata;
  logic                                            reg_offset_ok;
  logic                                            reg_value_ok;
  logic                                            reg_write_ok;
  logic     [     IndexWidth-1:0]                  reg_output;
  logic                                            reg_read_active;
  logic                                            reg_write_active;
  logic     [DrainCountWidth-1:0]                  disabled_boundaries;
  logic                                            drained;

  // mask of this CM, staged over two slot boundaries
  logic                                            mask_staged_valid;
  logic                                            mask_staged;
  logic                                            mask_next_valid;
  logic                                            mask_next;
  logic                                            masked;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  // Phase 2 of slot s serves matching s-1 and reads set (s-1) mod 2, the set that phase 1 of
  // every IM read in slot s-1.
  assign phase2_set = !slot_number[0];

  for (genvar im = 0; im < Modules; im++) begin : g_link
    assign request_in[im]  = sched[im].request;
    assign accept_in[im]   = sched[im].accept;
    assign sched[im].grant = grant_drive[im];
  end

  // mask changes take effect at the second slot boundary after their update
  always_ff @(posedge clk) begin
    if (rst) begin
      mask_staged_valid <= 1'b0;
      mask_staged       <= 1'b0;
      mask_next_valid   <= 1'b0;
      mask_next         <= 1'b0;
      masked            <= 1'b0;
    end else if (slot_last) begin
      mask_staged_valid <= 1'b0;
      mask_next_valid <= mask_staged_valid | control.ctrl.mask_update;
      mask_next <= control.ctrl.mask_update ? control.ctrl.mask_value[central_index] : mask_staged;
      if (mask_next_valid) masked <= mask_next;
    end else if (control.ctrl.mask_update) begin
      mask_staged_valid <= 1'b1;
      mask_staged       <= control.ctrl.mask_value[central_index];
    end
  end

  // request capture, nothing is taken while masked
  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid  <= '0;
      request_output <= '0;
    end else if (slot_cycle == SlotCycleWidth'(RequestCycle)) begin
      for (int im = 0; im < Modules; im++) begin
        request_valid[im] <= !masked && request_in[im].valid && (request_parity(
            request_in[im]
        ) == request_in[im].parity) && (int'(request_in[im].module_index) < Modules);
        request_output[im] <= request_in[im].module_index;
      end
    end
  end

  // output arbiters LC(r,j)
  always_comb begin
    for (int output_index = 0; output_index < Modules; output_index++) begin
      for (int im = 0; im < Modules; im++) begin
        request_for_output[output_index][im] = request_valid[im]
            && (int'(request_output[im]) == output_index);
      end
    end
  end

  for (genvar output_index = 0; output_index < Modules; output_index++) begin : g_output
    logic [IndexWidth-1:0] unused_index;

    akm_rr_arbiter #(
        .Width(Modules)
    ) u_output_arbiter (
        .request    (request_for_output[output_index]),
        .pointer    (pointer[output_index]),
        .grant_valid(regular_pick_valid[output_index]),
        .grant      (regular_pick[output_index]),
        .grant_index(unused_index)
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      regular_grant    <= '0;
      output_requested <= '0;
    end else if (slot_cycle == SlotCycleWidth'(RequestCycle + 1)) begin
      regular_grant    <= regular_pick;
      output_requested <= regular_pick_valid;
    end
  end

  // open grants
  if (Scheme == int'(SchemeCrrdOg)) begin : g_open
    im_mask_t [Modules-1:0] chain_out;
    im_mask_t [Modules-1:0] open_pick;
    im_mask_t               losing;
    im_mask_t               available_split;
    im_mask_t               regular_any;

    always_comb begin
      regular_any = '0;
      for (int output_index = 0; output_index < Modules; output_index++) begin
        regular_any = regular_any | regular_grant[output_index];
      end
    end

    assign losing = request_valid & ~regular_any;

    // Free outputs take losing requests in ascending j. The chain is cut into
    // two registered halves to keep each under one cycle.
    for (genvar output_index = 0; output_index < Modules; output_index++) begin : g_chain
      im_mask_t                  chain_in;
      im_mask_t                  free_request;
      logic                      unused_valid;
      logic     [IndexWidth-1:0] unused_index;

      if (output_index == 0) begin : g_first
        assign chain_in = losing;
      end else if (output_index == OpenSplit) begin : g_split
        assign chain_in = available_split;
      end else begin : g_next
        assign chain_in = chain_out[output_index-1];
      end

      assign free_request = output_requested[output_index] ? '0 : chain_in;

      akm_rr_arbiter #(
          .Width(Modules)
      ) u_open_arbiter (
          .request    (free_request),
          .pointer    (pointer[output_index]),
          .grant_valid(unused_valid),
          .grant      (open_pick[output_index]),
          .grant_index(unused_index)
      );

      assign chain_out[output_index] = chain_in & ~open_pick[output_index];
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        available_split <= '0;
        open_grant      <= '0;
      end else if (slot_cycle == SlotCycleWidth'(RequestCycle + 2)) begin
        available_split <= chain_out[OpenSplit-1];
        for (int output_index = 0; output_index < OpenSplit; output_index++) begin
          open_grant[output_index] <= open_pick[output_index];
        end
      end else if (slot_cycle == SlotCycleWidth'(RequestCycle + 3)) begin
        for (int output_index = OpenSplit; output_index < Modules; output_index++) begin
          open_grant[output_index] <= open_pick[output_index];
        end
      end
    end

    always_comb begin
      open_grant_next = open_grant;
      for (int output_index = OpenSplit; output_index < Modules; output_index++) begin
        open_grant_next[output_index] = open_pick[output_index];
      end
    end
  end else begin : g_no_open
    logic unused_requested;

    assign open_grant       = '0;
    assign open_grant_next  = '0;
    assign unused_requested = ^output_requested;
  end

  // grant messages per IM
  always_comb begin
    for (int im = 0; im < Modules; im++) begin
      grant_issue[im] = '0;
      for (int output_index = 0; output_index < Modules; output_index++) begin
        if (regular_grant[output_index][im]) begin
          grant_issue[im].valid        = 1'b1;
          grant_issue[im].open         = 1'b0;
          grant_issue[im].module_index = ModuleWidth'(output_index);
        end else if (open_grant_next[output_index][im]) begin
          grant_issue[im].valid        = 1'b1;
          grant_issue[im].open         = 1'b1;
          grant_issue[im].module_index = ModuleWidth'(output_index);
        end
      end
      grant_issue[im].parity = grant_parity(grant_issue[im]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      grant_drive  <= '0;
      grant_issued <= '0;
    end else if (slot_cycle == SlotCycleWidth'(GrantCycle - 1)) begin
      grant_drive  <= grant_issue;
      grant_issued <= grant_issue;
    end else begin
      grant_drive <= '0;
    end
  end

  // parity and accept checks
  always_comb begin
    for (int im = 0; im < Modules; im++) begin
      request_bad[im] = (request_parity(request_in[im]) != request_in[im].parity);
      accept_bad[im]  = (accept_parity(accept_in[im]) != accept_in[im].parity);
      if (!grant_issued[im].valid) begin
        accept_match[im] = !accept_in[im].valid;
      end else if (grant_issued[im].open && !accept_in[im].valid) begin
        accept_match[im] = 1'b1;
      end else begin
        accept_match[im] = accept_in[im].valid
            && (accept_in[im].open == grant_issued[im].open)
            && (accept_in[im].module_index == grant_issued[im].module_index);
      end
    end
  end

  // events per link, requests below Modules and accepts above
  always_ff @(posedge clk) begin
    if (rst) begin
      link_event_valid <= '0;
    end else begin
      for (int im = 0; im < Modules; im++) begin
        link_event_valid[im] <= (slot_cycle == SlotCycleWidth'(RequestCycle)) && request_bad[im]
            && !masked;
        link_event_valid[Modules+im] <= (slot_cycle == SlotCycleWidth'(AcceptCycle))
            && (accept_bad[im] || !accept_match[im]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int im = 0; im < Modules; im++) begin
      link_event_info[im].code <= EvRequestParity;
      link_event_info[im].location <= location;
      link_event_info[im].slot <= slot_number;
      link_event_info[im].detail <= EventDetailWidth'({
        request_in[im].valid,
        request_in[im].module_index,
        request_in[im].parity,
        4'b0,
        ModuleWidth'(im)
      });

      link_event_info[Modules+im].code <= accept_bad[im] ? EvAcceptParity : EvAcceptMismatch;
      link_event_info[Modules+im].location <= location;
      link_event_info[Modules+im].slot <= slot_number;
      link_event_info[Modules+im].detail <= EventDetailWidth'({
        grant_issued[im].valid && !grant_issued[im].open && !accept_in[im].valid,
        grant_issued[im].valid,
        grant_issued[im].open,
        grant_issued[im].module_index,
        accept_in[im].valid,
        accept_in[im].open,
        accept_in[im].module_index,
        accept_in[im].parity,
        1'b0,
        ModuleWidth'(im)
      });
    end
  end

  akm_event_if link_events[EventSources] ();

  // a regular grant without an accept is charged to this cm
  for (genvar source = 0; source < EventSources; source++) begin : g_event
    assign link_events[source].valid         = link_event_valid[source];
    assign link_events[source].event_info    = link_event_info[source];
    assign link_events[source].dropped       = '0;
    assign link_events[source].resync_ports  = '0;
    assign link_events[source].resync_module = 1'b0;

    always_comb begin
      link_events[source].charge = '0;
      link_events[source].charge[central_index].message = ChargeWidth'((source >= Modules)
          && link_event_valid[source] && (link_event_info[source].code == EvAcceptMismatch)
          && link_event_info[source].detail[EventDetailWidth-1]);
    end
  end

  akm_event_merge #(
      .Sources(EventSources)
  ) u_event_merge (
      .clk    (clk),
      .rst    (rst),
      .sources(link_events),
      .merged (events)
  );

  // drained after two slot boundaries with the scheduler disabled
  always_ff @(posedge clk) begin
    if (rst || control.ctrl.sched_enable) begin
      disabled_boundaries <= '0;
    end else if (slot_last && !drained) begin
      disabled_boundaries <= disabled_boundaries + 1'b1;
    end
  end

  assign drained = (int'(disabled_boundaries) == DrainBoundaries) && !control.ctrl.sched_enable;

  // indirect access, answered two cycles after the request
  assign reg_hit = regs.req_valid
      && (regs.req_addr[15:12] == IndCentral)
      && (regs.req_addr[RegInstanceLsb+:ModuleWidth] == central_index);

  always_ff @(posedge clk) begin
    if (rst) begin
      reg_stage_valid  <= 1'b0;
      reg_stage_write  <= 1'b0;
      reg_stage_set    <= 1'b0;
      reg_stage_offset <= '0;
      reg_stage_wdata  <= '0;
    end else begin
      reg_stage_valid  <= reg_hit;
      reg_stage_write  <= reg_hit && regs.req_write;
      reg_stage_set    <= reg_hit && regs.req_addr[RegSetBit];
      reg_stage_offset <= reg_hit ? regs.req_addr[RegOffsetWidth-1:0] : '0;
      reg_stage_wdata  <= reg_hit ? regs.req_wdata : '0;
    end
  end

  assign reg_offset_ok = (reg_stage_offset[RegOffsetWidth-1:ModuleWidth] == '0)
      && (int'(reg_stage_offset[ModuleWidth-1:0]) < Modules);
  assign reg_value_ok = (reg_stage_wdata < IndDataWidth'(Modules));
  assign reg_write_ok = reg_stage_valid && reg_stage_write && reg_offset_ok && reg_value_ok && drained;
  assign reg_output = IndexWidth'(reg_stage_offset[ModuleWidth-1:0]);

  // set of the access before and after this edge
  assign reg_read_active = (reg_stage_set == phase2_set);
  assign reg_write_active = (reg_stage_set == (phase2_set ^ slot_last));

  always_ff @(posedge clk) begin
    if (rst) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_error <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= reg_stage_valid;
      regs.rsp_error <= reg_stage_valid && (!reg_offset_ok
          || (reg_stage_write && (!drained || !reg_value_ok)));
      regs.rsp_rdata <= (reg_stage_valid && !reg_stage_write && reg_offset_ok) ?
          IndDataWidth'(reg_read_active ? pointer[reg_output] : pointer_standby[reg_output]) : '0;
    end
  end

  // regular grants move P_C(r,j) of the active set
  always_comb begin
    pointer_moved = pointer;
    for (int output_index = 0; output_index < Modules; output_index++) begin
      for (int im = 0; im < Modules; im++) begin
        if (regular_grant[output_index][im]) begin
          pointer_moved[output_index] = (im == Modules - 1) ? '0 : IndexWidth'(im + 1);
        end
      end
    end
  end

  // The sets swap at every slot boundary, so the output arbiters always start from flops.
  always_ff @(posedge clk) begin
    if (rst) begin
      pointer         <= '0;
      pointer_standby <= '0;
    end else begin
      if (slot_last) begin
        pointer         <= pointer_standby;
        pointer_standby <= pointer_moved;
      end
      if (reg_write_ok && reg_write_active) begin
        pointer[reg_output] <= IndexWidth'(reg_stage_wdata);
      end
      if (reg_write_ok && !reg_write_active) begin
        pointer_standby[reg_output] <= IndexWidth'(reg_stage_wdata);
      end
    end
  end

  // crossbar configuration
  always_ff @(posedge clk) begin
    if (rst) begin
      xbar.valid  <= '0;
      xbar.select <= '0;
    end else if (slot_cycle == SlotCycleWidth'(AcceptCycle)) begin
      for (int output_index = 0; output_index < Modules; output_index++) begin
        xbar.valid[output_index]  <= 1'b0;
        xbar.select[output_index] <= '0;
        for (int im = 0; im < Modules; im++) begin
          if (regular_grant[output_index][im] || open_grant[output_index][im]) begin
            xbar.valid[output_index]  <= 1'b1;
            xbar.select[output_index] <= ModuleWidth'(im);
          end
        end
      end
    end
  end

  logic unused_control;
  assign unused_control = ^{control.ctrl};

endmodule
