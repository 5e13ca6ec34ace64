=============================
Heuchera-NVMe Formal Proofs
=============================

1. Design
=========

The proofs cover the structures in which a fault is hardest to reach in
simulation: the ownership of flexible slots, queues that must lose,
duplicate and reorder nothing, the host master's ordering and fence rules,
the clock enables of the power manager, the wait lists of the
completion engine across SQ deletions, and the chunk reports of the data
mover. The runs of section 2.3 show that two mutants of the SGL walk, which
no test kills, are equivalent to the design. Each proof instantiates one
unit at a small size in a harness under ``formal/``. The harness drives the unit's
ports with free inputs, restricts them with assumptions that state what the
neighbouring units guarantee, and checks properties written as immediate
assumptions and clocked ``assert property`` statements of one expression,
because the Yosys front end takes no other form. The product RTL is read
with ``SYNTHESIS`` defined, so its concurrent assertions are left out of the
proofs and run in simulation instead (section 6).

Several properties are checked against shadow state kept in the harness.
Two arbitrary values (tokens) are followed through a queue, so a proof for
every pair of tokens covers every entry. Where induction needs help, the
harness also asserts lemmas over the unit's internal state through
hierarchical names. A lemma is proved together with the properties, and its
failure fails the run like any other assertion. Every harness starts in
reset and may reset again in any cycle.

SymbiYosys runs every proof, and ``make formal`` runs them all
(``formal/formal.mk``). Each run is cut off after ``FORMAL_LIMIT`` seconds
(600 by default), and ``FORMAL_JOBS`` runs go at a time. A run passes only
when SymbiYosys reports PASS. A counterexample, an undecided induction, an
error or the time limit counts as a failure, and the target then exits
non-zero.

2. Runs
=======

The runs of ``make formal`` are listed below. An unbounded proof holds for
every trace from reset. A bounded proof holds for every trace of its depth
from reset. A cover run searches for a trace, up to its depth, that reaches
each cover statement of the harness, and fails if one is not reached. It
shows that the harness reaches the case its properties are about, so that no
proof passes only because its assumptions exclude every interesting trace.

.. list-table:: Proof runs
   :header-rows: 1
   :widths: 18 20 26 20 16

   * - Run
     - Unit
     - Sizes
     - Kind
     - Engine
   * - fifo prove
     - hn_fifo
     - DEPTH 4, WIDTH 3
     - Unbounded (PDR)
     - abc pdr
   * - fifo prove_d2
     - hn_fifo
     - DEPTH 2, WIDTH 3
     - Unbounded (PDR)
     - abc pdr
   * - fifo prove_d3
     - hn_fifo
     - DEPTH 3, WIDTH 3
     - Unbounded (PDR)
     - abc pdr
   * - fifo prove_bypass
     - hn_fifo
     - DEPTH 4, WIDTH 3, BYPASS
     - Unbounded (PDR)
     - abc pdr
   * - fifo prove_bypass_d2
     - hn_fifo
     - DEPTH 2, WIDTH 3, BYPASS
     - Unbounded (PDR)
     - abc pdr
   * - fifo cover, cover_bypass
     - hn_fifo
     - DEPTH 4, WIDTH 3, without and with BYPASS
     - Cover, depth 24
     - smtbmc yices
   * - tagq order_prove
     - hn_cmd_tracker_tagq
     - DEPTH 4, FILL 0
     - Unbounded (PDR)
     - abc pdr
   * - tagq fill_prove
     - hn_cmd_tracker_tagq
     - DEPTH 4, FILL 1
     - Unbounded (PDR)
     - abc pdr
   * - tagq order_cover, fill_cover
     - hn_cmd_tracker_tagq
     - As the proofs
     - Cover, depth 30
     - smtbmc yices
   * - pool vq_prove
     - hn_resource_mgr_pool
     - NUM_FUNC 4, PRIV 2, FLEX 4, VF_ROWS 4, one lookup port
     - Unbounded (k-induction, k = 4)
     - smtbmc bitwuzla
   * - pool vi_prove
     - hn_resource_mgr_pool
     - As vq_prove, two lookup ports with port 1 in PRIO_PORTS, and the
       new-slot handshake
     - Unbounded (k-induction, k = 4)
     - smtbmc bitwuzla
   * - pool vq_cover, vi_cover
     - hn_resource_mgr_pool
     - As the proofs
     - Cover, depth 40
     - smtbmc yices
   * - mux write_prove
     - hn_axi_master_mux
     - NUM_FUNC 4
     - Unbounded (PDR)
     - abc pdr
   * - mux fence_prove
     - hn_axi_master_mux
     - NUM_FUNC 4
     - Unbounded (PDR)
     - abc pdr
   * - mux route_prove
     - hn_axi_master_mux
     - NUM_FUNC 4
     - Unbounded (PDR)
     - abc pdr
   * - mux write_cover, fence_cover, route_cover
     - hn_axi_master_mux
     - NUM_FUNC 4
     - Cover, depth 24
     - smtbmc yices
   * - power prove
     - hn_power_mgr
     - NUM_FUNC 4
     - Unbounded (PDR)
     - abc pdr
   * - power cover
     - hn_power_mgr
     - NUM_FUNC 4
     - Cover, depth 60
     - smtbmc yices
   * - cpl epoch_bmc
     - hn_cpl_engine
     - NUM_FUNC 2, NUM_VQ 4, NUM_VI 2, NUM_TAGS 4, CQs of 2 or 3 entries
     - Bounded, depth 17
     - abc bmc3
   * - cpl epoch_cover
     - hn_cpl_engine
     - As epoch_bmc
     - Cover, depth 17
     - smtbmc yices
   * - dm done_bmc
     - hn_data_mover
     - NUM_FUNC 2, 2 read and 2 write slots, 6 chunks per table, tags below 4
     - Bounded, depth 20
     - smtbmc bitwuzla
   * - dm done_cover
     - hn_data_mover
     - As done_bmc
     - Cover, depth 20
     - smtbmc yices
   * - sgl_equiv m055_prove, m056_prove
     - hn_prp_engine_sgl against its mutant
     - Full size
     - Unbounded (PDR)
     - abc pdr
   * - sgl_equiv caller_prove
     - hn_prp_engine, submodules cut
     - NUM_FUNC 2, NUM_TAGS 4
     - Unbounded (PDR)
     - abc pdr
   * - sgl_equiv m055_cover, m056_cover, caller_cover
     - As the proofs
     - As the proofs
     - Cover, depth 4
     - smtbmc yices

Data widths are cut where the unit treats every data bit alike. The FIFO
proof at three bits holds for any width, because no bit of an entry steers
the FIFO. The tag queue stores full 10-bit tags, and the environment pushes
only tags below DEPTH, as the tracker does.

2.1 Completion engine
---------------------

``cpl epoch_bmc`` checks every trace of 17
cycles from reset at the sizes above. The clear of the completion engine's
RAMs after reset takes the first 5 cycles, which leaves room for a CQ
creation, an SQ creation, a completion that parks on the full CQ, the
deletion of its SQ and the rotation that frees the parked CQE. The covers
``c_rotate_free`` (a stale CQE taken off its list by the rotation) and
``c_release`` (a parked CQE written by a release) are both reached at step
15, inside the depth.

The depth leaves out every case that needs a longer trace, such as an SQ
slot deleted a second time or several CQs that fill and drain. The harness
has no cover statement for a rotation that links a CQE of another SQ at the
tail again, so the run does not show that such a trace fits in the depth.
These cases are checked by ``a_no_stale_parked`` and ``a_no_stale_post`` in
every simulation (section 6) and by ``cpl_delete_cycle``, which deletes and
creates one SQ slot 20 times with CQEs of another SQ parked on the same CQ.
An unbounded proof would need lemmas on the wait lists, which the harness
does not have.

2.2 Data mover
--------------

``hn_formal_dm`` builds the data mover with two read slots and two write
slots (``NUM_READ_SLOTS``, ``NUM_WRITE_SLOTS``), so each chunk table has six
entries. The wait list, the data queue and the aligners keep their sizes.
The reorder buffer and data queue RAMs are read with their macro models,
and Yosys removes them, because their data steers no control and reaches no
property. A token (tag, handle, direction) is chosen at reset. A token chunk
is accepted when its first segment is taken from the segment input, and its
reports are recognized by tag and handle at the outputs and by the table it
retired from, which the harness records at retirement because no output
carries the direction.

The segment stream is free within the rules of the PRP engine. Tags are
below 4, and each tag has at most one open chunk per direction, so a first
segment comes only when the tag has no open chunk in its direction, and
every later segment only while it has one. Segments may be bucket, closing
or skipped segments of any status, in any mix, and DMA segments have the
lengths and offsets of the segment checks of the unit. With four tags at
most four chunks per direction are open, below the limit of 17 that the
data mover page gives. The host returns R beats only for the beats of an
issued AR, and a B only after the last W beat of its burst. The back end
returns buffer data one beat per request in request order. Fences, the read
limit, response codes and every ready are free.

``done_bmc`` checks every trace of 20 cycles from reset. A write chunk
needs about 9 cycles from its first segment to its done, through the
buffer reads, AW, W and B, and a read chunk about the same through the wait
list, a read slot, the drain and the aligner, so the depth holds a chunk
that ends while later chunks of the same tag are taken, and a table that
fills. ``done_cover`` reaches every cover within 9 cycles: the done of a chunk of a DMA segment and a closing
segment that joined its entry while its job was open (``c_closing_done``),
of a chunk of bucket segments (``c_bucket_done``), of a read chunk without
error (``c_read_done``), of a fenced chunk (``c_fenced_done``), a done
taken while two token chunks were held (``c_two_held``), and a first segment
that waits for a full chunk table (``c_table_full``).

An unbounded proof with abc pdr did not close within 600 seconds, and the
harness has no lemmas on the chunk tables or the paths. Longer traces, with
more segments per chunk, full tables or slots reused several times, are
checked in simulation by the assertions of section 6.

2.3 Mutant equivalence
----------------------

Mutants M055 and M056 of the mutant table drop the reset of a walk register
of ``hn_prp_engine_sgl`` that every chunk loads before use (``len_hi_dec_q``
and ``left_q``). No test kills them, and the proofs of ``sgl_equiv.sby``
show that none can. Before the runs, ``formal/mutant_copy.py`` applies each
row to a copy of its file under the build folder, as the mutant runs do, and
renames the module with the suffix ``_mutant``. The harness
``hn_formal_sgl_equiv`` drives the design and the copy with the same inputs
and asserts that their outputs are equal in every cycle. Reset is asserted
in the first cycle and is free after it. No register has an initial value,
so the unreset register of the copy starts from every value.

M055 is proved with free inputs and every output compared in every cycle.
``len_hi_dec_q`` reaches an output only through the length written back
after a borrow of a segment. A segment needs a current descriptor with
bytes, which only a load gives, and every load sets ``len_hi_dec_q`` too.

M056 is not equivalent at the ports of the walk step alone. A bounded run of
the harness with free inputs finds two traces. ``alloc_left_o`` and the
``walk.left`` field of ``wb_row_o`` show ``left_q`` without a valid of their
own, so they differ from the reset cycle on. A walk step with no load since
reset (``active_i`` high) looks up a descriptor with the unreset count, so
``alloc_demand_o`` rises in the copy alone. ``m056_prove`` therefore sets the
harness parameter ``LOAD_FIRST``, which adds one assumption and defers two
comparisons:

- ``active_i`` is high only after a load since reset. The engine drives
  ``active_i`` from its stage 3 valid, the row's SGL bit and the park
  state, and stage 3 takes an SGL row only in a cycle that also loads the
  walk state. ``caller_prove`` proves this rule on ``hn_prp_engine``
  itself. Its script cuts every submodule of the engine and of
  ``hn_prp_engine_walk``, so their outputs, like the engine's inputs, are
  free in every cycle.
- ``alloc_left_o`` and ``walk.left`` are compared once a load has followed
  the last reset, and before that the proof asserts that ``alloc_req_o``
  and ``wb_o`` are low. The descriptor lines take ``alloc_left_o`` only
  into line registers written when an allocation fires, which needs
  ``alloc_req_o``, and the segment unit takes ``wb_row_o`` only with
  ``wb_o``. These two reads are taken from the RTL of
  ``hn_prp_engine_desc`` and ``hn_prp_engine_seg`` and are not proved.

With both, no trace at the ports of the engine tells the mutant from the
design. The assumption names no internal register of either copy.

Each proof runs abc pdr without lemmas. In the run of section 5,
``m055_prove`` took 63 s, ``m056_prove`` 43 s and ``caller_prove`` 1 s.

The three cover runs reach their covers within 4 cycles. ``m055_cover``
reaches a trace in which ``len_hi_dec_q`` of the copy differs from the
design's after reset, is loaded, and is then written back on a borrow
(``c_len_hi_dec_read``). ``m056_cover`` does the same for ``left_q``, read
by a line request after the load (``c_left_read``), and shows the
difference at ``alloc_left_o`` before the load (``c_left_shown``).
``caller_cover`` reaches a walk step after a load.

The copy is made from the row's text, so the proofs follow the lines of the
design. If a row no longer applies, its copy is missing and its runs fail.
The equivalence harness lists the ports of the walk step and connects them
to both copies by name, so a port that is added or removed stops the build
until the harness lists it and compares a new output.

3. Properties
=============

The properties proved for each unit are listed below.

.. list-table:: Properties
   :header-rows: 1
   :widths: 16 22 62

   * - Unit
     - Property
     - Statement
   * - FIFO
     - p_conserve, p_bound, p_flags
     - Pushes equal pops plus the occupancy, the occupancy never exceeds
       DEPTH, and the empty and full flags follow it. With BYPASS a push
       into an empty FIFO also clears the empty flag.
   * - FIFO
     - p_token_a, p_token_b, p_order, p_once
     - A token leaves with its own value when every entry ahead of it has
       left, token A leaves before token B, and no token leaves twice.
   * - FIFO, BYPASS
     - p_pass_a, p_pass_b
     - A token pushed and popped in one cycle at an empty FIFO leaves with
       its own value, and token B does so only after token A has left.
   * - Tag queue, FILL 0
     - p_token_a, p_token_b, p_order, p_once, p_pop_bound
     - As for the FIFO, through the read-ahead buffer and the 1R1W RAM.
   * - Tag queue, both
     - p_no_pop_empty, p_bound, p_range
     - The queue offers a tag only when it holds one, holds at most DEPTH,
       and offers only tags below DEPTH.
   * - Tag queue, FILL 1
     - p_exclusive
     - After the fill sweep, a tag taken by the tracker is never offered
       again until the tracker gives it back.
   * - Resource pool
     - p_exclusive
     - Two different mapped identifiers, of one function or of two, never
       return the same slot from a lookup while both stay mapped.
   * - Resource pool
     - p_stable, p_slot_range
     - A mapped identifier keeps returning the slot of its first lookup. A
       private identifier of the primary returns its own slot, and every
       other hit returns a flexible slot.
   * - Resource pool
     - p_conserve
     - While no move runs, the counts of all functions and the free count
       add up to every slot of the pool.
   * - Resource pool
     - p_prio_wait, p_port_wait, p_step_wait
     - After the sweep a lookup of a priority port waits at most 1 cycle,
       and one of another port at most 1 cycle with one port and 2 with
       two. A map step of a move waits at most 1 cycle, or 3 when a
       priority port sits beside another port. The covers c_prio_wait,
       c_port_wait and c_step_wait reach each of these longest waits.
   * - Host master mux
     - p_w_source, p_w_payload, p_w_idle, p_w_one, p_w_bound
     - W beats pass only from the source of the oldest AW whose burst has
       not ended, unchanged and whole bursts at a time, and none pass
       without an open burst. At most five AWs are open at once.
   * - Host master mux
     - p_w_dropped, p_w_pass
     - The beats of a burst whose function was fenced when its AW was taken
       are taken from the unit and never reach the host. Every other beat
       is taken from the unit exactly when the host takes it.
   * - Host master mux
     - p_ar_fence, p_aw_fence
     - While the fence of a function is up, the only address of that
       function at the host port is the one that was already in the port
       stage when the fence rose.
   * - Host master mux
     - p_rd_busy, p_wr_busy
     - A request taken from a unit while its function is fenced keeps
       ``dma_busy`` of the function high until an SLVERR response with its
       ID (the last R beat, or the B) reaches a unit.
   * - Host master mux
     - p_r_count, p_b_count, p_r_route, p_b_route, p_r_flow, p_b_flow,
       p_ready_reset
     - Each R and B beat reaches exactly once, unchanged, the unit that its
       ID names, and once out of reset the mux never holds R or B back while
       every unit is ready. RREADY and BREADY are low in reset and in the
       first cycle after it.
   * - Power manager
     - p_wake, p_bank_wake
     - A unit enable, and every bank enable, is high the cycle after a wake
       of that unit, a doorbell included.
   * - Power manager
     - p_busy, p_bank_busy, p_off, p_bank_same
     - A busy unit is never gated, a gated unit stays gated until woken, and
       the bank enables move together.
   * - Power manager
     - p_trk_deep, p_bank_deep, p_doorbell
     - The tracker and the banks are gated only after every ready function
       was non-operational, and a doorbell returns its function to power
       state 0 unless firmware writes that function's state in the same
       cycle.
   * - Completion engine
     - p_no_stale_parked
     - Once the rotation of an SQ deletion has ended, no CQE parked before
       the deletion of its SQ slot is left on the wait list of a valid CQ of
       an unfenced function. A token tag is followed, so a proof for every
       token covers every tag.
   * - Completion engine
     - p_no_stale_post
     - No CQE parked before a deletion of its SQ slot is written to its CQ.
   * - Data mover
     - p_cd_once, p_xd_once
     - Every ``chunk_done``, and every ``be_done`` or ``fw_done``, of a token
       chunk follows an acceptance of a token chunk not yet reported on that
       output, so no chunk is reported twice and none without acceptance.
   * - Data mover
     - p_cd_held, p_xd_held
     - The token chunks accepted and not yet reported on an output equal the
       token chunks held in the input register, the chunk table and that
       output's register, so no accepted chunk is lost.
   * - Data mover
     - p_same_tag
     - ``chunk_done`` and the Transfer done of one retirement carry the same
       tag.
   * - SGL walk, M055
     - p_seg_valid to p_clr_demand, p_alloc_left, p_wb_left
     - Every output of the mutant copy equals the design's in every cycle.
   * - SGL walk, M056
     - As for M055, and p_left_unread
     - Every output of the mutant copy equals the design's in every cycle,
       except ``alloc_left_o`` and ``wb_row_o.walk.left`` before the first
       load since reset, while ``alloc_req_o`` and ``wb_o`` are low.
   * - PRP engine
     - p_load_first
     - The walk step's ``active_i`` is high only after a load of the walk
       state since reset.

The lemmas that make the unbounded proofs inductive are listed below.

.. list-table:: Lemmas
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Lemmas
   * - Resource pool
     - l_init, l_places, l_window, l_counts, l_vf_rows, l_move,
       l_move_engine, l_rsp, l_shadow, l_mapped, l_owed. After the initial
       sweep every flexible slot is held exactly once by the free list
       window, a mapped row or the stage-one register, and the move engine
       stays between the count and the target. A turn is owed to a move
       step only while one waits.
   * - Host master mux, fence proof
     - l_ar_allow, l_aw_allow, l_rd_owed, l_wr_owed, l_read_turn,
       l_r_local, l_r_load, l_r_loaded, l_b_local, l_b_pend. The allowance
       is the watched address in the port stage, and an owed request is the
       one whose local answer the mux holds.

The mux fence proof assumes nothing about the fence. Units may present a
request of a fenced function at any time, and the fence may rise and fall in
any cycle. The route proof holds every fence low, so it covers host
responses only, and the local answers are checked by the fence proof.

4. Assumptions
==============

The assumptions of each harness are listed below.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Assumption
   * - FIFO
     - No pop when empty, and no push when full unless a pop is in the same
       cycle. Tokens A and B differ, each is pushed at most once, and A
       before B.
   * - Tag queue
     - No pop without valid_o, no push while ready_o is low or the queue is
       full, and pushed tags below DEPTH. With FILL 1, a tag is given back
       only while the tracker holds it.
   * - Resource pool
     - A move or a query starts only while the pool is idle, and never in
       one cycle. A move names a function below NUM_FUNC, keeps a secondary
       at or below VF_ROWS and the primary at or above PRIV, and grows by no
       more than the free count. These are the rule checks of the resource
       manager. A lookup and a query are held, with their request, until
       taken. A priority port drops its valid for at least one cycle after
       each acceptance, which the MSI-X unit asserts of its lookup port, and
       at least two cycles pass without a query after each query taken.
   * - Host master mux
     - Address valids hold, with their function, until ready. Each unit
       uses its own ID partition, and response IDs name a reader or a
       writer. W data, the fence and the host's ready signals are free,
       except in the route proof, where no function is fenced.
   * - Power manager
     - A power state write names a function below NUM_FUNC.
   * - Completion engine
     - Context events come only while ``qevt_ready_o`` is high and name
       slots below NUM_VQ. A CQ is created only in a slot that is not valid,
       whose wait list is empty, for an unfenced function, and deleted only
       when no live SQ completes into it. An SQ is created only in a slot
       that is not live, into a valid CQ of its function, for an unfenced
       function, and deleted only while live. A function is cleared only
       when none of its CQs has parked CQEs and no completion of it is in P1
       or P2, and its fence falls only when none of its CQs has parked CQEs.
       A completion names a live SQ, or a deleted SQ whose slot was not
       created again, with that SQ's function and a tag below NUM_TAGS that
       is not parked and not in P1 or P2. Head doorbells stay inside the
       largest CQ, and write responses name outstanding writes. Charges,
       give-backs and coalescing settings are held off, because they change
       only rooms and vectors. Tag limit and parking cap settings are free
       after the RAM clear.
   * - Data mover
     - Segments name tags below 4 and functions below NUM_FUNC, with a valid
       status in ``skip``. A DMA segment has a dword length of 4 to 512
       bytes, a dword buffer offset and a dword host address, inside the
       buffer. A first segment is taken only when its tag has no open chunk
       in its direction, and a later one only while it has. R beats come
       only for beats of an issued AR, a B only after the last W beat of its
       burst, both with data mover IDs, and buffer data one beat per
       request, a cycle or more after it.
   * - SGL walk equivalence, M055
     - None beyond reset in the first cycle.
   * - SGL walk equivalence, M056
     - ``active_i`` is high only after a load since reset (section 2.3).
       ``caller_prove`` proves it on the engine.
   * - SGL walk caller
     - None beyond reset in the first cycle.

5. Results
==========

The results below are those of one run of ``make formal`` with
``FORMAL_JOBS=2``, on an eight-core machine shared with other jobs. All 33
runs passed. The step took 270 s of wall time and 447 s of processor time.
Times are the wall times that ``make formal`` prints, and they grow with the
load of the machine. For a cover run, the depth column gives the deepest
step at which one of its cover statements was reached, against the depth of
the run. Under a heavier load the two equivalence proofs of M055 and M056
took up to 161 s and 85 s of wall time, and 111 s and 62 s of processor
time. The four pool rows come from a later run of all 33 proofs with
``FORMAL_JOBS=3``, after the wait bounds were added to the pool harness.

.. list-table:: Results of make formal
   :header-rows: 1
   :widths: 24 18 14 16 12 16

   * - Run
     - Kind
     - Depth
     - Engine
     - Result
     - Wall time
   * - fifo prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 13 s
   * - fifo prove_d2
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 2 s
   * - fifo prove_d3
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 5 s
   * - fifo prove_bypass
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 14 s
   * - fifo prove_bypass_d2
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 2 s
   * - fifo cover
     - Cover
     - 8 of 24
     - smtbmc yices
     - PASS
     - 0 s
   * - fifo cover_bypass
     - Cover
     - 8 of 24
     - smtbmc yices
     - PASS
     - 0 s
   * - tagq order_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 7 s
   * - tagq order_cover
     - Cover
     - 8 of 30
     - smtbmc yices
     - PASS
     - 0 s
   * - tagq fill_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 6 s
   * - tagq fill_cover
     - Cover
     - 7 of 30
     - smtbmc yices
     - PASS
     - 0 s
   * - pool vq_prove
     - Unbounded
     - k = 4
     - smtbmc bitwuzla
     - PASS
     - 7 s
   * - pool vq_cover
     - Cover
     - 16 of 40
     - smtbmc yices
     - PASS
     - 2 s
   * - pool vi_prove
     - Unbounded
     - k = 4
     - smtbmc bitwuzla
     - PASS
     - 15 s
   * - pool vi_cover
     - Cover
     - 19 of 40
     - smtbmc yices
     - PASS
     - 4 s
   * - mux write_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 7 s
   * - mux write_cover
     - Cover
     - 7 of 24
     - smtbmc yices
     - PASS
     - 1 s
   * - mux fence_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 7 s
   * - mux fence_cover
     - Cover
     - 4 of 24
     - smtbmc yices
     - PASS
     - 1 s
   * - mux route_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 3 s
   * - mux route_cover
     - Cover
     - 6 of 24
     - smtbmc yices
     - PASS
     - 1 s
   * - power prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 1 s
   * - power cover
     - Cover
     - 5 of 60
     - smtbmc yices
     - PASS
     - 1 s
   * - cpl epoch_bmc
     - Bounded
     - 17
     - abc bmc3
     - PASS
     - 19 s
   * - cpl epoch_cover
     - Cover
     - 15 of 17
     - smtbmc yices
     - PASS
     - 29 s
   * - dm done_bmc
     - Bounded
     - 20
     - smtbmc bitwuzla
     - PASS
     - 141 s
   * - dm done_cover
     - Cover
     - 9 of 20
     - smtbmc yices
     - PASS
     - 134 s
   * - sgl_equiv m055_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 63 s
   * - sgl_equiv m055_cover
     - Cover
     - 2 of 4
     - smtbmc yices
     - PASS
     - 2 s
   * - sgl_equiv m056_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 43 s
   * - sgl_equiv m056_cover
     - Cover
     - 2 of 4
     - smtbmc yices
     - PASS
     - 1 s
   * - sgl_equiv caller_prove
     - Unbounded
     - -
     - abc pdr
     - PASS
     - 1 s
   * - sgl_equiv caller_cover
     - Cover
     - 2 of 4
     - smtbmc yices
     - PASS
     - 0 s

6. Simulation counterparts
==========================

Each property also has a concurrent assertion in the RTL that runs in every
simulation. The table lists the unit assertions that check the same rule. A
property marked as proof only needs shadow state of the whole stream, which
the scoreboards of the unit testbenches stand in for.

.. list-table:: Concurrent assertions in the units
   :header-rows: 1
   :widths: 30 70

   * - Proof property
     - Unit assertion
   * - FIFO p_bound, p_conserve
     - a_no_overflow, a_no_underflow, a_count_range (hn_fifo)
   * - FIFO and tag queue order
     - Proof only
   * - Tag queue p_bound, p_no_pop_empty
     - a_no_overflow, a_no_underflow (hn_cmd_tracker_tagq)
   * - Tag queue p_exclusive
     - a_alloc_free_tag (hn_cmd_tracker_decide), a tag is taken only while
       free
   * - Pool p_exclusive, p_conserve
     - a_own_single, a_own_release, a_own_range, a_conserve, a_held on the
       owner table (hn_resource_mgr_pool)
   * - Pool p_prio_wait, p_port_wait, p_step_wait
     - a_prio_wait, a_port_wait, a_step_wait (hn_resource_mgr_pool)
   * - Mux p_ar_fence, p_aw_fence
     - a_port_fence, a_port_fire_fence (hn_axi_master_mux_fence, one
       instance on AR and one on AW)
   * - Mux p_rd_busy, p_wr_busy
     - a_lr_busy, a_lw_busy (hn_axi_master_mux)
   * - Mux write order
     - a_wfifo_overflow, a_wfifo_underflow (hn_axi_master_mux_wr)
   * - Power p_wake, p_busy, p_off
     - a_wake_enables, a_stop_when_idle, a_off_until_wake
   * - Power p_bank_wake, p_bank_busy
     - a_bank_wake, a_bank_stop_when_idle
   * - Power p_trk_deep, p_bank_deep, p_doorbell
     - a_trk_gated_deep, a_bank_gated_deep, a_doorbell_wakes
   * - Completion engine p_no_stale_parked, p_no_stale_post
     - a_no_stale_parked, a_no_stale_post (hn_cpl_engine_cq), over every tag
   * - Data mover p_cd_once, p_xd_once
     - a_done_accepted, a_xfer_done_accepted, over every chunk, and
       a_retire_opened, a_open_retired, a_opened_live on a shadow of the
       table entries opened and not yet retired (hn_data_mover)
   * - Data mover p_cd_held, p_xd_held
     - a_done_owed, a_xfer_done_owed (hn_data_mover), over every chunk
   * - SGL walk equivalence, PRP engine p_load_first
     - Proof only

7. Protocol models
==================

Two Murphi models under ``model/`` check protocols across units at a level
above the RTL. ``make model`` compiles each with rumur and runs it with a
limit of 300 seconds. A model passes when the checker explores its whole
state space and reports no error. An assertion, invariant or liveness
failure, a deadlock or the time limit fails the target.

7.1 Command lifecycle
---------------------

``model/cmd_lifecycle.m`` has two functions with one SQ and one command
identifier each, and two tags shared by both functions with a generation of
three values. Function 0 issues admin commands held by firmware, moves data
and is the function that is reset. Function 1 keeps running and competes for
the same tags, and its back-end commands can time out. The back end, the
tracker, firmware and the PRP engine exchange messages over channels of
depth one, so every order of the channels is explored.

The model checks one tag per outstanding command, a fetched command holding
a tag, no free tag held by the back end, no DMA of a freed tag, no CQE before
its data, no chunk or firmware transfer reaching another command, no abort
reaching a reused tag, and no message its receiver does not expect. Its
liveness property requires that from every reachable state a state with no
function in reset can be reached.

The model leaves out data contents, more than one chunk per command, data
moved by function 1, timeouts of function 0, CQ space (left to the pipeline
model), PRP lists, shutdown, queue deletion, coalescing, and the quarantine
of reclaimed tags with ``FW_EVT_ACK``. It assumes that firmware is less than
two generations behind any tag it still names, in place of the quarantine.
The last B response of a chunk and its Transfer done are one step.

7.2 CQ pipeline
---------------

``model/cq_pipeline.m`` has one CQ of three entries, its wait list and the
two-stage pipeline, with one rule per clock cycle. Stage A reads head, tail,
phase and the wait list with forwarding from stage B, and stage B commits.
Operations are new CQEs, head updates and releases of parked CQEs, one
entering each cycle, and the host consumes entries and rings the head
doorbell at any time.

The model checks that no CQE is written into a full CQ, that CQEs are
written in the order the tracker hands them over, that the CQ never holds
more than its two usable entries, and that no CQE stays parked with space in
its CQ once the pipeline has drained. Its liveness property requires that a
state with every parked CQE written can be reached from every state.

The model leaves out the CQE write and its B response, the vector event,
other CQs, the parking cap and its charge, SQ deletion and the rotation, and
function resets.

7.3 Model results
-----------------

The figures below are those of one run of ``make model`` with rumur
v2025.02.02, on the same shared machine as section 5. Both models passed,
and the step took 101 s of wall time, compilation included.

.. list-table:: Results of make model
   :header-rows: 1
   :widths: 24 18 20 16 22

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - cmd_lifecycle
     - 3,185,907
     - 17,626,044
     - 86 s
     - No error found
   * - cq_pipeline
     - 30,600
     - 94,368
     - under 1 s
     - No error found

8. Not covered
==============

The SQ arbiter's progress bound, the tracker as a whole, the per-function
DMA busy flags of the mux and the full-size builds have no proof. The mux
busy flags keep a function table per ID, and a proof of them needs a shadow
per ID in flight. These rules are checked in simulation only.

The equivalence of M056 rests on two reads of the engine that are taken from
the RTL and not proved (section 2.3), so the mutant table keeps it as waived. Mutant M002 dropped the reset of the
engine's write-back tag, a line that moved to ``hn_prp_engine_seg`` as
``wb_tag_o``, so the row no longer applies and has no proof.

The completion engine's deletion rule is proved only for traces of 17 cycles
from reset (section 2.1), and the data mover's chunk reports only for traces
of 20 cycles at two slots per direction (section 2.2). The protocol models check the message protocols
and the CQ pipeline, not the RTL.
