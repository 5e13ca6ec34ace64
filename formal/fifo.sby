# ============================================================================
# fifo.sby : flop FIFO proofs, plain and with bypass
# ============================================================================

[tasks]
prove
prove_d2
prove_d3
prove_bypass
prove_bypass_d2
cover
cover_bypass

[options]
prove: mode prove
prove_d2: mode prove
prove_d3: mode prove
prove_bypass: mode prove
prove_bypass_d2: mode prove
cover: mode cover
cover: depth 24
cover_bypass: mode cover
cover_bypass: depth 24

[engines]
prove: abc pdr
prove_d2: abc pdr
prove_d3: abc pdr
prove_bypass: abc pdr
prove_bypass_d2: abc pdr
cover: smtbmc yices
cover_bypass: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3
prove_d2: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=2 -G WIDTH=3
prove_d3: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=3 -G WIDTH=3
prove_bypass: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3 -G BYPASS=1
prove_bypass_d2: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=2 -G WIDTH=3 -G BYPASS=1
cover: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3
cover_bypass: read_slang -D FORMAL -D SYNTHESIS hn_fifo.sv hn_formal_fifo.sv --top hn_formal_fifo -G DEPTH=4 -G WIDTH=3 -G BYPASS=1
prep -top hn_formal_fifo

[files]
../rtl/include/hn_assert.svh
../rtl/hn_fifo.sv
hn_formal_fifo.sv
