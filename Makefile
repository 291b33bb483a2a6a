# Khanka-NVMe

BUILD_DIR ?= build
PYTHON ?= python3
TOP ?= kh_nvme
FLIST ?= rtl/kh_nvme.f
TESTS ?=

# Single unit: make lint-unit UNIT=buf (TOP defaults to kh_<unit>)
UNIT ?=
UNIT_TOP = $(if $(filter kh_nvme,$(TOP)),kh_$(UNIT),$(TOP))
UNIT_SOURCES = rtl/kh_pkg.sv -F rtl/common/kh_common.f $(sort $(wildcard rtl/$(UNIT)/*_pkg.sv)) \
  $(sort $(filter-out %_pkg.sv,$(wildcard rtl/$(UNIT)/*.sv)))

.PHONY: lint test regress coverage elab model mutants synth pnr gates lint-unit elab-unit design-files unit-files

# Check the top-level files
design-files:
	@for f in rtl/kh_nvme.sv $(FLIST); do \
	  if [ ! -f $$f ]; then echo "error: $$f is missing"; exit 1; fi; \
	done

unit-files:
	@if [ -z "$(UNIT)" ]; then echo "error: set UNIT, for example UNIT=buf"; exit 1; fi
	@if [ -z "$(wildcard rtl/$(UNIT)/*.sv)" ]; then echo "error: no files in rtl/$(UNIT)"; exit 1; fi

# KH_BUILD=small lints the layout size instead of the full size
lint: design-files
	KH_SIZE=$(if $(filter small,$(KH_BUILD)),small,full) bash rtl/lint/lint.sh $(TOP) -F $(FLIST)

lint-unit: unit-files
	bash rtl/lint/lint.sh $(UNIT_TOP) $(UNIT_SOURCES)

# Tests run on the coverage build, which make coverage then reuses
test:
	$(PYTHON) dv/run_tests.py --coverage --build-dir $(BUILD_DIR) $(TESTS)

# Further seeds of the random top-level tests, outside CI
regress:
	$(PYTHON) dv/run_tests.py --table dv/regress.txt --build-dir $(BUILD_DIR)/regress $(TESTS)

coverage:
	$(PYTHON) dv/coverage.py --build-dir $(BUILD_DIR)

# Run both builds, then fail if either failed
elab: design-files
	@status=0; \
	$(PYTHON) syn/elab_check.py --top $(TOP) --label default --out $(BUILD_DIR)/elab/default \
	  -- -F $(FLIST) || status=1; \
	$(PYTHON) syn/elab_check.py --top $(TOP) --label lean --out $(BUILD_DIR)/elab/lean \
	  -- -DKH_LEAN_BUILD -F $(FLIST) || status=1; \
	exit $$status

elab-unit: unit-files
	@status=0; \
	$(PYTHON) syn/elab_check.py --top $(UNIT_TOP) --label default \
	  --out $(BUILD_DIR)/elab/$(UNIT_TOP)/default -- $(UNIT_SOURCES) || status=1; \
	$(PYTHON) syn/elab_check.py --top $(UNIT_TOP) --label lean \
	  --out $(BUILD_DIR)/elab/$(UNIT_TOP)/lean -- -DKH_LEAN_BUILD $(UNIT_SOURCES) || status=1; \
	exit $$status

model:
	BUILD_DIR=$(BUILD_DIR) bash model/run_models.sh

mutants:
	BUILD_DIR=$(BUILD_DIR) PYTHON=$(PYTHON) bash dv/mutants/run.sh

# Run every proof and mutant equivalence check (PROOFS names a subset)
.PHONY: formal
formal:
	$(PYTHON) dv/formal/run_formal.py --build-dir $(BUILD_DIR) $(PROOFS)

# Synthesize and time each top (KH_BUILD=lean for the lean build)
synth:
	BUILD_DIR=$(BUILD_DIR) KH_BUILD=$(KH_BUILD) NUM_CORES=$(NUM_CORES) SYNTH_JOBS=$(SYNTH_JOBS) \
	  KH_FLAT=$(KH_FLAT) SYNTH_REUSE=$(SYNTH_REUSE) bash syn/synth.sh $(SYNTH_TOPS)

# Place and route one top (KH_BUILD=small for the layout size)
pnr:
	BUILD_DIR=$(BUILD_DIR) KH_BUILD=$(KH_BUILD) NUM_CORES=$(NUM_CORES) PNR_FROM_SYNTH=$(PNR_FROM_SYNTH) \
	  bash syn/pnr.sh $(PNR_TOP)

# Run the netlist of make synth from unknown state through reset, and one top-level test on it
gates:
	BUILD_DIR=$(BUILD_DIR) KH_BUILD=$(KH_BUILD) GATES_DIR=$(GATES_DIR) bash dv/gates/run_gates.sh $(GATES_CHECKS)
