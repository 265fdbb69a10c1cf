SHELL := bash

BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
EQY ?= eqy
VERILATOR_JOBS ?= 2
WAIVERS := rtl/lint_waivers.vlt
KNOWN_ISSUES := dv/known_issues.txt
CLOCK_GATES ?=

# compiler cache, shared by the mutant copies
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export OBJCACHE CCACHE_DIR

include tools/tools.mk

# shipped builds
BUILDS := default nocache nohotcold nord
PARAMS_default := MAP_CACHE=1 HOT_COLD=1 READ_DISTURB=1
PARAMS_nocache := MAP_CACHE=0 HOT_COLD=1 READ_DISTURB=1
PARAMS_nohotcold := MAP_CACHE=1 HOT_COLD=0 READ_DISTURB=1
PARAMS_nord := MAP_CACHE=1 HOT_COLD=1 READ_DISTURB=0
PARAMS_module :=

# design under lint and elaboration
# Until the top and its file list exist, each module of the common list is checked on its own
# with its default parameters.
LINT_TOP ?= mft_top
DESIGN_LIST ?= rtl/mft.f
COMMON_LIST ?= rtl/common.f
ifeq ($(words $(wildcard $(DESIGN_LIST) rtl/$(LINT_TOP).sv)),2)
CHECK_SOURCES := -f $(DESIGN_LIST)
CHECK_ITEMS := $(addprefix $(LINT_TOP).,$(BUILDS))
else
COMMON_FILES := $(shell grep -v -E '^\s*([-+#/]|$$)' $(COMMON_LIST) 2>/dev/null)
COMMON_MODULES := $(shell sed -n -E 's/^\s*module\s+(\w+).*/\1/p' $(COMMON_FILES) /dev/null)
CHECK_SOURCES := -f $(COMMON_LIST)
CHECK_ITEMS := $(or $(addsuffix .module,$(COMMON_MODULES)),none.module)
CHECK_NOTE := $(DESIGN_LIST) or rtl/$(LINT_TOP).sv does not exist yet, so each module of $(COMMON_LIST) was checked alone with its default parameters
endif
item_top = $(basename $(1))
item_params = $(PARAMS_$(patsubst .%,%,$(suffix $(1))))
item_title = $(if $(filter .module,$(suffix $(1))),module $(basename $(1)) of $(COMMON_LIST) (no top yet),$(basename $(1)) build $(patsubst .%,%,$(suffix $(1))))

# tests
TEST_GLOB ?= dv/unit/*/test.mk dv/top/*/test.mk
TEST_MKS := $(sort $(wildcard $(TEST_GLOB)))
ALL_TESTS := $(notdir $(patsubst %/test.mk,%,$(TEST_MKS)))
# the longest runs start first, longest first, so that make -j ends on short tests
# Each build's 200 power cuts run as four parts of 50 cuts with seeds 1 to 4.
POWER_PARTS := $(foreach part,power power_2 power_3 power_4,$(foreach build,$(BUILDS),top_$(build)_$(part)))
LONG_TESTS := $(POWER_PARTS) top_default_power_flush_edge top_default_power_reloc_open \
  top_default_power_victim_erase top_default_wait top_default_power_reset_stale top_default_wa \
  $(foreach build,$(BUILDS),top_$(build)_err_random) top_default_axi_wr_reorder top_nocache_axi_wr_reorder \
  top_nohotcold_skew top_default_skew \
  $(foreach build,$(BUILDS),top_$(build)_gc) top_default_corner top_default_grown_bad \
  top_default_power_anchor_chain top_default_power_truncation
TESTS := $(filter $(ALL_TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(ALL_TESTS))
include $(TEST_MKS)

# measurements too long for make test, run by their own targets
MEASURE_MKS := $(sort $(wildcard dv/measure/*/test.mk))
include $(MEASURE_MKS)
upper = $(shell echo '$(1)' | tr a-z A-Z)
T = $(call upper,$*)
TEST_DIR = $(BUILD)/test/$*
SIM_FLAGS := --assert -Wall -O2 -CFLAGS -O1 --x-assign unique --x-initial unique -j $(VERILATOR_JOBS)
MODE_binary := --binary --timing
MODE_cpp := --cc --exe --build

# line and branch coverage, carried by the test builds themselves
# With COVERAGE=1, make test builds every simulator with coverage and each run writes its own
# coverage.dat, and make coverage then only merges and reports them.
COVERAGE ?= 0
COVERAGE_EXCLUDE := dv/coverage/exclusions.vlt
COVERAGE_BINDS := $(wildcard dv/coverage/mft_cover_*.sv)
COVERAGE_LISTS := $(filter-out rtl/mft.f,$(wildcard rtl/*.f))
COVERAGE_MIN := 90
ifeq ($(COVERAGE),1)
# The constructors that register the coverage points are compiled without optimization, because
# at -O1 they add over ten minutes to a top-level build while running only once.
SIM_FLAGS := $(subst -CFLAGS -O1,-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1,$(SIM_FLAGS))
SIM_FLAGS += --coverage-line --coverage-user $(COVERAGE_EXCLUDE)
COVERAGE_RUN_ARGS = +verilator+coverage+file+$(TEST_DIR)/coverage.dat
endif

MODEL_FILES ?= $(wildcard dv/murphi/*.m)
MODEL_TIMEOUT := 300

.PHONY: all lint test elab coverage mutants formal model synth pnr gate ci clean test-report check-tools wa FORCE
all: lint test

lint: $(addprefix lint.,$(CHECK_ITEMS))
	@$(if $(CHECK_NOTE),echo "lint: $(CHECK_NOTE)")

elab: $(addprefix elab.,$(CHECK_ITEMS))
	@$(if $(CHECK_NOTE),echo "elab: $(CHECK_NOTE)")

lint.none.module elab.none.module: FORCE
	@echo "$(COMMON_LIST) is missing or lists no module"; exit 1

lint.%: FORCE
	@mkdir -p $(BUILD)/lint
	@echo "lint: $(call item_title,$*)"
	@$(VERILATOR) --lint-only -Wall $(WAIVERS) --top-module $(call item_top,$*) \
	  $(addprefix -G,$(call item_params,$*)) $(CHECK_SOURCES) > $(BUILD)/lint/$*.verilator.log 2>&1 \
	  || { cat $(BUILD)/lint/$*.verilator.log; echo "lint: $(call item_title,$*) FAILED in Verilator"; exit 1; }
	@$(SLANG) -q -Wextra -Werror --top $(call item_top,$*) $(addprefix -G ,$(call item_params,$*)) \
	  $(CHECK_SOURCES) > $(BUILD)/lint/$*.slang.log 2>&1 \
	  || { cat $(BUILD)/lint/$*.slang.log; echo "lint: $(call item_title,$*) FAILED in slang"; exit 1; }

elab.%: FORCE
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(call item_title,$*)"
	@$(call SYNTH_LINT,$(call item_top,$*),$(call item_params,$*),$(CHECK_SOURCES)) \
	  > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; echo "elab: $(call item_title,$*) FAILED"; exit 1; }

# every test runs, then the result files are read
test:
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(TESTS)) || true
	@$(MAKE) --no-print-directory test-report

test-report:
	@dv/test_report.sh $(BUILD) $(KNOWN_ISSUES) $(TESTS)

# A test folder may set <NAME>_REUSE to another test's name to run that test's simulator, so that
# several cases of one slow build can be reported apart.
build_of = $(or $($(call upper,$(1))_REUSE),$(1))

build-%: FORCE
	@rm -rf $(TEST_DIR) && mkdir -p $(TEST_DIR)
	@if [ -z "$($(T)_TOP)" ] || [ -z "$($(T)_FILES)" ] || [ -z "$(MODE_$($(T)_MODE))" ]; then \
	  echo "$*: test.mk must set $(T)_TOP, $(T)_FILES and $(T)_MODE (binary or cpp)" | tee $(TEST_DIR)/build.log; \
	elif $(VERILATOR) $(SIM_FLAGS) $(MODE_$($(T)_MODE)) $($(T)_VFLAGS) --Mdir $(TEST_DIR)/obj -o sim \
	    --top-module $($(T)_TOP) $(WAIVERS) $($(T)_FILES) \
	    $(if $(filter 1,$(COVERAGE)),$(if $(filter mft_top,$($(T)_TOP))$(filter rtl/mft_pkg.sv,$($(T)_FILES)),$(COVERAGE_BINDS))) \
	    > $(TEST_DIR)/build.log 2>&1; then \
	  find $(TEST_DIR)/obj -name '*.o' -o -name '*.a' | xargs rm -f; \
	  touch $(TEST_DIR)/built; \
	fi

.SECONDEXPANSION:
test-%: build-$$(call build_of,$$*)
	@mkdir -p $(TEST_DIR) && rm -f $(TEST_DIR)/result $(TEST_DIR)/run.log $(TEST_DIR)/coverage.dat
	@sim=$(BUILD)/test/$(call build_of,$*); \
	if [ ! -f $$sim/built ]; then \
	  echo "no build" > $(TEST_DIR)/result; \
	else \
	  timeout -k 10 $(or $($(T)_TIMEOUT),300) $$sim/obj/sim +verilator+rand+reset+2 \
	    +verilator+seed+$(or $($(T)_SEED),1) $(COVERAGE_RUN_ARGS) $($(T)_ARGS) > $(TEST_DIR)/run.log 2>&1; \
	  rc=$$?; \
	  case $$rc in 0) echo pass;; 124|137) echo timeout;; 12[5-9]|1[3-9]?|2??) echo "crash $$rc";; \
	    *) echo "fail $$rc";; esac > $(TEST_DIR)/result; \
	fi
	@printf '%-10s %s\n' "$$(cat $(TEST_DIR)/result)" $*
	@[ "$$(cat $(TEST_DIR)/result)" = pass ]

coverage:
	@dv/coverage/report.sh $(BUILD) $(COVERAGE_MIN) $(COVERAGE_LISTS)

mutants:
	@dv/mutants/run.sh

wa: test-top_default_wa_steady

# bounded proofs, one SymbiYosys job per folder of dv/formal, run from the top folder, so the file
# lists of the jobs name paths from there
FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_NAMES := $(notdir $(patsubst %/,%,$(dir $(FORMAL_JOBS))))
FORMAL_TIMEOUT ?= 1200

# A harness that has the file list sim.f beside its job also runs on random choices in the
# assertion simulator, so that its properties are checked as concurrent assertions as well.
FORMAL_SIMS := $(notdir $(patsubst %/,%,$(dir $(sort $(wildcard dv/formal/*/sim.f)))))
FORMAL_SIM_TOP = $(or $(FORMAL_SIM_TOP_$(1)),$(1)_tb)
FORMAL_SIM_TOP_hazard := hazard_order_tb
FORMAL_SIM_TIMEOUT ?= 600

formal: $(addprefix formal-,$(FORMAL_NAMES)) $(addprefix formal-sim-,$(FORMAL_SIMS))
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "formal: no SymbiYosys job found"; exit 1; fi

formal-sim-%: FORCE
	@mkdir -p $(CURDIR)/$(BUILD)/formal
	@start=$$(date +%s); \
	  timeout $(FORMAL_SIM_TIMEOUT) $(call ASSERT_SIM_RUN,$(call FORMAL_SIM_TOP,$*),-f dv/formal/$*/sim.f,+seed=1) \
	  > $(CURDIR)/$(BUILD)/formal/$*_sim.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	  echo "formal: $* in simulation $$result (exit $$rc, $$(( $$(date +%s) - start )) s)"; \
	  [ $$rc -eq 0 ]

formal-%: FORCE
	@rm -rf $(CURDIR)/$(BUILD)/formal/$* && mkdir -p $(CURDIR)/$(BUILD)/formal
	@start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(BUILD)/formal/$* $(wildcard dv/formal/$*/*.sby) \
	  > $(CURDIR)/$(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	  status=$$(cat $(CURDIR)/$(BUILD)/formal/$*/status 2>/dev/null || echo "no status"); \
	  cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(CURDIR)/$(BUILD)/formal/$*.log | tail -n 1); \
	  echo "formal: $* $${status%% *} (exit $$rc, $$(( $$(date +%s) - start )) s, $${cpu:-?} s of CPU)"; \
	  [ $$rc -eq 0 ] && [ "$${status%% *}" = PASS ]

model: $(patsubst %.m,$(BUILD)/model/%.run,$(MODEL_FILES))
	@if [ -z "$(MODEL_FILES)" ]; then echo "model: no Murphi model found"; exit 1; fi

$(BUILD)/model/%.run: %.m FORCE
	@command -v rumur > /dev/null || { apt-get update -qq && apt-get install -y -qq rumur; }
	@mkdir -p $(@D)
	@echo "model: $<"
	@rumur --output $(BUILD)/model/$*.c $<
	@cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1; rc=$$?; \
	  tail -n 5 $(BUILD)/model/$*.log; \
	  if [ $$rc -eq 124 ]; then echo "model: $< ran past $(MODEL_TIMEOUT) s"; fi; \
	  exit $$rc

# synthesis of the default build on ASAP7 at the slow corner, outside CI
# RAMs over 4,096 bits become the platform's fakeram and fakeregfile macros, whose libraries are
# read after the standard cells because the first library sets the units.
ASAP7 = $(FLOW_HOME)/platforms/asap7
SYN_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_64x21 \
  fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39

synth: export SYN_TOP := mft_top
synth: export SYN_OUT := $(BUILD)/syn
synth: export SYN_LISTS := syn/mft_top.f
synth: export SYN_SDC := syn/mft_top.sdc
synth: export SYN_DEFINES := MFT_ASAP7_MACROS
synth: export SYN_PARAMS := $(PARAMS_default)
synth: export SYN_LIBS = $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_,$(SYN_CELL_LIBS))
synth: export SYN_MACRO_LIBS = $(addprefix $(ASAP7)/lib/NLDM/,$(addsuffix .lib,$(SYN_MACROS)))
synth: export SYN_LEFS = $(ASAP7)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(addprefix $(ASAP7)/lef/,$(addsuffix .lef,$(SYN_MACROS)))
synth: export SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
synth: export SYN_THREADS := 4
synth: export SYN_UNITS := u_intake u_hazard u_xlate u_axi u_place u_blkmgr u_gc u_sched u_regs u_rebuild u_errh u_journal u_wear
synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "synth: FLOW_HOME does not name the flow scripts"; exit 1; fi
	@rm -rf $(BUILD)/syn && mkdir -p $(BUILD)/syn
	@echo "synth: mft_top build default, log in $(BUILD)/syn/synth.log"
	@$(SYNTH_RUN) > $(BUILD)/syn/synth.log 2>&1; rc=$$?; \
	  if [ -f $(BUILD)/syn/summary.txt ]; then cat $(BUILD)/syn/summary.txt; else tail -n 20 $(BUILD)/syn/synth.log; fi; \
	  if [ $$rc -ne 0 ]; then echo "synth: FAILED (exit $$rc)"; fi; \
	  exit $$rc

# layout of units on ASAP7 at the slow and fast corners, outside CI
# The block is far past what one layout run takes, so each unit is synthesized and laid out on
# its own, from one config and the block's own constraints, one unit at a time.
PNR_UNITS ?= mft_axi mft_errh mft_intake mft_regs mft_wear mft_journal mft_gc
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_THREADS ?= 4
PNR_LIBS = $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_,$(SYN_CELL_LIBS)) \
  $(addprefix $(ASAP7)/lib/NLDM/,$(addsuffix .lib,$(SYN_MACROS)))
PNR_LEFS = $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(ASAP7)/lef/,$(addsuffix .lef,$(SYN_MACROS)))
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# parameters that the top gives each unit in the default build
PNR_PARAMS_mft_regs := HOT_COLD=1 READ_DISTURB=1
PNR_PARAMS_mft_hazard := RSP_DEPTH=64
PNR_PARAMS_mft_xlate := MAP_CACHE=1
PNR_PARAMS_mft_place := HOT_COLD=1
PNR_PARAMS_mft_wear := READ_DISTURB=1 SPARE_SLOTS=32
PNR_PARAMS_mft_rebuild := SPARE_SLOTS=32 SCAN_ENTRIES=16777216
PNR_REPORTS = $(PNR_DIR)/$*/flow/reports/asap7/$*/base
PNR_LOGS = $(PNR_DIR)/$*/flow/logs/asap7/$*/base

.NOTPARALLEL: pnr
pnr: $(addprefix pnr.,$(PNR_UNITS))
	@cat $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/result.txt)

# See the RAM macros in pnr/config.mk.
$(PNR_DIR)/lef/fakeregfile_128x64.lef: $(ASAP7)/lef/fakeregfile_128x64.lef
	@mkdir -p $(@D)
	@sed 's/^\( *RECT\) 0\.048 /\1 0.096 /' $< > $@

pnr.%: $(PNR_DIR)/lef/fakeregfile_128x64.lef FORCE
	@if [ -z "$(FLOW_HOME)" ]; then echo "pnr: FLOW_HOME does not name the flow scripts"; exit 1; fi
	@for tool in $(PNR_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is not on PATH"; exit 1; }; \
	done
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/flow

	@echo "pnr: $* synthesis"
	@$(call UNIT_SYNTH,$*,$(PNR_DIR)/$*/synth,$(PNR_LIBS),$(PNR_LEFS),$(PNR_DONT_USE),syn/mft_top.sdc,MFT_ASAP7_MACROS,syn/mft_top.f,$(PNR_THREADS),$(PNR_PARAMS_$*)) \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/synth.log; echo "pnr: $* synthesis FAILED"; exit 1; }

	@echo "pnr: $* layout, log in $(PNR_DIR)/$*/flow.log"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -C $(PNR_DIR)/$*/flow -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PROJECT_HOME=$(CURDIR) MACRO_LEF_DIR=$(PNR_DIR)/lef UNIT=$* \
	  UNIT_NETLIST=$(PNR_DIR)/$*/synth/$*.v WORK_HOME=$(PNR_DIR)/$*/flow NUM_CORES=$(PNR_THREADS) \
	  $(LAYOUT_FLOW_TOOLS) > $(PNR_DIR)/$*/flow.log 2>&1 || echo "pnr: $* layout FAILED"

	@echo "pnr: $* equivalence"
	@if [ -f $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v ]; then \
	  $(call UNIT_EQUIV,$*,$(PNR_DIR)/$*/equivalence,$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/synth,syn/mft_top.f,MFT_ASAP7_MACROS,$(PNR_LIBS),$(PNR_THREADS),$(PNR_PARAMS_$*)) \
	  || echo "pnr: $* equivalence FAILED"; \
	else echo "pnr: $* has no routed netlist"; fi

	@python3 pnr/check_reports.py $* $(PNR_REPORTS) $(PNR_LOGS) $(PNR_DIR)/$*/equivalence/result.txt \
	  > $(PNR_DIR)/$*/result.txt; rc=$$?; cat $(PNR_DIR)/$*/result.txt; exit $$rc

# gate-level reset check of the netlist of make synth, outside CI
GATE_NETLIST ?= $(BUILD)/syn/mft_top.v
GATE_CELLS = $(sort $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_MODELS = $(shell grep -v -E '^\s*([-+#/]|$$)' dv/models/asap7.f)

gate: FORCE
	@if [ ! -f $(GATE_NETLIST) ]; then echo "gate: $(GATE_NETLIST) is missing (make synth writes it)"; exit 1; fi
	@if [ -z "$(GATE_CELLS)" ]; then echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; fi
	@mkdir -p $(BUILD)/gate
	@echo "gate: $(GATE_NETLIST) from unknown values, log in $(BUILD)/gate/run.log"
	@$(call GATE_SIM,$(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) dv/gate/tb_gate_reset.sv,tb_gate_reset) \
	  > $(BUILD)/gate/run.log 2>&1; rc=$$?; tail -n 8 $(BUILD)/gate/run.log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^gate: every control output known' $(BUILD)/gate/run.log; then \
	    echo "gate: FAILED"; exit 1; fi

check-tools:
	@for tool in $(VERILATOR) $(SLANG) $(EQY) $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done

# formal runs beside lint, test and elab, so that its longest proof adds no time of its own, and
# prints its lines after them
ci:
	@rc=0; mkdir -p $(BUILD); \
	( $(MAKE) --no-print-directory formal > $(BUILD)/ci_formal.log 2>&1; echo $$? > $(BUILD)/ci_formal.rc ) & \
	formal_pid=$$!; \
	for step in lint test elab; do \
	  echo "== $$step"; $(MAKE) --no-print-directory $$step || { rc=1; echo "== $$step FAILED"; }; \
	done; \
	wait $$formal_pid; echo "== formal"; cat $(BUILD)/ci_formal.log; \
	[ "$$(cat $(BUILD)/ci_formal.rc 2> /dev/null)" = 0 ] || { rc=1; echo "== formal FAILED"; }; \
	echo "== mutants"; $(MAKE) --no-print-directory mutants || { rc=1; echo "== mutants FAILED"; }; \
	$(MAKE) --no-print-directory test-report 2> /dev/null | tail -n 1; exit $$rc

clean:
	rm -rf $(BUILD) obj_dir

FORCE:
