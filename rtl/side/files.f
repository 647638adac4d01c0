gob_side_pkg.sv
gob_bm_if.sv
gob_bm_rowfind.sv
gob_bitmap.sv
gob_topn_update.sv
gob_topn_predict.sv
gob_topn_held.sv
gob_topn_fill.sv
gob_topn_carry.sv
gob_topn_view.sv
gob_topn_far.sv
gob_topn_classify.sv
gob_topn_refill.sv
gob_topn_loop.sv
gob_topn_publish.sv
gob_topn.sv
gob_side.sv
