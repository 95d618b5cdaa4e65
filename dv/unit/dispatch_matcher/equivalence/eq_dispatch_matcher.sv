module eq_dispatch_matcher
  import akm_pkg::*;
#(
    parameter  int Modules = 3,
    parameter  int Ports   = 3,
    parameter  int Links   = 3,
    parameter  int Scheme  = 0,
    localparam int Queues  = Modules * Ports
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic  [   ModuleWidth-1:0]               module_index,
    input logic  [        Queues-1:0]               eligible,
    input logic  [         Links-1:0]               link_enable,
    input logic  [IterationWidth-1:0]               iterations_minus_one,
    input logic  [         Links-1:0]               grant_ok,
    input logic  [         Links-1:0][VoqWidth-1:0] grant_voq,
    input ctrl_t                                    ctrl,
    input logic                                     req_valid,
    input logic                                     req_write,
    input logic  [  IndAddrWidth-1:0]               req_addr,
    input logic  [  IndDataWidth-1:0]               req_wdata
);

  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match_gold ();
  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match_mutant ();
  akm_ctrl_if control ();
  akm_reg_if regs_gold ();
  akm_reg_if regs_mutant ();

  assign control.ctrl                      = ctrl;
  assign match_gold.eligible               = eligible;
  assign match_gold.link_enable            = link_enable;
  assign match_gold.iterations_minus_one   = iterations_minus_one;
  assign match_gold.grant_ok               = grant_ok;
  assign match_gold.grant_voq              = grant_voq;
  assign match_mutant.eligible             = eligible;
  assign match_mutant.link_enable          = link_enable;
  assign match_mutant.iterations_minus_one = iterations_minus_one;
  assign match_mutant.grant_ok             = grant_ok;
  assign match_mutant.grant_voq            = grant_voq;
  assign regs_gold.req_valid               = req_valid;
  assign regs_gold.req_write               = req_write;
  assign regs_gold.req_addr                = req_addr;
  assign regs_gold.req_wdata               = req_wdata;
  assign regs_mutant.req_valid             = req_valid;
  assign regs_mutant.req_write             = req_write;
  assign regs_mutant.req_addr              = req_addr;
  assign regs_mutant.req_wdata             = req_wdata;

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_gold (
      .clk         (clk),
      .rst         (rst),
      .module_index(module_index),
      .match       (match_gold),
      .control     (control),
      .regs        (regs_gold)
  );

  akm_dispatch_matcher_mutant #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_mutant (
      .clk         (clk),
      .rst         (rst),
      .module_index(module_index),
      .match       (match_mutant),
      .control     (control),
      .regs        (regs_mutant)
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
      assert (match_gold.match_valid == match_mutant.match_valid);
      assert (match_gold.match_voq == match_mutant.match_voq);
      assert (match_gold.voq_matched == match_mutant.voq_matched);
      assert (regs_gold.rsp_valid == regs_mutant.rsp_valid);
      assert (regs_gold.rsp_error == regs_mutant.rsp_error);
      assert (regs_gold.rsp_rdata == regs_mutant.rsp_rdata);
    end
  end

endmodule
