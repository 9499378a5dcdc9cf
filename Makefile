# Ansbach-SGM build, check and test entry points.
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(NPROC)

# name:MAX_WIDTH:MAX_DISP:LANES
CONFIGS      = default:1024:128:16 sweep_a:256:64:8 sweep_b:512:128:32 \
               pnr:256:64:16 power:256:128:16 proof:16:8:4
SHELL        = bash

RTL_F     = rtl/asg.f
SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_LIBS   = -y $(SRAM_MODELS) -v $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
              -v $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all lint lint-verilator lint-slang check-pdk test test-python test-unit test-top \
        test-long test-mutants coverage formal elab clean

all: lint test elab

# LINT
lint: lint-verilator lint-slang

check-pdk:
	@test -n "$(PDK_ROOT)" && test -d "$(SRAM_MODELS)" || \
	  { echo "PDK_ROOT does not point at the IHP SG13G2 kit"; exit 1; }

lint-verilator: check-pdk
	@set -e; for c in $(CONFIGS); do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "lint verilator $$n, behavioural RAM"; \
	  $(VERILATOR) --lint-only -Wall -Irtl +define+ASG_BEHAVIOURAL_RAM -f $(RTL_F) \
	    --top-module asg_top -GMAX_WIDTH=$$w -GMAX_DISP=$$d -GLANES=$$l || exit 1; \
	  echo "lint verilator $$n, SRAM macros"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) $(SRAM_LIBS) +define+FUNCTIONAL \
	    dv/lint.vlt --top-module asg_top -GMAX_WIDTH=$$w -GMAX_DISP=$$d -GLANES=$$l || exit 1; \
	done

lint-slang: check-pdk
	@set -e; for c in $(CONFIGS); do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "lint slang $$n"; \
	  $(SLANG) -q -Werror --top asg_top -Irtl -DASG_BEHAVIOURAL_RAM -f $(RTL_F) \
	    -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l || exit 1; \
	  $(SLANG) -q -Werror --top asg_top -Irtl -f $(RTL_F) $(SRAM_LIBS) --libext .v \
	    -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l || exit 1; \
	done

# TESTS
# Unit and top-level tests run in the simulator of tools/tools.mk; the top-level
# runner can also build with Verilator (TOP_SIM=verilator), as coverage does.
TOP_SIM ?= default

test: test-python test-unit test-top test-mutants

test-python:
	$(PYTHON) -m pytest -q dv/tests/test_header.py dv/model

test-unit:
	$(PYTHON) dv/run_units.py -j $(JOBS) --out $(BUILD_DIR)/unit_logs

test-top:
	$(PYTHON) dv/run_tests.py --sim $(TOP_SIM) -j $(JOBS) --out $(BUILD_DIR)/top

test-long:
	$(PYTHON) dv/run_tests.py --long --sim $(TOP_SIM) -j $(JOBS) --out $(BUILD_DIR)/top

# MUTANTS (deliberate test bugs, each applied to a copy of the tree)
test-mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --out $(BUILD_DIR)/mutants

# COVERAGE (Verilator; not in CI until every unit runs at the top level)
coverage:
	$(PYTHON) dv/coverage.py -j $(JOBS) --out $(BUILD_DIR)/coverage

# FORMAL PROOFS (proof build; not in CI until every unit runs at the top level)
FORMAL_RUNS = sgm_bound:bmc sgm_bound:cover wr_once:bmc wr_once:cover \
              select_lr:bmc select_lr:cover regs_jobs:prove regs_jobs:bmc regs_jobs:cover

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@fail=0; for r in $(FORMAL_RUNS); do \
	  h=$${r%%:*}; t=$${r##*:}; \
	  ( sby -f dv/formal/$$h.sby -d $(BUILD_DIR)/formal/$${h}_$$t $$t > $(BUILD_DIR)/formal/$${h}_$$t.log 2>&1; \
	    echo "$$? $$h $$t" > $(BUILD_DIR)/formal/$${h}_$$t.rc ) & \
	done; wait; \
	for r in $(FORMAL_RUNS); do \
	  h=$${r%%:*}; t=$${r##*:}; read rc hh tt < $(BUILD_DIR)/formal/$${h}_$$t.rc; \
	  if [ "$$rc" = 0 ]; then echo "PASS $$h $$t"; else echo "FAIL $$h $$t"; fail=1; fi; \
	done; exit $$fail

# ELABORATION CHECK
elab:
	@set -e; for c in default:1024:128:16 proof:16:8:4; do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "elab $$n"; \
	  $(ELAB_CMD) --top asg_top -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l -Irtl -f $(RTL_F) || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
