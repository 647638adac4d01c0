gob_level.sv
