SHELL := /bin/bash
BUILDS := large small
# units linted and elaborated on their own until the top is wired
TOPS ?= zk_demod
FAKERAM_LIBS := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib)
# the clock gates instantiate the sequential library's ICG cell
SEQ_LIB := $(firstword $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_*.lib*))
# and the reset masks its AND gate
SIMPLE_LIB := $(firstword $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_*.lib*))

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint.vlt
# package contents are shared, so each unit uses only part of them, and until the
# top is wired each unit is linted alone, so the other modules count as unused
SLANG := slang --quiet -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-package-subroutine -Wno-unused-wildcard-import -Wno-unused-def

.PHONY: all lint lint-unit test test-long test-xinit coverage elab power-flops mutants formal formal-ci synth pnr pnr-report gate sync-lock clean

all: lint test elab

lint:
	@set -e; for b in $(BUILDS); do for t in $(TOPS); do \
	  echo "lint $$b $$t"; \
	  $(VERILATOR_LINT) -f rtl/zk_demod_$$b.f -f rtl/sim_macros.f --top-module $$t; \
	  $(SLANG) -f rtl/zk_demod_$$b.f -f rtl/sim_macros.f --top $$t; \
	done; done

lint-unit:
	$(VERILATOR_LINT) -f rtl/zk_demod_$(or $(BUILD),large).f -f rtl/sim_macros.f --top-module $(UNIT)
	$(SLANG) -f rtl/zk_demod_$(or $(BUILD),large).f -f rtl/sim_macros.f --top $(UNIT)

# the wall-clock limit only catches a hung simulator, because every test has its
# own clock budget, so it allows for a loaded machine
test:
	@mkdir -p build
	python3 dv/run_tests.py --timeout 3600 $(BENCH) | tee build/test-summary.txt; exit $${PIPESTATUS[0]}

# the CI tests and the long runs beside them
test-long:
	@mkdir -p build
	python3 dv/run_tests.py --long --timeout 7200 $(BENCH) | tee build/test-long-summary.txt; exit $${PIPESTATUS[0]}

# the CI top tests again from two other seeds of the random initial state
XINIT_SEEDS ?= 1001 2002
XINIT_TESTS ?= zk_demod zk_demod_small
test-xinit:
	@mkdir -p build
	python3 dv/run_tests.py $(addprefix --reset-seed ,$(XINIT_SEEDS)) --timeout 7200 $(if $(JOBS),--jobs $(JOBS)) \
	  $(XINIT_TESTS) | tee build/test-xinit-summary.txt; exit $${PIPESTATUS[0]}

# line, branch and cover-point coverage over the CI tests of every bench
coverage:
	@mkdir -p build/cov
	python3 dv/run_tests.py --coverage --timeout 7200 $(if $(JOBS),--jobs $(JOBS)) $(BENCH) \
	  | tee build/cov/test-summary.txt; tests=$${PIPESTATUS[0]}; \
	  python3 dv/coverage.py build/cov; report=$$?; exit $$((tests || report))

elab:
	@test -n "$(FAKERAM_LIBS)" || { echo "elab: no ASAP7 fakeram Liberty files under FLOW_HOME"; exit 1; }
	@test -n "$(SEQ_LIB)" || { echo "elab: no ASAP7 sequential Liberty file under FLOW_HOME"; exit 1; }
	@test -n "$(SIMPLE_LIB)" || { echo "elab: no ASAP7 combinational Liberty file under FLOW_HOME"; exit 1; }
	@mkdir -p build/elab
	@set -e; for b in $(BUILDS); do for t in $(TOPS); do \
	  echo "elab $$b $$t"; \
	  yosys -q -l build/elab/$$b-$$t.log -p " \
	    $(foreach l,$(SEQ_LIB) $(SIMPLE_LIB) $(FAKERAM_LIBS),read_liberty -lib $(l);) \
	    read_slang -D SYNTHESIS -f rtl/zk_demod_$$b.f --top $$t; \
	    hierarchy -top $$t; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch* t:\$$adlatch* t:\$$dlatchsr* t:\$$sr; \
	    check -assert"; \
	done; done

# the committed flop tables of the power count must match the RTL
power-flops:
	python3 dv/power/flops.py --check

clean:
	rm -rf build

mutants:
	python3 dv/mutants/run.py

# every proof runs, and any failed, undecided or broken task fails the target at the end;
# PROOFS picks some (CI leaves out the zk_ts pool and zk_tdi proofs, which take most of an hour)
PROOFS ?= $(wildcard formal/*/*.sby)
FORMAL_CI := formal/vit/vit.sby formal/tmcc/tmcc_switch.sby formal/ts/ts_sender.sby formal/ts/ts_input.sby \
  formal/fft/order.sby formal/mutants/m07.sby

formal:
	@status=0; for f in $(PROOFS); do \
	  echo "formal $$f"; \
	  (cd $$(dirname $$f) && sby -f --prefix $(CURDIR)/build/formal/$$(basename $$f .sby) $$(basename $$f)) \
	    || { echo "formal $$f failed"; status=1; }; \
	done; exit $$status

formal-ci:
	$(MAKE) formal PROOFS="$(FORMAL_CI)"

synth:
	syn/synth.sh $(UNITS)

# layout of one unit through the whole flow: make pnr UNIT=zk_vit [BUILD=small] [NUM_CORES=4]
PNR_NAME = $(UNIT)_$(or $(BUILD),large)
PNR_WORK ?= build/pnr/$(PNR_NAME)
NUM_CORES ?= $(shell nproc)

pnr:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr
	@echo "pnr $(PNR_NAME), log build/pnr/$(PNR_NAME).log"
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk UNIT=$(UNIT) \
	  BUILD=$(or $(BUILD),large) WORK_HOME=$(abspath $(PNR_WORK)) NUM_CORES=$(NUM_CORES) \
	  > build/pnr/$(PNR_NAME).log 2>&1 || { tail -20 build/pnr/$(PNR_NAME).log; exit 1; }
	python3 syn/pnr_report.py --unit $(UNIT) --build $(or $(BUILD),large) --work $(PNR_WORK)

# the checks of make pnr on a finished flow run, PNR_WORK naming its WORK_HOME
pnr-report:
	@test -n "$(UNIT)" || { echo "pnr-report: give UNIT=<module>"; exit 1; }
	python3 syn/pnr_report.py --unit $(UNIT) --build $(or $(BUILD),large) --work $(PNR_WORK)

# one bench test replayed on the netlist of make synth UNITS=<unit>, from X:
# make gate [UNIT=zk_vit|zk_rs] [BUILD=small]
gate:
	python3 dv/gate/run.py --unit $(or $(UNIT),zk_vit) --build $(or $(BUILD),large)

# BER crossings of the double-precision receiver and the bit-true chain, and
# the DR-01 range figures; model only and outside CI, since it needs hours of CPU
.PHONY: ber
ber:
	python3 dv/model/ber.py --out build/ber

# BER after Viterbi of the bit-true chain with the averaged CSI reference and
# the per-symbol one, over a flat fade and in AWGN; model only, about half an
# hour on two cores
.PHONY: csi-fade
csi-fade:
	python3 dv/model/csi_fade.py --out build/csi_fade --jobs 2

# GI lock of the zk_sync model over 20,000 symbols 1 dB below the QPSK 1/2
# crossing, in mode 1 at every guard and mode 3 at GI 1/32; model only, a few
# minutes on two cores
.PHONY: sync-lock
sync-lock:
	python3 dv/model/sync_lock.py --out build/sync_lock --jobs 2

# integer offset search of the zk_pilot model at the bit-true QPSK 1/2 crossing and 1 dB
# below, small build in modes 1 to 3 and large build in mode 1; model only, about half an
# hour on two cores
.PHONY: offset-search
offset-search:
	python3 dv/model/offset_search.py --out build/offset_search --jobs 2

# SP phase search of the zk_pilot model with the layouts unknown, thirteen differential
# segments or one coherent segment, from 3 dB C/N to no noise; model only, about an hour
# on two cores
.PHONY: sp-search
sp-search:
	python3 dv/model/sp_search.py --out build/sp_search --jobs 2
