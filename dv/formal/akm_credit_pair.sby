# The credit loop of one pair at two modules, one port per module and two
# links, RTL at both ends: the VOQ manager and dispatch matcher of IM 0 and
# the credit return of OM 0. The links between them, the CM grants and the
# egress frees are free inputs. The prove tasks start no resynchronization
# and are unbounded: k-induction closes at depth 10 on the helper invariants
# of the wrapper, for each of the three builds. The resync task lets the
# broadcast run freely, apart from the spacing of 7 slots that the fault
# manager keeps between broadcasts covering one port, and a cell land within
# the next data slot. It is bounded to 64 cycles, and its cover task ends a
# resynchronization.
[tasks]
crrd_prove crrd prove
crrd_og_prove crrd_og prove
cmsd_prove cmsd prove
crrd_cover crrd cover
crrd_og_cover crrd_og cover
cmsd_cover cmsd cover
crrd_resync resync resync_bmc long
crrd_resync_cover resync resync_cover

[options]
~long: timeout 900
long: timeout 1500
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 64
resync_bmc: mode bmc
resync_cover: mode cover
resync: depth 64

[engines]
prove: smtbmc yices
cover: smtbmc yices
resync_bmc: abc bmc3
resync_cover: smtbmc yices

[script]
crrd: read_slang -G Scheme=0 --top akm_credit_pair_formal akm_pkg.sv akm_admit_if.sv akm_buf_status_if.sv akm_match_if.sv akm_sched_if.sv akm_buf_rd_if.sv akm_notice_if.sv akm_credit_if.sv akm_credit_event_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_credit_return.sv akm_credit_pair_formal.sv
resync: read_slang -G Scheme=0 -G Resync=1 --top akm_credit_pair_formal akm_pkg.sv akm_admit_if.sv akm_buf_status_if.sv akm_match_if.sv akm_sched_if.sv akm_buf_rd_if.sv akm_notice_if.sv akm_credit_if.sv akm_credit_event_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_credit_return.sv akm_credit_pair_formal.sv
crrd_og: read_slang -G Scheme=2 --top akm_credit_pair_formal akm_pkg.sv akm_admit_if.sv akm_buf_status_if.sv akm_match_if.sv akm_sched_if.sv akm_buf_rd_if.sv akm_notice_if.sv akm_credit_if.sv akm_credit_event_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_credit_return.sv akm_credit_pair_formal.sv
cmsd: read_slang -G Scheme=1 --top akm_credit_pair_formal akm_pkg.sv akm_admit_if.sv akm_buf_status_if.sv akm_match_if.sv akm_sched_if.sv akm_buf_rd_if.sv akm_notice_if.sv akm_credit_if.sv akm_credit_event_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_voq_phase2.sv akm_voq_open_grant.sv akm_voq_resync.sv akm_voq_watchdog.sv akm_voq_event_class.sv akm_voq_events.sv akm_voq_manager.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_credit_return.sv akm_credit_pair_formal.sv
prep -top akm_credit_pair_formal

[files]
rtl/pkg/akm_pkg.sv
rtl/if/akm_admit_if.sv
rtl/if/akm_buf_status_if.sv
rtl/if/akm_match_if.sv
rtl/if/akm_sched_if.sv
rtl/if/akm_buf_rd_if.sv
rtl/if/akm_notice_if.sv
rtl/if/akm_credit_if.sv
rtl/if/akm_credit_event_if.sv
rtl/if/akm_ctrl_if.sv
rtl/if/akm_event_if.sv
rtl/if/akm_reg_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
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
rtl/om/akm_credit_return.sv
dv/formal/akm_credit_pair_formal.sv
