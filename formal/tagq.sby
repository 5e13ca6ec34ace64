# ============================================================================
# tagq.sby : tracker tag queue proofs
# ============================================================================

[tasks]
order_prove
order_cover
fill_prove
fill_cover

[options]
order_prove: mode prove
fill_prove: mode prove
order_cover: mode cover
fill_cover: mode cover
order_cover: depth 30
fill_cover: depth 30

[engines]
order_prove: abc pdr
fill_prove: abc pdr
order_cover: smtbmc yices
fill_cover: smtbmc yices

[script]
order_prove: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_1r1w.sv hn_cmd_tracker_tagq.sv hn_formal_tagq.sv --top hn_formal_tagq -G FILL=0 -G DEPTH=4
order_cover: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_1r1w.sv hn_cmd_tracker_tagq.sv hn_formal_tagq.sv --top hn_formal_tagq -G FILL=0 -G DEPTH=4
fill_prove: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_1r1w.sv hn_cmd_tracker_tagq.sv hn_formal_tagq.sv --top hn_formal_tagq -G FILL=1 -G DEPTH=4
fill_cover: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_ram_1r1w.sv hn_cmd_tracker_tagq.sv hn_formal_tagq.sv --top hn_formal_tagq -G FILL=1 -G DEPTH=4
prep -top hn_formal_tagq

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_ram_1r1w.sv
../rtl/hn_cmd_tracker_tagq.sv
hn_formal_tagq.sv
