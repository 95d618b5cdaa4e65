# Every task proves, for all requests and pointers at its width, that the
# arbiter grants one-hot, exactly when there is a request, only a requester,
# with a matching index, the first request at or after the pointer, and that
# its outputs equal those of the carry-chain form it replaced.
[tasks]
width1
width2
width3
width5
width8
width64

[options]
mode prove

# At width 64 yices returns a counterexample that cannot happen: its own
# trace has the carry-chain reference grant two bits (request
# 0xC000000000000000, pointer 62). Bitwuzla, boolector and abc pdr prove the
# same task, so it runs on bitwuzla.
[engines]
~width64: smtbmc yices
width64: smtbmc bitwuzla

[script]
width1: read_slang -G Width=1 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
width2: read_slang -G Width=2 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
width3: read_slang -G Width=3 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
width5: read_slang -G Width=5 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
width8: read_slang -G Width=8 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
width64: read_slang -G Width=64 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_ripple.sv akm_rr_arbiter_formal.sv
prep -top akm_rr_arbiter_formal

[files]
rtl/common/akm_rr_arbiter.sv
dv/formal/akm_rr_arbiter_ripple.sv
dv/formal/akm_rr_arbiter_formal.sv
