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

or `make ci`. They are `make lint`, `make elab`, `make test` and
`make mutants-ci`. One test runs with `make test TESTS=name`; the list of
tests and its format are in `dv/tests.txt`. `make model`, `make synth` and
`make pnr` run outside continuous integration. The tools behind each target,
and their versions, are described in `tools/README.rst`.

## Measured results

The table below gives each target of the specification with the make target
that measures it. A figure is entered only once it has been measured.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Bandwidth, 64 functions, 4 KiB reads | 20 bytes per cycle | not yet measured | `make test` |
| Command rate, 512-byte reads | 1 command per 64 cycles | not yet measured | `make test` |
| Wake latency, active | 24 cycles | not yet measured | `make test` |
| Wake latency, deepest state | 40 cycles | not yet measured | `make test` |
| Idle gating after 2,000 cycles | 95% of flop bits | not yet measured | `make test` |
| Fairness, weights 1 to 8 | within 10% | not yet measured | `make test` |
| Clock, ASAP7 slow corner | 384 MHz | not yet measured | `make synth` |
| Layout of the power manager, 16 functions | no DRC or timing violation | routed with no DRC violation, setup slack 259 ps (slow corner), hold slack 19 ps (fast corner) | `make pnr` |

## Known issues

- Every test marked known-fail in `dv/tests.txt` fails for the reason given
  on its line.
- The measurement of every target above is not in the test list yet.
- `make synth` stops at a PRP engine array of 6,656 bits held in flops, over
  the 4,096-bit limit for arrays outside the RAM wrappers.
- `make pnr` lays out the power manager alone at 16 functions, proves the
  routed netlist equal to its RTL and runs the unit test on it. The other
  units are not laid out yet.
- The mutant table is not drawn yet, so `make mutants-ci` runs no mutant.
