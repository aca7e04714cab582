# Equivalence of M61
# When the cell equals the mean both branches load a zero deviation, so the branch taken on a
# tie changes nothing.

[gold]
read_slang -D SYNTHESIS --top apv_detect_prime gold/rtl/common/apv_pkg.sv gold/rtl/detect/apv_detect_pkg.sv gold/rtl/detect/apv_detect_prime.sv
prep -top apv_detect_prime

[gate]
read_slang -D SYNTHESIS --top apv_detect_prime gate/rtl/common/apv_pkg.sv gate/rtl/detect/apv_detect_pkg.sv gate/rtl/detect/apv_detect_prime.sv
prep -top apv_detect_prime

[strategy simple]
use sat
depth 10
