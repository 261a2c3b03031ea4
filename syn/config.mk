# DESIGN
# PNR_TOP, PNR_NAME and PNR_SDC are set by syn.mk for the block being laid out.
export PLATFORM       = asap7
export DESIGN_NAME    = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export VERILOG_FILES  =
export SDC_FILE       = $(PNR_SDC)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
include $(PNR_SYN_DIR)/ram_macros.mk
export ADDITIONAL_LEFS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN AND PLACEMENT
# Global routing of the loop unit at 40 % failed beside its loop queue register files, where 1,406
# nets crossed into a corner that has 1,470 tracks, so it is placed at 30 %.
ifeq ($(PNR_NAME),trk)
export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     ?= 0.55

# Hold repair aims 10 ps past zero. Paths of the loop unit lost up to 14 ps at the fast corner
# between the repair estimate and the extracted parasitics, alone and inside the reduced build, and
# the data pins of the acquisition grid macros lost up to 17 ps, so the repair of these blocks aims
# 25 ps past zero.
ifneq ($(filter trk reduced acq,$(PNR_NAME)),)
export HOLD_SLACK_MARGIN ?= 25
endif
export HOLD_SLACK_MARGIN ?= 10

# HOLD REPAIR AFTER CLOCK TREE SYNTHESIS
export POST_CTS_TCL = $(PNR_SYN_DIR)/hold_repair.tcl

# SIGNOFF
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/signoff.tcl
