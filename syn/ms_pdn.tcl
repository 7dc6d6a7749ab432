# Power grid of a part of the min-sum core. A block takes the platform's block grid,
# whose pins are on M5, and the parent the standard grid, whose M6 straps cross those
# pins. Neither platform script also joins the RAM macros inside a part, whose pins
# are on M4, so each part adds the grid that the other script has.
source $::env(SCRIPTS_DIR)/util.tcl

set blocks {}
foreach inst [find_macros] {
  set name [[$inst getMaster] getName]
  if { [string match tvn_* $name] && $name ni $blocks } {
    lappend blocks $name
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)

if { $blocks eq {} } {
  source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

  # ram macros
  define_pdn_grid -macro -default -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
} else {
  source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

  # blocks
  define_pdn_grid -macro -cells $blocks -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name block_grid
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}
