# Heuchera-NVMe

Release 1.0.

Heuchera-NVMe is the NVMe controller front end of a PCIe Gen5 x4 SSD with
SR-IOV. It serves one physical function and up to 63 virtual functions in
hardware, from the doorbell write to the interrupt, with 512 flexible queue
and interrupt resources, 1,024 commands in flight and a 256-bit host
datapath. The block runs on one clock at 384 MHz in the ASAP7 reference flow
and gates the clocks of its units when the drive is idle.

## Block diagram

```
        PCIe controller                                 APB
   AXI slave |           AXI master ^   MSI-X ^          |
             v                      |         |          v
   +---------------+     +--------------------+  +---------------+
   | reg_decode    |     | axi_master_mux     |  | fw_regs       |
   +---------------+     +--------------------+  | mailbox,events|
      |         |          ^    ^    ^    ^   |  +---------------+
      v         v          |    |    |    |   |
   +-------+ +-----------+ |    |    |    |   |  +---------------+
   | ctrl_ | | queue_ctx | |    |    |    |   |  | power_mgr     |
   | state | +-----------+ |    |    |    |   |  | enables, APST |
   +-------+       |       |    |    |    |   |  +---------------+
      |            v       |    |    |    |   |
   +----------+ +-------------+ |    |    |   |  +---------------+
   | resource | | sq_arbiter  | |    |    |   +--| msix          |
   | _mgr     | | sq_fetch    |-+    |    |      +---------------+
   +----------+ +-------------+      |    |              ^
                       |             |    |              |
                       v             |    |              |
                +-------------+  +------------+  +---------------+
   back end <-> | cmd_tracker |  | prp_engine |  | cpl_engine    |
                +-------------+  | data_mover |  | CQE, coalesce |
                                 +------------+  +---------------+
```

## Features

- One physical function and up to 63 virtual functions as secondary
  controllers, with flexible and private VQ and VI resources.
- Admin commands fetched in hardware and passed to firmware through a mailbox;
  allocations checked against the resource rules and refused with a reason.
- Round robin or weighted round robin with urgent class inside a controller,
  and a weighted fair share across functions.
- 1,024 tags, PRP1, PRP2 and chained PRP lists, 32 outstanding 512-byte reads
  with a reorder buffer.
- Scatter gather lists on I/O commands (PSDT 01b and 10b): Data Block, Bit
  Bucket in both directions, Segment and Last Segment descriptors with dword
  alignment and granularity, SGLs longer than the transfer, and every SGL
  fault completed with its NVMe status. Descriptors are read four at a time
  and walked in the PRP engine's one pipeline, a chunk becomes one segment
  per data block part within a 4 KiB page, and the data mover joins any
  number of segments into a chunk.
- CQEs with phase tag and consumed SQ head, CQ-full parking, interrupt
  coalescing and MSI-X per function.
- NVMe power states with autonomous transitions, and clock enables per unit
  and per context bank.
- A parking cap per CQ on the commands granted into it and not yet written,
  so that a CQ the host stops reaping holds at most its cap of tags and holds
  back only the SQs that complete into it. The reset cap follows the tag
  limit, and every admin CQ has a fixed cap of 16 while the cap is on (a
  cap of 0 turns both off). Each stuck CQ holds up to its own cap, so
  firmware keeps the rule of section 9.11 of the specification for several
  stuck CQs of one function, and at the reset cap a small tag limit also
  bounds the commands in flight of one CQ (11 at a limit of 32). A CQ whose
  room opens is woken by slot, and the SQs held aside for it take the rooms
  that open in turn.
- Tags that a function reset takes back from firmware stay in quarantine
  until firmware acknowledges the reset event, so a late firmware request
  can never reach a reused tag.
- Isolation of functions from host reads that the host holds (a
  translation miss, a busy root port). `FW_SLOT_LIMIT` bounds the fetch
  slots of one function (8 of 16 after reset) and of one SQ (4), applied by
  the arbiter before a grant, and the data read slots of one function (24
  of 32). The data mover drains every read slot whose data has landed and
  retires chunks in any order, and the PRP engine parks the chunks that wait
  for a held list or descriptor read in 24 park slots with at most two list
  reads per function outstanding. A room bit per function at the back-end
  transfer port (`be_xfer_room_o`) keeps one function to 8 of the 20 places
  where a request can wait on host reads, and the PRP engine passes a data
  read only when a read slot is free for it within the function's limit.
  Chunks short of read slots wait in the order in which they parked within
  their function, and the first of each function short of the slots of all
  in the order of their functions, and chunks at list or descriptor line
  exhaustion in their own order, so no function waits without bound for a
  read slot or a line.
- Admin and I/O commands are dispatched through their own queues with
  their own fetch slots, so a full mailbox holds back only admin commands
  and a back end that stops taking commands holds back only I/O commands.
- Back-end errors are refused without side effects: a transfer request for
  a tag the back end does not hold moves no data, returns its place and is
  named in a firmware event, and a firmware transfer for a tag that holds no
  live command is refused. A CC write to a function in reset is answered at
  once and applied when the reset ends.
- Two builds from one RTL: large (63 VFs, 512 VQ and VI, 1,024 tags) and
  small (15 VFs, 128 VQ and VI, 256 tags), and a doorbell stride parameter
  (CAP.DSTRD, 0 to 3).

## Builds

One RTL gives two builds, chosen by the parameters of `hn_nvme_fe` below.
The doorbell stride `DSTRD` (CAP.DSTRD, 0 to 3) is a parameter of both.

| Build | NUM_VF | VQ_FLEX | VI_FLEX | NUM_TAGS |
|---|---|---|---|---|
| Large (default) | 63 | 512 | 512 | 1,024 |
| Small | 15 | 128 | 128 | 256 |

## Building and testing

The checks of continuous integration run on a clean clone with

```
bash .ci/run
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(structural check in synthesis: no latch, combinational loop, undriven or
multiply driven net), `make test` (every test in `dv/tests.txt` on fixed
seeds), `make formal` (SymbiYosys proofs), `make mutants-ci` (the mutant
table of `dv/mutants/`) and `make coverage` (Verilator line, branch and
cover-point coverage), and ends with a `N passed, N failed` line. One test
runs with `make test TESTS=name`. A row of the test list with the option
`random-state=MODULE` starts every flop of that module and every RAM model
from random values. `make model` (two Murphi models, with rumur), `make
synth`, `make pnr` (every unit laid out, `make pnr-report` prints the table
again and checks that each layout was made from the sources of the tree), `make netlist-test` (a top-level test on the netlist of `make synth`)
and `make netlist-reset` (that netlist started from X) run outside
continuous integration. The tools
behind each target, and their versions, are described in `tools/README.rst`;
the documents are indexed in `doc/index.rst`.

## Measured results

Each figure below was printed by the test or run named in the last column,
on the tree of this release and the large build unless the row says
otherwise. Tests run under `make test`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Bandwidth, 64 functions, depth 32, 4 KiB reads, 384-cycle latency | at least 20 bytes per cycle | 26.22 bytes per cycle | `make test`, top_perf_bw |
| Command rate, same set-up with 512-byte reads | one command per 64 cycles | one command per 19.51 cycles | `make test`, top_perf_rate |
| Write bandwidth, same set-up with 4 KiB writes | none | 28.19 bytes per cycle, READ_FUNC at its reset value of 24 | `make test`, top_perf_write |
| Wake latency, active | 24 cycles | 17 cycles | `make test`, top_wake |
| Wake latency, deepest state | 40 cycles | 17 cycles | `make test`, top_wake_deep |
| Idle gating after 2,000 cycles | 95% of flop bits | 100% of 106,368 bits | `make test`, top_idle_gating |
| Fairness, weights 1 to 8 | within 10% | worst 3.00% | `make test`, top_fairness |
| Parking cap, one SQ beside 15 SQs of a stuck CQ | at least half its rate alone | 50.75 against 50.40 commands per 1,000 cycles | `make test`, top_park_cap_rate |
| Fetch isolation, VFs 1 to 8 at depth 16, one SQE read of VF 1 held 8,000 cycles | each of VFs 2 to 8 at least half its rate | lowest 101.8% of its rate (small build 102.0%, busy host 100.0%) | `make test`, top_iso_fetch |
| Data isolation, the same with 4 KiB writes and one data read held | each of VFs 2 to 8 at least half its rate | lowest 89.9% of its rate (small build 83.9%, busy host 69.0%) | `make test`, top_iso_data |
| SGL bandwidth, the bandwidth set-up with SGL1 a Last Segment of two 2 KiB data blocks, the segment qword but not 16-byte aligned, the blocks not 4 KiB aligned | at least 20 bytes per cycle | 28.66 bytes per cycle | `make test`, top_sgl_perf_bw |
| SGL command rate, the command rate set-up with SGL1 a data block | one command per 64 cycles | one command per 19.51 cycles | `make test`, top_sgl_perf_rate |
| SGL isolation, VFs 1 to 8 at depth 16 of 4 KiB commands, VF 1's back end posting every chunk its room bit allows: VF 1's descriptor read held 8,000 cycles; its PRP list read held (VF 1 with 12 KiB reads, which need a list); more of its data reads held than its read limit | each of VFs 2 to 8 at least half its rate in each | lowest 80.4%, 94.9% and 86.2% of its rate | `make test`, top_sgl_iso_desc, top_sgl_iso_list, top_sgl_iso_data |
| Transfers to the host beside held data reads, VF 1 with 4 KiB writes at depth 3 and 4 KiB reads at depth 4 on two SQs, its data reads held 8,000 cycles once they take its 24 read slots (SGL data blocks and Last Segments; single PRPs) | VF 1's reads at least half their rate | 103.8% and 100.0% of their rate | `make test`, top_sgl_iso_mixed, top_iso_mixed |
| Clock, ASAP7 slow corner, whole design | 384 MHz (2,600 ps) | met with 5 ps to spare by the estimate, 718,563 cells | `make synth` |
| Clock, ASAP7, each unit laid out | no negative setup (slow) or hold (fast) slack, no DRC violation, routed netlist proved equal to the RTL | 14 of 14 units pass, recovery and removal met as well, table below | `make pnr` |
| Netlist of `make synth` | one top-level test passes, control outputs known after reset from X | top_pf_vf1 passes (187,926 cycles, 317 completions), readies at exactly 64 (host slave), 514 (APB) and 1,024 (back end) cycles after reset and every control output known for 1,536 cycles | `make netlist-test`, `make netlist-reset` |
| Line and branch coverage, test-plan cover points | 90%, all points | lines 98.8%, branches 98.3%, 60 of 60 points (design cover points 231 of 233: one of the register decode's turns and one of the resource pool's move turns not hit, `doc/coverage.rst` section 5) | `make coverage` |
| Mutants killed | every one, at most two waived | 54 killed, M055 proved equivalent by `make formal`, 2 waived (M030, M056), 10 rows whose line is gone | `make mutants-ci` |
| Formal proofs | every proof passes | 33 of 33, one bounded at depth 17 and one at depth 20 | `make formal` |
| Protocol models | no error, under five minutes each | both pass, 3,185,907 states in 57 s and 30,600 states in 1 s | `make model` |
| Continuous integration, 374 tests | well inside 120 minutes, under 8,000 s of processor time | 25.8 minutes of checks and 9,707 s of processor time on eight cores, with no other heavy job running; about 81 minutes estimated on two cores from the processor time, which misses the aim of 8,000 s | `bash .ci/run` |

The units are laid out by `make pnr` as listed below, each from
`syn/config.mk` and `syn/constraints.sdc` at 2,600 ps. The arbiter, tracker,
completion engine and data mover, each past 40,000 cells at the large build,
are laid out at the small build's sizes, and every other unit at the large
build (`syn/units.txt`). Slacks are in ps, setup and recovery at the slow
corner and hold and removal at the fast corner. The port budgets compose for
hold between units, with 50 ps of skew between unit clocks, and the reset
release is timed from the clock tree on. `hn_msix` and `hn_resource_mgr`
were laid out again on this tree, and `make pnr-report` checked their
source stamps against it. The sources and settings of the other twelve
units are unchanged since their layouts, which `make
pnr-report` checked against the tree they were made from. No ECO or metal
change is used. `doc/timing.rst` gives the method.

| Unit | Build | Layout cells | Macros | Setup (ps) | Hold (ps) | Recovery (ps) | Removal (ps) | DRC | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| hn_sq_arbiter | NUM_FUNC=16 NUM_VQ=130 | 54,630 | 5 | 126 | 18 | 630 | 61 | 0 | proved | pass |
| hn_cmd_tracker | NUM_FUNC=16 NUM_VQ=130 NUM_TAGS=256 | 162,807 | 36 | 35 | 15 | 318 | 95 | 0 | proved | pass |
| hn_cpl_engine | NUM_FUNC=16 NUM_VQ=130 NUM_VI=130 NUM_TAGS=256 | 139,771 | 23 | 7 | 16 | 443 | 99 | 0 | proved | pass |
| hn_data_mover | NUM_FUNC=16 | 92,374 | 30 | 41 | 16 | 612 | 103 | 0 | proved | pass |
| hn_sq_fetch | large | 72,055 | 13 | 32 | 15 | 373 | 100 | 0 | proved | pass |
| hn_prp_engine | large | 147,701 | 4 | 29 | 15 | 405 | 105 | 0 | proved | pass |
| hn_queue_ctx | large | 41,963 | 12 | 10 | 19 | 565 | 54 | 0 | proved | pass |
| hn_fw_regs | large | 33,996 | 9 | 73 | 17 | 498 | 73 | 0 | proved | pass |
| hn_msix | large | 19,009 | 9 | 73 | 16 | 890 | 46 | 0 | proved | pass |
| hn_axi_master_mux | large | 23,877 | 0 | 171 | 13 | 975 | 46 | 0 | proved | pass |
| hn_ctrl_state | large | 16,358 | 0 | 114 | 11 | 695 | 52 | 0 | proved | pass |
| hn_power_mgr | large | 16,499 | 0 | 315 | 17 | 966 | 23 | 0 | proved; tb_power_mgr passed | pass |
| hn_resource_mgr | large | 18,882 | 68 | 54 | 18 | 759 | 146 | 0 | proved | pass |
| hn_reg_decode | large | 11,295 | 3 | 91 | 15 | 1,092 | 66 | 0 | proved | pass |

## Known issues

Each line gives what is left and why.

- The room bits isolate one function whose host reads are held. Two held
  functions hold 16 of the 20 places and leave the others 4, and with
  READ_FUNC at 0 one function can hold every read slot (design review N2,
  N6). With data reads held past the read limit, SGL data blocks much
  smaller than 512 bytes leave the other functions under half their rate,
  because a read slot holds one segment (N5). The isolation targets are
  stated for 4 KiB data blocks.
- A room bit rises once the tracker has attributed the requests before it,
  3 cycles after a request while the tracker is otherwise idle and under
  load within the round-robin wait bound of the tracker's event select (129
  cycles, command tracker page, section 2.3), which is loose. A refused
  transfer request holds a place against every function until the PRP
  engine ends it, also while it waits behind a parked chunk of its tag.
- The event of a refused transfer request is dropped when the tracker's
  event FIFO is full, because the back-end port never waits for firmware,
  so firmware can see fewer `EVT_STRAY_CPL` events than refused requests.
  A late firmware chunk start is still retired by tag, so it can take the
  done of a counted chunk of that tag.
- A chunk at list or descriptor line exhaustion is parked there at most 18
  times before it gets a line. The wait is bounded in tries, not cycles,
  and includes the turns of the chunks ahead of it in the order. The read
  slot wait of a chunk is bounded in the read segments of its function
  that end after it begins to wait, not in cycles, and a chunk whose
  command has an earlier chunk waiting begins to wait only when that chunk
  has passed (interface section 6.2). A chunk that leaves its order for a
  list line starts again at the tail.
- The proof that every chunk accepted by the data mover is reported done
  exactly once is bounded at depth 20 with two read and two write slots
  (`doc/formal.rst`); longer cases rest on the same properties as
  assertions in every simulation.
- With the slot limits at their reset values an SQ that reaches FETCH_SQ
  gives the rest of its weighted share to the other classes of its
  function, so `top_arb_wrr`, which measures class shares, runs with the
  limits off. The limit is applied before the weighted choice.
- At the reset settings, four CQs of one function that the host stops
  reaping hold 768 tags and stop the I/O of every function until they are
  reaped (`top_park_cap_four_small`). Section 9.11 of the specification
  gives firmware the tag limits that prevent it.
- The SQ epoch proof is bounded at depth 17 on 4 SQ slots and 4 tags;
  longer cases are checked by the same properties as assertions in every
  simulation (`doc/formal.rst`).
- The tracker's sweep still holds a tag named by an event in its pipeline,
  of any function, which delays it by at most five cycles a tag.
- The timeout bounds of interface section 11.5 also depend on room in the
  single-tag abort queue. When many commands time out in one pass while the
  event path is busy, the scan starts again and a bound can be passed, the
  small build more easily. With `FW_TIMEOUT` at 0 the tracker's clock can
  stop in the deepest power state, and its time counter with it, so
  commands dispatched before a new timeout is written look younger than
  they are.
- The splits of the queue context, the tracker top and the arbiter rest on
  the tests and identical simulation logs, because their equivalence proofs
  against the unsplit RTL ran out of time.
- Two rules of the CQ wake are checked only in unit tests (`sqa_wake`,
  `cpl_walk_bound`), because a top-level test cannot hold the fetch slots
  or the completion engine's pipeline full for them.
- A quarantined tag stays out of the free list until firmware acknowledges
  its reset event, a single-tag firmware abort carries no generation, and
  firmware must post an admin completion only after its transfer shows
  done. These are rules for firmware (`doc/interface.rst`, section 11).
- The coalescing window holds only without contention, because its upper
  bound rests on the latencies of the host master's B register and the
  MSI-X unit, which no assertion checks.
- Up to five events wait in the event sources' holding registers ahead of
  the event FIFO, and `FW_EVT_STATUS` does not count them.
- Mutant M023 is killed by the RAM wrapper's address assertion, not by the
  scoreboard. M030 and M056 are waived with their reasons in
  `dv/mutants/mutants.tsv`. M042 changes a line of the room unit's
  simulation-only checker, so it tests the checker, not the design.
- Mutants M055 and M056 of the SGL walk drop the reset of walk registers
  that every chunk loads before use. `make formal` proves M055 equivalent
  to the design (`doc/formal.rst`, section 2.3). M056 is proved equivalent
  only inside the engine, which starts a walk step only after a load (also
  proved), and the proof relies on two reads of its outputs by the engine
  that are taken from the RTL, not proved, so it is waived. M002 no longer
  applies, because the write-back tag register it changed moved to
  `hn_prp_engine_seg`, and the moved line has no row.
- Under Verilator, `top_iso_mixed` and `top_sgl_iso_mixed` hold only 14 of
  VF 1's 24 data reads within the 4,000 cycles their set-up allows and stop
  before the hold phase, in both rows at the same count, while the
  simulator of the test list holds all 24 within 481 cycles. The cause was
  not traced, so a race in the testbench or a design fault that one
  simulator hides is not ruled out. Both rows are listed in
  `dv/coverage/verilator_known_fail.txt`. So is `sqf_dest`, whose stopped
  mailbox destination reaches 7 of its 8 fetch slots under Verilator, where
  the row asks for the whole share; the cause was not traced either.
  `top_trk_timeout_small` is listed too: under Verilator a held tag can get
  two `EVT_ABORT_DONE` events where the model expects one. It fails so on
  the previous tree as well, and its cause, in the testbench or the design,
  was not traced.
- The design cover points `c_wr_two_sweeps` of the register decode (a write
  that sees two sweep requests) and `c_step_owed` of the resource pool (a
  move step taken on its owed turn while a lookup asks) are hit by no
  simulation row, against the coverage page's rule that each point is hit
  or shown unreachable. The first rests on the assertions of the turns, the
  second on the pool's formal proof and cover runs. The starvation of a scan by direct events
  (design review W3) was traced, not run.
- The MSI-X unit testbench holds back vector events and table writes of a
  function while its scan may still send, so that its model stays exact,
  and those races run only at the top level.
- The primary's FLR does not wait for the apply of a pending allocation.
  The resource manager takes the apply only between resource commands, so
  when a command is still running (an `RSC_OFFLINE` waiting for its VF's
  reset), the primary's MSI-X table reset and pending-bit clear run over
  the old allocation and the moves follow after the FLR, against section
  9.8 of the specification (design review K5). This was found by reading
  and not run.
- Continuous integration took 9,707 s of processor time on this tree, which
  is above the aim of 8,000 s. On two cores that estimates about 81 minutes,
  inside 120 minutes with less margin than the aim gives.
- The unit budgets compose for hold across unit ports, with 50 ps of skew
  between the clocks of two units, which is a rule for the top's clock tree
  that no layout checks. They do not compose for setup, so paths between
  units are timed only by the estimate of `make synth` (`doc/timing.rst`).
- Four rules between units were added after their RTL without a review
  before it: dispatch places per destination, refused transfer requests,
  deferred CC writes and live tags. They were reviewed after the RTL
  (`doc/design_review.rst`, W1 and W2).
- A function reset waits while a command of another function heads the
  dispatch queue and its destination takes nothing (the back end holding
  `be_cmd_ready_i` low, or a full mailbox), because the reset's own queued
  commands are dropped only at the head (design review W1).
- Runs from a random initial state are two-state inside the design, so X
  checks cannot fire there. The reset, performance and idle-gating tests
  are valid with `DSTRD` = 0 and, for idle gating, on the large build only.
- An FLR of the primary resets its MSI-X table with internal BAR writes and
  takes about 10,300 cycles plus the host accesses that take turns with it
  (a VF about 650). Host MSI-X accesses take turns with that sweep, with
  the MSI-X unit's walks and with new VI slots, and resource moves give way
  to them, but a PBA read still walks its 64 vectors in one go, so an access behind one can wait up to 230 cycles, and a register or
  doorbell write behind an MSI-X write waits with it (interface section 4).
  A primary FLR that applies a pending allocation before the MSI-X clear may
  leave the pending bit of a removed slot set until the slot is reused,
  which keeps the unit from reporting idle; this was found by reading and
  not traced in full.
- A stray transfer request still clears the PRP list line demand marks of
  its tag when it is emitted, as every emitted chunk of a tag does. It is
  emitted only while no chunk of that tag is parked, so no chunk waits on
  those marks, but a line of the tag's command can become free to evict
  before that command's next chunk uses it.
- The top, `hn_nvme_fe.sv`, is wiring and is above the split size of about
  600 lines of logic.
