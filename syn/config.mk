# =============================================================================
# config.mk : layout settings of one Baringo-CP unit on ASAP7
# =============================================================================
# UNIT names the unit and UNIT_DIR holds its netlist and results.

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)

export SYN_DIR             := $(dir $(lastword $(MAKEFILE_LIST)))
export SYNTH_NETLIST_FILES = $(UNIT_DIR)/$(UNIT).v
export SDC_FILE            = $(SYN_DIR)brg_unit.sdc
export POST_FLOORPLAN_TCL  = $(SYN_DIR)floorplan_done.tcl

# ASAP7 memory macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# SRAM-Vt cells beside the platform's RVT cells
# The platform's ASAP7_USE_VT builds file names from a <tag>VT word and cannot
# name the SRAM-Vt set, so its files are listed here.
SRAM_VT_LIBS_SS            = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
                               AO_SRAM_SS_nldm_211120.lib.gz \
                               INVBUF_SRAM_SS_nldm_220122.lib.gz \
                               OA_SRAM_SS_nldm_211120.lib.gz \
                               SEQ_SRAM_SS_nldm_220123.lib \
                               SIMPLE_SRAM_SS_nldm_211120.lib.gz)
SRAM_VT_LIBS_FF            = $(subst _SS_,_FF_,$(SRAM_VT_LIBS_SS))
export ADDITIONAL_LEFS    += $(PLATFORM_DIR)/lef/asap7sc7p5t_28_SRAM_1x_220121a.lef
export ADDITIONAL_GDS      = $(PLATFORM_DIR)/gds/asap7sc7p5t_28_SRAM_220121a.gds

# corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(SRAM_VT_LIBS_SS) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(SRAM_VT_LIBS_FF) $(ADDITIONAL_LIBS)

# floorplan and placement, with room for the 167 um tall 2048x39 macro
UNIT_UTILIZATION_brg_anger     = 40
UNIT_UTILIZATION_brg_energy    = 25
UNIT_UTILIZATION_brg_pulse_eng = 40
UNIT_UTILIZATION_brg_match     = 20
UNIT_UTILIZATION_brg_live      = 10
export CORE_UTILIZATION    = $(or $(UNIT_UTILIZATION_$(UNIT)),50)
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

export TNS_END_PERCENT     = 100
export HOLD_SLACK_MARGIN   = 30
export SETUP_SLACK_MARGIN  = 0
