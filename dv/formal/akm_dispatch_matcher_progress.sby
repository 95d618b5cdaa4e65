# Phase-1 progress of one watched VOQ with Modules = Ports = Links = 2. Phase 2
# grants any subset of the matches of the IM. The prove tasks show, unbounded,
# that in one parity at most ParityBound = Links * (Queues - 2) + 1 matchings
# leave the watched VOQ eligible and unmatched while granting some match, and
# that with every match granted it misses at most RunBound = 2 * ParityBound
# matchings in a row. CRRD-OG uses the CRRD matcher logic.
[tasks]
crrd_prove crrd prove
cmsd_prove cmsd prove
og_prove og prove
crrd_cover crrd cover
cmsd_cover cmsd cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
crrd: read_slang -G Scheme=0 --top akm_dispatch_matcher_progress_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_progress_formal.sv
cmsd: read_slang -G Scheme=1 --top akm_dispatch_matcher_progress_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_progress_formal.sv
og: read_slang -G Scheme=2 --top akm_dispatch_matcher_progress_formal akm_pkg.sv akm_match_if.sv akm_ctrl_if.sv akm_reg_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_matcher_pointers.sv akm_matcher_crrd_grant.sv akm_matcher_cmsd_grant.sv akm_dispatch_matcher.sv akm_dispatch_matcher_progress_formal.sv
prep -top akm_dispatch_matcher_progress_formal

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
dv/formal/akm_dispatch_matcher_progress_formal.sv
