# soft store: nine fakeram7_256x256 with every signal pin on one edge, in columns of five and four
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macro_columns.tcl
export PNR_MACRO_ROWS = 5
export PNR_MACRO_COUNT = 9
export CORE_ASPECT_RATIO = 4.0
export MACRO_ROWS_HALO_X = 5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks -exclude left:* -exclude right:*
