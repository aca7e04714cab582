# Unit port paths

# Two checks on the units of the full-size design, each flattened inside its own boundary. An
# output of a unit that an input of the same unit reaches through logic alone crosses the unit
# boundary twice in one cycle, which the port budgets of the layout cannot meet. An output of a
# hardened block must also leave from a flop (through buffers or inverters at most) or from a
# RAM read port, because the block budget gives it 400 ps after the clock edge.
yosys -import

set elab_dir [lindex $argv 0]
set exception_file [lindex $argv 1]
set hardened {
  apv_regs apv_ingest apv_detect apv_fit apv_pstore apv_search apv_search_lane apv_assign apv_tracks
}

# Find the units and the hardened parts inside them
tee -q -o $elab_dir/modules.txt ls
set units {}
set blocks {}
set handle [open $elab_dir/modules.txt]
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {[regexp {^(apv_[a-z_]+)\$apv_top\.u_[a-z_]+(\.g_lane\[[0-9]+\]\.u_lane)?$} $name -> type part]} {
    if {$part eq ""} {
      lappend units $name
    }
    if {[lsearch -exact $hardened $type] >= 0} {
      lappend blocks $name
      dict set found $type 1
    }
  }
}
close $handle
if {[llength $units] < 8} {
  error "unit paths: found [llength $units] unit modules under apv_top, expected 8 or more"
}
foreach type $hardened {
  if {![dict exists $found $type]} {
    error "unit paths: hardened block $type not found under apv_top"
  }
}

# Read the listed outputs that may leave through logic, one "<module> <port> <reason>" a line
set exceptions {}
set handle [open $exception_file]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  if {[llength $line] < 3} {
    error "unit paths: exception without a reason: $line"
  }
  dict set exceptions "[lindex $line 0] [lindex $line 1]" 0
}
close $handle

# Flatten each unit and each hardened part inside its own boundary
foreach block [lsort -unique [concat $units $blocks]] {
  setattr -mod -set keep_hierarchy 1 $block
}
flatten
opt_clean

proc selected {elab_dir args} {
  tee -q -o $elab_dir/unit_paths.tmp select -list {*}$args
  set handle [open $elab_dir/unit_paths.tmp]
  set names [lsearch -all -inline -not [split [string trim [read $handle]] "\n"] {}]
  close $handle
  return $names
}

# Walk from the inputs through combinational cells only
set report [open $elab_dir/unit_paths.txt w]
set found_paths 0
foreach unit $units {
  yosys cd $unit
  set outputs [selected $elab_dir i:* %coe* o:* %i]
  yosys cd
  puts $report "$unit: [llength $outputs] outputs reached from inputs"
  foreach output $outputs {
    puts $report "  $output"
    incr found_paths
  }
}
close $report

# Walk back from each output of a hardened block through buffers and inverters to its drivers.
# A driver one wire alias further back is found too, because each net keeps one canonical wire.
set pass_through {t:$buf t:$not t:$pos t:$logic_not r:A_WIDTH=1 %i %u %u %u}
set accepted "t:\$*dff* t:\$memrd_v2 r:CLK_ENABLE=1 %i %u $pass_through %u t:apv_search_lane\$* %u"
set report [open $elab_dir/unit_outputs.txt w]
set found_outputs 0
foreach block $blocks {
  regexp {^apv_[a-z_]+} $block type
  yosys cd $block
  set outputs [selected $elab_dir o:*]
  foreach output $outputs {
    set port [lindex [split $output /] end]
    set drivers [selected $elab_dir w:$port %ci*:+\$buf,\$not,\$pos,\$logic_not\[A,Y\] %ci2 t:* %i]
    set logic [selected $elab_dir w:$port %ci*:+\$buf,\$not,\$pos,\$logic_not\[A,Y\] %ci2 t:* %i \
        {*}$accepted %d]
    if {[llength $drivers] == 0} {
      set finding "no driving cell found"
    } elseif {[llength $logic] > 0} {
      set finding "through [llength $logic] cells, [lrange $logic 0 2]"
    } else {
      continue
    }
    set key "$type $port"
    if {[dict exists $exceptions $key]} {
      dict set exceptions $key 1
      puts $report "$block $port: listed exception, $finding"
      continue
    }
    puts $report "$block $port: $finding"
    incr found_outputs
  }
  yosys cd
}
set stale 0
dict for {key used} $exceptions {
  if {!$used} {
    puts $report "listed exception $key no longer leaves through logic"
    incr stale
  }
}
close $report
file delete $elab_dir/unit_paths.tmp

# Restore the flat design for the remaining checks
foreach block [lsort -unique [concat $units $blocks]] {
  setattr -mod -unset keep_hierarchy $block
}
flatten
if {$found_paths > 0} {
  error "unit paths: $found_paths unit outputs depend on unit inputs in the same cycle, see $elab_dir/unit_paths.txt"
}
if {$found_outputs > 0} {
  error "unit paths: $found_outputs hardened block outputs leave through logic, see $elab_dir/unit_outputs.txt"
}
if {$stale > 0} {
  error "unit paths: $stale listed output exceptions are not needed, see $elab_dir/unit_outputs.txt"
}
