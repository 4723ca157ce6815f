# soft store: nine fakeram7_256x256 with every signal pin on one edge, in columns of five and four
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macro_columns.tcl
export PNR_MACRO_ROWS = 5
export PNR_MACRO_COUNT = 9
export CORE_ASPECT_RATIO = 4.0
export MACRO_ROWS_HALO_X = 5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks -exclude left:* -exclude right:*
# The clock reaches the macros of a column through long wires, later than the logic's flip-flops,
# and the hold repair before routing does not see all of it, so hold is repaired with a margin of
# 30 ps. At 60 ps the repair ran into its buffer limit.
export HOLD_SLACK_MARGIN = 30
