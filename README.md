# Pintle-TSN

Pintle-TSN (`ptl_hub`) is a ten-port time-sensitive switch hub for
wafer-handling robots, written in SystemVerilog. It joins eight 2.5 Gb/s
credit-controlled endpoint links, two 10 Gb/s Ethernet ring uplinks and a host
AXI4-Stream port through a 512 KiB shared cell buffer in which every frame is
stored once.

```
 link 0..7  ──► ptl_link  ──┐                                   ┌──► ptl_link  ──► link 0..7
 XGMII 0..1 ──► ptl_xgmac ──┼─► port crossings ─► ptl_ingress ─► cell RAM ─► ptl_egress ─► ptl_xgmac ──► XGMII
 AXIS in    ──► ptl_host  ──┘                        │                   └──► ptl_host  ──► AXIS out
                                                     ▼
      ptl_parser ─► ptl_fdb ─► ptl_admit ─► ptl_eqm ─► ptl_sched ─► ptl_egress
      ptl_bufmgr (free lists, chains, reference counts, audit)
      APB4 ─► ptl_regs, ptl_stats, ptl_irq          ptl_timebase ─► time copy in every port
```

## Features in this release

- Endpoint link layer: K framing, link frames of up to 256 payload bytes with
  CRC-32, control blocks with CRC-16, go-back-N replay from a 4 KiB SECDED
  replay RAM on nak or timeout, replay limit, init and re-sync with and
  without kept state, express and preemptable reassembly, preemption cuts at
  64-byte boundaries, start windows, and poisoned copies ended by an abort.
- Credit manager: per endpoint and class cumulative grant and consumption
  counts with clamping, credit-sync repair and give-back, and the hub's own
  grants with promised cells and descriptors for admission.
- Uplink MACs on 64-bit XGMII: start in lane 0 or 4, FCS check and generation,
  runt and oversize drop, deficit idle count, R-tag removal and insertion with
  a configurable EtherType, receive and transmit timestamps, link fault
  signalling.
- Host AXI4-Stream port with timestamp sideband and directed transmit.
- Core at 320 MHz: 19 ingress contexts with cell assembly, VLAN and PCP
  parsing, a four-way hashed FDB of 4,096 entries with learning, aging, static
  and multicast entries and VLAN member sets, per-stream filters, gates, SDU
  checks and two-rate meters, 802.1CB sequence generation, recovery and latent
  error detection, a commit pipeline at one frame per cycle, the shared buffer
  manager (two-bank cell RAM with SECDED, chains, reference counts, free walk,
  leak audit, init sweep), 88 egress queues with a second coded copy of every
  queue link, 802.1Qbv gate control lists with guard band and swap,
  credit-based shapers on the projected timeline, preemption holds, and egress
  readers that poison a copy on an uncorrectable cell error.
- PTP time base with fractional rate adjust and step, a free-running local
  time for windows and shapers, and copies of both in every port domain.
- APB4 registers, 64-bit statistics, sticky errors with first-error capture
  and one interrupt.

The interface is specified in `doc/interface.rst` and the design is explained
in `doc/architecture.rst`. `doc/design_review.rst` lists the review findings
and the tests that cover them. The register header for software is
`sw/ptl_hub_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on `rtl/ptl_hub.f` |
| `make test` | the unit tests of `dv/tests.list` and the top-level tests of `dv/top/tests.list` in the simulator |
| `make elab` | the whole design read by synthesis, refusing latches, loops and undriven or multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its catching test, for the units named in `MUTANT_UNITS` |
| `make model` | the Murphi models of the link retry and credit protocol (outside CI) |
| `make synth` | synthesis of the whole hub at full size with RAM macros, timed at the slow corner (outside CI) |

The commercial tools behind these targets, their versions and commands are
described in `tools/README.rst`.

## Measured results

Only figures that were measured are listed, each with the target that
measured it.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
RESULTS

## Known issues

Tests named in `dv/known_failures.txt` fail without failing the run. Each is
listed here with its reason, together with missed targets and features not
yet built.

| Item | Reason |
|---|---|
KNOWN
