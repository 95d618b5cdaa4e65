module eq_matcher_pointers
  import akm_pkg::*;
#(
    parameter  int Modules          = 3,
    parameter  int Ports            = 3,
    parameter  int Links            = 3,
    parameter  int Scheme           = 0,
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int LinkIndexWidth   = (Links > 1) ? $clog2(Links) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave      = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic [ ModuleWidth-1:0]               module_index,
    input logic                                  slot_last,
    input logic                                  active_set,
    input logic                                  sched_enable,
    input logic [       Links-1:0]               grant_ok,
    input logic [       Links-1:0][VoqWidth-1:0] grant_voq,
    input logic                                  req_valid,
    input logic                                  req_write,
    input logic [IndAddrWidth-1:0]               req_addr,
    input logic [IndDataWidth-1:0]               req_wdata
);

  akm_reg_if regs_gold ();
  akm_reg_if regs_mutant ();

  assign regs_gold.req_valid   = req_valid;
  assign regs_gold.req_write   = req_write;
  assign regs_gold.req_addr    = req_addr;
  assign regs_gold.req_wdata   = req_wdata;
  assign regs_mutant.req_valid = req_valid;
  assign regs_mutant.req_write = req_write;
  assign regs_mutant.req_addr  = req_addr;
  assign regs_mutant.req_wdata = req_wdata;

  logic [Links-1:0][LinkPointerWidth-1:0] link_gold;
  logic [Links-1:0][LinkPointerWidth-1:0] link_mutant;
  logic [Queues-1:0][LinkIndexWidth-1:0] voq_gold;
  logic [Queues-1:0][LinkIndexWidth-1:0] voq_mutant;
  logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_gold;
  logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_mutant;

  akm_matcher_pointers #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_gold (
      .clk          (clk),
      .rst          (rst),
      .module_index (module_index),
      .slot_last    (slot_last),
      .active_set   (active_set),
      .sched_enable (sched_enable),
      .grant_ok     (grant_ok),
      .grant_voq    (grant_voq),
      .link_pointer (link_gold),
      .voq_pointer  (voq_gold),
      .slave_pointer(slave_gold),
      .regs         (regs_gold)
  );

  akm_matcher_pointers_mutant #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_mutant (
      .clk          (clk),
      .rst          (rst),
      .module_index (module_index),
      .slot_last    (slot_last),
      .active_set   (active_set),
      .sched_enable (sched_enable),
      .grant_ok     (grant_ok),
      .grant_voq    (grant_voq),
      .link_pointer (link_mutant),
      .voq_pointer  (voq_mutant),
      .slave_pointer(slave_mutant),
      .regs         (regs_mutant)
  );

  // both copies leave the same reset, then see the same inputs
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (rst);
`ifdef GRANT_CONTRACT
    for (int r = 0; r < Links; r++) begin
      if (grant_ok[r]) assume (int'(grant_voq[r]) < Queues);
    end
`endif
    if (!first) begin
      assert (link_gold == link_mutant);
      assert (voq_gold == voq_mutant);
      assert (slave_gold == slave_mutant);
      assert (regs_gold.rsp_valid == regs_mutant.rsp_valid);
      assert (regs_gold.rsp_error == regs_mutant.rsp_error);
      assert (regs_gold.rsp_rdata == regs_mutant.rsp_rdata);
    end
  end

endmodule
