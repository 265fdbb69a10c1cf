SYNTH ?= gatesyn

# synthesis lint
# Refuses latches, combinational loops, and undriven or multiply driven nets. Clock gate
# wrappers are black boxes because their cell is a latch by design.
# $(1) top, $(2) parameters as NAME=VALUE, $(3) sources and -f lists
SYNTH_LINT = $(SYNTH) lint --top $(1) --rules chip --no-latches \
  $(addprefix --blackbox ,$(CLOCK_GATES)) $(addprefix -G,$(2)) $(3)

# simulator for the concurrent assertions of the formal harnesses
ASSERT_SIM ?= poppy

# Compiles and runs a testbench at once. It exits nonzero on $error, $fatal or a failed
# concurrent assertion.
# $(1) top, $(2) sources and -f lists, $(3) plusargs
ASSERT_SIM_RUN = $(ASSERT_SIM) sim $(2) --top $(1) $(3)

# commands that the targets above need on PATH
TOOL_COMMANDS := $(SYNTH) $(ASSERT_SIM)

# synthesis of a whole design on the platform libraries, with the settings in the SYN_* variables
SYNTH_RUN = $(SYNTH) tools/synth.tcl

# unit synthesis for layout, with the stages that the equivalence check takes as hints
# $(1) top, $(2) output folder, $(3) libraries with the standard cells first, $(4) LEF files,
# $(5) cells not to use, $(6) constraints, $(7) defines, $(8) file list, $(9) threads,
# $(10) parameters as NAME=VALUE
UNIT_SYNTH = $(SYNTH) --top $(1) $(addprefix --lib ,$(3)) $(addprefix --lef ,$(4)) \
  $(foreach pattern,$(5),--dont-use '$(pattern)') --sdc $(6) $(addprefix -D ,$(7)) \
  $(addprefix -G,$(10)) --same-polarity --threads $(9) --stages $(2)/stages -o $(2)/$(1).v -f $(8)

# The stock layout flow runs the router in place of openroad.
LAYOUT ?= laypnr
LAYOUT_FLOW_TOOLS = OPENROAD_EXE=$(shell command -v $(LAYOUT))

# equivalence of a routed netlist with its RTL
# $(1) top, $(2) work folder, $(3) routed netlist, $(4) synthesis folder, $(5) file list,
# $(6) defines, $(7) libraries, $(8) threads, $(9) parameters as NAME=VALUE
EQUIV ?= eqcheck
UNIT_EQUIV = SYNTH=$(SYNTH) EQUIV=$(EQUIV) tools/equiv.sh $(1) $(2) $(3) $(4)/stages $(5) \
  '$(6)' '$(9)' $(8) $(7)

PNR_COMMANDS := $(SYNTH) $(LAYOUT) $(EQUIV)

# four-state simulation of a netlist from unknown values, with the cells' timing off
# $(1) sources, $(2) top
SIM ?= poppy
GATE_SIM = $(SIM) sim -nospecify $(1) --top $(2)
