+incdir+../tb
../../rtl/pkg/gob_pkg.sv
../models/fakeregfile_128x64.sv
../model/gob_ref_model.sv
../tb/gob_tb_if.sv
../tb/gob_tb_pkg.sv
gob_gate_tb.sv
