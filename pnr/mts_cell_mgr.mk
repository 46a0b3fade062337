# Cell manager layout

# The count RAM's register files have a signal pin on every third M4 track,
# which the router reaches cleanly only with the macro on the routing grid
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_grid.tcl

# In the payload variant their pins are too close for a via on each pin, so
# the pin vias go to the channel. The V4 obstruction that keeps them there
# follows the power grid, which cannot place its own vias over the macros
# under it. The bus variant routes clean without it and leaves shorts with it.
ifeq ($(PNR_VARIANT),payload)
export POST_PDN_TCL = $(PNR_HOME)/pin_vias.tcl
endif

# Some violations at those pins clear only in later router calls
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)/route_again.tcl
