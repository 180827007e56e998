# Wildspitze-LDPC build and verification targets

SHELL       := /bin/bash
BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
FXP_UCI_JOBS ?= 4
FXP_UCI_FLAGS ?=
FILELIST    := rtl/wz.f
TOP         := wz_top
PYTHON      ?= python3
export PYTHONDONTWRITEBYTECODE := 1

# BUILD CACHES
# Verilator's generated C++ is compiled through ccache where it is installed,
# so the mutant copies and reruns recompile only the files that changed.
# The engine bench keeps its model vectors under a hash of the model sources.
# Both caches are keyed by content and live in the build folder.
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif
export WZ_VECTOR_CACHE ?= $(abspath $(BUILD))/vector_cache

.PHONY: ci all lint elab test test-unit test-model test-top slot fxp fxp-uci faults sched mutants formal coverage synth pnr pnr-report pnr-release pnr-hold gl clean uci-latency

all: lint elab test

# LINT
lint:
	verilator --lint-only -Wall --timing -f $(FILELIST) --top-module $(TOP) lint/waivers.vlt
	slang -f $(FILELIST) --top $(TOP) -Werror
	$(PYTHON) dv/cov/exclusions.py
	$(PYTHON) scripts/pnr_report.py --elaborate

# ELABORATION CHECK
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# TESTS
test: test-model test-unit test-top

test-model:
	scripts/timed.sh test-model $(PYTHON) dv/model/tests/run_all.py

test-unit:
	scripts/timed.sh test-unit scripts/run_units.sh

test-top:
	scripts/timed.sh test-top dv/tb/run_suite.sh

# TARGET MEASUREMENTS
slot:
	dv/tb/run_slot.sh

faults:
	dv/tb/run_faults.sh

uci-latency:
	SLOT_CASES="uci_ack uci_ack12 uci_max" dv/tb/run_slot.sh

# Deadline scheduling cases and their four figures
sched:
	dv/tb/run_sched.sh

# One BLAS thread per worker, because the scripts run their own processes
fxp:
	cd dv/model && OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 $(PYTHON) -m wz_model.fxp --out $(abspath $(BUILD))/fxp
	$(MAKE) fxp-uci

fxp-uci:
	cd dv/model && OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 $(PYTHON) -m wz_model.uci_fxp --out $(abspath $(BUILD))/fxp --jobs $(FXP_UCI_JOBS) $(FXP_UCI_FLAGS)

formal:
	dv/formal/run.sh

coverage:
	dv/cov/run.sh

# The proofs of the rows listed equivalent run side by side, beside the runner.
EQUIVALENT_MUTANTS = M51 M55

mutants:
	@mkdir -p $(BUILD); pids=; \
	for id in $(EQUIVALENT_MUTANTS); do \
	  $(PYTHON) dv/mutants/eqy/run.py $$id > $(BUILD)/eqy_$$id.log 2>&1 & pids="$$pids $$!"; \
	done; \
	status=0; $(PYTHON) scripts/run_mutants.py --jobs $(JOBS) || status=1; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for id in $(EQUIVALENT_MUTANTS); do cat $(BUILD)/eqy_$$id.log; done; \
	exit $$status

synth:
	BUILD=$(BUILD) syn/synth.sh

pnr:
	syn/run_pnr.sh
	$(PYTHON) scripts/pnr_report.py

pnr-report:
	$(PYTHON) scripts/pnr_report.py

# Every layout of the default units, from its build folder or else its newest
# line in syn/layout_record.tsv, against RELEASE_COMMIT.
RELEASE_COMMIT ?= HEAD
pnr-release:
	$(PYTHON) scripts/pnr_report.py --release $(RELEASE_COMMIT)

pnr-hold:
	@[ -n "$(LAYOUT)" ] || { echo "usage: make pnr-hold LAYOUT=<layout>" >&2; exit 1; }
	syn/run_pnr.sh --hold $(LAYOUT)

# GATE LEVEL
gl:
	dv/macros/run.sh
	dv/gl/run.sh

clean:
	rm -rf $(BUILD)

# Continuous integration: the README's test command (steps in scripts/ci.sh).
ci:
	scripts/ci.sh
