# ============================================================================
# mux.sby : host master mux proofs
# ============================================================================

[tasks]
write_prove
write_cover
fence_prove
fence_cover
route_prove
route_cover

[options]
write_prove: mode prove
write_cover: mode cover
write_cover: depth 24
fence_prove: mode prove
fence_cover: mode cover
fence_cover: depth 24
route_prove: mode prove
route_cover: mode cover
route_cover: depth 24

[engines]
write_prove: abc pdr
write_cover: smtbmc yices
fence_prove: abc pdr
fence_cover: smtbmc yices
route_prove: abc pdr
route_cover: smtbmc yices

[script]
write_prove: read_slang -D FORMAL -D SYNTHESIS -D CHECK_WRITE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
write_cover: read_slang -D FORMAL -D SYNTHESIS -D CHECK_WRITE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
fence_prove: read_slang -D FORMAL -D SYNTHESIS -D CHECK_FENCE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
fence_cover: read_slang -D FORMAL -D SYNTHESIS -D CHECK_FENCE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
route_prove: read_slang -D FORMAL -D SYNTHESIS -D CHECK_ROUTE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
route_cover: read_slang -D FORMAL -D SYNTHESIS -D CHECK_ROUTE hn_pkg.sv hn_fifo.sv hn_axi_master_mux_fence.sv hn_axi_master_mux_rd.sv hn_axi_master_mux_wr.sv hn_axi_master_mux_outst.sv hn_axi_master_mux.sv hn_formal_mux.sv --top hn_formal_mux
prep -top hn_formal_mux

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_fifo.sv
../rtl/hn_axi_master_mux_fence.sv
../rtl/hn_axi_master_mux_rd.sv
../rtl/hn_axi_master_mux_wr.sv
../rtl/hn_axi_master_mux_outst.sv
../rtl/hn_axi_master_mux.sv
hn_formal_mux.sv
