gob_far_pkg.sv
gob_far_wbuf.sv
gob_far_main.sv
gob_far_eng.sv
gob_far_count.sv
gob_far_sweep.sv
gob_far.sv
