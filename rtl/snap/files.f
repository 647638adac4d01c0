gob_snap.sv
