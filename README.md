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
| Express latency, single copy on an idle link | 58 to 84 core cycles | 160 core cycles | `make test` (`hub_latency_express`) |
| Express latency, eighth copy of an eight-way fan-out | 71 to 86 core cycles | 160 core cycles | `make test` (`hub_latency_express`) |
| Express latency behind a preemptable frame, from the last ingress byte | up to 119 core cycles | 160 core cycles plus 128 link byte times | `make test` (`hub_latency_express`) |
| Back-to-back 64-byte frames out of each uplink, and out of the host port | 100.0% of line rate | at least 99% | `make test` (`hub_line_rate`) |
| Back-to-back 64-byte frames into the host port | 9 host clocks a frame | line rate of a 10 Gb/s port (10.5 clocks) | `make test` (`hub_line_rate`) |
| Shaped class of 64-byte frames on an uplink | within idle slope times time plus hiCredit in every window, rate at least 99% of the slope | 802.1Qav | `make test` (`hub_cbs`) |
| Saturation: each port's share of what its gates allow | 97.98% on the worst endpoint port, every other port at least 99%, no hold-class frame lost | at least 99%, no hold-class frame lost | `make test` (`hub_saturation`, a known failure) |
| Gate accuracy: start after the gate opens | 11.0 ns in 8 of 10 windows, 16.0 ns in 2 | 0 to 12.8 ns | `make test` (`hub_gate_accuracy`, a known failure) |
| Core clock, whole hub at full size with RAM macros, ASAP7 slow corner | 320 MHz met with 164 ps to spare by the synthesis layout estimate, 1.53 M cells, 360 k registers | 320 MHz | `make synth` |
| Line and branch coverage of `rtl/` (incomplete run, 11 of 32 top-level tests missing) | 96.8% of lines, 93.0% of branches | 90% each | `make coverage` |
| Mutants | 28 of 30 rows killed by their catching tests, 2 survivors listed below | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| Formal proofs | FIFO, asynchronous FIFO, arbiter and SECDED proved in full; one credit pair bounded at depth 4 | | `make formal` |
| Protocol models | link messages (6.7 M states), drain (2.6 M), link-domain reset (2.8 M), credit pipeline (382 k) and replay pipeline (37 k) states, no error | each under five minutes | `make model` |

## Known issues

Tests named in `dv/known_failures.txt` fail without failing the run. Each is
listed here with its reason, together with missed targets and features not
yet built.

| Item | Reason |
|---|---|
| `hub_saturation` | The worst endpoint port sends 97.98% of what it is allowed, short of 99%. The cause is not found yet. |
| `hub_gate_accuracy` | Two of ten gated first frames start 16.0 ns after the gate opens, 3.2 ns over the 12.8 ns limit. |
| `hub_txts` | Transmit stamps come 10 to 16 ns before the start word leaves a link and about 10 ns before an uplink start character. The specification does not yet say which pin edge a stamp refers to. |
| `hub_link_down` | Passes with its fixed seed, but left 50 copies pending once when the whole run was shifted by 1 ns. Not narrowed down. |
| Mutants m01 and m18 | Both sit in the port event hub, which only the top level reaches, and both survive their top-level tests (`hub_link_down`, `hub_link_errors`). The port event rows are left out of the CI run until tests that catch them exist. |
| Preemptable put-back | A preemptable copy cut by its gate closing, or one that misses its window, is not aborted and requeued as the specification describes. The link has no gate-close abort, and it applies a hold when the event arrives rather than at its time tag. |
| Queue link double fault | When both coded copies of a queue link entry fail, the queue is cut at its head and the lost copies keep their frames live, so their cells are never freed. |
| Credit clamp after an over-return | The formal proof found that a clamp to the receive space followed by a give-back leaves the credit in hand above the space by the cells given back. This follows an over-return error only. |
| Admission thresholds | The thresholds window (0x1200) is not built. Reservations and alpha are per class constants, not per port and class registers. |
| Cell error test hook | The specification gives no way to inject a cell double-bit error at the ports, so poisoning is tested in the unit testbenches only. |
| Coverage | `make coverage` runs outside CI, because the Verilator build of the hub takes 10 to 40 minutes. The figures above are from an incomplete run. Test plan cover points are not collected yet. |
| Formal | The credit pair is proved only to depth 4 under an assumption on the endpoint. |
| Protocol model | The link message model runs with one fault of any kind. With two faults it showed no error in 19 minutes outside `make model`, and its drain run with two faults did not finish. |
| Layout | `make pnr` is not built. Layout was tried unit by unit at reduced size (FDB, buffer manager and statistics reached GDS with no router DRC violation). No equivalence check or gate-level simulation of a netlist has run. |
| Synthesis margin | Synthesis trades spare time for area, so most units end near zero estimated slack at the default aim. The script aims at 95% of each period to keep margin for layout. |
| Verilator | The top-level testbench builds and runs in Verilator (five tests run), but CI runs it in the simulator only. |
| Endpoint receive latency | A 64-byte express packet leaves the link receiver about 30 core cycles after its terminator, against 8 in the architecture's budget. The end-to-end target is still met. |
