# Whitecap-gPTP build and test targets
BUILD ?= build
TOP ?= wc_gptp
FILELIST ?= rtl/wc_gptp.f
SDC ?= syn/wc_gptp.sdc

include tools/flow.mk

.PHONY: all lint test test-top test-long test-suites test-stress test-net test-net-short test-time elab synth pnr gate-chain coverage coverage-runs coverage-report formal formal-long mutants clean

all: lint test elab

# The testbenches give no time unit of their own to the RTL, so slang takes 1 ns for it
TESTBENCH_LISTS = dv/unit/*/tests.list dv/system/tests*.list dv/top/tests.list dv/net/tests.list

lint:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP)
	slang -q -f $(FILELIST) --top $(TOP)
	cat $(TESTBENCH_LISTS) | awk '!/^[[:space:]]*#/ && NF >= 3 { print $$2, $$3 }' | sort -u | \
	  while read -r list top; do slang -q --timescale 1ns/1ns -f $$list --top $$top || exit 1; done

# Simulator runs that also count the test plan's cover points for make coverage
COVER_POINT_RUNS = chain_suite_short onestep_suite_short

test:
	BUILD_DIR=$(BUILD) COVER_POINT_RUNS="$(COVER_POINT_RUNS)" dv/run_tests.sh

# CI's simulator runs: the short chain suites, the network list, and the tests of the
# coverage lists that Verilator does not check in full. The other tests of those lists run in
# CI only under Verilator, in make coverage.
# The servo runs take over 4.5 CPU minutes each under Verilator, and the bmca testbench's
# one large task function was not seen to finish compiling there in 14 CPU minutes, so those
# two lists run in the simulator only, and coverage counts wc_servo and wc_bmca from the
# system list. The randomized system tests took over 12 CPU minutes a run under Verilator
# (one reached 38 of its 48 rounds in 750 s) against under one in the simulator, so their
# list runs in the simulator only too. So do the system tests of Follow_Ups held in a MAC
# (sys_fup_stall timed out under Verilator after 889 CPU seconds against about 90 in the
# simulator).
SIMULATOR_ONLY_LISTS = dv/unit/servo/tests.list dv/unit/bmca/tests.list dv/system/tests_stress.list \
  dv/system/tests_followup.list
COVERAGE_LISTS = $(filter-out $(SIMULATOR_ONLY_LISTS),$(wildcard dv/unit/*/tests.list)) dv/formal/tests.list dv/system/tests.list
# The tio and system runs cost several times as much CPU under Verilator as in the
# simulator, so each of their tests runs its first seed under Verilator and its other seeds
# in the simulator.
# tio_backpressure keeps every seed under Verilator, because its later seeds reach one
# wc_tio_seq branch and six wc_alu points that no first seed of the list reaches.
FIRST_SEED_LISTS = dv/unit/tio/tests.list dv/system/tests.list
ALL_SEED_TESTS = tio_backpressure
# Tests that reach no line, branch or cover-point bin under Verilator that the other runs of
# make coverage miss. They cost up to twelve times as much CPU under Verilator as in the
# simulator, so they run in the simulator alone, every seed. The alu, lclk and main csr
# builds and those of the pdelay dispatch, guard and slots testbenches are then not made. A
# test that comes to reach a point no other run reaches must leave this list.
SIMULATOR_TESTS = sys_regs sys_axil sys_lclk sys_counters sys_reset_core sys_link sys_relay_next \
  sys_relay_timeout sys_gm_change sys_fallback_clear sys_trigger_write \
  msg_timers msg_timer_grid tio_basic tio_step tio_overload alu_burst alu_corners alu_random \
  alu_reset csr_axil csr_counters csr_fallback_clear csr_irq csr_latency_hold csr_regs csr_reset \
  pdelay_dispatch_burst pdelay_dispatch_wire lclk_basic formal_msg_guard formal_slots
SEED_SPLIT = FIRST_SEED_LISTS="$(FIRST_SEED_LISTS)" ALL_SEED_TESTS="$(ALL_SEED_TESTS)" \
  SIMULATOR_TESTS="$(SIMULATOR_TESTS)"
test-top:
	mkdir -p $(BUILD)/test
	$(SEED_SPLIT) python3 dv/coverage/simulator_runs.py $(BUILD)/test/simulator_runs.list $(COVERAGE_LISTS)
	BUILD_DIR=$(BUILD) COVER_POINT_RUNS="$(COVER_POINT_RUNS)" \
	  TEST_LIST="dv/net/tests.list dv/top/tests.list $(SIMULATOR_ONLY_LISTS) $(BUILD)/test/simulator_runs.list" dv/run_tests.sh

# Long forms of the chain tests, both chain suites with every case, and single runs of the cases
test-long:
	BUILD_DIR=$(BUILD)/long TEST_LIST=dv/top/tests_long.list dv/run_tests.sh

# Both chain suites with every case, of which CI runs the short forms. Outside CI.
test-suites:
	BUILD_DIR=$(BUILD)/suites TEST_LIST=dv/top/tests_long.list TESTS="chain_suite onestep_suite" dv/run_tests.sh

# Seeds 2 and 3 of the randomized system tests, of which CI runs seed 1. Outside CI.
test-stress:
	BUILD_DIR=$(BUILD)/stress TEST_LIST=dv/system/tests_stress_long.list dv/run_tests.sh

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
# the routed netlist equals it, the proof of the RTL against it unit by unit,
# the netlist's reset from unknown state, and the chain test with instance B
# as the netlist. The netlist keeps every module's ports, so one netlist
# links the RTL to the layout. Every step runs, and the target fails if any
# of them fails. Outside CI.
PNR_NETLIST = $(BUILD)/synth/$(TOP).v
ROUTED = $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v
APART_UNITS = wc_rx_dispatch
pnr: synth
	mkdir -p $(BUILD)/gate
	status=0; \
	$(PNR_RUN) $(TOP) $(PNR_NETLIST) $(SDC) $(BUILD)/pnr || status=1; \
	GOLDEN_NETLIST=$(PNR_NETLIST) $(PNR_EQUIV_RUN) $(TOP) $(FILELIST) $(ROUTED) - $(BUILD)/pnr/equiv_netlist || status=1; \
	EQUIV_APART="$(APART_UNITS)" $(UNIT_EQUIV_RUN) $(TOP) $(FILELIST) $(PNR_NETLIST) $(BUILD)/synth/stages $(BUILD)/pnr/equiv_units || status=1; \
	$(GATE_SIM_RUN) $(PNR_NETLIST) tb_gate_reset 1 $(BUILD)/gate/reset.log +incdir+dv/tb dv/system/sys_clocks.sv dv/gate/tb_gate_reset.sv || status=1; \
	GATE_SUFFIX=_netlist $(GATE_SIM_RUN) $(PNR_NETLIST) tb_wc_chain 1 $(BUILD)/gate/chain.log -f dv/gate/chain_netlist.f +test=gate_chain +dump_root=$(BUILD)/gate || status=1; \
	exit $$status

# The chain test with instance B as the synthesized netlist (NETLIST, by default
# that of make synth) and A as RTL, about 1,400 CPU seconds. Outside CI.
NETLIST ?= $(BUILD)/synth/$(TOP).v
gate-chain:
	mkdir -p $(BUILD)/gate
	GATE_SUFFIX=_netlist $(GATE_SIM_RUN) $(NETLIST) tb_wc_chain 1 $(BUILD)/gate/chain.log -f dv/gate/chain_netlist.f +test=gate_chain +dump_root=$(BUILD)/gate

# Coverage of the unit, formal-simulation and system lists under Verilator, with the cover
# point samples of the simulator's suite runs, which make test or make test-top leaves in
# $(BUILD)/test. Exits 1 when only a target is missed and 2 when anything broke.
COVERAGE_ENV = COVERAGE_DIR=$(BUILD)/coverage TEST_LIST="$(COVERAGE_LISTS)" $(SEED_SPLIT) \
  SIMULATOR_LOGS="$(COVER_POINT_RUNS:%=$(BUILD)/test/%.s1.log)"
coverage:
	$(COVERAGE_ENV) dv/coverage/run_coverage.sh

coverage-runs:
	$(COVERAGE_ENV) dv/coverage/run_coverage.sh runs

coverage-report:
	$(COVERAGE_ENV) dv/coverage/run_coverage.sh report

# Every proof, and every fault against its proof and its simulation, but for the proofs of
# the Sync pairing faults and of each pairing property alone, which make formal-long runs
# outside CI
formal:
	BUILD_DIR=$(BUILD) dv/formal/run_formal.py

formal-long:
	BUILD_DIR=$(BUILD) dv/formal/run_formal.py long

mutants:
	python3 dv/mutants/mutants.py run --record

clean:
	rm -rf $(BUILD)
