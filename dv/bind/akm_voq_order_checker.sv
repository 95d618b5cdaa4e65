module akm_voq_order_checker
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    parameter  int Links   = 8,
    localparam int Queues  = Modules * Ports
) (
    input logic                            clk,
    input logic                            rst,
    input logic [Ports-1:0][BeatWidth-1:0] s_axis_tdata,
    akm_link_if.rx                         link        [Links]
);

  typedef logic [BeatWidth-1:0] beat_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  function automatic int header_voq(input beat_t beat);
    logic [7:0] destination;
    destination = beat[8*HdrDestByte+:8];
    return int'(destination[PortWidth-1:0]) * Modules + int'(destination[PortWidth+:ModuleWidth]);
  endfunction

  logic [SlotCycleWidth-1:0] slot_cycle;

  always_ff @(posedge clk) begin
    if (rst) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // ingress side: first beat of each staged cell, the admitted cell, its write
  logic [Ports-1:0] write_first;
  logic [Ports-1:0][VoqWidth-1:0] write_queue;
  beat_t [Ports-1:0] write_beat;
  logic [Ports-1:0] pending_valid;
  beat_t [Ports-1:0] pending_beat;
  logic [Ports-1:0][VoqWidth-1:0] pending_voq;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    wire store_beat = g_ingress[p].u_ingress_port.store_beat;
    wire [BeatIndexWidth-1:0] target_beat = g_ingress[p].u_ingress_port.target_beat;
    wire target_slot = g_ingress[p].u_ingress_port.target_slot;
    wire candidate_slot = g_ingress[p].u_ingress_port.candidate_slot;
    wire admit_valid = admit_port[p].valid;
    wire [VoqWidth-1:0] admit_voq = admit_port[p].voq;
    beat_t staged[2];

    assign write_first[p] = write_port[p].valid && write_port[p].first;
    assign write_queue[p] = write_port[p].queue;
    assign write_beat[p]  = write_port[p].data;

    always_ff @(posedge clk) begin
      if (store_beat && target_beat == '0) staged[target_slot] <= s_axis_tdata[p];
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        pending_valid[p] <= 1'b0;
      end else begin
        if (write_first[p]) pending_valid[p] <= 1'b0;
        if (admit_valid) begin
          pending_valid[p] <= 1'b1;
          pending_beat[p]  <= staged[candidate_slot];
          pending_voq[p]   <= admit_voq;
        end
      end
    end

    // one admitted cell per port waits for its write
    a_admit_single :
    assert property (admit_valid |-> !pending_valid[p] || write_first[p])
    else $error("voq order: port %0d admitted a cell while one waits for its write", p);

    // it is written at the port's next beat-0 cycle, as it was admitted
    a_write_at_phase :
    assert property (pending_valid[p] && slot_cycle == SlotCycleWidth'(p) |-> write_first[p])
    else $error("voq order: port %0d did not write its admitted cell", p);

    a_write_admitted :
    assert property (write_first[p] |-> pending_valid[p])
    else $error("voq order: port %0d wrote a cell that was not admitted", p);

    a_write_cell :
    assert property (write_first[p] |->
        write_queue[p] == pending_voq[p] && write_beat[p] == pending_beat[p])
    else $error("voq order: port %0d wrote another cell or VOQ than it admitted", p);
  end

  // cells of every VOQ in the order of their writes
  beat_t queue[Queues][$];
  logic [Queues-1:0] head_valid;
  beat_t [Queues-1:0] head_beat;
  int dispatched[Queues];

  // link side: beat 0 of every dispatched cell
  logic [Links-1:0] link_first;
  logic [Links-1:0] link_poison;
  beat_t [Links-1:0] link_beat;
  int link_voq[Links];

  for (genvar r = 0; r < Links; r++) begin : g_link
    assign link_first[r]  = link[r].side.valid && link[r].side.first;
    assign link_poison[r] = link[r].side.poison;
    assign link_beat[r]   = link[r].data;
    assign link_voq[r]    = header_voq(link[r].data);
  end

  // Reset drops every cell. A cell with a poisoned first beat is taken as the
  // head of its VOQ without a data compare, because its header may be wrong.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int v = 0; v < Queues; v++) begin
        queue[v].delete();
        dispatched[v] <= 0;
      end
    end else begin
      for (int r = 0; r < Links; r++) begin
        if (link_first[r] && link_voq[r] < Queues && queue[link_voq[r]].size() != 0) begin
          void'(queue[link_voq[r]].pop_front());
          dispatched[link_voq[r]] <= dispatched[link_voq[r]] + 1;
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (write_first[p] && int'(write_queue[p]) < Queues) begin
          queue[write_queue[p]].push_back(write_beat[p]);
        end
      end
    end
    for (int v = 0; v < Queues; v++) begin
      head_valid[v] <= !rst && queue[v].size() != 0;
      head_beat[v]  <= (queue[v].size() != 0) ? queue[v][0] : '0;
    end
  end

  for (genvar r = 0; r < Links; r++) begin : g_check_link
    a_dispatch_known :
    assert property (link_first[r] && !link_poison[r] |->
        link_voq[r] < Queues && head_valid[link_voq[r]])
    else $error("voq order: link %0d sent a cell that no VOQ holds", r);

    a_dispatch_in_order :
    assert property (link_first[r] && !link_poison[r] && link_voq[r] < Queues
        && head_valid[link_voq[r]] |-> link_beat[r] == head_beat[link_voq[r]])
    else $error("voq order: link %0d sent a cell of VOQ %0d out of order", r, link_voq[r]);

    c_second_in_order :
    cover property (link_first[r] && !link_poison[r] && link_voq[r] < Queues
        && head_valid[link_voq[r]] && link_beat[r] == head_beat[link_voq[r]]
        && dispatched[link_voq[r]] != 0);
  end

endmodule
