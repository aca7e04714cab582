# Netlist flattening for Verilator

yosys -import

set cells $::env(GLS_CELLS)
set defines $::env(GLS_DEFINES)
set macros $::env(GLS_MACROS)
set netlist $::env(GLS_NETLIST)
set top $::env(GLS_TOP)
set out $::env(GLS_OUT)

# Read the cell bodies, with the UDP tables left out by their guard macros
set define_args {}
foreach name $defines {
  lappend define_args -D$name
}
read_verilog {*}$define_args {*}$cells

# Read the macro models as black boxes
read_verilog -sv -lib {*}$macros

# Replace every cell instance by its gates
read_verilog $netlist
hierarchy -check -top $top
yosys proc

# Keep the netlist's own net names, so that flops can be found by their register names
if {[info exists ::env(GLS_KEEP_NETS)] && $::env(GLS_KEEP_NETS)} {
  setattr -set keep 1 $top/w:*
}
flatten
opt_clean -purge
tee -o $out.stat stat
write_verilog -noattr $out
