-F files.f
../../../rtl/level/gob_level.sv
