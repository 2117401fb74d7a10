BUILD ?= build
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := rtl/fly_top.f
LINT_F := -f $(RTL_F) -f rtl/fly_chk.f
TRN_F := rtl/fly_trn_top.f
TRN_LINT_F := -f $(TRN_F) -f rtl/fly_trn_chk.f

.PHONY: all ci ci-sim ci-netlist tools lint test elab formal coverage model mutants synth clean

all: ci

# the simulation checks, the netlist checks and coverage run side by side, each in its own order
ci: tools lint elab
	$(MAKE) -j3 ci-sim ci-netlist coverage

ci-sim:
	$(MAKE) test mutants formal

# each check reads the netlist of the one before, so they run one after another
ci-netlist:
	$(MAKE) synth
	$(MAKE) equiv

tools:
	@for tool in verilator slang $(TOOLS_NEEDED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

lint:
	verilator --lint-only -Wall --top-module fly_top rtl/lint.vlt -f $(RTL_F)
	verilator --lint-only -Wall --top-module fly_top rtl/lint.vlt $(LINT_F)
	slang --top fly_top $(LINT_F)
	verilator --lint-only -Wall --top-module fly_trn_top rtl/lint.vlt -f $(TRN_F)
	verilator --lint-only -Wall --top-module fly_trn_top rtl/lint.vlt $(TRN_LINT_F)
	slang --top fly_trn_top $(TRN_LINT_F)

test:
	@mkdir -p $(BUILD)/test
	SIM_CMD="$(SIM_CMD)" BUILD="$(BUILD)" JOBS="$(JOBS)" bash dv/run_tests.sh

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top fly_top -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@cat $(BUILD)/elab/elab.log
	$(ELAB_CMD) --top fly_trn_top -f $(TRN_F) > $(BUILD)/elab/elab_trn.log 2>&1 || { cat $(BUILD)/elab/elab_trn.log; exit 1; }
	@cat $(BUILD)/elab/elab_trn.log

synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(SYNTH_LIBS) --top fly_top --sdc syn/fly_top.sdc --stat $(BUILD)/synth/cells.txt \
	  -o $(BUILD)/synth/fly_top.v -f $(RTL_F) > $(BUILD)/synth/synth.log 2>&1 || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	@tail -n 40 $(BUILD)/synth/synth.log
	@$(SYNTH_LOG_CHECK) $(BUILD)/synth/synth.log || { rm -f $(BUILD)/synth/fly_top.v; exit 1; }

# the training unit, synthesized on its own at the same clock and budgets
.PHONY: synth-trn
synth-trn:
	@mkdir -p $(BUILD)/synth_trn
	$(TRN_SYNTH_CMD) $(TRN_SYNTH_LIBS) --top fly_trn_top --sdc syn/fly_trn_top.sdc --stat $(BUILD)/synth_trn/cells.txt \
	  -o $(BUILD)/synth_trn/fly_trn_top.v -f $(TRN_F) > $(BUILD)/synth_trn/synth.log 2>&1 || { tail -n 40 $(BUILD)/synth_trn/synth.log; exit 1; }
	@tail -n 40 $(BUILD)/synth_trn/synth.log
	@$(SYNTH_LOG_CHECK) $(BUILD)/synth_trn/synth.log || { rm -f $(BUILD)/synth_trn/fly_trn_top.v; exit 1; }

# the phy interface across the netlists of synth and synth-trn, the controller's phy ports through the
# training unit to the phy and back (outside CI)
.PHONY: chain
ifneq ($(filter synth,$(MAKECMDGOALS)),)
chain: synth
endif
ifneq ($(filter synth-trn,$(MAKECMDGOALS)),)
chain: synth-trn
endif

chain:
	@mkdir -p $(BUILD)/chain
	$(CHAIN_CMD) > $(BUILD)/chain/chain.log 2>&1 || { tail -n 20 $(BUILD)/chain/chain.log; exit 1; }
	@cat $(BUILD)/chain/summary.txt
	@tail -n 1 $(BUILD)/chain/chain.log

# layout and gate-level top (fly_top or fly_trn_top), and the tree that gives its rtl and testbench
TOP ?= fly_top
SOURCE ?= $(CURDIR)

.PHONY: pnr equiv gls

# named on one command line, each check waits for the netlist of the step before it
ifneq ($(filter synth,$(MAKECMDGOALS)),)
equiv: synth
endif
ifneq ($(filter pnr,$(MAKECMDGOALS)),)
gls: pnr
endif

pnr:
	$(PNR_CMD)

equiv:
	$(EQUIV_CMD)

gls:
	$(GLS_CMD)

formal:
	BUILD="$(BUILD)" FORMAL_JOBS=5 bash formal/run.sh

coverage:
	@mkdir -p $(BUILD)/coverage
	BUILD="$(BUILD)" JOBS="$(JOBS)" bash dv/coverage/run_coverage.sh

model:
	$(MAKE) -C model

mutants:
	SIM_CMD="$(SIM_CMD)" BUILD="$(BUILD)" JOBS="$(JOBS)" bash dv/mutants/run_mutants.sh

# random regression outside CI: seed n runs mode combination n mod 24, with the high-priority bound checker in
# per-bank refresh mode, for which the bound is specified
SEEDS ?= 200
.PHONY: regress
regress:
	@mkdir -p $(BUILD)/regress
	@seq 1 $(SEEDS) | xargs -P $(JOBS) -I '{}' sh -c 'n={}; log=$(BUILD)/regress/seed_$$n.log; \
	  pb=$$((n / 12 % 2)); hp=; [ $$pb = 1 ] && hp=+HP_BOUND; \
	  timeout 1800 $(SIM_CMD) -f dv/tb/tb.f --top tb_top --seed $$n +TEST=regress +SP=$$((n % 3)) \
	    +BYTE=$$((n / 3 % 2)) +RANKS=$$((n / 6 % 2 + 1)) +PERBANK=$$pb $$hp > $$log 2>&1 \
	  && grep -q "TEST regress PASSED" $$log && echo "PASS $$n" || echo "FAIL $$n"' | sort -k 2 -n > $(BUILD)/regress/results.txt
	@echo "regress: $$(grep -c '^PASS' $(BUILD)/regress/results.txt) of $(SEEDS) seeds passed, failed:$$(awk '/^FAIL/ {printf " %s", $$2; n++} END {if (!n) printf " none"}' $(BUILD)/regress/results.txt)"
	@! grep -q '^FAIL' $(BUILD)/regress/results.txt

clean:
	rm -rf $(BUILD)
