GD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# RUN SELECTION
# GD_TOP is the whole codec or one unit, GD_M the field degree of the build.
export GD_TOP ?= gd_codec
export GD_M ?= 9

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(GD_TOP)
export DESIGN_NICKNAME = $(GD_TOP)_m$(GD_M)
export GD_FILE_LIST ?= $(if $(filter gd_lb% gd_chain_mux,$(GD_TOP)),rtl/gd_lbist.f,rtl/gd_codec.f)
export VERILOG_FILES = $(addprefix $(GD_ROOT)/,$(filter %.v,$(shell cat $(GD_ROOT)/$(GD_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(GD_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = M $(GD_M)
export SDC_FILE = $(GD_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# DICTIONARY MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOST
export NUM_CORES ?= $(shell nproc)
export TMPDIR = /tmp
