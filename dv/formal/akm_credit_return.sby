# Two IMs, one egress port and two links without resynchronization. The wrapper
# models each pair from the IM side and proves that credits held, cells on
# the way, cells in the OM and credits owed by the OM add up to 8.
[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -G Ports=1 --top akm_credit_return_formal akm_pkg.sv akm_credit_event_if.sv akm_credit_if.sv akm_ctrl_if.sv akm_slot_timer.sv akm_rr_arbiter.sv akm_credit_return.sv akm_credit_return_formal.sv
prep -top akm_credit_return_formal

[files]
rtl/pkg/akm_pkg.sv
rtl/if/akm_credit_event_if.sv
rtl/if/akm_credit_if.sv
rtl/if/akm_ctrl_if.sv
rtl/common/akm_slot_timer.sv
rtl/common/akm_rr_arbiter.sv
rtl/om/akm_credit_return.sv
dv/formal/akm_credit_return_formal.sv
