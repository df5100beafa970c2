# Power grid of a hardened block, or of a unit around its hardened blocks
set hard_block [expr {[info exists ::env(HARD_BLOCK)] && $::env(HARD_BLOCK) eq "1"}]
set hard_blocks [expr {[info exists ::env(HARD_BLOCKS)] ? $::env(HARD_BLOCKS) : ""}]

add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# Rails on M1 and M2 and straps on M5 and M6, as in the platform's grid
define_pdn_grid -name core -voltage_domains CORE -pins [expr {$hard_block ? "M7" : "M6"}]
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.3
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# A block routes up to M7 and ends its grid in M7 straps, its pins. The unit above it has M7 straps
# of its own between the blocks and M8 straps across them, which meet the blocks' M7 straps.
add_pdn_stripe -grid core -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 1.0
add_pdn_connect -grid core -layers {M6 M7}
if {!$hard_block && $hard_blocks ne ""} {
  add_pdn_stripe -grid core -layer M8 -width 0.32 -spacing 0.16 -pitch 10.8 -offset 1.0
  add_pdn_connect -grid core -layers {M7 M8}

  define_pdn_grid -name blocks -voltage_domains CORE -macro -cells $hard_blocks -halo {2 2 2 2}
  add_pdn_connect -grid blocks -layers {M7 M8}
}

# RAM macros have their pins on M4, under the M5 straps
define_pdn_grid -name rams -voltage_domains CORE -macro -default -orient {R0 R180 MX MY} \
  -halo {2 2 2 2}
add_pdn_connect -grid rams -layers {M4 M5}
