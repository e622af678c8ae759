# Whitecap-gPTP build and test targets
BUILD ?= build
TOP ?= wc_gptp
FILELIST ?= rtl/wc_gptp.f
SDC ?= syn/wc_gptp.sdc

include tools/flow.mk

.PHONY: all lint test test-long test-net test-net-short test-time elab synth pnr coverage coverage-units formal mutants clean

all: lint test elab

lint:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP)
	slang -q -f $(FILELIST) --top $(TOP)

test:
	BUILD_DIR=$(BUILD) dv/run_tests.sh

# Long forms of the chain tests, and the single runs of the tests that chain_suite holds as cases
test-long:
	BUILD_DIR=$(BUILD)/long TEST_LIST=dv/top/tests_long.list dv/run_tests.sh

# Long forms of the network tests
test-net:
	BUILD_DIR=$(BUILD)/net TEST_LIST=dv/net/tests_long.list dv/run_tests.sh

# Both network suites in full and the short forms that have no suite
test-net-short:
	BUILD_DIR=$(BUILD)/netshort TEST_LIST=dv/net/tests_short.list dv/run_tests.sh

# Time error of four chained instances, a long run kept out of make test
test-time:
	BUILD_DIR=$(BUILD)/time TEST_LIST=dv/net/tests_time.list dv/run_tests.sh

elab:
	$(ELAB_RUN) $(TOP) $(FILELIST) $(BUILD)/elab/elab.log rtl/macro_models.f

synth:
	$(SYNTH_RUN) $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth

# Layout of the synthesized netlist with its sign-off figures, the proof that
# the routed netlist equals the synthesized one, the proof of the RTL unit by
# unit against a netlist that keeps every module's ports and of that netlist
# against the synthesized one, and the synthesized netlist's reset from
# unknown state and one-step chain test. Every step runs, and the target fails
# if any of them fails. Outside CI.
ROUTED = $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v
pnr: synth
	mkdir -p $(BUILD)/gate
	status=0; \
	$(PNR_RUN) $(TOP) $(BUILD)/synth/$(TOP).v $(SDC) $(BUILD)/pnr || status=1; \
	GOLDEN_NETLIST=$(BUILD)/synth/$(TOP).v $(PNR_EQUIV_RUN) $(TOP) $(FILELIST) $(ROUTED) - $(BUILD)/pnr/equiv_netlist || status=1; \
	SYNTH_IN_PLACE=1 $(SYNTH_RUN) $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth_units || status=1; \
	$(UNIT_EQUIV_RUN) $(TOP) $(FILELIST) $(BUILD)/synth_units/$(TOP).v $(BUILD)/synth_units/stages $(BUILD)/pnr/equiv_units || status=1; \
	GOLDEN_NETLIST=$(BUILD)/synth_units/$(TOP).v $(PNR_EQUIV_RUN) $(TOP) $(FILELIST) $(BUILD)/synth/$(TOP).v - $(BUILD)/pnr/equiv_link || status=1; \
	$(GATE_SIM_RUN) $(BUILD)/synth/$(TOP).v tb_gate_reset 1 $(BUILD)/gate/reset.log dv/gate/tb_gate_reset.sv || status=1; \
	$(GATE_SIM_RUN) $(BUILD)/synth/$(TOP).v tb_wc_chain 1 $(BUILD)/gate/chain.log -f dv/gate/chain.f +test=onestep || status=1; \
	exit $$status

coverage:
	COVERAGE_DIR=$(BUILD)/coverage dv/coverage/run_coverage.sh

# Coverage from the unit, formal and system lists only
coverage-units:
	COVERAGE_DIR=$(BUILD)/coverage-units TEST_LIST="$(wildcard dv/unit/*/tests.list) dv/formal/tests.list dv/system/tests.list" dv/coverage/run_coverage.sh

formal:
	BUILD_DIR=$(BUILD) dv/formal/run_formal.py

mutants:
	python3 dv/mutants/mutants.py run

clean:
	rm -rf $(BUILD)
