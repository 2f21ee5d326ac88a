# OpenROAD flow configuration

export PLATFORM = asap7
export DESIGN_NICKNAME = aquileia
export DESIGN_NAME ?= aq_top
export AQ_BUILD ?= small

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Share one module among identical instances
# slang otherwise elaborates every instance into a module of its own, so
# each channel engine would be mapped again. With instance caching turned
# on, instances with the same parameters share one body.
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
export SYNTH_CANONICALIZE_TCL = $(AQ_SYN_DIR)/canonicalize.tcl

# Map each module on its own
# ABC took over 20 minutes on one flattened channel engine, so the netlist
# keeps its hierarchy and ABC maps one module at a time.
export SYNTH_HIERARCHICAL = 1

# Sources and constraints
AQ_FILE_LIST ?= $(AQ_SYN_DIR)/build/files_$(AQ_BUILD).txt
export VERILOG_FILES = $(shell cat $(AQ_FILE_LIST))
export VERILOG_DEFINES = $(if $(filter small,$(AQ_BUILD)),-DAQ_BUILD_SMALL) -DSYNTHESIS
export SDC_FILE = $(AQ_SYN_DIR)/constraint.sdc

# Macros used by the RAM wrappers
export ADDITIONAL_LEFS = $(foreach m,fakeram_256x128 fakeram7_256x32 fakeram7_2048x39,$(PLATFORM_DIR)/lef/$(m).lef) \
  $(foreach m,fakeregfile_128x64 fakeregfile_64x64,$(PLATFORM_DIR)/lef/$(m).lef)
AQ_MACRO_LIBS = $(foreach m,fakeram_256x128 fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64,$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export ADDITIONAL_LIBS = $(AQ_MACRO_LIBS)

# Black boxes
# syn/run.sh passes a timing model per corner of every module that it
# leaves out. Only the timing reads them, because a Liberty cell carries
# no parameters and synthesis would refuse the instance.
AQ_MODELS_WC ?=
AQ_MODELS_BC ?=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(AQ_MACRO_LIBS) $(AQ_MODELS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(AQ_MACRO_LIBS) $(AQ_MODELS_BC)

# Keep 3 um around every macro
# With a 2 um halo the detailed placer could not legalize the cells between
# the small logger's register files (DPL-0036), and the power grid of aq_chan
# stopped at PDN-0179. A 5 um halo tripled the footprint of a 64-word
# register file, and the core grown around it set the router's memory.
export MACRO_PLACE_HALO = 3 3

export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Size the core from the design
# syn/floorplan.tcl lowers the utilization for a unit whose macros or pins
# do not fit a core at 40 %, such as the program store.
export PRE_FLOORPLAN_TCL = $(AQ_SYN_DIR)/floorplan.tcl

# Set the global router's capacity per unit
export PRE_GLOBAL_ROUTE_TCL = $(AQ_SYN_DIR)/global_route.tcl

# Repair hold with 10 ps to spare
# The last repair runs on global-route parasitics, and the extracted ones
# of the final timing can take a few picoseconds off a hold path. In the
# large repair unit they took 23 ps off the inputs of its record RAMs, whose
# routes cross the RAMs at the crowded core edge, so it gets 40 ps.
export HOLD_SLACK_MARGIN = $(if $(filter aq_repair,$(DESIGN_NAME)),40,10)
