# Elwha-DBA power grid

# Build the platform's grid
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Strap every macro on M5 at half the core pitch and tie the straps to M6.
# The core grid's M5 straps lie 5.4 um apart and miss some of the 4.18 um
# wide fakeram_512x8 macros, whose M4 power pins then stay unconnected and
# stop the grid (PDN-0233).
foreach grid {CORE_macro_grid_1 CORE_macro_grid_2} {
  add_pdn_stripe -grid $grid -layer M5 -width 0.12 -spacing 0.072 -pitch 2.7 -offset 0.3
  add_pdn_connect -grid $grid -layers {M5 M6}
}
