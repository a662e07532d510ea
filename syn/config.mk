export DESIGN_NAME     = $(PNR_TOP)
export PLATFORM        = asap7
export SDC_FILE        = $(dir $(DESIGN_CONFIG))mst_toe.sdc
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)

# CORNERS
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
PNR_MACROS             = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
                         fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export MACRO_PLACE_HALO = 2 2
# Every macro has its pins on M4 along one edge. Units with tens of macros get the platform's
# 10 um halo, so that each pin edge faces a channel and not the next macro.
ifneq ($(filter $(DESIGN_NAME),mst_tmpl_store mst_instr mst_rtx_buf),)
export MACRO_PLACE_HALO = 10 10
endif
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# The builder's vector inputs give it 3,664 pins, more than the pin positions on the
# edge of a die at 40 % or at 24 %, so its core is made larger.
ifeq ($(PNR_TOP),mst_frame_builder)
export CORE_UTILIZATION ?= 22
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY   ?= 0.60

# TIMING REPAIR
# Hold is repaired against estimated wires, and the extracted layout lost up to 1 ps at the fast corner.
export HOLD_SLACK_MARGIN ?= 10

# HOOKS
export PRE_CTS_TCL     = $(dir $(DESIGN_CONFIG))reset_delays.tcl
export POST_CTS_TCL    = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_REPAIR_TIMING_POST_PLACE_TCL = $(dir $(DESIGN_CONFIG))place_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
