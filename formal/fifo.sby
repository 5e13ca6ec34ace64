# ============================================================================
# fifo.sby : tracker FIFO proofs
# ============================================================================

[tasks]
prove
prove_d2
cover

[options]
prove: mode prove
prove_d2: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
prove_d2: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_cmd_tracker_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3
cover: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_cmd_tracker_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3
prove_d2: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_cmd_tracker_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=2 -G WIDTH=3
prep -top hn_formal_fifo

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_cmd_tracker_fifo.sv
hn_formal_fifo.sv
