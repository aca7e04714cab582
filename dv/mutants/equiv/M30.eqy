# Equivalence of M30
# With equal operands the mutant writes link_max_r with the value it already holds.

[gold]
read_slang -D SYNTHESIS --top apv_regs gold/rtl/common/apv_pkg.sv gold/rtl/regs/apv_regs.sv
prep -top apv_regs

[gate]
read_slang -D SYNTHESIS --top apv_regs gate/rtl/common/apv_pkg.sv gate/rtl/regs/apv_regs.sv
prep -top apv_regs

[strategy simple]
use sat
depth 10
