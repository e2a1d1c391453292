# Petropolis-BDM build targets

PYTHON ?= python3
BUILD_DIR ?= build
TOP_FILES := rtl/top/top.f
export PYTHON
export TMPDIR ?= /tmp

.PHONY: check lint lint-verilator lint-slang elab test coverage coverage-report formal long loss \
	mutants mutants-draw mutants-repoint synth pnr gates clean formal-debug

check:
	scripts/check.sh

# Lint both shipped builds: the RTL as simulated, and the build that synth and pnr map, in which
# every large RAM goes through the ASAP7 macro wrappers to the macro models. Every run goes ahead
# after a failure, and the target fails if any of them failed.
LINT_BUILDS := rtl asap7
LINT_FILES_rtl := -f $(TOP_FILES)
LINT_FILES_asap7 := -f $(TOP_FILES) -f syn/asap7/models/models.f
LINT_DEFINES_asap7 := PBD_ASAP7_MACROS
LINT_VERILATOR := $(addprefix lint-verilator-,$(LINT_BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(LINT_BUILDS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

lint:
	@$(MAKE) --no-print-directory -k $(LINT_VERILATOR) $(LINT_SLANG)

lint-verilator:
	@$(MAKE) --no-print-directory -k $(LINT_VERILATOR)

lint-slang:
	@$(MAKE) --no-print-directory -k $(LINT_SLANG)

# Verilator -Wall, waivers with their reasons in rtl/lint/waivers.vlt
$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: verilator -Wall on pbd_top, $* build"
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(addprefix +define+,$(LINT_DEFINES_$*)) \
	  $(LINT_FILES_$*) --top-module pbd_top

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang on pbd_top, $* build"
	slang --quiet $(addprefix -D ,$(LINT_DEFINES_$*)) $(LINT_FILES_$*) --top pbd_top

# Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets
elab:
	@echo "elab: yosys on pbd_top"
	@mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/yosys.log -s syn/elab.ys

test:
	scripts/run_tests.sh

# Run the tests built with coverage, then merge and report
coverage:
	COVERAGE=1 scripts/run_tests.sh; status=$$?; scripts/coverage.sh; cover=$$?; \
	[ $$status -eq 0 ] && [ $$cover -eq 0 ]

# Report the coverage files of the last coverage run without running the tests again
coverage-report:
	scripts/coverage.sh

# SymbiYosys proofs under dv/formal, each with a time limit
formal:
	scripts/formal.sh

# Long measurement runs kept out of CI: latency at full load and with idle decoders,
# acquisition over 2,000 bursts and empty slots, Es/N0 sweeps
ESN0_SWEEPS := $(foreach order,qpsk 8psk 16apsk,esn0_sweep_$(order) esn0_sweep_$(order)_high_rate)
long:
	TESTS_FILE=long_tests TEST_TIMEOUT=7200 scripts/run_tests.sh --only dv/top; tests=$$?; \
	$(PYTHON) scripts/esn0_stats.py --build $(BUILD_DIR)/tests/top $(ESN0_SWEEPS); esn0=$$?; \
	[ $$tests -eq 0 ] && [ $$esn0 -eq 0 ]

# Implementation loss at 1% packet error rate against the floating-point model, outside CI
# (LOSS_ARGS, for example --jobs 4 --model-jobs 2 --time-limit 80)
LOSS_ARGS ?=
loss:
	$(PYTHON) scripts/loss.py $(LOSS_ARGS)

# Stop gate proofs, unbounded with abc pdr
formal-debug:
	@mkdir -p $(BUILD_DIR)/formal
	cd dv/formal/debug && sby -f -d $(abspath $(BUILD_DIR))/formal/debug_gate pbd_debug_gate.sby prove
	cd dv/formal/debug && sby -f -d $(abspath $(BUILD_DIR))/formal/debug_write_gate pbd_debug_gate.sby write_prove

mutants:
	scripts/mutants.sh run

mutants-draw:
	scripts/mutants.sh draw

# Follow mutant rows whose old text moved to one nearby line
mutants-repoint:
	scripts/mutants.sh repoint

synth:
	scripts/synth.sh

# Layout of every unit of syn/asap7/units.mk in turn, or of UNIT alone, through routing at both
# corners, then each netlist from X and its unit tests. Every unit runs after a failure, and the
# target fails if any unit failed. FILELIST defaults to the whole design's list.
include syn/asap7/units.mk
UNIT ?=
FILELIST ?= rtl/top/top.f
export $(foreach unit,$(sort $(LAYOUT_UNITS) $(UNIT)),UNIT_PARAMS_$(unit) UNIT_FLOW_$(unit))
pnr:
	scripts/pnr_units.sh $(FILELIST) $(or $(UNIT),$(LAYOUT_UNITS))

# Gate-level check of the last layout of UNIT
gates:
	@test -n "$(UNIT)" || { echo "gates: set UNIT to a module name"; exit 1; }
	$(PYTHON) scripts/gates.py --design $(UNIT)

clean:
	rm -rf $(BUILD_DIR)
