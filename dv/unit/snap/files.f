../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_bookctl_if.sv
../../../rtl/if/gob_clear_if.sv
../../../rtl/if/gob_eng_if.sv
-F ../../../rtl/snap/files.f
../../../rtl/chk/gob_snap_chk.sv
../../../rtl/chk/gob_bind_snap.sv
gob_snap_tb.sv
