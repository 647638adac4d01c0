gob_csr_count.sv
gob_csr_excq.sv
gob_csr.sv
