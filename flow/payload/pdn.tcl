# pdn.tcl: power grid of fast_payload: the platform's standard-cell grid (ring, Metal1 rails,
# TopMetal1 and TopMetal2 stripes) and a grid over the SRAM macro, whose VDD!, VDDARRAY! and
# VSS! pins are vertical Metal4 straps: horizontal Metal5 stripes join them and reach the
# TopMetal1 stripes above. The array supply VDDARRAY! runs on the core supply, as the macro's
# datasheet has both at the same voltage.

####################################
# global connections
####################################
# standard cells
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
# SRAM macro
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

####################################
# voltage domains
####################################
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

####################################
# standard cell grid
####################################
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

####################################
# SRAM macro grid
####################################
# A VDD and a VSS stripe every 12 um over the whole macro: at least three pairs cross the
# periphery's VDD! straps (the lowest 38.8 um of the cell) and the rest the array's VDDARRAY!.
define_pdn_grid -macro -cells {RM_IHPSG13_1P_1024x16_c2_bm_bist} -name {sram_grid} \
  -voltage_domains {CORE}
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.0} -spacing {4.0} -pitch {12.0} \
  -offset {2.0}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
