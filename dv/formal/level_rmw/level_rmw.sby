[tasks]
prove: default
stream: default
cover: cover_read

[options]
prove: mode prove
prove: depth 4
stream: mode prove
stream: depth 4
cover: mode cover
cover: depth 36
cover: skip 29
cover: vcd off
prove: timeout 600
stream: timeout 600
cover: timeout 3000

[engines]
prove: smtbmc yices
stream: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_win_if.sv gob_far_if.sv gob_lvleng_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level.sv gob_level_rmw_fv.sv --top gob_level_rmw_fv
cover_read: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_COVER gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_win_if.sv gob_far_if.sv gob_lvleng_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level.sv gob_level_rmw_fv.sv --top gob_level_rmw_fv
stream: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_STREAM gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_win_if.sv gob_far_if.sv gob_lvleng_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level.sv gob_level_rmw_fv.sv --top gob_level_rmw_fv
prep -top gob_level_rmw_fv
cover_read: memory_map
cover_read: opt -fast

[files]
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
../../../rtl/hazard/gob_hazard_issue.sv
../../../rtl/hazard/gob_hazard_park.sv
../../../rtl/hazard/gob_hazard.sv
../../../rtl/level/gob_level.sv
gob_level_rmw_fv.sv
