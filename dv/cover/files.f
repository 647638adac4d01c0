gob_cover_top.sv
gob_cover_excq.sv
gob_cover_dir.sv
gob_cover_conflate.sv
gob_cover_far.sv
gob_cover_bind.sv
