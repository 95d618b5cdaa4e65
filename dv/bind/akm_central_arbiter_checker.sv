module akm_central_arbiter_checker
  import akm_pkg::*;
#(
    parameter  int Modules    = 8,
    parameter  int Scheme     = 0,
    localparam int IndexWidth = (Modules > 1) ? $clog2(Modules) : 1
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] central_index,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    input request_t [Modules-1:0]                  request_in,
    input grant_t   [Modules-1:0]                  grant_drive,
    input logic     [Modules-1:0]                  request_valid,
    input logic     [Modules-1:0][ModuleWidth-1:0] request_output,
    input logic                                    phase2_set,
    input logic     [Modules-1:0][ IndexWidth-1:0] pointer,
    input logic     [Modules-1:0][ IndexWidth-1:0] pointer_standby,

    input logic [Modules-1:0]                  xbar_valid,
    input logic [Modules-1:0][ModuleWidth-1:0] xbar_select,

    input logic sched_enable,
    input logic masked,

    input logic                    req_valid,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic                    req_write,
    input logic [IndDataWidth-1:0] req_wdata,
    input logic                    rsp_valid,
    input logic [IndDataWidth-1:0] rsp_rdata,
    input logic                    rsp_error
);

  localparam logic [SlotCycleWidth-1:0] GrantAt = SlotCycleWidth'(GrantCycle);
  localparam logic [SlotCycleWidth-1:0] AcceptAt = SlotCycleWidth'(AcceptCycle);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // index held from the end of reset
  a_index_stable :
  assert property (!$past(rst) |-> $stable(central_index));

  // Phase 2 of slot s reads pointer set (s-1) mod 2. The sets by number are rebuilt from the
  // active and standby registers.
  typedef logic [Modules-1:0][IndexWidth-1:0] pointer_set_t;

  logic               slot_parity;
  logic               serve_set;
  pointer_set_t [1:0] pointer_set;

  always_ff @(posedge clk) begin
    if (rst) slot_parity <= 1'b0;
    else if (slot_cycle == AcceptAt) slot_parity <= !slot_parity;
  end

  assign serve_set = !slot_parity;

  always_comb begin
    pointer_set[phase2_set]  = pointer;
    pointer_set[!phase2_set] = pointer_standby;
  end

  a_phase2_set :
  assert property (phase2_set == serve_set);

  // reference output arbiters, written from the matching rules
  logic [Modules-1:0]                  expected_valid;
  logic [Modules-1:0]                  expected_open;
  logic [Modules-1:0][ModuleWidth-1:0] expected_output;
  logic [Modules-1:0]                  expected_xbar_valid;
  logic [Modules-1:0][ModuleWidth-1:0] expected_xbar_select;
  logic [Modules-1:0]                  expected_move;
  logic [Modules-1:0][ IndexWidth-1:0] expected_pointer;

  always_comb begin
    logic [Modules-1:0] requested;
    logic [Modules-1:0] open_taken;
    expected_valid  = '0;
    expected_open   = '0;
    expected_output = '0;
    requested       = '0;
    for (int j = 0; j < Modules; j++) begin
      for (int step = 0; step < Modules; step++) begin
        automatic int i = (int'(pointer_set[serve_set][j]) + step) % Modules;
        if (!requested[j] && request_valid[i] && int'(request_output[i]) == j) begin
          requested[j]       = 1'b1;
          expected_valid[i]  = 1'b1;
          expected_output[i] = ModuleWidth'(j);
        end
      end
    end
    if (Scheme == int'(SchemeCrrdOg)) begin
      open_taken = '0;
      for (int j = 0; j < Modules; j++) begin
        if (!requested[j]) begin
          for (int step = 0; step < Modules; step++) begin
            automatic int i = (int'(pointer_set[serve_set][j]) + step) % Modules;
            if (!open_taken[j] && request_valid[i] && !expected_valid[i]) begin
              open_taken[j]      = 1'b1;
              expected_valid[i]  = 1'b1;
              expected_open[i]   = 1'b1;
              expected_output[i] = ModuleWidth'(j);
            end
          end
        end
      end
    end
  end

  // expectations held from the grant cycle to the slot boundary
  always_ff @(posedge clk) begin
    if (rst) begin
      expected_xbar_valid  <= '0;
      expected_xbar_select <= '0;
      expected_move        <= '0;
      expected_pointer     <= '0;
    end else if (slot_cycle == GrantAt) begin
      expected_xbar_valid  <= '0;
      expected_xbar_select <= '0;
      expected_move        <= '0;
      expected_pointer     <= '0;
      for (int i = 0; i < Modules; i++) begin
        if (grant_drive[i].valid) begin
          expected_xbar_valid[grant_drive[i].module_index]  <= 1'b1;
          expected_xbar_select[grant_drive[i].module_index] <= ModuleWidth'(i);
          if (!grant_drive[i].open) begin
            expected_move[grant_drive[i].module_index] <= 1'b1;
            expected_pointer[grant_drive[i].module_index] <= (i == Modules - 1) ? '0 : IndexWidth'(i + 1);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < Modules; i++) begin : g_im
    a_grant_only_in_cycle :
    assert property (slot_cycle != GrantAt |-> grant_drive[i] == '0);

    a_grant_parity :
    assert property (grant_parity(grant_drive[i]) == grant_drive[i].parity);

    a_grant_matches_reference :
    assert property (slot_cycle == GrantAt |->
        grant_drive[i].valid == expected_valid[i]
        && (!expected_valid[i] || (grant_drive[i].open == expected_open[i]
            && grant_drive[i].module_index == expected_output[i])));

    a_grant_output_range :
    assert property (grant_drive[i].valid |-> int'(grant_drive[i].module_index) < Modules);

    c_regular_grant :
    cover property (slot_cycle == GrantAt && grant_drive[i].valid && !grant_drive[i].open);
    c_open_grant :
    cover property (slot_cycle == GrantAt && grant_drive[i].open);
    c_bad_request :
    cover property (slot_cycle == '0 && request_parity(request_in[i]) != request_in[i].parity);
  end

  for (genvar j = 0; j < Modules; j++) begin : g_output
    a_pointer_range :
    assert property (int'(pointer[j]) < Modules && int'(pointer_standby[j]) < Modules);

    a_select_range :
    assert property (xbar_valid[j] |-> int'(xbar_select[j]) < Modules);
  end

  // a masked CM grants nothing and configures no output
  a_no_request_while_masked :
  assert property (masked && slot_cycle != '0 |-> request_valid == '0);
  a_no_grant_while_masked :
  assert property (masked |-> grant_drive == '0);
  a_no_crossbar_while_masked :
  assert property ($past(
      slot_cycle
  ) == AcceptAt && $past(
      masked
  ) && !$past(
      rst
  ) |-> xbar_valid == '0);
  a_mask_at_boundary :
  assert property (!$stable(masked) |-> $past(slot_cycle) == AcceptAt);

  c_masked_slot :
  cover property (masked && slot_cycle == GrantAt);

  a_no_open_without_scheme :
  assert property (Scheme != int'(SchemeCrrdOg) |-> !(|expected_open));

  // the crossbar configuration moves only at the slot boundary
  a_xbar_changes_at_boundary :
  assert property (!$stable(xbar_valid) || !$stable(xbar_select) |-> $past(slot_cycle) == AcceptAt);

  a_xbar_follows_grants :
  assert property ($past(
      slot_cycle
  ) == AcceptAt && !$past(
      rst
  ) |-> xbar_valid == expected_xbar_valid &&
      (xbar_select & expected_xbar_select) == expected_xbar_select);

  // indirect access answers exactly two cycles after its request
  logic addressed;
  logic drained;
  int   disabled_slots;

  assign addressed = req_valid && req_addr[15:12] == IndCentral && req_addr[10:8] == central_index;

  always_ff @(posedge clk) begin
    if (rst || sched_enable) disabled_slots <= 0;
    else if (slot_cycle == AcceptAt && disabled_slots < 2) disabled_slots <= disabled_slots + 1;
  end

  assign drained = (disabled_slots == 2);

  a_response_timing :
  assert property (rsp_valid == $past(addressed, 2));

  a_quiet_when_not_addressed :
  assert property (!rsp_valid |-> rsp_rdata == '0 && !rsp_error);

  a_write_refused_unless_drained :
  assert property (addressed && req_write && !drained ##1 !drained |-> ##1 rsp_error);

  // pointer moves: regular grants move the set served at the boundary, a taken write moves the
  // pointer it names in the set it names, and nothing else moves
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic                    set;
    logic                    legal;
    logic [ModuleWidth-1:0]  output_index;
    logic [IndDataWidth-1:0] data;
  } access_t;

  access_t                         access_now;
  access_t                         access_first;
  access_t                         access_second;
  logic         [IndDataWidth-1:0] read_expected;
  logic                            write_taken;
  pointer_set_t [             1:0] pointer_expected;
  pointer_set_t [             1:0] pointer_written;
  logic                            started;

  always_comb begin
    access_now.valid        = addressed;
    access_now.write        = req_write;
    access_now.set          = req_addr[11];
    access_now.legal        = req_addr[7:3] == '0 && int'(req_addr[2:0]) < Modules;
    access_now.output_index = req_addr[ModuleWidth-1:0];
    access_now.data         = req_wdata;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      access_first  <= '0;
      access_second <= '0;
      read_expected <= '0;
    end else begin
      access_first  <= access_now;
      access_second <= access_first;
      read_expected <= '0;
      if (access_first.legal) begin
        read_expected <= IndDataWidth'(pointer_set[access_first.set][access_first.output_index]);
      end
    end
  end

  assign write_taken = rsp_valid && !rsp_error && access_second.write;

  always_ff @(posedge clk) begin
    if (rst) begin
      started          <= 1'b0;
      pointer_expected <= '0;
    end else begin
      started          <= 1'b1;
      pointer_expected <= pointer_set;
      if (slot_cycle == AcceptAt) begin
        for (int j = 0; j < Modules; j++) begin
          if (expected_move[j]) pointer_expected[serve_set][j] <= expected_pointer[j];
        end
      end
    end
  end

  always_comb begin
    pointer_written = pointer_expected;
    if (write_taken) begin
      pointer_written[access_second.set][access_second.output_index] =
          IndexWidth'(access_second.data);
    end
  end

  a_pointer_follows_grants :
  assert property (started |-> pointer_set == pointer_written);

  // A set holds through every edge but the one that ends phase 2 of its own matching, unless a
  // pointer write to it is taken.
  for (genvar set = 0; set < 2; set++) begin : g_set_holds
    a_idle_set_holds :
    assert property ((slot_cycle != AcceptAt || serve_set != 1'(set)) ##1
        !(write_taken && access_second.set == 1'(set)) |-> $stable(
        pointer_set[set]
    ));
  end

  // A request that IM i presents for output j in every phase 2 of one parity loses at most
  // Modules - 1 of them in a row. Masking and pointer writes restart the count.
  int loss_count[2][Modules][Modules];

  always_ff @(posedge clk) begin
    if (rst || masked || write_taken) begin
      for (int set = 0; set < 2; set++) begin
        for (int i = 0; i < Modules; i++) begin
          for (int j = 0; j < Modules; j++) loss_count[set][i][j] <= 0;
        end
      end
    end else if (slot_cycle == GrantAt) begin
      for (int i = 0; i < Modules; i++) begin
        for (int j = 0; j < Modules; j++) begin
          if (!(request_valid[i] && int'(request_output[i]) == j)) begin
            loss_count[serve_set][i][j] <= 0;
          end else if (grant_drive[i].valid && !grant_drive[i].open
              && int'(grant_drive[i].module_index) == j) begin
            loss_count[serve_set][i][j] <= 0;
          end else begin
            loss_count[serve_set][i][j] <= loss_count[serve_set][i][j] + 1;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < Modules; i++) begin : g_persistent
    for (genvar j = 0; j < Modules; j++) begin : g_output
      a_persistent_request_wins :
      assert property (loss_count[0][i][j] < Modules && loss_count[1][i][j] < Modules);
    end
  end

  c_request_lost_most :
  cover property (loss_count[0][0][0] == Modules - 1 || loss_count[1][0][0] == Modules - 1);

  a_write_taken_when_drained :
  assert property (write_taken |-> $past(
      drained
  ) && access_second.legal && access_second.data < IndDataWidth'(Modules));

  a_read_value :
  assert property (rsp_valid && !access_second.write && access_second.legal |->
      !rsp_error && rsp_rdata == read_expected);

  a_illegal_refused :
  assert property (rsp_valid && !access_second.legal |-> rsp_error && rsp_rdata == '0);

  c_write_taken :
  cover property (rsp_valid && !rsp_error && $past(req_write, 2));
  c_write_at_boundary :
  cover property (write_taken && $past(slot_cycle) == AcceptAt);
  c_write_refused :
  cover property (rsp_valid && rsp_error && $past(req_write, 2));

endmodule

bind akm_central_arbiter akm_central_arbiter_checker #(
    .Modules(Modules),
    .Scheme (Scheme)
) u_central_arbiter_checker (
    .clk            (clk),
    .rst            (rst),
    .central_index  (central_index),
    .slot_cycle     (slot_cycle),
    .request_in     (request_in),
    .grant_drive    (grant_drive),
    .request_valid  (request_valid),
    .request_output (request_output),
    .phase2_set     (phase2_set),
    .pointer        (pointer),
    .pointer_standby(pointer_standby),
    .xbar_valid     (xbar.valid),
    .xbar_select    (xbar.select),
    .sched_enable   (control.ctrl.sched_enable),
    .masked         (masked),
    .req_valid      (regs.req_valid),
    .req_addr       (regs.req_addr),
    .req_write      (regs.req_write),
    .req_wdata      (regs.req_wdata),
    .rsp_valid      (regs.rsp_valid),
    .rsp_rdata      (regs.rsp_rdata),
    .rsp_error      (regs.rsp_error)
);
