# =============================================================================
# config.mk : OpenROAD flow settings for builds D, S and PnR
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# CTM_BUILD selects the build (d, s or pnr). CTM_VERILOG_FILES and
# CTM_INCLUDE_DIRS come from its file list through scripts/synth.sh.
CTM_SYN_DIR              := $(dir $(lastword $(MAKEFILE_LIST)))
CTM_BUILD                ?= s

export PLATFORM           = asap7
export DESIGN_NICKNAME    = ctm_$(CTM_BUILD)
export DESIGN_NAME        = $(if $(filter s,$(CTM_BUILD)),ctm_top_s,ctm_top_d)
export VERILOG_FILES      = $(CTM_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(CTM_INCLUDE_DIRS)
export VERILOG_DEFINES    = -DCTM_RAM_MACROS
export SDC_FILE           = $(CTM_SYN_DIR)constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_CANONICALIZE_TCL = $(CTM_SYN_DIR)keep_units.tcl
export ADDER_MAP_FILE     =

# The area script maps in a fraction of the time of the speed script and
# still buffers and sizes for delay, which a design of this size needs.
export ABC_AREA           = 1

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------
CTM_MACROS               := $(shell cat $(CTM_SYN_DIR)macros.txt)

export ADDITIONAL_LEFS    = $(foreach m,$(CTM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(CTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Unit layout
# -----------------------------------------------------------------------------
# CTM_UNIT names a module of the PnR build to lay out alone, with
# CTM_UNIT_PARAMS as its parameters (name value pairs). The unit is
# synthesized flat and timed against syn/unit.sdc.
CTM_UNIT                 ?=
CTM_UNIT_PARAMS          ?=

# Core utilization (percent) and placement density of units that differ
# from the default. The read channel mux has 1,988 pins on 213 um2 of cells,
# so its die is sized by the pin slots of the IO placer.
CTM_UTIL_DEFAULT         := 40
CTM_DENSITY_DEFAULT      := 0.55
CTM_UTIL_ctm_core_rd_mux := 8

# The platform keeps every cell with "xp" in its name out of use, which
# includes its hold buffers (HB1xp67 to HB4xp67). Unit ports carry hold
# requirements on wide buses, so the hold buffers are allowed in unit runs.
CTM_XP_PREFIXES          := A B C D E F G I J K L M N O P Q R S T U V W X Y Z HA

ifneq ($(CTM_UNIT),)
override export DONT_USE_CELLS = *x1p*_ASAP7* $(foreach p,$(CTM_XP_PREFIXES),$(p)*xp*_ASAP7*) SDF* ICG*
export DESIGN_NAME        = $(CTM_UNIT)
export DESIGN_NICKNAME    = ctm_pnr_$(CTM_UNIT)
export SDC_FILE           = $(CTM_SYN_DIR)unit.sdc
export SYNTH_CANONICALIZE_TCL =
export VERILOG_TOP_PARAMS = $(CTM_UNIT_PARAMS)
export CORE_UTILIZATION   = $(or $(CTM_UTIL_$(CTM_UNIT)),$(CTM_UTIL_DEFAULT))
export PLACE_DENSITY      = $(or $(CTM_DENSITY_$(CTM_UNIT)),$(CTM_DENSITY_DEFAULT))
export POST_FINAL_REPORT_TCL = $(CTM_SYN_DIR)unit_report.tcl
endif
