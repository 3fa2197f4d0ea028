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
TEST_TIMEOUT ?= 600
FORMAL_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 1800
GATE_TIMEOUT ?= 7200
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

# RAM macros, one simulation model each in rtl/common/macros
RAM_MACROS := $(basename $(notdir $(wildcard rtl/common/macros/*.sv)))
MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))

SYNTH_TOP ?= gv_venc_top
SYNTH_JOBS ?= 3
PNR_CORES ?= 3
PNR_UNITS ?= gv_regs gv_rdma gv_wdma gv_issue gv_rc gv_ime gv_tq gv_dbf gv_pre gv_recq gv_seq gv_srcbuf gv_rowbuf \
  gv_fme gv_intra gv_cavlc gv_nbr gv_s3 gv_bsw gv_refwin

SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: help ci lint elab test coverage formal mutants mutants-equiv synth synth-netlist pnr pnr-unit equiv gate format format-check check-tools versions clean porch porch-model hist-model rate rate-model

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
	@echo "make synth         the whole design for ASAP7 at 1667 ps (SYNTH_TOP=unit for one unit)"
	@echo "make pnr           synthesis and layout at both corners of UNIT, or of each of PNR_UNITS"
	@echo "make equiv         the routed netlist of UNIT against its RTL"
	@echo "make gate          one top-level case on the synthesized netlist, from unknown state"
	@echo "make porch         the porch, ROI and I_PCM cases of pre-analysis in the top-level testbench"
	@echo "make porch-model   the porch figures on the encoder model at every QP (PORCH_SIZE=640x480)"
	@echo "make hist-model    the porch under rate control and the figure that stands at the door, on the model"
	@echo "make rate          the rate cases of the requirements in the top-level testbench"
	@echo "make rate-model    the rate figures on the encoder model from 64x32 to 640x480"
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

# synthesis, of the whole design or of one unit (SYNTH_TOP=gv_regs)

synth: synth-netlist
	@$(PYTHON) scripts/flow_summary.py synth $(BUILD)/synth/$(SYNTH_TOP)/synth.log

synth-netlist:
	@test -f $(BUILD)/lists/venc.f || { echo "synth: rtl/gv_venc.f not found"; exit 1; }
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)', set FLOW_HOME"; exit 1; }
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	$(SYNTH) $(SYNTH_TOP) $(BUILD)/lists/venc.f syn/gv_venc.sdc $(BUILD)/synth/$(SYNTH_TOP) \
	  $(SYNTH_JOBS) "$(DONT_USE)" $(SLOW_LIBS) $(MACRO_LIBS) > $(BUILD)/synth/$(SYNTH_TOP)/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/$(SYNTH_TOP)/synth.log; exit 1; }

# layout of one unit (UNIT=gv_regs) by the stock flow at both corners, or of
# every unit in PNR_UNITS one after another

pnr:
	@for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || exit 1; \
	done

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT"; exit 1; }
	$(MAKE) --no-print-directory synth-netlist SYNTH_TOP=$(UNIT)
	@# layout repairs the netlist, so its slack and not that of synthesis decides
	@$(PYTHON) scripts/flow_summary.py synth $(BUILD)/synth/$(UNIT)/synth.log || true
	@rm -rf $(BUILD)/pnr/$(UNIT) && mkdir -p $(BUILD)/pnr/$(UNIT)
	$(MAKE) -C $(BUILD)/pnr/$(UNIT) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/$(UNIT)/$(UNIT).v \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) > $(BUILD)/pnr/$(UNIT)/flow.log 2>&1 \
	  || { tail -n 40 $(BUILD)/pnr/$(UNIT)/flow.log; exit 1; }
	$(MAKE) -C $(BUILD)/pnr/$(UNIT) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(UNIT) SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/$(UNIT)/$(UNIT).v \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(CURDIR)/syn/corners.tcl \
	  RUN_LOG_NAME_STEM=6_corners run > $(BUILD)/pnr/$(UNIT)/corners.log 2>&1 \
	  || { tail -n 40 $(BUILD)/pnr/$(UNIT)/corners.log; exit 1; }
	@$(PYTHON) scripts/flow_summary.py layout $(BUILD)/pnr/$(UNIT) | tee $(BUILD)/pnr/$(UNIT)/summary.txt

# equivalence of a routed unit with its RTL

equiv:
	@test -n "$(UNIT)" || { echo "equiv: set UNIT"; exit 1; }
	@test -f $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v || { echo "equiv: no routed netlist of $(UNIT), run make pnr UNIT=$(UNIT)"; exit 1; }
	@rm -rf $(BUILD)/equiv/$(UNIT) && mkdir -p $(BUILD)/equiv/$(UNIT)/in
	$(EQUIV) $(UNIT) $(BUILD)/lists/venc.f $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v \
	  $(BUILD)/synth/$(UNIT)/stages $(BUILD)/equiv/$(UNIT) "$(RAM_MACROS)" $(SLOW_LIBS) $(MACRO_LIBS)

# one top-level case on the netlist of make synth, started from unknown state

GATE_SEED ?= 2
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate:
	@test -f $(BUILD)/synth/gv_venc_top/gv_venc_top.v || { echo "gate: no netlist, run make synth"; exit 1; }
	@rm -rf $(BUILD)/gate/$(GATE_SEED) && mkdir -p $(BUILD)/gate/$(GATE_SEED)
	@command=$$(echo '$(SIM_GATE)' | sed -e 's|{filelist}|dv/tb/top/gate.f|' \
	  -e 's|{netlist}|$(BUILD)/synth/gv_venc_top/gv_venc_top.v|' -e 's|{cells}|$(CELL_MODELS)|' \
	  -e 's|{top}|tb_top|' -e 's|{seed}|$(GATE_SEED)|g'); \
	echo "$$command +out_dir=$(BUILD)/gate/$(GATE_SEED)"; \
	timeout $(GATE_TIMEOUT) $$command +out_dir=$(BUILD)/gate/$(GATE_SEED) > $(BUILD)/gate/$(GATE_SEED)/sim.log 2>&1 \
	  && status=0 || status=$$?; \
	passes=$$(grep -c '^TB_RESULT: PASS$$' $(BUILD)/gate/$(GATE_SEED)/sim.log || true); \
	tail -n 5 $(BUILD)/gate/$(GATE_SEED)/sim.log; \
	if [ $$status -ne 0 ] || [ "$$passes" != 1 ]; then echo "gate: FAIL (exit $$status)"; exit 1; fi; \
	echo "gate: PASS, seed $(GATE_SEED)"

# the static porch of the requirements: top-level cases in the simulator, and the model at
# PORCH_SIZE over every QP

PORCH_SEEDS := $(shell seq 48 59)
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

# the motion-map history at 640x480: the porch and figure under rate control at the preview
# stream's target, and a figure that walks in and stands at the door, at every QP

hist-model:
	@mkdir -p $(BUILD)/model
	gcc -O2 -Idv/model -o $(BUILD)/model/gv_enc_model_main $(MODEL_SOURCES)
	sh scripts/hist_model.sh $(BUILD)/model/gv_enc_model_main $(BUILD)/hist-model $(PORCH_JOBS)

# the rate use case of the requirements: top-level cases in the simulator, and the model at
# sizes from 64x32 to 640x480

# the 640x480 case first, because it takes longest
RATE_SEEDS := 41 $(filter-out 41 44,$(shell seq 36 47)) $(shell seq 110 115)
RATE_JOBS ?= 4

rate:
	@mkdir -p $(BUILD)/rate
	@printf '%s\n' $(RATE_SEEDS) | xargs -P $(RATE_JOBS) -I SEED sh -c \
	  'mkdir -p $(BUILD)/rate/SEED; $(subst {seed},SEED,$(PORCH_RUN)) +out_dir=$(BUILD)/rate/SEED \
	   > $(BUILD)/rate/SEED/sim.log 2>&1 || true'
	@failed=0; for seed in $(RATE_SEEDS); do \
	  log=$(BUILD)/rate/$$seed/sim.log; \
	  sed -n 's/^tb_top: case \([a-z0-9_]*\),.*/seed '$$seed' \1/p' $$log; \
	  sed -n 's/^tb_top: \(rate .*\)/  \1/p' $$log; \
	  if [ "$$(grep -c '^TB_RESULT: PASS$$' $$log)" = 1 ]; then echo "  PASS"; \
	  else grep -m 5 '^ERROR' $$log | sed 's/^/  /'; echo "  FAIL (log $$log)"; failed=$$((failed + 1)); fi; \
	done; echo "rate: $(words $(RATE_SEEDS)) cases, $$failed failed"; [ $$failed -eq 0 ]

rate-model:
	@mkdir -p $(BUILD)/model
	gcc -O2 -Idv/model -o $(BUILD)/model/gv_enc_model_main $(MODEL_SOURCES)
	sh scripts/rate_model.sh $(BUILD)/model/gv_enc_model_main $(BUILD)/rate-model $(RATE_JOBS)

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
	rm -rf $(BUILD)/lists $(BUILD)/test $(BUILD)/coverage $(BUILD)/mutants $(BUILD)/formal $(BUILD)/synth $(BUILD)/pnr $(BUILD)/equiv $(BUILD)/gate
