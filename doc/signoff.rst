Sign-off
========

The hub is signed off on the ASAP7 PDK in four steps, each run by its own
make target outside CI. Synthesis takes the whole hub at full size. Layout
takes it unit by unit, because the full hub is about 1.8 M cells, far past
what one layout run can take, and the units with large RAMs are laid out at
reduced depths. Each routed netlist is then proved equal to its RTL, and the
synthesized RTL runs one top-level test at gate level. The tools behind each
target and their versions are listed in the Tools document, section Versions.

Every figure below names the target that measured it.

Constraints
-----------

All steps read one constraints file, ``syn/ptl_hub.sdc``, which times the hub
and each unit alone. A unit is clocked by ``clk`` at the core rate, or at the
port rate when it holds the port side of a crossing.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Ports timed against it
   * - ``core_clk``
     - 3,125 ps (320 MHz)
     - ``core_rst_n``
   * - ``link_clk[i]``, ``xgmii_clk[j]``, ``host_clk``
     - 6,400 ps (156.25 MHz)
     - the PCS, XGMII and AXI4-Stream ports of that port
   * - ``apb_clk``
     - 10,000 ps
     - APB4 and ``irq``

Every input and output has its own minimum and maximum delay. Logic outside
takes at most 30% of the period on either side (the maximum delay) and holds
an input for at least 5% of it (the minimum input delay). An output must stay
valid 50 ps past the edge for the hold time of the receiver and the skew
between the blocks (a minimum output delay of -50 ps). The setup uncertainty
is 60 ps and the hold uncertainty 10 ps.

There are two timing exceptions, each with its reason in the constraints file.

Every clock is asynchronous to every other, and data crosses only through the
synchronizers and gray-coded FIFOs of the port crossings. These paths are not
cut but bounded. Every path from one clock to another has a maximum delay of
one period of the capturing clock (``set_max_delay -ignore_clock_latency``,
which leaves the clock tree latencies out, the same as a data-path-only
bound) and no hold check. The bound covers the bits of each gray-coded FIFO
pointer, which must reach the synchronizer within one capture clock of each
other, and the data that a synchronized request announces, which must settle
before the request is seen. That data is the published pointer of the link
ingress FIFO, the time snapshot, the held port and global settings, the APB
address and data, and the FIFO storage behind its read mux.

No path from a reset input is timed, because resets are asserted
asynchronously and released through a reset synchronizer. The synchronized
reset tree inside the block is timed once the layout has built it.

Synthesis
---------

``make synth`` synthesizes the whole hub at full size at the slow corner (RVT,
SS, 0.63 V, 100 C), with every RAM over 4,096 bits mapped to the PDK's macros.
The units stay modules in the netlist, so that they can be counted one by one.
The figures below are for the tree of ``6007613``, which holds every RTL
change of this round since the last run on ``1be9641``. The run took 7
minutes on 2 threads (``NUM_CORES=2``), with 12 minutes of processor time,
and peaked at 9.7 GB, while the load average of the 8-core machine stayed
between 2 and 6.

An earlier run on ``2fbb6ee`` with the same thread count was stopped by the
machine for lack of memory after 7 minutes, at 6.4 GB, while other jobs held
most of the 24 GB. No figure here is of that run.

The release tree differs from ``6007613`` only in the sweep hold of FRER and
the learning rule of admission. ``make synth`` on ``011386a``, whose RTL is
that of the release, met 320 MHz by the layout estimate with 193 ps to spare,
with its latest path in the time base (``time_q`` to ``time_wrap``), in
1,755,607 cells, 382,950 registers and 851 macros. Under ideal clocks the same
free list net as below misses by 10,743 ps. That run took 8 minutes and
10.8 GB at a load average of about 8. The tables of this section are of
``6007613``.

``make synth`` on ``a353a36``, the tree with the uplinks first at the commit
pick, met 320 MHz by the layout estimate with 194 ps to spare, with its
latest path in the gate unit of the scheduler (``now_lin`` to
``u_cbs.zero_at``), in 1,763,061 cells, 382,970 registers and 851 macros. At
156.25 MHz the host crossing to ``s_axis_tready`` has 2,517 ps to spare, and
under ideal clocks the free list net misses by 10,453 ps as below. The run
took 9 minutes and 10.4 GB at a load average of about 11. Two earlier tries
of it on the same tree were stopped by the machine for lack of memory at
10.3 GB while a CI run and netlist simulations held the rest, and no figure
here is of them. The runs on ``b2fbd0d`` (175 ps) and ``fbfadd0`` (152 ps)
were of trees whose commit pick changed again after them.

``make synth`` on ``a932a22``, whose RTL is that of this tree with the
lossless statistics, the copy gate of the commit pick and the put-back turns,
met 320 MHz by the layout estimate with 85 ps to spare, with its latest path
in the grant unit of the credit manager (``promised_cells`` to
``released_desc``), in 1,777,689 cells, 385,595 registers and 851 macros
(738,435 um²). The closest path that the estimate lists is new, in the pick
of the drop accumulators of the statistics unit (``pick_valid`` to
``pick_reason``), with 15 ps to the 95.2% aim. At 156.25 MHz the host
crossing to ``s_axis_tready`` has 2,517 ps to spare, and under ideal clocks
the free list net misses by 10,425 ps as below. The run took about 37
minutes and 10.4 GB (1,265 s of processor time) beside a CI run, at a load
average of about 18.

Synthesis times its netlist in two ways. The layout estimate (the summary
line of the log, with its paths in ``estimate.txt``) adds wires, a clock tree
and the buffers that layout will put on high fan-out nets, and it aims at
95.2% of each period. The ideal-clock report (``results.txt``, ``paths.txt``
and ``ends.txt``) times the netlist as it goes to layout. Only very wide nets
count as buffered there, so a net to a few dozen pins is timed as one gate
driving them all.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Measured by
   * - Cells, with registers and macros
     - 1,759,103
     - ``make synth``
   * - Registers
     - 382,944
     - ``make synth``
   * - RAM macros
     - 851
     - ``make synth``
   * - Area
     - 735,762 um²
     - ``make synth``
   * - Worst slack by the layout estimate
     - 225 ps (``core_clk``)
     - ``make synth``
   * - Worst slack under ideal clocks
     - -10,204 ps (``core_clk``), explained below
     - ``make synth``
   * - Total negative slack under ideal clocks
     - -10,663,056 ps
     - ``make synth``

The macro count rose from 535 on ``1be9641``, in the buffer manager (212 to
416) and the queue manager (80 to 192). Their descriptor RAM, free descriptor
list and queue link RAMs now have a read and a write port, and the wrappers
build such a RAM from register file macros, which hold at most 128 words of
64 bits. The queue manager also keeps the queued bit of each descriptor in
flops now, which adds 8,192 registers.

The next table gives the worst path of each clock that the two reports show.
The layout estimate lists only four paths of each kind for the whole hub
(register to register, register to output, input to register), and its slacks
are taken against the aim, which holds back 150 ps of the core period. Its
four register-to-register paths are all in gate track 0 of the scheduler.
The ideal-clock report also gives the worst path to each clock
(``clocks.txt``), so every clock of this run has one. At 156.25 MHz the
least slack of either report is 1,463 ps, in the crossing of link 5 under
ideal clocks.

.. list-table::
   :header-rows: 1

   * - Clock
     - Report
     - Slack
     - Worst path
   * - ``core_clk``
     - layout estimate
     - 75 ps against the aim, 225 ps against the period
     - ``now_s1[0]`` to ``offset_s2[31]`` of gate track 0
       (``u_gate.g_track[0].g_net.u_track``), inside ``ptl_sched``
   * - ``core_clk``
     - ideal clocks
     - -10,204 ps
     - ``u_walk.link_data_q[10]`` to ``wdata_in[33]`` of the first free-list
       macro (``u_freelist.u_list``), inside ``ptl_bufmgr``
   * - ``host_clk``
     - layout estimate, register to output
     - 2,598 ps
     - ``g_in_words.ingress_fifo.rd_ptr_sync.stage[11]`` of the host crossing
       (``u_host_xing``, a ``ptl_port_xing``) to ``s_axis_tready``
   * - ``host_clk``
     - layout estimate, input to register
     - 2,853 ps
     - ``m_axis_tready`` to ``u_out.u_copy_stats.lane_count[31]`` of
       ``ptl_host``
   * - ``host_clk``
     - ideal clocks
     - 1,598 ps
     - ``time_copy.copy_time[1]`` to ``time_copy.copy_time[72]`` of the host
       crossing
   * - ``link_clk[7]``
     - layout estimate, register to output
     - 3,808 ps
     - ``u_tx.u_frame.pcs_tx_data[2]`` of link 7 (``ptl_link``) to
       ``link_tx_data[114]``
   * - ``link_clk[i]``
     - ideal clocks
     - 1,463 ps on link 5, up to 1,722 ps on the others
     - ``time_copy.copy_time[1]`` to ``time_copy.copy_time[69]`` of the
       crossing of link 5 (``g_link[5].u_xing``)
   * - ``xgmii_clk[j]``
     - ideal clocks
     - 1,544 ps on uplink 1, 1,590 ps on uplink 0
     - ``time_copy.copy_time[1]`` to ``time_copy.copy_time[69]`` of the
       crossing of uplink 1 (``g_uplink[1].u_xing``)
   * - ``apb_clk``
     - ideal clocks
     - 6,409 ps
     - ``apb_paddr[2]`` to ``apb_prdata[0]`` of ``ptl_regs``

The figures per unit come from the same run. ``ptl_sched`` contains the gate
walkers (``ptl_gate``) and the shapers (``ptl_cbs``), and ``ptl_port_xing``
is the clock crossing of each port, with its reset synchronizers. The top
level holds the thresholds window (``ptl_thresholds``) and the host loss unit
(``ptl_host_loss``), which are not kept as units, and 14 reset synchronizers.
One brings the core reset to the host clock for the host state that a reset
of the host domain must keep, and one releases the APB reset on
``apb_clk``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Registers
     - RAM macros
   * - ``ptl_sched``
     - 1
     - 469,593
     - 97,217
     - 40
   * - ``ptl_port_xing``
     - 11
     - 374,127
     - 102,956
     - 0
   * - ``ptl_link``
     - 8
     - 221,455
     - 46,360
     - 48
   * - ``ptl_credit``
     - 1
     - 151,216
     - 12,858
     - 0
   * - ``ptl_ingress``
     - 1
     - 115,140
     - 28,937
     - 0
   * - ``ptl_eqm``
     - 1
     - 78,411
     - 15,339
     - 192
   * - ``ptl_egress``
     - 1
     - 72,904
     - 20,886
     - 0
   * - ``ptl_stats``
     - 1
     - 50,698
     - 12,809
     - 136
   * - ``ptl_admit``
     - 1
     - 48,071
     - 6,750
     - 0
   * - ``ptl_frer``
     - 1
     - 35,951
     - 9,988
     - 4
   * - ``ptl_bufmgr``
     - 1
     - 29,231
     - 4,406
     - 416
   * - ``ptl_xgmac``
     - 2
     - 28,302
     - 4,144
     - 0
   * - ``ptl_psfp``
     - 1
     - 21,857
     - 5,741
     - 5
   * - ``ptl_port_events``
     - 1
     - 20,033
     - 4,776
     - 0
   * - ``ptl_fdb``
     - 1
     - 12,338
     - 2,719
     - 10
   * - ``ptl_regs``
     - 1
     - 6,211
     - 1,501
     - 0
   * - ``ptl_timebase``
     - 1
     - 5,763
     - 1,232
     - 0
   * - ``ptl_host``
     - 1
     - 2,620
     - 688
     - 0
   * - ``ptl_parser``
     - 1
     - 760
     - 122
     - 0
   * - ``ptl_count_sampler``
     - 1
     - 729
     - 137
     - 0
   * - ``ptl_irq``
     - 1
     - 626
     - 77
     - 0
   * - ``ptl_frer_count``
     - 1
     - 123
     - 29
     - 0
   * - top level, thresholds window, host loss unit and reset synchronizers
     - 1
     - 12,944
     - 3,272
     - 0

Negative slack under ideal clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every one of the 200 worst endpoints of the ideal-clock report is a write data
pin of a register file macro (``fakeregfile_128x64``) on ``core_clk``, and
each sits on a net that fans out to 64 macro pins.

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Macros
     - Endpoints among the 200
     - Worst slack
     - Where the data comes from
   * - free list (``u_freelist.u_list``)
     - ``ptl_bufmgr``
     - 32, two 19-bit words to a row
     - 192, check bits 14 to 16 of both words (``wdata_in[14]`` to
       ``wdata_in[16]`` and ``wdata_in[33]`` to ``wdata_in[35]``), in every
       macro
     - -10,204 ps
     - the free walk (``u_walk.link_data_q``), through the SECDED decoder
       and encoder
   * - descriptor RAM (``u_desc.u_desc``)
     - ``ptl_bufmgr``
     - 192, 64 banks of three macros
     - 8, ``wdata_in[7]`` of the second macro in banks 0 to 7
     - -9,332 ps
     - the descriptor write FIFO of admission (``u_descwr_fifo`` of
       ``ptl_admit``), through the check-bit encoder

The owner RAM of the buffer manager, which held 8 of the 200 on ``1be9641``
at -9,051 ps, is not among them this time, so each of its pins has -9,332 ps
or more. The descriptor RAM is new among them. It now has a read and a write
port and is built from register files in 64 banks (see above).

The worst path starts and ends inside ``ptl_bufmgr`` and crosses no other
unit. ``paths.txt`` gives it stage by stage as follows (loads in fF, times in
ps).

.. list-table::
   :header-rows: 1

   * - Cells
     - Kind
     - Fan-out
     - Load
     - Slew
     - Delay
     - Arrival
   * - 1, launch at ``u_walk.link_data_q[10]``
     - DFFHQNx1
     - 4
     - 4
     - 66
     - 96
     - 96
   * - 2 to 9
     - two INVx1, AO32x1, two FAx1, XOR2x2, AND4x1, AO332x1
     - 1 to 7
     - 1 to 6
     - 26 to 118
     - 718
     - 814
   * - 10
     - AO32x1
     - 34
     - 176
     - 2,481
     - 1,161
     - 1,975
   * - 11
     - AND2x2
     - 2
     - 2
     - 90
     - 265
     - 2,240
   * - 12
     - AO221x1
     - 66
     - 15
     - 216
     - 219
     - 2,459
   * - 13 to 15
     - XOR2x2, XNOR2x2, XOR2x2
     - 2, 2, 1
     - 4, 4, 2
     - 39, 33, 23
     - 205
     - 2,664
   * - 16, check bit 14 of the second word
     - FAx1
     - 64
     - 348
     - 9,243
     - 10,555
     - 13,219

The required time is 3,015 ps, so the slack is -10,204 ps. Nearly all of the
delay is the last stage. The full adder cell that gives the check bit drives
64 pins and 348 fF on its own, so it takes 10,555 ps and its slew reaches
9,243 ps. Before it, cell 10 drives 34 pins (176 fF) and takes 1,161 ps
for the same reason. The descriptor path ends the same way, at a full adder
whose net goes to one pin in each of the 64 banks. The report lines of the
free-list path from the runs of ``6b31620`` and ``1be9641`` are kept with the
tools (Tools document, section Synthesis). On ``1be9641`` the same path ended at the overall parity
(``wdata_in[37]``) with -10,621 ps, behind a full adder of the same load.

We ruled out the macro's Liberty. The macro libraries are in ns and pF, and
synthesis converts them. The required time of 3,015 ps is the period of
3,125 ps less the setup uncertainty of 60 ps and the setup of 0.050 ns that
the Liberty gives for ``wdata_in``. The 348 fF on 64 pins is the 0.005 pF pin
capacitance of the Liberty and about 0.4 fF of wire for each pin. Nor is it a
gap in the constraints, because launch and capture are one ``core_clk`` cycle
apart and no exception touches the path.

The logic behind the path is real, and it fits the cycle once the net is
buffered. It is one step of the free walk: the link entry of the last cell is
decoded, taken as the next cell, put through the push select of the free list
and encoded again. We synthesized the buffer manager and the queue manager
of ``6007613`` alone, once as they are and once with synthesis building the
buffer trees itself for nets to four or more data pins. The netlist of such a
run is only for this look, because layout builds its own trees.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack under ideal clocks
     - Slack of the path to the macro
     - Slack by the layout estimate
   * - ``make synth-unit UNIT=bufmgr``
     - -10,927 ps
     - -10,927 ps (free list, overall parity of the second word)
     - 208 ps
   * - ``make synth-unit UNIT=bufmgr SYNTH_PARAMS='-buffer_pins 4'``
     - -179 ps
     - 565 ps or more (free list), 306 ps (descriptor RAM)
     - 163 ps
   * - ``make synth-unit UNIT=eqm SYNTH_PARAMS='-buffer_pins 4'``
     - -168 ps
     - -3 ps or more (every RAM)
     - 161 ps

With the trees in place, no pin of the free list is among the 200 worst
endpoints of the buffered run of the buffer manager, which end at 565 ps. The
descriptor RAM's pins there have 306 ps or more, from the unit's input
``admit_bufmgr_descwr``. In the buffered run of the queue manager no macro pin
is among the 200, which end at -3 ps. The layout estimate counts these
buffers, which is why it meets the core clock. So the -10,204 ps of the hub
run is load left to layout, not a path that the RTL must change.

The worst paths that remain in the two buffered runs are load and unit budgets
as well. In the buffer manager it is -179 ps at
``u_frame.frame_audit_sweeps[31]``, whose first two nets, from
``u_frame.stage_b_valid_q``, drive 111 and 78 logic pins and take 579 ps. The
queue manager's -168 ps starts at its input ``sched_eqm_deq_queue``, which a
unit alone gets with 30% of the period spent outside.

Note that no layout has timed the full-size trees yet. The buffer manager is
laid out with 1,024 cells, where the free list has 4 macros and a data bit
goes to 8 pins instead of 64, and the queue manager with 1,024 descriptors.
The total negative slack of the hub run also holds endpoints past the 200 that
``ends.txt`` lists, which this run does not show one by one.

State arrays in flops
~~~~~~~~~~~~~~~~~~~~~

The wrappers map an array to macros only above 4,096 bits. We listed every
register array of more than about 1,000 bits from the register record of each
unit synthesized alone (``make synth-unit``), and the register record of the
hub run on ``6007613`` adds the queued bits of the queue manager. That is the
one array over 4,096 bits that is left. The others are either under the limit
or have to be read in parallel, which a RAM can't do.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Bits
     - Copies in the hub
     - Why it stays in flops
   * - ``ptl_frer``
     - flight queue, frame part (``u_send_queue``) and update part
       (``u_report_queue``)
     - 2,424 and 2,000
     - 1
     - Behind ``ptl_ram_1r1w`` and each under the limit. See below.
   * - ``ptl_eqm``
     - queued bit of each descriptor (``u_tag.queued_q``)
     - 8,192
     - 1
     - A clear and a set can each write a bit in the same cycle while the
       sweep reads one, and reset clears every bit.
   * - ``ptl_port_xing``
     - storage of each word FIFO of a clock crossing
     - 2,336
     - 22
     - Written and read under two clocks, and the wrappers have no
       two-clock RAM.
   * - ``ptl_port_xing``
     - ingress FIFO of a link crossing, which publishes whole link frames
       (``g_in_frames.ingress_fifo``)
     - 4,672, in two banks of 2,336
     - 8
     - Written and read under two clocks. Synthesis refuses a memory of
       more than 4,096 bits, so ``ptl_frame_fifo`` splits it into banks by
       the top address bit.
   * - ``ptl_eqm``
     - queue heads (``queue_head``)
     - 3,256
     - 1
     - Under the limit.
   * - ``ptl_link``
     - replay side records (``u_replay.side``)
     - 2,240
     - 8
     - Under the limit.
   * - ``ptl_psfp``
     - output FIFO
     - 2,216
     - 1
     - Under the limit.
   * - ``ptl_sched``
     - gate spans per port (``span_open``, ``span_close``)
     - 1,536 each
     - 10
     - Under the limit, and every class's interval is read in each cycle.
   * - ``ptl_ingress``
     - cell assembly buffer per context (``buf_data``)
     - 1,024
     - 19
     - Under the limit, and each context writes its own buffer in the same
       cycle as the others.
   * - ``ptl_credit``
     - counts per link and class (``tx_granted``, ``tx_consumed``,
       ``in_hand``, ``hub_granted``, ``outstanding``, ``cfg_space``)
     - 1,024 each
     - 1
     - Under the limit.
   * - ``ptl_stats``
     - counter lanes (``g_traffic_lane``)
     - 1,024
     - 4
     - Already behind ``ptl_ram_1r1w``, under the limit.

The FRER flight queue used to be one shift register of 8 entries (4,344
register bits in the unit's register record). A frame is read at the send
point and its stream update at the head, often in the same cycle, so it is now
two circular queues (``ptl_frer_queue``), each in its own ``ptl_ram_1r1w``
with two output registers. The frame part holds the commit and its sideband
(303 bits), and the update part the stream entry with the report fields (250
bits). The stream and active bit of each slot stay in flops for the hazard
check. An entry pushed while nothing older waits in the RAM goes straight to
an output register, so an idle queue adds no cycle and the unit test still
passes 1,000 frames in 1,006 cycles, as before.

At 8 entries both parts stay under the limit, so the wrapper keeps them in
flops, and the two output registers and the wrapper's read register add to
them. ``make synth-unit UNIT=frer`` gives the following, before and after the move.

.. list-table::
   :header-rows: 1

   * - ``ptl_frer`` alone
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Slack by the layout estimate
   * - shift register
     - 34,174
     - 9,518
     - 16,313
     - 191 ps
   * - two RAM queues
     - 40,556
     - 11,353
     - 17,152
     - 245 ps

So the move costs 1,835 registers and 839 um\ :sup:`2` at this depth. A part
becomes macros once it passes 4,096 bits, which takes 14 entries for the
frame part and 17 for the update part. At 8 entries the frame part would
need seven of the smallest ASAP7 register file macros (32 by 46), about
1,470 um\ :sup:`2` with their halo, which is more than the unit grew by.

Layout
------

``make pnr`` takes each block of ``syn/blocks.mk`` through synthesis at its
layout size and the stock OpenROAD flow on ASAP7, configured by
``syn/config.mk``, to a merged GDS. Setup is timed at the slow corner (WC)
and the fast corner (BC), and so is hold. The flow's last step writes a
sign-off report (``syn/signoff.tcl``), and ``syn/check_layout.py`` fails the
block on a missing section or line it cannot read, on negative setup or hold
slack at either corner, on a router DRC violation, on an unrouted net, on a
port without both a minimum and a maximum delay, and on a missing GDS. It
also fails a block with more than one clock when a path from one clock to
another is timed without its maximum delay or not timed at all, when the
worst such path of a clock pair misses its bound at either corner, or when
no path between its clocks is bounded. The report gives the worst slack of
each clock pair against its bound. The
flow runs on ``PNR_THREADS`` threads, 4 by default.

The blocks with large RAMs are laid out at reduced depths, set in
``syn/blocks.mk``. Every RAM stays above 4,096 bits there, so the same macro
tiling is exercised. For example, the buffer manager is laid out with 1,024
cells and 1,024 descriptors instead of 8,192 each. The parameters of
``ptl_irq``, ``ptl_egress`` and ``ptl_port_xing`` are those that the hub sets
on its instances, not reductions. The port crossing is laid out in two forms.
The link form publishes whole link frames to the core and has two egress
FIFOs, and the uplink form has one egress FIFO and no publishing. The host
crossing has the same parameters as the uplink form. The thresholds window
(``ptl_thresholds``), which the hub instantiates beside admission, is a block
of its own, and so is the count of host frames lost in a reset of the host
domain (``ptl_host_loss``), which sits between the host crossing and the port
events. Together the blocks hold every unit of the hub. Only the top
level itself, the reset synchronizers and wiring of about 500 cells, is not
laid out alone, and synthesis of the whole hub and the netlist simulation
cover it. Cells are counted after synthesis, before layout adds buffers and
the clock tree. Slack is the worst over all path groups.

A block is laid out again whenever the RTL it reads changes, and each row
names the commit whose tree was laid out. Every block reads the package
``ptl_pkg``, and it changed after each of the earlier layouts. For example,
the egress metadata (``eg_meta_t``) lost its express bit and its window span
grew to 11 bits in units of 4 ns, and the error kinds gained ``ERR_CONFIG``.
So every block but the credit manager and the scheduler was laid out again
on the release tree, ``6b31620``. These runs were made by ``make pnr
PNR_BLOCKS=<block> PNR_THREADS=2`` (for example ``PNR_BLOCKS=link``), each
block in its own ``PNR_DIR``, at most two layouts at a time, while other jobs
kept the machine's load average between 20 and 110. Seven blocks came out
different from their earlier layouts: ``ptl_link``, ``ptl_xgmac``,
``ptl_host``, ``ptl_port_events``, ``ptl_egress`` and ``ptl_frer``, whose own
RTL changed, and ``ptl_irq``, which keeps a status and an enable bit for
each error kind. The other blocks gave the same cells and slacks as in their
earlier layouts. ``ptl_credit`` and ``ptl_sched`` were laid out in the same
round with the boundaries of their proved parts kept (see Scheduler and
Credit manager in parts), the credit manager on ``77ea916`` and the
scheduler on ``c3b240a``. Both commits hold the RTL of ``6b31620`` and
differ from it only in the layout scripts.

The port side changed again after the release tree, and four blocks were
laid out in a later round with the same command and limits. The host port
(``ptl_host``, with ``ptl_host_in`` and ``ptl_host_out``) was laid out on
``1be9641``, and the new host loss count (``ptl_host_loss``) on ``078e11f``,
whose host RTL is that of ``1be9641``. The transmit sides of the MAC and the
link now keep a gated first start from going out before its window opens by
the core's time, and the link leaves the count of a poisoned copy to the
core. Both were laid out on ``078e11f`` as well. All four passed their report
check, and each routed netlist was proved with x matched, which covers the x
sources that the references of ``ptl_host``, ``ptl_xgmac`` and ``ptl_link``
list.

The link, the MAC and the scheduler changed once more on ``17aeda9``. The
link pads packets under 60 bytes, counts first link frames refused at their
check, takes its resend and nak counts at the wire and keeps the run time of
a gated packet that is still waiting (``ptl_link_tx_ctx``). The MAC's
receiver (``ptl_xgmac_rx``) counts a start character outside lanes 0 and 4
as a framing error. The gate unit leaves every window that passes the link
fit check room for a port clock and answers unlisted offsets with an error,
and the window stage (``ptl_sched_window``) projects link copies under 60
bytes at 60 bytes. All three were laid out on that commit by ``make pnr``
with the same command and limits, the scheduler beside the link and then
beside the MAC, at a load average of 29 to 91. The link and the MAC are
clocked at the port rate and passed their report checks, and their routed
netlists were proved with x matched (two x sources in the reference of the
link, one in that of the MAC). The scheduler misses setup at WC by 2.6 ps
and fails its report check, so ``make pnr`` stopped before its proofs. The
equivalence target (Tools document, section Layout) then proved its three
routed parts
(see Scheduler).

Twelve blocks were laid out again on ``4573447``, because their RTL changed
or because they hold paths between clocks that the constraints had not yet
bounded at their last layout. The port crossing stops each side of a
crossing FIFO at its own clock edges through a reset handshake
(``ptl_xing_reset``), keeps its settings handshake through a core reset and
ties the port's core-up signal to the egress FIFO stop, so both of its forms
were laid out. ``ptl_regs`` ignores bits 1:0 of the APB address, and
``ptl_timebase`` resets its latched time registers. ``ptl_irq`` has the RTL
of its last layout and was laid out again for its crossing bound. Egress
gives each level of its read ports a round-robin pointer of its own.
``ptl_frer`` recovers at history length 1, and neither its reset timeout nor
the hold-off timer of ``ptl_port_events`` fires early. Admission keeps the
descriptors below the host hold for frames on their way and claims released
credit, and the credit manager counts the released descriptors of each
return. The queue link RAMs of ``ptl_eqm`` and the descriptor RAM and free
descriptor list of ``ptl_bufmgr`` now have one read and one write port, and
the queue manager keeps its queued bits in flops. At the layout sizes these
RAMs map to 128 by 64 register file macros, 8 for each copy of the queue
links, 24 for the descriptor RAM and 4 for the free list, and every one of
them was placed.

The twelve layouts were made by two runs of ``make pnr`` side by side, one
of seven blocks (``make pnr PNR_BLOCKS="egress port_xing frer admit
port_events irq timebase" PNR_THREADS=2``) and one of the other five, at a
load average of 13 to 83. Every block passed its report check at 320 MHz,
156.25 MHz and the APB clock, with no router DRC violation and no unrouted
net, and every routed netlist was proved with x matched. The references of ``ptl_admit``, ``ptl_bufmgr``, ``ptl_egress``,
``ptl_timebase``, ``ptl_regs``, both forms of the crossing and the credit
grant unit hold one x source each. The longer of the two runs took 36
minutes.

The scheduler was laid out again on ``2fbb6ee``, whose scheduler RTL is that
of main, by ``make pnr PNR_BLOCKS=sched PNR_THREADS=2`` alone, at a load
average of about 50 to 85. Its RTL differs from that of ``17aeda9`` in the
serve stage, which keeps a round-robin pointer for each level, and in the
gate unit, which now selects the wire time of a 60-byte frame after the
multiply (``58d876b``). The layout passed its report check with 43.0 ps of
setup slack at WC, and ``make pnr`` proved its three routed parts with x
matched. The run took 50 minutes, of which the layout stages took 36 and
the proofs 12.

FRER was laid out again on ``27b8449``, because its recovery timeout sweep
now holds the input once ``SWEEP_GAP`` cycles (64) have passed without a
sweep token, so a steady stream of frames cannot keep a stopped stream
from being reset. The run was ``make pnr PNR_BLOCKS=frer PNR_THREADS=2`` at
a load average of about 5. It passed its report check, and the routed
netlist was proved with x matched (the reference holds no x source). The
whole run took 1 minute 45 s, of which the flow took 58 s and the proof
11 s.

Admission was laid out again on ``9dc880e``, because its learning rule
changed. It does not learn the source address of a directed host frame or
of a frame under 12 bytes. ``make pnr PNR_BLOCKS=admit PNR_THREADS=2`` ran
alone at a load average of about 4 to 6. The layout passed its report check
with 341.3 ps of setup slack at WC and 23.0 ps of hold slack at BC, and the
routed netlist was proved with x matched (one x source in the reference, as
before). The run took 2 minutes, of which the layout stages took 1 and the
proof 20 s.

The uplinks now commit first at the ingress, and the copies of uplink frames
are enqueued ahead of put-backs, so admission, the queue manager and the
ingress were laid out again. Admission and the queue manager ran on
``b2fbd0d``, whose RTL of both blocks is that of this tree, with ``make pnr
PNR_BLOCKS=admit`` and ``PNR_BLOCKS=eqm`` on 2 threads each, side by side at a
load average of 2 to 10. Admission took 2 minutes 16 s and the queue manager
2 minutes 27 s, the proofs 26 s and 24 s. The queue manager's least setup
slack at WC moved from 614.6 ps to 567.3 ps, on the path from
``sched_eqm_push_queue`` to ``eqm_sched_push_ready``, which now also waits
for an uplink copy. The ingress, whose commit pick gained the wait bound
after ``b2fbd0d``, was laid out on ``a353a36`` in 7 minutes at a load average
of 23 to 27. Its least setup slack at WC (441.8 ps) is on a path from an
input word of the port crossing to ``ingress_xing_ready``, with no register
on it. All three passed their report checks, and their routed netlists were
proved with x matched.

The blocks that changed for the lossless statistics, the commit gate and the
put-back turns were laid out again, each on a commit whose RTL of the block
is that of this tree: the statistics unit, the port events, the sampler, the
stream counts and the credit manager (in its parts) on ``485161f``, the
register block with the ``max_frame`` limit on ``776f57c``, the queue manager
on ``11bcc30`` and the ingress on ``ff62559``, on 3 or 4 threads at a load
average of 5 to 20. The statistics unit grew from 44,013 to 83,513 cells with
its drop accumulators and the split bank, and its least setup slack at WC
went from 718 to 605 ps. The ingress, whose commit pick gained the copy gate
and the due holds, went from 442 to 315 ps, and the credit manager with
16-bit clamp counts from 266.6 to 260.5 ps. Every one passed its report
check, with no router DRC violation and no unrouted net, and every routed
netlist was proved with x matched, the credit manager in its four parts.

.. list-table::
   :header-rows: 1

   * - Block
     - Parameters
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC, unrouted nets
     - Equivalence
     - Commit
   * - ``ptl_fdb``
     - ``SETS=128``, ``VLANS=512``
     - 11,531
     - 926 ps
     - 43.6 ps
     - 1133 ps
     - 9.7 ps
     - 0, 0
     - proved in 19 s
     - ``6b31620``
   * - ``ptl_stats``
     - ``STREAMS=128``
     - 83,513
     - 605 ps
     - 49.0 ps
     - 1419 ps
     - 15.6 ps
     - 0, 0
     - proved in 53 s
     - ``485161f``
   * - ``ptl_bufmgr``
     - ``NUM_CELLS=1024``, ``NUM_DESC=1024``
     - 19,893
     - 307 ps
     - 20.7 ps
     - 783 ps
     - 13.9 ps
     - 0, 0
     - proved in 24 s
     - ``4573447``
   * - ``ptl_eqm``
     - ``DESC_DEPTH=1024``
     - 41,704
     - 585 ps
     - 60.8 ps
     - 896 ps
     - 12.4 ps
     - 0, 0
     - proved in 96 s
     - ``11bcc30``
   * - ``ptl_psfp``
     - full
     - 22,649
     - 950 ps
     - 52.4 ps
     - 1622 ps
     - 16.6 ps
     - 0, 0
     - proved in 1.5 minutes
     - ``6b31620``
   * - ``ptl_frer``
     - full
     - 40,426
     - 765 ps
     - 58.7 ps
     - 985 ps
     - 18.8 ps
     - 0, 0
     - proved in 11 s
     - ``27b8449``
   * - ``ptl_frer_count``
     - full
     - 153
     - 659 ps
     - 74.0 ps
     - 945 ps
     - 13.3 ps
     - 0, 0
     - proved in 1 s
     - ``485161f``
   * - ``ptl_timebase``
     - full
     - 4,992
     - 383 ps
     - 52.2 ps
     - 1751 ps
     - 22.8 ps
     - 0, 0
     - proved in 9 s
     - ``4573447``
   * - ``ptl_parser``
     - full
     - 751
     - 1086 ps
     - 76.7 ps
     - 1142 ps
     - 30.0 ps
     - 0, 0
     - proved in 3 s
     - ``6b31620``
   * - ``ptl_irq``
     - ``NUM_SOURCES=7``
     - 610
     - 1435 ps
     - 58.7 ps
     - 1797 ps
     - 21.7 ps
     - 0, 0
     - proved in 3 s
     - ``4573447``
   * - ``ptl_host``
     - full
     - 2,535
     - 1477 ps
     - 66.8 ps
     - 2272 ps
     - 25.0 ps
     - 0, 0
     - proved in 9 s
     - ``1be9641``
   * - ``ptl_host_loss``
     - full
     - 135
     - 1077 ps
     - 57.4 ps
     - 1136 ps
     - 21.4 ps
     - 0, 0
     - proved in 3 s
     - ``078e11f``
   * - ``ptl_xgmac``
     - full
     - 12,797
     - 2255 ps
     - 44.5 ps
     - 2390 ps
     - 14.2 ps
     - 0, 0
     - proved in 18 s
     - ``17aeda9``
   * - ``ptl_regs``
     - full
     - 6,526
     - 1662 ps
     - 55.6 ps
     - 1900 ps
     - 18.8 ps
     - 0, 0
     - proved in 5 s
     - ``776f57c``
   * - ``ptl_port_events``
     - full
     - 21,278
     - 576 ps
     - 35.6 ps
     - 1019 ps
     - 22.0 ps
     - 0, 0
     - proved in 13 s
     - ``485161f``
   * - ``ptl_admit``
     - full
     - 46,527
     - 415 ps
     - 62.5 ps
     - 1011 ps
     - 22.2 ps
     - 0, 0
     - proved in 26 s
     - ``b2fbd0d``
   * - ``ptl_thresholds``
     - full
     - 11,900
     - 1296 ps
     - 77.0 ps
     - 1734 ps
     - 37.9 ps
     - 0, 0
     - proved in 19 s
     - ``6b31620``
   * - ``ptl_link``
     - full
     - 27,460
     - 1381 ps
     - 53.9 ps
     - 1953 ps
     - 17.2 ps
     - 0, 0
     - proved in 51 s
     - ``17aeda9``
   * - ``ptl_port_xing``
     - ``NUM_EG=2``, ``IN_FRAMES=1``, ``IN_ADDR_W=6``
     - 40,402
     - 1131 ps
     - 25.7 ps
     - 1623 ps
     - 16.6 ps
     - 0, 0
     - proved in 21 s
     - ``4573447``
   * - ``ptl_port_xing`` (uplink and host)
     - ``NUM_EG=1``
     - 23,742
     - 1155 ps
     - 39.2 ps
     - 1645 ps
     - 13.0 ps
     - 0, 0
     - proved in 11 s
     - ``4573447``
   * - ``ptl_count_sampler``
     - full
     - 425
     - 285 ps
     - 66.8 ps
     - 1246 ps
     - 24.8 ps
     - 0, 0
     - proved in 1 s
     - ``485161f``
   * - ``ptl_egress``
     - ``FREE_W=6``, ``EARLY_WORDS=6``
     - 74,469
     - 542 ps
     - 36.8 ps
     - 882 ps
     - 19.6 ps
     - 0, 0
     - proved in 28 s
     - ``4573447``
   * - ``ptl_credit``
     - full
     - 133,891
     - 260.5 ps
     - 17.1 ps
     - 951.5 ps
     - 23.5 ps
     - 0, 0
     - proved in its four parts
     - ``485161f``
   * - ``ptl_ingress``
     - full
     - 123,946
     - 315 ps
     - 32.2 ps
     - 763 ps
     - 17.9 ps
     - 0, 0
     - proved in 121 s
     - ``ff62559``
   * - ``ptl_sched``
     - full
     - 470,583
     - 43.0 ps
     - 26.9 ps
     - 678.4 ps
     - 9.1 ps
     - 0, 0
     - proved in its three parts
     - ``2fbb6ee``

Every layout in the table passed its report check. The scheduler's layout
of ``17aeda9`` missed setup at WC by 2.6 ps and is replaced in the table by
that of ``2fbb6ee`` (see Scheduler).

Four blocks have two clocks, and their layouts of ``4573447`` (``776f57c``
for the register block) are the ones with paths between clocks under the
bounds. Each bound is one period of the
capturing clock. The table gives the worst slack of each clock pair against
its bound, from the sign-off reports of those runs. The interrupt unit has
no path from ``apb_clk`` to its core clock, so its report lists none for
that pair. The uplink form met its bounds on ``d366c40`` with 2,388 ps and
1,806 ps at WC.

.. list-table::
   :header-rows: 1

   * - Block
     - From
     - To
     - Bound
     - Slack WC
     - Slack BC
   * - ``ptl_port_xing``
     - ``core_clk``
     - ``port_clk``
     - 6,400 ps
     - 2,196.1 ps
     - 4,286.7 ps
   * - ``ptl_port_xing``
     - ``port_clk``
     - ``core_clk``
     - 3,125 ps
     - 1,748.8 ps
     - 1,977.6 ps
   * - ``ptl_port_xing`` (uplink and host)
     - ``core_clk``
     - ``port_clk``
     - 6,400 ps
     - 2,372.1 ps
     - 4,284.6 ps
   * - ``ptl_port_xing`` (uplink and host)
     - ``port_clk``
     - ``core_clk``
     - 3,125 ps
     - 1,809.4 ps
     - 2,007.1 ps
   * - ``ptl_regs``
     - ``core_clk``
     - ``apb_clk``
     - 10,000 ps
     - 9,816.2 ps
     - 9,915.6 ps
   * - ``ptl_regs``
     - ``apb_clk``
     - ``core_clk``
     - 3,125 ps
     - 2,949.4 ps
     - 3,043.1 ps
   * - ``ptl_irq``
     - ``clk``
     - ``apb_clk``
     - 10,000 ps
     - 9,861.9 ps
     - 9,938.7 ps

The link and the MAC of ``17aeda9``, the scheduler of ``2fbb6ee``, FRER of
``27b8449``, admission of ``b2fbd0d``, the queue manager of ``11bcc30``, the ingress of ``ff62559``, the blocks of ``485161f`` and the other blocks of ``4573447`` were laid out with the same constraints, but each has a single
clock, so their reports list no path between clocks and the check has no
bound to apply.

The table below gives the placed area of each layout, its utilization, the
time of the flow alone (without synthesis or the proof) and the wall time of
the proof. The rows of the blocks of the layout table with commit
``4573447`` are from their runs on that commit, that of ``ptl_frer`` from
its run on ``27b8449``, that of ``ptl_admit`` from its run on ``b2fbd0d``, those of ``ptl_stats``, ``ptl_port_events``, ``ptl_frer_count`` and ``ptl_credit`` from their runs on ``485161f``, that of ``ptl_regs`` from its run on ``776f57c``, that of ``ptl_eqm`` from its run on ``11bcc30``, that of ``ptl_ingress`` from its run on ``ff62559``, those of ``ptl_link`` and
``ptl_xgmac`` from their runs on ``17aeda9``, that of ``ptl_sched`` from
its run on ``2fbb6ee``, those of
``ptl_host`` and ``ptl_host_loss`` from the round after the release tree,
and the others are kept from the earlier rounds. In the round on ``6b31620`` the layouts took 1
to 27 minutes each on 2 threads (``ptl_ingress`` the longest) and their
proofs 2 s to 5.3 minutes. The layouts of ``17aeda9`` ran on 2 threads as
well, and the scheduler's took 29 minutes where that of ``c3b240a`` took 73
on 4 threads. On ``4573447`` the layouts took 1 to 11 minutes each on 2
threads and the proofs 3 s to 170 s.

.. list-table::
   :header-rows: 1

   * - Block
     - Design area
     - Utilization
     - Layout time
     - Proof time
   * - ``ptl_stats``
     - 19,847 um²
     - 37%
     - 3 minutes
     - 53 s
   * - ``ptl_bufmgr``
     - 45,324 um²
     - 37%
     - 5 minutes
     - 24 s
   * - ``ptl_eqm``
     - 13,612 um²
     - 37%
     - 2 minutes
     - 96 s
   * - ``ptl_frer``
     - 18,012 um²
     - 36%
     - 1 minute
     - 11 s
   * - ``ptl_frer_count``
     - 29 um²
     - 50%
     - under 1 minute
     - 1 s
   * - ``ptl_timebase``
     - 900 um²
     - 38%
     - 1 minute
     - 9 s
   * - ``ptl_host``
     - 437 um²
     - 41%
     - 2 minutes
     - 9 s
   * - ``ptl_host_loss``
     - 28 um²
     - 56%
     - 1 minute
     - 3 s
   * - ``ptl_irq``
     - 102 um²
     - 46%
     - 1 minute
     - 3 s
   * - ``ptl_xgmac``
     - 2,062 um²
     - 38%
     - 2 minutes
     - 18 s
   * - ``ptl_regs``
     - 1,186 um²
     - 42%
     - 1 minute
     - 5 s
   * - ``ptl_port_events``
     - 3,478 um²
     - 39%
     - 3 minutes
     - 13 s
   * - ``ptl_admit``
     - 7,878 um²
     - 41%
     - 2 minutes
     - 26 s
   * - ``ptl_thresholds``
     - 2,407 um²
     - 42%
     - 2 minutes
     - 20 s
   * - ``ptl_link``
     - 6,554 um²
     - 37%
     - 3 minutes
     - 51 s
   * - ``ptl_port_xing``
     - 6,468 um²
     - 38%
     - 4 minutes
     - 21 s
   * - ``ptl_port_xing`` (uplink and host)
     - 3,813 um²
     - 38%
     - 2 minutes
     - 11 s
   * - ``ptl_egress``
     - 12,398 um²
     - 39%
     - 5 minutes
     - 28 s
   * - ``ptl_credit``
     - 19,970 um²
     - 38%
     - 8 minutes
     - 2 to 69 s a part
   * - ``ptl_ingress``
     - 21,187 um²
     - 41%
     - 9 minutes
     - 121 s
   * - ``ptl_sched``
     - 93,508 um²
     - 39%
     - 36 minutes
     - 12.4 minutes in three parts

Port crossing and link
~~~~~~~~~~~~~~~~~~~~~~

The link form of the port crossing now takes link words as they arrive and
publishes a link frame once it has passed its check (``IN_FRAMES=1``), with
room for 64 ingress words (``IN_ADDR_W=6``). Its ingress store of 64 words
of 73 bits is written and read under two clocks, so it is built from
registers, and synthesis refuses such a memory above 4,096 bits. We split it
in ``ptl_frame_fifo`` into two banks of 32 words, chosen by the top address
bit, which leaves the behaviour as it was. The crossing grew from 31,492 to
39,668 cells with the publishing FIFO, and the link shrank from 38,540 cells
to 25,372 on ``01b2602`` (26,860 on ``6b31620``), because it no longer holds a link frame in its own delivery
buffer until the check.

Scheduler
~~~~~~~~~

The scheduler is laid out with its gate unit (``ptl_gate``) and shapers
(``ptl_cbs``) kept as modules, so that each part of the routed netlist can be
proved against its own RTL, as for the credit manager (see Credit manager in
parts). The scheduler gives the gate unit ``HORIZON_NS`` and
``FETCH_LEAD_NS`` of 8000 and 400, and the proof of the gate unit reads
these values from the box of the scheduler's reference, so they need not be
the defaults.

Its latest layout is of ``2fbb6ee`` and passes (see below). The layout
before, of ``17aeda9``, whose gate unit and window stage changed since the
release tree (see Layout), missed setup at WC by 2.6 ps. Each part was built in a
synthesis run of its own, as for the credit manager, and the three netlists
were joined into one. The gate unit sits inside the scheduler and the
shapers inside the gate unit, so each run below leaves out the part it
holds. Slack is by ideal clocks, before any repair. The last column gives
the same run on ``c3b240a``.

.. list-table::
   :header-rows: 1

   * - Synthesis run
     - Cells
     - Registers
     - Worst slack
     - Cells and worst slack on ``c3b240a``
   * - ``ptl_sched``, gate unit as a box
     - 53,273
     - 9,465
     - 255.9 ps
     - 53,246, 306.9 ps
   * - ``ptl_gate``, shapers as a box
     - 381,463
     - 81,674
     - -222.9 ps
     - 381,956, -269.5 ps
   * - ``ptl_cbs``
     - 36,236
     - 6,319
     - -14.1 ps
     - the same

The layout fails its report check on one figure. Its worst setup slack at
WC is -2.6 ps, at a single endpoint, so the total negative slack is -2.6 ps
as well. Everything else passes: 668.9 ps of setup slack at BC, 30.0 ps of
hold slack at WC and 8.6 ps at BC, no router DRC violation, no unrouted net
and a minimum and a maximum delay on every port. The scheduler has one
clock, the core clock at 3,125 ps, so no crossing bound applies. The run of
``make pnr PNR_BLOCKS=sched PNR_THREADS=2`` took 33 minutes, of which the
three syntheses took 3 and the layout stages 29, at a load average of 29 to
91. Detailed routing peaked at 6.7 GB.

.. list-table::
   :header-rows: 1

   * - Failing path
     - At WC
   * - Start
     - input ``eqm_sched_head_len[668]``, bit 8 of the head length of queue
       60 (link 7, class 4), with an input delay of 937.5 ps
   * - End
     - ``u_gate/wire_ns[911]``, bit 11 of the wire time of the same queue
   * - Slack
     - -2.6 ps, arrival 3,619.6 ps against 3,617.0 ps required
   * - Logic depth
     - 30 cells, 17 of them full adders, and 2 buffers, 1,592 ps
   * - Hold buffers on the path
     - 27, 983 ps
   * - Clock latency at the end
     - 549 ps (334 ps at BC)

The path is the wire time of a head frame (``wire_ns_of`` in ``ptl_gate``),
which the gate unit works out and registers in the cycle in which the head
length arrives from the queue manager. Since ``cf72df1`` a link frame is
padded to 60 bytes first, so a compare and a select lie in front of the
word count and the multiply by 1639. The hold buffers sit on the input net
and in front of the register. The head length may change 156 ps after the
clock edge (the minimum input delay), while the clock reaches the gate
unit's registers through the scheduler's tree and the gate unit's own, and
hold repair padded the short paths from these inputs to make up the
difference. After routing, the same register has 160.1 ps of hold slack at
BC, so the padding is more than the routed design needs. The path has to be
shortened in the RTL. One way is to work out the wire time of the length as
it comes and select the constant wire time of a 60-byte frame after the
multiply, which takes the compare off the front of the path. Neither the
RTL nor the constraints were changed for this layout, so the scheduler of
this tree has no passing layout. The report lines of the path at WC and of
the hold check of its register at BC are kept with the tools (Tools
document, section Layout).

The layout before, of ``c3b240a`` with the RTL of the release tree, passed
its report check with a worst setup slack of 40.0 ps at WC and a worst hold
slack of 9.1 ps at BC (471,438 cells). Its stages took 73 minutes on 4
threads while other jobs kept the load average between 30 and 110, and
detailed routing peaked at 6.7 GB. That run was stopped from outside the
flow during clock tree synthesis, 27 minutes in. We carried it on from the
placed design (``3_place.odb``) with the same settings, so the clock tree
and every later stage come from that second part.

The flow's floorplan step removes logic whose outputs are not used. With the
hierarchy kept, it takes a part output that the module around leaves open,
or a part input that the part never reads, for unused and removes the logic
behind it. The part then no longer drives every output of its RTL. On
``95c6860`` this left 332 part pins without a driver, and the equivalence
checker refused all three proofs because a compared net had no driver:

* ``ptl_cbs``, at its output ``cbs_sched_ready[1319]``,
* ``ptl_gate``, at its output ``gate_sched_shift_ns[95]``,
* the scheduler with the two parts as boxes, at a bit of the box input
  ``sched_gate_start``.

Marking the nets that have a driver and no load dont-touch before that step
was not enough. The joined netlist has 1,733 such nets, and in a first
layout with them marked (``f6d6fb0``) the step still removed 125 instances. These are the top bit of
the shift of 17 gate tracks (``shift_ns[31]``) and the adder logic behind
it. That bit feeds its own next state and an output of the gate unit that
the scheduler leaves open, so its nets have loads. That layout was stopped
during clock tree synthesis.

A block laid out in parts now skips the dead-logic step, through a floorplan
hook that ``syn/config.mk`` sets for such a block, and the marks stay so that
no later step removes the last driver of an open pin. Every module comes
from a synthesis run of its own, so the joined netlist holds no other dead
logic, and the floorplan of ``c3b240a`` kept all 471,438 instances. We
counted the bits that each module of its ``6_final.v`` reads or drives out,
and every one of them has a driver, as in the synthesized netlist. The
floorplan of ``17aeda9`` skipped the step in the same way and removed no
instance. The credit manager was laid out before this change. Its four
routed parts were proved, so the step removed nothing there that a proof
needs.

Because ``make pnr`` stops at a failed report check, the routed parts of
``17aeda9`` were proved by the equivalence target (Tools document, section
Layout) on the finished layout, as those of ``c3b240a`` were after that layout was carried
on by hand. That target runs the proofs of ``make pnr``, each module of the
routed netlist with x matched, one after the other and on a budget of 30
minutes each. The proof of the gate unit takes ``HORIZON_NS`` and
``FETCH_LEAD_NS`` of 8000 and 400 from the box of the scheduler's reference.
The last column gives the proof of the same module on ``c3b240a``.

.. list-table::
   :header-rows: 1

   * - Module of the routed netlist
     - x sources in the reference
     - Compare points
     - Result with x matched
     - Proof time
     - Proof time on ``c3b240a``
   * - ``ptl_sched`` with the gate unit as a box
     - 1
     - 4,145 (3,448 of them box pins)
     - proved
     - 83 s (137 s of processor time, 1.8 GB)
     - 189 s (162 s, 1.9 GB)
   * - ``ptl_gate`` with the shapers as a box
     - 1
     - 8,125 (3,428 of them box pins)
     - proved
     - 402 s (852 s of processor time, 8.7 GB)
     - 565 s (636 s, 2.8 GB)
   * - ``ptl_cbs``
     - 1
     - 1,538
     - proved
     - 27 s (52 s of processor time, 1.2 GB)
     - 46 s (56 s, 1.2 GB)

The three proofs of ``17aeda9`` took 8.7 minutes with their references, at
a load average of 60 to 85, with the target run for the scheduler alone on
2 threads. On ``c3b240a`` they took 13.6 minutes, and the largest process
of that run peaked at 7.7 GB. The gate unit was then proved in less
than half the time that the split proof of its synthesized netlist took
(1,344 s), at a load average of about 40 against 85 to 93 then.

Layout of ``2fbb6ee``
~~~~~~~~~~~~~~~~~~~~~

On ``2fbb6ee`` the gate unit works out the wire time of the head length as
it comes and selects the constant wire time of a 60-byte frame after the
multiply, and the serve stage keeps a pointer for each level. The layout
was made by ``make pnr PNR_BLOCKS=sched PNR_THREADS=2`` with the constraints,
limits and report check of ``17aeda9``, and it passed the check. The
syntheses of the three parts gave the figures below, by ideal clocks before
any repair.

.. list-table::
   :header-rows: 1

   * - Synthesis run
     - Cells
     - Registers
     - Worst slack
   * - ``ptl_sched``, gate unit as a box
     - 53,295
     - 9,464
     - 227.3 ps
   * - ``ptl_gate``, shapers as a box
     - 381,052
     - 81,674
     - -221.2 ps
   * - ``ptl_cbs``
     - 36,236
     - 6,319
     - -14.1 ps

The worst setup slack at WC is 43.0 ps, on the path from the time input
``timebase_sched_time[33]`` to ``u_gate/local_delta[29]``, and at BC it is
678.4 ps. Hold slack is 26.9 ps at WC and 9.1 ps at BC. The router left no
DRC violation and no unrouted net, every port has a minimum and a maximum
delay, and the design area is 93,508 um² at 39% utilization. The path of
the head length to ``u_gate/wire_ns`` that failed on ``17aeda9`` is no
longer the worst one. The run took 50 minutes: 2 for the three syntheses,
36 for the layout stages and 12.4 for the three proofs with their
references, at a load average of about 50 to 85.

``make pnr`` went on to the proofs after the check, each module of the
routed netlist with x matched and one x source in each reference. The
scheduler with the gate unit as a box was proved in about 3 minutes, the
gate unit with the shapers as a box in 8.8 minutes, at ``HORIZON_NS`` and
``FETCH_LEAD_NS`` of 8000 and 400 from the box of the scheduler's
reference, and the shapers in 31 s (times with their references).

Proofs without an answer
~~~~~~~~~~~~~~~~~~~~~~~~

The proofs of ``ptl_credit`` and ``ptl_sched`` on ``563eb6e`` ran out of
their 30-minute budgets in ``make pnr``, so they count as failed there. Both
references hold reads that can give x (one in ``ptl_credit``, two in
``ptl_sched``), so we also ran each proof by hand with one setting changed,
x as don't care, which lets the netlist take any value where the reference
has x. The scheduler was then proved equal to its RTL with a 60-minute
budget, in 44 minutes (1,234 s of processor time, 4.0 GB). This run was not
made by ``make pnr``, whose budget is 30 minutes. The credit manager again
gave no answer in 30 minutes, with 1,175 compare points undecided (1,048
with x matched). The machine was loaded throughout, and the first scheduler
proof got 845 s of processor time in its 30 minutes.

On ``bd98269`` (an earlier round) the routed credit manager again gave no answer with x matched
in the 30 minutes of ``make pnr``. Its reference holds one x source. It counts
as not proved, and only the netlist built from its parts is proved (see
Credit manager in parts).

Equivalence
-----------

Each routed netlist (``6_final.v``) is proved equal to the RTL of its block at
the same sizes, with the macros compared at their pins. The proof lets the
registers of the two designs differ one for one, starts both from their
resets (held for two clocks in a block with one clock), and passes only on a
complete proof. For a block
with several clocks the check of pulses on clocks and crossings is switched
off, so its crossings are covered by the simulations only. ``make pnr`` runs
the proof after each layout, and the equivalence target (Tools document,
section Layout) repeats it on layouts already built. The results are in the layout table above.

Reads past the end of an array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the RTL of the layouts above, a few reads could pass the end of an array
that is not 2^n deep. For example, the queue manager picked a queue's ready
flag by a 7-bit queue number from the scheduler, and only 88 queues exist.
Simulation gives x for queue 88 and above, while synthesis may build any
value there. The proof of ``make pnr`` matches such an x, so it must show
that no such read is ever reached. For these two blocks it did not get there
within its budget, so both count as not proved. We also ran them by hand with x as don't care,
which lets the netlist take any value in place of the x. That is a weaker
check, and it is not counted as a pass. Each proof covers the whole block at its layout size, not
split into sub-modules and not reduced below the sizes of the layout table.
The runs with x matched used the same job with that one setting changed.
The times are those of the equivalence target (Tools document, section
Layout) on the shared machine under load, the reference included.

.. list-table::
   :header-rows: 1

   * - Block
     - Reads that can give x
     - x matched
     - x as don't care
   * - ``ptl_eqm``
     - 4 (``eqm_sched_deq_ready`` and ``sched_entry``, picked by the
       scheduler's queue number, ``flush_entry``, picked for a flush, and the
       indexed read behind them)
     - no answer in 20 minutes (30 minutes on the RTL of the earlier
       layout)
     - proved in 8 minutes
   * - ``ptl_egress``
     - 22 (``egress_sched_dispatch_ready``, picked by the scheduler's
       context number, with its indexed read and constant, and the head word
       of each of the 19 three-entry dispatch FIFOs)
     - no answer in 10 minutes, 21,527 compare points open
     - proved in 1.4 minutes

A read like these that a test reaches would show as x in the RTL
simulations. The other blocks of that round were proved with x matched. On
``6b31620`` every block of this round, these two included, was proved with x
matched (see the layout table).

In the current RTL every one of these reads goes through a copy of its array
padded with zeros to every value of the index (128 queues, 32 contexts and
four FIFO entries), so a number past the end reads as an empty queue, a
context without room or a zero word. The reference of the queue manager then
has no x at all. That of egress keeps one, the default of a few data
multiplexers (the output word of each reader and the release of a copy) that
no case selects. Their registers load only when one of the cases is
selected, so that x is never reached. Both blocks were synthesized alone at
their layout sizes and their netlists proved with x matched by the
synthesis-only equivalence target (Tools document, section Layout), one
after the other on
2 threads while other jobs were running. The 3.6 minutes of the whole run
include both syntheses and references. Both were then laid out again on
``e3b2422``, and ``make pnr`` proved their routed netlists with x matched
(see the layout table).

.. list-table::
   :header-rows: 1

   * - Block
     - x sources in the reference
     - Compare points
     - Result with x matched
     - Proof time
   * - ``ptl_eqm``, ``DESC_DEPTH=1024``
     - 0
     - 3,635
     - proved
     - 110 s (137 s of processor time, 1.6 GB)
   * - ``ptl_egress``, ``FREE_W=6``, ``EARLY_WORDS=6``
     - 1
     - 1,596
     - proved
     - 51 s (63 s of processor time, 2.0 GB)

Scheduler without reads past the end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler's reads outside the gate unit were already in range, so the
remaining ones were all in the gate unit. The reference read of synthesis
warned of five of them:

* the data words of the list and shaper windows (2 and 4 words, picked by a
  3-bit word number),
* the register response of the ten port gate units, in data and in error
  (picked by a 4-bit port number),
* the seconds difference of the phase finder (33 bits, picked by the step
  counter, which runs to 62 during the division).

Two more gave no warning but still left an indexed x in the reference. These
were the projected start of the context that serves a queue (19 contexts,
picked by a computed context number) and the queue state that a shaper reads
(88 queues, picked by a 7-bit queue number).

The windows and the port responses are now selected at constant indices.
The phase finder reads a copy of the seconds difference padded with zeros to
64 bits, and only the multiply steps, which stay below bit 33, use it. Both
candidate contexts of a queue are read at constant indices and its express
bit picks one, and a shaper reads the eight queues of its own port by class.
For the whole scheduler this takes the warnings of the reference read from 5
to 0 and its x sources from 2 to 1. The one left is the same kind as in
egress, the default of case multiplexers whose registers load only when a
case is selected. The design read of ``make elab`` drops from 8 such warnings
to 3, which lie in admission and the link statistics, outside the scheduler.
The gate, ``gate_x`` and sched unit tests and the top-level tests
``hub_gating``, ``hub_gate_accuracy``, ``hub_gate_swaps``, ``hub_swap_guard``,
``hub_late_express``, ``hub_late_swap``, ``hub_gate_never_open``,
``hub_putback_windows`` and ``hub_cbs`` pass on this RTL.

We ran the equivalence of the synthesized scheduler at full size with x
matched, both whole with the synthesis-only equivalence target and in parts
with the split target (Tools document, section Layout). For the split, the gate unit (``ptl_gate``) is proved
with the shapers (``ptl_cbs``) as a black box, the shapers alone, and the
rest of the scheduler with the gate unit as a black box. The scheduler sets
the gate unit's ``HORIZON_NS`` and ``FETCH_LEAD_NS`` to 8000 and 400, which
are its defaults, and the gate unit sets no parameter of the shapers, so the
parts were proved at the values the scheduler uses. Both runs shared the
machine, at a load average of 85 to 93 on 8 cores, and overlapped for most of
their time. The whole proof ran on 3 threads with a budget of 60 minutes,
the split on 2 threads with 50 minutes for each part. Proof times below are
those of the proof alone, without synthesis and reference.

.. list-table::
   :header-rows: 1

   * - Proof
     - Cells
     - x sources in the reference
     - Compare points
     - Result with x matched
     - Proof time
   * - ``ptl_sched`` whole
     - 467,174
     - 1
     - 3,649
     - no answer, 63 compare points open, among them the
       shapers' give-back cost ``refund_cost_s2``
     - budget of 3,593 s used up (4,404 s of processor time,
       4.7 GB)
   * - ``ptl_gate``, shapers boxed
     - 382,178
     - 1
     - 8,125
     - proved
     - 1,344 s (1,282 s of processor time, 3.0 GB)
   * - ``ptl_cbs``
     - 36,236
     - 1
     - 1,538
     - proved
     - 48 s (43 s of processor time, 1.2 GB)
   * - ``ptl_sched``, gate unit boxed
     - 53,243
     - 1
     - 4,137
     - proved
     - 165 s (153 s of processor time, 2.0 GB)

The whole scheduler counts as not proved. The split run passed and took
28.8 minutes in all with its three syntheses and references. It proves a
netlist of the scheduler built from its three parts. The layout of this
RTL from the same three parts, and the proofs of its routed parts, are
described under Scheduler.

Credit manager in parts
~~~~~~~~~~~~~~~~~~~~~~~

The whole credit manager gave no answer within 30 minutes, so we build,
lay out and prove it in parts. Its three sub-units (``ptl_credit_grant``,
``ptl_credit_tx`` and ``ptl_credit_window``) are each synthesized alone, at
the parameter values that ``ptl_credit`` gives them, and ``ptl_credit`` is
synthesized with the three as black boxes. The four netlists are joined
into one, in which each sub-unit is a module with the ports of its RTL. The
layout flow keeps that hierarchy (``OPENROAD_HIERARCHICAL`` in
``syn/config.mk``) and gives no module a new port, so buffers, ties and the
clock tree stay on one side of each boundary. The routed netlist
``6_final.v`` then holds the same four modules. ``make pnr`` cuts each one
out of it and proves it with x matched:

* ``ptl_credit`` against its RTL, with the three sub-units as black boxes on
  both sides, so its own logic and every pin of the boxes are compared;
* each sub-unit against its own RTL, at the values that ``ptl_credit`` gives
  it. For the credit window these are ``BASE``, ``SPACE_RESET`` and
  ``WINDOW_RESET`` (``16'h11c0``, 32 and 32), which are also its defaults.

So the parts that are proved are the parts of the netlist that was laid
out. Each proof is guided by the stages of the synthesis run of its own
module, as the proof of a whole block is by those of its run. The table
gives the proofs of the layout in the layout table. Cells are those of each
synthesis run.

.. list-table::
   :header-rows: 1

   * - Module of the routed netlist
     - Cells
     - x sources in the reference
     - Compare points
     - Result with x matched
     - Proof time
   * - ``ptl_credit`` with the three sub-units as boxes
     - 2,003
     - 0
     - 8,615 (7,870 of them box pins)
     - proved
     - 4 s
   * - ``ptl_credit_window``
     - 8,736
     - 0
     - 1,954
     - proved
     - 7 s
   * - ``ptl_credit_tx``
     - 33,843
     - 0
     - 2,152
     - proved
     - 133 s (278 s of processor time, 1.5 GB)
   * - ``ptl_credit_grant``
     - 88,949
     - 1
     - 1,640
     - proved
     - 170 s (376 s of processor time, 2.7 GB)

On ``4573447`` the credit manager was the first block of ``make pnr
PNR_BLOCKS="credit bufmgr eqm port_xing_uplink regs" PNR_THREADS=2``, and
its run took 19 minutes, of which the four syntheses took 2, the layout 12
and the proofs 5, at a load average of about 45 to 65. It is the first
layout of the credit manager with the floorplan's dead-logic step skipped,
as it is for the scheduler. The one x source that the reference of
``ptl_credit_grant`` names was matched like any other. The layout of
``77ea916``, with the RTL of ``6b31620``, took 36 minutes with 20 for the
layout, and its grant unit had 80,485 cells.

We first kept the sub-units as modules inside one synthesis run of the
whole block. That layout also passed its report check, and its top and
credit window were proved. The stages of such a run are flat, though, so
they guide no proof of a single module, and ``ptl_credit_grant`` and
``ptl_credit_tx`` gave no answer in 30 minutes each (1,929 s of processor
time and 3.2 GB, and 970 s and 2.6 GB, at a load average of 60 to 80). The
stages of a separate synthesis of the grant unit did not help either, and
that proof was stopped without an answer after 23 minutes. The layout in
separate parts replaced that one.

The split target (Tools document, section Layout) still proves the parts of
separate
syntheses without a layout, in minutes, which suits a change to the RTL
before the next layout.

Gate-level simulation
---------------------

``make gatesim`` runs one top-level test (``hub_smoke`` unless another is
named) at gate level with the PDK's cell models and no timing, from an all-X
start. A checker bound into the hub asserts that
every control output (``link_tx_k``, ``xgmii_txc``, ``s_axis_tready``,
``m_axis_tvalid``, ``apb_pready``, ``apb_pslverr`` and ``irq``) is known 16
clocks after its own domain and the core leave reset, and stays known for the
rest of the test.

Whole hub
~~~~~~~~~

The whole hub runs as a netlist when every unit is built once for each set
of its parameters and kept as a module with the ports of its RTL (the build
option is given in the Tools document, section Synthesis). The parameterised units then get netlists of
their own too, for example the link form and the uplink and host form of the
port crossing are two modules, and the top level of the hub is gates as
well. The testbench is compiled without the test groups that reach into the
RTL by hierarchical path, because the netlist no longer has those names.
``hub_smoke`` uses none of them. The whole hub netlist passes ``hub_smoke``
from X with every control output known, after a change to the scheduler
that the first run called for (below).

The hub netlist of ``make synth`` itself, where each place of a unit is built
where it stands, did not get that far. Its synthesis was killed by the
machine at 8.6 GB after 14 minutes while other jobs were running.

The first run failed. ``s_axis_tready`` or ``m_axis_tvalid`` became
unknown at 78.33 us, then ``link_tx_k`` of links 3 to 7, and the test stopped
at its 50th error. We followed the unknown back through the ports of the core
units and the registers of the scheduler to the pick stage register
``pick_valid_s1[3]``, which became unknown at 78.262 us, one clock after a
queue of port 1 got its first entry. The scheduler takes a queue's gate
result only while the head length that the gate unit worked on, two clocks
late, equals the queue's present head length. Before a queue's first entry
that length is an unwritten register, so for two clocks the comparison read
an undefined value. The ``if`` of the RTL took the unknown as false, while
the gates passed it on. In silicon a power-up value could have let the first
frame of a queue go on a gate result computed for another length. The
comparison now also needs the queue to have held an entry two clocks before
(``queue_used_s2``, reset), which keeps the RTL's behaviour as it was.

.. list-table::
   :header-rows: 1

   * - Figure
     - First run
     - After the scheduler change
   * - Netlist
     - 1,693,758 cells, 393,829 registers
     - 1,692,625 cells, 393,989 registers
   * - Synthesis, time and memory
     - 11 minutes, 2.0 GB
     - 15 minutes, 2.3 GB
   * - Compile in the simulator, until the test starts
     - 14 s
     - 17 s
   * - Memory of the simulation
     - 3.8 GB
     - 4.0 GB
   * - Run
     - stopped at 78.4 us of simulated time after 7 to 15 minutes, by the
       load on the machine
     - the whole test in 14 minutes (seed 1), and 15 minutes (seed 2)
   * - Result
     - failed, control outputs unknown from 78.33 us
     - passed on seeds 1 and 2, 660 of 660 frames matched and every
       control output known

Each column was measured by ``make synth`` with the units built once per
parameter set and ``make gatesim`` on its netlist, on the shared machine
with other jobs running.

Ready of the FRER input
~~~~~~~~~~~~~~~~~~~~~~~

The whole hub run above also showed the ready from ``ptl_frer`` back to
``ptl_psfp`` (``frer_psfp_commit_ready``) unknown from 3.46 us on, with no
effect on the hub's outputs. That time is the end of the FRER init sweep,
1,024 clocks after reset, when the first timeout token enters the stages.
FRER holds its input while a frame or token of the same stream is in flight,
and it compared those streams with the side of the frame at its input. While
the filter's output queue is empty, that side is the unwritten word at the
queue's read pointer, so the ready was unknown whenever something was in
flight and no frame waited. The RTL simulation never showed it, because the
``if`` of the hazard check took the unknown comparison as false.

The valid was low in every such cycle, so no transfer was taken on an
unknown ready, and in silicon a power-up word could only lower the ready in
cycles without a frame. We fixed it at the cause anyway, so that an unknown
on this ready in a later netlist run points to a real fault. FRER now reads
the side only while the valid is high, which leaves every transfer as it was. The ``frer``, ``frer_x``,
``psfp`` and ``psfp_x`` unit tests pass on the changed RTL.

We checked the fix with the RTL hub and the netlists of ``ptl_psfp`` and
``ptl_frer`` (``make gatesim GATESIM_UNITS='psfp frer'``), running
``hub_smoke`` on seed 1. For these runs only, a monitor bound into the hub
counted the core clocks after reset in which the ready was unknown.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before the change
     - After the change
   * - ``ptl_frer`` netlist alone
     - 40,556 cells, 245 ps to spare
     - 40,567 cells, 288 ps to spare
   * - Clocks with the ready unknown
     - 24,653, from 3.46 us to 80.5 us, none with the valid high
     - none
   * - Result
     - passed, 660 of 660 frames matched
     - passed, 660 of 660 frames matched

Tree of ``6007613``
~~~~~~~~~~~~~~~~~~~

The three tests ran again on ``6007613``, the tree of the synthesis figures
above. The netlist was built once per parameter set by ``make synth`` with
the build option given in the Tools document, section Netlist simulation, in 3 minutes and 2.2 GB. Each test ran
with ``make gatesim`` on two threads of the simulator and the seed of its
line in ``dv/top/tests.list``. ``hub_smoke`` ran beside the full synthesis
run, and ``hub_fcs_errors`` beside ``hub_link_errors``, while the load
average stayed between 4 and 9.

The netlist build of the testbench did not compile at first on this tree.
The gate accuracy test can now reset a link's domain (``+reset_link``), and
the task that does it is in a test group that the netlist build leaves out.
That test stops at gate level anyway, because it reads the time base inside
the RTL, so the netlist build now leaves the call out as well (commit
``93a5947``). The bind of ``ptl_host_loss_chk`` is left out of the netlist
build in the same way, because the netlist has no ``ptl_host_loss`` module.
Neither change touches the RTL build of the testbench. ``hub_gate_accuracy``
still fails there as the known issues describe, with 81 later starts on
port 8 outside 0 to 12.8 ns.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``hub_smoke``
     - ``hub_fcs_errors``
     - ``hub_link_errors``
   * - Seed of the list line
     - 1
     - 8
     - 9
   * - Stimulus seed drawn
     - 1916532158
     - 2979803067
     - 2534942457
   * - Netlist
     - 1,803,045 cells, 400,527 registers
     - the same netlist
     - the same netlist
   * - Run time and memory of the simulation
     - 6 minutes, 3.8 GB
     - 13 minutes, 3.8 GB
     - 21 minutes, 3.8 GB
   * - Frames matched
     - 660 of 660
     - 469 of 469
     - 1,067 of 1,067, with 31 replays and 31 naks
   * - Result
     - passed, every control output known
     - passed, every drop counter equal to the model and every
       control output known
     - passed, every control output known
   * - RTL run with the same stimulus seed
     - passed, 660 of 660, capture of 120 uplink frames identical
     - passed, 469 of 469, all 20 drop counters as in the netlist run,
       capture of 89 uplink frames identical
     - passed, 1,067 of 1,067, 31 replays and 31 naks, capture of
       222 uplink frames identical

The counts of ``hub_link_errors`` differ from those on ``1be9641`` with the
same stimulus seed (1,129 frames, 18 replays and 32 naks). The RTL of this
tree gives the same counts as its netlist, so the difference comes with the
RTL. No run restarted after an internal fault of the simulator. The simulated
time of each run was not recorded.

Tree of ``a932a22``
~~~~~~~~~~~~~~~~~~~

This tree counts every drop and sent copy, holds the ports that can wait by
the copies ahead of admission, lets put-backs and enqueues take turns and
limits ``max_frame`` to 1,924. The netlist built once per parameter set took
about 8 minutes and 2.1 GB (1,826,998 cells), and its layout estimate misses
320 MHz by 10 ps on the same kind of path as before, from
``u_grant.grant_evt`` in the credit manager to the port of the unit. This
netlist is only simulated, and the netlist timed above meets. The three
tests ran on it with the seeds of their lines, on one thread of the simulator
each and all three at once, beside a CI run and a synthesis. ``hub_smoke``
passed with 660 of 660 frames in 41 minutes, ``hub_fcs_errors`` with 469 of
469 and all 20 drop counters equal to the model in 48 minutes, and
``hub_link_errors`` with 1,067 of 1,067, 31 replays and 31 naks in 83
minutes. No control output was unknown after reset. The testbench drew other
stimulus seeds from the netlist than from the RTL (1916532158, 2979803067 and
2534942457), and the RTL run of each of those seeds gave the same counts and
uplink captures equal byte for byte. The three checkers of the new count
handshakes name inner nets of their units and are left out of netlist runs,
as the statistics checker is.

Tree of ``a353a36``
~~~~~~~~~~~~~~~~~~~

The uplinks commit first and their copies go ahead of put-backs on this
tree. The netlist built once per parameter set took 3.7 minutes and 2.3 GB
(1,805,200 cells). Its layout estimate misses 320 MHz by 11 ps on a path from
``u_grant.grant_evt`` in the credit manager to the port of the unit, because
synthesis does not know the slack of paths across the borders of the kept
units. This netlist is only simulated, and the netlist timed above meets.
The three tests ran on it with the seeds of their lines, on one thread of
the simulator each and two at a time, at a load average of about 22.
``hub_smoke`` passed with 660 of 660 frames in 13 minutes,
``hub_fcs_errors`` with 469 of 469 and all 20 drop counters equal to the
model in 18 minutes, and ``hub_link_errors`` with 1,067 of 1,067, 31 replays
and 31 naks in 37 minutes. They drew the same stimulus seeds as before, no
control output was unknown after reset, and the RTL run of each stimulus
seed gave the same counts and uplink captures equal byte for byte.

Tree of ``011386a``
~~~~~~~~~~~~~~~~~~~

The release tree adds the sweep hold of FRER and the learning rule of
admission to ``6007613``. ``make synth`` with each unit built once per
parameter set took 3 minutes and 2.3 GB on ``011386a`` (1,803,314 cells), and
the three tests ran on that netlist with the seeds of their lines, on two
threads of the simulator each, at a load average of 8 to 13. ``hub_smoke``
passed with 660 of 660 frames in 9 minutes, ``hub_fcs_errors`` with 469 of
469 and all 20 drop counters equal to the model in 14 minutes, and
``hub_link_errors`` with 1,067 of 1,067, 31 replays and 31 naks in 24
minutes, each at 4.0 GB. They drew the same stimulus seeds as on
``6007613``. Every control output was known after reset, and the RTL run of
each stimulus seed gave the same counts and the same uplink captures byte for
byte.

Tree of ``1be9641``
~~~~~~~~~~~~~~~~~~~

The three tests of the release tree ran again on ``1be9641``. Since
``6b31620`` this tree adds the host loss unit (``ptl_host_loss``) and
changes the host port, the scheduler's window stage and the uplink encoder.
The netlist was built once per parameter set as before, by ``make synth``
with the build option of the Tools document (section Synthesis), in 9
minutes and 2.4 GB. Each test
ran with ``make gatesim`` on one thread of the simulator and the seed of its
line in ``dv/top/tests.list``, at most two at a time, while other jobs kept
the load average between 40 and 75. ``hub_link_errors`` overlapped each of
the other two. The netlist draws the same stimulus seeds as on the release
tree. We ran the RTL again with each of them (``+seed=N``) and compared the
results and the uplink captures.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``hub_smoke``
     - ``hub_fcs_errors``
     - ``hub_link_errors``
   * - Seed of the list line
     - 1
     - 8
     - 9
   * - Stimulus seed drawn
     - 1916532158
     - 2979803067
     - 2534942457
   * - Netlist
     - 1,736,184 cells, 387,938 registers
     - the same netlist
     - the same netlist
   * - Run time and memory of the simulation
     - 35 minutes, 4.1 GB
     - 29 minutes, 3.8 GB
     - 81 minutes, 4.0 GB
   * - Frames matched
     - 660 of 660
     - 469 of 469
     - 1,129 of 1,129, with 18 replays and 32 naks
   * - Result
     - passed, every control output known
     - passed, every drop counter equal to the model and every
       control output known
     - passed, every control output known
   * - RTL run with the same stimulus seed
     - passed, 660 of 660, capture of 120 uplink frames identical
     - passed, 469 of 469, every drop counter as in the netlist run,
       capture of 89 uplink frames identical
     - passed, 1,129 of 1,129, 18 replays and 32 naks, capture of
       213 uplink frames identical

A result of passed means that the log ends with ``PASS`` and holds no error
and no failed assertion, and that ``make gatesim`` exited with 0. The
checker of the control outputs was bound in every run. The host loss unit is
not kept as a module, so the bind of its own checker (``ptl_host_loss_chk``)
finds no target in the netlist, and the simulator warns and runs without it.
The frame and link counts of ``hub_fcs_errors`` and ``hub_link_errors``
differ from those of the release tree with the same stimulus seeds. The RTL
of this tree gives the same counts as its netlist, so the difference comes
with the RTL. The simulated time of each run was not recorded.

Release tree
~~~~~~~~~~~~

The release tree (commit ``6b31620``) contains the FRER change above and the
banked storage of the link crossing's publishing FIFO (``ptl_frame_fifo``),
so it synthesizes as it stands. The pool checker binds to nets inside the
hub, which the netlist does not keep by name, so netlist runs leave it out.

The three tests ran on one netlist, built once per parameter set as above,
each with ``make gatesim`` and the seed of its line in ``dv/top/tests.list``.
None of these lines has plusargs other than the test name. The testbench
draws its stimulus seed from the simulator's seed, and the netlist build
draws a different one from the RTL build (for ``hub_link_errors`` with seed
9, 2534942457 where the RTL draws 883110951). A netlist run therefore sends
other traffic than the RTL run of the same list line. To compare the two, we
ran the RTL again with each netlist run's stimulus seed (``+seed=N``). Every
such RTL run passed with the same frame, replay and nak counts, and its
capture of the uplink frames was identical byte for byte to that of the
netlist run.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``hub_smoke``
     - ``hub_fcs_errors``
     - ``hub_link_errors``
   * - Seed of the list line
     - 1
     - 8
     - 9
   * - Stimulus seed drawn
     - 1916532158
     - 2979803067
     - 2534942457
   * - Netlist
     - 1,735,414 cells, 387,801 registers
     - the same netlist
     - the same netlist
   * - Synthesis, time and memory
     - 11 minutes, 2.3 GB
     - the same run
     - the same run
   * - Simulated time
     - 236.3 us
     - 249.3 us
     - 609.0 us
   * - Run time and memory of the simulation
     - 35 minutes, 3.8 GB
     - 33 minutes, 4.1 GB
     - 67 minutes, 3.8 GB
   * - Frames matched
     - 660 of 660
     - 477 of 477
     - 1,071 of 1,071, with 27 replays and 34 naks
   * - Result
     - passed, every control output known
     - passed, every drop counter equal to the model and every control
       output known
     - passed, every control output known

The simulated time of ``hub_smoke`` is the end time of its netlist run. The
other two netlist runs did not record theirs, so their figures are the end
times of the matching RTL runs. Every run used one thread of the simulator,
on the shared machine at a load average of 20 to 90 on its 8 cores, and
``hub_link_errors`` overlapped each of the other two. The FRER input ready
monitor described above was not bound in these runs.

The previous release tree, ``e3b2422``, did not synthesize as it stood. Its
publishing FIFO kept its storage in one array of 4,672 bits, and synthesis
refuses an array over 4,096 bits that is not behind a RAM wrapper. With the
FRER change and the banked storage of commit ``01b2602`` added, its netlist
(1,700,987 cells and 383,869 registers, synthesized in 6 minutes and 2.3 GB)
passed ``hub_smoke`` on seed 1 (236 us, 660 of 660 frames matched) and
``hub_fcs_errors`` on seed 8 (249 us, 477 of 477 frames matched and every
drop counter equal to the model), each in 34 minutes and 3.8 GB. The FRER
monitor was bound in those runs and found the ready known in every core
clock after reset, 75,548 clocks in ``hub_smoke`` and 79,708 in
``hub_fcs_errors``. On an earlier tree (commit ``3628195`` with the same two
changes) both tests passed as well. There the ``hub_smoke`` run restarted
once from time zero after an internal fault of the simulator (see the Tools
document, section Netlist simulation), and its second pass passed.

Earlier runs
~~~~~~~~~~~~

Before the whole hub ran, the test ran on the RTL hub with the largest set of
units swapped for their netlists, each synthesized alone at full size with
the same script and constraints. A unit whose instance sets parameters kept
its RTL there, because its netlist has none. Each row below was run with
``make gatesim`` and ``GATESIM_UNITS`` naming its units.

.. list-table::
   :header-rows: 1

   * - Units at gate level
     - Gate-level cells
     - Result
   * - ``ptl_link`` (8), ``ptl_xgmac`` (2), ``ptl_host``, ``ptl_ingress``,
       ``ptl_parser``, ``ptl_fdb``, ``ptl_psfp``, ``ptl_frer``,
       ``ptl_frer_count``, ``ptl_timebase``
     - 527,178
     - passed, every control output known (17 minutes)
   * - the above, with ``ptl_credit``, ``ptl_admit``, ``ptl_bufmgr``,
       ``ptl_eqm`` and ``ptl_port_events``
     - 720,419
     - passed, every control output known (29 minutes)
   * - the units of the first row, with ``ptl_sched``, ``ptl_credit``, ``ptl_admit``,
       ``ptl_bufmgr``, ``ptl_eqm`` and ``ptl_port_events``
     - 1,122,739
     - stopped unfinished after 47 minutes

Not run
-------

* The hub was not laid out whole. At 1.8 M cells it is more than three
  times the scheduler, the largest block laid out in one run, and its RAM
  depths are package constants, so it cannot be reduced as a whole.
* The routed netlist of ``ptl_credit`` is proved in its four parts, each
  module against its own RTL, not as one design. The whole proof gave no
  answer in 30 minutes on earlier layouts, and it was not run on the layout
  of ``4573447`` (see Credit manager in parts).
* The scheduler of ``17aeda9`` has no passing layout. Its layout misses
  setup at WC by 2.6 ps on one path, which has to be shortened in the RTL,
  and its routed parts were proved by the equivalence target after ``make
  pnr`` stopped at the report check (see Scheduler).
* The routed netlist of ``ptl_sched`` is proved in its three parts, each
  module against its own RTL, not as one design. The whole synthesized
  scheduler gave no answer in 60 minutes with x matched (see Scheduler
  without reads past the end).
* No equivalence check covers the hub netlist of ``make synth`` as a whole.
  Each laid-out block is proved against its own RTL instead.
* Of the top-level tests, only ``hub_smoke``, ``hub_fcs_errors`` and
  ``hub_link_errors`` were run on the whole hub netlist of ``6007613``, each
  on the seed of its list line. The hub netlist of ``make synth``, with
  each place of a unit built where it stands, was not simulated.
* The netlist runs of the release tree did not bind the FRER input ready
  monitor, so that ready was watched only in the runs of ``e3b2422``.
* The flight queue of ``ptl_frer`` stays in flops although it is behind the
  RAM wrapper, as described below.
