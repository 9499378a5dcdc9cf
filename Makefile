# Ansbach-SGM build, check and test entry points.
include tools/tools.mk
include tools/synth.mk
include syn/power/power.mk
include tools/pnr.mk

BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(NPROC)

# name:MAX_WIDTH:MAX_DISP:LANES:SPK_ROWS
# w640 is a width that is not a power of two, where a RAM addressed by
# {row, column} fields has more words than rows x MAX_WIDTH.
CONFIGS      = default:1024:128:16:16 sweep_a:256:64:8:8 sweep_b:512:128:32:32 \
               w640:640:64:16:16 pnr:256:64:16:16 power:256:128:16:16 proof:16:8:4:4
SHELL        = bash

RTL_F     = rtl/asg.f
SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_LIBS   = -y $(SRAM_MODELS) -v $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
              -v $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
VERILATOR ?= verilator
SLANG     ?= slang

# PARALLEL RUNS
# $(call parallel_runs,PREFIX,RUNS,CONFIGS) runs the command $(PREFIX)RUN for each
# run and build, $(JOBS) at a time. Each run leaves its script, log and exit code
# in $(BUILD_DIR)/<target>/RUN.<build>. A run that fails, crashes, cannot start
# or leaves no exit code fails the target, once every run has ended.
define parallel_runs
@rm -rf $(BUILD_DIR)/$@; mkdir -p $(BUILD_DIR)/$@
@$(foreach r,$(2),$(foreach c,$(3),printf '%s\n' 'IFS=: read n w d l s <<< "$(c)"' '$($(1)$(r))' > $(BUILD_DIR)/$@/$(r).$(firstword $(subst :, ,$(c))).sh;))
@printf '%s\n' $(foreach r,$(2),$(foreach c,$(3),$(BUILD_DIR)/$@/$(r).$(firstword $(subst :, ,$(c))))) | \
  xargs -n 1 -P $(JOBS) bash -c 'start=$$(date +%s); bash $$1.sh > $$1.log 2>&1; \
  echo "$$? $$(( $$(date +%s) - start ))" > $$1.rc' run || true
@pass=0; fail=0; for r in $(2); do for c in $(3); do \
  n=$${c%%:*}; f=$(BUILD_DIR)/$@/$$r.$$n; read rc secs 2>/dev/null < $$f.rc || rc=missing; \
  if [ "$$rc" = 0 ]; then echo "PASS $$r $$n ($$secs s)"; pass=$$((pass + 1)); \
  else echo "FAIL $$r $$n (exit code $$rc, see $$f.log)"; sed -n '1,20s/^/  /p' $$f.log 2>/dev/null; \
  fail=$$((fail + 1)); fi; \
  done; done; echo "$@: $$pass passed, $$fail failed"; [ $$fail = 0 ]
endef

.PHONY: all lint lint-verilator lint-slang check-pdk test test-python test-unit test-top \
        test-long test-mutants netlist-test coverage formal elab ci clean

all: lint test elab

# LINT
# Verilator and slang read every build twice, with the behavioural RAM and with
# the PDK's SRAM models. Verilator with the SRAM models takes longest (close to a
# minute at sweep_b), so those runs are listed first and start first.
check-pdk:
	@test -n "$(PDK_ROOT)" && test -d "$(SRAM_MODELS)" || \
	  { echo "PDK_ROOT does not point at the IHP SG13G2 kit"; exit 1; }

lint lint-verilator lint-slang: check-pdk

# one command per lint run, for the build's fields in $n $w $d $l $s
LINT_RUNS           = verilator_sram verilator_ram slang_sram slang_ram
LINT_verilator_ram  = $(VERILATOR) --lint-only -Wall -Irtl +define+ASG_BEHAVIOURAL_RAM -f $(RTL_F) \
                      --top-module asg_top -GMAX_WIDTH=$$w -GMAX_DISP=$$d -GLANES=$$l -GSPK_ROWS=$$s
LINT_verilator_sram = $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) $(SRAM_LIBS) +define+FUNCTIONAL \
                      dv/lint.vlt --top-module asg_top -GMAX_WIDTH=$$w -GMAX_DISP=$$d -GLANES=$$l \
                      -GSPK_ROWS=$$s
LINT_slang_ram      = $(SLANG) -q -Werror --top asg_top -Irtl -DASG_BEHAVIOURAL_RAM -f $(RTL_F) \
                      -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l -G SPK_ROWS=$$s
LINT_slang_sram     = $(SLANG) -q -Werror --top asg_top -Irtl -f $(RTL_F) $(SRAM_LIBS) --libext .v \
                      -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l -G SPK_ROWS=$$s

lint:
	$(call parallel_runs,LINT_,$(LINT_RUNS),$(CONFIGS))

lint-verilator:
	$(call parallel_runs,LINT_,$(filter verilator_%,$(LINT_RUNS)),$(CONFIGS))

lint-slang:
	$(call parallel_runs,LINT_,$(filter slang_%,$(LINT_RUNS)),$(CONFIGS))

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

# NETLIST RUN (release gate, outside CI)
# The layout build's netlist at the slow corner runs a bit-exact job from
# unknown values with the PDK's cell and SRAM models. The testbench checks that
# every control output is known whenever reset is released.
NETLIST_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                 $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
                 $(sort $(wildcard $(SRAM_MODELS)/RM_IHPSG13_*.v))
NETLIST_TESTS  = TOP-GLS-01 TOP-GLS-02

netlist-test: check-pdk
	$(MAKE) synth MAX_WIDTH=256 MAX_DISP=64 LANES=16 NPROC=$(JOBS)
	$(PYTHON) dv/run_tests.py $(NETLIST_TESTS) -j $(JOBS) --out $(BUILD_DIR)/netlist \
	  --netlist $(BUILD_DIR)/synth/asg_top_256_64_16/netlist.v --netlist-build w256_d64_l16 \
	  $(addprefix --cells ,$(NETLIST_MODELS))

# MUTANTS (deliberate test bugs, each applied to a copy of the tree)
test-mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --out $(BUILD_DIR)/mutants

# COVERAGE (Verilator: lines, branches and the cover points of dv/tb/tb_cover.sv)
coverage:
	$(PYTHON) dv/coverage.py -j $(JOBS) --out $(BUILD_DIR)/coverage

# FORMAL PROOFS (proof build, each run with its own time-out)
# Listed longest first, as make formal last timed them, so that no long run
# starts last while the other job slots stand idle.
FORMAL_RUNS = spk_label:frame3x4 spk_label:frame4x3 spk_label:cover \
              wr_once:pass_bus wr_once:share3 sgm_rows:upleft_state1 wr_once:share11 \
              sgm_rows:upleft_state0 sgm_rows:upright_state1 sgm_rows:upright_state0 \
              sgm_rows:up_state3 sgm_rows:upleft_state2 sgm_rows:up_state0 \
              wr_once:share2 sgm_rows:cover spk_order:cover sgm_rows:up_state1 \
              wr_once:share4 wr_once:share5 sgm_rows:upleft_state3 sgm_rows:up_state2 \
              sgm_rows:upright_state2 sgm_rows:upright_state3 wr_once:share6 \
              wr_once:share10 regs_jobs:cover wr_once:share7 wr_once:share8 \
              wr_once:share9 sgm_rows:up_update sgm_bound:cover spk_order:prove \
              regs_jobs:prove sgm_rows:upleft_update wr_once:share12 wr_once:cover \
              sgm_rows:upright_update wr_once:share1 regs_count:inc5 sgm_bound:left6 \
              select_lr:prove regs_count:inc2 sgm_bound:left5 sgm_bound:left1 \
              sgm_bound:left3 sgm_rows:up_top sgm_rows:upleft_top select_lr:cover \
              sgm_rows:upright_top sgm_bound:left0 regs_count:inc1 sgm_bound:left4 \
              wr_once:share0 regs_jobs:order sgm_bound:left2 spk_walk:prove \
              ram_code:row_bank rcache_tag:prove spk_walk:cover wr_once:pass_cover \
              wr_once:pass_pack wr_once:pass_order secded:word48 \
              secded:word32 secded:word16 secded:word14 secded:word8 secded:word7
FORMAL_JOBS ?= $(NPROC)

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I RUN bash -c \
	  'h=RUN; t=$${h##*:}; h=$${h%%:*}; d=$(BUILD_DIR)/formal/$${h}_$$t; rm -f $$d.rc; \
	   sby -f dv/formal/$$h.sby -d $$d $$t > $$d.log 2>&1; echo $$? > $$d.rc'
	@pass=0; fail=0; for r in $(FORMAL_RUNS); do \
	  h=$${r%%:*}; t=$${r##*:}; d=$(BUILD_DIR)/formal/$${h}_$$t; \
	  rc=$$(cat $$d.rc 2>/dev/null || echo missing); \
	  secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$d.log | tail -n 1); \
	  if [ "$$rc" = 0 ]; then echo "PASS $$h $$t ($${secs:-?} s)"; pass=$$((pass + 1)); \
	  else echo "FAIL $$h $$t ($$(tail -n 1 $$d.log 2>/dev/null))"; fail=$$((fail + 1)); fi; \
	done; echo "formal: $$pass passed, $$fail failed"; [ $$fail = 0 ]

# CI
# The proofs are single-threaded solver runs, and the other stages leave cores
# idle in their serial parts (elaboration, the model tests, builds, the coverage
# merge, the longest lint run and test of each set), so make ci runs the proofs
# beside them. The mutants run last and alone, because their equivalence proofs
# take five minutes or more against a 15-minute limit. Each stage writes its own
# log in $(CI_DIR), printed when the stage ends, and a stage that fails, crashes
# or times out fails the run.
CI_DIR    = $(BUILD_DIR)/ci
CI_STAGES = lint elab test-python test-unit test-top coverage
CI_LAST   = test-mutants

ci:
	@rm -rf $(CI_DIR); mkdir -p $(CI_DIR)
	@stage() { echo "=== $$1 started at $$(date -u +%H:%M:%S)"; start=$$(date +%s); \
	   $(MAKE) --no-print-directory $$1 > $(CI_DIR)/$$1.log 2>&1; \
	   echo "$$? $$(( $$(date +%s) - start ))" > $(CI_DIR)/$$1.rc; }; \
	 show() { read rc secs < $(CI_DIR)/$$1.rc; \
	   echo "=== $$1 ended at $$(date -u +%H:%M:%S) after $$secs s, exit code $$rc"; \
	   cat $(CI_DIR)/$$1.log; }; \
	 stage formal & \
	 for s in $(CI_STAGES); do stage $$s; show $$s; done; \
	 wait; show formal; \
	 for s in $(CI_LAST); do stage $$s; show $$s; done; \
	 pass=0; fail=0; for s in $(CI_STAGES) formal $(CI_LAST); do \
	   read rc secs < $(CI_DIR)/$$s.rc 2>/dev/null || rc=missing; \
	   if [ "$$rc" = 0 ]; then echo "PASS $$s ($$secs s)"; pass=$$((pass + 1)); \
	   else echo "FAIL $$s (exit code $$rc, see $(CI_DIR)/$$s.log)"; fail=$$((fail + 1)); fi; \
	 done; echo "ci: $$pass passed, $$fail failed"; [ $$fail = 0 ]

# ELABORATION CHECK
ELAB_CONFIGS = default:1024:128:16:16 spk8:256:64:16:8 proof:16:8:4:4

elab:
	@set -e; for c in $(ELAB_CONFIGS); do \
	  IFS=: read n w d l s <<< "$$c"; \
	  echo "elab $$n"; \
	  $(ELAB_CMD) --top asg_top -G MAX_WIDTH=$$w -G MAX_DISP=$$d -G LANES=$$l -G SPK_ROWS=$$s \
	    -Irtl -f $(RTL_F) || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
