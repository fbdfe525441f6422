# Supply grid for units with RAM macros

# Connect supply pins
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core rails and straps
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}

# Give every macro M5 straps of its own, 2 um inside its side edges, and keep the core
# straps 2 um clear of its sides. The core straps at their 5.4 um pitch otherwise cross
# the macros wherever they fall, and one that lies on or beside the pin edge takes the
# M5 tracks that reach the M4 pins. The halo is 1 um above and below, so that the rails
# of the rows beside a macro keep their vias to the core straps.
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -default -halo {2.0 1.0 2.0 1.0}
add_pdn_stripe -grid {macro} -layer {M5} -width {0.12} -spacing {0.072} -pitch {4.0} -offset {2.0}
add_pdn_connect -grid {macro} -layers {M4 M5}
add_pdn_connect -grid {macro} -layers {M5 M6}
