[tasks]
width1
width2
width3
width5
width8

[options]
mode prove

[engines]
smtbmc yices

[script]
width1: read_slang -G Width=1 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_formal.sv
width2: read_slang -G Width=2 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_formal.sv
width3: read_slang -G Width=3 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_formal.sv
width5: read_slang -G Width=5 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_formal.sv
width8: read_slang -G Width=8 --top akm_rr_arbiter_formal akm_rr_arbiter.sv akm_rr_arbiter_formal.sv
prep -top akm_rr_arbiter_formal

[files]
rtl/common/akm_rr_arbiter.sv
dv/formal/akm_rr_arbiter_formal.sv
