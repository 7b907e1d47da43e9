# macro_placement.tcl: the accumulation memory's SRAM macro at a fixed place, for a repeatable
# layout: near the lower left corner of the core, 40 um clear of both core edges, mirrored about
# its horizontal axis so that its signal pins (on the cell's bottom edge) face up into the
# standard cells. The location is on the 0.48 um site and 3.78 um row grid of the core.
place_macro -macro_name u_mem_arb.u_ram.g_macro.u_macro -location {60.48 60.48} -orientation MX
