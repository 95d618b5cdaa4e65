module akm_matcher_cmsd_grant #(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int Links = 8,
    localparam int Queues = Modules * Ports,
    localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int GroupIndexWidth = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1
) (
    input  logic [ Queues-1:0]                                            available,
    input  logic [  Links-1:0]                                            link_request,
    input  logic [  Links-1:0][GroupIndexWidth-1:0]                       master_pointer,
    input  logic [Modules-1:0][          Links-1:0][MemberIndexWidth-1:0] slave_pointer,
    output logic [  Links-1:0]                                            grant_valid,
    output logic [  Links-1:0][         Queues-1:0]                       grant,
    output logic [  Links-1:0][QueueIndexWidth-1:0]                       grant_index
);

  logic [Modules-1:0][  Ports-1:0]            member_request;
  logic [Modules-1:0]                         group_request;
  logic [  Links-1:0][Modules-1:0]            master_grant;
  logic [Modules-1:0][  Links-1:0][Ports-1:0] slave_grant;

  // group requests G(i,j)
  always_comb begin
    for (int group = 0; group < Modules; group++) begin
      for (int member = 0; member < Ports; member++) begin
        member_request[group][member] = available[member*Modules+group];
      end
      group_request[group] = |member_request[group];
    end
  end

  // Every SL(i,j,r) arbitrates in parallel with its ML(i,r), and the ML grant then picks one
  // result, to keep the master-slave step in one cycle.
  for (genvar group = 0; group < Modules; group++) begin : g_group
    for (genvar link = 0; link < Links; link++) begin : g_slave
      // verilator lint_off PINCONNECTEMPTY
      akm_rr_arbiter #(
          .Width(Ports)
      ) u_slave_arbiter (
          .request    (member_request[group]),
          .pointer    (slave_pointer[group][link]),
          .grant_valid(),
          .grant      (slave_grant[group][link]),
          .grant_index()
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  end

  // master arbiters ML(i,r)
  for (genvar link = 0; link < Links; link++) begin : g_link
    // verilator lint_off PINCONNECTEMPTY
    akm_rr_arbiter #(
        .Width(Modules)
    ) u_master_arbiter (
        .request    (link_request[link] ? group_request : '0),
        .pointer    (master_pointer[link]),
        .grant_valid(grant_valid[link]),
        .grant      (master_grant[link]),
        .grant_index()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // one-hot and index of the granted VOQ
  always_comb begin
    for (int link = 0; link < Links; link++) begin
      grant_index[link] = '0;
      for (int group = 0; group < Modules; group++) begin
        for (int member = 0; member < Ports; member++) begin
          grant[link][member*Modules+group] =
              master_grant[link][group] && slave_grant[group][link][member];
          if (grant[link][member*Modules+group]) begin
            grant_index[link] = grant_index[link] | QueueIndexWidth'(member * Modules + group);
          end
        end
      end
    end
  end

endmodule
