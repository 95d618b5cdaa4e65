# read_error is used only with read_hit, and both reload every cycle after reset, so its reset
# value is never seen. both stay unmatched so that one partition covers the path to the response.
# the unchanged submodules stay black boxes.
[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -G Modules=2 -G Ports=1 -G Links=1 --top akm_voq_manager gold/rtl/pkg/akm_pkg.sv gold/rtl/common/akm_crc32_pkg.sv gold/rtl/common/akm_secded_pkg.sv gold/rtl/if/akm_notice_if.sv gold/rtl/if/akm_sched_if.sv gold/rtl/if/akm_credit_if.sv gold/rtl/if/akm_event_if.sv gold/rtl/if/akm_ctrl_if.sv gold/rtl/if/akm_reg_if.sv gold/rtl/if/akm_buf_rd_if.sv gold/rtl/if/akm_buf_status_if.sv gold/rtl/if/akm_admit_if.sv gold/rtl/if/akm_match_if.sv gold/rtl/common/akm_slot_timer.sv gold/rtl/common/akm_rr_arbiter.sv gold/rtl/im/akm_voq_resync.sv gold/rtl/im/akm_voq_open_grant.sv gold/rtl/im/akm_voq_phase2.sv gold/rtl/im/akm_voq_watchdog.sv gold/rtl/im/akm_voq_event_class.sv gold/rtl/im/akm_voq_events.sv gold/rtl/im/akm_voq_manager.sv
blackbox akm_slot_timer* akm_voq_resync* akm_voq_phase2* akm_voq_watchdog* akm_voq_events*
prep -top akm_voq_manager

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -G Modules=2 -G Ports=1 -G Links=1 --top akm_voq_manager rtl/pkg/akm_pkg.sv rtl/common/akm_crc32_pkg.sv rtl/common/akm_secded_pkg.sv rtl/if/akm_notice_if.sv rtl/if/akm_sched_if.sv rtl/if/akm_credit_if.sv rtl/if/akm_event_if.sv rtl/if/akm_ctrl_if.sv rtl/if/akm_reg_if.sv rtl/if/akm_buf_rd_if.sv rtl/if/akm_buf_status_if.sv rtl/if/akm_admit_if.sv rtl/if/akm_match_if.sv rtl/common/akm_slot_timer.sv rtl/common/akm_rr_arbiter.sv rtl/im/akm_voq_resync.sv rtl/im/akm_voq_open_grant.sv rtl/im/akm_voq_phase2.sv rtl/im/akm_voq_watchdog.sv rtl/im/akm_voq_event_class.sv rtl/im/akm_voq_events.sv rtl/im/akm_voq_manager.sv
blackbox akm_slot_timer* akm_voq_resync* akm_voq_phase2* akm_voq_watchdog* akm_voq_events*
prep -top akm_voq_manager

[match akm_voq_manager]
gold-nomatch read_hit
gate-nomatch read_hit
gold-nomatch read_error
gate-nomatch read_error

[strategy sat]
use sat
depth 4
