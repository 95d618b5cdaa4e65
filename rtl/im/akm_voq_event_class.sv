module akm_voq_event_class
  import akm_pkg::*;
#(
    parameter  int Sources     = 8,
    parameter  int DetailWidth = 1,
    localparam int IndexWidth  = (Sources > 1) ? $clog2(Sources) : 1,
    localparam int LostWidth   = $clog2(Sources + 1)
) (
    input logic clk,
    input logic rst,

    input logic [SlotWidth-1:0] slot_number,

    input logic [Sources-1:0]                  detect,
    input logic [Sources-1:0][DetailWidth-1:0] detect_detail,

    output logic                   head_valid,
    output logic [ IndexWidth-1:0] head_index,
    output logic [DetailWidth-1:0] head_detail,
    output logic [  SlotWidth-1:0] head_slot,
    input  logic                   head_taken,
    output logic [  LostWidth-1:0] lost_count
);

  logic [    Sources-1:0]                  pending;
  logic [    Sources-1:0][  SlotWidth-1:0] stamp;
  logic [    Sources-1:0][DetailWidth-1:0] detail;
  logic [ IndexWidth-1:0]                  pointer;
  logic                                    pick_valid;
  logic [    Sources-1:0]                  pick;
  logic [ IndexWidth-1:0]                  pick_index;
  logic                                    load;
  logic [    Sources-1:0]                  kept;
  logic [  SlotWidth-1:0]                  pick_slot;
  logic [DetailWidth-1:0]                  pick_detail;

  akm_rr_arbiter #(
      .Width(Sources)
  ) u_arbiter (
      .request    (pending),
      .pointer    (pointer),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_index(pick_index)
  );

  // the head reloads only when empty, which keeps the one-hot select off the send path
  assign load = pick_valid & !head_valid;
  assign kept = pending & ~(load ? pick : '0);

  always_comb begin
    pick_slot   = '0;
    pick_detail = '0;
    for (int source = 0; source < Sources; source++) begin
      pick_slot   = pick_slot | (pick[source] ? stamp[source] : '0);
      pick_detail = pick_detail | (pick[source] ? detail[source] : '0);
    end
  end

  // a repeat while pending is lost, and the pending event keeps the first stamp and detail
  always_comb begin
    lost_count = '0;
    for (int source = 0; source < Sources; source++) begin
      lost_count = lost_count + LostWidth'(detect[source] && kept[source]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
      stamp   <= '0;
      detail  <= '0;
    end else begin
      pending <= kept | detect;
      for (int source = 0; source < Sources; source++) begin
        if (detect[source] && !kept[source]) begin
          stamp[source]  <= slot_number;
          detail[source] <= detect_detail[source];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pointer     <= '0;
      head_valid  <= 1'b0;
      head_index  <= '0;
      head_detail <= '0;
      head_slot   <= '0;
    end else if (load) begin
      pointer     <= (int'(pick_index) == Sources - 1) ? '0 : pick_index + IndexWidth'(1);
      head_valid  <= 1'b1;
      head_index  <= pick_index;
      head_detail <= pick_detail;
      head_slot   <= pick_slot;
    end else if (head_taken) begin
      head_valid <= 1'b0;
    end
  end

endmodule
