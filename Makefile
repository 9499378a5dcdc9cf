# Ansbach-SGM build, check and test entry points.
include tools/tools.mk

BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(NPROC)

# name:MAX_WIDTH:MAX_DISP:LANES
CONFIGS      = default:1024:128:16 sweep_a:256:64:8 sweep_b:512:128:32 \
               pnr:256:64:16 power:256:128:16 proof:16:8:4
SHELL        = bash

RTL_F     = rtl/asg.f
VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all lint lint-verilator lint-slang test test-python test-unit test-top test-long elab clean

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for c in $(CONFIGS); do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "lint verilator $$n"; \
	  $(VERILATOR) --lint-only -Wall -Irtl +define+ASG_BEHAVIOURAL_RAM -f $(RTL_F) \
	    --top-module asg_top -GMAX_WIDTH=$$w -GMAX_DISP=$$d -GLANES=$$l || exit 1; \
	done

lint-slang:
	@set -e; for c in $(CONFIGS); do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "lint slang $$n"; \
	  $(SLANG) -q --top asg_top -Irtl -DASG_BEHAVIOURAL_RAM -f $(RTL_F) \
	    -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l || exit 1; \
	done

# TESTS
test: test-python test-unit test-top

test-python:
	$(PYTHON) -m pytest -q dv/tests/test_header.py dv/model

test-unit:
	$(PYTHON) dv/run_tests.py --units --sim $(SIM) -j $(JOBS) --build-dir $(BUILD_DIR)

test-top:
	$(PYTHON) dv/run_tests.py --top --sim $(SIM) -j $(JOBS) --build-dir $(BUILD_DIR)

test-long:
	$(PYTHON) dv/run_tests.py --top --tag long --sim $(SIM) -j $(JOBS) --build-dir $(BUILD_DIR)

# ELABORATION CHECK
elab:
	@set -e; for c in default:1024:128:16 proof:16:8:4; do \
	  IFS=: read n w d l <<< "$$c"; \
	  echo "elab $$n"; \
	  $(ELAB_CMD) --top asg_top -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l -Irtl -f $(RTL_F) || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
