module akm_rr_arbiter #(
    parameter int Width = 8,
    localparam int IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request,
    input  logic [IndexWidth-1:0] pointer,
    output logic                  grant_valid,
    output logic [     Width-1:0] grant,
    output logic [IndexWidth-1:0] grant_index
);

  logic [Width-1:0] at_or_after_pointer;
  logic [Width-1:0] upper_request;
  logic [Width-1:0] upper_grant;
  logic [Width-1:0] lower_grant;

  // Lowest set bit through a log-depth prefix OR of the bits below each
  // position. The carry form of the same step maps to a ripple chain.
  function automatic logic [Width-1:0] lowest_set(input logic [Width-1:0] bits);
    logic [Width-1:0] below;

    below = bits << 1;
    for (int span = 1; span < Width; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  always_comb begin
    for (int index = 0; index < Width; index++) begin
      at_or_after_pointer[index] = (index >= int'(pointer));
    end
  end

  assign upper_request = request & at_or_after_pointer;

  // first at or after the pointer, then from zero
  assign upper_grant = lowest_set(upper_request);
  assign lower_grant = lowest_set(request);
  assign grant = (upper_request != '0) ? upper_grant : lower_grant;
  assign grant_valid = (request != '0);

  // one-hot encode
  always_comb begin
    grant_index = '0;
    for (int index = 0; index < Width; index++) begin
      grant_index = grant_index | (grant[index] ? IndexWidth'(index) : '0);
    end
  end

endmodule
