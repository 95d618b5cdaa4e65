// The netlist under test and the cell models come from the build and are
// added by the layout make rules.
rtl/pkg/akm_pkg.sv
-F dv/sram/sram_models.f
dv/tb/akm_regs_dpi.c
dv/tb/akm_regs_pkg.sv
dv/tb/akm_cell_pkg.sv
dv/bfm/akm_axis_source_bfm.sv
dv/bfm/akm_axis_sink_bfm.sv
dv/bfm/akm_apb_bfm.sv
dv/gate/tb_fabric_gate.sv
