# Shangqiu-PTP build and test targets

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := oc bc
LINT_WAIVERS := -Wno-DECLFILENAME

.PHONY: all lint test coverage elab mutants mutants-ci formal synth synth-units pnr gate gate-sim gate-reset clean

SYNTH_UNITS := pcs mac ptp esmc tod dmtd delay servo regs host_tx host_rx fault_mgr port_sel tc
# layout order, smallest first
PNR_UNITS ?= dmtd esmc pcs host_tx host_rx tod mac servo ptp regs fault_mgr port_sel delay tc

all: lint test elab

lint:
	@for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -Irtl/common -f rtl/sq_ptp_$$b.f --top-module sq_ptp_top || exit 1; \
	  echo "slang $$b"; \
	  slang --quiet -Irtl/common -f rtl/sq_ptp_$$b.f --top sq_ptp_top || exit 1; \
	done
	@echo "register header"
	$(PYTHON) sw/gen_regs.py --check

test:
	$(PYTHON) dv/run_tests.py -j $(JOBS)

# reads the coverage data of the last make test, so it runs after it
coverage:
	$(PYTHON) dv/coverage.py

elab:
	@for b in $(BUILDS); do \
	  echo "yosys elab $$b"; \
	  SQ_BUILD=$$b yosys -q -c syn/elab.tcl || exit 1; \
	done

mutants:
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run_mutants.py --ci -j $(JOBS)

formal:
	dv/formal/run_formal.sh

synth:
	syn/synth.sh oc
	syn/synth.sh bc

synth-units:
	@for d in $(SYNTH_UNITS); do syn/synth.sh $$d || exit 1; done

pnr:
	@for d in $(PNR_UNITS); do syn/pnr.sh $$d || exit 1; done

gate: gate-sim gate-reset

gate-sim:
	$(PYTHON) dv/gate/gate_sim.py

gate-reset:
	dv/gate/run_gate_reset.sh

clean:
	rm -rf build
