# Claim ownership proof, eight tracks

[tasks]
prove
prove_wide
bmc
cover

[options]
prove: mode prove
prove_wide: mode prove
bmc: mode bmc
# Bounded to 24 cycles: a full clear, round 1 and a round-2 claim fit in it
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
prove_wide: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 -G KEY_BITS=3 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prove_wide: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=8 -G KEY_BITS=3 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
bmc: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=8 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
cover: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prep -top apv_assign_formal

[files]
../../../rtl/common/apv_pkg.sv
../../../rtl/common/apv_ram_sp.sv
../../../rtl/assign/apv_assign.sv
apv_assign_formal.sv
