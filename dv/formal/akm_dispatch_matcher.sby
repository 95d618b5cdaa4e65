# The sep tasks prove that phase 1 of slot s reads pointer set s mod 2, that
# phase-2 grants and pointer writes move only the set they name, and that the
# first grant and accept of a slot follow the pointers of its set. The prog
# tasks prove that a VOQ eligible for a whole slot is not missed more than
# 2 * (Links * (Queues - 2) + 1) slots in a row when every match is granted.
[tasks]
crrd_sep crrd sep
cmsd_sep cmsd sep
crrd_prog crrd prog
cmsd_prog cmsd prog
crrd_cover crrd cover
cmsd_cover cmsd cover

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
crrd_sep: read_slang -G Scheme=0 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
crrd_prog: read_slang -G Scheme=0 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
crrd_cover: read_slang -G Scheme=0 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_sep: read_slang -G Scheme=1 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_prog: read_slang -G Scheme=1 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_cover: read_slang -G Scheme=1 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
prep -top akm_dispatch_matcher_formal

[files]
rtl/pkg/akm_pkg.sv
rtl/if/akm_match_if.sv
rtl/if/akm_ctrl_if.sv
rtl/if/akm_reg_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
rtl/im/akm_matcher_pointers.sv
rtl/im/akm_matcher_crrd_grant.sv
rtl/im/akm_matcher_cmsd_grant.sv
rtl/im/akm_dispatch_matcher.sv
dv/formal/akm_dispatch_matcher_formal.sv
