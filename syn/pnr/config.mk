# ============================================================================
# config.mk : OpenROAD flow configuration of one block
# ============================================================================

DBK_REPO  ?= $(abspath $(dir $(DESIGN_CONFIG))../..)
DBK_BLOCK ?= dbk_readout
DBK_BUILD ?= small

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
DBK_LISTS   := $(shell sed -n 's/^-f //p' $(DBK_REPO)/rtl/dbk_top.f)
DBK_SOURCES := $(shell cd $(DBK_REPO) && grep -hv '^[-+]' $(DBK_LISTS))
DBK_DEFINES := $(shell bash -c '. $(DBK_REPO)/scripts/builds.sh && build_defines $(DBK_BUILD)' \
                 | sed 's/+define+/-D/g')

# Both sorters are one module, so a block name can select a module and
# its parameters. The jet sorter takes JET_BATCH candidates per batch, which
# is 2 in the small build and 8 in the default build.
DBK_TOP_dbk_sorter_eg       = dbk_sorter
DBK_TOP_dbk_sorter_jet      = dbk_sorter
DBK_JET_BATCH_small         = 2
DBK_JET_BATCH_default       = 8
DBK_PARAMS_dbk_sorter_jet   = BATCH $(DBK_JET_BATCH_$(DBK_BUILD))

# Each tau block is its e/gamma module with the finder layer set to the
# tower total.
DBK_TAU_LAYER               = LAYER dbk_egamma_pkg::EG_LAYER_TOTAL
DBK_TOP_dbk_tau_row         = dbk_egamma_row
DBK_TOP_dbk_tau_window      = dbk_egamma_window
DBK_TOP_dbk_tau_maxima      = dbk_egamma_maxima
DBK_TOP_dbk_tau_sums        = dbk_egamma_sums
DBK_TOP_dbk_tau_tile        = dbk_egamma_tile
DBK_TOP_dbk_tau_cut         = dbk_egamma_cut
DBK_PARAMS_dbk_tau_row      = $(DBK_TAU_LAYER)
DBK_PARAMS_dbk_tau_window   = $(DBK_TAU_LAYER)
DBK_PARAMS_dbk_tau_maxima   = $(DBK_TAU_LAYER)
DBK_PARAMS_dbk_tau_sums     = $(DBK_TAU_LAYER)
DBK_PARAMS_dbk_tau_tile     = $(DBK_TAU_LAYER)
DBK_PARAMS_dbk_tau_cut      = $(DBK_TAU_LAYER)

# The readout with 28-word records holds 21 macros, and a whole layout of it
# would take a die about a third larger than the 15-macro block, whose router
# peaked at 14.8 GB. Its two RAMs are therefore laid out as blocks of their own,
# with the parameters of their instances in dbk_readout. The latency buffer
# takes its request through the falling-edge stage of dbk_ram_sp_staged.
DBK_TOP_dbk_readout_buffer    = dbk_ram_sp_staged
DBK_TOP_dbk_readout_derand    = dbk_ram_sp
DBK_PARAMS_dbk_readout_buffer = DEPTH 512 WIDTH 1792
DBK_PARAMS_dbk_readout_derand = DEPTH 48 WIDTH 1792

# The formatter start is OUT_START_DELAY of dbk_top, which follows from the
# sorter and energy-sum latencies of the build, not the default of the module.
# make elab fails when a value typed here differs from the elaborated dbk_top.
DBK_OUT_START_DELAY_small   = 17
DBK_OUT_START_DELAY_default = 27
DBK_PARAMS_dbk_out_fmt      = START_DELAY $(DBK_OUT_START_DELAY_$(DBK_BUILD))

export PLATFORM             = asap7
export DESIGN_NAME          = $(or $(DBK_TOP_$(DBK_BLOCK)),$(DBK_BLOCK))
export VERILOG_TOP_PARAMS   = $(DBK_PARAMS_$(DBK_BLOCK))
export DESIGN_NICKNAME      = $(DBK_BLOCK)_$(DBK_BUILD)
export VERILOG_FILES        = $(addprefix $(DBK_REPO)/,$(DBK_SOURCES))
export VERILOG_INCLUDE_DIRS = $(DBK_REPO)/rtl/common
export VERILOG_DEFINES      = -DDBK_ASAP7_MACROS $(DBK_DEFINES)
export SDC_FILE             = $(DBK_REPO)/syn/constraints.sdc

# The flow reads the clock period out of the SDC with a pattern that a
# period held in a variable does not match, so it is given here.
export ABC_CLOCK_PERIOD_IN_PS = 2778

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
DBK_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach m,$(DBK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(DBK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# The RTL macro placer did not finish the 15 macros of the earlier readout in
# 14 minutes on a loaded machine, so the readout RAMs are placed in fixed
# stacks instead. The single register file of dbk_lane_rx is placed the same
# way to save the run. The two banks of each latency-buffer column share one
# stack, because each request register drives the same pin of both.
DBK_MACRO_TCL_dbk_readout_buffer = $(DBK_REPO)/syn/pnr/macro_columns.tcl
DBK_MACRO_TCL_dbk_readout_derand = $(DBK_REPO)/syn/pnr/macro_stacks.tcl
DBK_MACRO_TCL_dbk_lane_rx        = $(DBK_REPO)/syn/pnr/macro_stacks.tcl

# The spy RAMs did not route between facing stacks either, so each of them
# is placed whole on a die edge, pins inward, behind a 10 um channel free of
# rows. Its ports are kept off those two edges.
DBK_MACRO_TCL_dbk_spy     = $(DBK_REPO)/syn/pnr/macro_edges.tcl
DBK_ROWS_HALO_dbk_spy     = 10

# The readout rows stop 4 um short of every macro side, so the pin edges keep
# a band free of cells in channels of 24 um.
DBK_ROWS_HALO_dbk_readout_buffer = 4
DBK_ROWS_HALO_dbk_readout_derand = 4

export MACRO_PLACEMENT_TCL = $(DBK_MACRO_TCL_$(DBK_BLOCK))
ifneq ($(DBK_ROWS_HALO_$(DBK_BLOCK)),)
export MACRO_ROWS_HALO_X = $(DBK_ROWS_HALO_$(DBK_BLOCK))
endif
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Reset trees are not buffered until placement, so recovery and removal
# checks are left out of the floorplan step alone.
export PRE_FLOORPLAN_TCL = $(DBK_REPO)/syn/pnr/floorplan_pre.tcl
export POST_FINAL_REPORT_TCL = $(DBK_REPO)/syn/pnr/block_report.tcl

DBK_UTIL_default     = 45
DBK_UTIL_dbk_spy     = 30
DBK_UTIL_dbk_lane_rx = 40

# Blocks whose ports outnumber the pin slots of a die sized by their cells
# get a lower utilization, so the die perimeter holds every pin.
DBK_UTIL_dbk_tower_stream     = 20
DBK_UTIL_dbk_tower_cal_layer  = 20
DBK_UTIL_dbk_tower_cal_bank   = 30
DBK_UTIL_dbk_jet_tile         = 30
DBK_UTIL_dbk_egamma_maxima    = 30
DBK_UTIL_dbk_egamma_window    = 20
DBK_UTIL_dbk_egamma_sums      = 20
DBK_UTIL_dbk_tower_cal_select = 20
DBK_UTIL_dbk_egamma_tile      = 15
DBK_UTIL_dbk_jet_feed         = 20
DBK_UTIL_dbk_out_fmt          = 35
DBK_UTIL_dbk_tau_maxima       = $(DBK_UTIL_dbk_egamma_maxima)
DBK_UTIL_dbk_tau_window       = $(DBK_UTIL_dbk_egamma_window)
DBK_UTIL_dbk_tau_sums         = $(DBK_UTIL_dbk_egamma_sums)

# The top glue has 556 port bits beside 217 cells. Packed on two pin layers
# per edge of a 12 um die, one router violation stayed through 21 passes, so
# the die is grown until one layer per edge at the normal spacing holds them.
DBK_UTIL_dbk_top_glue         = 10
DBK_MARGIN_dbk_top_glue       = 4

# A lane receiver writes its frame buffer straight from an input register, and
# the one-corner register-file model asks a hold time that the fast corner only
# just meets. Hold repair of that block works to a margin, because it sees
# estimated parasitics and the routed path came out 0.2 ps short without one.
DBK_HOLD_MARGIN_dbk_lane_rx = 20

# The calibration bank drives its active-set outputs straight from registers.
# Held to the output minimum delay of the constraint file, one of them came out
# 2.0 ps short of hold at BC after routing, where repair had left it at zero.
DBK_HOLD_MARGIN_dbk_tower_cal_bank = 10

# The derandomizer macros take their write data from the record ports through
# hold buffers alone. After routing, the longer clock wires to the macros took
# 18.5 ps from the hold slack that repair had left at zero (whole readout,
# commit 0b23698). The latency buffer keeps the same margin on its read-data
# ports, which its macros drive through the bank select.
DBK_HOLD_MARGIN_dbk_readout_buffer = 40
DBK_HOLD_MARGIN_dbk_readout_derand = 40

ifneq ($(DBK_HOLD_MARGIN_$(DBK_BLOCK)),)
export HOLD_SLACK_MARGIN = $(DBK_HOLD_MARGIN_$(DBK_BLOCK))
endif

# The spy logic is small beside the 2,048 data pins of its RAMs, so it is
# spread wider than the default to give those nets room.
DBK_DENSITY_dbk_spy = 0.40

# The readout RAM cores are sized by their macros rather than by a
# utilization, because the detailed router holds its rule model for about the
# whole die at once, so the area outside the macros sets its memory. Each core
# takes seven stacks, one 256-bit column each (two latency-buffer macros or one
# derandomizer macro), and four channels of 24 um.
DBK_CORE_dbk_readout_buffer    = 2 2 342.75 178
DBK_DIE_dbk_readout_buffer     = 0 0 344.75 180
DBK_CORE_dbk_readout_derand    = 2 2 342.75 54
DBK_DIE_dbk_readout_derand     = 0 0 344.75 56
DBK_DENSITY_dbk_readout_buffer = 0.40
DBK_DENSITY_dbk_readout_derand = 0.40

# Routability-driven placement of the readout was 87 minutes in and still
# short of its target when it was stopped at commit e827963, and it ended above
# its target at commit f23b300. Its congestion lies at the macro pin edges,
# which inflating cells cannot relieve, so it is left off there.
DBK_ROUTABILITY_dbk_readout_buffer = 0
DBK_ROUTABILITY_dbk_readout_derand = 0

ifneq ($(DBK_CORE_$(DBK_BLOCK)),)
export DIE_AREA          = $(DBK_DIE_$(DBK_BLOCK))
export CORE_AREA         = $(DBK_CORE_$(DBK_BLOCK))
else
export CORE_UTILIZATION  = $(or $(DBK_UTIL_$(DBK_BLOCK)),$(DBK_UTIL_default))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = $(or $(DBK_MARGIN_$(DBK_BLOCK)),2)
endif
export PLACE_DENSITY     = $(or $(DBK_DENSITY_$(DBK_BLOCK)),0.60)

# The readout RAM blocks hold few cells beside their macros. The placer sized
# its bin grid by their cell area (512 x 512 bins of 0.67 x 0.34 um), and the
# first global placement of the latency buffer diverged after 2,950 iterations,
# its overflow never below 0.8. A grid of 128 x 128 bins converged in 392.
DBK_GPL_ARGS_dbk_readout_buffer = -bin_grid_count 128
DBK_GPL_ARGS_dbk_readout_derand = -bin_grid_count 128

ifneq ($(DBK_GPL_ARGS_$(DBK_BLOCK)),)
export GLOBAL_PLACEMENT_ARGS = $(DBK_GPL_ARGS_$(DBK_BLOCK))
endif

ifneq ($(DBK_ROUTABILITY_$(DBK_BLOCK)),)
export GPL_ROUTABILITY_DRIVEN = $(DBK_ROUTABILITY_$(DBK_BLOCK))
endif

# ----------------------------------------------------------------------------
# Pins
# ----------------------------------------------------------------------------
# Blocks on a pipeline boundary have more port bits than a die sized by their
# cells can hold on one layer per edge (5,506 for dbk_tower_stream), so their
# pins are placed on two layers per edge and on every track.
DBK_DENSE_PINS := dbk_tower_stream dbk_link_select dbk_egamma_maxima dbk_jet_seed_flag \
                  dbk_egamma_window dbk_egamma_sums dbk_tau_maxima dbk_tau_window dbk_tau_sums
$(foreach block,$(DBK_DENSE_PINS),$(eval DBK_PINS_H_$(block) = M4 M6))
$(foreach block,$(DBK_DENSE_PINS),$(eval DBK_PINS_V_$(block) = M5 M7))
$(foreach block,$(DBK_DENSE_PINS),$(eval DBK_PIN_ARGS_$(block) = -min_distance 1 -min_distance_in_tracks))

# The clock tree gives clk_i a rule of double spacing, which a pin on every
# track breaks against its two neighbours (dbk_egamma_sums kept both violations
# through 64 router passes). These blocks place clk_i alone in the middle of
# the bottom edge. The dense blocks laid out before keep their pin placement.
DBK_CLOCK_PIN_BLOCKS := dbk_egamma_maxima dbk_egamma_sums dbk_tau_maxima dbk_tau_window \
                        dbk_tau_sums
$(foreach block,$(DBK_CLOCK_PIN_BLOCKS),$(eval DBK_PIN_TCL_$(block) = $(DBK_REPO)/syn/pnr/clock_pin.tcl))

DBK_PIN_ARGS_dbk_spy     = -exclude left:* -exclude right:*

# The left edge of a readout RAM core is the back of its first stack.
DBK_PIN_ARGS_dbk_readout_buffer = -exclude left:*
DBK_PIN_ARGS_dbk_readout_derand = -exclude left:*

ifneq ($(DBK_PINS_H_$(DBK_BLOCK)),)
export IO_PLACER_H     = $(DBK_PINS_H_$(DBK_BLOCK))
export IO_PLACER_V     = $(DBK_PINS_V_$(DBK_BLOCK))
endif
export PLACE_PINS_ARGS = $(DBK_PIN_ARGS_$(DBK_BLOCK))
ifneq ($(DBK_PIN_TCL_$(DBK_BLOCK)),)
export PRE_IO_PLACEMENT_TCL = $(DBK_PIN_TCL_$(DBK_BLOCK))
endif

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# The latency buffer is clocked by one tree over its macros and the registers
# of its request stage, with insertion delay off. In a trial with a rising-edge
# request register, which was not kept, the paths into the macros missed hold
# by up to 210 ps with the default trees of their own and by 11 ps with one
# tree, before repair. The falling-edge stage leaves half a cycle for both hold
# and setup into the macros, and the smaller skew is kept for setup.
DBK_CTS_ARGS_dbk_readout_buffer = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

ifneq ($(DBK_CTS_ARGS_$(DBK_BLOCK)),)
export CTS_ARGS = $(DBK_CTS_ARGS_$(DBK_BLOCK))
endif
