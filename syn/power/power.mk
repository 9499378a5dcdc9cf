# POWER (typical corner, outside CI)
# The power build is synthesized at the typical corner with its cells named by
# module path, the power cases run on that netlist, and report_power sums the
# activity of each. POWER_RECTIFY=1 takes the rectified cases instead, and
# POWER_SPECKLE=1 the cases with the speckle filter on.
POWER_RECTIFY ?= 0
POWER_SPECKLE ?= 0
POWER_MODE     = $(if $(filter 1,$(POWER_RECTIFY)),rectify,$(if $(filter 1,$(POWER_SPECKLE)),speckle,bypass))
POWER_JOBS    ?= 3
POWER_SYNTH    = MAX_WIDTH=256 MAX_DISP=128 LANES=16 SPK_ROWS=16 SYNTH_CORNER=typ SYNTH_CELL_PATHS=1
POWER_NETLIST  = $(BUILD_DIR)/synth/asg_top_256_128_16_typ_paths/netlist.v
POWER_LIBERTY  = $(SG13G2_LIB_DIR)/sg13g2_stdcell_$(SYNTH_PVT_typ).lib \
                 $(sort $(wildcard $(SG13G2_SRAM_DIR)/lib/RM_IHPSG13_*_bm_bist_$(SYNTH_PVT_typ).lib))
STA           ?= sta

.PHONY: power power-synth

power-synth:
	$(MAKE) synth $(POWER_SYNTH) NPROC=$(POWER_JOBS)

power: power-synth
	$(PYTHON) syn/power/power.py --netlist $(POWER_NETLIST) --sdc $(SYNTH_SDC) \
	  $(addprefix --cells ,$(NETLIST_MODELS)) $(addprefix --liberty ,$(POWER_LIBERTY)) \
	  --sta $(STA) -j $(POWER_JOBS) --out $(BUILD_DIR)/power$(if $(filter-out bypass,$(POWER_MODE)),_$(POWER_MODE)) \
	  --mode $(POWER_MODE)
