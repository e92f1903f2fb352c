# =============================================================================
# Makefile : lint, elaboration, tests, proofs, mutants and the ASAP7 flow
# =============================================================================

PYTHON    ?= python3
RTL       ?= rtl
BUILD     ?= build
BLOCKS    := tq_pfc tq_jetmet tq_pvfind
FLOW_HOME ?= /opt/orfs/flow
TIMES     ?= $(BUILD)/times.log

# abc can hang under a long TMPDIR
export TMPDIR := /tmp

# lint-<block> and elab-<block> are pattern rules, so they stay off .PHONY
.PHONY: all lint elab test formal coverage mutants synth pnr clean

all: lint elab test

# Under make -j the long targets wait for lint and elab when those are goals
# too, so that a design that does not build stops the run early. Their own
# jobs share make's job slots.
test formal mutants coverage: | $(filter lint elab,$(MAKECMDGOALS))

# -----------------------------------------------------------------------------
# Target times
# -----------------------------------------------------------------------------
# $(call timed,command) runs the command in one shell, prints its wall time
# and appends the target, start and end time and exit code to $(TIMES)
NOW   = date +%s.%N
timed = @mkdir -p $(dir $(TIMES)); echo '$(strip $(1))'; start=$$($(NOW)); \
        ( $(1) ); status=$$?; end=$$($(NOW)); \
        echo "$@ $$start $$end $$status" >> $(TIMES); \
        awk -v s=$$start -v e=$$end 'BEGIN { printf "make: $@ %.1f s\n", e - s }'; \
        exit $$status

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# A block without waivers has no .vlt file.
lint: $(addprefix lint-,$(BLOCKS))

lint-%:
	$(call timed,verilator --lint-only -Wall -I$(RTL) $(wildcard $(RTL)/$*.vlt) \
	  -F $(RTL)/$*.f --top-module $* && \
	  slang -I$(RTL) -F $(RTL)/$*.f --top $* -Wextra -Werror -q)

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
# Yosys exits on the first error, so its status is left to check_elab.py,
# which reads the log.
elab: $(addprefix elab-,$(BLOCKS))

elab-%:
	$(call timed,mkdir -p $(BUILD)/elab && rm -f $(BUILD)/elab/$*.log && \
	  { RTL=$(RTL) TOP=$* yosys -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl > /dev/null; \
	  $(PYTHON) scripts/check_elab.py $(BUILD)/elab/$*.log; })

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# make test runs the coverage benches with coverage and keeps their data with
# a record of the sources it ran on. make coverage reports from that data
# while the record matches and runs the benches whose data is missing or
# stale, so it comes after make test when both are goals.
test:
	$(call timed,$(PYTHON) scripts/run_benches.py)

coverage: | $(filter test all,$(MAKECMDGOALS))
	$(call timed,$(PYTHON) scripts/run_benches.py --coverage)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
formal:
	$(call timed,$(PYTHON) scripts/run_formal.py)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(call timed,$(PYTHON) scripts/mutants.py run)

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
GATES_HOME_tq_pvfind = $(abspath $(BUILD)/gates_pv)
GATES_RUN_tq_pfc     = dv/gates/run_gates.py
GATES_RUN_tq_jetmet  = dv/gates/run_jm_gates.py
GATES_RUN_tq_pvfind  = dv/gates/run_pv_gates.py
GATES_HOME           = $(GATES_HOME_$(BLOCK))
GATES_NET            = $(GATES_HOME)/results/asap7/$(BLOCK)/base/1_2_yosys.v

.PHONY: gates

gates:
	$(if $(GATES_RUN_$(BLOCK)),,$(error make gates has no netlist run for BLOCK=$(BLOCK)))
	$(MAKE) -C $(FLOW_HOME) --no-print-directory DESIGN_CONFIG=$(abspath syn/$(BLOCK)/config.mk) \
	        RTL_DIR=$(abspath $(RTL)) WORK_HOME=$(GATES_HOME) TQ_SIZE=reduced TQ_UNIT= synth
	$(PYTHON) $(GATES_RUN_$(BLOCK)) $(GATES_NET) --build $(GATES_HOME)/sim \
	        --flow-home $(FLOW_HOME)
