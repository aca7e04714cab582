# Claim ownership proof, eight tracks packed four to a round state word

[tasks]
prove
cover

[options]
prove: mode prove
# Induction over eight cycles, with the invariants of the harness
prove: depth 8
cover: mode cover
cover: depth 40
# A proof that runs out of time reports TIMEOUT, which fails make formal
timeout 1800

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Keys below 8 already order eight claimants in every way, so the distance field takes three
# bits, beside the one-point and no-match bits
read_slang --no-synthesis-define -D FORMAL -G PARTICLES=4 -G KEY_BITS=3 --top apv_assign_formal apv_pkg.sv apv_ram_pkg.sv apv_ram_sp.sv apv_assign.sv apv_assign_formal.sv
prep -top apv_assign_formal

[files]
../../../rtl/common/apv_pkg.sv
../../../rtl/common/apv_ram_pkg.sv
../../../rtl/common/apv_ram_sp.sv
../../../rtl/assign/apv_assign.sv
apv_assign_formal.sv
