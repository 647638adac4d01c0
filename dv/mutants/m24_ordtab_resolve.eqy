# Equivalence of mutant m24 in the order resolve

[gold]
read_slang @GOLD@/rtl/pkg/gob_pkg.sv @GOLD@/rtl/if/gob_pipe_if.sv @GOLD@/rtl/if/gob_book_if.sv @GOLD@/rtl/if/gob_ord_if.sv @GOLD@/rtl/ordtab/gob_ordtab_pkg.sv @GOLD@/rtl/ordtab/gob_ordtab_resolve.sv @GOLD@/dv/mutants/gob_ordtab_resolve_eqy.sv --top gob_ordtab_resolve_eqy
prep -top gob_ordtab_resolve_eqy
memory

[gate]
read_slang @GATE@/rtl/pkg/gob_pkg.sv @GATE@/rtl/if/gob_pipe_if.sv @GATE@/rtl/if/gob_book_if.sv @GATE@/rtl/if/gob_ord_if.sv @GATE@/rtl/ordtab/gob_ordtab_pkg.sv @GATE@/rtl/ordtab/gob_ordtab_resolve.sv @GATE@/dv/mutants/gob_ordtab_resolve_eqy.sv --top gob_ordtab_resolve_eqy
prep -top gob_ordtab_resolve_eqy
memory

# Keep the changed rows and the registers that gate every read of them inside one partition
[match gob_ordtab_resolve_eqy]
gold-nomatch u_resolve.rows_q*
gold-nomatch u_resolve.free_q
gold-nomatch u_resolve.victim_entry_q
gold-nomatch u_resolve.touched
gold-nomatch u_resolve.claimable
gold-nomatch u_resolve.ram_free
gold-nomatch u_resolve.victim_ok
gold-nomatch u_resolve.add_loc
gold-nomatch u_resolve.wr_loc

# Prove by induction, and by PDR where induction gives no answer
[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# Prove the module as one partition, which is far faster here than thousands of bit partitions
[partition gob_ordtab_resolve_eqy]
merge *
