# Whitecap-gPTP build and test targets
BUILD ?= build
TOP ?= wc_gptp
FILELIST ?= rtl/wc_gptp.f
SDC ?= syn/wc_gptp.sdc

include tools/flow.mk

.PHONY: all lint test test-long test-net test-time elab synth coverage formal mutants clean

all: lint test elab

lint:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP)
	slang -q -f $(FILELIST) --top $(TOP)

test:
	BUILD_DIR=$(BUILD) dv/run_tests.sh

test-long:
	BUILD_DIR=$(BUILD)/long TEST_LIST=dv/top/tests_long.list dv/run_tests.sh

# Long forms of the network tests; make test runs their short forms
test-net:
	BUILD_DIR=$(BUILD)/net TEST_LIST=dv/net/tests_long.list dv/run_tests.sh

# Time error of four chained instances, a long run kept out of make test
test-time:
	BUILD_DIR=$(BUILD)/time TEST_LIST=dv/net/tests_time.list dv/run_tests.sh

elab:
	$(ELAB_RUN) $(TOP) $(FILELIST) $(BUILD)/elab/elab.log rtl/macro_models.f

synth:
	$(SYNTH_RUN) $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth

coverage:
	COVERAGE_DIR=$(BUILD)/coverage dv/coverage/run_coverage.sh

formal:
	BUILD_DIR=$(BUILD) dv/formal/run_formal.py

mutants:
	python3 dv/mutants/mutants.py run

clean:
	rm -rf $(BUILD)
