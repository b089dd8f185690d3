# Tundra-CE build, test and implementation targets (run from the repository root)

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-print-directory

PYTHON ?= python3
JOBS ?= 2
BUILD_DIR := build
MODEL_ENV := PYTHONPATH=dv/model

# Shipped builds and their top-level parameters
BUILDS := default no_excision one_bank
PARAMS_default :=
PARAMS_no_excision := EXCISION_EN=0
PARAMS_one_bank := NUM_BANKS=1

# Units whose mutants run in CI
MUTANT_UNITS := xform tapdet csr mem seq ingest out refill
MUTANT_TABLE := dv/mutants.tsv
MUTANT_COUNT := 30
MUTANT_SEED := 1
MUTANT_LINES := dv/mutant_lines.txt
MUTANT_LINES_COUNT := 42
MUTANT_GROUPS := rtl/tce_seq.sv:4 rtl/tce_ingest_detect_near.sv:2 rtl/tce_ingest.sv:2 \
	rtl/tce_tapdet.sv:6

# Implementation
UNIT ?= tce_top
SYN_WORK := $(abspath $(BUILD_DIR)/syn/$(UNIT))
SYN_CORES ?= $(JOBS)
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ELAB_MACROS := fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
	fakeregfile_32x46

need_tool = command -v $(1) >/dev/null || { echo "$@: $(1) not found on PATH" >&2; exit 1; }
need_file = test -f $(1) || { echo "$@: $(1) is missing" >&2; exit 1; }

.PHONY: ci lint elab test coverage coverage-report model accept mutants mutants-ci mutants-draw equiv
.PHONY: mutants-draw-lines mutants-draw-groups
.PHONY: synth pnr boundary netlist formal clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix formal-,$(PROOFS)) lint-header

# Lint, elaboration and the proofs are single-threaded, so they share the JOBS
# slots, and each target's output is printed whole when it ends
ci:
	@test -n "$(PROOFS)" || { echo "formal: no formal/*.sby file" >&2; exit 1; }
	@$(MAKE) -j $(JOBS) --output-sync=target $(addprefix formal-,$(PROOFS)) lint elab
	@$(MAKE) mutants-ci
	@$(MAKE) test
	@$(MAKE) coverage-report

# Lint
lint: $(addprefix lint-,$(BUILDS)) lint-header

lint-header:
	@$(call need_tool,gcc)
	@gcc -std=c99 -Wall -Wextra -pedantic -Werror -fsyntax-only -x c sw/tce_regs.h
	@echo "lint header: sw/tce_regs.h compiles clean as C99"

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call need_tool,verilator)
	@$(call need_tool,slang)
	@$(call need_file,rtl/tce_top.f)
	@$(call need_file,rtl/tce_lint.vlt)
	@mkdir -p $(BUILD_DIR)/lint
	@verilator --lint-only -Wall --top-module tce_top rtl/tce_lint.vlt -f rtl/tce_top.f \
		$(addprefix -G,$(PARAMS_$*)) > $(BUILD_DIR)/lint/$*.verilator.log 2>&1 \
		|| { cat $(BUILD_DIR)/lint/$*.verilator.log; echo "lint $*: verilator FAILED"; exit 1; }
	@slang --quiet --error-limit=0 -Werror --top tce_top -f rtl/tce_top.f \
		$(foreach param,$(PARAMS_$*),-G $(param)) > $(BUILD_DIR)/lint/$*.slang.log 2>&1 \
		|| { cat $(BUILD_DIR)/lint/$*.slang.log; echo "lint $*: slang FAILED"; exit 1; }
	@echo "lint $*: verilator -Wall and slang clean"

# Elaboration checks
elab: $(addprefix elab-,$(BUILDS))

# The RAM wrappers are read with SYNTHESIS defined, so the macro ports are
# checked against their Liberty views rather than the simulation models.
# read_slang drives an undriven net from an x constant through a $buf cell,
# and check does not report that, so the netlist is searched for such buffers.
elab_script = $(foreach macro,$(ELAB_MACROS),read_liberty -lib $(ASAP7_LIB)/$(macro).lib;) \
	read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top tce_top -f rtl/tce_top.f \
		$(foreach param,$(PARAMS_$(1)),-G $(param)); \
	hierarchy -check -top tce_top; \
	proc; \
	flatten; \
	write_rtlil $(BUILD_DIR)/elab/$(1).il; \
	tee -q -o $(BUILD_DIR)/elab/$(1).latches select -list t:$$dlatch t:$$adlatch t:$$dlatchsr; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
	check -assert -noinit; \
	tee -q -o $(BUILD_DIR)/elab/$(1).stat stat

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call need_tool,yosys)
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need_file,rtl/tce_top.f)
	@mkdir -p $(BUILD_DIR)/elab
	@yosys -q -l $(BUILD_DIR)/elab/$*.log -p '$(call elab_script,$*)' >/dev/null 2>&1 \
		|| { grep -E -i "error|warning" $(BUILD_DIR)/elab/$*.log | head -40; \
			cat $(BUILD_DIR)/elab/$*.latches 2>/dev/null | head -20; \
			echo "elab $*: FAILED, see $(BUILD_DIR)/elab/$*.log"; exit 1; }
	@awk '/^  cell / {buffer = ($$2 == "$$buf"); undef = 0} \
		/^  end$$/ {buffer = 0} \
		buffer && /^    connect \\A / && /[ {][0-9]+[^0-9 ][01xz]*x/ {undef = 1} \
		buffer && undef && /^    connect \\Y / {sub(/^ *connect \\Y /, ""); print} \
		/^  connect .*[ {][0-9]+[^0-9 ][01xz]*x/ {sub(/^ *connect /, ""); print}' \
		$(BUILD_DIR)/elab/$*.il > $(BUILD_DIR)/elab/$*.undriven
	@test ! -s $(BUILD_DIR)/elab/$*.undriven || { head -40 $(BUILD_DIR)/elab/$*.undriven; \
		echo "elab $*: FAILED, $$(wc -l < $(BUILD_DIR)/elab/$*.undriven) undriven nets"; exit 1; }
	@cells=$$(awk '/cells$$/ {print $$1; exit} /Number of cells:/ {print $$NF; exit}' \
		$(BUILD_DIR)/elab/$*.stat); \
		test -n "$$cells" || { echo "elab $*: no cell count in $(BUILD_DIR)/elab/$*.stat"; exit 1; }; \
		echo "elab $*: $$cells cells, no latch, logic loop, undriven or multiply driven net"

# Simulation. The testbenches are built with coverage, so every run also writes
# its coverage data and make coverage-report checks the last run's figures
# without running the tests again.
COVER_DIR := $(BUILD_DIR)/cover
COVER_TARGET := 90

test:
	@$(call need_tool,verilator)
	@rm -rf $(COVER_DIR)/dat $(BUILD_DIR)/test/summary.json
	@$(PYTHON) scripts/run_tests.py -j $(JOBS) --coverage $(COVER_DIR)/dat

# Coverage of the RTL over every test, with or without a new run
coverage:
	@status=0; \
		$(MAKE) test || status=1; \
		$(MAKE) coverage-report || status=1; \
		test $$status -eq 0 || { echo "coverage: FAILED"; exit 1; }

coverage-report:
	@$(call need_tool,verilator_coverage)
	@$(call need_file,dv/coverage_waivers.txt)
	@$(call need_file,$(BUILD_DIR)/test/summary.json)
	@rm -rf $(COVER_DIR)/report
	@$(PYTHON) scripts/coverage.py --data $(COVER_DIR)/dat \
		--summary $(BUILD_DIR)/test/summary.json --waivers dv/coverage_waivers.txt \
		--out $(COVER_DIR)/report --target $(COVER_TARGET) \
		|| { echo "coverage: FAILED"; exit 1; }

# Mutants. The first draw took 30 rows across the units, and the second added
# 12 from the detector, DETECT state, noise credit and CFG3 lines. All 12 fell
# in tce_ingest_detect.sv, so the third draws a stated count per file from the
# same lines. The tce_tapdet.sv group was added later and drew six rows from the
# lines of the tests beyond the prefix. The noise and excess tests moved those
# lines, so the group now counts the six rows drawn from the lines of these
# tests instead.
mutants-draw:
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --count $(MUTANT_COUNT) \
		--seed $(MUTANT_SEED)

mutants-draw-lines:
	@$(call need_file,$(MUTANT_LINES))
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --count $(MUTANT_LINES_COUNT) \
		--seed $(MUTANT_SEED) --lines $(MUTANT_LINES)

mutants-draw-groups:
	@$(call need_file,$(MUTANT_LINES))
	$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --groups "$(MUTANT_GROUPS)" \
		--seed $(MUTANT_SEED) --lines $(MUTANT_LINES)

mutants:
	@$(call need_file,$(MUTANT_TABLE))
	$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" -j $(JOBS)

# eqy proofs of the mutant rows tested by make equiv, also run by make mutants
equiv:
	@$(call need_tool,eqy)
	@$(call need_file,$(MUTANT_TABLE))
	$(PYTHON) scripts/mutants.py prove --table $(MUTANT_TABLE) -j $(JOBS)

mutants-ci:
ifeq ($(strip $(MUTANT_UNITS)),)
	@echo "mutants: skipped, no unit is listed in MUTANT_UNITS yet"
else
	$(MAKE) mutants
endif

# Model figures (outside CI)
model:
	$(MODEL_ENV) $(PYTHON) -m tcemodel.nmse $(MODEL_ARGS)

accept:
	@$(MODEL_ENV) $(PYTHON) -c 'import importlib.util, sys; \
		sys.exit(importlib.util.find_spec("tcemodel.accept") is None)' \
		|| { echo "accept: dv/model/tcemodel/accept.py does not exist yet" >&2; exit 1; }
	$(MODEL_ENV) $(PYTHON) -m tcemodel.accept $(ACCEPT_ARGS)

# Formal proofs, each in its own folder, JOBS of them at a time. The tasks of
# one file run one after another.
PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

formal:
	@test -n "$(PROOFS)" || { echo "formal: no formal/*.sby file" >&2; exit 1; }
	@$(MAKE) -j $(JOBS) --output-sync=target $(addprefix formal-,$(PROOFS))

$(addprefix formal-,$(PROOFS)): formal-%:
	@$(call need_tool,sby)
	@mkdir -p $(BUILD_DIR)/formal
	@if grep -q '^\[tasks\]' formal/$*.sby; then \
		sby -f --sequential --prefix $(BUILD_DIR)/formal/$* formal/$*.sby; \
	else \
		sby -f -d $(BUILD_DIR)/formal/$* formal/$*.sby; \
	fi > $(BUILD_DIR)/formal/$*.log 2>&1 \
		&& echo "formal $*: PASS" \
		|| { tail -20 $(BUILD_DIR)/formal/$*.log; echo "formal $*: FAILED"; exit 1; }

# OpenROAD flow on ASAP7, in build/syn/$(UNIT)
ORFS = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(UNIT) NUM_CORES=$(SYN_CORES) TMPDIR=/tmp

synth:
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(ORFS) synth-report
	$(PYTHON) syn/report.py --stage synth $(BUILD_DIR)/syn/$(UNIT) $(UNIT)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(ORFS) finish
	$(PYTHON) syn/report.py --stage pnr $(BUILD_DIR)/syn/$(UNIT) $(UNIT)

# Paths between the units of a hierarchical netlist, at the slow corner with the
# libraries of the flow (outside CI). BOUNDARY_NETLIST may name a netlist built
# elsewhere.
BOUNDARY_NETLIST ?= $(SYN_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v

boundary:
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need_tool,sta)
	@$(call need_file,$(BOUNDARY_NETLIST))
	@mkdir -p $(SYN_WORK) $(BUILD_DIR)/boundary
	@libs=$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
		test -n "$$libs" || { echo "$@: the flow lists no library" >&2; exit 1; }; \
		BOUNDARY_LIBS="$$libs" BOUNDARY_NETLIST=$(BOUNDARY_NETLIST) BOUNDARY_TOP=$(UNIT) \
		BOUNDARY_SDC=syn/constraint.sdc BOUNDARY_REPORT=$(BUILD_DIR)/boundary/$(UNIT).rpt \
		sta -no_init -no_splash -exit syn/boundary.tcl

# Release checks on the whole-block netlist (outside CI): one top-level case
# in Verilator and leaving reset from X in Icarus. The synthesis step reruns
# only when the RTL has changed.
NETLIST_DIR := $(BUILD_DIR)/syn/tce_top
NETLIST := $(NETLIST_DIR)/results/asap7/tce_top/base/1_2_yosys.v
NETLIST_CASE ?= basic_4x4_n64

netlist:
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(NETLIST_DIR)
	$(MAKE) -C $(abspath $(NETLIST_DIR)) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=tce_top NUM_CORES=$(SYN_CORES) TMPDIR=/tmp synth
	@$(call need_file,$(NETLIST))
	@$(PYTHON) scripts/netlist.py --netlist $(NETLIST) --case $(NETLIST_CASE) --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
