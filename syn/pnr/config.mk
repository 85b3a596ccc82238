# Layout of one unit of the block on ASAP7: make pnr UNIT=bg_fe
export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

PNR_SETTINGS := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SDC_FILE         = $(PNR_SETTINGS)/bg_unit.sdc

# Corners
export CORNER           = WC
export CORNERS          = WC BC

# RAM macros that the unit's netlist instantiates
UNIT_MACROS := $(sort $(shell grep -o -w -E 'fake(ram|regfile)[0-9a-z_]*' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS  = $(foreach m,$(UNIT_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(UNIT_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# Pins of the register-file macros sit next to their own power straps: a wide halo gives the
# router room to reach them from outside
export MACRO_PLACE_HALO = 10 10
# The time base's four macros share a die of 80 um with its 2,522 port bits, and the correlator's
# macros sit in a corner of its die. With 10 um the router left 652 and 3 violations at their pin
# edges, the tracking unit 12 at its accumulator macros and the scheduler a short to a strap at
# its queue's register file, so they get 15 um
ifneq ($(filter $(UNIT),bg_tbase bg_corr bg_track bg_sched),)
export MACRO_PLACE_HALO = 15 15
endif
# With its slot memories in a module of their own, the tracking unit's accumulator macros were
# placed where the router left 2 shorts to a strap at their pins with 15 um, so it gets 20 um
ifeq ($(UNIT),bg_track)
export MACRO_PLACE_HALO = 20 20
endif
export POST_MACRO_PLACE_TCL = $(PNR_SETTINGS)/macro_align.tcl
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
export CORE_UTILIZATION       = 45
export PLACE_DENSITY_LB_ADDON = 0.20

# The host's 6,218 port bits, mostly its views of the other units' registers, outnumber every
# second track of its edge, so its pins may take every track
ifeq ($(UNIT),bg_host)
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif

# The repairs of the tracking unit and the host keep slack in hand. Without it, an input path of
# the tracking unit that met setup by 43 ps after global routing failed by 35 ps after detailed
# routing, because the routed clock reached its register 79 ps earlier, and hold at the fast
# corner ended 3.5 ps short there and 2.8 ps short at a RAM macro's data pin in the host
ifneq ($(filter $(UNIT),bg_track bg_host),)
export SETUP_SLACK_MARGIN = 100
export HOLD_SLACK_MARGIN = 10
endif
# With 10 ps in hand before detailed routing the tracking unit still ended 0.9 ps short of hold at
# the fast corner, at write data pins of its accumulator macros, so its hold repair keeps 25 ps
ifeq ($(UNIT),bg_track)
export HOLD_SLACK_MARGIN = 25
endif

# The reset is timed from the clock tree on, once placement has buffered it
export PRE_CTS_TCL      = $(PNR_SETTINGS)/reset_timing.tcl

# Slack by corner and unrouted nets, for syn/pnr/report.py
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS)/final_figures.tcl
