# Cassis-L1CT floorplans for ASAP7

# Floorplan and placement
#
# Low utilization leaves room on the die edge for the wide interface ports of
# the units.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Framer
#
# The framer's many small cells left thousands of M2 end-of-line violations in detailed routing
# at 40% and 30% utilization, so its die is sized by its 3,193 port bits as the window parts'
# are, its pins may sit on adjacent tracks, and every cell is padded in placement. At 15% and an
# aspect ratio of 0.35 each port bit has 0.27 um of die edge, against 0.30 um for the window's
# row stage at 15%.
ifeq ($(DESIGN_NAME),l1c_out_framer)
  export CORE_UTILIZATION = 15
  export CORE_ASPECT_RATIO = 0.35
  export PLACE_DENSITY = 0.40
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# Window parts
#
# A part of the window has many port bits for its cells, so its die is sized by its pins rather
# than its cells. Pins may sit on adjacent tracks. Each part's utilization gives every port bit
# at least the die edge that the row stage has at 15%: the field parts with about 1,000 port bits
# for 2,000 um^2 of cells take 35%, and those with about 1,900 port bits take 10%.
ifneq ($(filter l1c_window_%,$(DESIGN_NAME)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),l1c_window_row)
  export CORE_UTILIZATION = 15
endif
ifneq ($(filter l1c_window_sum9 l1c_window_max9,$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 35
endif
ifneq ($(filter l1c_window_sum3 l1c_window_max3,$(DESIGN_NAME)),)
  export CORE_UTILIZATION = 10
endif

# Readout parts
#
# The readout is laid out in two parts that meet at registers: the ring and the events part,
# which holds the derandomizer. Both place their macros by hand in column stacks, each with a
# channel on the side of its pins, because global routing could not clear the ring's read data
# around the macros the macro placer had set. Each die is sized by the width of its six stacks and
# their channels, which must be at least 21.6 um wide. The ring's core is 375 um wide at 45%. The
# events part's works out to about 360 um at 30% at the reduced geometry. The ring has 2,921 port
# bits and the events part 1,944, so neither needs pins on adjacent tracks.
#
# The gaps between the macros of a stack and below it are 4.3 to 4.6 um tall, so rows are cut up
# to 5 um above and below a macro. With the default 2 um, the placer trapped port and hold
# buffers in the rows left in those gaps, and detailed placement failed in clock tree synthesis.
#
# Detailed routing took up to 25 ps of hold slack from the ring's macro write data pins after the
# last hold repair, against the 20 ps that the other layouts keep, and left -5 ps at the fast
# corner, so the ring repairs hold to 40 ps.
ifneq ($(filter l1c_readout_ring l1c_readout_events,$(DESIGN_NAME)),)
  export MACRO_PLACEMENT_TCL = $(L1C_SYN_DIR)/readout_macros.tcl
  export MACRO_ROWS_HALO_Y = 5
  export PLACE_DENSITY = 0.50
endif
ifeq ($(DESIGN_NAME),l1c_readout_ring)
  export HOLD_SLACK_MARGIN = 40
  export CORE_UTILIZATION = 45
  export CORE_ASPECT_RATIO = 0.55
endif
ifeq ($(DESIGN_NAME),l1c_readout_events)
  export CORE_UTILIZATION = 30
  export CORE_ASPECT_RATIO = 0.35
endif

# Spy buffer
#
# At the reduced geometry the buffer takes three macros side by side. The power grid could not
# be built for them at 40% utilization (PDN-0179), so the die is sized at 30%.
ifeq ($(DESIGN_NAME),l1c_spy)
  ifeq ($(GEOMETRY),reduced)
    export CORE_UTILIZATION = 30
  endif
endif
