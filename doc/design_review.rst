===========================
Heuchera-NVMe Design Review
===========================

1. Reviews
==========

The design is reviewed by working concrete cases through it: operations
that meet on the same state, full queues and pools, errors and resets in
mid-operation, and the budgets recomputed. Only a fault shown with a failing
case is a finding. The plan, the specification and every change of a rule
between units are reviewed before their RTL, and faults of the block as
built are listed with the same fields. The letter of a finding's identifier
names the review, as listed below.

.. list-table:: Reviews
   :header-rows: 1
   :widths: 10 30 60

   * - Letter
     - Review
     - Scope
   * - R
     - Plan
     - The architecture plan, before design work
   * - S
     - Specification
     - Resets and the reuse of tags and slots
   * - L
     - Block as built
     - Faults of the block as built, found by reading and by tests
   * - T, C
     - Amended lifecycle
     - Tag quarantine, buffered back-end inputs, per-tag state in RAM and the
       per-CQ parking cap
   * - P
     - Charge
     - The parking cap as a charge of commands in flight per CQ
   * - W
     - Wake and give-back
     - The wake of a CQ whose room opens, turns among held SQs, and the
       ``charged`` bit of give-backs
   * - F
     - Fetch slot limits
     - ``FW_SLOT_LIMIT`` and the fetch and SQ limits of the arbiter
   * - D
     - Data read isolation
     - Out-of-order drain and retirement of the data mover and its read limit
   * - Q
     - List read isolation
     - Park slots and list reads of the PRP engine under a held list read
   * - G
     - SGL plan
     - The walk of scatter gather lists in the PRP engine and its segments
       in the data mover, before their RTL
   * - N
     - Room per function
     - The room bits of the back-end transfer port and the read slot
       credits, before their RTL
   * - V
     - SGL landing as built
     - Wait bounds, stray transfer requests, the tracker's event pipeline,
       the tracker unit testbench and cover points
   * - W
     - Rules between units, after their RTL
     - Dispatch places per destination, refused transfer requests, deferred
       CC writes and live tags, and the reset acknowledge of the MSI-X unit
       after its pending-bit clear, with the turns of its walks
   * - K
     - Map turns
     - New VI slots taking turns with MSI-X accesses in the MSI-X unit, and
       resource moves and map queries taking turns with the lookups of the
       VQ and VI maps, before their RTL

2. Findings
===========

Every finding is listed below with its failing case, its severity, the fix
or the reason for none, and the test or run that covers it. Sections named
in the fix are those of the interface specification unless another document
is given. Every test named is a row of ``dv/tests.txt`` and runs in
``make test``, and every assertion named runs in every simulation that
includes its unit. A row whose last column names no test or run has none.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - R1
     - High
     - CQEs reported the fetch head, which moves at the grant. While a read of
       entries 8 to 15 is outstanding, an earlier command's CQE reports head
       16, the host refills those entries and the late read returns new
       commands. Old commands are lost and new ones run twice.
     - CQEs report a consumed head per SQ, advanced by the fetch unit in grant
       order once every SQE of a read has landed.
     - top_r1_sq_head (8-entry SQ, 100 to 400 cycles of reordered read latency,
       host refilling on every CQE)
   * - R2
     - High
     - Two pipelines decided ready-list membership. A tail doorbell meeting the
       grant of an SQ's last entries left the SQ with entries on no list, and
       two doorbells to one empty SQ linked it twice and cut the list.
     - The arbiter alone owns tail, fetch head and a listed bit per slot, takes
       tail updates as events with same-slot forwarding, and discards a popped
       slot that was deleted, fenced or reassigned.
     - top_r2_doorbells, top_r5_db_storm, top_review_lists, and
       ``a_r2_listed`` (a live slot with entries is listed)
   * - R3
     - High
     - A head doorbell released a CQ's wait list while a CQE was between its
       full test and its parking. The CQE was parked after the release and
       never written.
     - The completion engine alone writes CQ head, tail and phase and does the
       full test, parking and release in one pipeline with same-CQ forwarding.
     - top_r3_shared_cq (4-entry CQ shared by 16 SQs, random reap delays),
       cpl_traffic, and the CQ pipeline model (``make model``)
   * - R4
     - High
     - SQE beats shared RREADY with data reads. A back end that refuses
       commands until write data arrives, with an SQE burst ahead of that data,
       stalled R and deadlocked the block.
     - Every host read reserves its landing space before AR, so R beats are
       never held back by a consumer. A full dispatch queue stops grants.
     - top_r4_refuse (back end refusing commands while it waits for write data,
       SQE reads returned ahead of data)
   * - R5
     - Medium
     - One-port macros could not carry the pointer arrays or the tag free list
       at one doorbell a cycle plus grants and CQEs.
     - Pointer arrays in flops or 1R1W banks below the macro threshold, one
       writer each. Tags are reserved by count at the grant and popped as SQEs
       land.
     - top_r5_db_storm (a doorbell every cycle across 13 SQs), and
       ``a_one_port`` in ``hn_ram_sp`` (no one-port macro tile is read and
       written in one cycle) in every simulation of a unit with a one-port
       macro. The wrapper takes one request a cycle, so the assertion cannot
       fail as built and guards its tiling. A wrapper with two users, such as
       the fetch unit's base RAM, whose grants wait for the write of an SQ
       creation, relies on its unit to hold one off, and only the data checks
       of the tests would show a lost access. No check in synthesis is run.
   * - R6
     - High
     - A function reset waited for tags nothing released: Asynchronous Event
       Requests held by firmware, CQEs parked on a full CQ whose doorbells were
       dropped, and reservations of fetches the fence stopped. ``flr_done_o``
       never rose.
     - At the fence the fetch unit frees unissued reservations, the completion
       engine flushes the function's wait lists, and the tracker takes back
       firmware-held tags with a reset event. Firmware completions carry a tag
       generation.
     - top_flr_aer, top_ctrl_reset, top_shutdown, top_flr_many, top_flr_traffic
   * - R7
     - High
     - An abort named only a tag. The back end completed tag 100, the tag was
       reused by another function, and the stale abort killed the new command.
       A queued whole-function abort likewise hit the function's commands after
       its reset.
     - The back end acknowledges each abort after completing every tag it
       names, every dispatched command gets one completion, no tag with an
       outstanding abort is freed, and a reset ends only after its abort is
       acknowledged.
     - top_timeout_abort, trk_abort, trk_race, and the lifecycle model (``make
       model``)
   * - R8
     - High
     - One one-port reorder buffer needed two port cycles a beat, capping
       host-to-device data at 16 bytes a cycle, below the link's 20.6.
     - Two one-port banks by beat parity.
     - top_perf_write (bytes a cycle from the host, printed next to the read
       figure)
   * - R9
     - Medium
     - A 512-byte chunk at a dword host offset spans 17 beats, but a read slot
       had 16 rows. Splitting chunks halved the useful slots.
     - 17 rows per read slot.
     - top_r9_offsets (512-byte chunks at all 1,024 dword offsets of PRP1),
       dm_traffic
   * - R10
     - Medium
     - The command record could not hold PRP1, PRP2, status and dword 0.
     - PRPs live only in the PRP context. The record keeps function, slot, CID,
       opcode, status, dword 0 and flags.
     - top_pf_vf1, top_r9_offsets
   * - S1
     - High
     - Firmware issues a transfer or a queue creation for an admin command
       whose tag a reset has taken back. The tag is reused by another function,
       and the late request moves that tenant's data or creates a queue for it.
     - Every firmware request made for a command carries the tag and its
       generation and is refused on a mismatch. A queue command for a function
       that is fenced or not ready is refused (sections 9.5, 9.7 and 11.6).
     - top_flr_aer, lifecycle model
   * - S2
     - High
     - A reset clears the listed bits of a function while its slots are still
       linked. After the slots are reassigned, a push links a slot that is
       already on a list and the lists are corrupted.
     - At a function's clear every ready list of the function is emptied and
       its listed bits cleared in the same step. An SQ deletion ends only after
       its slot has left its list (sections 9.7 and 11.3).
     - top_review_lists
   * - S3
     - High
     - A reset cuts off a host write command in mid-transfer. The chunk ends
       without DMA, but the back end commits the stale buffer contents.
     - Every chunk finished without its full DMA returns Transfer done with the
       error flag, and the back end never commits it. Commands of a fenced
       function still queued for dispatch are dropped, not sent after the
       function abort (sections 8.2 and 8.3).
     - top_review_stale_write
   * - S4
     - High
     - Asynchronous Event Requests held by firmware never complete, so a
       shutdown drain never ends. Their timeout sends a single-tag abort the
       back end cannot answer, and a later FLR waits for that abort forever.
     - Asynchronous Event Requests are excluded from the shutdown drain and
       from the timeout, and single-tag aborts go only to commands dispatched
       to the back end (sections 11.4 to 11.6).
     - top_shutdown, top_timeout_abort
   * - S5
     - Medium
     - CQEs parked on one full CQ hold every tag of their function, so the
       function's admin queue cannot be fetched and the host cannot delete the
       stuck queue.
     - Each function keeps two admin tags, and an SQ deletion discards that
       SQ's parked CQEs and frees their tags (sections 7.3 and 9.7). One full
       CQ stalling every I/O queue of its function is finding L2.
     - top_review_admin_reserve, cpl_delete_sq
   * - S6
     - Medium
     - After block reset firmware restores the primary allocation with a
       pending allocation, which waits for a primary FLR and misses the first
       enable.
     - ``RSC_PRIMARY_RESTORE`` applies at once and is accepted only until the
       primary first becomes ready after block reset (section 9.8).
     - top_review_restore
   * - L1
     - High
     - A reset takes back a tag from firmware, and the tag is reused 16 times
       while firmware is slow. The 4-bit generation comes round, a late
       firmware transfer for the reclaimed command passes the generation check,
       and it writes one tenant's data into another tenant's memory.
     - A tag taken back from firmware is quarantined and returns to the free
       list only after firmware acknowledges its ``EVT_FUNC_RESET`` event with
       ``FW_EVT_ACK``. The reset does not wait for the acknowledgement
       (sections 7.3, 9.12 and 11.3).
     - trk_quarantine, top_quarantine
   * - L2
     - High
     - One full CQ collects parked CQEs until they hold every I/O tag of its
       function, and every other I/O queue of the function stalls.
     - A per-CQ parking cap, set per function by ``FW_PARK_CAP``, on a charge
       that counts every command granted into the CQ and not yet handed to the
       CQE write. SQs that complete into a capped CQ are held aside by the
       arbiter, grants never pass the room under the cap, and the reset cap
       follows the tag limit (sections 6.3, 7.2 and 9.9). Several stuck CQs of
       one function and the shared pool are left to the rule of section 9.11
       (section 5, P1).
     - top_park_cap_rate, top_park_cap_reap, top_park_cap_delete,
       top_park_cap_limit
   * - L3
     - Medium
     - An admin command is in the mailbox output register when its function is
       fenced. Withdrawing it would break the handshake, and sending it without
       a reclaim would leave firmware a live command of a function being reset.
     - The command is delivered, then taken back by the reset's sweep with
       ``EVT_FUNC_RESET``, and every firmware request for it is refused from
       the reclaim on (section 13).
     - trk_fence_admin
   * - L4
     - Medium
     - The back-end readies depended on the valid of another channel in the
       same cycle through the tracker's event arbiter, which set the latest
       path of the whole design.
     - Each back-end input enters through a buffer, and the firmware completion
       through a register, each with a registered ready. A completion is still
       counted after every request of its tag that was accepted or offered with
       it (section 8.2).
     - trk_race, trk_traffic, top_smoke
   * - L5
     - Low
     - The testbench starts a block reset in the cycle in which its CQ reaper
       begins a CQ head doorbell write. The reset withdraws AWVALID and WVALID
       before the block samples them, the write waits without end for its
       handshake while it holds the slave, and every later access waits
       behind it. A load stopped while it holds the slave hangs in the same
       way. Both simulators fail in this case.
     - Testbench only. The block and the specification are unchanged. A block
       reset takes the host slave first, so an access in progress ends before
       the reset, and an access still waiting for the slave is dropped. The
       load is stopped while the test holds the slave, and a block reset with a
       slave access in flight fails the test.
     - top_reset_traffic_rand, top_reset_meets_cq_db, top_reset_meets_sq_db
   * - T1
     - High
     - Firmware acknowledges a quarantined tag before the dropped CQE frees it.
       The free pushes the tag but leaves it marked quarantined, so a repeated
       acknowledgement pushes it a second time and the quarantine count wraps.
       Two commands then share a tag and every grant stops.
     - An acknowledgement only marks the tag. The free clears the mark and
       pushes once, and an acknowledgement of a tag already marked is dropped
       (section 9.12). Assertions check that a pushed tag is never quarantined
       and that the count stays in range.
     - trk_quarantine, top_quarantine
   * - T2
     - High
     - With dispatch as one more event of the read-modify-write pipeline, a
       back-end completion answered in the next cycle is decided before the tag
       is marked dispatched and is dropped as stray. The command never
       completes and its function's reset hangs.
     - Dispatch events go first in the event pipeline and hold completions of
       their tag. The RTL as built sets the dispatch flags at the handshake
       itself, so the case cannot arise in it.
     - trk_race, trk_traffic
   * - T3
     - High
     - The reset sweep passes a mailbox command whose dispatch has not yet been
       applied. The command is never taken back, no ``EVT_FUNC_RESET`` is
       posted, and the reset waits for firmware without end for an Asynchronous
       Event Request.
     - The sweep waits for a pending mailbox dispatch of the function. In the
       RTL as built the dispatch flag is set at the handshake.
     - trk_fence_admin, trk_fence_admin_s10, top_flr_aer
   * - T4
     - Low
     - A full event FIFO or mailbox still makes a reset wait for firmware,
       against the amended text.
     - Section 11.3 states that a reset waits for room in the event FIFO and
       the mailbox.
     - Specification only
   * - T5
     - Low
     - ``FW_EVT_ACK`` put the generation in bits 13:10, unlike the rule of
       section 9.1. Firmware following the general rule would never end a
       quarantine.
     - Section 9.1 names ``FW_EVT_ACK`` as the exception, because it takes the
       event's info field as it is.
     - top_quarantine
   * - T6
     - Low
     - The assertion named for tag exclusivity reads per-tag state that moves
       to RAM, and no assertion covers the quarantine.
     - Assertions check the quarantine on allocation, push and release
       (``a_push_not_quarantined``, ``a_acked_quarantined``, ``a_quar_range``,
       ``a_quar_no_underflow``).
     - trk_quarantine, and those assertions in every tracker and top-level
       test
   * - C1
     - Medium
     - A tail doorbell to an SQ held aside by the cap puts it back on its ready
       list, so every doorbell costs its function a turn with no grant.
     - The arbiter pushes only slots that are not held. The arbiter page
       states the invariant that a live SQ with entries is listed or held,
       never both.
     - top_park_cap_rate
   * - C2
     - Medium
     - The cap counts parked CQEs only. With a tag limit of 16 the cap of 256
       is never reached, and with four stuck CQs of one function the pool falls
       to its reserve, so other queues and functions still stall.
     - The cap bounds the charge, and the reset cap follows the tag limit,
       so a tag limit of 16 gives a cap in force of 3. Four stuck CQs of one
       function at the reset settings still take the pool to its reserve, which
       section 9.11 states (section 5, P1).
     - top_park_cap_limit (reset cap, limit 48), top_park_cap_rate (cap set to
       16 with a limit of 64)
   * - C3
     - Low
     - A new cap, including 0, never reached a capped CQ whose parked count did
       not move.
     - A walk applies a new cap to every CQ of the function.
     - cpl_park_cap, cpl_park_cap_large
   * - C4
     - Low
     - ``FW_PARK_CAP`` and its apply bit were missing from the register header
       and package.
     - Both are in ``hn_regs.h`` and ``hn_regs_pkg``.
     - top_regs (header offset and reset value), top_park_cap_rate
   * - C5
     - Low
     - A held SQ kept the arbiter and the fetch unit clocked while its CQ
       stayed capped, so a stuck CQ stopped the fetch side from being gated.
     - Held SQs do not keep the arbiter awake. The release of a cap wakes it
       for one return scan.
     - top_cap_held_gated (a CQ stuck at a parking cap of 4 with three SQs
       held aside and the block otherwise idle: the fetch side clock enable is
       low for 3,000 cycles, a head doorbell that frees one entry brings the
       SQE read of a held SQ within 63 cycles, and every held SQ is fetched
       once the CQ is reaped)
   * - P1
     - High
     - At the reset settings, four CQs of one function that the host stops
       reaping take 768 tags and then the rest of the function's room, up to
       896 tags. The pool falls to 128 free tags and the I/O of every other
       function stops.
     - Not fixed in the design. Section 9.11 states that the reset settings
       protect the function's other SQs against at most three stuck CQs, and
       other functions only while the tag limits sum to at most ``NUM_TAGS`` -
       2 x ``NUM_FUNC`` - 8, and gives the outcome of a fourth.
     - top_park_cap_three (three stuck CQs at the reset settings each hold 256,
       and the free SQ keeps its rate), top_park_cap_four_small (small build:
       three stuck CQs each hold 64 while another SQ of the function and an
       SQ of a second VF run, a fourth takes the rest until the pool has 32 to
       39 free tags, the I/O of both stops while their admin commands are
       answered, and all runs again once the host reaps). No test runs four
       on the large build.
   * - P2
     - High
     - A host fills its admin SQ and never reaps its admin CQ. Every answered
       command parks with its tag, up to the function's tag limit, and other
       functions find no free tag for admin or I/O grants.
     - The admin CQ is charged like an I/O CQ with a fixed cap in force,
       ``ADMIN_CQ_CAP`` (16), and the arbiter holds the admin SQ aside while
       the admin CQ is at it (sections 6.3 and 7.2). A parking cap of 0 turns
       it off with the I/O caps, so tests that fill every tag with admin
       commands held by firmware keep running. Section 9.11 sizes the
       Asynchronous Event Requests that firmware may hold against the cap.
     - cpl_park_cap (admin CQ room at the fixed cap under any parking cap but
       0, and open at 0), sqa_park_cap (admin SQ held at a charge of 16 while
       the I/O SQs go on), top_park_cap_admin (a VF's stuck admin CQ holds at
       most 16 answered commands while its I/O queue and another VF keep their
       rates, and every parked CQE is written once, in order and with its
       phase, after the host reaps)
   * - P3
     - Medium
     - Reads of a deleted SQ give back up to 128 reservations after its CQ was
       deleted and created again, and lower the new CQ's charge by as much, so
       it can hold 128 tags over its cap.
     - Each CQ slot has a 2-bit generation advanced at every creation. The
       grant and its give-back carry it, and a give-back for another generation
       is dropped. Section 6.3 states the case that remains, a read outstanding
       over four creations of its CQ slot.
     - cpl_park_cap (give-back for an earlier CQ in the slot), sqf_traffic
       (give-backs name the CQ of their grant)
   * - P4
     - Medium
     - Half the grant room of the tag limit was imposed on every cap, so a VF
       with one queue pair at a tag limit of 16 keeps 3 commands in flight, and
       firmware could not lift it.
     - Only the reset value of ``FW_PARK_CAP`` follows the tag limit, and any
       other cap is in force as written. Section 6.3 gives the bound of a busy
       CQ at small tag limits.
     - cpl_park_cap, top_park_cap_limit
   * - P5
     - Medium
     - A CQ that its host reaps but that reaches its cap waits for the return
       scan each time, and the claim that the targets of section 14 still hold
       was not backed by a run.
     - Section 6.3 states the cost and that the cap should be set above the
       commands a CQ needs in flight, and says the targets are measured at the
       reset settings. The README records the runs.
     - top_perf_bw, top_perf_rate, top_perf_write, top_fairness
   * - P6
     - Low
     - The cap in force was given as at least 1, against the statement that it
       is at most (L - 10) / 2, and L - 10 is negative below 10.
     - Section 6.3 gives 1 below a tag limit of 12, limits the claim for one or
       two stuck CQs to 12 or more, and states that no I/O grant is made below
       10.
     - cpl_park_cap (tag limit of 11)
   * - P7
     - Low
     - The grant count of section 7.2 gave a room of 0 when the cap is off.
     - The item applies only while the cap is on.
     - cpl_park_cap (cap 0)
   * - P8
     - Low
     - The clamp of the charge at 0 would hide a give-back taken before the
       charge of its grant, and the range of the charge was not stated.
     - The internal channels state the order and the range 0 to ``NUM_TAGS``.
       An assertion fails on any change that would take a charge below 0.
     - cpl_traffic, cpl_park_cap
   * - P9
     - Low
     - The charge and room that a CQ deletion leaves were not stated.
     - A deletion leaves the charge as it stands, and the next creation sets it
       to 0.
     - cpl_park_cap (CQ deleted and created again)
   * - P10
     - Low
     - Every charge port read, summed and wrote the charge and the room in one
       cycle, in a unit with 29 ps to spare.
     - The give-back and the pipeline's decrements are registered once. Only
       the charge of a grant is written in the cycle it is taken.
     - ``make pnr``, hn_cpl_engine row (README and ``doc/timing.rst``)
   * - P11
     - Low
     - The walk that applies a new cap yields to every other operation, so
       under steady traffic a raised cap has no bound on when it reaches a CQ.
     - Fixed with W14. The walk's operation yields for at most 8 cycles and
       then takes the pipeline, so the room of the last CQ is written within
       9 x ``NUM_VQ`` + 2 counted cycles of the start of the walk (section
       6.3).
     - cpl_walk_bound, cpl_walk_bound_large (caps lowered and raised under a
       completion offered in every cycle, each walk within 9 x ``NUM_VQ``
       cycles and the rooms then following the new cap), and ``a_walk_bound``
   * - P12
     - Low
     - The rule for the cap in force was repeated in four places, and findings
       L2 and C2 still described the parked count.
     - The rule is given once, in section 6.3, and L2 and C2 describe the
       charge.
     - None. Text only.
   * - W1
     - High
     - The compare of a woken CQ with the held SQs was timed from the take of
       the wake, not from the write of the held bit. A hold decided on a room
       of 0 and written a cycle later than the room read is missed, and the SQ
       stays held with room above 0 and no wake to come. A wake bit set and
       taken in one cycle had no rule.
     - A hold is recorded at the end of the cycle that reads the room of 0, the
       compare is made in the cycle after the take, and a bit set in the cycle
       of its load stays set (internal channels, section 3).
     - sqa_wake (a hold in the cycle of the wake), top_wake_latency
   * - W2
     - High
     - The held SQs were matched once and put back later, one at a time. A slot
       deleted, created again on another CQ or cleared with its function in
       between is still matched, so a dead slot whose deletion has ended is
       linked, or an SQ held on another CQ is put back.
     - A slot is put back only if it is valid, live and held aside with the
       woken CQ in the cycle it is put back (sections 6.3 and 13).
     - sqa_wake (a held SQ deleted before and while it is put back, a function
       clear during a wake), top_wake_sq_delete, top_wake_flr
   * - W3
     - Medium
     - A CQ creation or deletion cleared a wake bit while its slot was offered,
       against the stable payload of section 1 of the internal channels. The
       creation's own room write and the falling charge of a deleted CQ also
       set wake bits.
     - The offered slot waits in an output register until taken and is served
       even if stale. Only a valid CQ is woken, and not by its creation.
       Creation, deletion and a function clear take back bits not yet offered
       (section 6.3, section 11.3 step 5).
     - sqa_wake, top_wake_cq_recreate
   * - W4
     - Medium
     - One put-back a cycle cannot be met, because list stage one takes context
       events and pops first and a pop of an empty list waits behind a return.
     - A put-back enters stage one like a return and takes at most 3 cycles,
       plus one for each context event (section 6.3).
     - sqa_park_cap (put-backs of each wake timed), top_wake_latency_busy
   * - W5
     - Medium
     - The 16-cycle figure had no defined start or end, "no other wake in
       progress" did not cover bits waiting their turn, and no bound was left
       for a wake under load, so a check for a starved SQ could not fail.
     - The figure runs from the first cycle with room above 0 to the first
       cycle with the SQ listed, under stated conditions and including the
       start of a stopped clock. Bits are offered in slot order from the last
       one taken, and a set bit is taken within 6 x ``NUM_VQ`` cycles plus one
       for each context event.
     - ``a_wake_bound`` in ``hn_cpl_engine`` (each set wake bit is loaded into
       the offer, or dropped with its CQ, within 6 x ``NUM_VQ`` cycles not
       counting context events) in every simulation that includes the
       completion engine. The 16-cycle figure has no assertion and is timed by
       sqa_park_cap (each wake that meets no other wake within 16 cycles) and
       top_wake_latency (head doorbell to SQE read within 63 cycles).
   * - W6
     - Medium
     - A wake puts back every held SQ while the room is above 0, and the room
       falls only at a grant. With a room of 1 and n SQs held, n - 1 of them
       are held again, each a turn of their function without a grant.
     - Not fixed in the design. Putting back no more SQs than the room would
       leave the rest held with room above 0 and no wake to come. Section 7.2
       states the cost.
     - sqa_wake_cost (24 wakes, each with a room of one and four SQs held,
       put back all four, grant one and hold the other three again without a
       grant. The granted SQ is held once at its next turn, so each wake costs
       exactly four turns of the function.)
   * - W7
     - Medium
     - The turn bit was set by the first SQ that a wake put back, not by the SQ
       that took the room. Across classes, or when the first one is passed by,
       another SQ takes the room every time.
     - The turn bit is set at every grant of the SQ, and the claim of taking
       the room in turn is made for SQs of one class (section 7.2).
     - sqa_park_cap (turns window, grants of any two SQs within 2),
       top_wake_turns, top_wake_turns_six
   * - W8
     - Medium
     - Nothing kept the completion engine awake with a wake bit set, or the
       arbiter awake while it served a wake.
     - Neither unit is idle in those states, and the top wakes both from the
       unqualified valid (internal channels, section 3).
     - top_idle_gating, top_wake_latency
   * - W9
     - Medium
     - A grant still held by the arbiter at a CQ creation kept ``charged``. If
       the fetch unit takes it only after four creations of its CQ slot, its
       generation matches again and its give-back lowers the new CQ's charge by
       up to 8. Grants and give-backs that change hands in the cycle of the
       creation had no rule.
     - The creation clears ``charged`` of a grant the arbiter holds and of one
       the fetch unit takes in that cycle. A give-back taken in or before that
       cycle is applied, if at all, before the charge is set to 0 (section
       6.3).
     - sqa_wake (a held grant across a CQ creation), sqf_charged,
       top_wake_stale_giveback, top_wake_stale_giveback_twelve
   * - W10
     - Low
     - ``charged`` falls while ``rsv_rel`` is offered, against section 1 of the
       internal channels.
     - Stated as the one field that may change, only downward, and ignored by
       the tracker.
     - sqf_charged
   * - W11
     - Low
     - Section 6.3 still allowed more parked CQEs than the charge after a late
       give-back, a case the ``charged`` bit removes.
     - Section 6.3 allows no parked CQE beyond the charge, and the generation
       is kept as a second check.
     - top_wake_stale_giveback_twelve
   * - W12
     - Low
     - The room falling to 0 during a wake had no rule in the interface
       specification. A wake that waited for room would hold up every other CQ.
     - The wake ends, and the SQs it did not reach stay held with their turn
       bits for the next wake (section 6.3).
     - sqa_wake (a wake whose room is 0 when it is served)
   * - W13
     - Medium
     - Section 13 still said that no SQ stays held once its CQ is not capped,
       and section 6.3 that the admin SQ is granted again once a parked CQE is
       written.
     - Both speak of the wake and its latency.
     - None. Text only.
   * - W14
     - Medium
     - The cap walk gave an operation only to CQs with parked CQEs, against the
       completion engine page, and its bound had no start or end when another
       walk or a fence walk runs.
     - Every valid CQ of the function takes one operation, walks run one at a
       time, and the room of the last CQ is written within 9 x ``NUM_VQ`` + 2
       counted cycles of the start (section 6.3).
     - cpl_walk_bound, cpl_walk_bound_large (assertion a_walk_bound),
       top_wake_walk
   * - W15
     - Low
     - Section 11.3 did not list the wake bits among the state that a function
       clear takes back.
     - Step 5 of section 11.3 lists them.
     - top_wake_flr
   * - W16
     - High
     - Outside the amended text. A grant still held by the arbiter at a
       deletion of its SQ is taken later by the fetch unit without the stale
       mark, because the mark reaches only reads the fetch unit already holds.
       The deletion does not wait for it, so a read of the deleted SQ is issued
       after the deletion ends, possibly into the memory of an SQ created again
       in the slot.
     - A context event that names the grant's SQ slot or function sets
       ``stale`` of a grant the arbiter holds or the fetch unit takes in that
       cycle (internal channels, section 3).
     - sqa_wake (stale bit in the load cycle and while held), sqf_charged (a
       grant taken in the cycle of its SQ deletion), top_wake_grant_delete
   * - W17
     - Low
     - The compare of a woken CQ matches the CQ slot of all 514 SQ slots and
       reduces the matches with the held and turn bits in one cycle. The CQ
       slots come from ``sq_cq``, flops of the completion engine, so the
       compare starts after the wire between the units, in an arbiter that
       meets 2,600 ps with 12 ps to spare.
     - None in the text. The arbiter may keep its own copy of the CQ slot of
       each SQ slot from ``QEVT_CREATE_SQ``, which carries it. To be decided
       with the synthesis of the arbiter.
     - ``make synth`` on the whole design (README and ``doc/timing.rst``)
   * - L6
     - Medium
     - The host holds one SQE read of VF 1 (a translation miss, a slow root
       port). VF 1's SQ keeps being granted, each later read lands and waits
       behind the held one in grant order, and within a few grants VF 1 holds
       all 16 fetch slots, so no function is fetched until the read returns.
       The data mover's drain took read slots in AR order, so one held data
       read of VF 1 likewise stopped host-to-device data of every function once
       the 32 read slots filled.
     - ``FW_SLOT_LIMIT`` bounds the fetch slots of one function (FETCH_FUNC,
       reset 8) and of one SQ (FETCH_SQ, reset 4), applied by the arbiter
       before a grant, and the data read slots of one function (READ_FUNC,
       reset 24). The data mover drains any read slot whose rows have landed
       and retires chunks in any order (sections 5.3, 6.2 and 9.13). Findings
       F1 to F5, D1 to D5 and Q1 to Q4 review the limits and the drain.
     - top_iso_fetch, top_iso_data and their _small and _busy rows, sqf_limits,
       sqa_limit, dm_hold, dm_limit
   * - L7
     - Medium
     - The completion engine's 4-bit SQ epoch guarded parked CQEs against a
       deleted and re-created SQ slot, but that no CQE stays parked while its
       slot is deleted and created 16 times was argued, not shown.
     - The rotation of an SQ deletion frees every parked CQE of the SQ. A
       bounded proof at small sizes shows that once the rotation ends no CQE
       parked before the deletion stays on the list of a valid CQ of an
       unfenced function, and that no such CQE is written (``doc/formal.rst``).
       The same properties run as SVA in every simulation.
     - ``make formal`` (cpl:epoch_bmc to depth 17, cpl:epoch_cover),
       a_no_stale_parked and a_no_stale_post in every test, cpl_delete_cycle
       (20 deletions of one slot)
   * - L8
     - High
     - At a read limit of 1, a PRP read chunk split over two pages needed two
       read slot credits before its status was known, so it never went
       ahead, and every later chunk of its tag waited behind it. Raising the
       limit again woke nothing.
     - At a read limit of 1 a split read chunk passes its first segment,
       parks, and passes its second segment when a credit returns (PRP
       engine page, section 6). A chunk parked on a credit always has a
       credit due, which ``a_credit_wait_due`` checks.
     - top_mix_small (the limit set to 1 in traffic), prp_credit_one
   * - L9
     - High
     - Firmware stops popping a full mailbox while the primary and two VFs
       have admin commands waiting. The next admin SQE waits in the
       tracker's landing register for room in the mailbox queue, and every
       later SQE of every function waits behind it, so no I/O command is
       dispatched until firmware pops. A ``be_cmd_ready_i`` stall holds the
       admin commands of every function behind an I/O SQE in the same way,
       an Abort of a stuck command included.
     - The fetch unit counts the free places of each dispatch queue and
       hands off only reads whose destination has a place, and parks a read
       that runs out of places part way. Admin reads hold at most 8 and I/O
       reads at most 15 of the 16 fetch slots, and the arbiter stops only
       the grants of a destination without slot room (section 9.4, fetch
       unit page, section 6).
     - trk_independent_full, sqf_dest, sqa_dest_room, ``a_be_place``,
       ``a_mb_place``, ``a_admin_slots_max``, ``a_io_slots_max``,
       ``a_credit_taken``
   * - L10
     - High
     - VFs 1 to 8 stream 4 KiB writes at depth 16 with a host latency of 384
       cycles, and the back end posts 512-byte chunks as the room bits
       allow. The 32 read slots are full, and a chunk short of them parked
       until any credit. The credit woke every such chunk, their replays
       met new chunks in stage 3 and the lowest park slot replayed first,
       so the chunks of one VF lost every credit. That VF held its 8 places
       and completed no command for 40,000 cycles, and in the data
       isolation set-up a VF issued no data read for 8,000 cycles.
     - Chunks short of the read slots of all functions wait in the order in
       which they parked. Only the head is replayed, and every other chunk
       counts the head's need of slots as taken, so the head passes after
       two credits (PRP engine page, section 6, ``a_order_bound``). A chunk
       at its own function's limit waits in the order of its function (L18).
     - top_wait_slots, top_wait_slots_small, top_iso_data_wait,
       top_iso_data_wait_s905, top_iso_data_wait_small, prp_credit_order,
       prp_sgl_credit_order
   * - L11
     - Medium
     - A fenced firmware chunk of a function whose read count stood above a
       lowered read limit needed no read slot, but counted as short of its
       function's credits and parked. The function reset reclaimed its
       admin tag and wrote the tag's context while the chunk was still
       parked.
     - A chunk without a read segment is never short of credits.
     - top_mix_small_busy
   * - L12
     - Medium
     - A VF is enabled and ready. ``RSC_OFFLINE`` resets it and keeps CC.EN
       at 1, and ``RSC_ONLINE`` follows. The host then clears CC.EN. The
       controller state started a reset on EN 1 to 0 only in
       ``FS_ACTIVE``, and the offline had ended in ``FS_IDLE``, so the write
       only cleared the enable, with no ``EVT_CC_DISABLE`` and no
       ``EVT_RESET_DONE``. A creation still waiting was cancelled in the same
       silent way.
     - Every CC write that clears CC.EN while it is 1 starts a controller
       reset outside a reset, whatever the function's state (section 11.2,
       controller state page, section 2).
     - top_cc_clear_after_offline
   * - L13
     - High
     - VF 1 has a data read held by the host and the host clears its CC.EN.
       100 cycles later the host writes CC.EN = 1. The controller state
       kept ``cc_evt`` not ready while VF 1 was fenced, the write engine
       waited in ``WR_CC_EVT``, and AR waited for the write path, so no B
       response, doorbell or BAR read of any function was served until the
       read returned (3,000 cycles in the test). The same held for a change
       of SHN, and for an enable while another function's creation waited.
     - Every CC event is taken at once. A change for a busy function, or an
       enable that meets a full creation register, is deferred and replayed
       from the register row when the function is free, so the last write
       wins and an enable takes the admin queue registers as they are then.
       The register reset of an FLR discards it (sections 3.2 and 11.3).
     - top_cc_write_in_reset (enable, last write, shutdown and FLR during a
       reset, another VF's command and BAR read during it)
   * - L14
     - High
     - ``m_axi_rready_o`` and ``m_axi_bready_o`` were 1 from the first cycle
       of block reset and through initialization, and section 11.1 said
       nothing of host transactions outstanding at a block reset. A response
       of a read issued before the reset could be routed to a request issued
       after it.
     - Both readies are low in reset and in the first cycle after it, and
       section 11.1 requires the PCIe controller's AXI ports to be reset with
       the block in both directions. Assertions in the mux check the readies
       in reset.
     - top_master_ready_reset, ``make formal`` (mux:route_prove,
       p_ready_reset), ``a_resp_ready_in_reset`` and
       ``a_resp_ready_after_reset`` in every test
   * - L15
     - High
     - The primary completes 40 I/O commands and idles. Firmware starts a
       transfer for tag 0 with generation 1, the generation the freed admin
       tag carries next, and the PRP engine runs it, reading the host at
       address 0 or buffer handle 9. I/O rows are never invalidated, and
       after a block reset a tag with the generation of the command it held
       before ran with that command's PRPs, because the engine compared only
       the generation of the context row.
     - The tracker keeps a live bit per tag in flops, set when the landing
       context is taken, cleared at every free, firmware completion and
       reclaim, and in block reset. The PRP engine refuses a firmware
       transfer whose tag is not live or whose generation differs (sections
       9.5 and 11.6).
     - top_fw_xfer_free_tag, top_fw_xfer_free_tag_small,
       top_fw_xfer_free_tag_rand
   * - F1
     - Medium
     - An admin or urgent SQ at its FETCH_SQ limit was rotated to the tail of
       its own list, where it was the only entry. The class stage took that
       list first at every turn of its function, so the function's I/O SQs got
       no grant while the read was held.
     - An SQ at its limit is held aside, off its list, and put back when one of
       its fetch slots is freed, so the class stage goes on to the other lists
       (section 7.2).
     - sqa_limit, sqa_limit_s2
   * - F2
     - Low
     - Pops stopped by the SQ limit could come back to back at every round, so
       the stated grant every 4 cycles did not hold.
     - With the hold of F1 a limit costs one pop per hold. Section 7.2 states
       that a pop ending without a grant adds 2 cycles.
     - sqa_limit
   * - F3
     - Low
     - A stopped pop took 8 SQEs of credit while the grant it replaced took its
       own count, so a function's other SQ was slowed 8 to 16 times.
     - A limit hold takes no credit, as a parking-cap hold does (section 7.2).
     - sqa_limit (a burst-0 function with one SQ held and one free)
   * - F4
     - Low
     - The pages gave different cycles for the release of an errored read's
       slot, and claimed a release in one or two cycles that an occupied output
       register can delay.
     - The release rule is given once, in the fetch unit page, and no page
       claims a release in one or two cycles.
     - sqf_limits, sqf_limits_s2 (fetch room and slot SQ checked every cycle
       against a model of the release)
   * - F5
     - Low
     - Section 7.1 and the arbiter page gave different credit to a function at
       its fetch limit across a refill.
     - Both say that such a function keeps its deficit and takes part in
       refills up to two quanta.
     - sqa_limit_credit (at every refill during a held read, the credit of a
       function at its fetch limit rises by one quantum up to two and ends at
       two, and the credit of a function whose only SQ is held aside at its SQ
       limit stays at one quantum), sqa_limit (other functions are granted)
   * - D1
     - High
     - The data mover takes one segment stream for every function. With the
       read limit at L, L held reads of one function and four more of its
       segments fill the wait list, and the next segment of any function waits
       in the input register, so the data of every function stops.
     - Fixed by the read slot credits of the PRP engine (section 6.2, N2): a
       read segment is passed only when a slot is free for it within its
       function's limit, and the room bits hold the function's further
       requests at the port.
     - dm_limit (limits 24, 16, 5 and 1), prp_credit_bounds, top_iso_data,
       top_sgl_iso_data
   * - D2
     - Low
     - The status of a command whose chunks end with different errors was said
       to come from the chunk that finished first, but retirement is round
       robin by table entry.
     - Section 6.3 gives the status of the chunk whose Transfer done is given
       first, which is loaded in the same cycle as its ``chunk_done``.
     - dm_traffic, dm_traffic_large, dm_perf, dm_errors, dm_hold,
       dm_hold_large and dm_limit, each of which checks that the k-th
       ``chunk_done`` names the tag of the k-th Transfer done
   * - D3
     - Low
     - Two statements of section 6.2 failed in cases of the data mover page:
       segments of the same function in the wait list, and a lowered limit.
     - Both are reworded for chunks of other functions and for slots taken
       under the limit in force.
     - dm_limit (limit lowered in traffic)
   * - D4
     - Medium
     - A held PRP list read let chunks of its tag fill the PRP engine's five
       park slots, after which no chunk request of any function entered the
       engine.
     - The park slots and list reads of the PRP engine, findings Q1 to Q4.
     - prp_held, prp_held_busy, prp_stress, prp_stress_tight (Q1 to Q4)
   * - D5
     - Low
     - Section 14 had no target for data read isolation.
     - Section 14 has a data read isolation target.
     - top_iso_data
   * - Q1
     - High
     - The park slots of the PRP engine are shared by every function. A back
       end that sends many chunks of one tag, or many commands of one function,
       behind a held list read fills them, and since transfer requests are
       taken in order, the requests of every function stop.
     - Fixed by the room bits of the back-end port (section 8.5, N1 to N9):
       a function holds at most 8 of the 20 places, within the engine's 24
       park slots.
     - prp_held, prp_held_busy, top_sgl_iso_list, top_sgl_iso_desc
   * - Q2
     - High
     - A chunk that found no list line retried in S0 every few cycles ahead of
       the back end, so with every line pinned by held reads the next request
       at the head of the ordered channel never entered, and every function
       stopped.
     - A parked chunk is offered again only after an event that can help it (a
       line landed, dropped or freed, a demand mark cleared, a read of its own
       function ended), and a back-end request gets a turn in S0 after a replay
       taken while it waited (PRP engine page, section 8).
     - prp_held, prp_stress, prp_stress_tight, and ``a_kick_waits`` (no
       waiting chunk is replayed before its event)
   * - Q3
     - High
     - Chunks that waited for a second list line kept their landed first line,
       so chunks of several tags could each hold one line and wait for another.
       With eight such tags the engine deadlocked with no held read at all.
     - Chunks that meet line exhaustion keep the order in which they met it,
       and only the first keeps its lines, while no other chunk allocates a
       line. The first chunk, holding at most two lines, is always emitted (PRP
       engine page, sections 3 and 6).
     - prp_stress, prp_stress_tight, and ``a_park_progress`` (a parked chunk
       is offered whenever no line is pending and the pipeline is empty)
   * - Q4
     - Medium
     - A chunk parked at its function's bound of two outstanding list reads
       waited for every pending read of the function, so it waited the whole
       hold while later commands of the function passed it, against section
       6.2.
     - Such a chunk is offered again when any read of its function ends, and
       section 6.2 says that newer chunks of the function may be served first.
     - prp_held
   * - G1
     - High
     - A 4 KiB read with SGL1 a Last Segment descriptor. Chunk 0 parks on its
       descriptor read and chunk 1 of the same tag arrives at once. Checked
       against a walk offset still at 0 it walks from offset 0 and writes
       bytes 512 to 1023 over bytes 0 to 511. Parked behind chunk 0 instead,
       the chunks of VF 1 fill the park slots while its descriptor read is
       held, and the ordered request channel stops every function.
     - A chunk starts its walk only after every earlier chunk of its tag has
       ended its walk, with the state forwarded or read back, and later
       chunks wait in the park slots. The room bits (section 8.5) keep one
       function from filling the shared places.
     - prp_sgl_walk (back-to-back chunks of one tag), top_sgl_g1,
       top_sgl_iso_desc, top_sgl_iso_list, top_sgl_iso_data
   * - G2
     - High
     - SGL1 a data block at 0x1_2345_6F00. Chunk 0 lies in one data block,
       becomes one segment, and its 512-byte burst crosses 4 KiB.
     - The walk ends a segment at every 4 KiB host boundary as well as at
       every descriptor end.
     - top_sgl_g2 (both directions; the host model fails a burst that crosses
       4 KiB)
   * - G3
     - High
     - A write whose data blocks are 8 bytes at offset 28 mod 32 needs far
       more than 17 reorder rows for one chunk.
     - A read slot holds one segment with its own rows and shift, and the
       segments of a chunk meet in the buffer with byte strobes (data mover
       page, sections 1 and 3).
     - dm_sgl_blocks, top_sgl_g3
   * - G4
     - High
     - A segment at an address 56 mod 64 put descriptor 0 across two lines.
       Two tags of one function each held half a descriptor in a landed line
       and used both list reads, and the function deadlocked. A line whose
       transfer ended inside it, or whose tag failed or was reset, was never
       freed, and a late read-ahead could land for a reused tag.
     - A line starts at the next descriptor's own address and holds up to
       four whole descriptors, read as two bursts where it crosses 4 KiB.
       Lines are evictable once no parked chunk waits on them, read ahead
       only when the transfer needs bytes past the line, and dropped when
       they land after their tag ended (PRP engine page).
     - prp_sgl_offsets (every qword offset mod 64), prp_sgl_exhaust,
       prp_sgl_reuse, top_sgl_g4, top_sgl_g4_reset
   * - G5
     - High
     - Eight 1,000-byte blocks. Chunk 7 sends 416 bytes from descriptor 3,
       then parks on the next line, which returns SLVERR. The chunk never
       sends its last segment, so it never completes, the tag is never freed
       and a later FLR waits for ever. The same for a fence while it is
       parked.
     - A chunk that fails or is fenced after sending segments sends a closing
       segment with its last flag, the status and no DMA, and the data mover
       ends the chunk after its earlier segments. Section 6.5 says that
       leading bytes may have moved.
     - dm_sgl_closing, top_sgl_g5
   * - N1
     - High
     - The read slot credit returned at the wait-list exit only. A read
       segment passed without a skip and dropped at the data mover's input
       (tag error or fence) never returned its credit, so after two such
       drops every later read segment of the function waited in the PRP
       engine and its writes hung until block reset.
     - A credit returns wherever a passed read segment ends, in a read slot
       or dropped without one, exactly once (internal channels, section 5),
       and the counts are asserted 0 when a function reset ends.
     - dm_sgl_closing (drops at the input and in the wait list), prp_sgl_reuse
       (every credit back before the fence falls), top_sgl_slverr
   * - N2
     - High
     - With READ_FUNC = 0 and VF 1's 32 reads held, VF 2 and VF 3 filled the
       wait list and VF 4's read segment stopped in the input register. The
       stall reached the port, so VF 5's request waited for the host although
       its room bit was high.
     - The PRP engine passes a read segment only while its function's passed
       segments are below the read limit and all passed segments below the
       32 slots, so every passed segment finds a slot. Section 8.5 states the
       guarantee for read limits of 1 to 31.
     - prp_credit_bounds, prp_credit_one, top_sgl_iso_data, top_room_bits
   * - N3
     - Medium
     - With every chunk posted before its descriptor line lands holding a
       place for about 400 cycles, 12 places gave about 19.2 bytes a cycle on
       the SGL bandwidth set-up, below 20.
     - 20 places of 24 park slots.
     - top_sgl_perf_bw
   * - N4
     - Medium
     - VF 1 holding 8 of 12 places left 4 for VFs 2 to 8, which kept 0.38 of
       their rate with 512-byte SGL commands behind held descriptor reads.
     - 8 of 20 places, which leaves the others 12.
     - top_sgl_iso_desc
   * - N5
     - Medium
     - With data reads held past the read limit, small SGL data blocks share
       the 8 slots left, so 256-byte blocks give VFs 2 to 8 about 0.29 of
       their rate.
     - None in this change. The isolation target is stated for 4 KiB data
       blocks (section 14), and the README lists the bound for small blocks.
     - top_sgl_iso_data
   * - N6
     - Medium
     - Section 6.2 said that two held list reads delay only chunks that use
       lists, but two held functions could take every place.
     - Section 6.2 states that two held functions hold at most 16 of the 20
       places and what the others keep.
     - None beyond the text
   * - N7
     - Medium
     - The room bit as first written could not be built, because a request
       carries no function and the tracker learns it some cycles after the
       transfer.
     - Section 8.5 gives the bit as a safety rule, with requests not yet
       attributed counted against every function, and a liveness bound.
     - trk_room, trk_room_large, top_room_bits
   * - N8
     - Low
     - The end of a place was given at the data mover in one document and at
       the segment queue in the other.
     - Both end the place when the chunk's last segment leaves the segment
       queue for the data mover.
     - None beyond the text
   * - N9
     - Low
     - The SGL targets were not in section 14.
     - Section 14 lists them with their workloads.
     - top_sgl_perf_bw, top_sgl_perf_rate, top_sgl_iso_desc,
       top_sgl_iso_list, top_sgl_iso_data
   * - V2
     - Medium
     - A back-end transfer request for a tag that the back end does not hold
       was counted for the function of the tag's last command and freed by
       the PRP engine for the function of the tag's last context. After a
       command that completed at once, one place of 20 was lost for good
       with each such request, and a function's count could wrap. A request
       made while its tag's command still waited for dispatch, or after the
       tag's completion was taken, could also be decided after the dispatch
       event or ahead of the completion and counted as a chunk, and a stray
       chunk's done could retire a counted chunk of the tag.
     - The input buffer marks every request made outside the span in which
       the back end holds its tag, and the decide stage refuses it. A
       refused request keeps its place against every function until the PRP
       engine ends it, carries ``stray`` to the PRP engine, which gives its
       segments ``CHUNK_STRAY`` with no read, write-back or DMA, and its done
       is retired by that status. It posts ``EVT_STRAY_CPL`` with info bit
       15, dropped when the event FIFO is full, so the port never waits for
       firmware (sections 8.5, 9.10 and 12).
     - trk_stray_traffic, trk_stray_traffic_large, trk_stray_window,
       trk_stray_room, trk_stray_evt_full, trk_stray_chunk
   * - V3
     - Medium
     - Allocation, dispatch and sweep events went ahead of the round robin in
       every cycle they were offered. Under a steady SQE stream with a
       sweep running, an ``evt_ack`` waited until it reached the quarantine
       count 10 cycles after its handshake, and a room bit's rise had no
       bound under load.
     - After allocation and a sweep turn, the back-end dispatch event, the
       mailbox dispatch event and the round robin take turns, chosen from
       registers. Every source has a wait bound, asserted per source (command
       tracker page, section 2.3), and section 8.5 states the rise of a room
       bit under any load.
     - trk_quarantine_s222, trk_pipe, trk_pipe_large and its seeds
   * - V4
     - Low
     - ``trk_room_large`` failed under Verilator alone. The room phase
       granted three commands and waited for all three, but a grant of the
       testbench lands fewer SQEs than it reserved one time in ten, and which
       grant does so depends on the simulator's random stream.
     - Testbench only. The room phase lands every grant. The RTL is
       unchanged.
     - trk_room_large under both simulators, trk_room
   * - L16
     - High
     - A read or write of 12 KiB with PRP1 page aligned and PRP2 at L +
       FF8h, whose qword names list page M with both data entries, completed
       with PRP Offset Invalid and moved nothing past PRP1's page. The list
       pointer on slot 511 gave a line of no data entries and its chain, and
       such a line was taken as a list error instead of being followed.
     - A pointer on the last slot of a page with more than one entry left
       names a link line, which is read and followed at once. As the current
       line the walk moves to its chain target, and as the next line its
       chain pointer replaces the current line's next address
       (``doc/uarch/prp_engine.rst``, section 3). Only PRP2 can name a link
       line, because a chain pointer with any page offset fails (L17).
     - prp_list_chain, prp_list_chain_split, ``a_link_free_full``
   * - V1
     - High
     - Seven functions kept the eight descriptor lines busy with
       back-to-back SGL chunks of 32-byte blocks, and a chunk of an eighth
       function met descriptor line exhaustion. It was woken at every line
       event and passed over, because a line freed by a walk was taken by
       that walk's read ahead in the next cycle: 141 tries and 6,816 cycles
       before its first line, with no bound under steady traffic.
     - Both kinds of line keep an exhaustion order
       (``hn_prp_engine_order``). Only its first waiter allocates, no line
       is read ahead while it waits, and a chunk at exhaustion is parked
       there at most 18 times before it takes a line
       (``doc/uarch/prp_engine.rst``, sections 3 and 5).
     - prp_desc_wait (2 tries, first line 1,843 cycles after the request),
       ``a_head_tries``
   * - V5
     - Low
     - A mutant row had fallen in the room unit's simulation-only checker,
       so it tested the checker, and the draw that made it put no row in the
       SGL walk, segment or descriptor line files.
     - The draw script reads only lines that synthesis reads, takes a file
       filter, and gives the command of every draw. Eight rows (M054 to
       M061) were drawn over the walk, SGL, segment and descriptor files and
       committed before any run. Six are killed, M060 by a new row in which
       VF 1's reads keep their rate while its data reads hold its read
       slots. M055 and M056 drop resets of walk registers that every chunk
       loads before use and survive every row. M055 is proved equivalent to
       the design. M056 is proved equivalent inside the engine except for
       two reads of its outputs taken from the RTL, and is waived, the
       second of the table's two waivers with M030.
     - top_sgl_g4_reset, top_sgl_type, prp_sgl_walk, prp_sgl_exhaust,
       top_sgl_iso_mixed, ``make formal`` (sgl_equiv)
   * - V6
     - Low
     - The design cover point ``c_park_full`` (all 24 park slots in use) was
       hit by no row.
     - None needed, because the point is unreachable in the block. The room
       bits keep back-end chunks at 20 and firmware holds one slot at most,
       so at most 21 slots are in use (``doc/coverage.rst``, section 5).
     - None beyond the text
   * - W1
     - Medium
     - The back end holds ``be_cmd_ready_i`` low with a command of function B
       in its output register and another at the head of the I/O dispatch
       queue, and two commands of function A behind it. An FLR of A fences
       A, but only a fenced command at the head of the queue is dropped, so
       A keeps its tags and its reset waits until the back end takes B's
       command. The mailbox queue behaves alike behind a full mailbox.
     - None in the RTL. Interface section 11.3 (step 4) and the fetch unit
       page state the wait. A back end that takes no command for as long as
       a reset lasts holds that reset.
     - None
   * - W2
     - Low
     - Interface section 11.6 made an admin command live from its delivery
       on the mailbox, but the live bit is set when the PRP engine takes the
       context at the landing, so a firmware transfer with the right
       generation could run while the command still waits for the mailbox.
     - The text follows the design: a command is live from the take of its
       context. Firmware learns a generation only from the mailbox.
     - top_fw_xfer_free_tag, top_fw_xfer_refused
   * - W3
     - Medium
     - Function B's Function Mask falls with vector 0 pending, while the
       host reads another function's MSI-X entries back to back, function C
       raises a direct event every cycle, and the message port takes one
       message every 10 cycles in step with the host reads. The room that
       each pop frees is taken by C's event before the scan's send cycle,
       and the scan step gives way to the next host read each time, so B's
       message is never sent while the three streams last, and every later
       scan waits behind it. Traced through the RTL, not run.
     - A scan step gives way for lack of message room once for each vector
       (``scan_waited_q``). On its next turn it waits for room in the send
       state, where no direct event is taken, and interface section 4 adds
       that wait to the wait of an access behind it.
     - None that holds the streams in step. The cover
       ``c_scan_second_wait`` and ``a_scan_waited_same`` run in every
       simulation, and top_flr_scan_pf, top_flr_scan_pf_small pass.
   * - L17
     - High
     - An I/O read or write of 3 to 7 pages with PRP2 at L + FF8h, FF0h or
       FE0h and a chaining entry of M + 8h was not failed: the chunks after
       the chain moved data through the entries from M + 8h, one page off.
       With M + 100h or M + 800h the list was read at M plus the offset, and
       M + FF8h was followed as a link line. Only bits 2:0 of a chain
       pointer were checked, and bits 11:3 were taken as its first slot.
     - All of bits 11:0 of a chain pointer are checked as it lands, and a
       nonzero offset fails every entry after it with PRP Offset Invalid.
       A link line is then only the first line of a list, named by PRP2,
       so the fold of a link line met as the next line and its limit of
       three are removed.
     - prp_chain_offset, prp_chain_offset_split, top_prp_chain_offset,
       top_prp_chain_offset_b, top_prp_chain_offset_small,
       top_prp_chain_offset_small_b
   * - L18
     - High
     - One function with four SQs at depth 32 of 4 KiB writes, a 384-cycle
       host read latency and ``READ_FUNC`` of 8: a chunk short of its
       function's read slots was woken by any credit of the function and
       raced its newer chunks, so it was passed by up to 2,380 later chunks
       and stayed open up to 172,000 cycles. Only chunks short of the slots
       of all functions kept an order.
     - Each function keeps a list of its read slot waiters
       (``hn_prp_engine_func_order``). A chunk of a function whose list is
       not empty parks at its tail, and only the first waiter replays. A
       first waiter passes after at most two credits of its function per
       chunk ahead of it (``doc/uarch/prp_engine.rst``, interface section
       6.2), and functions never wait for each other's lists.
     - prp_func_order, prp_func_order_four, prp_func_order_reset,
       prp_func_order_one, prp_func_order_two, prp_order_stress,
       prp_order_total, prp_order_sgl, top_read_order_pf_r8,
       top_read_order_pf_r4, top_read_order_pf_reset, top_read_order_vf_r8,
       top_read_order_vf_r4, top_read_order_vf_reset, ``a_func_no_pass``,
       ``a_func_order_bound``
   * - L19
     - Medium
     - An FLR of the primary, then a host write to VF g's MSI-X BAR and 4
       cycles later VF h's SQ doorbell: the write was answered about 10,100
       cycles later and the doorbell after it, because the FLR sweep of the
       MSI-X table had strict priority and the waiting write held the one
       write path. During a VF's FLR the wait was up to about 630 cycles.
     - Host MSI-X requests take turns with the sweep, and in the MSI-X unit
       with the pending-bit clear of a function reset and the scan that
       follows MSI-X Enable or an unmask of Function Mask, each of which
       had held every BAR request for up to about 1,030 cycles. An access
       waits for at most the requests and walk steps stated in interface
       section 4. A host write to the table under reset is answered and
       dropped until the register row reset, so it cannot undo the sweep.
     - top_flr_msix_bar_pf, top_flr_msix_bar_pf_small, top_flr_msix_bar_vf,
       top_flr_msix_bar_vf_small, top_flr_turns_pf, top_flr_turns_vf,
       top_flr_turns_pf_small, top_flr_turns_vf_small, top_flr_clear_pf,
       top_flr_clear_vf, top_flr_clear_pf_small, top_flr_clear_vf_small,
       top_flr_scan_pf, top_flr_scan_pf_small, ``a_wr_sweeps_bound``,
       ``a_rd_sweeps_bound``, ``a_bar_walk_steps``
   * - L20
     - High
     - A back-end transfer request for a tag that holds no command, on an
       idle block, stopped the design on an assertion: the stray request ran
       through the walk with the tag's context row (never written, or the
       row of its last command), so its segment carried that row's function
       and SGL state to the room unit and the data mover.
     - A stray request reads no context row. Stage 1 gives it a blank row
       (function 0, no SGL, no walk state), and it passes as one segment
       marked ``CHUNK_STRAY`` that moves no data, writes no walk state and
       frees its place as a stray.
     - prp_stray, prp_stray_busy, prp_stray_rand, top_stray_idle,
       top_stray_idle_2, top_stray_idle_small, top_stray_idle_small_2,
       top_stray_mixed, top_stray_mixed_small, top_stray_idle_rand,
       top_stray_idle_rand_2, top_stray_idle_small_rand
   * - L21
     - Medium
     - ``RSC_SET_COUNT`` of 64 VIs for an offline VF while the host writes
       another VF's MSI-X Message Data: the write was answered after 131
       cycles instead of at most 54, and a doorbell behind it waited with
       it. With a primary FLR applying 500 new VIs the write waited 1,012
       cycles (260 on the small build). The MSI-X unit took every new slot
       ahead of a waiting BAR request, and the pool offered one every two
       cycles.
     - A new slot is one more internal step of the MSI-X unit and takes
       turns with BAR requests like the clear and the scan, so a request
       waits for at most one step (interface section 4).
     - top_vi_turns_write, top_vi_turns_write_small, top_vi_turns_flr,
       top_vi_turns_flr_small, top_vi_turns_read, top_vi_turns_read_small,
       msix_slot_turn, msix_random_slots, ``a_bar_walk_steps``,
       ``a_idle_progress``
   * - L22
     - Medium
     - A VI shrink of 64 slots of an offline VF held another VF's MSI-X
       write 65 cycles (bound 53), and a primary VI shrink of 392 slots at
       its FLR held one 399 cycles. A VQ move of 64 slots held a doorbell
       78 cycles from its write to its SQE read, against 17 without the
       move. A move took the map, and closed every lookup port, for one
       cycle a slot with a shrink or a VQ grow every cycle.
     - Move steps take turns with the lookups of the doorbell path and of
       queue creation, and wait while an MSI-X lookup waits, and a map
       query waits for it too (interface section 9.8,
       ``doc/uarch/resource_mgr.rst``).
     - top_move_vi_shrink, top_move_vi_shrink_small, top_move_vi_flr,
       top_move_vi_flr_small, top_move_doorbell, top_move_doorbell_small,
       top_move_query, top_move_query_small, ``a_prio_wait``,
       ``a_port_wait``, ``a_step_wait``, make formal (pool ``p_prio_wait``,
       ``p_port_wait``, ``p_step_wait``)
   * - K1
     - Medium
     - As planned, a move step closed the lookup ports in the cycle it took
       the map, and it took the map only while no port asked, so each
       port's ready depended on its own valid. The doorbell path would
       then run from the queue context's register through the resource
       manager and back to the register decode's write stage, across three
       units with two input-to-output hops.
     - No ready depends on its own port's valid. A non-priority port is
       closed while a step is owed its turn, and the priority port only by
       the round robin.
     - make synth, make pnr of hn_resource_mgr
   * - K2
     - Medium
     - As planned, the MSI-X unit's new-slot ready depended on the BAR
       request valid, a new path from the register decode through the MSI-X
       unit into the pool's grow logic.
     - The ready is built from flops (``bar_wait_q``, ``turn_owed_q``). A
       request that has just arrived can lose one slot take, which stays
       within the one step of section 4.
     - msix_slot_turn, make pnr of hn_msix
   * - K3
     - Medium
     - A query held in ``CMD_QUERY`` while the MSI-X lookup waits would have
       kept closing the MSI-X port, so neither went on.
     - The pool takes the query only on ``query_ready_o`` (``query_take``),
       and only that take closes a port or loads the query registers.
     - top_move_query, top_move_query_small, ``a_query_wait``, make formal
       (pool)
   * - K4
     - Medium
     - Changing only the slot ready, while the choice in ``CT_IDLE`` still
       read the raw slot valid, would let neither the slot nor a BAR
       request go, or repeat the init of one slot.
     - The slot take replaces the slot valid in every term of the choice.
       ``a_idle_progress`` checks that a waiting request or slot always
       gets a ready or a walk step.
     - msix_slot_turn, msix_random_slots
   * - K5
     - Medium
     - The primary FLR does not wait for the apply of a pending allocation:
       the controller state manager pulses the apply and goes on, and the
       resource manager takes it only when idle. With an ``RSC_OFFLINE`` of
       a VF waiting for that VF's reset, the primary's table sweep and
       pending-bit clear run over the old allocation and its moves follow
       later. Found by reading, not run.
     - None in this change. It is a README known issue.
     - None
   * - K6
     - Low
     - Slot takes first among the internal steps would hold a clear or a
       scan for a whole allocation while BAR requests take every other
       turn.
     - After a slot take the next internal turn goes to a waiting walk.
       ``a_walk_slot_turns`` checks at most one slot between walk steps.
     - msix_slot_turn, msix_random_slots
   * - K7
     - Low
     - The lookup and port progress checks (``NUM_VI`` and ``FLEX`` cycles)
       were far looser than the new bounds, and the pool proof had no
       query handshake or lookup gap.
     - The waits are checked at 1 cycle for an MSI-X lookup
       (``a_lookup_progress``, ``a_prio_wait``), 1 for a VQ lookup and 2 for
       a queue-creation lookup (``a_port_wait``), and proved in the pool's
       formal runs with ``a_lookup_gap`` assumed there and asserted in the
       MSI-X unit.
     - make formal (pool), every simulation
   * - K8
     - Low
     - The unit pages, the internal channel page and the README would have
       described the old priorities.
     - Updated with the change.
     - None
   * - K9
     - Low
     - Section 9.8 spoke of every move, not VI moves, and left out the turn
       of a queue-creation lookup behind an MSI-X lookup and the query
       cycle. Section 13 made a new entry valid from the cycle its VI is
       assigned.
     - Both sections corrected before the RTL.
     - None

3. Cases without a finding
==========================

The cases below are part of the reviews and have no finding.

- A slot parked for a dispatch place is dropped without one at a function
  reset or SQ deletion, a place given back in the cycle it is taken nets
  out, neither unit gates its clock while a place is out, and with both
  destinations stopped the admin and I/O reads stay at 6 and 13 slots.
- A stray request for a tag in the dispatch queue, at the command
  handshake, at the completion handshake or behind a parked chunk of its
  tag is refused or counted exactly once, and its ``CHUNK_STRAY`` status
  wins over a fence.
- A deferred CC write replayed beside a new CC write, a creation of another
  function, an FLR or an ``RSC_OFFLINE`` ends as the same writes in order
  would, with the last write winning.
- A firmware transfer in the cycle of a free, completion or reclaim, or
  for a context still in the landing register, is refused from the next
  cycle on, and a reclaimed function's late transfer moves no data.

- The admin SQ is the only SQ of the admin CQ and is woken like an I/O SQ.
- A give-back taken just before a creation lowers the earlier charge before
  the creation sets it to 0, and one taken just after is uncharged. A read
  that returns after five creations of its CQ slot is made uncharged by the
  first.
- Several CQs woken in one cycle each keep their bit.
- An SQ deleted while it is being put back is either pushed and then
  discarded at its pop, or passed by, in the order in which the two enter
  list stage one.
- A CQ deletion needs every SQ of the CQ deleted first (section 9.7), so no
  SQ is held on a deleted CQ.
- The counts of held fetch slots are released exactly once on every path
  (hand-off, stale grant, fenced read, deleted SQ, error response) and never
  go negative, also with a limit lowered or raised in traffic and with
  limits of 0, 1, 16 and 31. The limits leave the wake latency and the
  command rate as stated.
- The chunk tables of the data mover are sized for the read and write
  slots, the data of a command reaches the host before its CQE, and the
  tracker counts ``chunk_done`` in any order.
- With VF 1's descriptor read or PRP list read held for 8,000 cycles, no
  request of another function waits on it in the port buffer, the PRP
  engine's stages, the park slots (at most 20 places, 3 requests in the
  stages and the firmware slot within 24), the segment queue or the data
  mover's input and wait list.
- Since one request is presented at a time and held until it is taken, a
  function never holds more than ``ROOM_FUNC`` places, and all together
  never more than ``ROOM_TOTAL``.
- A chunk parked on a read slot credit waits only for segments ahead of it
  in order, so no cycle of waits forms, and firmware transfers never take a
  back-end place.
- The statuses of section 6.5 (04h, 0Dh, 0Eh, 0Fh, 11h, 1Eh), SGLS =
  0005_0002h and the Bit Bucket ignored in a host-to-controller transfer
  agree with the NVM Express Base Specification.
