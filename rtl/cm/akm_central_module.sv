module akm_central_module
  import akm_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Scheme  = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rst_sync,
    input logic [ModuleWidth-1:0] central_index,

    akm_sched_if.cm     sched   [Modules],
    akm_link_if.rx      link_in [Modules],
    akm_link_if.tx      link_out[Modules],
    akm_ctrl_if.unit    control,
    akm_event_if.source events,
    akm_reg_if.slave    regs
);

  akm_xbar_cfg_if #(.Outputs(Modules)) xbar_cfg ();

  logic rst;

  akm_reset_stage u_reset_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .rst_sync(rst_sync),
      .rst     (rst)
  );

  akm_central_arbiter #(
      .Modules(Modules),
      .Scheme (Scheme)
  ) u_central_arbiter (
      .clk          (clk),
      .rst          (rst),
      .central_index(central_index),
      .location     (EventLocationWidth'(central_index)),
      .sched        (sched),
      .xbar         (xbar_cfg),
      .control      (control),
      .events       (events),
      .regs         (regs)
  );

  akm_crossbar #(
      .Modules(Modules)
  ) u_crossbar (
      .clk          (clk),
      .rst          (rst),
      .central_index(central_index),
      .cfg          (xbar_cfg),
      .link_in      (link_in),
      .link_out     (link_out)
  );

endmodule
