rtl/pkg/akm_pkg.sv
rtl/im/akm_voq_watchdog.sv
dv/unit/voq_manager/tb_watchdog.sv
