# The sep tasks prove, unbounded, that a pointer set changes only at the edge
# that ends phase 2 of its own matching or by a pointer write to it, that
# phase 1 of slot s reads set s mod 2 and that both sets equal a reference
# moved by the phase-2 grants. The prog tasks are bounded checks, not proofs:
# they run 288 cycles (36 slots) with phase 2 modelled as the CM output
# arbiters' round robin against free requests of the other IM, and look for a
# VOQ eligible at every phase 1 that is left undispatched by more than
# MissBound = 32 matchings in a row. Passing them does not show that any bound
# holds. The proved phase-1 bound is in akm_dispatch_matcher_progress.sby.
# CRRD-OG uses the CRRD matcher logic.
[tasks]
crrd_sep crrd sep
cmsd_sep cmsd sep
og_sep og sep
crrd_prog crrd prog
cmsd_prog cmsd prog
og_prog og prog
crrd_cover crrd cover
cmsd_cover cmsd cover
og_cover og cover
crrd_prog_cover crrd progcover
cmsd_prog_cover cmsd progcover

[options]
timeout 900
sep: mode prove
prog: mode bmc
prog: depth 288
cover: mode cover
cover: depth 40
progcover: mode cover
progcover: depth 48

[engines]
sep: abc pdr
prog: abc bmc3
cover: smtbmc yices
progcover: smtbmc yices

[script]
crrd_sep: read_slang -G Scheme=0 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_sep: read_slang -G Scheme=1 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
og_sep: read_slang -G Scheme=2 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
crrd_prog: read_slang -G Scheme=0 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_prog: read_slang -G Scheme=1 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
og_prog: read_slang -G Scheme=2 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
crrd_cover: read_slang -G Scheme=0 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_cover: read_slang -G Scheme=1 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
og_cover: read_slang -G Scheme=2 -G Progress=0 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
crrd_prog_cover: read_slang -G Scheme=0 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
cmsd_prog_cover: read_slang -G Scheme=1 -G Progress=1 --top akm_dispatch_matcher_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_formal.sv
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
