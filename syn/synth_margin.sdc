# SETUP MARGIN
# Full-size synthesis holds every path to 250 ps of setup margin, a tenth of
# the cycle, so that the wires and buffers of a full-size placement have room.
# The synthesis estimate otherwise spends any spare time on area. The layout
# times the plain clock of pn_bpu.sdc.
set_clock_uncertainty -setup 250 [get_clocks clk]
