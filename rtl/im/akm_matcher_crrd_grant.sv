module akm_matcher_crrd_grant #(
    parameter int Queues = 64,
    parameter int Links = 8,
    localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1
) (
    input  logic [Queues-1:0]                      available,
    input  logic [ Links-1:0]                      link_request,
    input  logic [ Links-1:0][QueueIndexWidth-1:0] link_pointer,
    output logic [ Links-1:0]                      grant_valid,
    output logic [ Links-1:0][         Queues-1:0] grant,
    output logic [ Links-1:0][QueueIndexWidth-1:0] grant_index
);

  // link arbiters L(i,r)
  for (genvar link = 0; link < Links; link++) begin : g_link
    akm_rr_arbiter #(
        .Width(Queues)
    ) u_link_arbiter (
        .request    (link_request[link] ? available : '0),
        .pointer    (link_pointer[link]),
        .grant_valid(grant_valid[link]),
        .grant      (grant[link]),
        .grant_index(grant_index[link])
    );
  end

endmodule
