rtl/pkg/akm_pkg.sv
rtl/ctl/akm_fault_masking.sv
dv/unit/fault_masking/tb_fault_masking.sv
