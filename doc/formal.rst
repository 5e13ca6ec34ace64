=============================
Heuchera-NVMe Formal Proofs
=============================

1. Design
=========

The proofs cover the structures where a fault is hardest to reach in
simulation: ownership of flexible slots, queues that must lose, duplicate and
reorder nothing, and the host master's ordering and fence rules. Each proof
instantiates one unit at a small size in a harness under ``formal/``. The
harness drives the unit's ports with free inputs, restricts them with
assumptions that state what the neighbouring units guarantee, and checks
properties that are written as immediate assumptions and clocked
``assert property`` statements of one expression, because the Yosys front end
takes no other form. The product RTL is read with ``SYNTHESIS`` defined, so
its concurrent assertions are left out of the proofs and run in simulation
instead (section 5).

SymbiYosys runs every proof. ``make formal`` runs each one with a limit of
600 seconds and prints one line per run. A run passes only when SymbiYosys
reports PASS. A counterexample, an undecided induction, an error or the time
limit counts as a failure, and the target exits non-zero.

Several properties are checked against shadow state kept in the harness.
Two arbitrary values (tokens) are followed through a queue, so a proof for
every pair of tokens covers every entry. Where k-induction needs help, the
harness also asserts lemmas over the unit's internal state through
hierarchical names. A lemma is proved together with the properties, and its
failure fails the run like any other assertion.

2. Runs
=======

Every run below is an unbounded proof except ``cpl epoch_bmc``, which is
bounded, and the cover runs, which search for a trace up to the depth given.
A cover run shows that the harness reaches the case its properties are
about, so that no proof passes only because its assumptions exclude every
interesting trace.

.. list-table:: Proof runs
   :header-rows: 1
   :widths: 16 22 24 20 18

   * - Run
     - Unit
     - Sizes
     - Method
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
   * - pool vq_prove
     - hn_resource_mgr_pool
     - NUM_FUNC 4, PRIV 2, FLEX 4, VF_ROWS 4, one lookup port
     - Unbounded (k-induction, k = 4)
     - smtbmc bitwuzla
   * - pool vi_prove
     - hn_resource_mgr_pool
     - As vq_prove, two lookup ports and new-slot handshake
     - Unbounded (k-induction, k = 4)
     - smtbmc bitwuzla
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
   * - power prove
     - hn_power_mgr
     - NUM_FUNC 4
     - Unbounded (PDR)
     - abc pdr
   * - cpl epoch_bmc
     - hn_cpl_engine
     - NUM_FUNC 2, NUM_VQ 4, NUM_VI 2, NUM_TAGS 4, CQs of 2 or 3 entries
     - Bounded, depth 17
     - abc bmc3
   * - each cover
     - as its proof
     - as its proof
     - Bounded cover, depth 17 to 60
     - smtbmc yices

Data widths are cut where the unit treats every data bit alike. The FIFO
proof at three bits holds for any width, because no bit of an entry steers
the FIFO. The tag queue stores full 10-bit tags, and the environment pushes
only tags below DEPTH, as the tracker does.

The completion engine proof checks every trace of 17 cycles from reset. The
RAM clear after reset takes the first 5 of them, which leaves room for a CQ
and an SQ creation, a parked CQE, the deletion of its SQ and the rotation
that frees it. The covers ``c_rotate_free`` and ``c_release`` (a parked CQE
written by a release) are reached at step 15. A rotation that links a CQE
of another SQ at the tail again is first reached at step 17, one beyond the
depth. Deeper runs grow fast. The same run with depth 30 took 34 s of solver
time to finish step 16 and had not finished step 17 after four minutes. An
unbounded proof would need lemmas on the wait lists that were not written.
abc pdr on the same harness had not closed after 22 minutes, nor at NUM_VQ
2, NUM_TAGS 2 and CQs of 2 entries after 20 minutes, with or without write
responses.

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
   * - Host master mux
     - p_w_source, p_w_payload, p_w_idle, p_w_one
     - W beats pass only from the source of the oldest AW whose burst has
       not ended, unchanged and whole bursts at a time, and none pass without
       an open burst.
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
     - p_r_count, p_b_count, p_r_route, p_b_route, p_r_flow, p_b_flow
     - Each R and B beat reaches exactly once, unchanged, the unit that its
       ID names, and the mux never holds R or B back while every unit is
       ready.
   * - Completion engine
     - p_no_stale_parked
     - Once the rotation of an SQ deletion has ended, no CQE parked before
       the deletion of its SQ slot is left on the wait list of a valid CQ of
       an unfenced function. A token tag is followed, so a proof for every
       token covers every tag.
   * - Completion engine
     - p_no_stale_post
     - No CQE parked before a deletion of its SQ slot is written to its CQ.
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

The mux fence proof assumes nothing about the fence. Units may present a
request of a fenced function at any time, and the fence may rise and fall in
any cycle. The route proof holds every fence low, so it covers host
responses only, and the local answers are checked by the fence proof.

4. Assumptions
==============

The assumptions of each harness are listed below. Every harness also starts
in reset and may reset again at any cycle.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Assumption
   * - FIFO
     - No pop when empty, no push when full unless a pop is in the same
       cycle. Tokens A and B differ, each is pushed at most once, and A
       before B.
   * - Tag queue
     - No pop without valid_o, no push while ready_o is low or the queue is
       full, pushed tags below DEPTH. With FILL 1, a tag is given back only
       while the tracker holds it.
   * - Resource pool
     - A move or a query starts only while the pool is idle. A move names a
       function below NUM_FUNC, keeps a secondary at or below VF_ROWS and the
       primary at or above PRIV, and grows by no more than the free count.
       These are the rule checks of the resource manager.
   * - Host master mux
     - Address valids hold, with their function, until ready. Each unit
       uses its own ID partition. Response IDs name a reader or a writer.
       W data, the fence and the host's ready signals are free, except in
       the route proof, where no function is fenced.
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
       is not parked and not in P1 or P2. Write responses name outstanding
       writes. Charges, give-backs and coalescing settings are held off,
       because they change only rooms and vectors.

5. Simulation counterparts
==========================

Each property also needs a concurrent assertion that runs in the simulator.
The table lists the unit assertions that check the same rule in simulation.
A property marked as proof only needs shadow state of the whole stream, which
the unit testbench scoreboards replace.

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
     - a_alloc_free_tag (hn_cmd_tracker_decide), a tag is taken only while free
   * - Pool p_exclusive, p_conserve
     - a_own_single, a_own_release, a_own_range, a_conserve, a_held on the
       owner table (hn_resource_mgr_pool)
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

6. Results
==========

All 25 runs passed in the run of ``make formal`` in the continuous
integration run of this tree, on eight cores shared by the eight runs at a
time that ``FORMAL_JOBS`` allows, with the wall times below. The whole step
took 63 s of wall time and 294 s of processor time.

.. list-table:: Results
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Result
     - Wall time
   * - fifo prove
     - PASS
     - 32 s
   * - fifo prove_d2
     - PASS
     - 3 s
   * - fifo prove_d3
     - PASS
     - 10 s
   * - fifo prove_bypass
     - PASS
     - 34 s
   * - fifo prove_bypass_d2
     - PASS
     - 3 s
   * - fifo cover
     - PASS
     - 1 s
   * - fifo cover_bypass
     - PASS
     - 1 s
   * - tagq order_prove
     - PASS
     - 18 s
   * - tagq order_cover
     - PASS
     - 1 s
   * - tagq fill_prove
     - PASS
     - 23 s
   * - tagq fill_cover
     - PASS
     - 1 s
   * - pool vq_prove
     - PASS
     - 21 s
   * - pool vq_cover
     - PASS
     - 7 s
   * - pool vi_prove
     - PASS
     - 21 s
   * - pool vi_cover
     - PASS
     - 6 s
   * - mux write_prove
     - PASS
     - 17 s
   * - mux write_cover
     - PASS
     - 4 s
   * - mux fence_prove
     - PASS
     - 14 s
   * - mux fence_cover
     - PASS
     - 3 s
   * - mux route_prove
     - PASS
     - 7 s
   * - mux route_cover
     - PASS
     - 2 s
   * - power prove
     - PASS
     - 1 s
   * - power cover
     - PASS
     - 2 s
   * - cpl epoch_bmc
     - PASS
     - 25 s
   * - cpl epoch_cover
     - PASS
     - 37 s

Each proof was also run once against a copy of its unit with a one-line
fault, to show that it can fail. Every such run failed, as listed below.
These runs are not part of ``make formal``.

.. list-table:: Proofs against a planted fault
   :header-rows: 1
   :widths: 22 48 30

   * - Run
     - Fault
     - Failed property
   * - fifo prove
     - Storage written only when no pop is in the same cycle
     - p_once
   * - fifo prove_bypass
     - The head read from storage alone, without the bypass
     - p_pass_a
   * - tagq order_prove
     - Read data lands in the read-ahead slot without the pop correction
     - p_order, p_token_a
   * - pool vq_prove
     - Free list head not advanced on a grow
     - Induction undecided on l_window, which fails the run. A bounded run
       to depth 16 fails l_places and l_window at step 8.
   * - mux write_prove
     - Write order entry popped on every beat instead of the last
     - p_w_payload
   * - mux fence_prove
     - Fence not checked where a read enters the port stage
     - p_ar_fence, l_ar_allow
   * - mux fence_prove
     - Local read answer left out of ``dma_busy``
     - p_rd_busy
   * - mux route_prove
     - R slice takes the fetch ready for PRP beats
     - p_r_count
   * - power prove
     - Doorbell wake left out of the bank wake
     - p_bank_wake
   * - cpl epoch_bmc
     - A rotation links every CQE at the tail again, those of the deleted
       SQ included
     - p_no_stale_parked, at step 16

7. Not covered
==============

The SQ arbiter's progress bound, the tracker as a whole, the per-function
DMA busy flags of the mux and the full-size builds have no proof. The mux
busy flags keep a function table per ID, and a proof of them needs a shadow
per ID in flight. These rules are checked in simulation only.

The completion engine's deletion rule is proved only for traces of 17
cycles from reset. Longer traces, such as a rotation that links a CQE of
another SQ at the tail again or an SQ slot deleted a second time, are
checked only by ``a_no_stale_parked`` and ``a_no_stale_post`` in simulation.
