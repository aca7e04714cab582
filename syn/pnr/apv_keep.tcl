# Replicated macro pin flops

# Keep the replicated flops at the macro pins apart, since opt_merge would fold the copies of one
# wrapper column into one flop
yosys proc
setattr -set keep 1 a:keep %ci1:+\$dff\[Q\] t:\$dff %i
