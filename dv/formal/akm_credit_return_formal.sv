module akm_credit_return_formal
  import akm_pkg::*;
#(
    parameter  int Modules     = 2,
    parameter  int Ports       = 2,
    parameter  int Links       = 2,
    localparam int SourceWidth = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int TotalWidth  = CreditWidth + 2
) (
    input logic                              clk,
    input logic                              rst,
    input logic [Ports-1:0][    Modules-1:0] send,
    input logic [Ports-1:0]                  freed_valid,
    input logic [Ports-1:0][ModuleWidth-1:0] freed_source,
    input logic [Links-1:0]                  lost_valid,
    input logic [Links-1:0][  PortWidth-1:0] lost_port,
    input logic [Links-1:0][ModuleWidth-1:0] lost_source,
    input logic [Links-1:0]                  arrived_valid,
    input logic [Links-1:0][  PortWidth-1:0] arrived_port,
    input logic [Links-1:0][ModuleWidth-1:0] arrived_source
);

  akm_credit_event_if freed[Ports] ();
  akm_credit_event_if lost[Links] ();
  akm_credit_event_if arrived[Links] ();
  akm_credit_if credit[Ports] ();
  akm_ctrl_if control ();

  credit_msg_t [Ports-1:0] bus_message;

  for (genvar port = 0; port < Ports; port++) begin : g_freed
    assign bus_message[port]         = credit[port].message;
    assign freed[port].valid         = freed_valid[port];
    assign freed[port].port          = PortWidth'(port);
    assign freed[port].source_module = freed_source[port];
  end

  for (genvar link = 0; link < Links; link++) begin : g_link
    assign lost[link].valid            = lost_valid[link];
    assign lost[link].port             = lost_port[link];
    assign lost[link].source_module    = lost_source[link];
    assign arrived[link].valid         = arrived_valid[link];
    assign arrived[link].port          = arrived_port[link];
    assign arrived[link].source_module = arrived_source[link];
  end

  // no resynchronization
  assign control.ctrl = '0;

  akm_credit_return #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .module_index('0),
      .freed       (freed),
      .lost        (lost),
      .arrived     (arrived),
      .control     (control),
      .credit      (credit)
  );

  // start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (rst);
  end

  // Each pair is modelled as the IM sees it: credits held, cells sent and not yet
  // arrived or lost, and cells in the OM. A cell is sent only with a credit, an
  // arrival or loss needs a cell on its way, and a free needs a cell in the OM.
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] held;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] on_wire;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] in_om;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] arrive_count;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] lose_count;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] receive_count;
  logic [Ports-1:0][Modules-1:0]                  free_now;

  always_comb begin
    arrive_count  = '0;
    lose_count    = '0;
    receive_count = '0;
    free_now      = '0;
    for (int port = 0; port < Ports; port++) begin
      for (int source = 0; source < Modules; source++) begin
        for (int link = 0; link < Links; link++) begin
          if (arrived_valid[link] && int'(arrived_port[link]) == port
              && int'(arrived_source[link]) == source) begin
            arrive_count[port][source] += 1'b1;
          end
          if (lost_valid[link] && int'(lost_port[link]) == port
              && int'(lost_source[link]) == source) begin
            lose_count[port][source] += 1'b1;
          end
        end
        free_now[port][source] = freed_valid[port] && int'(freed_source[port]) == source;
        if (bus_message[port].valid && !bus_message[port].reply
            && int'(bus_message[port].source) == source) begin
          receive_count[port][source] = bus_message[port].count;
        end
      end
    end
  end

  always_comb begin
    if (reset_seen) begin
      for (int port = 0; port < Ports; port++) begin
        if (freed_valid[port]) assume (int'(freed_source[port]) < Modules);
        for (int source = 0; source < Modules; source++) begin
          if (send[port][source]) assume (held[port][source] != '0);
          assume (TotalWidth'(arrive_count[port][source]) + TotalWidth'(lose_count[port][source])
                  <= TotalWidth'(on_wire[port][source]));
          if (free_now[port][source]) assume (in_om[port][source] != '0);
        end
      end
      for (int link = 0; link < Links; link++) begin
        if (arrived_valid[link]) begin
          assume (int'(arrived_port[link]) < Ports && int'(arrived_source[link]) < Modules);
        end
        if (lost_valid[link]) begin
          assume (int'(lost_port[link]) < Ports && int'(lost_source[link]) < Modules);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held    <= {(Ports * Modules) {CreditWidth'(OmCellsPerPair)}};
      on_wire <= '0;
      in_om   <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int source = 0; source < Modules; source++) begin
          held[port][source] <= held[port][source] - CreditWidth'(send[port][source])
              + receive_count[port][source];
          on_wire[port][source] <= on_wire[port][source] + CreditWidth'(send[port][source])
              - arrive_count[port][source] - lose_count[port][source];
          in_om[port][source] <= in_om[port][source] + arrive_count[port][source]
              - CreditWidth'(free_now[port][source]);
        end
      end
    end
  end

  // credit invariant of every pair
  logic [Ports-1:0][Modules-1:0][TotalWidth-1:0] owed;
  logic [Ports-1:0][Modules-1:0][TotalWidth-1:0] total;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int source = 0; source < Modules; source++) begin
        owed[port][source] = TotalWidth'(dut.pending_count[port][source])
            + TotalWidth'(receive_count[port][source]);
        total[port][source] = TotalWidth'(held[port][source]) + TotalWidth'(on_wire[port][source])
            + TotalWidth'(in_om[port][source]) + owed[port][source];
      end
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      for (int port = 0; port < Ports; port++) begin
        assert (!bus_message[port].valid || !bus_message[port].reply);
        assert (!bus_message[port].valid || int'(bus_message[port].source) < Modules);
        for (int source = 0; source < Modules; source++) begin
          assert (total[port][source] == TotalWidth'(OmCellsPerPair));
          assert (dut.pair_occupancy[port][source] == in_om[port][source]);
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (reset_seen && !rst) begin
      cover (held[0][1] == '0 && in_om[0][1] == CreditWidth'(OmCellsPerPair));
      cover (receive_count[0][0] > CreditWidth'(1));
    end
  end

endmodule
