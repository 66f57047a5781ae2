# Zagarolo-AMU build and check targets.

SHELL        := /bin/bash
BUILD        ?= build
PLATFORM_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
TOP          := zam_top
RTL_FILES    := $(shell sed -e 's/\#.*//' rtl/zam.f 2>/dev/null)
MACRO_MODELS := dv/models/fakeregfile_128x64.sv dv/models/fakeregfile_64x64.sv
UNIT_TESTS   := dv/run_tests.sh $(sort $(wildcard dv/unit/*/run.sh)) dv/model/run_selftest.sh
COVERAGE_DATA = $(abspath $(BUILD)/coverage/data)
export TMPDIR := /tmp

.PHONY: all ci lint elab test coverage mutants formal model synth synth-hier gatesim gate-x pnr soak clean

all: ci

ci: lint elab test coverage formal mutants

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
# The tests are built with coverage points, which coverage reads afterwards.
# Scripts start in order of their CPU time, longest first, so that no long
# one is left alone at the end. The other scripts follow in name order.
FIRST_TESTS := dv/run_tests.sh dv/unit/fill_engine/run.sh dv/unit/lib/run.sh \
               dv/unit/line_buffer/run.sh dv/unit/tracker/run.sh

test:
	@mkdir -p $(BUILD)/test
	@rm -rf $(COVERAGE_DATA)
	@ZAM_COVERAGE_DIR=$(COVERAGE_DATA) bash dv/run_all.sh $(BUILD)/test \
	  $(FIRST_TESTS) $(filter-out $(FIRST_TESTS),$(UNIT_TESTS))

# COVERAGE
coverage: test
	bash dv/coverage/run.sh $(COVERAGE_DATA) $(BUILD)/coverage

# MUTANTS
# Only the units listed in ci_units.txt, whose own tests pass, run in CI. A
# test that passed in the test target on this same tree is not run again
# unchanged.
mutants:
	@mkdir -p $(BUILD)/mutants
	MUTANT_BASE=$(abspath $(BUILD)/test) bash dv/mutants/run.sh $(BUILD)/mutants $$(cat dv/mutants/ci_units.txt)

# FORMAL PROOFS
# The proofs run ZAM_FORMAL_JOBS at a time, by default one per core.
formal:
	@mkdir -p $(BUILD)/formal
	bash dv/formal/run.sh $(BUILD)/formal

# PLANTED FAULTS IN THE FILL ENGINE, OUTSIDE CI
.PHONY: formal-planted
formal-planted:
	@mkdir -p $(BUILD)/formal-planted
	bash dv/formal/planted.sh $(BUILD)/formal-planted

# PROTOCOL MODEL, OUTSIDE CI
model:
	bash dv/protocol/run.sh $(BUILD)/protocol

# SYNTHESIS AND TIMING, OUTSIDE CI
synth:
	bash syn/synth.sh $(BUILD)/synth

# The hierarchical run keeps the unit boundaries for the per-unit table.
synth-hier:
	bash syn/synth.sh $(BUILD)/synth-hier SYNTH_HIERARCHICAL=1

# RANDOM SOAK, OUTSIDE CI
# The CI list runs random_everything on four seeds with 30 rounds each. This
# target builds the testbench once and runs it on more seeds for longer, for
# example make soak SEEDS="11 12 13" ROUNDS=500.
SEEDS  ?= 1 2 3 4 5 6 7 8
ROUNDS ?= 200

soak:
	@mkdir -p $(BUILD)/soak/logs
	verilator --binary --timing --assert --x-initial unique --x-assign unique --timescale 1ns/1ps \
	  -j 3 --top-module tb_top -Mdir $(BUILD)/soak/obj -Idv/tb -CFLAGS "-I$(CURDIR)/dv/model -O1" \
	  -f rtl/zam.f -f dv/models/models.f -f rtl/zam_chk.f -f dv/tb/tb.f \
	  dv/model/zam_ref.c dv/model/zam_ref_dpi.c >$(BUILD)/soak/build.log 2>&1 || \
	  { tail -n 30 $(BUILD)/soak/build.log; exit 1; }
	@failed=0; \
	for seed in $(SEEDS); do \
	  name=random_everything_$$seed; \
	  log=$(BUILD)/soak/logs/$$name.log; \
	  $(BUILD)/soak/obj/Vtb_top +test=$$name +seed=$$seed +rounds=$(ROUNDS) \
	    +budget=$$(( $(ROUNDS) * 40000 )) +verilator+rand+reset+2 +verilator+seed+$$seed >$$log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -E "^(PASS|FAIL) $$name( |$$)" $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$${result%% *}" = PASS ]; then \
	    echo "$$result"; \
	  else \
	    echo "FAIL $$name exit $$rc, see $$log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "soak: $$failed failed"; \
	[ $$failed -eq 0 ]

# The fill engine bench runs seeds 1 to 3 in CI. This target runs it on more
# seeds, with its random phases FILL_LENGTH times as long and every checker
# twin on, for example make soak-fill FILL_SEEDS="21 22" FILL_LENGTH=20.
FILL_SEEDS  ?= 1 2 3 4 5 6 7 8 9 10 11 12
FILL_LENGTH ?= 5

.PHONY: soak-fill
soak-fill:
	@mkdir -p $(BUILD)/soak-fill
	ZAM_FILL_SEEDS="$(FILL_SEEDS)" ZAM_FILL_LENGTH=$(FILL_LENGTH) bash dv/unit/fill_engine/run.sh $(BUILD)/soak-fill

# GATE-LEVEL CHECKS, OUTSIDE CI
# Both read the netlist that make synth leaves, unless GATE_NETLIST names
# another. gatesim replays one top-level test into the netlist in Icarus and
# checks its outputs with the testbench and the reference model, gate-x resets
# the netlist from X in Icarus.
GATE_NETLIST ?= $(BUILD)/synth/results/asap7/zam_top/base/1_2_yosys.v
GATE_TEST    ?= directed_int

gatesim:
	bash dv/gate/gatesim.sh $(GATE_NETLIST) $(BUILD)/gatesim $(GATE_TEST)

gate-x:
	bash dv/gate/gate_x.sh $(GATE_NETLIST) $(BUILD)/gate_x

# PLACE AND ROUTE, OUTSIDE CI
# PNR_JOBS units are laid out at once, each with NUM_CORES threads. UNITS
# names some units of syn/pnr_units.txt, for example make pnr UNITS=csr.
PNR_JOBS  ?= 1
NUM_CORES ?= $(shell nproc)
UNITS     ?=

pnr:
	PNR_JOBS=$(PNR_JOBS) NUM_CORES=$(NUM_CORES) bash syn/pnr.sh $(BUILD)/pnr $(UNITS)

# The whole block is placed from the netlist of make synth in its own folder
# and timed at WC with placement parasitics, without a clock tree or routing.
# The flow synthesizes again first if the RTL or the SDC changed since.
.PHONY: place
place:
	bash syn/place.sh $(BUILD)/synth NUM_CORES=$(NUM_CORES)

clean:
	rm -rf $(BUILD)
