akm_cell_buffer_checker.sv
akm_central_arbiter_checker.sv
akm_credit_pair_checker.sv
akm_credit_return_checker.sv
akm_crossbar_checker.sv
akm_csr_checker.sv
akm_dispatch_matcher_checker.sv
akm_egress_port_checker.sv
akm_event_merge_checker.sv
akm_fabric_checker.sv
akm_fault_manager_checker.sv
akm_ingress_port_checker.sv
akm_link_receiver_checker.sv
akm_voq_manager_checker.sv
akm_voq_order_checker.sv
