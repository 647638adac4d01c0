../../../rtl/pkg/gob_pkg.sv
../../../rtl/common/gob_ram_tiled.sv
../../../rtl/common/gob_ram_1r1w.sv
../../models/fakeregfile_128x64.sv
gob_ram_tiled_tb.sv
