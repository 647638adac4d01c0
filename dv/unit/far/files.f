../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_far_if.sv
../../../rtl/if/gob_fareng_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/far/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_far_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_bind_far.sv
far_ref_pkg.sv
tb_far.sv
