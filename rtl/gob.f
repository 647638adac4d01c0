pkg/gob_pkg.sv
if/gob_evt_if.sv
if/gob_pipe_if.sv
if/gob_book_if.sv
if/gob_bookst_if.sv
if/gob_bookctl_if.sv
if/gob_ord_if.sv
if/gob_level_if.sv
if/gob_refill_if.sv
if/gob_view_if.sv
if/gob_cfg_if.sv
if/gob_stat_if.sv
if/gob_eng_if.sv
if/gob_claim_if.sv
if/gob_clear_if.sv
if/gob_far_if.sv
if/gob_fareng_if.sv
if/gob_win_if.sv
if/gob_lvleng_if.sv
if/gob_rc_if.sv
common/gob_ram_1r1w.sv
-F ingress/files.f
-F csr/files.f
-F snap/files.f
-F hazard/files.f
-F ordtab/files.f
-F level/files.f
-F side/files.f
-F far/files.f
-F recenter/files.f
-F conflate/files.f
top/gob_top.sv
