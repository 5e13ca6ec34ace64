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
| Command rate, same set-up with 512-byte reads | one command per 64 cycles | one command per 19.50 cycles | `make test`, top_perf_rate |
| Write bandwidth, same set-up with 4 KiB writes | none | 28.23 bytes per cycle, READ_FUNC at its reset value of 24 | `make test`, top_perf_write |
| Wake latency, active | 24 cycles | 17 cycles | `make test`, top_wake |
| Wake latency, deepest state | 40 cycles | 17 cycles | `make test`, top_wake_deep |
| Idle gating after 2,000 cycles | 95% of flop bits | 100% of 105,069 bits | `make test`, top_idle_gating |
| Fairness, weights 1 to 8 | within 10% | worst 1.62% | `make test`, top_fairness |
| Parking cap, one SQ beside 15 SQs of a stuck CQ | at least half its rate alone | 50.45 against 50.40 commands per 1,000 cycles | `make test`, top_park_cap_rate |
| Fetch isolation, VFs 1 to 8 at depth 16, one SQE read of VF 1 held 8,000 cycles | each of VFs 2 to 8 at least half its rate | lowest 77.4% of its rate (small build 110.3%, busy host 86.0%) | `make test`, top_iso_fetch |
| Data isolation, the same with 4 KiB writes and one data read held | each of VFs 2 to 8 at least half its rate | lowest 79.6% of its rate (small build 93.7%, busy host 78.8%) | `make test`, top_iso_data |
| SGL bandwidth, the bandwidth set-up with SGL1 a Last Segment of two 2 KiB data blocks, the segment qword but not 16-byte aligned, the blocks not 4 KiB aligned | at least 20 bytes per cycle | 28.60 bytes per cycle | `make test`, top_sgl_perf_bw |
| SGL command rate, the command rate set-up with SGL1 a data block | one command per 64 cycles | one command per 19.52 cycles | `make test`, top_sgl_perf_rate |
| SGL isolation, VFs 1 to 8 at depth 16 of 4 KiB commands, VF 1's back end posting every chunk its room bit allows: VF 1's descriptor read held 8,000 cycles; its PRP list read held (VF 1 with 12 KiB reads, which need a list); more of its data reads held than its read limit | each of VFs 2 to 8 at least half its rate in each | lowest 89.8%, 90.2% and 84.6% of its rate | `make test`, top_sgl_iso_desc, top_sgl_iso_list, top_sgl_iso_data |
| Transfers to the host beside held data reads, VF 1 with 4 KiB writes at depth 3 and 4 KiB reads at depth 4 on two SQs, its data reads held 8,000 cycles once they take its 24 read slots (SGL data blocks and Last Segments; single PRPs) | VF 1's reads at least half their rate | 103.8% and 100.0% of their rate | `make test`, top_sgl_iso_mixed, top_iso_mixed |
| Clock, ASAP7 slow corner, whole design | 384 MHz (2,600 ps) | met with 60 ps to spare by the estimate, 703,400 cells | `make synth` |
| Clock, ASAP7, each unit laid out | no negative setup (slow) or hold (fast) slack, no DRC violation, routed netlist proved equal to the RTL | 14 of 14 units pass, table below | `make pnr` |
| Netlist of `make synth` | one top-level test passes, control outputs known after reset from X | top_pf_vf1 passes (129,649 cycles, 317 completions), every control output known for 400 cycles after reset | `make netlist-test`, `make netlist-reset` |
| Line and branch coverage, test-plan cover points | 90%, all points | lines 98.6%, branches 97.8%, 60 of 60 points (design cover points 169 of 170, `c_park_full` missed) | `make coverage` |
| Mutants killed | every one, at most two waived | 45 killed, 0 survived, 2 waived, 6 rows whose line is gone | `make mutants-ci` |
| Formal proofs | every proof passes | 27 of 27, one bounded at depth 17 and one at depth 20 | `make formal` |
| Protocol models | no error, under five minutes each | both pass, 3,185,907 states in 57 s and 30,600 states in 1 s | `make model` |
| Continuous integration, 269 tests | well inside 120 minutes, under 8,000 s of processor time | 31.3 minutes and 11,108 s of processor time on eight cores of an otherwise idle machine; about 93 minutes estimated on two cores, the processor time halved, which assumes both cores stay busy | `bash .ci/run` |

The units are laid out by `make pnr` as listed below, each from
`syn/config.mk` and `syn/constraints.sdc` at 2,600 ps. The arbiter, tracker,
completion engine and data mover, each past 40,000 cells at the large build,
are laid out at the small build's sizes, and every other unit at the large
build (`syn/units.txt`). Slacks are in ps, setup at the slow corner and hold
at the fast corner. `make pnr-report` printed the table and checked the
source stamp of every unit against this tree. `doc/timing.rst` gives the
method.

| Unit | Build | Layout cells | Macros | Setup (ps) | Hold (ps) | DRC | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|
| hn_sq_arbiter | NUM_FUNC=16 NUM_VQ=130 | 52,713 | 5 | 163 | 17 | 0 | proved | pass |
| hn_cmd_tracker | NUM_FUNC=16 NUM_VQ=130 NUM_TAGS=256 | 136,830 | 36 | 48 | 16 | 0 | proved | pass |
| hn_cpl_engine | NUM_FUNC=16 NUM_VQ=130 NUM_VI=130 NUM_TAGS=256 | 139,821 | 23 | 10 | 5 | 0 | proved | pass |
| hn_data_mover | NUM_FUNC=16 | 85,013 | 30 | 83 | 16 | 0 | proved | pass |
| hn_sq_fetch | large | 63,682 | 13 | 120 | 15 | 0 | proved | pass |
| hn_prp_engine | large | 135,514 | 4 | 44 | 16 | 0 | proved | pass |
| hn_queue_ctx | large | 40,234 | 12 | 82 | 19 | 0 | proved | pass |
| hn_fw_regs | large | 30,063 | 9 | 120 | 17 | 0 | proved | pass |
| hn_msix | large | 17,916 | 9 | 169 | 17 | 0 | proved | pass |
| hn_axi_master_mux | large | 21,403 | 0 | 137 | 19 | 0 | proved | pass |
| hn_ctrl_state | large | 14,446 | 0 | 58 | 16 | 0 | proved | pass |
| hn_power_mgr | large | 16,040 | 0 | 331 | 18 | 0 | proved; tb_power_mgr passed | pass |
| hn_resource_mgr | large | 17,931 | 68 | 316 | 16 | 0 | proved | pass |
| hn_reg_decode | large | 9,740 | 3 | 272 | 17 | 0 | proved | pass |

## Known issues

Each line gives what is left and why.

- The room bits isolate one function whose host reads are held. Two held
  functions hold 16 of the 20 places and leave the others 4, and with
  READ_FUNC at 0 one function can hold every read slot (design review N2,
  N6). With data reads held past the read limit, SGL data blocks much
  smaller than 512 bytes leave the other functions under half their rate,
  because a read slot holds one segment (N5). The isolation targets are
  stated for 4 KiB data blocks.
- A room bit rises in the cycle after its place frees only once the tracker
  has attributed the requests before it, which waits while the tracker's
  event pipeline is busy (interface section 8.5). A request for a tag the
  back end does not hold leaves the place counts off by one until block
  reset.
- Chunks that meet descriptor line exhaustion have no wait order, so under
  sustained SGL traffic of other functions a chunk can wait for a line
  without bound. No test has shown it.
- The descriptor line cache repeats the structure of the PRP list line
  cache (`hn_prp_engine_desc.sv` and `hn_prp_engine_lines.sv`); one
  parameterized line module could serve both.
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
  of any function. A hold delays the sweep by at most five cycles, but a
  sweep that trails the allocation of a steady SQE stream holds almost every
  tag it reads, and allocation, dispatch and sweep events then leave the
  round robin without a cycle for some tens of cycles. In
  `trk_quarantine_s222` (known-fail) an acknowledgement reaches the
  quarantine count later than the test allows.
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
  scoreboard. M002 and M030 are waived with their reasons in
  `dv/mutants/mutants.tsv`.
- Runs from a random initial state are two-state inside the design, so X
  checks cannot fire there. The reset, performance and idle-gating tests
  are valid with `DSTRD` = 0 and, for idle gating, on the large build only.
- An FLR of the primary resets its MSI-X table with internal BAR writes and
  takes about 18,000 cycles (a VF 700 to 1,200).
- The top, `hn_nvme_fe.sv`, is wiring and is above the split size of about
  600 lines of logic.
- A full run of `bash .ci/run` takes 11,108 s of processor time on eight
  cores of an otherwise idle machine, against the 8,000 s aimed at, so a
  two-core machine needs about 93 minutes. The simulator runs of `make test`
  (4,030 s, of which the SGL and room rows take 866 s) and the Verilator
  builds and runs of `make coverage` (6,405 s) are nearly all of it, and the
  large build's 460 `fakeregfile_32x46` tiles make its Verilator build the
  longest. No reduction was attempted with the SGL rows added.
