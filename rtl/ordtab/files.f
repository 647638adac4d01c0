gob_ordtab_pkg.sv
gob_ordtab_hash.sv
gob_ordtab_stash.sv
gob_ordtab_engine.sv
gob_ordtab_sweep.sv
gob_ordtab_resolve.sv
gob_ordtab.sv
