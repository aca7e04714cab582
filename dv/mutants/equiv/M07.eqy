# Equivalence of M07
# With equal operands both branches of the distance select give zero, so >= in place of >
# changes no value of distance.

[gold]
read_slang -D SYNTHESIS --top apv_detect_window gold/rtl/common/apv_pkg.sv gold/rtl/detect/apv_detect_pkg.sv gold/rtl/detect/apv_detect_window.sv
prep -top apv_detect_window

[gate]
read_slang -D SYNTHESIS --top apv_detect_window gate/rtl/common/apv_pkg.sv gate/rtl/detect/apv_detect_pkg.sv gate/rtl/detect/apv_detect_window.sv
prep -top apv_detect_window

[strategy simple]
use sat
depth 10
