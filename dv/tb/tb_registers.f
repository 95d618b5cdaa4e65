-F rtl/akm_fabric.f
-F dv/sram/sram_models.f
+incdir+dv/tb
+incdir+sw
-F dv/bind/checkers.f
-F dv/cover/cover.f
dv/model/akm_model_pkg.sv
dv/model/akm_schedule_checker.sv
dv/tb/akm_regs_dpi.c
dv/tb/akm_regs_pkg.sv
dv/tb/akm_cell_pkg.sv
dv/tb/akm_scoreboard.sv
dv/bfm/akm_axis_source_bfm.sv
dv/bfm/akm_axis_sink_bfm.sv
dv/bfm/akm_apb_bfm.sv
dv/tb/akm_fabric_harness.sv
dv/tb/tb_binds.sv
dv/tb/tb_registers.sv
