# Power grid: rails and straps for the standard cells, and a grid over each SRAM macro

add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core ring, Metal1 rails and top-metal straps
define_pdn_grid -name {core_grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {core_grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {core_grid} -layer {Metal1} -width {0.44} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {core_grid} -layer {TopMetal1} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_stripe -grid {core_grid} -layer {TopMetal2} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_connect -grid {core_grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core_grid} -layers {TopMetal1 TopMetal2}

# SRAM macros: horizontal Metal5 straps across the vertical Metal4 pins of VDD!,
# VDDARRAY! and VSS!, tied up to the TopMetal1 straps of the core grid
define_pdn_grid -macro -default -name {sram_grid} -voltage_domains {CORE} \
  -halo {2.0 2.0 2.0 2.0} -starts_with POWER -grid_over_boundary
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.5} -pitch {20.0} -offset {6.0} \
  -spacing {5.0}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
