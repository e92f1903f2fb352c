# =============================================================================
# Makefile : lint, elaboration, tests, proofs, mutants and the ASAP7 flow
# =============================================================================

PYTHON    ?= python3
RTL       ?= rtl
BUILD     ?= build
BLOCKS    := tq_pfc tq_jetmet
FLOW_HOME ?= /opt/orfs/flow

# abc can hang under a long TMPDIR
export TMPDIR := /tmp

# lint-<block> and elab-<block> are pattern rules, so they stay off .PHONY
.PHONY: all lint elab test formal coverage mutants synth pnr clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BLOCKS))

lint-%:
	verilator --lint-only -Wall -I$(RTL) $(RTL)/$*.vlt -F $(RTL)/$*.f --top-module $*
	slang -I$(RTL) -F $(RTL)/$*.f --top $* -Wextra -Werror -q

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BLOCKS))

elab-%:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/$*.log
	-RTL=$(RTL) TOP=$* yosys -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl > /dev/null
	$(PYTHON) scripts/check_elab.py $(BUILD)/elab/$*.log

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
# UNIT lays out one unit of the block alone, as its module name, and SIZE
# names the set of layout capacities in the block's config.mk
BLOCK  ?= tq_pfc
UNIT   ?=
SIZE   ?= reduced
DESIGN  = $(if $(UNIT),$(UNIT),$(BLOCK))
ORFS    = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
          DESIGN_CONFIG=$(abspath syn/$(BLOCK)/config.mk) RTL_DIR=$(abspath $(RTL))
SYNTH   = $(ORFS) WORK_HOME=$(abspath $(BUILD)/syn)
LAYOUT  = $(ORFS) WORK_HOME=$(abspath $(BUILD)/pnr/$(DESIGN)) TQ_SIZE=$(SIZE) TQ_UNIT=$(UNIT)

synth:
	$(SYNTH) synth
	$(SYNTH) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta_synth
	$(PYTHON) syn/report.py synth $(BLOCK) $(BUILD)/syn

pnr:
	$(LAYOUT)
	$(LAYOUT) run RUN_SCRIPT=$(abspath syn/signoff.tcl) RUN_LOG_NAME_STEM=6_signoff
	$(PYTHON) syn/report.py pnr $(DESIGN) $(BUILD)/pnr/$(DESIGN) --size $(SIZE)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# The reduced netlist of make pnr, simulated in Icarus on the ASAP7 cell models.
# BLOCK picks the block, tq_pfc by default.
GATES_HOME_tq_pfc    = $(abspath $(BUILD)/gates)
GATES_HOME_tq_jetmet = $(abspath $(BUILD)/gates_jm)
GATES_RUN_tq_pfc     = dv/gates/run_gates.py
GATES_RUN_tq_jetmet  = dv/gates/run_jm_gates.py
GATES_HOME           = $(GATES_HOME_$(BLOCK))
GATES_NET            = $(GATES_HOME)/results/asap7/$(BLOCK)/base/1_2_yosys.v

.PHONY: gates

gates:
	$(if $(GATES_RUN_$(BLOCK)),,$(error make gates has no netlist run for BLOCK=$(BLOCK)))
	$(MAKE) -C $(FLOW_HOME) --no-print-directory DESIGN_CONFIG=$(abspath syn/$(BLOCK)/config.mk) \
	        RTL_DIR=$(abspath $(RTL)) WORK_HOME=$(GATES_HOME) TQ_SIZE=reduced TQ_UNIT= synth
	$(PYTHON) $(GATES_RUN_$(BLOCK)) $(GATES_NET) --build $(GATES_HOME)/sim \
	        --flow-home $(FLOW_HOME)
