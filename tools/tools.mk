# Synthesis, simulation, layout and equivalence tools of the team, with their options.
# Everything outside tools/ refers to these variables only.

SYNTH    ?= gatesyn
SIM      ?= poppy
export SIM
PNR      ?= laypnr
EQCHECK  ?= eqcheck

NPROC    ?= $(shell nproc)

# ELABORATION CHECK
# Refuses latches (the clock gate is kept as a black box), combinational loops,
# undriven and multiply driven nets. The SRAM macros are declared by the PDK's
# own models, read as trusted files and kept as black boxes.
SG13G2_SRAM_MODELS = $(sort $(wildcard $(SG13G2_SRAM_DIR)/verilog/RM_IHPSG13_*_c?_bm_bist.v))
SG13G2_SRAM_CORES  = $(SG13G2_SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                     $(SG13G2_SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
ELAB_CMD  = $(if $(SG13G2_SRAM_MODELS),,$(error no SRAM models under $(SG13G2_SRAM_DIR), check PDK_ROOT)) \
            $(SYNTH) lint --rules chip --no-latches --blackbox asg_clock_gate \
            --ignore-assertions \
            $(addprefix --ours ,$(SG13G2_SRAM_CORES) $(SG13G2_SRAM_MODELS)) \
            $(addprefix --blackbox ,$(basename $(notdir $(SG13G2_SRAM_MODELS))))

# SIMULATION
# tools/simulate.py turns the runners' neutral options into the simulator's.

# SYNTHESIS
SG13G2_LIB_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
SG13G2_LEF_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef
SG13G2_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SYNTH_CORNER   ?= slow
SYNTH_PVT_slow  = slow_1p08V_125C
SYNTH_PVT_typ   = typ_1p20V_25C
SYNTH_CELL_LIB  = $(SG13G2_LIB_DIR)/sg13g2_stdcell_$(SYNTH_PVT_$(SYNTH_CORNER)).lib
SYNTH_TECH_LEF  = $(SG13G2_LEF_DIR)/sg13g2_tech.lef
SYNTH_SRAM_LIBS = $(sort $(wildcard $(SG13G2_SRAM_DIR)/lib/RM_IHPSG13_*_bm_bist_$(SYNTH_PVT_$(SYNTH_CORNER)).lib))

# Same barred cells as the layout platform, so the netlist needs no remapping.
SYNTH_DONT_USE  = sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2

# TOOL CHECK
# The tools come with the machine image; a missing one fails the run.
.PHONY: check-tools
check-tools:
	@missing=0; for tool in $(SYNTH) $(SIM) verilator verilator_coverage slang; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; missing=1; }; \
	done; exit $$missing
