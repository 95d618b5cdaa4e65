[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top akm_cell_buffer_formal akm_pkg.sv akm_secded_pkg.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_read_stage.sv akm_cell_buffer_monitor.sv akm_cell_buffer.sv akm_cell_buffer_formal.sv
prep -top akm_cell_buffer_formal
memory_map
opt -fast

[files]
rtl/pkg/akm_pkg.sv
rtl/common/akm_secded_pkg.sv
rtl/if/akm_buf_wr_if.sv
rtl/if/akm_buf_rd_if.sv
rtl/if/akm_buf_status_if.sv
rtl/if/akm_event_if.sv
rtl/if/akm_reg_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_sram_sp.sv
rtl/common/akm_regfile.sv
rtl/common/akm_secded_enc.sv
rtl/common/akm_secded_dec.sv
rtl/common/akm_cell_buffer_free_list.sv
rtl/common/akm_cell_buffer_lists.sv
rtl/common/akm_cell_buffer_read_stage.sv
rtl/common/akm_cell_buffer_monitor.sv
rtl/common/akm_cell_buffer.sv
dv/formal/akm_cell_buffer_formal.sv
