rtl/pkg/akm_pkg.sv
rtl/common/akm_crc32_pkg.sv
rtl/if/akm_link_if.sv
rtl/if/akm_notice_if.sv
rtl/if/akm_buf_wr_if.sv
rtl/if/akm_credit_event_if.sv
rtl/if/akm_event_if.sv
rtl/common/akm_slot_timer.sv
rtl/om/akm_link_receiver.sv
dv/unit/link_receiver/tb_link_receiver.sv
