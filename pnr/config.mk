# DESIGN
# The make target passes the top (PNR_TOP) and its synthesized netlist
# (PNR_NETLIST), so every piece is laid out from this one file.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fakeram.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The macro Liberty has a typical corner only, so it serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45

# Units with many ports get a die sized for their pins. At 45% utilization
# the grid (9,448 ports) has about 630 um of perimeter where its pins need
# 907 um, and the jet finder (11,383 ports) 514 um where they need 1,093 um.
# Their utilization gives some 4% and 11% over those lengths. The energy
# sums (5,900 ports, 10,000 cells) take the tower grid of the pile-up stage
# and need about as low a utilization. The pile-up
# stage (21,660 ports with the raw ET of the jets) had 1,844 um at 7% where
# its pins need 2,079 um, and 4% gives it some 17% more.
ifeq ($(PNR_TOP),dtau_grid)
export CORE_UTILIZATION = 20
endif
ifeq ($(PNR_TOP),dtau_pileup)
export CORE_UTILIZATION = 4
endif
ifeq ($(PNR_TOP),dtau_jet_finder)
export CORE_UTILIZATION = 8
endif
ifeq ($(PNR_TOP),dtau_energy_sums)
export CORE_UTILIZATION = 4
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# TIMING REPAIR
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 5

# The candidate path and the pile-up stage came out of routing 0.7 ps short
# of hold at WC with the 5 ps repair margin, and the grid 0.6 ps short at BC
# on its registered outputs, so their hold repair aims higher.
ifneq ($(filter $(PNR_TOP),dtau_cand_path dtau_pileup dtau_grid),)
export HOLD_SLACK_MARGIN = 20
endif

export NUM_CORES ?= 4
