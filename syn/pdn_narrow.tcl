# Platform power grid with a second set of M5 straps halfway between the first
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# A fakeram7_64x21 has its M4 supply pins across 5.41 um, and the platform's
# M5 straps repeat every 5.4 um, so a macro can fall with no strap wholly over
# its pins and get no via. Straps every 2.7 um always leave one.
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {3.000}
