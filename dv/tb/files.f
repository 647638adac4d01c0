+incdir+.
../model/gob_ref_model.sv
gob_tb_if.sv
gob_tb_pkg.sv
gob_rc_timer.sv
tb.sv
tb_tob.sv
tb_nofar.sv
tb_tob_nofar.sv
