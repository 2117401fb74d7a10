# simulator: compiles and runs in one call, exits non-zero on $error or a failed assertion. The 100th error
# ends the run, so an assertion that fails in every cycle can't fill the disk before the bench's watchdog
SIM_CMD ?= poppy sim --cache $(BUILD)/simcache --stop-after-errors 100

# synthesis front end as the elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD ?= gatesyn lint --rules chip --no-latches

TOOLS_NEEDED := poppy gatesyn

# the flow's platform files, also where the environment does not name them
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# synthesis at the slow corner, rvt cells
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIB_FILES := $(foreach kind,SIMPLE INVBUF AO OA SEQ,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(kind)_RVT_SS_nldm_2*.lib*))
CELL_LIBS := $(foreach lib,$(CELL_LIB_FILES),--lib $(lib))
SYNTH_LIBS := $(CELL_LIBS) --lib $(ASAP7_LIB)/fakeram7_256x32.lib
SYNTH_FLAGS := -D FLY_MACROS --threads 4 --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
# the controller at high effort, because the default leaves its reset-gated phy outputs short of the clock
SYNTH_CMD ?= gatesyn tools/synth.tcl $(SYNTH_FLAGS) --effort high --stages $(BUILD)/synth/stages --reports $(BUILD)/synth

# the training unit, with its code-store macro
TRN_SYNTH_LIBS := $(CELL_LIBS) --lib $(ASAP7_LIB)/fakeram7_128x64.lib
TRN_SYNTH_CMD ?= gatesyn tools/synth.tcl $(SYNTH_FLAGS) --stages $(BUILD)/synth_trn/stages --reports $(BUILD)/synth_trn

# a clock out of reach is relaxed with no more than a note, and a miss found by the timing of the whole
# under several clocks shows only in the result note, so the log is refused for either
SYNTH_LOG_CHECK ?= sh -c 'if grep -q "FLOW-042" "$$0"; then \
  echo "$$0: the clock was out of reach, and synthesis aimed at a longer period (FLOW-042)"; exit 1; fi; \
  if grep "FLOW-040" "$$0" | grep -q "is missed by"; then \
  echo "$$0: synthesis missed the clock: $$(grep -o "the clock.*is missed by[^,]*" "$$0" | head -n 1)"; exit 1; fi'

# layout of the controller at reduced sizes or of the training unit whole, equivalence of the
# synthesized netlist, gate-level tests
PNR_LIBS = $(if $(filter fly_trn_top,$(TOP)),$(TRN_SYNTH_LIBS),$(SYNTH_LIBS))
PNR_CMD ?= BUILD="$(BUILD)" TOP="$(TOP)" SOURCE="$(SOURCE)" SYNTH="gatesyn $(SYNTH_FLAGS) $(PNR_LIBS)" \
  LIBS="$(PNR_LIBS)" bash tools/pnr.sh
# the phy interface timed across both synthesized netlists, by the layout tool's timer
CHAIN_CMD ?= CHAIN_LIBS="$(CELL_LIB_FILES) $(ASAP7_LIB)/fakeram7_256x32.lib $(ASAP7_LIB)/fakeram7_128x64.lib" \
  CHAIN_CONTROLLER=$(BUILD)/synth/fly_top.v CHAIN_UNIT=$(BUILD)/synth_trn/fly_trn_top.v CHAIN_REPORTS=$(BUILD)/chain \
  laypnr -no_init -no_splash -exit syn/chain/chain.tcl
EQUIV_CMD ?= LIBS="$(SYNTH_LIBS)" bash tools/eqcheck.sh $(BUILD)/synth/fly_top.v $(BUILD)/synth/stages $(RTL_F) $(BUILD)/eqcheck
GLS_CMD ?= BUILD="$(BUILD)" TOP="$(TOP)" SOURCE="$(SOURCE)" bash tools/gls.sh
