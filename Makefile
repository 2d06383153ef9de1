# ============================================================================
# Makefile: lint, test, elaboration and formatting targets
# ============================================================================

JOBS  ?= 4
TESTS ?= *

SOURCES = $(shell find rtl dv \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' \) | sort)

.PHONY: lint test test-full elab format format-check clean mutants

lint:
	LINT_JOBS=$(JOBS) scripts/lint.sh

# The small and proof top-level builds take up to half an hour each
test:
	python3 scripts/run_tests.py -j $(JOBS) --build-timeout 3600 --filter '$(TESTS)'

# Full-size top-level build: about 10 minutes of Verilator, 27 CPU-minutes
# of C++ and 6 GB of memory
test-full:
	python3 scripts/run_tests.py -j $(JOBS) --full --build-jobs $(JOBS) \
	  --build-timeout 5400 --run-timeout 14400 --filter '$(if $(filter *,$(TESTS)),*_full*,$(TESTS))'

elab:
	scripts/elab.sh

format:
	verible-verilog-format --inplace $(SOURCES)

format-check:
	@status=0; \
	for file in $(SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf build

mutants:
	python3 scripts/mutants.py run -j $(JOBS)

.PHONY: synth synth-row

synth:
	syn/top/run.sh

synth-row:
	syn/row/run.sh
