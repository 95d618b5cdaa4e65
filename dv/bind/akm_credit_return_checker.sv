module akm_credit_return_checker
  import akm_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports   = 8,
    parameter int Links   = 8
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic        [ModuleWidth-1:0]                                   module_index,
    input logic        [      Ports-1:0]                                   freed_valid,
    input logic        [      Ports-1:0][ModuleWidth-1:0]                  freed_source,
    input logic        [      Links-1:0]                                   lost_valid,
    input logic        [      Links-1:0][  PortWidth-1:0]                  lost_port,
    input logic        [      Links-1:0][ModuleWidth-1:0]                  lost_source,
    input logic        [      Links-1:0]                                   arrived_valid,
    input logic        [      Links-1:0][  PortWidth-1:0]                  arrived_port,
    input logic        [      Links-1:0][ModuleWidth-1:0]                  arrived_source,
    input credit_msg_t [      Ports-1:0]                                   message,
    input logic        [      Ports-1:0][    Modules-1:0][CreditWidth-1:0] pending_count,
    input logic        [      Ports-1:0][    Modules-1:0][CreditWidth-1:0] pair_occupancy,
    input logic        [      Ports-1:0]                                   snapshot,
    input logic        [      Ports-1:0][ EpochWidth-1:0]                  port_epoch
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // module index tied at the top
  a_index_range :
  assert property (int'(module_index) < Modules);
  a_index_stable :
  assert property ($stable(module_index));

  for (genvar port = 0; port < Ports; port++) begin : g_port
    // well-formed credit messages, all zeros when idle
    a_parity :
    assert property (message[port].valid |-> message[port].parity == credit_parity(message[port]));
    a_count_range :
    assert property (message[port].valid && !message[port].reply |->
        (message[port].count != '0) && (message[port].count <= CreditWidth'(OmCellsPerPair)));
    a_reply_range :
    assert property (message[port].valid && message[port].reply |->
        message[port].count <= CreditWidth'(OmCellsPerPair));
    a_source_range :
    assert property (message[port].valid |-> int'(message[port].source) < Modules);
    a_idle_zero :
    assert property (!message[port].valid |-> message[port] == '0);
    a_known :
    assert property (!$isunknown(message[port]));

    // every message carries the current epoch of its port
    a_epoch_current :
    assert property (message[port].valid |-> message[port].epoch == port_epoch[port]);

    // a snapshot is followed by one reply per IM in ascending order, then credits
    a_reply_sequence :
    assert property (snapshot[port] |=> message[port].valid && message[port].reply
        && message[port].source == '0);
    if (Modules > 1) begin : g_reply_next
      a_reply_next :
      assert property (message[port].valid && message[port].reply
          && int'(message[port].source) < Modules - 1 |=>
          message[port].valid && message[port].reply
          && message[port].source == $past(
          message[port].source
      ) + 1'b1);
    end
    a_reply_after_snapshot :
    assert property (message[port].valid && message[port].reply && message[port].source == '0
        |-> $past(
        snapshot[port]
    ));

    for (genvar source = 0; source < Modules; source++) begin : g_source
      // the message carries the whole pending count of its pair
      a_count_sent :
      assert property (message[port].valid && !message[port].reply
          && (int'(message[port].source) == source) |->
          message[port].count == $past(
          pending_count[port][source]
      ));
      // the reply of IM i carries the occupancy of the snapshot cycle
      a_reply_count :
      assert property (snapshot[port] |=> ##source message[port].reply
          && int'(message[port].source) == source
          && message[port].count == $past(
          pair_occupancy[port][source], source + 1
      ));
      a_pending_range :
      assert property (pending_count[port][source] <= CreditWidth'(OmCellsPerPair));
      a_occupancy_range :
      assert property (pair_occupancy[port][source] <= CreditWidth'(OmCellsPerPair));
    end

    c_reply :
    cover property (message[port].valid && message[port].reply);
  end

  // Every freed or lost cell is owed to its IM as one credit until a credit message carries
  // it, and a snapshot folds what is owed into the reply. Cells in the OM follow arrivals and
  // frees.
  int owed_model[Ports][Modules];
  int occupancy_model[Ports][Modules];
  int events_now[Ports][Modules];
  int arrivals_now[Ports][Modules];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int source = 0; source < Modules; source++) begin
        events_now[port][source]   = int'(freed_valid[port] && int'(freed_source[port]) == source);
        arrivals_now[port][source] = 0;
        for (int link = 0; link < Links; link++) begin
          if (lost_valid[link] && int'(lost_port[link]) == port
              && int'(lost_source[link]) == source) begin
            events_now[port][source]++;
          end
          if (arrived_valid[link] && int'(arrived_port[link]) == port
              && int'(arrived_source[link]) == source) begin
            arrivals_now[port][source]++;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      for (int source = 0; source < Modules; source++) begin
        if (rst) begin
          owed_model[port][source]      <= 0;
          occupancy_model[port][source] <= 0;
        end else begin
          if (snapshot[port]) begin
            owed_model[port][source] <= events_now[port][source];
          end else if (message[port].valid && !message[port].reply
                       && int'(message[port].source) == source) begin
            owed_model[port][source] <= owed_model[port][source] + events_now[port][source]
                - int'(message[port].count);
          end else begin
            owed_model[port][source] <= owed_model[port][source] + events_now[port][source];
          end
          occupancy_model[port][source] <= occupancy_model[port][source]
              + arrivals_now[port][source] - int'(freed_valid[port]
              && int'(freed_source[port]) == source);
        end
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_owed
    for (genvar source = 0; source < Modules; source++) begin : g_source
      logic [CreditWidth:0] owed_design;

      assign owed_design = (CreditWidth + 1)'(pending_count[port][source])
          + ((message[port].valid && !message[port].reply
              && int'(message[port].source) == source) ? (CreditWidth + 1)'(message[port].count)
             : '0);

      a_credits_owed :
      assert property (int'(owed_design) == owed_model[port][source]);
      a_occupancy_model :
      assert property (int'(pair_occupancy[port][source]) == occupancy_model[port][source]);
    end
  end

endmodule

bind akm_credit_return akm_credit_return_checker #(
    .Modules(Modules),
    .Ports  (Ports),
    .Links  (Links)
) u_credit_return_checker (
    .clk           (clk),
    .rst           (rst),
    .module_index  (module_index),
    .freed_valid   (freed_valid),
    .freed_source  (freed_source),
    .lost_valid    (lost_valid),
    .lost_port     (lost_port),
    .lost_source   (lost_source),
    .arrived_valid (arrived_valid),
    .arrived_port  (arrived_port),
    .arrived_source(arrived_source),
    .message       (credit_message),
    .pending_count (pending_count),
    .pair_occupancy(pair_occupancy),
    .snapshot      (snapshot),
    .port_epoch    (port_epoch)
);
