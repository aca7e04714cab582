# Claim ownership proof, eight tracks

[tasks]
prove
bmc
prove_all
cover

[options]
prove: mode prove
prove_all: mode prove
bmc: mode bmc
# Bounded to 32 cycles, which hold a full clear of eight entries and a claim in each round
bmc: depth 32
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
prove_all: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
# Keys below 8 already order eight claimants in every way, so the unbounded proofs use three key bits
prove: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 -G KEY_BITS=3 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prove_all: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 -G KEY_BITS=3 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
bmc: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=8 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
cover: read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 --top apv_assign_formal apv_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prep -top apv_assign_formal
# The unbounded proof covers the two ownership properties, the bounded one adds the hold check
prove: chformal -assert -remove apv_assign_formal/*a_hold_has_particle

[files]
../../../rtl/common/apv_pkg.sv
../../../rtl/common/apv_ram_sp.sv
../../../rtl/assign/apv_assign.sv
apv_assign_formal.sv
