../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_evt_if.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_ord_if.sv
../../../rtl/if/gob_level_if.sv
../../../rtl/if/gob_refill_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/if/gob_eng_if.sv
../../../rtl/if/gob_claim_if.sv
../../../rtl/if/gob_clear_if.sv
../../../rtl/if/gob_win_if.sv
../../../rtl/if/gob_far_if.sv
../../../rtl/if/gob_lvleng_if.sv
../../../rtl/common/gob_ram_1r1w.sv
-F ../../../rtl/hazard/files.f
-F ../../../rtl/level/files.f
../../../rtl/chk/gob_ram_1r1w_chk.sv
../../../rtl/chk/gob_hazard_chk.sv
../../../rtl/chk/gob_hazard_park_chk.sv
../../../rtl/chk/gob_level_chk.sv
../../../rtl/chk/gob_bind_hazard.sv
../../../rtl/chk/gob_bind_level.sv
../../../rtl/chk/gob_bind_ram.sv
gob_hazard_owners.sv
gob_hazard_tb.sv
