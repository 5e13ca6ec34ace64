# ============================================================================
# cpl.sby : completion engine wait-list proofs
# ============================================================================

[tasks]
epoch_bmc
epoch_cover

[options]
epoch_bmc: mode bmc
epoch_bmc: depth 17
epoch_cover: mode cover
epoch_cover: depth 17

[engines]
epoch_bmc: abc bmc3
epoch_cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_sp.sv hn_ram_1r1w.sv hn_fifo.sv hn_cpl_engine_gen.sv hn_cpl_engine_cq.sv hn_cpl_engine_charge.sv hn_cpl_engine_wake.sv hn_cpl_engine_walk.sv hn_cpl_engine_write.sv hn_cpl_engine_coal.sv hn_cpl_engine.sv hn_formal_cpl.sv --top hn_formal_cpl
prep -top hn_formal_cpl

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_ram_sp.sv
../rtl/hn_ram_1r1w.sv
../rtl/hn_fifo.sv
../rtl/hn_cpl_engine_gen.sv
../rtl/hn_cpl_engine_cq.sv
../rtl/hn_cpl_engine_charge.sv
../rtl/hn_cpl_engine_wake.sv
../rtl/hn_cpl_engine_walk.sv
../rtl/hn_cpl_engine_write.sv
../rtl/hn_cpl_engine_coal.sv
../rtl/hn_cpl_engine.sv
hn_formal_cpl.sv
