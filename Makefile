SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)

include tools/tools.mk

# shipped builds: the whole design and every unit not yet in it
BUILDS := $(shell $(PYTHON) scripts/builds.py --out $(BUILD)/lists)
top_of = $$(cat $(BUILD)/lists/$(1).top)
CLOCK_GATE := $(shell sed -n 's/^module \(gv_[a-z0-9_]*\(clock_gate\|clk_gate\|icg\)\)\b.*/\1/p' rtl/common/*.sv)

# lint
VERILATOR_LINT := verilator --lint-only -Wall --quiet lint/verilator.vlt
SLANG_LINT := slang -f lint/slang.f

# testbench runs
# the C++ is compiled without optimization, because the builds and not the short
# runs set the time of make test
# every Verilator build counts line, branch and cover point coverage of the RTL,
# and each run writes its own coverage file
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user \
  --build-jobs 4 --output-split 5000 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module {top} dv/coverage.vlt -f {filelist} -Mdir {dir} -o sim
VERILATOR_RUN := {dir}/sim +seed={seed} +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+{out_dir}/coverage.dat
COVERAGE_TARGET ?= 90
TEST_TIMEOUT ?= 300
FORMAL_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 1200
TEST_ARGS = --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
  --sim-run '$(SIM_RUN)' --sim-random-state '$(SIM_RANDOM_STATE)' \
  --verilator-build '$(VERILATOR_BUILD)' --verilator-run '$(VERILATOR_RUN)'

# synthesis for ASAP7 at the slow corner
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: help ci lint elab test coverage formal mutants mutants-equiv synth pnr format format-check check-tools versions clean porch porch-model

help:
	@echo "make ci            lint, test, coverage, elab, mutants and formal, stopping at the first failure"
	@echo "make lint          Verilator and slang on every shipped build"
	@echo "make test          every testbench in the simulator and Verilator"
	@echo "make test-NAME     one testbench"
	@echo "make coverage      line and branch coverage of the RTL in the last make test"
	@echo "make elab          synthesis reads every shipped build, no latch, loop or bad net"
	@echo "make mutants       the mutant rows enabled in CI"
	@echo "make mutants-equiv the equivalence proofs of surviving mutants"
	@echo "make formal        every proof under dv/formal"
	@echo "make synth         the whole design for ASAP7 at 1667 ps, reports in $(BUILD)/synth"
	@echo "make pnr           synthesis, then the layout flow at both corners, in $(BUILD)/pnr"
	@echo "make porch         the porch, ROI and I_PCM cases of pre-analysis in the top-level testbench"
	@echo "make porch-model   the porch figures on the encoder model at every QP (PORCH_SIZE=640x480)"
	@echo "make format        format the SystemVerilog in place"
	@echo "make format-check  list SystemVerilog files that need formatting"
	@echo "make check-tools   check that every tool is on PATH"
	@echo "shipped builds: $(or $(BUILDS),none)"

ci:
	$(MAKE) --no-print-directory -k lint
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory -k elab
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory formal

# lint

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
	@test -n "$(BUILDS)" || { echo "lint: no shipped build found"; exit 1; }
	@echo "lint: clean on $(BUILDS)"

lint-verilator-%:
	@echo "verilator: $* ($(call top_of,$*))"
	@$(VERILATOR_LINT) $(if $(filter venc,$*),,lint/verilator_unit.vlt) -f $(BUILD)/lists/$*.f --top-module $(call top_of,$*)

lint-slang-%:
	@echo "slang: $* ($(call top_of,$*))"
	@$(SLANG_LINT) $(if $(filter venc,$*),,-f lint/slang_unit.f) -f $(BUILD)/lists/$*.f --top $(call top_of,$*) > $(BUILD)/lists/$*.slang.log 2>&1 \
	  || { cat $(BUILD)/lists/$*.slang.log; exit 1; }

# synthesis lint

elab: $(addprefix elab-,$(BUILDS))
	@test -n "$(BUILDS)" || { echo "elab: no shipped build found"; exit 1; }
	@echo "elab: clean on $(BUILDS)"

elab-%:
	@echo "synthesis lint: $* ($(call top_of,$*))"
	@$(SYNTH_LINT) --top $(call top_of,$*) -f $(BUILD)/lists/$*.f > $(BUILD)/lists/$*.elab.log 2>&1 \
	  || { cat $(BUILD)/lists/$*.elab.log; exit 1; }

# simulation

test:
	@$(PYTHON) scripts/run_tests.py $(TEST_ARGS) --out $(BUILD)/test

test-%:
	@$(PYTHON) scripts/run_tests.py $(TEST_ARGS) --out $(BUILD)/test --only $*

# coverage of the last make test

coverage:
	@$(PYTHON) scripts/coverage.py --tests $(BUILD)/test --out $(BUILD)/coverage \
	  --waivers dv/coverage_waivers.txt --target $(COVERAGE_TARGET)

# proofs

formal:
	@shopt -s nullglob; tasks=(dv/formal/*/*.sby); \
	if [ $${#tasks[@]} -eq 0 ]; then echo "formal: no proof found"; exit 1; fi; \
	for task in "$${tasks[@]}"; do \
	  unit=$$(basename $$(dirname $$task)); name=$$(basename $$task .sby); \
	  mkdir -p $(BUILD)/formal/$$unit; \
	  ( timeout $(FORMAL_TIMEOUT) sby -f --prefix $(BUILD)/formal/$$unit/$$name $$task \
	      > $(BUILD)/formal/$$unit/$$name.log 2>&1; echo $$? > $(BUILD)/formal/$$unit/$$name.status ) & \
	done; wait; failed=0; \
	for task in "$${tasks[@]}"; do \
	  unit=$$(basename $$(dirname $$task)); name=$$(basename $$task .sby); \
	  if [ "$$(cat $(BUILD)/formal/$$unit/$$name.status)" = 0 ]; then echo "PASS $$task"; \
	  else echo "FAIL $$task (log $(BUILD)/formal/$$unit/$$name.log)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $${#tasks[@]} tasks, $$failed failed"; [ $$failed -eq 0 ]

# mutants

mutants:
	@$(PYTHON) scripts/mutant_run.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --sim-run '$(SIM_RUN)' --sim-build '$(SIM_BUILD)' --out $(BUILD)/mutants

# surviving mutants proved equivalent, outside CI because each proof takes minutes

mutants-equiv:
	@$(PYTHON) scripts/mutant_equiv.py --jobs $(JOBS) --out $(BUILD)/mutants-equiv

# synthesis

synth:
	@test -f $(BUILD)/lists/venc.f || { echo "synth: rtl/gv_venc.f not found"; exit 1; }
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)', set FLOW_HOME"; exit 1; }
	@mkdir -p $(BUILD)/synth
	$(SYNTH) $(call top_of,venc) $(BUILD)/lists/venc.f syn/gv_venc.sdc $(BUILD)/synth \
	  $(JOBS) "$(DONT_USE)" $(SLOW_LIBS) 2>&1 | tee $(BUILD)/synth/synth.log

# layout of the synthesized netlist by the stock flow, at both corners

pnr: synth
	@mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/gv_venc_top.v OPENROAD_EXE=$(ROUTER_EXE) \
	  NUM_CORES=$(JOBS) > $(BUILD)/pnr/flow.log 2>&1 || { tail -n 40 $(BUILD)/pnr/flow.log; exit 1; }
	@$(PYTHON) scripts/flow_summary.py $(BUILD)/pnr/logs/asap7/gv_venc/base

# the static porch of the requirements: top-level cases in the simulator, and the model at
# PORCH_SIZE over every QP

PORCH_SEEDS := $(shell seq 48 58)
PORCH_JOBS ?= 2
PORCH_SIZE ?= 640x480
PORCH_RUN = $(subst {filelist},dv/tb/top/tb.f,$(subst {top},tb_top,$(SIM_RUN)))
MODEL_SOURCES := dv/model/test/gv_enc_model_main.c $(wildcard dv/model/gv_enc_*.c) \
  $(addprefix dv/model/, gv_cavlc_model.c gv_tq_model.c gv_ep_model.c gv_dbf_model.c \
  gv_ime_model.c gv_fme_model.c gv_intra_ref.c gv_s3_ref.c gv_i4_ref.c)

porch:
	@mkdir -p $(BUILD)/porch
	@printf '%s\n' $(PORCH_SEEDS) | xargs -P $(PORCH_JOBS) -I SEED sh -c \
	  'mkdir -p $(BUILD)/porch/SEED; $(subst {seed},SEED,$(PORCH_RUN)) +out_dir=$(BUILD)/porch/SEED \
	   > $(BUILD)/porch/SEED/sim.log 2>&1 || true'
	@failed=0; for seed in $(PORCH_SEEDS); do \
	  log=$(BUILD)/porch/$$seed/sim.log; \
	  sed -n 's/^tb_top: case \([a-z0-9_]*\),.*/seed '$$seed' \1/p' $$log; \
	  sed -n 's/^tb_top: \(porch .*: P_Skip .*\)/  \1/p; s/^tb_top: \(ROI picture [0-9]*: .*\)/  \1/p' $$log; \
	  if [ "$$(grep -c '^TB_RESULT: PASS$$' $$log)" = 1 ]; then echo "  PASS"; \
	  else grep -m 5 '^ERROR' $$log | sed 's/^/  /'; echo "  FAIL (log $$log)"; failed=$$((failed + 1)); fi; \
	done; echo "porch: $(words $(PORCH_SEEDS)) cases, $$failed failed"; [ $$failed -eq 0 ]

porch-model:
	@mkdir -p $(BUILD)/model
	gcc -O2 -Idv/model -o $(BUILD)/model/gv_enc_model_main $(MODEL_SOURCES)
	sh scripts/porch_model.sh $(BUILD)/model/gv_enc_model_main $(BUILD)/porch-model-$(PORCH_SIZE) \
	  $(PORCH_JOBS) $(PORCH_SIZE)

# formatting

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	@changed=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; changed=1; }; \
	done; [ $$changed -eq 0 ]

# environment

check-tools:
	@missing=0; for tool in $(TOOLS_ON_PATH) verilator slang sby yosys verible-verilog-format $(PYTHON) shuf timeout; do \
	  command -v $$tool > /dev/null || { echo "missing on PATH: $$tool"; missing=1; }; \
	done; [ $$missing -eq 0 ]

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version | head -n 1; sby --version

clean:
	rm -rf $(BUILD)/lists $(BUILD)/test $(BUILD)/coverage $(BUILD)/mutants $(BUILD)/formal $(BUILD)/synth $(BUILD)/pnr
