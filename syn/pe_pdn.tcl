source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# RING MACROS
define_pdn_grid -name {ram_grid_1} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_grid_1} -layers {M4 M5}
define_pdn_grid -name {ram_grid_2} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_grid_2} -layers {M4 M5}
