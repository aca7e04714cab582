[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 32

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prep -top apv_assign_formal

[files]
../../../rtl/common/apv_pkg.sv
../../../rtl/common/apv_ram_sp.sv
../../../rtl/assign/apv_assign.sv
apv_assign_formal.sv
