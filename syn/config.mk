export PLATFORM = asap7
export DESIGN_NAME = amp_top
export DESIGN_NICKNAME = amp_top

export VERILOG_FILES = $(addprefix $(DESIGN_DIR)/../,$(filter %.sv %.v,$(file < $(DESIGN_DIR)/../rtl/amp_pnr.f)))
export VERILOG_DEFINES = -DAMP_CFG_PNR
export SDC_FILE = $(DESIGN_DIR)/amp_top.sdc

# Every macro shape that the RAM wrappers can choose
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 10 10

# With no margin, the hierarchical layout ended 3 ps short of hold at the fast corner on 20 ends,
# since hold was repaired on global routes and detailed routing moved it
export HOLD_SLACK_MARGIN = 20

export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corner_report.tcl

# Units stay modules of the netlist through the layout, so that each can be proved on its own
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
