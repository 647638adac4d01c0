-F files.f
../../../rtl/if/gob_win_if.sv
../../../rtl/if/gob_far_if.sv
../../../rtl/if/gob_lvleng_if.sv
../../../rtl/level/gob_level.sv
