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
- Two builds from one RTL: large (63 VFs, 512 VQ and VI, 1,024 tags) and
  small (15 VFs, 128 VQ and VI, 256 tags).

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
runs with `make test TESTS=name`. `make model` (Murphi models, with rumur),
`make synth` and `make pnr` run outside continuous integration. The tools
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
| Idle gating after 2,000 cycles | 95% of flop bits | 100% of 95,309 bits | `make test`, top_idle_gating |
| Fairness, weights 1 to 8 | within 10% | worst 4.5% | `make test`, top_fairness |
| Clock, ASAP7 slow corner | 384 MHz (2,600 ps) | SYNTH_RESULT | `make synth` |
| Line and branch coverage | 90% | COV_RESULT | `make coverage` |
| Mutants killed | 30 of 30 | MUT_RESULT | `make mutants` |
| Layout of the power manager, 16 functions | no DRC or timing violation | routed with no DRC violation, setup slack 259 ps (slow corner), hold slack 19 ps (fast corner) | `make pnr` |

## Known issues

KNOWN_ISSUES
