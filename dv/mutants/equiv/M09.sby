# Equivalence of M09
# The mutant also loads the operand registers in idle cycles. Nothing reads them before the
# next start loads them again, and result_r takes the quotient in the finish cycle, before
# that load lands. The proof therefore assumes the start contract of the divider (i_start only
# while o_ready), which apv_fit keeps and checks with a_div_start_ready.

[options]
mode prove

[engines]
# sby always runs pdr with its anytime schedule (-l), whose time budget per output makes the
# proof's course depend on machine load. A second -l toggles that schedule off, so the proof
# takes the same steps on every run.
abc pdr -l

[script]
read_slang -D SYNTHESIS --top apv_fit_div gold_pkg.sv gold_div.sv
rename apv_fit_div apv_fit_div_gold
read_slang -D SYNTHESIS --top apv_fit_div gate_pkg.sv gate_div.sv
rename apv_fit_div apv_fit_div_gate
read_verilog -formal -sv apv_fit_div_miter.sv
prep -top apv_fit_div_miter

[files]
gold_pkg.sv gold/rtl/common/apv_pkg.sv
gold_div.sv gold/rtl/fit/apv_fit_div.sv
gate_pkg.sv gate/rtl/common/apv_pkg.sv
gate_div.sv gate/rtl/fit/apv_fit_div.sv
apv_fit_div_miter.sv
