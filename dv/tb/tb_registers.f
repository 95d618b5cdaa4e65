-F rtl/akm_fabric.f
-F dv/sram/sram_models.f
+incdir+dv/tb
+incdir+sw
dv/bind/akm_cell_buffer_checker.sv
dv/bind/akm_central_arbiter_checker.sv
dv/bind/akm_credit_pair_checker.sv
dv/bind/akm_credit_return_checker.sv
dv/bind/akm_crossbar_checker.sv
dv/bind/akm_csr_checker.sv
dv/bind/akm_dispatch_matcher_checker.sv
dv/bind/akm_egress_port_checker.sv
dv/bind/akm_event_merge_checker.sv
dv/bind/akm_fabric_checker.sv
dv/bind/akm_fault_manager_checker.sv
dv/bind/akm_ingress_port_checker.sv
dv/bind/akm_link_receiver_checker.sv
dv/bind/akm_voq_manager_checker.sv
dv/bind/akm_voq_order_checker.sv
-F dv/cover/cover.f
dv/model/akm_model_pkg.sv
dv/model/akm_schedule_checker.sv
dv/tb/akm_regs_dpi.c
dv/tb/akm_regs_pkg.sv
dv/tb/akm_cell_pkg.sv
dv/tb/akm_scoreboard.sv
dv/bfm/akm_axis_source_bfm.sv
dv/bfm/akm_axis_sink_bfm.sv
dv/bfm/akm_apb_bfm.sv
dv/tb/akm_fabric_harness.sv
dv/tb/tb_binds.sv
dv/tb/tb_registers.sv
