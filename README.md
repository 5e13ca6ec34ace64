# Heuchera-NVMe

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
  for a held list read in 16 park slots with at most two list reads per
  function outstanding.
- Two builds from one RTL: large (63 VFs, 512 VQ and VI, 1,024 tags) and
  small (15 VFs, 128 VQ and VI, 256 tags), and a doorbell stride parameter
  (CAP.DSTRD, 0 to 3).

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
again), `make netlist-test` (a top-level test on the netlist of `make synth`)
and `make netlist-reset` (that netlist started from X) run outside
continuous integration. The tools
behind each target, and their versions, are described in `tools/README.rst`;
the documents are indexed in `doc/index.rst`.

## Measured results

Each figure below was printed by the test or run named in the last column,
on the large build. Tests run under `make test`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Bandwidth, 64 functions, depth 32, 4 KiB reads, 384-cycle latency | at least 20 bytes per cycle | 26.2 bytes per cycle | `make test`, top_perf_bw |
| Command rate, same set-up with 512-byte reads | one command per 64 cycles | one command per 19.5 cycles | `make test`, top_perf_rate |
| Write bandwidth, same set-up with 4 KiB writes | none | 28.2 bytes per cycle | `make test`, top_perf_write |
| Wake latency, active | 24 cycles | 17 cycles | `make test`, top_wake |
| Wake latency, deepest state | 40 cycles | 17 cycles | `make test`, top_wake_deep |
| Idle gating after 2,000 cycles | 95% of flop bits | 100% of 92,361 bits | `make test`, top_idle_gating |
| Fairness, weights 1 to 8 | within 10% | worst 1.58% | `make test`, top_fairness |
| Parking cap, one SQ beside 15 SQs of a stuck CQ | at least half its rate alone | 50.25 against 50.40 commands per 1,000 cycles | `make test`, top_park_cap_rate |
| Clock, ASAP7 slow corner | 384 MHz (2,600 ps) | met with 79 ps to spare by the estimate, 632,391 cells | `make synth` |
| Line and branch coverage, test-plan cover points | 90%, all points | lines 97.9%, branches 96.9%, 41 of 41 points | `make coverage` |
| Mutants killed | every one, at most two waived | 34 killed, 0 survived, 2 waived, 5 rows whose line is gone | `make mutants-ci` |
| Layout of the power manager, 16 functions | no DRC or timing violation | routed with no DRC violation, setup slack 259 ps (slow corner), hold slack 19 ps (fast corner) | `make pnr` |

## Known issues

- The completion engine keeps its wait-list heads and list valid bits
  (514 x 11 bits) in flops. A RAM for them would need a read for the CQ of
  the operation queue's head a cycle ahead of admission and one write port
  for the writes of two stages, which were not built. Its SQ-to-CQ map
  (514 x 12 bits, which the arbiter compares whole with a woken CQ), the
  charges, rooms and admin marks (514 x 16 bits, changed by three ports in
  one cycle) and the CQ valid bits and functions (514 x 7 bits, cleared for
  a whole function in one cycle) stay in flops with those reasons. The SQ
  epoch and CQ generation RAMs are below the macro size, so the RAM wrapper
  keeps them in flops too. With its new wake bits the unit holds 47,578
  flop bits against 46,978 before, as `dv/tb/gen_flop_counts.py` counts them
  from synthesis of the unit.
- The SQ epoch of the completion engine has 4 bits. An SQ deletion rotates
  its CQ's wait list and frees the SQ's parked CQEs, and completions that
  arrive after the deletion has started are dropped, so the epoch is a
  second guard. That no CQE can stay parked while its SQ slot is deleted and
  created 16 times, where the epoch would match again, has not been shown.
- The tracker's sweep holds a tag that an event in its pipeline names, for
  events of every function. The unit test `trk_sweep_meet` steers a
  mailbox dispatch into that hold, but a copy of the design without the
  hold passed every tracker test, because without it the tag is taken back
  one sweep pass later, which the specification allows. Under traffic the
  hold slows a sweep: on seed 158 of the `trk_fence` set-up, which is not a
  row of the test list, a release sweep runs past the test's 400-cycle
  check. Narrowing the hold to the functions being swept made
  `trk_fence_admin_s10` fail, so the hold is unchanged.
- The top, `hn_nvme_fe.sv`, which is wiring, is above the split size of
  about 600 lines of logic. The splits of the PRP engine, the register
  decode and the firmware registers were proved equal to the code before
  them by the equivalence checker. The proofs for the queue context, the
  tracker top and the arbiter ran out of time, so those splits rest on the
  tests, on identical simulation logs and, for the queue context, on a
  lockstep random simulation against the unit before the split. The later
  split of the arbiter into its stage-two, list and RAM parts rests on
  identical simulation logs, with no proof tried.
- Two rules of the CQ wake are checked only in unit tests, because a
  top-level test cannot hold the fetch slots or the completion engine's
  pipeline full for them: a grant waiting in the arbiter's grant register
  across CQ creations (`sqa_wake`) and the bound of the cap walk
  (`cpl_walk_bound`). The bound of section 6.3 on taking a set wake bit
  (6 x `NUM_VQ` cycles) has no check.
- A function holds at most FETCH_FUNC fetch slots and an SQ at most
  FETCH_SQ (`FW_SLOT_LIMIT`, reset 8 and 4), so an SQE read the host holds
  leaves at least 8 of the 16 slots to the other functions. The isolation
  target of that case (`top_iso_fetch`) is not yet a row of this tree's test
  list, so the README records no figure for it. The unit tests `sqa_limit` and `sqf_limits` check
  the limits and their release on every path. With FETCH_FUNC and FETCH_SQ
  both set to 0 the old behaviour returns, where one held read can take
  every slot.
- The SQE hand-off takes landed reads in fixed priority of slot index. When
  the hand-off is the bottleneck, a landed read in a high slot can wait for
  hundreds of cycles: in a unit run of `tb_sq_fetch_limit` whose host posted
  entries faster than the hand-off takes them (not a row of the test list),
  one read waited about 600 cycles.
- Three test-plan cover points see their collisions where the block resolves
  them (a doorbell held while a queue command runs, a resource go refused
  while one runs), because the two requests can never meet inside the unit
  they were first bound to (`doc/coverage.rst`, section 4.2).
- A quarantined tag stays out of the free list until firmware acknowledges
  its reset event, so firmware that never acknowledges loses the tag until
  block reset. A single-tag firmware abort carries no generation. Firmware
  must post an admin completion only after the status of its transfer shows
  done.
- The coalescing window of section 6.4 holds only without contention. Its
  upper bound relies on the latencies of the host master's B register and
  the MSI-X unit, which no assertion checks.
- Up to five events wait in the event sources' holding registers, ahead of
  the event FIFO, and `FW_EVT_STATUS` does not count them.
- Mutant M023 is killed by the RAM wrapper's address assertion, not by the
  scoreboard. M002 and M030 are waived with their reasons in
  `dv/mutants/mutants.tsv`.
- Runs from a random initial state are two-state inside the design, so X
  checks there cannot fire. The reset and performance tests place doorbells
  with the stride of `DSTRD` = 0 and are valid only there.
- Only the power manager has been laid out (`make pnr`), proved equal to its
  RTL and simulated as a netlist. No other unit has been laid out, so the
  clock figure of the whole design is the estimate of `make synth`, with
  79 ps to spare. Its unsized netlist is 630 ps short on paths
  that layout sizes and buffers (`doc/timing.rst`, section 6.2). The
  whole-design netlist has not been simulated from X, and the check that no
  one-port macro takes two accesses a cycle has not been run.
- A full run of `bash .ci/run` on eight cores takes about 30 minutes of
  wall time and 12,600 s of processor time, so on a machine with two cores
  it is estimated at about 105 minutes, close to the limit of 120. The
  Verilator builds of the coverage step (five of the whole design) and the
  153 tests run under both simulators make up most of it.
- An FLR of the primary resets its MSI-X table with internal BAR writes,
  about 18,000 cycles. A VF takes about 700 to 1,200.
- The idle gating test counts flop bits of the large build, so it is valid
  on the large build only.
