# Power grid of every block and of the top
#
# The platform's grid (rails on M1 and M2, stripes on M5 and M6) is kept in every design, and one
# layer is added per level of hierarchy, so that a parent reaches the power pins of a hardened block
# from the layer above them, which the block's abstract leaves free:
#
#   leaf block (no hardened block inside)   stripes up to M7, power pins on M7
#   apv_search (holds the lanes)            stripes up to M8, power pins on M8, M8 over the lanes
#   apv_top (holds the units)               stripes up to M9, M8 over the leaf units, M9 over apv_search
#
# A block's abstract blocks every layer that the block uses (write_abstract_lef -bloat_occupied_layers),
# so a parent's stripes on those layers stop at the block's halo, and only the layer above its pins
# passes over it. Signals route on M2 to M7 everywhere (MAX_ROUTING_LAYER), so M8 and M9 carry power
# only. The fakeram macros inside the blocks keep the platform's connection from their M4 pins to M5.

source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Hardened blocks inside this design, by the layer of their power pins
set apv_blocks_m7 {}
set apv_blocks_m8 {}
foreach inst [find_macros] {
  set master [$inst getMaster]
  set name [$master getName]
  if {![string match apv_* $name]} {
    continue
  }
  set pin_layers {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "POWER"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        lappend pin_layers [[$box getTechLayer] getName]
      }
    }
  }
  if {"M8" in $pin_layers} {
    lappend apv_blocks_m8 $name
  } elseif {"M7" in $pin_layers} {
    lappend apv_blocks_m7 $name
  } else {
    error "apv_pdn: block $name has no power pin on M7 or M8"
  }
}
set apv_blocks_m7 [lsort -unique $apv_blocks_m7]
set apv_blocks_m8 [lsort -unique $apv_blocks_m8]

# The layer of this design's own power pins: one above the highest pin layer of its blocks
if {[llength $apv_blocks_m8] > 0} {
  set apv_top_layer M9
} elseif {[llength $apv_blocks_m7] > 0} {
  set apv_top_layer M8
} else {
  set apv_top_layer M7
}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins $apv_top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}
if {$apv_top_layer in {M8 M9}} {
  add_pdn_stripe -grid {top} -layer {M8} -width {0.32} -spacing {0.08} -pitch {10.8} -offset {1.0}
  add_pdn_connect -grid {top} -layers {M7 M8}
}
if {$apv_top_layer eq "M9"} {
  add_pdn_stripe -grid {top} -layer {M9} -width {0.32} -spacing {0.08} -pitch {10.8} -offset {1.0}
  add_pdn_connect -grid {top} -layers {M8 M9}
}

# Hardened blocks, reached from the layer above their pins
if {[llength $apv_blocks_m7] > 0} {
  define_pdn_grid -name {apv_block_m7} -voltage_domains {CORE} -macro -cells $apv_blocks_m7 \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {apv_block_m7} -layers {M7 M8}
}
if {[llength $apv_blocks_m8] > 0} {
  define_pdn_grid -name {apv_block_m8} -voltage_domains {CORE} -macro -cells $apv_blocks_m8 \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {apv_block_m8} -layers {M8 M9}
}

# The platform's fakeram macros, with their power pins on M4
define_pdn_grid -name {CORE_macro_grid_1} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {CORE_macro_grid_1} -layers {M4 M5}
define_pdn_grid -name {CORE_macro_grid_2} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {CORE_macro_grid_2} -layers {M4 M5}
