# OpenROAD flow configuration shared by every unit placed on its own
export PLATFORM               = asap7
export DESIGN_NAME            ?= wz_seg
export DESIGN_NICKNAME        ?= $(DESIGN_NAME)
export WZ_ROOT                ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES          ?= $(WZ_ROOT)/rtl/common/wz_pkg.sv
export SDC_FILE               = $(WZ_ROOT)/syn/constraints.sdc
export VERILOG_DEFINES        = -D SYNTHESIS -D WZ_ASAP7_MACROS

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO       = 5 5
export GDS_ALLOW_EMPTY        = fake.*
export ADDER_MAP_FILE         =

export CORE_UTILIZATION       ?= 40
export PLACE_DENSITY          ?= 0.60
export SKIP_LAST_GASP         = 1

# Pins on two layers per direction, so wide struct ports fit a compact die
export IO_PLACER_H            = M4 M6
export IO_PLACER_V            = M5 M7

export POST_FLOORPLAN_TCL     = $(WZ_ROOT)/syn/time_reset.tcl
export PRE_CTS_TCL            = $(WZ_ROOT)/syn/port_clock.tcl

# Hold is repaired at the worst corner, the fast one, on estimated
# parasitics. Routing took 3 to 4 ps of fast-corner hold slack from that
# estimate on the sub-units laid out with these port delays, which the margin
# covers. At 40 ps the repair ran out of buffers in wz_rr_rmw, on paths whose
# hold was already met.
export HOLD_SLACK_MARGIN      = 20

# Register-file and one-port SRAM macros used by the RAM wrappers
WZ_MACROS                     = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
                                fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
export ADDITIONAL_LEFS        = $(foreach m,$(WZ_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(WZ_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
