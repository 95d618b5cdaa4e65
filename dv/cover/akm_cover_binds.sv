bind akm_voq_phase2 akm_phase2_cover #(
    .Links (Links),
    .Scheme(Scheme)
) u_phase2_cover (
    .clk           (clk),
    .rst           (rst),
    .slot_cycle    (slot_cycle),
    .request_valid (request_valid),
    .link_regular_q(link_regular_q),
    .link_open     (link_open),
    .link_taken    (link_taken),
    .grant_error   (grant_error),
    .match_valid   (match_valid),
    .match_kept    (match_kept)
);

bind akm_fault_masking akm_mask_cover u_mask_cover (
    .clk              (clk),
    .rst              (rst),
    .software_mask    (software_mask),
    .auto_mask        (auto_mask),
    .mask_update      (mask_update),
    .mask_value       (mask_value),
    .cm_masked        (cm_masked),
    .threshold_crossed(threshold_crossed)
);

bind akm_voq_resync akm_resync_cover #(
    .Queues(Queues)
) u_resync_cover (
    .clk            (clk),
    .rst            (rst),
    .module_index   (module_index),
    .slot_last      (slot_last),
    .resync_update  (resync_update),
    .resync_scope   (resync_scope),
    .credit_message (credit_message),
    .voq_frozen     (voq_frozen),
    .freeze_now     (freeze_now),
    .epoch          (epoch),
    .reply_apply    (reply_apply),
    .timeout_expired(timeout_expired)
);

bind akm_fabric akm_egress_cover #(
    .Ports(P)
) u_egress_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
);

bind akm_ingress_port akm_ingress_cover u_ingress_cover (
    .clk          (clk),
    .rst          (rst),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready)
);
