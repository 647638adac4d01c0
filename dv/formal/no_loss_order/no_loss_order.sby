[tasks]
order: default
bound: default
cover

[options]
order: mode bmc
order: depth 9
bound: mode bmc
bound: depth 23
cover: mode cover
cover: depth 20
cover: vcd off
order: timeout 600
bound: timeout 600
cover: timeout 1800

[engines]
order: abc bmc3
bound: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_ORDER_ONLY gob_pkg.sv gob_book_if.sv gob_view_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_conflate_fifo.sv gob_conflate_beatq.sv gob_conflate.sv gob_no_loss_order_fv.sv --top gob_no_loss_order_fv
bound: read_slang -D GOB_SIZE_FORMAL -D GOB_FV_BOUND_ONLY -G READY_BOUND=16 gob_pkg.sv gob_book_if.sv gob_view_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_conflate_fifo.sv gob_conflate_beatq.sv gob_conflate.sv gob_no_loss_order_fv.sv --top gob_no_loss_order_fv
cover: read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_book_if.sv gob_view_if.sv gob_stat_if.sv gob_ram_1r1w.sv gob_conflate_fifo.sv gob_conflate_beatq.sv gob_conflate.sv gob_no_loss_order_fv.sv --top gob_no_loss_order_fv
prep -top gob_no_loss_order_fv

[files]
../../../rtl/pkg/gob_pkg.sv
../../../rtl/if/gob_book_if.sv
../../../rtl/if/gob_view_if.sv
../../../rtl/if/gob_stat_if.sv
../../../rtl/common/gob_ram_1r1w.sv
../../../rtl/conflate/gob_conflate_fifo.sv
../../../rtl/conflate/gob_conflate_beatq.sv
../../../rtl/conflate/gob_conflate.sv
gob_no_loss_order_fv.sv
