../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_level_if.sv
../../../rtl/if/gob_refill_if.sv
../../../rtl/if/gob_win_if.sv
../../../rtl/if/gob_far_if.sv
../../../rtl/if/gob_fareng_if.sv
../../../rtl/if/gob_lvleng_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/far/files.f
../../../rtl/level/gob_level.sv
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_far_chk.sv
../../../rtl/chk/gob_level_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_far.sv
../../../rtl/chk/gob_bind_level.sv
tb_far_level.sv
