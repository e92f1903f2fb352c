# =============================================================================
# Makefile : lint, elaboration, tests, proofs, mutants and the ASAP7 flow
# =============================================================================

PYTHON    ?= python3
RTL       ?= rtl
BUILD     ?= build
TOP       := tq_pfc
FILELIST  := $(RTL)/tq_pfc.f
FLOW_HOME ?= /opt/orfs/flow

# abc can hang under a long TMPDIR
export TMPDIR := /tmp

.PHONY: all lint elab test formal coverage mutants synth pnr clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -I$(RTL) $(RTL)/tq_pfc.vlt -F $(FILELIST) --top-module $(TOP)
	slang -I$(RTL) -F $(FILELIST) --top $(TOP) -Wextra -Werror -q

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/elab.log
	-RTL=$(RTL) TOP=$(TOP) yosys -q -l $(BUILD)/elab/elab.log -c scripts/elab.tcl > /dev/null
	$(PYTHON) scripts/check_elab.py $(BUILD)/elab/elab.log

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test:
	$(PYTHON) scripts/run_benches.py

coverage:
	$(PYTHON) scripts/run_benches.py --coverage

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
formal:
	$(PYTHON) scripts/run_formal.py

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run

# -----------------------------------------------------------------------------
# ASAP7 flow
# -----------------------------------------------------------------------------
ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
       DESIGN_CONFIG=$(abspath syn/config.mk) RTL_DIR=$(abspath $(RTL))

synth:
	$(ORFS) WORK_HOME=$(abspath $(BUILD)/syn) synth
	$(ORFS) WORK_HOME=$(abspath $(BUILD)/syn) run RUN_SCRIPT=$(abspath syn/sta.tcl) \
	        RUN_LOG_NAME_STEM=sta_synth
	$(PYTHON) syn/report.py $(BUILD)/syn

pnr:
	$(ORFS) WORK_HOME=$(abspath $(BUILD)/pnr) TQ_SIZE=reduced
	$(PYTHON) syn/report.py --pnr $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
