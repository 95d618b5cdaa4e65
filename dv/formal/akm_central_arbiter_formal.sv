module akm_central_arbiter_formal
  import akm_pkg::*;
#(
    parameter  int Modules    = 3,
    parameter  int Scheme     = 0,
    parameter  bit Progress   = 1'b0,
    localparam int IndexWidth = (Modules > 1) ? $clog2(Modules) : 1
) (
    input logic                        clk,
    input logic                        rst,
    input request_t [     Modules-1:0] request,
    input accept_t  [     Modules-1:0] accept,
    input logic                        sched_enable,
    input logic                        mask_update,
    input logic                        mask_value,
    input logic                        req_valid,
    input logic                        req_write,
    input logic     [IndAddrWidth-1:0] req_addr,
    input logic     [IndDataWidth-1:0] req_wdata,
    input logic     [  IndexWidth-1:0] watched_im,
    input logic     [  IndexWidth-1:0] watched_output
);

  localparam int LossWidth = $clog2(Modules + 1);

  akm_sched_if sched[Modules] ();
  akm_xbar_cfg_if #(.Outputs(Modules)) xbar ();
  akm_ctrl_if control ();
  akm_event_if events ();
  akm_reg_if regs ();

  for (genvar im = 0; im < Modules; im++) begin : g_link
    assign sched[im].request = request[im];
    assign sched[im].accept  = accept[im];
  end

  always_comb begin
    control.ctrl               = '0;
    control.ctrl.sched_enable  = sched_enable;
    control.ctrl.mask_update   = mask_update;
    control.ctrl.mask_value[0] = mask_value;
  end

  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr  = req_addr;
  assign regs.req_wdata = req_wdata;

  akm_central_arbiter #(
      .Modules(Modules),
      .Scheme (Scheme)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .central_index('0),
      .location     ('0),
      .sched        (sched),
      .xbar         (xbar),
      .control      (control),
      .events       (events),
      .regs         (regs)
  );

  // start from reset
  logic reset_seen = 1'b0;
  logic [IndexWidth-1:0] watched_im_start;
  logic [IndexWidth-1:0] watched_output_start;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    watched_im_start     <= watched_im;
    watched_output_start <= watched_output;
  end

  always_comb begin
    if (!reset_seen) begin
      assume (rst);
    end else begin
      assume (watched_im == watched_im_start && int'(watched_im) < Modules);
      assume (watched_output == watched_output_start && int'(watched_output) < Modules);
    end
  end

  // own slot count
  logic [SlotCycleWidth-1:0] cycle;
  logic parity;
  logic boundary;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle  <= '0;
      parity <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      if (boundary) parity <= !parity;
    end
  end

  assign boundary = (cycle == SlotCycleWidth'(LastSlotCycle));

  // requests as taken at the request cycle
  logic [Modules-1:0] taken_valid;
  logic [Modules-1:0][ModuleWidth-1:0] taken_output;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_valid  <= '0;
      taken_output <= '0;
    end else if (cycle == SlotCycleWidth'(RequestCycle)) begin
      for (int im = 0; im < Modules; im++) begin
        taken_valid[im] <= !dut.masked && request[im].valid && request_parity(
            request[im]
        ) == request[im].parity && int'(request[im].module_index) < Modules;
        taken_output[im] <= request[im].module_index;
      end
    end
  end

  // register write as the arbiter stages it one cycle later
  logic write_set;
  logic [IndexWidth-1:0] write_output;
  logic [IndexWidth-1:0] write_value;

  always_ff @(posedge clk) begin
    write_set    <= req_addr[11];
    write_output <= IndexWidth'(req_addr[ModuleWidth-1:0]);
    write_value  <= IndexWidth'(req_wdata);
  end

  // reference P_C sets, indexed by matching parity
  logic [1:0][Modules-1:0][IndexWidth-1:0] model_pointer;
  logic [Modules-1:0] choice_valid;
  logic [Modules-1:0][IndexWidth-1:0] choice_im;
  logic [Modules-1:0] expected_grant_valid;
  logic [Modules-1:0][IndexWidth-1:0] expected_grant_im;

  // Phase 2 in slot t serves matching t-1, so it reads set !parity. The choice is made in the
  // cycle after the requests are taken and held to the boundary.
  always_comb begin
    int candidate;

    choice_valid = '0;
    choice_im    = '0;
    for (int target = 0; target < Modules; target++) begin
      for (int step = Modules - 1; step >= 0; step--) begin
        candidate = (int'(model_pointer[!parity][target]) + step) % Modules;
        if (taken_valid[candidate] && int'(taken_output[candidate]) == target) begin
          choice_valid[target] = 1'b1;
          choice_im[target]    = IndexWidth'(candidate);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expected_grant_valid <= '0;
      expected_grant_im    <= '0;
    end else if (cycle == SlotCycleWidth'(RequestCycle + 1)) begin
      expected_grant_valid <= choice_valid;
      expected_grant_im    <= choice_im;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_pointer <= '0;
    end else begin
      if (boundary) begin
        for (int target = 0; target < Modules; target++) begin
          if (expected_grant_valid[target]) begin
            model_pointer[!parity][target] <=
                IndexWidth'((int'(expected_grant_im[target]) + 1) % Modules);
          end
        end
      end

      // an accepted write names its set and wins over a grant
      if (dut.reg_write_ok) model_pointer[write_set][write_output] <= write_value;
    end
  end

  // sets by number as the arbiter holds them
  logic [1:0][Modules-1:0][IndexWidth-1:0] held;
  logic [1:0][Modules-1:0][IndexWidth-1:0] held_last;
  logic boundary_last;
  logic parity_last;
  logic write_last;
  logic write_set_last;
  logic [IndexWidth-1:0] write_output_last;
  logic history_valid;

  assign held[0] = dut.phase2_set ? dut.pointer_standby : dut.pointer;
  assign held[1] = dut.phase2_set ? dut.pointer : dut.pointer_standby;

  always_ff @(posedge clk) begin
    held_last         <= held;
    boundary_last     <= boundary;
    parity_last       <= parity;
    write_last        <= dut.reg_write_ok;
    write_set_last    <= write_set;
    write_output_last <= write_output;
    history_valid     <= reset_seen && !rst;
  end

  // regular grants as issued
  logic [Modules-1:0] regular_valid;
  logic [Modules-1:0][ModuleWidth-1:0] regular_output;

  always_comb begin
    for (int im = 0; im < Modules; im++) begin
      regular_valid[im]  = dut.grant_drive[im].valid && !dut.grant_drive[im].open;
      regular_output[im] = dut.grant_drive[im].module_index;
    end
  end

  // pointer-set separation
  always_comb begin
    logic [Modules-1:0][IndexWidth-1:0] allowed;

    if (reset_seen && !rst) begin
      assert (dut.phase2_set == !parity);
      assert (dut.pointer == model_pointer[!parity]);
      assert (dut.pointer_standby == model_pointer[parity]);

      if (cycle == SlotCycleWidth'(GrantCycle)) begin
        for (int im = 0; im < Modules; im++) begin
          assert (regular_valid[im] == (expected_grant_valid[regular_output[im]]
              && expected_grant_im[regular_output[im]] == IndexWidth'(im)));
        end
        for (int target = 0; target < Modules; target++) begin
          if (expected_grant_valid[target]) begin
            assert (regular_valid[expected_grant_im[target]]
                && regular_output[expected_grant_im[target]] == ModuleWidth'(target));
          end
        end
      end
    end

    // A set changes only at the edge that ends phase 2 of its own matching, or by a pointer
    // write to it.
    if (history_valid && !rst) begin
      for (int set = 0; set < 2; set++) begin
        allowed = held_last[set];
        if (write_last && write_set_last == set[0]) begin
          allowed[write_output_last] = held[set][write_output_last];
        end
        if (!(boundary_last && set[0] == !parity_last)) assert (held[set] == allowed);
      end
    end
  end

  // consecutive lost requests of the watched IM for the watched output, per set
  logic [1:0][LossWidth-1:0] loss_count;
  logic watched_request;
  logic watched_granted;

  assign watched_request = taken_valid[watched_im] && taken_output[watched_im] == ModuleWidth'(watched_output);
  assign watched_granted = regular_valid[watched_im]
      && regular_output[watched_im] == ModuleWidth'(watched_output);

  always_ff @(posedge clk) begin
    if (rst) begin
      loss_count <= '0;
    end else if (cycle == SlotCycleWidth'(GrantCycle)) begin
      if (!watched_request || watched_granted) loss_count[!parity] <= '0;
      else if (loss_count[!parity] != '1) loss_count[!parity] <= loss_count[!parity] + 1'b1;
    end
  end

  if (Progress) begin : gen_progress
    // Reset is applied once and no pointer is written.
    always_comb begin
      if (reset_seen) begin
        assume (!rst);
        assume (!req_valid);
      end
    end

    always_comb begin
      if (reset_seen && !rst) begin
        assert (loss_count[0] <= LossWidth'(Modules - 1));
        assert (loss_count[1] <= LossWidth'(Modules - 1));
      end
    end
  end

  // reachability
  always_comb begin
    if (reset_seen && !rst) begin
      cover (dut.reg_write_ok && boundary);
      cover (dut.reg_write_ok && !dut.reg_write_active && regular_valid != '0);
      cover (history_valid && boundary && held != held_last);
      cover (loss_count[0] == LossWidth'(Modules - 1) || loss_count[1] == LossWidth'(Modules - 1));
      if (Scheme == int'(SchemeCrrdOg)) cover (dut.grant_drive[watched_im].open);
    end
  end

endmodule
