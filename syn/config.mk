# ORFS design config for one Senecio-EC module, set up by syn/synth.sh
export PLATFORM             = asap7
export DESIGN_NAME          = $(SEC_UNIT)
export DESIGN_NICKNAME      = $(SEC_UNIT)

# Sources
# Only the unit's own file is listed. Its sub-modules are found by name in
# rtl/ (one module per file), so a unit synthesizes while others are in work.
export VERILOG_FILES        = $(SEC_ROOT)/rtl/$(SEC_UNIT).v
export VERILOG_INCLUDE_DIRS = $(SEC_ROOT)/rtl
export VERILOG_TOP_PARAMS   = $(SEC_TOP_PARAMS)
export SDC_FILE             = $(SEC_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_SLANG_ARGS     = -y $(SEC_ROOT)/rtl --libext .v
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and macros
# A unit with many ports may need a larger die for its pins (PNR_UTIL_<run>
# in syn/pnr.mk)
export CORE_UTILIZATION     = $(or $(SEC_CORE_UTILIZATION),50)
export PLACE_DENSITY        = 0.60
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*
