# Arua-PTV synthesis for ASAP7

yosys -import

set out $::env(SYN_DIR)
set top $::env(SYN_TOP)
set filelist $::env(SYN_FILELIST)
set std_libs $::env(SYN_STD_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set clock_ps 2083
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set seq_lib [lsearch -inline $std_libs *SEQ*]
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}
set liberty_args {}
foreach lib [concat $std_libs $macro_libs] {
  lappend liberty_args -liberty $lib
}
set start [clock seconds]

proc step {text} {
  puts "synth: $text ([expr {[clock seconds] - $::start}] s)"
}

# Elaborate the array models for the storage count
step "elaborate the array models"
read_slang -D SYNTHESIS --top $top -f $filelist
hierarchy -check -top $top
yosys proc
opt_clean
memory_collect
write_json $out/arrays.json
design -reset

# Elaborate with the SRAM macros as black boxes
step "elaborate with SRAM macros"
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_slang -D SYNTHESIS -D APV_SRAM_MACROS --top $top -f $filelist
hierarchy -check -top $top

# Fold constants and save the word-level netlist before alumacc turns $mul into $macc
step "word-level netlist"
yosys proc
flatten
opt_expr
opt_clean
wreduce
opt_clean
memory_collect
write_json $out/word_level.json
design -reset

# Elaborate again with one module per instance, so that the units stay apart until ABC is done
step "elaborate the units"
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_slang --keep-hierarchy -D SYNTHESIS -D APV_SRAM_MACROS --top $top -f $filelist
hierarchy -check -top $top
yosys proc
setattr -mod -set keep_hierarchy 1 *\$$top.u_* *\$$top.u_*.* %d

# Keep the replicated flops at the macro pins apart, since opt_merge would fold the copies of
# one wrapper column into one flop
setattr -set keep 1 a:keep %ci1:+\$dff\[Q\] t:\$dff %i

# Map to cells
step "coarse and fine synthesis"
synth -top $top -flatten -noabc -run coarse:check
step "map flops"
foreach lib $std_libs {
  read_liberty -lib $lib
}
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt -fast
step "abc, target $clock_ps ps"

# Drive and load every ABC output as the platform does (ABC_LOAD_IN_FF)
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -D $clock_ps -constr $out/abc.constr {*}$liberty_args {*}$dont_use_args
opt_clean

# Count the cells of each unit, then flatten the units into the top
step "count cells per unit and flatten"
tee -q -o $out/units.json stat -json {*}$liberty_args
setattr -mod -unset keep_hierarchy *
flatten
opt_clean

# Tie constants, name flops after their outputs and write the netlist
step "clean up and write the netlist"
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets
insbuf -buf BUFx2_ASAP7_75t_R A Y
autoname t:DFF*
opt_clean -purge
check -assert -mapped
tee -q -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out/apv_top.v
step "done"
