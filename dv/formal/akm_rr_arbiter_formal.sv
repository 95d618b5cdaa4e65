module akm_rr_arbiter_formal #(
    parameter  int Width      = 8,
    localparam int IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input logic [     Width-1:0] request,
    input logic [IndexWidth-1:0] pointer
);

  logic                  grant_valid;
  logic [     Width-1:0] grant;
  logic [IndexWidth-1:0] grant_index;

  akm_rr_arbiter #(
      .Width(Width)
  ) dut (
      .request    (request),
      .pointer    (pointer),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // the carry-chain arbiter that the prefix form replaced
  logic                  ripple_valid;
  logic [     Width-1:0] ripple_grant;
  logic [IndexWidth-1:0] ripple_index;

  akm_rr_arbiter_ripple #(
      .Width(Width)
  ) ripple (
      .request    (request),
      .pointer    (pointer),
      .grant_valid(ripple_valid),
      .grant      (ripple_grant),
      .grant_index(ripple_index)
  );

  // reference: the first request at or after the pointer, wrapping once
  logic             expected_valid;
  logic [Width-1:0] expected_grant;

  always_comb begin
    int wrapped;

    expected_valid = 1'b0;
    expected_grant = '0;
    for (int step = 0; step < 2 * Width; step++) begin
      wrapped = (step >= Width) ? step - Width : step;
      if (!expected_valid) begin
        if ((step >= int'(pointer) && step < Width && request[step])
            || (step >= Width && request[step-Width])) begin
          expected_valid = 1'b1;
          expected_grant[wrapped] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    assert ((grant & (grant - 1'b1)) == '0);
    assert (grant_valid == (grant != '0));
    assert (grant_valid == (request != '0));
    assert ((grant & ~request) == '0);
    assert (!grant_valid || grant[grant_index]);
    assert (grant == expected_grant);
    assert (grant_valid == ripple_valid);
    assert (grant == ripple_grant);
    assert (grant_index == ripple_index);
  end

endmodule
