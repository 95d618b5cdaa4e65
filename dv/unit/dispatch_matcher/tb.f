rtl/pkg/akm_pkg.sv
rtl/if/akm_match_if.sv
rtl/if/akm_ctrl_if.sv
rtl/if/akm_reg_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
rtl/im/akm_matcher_pointers.sv
rtl/im/akm_matcher_crrd_grant.sv
rtl/im/akm_matcher_cmsd_grant.sv
rtl/im/akm_dispatch_matcher.sv
dv/bind/akm_dispatch_matcher_checker.sv
-F dv/cover/matcher.f
dv/unit/dispatch_matcher/tb_dispatch_matcher_pkg.sv
dv/unit/dispatch_matcher/tb_dispatch_matcher.sv
