gob_ingress_access.sv
gob_ingress.sv
