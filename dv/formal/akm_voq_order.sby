# Two cells of one VOQ are marked at the ingress. The entry tasks prove on a
# lone ingress port, unbounded, that an admitted marked cell is written into
# its VOQ at the port's next beat-0 cycle. The order tasks take a whole input
# module at two modules, ports and links with a 4-cell buffer, assume that
# and the allocation of the written cell, and prove that each marked cell is
# read once, from its VOQ, after the marked cell that entered the VOQ before
# it. They are bounded to 48 cycles (6 slots) from reset. To stay inside the
# time limit the CMSD and CRRD-OG tasks take no credit traffic, and the
# CRRD-OG task admits at most one cell per slot. Both also assert that every
# read request names a VOQ that holds an admitted cell. The cover task
# reaches the second read at step 42. The CRC and header parity outcomes are
# cut to free values.
[tasks]
port0_entry entry port0
port1_entry entry port1
port1_cover entry_cover port1
crrd_order crrd order
crrd_cover crrd cover long
cmsd_order cmsd order long
og_order og order long

[options]
~long: timeout 900
long: timeout 1500
entry: mode prove
entry_cover: mode cover
entry_cover: depth 32
order: mode bmc
cover: mode cover
order: depth 48
cover: depth 48

[engines]
entry: abc pdr
entry_cover: smtbmc yices
order: abc bmc3
cover: smtbmc yices

[script]
port0: read_slang -D FORMAL -G PortIndex=0 --top akm_voq_order_entry_formal akm_pkg.sv akm_crc32_pkg.sv akm_event_if.sv akm_reg_if.sv akm_buf_wr_if.sv akm_admit_if.sv akm_slot_timer.sv akm_port_counters.sv akm_ingress_port.sv akm_voq_order_entry_formal.sv
port1: read_slang -D FORMAL -G PortIndex=1 --top akm_voq_order_entry_formal akm_pkg.sv akm_crc32_pkg.sv akm_event_if.sv akm_reg_if.sv akm_buf_wr_if.sv akm_admit_if.sv akm_slot_timer.sv akm_port_counters.sv akm_ingress_port.sv akm_voq_order_entry_formal.sv
entry: prep -top akm_voq_order_entry_formal
entry_cover: prep -top akm_voq_order_entry_formal
crrd: read_slang -D FORMAL -G Scheme=0 --top akm_voq_order_formal akm_pkg.sv akm_crc32_pkg.sv akm_secded_pkg.sv akm_link_if.sv akm_sched_if.sv akm_notice_if.sv akm_credit_if.sv akm_event_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_admit_if.sv akm_match_if.sv akm_reset_stage.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_reg_fanout.sv akm_port_counters.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_monitor.sv akm_cell_buffer_read_stage.sv akm_cell_buffer.sv akm_ingress_port.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_input_module.sv akm_event_merge.sv akm_voq_order_formal.sv
cmsd: read_slang -D FORMAL -G Scheme=1 -G CreditTraffic=0 -G CheckReads=1 --top akm_voq_order_formal akm_pkg.sv akm_crc32_pkg.sv akm_secded_pkg.sv akm_link_if.sv akm_sched_if.sv akm_notice_if.sv akm_credit_if.sv akm_event_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_admit_if.sv akm_match_if.sv akm_reset_stage.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_reg_fanout.sv akm_port_counters.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_monitor.sv akm_cell_buffer_read_stage.sv akm_cell_buffer.sv akm_ingress_port.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_input_module.sv akm_event_merge.sv akm_voq_order_formal.sv
og: read_slang -D FORMAL -G Scheme=2 -G SlotAdmissions=1 -G CreditTraffic=0 -G CheckReads=1 --top akm_voq_order_formal akm_pkg.sv akm_crc32_pkg.sv akm_secded_pkg.sv akm_link_if.sv akm_sched_if.sv akm_notice_if.sv akm_credit_if.sv akm_event_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_buf_wr_if.sv akm_buf_rd_if.sv akm_buf_status_if.sv akm_admit_if.sv akm_match_if.sv akm_reset_stage.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_reg_fanout.sv akm_port_counters.sv akm_sram_sp.sv akm_regfile.sv akm_secded_enc.sv akm_secded_dec.sv akm_cell_buffer_free_list.sv akm_cell_buffer_lists.sv akm_cell_buffer_monitor.sv akm_cell_buffer_read_stage.sv akm_cell_buffer.sv akm_ingress_port.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_input_module.sv akm_event_merge.sv akm_voq_order_formal.sv
crrd: prep -top akm_voq_order_formal
cmsd: prep -top akm_voq_order_formal
og: prep -top akm_voq_order_formal
flatten
cutpoint w:*check_crc_bad w:*input_parity_bad
memory_map
opt -fast

[files]
rtl/pkg/akm_pkg.sv
rtl/common/akm_crc32_pkg.sv
rtl/common/akm_secded_pkg.sv
rtl/if/akm_link_if.sv
rtl/if/akm_sched_if.sv
rtl/if/akm_notice_if.sv
rtl/if/akm_credit_if.sv
rtl/if/akm_event_if.sv
rtl/if/akm_ctrl_if.sv
rtl/if/akm_reg_if.sv
rtl/if/akm_buf_wr_if.sv
rtl/if/akm_buf_rd_if.sv
rtl/if/akm_buf_status_if.sv
rtl/if/akm_admit_if.sv
rtl/if/akm_match_if.sv
rtl/common/akm_reset_stage.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
rtl/common/akm_reg_fanout.sv
rtl/common/akm_port_counters.sv
rtl/common/akm_sram_sp.sv
rtl/common/akm_regfile.sv
rtl/common/akm_secded_enc.sv
rtl/common/akm_secded_dec.sv
rtl/common/akm_cell_buffer_free_list.sv
rtl/common/akm_cell_buffer_lists.sv
rtl/common/akm_cell_buffer_monitor.sv
rtl/common/akm_cell_buffer_read_stage.sv
rtl/common/akm_cell_buffer.sv
rtl/im/akm_ingress_port.sv
rtl/im/akm_voq_phase2.sv
rtl/im/akm_voq_open_grant.sv
rtl/im/akm_voq_resync.sv
rtl/im/akm_voq_watchdog.sv
rtl/im/akm_voq_event_class.sv
rtl/im/akm_voq_events.sv
rtl/im/akm_voq_manager.sv
rtl/im/akm_matcher_pointers.sv
rtl/im/akm_matcher_crrd_grant.sv
rtl/im/akm_matcher_cmsd_grant.sv
rtl/im/akm_dispatch_matcher.sv
rtl/im/akm_input_module.sv
rtl/ctl/akm_event_merge.sv
dv/formal/akm_voq_order_formal.sv
dv/formal/akm_voq_order_entry_formal.sv
