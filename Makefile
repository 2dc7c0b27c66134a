SHELL := /bin/bash
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

BUILD := build
RUN := scripts/run_check.sh
# Sub-makes of one invocation share its ID, so make mutants finds the checks
# that this invocation has already recorded.
ifndef RUN_ID
RUN_ID := $(shell date +%s.%N)-$(shell echo $$$$)
endif
export RUN_ID
export TMPDIR ?= /tmp

# The Verilator C++ builds go through ccache where it is installed. The cache
# sits in build/, so a run needs no HOME, and the mutant copies share it.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
endif

SIMARGS := +verilator+rand+reset+2 +verilator+seed+7
# A 2048-bit build fills four 2052-bit candidate vectors with one '0, which
# passes the default replication limit of 8192 bits.
VLINT := --replication-limit 16384

# Shipped configurations: name and parameters. They span W from 64 to 2,048,
# one to four cores and one to sixteen contexts.
TOP_CONFIGS := top_w64_c1_x8:-GW=64:-GNUM_CORES=1:-GNUM_CTX=8 \
	top_w64_c1_x1:-GW=64:-GNUM_CORES=1:-GNUM_CTX=1 \
	top_w64_c4_x1:-GW=64:-GNUM_CORES=4:-GNUM_CTX=1 \
	top_w256_c2_x8:-GW=256:-GNUM_CORES=2:-GNUM_CTX=8 \
	top_w512_c3_x16:-GW=512:-GNUM_CORES=3:-GNUM_CTX=16 \
	top_w1024_c2_x8:-GW=1024:-GNUM_CORES=2:-GNUM_CTX=8 \
	top_w2048_c1_x16:-GW=2048:-GNUM_CORES=1:-GNUM_CTX=16
CORE_CONFIGS := core_w8:-GW=8 core_w16:-GW=16 core_w64:-GW=64 core_w1024:-GW=1024

.PHONY: all ci lint test elab formal formal-ci formal-quick mutants nct perf faults synth pnr clean summary \
	test-model test-unit test-core test-top test-targets results-clear coverage mutant-proofs \
	test-coverage coverage-check ci-side

all: ci

# The model tests, elaboration and proofs are single-threaded, so they run
# in a lane of their own beside the simulations. The lane is not niced,
# because the proofs have wall-clock timeouts.
ci: results-clear
	@$(MAKE) --no-print-directory ci-side >$(BUILD)/ci_side.log 2>&1 & side=$$!; \
	  $(MAKE) --no-print-directory lint test-coverage coverage-check test-targets; status=$$?; \
	  wait $$side || status=1; cat $(BUILD)/ci_side.log; exit $$status
	@$(MAKE) --no-print-directory mutants summary

ci-side: test-model elab formal-quick mutant-proofs

$(BUILD):
	@mkdir -p $(BUILD)

results-clear: | $(BUILD)
	@rm -f $(BUILD)/results.txt
	@echo $(RUN_ID) >$(BUILD)/results.run

summary:
	@scripts/summary.sh

# LINT
lint: | $(BUILD)
	@for cfg in $(TOP_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' ' '); \
	  echo "lint_verilator_$$name $(VERILATOR) --lint-only -Wall $(VLINT) rtl/lint.vlt -f rtl/top.f --top-module slx_top $$params"; \
	  echo "lint_slang_$$name $(SLANG) -q -f rtl/top.f --top slx_top $$params"; \
	done >$(BUILD)/lint.cmds
	@for cfg in $(CORE_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' ' '); \
	  echo "lint_verilator_$$name $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/common.f -f rtl/core.f --top-module slx_core $$params"; \
	  echo "lint_slang_$$name $(SLANG) -q -f rtl/common.f -f rtl/core.f --top slx_core $$params"; \
	done >>$(BUILD)/lint.cmds
	@xargs -P $(JOBS) -L 1 $(RUN) <$(BUILD)/lint.cmds

# ELABORATION
elab:
	@$(RUN) elab_top_w64_c1 scripts/elab.sh slx_top rtl/top.f W=64 NUM_CORES=1
	@$(RUN) elab_top_w256_c2 scripts/elab.sh slx_top rtl/top.f W=256 NUM_CORES=2
	@$(RUN) elab_core_w8 scripts/elab.sh slx_core rtl/common.f,rtl/core.f W=8

# TESTS
test: test-model test-unit test-core test-top test-targets

test-model:
	@$(RUN) model_unit bash -c 'cd dv/model && $(PYTHON) -m unittest -q test_model'
	@$(RUN) nct_quick $(PYTHON) dv/model/nct_study.py --quick

# One line per check, because scripts/mutants.py takes a check's command from
# the dry run of make test.
CPL_UNIT_FILES := dv/unit/common/tb_util_pkg.sv dv/unit/common/tb_axi_mem.sv \
	formal/slx_fv_order_cpl_props.sv formal/slx_fv_order_cpl_bind.sv

UNIT_TESTS := unit-ring unit-cpl unit-stage unit-red-loop unit-dma unit-key unit-fifo
.PHONY: $(UNIT_TESTS)

test-unit:
	@$(MAKE) --no-print-directory -j $(JOBS) $(UNIT_TESTS)

unit-fifo:
	@$(RUN) unit_fifo scripts/unit.sh fifo
unit-ring:
	@$(RUN) unit_ring scripts/unit.sh ring formal/slx_fv_order_ring_props.sv formal/slx_fv_order_ring_bind.sv
unit-stage:
	@$(RUN) unit_stage scripts/unit.sh stage
unit-red-loop:
	@$(RUN) unit_red_loop scripts/unit.sh red_loop formal/slx_fv_red_props.sv formal/slx_fv_ctl_props.sv formal/slx_fv_red_bind.sv
unit-dma:
	@$(RUN) unit_dma scripts/unit.sh dma dv/unit/common/tb_util_pkg.sv dv/unit/common/tb_axi_mem.sv
unit-cpl:
	@$(RUN) unit_cpl scripts/unit.sh cpl $(CPL_UNIT_FILES)
unit-key:
	@$(RUN) unit_key scripts/unit.sh key formal/slx_fv_key_out_props.sv formal/slx_fv_key_out_bind.sv

test-core:
	@JOBS=$(JOBS) scripts/core_tests.sh

# Every build of dv/top/configs.list, with the check names of scripts/top_tests.sh,
# then the one-core W = 64 list again from a second random initial state.
test-top:
	@JOBS=$(JOBS) scripts/top_tests.sh
	@JOBS=$(JOBS) TOP_SEED=2 scripts/top_tests.sh c1_w64

# The fast-mode set and the sustained load of make perf, and the W = 64 upset
# campaign of make faults, each built in a folder of its own.
test-targets:
	@JOBS=$(JOBS) $(RUN) perf_fast_w1024 scripts/perf.sh --dir $(BUILD)/test_perf fast
	@JOBS=$(JOBS) $(RUN) perf_load_w1024_c2 scripts/perf.sh --dir $(BUILD)/test_perf load
	@JOBS=$(JOBS) $(RUN) faults_w64 scripts/faults.sh --dir $(BUILD)/test_faults 64

# PROOFS AND MUTANTS
FORMAL_PROOFS := shift zero algebra bezout bezout_w12 bezout_w16 termination ctl_upset ct order_cpl order_ring order_abort order_pdr key_out

formal: results-clear
	@$(RUN) formal_ring_step $(PYTHON) formal/ring_step.py
	@for proof in $(FORMAL_PROOFS); do JOBS=$(JOBS) $(RUN) formal_$$proof scripts/formal.sh $$proof; done
	@scripts/summary.sh

# Proofs that finish within three minutes on two cores, run by make ci.
FORMAL_CI_PROOFS := shift zero algebra ctl_upset order_cpl order_ring key_out

formal-ci: results-clear formal-quick summary

formal-quick:
	@$(RUN) formal_ring_step $(PYTHON) formal/ring_step.py
	@for proof in $(FORMAL_CI_PROOFS); do $(RUN) formal_$$proof scripts/formal.sh $$proof; done

# A check that this invocation has already passed on the unmutated tree
# stands as the baseline of its rows.
mutants:
	@$(RUN) mutants $(PYTHON) scripts/mutants.py run --jobs $(JOBS) --run-id $(RUN_ID)

# Every row of the mutant table with a proof is a check of its own, and
# make mutants passes such a survivor only on this run's proof.
MUTANT_PROOFS = $(shell awk -F'\t' 'NR > 1 && $$9 != "" {print $$1}' dv/mutants/mutants.tsv)

mutant-proofs: | $(BUILD)
	@printf '%s\n' $(MUTANT_PROOFS) | xargs -P $(JOBS) -I{} $(RUN) mutant_proof_{} scripts/mutant_proofs.sh {}

# COVERAGE
# make ci runs the tests once with coverage on, then checks the merged data.
test-coverage:
	@rm -rf $(BUILD)/coverage
	@COVERAGE=1 $(MAKE) --no-print-directory test-unit test-core test-top

coverage-check:
	@$(RUN) coverage scripts/coverage.sh 90

coverage: results-clear test-coverage coverage-check
	@cat $(BUILD)/logs/coverage.log
	@scripts/summary.sh

# TARGET CAMPAIGNS, outside make ci
perf:
	@scripts/perf.sh

faults:
	@status=0; for width in 64 1024; do scripts/faults.sh $$width || status=1; done; exit $$status

# slx_core at W = 1,024 did not finish flattened technology mapping in an
# hour, so its iteration and control paths are timed unit by unit. The whole
# engine at W = 1,024 is mapped with its hierarchy kept, once with the wide
# adder trees and Bezout variables as black boxes under the stock abc script,
# and once whole under the lighter one.
SYNTH_CHECKS := synth_ctl_w1024 synth_bezout_w1024 synth_red_w1024 synth_core_w128 \
	synth_top_w128_c1 synth_top_w1024_c2 synth_top_w1024_c2_fast

# make synth and make pnr fail on every failing check, known issue or not,
# and on a check of their list that recorded no result.
synth: results-clear
	@$(RUN) synth_ctl_w1024 syn/synth.sh slx_ctl rtl/common.f rtl/core.f W=1024
	@$(RUN) synth_bezout_w1024 env SYNTH_ABC=fast syn/synth.sh slx_red_bezout rtl/common.f rtl/core.f W=1024
	@$(RUN) synth_red_w1024 env SYNTH_ABC=fast SYNTH_BLACKBOX=slx_red_bezout syn/synth.sh slx_red rtl/common.f rtl/core.f W=1024
	@$(RUN) synth_core_w128 env SYNTH_BLACKBOX=slx_red_bezout syn/synth.sh slx_core rtl/common.f rtl/core.f W=128
	@$(RUN) synth_top_w128_c1 syn/synth.sh slx_top rtl/top.f W=128 NUM_CORES=1
	@$(RUN) synth_top_w1024_c2 env SYNTH_HIER=1 SYNTH_BLACKBOX="slx_red_bezout slx_csa" syn/synth.sh slx_top rtl/top.f W=1024 NUM_CORES=2
	@$(RUN) synth_top_w1024_c2_fast env SYNTH_HIER=1 SYNTH_ABC=fast syn/synth.sh slx_top rtl/top.f W=1024 NUM_CORES=2
	@scripts/summary.sh --strict $(SYNTH_CHECKS)

nct:
	@$(PYTHON) dv/model/nct_study.py

# The flow runs unit by unit, smallest first, at the sizes syn/config.mk sets,
# then the synthesized slx_top runs one job in Icarus.
PNR_UNITS := slx_key slx_dma slx_regs slx_stage slx_ring slx_cpl slx_dbg slx_ctl slx_seq slx_cpa slx_chk slx_red

pnr: results-clear
	@for unit in $(PNR_UNITS); do $(RUN) pnr_$$unit scripts/pnr.sh $$unit; done
	@$(RUN) gate_top_w128 scripts/gate.sh
	@scripts/summary.sh --strict $(addprefix pnr_,$(PNR_UNITS)) gate_top_w128

clean:
	rm -rf $(BUILD)
