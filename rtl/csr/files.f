gob_csr_count.sv
gob_csr_excq.sv
gob_csr_dir.sv
gob_csr_book.sv
gob_csr.sv
