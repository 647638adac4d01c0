../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_cfg_if.sv
../../../rtl/if/gob_bookctl_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_view_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/csr/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_csr_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_csr.sv
gob_csr_tb.sv
