# ============================================================================
# Makefile : lint, test, elaboration and mutation runs
# ============================================================================

include tools/tools.mk
include tools/pnr.mk

PYTHON      ?= python3
BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
SAMPLE_WS   ?= 16 14 12
RTL_LIST     = rtl/pcpm.f
# Units built but not yet instantiated in the top
LINT_UNIT_TOPS =
export SIM_TEMPLATE SIM_BUILD_TEMPLATE SIM_RANDOM_INIT

.PHONY: all ci lint test elab coverage mutants mutants-draw model ber-model ber-hw ber-hw-long test-ratio hold-hw hold-hw-ratios ber-impair ber-impair-mid ber-impair-long ber-coast analysis ted-periodic acq-trials ebn0 ebn0-range regs formal synth synth-margin clean

all: ci

# Each target of ci in turn, with one line of wall and CPU time each in
# CI_TIMES, printed again at the end
CI_TARGETS   = lint test elab formal mutants coverage
CI_TIMES    ?= $(BUILD)/ci_times.txt

ci:
	@mkdir -p $(BUILD) && rm -f $(CI_TIMES)
	@for target in $(CI_TARGETS); do \
	  $(PYTHON) scripts/timed.py --name $$target --log $(CI_TIMES) -- \
	    $(MAKE) --no-print-directory $$target || exit 1; \
	done; cat $(CI_TIMES)

# ----------------------------------------------------------------------------
# Lint, each shipped build
# ----------------------------------------------------------------------------
lint:
	@for width in $(SAMPLE_WS); do \
	  echo "lint: Verilator, SAMPLE_W=$$width"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_LIST) \
	    --top-module pcpm_top -GSAMPLE_W=$$width || exit 1; \
	  echo "lint: slang, SAMPLE_W=$$width"; \
	  slang -q -f $(RTL_LIST) --top pcpm_top -GSAMPLE_W=$$width \
	    -Wextra --error-limit 50 || exit 1; \
	done
	@for top in $(LINT_UNIT_TOPS); do \
	  echo "lint: Verilator and slang, $$top"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_LIST) --top-module $$top || exit 1; \
	  slang -q -f $(RTL_LIST) --top $$top -Wextra --error-limit 50 || exit 1; \
	done
	@echo "lint: clean"

# ----------------------------------------------------------------------------
# Self-checking simulations
# ----------------------------------------------------------------------------
# The parts of test log their times too, as test:NAME
TEST_PARTS   = ber-hw ber-impair acq-trials ebn0

test: regs model
	$(PYTHON) scripts/timed.py --name test:simulations --log $(CI_TIMES) -- \
	  $(PYTHON) scripts/run_tests.py --seed $(SEED) --jobs $(JOBS) --build $(BUILD)/test
	@for part in $(TEST_PARTS); do \
	  $(PYTHON) scripts/timed.py --name test:$$part --log $(CI_TIMES) -- \
	    $(MAKE) --no-print-directory $$part || exit 1; \
	done

regs:
	$(PYTHON) scripts/check_regs_header.py

model:
	$(PYTHON) dv/model/test_model.py

# Analyses of the reference model: FLL self-noise, symbol-phase search,
# Farrow folding loss, the trellis-scored acquisition, the clock-error drift
# through its search, the Eb/N0 estimate, the offset, timing and data
# ambiguity of periodic and framed payloads, the cost of blanked impulse
# bursts, the blanker on clipped bursts, AGC settling, the hold test in
# TRACK, the referenced timing detector and seeded threshold cold starts
# through the acquisition controller
analysis:
	$(PYTHON) dv/model/analysis_agc.py
	$(PYTHON) dv/model/analysis_dc.py
	$(PYTHON) dv/model/analysis_fll.py
	$(PYTHON) dv/model/analysis_search.py
	$(PYTHON) dv/model/analysis_farrow.py
	$(PYTHON) dv/model/analysis_acq.py
	$(PYTHON) dv/model/analysis_clock.py
	$(PYTHON) dv/model/analysis_qm.py
	$(PYTHON) dv/model/analysis_patterns.py
	$(PYTHON) dv/model/analysis_bursts.py
	$(PYTHON) dv/model/analysis_hold.py
	$(PYTHON) dv/model/analysis_ted.py
	$(PYTHON) dv/model/analysis_threshold.py

# Timing detector on every released payload of period four, and the closed
# timing loop from the lock point over framed 0x02 and random data
ted-periodic:
	$(PYTHON) dv/model/analysis_ted.py --part released
	$(PYTHON) dv/model/analysis_ted.py --part hold

# Seeded acquisition trials of the top level: cold starts at 30 dB and at the
# threshold Eb/N0, dropouts, noise alone and the corner cases. ACQ_SETS picks
# other sets, such as threshold_fll_on and relock_fll_on.
acq-trials:
	$(PYTHON) scripts/acq_trials.py --build $(BUILD)/acq --jobs $(JOBS) $(if $(ACQ_SETS),--sets $(ACQ_SETS))

# Top-level BER at the float model's 1e-3 point and 0.4 dB above, 200,000
# bits per point, on three seeds
ber-hw:
	$(PYTHON) scripts/ber_hw.py --build $(BUILD)/ber --jobs $(JOBS)

# Long BER rows at 288 input samples per symbol; outside make test
test-ratio:
	$(PYTHON) scripts/run_tests.py --list dv/tests_ratio.list --build $(BUILD)/test-ratio --jobs $(JOBS)

# The same on seeds 4 to 6, against the same target; outside make test
ber-hw-long:
	$(PYTHON) scripts/ber_hw.py --seeds 4 5 6 --build $(BUILD)/ber-long --jobs $(JOBS)

# Loss increments of the top level on three seeds per pair (a BER run at the
# float point, noise alone and a relock trial), against the model's table,
# with the late and false-loss rates of the loss statistic; outside make test.
# HOLD_RATIO=low, high or cic runs the lowest or highest Farrow input ratio
# of the rate plan (4 and 7.9 samples per symbol) or 16 samples per symbol
# through CIC 2 and the half-band instead of the default link, and
# hold-hw-ratios runs all three, judged against the rates of the interface
# specification's loss of lock section; outside make test
hold-hw:
	$(PYTHON) scripts/hold_hw.py --build $(BUILD)/hold --jobs $(JOBS) $(if $(HOLD_RATIO),--ratio $(HOLD_RATIO))

hold-hw-ratios:
	@status=0; for ratio in low high cic; do \
	  $(PYTHON) scripts/hold_hw.py --ratio $$ratio --build $(BUILD)/hold --jobs $(JOBS) || status=1; \
	done; exit $$status

# Top-level Eb/N0 estimate in 0.5 dB steps over the float model's BER 1e-2
# to 1e-6 span of each index pair, within 1 dB of the channel
ebn0:
	$(PYTHON) scripts/ebn0_sweep.py --build $(BUILD)/ebn0 --jobs $(JOBS)

# The span table read by ebn0, written by the reference model
ebn0-range:
	cd dv/model && $(PYTHON) ebn0_range.py > ebn0_range.txt

# Top-level BER at the float model's 1e-3 point with clipping, DC offset and
# impulse bursts, against the same seed and bits clean. The clean runs are
# those of ber-hw at the float point, read from its folder when it has run
# on the same sources.
ber-impair:
	$(PYTHON) scripts/ber_impair.py --build $(BUILD)/impair --reuse $(BUILD)/ber --jobs $(JOBS)

# The same at 16 samples per symbol through the CIC, and the long run of 480
# bursts per pair that counts losses of lock; neither runs in make test
ber-impair-mid:
	$(PYTHON) scripts/ber_impair.py --rate mid --build $(BUILD)/impair --jobs $(JOBS)

ber-impair-long:
	$(PYTHON) scripts/ber_impair.py --long --build $(BUILD)/impair-long --jobs $(JOBS)

# Top-level BER of idle and fill payloads between random frames at the float
# model's 1e-3 point, three seeds per pair; outside make test
ber-coast:
	$(PYTHON) scripts/ber_coast.py --build $(BUILD)/coast --jobs $(JOBS)

# Float BER references of the reference model, 200,000 bits per point
ber-model:
	$(PYTHON) dv/model/ber_curves.py --bits 200000

# ----------------------------------------------------------------------------
# Line, branch and cover-point coverage in Verilator
# ----------------------------------------------------------------------------
# Rows start longest first, by the times of make test until coverage has
# timed them itself
coverage:
	$(PYTHON) scripts/coverage.py --seed $(SEED) --jobs $(JOBS) --build $(BUILD)/coverage \
	  --times $(BUILD)/test/times.txt

# ----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
elab:
	$(ELAB_CMD)
	@echo "elab: clean"

# ----------------------------------------------------------------------------
# Formal proofs, one folder of dv/formal each
# ----------------------------------------------------------------------------
formal:
	$(PYTHON) scripts/formal.py --jobs $(JOBS) --build $(BUILD)/formal

# ----------------------------------------------------------------------------
# Mutation testing
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants/mutants.tsv \
	  --units dv/mutants/active_units.txt --build $(BUILD)/mutants --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --table dv/mutants/mutants.tsv \
	  --shares dv/mutants/shares.txt --unit $(UNIT)

# ----------------------------------------------------------------------------
# Synthesis at the slow corner, the top or one unit (UNIT=vit)
# ----------------------------------------------------------------------------
SYNTH_TOP    = $(if $(UNIT),pcpm_$(UNIT),pcpm_top)

synth:
	$(SYNTH_CMD) $(SYNTH_TOP) $(BUILD)/synth/$(SYNTH_TOP)

# The same build with the period cut by the 10% that placement and wires
# need (1739 - 174 ps); its slack is the margin at the real clock
synth-margin:
	SYNTH_PERIOD=1565 $(SYNTH_CMD) $(SYNTH_TOP) $(BUILD)/synth-margin/$(SYNTH_TOP)

# ----------------------------------------------------------------------------
# Sign-off: layout, equivalence and netlist simulation, outside CI
# ----------------------------------------------------------------------------
PNR_BUILD     = $(abspath $(BUILD))/pnr
PNR_SYNTH     = $(PNR_BUILD)/synth
PNR_NETLIST   = $(PNR_SYNTH)/out/pcpm_top.v
PNR_WORK      = $(PNR_BUILD)/flow
PNR_RESULTS   = $(PNR_WORK)/results/asap7/pcpm_top/base
PNR_REPORTS   = $(PNR_WORK)/reports/asap7/pcpm_top/base
PNR_THREADS  ?= 3
# Units kept as modules through synthesis and layout, and proved one by one
PNR_UNITS     = in rsmp nco mf ssp srch vit sync fs reg cap qm
PNR_ARGS      = DESIGN_CONFIG=$(abspath syn/pnr/config.mk) PNR_DIR=$(abspath syn/pnr) \
                PNR_NETLIST=$(PNR_NETLIST) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_THREADS)

.PHONY: pnr pnr-synth pnr-layout pnr-report pnr-retime equiv gate-sim

# Synthesis with a stages folder, the stock flow to a routed layout, and the
# reports judged
pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-report

pnr-synth:
	SYNTH_KEEP_REGISTERS=1 SYNTH_KEEP_MODULES="$(addprefix pcpm_,$(PNR_UNITS))" $(PNR_SYNTH_CMD) pcpm_top $(PNR_SYNTH)/out - - $(PNR_SYNTH)/out/stages

pnr-layout:
	mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && $(PNR_FLOW) $(PNR_ARGS)

pnr-report:
	$(PYTHON) scripts/pnr_report.py --reports $(PNR_REPORTS)

# The routed layout timed again under the current constraints, with reports
# of its own beside the router's violation report
PNR_RETIME    = $(PNR_BUILD)/retime

pnr-retime:
	rm -rf $(PNR_RETIME)
	mkdir -p $(PNR_RETIME)
	cd $(PNR_WORK) && $(PNR_FLOW) $(PNR_ARGS) print-WC_LIB_FILES print-BC_LIB_FILES > $(PNR_RETIME)/libraries.txt
	CORNERS="WC BC" \
	WC_LIB_FILES="$$(sed -n 's/^WC_LIB_FILES: //p' $(PNR_RETIME)/libraries.txt)" \
	BC_LIB_FILES="$$(sed -n 's/^BC_LIB_FILES: //p' $(PNR_RETIME)/libraries.txt)" \
	ODB_FILE=$(PNR_RESULTS)/6_final.odb SPEF_FILE=$(PNR_RESULTS)/6_final.spef \
	SDC_FILE=$(abspath syn/pnr/pcpm_top.sdc) PNR_DIR=$(abspath syn/pnr) REPORTS_DIR=$(PNR_RETIME) \
	NUM_CORES=$(PNR_THREADS) \
	  $(PNR_TCL_CMD) syn/pnr/retime.tcl > $(PNR_RETIME)/retime.log 2>&1
	cp $(PNR_REPORTS)/5_route_drc.rpt $(PNR_RETIME)/
	$(PYTHON) scripts/pnr_report.py --reports $(PNR_RETIME)

# Each unit of the routed netlist against its RTL, macros compared at their
# pins, then the top with the units as boxes; EQUIV_NETLIST picks another
# netlist, such as the synthesized one
PNR_EQUIV     = $(PNR_BUILD)/equiv
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQUIV_THREADS ?= 1
EQUIV_BUDGET  ?= 1800

equiv:
	rm -rf $(PNR_EQUIV)
	$(EQUIV_UNITS_CMD) $(PNR_EQUIV) $(EQUIV_NETLIST) $(EQUIV_THREADS) $(EQUIV_BUDGET) \
	  $(addprefix pcpm_,$(PNR_UNITS)) pcpm_top

# One top-level test on the routed netlist from X, with the kit's cell
# models; GATE_NETLIST picks another netlist, such as the synthesized one
GATE_TEST    ?= e2e_idx0
GATE_NETLIST ?= $(PNR_RESULTS)/6_final.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-sim:
	test -f $(GATE_NETLIST)
	mkdir -p $(PNR_BUILD)
	$(GATE_SIM_CMD) --timescale 1ns/1ps -f dv/gate/files.f $(GATE_CELLS) $(GATE_NETLIST) \
	  --top pcpm_tb --seed $(SEED) +SEED=$(SEED) +TEST=$(GATE_TEST) $(GATE_ARGS) \
	  > $(PNR_BUILD)/gate_sim.log 2>&1; status=$$?; tail -n 20 $(PNR_BUILD)/gate_sim.log; \
	  test $$status -eq 0 && grep -q "^gate: reset release" $(PNR_BUILD)/gate_sim.log && \
	  grep -Eq "^[1-9][0-9]* passed, 0 failed" $(PNR_BUILD)/gate_sim.log

clean:
	rm -rf $(BUILD) obj_dir
