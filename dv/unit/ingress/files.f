../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_evt_if.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_cfg_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/ingress/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_ingress_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_ingress.sv
gob_ingress_tb.sv
