module eq_matcher_grant
  import akm_pkg::*;
#(
    parameter  int Modules          = 3,
    parameter  int Ports            = 3,
    parameter  int Links            = 3,
    parameter  int Scheme           = 0,
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1
) (
    input logic [ Queues-1:0]                                            available,
    input logic [  Links-1:0]                                            link_request,
    input logic [  Links-1:0][QueueIndexWidth-1:0]                       link_pointer,
    input logic [  Links-1:0][GroupIndexWidth-1:0]                       master_pointer,
    input logic [Modules-1:0][          Links-1:0][MemberIndexWidth-1:0] slave_pointer
);

  logic [Links-1:0]                      valid_gold;
  logic [Links-1:0]                      valid_mutant;
  logic [Links-1:0][         Queues-1:0] grant_gold;
  logic [Links-1:0][         Queues-1:0] grant_mutant;
  logic [Links-1:0][QueueIndexWidth-1:0] index_gold;
  logic [Links-1:0][QueueIndexWidth-1:0] index_mutant;

  if (Scheme == int'(SchemeCmsd)) begin : g_cmsd
    akm_matcher_cmsd_grant #(
        .Modules(Modules),
        .Ports  (Ports),
        .Links  (Links)
    ) u_gold (
        .available     (available),
        .link_request  (link_request),
        .master_pointer(master_pointer),
        .slave_pointer (slave_pointer),
        .grant_valid   (valid_gold),
        .grant         (grant_gold),
        .grant_index   (index_gold)
    );

    akm_matcher_cmsd_grant_mutant #(
        .Modules(Modules),
        .Ports  (Ports),
        .Links  (Links)
    ) u_mutant (
        .available     (available),
        .link_request  (link_request),
        .master_pointer(master_pointer),
        .slave_pointer (slave_pointer),
        .grant_valid   (valid_mutant),
        .grant         (grant_mutant),
        .grant_index   (index_mutant)
    );
  end else begin : g_crrd
    akm_matcher_crrd_grant #(
        .Queues(Queues),
        .Links (Links)
    ) u_gold (
        .available   (available),
        .link_request(link_request),
        .link_pointer(link_pointer),
        .grant_valid (valid_gold),
        .grant       (grant_gold),
        .grant_index (index_gold)
    );

    akm_matcher_crrd_grant_mutant #(
        .Queues(Queues),
        .Links (Links)
    ) u_mutant (
        .available   (available),
        .link_request(link_request),
        .link_pointer(link_pointer),
        .grant_valid (valid_mutant),
        .grant       (grant_mutant),
        .grant_index (index_mutant)
    );
  end

  always_comb begin
    assert (valid_gold == valid_mutant);
    assert (grant_gold == grant_mutant);
    assert (index_gold == index_mutant);
  end

endmodule
