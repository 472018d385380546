# =============================================================================
# Makefile : lint, elaboration, tests, mutants and the layout flow
# =============================================================================

TOP        ?= mnm_top
TOP_F      ?= rtl/mnm_top.f
CHK_F      ?= rtl/mnm_top_chk.f
BUILD      ?= build
PYTHON     ?= python3
PDK_ROOT   ?= /opt/pdk
FLOW_HOME  ?= /opt/orfs/flow
TESTS      ?=
TEST_LISTS ?=
JOBS       ?=
CN0_ARGS   ?=

export PDK_ROOT

# -----------------------------------------------------------------------------
# Lint and elaboration
# -----------------------------------------------------------------------------
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) $(wildcard rtl/lint/*.vlt)
SLANG_LINT     = slang --quiet --top $(TOP) -Wunassigned-variable -Wundriven-port -Werror \
                 -f rtl/lint/slang.f

.PHONY: all lint elab model test test-long accuracy cn0 wake-sweep thresholds coverage ci mutants formal synth pnr gl clean

all: ci

# Both the synthesized build and the simulation build with its checkers
lint: $(TOP_F) $(CHK_F)
	$(VERILATOR_LINT) -F $(TOP_F)
	$(SLANG_LINT) -F $(TOP_F)
	$(VERILATOR_LINT) -F $(CHK_F)
	$(SLANG_LINT) -F $(CHK_F)

elab: $(TOP_F)
	@mkdir -p $(BUILD)/elab
	TOP=$(TOP) FILE_LIST=$(TOP_F) BUILD_DIR=$(BUILD)/elab \
	  yosys -q -l $(BUILD)/elab/yosys.log -c rtl/lint/elab.tcl \
	  || { grep -A12 -E "error:|^ERROR|Warning:" $(BUILD)/elab/yosys.log | head -60; exit 1; }

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# The longest top-level tests need more than the default wall-clock limit
test:
	$(PYTHON) dv/run_tests.py $(addprefix --list ,$(TEST_LISTS)) $(if $(TESTS),--tests $(TESTS)) \
	  $(if $(JOBS),--jobs $(JOBS)) --timeout 1200

# The tests of make test on benches built with coverage counters, then the
# line, branch and cover-point report. The report also runs when a test
# fails, and the target then fails.
COVERAGE_DIR = build/tests/coverage

coverage:
	rm -rf $(COVERAGE_DIR)
	status=0; \
	$(PYTHON) dv/run_tests.py --coverage $(addprefix --list ,$(TEST_LISTS)) $(if $(TESTS),--tests $(TESTS)) \
	  $(if $(JOBS),--jobs $(JOBS)) --timeout 1200 --results $(COVERAGE_DIR)/results.tsv || status=1; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DIR) --results $(COVERAGE_DIR)/results.tsv || status=1; \
	exit $$status

# The cold-search budget and the acquisition-to-tracking proof, outside CI
test-long:
	$(PYTHON) dv/run_tests.py --list dv/tests/long/long.list $(if $(JOBS),--jobs $(JOBS)) --timeout 3600

# Reference model self-checks against physics and hand-worked values
model:
	$(PYTHON) dv/model/tests/run_all.py

# RTL tracking error against the floating-point loop, outside CI
accuracy:
	$(PYTHON) dv/tb/trk_path/accuracy.py $(if $(JOBS),--jobs $(JOBS))

# C/N0 estimate of the hardware loops against the sky in the model, outside CI
cn0:
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.cn0 $(if $(JOBS),--jobs $(JOBS)) $(CN0_ARGS)

# Wake periods of the duty cycle at the reset loop gains on the model, outside CI
WAKE_MS    ?= 70,100,120,150
WAKE_CN0   ?= 40,45,50
WAKE_SEEDS ?= 2

wake-sweep:
	$(PYTHON) dv/tb/top/sleep_case.py sweep --case dv/tests/cases/top_sleep_proof.txt --out $(BUILD)/wake_sweep \
	  --wake-ms $(WAKE_MS) --cn0 $(WAKE_CN0) --seeds $(WAKE_SEEDS) $(if $(JOBS),--jobs $(JOBS))

# False alarms of the reset thresholds on noise, the model's detection
# rates at the thresholds before and after, and the reacquisition job's
# COARSE, outside CI
thresholds:
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.thresholds check --bins 41 --trials 500 $(if $(JOBS),--jobs $(JOBS))
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.thresholds check --bins 5 --trials 1500 $(if $(JOBS),--jobs $(JOBS))
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.thresholds detection --snapshots 50 --pairs 0x200,0x200:0x220,0x280 \
	  $(if $(JOBS),--jobs $(JOBS))
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.thresholds reacq --select 10000 --trials 20000 $(if $(JOBS),--jobs $(JOBS))
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.thresholds reacq-detection --snapshots 200 --coarse 0x1e0,0x200 \
	  $(if $(JOBS),--jobs $(JOBS))

# Lint, elaboration and the model checks run beside the test builds, which
# leave cores idle while the largest bench compiles. The tests run once, on
# the coverage builds. The mutant rows follow them, because they reuse the
# compiler cache that the test builds fill, so they are built with the same
# counters, and they run even when a coverage goal is missed.
ci:
	status=0; \
	$(MAKE) --no-print-directory -j4 -Oline lint elab model coverage formal || status=1; \
	MNM_COVERAGE=1 $(MAKE) --no-print-directory mutants || status=1; \
	exit $$status

mutants:
	$(if $(JOBS),MUTANT_JOBS=$(JOBS)) bash dv/mutants/run.sh dv/mutants/table.tsv

# SymbiYosys proofs on reduced units, four at a time unless JOBS is given
formal:
	FORMAL_DIR=$(BUILD)/formal $(if $(JOBS),FORMAL_JOBS=$(JOBS)) bash dv/formal/run.sh dv/formal/proofs.list

# -----------------------------------------------------------------------------
# Layout flow, outside CI
# -----------------------------------------------------------------------------
FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/flow \
            MNM_ROOT=$(CURDIR) TOP=$(TOP) TOP_F=$(CURDIR)/$(TOP_F)

synth: $(TOP_F)
	$(MAKE) -C $(FLOW_HOME) $(FLOW_ARGS) synth

# The block is laid out unit by unit, each in its own flow folder. The
# correlator is laid out at the reduced lane count that syn/config.mk gives
# it. PNR_JOBS units run side by side with PNR_CORES threads each, longest
# first, and every unit runs to its end even when another fails, so that one
# run reports them all. The target fails when any unit fails.
PNR_UNITS ?= mnm_tbase mnm_trkeng mnm_acqctl mnm_snap mnm_acqcorr mnm_loop mnm_host mnm_pwr \
             mnm_loop_post mnm_fe mnm_codegen
PNR_JOBS  ?= 4
PNR_CORES ?= 2
PNR_RUNS   = $(addprefix pnr-,$(PNR_UNITS))

pnr:
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -Otarget $(PNR_RUNS)

.PHONY: $(PNR_RUNS)

# The flow's own makefile misses an order between stages under a jobserver,
# so each unit runs its stages one after another
$(PNR_RUNS): pnr-%: $(TOP_F)
	@mkdir -p $(BUILD)/pnr/$*
	$(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* \
	  MNM_ROOT=$(CURDIR) TOP=$* TOP_F=$(CURDIR)/$(TOP_F) NUM_CORES=$(PNR_CORES) \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	bash syn/pnr_check.sh $* $(CURDIR)/$(BUILD)/pnr/$*

clean:
	rm -rf $(BUILD)

# The netlist of make synth, started from X in Icarus, or another given by
# GL_NETLIST
GL_NETLIST ?= $(CURDIR)/$(BUILD)/flow/results/ihp-sg13g2/menominee/base/1_2_yosys.v

gl:
	bash dv/gl/run.sh $(GL_NETLIST) $(CURDIR)/$(BUILD)/gl

# -----------------------------------------------------------------------------
# Synthesis timing, outside CI
# -----------------------------------------------------------------------------
STA_UNITS ?= mnm_fe mnm_tbase mnm_pwr mnm_snap mnm_acqcorr mnm_acqctl mnm_trkeng mnm_codegen \
             mnm_loop mnm_loop_post mnm_host

.PHONY: sta
sta:
	@status=0; for unit in $(STA_UNITS); do \
	  BUILD=$(CURDIR)/$(BUILD)/sta FLOW_HOME=$(FLOW_HOME) bash syn/sta/run.sh $$unit || status=1; \
	done; exit $$status

# The netlist of make synth, or of another flow run given by SYNTH_RESULTS
SYNTH_RESULTS ?= $(CURDIR)/$(BUILD)/flow/results/ihp-sg13g2/menominee/base

.PHONY: synth-sta
synth-sta:
	RESULTS=$(SYNTH_RESULTS) OUT_DIR=$(CURDIR)/$(BUILD)/synth_sta TOP=$(TOP) bash syn/sta/synth_sta.sh

# -----------------------------------------------------------------------------
# Detection and false alarms on the acquisition units, outside CI
# -----------------------------------------------------------------------------
DETECT_SPACE       ?= narrow
DETECT_DIR         ?= $(BUILD)/detection$(if $(filter default,$(DETECT_SPACE)),_default)
DETECT_POINTS      ?= 40,42,44,47
DETECT_SNAPSHOTS   ?= 200
DETECT_RUNS        ?= 3
DETECT_MODEL_JOBS  ?= 1
DETECT_RTL_DIR     ?= $(BUILD)/detection_default
DETECT_MODEL_SAVE  ?= $(BUILD)/detection_model.jsonl
DETECT_BENCH        = $(DETECT_DIR)/bench/Vtb_acq_job

# The model results are computed beside the simulations
.PHONY: detection
detection:
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.detect prepare --out $(DETECT_DIR) --points $(DETECT_POINTS) \
	  --snapshots $(DETECT_SNAPSHOTS) --jobs $(DETECT_RUNS) --space $(DETECT_SPACE)
	verilator --binary --timing --assert -j 2 -O3 --x-assign fast --timescale 1ns/1ps -MAKEFLAGS OPT_FAST=-O2 \
	  -Wno-WIDTHEXPAND --top-module tb_acq_job --Mdir $(DETECT_DIR)/bench -o Vtb_acq_job \
	  -F dv/tb/acqctl/tb_acq_job.f > $(DETECT_DIR)/build.log
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.detect run --dir $(DETECT_DIR) --bench $(DETECT_BENCH) \
	  --runs $(DETECT_RUNS) --model-jobs $(DETECT_MODEL_JOBS)
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.detect score --dir $(DETECT_DIR)

# The save file lets a stopped run resume, so delete it after a model change
.PHONY: detection-model
detection-model:
	mkdir -p $(dir $(DETECT_MODEL_SAVE))
	PYTHONPATH=dv/model $(PYTHON) -m mnm_model.detect model --points $(DETECT_POINTS) \
	  --snapshots $(DETECT_SNAPSHOTS) --jobs $(or $(JOBS),3) --rtl $(DETECT_RTL_DIR) --save $(DETECT_MODEL_SAVE)
