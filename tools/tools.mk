# Tool commands for the Makefile

# Simulator
SIM            := poppy sim
SIM_SEED_OPT   := --seed
SIM_TOP_OPT    := --top
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module gob_top

# Synthesis lint of the whole design
ELAB_CMD = gatesyn lint --rules chip --no-latches --top gob_top

export SIM SIM_SEED_OPT SIM_TOP_OPT
