# Synthesis, simulation, layout and equivalence tools of the team, with their options.
# Everything outside tools/ refers to these variables only.

SYNTH    ?= gatesyn
SIM      ?= poppy
PNR      ?= laypnr
EQCHECK  ?= eqcheck

NPROC    ?= $(shell nproc)

# ELABORATION CHECK
# Refuses latches (the clock gate is kept as a black box), combinational loops,
# undriven and multiply driven nets.
ELAB_CMD  = $(SYNTH) lint --rules chip --no-latches --blackbox asg_clock_gate \
            --ignore-assertions

# SIMULATION
# Compiles and runs in one call; exits 1 on $$error or a failed assertion.
SIM_CMD   = $(SIM) sim --timescale 1ns/1ps
SIM_SEED  = --seed
SIM_RANDOM_INIT = -initreg random:

# SYNTHESIS
SG13G2_LIB_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
SG13G2_LEF_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef
SG13G2_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SYNTH_SLOW_LIB  = $(SG13G2_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_TECH_LEF  = $(SG13G2_LEF_DIR)/sg13g2_tech.lef
SYNTH_FLAGS     = --threads $(NPROC) --same-polarity --lef $(SYNTH_TECH_LEF)
