# Kelvin-RTR layout build: the reduced router (KLV_SMALL) with the input
# buffer deep enough for the ASAP7 register-file macros (KLV_LAYOUT)

KLV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# The reduced router is far past what routes here, so the layout is of its
# input port, the unit that holds the macros. Gate-level runs synthesize the
# whole router with DESIGN_NAME=klv_router.
export PLATFORM        = asap7
export DESIGN_NAME     ?= klv_input_port
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources, without the bound checkers that only simulation reads
KLV_FILE_LISTS := $(KLV_ROOT)/rtl/klv_router.f $(KLV_ROOT)/rtl/klv_prims.f
export VERILOG_FILES   := $(addprefix $(KLV_ROOT)/,$(filter-out -f %.f %_checker.sv,$(shell cat $(KLV_FILE_LISTS))))
export VERILOG_DEFINES = -D KLV_SMALL -D KLV_LAYOUT -D KLV_ASAP7_MACROS
export SDC_FILE        = $(KLV_ROOT)/syn/pnr/klv_layout.sdc

# Per-corner slack and unrouted nets for scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(KLV_ROOT)/syn/pnr/signoff.tcl

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Register-file macros of the input buffer
KLV_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(KLV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(KLV_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60

# Setup repair works on the worst tenth of the failing endpoints. Repairing
# every one after global route gained about 0.5 ps on the row-bus arbiter's
# paths, where the limited repair already stops.
export TNS_END_PERCENT = 10
