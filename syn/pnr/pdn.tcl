# Power grid of a Montuno-TM unit: the platform's grid for the standard cells, and a grid
# over every SRAM macro that joins its Metal4 pins VDD!, VDDARRAY! and VSS! by Metal5
# stripes to the TopMetal1 stripes of the core grid.

# global connections
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cells, as the platform's grid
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

# SRAM macros
# The supply pins are vertical Metal4 bars, VDD! over the periphery and VDDARRAY! over the
# array. A VDD and VSS pair of horizontal Metal5 stripes every 12 um crosses both parts of
# even the lowest macro (64 um), and the core grid's TopMetal1 stripes cross the Metal5.
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -default -grid_over_boundary \
  -orient {R0 R180 MX MY} -halo {0 0 0 0}
add_pdn_stripe -grid {macro} -layer {Metal5} -width {1.8} -spacing {4.2} -pitch {12.0} \
  -offset {3.0}
add_pdn_connect -grid {macro} -layers {Metal4 Metal5}
add_pdn_connect -grid {macro} -layers {Metal5 TopMetal1}
