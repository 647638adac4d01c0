../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_ord_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/ordtab/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_ordtab_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_ordtab.sv
ordtab_ref_pkg.sv
tb_ordtab.sv
