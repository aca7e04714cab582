# Unit port paths

# List every output of a unit that an input of the same unit reaches through logic alone. Such a
# path crosses the unit boundary twice in one cycle, which the port budgets of the layout cannot meet.
yosys -import

set elab_dir [lindex $argv 0]
tee -q -o $elab_dir/modules.txt ls
set units {}
set handle [open $elab_dir/modules.txt]
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {[regexp {^apv_[a-z_]+\$apv_top\.u_[a-z_]+$} $name]} {
    lappend units $name
  }
}
close $handle
if {[llength $units] < 8} {
  error "unit paths: found [llength $units] unit modules under apv_top, expected 8 or more"
}

# Flatten each unit inside its own boundary
foreach unit $units {
  setattr -mod -set keep_hierarchy 1 $unit
}
flatten
opt_clean

# Walk from the inputs through combinational cells only
set report [open $elab_dir/unit_paths.txt w]
set found 0
foreach unit $units {
  yosys cd $unit
  tee -q -o $elab_dir/unit_paths.tmp select -list i:* %coe* o:* %i
  yosys cd
  set handle [open $elab_dir/unit_paths.tmp]
  set outputs [lsearch -all -inline -not [split [string trim [read $handle]] "\n"] {}]
  close $handle
  puts $report "$unit: [llength $outputs] outputs reached from inputs"
  foreach output $outputs {
    puts $report "  $output"
    incr found
  }
}
close $report
file delete $elab_dir/unit_paths.tmp

# Restore the flat design for the remaining checks
foreach unit $units {
  setattr -mod -unset keep_hierarchy $unit
}
flatten
if {$found > 0} {
  error "unit paths: $found unit outputs depend on unit inputs in the same cycle, see $elab_dir/unit_paths.txt"
}
