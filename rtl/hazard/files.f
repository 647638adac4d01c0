gob_hazard.sv
