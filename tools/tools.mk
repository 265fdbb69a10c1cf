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
