rtl/pkg/akm_pkg.sv
dv/model/akm_model_pkg.sv
dv/model/akm_schedule_checker.sv
dv/model/tb_model_only.sv
dv/model/tb_model_examples.sv
dv/model/tb_model_faults.sv
dv/model/tb_model_mask.sv
