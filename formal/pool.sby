# ============================================================================
# pool.sby : resource pool proofs
# ============================================================================

[tasks]
vq_prove
vq_cover
vi_prove
vi_cover

[options]
vq_prove: mode prove
vq_prove: depth 4
vi_prove: mode prove
vi_prove: depth 4
vq_cover: mode cover
vq_cover: depth 40
vi_cover: mode cover
vi_cover: depth 40

[engines]
vq_prove: smtbmc bitwuzla
vi_prove: smtbmc bitwuzla
vq_cover: smtbmc yices
vi_cover: smtbmc yices

[script]
vq_prove: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_sp.sv hn_ram_1r1w.sv hn_resource_mgr_pool.sv hn_formal_pool.sv --top hn_formal_pool -G NUM_PORTS=1 -G SLOT_INIT=0
vq_cover: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_sp.sv hn_ram_1r1w.sv hn_resource_mgr_pool.sv hn_formal_pool.sv --top hn_formal_pool -G NUM_PORTS=1 -G SLOT_INIT=0
vi_prove: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_sp.sv hn_ram_1r1w.sv hn_resource_mgr_pool.sv hn_formal_pool.sv --top hn_formal_pool -G NUM_PORTS=2 -G SLOT_INIT=1 -G PRIO_PORTS=2
vi_cover: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_sp.sv hn_ram_1r1w.sv hn_resource_mgr_pool.sv hn_formal_pool.sv --top hn_formal_pool -G NUM_PORTS=2 -G SLOT_INIT=1 -G PRIO_PORTS=2
prep -top hn_formal_pool

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_ram_sp.sv
../rtl/hn_ram_1r1w.sv
../rtl/hn_resource_mgr_pool.sv
hn_formal_pool.sv
