# ============================================================================
# config.mk : OpenROAD flow settings for sir_demod on ASAP7
# ============================================================================
# SIR_ROOT, SIR_RTL_FILES and SIR_UNITS are passed in by the project Makefile.

export PLATFORM             = asap7
export DESIGN_NAME          = sir_demod
export DESIGN_NICKNAME      = sir_demod

export VERILOG_FILES        = $(SIR_RTL_FILES)
export VERILOG_INCLUDE_DIRS = $(SIR_ROOT)/rtl/common
export VERILOG_DEFINES      = -DSIR_ASAP7_MACROS
export SDC_FILE             = $(SIR_ROOT)/syn/sir_demod.sdc

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE      :=

# Each unit is synthesized on its own as the top (DESIGN_NAME from the
# Makefile) and flattened. A run of the whole block that keeps the units as
# modules spends hours in ABC per module.
export SYNTH_HIERARCHICAL   = 0

# Constant tables synthesize to logic. The largest is the RRC grid, 256 kbit
# with the 127-tap filter at roll-off 0.05 (256 rows of 1,024 bits). RAMs past
# 4 kbit are macros behind the RAM wrapper, so the limit only has to admit the
# tables.
export SYNTH_MEMORY_MAX_BITS = 262144

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export SIR_MACROS           = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS      = $(foreach m,$(SIR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(SIR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.55

# ----------------------------------------------------------------------------
# Layout runs
# ----------------------------------------------------------------------------
# A run config in syn/pnr includes this file and names its top module and the
# child instances (SIR_PNR_EVERT) that are laid out in runs of their own.
# Where several runs lay out one module with other parameters, each names
# the instance paths it stands for (SIR_PNR_INSTANCE, for make sta-block).
export SYNTH_CANONICALIZE_TCL = $(if $(SIR_PNR_EVERT),$(SIR_ROOT)/syn/pnr/evert.tcl)
export POST_FINAL_REPORT_TCL  = $(SIR_ROOT)/syn/pnr/report.tcl
export PRE_CTS_TCL            = $(SIR_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(SIR_ROOT)/syn/pnr/repair.tcl
export SIR_MAX_BUFFER_PERCENT = 60

# Hold is repaired on global-route parasitics, and the extraction after
# detailed routing lowers BC hold by up to about 25 ps, so it is repaired to 45 ps.
export HOLD_SLACK_MARGIN      = 45

# A run cut out of a unit has thousands of ports, so pins go on two layers
# per edge one track apart, and the die grows to fit them (SIR_DIE_MK, from
# syn/pnr/die_area.py after synthesis).
export IO_PLACER_H            = M4 M6
export IO_PLACER_V            = M5 M7
export PLACE_PINS_ARGS        = -min_distance 1 -min_distance_in_tracks

# The clock pin is placed first, alone at the middle of the bottom edge, and
# the edge is kept free of other pins for 1.5 um to each side of it.
export PRE_IO_PLACEMENT_TCL   = $(SIR_ROOT)/syn/pnr/clock_pin.tcl
-include $(SIR_DIE_MK)
