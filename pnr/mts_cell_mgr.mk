# Cell manager layout

# The count RAM's register files have a signal pin on every third M4 track,
# which the router reaches cleanly only from a via on the pin edge
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_grid.tcl

# Some violations at those pins clear only in later router calls
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/route_again.tcl
