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
PNR_RESET_CYCLES = 8

# Runs whose proofs leave out the guard against new pulses on clocks. Synthesis
# merges the clock gates of asg_pwr whose enables are equal, so one latch drives
# several gated clocks, which the guard refuses although the logic is equal.
PNR_CONTROL_RULE_OFF = asg_pwr

PNR_RUN_NAMES = $(foreach r,$(PNR_RUNS),$(firstword $(subst :, ,$(r))))

# $(1) run name, $(2) field: 2 top, 3 MAX_WIDTH, 4 MAX_DISP, 5 LANES, 6 SPK_ROWS
pnr_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(PNR_RUNS))))
pnr_column = $(if $(filter MAX_WIDTH,$(1)),3,$(if $(filter MAX_DISP,$(1)),4,$(if $(filter LANES,$(1)),5,6)))
pnr_value = $(call pnr_field,$(1),$(call pnr_column,$(2)))
pnr_parameters = $(foreach p,$(SYNTH_PARAMETERS),$(if $(shell grep -lE '\<parameter +$(p)\>' rtl/$(call pnr_field,$(1),2).v 2>/dev/null),-G $(p)=$(call pnr_value,$(1),$(p))))

# EQUIVALENCE
# Two proofs in mode replace, chained: the RTL against the netlist of synthesis,
# guided by its stages, then that netlist against the routed one. The direct
# proof of the RTL against the routed netlist took 24 minutes on
# asg_cost_window, whose clock gates the tree synthesis copies, and the two
# steps four. The SRAM macros are compared at their pins. Synthesis chooses
# power-up values for registers that 8 clocks of reset do not set, so the first
# step holds rst_n low for as long; without it asg_cost had no answer.
#
# An array read whose index can pass the end gives x in the reference (SV-276),
# which is an RTL fault. Such reads are listed in eq/x_reads.txt, and the check
# fails the run while the list is not empty; the proof keeps golden_x: free.
# $(1) run name, $(2) run folder
define pnr_prove
	@rm -rf $(2)/eq/*.rc $(2)/eq/method $(2)/eq/parts $(2)/eq/in/net.v $(2)/eq/in/routed.v $(2)/eq/x_reads.txt
	@date +%s > $(2)/eq/start_time
	@cp $(2)/synth/netlist.v $(2)/eq/in/net.v
	@sed -nE 's/^warning ([^ ]+): this read of ([^ ]+) can pass the end of .*/\1 \2/p' \
	   $(2)/eq/findings.txt > $(2)/eq/x_reads.txt
	@libraries="'$(SYNTH_CELL_LIB)'"; \
	for macro in $$(grep -ohE '\<RM_IHPSG13_[0-9A-Za-z_]+' $(2)/synth/netlist.v | sort -u); do \
	  libraries="$$libraries, '$(SG13G2_SRAM_DIR)/lib/$${macro}_$(SYNTH_PVT_$(SYNTH_CORNER)).lib'"; \
	done; \
	common="verilog_design1_top: '$(call pnr_field,$(1),2)'\nverilog_design2_top: '$(call pnr_field,$(1),2)'"; \
	common="$$common\nliberty_files: [$$libraries]\nmode: replace\nclock: ['clk']\nbudget_wall_s: $(EQCHECK_WALL)"; \
	$(if $(filter $(1),$(PNR_CONTROL_RULE_OFF)),common="$$common\ncontrol_rule: off";) \
	printf "input_paths:\n  - ['in/ref.v', 'in/ref.v.boxes']\n  - ['in/net.v', 'in/ref.v.boxes']\n$$common\n" > $(2)/eq/netlist.yaml; \
	printf "golden_x: free\ncoarse_cells: true\nhints: ['in/stages']\nreport_json: 'netlist.json'\n" >> $(2)/eq/netlist.yaml; \
	if grep -qE '^ *input rst_n;' $(2)/synth/netlist.v; then \
	  printf "reset: {rst_n: 0}\nreset_cycles: $(PNR_RESET_CYCLES)\n" >> $(2)/eq/netlist.yaml; \
	fi; \
	printf "input_paths:\n  - ['in/net.v']\n  - ['in/routed.v']\n$$common\nreport_json: 'layout.json'\n" > $(2)/eq/layout.yaml
	@echo $(if $(filter $(1),$(PNR_BY_PARTS)),parts,whole) > $(2)/eq/method
	@$(if $(filter $(1),$(PNR_BY_PARTS)),$(call pnr_prove_parts,$(1),$(2),$(2)/synth/netlist.v,$(2)/eq/parts,) > $(2)/eq/netlist.log 2>&1,(cd $(2)/eq && $(EQCHECK) --config netlist.yaml > netlist.log 2>&1)); echo $$? > $(2)/eq/netlist.rc
	@if [ -f $(2)/flow/results/ihp-sg13g2/$(1)/base/6_final.v ]; then \
	   cp $(2)/flow/results/ihp-sg13g2/$(1)/base/6_final.v $(2)/eq/in/routed.v; \
	   cd $(2)/eq && $(EQCHECK) --config layout.yaml > layout.log 2>&1; echo $$? > layout.rc; \
	 fi
	@echo $$(( $$(date +%s) - $$(cat $(2)/eq/start_time) )) > $(2)/eq/run_time_s
endef

# PROOF BY PARTS
# For the runs of PNR_BY_PARTS, synthesis keeps every module with the ports of
# its text and optimises nothing over its borders (-keep_modules), and the first
# step proves each module against its own RTL, with the same keys as the whole
# proof and the modules below it as black boxes on both sides, paired by
# instance (prove_parts.py). A module is held in reset only where its reset pin
# is the reset of a parent that is held, and all its other inputs are free. The
# top part gets the stages as hints. The second step takes the netlist whole.
# $(1) run name, $(2) run folder, $(3) netlist, $(4) output folder, $(5) module
# to prove alone (all if empty)
PNR_PART_JOBS ?= 2
pnr_prove_parts = $(PYTHON) tools/prove_parts.py --netlist $(3) --top $(call pnr_field,$(1),2) \
	   $(call pnr_parameters,$(1)) --out $(abspath $(4)) --hints $(2)/eq/in/stages \
	   --ref-option=-I --ref-option=rtl --ref-option=-f --ref-option=$(RTL_F) --ref-option=--ignore-assertions \
	   $(addprefix --ref-option=--lib --ref-option=,$(SYNTH_CELL_LIB) $(SYNTH_SRAM_LIBS)) \
	   $(addprefix --liberty ,$(SYNTH_CELL_LIB) $(SYNTH_SRAM_LIBS)) \
	   --reset rst_n --reset-cycles $(PNR_RESET_CYCLES) --wall $(EQCHECK_WALL) --jobs $(PNR_PART_JOBS) \
	   $(if $(filter $(1),$(PNR_CONTROL_RULE_OFF)),--control-rule-off) $(if $(5),--only $(5)) \
	   --gatesyn $(SYNTH) --eqcheck $(EQCHECK)

.PHONY: pnr pnr-unit pnr-unit-usage pnr-check-tools

PNR_FAULT_CELL = sg13g2_nand2_1
PNR_FAULT_INTO = sg13g2_nor2_1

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
	   $(if $(filter $*,$(PNR_BY_PARTS)),-keep_modules 1) \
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
	@echo $$(( $$(date +%s) - $$(cat $(PNR_OUT)/$*/start_time) )) > $(PNR_OUT)/$*/run_time_s
	$(call pnr_prove,$*,$(PNR_OUT)/$*)
	@$(PYTHON) syn/pnr/check_run.py $(PNR_OUT)/$*

# The proofs and the check alone, on a run that has been laid out
pnr-prove-%: pnr-check-tools
	@test -f $(PNR_OUT)/$*/eq/in/ref.v || { echo "layout: run $* has not been laid out"; exit 1; }
	$(call pnr_prove,$*,$(PNR_OUT)/$*)
	@$(PYTHON) syn/pnr/check_run.py $(PNR_OUT)/$*

# The first proof step on a copy of the synthesized netlist whose first
# $(PNR_FAULT_CELL) is made a $(PNR_FAULT_INTO). It passes only if the proof
# finds the two not equal, which shows that the step can fail. In a run proved
# by parts, the gate is changed in the module PNR_FAULT_PART (the top unless
# set), and only that part is proved.
pnr-fault-%: pnr-check-tools
	@test -f $(PNR_OUT)/$*/eq/netlist.yaml || { echo "layout: run $* has not been proved"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/fault && mkdir -p $(PNR_OUT)/$*/fault/in
	@cp -r $(PNR_OUT)/$*/eq/in/ref.v $(PNR_OUT)/$*/eq/in/ref.v.boxes $(PNR_OUT)/$*/eq/in/stages $(PNR_OUT)/$*/fault/in/
	@cp $(PNR_OUT)/$*/eq/netlist.yaml $(PNR_OUT)/$*/fault/
	@awk -v part='$(or $(PNR_FAULT_PART),$(call pnr_field,$*,2))' -v parts='$(filter $*,$(PNR_BY_PARTS))' \
	   '/^module /{ module = $$2; sub(/\(.*/, "", module) } \
	    !done && (parts == "" || module == part) && sub(/^  $(PNR_FAULT_CELL) /, "  $(PNR_FAULT_INTO) ") { done = 1 } \
	    { print }' $(PNR_OUT)/$*/synth/netlist.v > $(PNR_OUT)/$*/fault/in/net.v
	@! cmp -s $(PNR_OUT)/$*/synth/netlist.v $(PNR_OUT)/$*/fault/in/net.v \
	 || { echo "layout $*: no $(PNR_FAULT_CELL) in the netlist to change"; exit 1; }
	@diff $(PNR_OUT)/$*/synth/netlist.v $(PNR_OUT)/$*/fault/in/net.v > $(PNR_OUT)/$*/fault/change.diff || true
	@$(if $(filter $*,$(PNR_BY_PARTS)),$(call pnr_prove_parts,$*,$(PNR_OUT)/$*,$(PNR_OUT)/$*/fault/in/net.v,$(PNR_OUT)/$*/fault/parts,$(or $(PNR_FAULT_PART),$(call pnr_field,$*,2))) > $(PNR_OUT)/$*/fault/netlist.log 2>&1,(cd $(PNR_OUT)/$*/fault && $(EQCHECK) --config netlist.yaml > netlist.log 2>&1)); echo $$? > $(PNR_OUT)/$*/fault/netlist.rc
	@status=$$(cat $(PNR_OUT)/$*/fault/netlist.rc); \
	 if [ "$$status" = 1 ]; then echo "layout $*: the changed netlist was found not equal"; \
	 else echo "layout $*: the changed netlist gave exit $$status, not 1"; exit 1; fi
