gob_hazard_issue.sv
gob_hazard_park.sv
gob_hazard.sv
