pkg/akm_pkg.sv
common/akm_crc32_pkg.sv
common/akm_secded_pkg.sv
if/akm_link_if.sv
if/akm_sched_if.sv
if/akm_notice_if.sv
if/akm_credit_if.sv
if/akm_event_if.sv
if/akm_ctrl_if.sv
if/akm_reg_if.sv
if/akm_buf_wr_if.sv
if/akm_buf_rd_if.sv
if/akm_buf_status_if.sv
if/akm_admit_if.sv
if/akm_match_if.sv
if/akm_xbar_cfg_if.sv
if/akm_credit_event_if.sv
common/akm_reset_sync.sv
common/akm_reset_stage.sv
common/akm_slot_timer.sv
common/akm_rr_arbiter.sv
common/akm_reg_fanout.sv
common/akm_port_counters.sv
common/akm_sram_sp.sv
common/akm_regfile.sv
common/akm_secded_enc.sv
common/akm_secded_dec.sv
common/akm_cell_buffer_free_list.sv
common/akm_cell_buffer_lists.sv
common/akm_cell_buffer_monitor.sv
common/akm_cell_buffer_read_stage.sv
common/akm_cell_buffer.sv
im/akm_ingress_port.sv
im/akm_voq_phase2.sv
im/akm_voq_open_grant.sv
im/akm_voq_resync.sv
im/akm_voq_watchdog.sv
im/akm_voq_event_class.sv
im/akm_voq_events.sv
im/akm_voq_manager.sv
im/akm_matcher_pointers.sv
im/akm_matcher_crrd_grant.sv
im/akm_matcher_cmsd_grant.sv
im/akm_dispatch_matcher.sv
im/akm_input_module.sv
cm/akm_central_arbiter.sv
cm/akm_crossbar.sv
cm/akm_central_module.sv
om/akm_link_receiver.sv
om/akm_egress_port.sv
om/akm_credit_return.sv
om/akm_output_module.sv
ctl/akm_event_merge.sv
ctl/akm_fault_manager.sv
ctl/akm_csr.sv
top/akm_fabric.sv
