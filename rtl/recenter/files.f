gob_recenter_pkg.sv
gob_rc_side_fifo.sv
gob_rc_trigq.sv
gob_rc_backlog.sv
gob_rc_inflight.sv
gob_rc_plan.sv
gob_rc_rows.sv
gob_rc_fill.sv
gob_rc_engine.sv
gob_rc_pull_queue.sv
gob_rc_pull.sv
gob_recenter.sv
