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
SIM_CACHE ?= $(BUILD)/sim-cache
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_ENFORCE ?= 1
COVERAGE_EXCLUSIONS := $(wildcard dv/coverage/exclusions.tsv)
TEST_PLAN := doc/test_plan.rst
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS ?= $(wildcard dv/formal/*.sby)
MUTANT_DIR ?= $(BUILD)/mutants
MODEL_DIR := $(BUILD)/model
MURPHI_MODELS ?= $(wildcard dv/murphi/*.m)
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
EQUIV_DIR := $(BUILD)/equiv
GLS_DIR := $(BUILD)/gls

TESTS :=
include $(wildcard dv/*/tests.mk)

# PARALLEL JOBS
# Every phase takes its jobs from the one pool of make, so the phases of make ci run side by side.
# An explicit -j on the command line wins over JOBS.
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

.PHONY: all ci lint test elab model formal formal-full coverage mutants synth equiv equiv-pnr equiv-pnr-synth gls pnr pnr-report tools clean

all: ci

# The proofs and the coverage builds hold the longest jobs, so they start first and the short
# phases fill the cores at the end.
ci: formal coverage test mutants gls lint elab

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
	@$(MAKE) --no-print-directory $(addprefix test-,$(TESTS)) TEST_ORDER=1
	@$(call summarize,$(TEST_DIR),$(TESTS))

test-%:
	@dv/run_test.sh $* $(TEST_DIR)/$*.log '$(call sim_command,$($*_TOP),$($*_F),$($*_ARGS),$(SIM_CACHE))'

# In make test every other test of a testbench and file list waits for the first one, which leaves
# the compiled testbench in SIM_CACHE. Run alone, a test compiles or loads it itself.
define wait_for_first
$(if $(first.$(2)),test-$(1): | test-$(first.$(2)),first.$(2) := $(1))
endef

ifeq ($(TEST_ORDER),1)
$(foreach name,$(TESTS),$(eval $(call wait_for_first,$(name),$($(name)_TOP)@$($(name)_F))))
endif

# MUTANTS
# Each row of the fault table (or of MUTANTS, if set) runs its test on its own copy of the RTL.
MUTANTS ?=

mutants:
	+@MUTANT_DIR=$(MUTANT_DIR) dv/mutants/run.sh $(MUTANTS)

mutant-%:
	@MUTANT_DIR=$(MUTANT_DIR) dv/mutants/run.sh --one $*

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
# only if every task passed, so an undecided proof or a missing engine fails. Its tasks take
# their jobs from the pool of make.
FORMAL_NAMES := $(basename $(notdir $(FORMAL_PROOFS)))

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: no dv/formal/*.sby proof found"; exit 1; fi
	@$(MAKE) --no-print-directory $(addprefix formal-,$(FORMAL_NAMES))
	@for name in $(FORMAL_NAMES); do \
	  [ "$$(cat $(FORMAL_DIR)/$$name.result 2>/dev/null)" = PASS ] || exit 1; \
	done

formal-%: dv/formal/%.sby
	+@mkdir -p $(FORMAL_DIR)
	+@if (cd dv/formal && $(SBY) -f --prefix $(CURDIR)/$(FORMAL_DIR)/$* $*.sby) \
	    > $(FORMAL_DIR)/$*.log 2>&1; then \
	  echo PASS > $(FORMAL_DIR)/$*.result; echo "PASS $*"; \
	else \
	  echo FAIL > $(FORMAL_DIR)/$*.result; echo "FAIL $* (see $(FORMAL_DIR)/$*.log)"; \
	fi

# The empty-book task of the book proof runs to a smaller depth in make formal than its stated
# one, which make formal-full reaches outside CI.
formal-full:
	+@mkdir -p $(FORMAL_DIR)
	+@if (cd dv/formal && $(SBY) -f --prefix $(CURDIR)/$(FORMAL_DIR)/book book.sby empty_full) \
	    > $(FORMAL_DIR)/book_full.log 2>&1; then \
	  echo "PASS book empty_full"; \
	else \
	  echo "FAIL book empty_full (see $(FORMAL_DIR)/book_full.log)"; exit 1; \
	fi

# COVERAGE
# Verilator builds each testbench and file list once with line coverage, which also counts every
# branch arm, and with the covergroups of the testbench monitors. Every test then runs from its
# build with a random start state. The lines of dv/coverage/exclusions.tsv are left out of the
# line and branch figures, and the bin report fails on a bin never hit that the test plan does
# not exclude. A failed build leaves no binary, so each of its tests fails. The C++ of a build is
# joined into two units, as the build mode of Verilator does with -j 2, because one unit per file
# took about 50% more CPU time.
VERILATOR_COVERAGE_FLAGS ?= --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal --quiet \
  --timescale 1ns/1ps --output-groups 2
coverage_build = $($(1)_TOP)-$(subst /,-,$(basename $($(1)_F)))

# C++ OPTIMIZATION
# Most models are compiled at -O0. For the directory testbench this cut the C++ compile from
# about 400 to 80 CPU-seconds, and its tests took 35 more. The builds below run long enough to
# be compiled at -O1, which took 290 CPU-seconds for the top testbench where -Os took 640, and
# its tests ran about a third slower.
COVERAGE_OPTIMIZED ?= amp_top_tb-dv-top-top_tb amp_top_tb-dv-top-top_tb_pnr amp_book_tb-dv-book-book_tb \
  amp_model_selftest-dv-model-model
coverage_opt = $(if $(filter $(1),$(COVERAGE_OPTIMIZED)),-O1,-O0)

# Where ccache is installed, the Verilator runtime is compiled once and every other build takes
# it from the cache.
OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# The tests of the largest builds are asked for first, so that those builds start at once.
COVERAGE_FIRST ?= amp_top_tb amp_book_tb amp_order_directory_tb amp_defer_tb amp_lane_checker_tb
COVERAGE_ORDER = $(foreach top,$(COVERAGE_FIRST),$(foreach name,$(TESTS),$(if $(filter $(top),$($(name)_TOP)),$(name)))) \
  $(foreach name,$(TESTS),$(if $(filter $($(name)_TOP),$(COVERAGE_FIRST)),,$(name)))

define coverage_rules
coverage-test-$(1): coverage-build-$(2)
coverage_top.$(2) := $($(1)_TOP)
coverage_list.$(2) := $($(1)_F)
endef

$(foreach name,$(TESTS),$(eval $(call coverage_rules,$(name),$(call coverage_build,$(name)))))

coverage:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory $(addprefix coverage-test-,$(COVERAGE_ORDER))
	@($(call summarize,$(COVERAGE_DIR),$(TESTS))) > $(COVERAGE_DIR)/tests.txt; echo $$? > $(COVERAGE_DIR)/tests.status
	@sed 's/^/coverage: /' $(COVERAGE_DIR)/tests.txt
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/*.dat
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	@$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	@dv/coverage_summary.sh $(COVERAGE_DIR)/merged.info rtl/ $(COVERAGE_EXCLUSIONS) \
	  > $(COVERAGE_DIR)/report.txt; echo $$? > $(COVERAGE_DIR)/report.status; cat $(COVERAGE_DIR)/report.txt
	@python3 dv/coverage_bins.py $(COVERAGE_DIR)/merged.dat $(TEST_PLAN) > $(COVERAGE_DIR)/bins.txt; \
	  echo $$? > $(COVERAGE_DIR)/bins.status; cat $(COVERAGE_DIR)/bins.txt
	@[ "$$(cat $(COVERAGE_DIR)/report.status)" = 0 ]
	@line=$$(awk '/^line/ { sub(/%/, "", $$3); print int($$3) }' $(COVERAGE_DIR)/report.txt); \
	branch=$$(awk '/^branch/ { sub(/%/, "", $$3); print int($$3) }' $(COVERAGE_DIR)/report.txt); \
	if [ $$line -ge $(COVERAGE_MIN) ] && [ $$branch -ge $(COVERAGE_MIN) ]; then \
	  echo "coverage: at or above $(COVERAGE_MIN)%"; \
	elif [ "$(COVERAGE_ENFORCE)" = 1 ]; then \
	  echo "coverage: below $(COVERAGE_MIN)%"; exit 1; \
	else \
	  echo "coverage: below $(COVERAGE_MIN)% (threshold not yet enforced)"; \
	fi
	@[ "$$(cat $(COVERAGE_DIR)/bins.status)" = 0 ] || { echo "coverage: cover point bins missed"; exit 1; }
	@exit $$(cat $(COVERAGE_DIR)/tests.status)

# The C++ compile of each build is a sub-make, so it takes its jobs from the same pool. The second
# line of the .times file is the CPU time of the build (user, system).
coverage-build-%:
	@mkdir -p $(COVERAGE_DIR)
	@if $(VERILATOR) $(VERILATOR_COVERAGE_FLAGS) -Mdir $(COVERAGE_DIR)/$* \
	    --top-module $(coverage_top.$*) -f $(coverage_list.$*) -o sim > $(COVERAGE_DIR)/$*.build.log 2>&1 && \
	  $(MAKE) -s --no-print-directory -C $(COVERAGE_DIR)/$* -f V$(coverage_top.$*).mk \
	    OBJCACHE=$(OBJCACHE) OPT_FAST=$(call coverage_opt,$*) \
	    >> $(COVERAGE_DIR)/$*.build.log 2>&1; then :; \
	else \
	  echo "coverage: build of $* failed (see $(COVERAGE_DIR)/$*.build.log)"; \
	fi; \
	times > $(COVERAGE_DIR)/$*.build.times

coverage-test-%:
	@dv/run_test.sh $* $(COVERAGE_DIR)/$*.log '$(COVERAGE_DIR)/$(call coverage_build,$*)/sim \
	  +verilator+seed+1 +verilator+rand+reset+2 +verilator+coverage+file+$(COVERAGE_DIR)/$*.dat \
	  $($*_ARGS)'

# SYNTHESIS
synth: check-flow-home
	$(call synth_command,$(TOP),$(FULL_LIST),$(SYNTH_SDC),$(SYNTH_DIR))
	@cat $(SYNTH_DIR)/summary.txt

# EQUIVALENCE
# make equiv proves the full-size netlist of make synth against the RTL, flat. The reduced build
# keeps the units of PNR_UNITS as modules from synthesis through the layout, and make equiv-pnr
# proves each module of the routed netlist that the flow of make pnr leaves in PNR_FLOW_DIR
# against its RTL, with the modules below it as black boxes on both sides, so that the proofs of
# the upper modules cover the wiring between the units. make equiv-pnr-synth does the same for the
# synthesized netlist that the flow starts from. Each fails on a module without a proof. For the
# routed netlist, an input that the layout left undriven is joined to its driver in the
# synthesized netlist where the module never reads it, and every output bit that no module above
# reads, driven or not, is left out of its module's proof.
PNR_SYNTH_DIR ?= $(PNR_DIR)/synth
PNR_FLOW_DIR ?= $(PNR_DIR)/flow
PNR_ROUTED ?= $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base/6_final.v

equiv: check-flow-home
	$(call equiv_command,$(TOP),$(FULL_LIST),$(SYNTH_DIR)/$(TOP).v,$(SYNTH_DIR)/stages,$(EQUIV_DIR)/full)

equiv-pnr-synth: check-flow-home
	$(call equiv_units_command,$(TOP),$(PNR_LIST),$(PNR_SYNTH_DIR)/$(TOP).v,$(EQUIV_DIR)/pnr-synth)

equiv-pnr: check-flow-home
	$(call equiv_units_command,$(TOP),$(PNR_LIST),$(PNR_ROUTED),$(EQUIV_DIR)/pnr,$(PNR_SYNTH_DIR)/$(TOP).v)

# GATE-LEVEL SIMULATION
# The engine is synthesized at proof size, where its RAMs are flops, and the netlist takes the
# place of the RTL under the proof-size book tests. amp_top is synthesized from the reduced build,
# whose RAMs are macros, and runs one top-level test with the macro models of dv/gls. Only the
# defines and packages of the RTL list are kept and the testbench list loses its -f lines, so the
# bound checkers, which name internal signals, stay out. The port checker of the top testbench
# names ports only and stays in. Both netlists serve simulation alone, so synthesis leaves out
# the inner stages that only equivalence reads.
GLS_ENGINE := amp_engine
GLS_ENGINE_TB_LIST := dv/book/book_tb_proof.f
GLS_TESTS ?= $(foreach name,$(TESTS),$(if $(filter $(GLS_ENGINE_TB_LIST),$($(name)_F)),$(name)))
GLS_TOP_DIR := $(GLS_DIR)/top
GLS_TOP_TEST ?= top_random_pnr
GLS_MACRO_MODELS := dv/gls/amp_gls_ram.sv dv/gls/amp_gls_fakeram.sv

# $(call gls_file_list,RTL_LIST,SOURCES,TB_LIST,OUT_FILE)
define gls_file_list
{ grep -E '^\+define\+|_pkg\.sv$$' $(1); \
  echo +define+AMP_GATE_LEVEL; \
  printf '%s\n' $(2); \
  grep -v '^-f' $(3); } > $(4)
endef

.PHONY: gls-engine gls-top

gls: gls-engine gls-top

gls-engine: check-flow-home
	$(call synth_command,$(GLS_ENGINE),$(PROOF_LIST),$(SYNTH_SDC),$(GLS_DIR)/synth,no)
	@$(call gls_file_list,$(PROOF_LIST),$(GLS_DIR)/synth/$(GLS_ENGINE).v,$(GLS_ENGINE_TB_LIST),$(GLS_DIR)/tb.f)
	@rm -f $(GLS_DIR)/*.result
	@$(MAKE) --no-print-directory $(addprefix gls-,$(GLS_TESTS))
	@($(call summarize,$(GLS_DIR),$(GLS_TESTS))) > $(GLS_DIR)/tests.txt; status=$$?; \
	  sed 's/^/gls: /' $(GLS_DIR)/tests.txt; exit $$status

gls-%:
	@dv/run_test.sh $* $(GLS_DIR)/$*.log '$(call gls_command,$($*_TOP),$(GLS_DIR)/tb.f,$($*_ARGS))'

gls-top: check-flow-home
	$(call synth_command,$(TOP),$(PNR_LIST),$(SYNTH_SDC),$(GLS_TOP_DIR)/synth,no,$(PNR_UNITS))
	@$(call gls_file_list,$(PNR_LIST),$(GLS_MACRO_MODELS) $(GLS_TOP_DIR)/synth/$(TOP).v,$($(GLS_TOP_TEST)_F),$(GLS_TOP_DIR)/tb.f)
	@dv/run_test.sh $(GLS_TOP_TEST) $(GLS_TOP_DIR)/$(GLS_TOP_TEST).log \
	  '$(call gls_command,$($(GLS_TOP_TEST)_TOP),$(GLS_TOP_DIR)/tb.f,$($(GLS_TOP_TEST)_ARGS))' | sed 's/^/gls-top: /'; \
	  [ "$$(cat $(GLS_TOP_DIR)/$(GLS_TOP_TEST).log.result)" = PASS ]

# LAYOUT
# The reduced build is synthesized first, and the flow starts from that netlist. The units below
# stay modules with the ports of their text, and the flow keeps them (OPENROAD_HIERARCHICAL).
PNR_TARGET ?= finish
PNR_UNITS := amp_reset_sync amp_lane_checker amp_sequencer amp_engine amp_publisher amp_csr \
  amp_instrument_ctrl amp_order_directory amp_order_store amp_price_ladder amp_match_core \
  amp_core_issue amp_core_stage_lookup amp_mrt amp_core_stage_update amp_mrt_wheel amp_core_hc \
  amp_core_walk amp_core_fill amp_auction_uncross amp_core_schedule amp_core_queues \
  amp_core_report amp_core_status

pnr: check-flow-home
	$(call synth_command,$(TOP),$(PNR_LIST),$(SYNTH_SDC),$(PNR_DIR)/synth,no,$(PNR_UNITS))
	@mkdir -p $(PNR_DIR)/flow
	$(call pnr_command,$(abspath $(PNR_CONFIG)),$(abspath $(PNR_DIR)/synth/$(TOP).v),$(abspath $(PNR_DIR)/flow),$(PNR_TARGET))
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@python3 syn/pnr_report.py $(PNR_DIR)/flow

.PHONY: check-flow-home
check-flow-home:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(FLOW_HOME)/platforms/asap7" ]; then \
	  echo "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
