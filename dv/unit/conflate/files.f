../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_view_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/conflate/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_conflate_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_conflate.sv
tb_conflate.sv
