# Commands of the team's simulator (poppy), synthesis (gatesyn), equivalence checker (eqcheck)
# and router (laypnr). The Makefile reaches them only through the variables and functions here.

TOOLS := poppy gatesyn eqcheck laypnr

# SIMULATOR
# $(call sim_command,TOP,FILE_LIST,PLUSARGS[,CACHE_DIR])
# With a cache folder, poppy keeps the compiled testbench there under a name made from its
# options, not its plusargs, and the next run with the same options loads it. It checks the
# sources first and compiles again when one changed, so a cache is never stale.
SIM_FLAGS ?= --timescale 1ns/1ps --seed 1
sim_command = poppy sim $(SIM_FLAGS) $(if $(4),--cache $(4)) --top $(1) -f $(2) $(3)

# GATE-LEVEL SIMULATION
# $(call gls_command,TOP,FILE_LIST,PLUSARGS)
# Zero delay, since specify blocks are off and no SDF is read. The kit ships its cell models at
# the typical corner only. They are functional, so they serve the slow-corner netlist as well.
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
gls_command = poppy sim $(SIM_FLAGS) -nospecify --top $(1) -f $(2) $(addprefix -v ,$(ASAP7_CELL_MODELS)) $(3)

# ASAP7 LIBRARIES
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SYNTHESIS LINT
# $(call elab_command,TOP,FILE_LIST,MACRO_PORTS)
# The macro port file is trusted and its empty modules stay black boxes.
elab_command = gatesyn lint --top $(1) --rules chip --no-latches --ours $(3) --empty-blackboxes -f $(2)

# SYNTHESIS
# $(call synth_command,TOP,FILE_LIST,SDC,OUT_DIR[,STAGES[,KEEP]])
# STAGES=no leaves out the inner stages, which only equivalence reads and which do not change
# the netlist. KEEP names modules that stay modules of the netlist with the ports of their text
# (set_keep_hierarchy -ports), so that nothing is optimized across their borders.
# Cell libraries go first, since the first library sets the units, and the macros last. The run
# record holds the text of FLOW-040, whose slack by the estimate of the layout is added to
# summary.txt beside the slack with ideal wires of synth.tcl.
define synth_command
mkdir -p $(4)
gatesyn --run-record $(4)/record.json tools/synth.tcl top=$(1) files=$(2) sdc=$(3) out=$(4) \
  threads=$(JOBS) reset=rst_n 'dont_use=$(ASAP7_DONT_USE)' 'libs=$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
  $(if $(5),stages=$(5)) $(if $(6),'keep=$(strip $(6))')
@native=$$(grep '^ *"native":' $(4)/record.json); \
slack=$$(echo "$$native" | sed -n -e 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.* is missed by \([0-9.]*\) ps.*/-\1/p'); \
if [ -z "$$slack" ]; then echo "synthesis: no slack in the note FLOW-040: $$native"; exit 1; fi; \
echo "estimate_slack_ps $$slack" >> $(4)/summary.txt
endef

# EQUIVALENCE
# $(call equiv_command,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR)
# The checker refuses inputs in its own folder, so equiv_job.py lays them out one folder below
# it, with physical-only cells of a routed netlist dropped. Macros that synthesis removed because
# nothing reads them are cut from the reference with their outputs left at x, which golden_x: free
# makes the netlist agree with whatever they hold, and the stages that still hold them are left
# out of the hint ladder. Only exit status 0 is a proof; 2 means no answer and fails like a
# difference. The control rule is off because eqcheck 0.14 finds no partner for the reset
# synchronizer's output flop, which drives the clears, and gives no answer; pulses on clocks and
# resets then go unchecked. The reset is named, since without it the checker found no relation
# between the registers of a routed netlist and the reference.
EQUIV_WALL_S ?= 3600
EQUIV_CONTROL_RULE ?= off
EQUIV_CLOCKS ?= clk
EQUIV_RESET ?= rst_n=0
ASAP7_PHYSICAL_CELLS = TAPCELL_* FILLER* DECAP*
define equiv_command
rm -rf $(5) && mkdir -p $(5)/in
gatesyn ref --top $(1) $(addprefix --lib ,$(ASAP7_MACRO_LIBS)) -o $(5)/in/ref.v \
  --findings $(5)/in/ref.findings -f $(2)
python3 tools/equiv_job.py --work $(5) --ref $(5)/in/ref.v --netlist $(3) --top $(1) \
  --lib $(ASAP7_SLOW_LIBS) --macro-lib $(ASAP7_MACRO_LIBS) --hints $(4) \
  --drop-cells $(foreach cell,$(ASAP7_PHYSICAL_CELLS),'$(cell)') --clock $(EQUIV_CLOCKS) \
  --reset $(EQUIV_RESET) --control-rule $(EQUIV_CONTROL_RULE) --threads $(JOBS) --wall $(EQUIV_WALL_S)
cd $(5) && eqcheck --config job.yaml
endef

# $(call equiv_units_command,TOP,FILE_LIST,NETLIST,WORK_DIR[,SYNTHESIZED])
# Proves each module of a hierarchical netlist against its RTL with equiv_units.py, which writes
# one reference per module with the modules below it as black boxes (their parameters from the
# reference of the module above), and one job per module through equiv_job.py. Each module takes
# the clocks and resets of the lists that are among its ports. The proofs run two threads each,
# and as many side by side as JOBS allows. verdicts.txt in WORK_DIR lists the module verdicts.
# SYNTHESIZED, the netlist that the layout started from, shows the drivers of module inputs that
# the layout left undriven because nothing reads them.
EQUIV_UNIT_WALL_S ?= 1800
EQUIV_UNIT_RESETS ?= rst_n=0 rst_n_async=0
define equiv_units_command
rm -rf $(4) && mkdir -p $(4)
python3 tools/equiv_units.py --netlist $(3) --top $(1) --files $(2) --work $(4) \
  --lib $(ASAP7_SLOW_LIBS) --macro-lib $(ASAP7_MACRO_LIBS) \
  --drop-cells $(foreach cell,$(ASAP7_PHYSICAL_CELLS),'$(cell)') --clock $(EQUIV_CLOCKS) \
  --reset $(EQUIV_UNIT_RESETS) --control-rule $(EQUIV_CONTROL_RULE) --threads 2 \
  --jobs $(shell echo $$(( ($(JOBS) + 1) / 2 ))) --wall $(EQUIV_UNIT_WALL_S) \
  $(if $(5),--synthesized $(5))
endef

# ROUTER
# $(call pnr_command,DESIGN_CONFIG,NETLIST,WORK_DIR,TARGET)
# The stock flow runs with the router in place of OpenROAD and takes the netlist of synthesis.
# The flow's make runs with -j1. Some of its files (2_1_floorplan.sdc) have no rule of their
# own and appear only beside a stage's database, so a parallel make asks for them too early.
# The router takes NUM_CORES instead.
# keep_module_ports.tcl goes in before every stage of the flow. Without it, the repairs of the
# hierarchical layout ran new nets through 2,905 new ports across the module borders, and the
# routed modules no longer had the ports of their RTL.
ROUTER = $(shell command -v laypnr)
PNR_STAGES = FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE \
  RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL \
  DENSITY_FILL FINAL_REPORT
PNR_HOOKS = $(foreach stage,$(PNR_STAGES),PRE_$(stage)_TCL=$(abspath tools/keep_module_ports.tcl))
pnr_command = $(MAKE) -j1 -C $(3) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) $(PNR_HOOKS) \
  OPENROAD_EXE=$(ROUTER) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(JOBS) $(4)

# TOOL CHECK
define tools_check_command
status=0; for tool in $(TOOLS); do \
  if command -v $$tool >/dev/null; then \
    echo "$$tool: $$($$tool --version 2>&1 | head -n 1)"; \
  else \
    echo "$$tool: not found"; status=1; \
  fi; \
done; exit $$status
endef
