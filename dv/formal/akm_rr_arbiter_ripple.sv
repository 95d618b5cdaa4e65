module akm_rr_arbiter_ripple #(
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

  always_comb begin
    for (int index = 0; index < Width; index++) begin
      at_or_after_pointer[index] = (index >= int'(pointer));
    end
  end

  assign upper_request = request & at_or_after_pointer;

  // lowest set bit, first at or after the pointer, then from zero
  assign upper_grant = upper_request & (~upper_request + Width'(1));
  assign lower_grant = request & (~request + Width'(1));
  assign grant = (upper_request != '0) ? upper_grant : lower_grant;
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < Width; index++) begin
      if (grant[index]) grant_index = IndexWidth'(index);
    end
  end

endmodule
