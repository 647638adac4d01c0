../../../rtl/pkg/gob_pkg.sv
../../../rtl/common/gob_ram_tiled.sv
../../../rtl/common/gob_ram_1r1w.sv
../../models/fakeregfile_128x64.sv
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_bind_ram.sv
tb_ram_case.sv
tb_ram.sv
