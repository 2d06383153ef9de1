# ============================================================================
# Makefile: lint, test, elaboration and formatting targets
# ============================================================================

JOBS    ?= 4
TESTS   ?= *
THREADS ?= 1

SOURCES = $(shell find rtl dv \( -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' \) | sort)

.PHONY: check lint test test-full elab format format-check clean mutants formal formal-full coverage

# Lint and the proofs run beside the tests, because lint's full-size builds
# take one core each for about 25 minutes and the longest proofs as long. The
# macro-mapped lint build goes last, so that its 14 GB fall after the test
# builds have finished. Coverage merges the data that the tests leave.
check:
	@mkdir -p build; \
	LINT_BUILDS="small proof full macro" $(MAKE) --no-print-directory lint JOBS=2 \
	  > build/check_lint.log 2>&1 & lint_pid=$$!; \
	$(MAKE) --no-print-directory formal JOBS=3 > build/check_formal.log 2>&1 & formal_pid=$$!; \
	$(MAKE) --no-print-directory -k test JOBS=$(JOBS); test_status=$$?; \
	$(MAKE) --no-print-directory coverage; coverage_status=$$?; \
	$(MAKE) --no-print-directory -k elab mutants JOBS=$(JOBS); rest_status=$$?; \
	wait $$lint_pid; lint_status=$$?; \
	wait $$formal_pid; formal_status=$$?; \
	cat build/check_lint.log build/check_formal.log; \
	echo "check: lint $$lint_status, test $$test_status, coverage $$coverage_status, elab and mutants $$rest_status, formal $$formal_status"; \
	[ $$lint_status -eq 0 ] && [ $$test_status -eq 0 ] && [ $$coverage_status -eq 0 ] && \
	  [ $$rest_status -eq 0 ] && [ $$formal_status -eq 0 ]

lint:
	LINT_JOBS=$(JOBS) scripts/lint.sh

# Coverage slows the longest unit test, ue, to about 20 minutes on a loaded
# machine, so a run may take 40
test:
	python3 scripts/run_tests.py -j $(JOBS) --build-timeout 3600 --run-timeout 2400 \
	  $(foreach glob,$(TESTS),--filter '$(glob)')

# Full-size top-level build: about 12 minutes of Verilator at about 3.2 GB,
# then 293 MB of C++, which took 54 minutes with two jobs on a loaded machine.
# THREADS gives the full-size simulation more than one thread.
test-full:
	python3 scripts/run_tests.py -j $(JOBS) --full --build-jobs $(JOBS) --threads $(THREADS) \
	  --build-timeout 5400 --run-timeout 14400 \
	  $(foreach glob,$(if $(filter *,$(TESTS)),*_full*,$(TESTS)),--filter '$(glob)')

elab:
	scripts/elab.sh

# Merges the coverage data of the last make test, which runs first when
# there is none
coverage:
	python3 scripts/coverage.py -j $(JOBS)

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

# The drawn table, then the deliberate test bugs picked by hand
mutants:
	python3 scripts/mutants.py run -j $(JOBS)
	python3 scripts/mutants.py run -j $(JOBS) --table dv/mutants/handpicked.tsv

# Every SymbiYosys job under dv/formal, each task in build/formal, JOBS at a
# time. A task that does not end in PASS (a failure, an error, an undecided
# proof or a timeout) fails the target. The jobs of dv/formal/update_full
# take too long together for CI and run only under make formal-full.
FORMAL_FULL_JOBS  = $(sort $(wildcard dv/formal/update_full/*.sby))
FORMAL_FULL_NAMES = $(basename $(notdir $(FORMAL_FULL_JOBS)))
FORMAL_JOBS       = $(filter-out $(FORMAL_FULL_JOBS),$(sort $(wildcard dv/formal/*/*.sby)))
FORMAL_NAMES      = $(basename $(notdir $(FORMAL_JOBS)))
FORMAL_TIMEOUT   ?= 1800

formal:
	@mkdir -p build/formal; rm -f build/formal/*.result; \
	[ -n "$(FORMAL_JOBS)" ] || { echo "no formal jobs found"; exit 1; }; \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_NAMES)); \
	status=0; \
	for name in $(FORMAL_NAMES); do \
	  grep -qx PASS build/formal/$$name.result 2> /dev/null || status=1; \
	done; \
	exit $$status

formal-full:
	@mkdir -p build/formal; \
	[ -n "$(FORMAL_FULL_JOBS)" ] || { echo "no formal jobs found"; exit 1; }; \
	rm -f $(addprefix build/formal/,$(addsuffix .result,$(FORMAL_FULL_NAMES))); \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_FULL_NAMES)); \
	status=0; \
	for name in $(FORMAL_FULL_NAMES); do \
	  grep -qx PASS build/formal/$$name.result 2> /dev/null || status=1; \
	done; \
	exit $$status

formal-%:
	@mkdir -p build/formal; \
	job=$(filter %/$*.sby,$(FORMAL_JOBS) $(FORMAL_FULL_JOBS)); start=$$(date +%s); \
	( cd $$(dirname $$job) && timeout $(FORMAL_TIMEOUT) sby -f $*.sby \
	    --prefix $(CURDIR)/build/formal/$* ) > build/formal/$*.log 2>&1; \
	result=$$?; \
	echo $$([ $$result -eq 0 ] && echo PASS || echo FAIL) > build/formal/$*.result; \
	echo "$*: $$(cat build/formal/$*.result) ($$(( $$(date +%s) - start )) s)"; \
	[ $$result -eq 0 ] || { grep -h "summary\|DONE" build/formal/$*.log | tail -5; exit 1; }

.PHONY: synth synth-row pnr

synth:
	syn/top/run.sh

synth-row:
	syn/row/run.sh

# ----------------------------------------------------------------------------
# Netlist checks of a reduced build
# ----------------------------------------------------------------------------

# NETLIST_CFG names the reduced config (proof for dw_acl_cfg_proof.vh). The
# netlist comes from ORFS synthesis with the block's settings, which takes
# about 11 minutes and 0.5 GB for the 296,000 cells of the proof build. The
# checks run outside make check because of their build times.
NETLIST_CFG ?= proof
NETLIST      = build/netlist/$(NETLIST_CFG)/dw_acl_top.v
RTL_SOURCES  = $(shell find rtl -path rtl/common/asap7/models -prune -o \
                 \( -name '*.v' -o -name '*.vh' -o -name '*.f' \) -print)

.PHONY: netlist netlist-sim netlist-x

netlist: $(NETLIST)

$(NETLIST): $(RTL_SOURCES) syn/netlist/config.mk syn/netlist/run.sh syn/top/config.mk \
            syn/top/constraint.sdc syn/top/keep.tcl
	NETLIST_CFG=$(NETLIST_CFG) syn/netlist/run.sh

# The top-level tests named netlist_* on the netlist, with the platform's
# combinational cell models and two-state flop models. The build gets three
# hours, because on a loaded shared machine Verilator alone took 45 minutes
# and the C++ did not compile within the rest of an hour.
netlist-sim: $(NETLIST)
	python3 scripts/run_tests.py -j 2 --netlist $(NETLIST) --netlist-config $(NETLIST_CFG) \
	  --build-timeout 10800 --run-timeout 14400 --filter 'netlist_*'

# Reset from X in Icarus: every flop and memory starts X. A second run that
# never asserts the reset must find X, which shows that the checks work.
netlist-x: $(NETLIST)
	@mkdir -p build/netlist/$(NETLIST_CFG); rm -f build/netlist/$(NETLIST_CFG)/x.vvp
	iverilog -g2012 -DDW_X_START -o build/netlist/$(NETLIST_CFG)/x.vvp -c dv/netlist/x.f $(NETLIST) \
	  2>&1 | grep -v "sorry: ifnone with an edge-sensitive path" || true
	@test -f build/netlist/$(NETLIST_CFG)/x.vvp
	vvp -n build/netlist/$(NETLIST_CFG)/x.vvp | tee build/netlist/$(NETLIST_CFG)/x.log
	@grep -q "^TEST PASSED" build/netlist/$(NETLIST_CFG)/x.log && \
	  ! grep -qE "^FAIL|TEST FAILED" build/netlist/$(NETLIST_CFG)/x.log
	vvp -n build/netlist/$(NETLIST_CFG)/x.vvp +no_reset > build/netlist/$(NETLIST_CFG)/x_no_reset.log
	@grep -q "TEST FAILED" build/netlist/$(NETLIST_CFG)/x_no_reset.log && \
	  grep -q " is X" build/netlist/$(NETLIST_CFG)/x_no_reset.log || \
	  { echo "netlist-x: the run without reset found no X"; exit 1; }
	@echo "netlist-x: passed, and the run without reset found X as it must"

# Layouts of the proof-size block, one full-width stage and one full-width
# row encoder, one after another, then the summary. Not part of check: the
# block's detailed routing alone takes hours. A unit of the block is laid
# out on its own with PNR_RUNS='kb:kb_pnr', for example.
PNR_RUNS = block:acl_pnr stage:stage_pnr encoder:encoder_pnr

pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  design=$${run%%:*}; \
	  mkdir -p build/pnr/$$design; \
	  echo "pnr: $$design (log: build/pnr/$$design/flow.log)"; \
	  syn/pnr/run.sh $$design > build/pnr/$$design/flow.log 2>&1 || { echo "pnr: $$design layout failed"; status=1; }; \
	done; \
	python3 scripts/pnr_report.py $(foreach run,$(PNR_RUNS),--run $(word 1,$(subst :, ,$(run))) build/pnr/$(word 1,$(subst :, ,$(run))) $(word 2,$(subst :, ,$(run)))) || status=1; \
	exit $$status
