# The im tasks run the buffer with reservations, the om tasks with the reader
# skip. Writer phases 7 and 0 against reader phases 0 and 1 pair writer 1 with
# reader 0, leave writer 0 and reader 1 unpaired, and let a writer start in
# the cycle in which a reader frees its cell. The prove tasks are unbounded:
# k-induction closes at depth 4 on the invariants of the wrapper.
[tasks]
im_prove im prove
im_cover im cover
om_prove om prove
om_cover om cover

[options]
timeout 900
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices
[script]
im: read_slang -D FORMAL --top akm_cell_buffer_formal akm_pkg.sv akm_secded_pkg.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_read_stage.sv akm_cell_buffer_monitor.sv akm_cell_buffer.sv akm_cell_buffer_formal.sv
om: read_slang -D FORMAL -G OutputMode=1 -G WriterPhaseOffset=7 --top akm_cell_buffer_formal akm_pkg.sv akm_secded_pkg.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_read_stage.sv akm_cell_buffer_monitor.sv akm_cell_buffer.sv akm_cell_buffer_formal.sv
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
