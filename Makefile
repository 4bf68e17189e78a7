# Henrietta-LSC build and sign-off targets.

include tools/tools.mk

BUILD   ?= build
JOBS    ?= $(shell nproc)
RTL_F   := rtl/hlsc.f
CHK_F   := rtl/hlsc_chk.f
ASAP7_F := syn/hlsc_asap7.f

VERILATOR_LINT := verilator --lint-only -Wall --top-module hlsc_top rtl/hlsc_waivers.vlt
SLANG_LINT     := slang --top hlsc_top -Wextra --error-limit=50

.PHONY: ci ci-test ci-coverage lint lint-rtl lint-asap7 lint-chk test elab elab-rtl elab-asap7 mutants coverage formal synth pnr model clean rollbacks

# Every step runs side by side under the jobserver of one make with JOBS jobs. The runners
# of the regression, the mutants and the proofs take a token for each core past their own,
# and each starts its longest work first. The regression builds its Verilator leg with
# coverage, and coverage then merges those runs rather than running them again. The
# regression's summary is repeated at the end.
ci:
	$(MAKE) -j$(JOBS) --output-sync=target formal ci-test mutants lint-rtl lint-asap7 lint-chk \
	  elab-rtl elab-asap7 ci-coverage lint-lbist elab-lbist model-lbist formal-lbist \
	  mutants-lbist ci-coverage-lbist
	@cat $(BUILD)/test/summary.txt

ci-test:
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --coverage \
	  --build-also rtl/hlsc.f:hlsc_top

ci-coverage: ci-test
	python3 dv/coverage/run.py --build $(abspath $(BUILD))/coverage --jobs $(JOBS) \
	  --from $(abspath $(BUILD))/test

# LINT
lint: lint-rtl lint-asap7 lint-chk

lint-rtl:
	$(VERILATOR_LINT) -f $(RTL_F)
	$(SLANG_LINT) -f $(RTL_F)

lint-asap7:
	$(VERILATOR_LINT) -f $(ASAP7_F) syn/asap7/fakeregfile_128x64.sv
	$(SLANG_LINT) -f $(ASAP7_F) syn/asap7/fakeregfile_128x64.sv

lint-chk:
	$(VERILATOR_LINT) -f $(RTL_F) -f $(CHK_F)
	$(SLANG_LINT) -f $(RTL_F) -f $(CHK_F)

# SIMULATION
test:
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# SEED SWEEP OF THE TOP-LEVEL TESTS, OUTSIDE CI
# Reruns the top-level tests on the simulator at SEEDS (for example 1-20 or 3,7,9), or only
# those named in TESTS (patterns allowed). Two runs at a time unless JOBS is given.
SEEDS ?= 1-3
TESTS ?=
SWEEP_JOBS = $(if $(filter file,$(origin JOBS)),2,$(JOBS))

.PHONY: sweep
sweep:
	python3 dv/sweep.py --build $(abspath $(BUILD))/sweep --jobs $(SWEEP_JOBS) --seeds "$(SEEDS)" \
	  $(if $(TESTS),--only $(TESTS))

# Longest rollback in the logs of the last test run
rollbacks:
	@lines="$$(grep -h "^ROLLBACK CYCLES" $(BUILD)/test/runs/*/run.log)" && \
	  echo "$$lines" | sort -n -k3 | tail -n 1

# ELABORATION FOR SYNTHESIS
elab: elab-rtl elab-asap7

elab-rtl:
	$(ELAB_RUN) -f $(RTL_F)

elab-asap7:
	$(ELAB_RUN) -f $(ASAP7_F) syn/asap7/fakeregfile_128x64.sv

# MUTANTS (rows whose test exists)
mutants:
	python3 dv/mutants/run.py --build $(abspath $(BUILD))/mutants --jobs $(JOBS)

# LINE, BRANCH AND COVER-POINT COVERAGE
coverage:
	python3 dv/coverage/run.py --build $(abspath $(BUILD))/coverage --jobs $(JOBS)

# FORMAL PROOFS
# All tasks at once unless FORMAL_JOBS limits them
formal:
	bash formal/run.sh $(abspath $(BUILD))/formal $(FORMAL_JOBS)

# SYNTHESIS AND PROTOCOL MODELS, OUTSIDE CI
synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(ASAP7_F) $(BUILD)/synth

# LAYOUT, UNIT BY UNIT, OUTSIDE CI
# Each unit is synthesized as the top, with its interfaces flattened into ports, and laid out
# afresh. The store buffer comes last, at a reduced size. Two units at a time: make -j2 pnr.
PNR_UNITS := hlsc_trace_in hlsc_rec_fifo hlsc_compare hlsc_lead_port hlsc_load_repl \
             hlsc_axi_mux hlsc_irq_sync hlsc_checkpoint hlsc_recovery hlsc_fault_mgr hlsc_regs \
             hlsc_store_buf
PNR_CORES ?= 3

# The store buffer holds 80 of its 176 entries here, which keeps it under 40,000 cells.
PNR_PARAMS_hlsc_store_buf := DEPTH=80

pnr:
	-$(MAKE) -k $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/layout/report.py $(BUILD)/pnr $(PNR_UNITS)

# The flow's own make must run serially and stop at the first error, because its stages
# write their SDC files as side products, which a parallel or -k make looks for too early.
pnr-%:
	rm -rf $(BUILD)/pnr/$*
	mkdir -p $(BUILD)/pnr/$*
	$(SYNTH_RUN) $(ASAP7_F) $(BUILD)/pnr/$*/synth $* syn/hlsc_top.sdc $(PNR_PARAMS_$*) \
	  > $(BUILD)/pnr/$*/synth.log 2>&1
	MAKEFLAGS= $(call PNR_RUN,$*,$(BUILD)/pnr/$*/flow,$(BUILD)/pnr/$*/synth/$*.v) NUM_CORES=$(PNR_CORES) \
	  finish > $(BUILD)/pnr/$*/flow.log 2>&1

model:
	MODEL_BUILD=$(abspath $(BUILD))/model bash model/run.sh

# GATE-LEVEL SIMULATION, OUTSIDE CI
# Top-level tests and the reset from an unknown state, on the netlist of make synth.
.PHONY: gls
GLS_NETLIST ?= $(BUILD)/synth/hlsc_top.v

gls: $(GLS_NETLIST)
	bash dv/gate/run.sh $(BUILD)/gls $(GLS_NETLIST)

$(BUILD)/synth/hlsc_top.v: $(ASAP7_F) $(shell grep -v '^\#' $(ASAP7_F)) syn/hlsc_top.sdc tools/synth.tcl
	$(MAKE) synth BUILD=$(BUILD)

# EQUIVALENCE OF EACH UNIT'S NETLIST TO ITS RTL, OUTSIDE CI
# equiv proves the routed netlists that make pnr left in PNR_DIR, and fails on a missing
# one. equiv-synth synthesizes each unit as the top and proves that netlist. A unit takes
# the parameters that layout gives it in PNR_PARAMS_<unit>.
.PHONY: equiv equiv-synth equiv-top
EQUIV_UNITS := $(PNR_UNITS)
PNR_DIR   ?= $(BUILD)/pnr
EQUIV_DIR := $(BUILD)/equiv

equiv:
	rm -rf $(EQUIV_DIR)/routed
	-$(MAKE) -k $(addprefix equiv-routed-,$(EQUIV_UNITS))
	bash syn/equiv_summary.sh $(EQUIV_DIR)/routed $(EQUIV_UNITS)

equiv-routed-%:
	mkdir -p $(EQUIV_DIR)/routed
	$(EQUIV_RUN) $* $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/synth/stages \
	  $(EQUIV_DIR)/routed/$* $(PNR_PARAMS_$*) > $(EQUIV_DIR)/routed/$*.result; \
	  status=$$?; cat $(EQUIV_DIR)/routed/$*.result; exit $$status

equiv-synth:
	rm -rf $(EQUIV_DIR)/synth
	-$(MAKE) -k $(addprefix equiv-synth-,$(EQUIV_UNITS))
	bash syn/equiv_summary.sh $(EQUIV_DIR)/synth $(EQUIV_UNITS)

equiv-synth-%:
	mkdir -p $(EQUIV_DIR)/synth/$*
	$(SYNTH_RUN) $(ASAP7_F) $(EQUIV_DIR)/synth/$*/synth $* syn/hlsc_top.sdc $(PNR_PARAMS_$*) \
	  > $(EQUIV_DIR)/synth/$*/synth.log 2>&1
	$(EQUIV_RUN) $* $(EQUIV_DIR)/synth/$*/synth/$*.v $(EQUIV_DIR)/synth/$*/synth/stages \
	  $(EQUIV_DIR)/synth/$*/proof $(PNR_PARAMS_$*) > $(EQUIV_DIR)/synth/$*.result; \
	  status=$$?; cat $(EQUIV_DIR)/synth/$*.result; exit $$status

# The whole design of make synth holds every unit as the top configures it. It took some
# 35 minutes, so it has twice the budget of a unit.
equiv-top: $(BUILD)/synth/hlsc_top.v
	EQUIV_BUDGET_S=7200 $(EQUIV_RUN) hlsc_top $(BUILD)/synth/hlsc_top.v $(BUILD)/synth/stages \
	  $(EQUIV_DIR)/top

clean:
	rm -rf $(BUILD)

# LOGIC BIST
# The block has file lists, lint, elaboration and synthesis of its own, since it shares
# nothing with the subsystem.
LBIST_RTL_F   := rtl/lbist/hlsc_lbist.f
LBIST_CHK_F   := rtl/lbist/hlsc_lbist_chk.f
LBIST_ASAP7_F := syn/lbist/hlsc_lbist_asap7.f
LBIST_SDC     := syn/lbist/hlsc_lbist.sdc

VERILATOR_LINT_LBIST := verilator --lint-only -Wall --top-module hlsc_lbist_top rtl/lbist/hlsc_lbist_waivers.vlt
SLANG_LINT_LBIST     := slang --top hlsc_lbist_top -Wextra --error-limit=50

.PHONY: lint-lbist lint-lbist-rtl lint-lbist-asap7 lint-lbist-chk elab-lbist synth-lbist phase-table-check \
        model-lbist

lint-lbist: lint-lbist-rtl lint-lbist-asap7 lint-lbist-chk phase-table-check

lint-lbist-rtl:
	$(VERILATOR_LINT_LBIST) -f $(LBIST_RTL_F)
	$(SLANG_LINT_LBIST) -f $(LBIST_RTL_F)

# The kit's clock-gate cell is read through a lint model of its own.
lint-lbist-asap7:
	$(VERILATOR_LINT_LBIST) -f $(LBIST_ASAP7_F) syn/lbist/ICGx1_ASAP7_75t_R.sv
	$(SLANG_LINT_LBIST) -f $(LBIST_ASAP7_F) syn/lbist/ICGx1_ASAP7_75t_R.sv

lint-lbist-chk:
	$(VERILATOR_LINT_LBIST) -f $(LBIST_RTL_F) -f $(LBIST_CHK_F)
	$(SLANG_LINT_LBIST) -f $(LBIST_RTL_F) -f $(LBIST_CHK_F)

# The committed phase-shifter tables must match their generator.
phase-table-check:
	python3 rtl/lbist/gen_phase_table.py --check

elab-lbist:
	$(ELAB_LBIST_RUN) -f $(LBIST_RTL_F)

# The reference model's self-test, and the check that the CUT tables and the key-on include
# match their generators
model-lbist:
	bash dv/lbist/model/run.sh $(abspath $(BUILD))/lbist-model

# Whole block for ASAP7 at the slow corner, timed by the block's own constraints.
# LBIST_PARAMS overrides parameters of the top as NAME=VALUE words, for example CHAINS=1024.
LBIST_PARAMS ?=

synth-lbist:
	rm -rf $(BUILD)/synth-lbist
	mkdir -p $(BUILD)/synth-lbist
	$(SYNTH_RUN) $(LBIST_ASAP7_F) $(BUILD)/synth-lbist hlsc_lbist_top $(LBIST_SDC) $(LBIST_PARAMS) \
	  > $(BUILD)/synth-lbist/synth.log 2>&1 || { tail -n 40 $(BUILD)/synth-lbist/synth.log; exit 1; }
	@echo "Synthesis log: $(BUILD)/synth-lbist/synth.log"

# LOGIC BIST LAYOUT, EQUIVALENCE AND GATE-LEVEL SIMULATION, OUTSIDE CI
# The block is laid out whole from its own configuration and constraints, with LBIST_PARAMS
# as in synth-lbist. The flow's own make runs serially, as for the subsystem's units.
LBIST_TOP     := hlsc_lbist_top
LBIST_PNR     := $(BUILD)/pnr-lbist
LBIST_LAYOUT  := $(LBIST_PNR)/$(LBIST_TOP)
LBIST_CONFIG  := syn/lbist/layout/config.mk

.PHONY: pnr-lbist equiv-lbist gls-lbist

pnr-lbist:
	rm -rf $(LBIST_LAYOUT)
	mkdir -p $(LBIST_LAYOUT)
	SYNTH_THREADS=$(PNR_CORES) $(SYNTH_RUN) $(LBIST_ASAP7_F) $(LBIST_LAYOUT)/synth $(LBIST_TOP) \
	  $(LBIST_SDC) $(LBIST_PARAMS) > $(LBIST_LAYOUT)/synth.log 2>&1 \
	  || { tail -n 40 $(LBIST_LAYOUT)/synth.log; exit 1; }
	MAKEFLAGS= $(call PNR_RUN,$(LBIST_TOP),$(LBIST_LAYOUT)/flow,$(LBIST_LAYOUT)/synth/$(LBIST_TOP).v,$(LBIST_CONFIG)) \
	  NUM_CORES=$(PNR_CORES) finish > $(LBIST_LAYOUT)/flow.log 2>&1 \
	  || { tail -n 40 $(LBIST_LAYOUT)/flow.log; exit 1; }
	python3 syn/layout/report.py --block --clock-output cut_clk $(LBIST_PNR) $(LBIST_TOP)

# The routed netlist of pnr-lbist against the RTL of the ASAP7 file list. The clock gate is the
# kit's cell in both designs and is compared at its pins.
equiv-lbist:
	mkdir -p $(BUILD)/equiv-lbist
	EQUIV_FILELIST=$(LBIST_ASAP7_F) EQUIV_MACROS= $(EQUIV_RUN) $(LBIST_TOP) \
	  $(LBIST_LAYOUT)/flow/results/asap7/$(LBIST_TOP)/base/6_final.v $(LBIST_LAYOUT)/synth/stages \
	  $(BUILD)/equiv-lbist/routed $(LBIST_PARAMS) > $(BUILD)/equiv-lbist/routed.result; \
	  status=$$?; cat $(BUILD)/equiv-lbist/routed.result; exit $$status

# The testbench's key-on signature and chain mask are parameters of the block, so the netlist
# for gate-level simulation is synthesized with them, apart from that of pnr-lbist.
LBIST_GLS        := $(BUILD)/gls-lbist
LBIST_KEYON_SVH  := dv/tests/cases/hlsc_lbist_keyon.svh
LBIST_GLS_PARAMS  = $(shell sed -n -e 's/.*TB_KEYON_EXPECT *= *\(.*\);/KEYON_EXPECT=\1/p' \
                      -e 's/.*TB_KEYON_MASK *= *\(.*\);/KEYON_CHAIN_MASK=\1/p' $(LBIST_KEYON_SVH))

gls-lbist:
	rm -rf $(LBIST_GLS)
	mkdir -p $(LBIST_GLS)
	SYNTH_THREADS=$(PNR_CORES) $(SYNTH_RUN) $(LBIST_ASAP7_F) $(LBIST_GLS)/synth $(LBIST_TOP) \
	  $(LBIST_SDC) $(foreach param,$(LBIST_GLS_PARAMS),"$(param)") > $(LBIST_GLS)/synth.log 2>&1 \
	  || { tail -n 40 $(LBIST_GLS)/synth.log; exit 1; }
	bash dv/lbist/gate/run.sh $(LBIST_GLS)/runs $(LBIST_GLS)/synth/$(LBIST_TOP).v

# MUTANTS OF THE LOGIC BIST
.PHONY: mutants-lbist

# Rows marked equivalent are proved again after the run.
mutants-lbist:
	python3 dv/mutants/run.py --block lbist --build $(abspath $(BUILD))/mutants-lbist --jobs $(JOBS)
	python3 dv/mutants/equiv.py --block lbist --build $(abspath $(BUILD))/mutants-lbist/equiv

# FORMAL PROOFS OF THE LOGIC BIST AT A SMALL SIZE
# All tasks at once unless FORMAL_JOBS limits them
.PHONY: formal-lbist

formal-lbist:
	bash formal/lbist/run.sh $(abspath $(BUILD))/formal-lbist $(FORMAL_JOBS)

# LOGIC BIST COVERAGE
# Same measure as coverage, on the logic BIST's RTL, tests and test plan alone
.PHONY: coverage-lbist ci-coverage-lbist

coverage-lbist:
	python3 dv/coverage/run.py --block lbist --build $(abspath $(BUILD))/coverage-lbist \
	  --jobs $(JOBS)

ci-coverage-lbist: ci-test
	python3 dv/coverage/run.py --block lbist --build $(abspath $(BUILD))/coverage-lbist \
	  --jobs $(JOBS) --from $(abspath $(BUILD))/test
