# one unit of the slice per layout; the Makefile passes PNR_UNIT (top module) and PNR_NETLIST
PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
# the constraints of synthesis, or for a trial the file that PNR_SDC names
export SDC_FILE = $(or $(PNR_SDC),$(PNR_DIR)/../syn/fl.sdc)

# macros that the netlist instantiates
PNR_MACROS := $(sort $(shell grep -o -E '\<fake(ram7|regfile)_[0-9]+x[0-9]+\>' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export RTLMP_ARGS = -halo_width $(word 1,$(MACRO_PLACE_HALO)) -halo_height $(word 2,$(MACRO_PLACE_HALO)) \
  -target_util $(PLACE_DENSITY) $(PNR_MACRO_PLACER_ARGS)

# macros stand in columns from the unit's own file or else from macros.tcl, except in the data
# bank, whose 24 macros the macro placer sets mostly in rows along the top and bottom core
# edges, where they route clean
PNR_MACRO_PLACER_UNITS := fl_dat_bank
PNR_MACRO_FILE := $(or $(wildcard $(PNR_DIR)/macros_$(PNR_UNIT).tcl),$(PNR_DIR)/macros.tcl)
export MACRO_PLACEMENT_TCL = $(if $(filter $(PNR_UNIT),$(PNR_MACRO_PLACER_UNITS)),,$(PNR_MACRO_FILE))

# rows are cut from a channel this wide on each side of a macro, sized for the
# pins along its edge (525 on a tag bank, 212 on a register file) and about 64 vertical tracks a
# micron on M3, M5 and M7
PNR_MACRO_CHANNEL_fl_tag = 8
PNR_MACRO_CHANNEL_fl_axs_rob = 5
PNR_MACRO_CHANNEL_fl_axs = 5
PNR_MACRO_CHANNEL_fl_msh = 5
PNR_MACRO_CHANNEL_fl_wbb = 5
export MACRO_ROWS_HALO_X = $(or $(PNR_MACRO_CHANNEL_$(PNR_UNIT)),2)

# A tie cell placed at the channel's edge beside a register file of fl_tag routed onto the inner end
# of a write mask pin next to the M4 power pin and shorted it, so its tie cells stand further off.
PNR_TIE_SEPARATION_fl_tag = 4
export TIE_SEPARATION = $(or $(PNR_TIE_SEPARATION_$(PNR_UNIT)),0)

# no port goes onto the die edge behind a macro that stands near it
export PRE_IO_PLACEMENT_TCL = $(if $(MACRO_PLACEMENT_TCL),$(PNR_DIR)/pin_keepout.tcl)

# slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
PNR_UTILIZATION_fl_dat_bank = 25
PNR_UTILIZATION_fl_tag = 30
# fl_axs_rob left 1,118 routing violations on M4 to M6 at 40%, and fl_axs missed setup by 26.6 ps
# at 28% against 0.2 ps at 30%
PNR_UTILIZATION_fl_axs_rob = 34
PNR_UTILIZATION_fl_axs = 30
PNR_UTILIZATION_fl_wbb = 30
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),50)
export PLACE_DENSITY = 0.60

# the write data buffer RAMs of fl_axs drive axs_wdb_rd_data straight from their read data, which
# takes 218 ps of the 250 ps that an output has, so the outputs of fl_axs get no port buffer
PNR_UNBUFFERED_OUTPUTS := fl_axs
export BUFFER_PORTS_ARGS = $(if $(filter $(PNR_UNIT),$(PNR_UNBUFFERED_OUTPUTS)),-inputs)

# units with many pins for their size need every track of the edge for them (fl_mem has 2,374)
PNR_DENSE_PINS := fl_mem fl_wbb fl_csr fl_msh
export PLACE_PINS_ARGS = $(if $(filter $(PNR_UNIT),$(PNR_DENSE_PINS)),-min_distance 1 -min_distance_in_tracks)

# The clock tree reaches macros 230 to 390 ps ahead of the registers by default, and the port
# holds count from the earliest leaf, so every layout with macros gets a tree with a limit on skew.
PNR_BALANCED_TREE_UNITS := fl_axs fl_dat_bank fl_msh fl_axs_rob fl_tag fl_wbb
export CTS_ARGS = $(if $(filter $(PNR_UNIT),$(PNR_BALANCED_TREE_UNITS)),$(PNR_CTS_ARGS))

# repair every failing end, not a share of them
export TNS_END_PERCENT = 100

# hold is repaired 5 ps past zero, because the sign-off extraction after routing read up to
# 1 ps less at BC than the last repair (fl_mem)
export HOLD_SLACK_MARGIN = 5

# The repair of global routing times the clock tree on estimated wires, which put the latest leaf
# of fl_dat_bank about 70 ps later at BC than the extraction and the skew to it 20 ps wider, so
# it padded output holds that met by 29 to 42 ps after routing and missed setup at WC. Timing is
# repaired once more on the extracted wires after detailed routing, to the same hold margin. The
# flow clears its margins before the route step, which therefore reads a copy.
export PNR_ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_DETAIL_ROUTE_TCL = $(PNR_ROUTED_REPAIR_TCL)

# the constraints cut recovery and removal at the asynchronous clears until the reset net is
# buffered, so the cut is lifted after the first repair in placement and from there on
export POST_RESIZE_TCL = $(PNR_DIR)/reset_timed.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_DIR)/reset_timed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)/reset_timed.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_timed.tcl

# port delays follow the clock tree, so they are moved once it is built
export POST_CTS_TCL = $(PNR_DIR)/port_latency.tcl

# the tree stage reads the floorplan's constraints, whose port delays still count from the ideal
# virtual clock, so its repair would pad every input by the whole insertion delay, and timing is
# first repaired in global routing, after the hook has moved the port delays
export SKIP_CTS_REPAIR_TIMING = 1

# sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
