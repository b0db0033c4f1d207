# Cenote-NPU build and test entry points.
SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
SEED ?= 1
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
VFLAGS := -CFLAGS -I$(CURDIR)/sw/include --timing --assert -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM \
	--x-assign unique --x-initial unique -O2
PLUSARGS ?=
CASE_JOBS ?= $(JOBS)

# VERILATED MODELS
# The generated C++ is compiled by a second make that shares the job slots of
# this one, or takes -j$(JOBS) when this one runs serially. One object per
# generated file keeps each compile small and lets ccache reuse every object a
# change leaves alone.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CXX_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
sub_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# $(call verilate,top,file list,output folder[,extra flags])
define verilate
	@mkdir -p $(3)
	$(VERILATOR) --cc --exe --main $(VFLAGS) $(4) --Mdir $(3)/obj -o ../Vtb --top $(1) -f $(2) > $(3)/build.log 2>&1 || \
		(tail -40 $(3)/build.log; exit 1)
	+$(MAKE) $(sub_jobs) -C $(3)/obj -f V$(1).mk OBJCACHE=$(OBJCACHE) $(CXX_OPT) >> $(3)/build.log 2>&1 || \
		(tail -40 $(3)/build.log; exit 1)
endef

UNITS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

# shipped builds: file list and top
BUILDS := full layout_1x2 formal_2x2
full_F := rtl/cn_top.f
full_TOP := cn_top
layout_1x2_F := rtl/cn_top_1x2.f
layout_1x2_TOP := cn_top
layout_1x2_VLT := rtl/cn_reduced.vlt
formal_2x2_F := rtl/cn_top_2x2.f
formal_2x2_TOP := cn_top
formal_2x2_VLT := rtl/cn_reduced.vlt

.PHONY: all lint mutant-table ci-cases elab test unit cases model-check onnx-check modes-check fc-sweep depthwise-sweep shapes top top-ci coverage cov-top cov-cases cov-report mutants \
	mutants-ci mutants-top formal formal-sim clean FORCE

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS)) mutant-table ci-cases

# every row of the mutant table still names the line that holds its text
mutant-table:
	$(PYTHON) scripts/mutants.py check

# every case is in the CI list or the make-top-only list, and the CI list
# keeps the performance cases, the design-review rows and the instance
# mutant rows
ci-cases:
	$(PYTHON) scripts/ci_cases.py check

lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall $($*_VLT) -f $($*_F) --top-module $($*_TOP) 2>&1 | tee $(BUILD)/lint/$*.verilator.log
	slang -q --top $($*_TOP) -f $($*_F) 2>&1 | tee $(BUILD)/lint/$*.slang.log
	@! grep -qE '%(Warning|Error)|error:|warning:' $(BUILD)/lint/$*.verilator.log $(BUILD)/lint/$*.slang.log

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	syn/elab.sh $($*_F) $($*_TOP) $(BUILD)/elab/$*

# UNIT TESTBENCHES
# dv/unit/NAME/files.f lists the RTL and testbench of unit NAME, top tb_NAME
$(BUILD)/unit/%/Vtb: FORCE
	$(call verilate,tb_$*,dv/unit/$*/files.f,$(@D))

define unit_run
	@cd $(BUILD)/unit/$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(PLUSARGS) > run.log 2>&1; \
		tail -3 run.log
	@scripts/check_result.sh $(BUILD)/unit/$*/run.log
endef

unit-%: $(BUILD)/unit/%/Vtb
	$(unit_run)

# the model as it was last built, for the mutant copies
unit-run-%:
	@test -x $(BUILD)/unit/$*/Vtb || (echo "FAIL $(BUILD)/unit/$*/Vtb: not built"; exit 1)
	$(unit_run)

# make test runs every unit testbench on each seed of UNIT_SEEDS from one
# build, keeping the log of each seed
UNIT_SEEDS ?= 1 2 3

unit-seeds-%: $(BUILD)/unit/%/Vtb
	@status=0; for seed in $(UNIT_SEEDS); do \
		(cd $(BUILD)/unit/$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed $(PLUSARGS) \
			> run_seed$$seed.log 2>&1); \
		scripts/check_result.sh $(BUILD)/unit/$*/run_seed$$seed.log || status=1; \
	done; exit $$status

unit: $(addprefix unit-seeds-,$(UNITS))

# REFERENCE MODEL
$(BUILD)/cases/.done: $(wildcard dv/model/*.py dv/tests/cases/*.json)
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/gen_cases.py --out $(BUILD)/cases > $(BUILD)/cases.log 2>&1 || (tail -20 $(BUILD)/cases.log; exit 1)
	@scripts/check_result.sh $(BUILD)/cases.log
	@touch $@

cases: $(BUILD)/cases/.done

model-check: cases
	$(PYTHON) dv/model/test_model.py --cases $(BUILD)/cases > $(BUILD)/model_check.log 2>&1 || true
	@scripts/check_result.sh $(BUILD)/model_check.log

onnx-check: cases
	$(PYTHON) dv/model/check_onnx.py --cases $(BUILD)/cases > $(BUILD)/onnx_check.log 2>&1 || true
	@scripts/check_result.sh $(BUILD)/onnx_check.log

# random convolution shapes inside the specified bounds, mapped without simulation
shapes:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/sweep_shapes.py --seed $(SEED) > $(BUILD)/shapes.log 2>&1 || true
	@scripts/check_result.sh $(BUILD)/shapes.log

modes-check: cases
	$(PYTHON) dv/model/check_modes.py --cases $(BUILD)/cases > $(BUILD)/modes_check.log 2>&1 || true
	@scripts/check_result.sh $(BUILD)/modes_check.log

# random depthwise shapes within the specified bounds, mapped and never refused
depthwise-sweep:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/sweep_depthwise.py --seed $(SEED) --count 300 > $(BUILD)/depthwise_sweep.log 2>&1 || true
	@scripts/check_result.sh $(BUILD)/depthwise_sweep.log

# INSTANCE TESTS
# script-only cases live in dv/tests/cases/NAME/, layer cases are generated from dv/tests/cases/NAME.json
TB := $(BUILD)/tb/Vtb
# Every case runs. A case that fails on the current design is listed in
# dv/tests/known_issues.txt, reported with its result and does not fail the run.
TOP_CASES = $(sort $(dir $(wildcard dv/tests/cases/*/script.txt))) \
	$(addprefix $(BUILD)/cases/,$(basename $(notdir $(wildcard dv/tests/cases/*.json))))

$(TB): FORCE
	$(call verilate,tb_top,dv/tb/files.f,$(@D))

# CASES="name ..." runs only the named cases
CASES ?=
case_name = $(notdir $(patsubst %/,%,$(1)))
RUN_CASES = $(if $(CASES),$(foreach case,$(TOP_CASES),$(if $(filter $(call case_name,$(case)),$(CASES)),$(case))),$(TOP_CASES))

top: cases $(TB)
	@$(if $(CASES),test $(words $(RUN_CASES)) -eq $(words $(CASES)) || \
		(echo "FAIL CASES names a case that does not exist"; exit 1))
	CASE_JOBS=$(CASE_JOBS) scripts/run_cases.sh $(TB) $(SEED) dv/tests/known_issues.txt $(RUN_CASES)

# make test runs the cases of dv/tests/ci_cases.txt, longest first. make top
# runs them all before a release and after a change to the RTL that the
# cases of dv/tests/top_only.txt reach.
top-ci: cases $(TB)
	@cases=$$($(PYTHON) scripts/ci_cases.py paths --build $(BUILD)) || exit 1; \
		CASE_JOBS=$(CASE_JOBS) scripts/run_cases.sh $(TB) $(SEED) dv/tests/known_issues.txt $$cases

test: top-ci random unit model-check onnx-check modes-check fc-sweep depthwise-sweep shapes

# FULLY CONNECTED SHAPES
# random shapes within the specified bounds, every one of which must map
fc-sweep:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/sweep_fc.py --seed $(SEED) > $(BUILD)/fc_sweep.log 2>&1 || true
	@tail -5 $(BUILD)/fc_sweep.log
	@scripts/check_result.sh $(BUILD)/fc_sweep.log

# RANDOM LAYERS
# fresh layers for each SEED, checked by the second model and then on the instance
.PHONY: random
random: $(TB)
	@rm -rf $(BUILD)/random && mkdir -p $(BUILD)/random
	$(PYTHON) dv/model/gen_random.py --seed $(SEED) --out $(BUILD)/random > $(BUILD)/random.log 2>&1 || (tail -20 $(BUILD)/random.log; exit 1)
	$(PYTHON) dv/model/test_model.py --cases $(BUILD)/random > $(BUILD)/random_model.log 2>&1 || (tail -5 $(BUILD)/random_model.log; exit 1)
	scripts/run_cases.sh $(TB) $(SEED) dv/tests/known_issues.txt $(BUILD)/random/*/

# COVERAGE
# Line and branch coverage of the RTL over every unit testbench and every
# instance case, built apart from the normal models under $(COV), and the
# functional cover points the instance testbench counts in every case.
COV := $(BUILD)/cov
COV_FLAGS := --coverage-line
COV_MIN ?= 90
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_HOLES := dv/coverage/holes.txt

$(COV)/unit/%/Vtb: FORCE
	$(call verilate,tb_$*,dv/unit/$*/files.f,$(@D),$(COV_FLAGS))

cov-unit-%: $(COV)/unit/%/Vtb
	@cd $(COV)/unit/$* && rm -f coverage.dat && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
		+verilator+coverage+file+coverage.dat > run.log 2>&1; tail -1 run.log
	@scripts/check_result.sh $(COV)/unit/$*/run.log
	@test -s $(COV)/unit/$*/coverage.dat || (echo "FAIL $(COV)/unit/$*: no coverage data"; exit 1)

$(COV)/tb/Vtb: FORCE
	$(call verilate,tb_top,dv/tb/files.f,$(@D),$(COV_FLAGS))

cov-top: cases $(COV)/tb/Vtb
	$(cov_cases)

# The model is built once. cov-cases and cov-report rerun the cases and the
# merge on the model in place, so that a run can be split into several parts.
define cov_cases
	@rm -rf $(COV)/tb/logs
	COVERAGE=1 CASE_JOBS=$(CASE_JOBS) scripts/run_cases.sh $(COV)/tb/Vtb $(SEED) dv/tests/known_issues.txt $(TOP_CASES)
endef

cov-cases: cases
	@test -x $(COV)/tb/Vtb || (echo "FAIL $(COV)/tb/Vtb: not built"; exit 1)
	$(cov_cases)

# The instance model is built after the unit models, so that it never shares
# the machine with their compiles.
$(COV)/tb/Vtb: | $(addprefix $(COV)/unit/,$(addsuffix /Vtb,$(UNITS)))

# The report names the data of every unit and case it expects. One without
# its data fails the target, and the report still covers the data there is.
COV_CASE_LOGS = $(foreach case,$(TOP_CASES),$(COV)/tb/logs/$(notdir $(patsubst %/,%,$(case))))
COV_DATA = $(foreach unit,$(UNITS),$(COV)/unit/$(unit)/coverage.dat) $(addsuffix .dat,$(COV_CASE_LOGS))

define cov_report
	@status=0; data=""; \
	for file in $(COV_DATA); do \
		if [[ -s $$file ]]; then data="$$data $$file"; else echo "FAIL $$file: no coverage data"; status=1; fi; \
	done; \
	echo "merging $$(wc -w <<<"$$data") of $(words $(COV_DATA)) coverage files"; \
	verilator_coverage --write $(COV)/merged.dat $$data > $(COV)/merge.log 2>&1 && \
		verilator_coverage --write-info $(COV)/merged.info $(COV)/merged.dat >> $(COV)/merge.log 2>&1 || \
		{ tail -20 $(COV)/merge.log; exit 1; }; \
	$(PYTHON) scripts/coverage.py --min $(COV_MIN) --exclude $(COV_EXCLUDE) $(COV)/merged.info > $(COV)/report.txt || status=1; \
	cat $(COV)/report.txt; \
	$(PYTHON) scripts/functional_coverage.py --holes $(COV_HOLES) $(addsuffix .log,$(COV_CASE_LOGS)) \
		> $(COV)/functional.txt || status=1; \
	cat $(COV)/functional.txt; exit $$status
endef

coverage: $(addprefix cov-unit-,$(UNITS)) cov-top
	$(cov_report)

cov-report:
	$(cov_report)

# FORMAL
# bounded proofs at 2 x 2 of exactly-once in-order delivery, of the psum GLB ports and of psum chain sums, the
# unbounded proof of the abort credit hold, and the bounded properties as SVA in simulation
FORMAL_PROOFS := cn_wnoc cn_inoc cn_pnoc cn_pnoc_glb cn_chain cn_flush

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim

formal-cn_%: FORCE
	@mkdir -p $(BUILD)/formal
	sby -f dv/formal/cn_$*.sby -d $(BUILD)/formal/cn_$* > $(BUILD)/formal/cn_$*.log 2>&1; tail -1 $(BUILD)/formal/cn_$*.log
	@grep -q 'DONE (PASS' $(BUILD)/formal/cn_$*.log

formal-sim: FORCE
	@mkdir -p $(BUILD)/formal/sim
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -O2 -j $(JOBS) --Mdir $(BUILD)/formal/sim/obj -o ../Vtb \
		--top tb_noc_props -f dv/formal/tb_files.f > $(BUILD)/formal/sim/build.log 2>&1 || \
		(tail -40 $(BUILD)/formal/sim/build.log; exit 1)
	cd $(BUILD)/formal/sim && ./Vtb +layers=400 +cycles=300 +seed=$(SEED) > run.log 2>&1; tail -1 run.log
	@scripts/check_result.sh $(BUILD)/formal/sim/run.log

# MUTANTS
# make mutants runs every row of the table, the instance rows beside the unit
# rows, and proves again every row accepted as equivalent. mutants-top runs
# the instance rows alone.
mutants: cases
	@mkdir -p $(BUILD)
	set -o pipefail; $(PYTHON) scripts/mutants.py run --all --build $(BUILD) --jobs $(JOBS) | tee $(BUILD)/mutants.log
	@scripts/check_result.sh $(BUILD)/mutants.log

# CI runs the rows whose unit RTL or test changed since the last full run
# named in dv/mutants/full_run.txt, and a fixed sample
mutants-ci: cases
	@mkdir -p $(BUILD)
	set -o pipefail; $(PYTHON) scripts/mutants.py run --all --changed --build $(BUILD) --jobs $(JOBS) | \
		tee $(BUILD)/mutants_ci.log
	@scripts/check_result.sh $(BUILD)/mutants_ci.log

mutants-top: cases
	@mkdir -p $(BUILD)
	set -o pipefail; $(PYTHON) scripts/mutants.py run --instance --build $(BUILD) --jobs $(JOBS) | tee $(BUILD)/mutants_top.log
	@scripts/check_result.sh $(BUILD)/mutants_top.log

.PRECIOUS: $(BUILD)/unit/%/Vtb $(COV)/unit/%/Vtb

FORCE:

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT
include syn/flow.mk
