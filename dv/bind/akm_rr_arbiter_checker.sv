module akm_rr_arbiter_checker #(
    parameter  int Width      = 8,
    localparam int IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input logic [     Width-1:0] request,
    input logic [IndexWidth-1:0] pointer,
    input logic                  grant_valid,
    input logic [     Width-1:0] grant,
    input logic [IndexWidth-1:0] grant_index
);

  // first request at or after the pointer, wrapping once
  logic [Width-1:0] expected_grant;
  logic             expected_found;

  always_comb begin
    int wrapped;

    expected_found = 1'b0;
    expected_grant = '0;
    for (int step = 0; step < 2 * Width; step++) begin
      wrapped = (step >= Width) ? step - Width : step;
      if (!expected_found) begin
        if ((step >= int'(pointer) && step < Width && request[step])
            || (step >= Width && request[step-Width])) begin
          expected_found = 1'b1;
          expected_grant[wrapped] = 1'b1;
        end
      end
    end
  end

  // The arbiter has no clock, so the properties are sampled on every change of its inputs
  // and outputs. Each sample holds the values that settled before the change.
  logic [2*Width+IndexWidth-1:0] watched;
  logic                          settled;

  assign watched = {request, pointer, grant};
  assign settled = !$isunknown({request, pointer, grant_valid, grant, grant_index});

  assert property (@(watched) settled |-> $onehot0(grant))
  else $error("grant %b is not one-hot", grant);

  assert property (@(watched) settled |-> grant_valid == (request != '0))
  else $error("grant_valid %b for request %b", grant_valid, request);

  assert property (@(watched) settled |-> (grant & ~request) == '0)
  else $error("grant %b without request %b", grant, request);

  assert property (@(watched) settled && grant_valid |-> grant[grant_index])
  else $error("grant_index %0d does not match grant %b", grant_index, grant);

  assert property (@(watched) settled |-> grant == expected_grant)
  else
    $error(
        "request %b, pointer %0d: grant %b, expected %b", request, pointer, grant, expected_grant
    );

endmodule

bind akm_rr_arbiter akm_rr_arbiter_checker #(.Width(Width)) u_checker (.*);
