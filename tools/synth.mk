# SYNTHESIS AND TIMING
# One corner a run (SYNTH_CORNER, slow by default): standard cells first, then
# the SRAM macros, since the first Liberty file sets the units.

MAX_WIDTH ?= 1024
MAX_DISP  ?= 128
LANES     ?= 16
SPK_ROWS  ?= 16
SYNTH_SDC ?= syn/asg.sdc
# 1 names every cell by the path of its module (for power by unit); the
# netlist stays flat and goes to a folder of its own
SYNTH_CELL_PATHS ?= 0

SYNTH_UNITS = asg_regs asg_pwr asg_rd asg_wr asg_rcache asg_census asg_cost \
              asg_sgm asg_select asg_post asg_spk asg_warp
SYNTH_PARAMETERS = MAX_WIDTH MAX_DISP LANES SPK_ROWS
# A build other than SPK_ROWS 16 carries it in its name
SYNTH_BUILD      = $(MAX_WIDTH)_$(MAX_DISP)_$(LANES)$(if $(filter-out 16,$(SPK_ROWS)),_s$(SPK_ROWS))$(if $(filter-out slow,$(SYNTH_CORNER)),_$(SYNTH_CORNER))$(if $(filter 1,$(SYNTH_CELL_PATHS)),_paths)
SYNTH_OUT        = $(BUILD_DIR)/synth

SYNTH_WORDS = -sdc $(SYNTH_SDC) -f $(RTL_F) -I rtl -threads $(NPROC) \
              -lef $(SYNTH_TECH_LEF) -cell_paths $(SYNTH_CELL_PATHS) \
              $(addprefix -lib ,$(SYNTH_CELL_LIB) $(SYNTH_SRAM_LIBS)) \
              $(addprefix -dont_use ,$(SYNTH_DONT_USE))

# Parameters that the top declares, with the values of this build
synth_parameters = $(foreach p,$(SYNTH_PARAMETERS),$(if $(shell grep -lE '\<parameter +$(p)\>' rtl/$(1).v 2>/dev/null),-G $(p)=$($(p))))

# $(1) top, $(2) output folder
define synth_run
	@test -f "$(SYNTH_CELL_LIB)" -a -n "$(SYNTH_SRAM_LIBS)" \
	  || { echo "synthesis: Liberty files of corner $(SYNTH_CORNER) missing, check PDK_ROOT"; exit 1; }
	@test -f rtl/$(1).v || { echo "synthesis: no rtl/$(1).v"; exit 1; }
	@mkdir -p $(2)
	@rm -f $(2)/summary.txt
	@echo "synthesis $(1) $(SYNTH_BUILD)"
	@start=$$(date +%s); \
	if ! $(SYNTH) tools/synth.tcl -top $(1) -out $(2) $(call synth_parameters,$(1)) \
	     $(SYNTH_WORDS) > $(2)/synth.log 2>&1; then \
	  grep -E '^ERROR' $(2)/synth.log | head -n 20; \
	  echo "synthesis of $(1) failed, log in $(2)/synth.log"; exit 1; \
	fi; \
	echo "run_time_s $$(( $$(date +%s) - start ))" >> $(2)/summary.txt; \
	grep -E '^Note: \[FLOW-04[0-2]\]' $(2)/synth.log | sed 's/^Note: //' > $(2)/notes.txt; \
	cat $(2)/summary.txt
endef

.PHONY: synth synth-unit synth-units synth-unit-usage

synth:
	$(call synth_run,asg_top,$(SYNTH_OUT)/asg_top_$(SYNTH_BUILD))

synth-unit: $(if $(UNIT),synth-unit-$(UNIT),synth-unit-usage)

synth-unit-usage:
	@echo "usage: make synth-unit UNIT=<unit>, with a unit of: $(SYNTH_UNITS)"; exit 1

synth-unit-%:
	$(call synth_run,$*,$(SYNTH_OUT)/$*_$(SYNTH_BUILD))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
	@printf '%-11s %7s %6s %3s %7s %7s  %s\n' unit cells regs mac est_ns ideal_ns "worst path by the estimate; by ideal clocks"
	@for u in $(SYNTH_UNITS); do \
	  awk -v u=$$u '{v[$$1]=$$2; p[$$1]=$$2" -> "$$3} \
	    END {printf "%-11s %7s %6s %3s %7s %7s  %s; %s\n", u, v["cells"], v["registers"], v["macros"], \
	         v["setup_slack_estimate_ns"], v["setup_slack_ideal_ns"], p["estimate_path"], p["ideal_path"]}' \
	    $(SYNTH_OUT)/$${u}_$(SYNTH_BUILD)/summary.txt; \
	done
