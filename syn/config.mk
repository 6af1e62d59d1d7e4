# OpenROAD flow config for nb_llc_slice on ASAP7

NB_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Size and top
# LLC_SETS is 2048 for the full slice and 256 for the layout build. A unit
# run replaces the top, its parameters and the file list.
LLC_SETS    ?= 2048
NB_TOP      ?= nb_llc_slice
NB_PARAMS   ?= LLC_SETS $(LLC_SETS)
NB_FILELIST ?= $(NB_ROOT)/rtl/nb_llc.f

export PLATFORM           = asap7
export DESIGN_NAME        = $(NB_TOP)
export DESIGN_NICKNAME    = $(NB_TOP)
export VERILOG_TOP_PARAMS = $(NB_PARAMS)

# Sources
# The .f file names paths from the repository root. The macro blackboxes
# are added here because only synthesis instantiates them.
NB_LISTED     := $(filter %.sv %.v,$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(NB_FILELIST)))
NB_BLACKBOXES := $(sort $(wildcard $(NB_ROOT)/rtl/asap7/*.sv))

export VERILOG_FILES   = $(addprefix $(NB_ROOT)/,$(NB_LISTED)) \
                         $(filter-out $(addprefix $(NB_ROOT)/,$(NB_LISTED)),$(NB_BLACKBOXES))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE        = $(NB_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# ABC maps each kept module on its own, because flat ABC on the whole slice ran for hours
export SYNTH_HIERARCHICAL ?= 1

# The I/O port is synthesized flat. Its retirement path runs from
# trk_io_retire (1,900 ps) through the slot release in u_slots into the burst
# counters of u_wr (entry_ops_q), and with the two modules mapped apart it
# ended 32 ps short after global routing, where repair could gain no more.
ifeq ($(NB_TOP),nb_io_port)
export SYNTH_HIERARCHICAL = 0
endif

# Macros
# Every macro that nb_ram_sp and nb_ram_1r1w can tile with is listed, so a
# change of array size never needs a change here.
NB_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 fakeram7_64x28 \
            fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(NB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(NB_MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macro views have one corner, so they join both standard-cell corners.
# They are listed after the cells, because the first Liberty file read sets
# the SDC units (ps).
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# A unit with many ports for its logic gets a die sized for its pins rather
# than its cells, because the pins must fit along the edge. At 40% the die of
# nb_scrub (722 pins, 304 cells) had room for 524 pins, and that of
# nb_issue_arb (7,704 pins, 12,300 cells) for 2,556 (see the parts below).
NB_UTILIZATION_nb_scrub     = 10
NB_UTILIZATION_nb_line_buf  = 30
ifneq ($(NB_UTILIZATION_$(NB_TOP)),)
export CORE_UTILIZATION ?= $(NB_UTILIZATION_$(NB_TOP))
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2

# Macros of the line buffers
# The macro placer packed the 16 macros of nb_line_buf against two die edges,
# 4 um apart with their pin edges facing the backs of their neighbours. At
# 40% global routing kept 59 overflows in those channels, and at 30% a
# buffer of the repair after global routing could not be legalized there
# (DPL-0036). The unit therefore places its macros itself, one row per array
# and one column per bit range, each macro an island with a wide channel on
# its pin side (syn/macros_nb_line_buf.tcl).
ifeq ($(NB_TOP),nb_line_buf)
export MACRO_PLACEMENT_TCL = $(NB_ROOT)/syn/macros_nb_line_buf.tcl
endif

# Macros of the staged RAM
# The macro placer packs the 16 macros of nb_ram_sp_staged against the die
# edges and each other, so their clk pins have no row nearby. Their leaf clock
# buffers then sit 40 to 90 um away and the macros see the clock about 370 ps
# after the staging flops that feed them, which fails hold at every write-data
# pin. The unit therefore places its macros itself, in columns around two
# channels on a die 1.45 times as tall as it is wide.
ifeq ($(NB_TOP),nb_ram_sp_staged)
export MACRO_PLACEMENT_TCL = $(NB_ROOT)/syn/macros_nb_ram_sp_staged.tcl
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1.45
endif

# Parts of the tag pipeline and the tracker file
# A unit past what routes here is laid out at a smaller size through a define
# of its own (UNIT_DEFINES in syn/Makefile, a +NAME entry in units.txt).
NB_DEFINES ?=
ifneq ($(strip $(NB_DEFINES)),)
export VERILOG_DEFINES += $(addprefix -D ,$(NB_DEFINES))
endif

# Pins of the parts
# Most parts have more port bits than the edge of a die at 40% can hold. The
# pin placer's default spacing of two tracks gives about 11 pins per um of
# edge, so these units place their pins on every track instead (about 22 per
# um) and size the die for that. In the slice these ports are nets between
# neighbours, so a die stretched to hold them only adds wire. nb_trk_errors
# is sized up to a die of about 20 um, as nb_scrub is, for its power grid.
# The clk pin of these units keeps the tracks beside it free
# (syn/clock_pin.tcl). nb_trk_cam keeps the default 40%. Its p4_line fans
# out to the compares of all 80 trackers, and on a die sized at 27% (78 um)
# the path from p4_line to p4_head missed its crossing by 12 ps after global
# routing.
NB_PIN_UTILIZATION_nb_trk_errors    = 2
NB_PIN_UTILIZATION_nb_trk_req_store = 20
NB_PIN_UTILIZATION_nb_tag_lookup    = 35
NB_PIN_UTILIZATION_nb_decide        = 25
NB_PIN_UTILIZATION_nb_trk_table     = 35
NB_PIN_UTILIZATION_nb_trk_complete  = 14
NB_PIN_UTILIZATION_nb_issue_arb     = 8
ifneq ($(NB_PIN_UTILIZATION_$(NB_TOP)),)
export CORE_UTILIZATION = $(NB_PIN_UTILIZATION_$(NB_TOP))
endif

NB_DENSE_PINS = nb_issue_arb nb_ingress nb_part nb_decide nb_trk_cam nb_trk_table \
                nb_snoop_engine nb_trk_complete
ifneq ($(filter $(NB_TOP),$(NB_DENSE_PINS)),)
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(NB_ROOT)/syn/clock_pin.tcl
endif

# Hold repair of the parts, the I/O port, the maintenance engine, the staged
# data RAM and the line buffers keeps 20 ps in hand. The removal checks of
# rst_n in nb_trk_errors passed the repair after CTS and global routing and
# failed by 2.7 ps at BC after detailed routing, and so did the write data of
# the staging macros of the I/O port (2.9 ps) and of nb_ram_sp_staged
# (4.9 ps), and trk_arb_mshr_free into the flops of nb_maint (0.3 ps). The
# line buffers keep the same margin for the write data of their macros.
NB_PARTS = nb_trk_errors nb_trk_alloc nb_trk_req_store nb_tag_lookup nb_part nb_decide \
           nb_trk_cam nb_trk_table nb_snoop_engine nb_trk_complete
ifneq ($(filter $(NB_TOP),$(NB_PARTS) nb_io_port nb_maint nb_ram_sp_staged nb_line_buf),)
export HOLD_SLACK_MARGIN = 20
endif

# Setup repair of the CAM keeps 25 ps in hand. The flow repairs setup only up
# to global routing, and detailed routing then took 6 to 11 ps from the path
# of p4_valid to p4_match in two layouts that had passed global routing.
ifeq ($(NB_TOP),nb_trk_cam)
export SETUP_SLACK_MARGIN = 25
endif
