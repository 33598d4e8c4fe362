GD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# RUN SELECTION
# GD_TOP is a block top or one unit. GD_M is the field degree of the codec and the controller,
# GD_NMEM and GD_ADDR_W the memory count and word address width of the memory BIST, GD_NDOM the
# domain count of the on-chip clock controller.
export GD_TOP ?= gd_codec
export GD_M ?= 9
export GD_NMEM ?= 4
export GD_ADDR_W ?= 11
export GD_NDOM ?= 4
GD_MBIST := $(filter gd_mb%,$(GD_TOP))
GD_OCC := $(filter gd_occ%,$(GD_TOP))
GD_OCC_NDOM := $(filter gd_occ gd_occ_regs gd_occ_seq gd_occ_cond,$(GD_TOP))

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(GD_TOP)
export DESIGN_NICKNAME = $(if $(GD_MBIST),$(GD_TOP)_n$(GD_NMEM)_a$(GD_ADDR_W),$(if $(GD_OCC),$(GD_TOP)_d$(GD_NDOM),$(GD_TOP)_m$(GD_M)))
export GD_FILE_LIST ?= $(if $(GD_MBIST),rtl/gd_mbist.f,$(if $(GD_OCC),rtl/gd_occ.f,$(if $(filter gd_lb% gd_chain_mux,$(GD_TOP)),rtl/gd_lbist.f,rtl/gd_codec.f)))
export VERILOG_FILES = $(addprefix $(GD_ROOT)/,$(filter %.v,$(shell cat $(GD_ROOT)/$(GD_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(GD_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(if $(GD_MBIST),NMEM $(GD_NMEM) ADDR_W $(GD_ADDR_W),$(if $(GD_OCC),$(if $(GD_OCC_NDOM),NDOM $(GD_NDOM)),M $(GD_M)))
export SDC_FILE = $(GD_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
# The codec's dictionary and the controller's program use fakeram7_256x256, the line buffers
# fakeram7_2048x39. The on-chip clock controller has no macro.
GD_MACRO := $(if $(GD_MBIST),fakeram7_2048x39,fakeram7_256x256)
export ADDITIONAL_LEFS = $(if $(GD_OCC),,$(PLATFORM_DIR)/lef/$(GD_MACRO).lef)
export ADDITIONAL_LIBS = $(if $(GD_OCC),,$(PLATFORM_DIR)/lib/NLDM/$(GD_MACRO).lib)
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
