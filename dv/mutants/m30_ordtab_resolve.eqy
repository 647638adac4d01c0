# Equivalence of mutant m30 in the order resolve

[gold]
read_slang @GOLD@/rtl/pkg/gob_pkg.sv @GOLD@/rtl/if/gob_pipe_if.sv @GOLD@/rtl/if/gob_book_if.sv @GOLD@/rtl/if/gob_ord_if.sv @GOLD@/rtl/ordtab/gob_ordtab_pkg.sv @GOLD@/rtl/ordtab/gob_ordtab_resolve.sv @GOLD@/dv/mutants/gob_ordtab_resolve_s6_eqy.sv --top gob_ordtab_resolve_s6_eqy
prep -top gob_ordtab_resolve_s6_eqy
memory

[gate]
read_slang @GATE@/rtl/pkg/gob_pkg.sv @GATE@/rtl/if/gob_pipe_if.sv @GATE@/rtl/if/gob_book_if.sv @GATE@/rtl/if/gob_ord_if.sv @GATE@/rtl/ordtab/gob_ordtab_pkg.sv @GATE@/rtl/ordtab/gob_ordtab_resolve.sv @GATE@/dv/mutants/gob_ordtab_resolve_s6_eqy.sv --top gob_ordtab_resolve_s6_eqy
prep -top gob_ordtab_resolve_s6_eqy
memory

# Keep the S6 register inside the partition, so the location goes round its own loop
[match gob_ordtab_resolve_s6_eqy]
gold-nomatch stage6_q*
gold-nomatch u_resolve.wr_loc

[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

[partition gob_ordtab_resolve_s6_eqy]
merge *
