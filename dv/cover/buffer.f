akm_secded_cover.sv
akm_buffer_cover_bind.sv
