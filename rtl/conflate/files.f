gob_conflate_fifo.sv
gob_conflate_beatq.sv
gob_conflate.sv
