# page buffer: six fakeram7_256x256 with every signal pin on one edge, one buffer a column
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macro_columns.tcl
export PNR_MACRO_ROWS = 3
export PNR_MACRO_COUNT = 6
export CORE_ASPECT_RATIO = 1.65
export MACRO_ROWS_HALO_X = 5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks -exclude left:* -exclude right:*
