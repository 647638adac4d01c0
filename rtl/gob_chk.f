chk/gob_ram_1r1w_chk.sv
chk/gob_ingress_chk.sv
chk/gob_csr_chk.sv
chk/gob_snap_chk.sv
chk/gob_hazard_chk.sv
chk/gob_hazard_park_chk.sv
chk/gob_ordtab_chk.sv
chk/gob_level_chk.sv
chk/gob_side_chk.sv
chk/gob_conflate_chk.sv
chk/gob_far_chk.sv
chk/gob_far_sweep_chk.sv
chk/gob_recenter_chk.sv
chk/gob_rc_backlog_chk.sv
chk/gob_publish_chk.sv
chk/gob_bind_ram.sv
chk/gob_bind_ingress.sv
chk/gob_bind_csr.sv
chk/gob_bind_snap.sv
chk/gob_bind_hazard.sv
chk/gob_bind_ordtab.sv
chk/gob_bind_level.sv
chk/gob_bind_side.sv
chk/gob_bind_conflate.sv
chk/gob_bind_far.sv
chk/gob_bind_far_sweep.sv
chk/gob_bind_recenter.sv
chk/gob_bind_publish.sv
