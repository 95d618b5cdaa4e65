rtl/pkg/akm_pkg.sv
rtl/if/akm_event_if.sv
rtl/common/akm_rr_arbiter.sv
rtl/ctl/akm_event_merge.sv
dv/unit/event_merge/tb_event_merge.sv
