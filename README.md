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
  64-byte boundaries, start windows, poisoned copies ended by an abort,
  preemption hold and release applied at their time tags, and the put-back of
  a preemptable copy whose gate closes or whose window passes (abort, credit
  give-back, resend from its start in a later window). A link frame is written
  into the port crossing as it arrives and published at its check, and each
  port counts its own copies once, as sent or as dropped with its reason.
- Credit manager: per endpoint and class cumulative grant and consumption
  counts with clamping, credit-sync repair and give-back, periodic hub syncs,
  and the hub's own grants with promised cells and descriptors for admission.
- Uplink MACs on 64-bit XGMII: start in lane 0 or 4, FCS check and generation,
  runt and oversize drop, deficit idle count, R-tag removal and insertion with
  a configurable EtherType, receive and transmit timestamps at the 802.1AS
  message timestamp point, link fault signalling.
- Host AXI4-Stream port with timestamp sideband and directed transmit, held
  back by the unpromised cell and descriptor pools.
- Core at 320 MHz: 19 ingress contexts with cell assembly, VLAN and PCP
  parsing, a four-way hashed FDB of 4,096 entries with learning, aging, static
  and multicast entries and VLAN member sets, per-stream filters, gates, SDU
  checks and two-rate meters, 802.1CB sequence generation, recovery and latent
  error detection, dynamic thresholds per port and class (thresholds window),
  a commit pipeline at one frame per cycle, the shared buffer manager
  (two-bank cell RAM with SECDED, chains, reference counts, free walk, leak
  audit, init sweep), 88 egress queues with a second coded copy of every queue
  link and a tag sweep that releases the copies behind a queue cut,
  802.1Qbv gate control lists with guard band and swap, credit-based shapers
  on the projected timeline, preemption holds, put-back to the queue heads,
  and egress readers that poison a copy on an uncorrectable cell error.
- PTP time base with fractional rate adjust and step, a free-running local
  time for windows and shapers, and copies of both in every port domain.
- APB4 registers, 64-bit statistics, sticky errors with first-error capture
  (port-down included) and one interrupt.

The interface is specified in `doc/interface.rst` and the design is explained
in `doc/architecture.rst`. `doc/design_review.rst` lists the review findings
and the tests that cover them, and `doc/signoff.rst` the synthesis, layout,
equivalence and netlist results. The register header for software is
`sw/ptl_hub_regs.h`.

This is not release 1.0 yet. Every feature of the first release is built and
tested at the top level and every target of the requirements has a measured
figure, but two saturation tests fail (a drain that does not finish and the
pool promise check), line and branch coverage is not yet in CI, four block
proofs are not closed and the hub has not been laid out whole (see Known
issues).

## Building and testing

The test command, which CI runs, is:

```
make lint test elab mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on `rtl/ptl_hub.f` |
| `make test` | the unit tests of `dv/tests.list` and the top-level tests of `dv/top/tests.list` in the simulator |
| `make elab` | the whole design read by synthesis, refusing latches, loops and undriven or multiply driven nets |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its catching test |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | every unit and top-level test again in Verilator, gated at 90% of the lines and branches of `rtl/`, with the test plan's cover points reported bin by bin (outside CI, see Known issues) |
| `make test-long` | the long ring and saturation runs of `dv/top/tests_long.list` (outside CI) |
| `make model` | the Murphi models of the link retry and credit protocol (outside CI) |
| `make synth` | synthesis of the whole hub at full size with RAM macros, timed at the slow corner (outside CI) |
| `make pnr` | layout of each block with its report check and the equivalence of its routed netlist (outside CI) |
| `make gatesim` | `hub_smoke` with unit netlists in place of their RTL, started from X (outside CI) |

The commercial tools behind these targets, their versions and commands are
described in `tools/README.rst`. `make coverage` measures no toggle or
expression coverage and does not count the testbench. Assertions run in it
but are not counted.

## Measured results

Only figures that were measured are listed, each with the target that
measured it. The `make test` figures are those of the last full CI run.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Express latency, single copy on an idle link | 63.4 to 72.4 core cycles | 160 core cycles | `make test` (`hub_latency_express`) |
| Express latency, eighth copy of an eight-way fan-out | 82.9 to 86.9 core cycles | 160 core cycles | `make test` (`hub_latency_express`) |
| Express latency behind a preemptable frame, from the last ingress byte | up to 132.6 core cycles (414 ns) | 160 core cycles plus 128 link byte times (909.6 ns) | `make test` (`hub_latency_express`) |
| Back-to-back 64-byte frames out of each uplink, and out of the host port | 100.0% of line rate | at least 99% | `make test` (`hub_line_rate`) |
| Back-to-back 64-byte frames into the host port | 9 host clocks a frame | line rate of a 10 Gb/s port (10.5 clocks) | `make test` (`hub_line_rate`) |
| Shaped class of 64-byte frames on an uplink | 2.504 Gb/s for an idle slope of 2.500 Gb/s, within idle slope times time plus hiCredit in every window | 802.1Qav | `make test` (`hub_cbs`) |
| Saturation, 1 ms of traffic on three seeds: each port's share of what its gates allow | every port at least 100.00% on all three seeds, no hold-class frame lost. `hub_saturation_2` then fails its drain (see Known issues) | at least 99%, no hold-class frame lost | `make test` (`hub_saturation`, `_2`, `_3`) |
| Gate accuracy, first transmission after the gate opens | 1.4 to 7.7 ns on uplink 8 and endpoint link 5 over 108 to 110 windows each, later frames 0 to 12.8 ns after the end of the frame before, counted in port clocks | 0 to 12.8 ns | `make test` (`hub_gate_accuracy`) |
| Timestamps against their timestamp points | receive -2.8 to 4.5 ns, transmit -2.0 to 5.0 ns | within 6.4 ns | `make test` (`hub_txts`) |
| Preemption hold at its time tag | the preemptable stream stops at most 146.9 ns after the tag, the express frame starts 0 to 6.2 ns after its window opens | 224 ns plus one link clock, 12.8 ns | `make test` (`hub_hold_timing`) |
| Cell rate, 65-byte frames on all ten ports with a full-rate host | 143.5 M cells/s written (89.7% of the cell slots), no drop on any port, two audit sweeps finished | no drop on the network ports | `make test` (`hub_cell_rate`) |
| Recovery, four hubs and a tool controller in a ring, 1e-5 bit error rate on the links, 5% of credit returns dropped, one ring direction cut | every stream delivered exactly once and in order, errors reported, every cell and descriptor free after traffic | as stated | `make test` (`hub_recovery`, 342 us, and `hub_recovery_full` and `hub_recovery_tool_cut` with all eight links of each hub, background traffic, bit errors in both ring directions and a cut next to the tool controller), `make test-long` (`hub_recovery_long` and `hub_recovery_full_long`, 1.2 ms) |
| Endpoint receive latency, terminator to the packet leaving the link receiver | 4.1 core cycles | 8 core cycles in the architecture's budget | `make test` (`hub_rx_latency`) |
| Core clock, whole hub at full size with RAM macros, ASAP7 slow corner | 320 MHz met with 169 ps to spare by the synthesis layout estimate, 1,545,853 cells, 360,849 registers, 471 RAM macros | 320 MHz | `make synth` |
| Layout, unit by unit | 23 blocks routed to GDS with no router DRC violation and no negative slack at either corner. The link, both forms of the port crossing, the FRER unit and its counter, the MAC, the port events and the statistics were laid out again on the current RTL. The scheduler was laid out whole on an earlier tree (429,764 cells, setup slack 39.6 ps at the slow corner, hold slack 7.4 ps at the fast corner), as was the credit manager (103,674 cells). FDB, statistics, buffer manager and queue manager at reduced sizes. Seven blocks changed after their layout (see Known issues), and the sign-off document names the commit of each layout | no violation at 320 and 156.25 MHz | `make pnr` |
| Equivalence of routed netlists | 19 blocks proved, each with the x of the reference matched. The queue manager, egress and scheduler give no answer with the x of their reads past the end of an array matched, and are proved only with that x as don't care, a weaker check that is not counted. The credit manager gives no answer either way | every block | `make pnr` |
| Netlist simulation from X | the whole hub netlist (1,692,625 cells, each unit synthesized once per parameter set) passes `hub_smoke` on seeds 1 and 2 with every control output known after reset, on the tree before the last link, admission and port count changes | the whole hub | `make gatesim` (settings in `tools/README.rst`) |
| Mutants | 30 of 30 rows killed by their catching tests, none waived | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| Formal proofs | full proofs of the FIFO, asynchronous FIFO, arbiter, SECDED (13 and 64 bits), the credit pair (clamp and rules) and the free cell list. Bounded proofs of queue order (depth 14), queue order with put-backs (depth 12), FRER at most once and in order (depth 24, and depth 28 across recovery resets) and the link crossing FIFO that publishes whole frames, with its store in one bank and in two (depth 20 each) | | `make formal` |
| Protocol models | link messages (6.7 M states), drain (2.6 M), link-domain reset (2.8 M), credit pipeline (382 k) and replay pipeline (37 k) states, no error | each under five minutes | `make model` (not rerun after this release's link changes) |

Line and branch coverage is measured by `make coverage`, which runs outside
CI. The last complete run, on a tree from before the last changes of this
release, gave 98.6% of the lines and 97.1% of the branches of `rtl/` against a
gate of 90% each, and hit 57 of the 95 cover bins.

## Known issues

Tests named in `dv/known_failures.txt` fail without failing the run. Each is
listed here with its reason, together with missed targets, unfinished
sign-off steps and weaknesses found by the tests or by reasoning.

| Item | Reason |
|---|---|
| `hub_saturation_2` | After the fix of the admission stall below, the drain at the end of this run fails: 2 ms after traffic stops, 28 class 0 copies to endpoint link 5 are still queued in the hub while the link is idle with credit in hand. The same run from a scratch copy of the testbench with a 20 ms drain window passed, every copy delivered and nothing lost, so the copies do leave, but the queue sits idle for a long time while its link has credit. The cause (a gate, a shaper or the scheduler) was not found. The test's 2 ms drain window is left as it is. |
| `hub_saturation_pool` | The same saturation run with the credit promise checked in every cycle. The free cells fall below the cells promised to the endpoints (lowest -107 on seed 22, -109 and -64 on the other seeds), because frames still being received, uplink frames within their reservation and drop-class copies within their egress reservation take cells without regard to the promise. The descriptors keep their promise (lowest 2,249 unpromised). No hold-class frame was lost in these runs. The promise is not kept by construction. |
| `hub_late_express` | Express copies on link 0 whose class 7 window is 276 ns long, for a 60-byte packet that projects to 256 ns. The specification now gives the fit check's margin (a frame is always eligible when its gate is open 48 ns longer than its projected time plus the guard band), so these copies wait for a window that never fits and are neither sent nor counted, while the test expects each to be sent or counted late. A frame that fits no window of its class blocks its queue. |
| `credit`, `credit_x`, `hub_reset_core`, `hub_recovery` | Listed because they failed in the Verilator run of `make coverage`. Their causes were fixed since (an unfair descriptor share that starved hold classes late in the scan, grants and syncs of a link that is down taken after a core reset, and ring bit errors drawn from the shared random sequence), and all pass in the simulator, but no coverage run on the current tree has confirmed them. |
| Admission stall, fixed | Admission made a frame's first enqueue wait for its reference count but flagged the first destination step instead of the first admitted copy, so a drift in a 3-bit counter could stop every ingress port for good after a few milliseconds of saturation. This overflowed uplink crossings and took endpoint links down through their replay limit. Fixed and tested by `hub_admit_first_dropped`. The long saturation run (`make test-long`, `hub_saturation_long`) was not rerun to its end on the fixed tree, and no run has yet reached 10,000 frames on every port, because the endpoint links receive only 100 to 200 frames per millisecond under saturation. |
| Coverage outside CI | The coverage build is now about ten times faster (one C++ function per test, one process for the APB master), but a full run on a loaded machine still took 92 minutes, and at the current build settings it needs an estimated 25 to 30 minutes on this 8-core machine and about 80 minutes on a 2-core one. In that run three tests failed only in Verilator: `hub_putback_windows` (class 0 sent 98.96% of what its windows allow), `hub_saturation_2` (order errors and stuck copies, likely the admission stall fixed since) and `hub_port_down_lookup` (6 routeless drops for 8 frames). None was analysed. The rest of CI (lint, test, elab, mutants, formal) took 22 minutes in a clean clone on this machine. |
| Cover points | 57 of 95 bins were hit in the last coverage run, on a tree without the new error, drop, gate, shaper, preemption and recovery-window tests, which were written for most of the 38 missed bins and checked in the simulator through the visible counters. The uplink FIFO overflow bins and `ERR_LEAK` cannot be reached from the ports. `DROP_LATE` on a link waits on `hub_late_express`. The FRER reset by frame cannot be told from a reset by the sweep at the ports. |
| Equivalence | The queue manager, egress and scheduler read past the end of arrays that are not 2^n deep (4, 22 and 2 places), and their proofs give no answer while that x must match. Arrays of 2^n entries or a default on those reads would let them close. The credit manager's proof gives no answer. Blocks with several clocks are proved with the checks of clock pulses and crossings switched off. |
| Layout | The hub has not been laid out whole. The scheduler, admission, the credit manager, ingress, the buffer manager, the host port and the queue manager changed after their layouts and proofs, which were not rerun. Hold slack at the fast corner is 7.4 ps on the scheduler and 8.8 ps on the queue manager. `make synth` was not rerun after the link crossing began to publish whole frames. Until the store of that crossing was split into two banks, synthesis stopped at it, a 4,672-bit memory built from registers. |
| Netlist simulation | Only `hub_smoke` runs on the whole hub netlist, and that netlist keeps one copy of each unit per parameter set. The netlist of the default `make synth` was not simulated. `frer_psfp_commit_ready` is unknown from 3.46 us in the netlist run, which looks harmless but was not proved. |
| State in flops | The FRER flight queue is behind the RAM wrapper as two circular queues, but at eight entries both stay under 4,096 bits and are built in flops, which costs 1,835 more registers than before. |
| Gate window margin | The start window is carried in 8 ns units, and the fit check asks for the projected time plus 32 ns, so up to 48 ns of a window can go unused. |
| Port counts | A copy spoiled by an uncorrectable replay RAM word is reported only by its error. A host frame cut when the core goes down is not counted. A waiting uplink copy discarded for a received fault counts as `DROP_LATE`. The aborted attempt of a put-back copy uses the wire but is not charged to its shaper. |
| Queue cut sweep | A queue cut seven times during one sweep is held until the sweep ends, up to about 77 us. A copy behind a cut whose own tag is uncorrectable keeps its cells until a core reset. |
| Stream class mode | The hub takes a copy's express class from the egress link's `PORT_CLASS_MODE`, while one sentence of the specification names the ingress port. The tests set every port the same. |
| Ingress random start | `ingress_x` failed once while its cases were being reordered. Each case passes alone and the committed order passes. The cause was not found. |
| Formal | No proof injects queue link faults. At one or two entries the FRER flight queue fits in its output registers, so neither FRER proof reaches its RAM path. The link crossing FIFO is proved to depth 20 only. The asynchronous FIFO and 64-bit SECDED proofs sit near their 120 s limit on a loaded machine. |
| Protocol model | The models were not rerun after the put-back, timed holds, the control block order and the receive crossing changed the link, and the link message model runs with one fault of any kind. |
| Ring test scope | The tool controller model never answers a cut with a remote fault, the ring testbench sends nothing into the host ports, and the CI lines damage about one frame per channel direction before the errors stop. |
| Cover module | The cover module reaches into the RTL by hierarchical path and copies some encodings, so a renumbered code would misfile bins without an error. |
