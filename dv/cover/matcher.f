akm_matcher_cover.sv
akm_matcher_cover_bind.sv
