-F matcher.f
-F buffer.f
akm_phase2_cover.sv
akm_mask_cover.sv
akm_resync_cover.sv
akm_egress_cover.sv
akm_ingress_cover.sv
akm_cover_binds.sv
