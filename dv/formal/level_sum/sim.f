-F ../../tb/tb.f
gob_level_sum_chk.sv
gob_level_sum_bind.sv
