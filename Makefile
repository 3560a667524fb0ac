include tools/tools.mk

BUILD := build
TOP := amp_top
FULL_LIST := rtl/amp_full.f
PNR_LIST := rtl/amp_pnr.f
PROOF_LIST := rtl/amp_proof.f
LINT_LISTS ?= $(FULL_LIST) $(PNR_LIST) $(PROOF_LIST)
LINT_TOP ?= $(TOP)
ELAB_LIST ?= $(FULL_LIST)
ELAB_TOP ?= $(TOP)
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_PORTS := syn/fakeram_ports.v
SYNTH_SDC := syn/amp_top_synth.sdc
PNR_CONFIG := syn/config.mk

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
SBY ?= sby
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -mcx16

TEST_DIR := $(BUILD)/test
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_ENFORCE ?= 1
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS ?= $(wildcard dv/formal/*.sby)
MODEL_DIR := $(BUILD)/model
MURPHI_MODELS ?= $(wildcard dv/murphi/*.m)
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
EQUIV_DIR := $(BUILD)/equiv
GLS_DIR := $(BUILD)/gls

TESTS :=
include $(wildcard dv/*/tests.mk)

.PHONY: all ci lint test elab model formal coverage mutants synth equiv gls pnr tools clean

all: ci

ci: lint elab test gls formal mutants coverage

tools:
	@$(tools_check_command)

# LINT
lint:
	@status=0; \
	for list in $(LINT_LISTS); do \
	  echo "lint $$list (Verilator)"; \
	  $(VERILATOR) --lint-only -Wall --quiet-stats --timescale 1ns/1ps --top-module $(LINT_TOP) \
	    $(LINT_WAIVERS) -f $$list || status=1; \
	  echo "lint $$list (slang)"; \
	  $(SLANG) --quiet --timescale 1ns/1ps --top $(LINT_TOP) -f $$list || status=1; \
	done; \
	exit $$status

# TESTS
# Every test runs on its own, and the summary line counts the verdicts of the tests listed.
define summarize
pass=0; fail=0; \
for name in $(2); do \
  if [ "$$(cat $(1)/$$name.log.result 2>/dev/null)" = PASS ]; then \
    pass=$$((pass + 1)); \
  else \
    fail=$$((fail + 1)); \
  fi; \
done; \
echo "$$pass passed, $$fail failed"; \
[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
endef

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix test-,$(TESTS))
	@$(call summarize,$(TEST_DIR),$(TESTS))

test-%:
	@dv/run_test.sh $* $(TEST_DIR)/$*.log '$(call sim_command,$($*_TOP),$($*_F),$($*_ARGS))'

# MUTANTS
# Each row of the fault table runs its test on its own copy of the RTL, JOBS rows at a time.
mutants:
	@JOBS=$(JOBS) dv/mutants/run.sh

# SYNTHESIS LINT
elab:
	$(call elab_command,$(ELAB_TOP),$(ELAB_LIST),$(MACRO_PORTS))

# MURPHI MODELS
model:
	@mkdir -p $(MODEL_DIR)
	@if [ -z "$(MURPHI_MODELS)" ]; then echo "model: no dv/murphi/*.m model found"; exit 1; fi
	@status=0; \
	for model in $(MURPHI_MODELS); do \
	  name=$$(basename $$model .m); \
	  if $(RUMUR) --output $(MODEL_DIR)/$$name.c $$model > $(MODEL_DIR)/$$name.log 2>&1 && \
	     $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread \
	       >> $(MODEL_DIR)/$$name.log 2>&1 && \
	     $(MODEL_DIR)/$$name >> $(MODEL_DIR)/$$name.log 2>&1; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name (see $(MODEL_DIR)/$$name.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# FORMAL PROOFS
# sby runs in the folder of each .sby file, so [files] paths are relative to it. It exits 0
# only if every task passed, so an undecided proof or a missing engine fails.
formal:
	@mkdir -p $(FORMAL_DIR)
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: no dv/formal/*.sby proof found"; exit 1; fi
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  if (cd $$(dirname $$proof) && $(SBY) -f --prefix $(CURDIR)/$(FORMAL_DIR)/$$name \
	      $$(basename $$proof)) > $(FORMAL_DIR)/$$name.log 2>&1; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name (see $(FORMAL_DIR)/$$name.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# COVERAGE
# Each testbench is built once by Verilator with line coverage, which also counts every branch
# arm, and every test then runs from a random start state.
VERILATOR_COVERAGE_FLAGS ?= --binary --timing --assert --coverage-line -Wno-fatal --quiet \
  --timescale 1ns/1ps -j 2

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/*.result $(COVERAGE_DIR)/*.dat
	@printf '%s\n' $(foreach name,$(TESTS),'$(name) $($(name)_TOP) $($(name)_F) $($(name)_ARGS)') | \
	  VERILATOR='$(VERILATOR)' VERILATOR_FLAGS='$(VERILATOR_COVERAGE_FLAGS)' \
	  dv/coverage_run.sh $(COVERAGE_DIR) $(JOBS)
	@($(call summarize,$(COVERAGE_DIR),$(TESTS))); echo $$? > $(COVERAGE_DIR)/tests.status
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/*.dat
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	@rm -rf $(COVERAGE_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	@dv/coverage_summary.sh $(COVERAGE_DIR)/merged.info rtl/ | tee $(COVERAGE_DIR)/report.txt
	@line=$$(awk '/^line/ { sub(/%/, "", $$3); print int($$3) }' $(COVERAGE_DIR)/report.txt); \
	branch=$$(awk '/^branch/ { sub(/%/, "", $$3); print int($$3) }' $(COVERAGE_DIR)/report.txt); \
	if [ $$line -ge $(COVERAGE_MIN) ] && [ $$branch -ge $(COVERAGE_MIN) ]; then \
	  echo "coverage: at or above $(COVERAGE_MIN)%"; \
	elif [ "$(COVERAGE_ENFORCE)" = 1 ]; then \
	  echo "coverage: below $(COVERAGE_MIN)%"; exit 1; \
	else \
	  echo "coverage: below $(COVERAGE_MIN)% (threshold not yet enforced)"; \
	fi
	@exit $$(cat $(COVERAGE_DIR)/tests.status)

# SYNTHESIS
synth: check-flow-home
	$(call synth_command,$(TOP),$(FULL_LIST),$(SYNTH_SDC),$(SYNTH_DIR))
	@cat $(SYNTH_DIR)/summary.txt

equiv: check-flow-home
	$(call equiv_command,$(TOP),$(FULL_LIST),$(SYNTH_DIR),$(EQUIV_DIR))

# GATE-LEVEL SIMULATION
# The engine is synthesized at proof size, where its RAMs are flops, and the netlist takes the
# place of the RTL under the proof-size book tests. Only the defines and packages of the RTL list
# are kept and the testbench list loses its -f lines, so the bound checkers, which name internal
# signals, stay out.
GLS_TOP := amp_engine
GLS_TB_LIST := dv/book/book_tb_proof.f
GLS_TESTS ?= $(foreach name,$(TESTS),$(if $(filter $(GLS_TB_LIST),$($(name)_F)),$(name)))

gls: check-flow-home
	$(call synth_command,$(GLS_TOP),$(PROOF_LIST),$(SYNTH_SDC),$(GLS_DIR)/synth)
	@{ grep -E '^\+define\+|_pkg\.sv$$' $(PROOF_LIST); \
	  echo +define+AMP_GATE_LEVEL; \
	  echo $(GLS_DIR)/synth/$(GLS_TOP).v; \
	  grep -v '^-f' $(GLS_TB_LIST); } > $(GLS_DIR)/tb.f
	@rm -f $(GLS_DIR)/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix gls-,$(GLS_TESTS))
	@$(call summarize,$(GLS_DIR),$(GLS_TESTS))

gls-%:
	@dv/run_test.sh $* $(GLS_DIR)/$*.log '$(call gls_command,$($*_TOP),$(GLS_DIR)/tb.f,$($*_ARGS))'

# LAYOUT
# The reduced build is synthesized first, and the flow starts from that netlist.
PNR_TARGET ?= finish

pnr: check-flow-home
	$(call synth_command,$(TOP),$(PNR_LIST),$(SYNTH_SDC),$(PNR_DIR)/synth)
	@mkdir -p $(PNR_DIR)/flow
	$(call pnr_command,$(CURDIR)/$(PNR_CONFIG),$(CURDIR)/$(PNR_DIR)/synth/$(TOP).v,$(PNR_DIR)/flow,$(PNR_TARGET))

.PHONY: check-flow-home
check-flow-home:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(FLOW_HOME)/platforms/asap7" ]; then \
	  echo "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
