# Three IMs. The sep tasks prove, unbounded, that a P_C set changes only at
# the edge that ends phase 2 of its own matching or by a pointer write to it,
# that phase 2 reads the set of the matching it serves, and that regular
# grants are the round-robin choice on a reference copy of that set. The prog
# tasks prove that a request that one IM presents for one output in every
# phase 2 of one parity loses at most Modules - 1 of them in a row.
[tasks]
crrd_sep crrd sep
og_sep og sep
crrd_prog crrd prog
og_prog og prog
crrd_cover crrd cover
og_cover og cover

[options]
timeout 900
sep: mode prove
prog: mode prove
cover: mode cover
cover: depth 40

[engines]
sep: abc pdr
prog: abc pdr
cover: smtbmc yices

[script]
crrd_sep: read_slang -G Scheme=0 -G Progress=0 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
og_sep: read_slang -G Scheme=2 -G Progress=0 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
crrd_prog: read_slang -G Scheme=0 -G Progress=1 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
og_prog: read_slang -G Scheme=2 -G Progress=1 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
crrd_cover: read_slang -G Scheme=0 -G Progress=0 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
og_cover: read_slang -G Scheme=2 -G Progress=0 --top akm_central_arbiter_formal akm_pkg.sv akm_sched_if.sv akm_xbar_cfg_if.sv akm_ctrl_if.sv akm_event_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_event_merge.sv akm_central_arbiter.sv akm_central_arbiter_formal.sv
prep -top akm_central_arbiter_formal

[files]
rtl/pkg/akm_pkg.sv
rtl/if/akm_sched_if.sv
rtl/if/akm_xbar_cfg_if.sv
rtl/if/akm_ctrl_if.sv
rtl/if/akm_event_if.sv
rtl/if/akm_reg_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
rtl/ctl/akm_event_merge.sv
rtl/cm/akm_central_arbiter.sv
dv/formal/akm_central_arbiter_formal.sv
