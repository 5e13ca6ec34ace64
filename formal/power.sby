# ============================================================================
# power.sby : power manager proofs
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_power_mgr.sv hn_formal_power.sv --top hn_formal_power
prep -top hn_formal_power

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_power_mgr.sv
hn_formal_power.sv
