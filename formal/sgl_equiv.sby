# ============================================================================
# sgl_equiv.sby : SGL walk step equivalent to its unreset-register mutants
# ============================================================================

# The mutant copies are written by mutant_copy.py into $HN_FORMAL_MUTANTS,
# which formal.mk sets.

[tasks]
m055_prove m055 equiv prove
m055_cover m055 equiv cover
m056_prove m056 equiv prove
m056_cover m056 equiv cover
caller_prove caller prove
caller_cover caller cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
m055: read_slang -D FORMAL -D SYNTHESIS -D COVER_LEN_HI_DEC hn_pkg.sv hn_prp_engine_pkg.sv hn_prp_engine_sgl.sv hn_prp_engine_sgl_mutant.sv hn_formal_sgl_equiv.sv --top hn_formal_sgl_equiv
m056: read_slang -D FORMAL -D SYNTHESIS -D COVER_LEFT hn_pkg.sv hn_prp_engine_pkg.sv hn_prp_engine_sgl.sv hn_prp_engine_sgl_mutant.sv hn_formal_sgl_equiv.sv --top hn_formal_sgl_equiv -G LOAD_FIRST=1
equiv: prep -top hn_formal_sgl_equiv
caller: read_slang -D FORMAL -D SYNTHESIS hn_pkg.sv hn_prp_engine_pkg.sv hn_prp_engine.sv hn_prp_engine_ctx.sv hn_prp_engine_geom.sv hn_prp_engine_lines.sv hn_prp_engine_line.sv hn_prp_engine_seg.sv hn_prp_engine_walk.sv hn_prp_engine_sgl.sv hn_prp_engine_desc.sv hn_prp_engine_port.sv hn_prp_engine_park.sv hn_prp_engine_order.sv hn_prp_engine_read_order.sv hn_prp_engine_func_order.sv hn_prp_engine_out.sv hn_ram_sp.sv hn_formal_sgl_caller.sv --top hn_formal_sgl_caller --blackboxed-module hn_prp_engine_ctx --blackboxed-module hn_prp_engine_geom --blackboxed-module hn_prp_engine_lines --blackboxed-module hn_prp_engine_seg --blackboxed-module hn_prp_engine_sgl --blackboxed-module hn_prp_engine_desc --blackboxed-module hn_prp_engine_port --blackboxed-module hn_prp_engine_park --blackboxed-module hn_prp_engine_out
caller: hierarchy -top hn_formal_sgl_caller
caller: cutpoint -blackbox
caller: prep -top hn_formal_sgl_caller

[files]
../rtl/include/hn_assert.svh
../rtl/hn_pkg.sv
../rtl/hn_prp_engine_pkg.sv
../rtl/hn_prp_engine_sgl.sv
caller: ../rtl/hn_prp_engine.sv
caller: ../rtl/hn_prp_engine_ctx.sv
caller: ../rtl/hn_prp_engine_geom.sv
caller: ../rtl/hn_prp_engine_lines.sv
caller: ../rtl/hn_prp_engine_line.sv
caller: ../rtl/hn_prp_engine_seg.sv
caller: ../rtl/hn_prp_engine_walk.sv
caller: ../rtl/hn_prp_engine_desc.sv
caller: ../rtl/hn_prp_engine_port.sv
caller: ../rtl/hn_prp_engine_park.sv
caller: ../rtl/hn_prp_engine_order.sv
caller: ../rtl/hn_prp_engine_read_order.sv
caller: ../rtl/hn_prp_engine_func_order.sv
caller: ../rtl/hn_prp_engine_out.sv
caller: ../rtl/hn_ram_sp.sv
caller: hn_formal_sgl_caller.sv
m055: hn_prp_engine_sgl_mutant.sv $HN_FORMAL_MUTANTS/M055/hn_prp_engine_sgl.sv
m056: hn_prp_engine_sgl_mutant.sv $HN_FORMAL_MUTANTS/M056/hn_prp_engine_sgl.sv
equiv: hn_formal_sgl_equiv.sv
