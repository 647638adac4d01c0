# Equivalence of mutant m01 in the far store sweeper

[gold]
read_slang @GOLD@/rtl/pkg/gob_pkg.sv @GOLD@/rtl/far/gob_far_pkg.sv @GOLD@/rtl/far/gob_far_sweep.sv --top gob_far_sweep
prep -top gob_far_sweep

[gate]
read_slang @GATE@/rtl/pkg/gob_pkg.sv @GATE@/rtl/far/gob_far_pkg.sv @GATE@/rtl/far/gob_far_sweep.sv --top gob_far_sweep
prep -top gob_far_sweep

# Keep the changed register and the row state that reads it inside one partition
# Matched, clear_q would be a free input there, and a set clear_q straight after reset would
# read the reset value of clear_dirty_q, which the design never does.
[match gob_far_sweep]
gold-nomatch clear_dirty_q
gold-nomatch clear_q
gold-nomatch again
gold-nomatch finish
gold-nomatch stall

# Settle the plain partitions by induction, and the ones with the changed register by PDR
[strategy induction]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
