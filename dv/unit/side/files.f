../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_level_if.sv
../../../rtl/if/gob_refill_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_view_if.sv
../../../rtl/if/gob_win_if.sv
../../../rtl/if/gob_rc_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/side/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_side_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_side.sv
tb_side.sv
