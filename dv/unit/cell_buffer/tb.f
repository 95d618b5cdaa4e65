rtl/pkg/akm_pkg.sv
rtl/common/akm_secded_pkg.sv
rtl/if/akm_buf_wr_if.sv
rtl/if/akm_buf_rd_if.sv
rtl/if/akm_buf_status_if.sv
rtl/if/akm_event_if.sv
rtl/if/akm_reg_if.sv
dv/sram/fakeram7_256x256.sv
dv/sram/fakeram7_256x32.sv
dv/sram/fakeram7_64x256.sv
dv/sram/fakeram7_64x28.sv
dv/sram/fakeregfile_128x64.sv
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
dv/bind/akm_cell_buffer_checker.sv
-F dv/cover/buffer.f
dv/unit/cell_buffer/tb_cell_buffer_pkg.sv
dv/unit/cell_buffer/tb_cell_buffer.sv
