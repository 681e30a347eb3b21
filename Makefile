# Loimaa-MC build and test

SHELL      := bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
RTL_F      := rtl/lmc.f
VEXTRA     ?=
VFLAGS     := --timing --assert -Wall -Wno-fatal -Irtl --x-assign unique --x-initial unique \
              -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(VEXTRA)
UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

# Keep every module of a testbench that a mutant row runs in its own C++ class and files,
# so that a mutant copy with one faulted module recompiles only that module and takes the
# rest from the cache of the test build. DFG is off because it numbers its temporaries
# across the whole design, and one changed module would then renumber them in every file.
# Other testbenches keep the grouped files, which compile faster.
TESTFLAGS    := -fno-inline -fno-dfg --output-groups 0
MUTANT_TESTS := $(shell cut -f9 dv/mutants/table.tsv 2>/dev/null | tr , ' ')
UNIT_FLAGS    = $(if $(filter unit_$*,$(MUTANT_TESTS)),$(TESTFLAGS))
TOP_FLAGS    := $(if $(filter-out top_dual_%,$(filter top_%,$(MUTANT_TESTS))),$(TESTFLAGS))
DUAL_FLAGS   := $(if $(filter top_dual_%,$(MUTANT_TESTS)),$(TESTFLAGS))

# Share compiled testbench objects between builds when ccache is present
OBJCACHE       ?= $(shell command -v ccache)
CCACHE_DIR     ?= $(CURDIR)/$(BUILD)/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR
export CCACHE_NOHASHDIR := 1

.PHONY: all ci lint elab test unit top model coverage mutants mutant-search formal synth pnr gls clean

all: lint test elab

ci: lint test elab coverage mutants formal

# Lint every shipped build: full size and the reduced layout size
lint:
	@mkdir -p $(BUILD)/lint
	@python3 dv/run_suite.py lint

# Elaborate the whole design in Yosys and reject latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@python3 dv/run_suite.py elab

# Unit and top-level tests
test:
	@python3 dv/run_suite.py test

# The unit and top-level testbenches carry line, branch and cover-point counters, so that
# make coverage merges the data that the test runs leave instead of running them again
COVFLAGS := --coverage-line --coverage-user dv/coverage/exclusions.vlt

# Build one unit testbench
$(BUILD)/unit/%/Vtb: $(RTL_F) rtl/*.sv dv/unit/%/* dv/tb/* dv/coverage/exclusions.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(COVFLAGS) $(UNIT_FLAGS) --top-module tb_$* -Mdir $(dir $@)obj \
	  -f dv/unit/$*/files.f -o ../Vtb --build-jobs 2 > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; exit 1)

# Build the top-level testbench
$(BUILD)/top/Vtb: $(RTL_F) rtl/*.sv rtl/lmc_cover.f dv/tb/* dv/tests/*.sv sw/lmc_regs.h dv/coverage/exclusions.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(COVFLAGS) $(TOP_FLAGS) --top-module tb_top -Mdir $(dir $@)obj \
	  -f dv/tb/files.f -f rtl/lmc_cover.f -o ../Vtb --build-jobs $(JOBS) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; exit 1)

# Build the top-level testbench at the reduced depth of 16 read and 16 write entries. It has no
# counters, since the full-size build covers the same lines and its runs repeat full-size tests
$(BUILD)/reduced/Vtb: $(RTL_F) rtl/*.sv dv/tb/* dv/tests/*.sv sw/lmc_regs.h
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) -GRD_ENTRIES=16 -GWR_ENTRIES=16 --top-module tb_top -Mdir $(dir $@)obj \
	  -f dv/tb/files.f -o ../Vtb --build-jobs $(JOBS) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; exit 1)

# Build the two-instance testbench
$(BUILD)/dual/Vtb: $(RTL_F) rtl/*.sv dv/tb/* dv/tests/*.sv
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(DUAL_FLAGS) --top-module tb_dual -Mdir $(dir $@)obj \
	  -f dv/tb/dual.f -o ../Vtb --build-jobs $(JOBS) > $(dir $@)build.log 2>&1 \
	  || (tail -40 $(dir $@)build.log; exit 1)

# Line and branch coverage of the design and the test plan's cover points, from the runs of
# make test (COVERAGE_ARGS=--from-test takes those of a finished test stage of this build)
coverage:
	@python3 dv/run_suite.py coverage $(COVERAGE_ARGS)

# Ordering models, outside CI
model:
	bash model/run $(BUILD)/model

# Deliberate one-line faults, each against the one test that must catch it
mutants:
	@python3 dv/run_suite.py mutants $(MUTANT_ARGS)

# Find the killing test of new mutant rows among the tests they list, outside CI
mutant-search:
	python3 dv/mutants/run.py --search --write $(ROWS)

# Bounded and unbounded proofs at two layers of two banks
formal:
	@python3 dv/run_suite.py formal

# Full-size synthesis and timing, outside CI
synth:
	bash syn/run synth $(BUILD)/synth

# Unit-by-unit layout, outside CI
pnr:
	bash syn/run pnr $(BUILD)/pnr

# Gate-level reset check of the synthesized top, outside CI
gls:
	bash syn/gls $(BUILD)/synth $(BUILD)/gls

clean:
	rm -rf $(BUILD)
