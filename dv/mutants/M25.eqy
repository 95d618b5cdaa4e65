# head_slot is read only while a cell waits, and the same reset empties waiting, so its reset
# value is never seen. it stays unmatched so that its partition reaches the admission outputs.
# the unchanged slot timer and counter bank stay black boxes.
[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -G Modules=2 -G Ports=2 --top akm_ingress_port gold/rtl/pkg/akm_pkg.sv gold/rtl/common/akm_crc32_pkg.sv gold/rtl/if/akm_buf_wr_if.sv gold/rtl/if/akm_admit_if.sv gold/rtl/if/akm_event_if.sv gold/rtl/if/akm_reg_if.sv gold/rtl/common/akm_slot_timer.sv gold/rtl/common/akm_port_counters.sv gold/rtl/im/akm_ingress_port.sv
blackbox akm_slot_timer* akm_port_counters*
prep -top akm_ingress_port

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports -G Modules=2 -G Ports=2 --top akm_ingress_port rtl/pkg/akm_pkg.sv rtl/common/akm_crc32_pkg.sv rtl/if/akm_buf_wr_if.sv rtl/if/akm_admit_if.sv rtl/if/akm_event_if.sv rtl/if/akm_reg_if.sv rtl/common/akm_slot_timer.sv rtl/common/akm_port_counters.sv rtl/im/akm_ingress_port.sv
blackbox akm_slot_timer* akm_port_counters*
prep -top akm_ingress_port

[match akm_ingress_port]
gold-nomatch head_slot
gate-nomatch head_slot

[strategy sat]
use sat
depth 4
