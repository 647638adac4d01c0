[tasks]
order: default plain
order_ci: plain
sum: default direct
join: default joined
join_ci: joined
cover: plain
cover_collide
sum_early: early_direct
join_early: early_joined
cover_early: early_plain
start_early: early_start
sum_prefix: prefix_direct
cover_prefix: prefix_plain
sum_preload: preload preload_direct
join_preload: preload preload_joined
cover_preload: preload preload_plain

[options]
order: mode bmc
order: depth 18
order_ci: mode bmc
order_ci: depth 16
sum: mode bmc
sum: depth 14
join: mode bmc
join: depth 14
join_ci: mode bmc
join_ci: depth 12
cover: mode cover
cover: depth 16
cover: vcd off
cover_collide: mode cover
cover_collide: depth 26
cover_collide: vcd off
sum_early: mode bmc
sum_early: depth 17
join_early: mode bmc
join_early: depth 17
cover_early: mode cover
cover_early: depth 26
cover_early: vcd off
sum_prefix: mode bmc
sum_prefix: depth 21
cover_prefix: mode cover
cover_prefix: depth 26
cover_prefix: vcd off
start_early: mode bmc
start_early: depth 16
sum_preload: mode bmc
sum_preload: depth 13
join_preload: mode bmc
join_preload: depth 8
cover_preload: mode cover
cover_preload: depth 16
cover_preload: vcd off
order: timeout 3000
order_ci: timeout 1500
sum: timeout 1500
join: timeout 2700
join_ci: timeout 1500
cover: timeout 900
cover_collide: timeout 1800
sum_early: timeout 1500
join_early: timeout 1500
cover_early: timeout 1800
sum_prefix: timeout 4200
cover_prefix: timeout 1800
start_early: timeout 1800
sum_preload: timeout 3600
join_preload: timeout 1800
cover_preload: timeout 1200

[engines]
order: smtbmc bitwuzla
order_ci: smtbmc bitwuzla
sum: abc bmc3
join: abc bmc3
join_ci: abc bmc3
cover: smtbmc yices
cover_collide: smtbmc bitwuzla
sum_early: abc &get; &scorr; &put; bmc3
join_early: abc &get; &scorr; &put; bmc3
cover_early: smtbmc bitwuzla
sum_prefix: abc &get; &scorr; &put; bmc3
cover_prefix: smtbmc bitwuzla
start_early: abc &get; &scorr; &put; bmc3
sum_preload: smtbmc bitwuzla
join_preload: smtbmc bitwuzla
cover_preload: smtbmc bitwuzla

[script]
plain: read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv --top gob_level_sum_fv
direct: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_DIRECT gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv --top gob_level_sum_fv
joined: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_JOIN gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv --top gob_level_sum_fv
cover_collide: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_COLLIDE gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv --top gob_level_sum_fv
early_direct: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_DIRECT -D LEVEL_SUM_EARLY gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
prefix_direct: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_DIRECT -D LEVEL_SUM_TABLE_ONLY -D LEVEL_SUM_EARLY -D LEVEL_SUM_PREFIX gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
early_joined: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_JOIN -D LEVEL_SUM_EARLY gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
early_start: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_JOIN -D LEVEL_SUM_START -D LEVEL_SUM_EARLY gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
early_plain: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_EARLY gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
prefix_plain: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_EARLY -D LEVEL_SUM_PREFIX gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
preload_direct: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_DIRECT -D LEVEL_SUM_TABLE_ONLY -D LEVEL_SUM_EARLY -D LEVEL_SUM_PRELOAD gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
preload_joined: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_JOIN -D LEVEL_SUM_EARLY -D LEVEL_SUM_PRELOAD gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
preload_plain: read_slang -D GOB_SIZE_FORMAL -D LEVEL_SUM_EARLY -D LEVEL_SUM_PRELOAD gob_pkg.sv gob_evt_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_refill_if.sv gob_stat_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_ram_1r1w.sv gob_ordtab_pkg.sv gob_ordtab_hash.sv gob_ordtab_stash.sv gob_ordtab_engine.sv gob_ordtab_sweep.sv gob_ordtab_resolve.sv gob_ordtab.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_level_sum_fv.sv -G ID_W=8 --top gob_level_sum_fv
prep -top gob_level_sum_fv
memory_map
opt -fast
early_direct: setundef -zero -init
early_direct: opt -full
early_joined: setundef -zero -init
early_joined: opt -full
early_start: setundef -zero -init
prefix_direct: setundef -zero -init
early_start: opt -full
prefix_direct: opt -full
preload: async2sync
preload: chformal -lower
preload: sim -q -clock clk -resetn rst_n -rstlen 2 -n 5 -w
preload: setundef -zero -init
preload: setattr -unset init w:u_ordtab.g_bank*mem* w:commit_*_q w:level_q* w:watch_*_q w:order_q
preload: fminit -seq preload_step 1,0 -posedge clk
preload: opt -full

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
../../../rtl/common/gob_ram_1r1w.sv
../../../rtl/ordtab/gob_ordtab_pkg.sv
../../../rtl/ordtab/gob_ordtab_hash.sv
../../../rtl/ordtab/gob_ordtab_stash.sv
../../../rtl/ordtab/gob_ordtab_engine.sv
../../../rtl/ordtab/gob_ordtab_sweep.sv
../../../rtl/ordtab/gob_ordtab_resolve.sv
../../../rtl/ordtab/gob_ordtab.sv
../../../rtl/hazard/gob_hazard_issue.sv
../../../rtl/hazard/gob_hazard_park.sv
../../../rtl/hazard/gob_hazard.sv
gob_level_sum_fv.sv
