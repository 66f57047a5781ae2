# Zagarolo-AMU build and check targets.

SHELL        := /bin/bash
BUILD        ?= build
PLATFORM_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
TOP          := zam_top
RTL_FILES    := $(shell sed -e 's/\#.*//' rtl/zam.f 2>/dev/null)
MACRO_MODELS := dv/models/fakeregfile_128x64.sv dv/models/fakeregfile_64x64.sv
UNIT_TESTS   := $(sort $(wildcard dv/unit/*/run.sh)) dv/model/run_selftest.sh dv/run_tests.sh
export TMPDIR := /tmp

.PHONY: all ci lint elab test mutants model synth pnr clean

all: ci

ci: lint elab test mutants

# LINT
# The macro models stand in for the ASAP7 register files, which have no
# simulation view of their own.
lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f rtl/zam.f $(MACRO_MODELS)
	slang --top $(TOP) -f rtl/zam.f $(MACRO_MODELS) -Werror
	@echo "lint: clean"

# ELABORATION
# The slang frontend of Yosys gives an unassigned variable no undriven wire
# that its check pass would see, so slang's own analysis covers that case.
elab:
	@mkdir -p $(BUILD)/elab
	slang --top $(TOP) -f rtl/zam.f $(MACRO_MODELS) -Werror=unassigned-variable -Werror=multiple-always-assigns -q
	test -n "$(FLOW_HOME)" -a -f "$(PLATFORM_LIB)/fakeregfile_128x64.lib"
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: clean"

# TESTS
test:
	@mkdir -p $(BUILD)/test
	@bash dv/run_all.sh $(BUILD)/test $(UNIT_TESTS)

# MUTANTS
# Only the units listed in ci_units.txt, whose own tests pass, run in CI.
mutants:
	@mkdir -p $(BUILD)/mutants
	bash dv/mutants/run.sh $(BUILD)/mutants $$(cat dv/mutants/ci_units.txt)

# PROTOCOL MODEL, OUTSIDE CI
model:
	bash dv/protocol/run.sh $(BUILD)/protocol

# SYNTHESIS AND TIMING, OUTSIDE CI
synth:
	bash syn/synth.sh $(BUILD)/synth

# PLACE AND ROUTE, OUTSIDE CI
pnr:
	bash syn/pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
