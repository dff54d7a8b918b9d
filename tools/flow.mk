# tool commands of the flow; the Makefile calls these and names no tool itself

# simulator
SIM ?= poppy
SIM_TIMEOUT ?= 900

# $(call sim_cmd,FILELIST,TOP,SEED,BUILD_NUMBER,EXTRA_ARGS)
sim_cmd = $(SIM) sim -F $(1) --top $(2) --seed $(3) +define+FL_BUILD=$(4) +seed=$(3) $(5)

# random two-state start of the design for the random initial state tests
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module $(TOP)

# log lines that fail a run: errors, fatals and failed assertions
SIM_FAIL_PATTERN := ^(ERROR|FATAL)|Error|TEST FAILED|AssertFail

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB ?= gatesyn

# $(call elab_cmd,TOP,BUILD_NUMBER,FILELIST)
elab_cmd = $(ELAB) lint --top $(1) --rules chip --no-latches -G BUILD=$(2) -F $(3)

# any of these in the log is a finding
ELAB_FINDING_PATTERN := ^(Warning|Error|ERROR|FATAL)

# synthesis, driven by tools/synth.tcl and the FL_* variables it reads
SYNTH ?= gatesyn
synth_cmd = $(SYNTH) $(FLOW_TOOLS)/synth.tcl

# place and route runs the stock flow with this executable in place of openroad
PNR_EXE ?= /usr/local/bin/laypnr

# equivalence of netlists against the rtl
EQUIV ?= eqcheck
equiv_cmd = $(EQUIV) --config $(1)

FLOW_TOOLS := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# tools that ci needs, and every tool of the flow
CI_COMMANDS := $(SIM) $(ELAB)
FLOW_COMMANDS := $(SIM) $(ELAB) $(SYNTH) $(PNR_EXE) $(EQUIV)
