bind akm_dispatch_matcher akm_matcher_cover #(
    .Queues(Queues),
    .Links (Links),
    .Scheme(Scheme)
) u_matcher_cover (
    .clk                (clk),
    .rst                (rst),
    .slot_cycle         (slot_cycle),
    .iterations_in_force(iterations_q),
    .eligible           (match.eligible),
    .link_enable        (match.link_enable),
    .match_valid        (match.match_valid)
);
