-F ../../tb/tb.f
gob_side_view_chk.sv
gob_side_view_bind.sv
