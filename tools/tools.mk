SYNTH ?= gatesyn

# synthesis lint
# Refuses latches, combinational loops, and undriven or multiply driven nets. Clock gate
# wrappers are black boxes because their cell is a latch by design.
# $(1) top, $(2) parameters as NAME=VALUE, $(3) sources and -f lists
SYNTH_LINT = $(SYNTH) lint --top $(1) --rules chip --no-latches \
  $(addprefix --blackbox ,$(CLOCK_GATES)) $(addprefix -G,$(2)) $(3)

# commands that the targets above need on PATH
TOOL_COMMANDS := $(SYNTH)

# synthesis of a whole design on the platform libraries, with the settings in the SYN_* variables
SYNTH_RUN = $(SYNTH) tools/synth.tcl
