# apv_pstore macro placement

# Macro column widths, the channel between facing columns and the gap between back-to-back columns
set record_width 20.33
set ram_width 16.72
set channel 10.0
set gap 4.0

# Tiers below and above the middle band, and the band between them
set left 2.16
set bottom 11.08
set tier 169.8
set band 24.0
set top [expr {$bottom + $tier + $band}]
set head_pitch 42.6

# Pair the columns so that their pins face the channel between them
set pairs {record 0 record 1 ram 0 ram 2 record 2 record 3}
set column_x {}
set x $left
foreach {kind slot} $pairs {
  set width [expr {$kind eq "record" ? $record_width : $ram_width}]
  dict set column_x $kind $slot left $x
  dict set column_x $kind $slot right [expr {$x + $width + $channel}]
  set x [expr {$x + 2 * $width + $channel + $gap}]
}

# Place one macro, with its clock pin toward the middle band
proc apv_place {inst kind slot side level y} {
  upvar column_x column_x
  if {$kind eq "ram" && $slot % 2 == 1} {
    set x [dict get $column_x ram [expr {$slot - 1}] right]
  } elseif {$kind eq "ram"} {
    set x [dict get $column_x ram $slot left]
  } else {
    set x [dict get $column_x record $slot $side]
  }
  set orient [dict get {bottom,left MY bottom,right R0 top,left R180 top,right MX} $level,$side]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}

# Place the record banks two to a tier, and the head and side RAMs of two slots in one pair
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  if {[regexp {g_slot\[(\d+)\]\.g_bank\[(\d+)\]\.u_rec_ram} $name -> slot bank]} {
    set level [expr {$bank < 2 ? "bottom" : "top"}]
    set side [expr {$bank % 2 == 0 ? "left" : "right"}]
    apv_place $inst record $slot $side $level [expr {$level eq "bottom" ? $bottom : $top}]
  } elseif {[regexp {g_slot\[(\d+)\]\.u_head_ram\..*g_row\[(\d+)\]} $name -> slot row]} {
    set side [expr {$slot % 2 == 0 ? "left" : "right"}]
    if {$row < 4} {
      apv_place $inst ram $slot $side bottom [expr {$bottom + $row * $head_pitch}]
    } else {
      apv_place $inst ram $slot $side top $top
    }
  } elseif {[regexp {g_slot\[(\d+)\]\.u_side_ram} $name -> slot]} {
    set side [expr {$slot % 2 == 0 ? "left" : "right"}]
    apv_place $inst ram $slot $side top [expr {$top + $head_pitch}]
  } else {
    error "apv_pstore: no place for macro $name"
  }
}
