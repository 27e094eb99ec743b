# Karakul-QRS synthesis setup

# Run from $(FLOW_HOME) with DESIGN_CONFIG pointing here and WORK_HOME in the
# build folder. KRK_BUILD names the file list rtl/krk_$(KRK_BUILD).f: full,
# drive, or full_q4 and drive_q4 for the reduced size.
KRK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
KRK_BUILD ?= full

export PLATFORM = asap7

ifneq ($(filter drive%,$(KRK_BUILD)),)
export DESIGN_NAME = krk_qrs_drive_top
else
export DESIGN_NAME = krk_qrs_top
endif
export DESIGN_NICKNAME = krk_qrs_$(KRK_BUILD)

# Sources, include folders and defines from the file list of the build. The
# flow expands every variable of this file for its issue report, so the list
# functions are dropped once read, because without their arguments they would
# run sed on no file.
include $(KRK_ROOT)/syn/file_list.mk
KRK_LIST := $(call krk_list_expand,rtl/krk_$(KRK_BUILD).f,$(KRK_ROOT))
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES := $(addprefix $(KRK_ROOT)/,$(call krk_list_sources,$(KRK_LIST)))
export VERILOG_INCLUDE_DIRS := $(addprefix $(KRK_ROOT)/,$(call krk_list_incdirs,$(KRK_LIST)))
export VERILOG_DEFINES := -DKRK_ASAP7_MACROS $(addprefix -D,$(call krk_list_defines,$(KRK_LIST)))
$(foreach function,words nested expand sources incdirs defines,$(eval undefine krk_list_$(function)))
export SDC_FILE = $(KRK_ROOT)/syn/constraint.sdc
export SYNTH_CANONICALIZE_TCL = $(KRK_ROOT)/syn/merge_modules.tcl

# Keep each timestamp copy a module of its own. The copies are smaller than
# the platform's keep size, and once flattened they would merge into one
# register that drives the whole chip again. A unit run holds no copy.
ifneq ($(filter krk_qrs_top krk_qrs_drive_top,$(DESIGN_NAME)),)
export SYNTH_KEEP_MODULES = krk_time_copy
endif

# Yosys infers each 1,024 x 26 half of the quarter-wave sine table as a ROM and
# then maps it to gates. Allow that size, because the RAM wrappers keep every
# array in flops at 4,096 bits or fewer.
export SYNTH_MEMORY_MAX_BITS = 26624

# Memory macros: instruction memory, weight memory and the record buffer
KRK_MACROS = fakeram7_2048x39 fakeram_256x128 fakeregfile_128x64 fakeram7_256x256 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(KRK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KRK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map does not apply to this flow
export ADDER_MAP_FILE :=

# Repair hold with a margin at clock tree synthesis, because the routed wires
# left paths a few picoseconds short at the fast corner without one. A margin
# of 30 ps is more than the paths into the record buffer's macros can reach.
export HOLD_SLACK_MARGIN = 15

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
