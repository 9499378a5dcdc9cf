# LAYOUT AND EQUIVALENCE
# Each run synthesizes one unit with its inner stages, lays it out with the
# stock OpenROAD flow on laypnr and proves the routed netlist against the RTL.

include syn/pnr/runs.mk

PNR_OUT       = $(BUILD_DIR)/pnr
PNR_CONFIG    = $(abspath syn/pnr/config.mk)
PNR_CORES    ?= 3
PNR_JOBS     ?= 2
PNR_EXE       = $(shell command -v $(PNR))
EQCHECK_WALL ?= 1800

PNR_RUN_NAMES = $(foreach r,$(PNR_RUNS),$(firstword $(subst :, ,$(r))))

# $(1) run name, $(2) field: 2 top, 3 MAX_WIDTH, 4 MAX_DISP, 5 LANES
pnr_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(PNR_RUNS))))
pnr_value = $(call pnr_field,$(1),$(if $(filter MAX_WIDTH,$(2)),3,$(if $(filter MAX_DISP,$(2)),4,5)))
pnr_parameters = $(foreach p,$(SYNTH_PARAMETERS),$(if $(shell grep -lE '\<parameter +$(p)\>' rtl/$(call pnr_field,$(1),2).v 2>/dev/null),-G $(p)=$(call pnr_value,$(1),$(p))))

# $(1) run name, $(2) run folder. The SRAM macros are compared at their pins.
define pnr_job
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_field,$(1),2)'"; \
	   echo "verilog_design2_top: '$(call pnr_field,$(1),2)'"; \
	   libraries="'$(SYNTH_CELL_LIB)'"; \
	   for macro in $$(grep -ohE '\<RM_IHPSG13_[0-9A-Za-z_]+' $(2)/synth/netlist.v | sort -u); do \
	     libraries="$$libraries, '$(SG13G2_SRAM_DIR)/lib/$${macro}_$(SYNTH_PVT_$(SYNTH_CORNER)).lib'"; \
	   done; \
	   echo "liberty_files: [$$libraries]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQCHECK_WALL)"; \
	   echo "report_json: 'report.json'"; \
	 } > $(2)/eq/job.yaml
endef

.PHONY: pnr pnr-unit pnr-unit-usage pnr-check-tools

pnr-check-tools:
	@test -n "$(PNR_EXE)" || { echo "layout: $(PNR) is not installed"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "layout: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "layout: $(EQCHECK) is not installed"; exit 1; }
	@test -f "$(SYNTH_CELL_LIB)" || { echo "layout: Liberty files missing, check PDK_ROOT"; exit 1; }

pnr: pnr-check-tools
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-run-,$(PNR_RUN_NAMES)); \
	$(PYTHON) syn/pnr/check_run.py --table $(addprefix $(PNR_OUT)/,$(PNR_RUN_NAMES))

pnr-unit: $(if $(UNIT),pnr-run-$(UNIT),pnr-unit-usage)

pnr-unit-usage:
	@echo "usage: make pnr-unit UNIT=<run>, with a run of: $(PNR_RUN_NAMES)"; exit 1

pnr-run-%: pnr-check-tools
	@test -n "$(call pnr_field,$*,2)" || { echo "layout: no run $* in syn/pnr/runs.mk"; exit 1; }
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/synth $(PNR_OUT)/$*/eq/in
	@echo "layout $* started"
	@date +%s > $(PNR_OUT)/$*/start_time
	@$(SYNTH) tools/synth.tcl -top $(call pnr_field,$*,2) -out $(PNR_OUT)/$*/synth \
	   -stages $(PNR_OUT)/$*/eq/in/stages $(call pnr_parameters,$*) $(SYNTH_WORDS) \
	   > $(PNR_OUT)/$*/synth/synth.log 2>&1 \
	 || { echo "layout $*: synthesis failed, log in $(PNR_OUT)/$*/synth/synth.log"; exit 1; }
	@$(SYNTH) ref --top $(call pnr_field,$*,2) $(call pnr_parameters,$*) -I rtl -f $(RTL_F) \
	   --ignore-assertions $(addprefix --lib ,$(SYNTH_CELL_LIB) $(SYNTH_SRAM_LIBS)) \
	   --findings $(PNR_OUT)/$*/eq/findings.txt -o $(PNR_OUT)/$*/eq/in/ref.v \
	   > $(PNR_OUT)/$*/eq/ref.log 2>&1 \
	 || { echo "layout $*: reference failed, log in $(PNR_OUT)/$*/eq/ref.log"; exit 1; }
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL OPENROAD_EXE=$(PNR_EXE) \
	   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	   WORK_HOME=$(abspath $(PNR_OUT)/$*/flow) PNR_TOP=$(call pnr_field,$*,2) PNR_NAME=$* \
	   PNR_NETLIST=$(abspath $(PNR_OUT)/$*/synth/netlist.v) NUM_CORES=$(PNR_CORES) finish \
	   > $(PNR_OUT)/$*/flow.log 2>&1; echo $$? > $(PNR_OUT)/$*/flow.rc
	$(call pnr_job,$*,$(PNR_OUT)/$*)
	@if [ -f $(PNR_OUT)/$*/flow/results/ihp-sg13g2/$*/base/6_final.v ]; then \
	   cp $(PNR_OUT)/$*/flow/results/ihp-sg13g2/$*/base/6_final.v $(PNR_OUT)/$*/eq/in/net.v; \
	   cd $(PNR_OUT)/$*/eq && $(EQCHECK) --config job.yaml > equivalence.log 2>&1; \
	   echo $$? > equivalence.rc; \
	 fi
	@echo $$(( $$(date +%s) - $$(cat $(PNR_OUT)/$*/start_time) )) > $(PNR_OUT)/$*/run_time_s
	@$(PYTHON) syn/pnr/check_run.py $(PNR_OUT)/$*
