rtl/pkg/akm_pkg.sv
rtl/im/akm_voq_open_grant.sv
rtl/im/akm_voq_phase2.sv
dv/unit/voq_manager/tb_grant_check.sv
