[tasks]
held: default
full
cover
above
cover_above
held cover: window

[options]
held: mode bmc
held: depth 25
full: mode bmc
full: depth 23
cover: mode cover
cover: depth 30
cover: vcd off
above: mode bmc
above: depth 42
above: skip 40
cover_above: mode cover
cover_above: depth 45
held: timeout 1200
full: timeout 900
cover: timeout 1800
above: timeout 3000
cover_above: timeout 1800

[engines]
held: abc bmc3
full: abc bmc3
cover: smtbmc bitwuzla
above: smtbmc yices
cover_above: smtbmc yices

[script]
window: read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_side_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_view_if.sv gob_win_if.sv gob_rc_if.sv gob_bm_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_bm_rowfind.sv gob_bitmap.sv gob_topn_update.sv gob_topn_predict.sv gob_topn_held.sv gob_topn_fill.sv gob_topn_carry.sv gob_topn_view.sv gob_topn_far.sv gob_topn_classify.sv gob_topn_refill.sv gob_topn_loop.sv gob_topn_publish.sv gob_topn.sv gob_side.sv gob_side_view_fv.sv --top gob_side_view_fv
full: read_slang -D GOB_SIZE_FORMAL -D SIDE_VIEW_FULL gob_pkg.sv gob_side_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_view_if.sv gob_win_if.sv gob_rc_if.sv gob_bm_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_bm_rowfind.sv gob_bitmap.sv gob_topn_update.sv gob_topn_predict.sv gob_topn_held.sv gob_topn_fill.sv gob_topn_carry.sv gob_topn_view.sv gob_topn_far.sv gob_topn_classify.sv gob_topn_refill.sv gob_topn_loop.sv gob_topn_publish.sv gob_topn.sv gob_side.sv gob_side_view_fv.sv --top gob_side_view_fv
above: read_slang -D GOB_SIZE_FORMAL -D SIDE_VIEW_FULL -D SIDE_VIEW_ABOVE gob_pkg.sv gob_side_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_view_if.sv gob_win_if.sv gob_rc_if.sv gob_bm_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_bm_rowfind.sv gob_bitmap.sv gob_topn_update.sv gob_topn_predict.sv gob_topn_held.sv gob_topn_fill.sv gob_topn_carry.sv gob_topn_view.sv gob_topn_far.sv gob_topn_classify.sv gob_topn_refill.sv gob_topn_loop.sv gob_topn_publish.sv gob_topn.sv gob_side.sv gob_side_view_fv.sv --top gob_side_view_fv
cover_above: read_slang -D GOB_SIZE_FORMAL -D SIDE_VIEW_ABOVE gob_pkg.sv gob_side_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_view_if.sv gob_win_if.sv gob_rc_if.sv gob_bm_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_bm_rowfind.sv gob_bitmap.sv gob_topn_update.sv gob_topn_predict.sv gob_topn_held.sv gob_topn_fill.sv gob_topn_carry.sv gob_topn_view.sv gob_topn_far.sv gob_topn_classify.sv gob_topn_refill.sv gob_topn_loop.sv gob_topn_publish.sv gob_topn.sv gob_side.sv gob_side_view_fv.sv --top gob_side_view_fv
prep -top gob_side_view_fv
memory_map
opt -fast
setundef -zero -init
opt -full

[files]
../../../rtl/pkg/gob_pkg.sv
../../../rtl/side/gob_side_pkg.sv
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
../../../rtl/if/gob_view_if.sv
../../../rtl/if/gob_win_if.sv
../../../rtl/if/gob_rc_if.sv
../../../rtl/side/gob_bm_if.sv
../../../rtl/common/gob_ram_1r1w.sv
../../../rtl/hazard/gob_hazard_issue.sv
../../../rtl/hazard/gob_hazard_park.sv
../../../rtl/hazard/gob_hazard.sv
../../../rtl/side/gob_bm_rowfind.sv
../../../rtl/side/gob_bitmap.sv
../../../rtl/side/gob_topn_update.sv
../../../rtl/side/gob_topn_predict.sv
../../../rtl/side/gob_topn_held.sv
../../../rtl/side/gob_topn_fill.sv
../../../rtl/side/gob_topn_carry.sv
../../../rtl/side/gob_topn_view.sv
../../../rtl/side/gob_topn_far.sv
../../../rtl/side/gob_topn_classify.sv
../../../rtl/side/gob_topn_refill.sv
../../../rtl/side/gob_topn_loop.sv
../../../rtl/side/gob_topn_publish.sv
../../../rtl/side/gob_topn.sv
../../../rtl/side/gob_side.sv
gob_side_view_fv.sv
