[tasks]
prove: default
order: default bmc
order_ci: bmc
cover
cover_release

[options]
prove: mode prove
prove: depth 2
order: mode bmc
order: depth 20
order_ci: mode bmc
order_ci: depth 18
cover: mode cover
cover: depth 24
cover: vcd off
cover_release: mode cover
cover_release: depth 40
cover_release: vcd off
order: timeout 3600
order_ci: timeout 1800
cover: timeout 900
prove: timeout 1800
cover_release: timeout 2400

[engines]
prove: smtbmc boolector
order: abc bmc3
order_ci: abc bmc3
cover: smtbmc yices
cover_release: smtbmc yices

[script]
bmc: read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_evt_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_park_order_fv.sv --top gob_park_order_fv
prove: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_PROVE gob_pkg.sv gob_evt_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_park_order_fv.sv --top gob_park_order_fv
cover: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_COVER gob_pkg.sv gob_evt_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_park_order_fv.sv --top gob_park_order_fv
cover_release: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_COVER -D GOB_FV_COVER_RELEASE gob_pkg.sv gob_evt_if.sv gob_eng_if.sv gob_claim_if.sv gob_clear_if.sv gob_pipe_if.sv gob_book_if.sv gob_bookst_if.sv gob_ord_if.sv gob_level_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_hazard_issue.sv gob_hazard_park.sv gob_hazard.sv gob_park_order_fv.sv --top gob_park_order_fv
prep -top gob_park_order_fv
flatten
memory_map
opt -full
setundef -zero -init
opt -full

[files]
../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_evt_if.sv
../../../rtl/if/gob_eng_if.sv
../../../rtl/if/gob_claim_if.sv
../../../rtl/if/gob_clear_if.sv
../../../rtl/if/gob_pipe_if.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_bookst_if.sv
../../../rtl/if/gob_ord_if.sv
../../../rtl/if/gob_level_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
../../../rtl/hazard/gob_hazard_issue.sv
../../../rtl/hazard/gob_hazard_park.sv
../../../rtl/hazard/gob_hazard.sv
gob_park_order_fv.sv
