../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_rc_if.sv
../../../rtl/if/gob_eng_if.sv
../../../rtl/if/gob_claim_if.sv
../../../rtl/if/gob_lvleng_if.sv
../../../rtl/if/gob_fareng_if.sv
../../../rtl/if/gob_far_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/recenter/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_bind_ram.sv
../../../rtl/chk/gob_recenter_chk.sv
../../../rtl/chk/gob_rc_backlog_chk.sv
../../../rtl/chk/gob_bind_recenter.sv
tb_recenter.sv
