# Arua-PTV timing at the slow corner

set out $::env(SYN_DIR)
set top $::env(SYN_TOP)
set tag $::env(SYN_STA_TAG)

# Read the libraries and the netlist
puts "sta: $tag, read libraries and netlist"
foreach lib $::env(SYN_STD_LIBS) {
  read_liberty $lib
}
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
read_verilog $out/apv_top.v
link_design $top
read_sdc [file join [file dirname [info script]] apv_top.sdc]

# Check the constraints
puts "sta: $tag, check setup"
check_setup -verbose > $out/${tag}_check.txt

# Report slack, the worst paths and every failing endpoint
puts "sta: $tag, report setup timing"
report_wns -max -digits 1 > $out/${tag}_wns.txt
report_tns -max -digits 1 > $out/${tag}_tns.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary -digits 1 \
  > $out/${tag}_worst.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 > $out/${tag}_worst_full.txt
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
  -format summary -digits 1 > $out/${tag}_failing.txt
puts "sta: $tag, done"
