Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second reading of the plan added
cases 14 to 18, and the cases from 19 on were found by the tests and by
reasoning after the units were built. Each row gives the failing case, its
severity, the fix taken into the design and the test or run that shows the
fixed behaviour. A row whose test does not exist yet says "not yet".

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 34 14

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A frame ends on a cell boundary and its context then stays idle. The
       context's pre-allocated spare has no owner, so the leak audit frees it
       after two sweeps while the context still holds it, and two later frames
       share one cell.
     - High
     - The owner entry is written when a cell joins a frame. Spares are owned
       by their context and the audit never takes them. An idle context
       returns its spare after 1 us, and the conservation check counts spares.
     - ``bufmgr`` (spares held across three audit sweeps, then every cell back on the free list), ``hub_leak_audit``
   * - 2
     - Every (port, class) compares its grants with the same free count, so
       eight endpoints hold credit for far more cells than are free, and a
       credited frame finds no cell. Descriptors are not counted at all.
     - High
     - Grants add to promised cell and descriptor counts. Drop classes,
       uplinks and thresholds see only unpromised space. Copies beyond the
       promise are counted as fan-out overrun. Every cell is taken from the
       free list against the unpromised cells at that moment, with a floor
       of 0 for credited frames and 128 for everything else, and every
       descriptor likewise at admission with floors of 0 and 1,088. A frame
       without credit that needs a cell at the margin is cut and counted as
       ``DROP_NO_SPACE``, and the host waits. The grants leave 128 cells and
       1,536 descriptors unpromised, and the descriptors of each hold class
       stay within an equal share, so no class visited late is starved (see
       Unpromised pool in the interface specification).
     - ``credit`` (hold classes with a nearly full buffer, every hold class
       granted while the descriptors bind, seeds 1 to 30),
       ``hub_saturation_pool`` and ``hub_cell_rate_pool`` (free cells and
       descriptors checked against the promise in every cycle), ``hub_thresh_hold_drop`` (every endpoint holds its credit while hold classes and the uplinks fill the buffer, and only the drop class loses copies), ``hub_saturation`` (host frames to congested hold classes held back while every port runs at full rate), ``admit`` (host hold against the unpromised cells and descriptors), ``hub_putback_windows`` (host copies to hold classes held back while the endpoints' grants promise most descriptors), ``hub_descriptor_drops`` (an uplink flood behind closed gates runs out of unpromised descriptors, and hold-class broadcasts past their promise are dropped for fan-out, with every copy either sent or counted)
   * - 3
     - The port FIFO has no field for the R-tag sequence or the receive
       timestamp, so recovery sees untagged frames and the generated sequence
       cannot reach the transmitting MAC.
     - High
     - A metadata word leads every frame through the port FIFOs in both
       directions.
     - ``hub_frer`` (a stream sent on both uplinks is delivered once), ``xgmac`` (R-tag removal and insertion), ``hub_recovery`` (sequence numbers kept through pass-through hubs on a four-hub ring)
   * - 4
     - Sequence 40 arrives first on a full uplink pool. Recovery marks it
       seen and admission then drops it, so its twin is discarded as a
       duplicate and the frame is lost.
     - Medium
     - Stream state is written back only when at least one copy is admitted.
       Generation likewise uses no number on a dropped frame.
     - ``frer`` (the first twin refused by admission, the second passed)
   * - 5
     - With a fetch lead longer than a short frame, a shaped class dispatches
       several frames before the first started report arrives, and bursts
       over its rate.
     - Medium
     - The shaper runs on the scheduler's projected timeline and charges each
       frame at dispatch.
     - ``gate`` (a shaped class of 64-byte frames stays within its idle slope over every window), ``hub_cbs``
   * - 6
     - A 1,500-byte copy consumes 24 credits and is aborted after 10 cells.
       The endpoint returns 10, so 14 credits are lost for good and the class
       later starves.
     - High
     - The sender gives back the credits of cells it never sent, and the
       receiver returns credit for every cell it received.
     - ``link_ram_double`` (cells returned plus cells given back equal cells sent), ``credit`` (give-back)
   * - 7
     - A copy whose descriptor fails its check cannot be released, because the
       head cell is only in the descriptor, so the frame is never freed.
     - High
     - The queue link entry also holds the head cell with its own code, and
       the free walk falls back to the next pointer stored in the cell RAM.
     - ``bufmgr`` (descriptor double-bit error, every cell returned), ``hub_err_desc_ecc`` (every descriptor damaged under six copies waiting for the host, every cell and descriptor free once they have gone out), ``hub_err_link_ecc`` (every cell link entry damaged under two frames waiting for the host, every cell back after the free walk)
   * - 8
     - With 200 ns gate entries and one class always open, a look-ahead of four
       entries never shows enough open time for a 1,522-byte frame, and its
       queue stops.
     - High
     - A second walker runs one horizon ahead and queues each class's coming
       open and close times. It also applies list swaps early.
     - ``gate`` (200 ns entries with one class always open reach 99.9% of its rate), ``hub_gate_swaps`` (swaps on a link and an uplink while frames wait in the guard band, refused swaps and refused admin writes)
   * - 9
     - A copy lost on the fast path arrives later on the slow path behind
       three newer frames, and vector recovery passes it out of order.
     - High
     - A per-stream in-order mode, on by default, discards frames behind the
       last one passed and counts them as out of order.
     - ``frer`` (in-order mode on and off with a frame lost on one path), ``hub_recovery`` (one ring direction cut in mid-run, every frame delivered once and in order), ``hub_recovery_windows`` (both edges of the history window, late, rogue, duplicate and out-of-order frames, and a reset by the timeout), ``hub_recovery_full`` (as ``hub_recovery``, with all eight links of each hub in use, best-effort background into every link and uplink and out of every link, uplink and host port, and ring bit errors in both directions), ``hub_recovery_tool_cut`` (as ``hub_recovery_full``, with the cut on the segment into the tool controller)
   * - 10
     - 65-byte frames need 8.2 M cells/s per endpoint link, which with a
       full-rate host fills 98% of the cell slots, and single-port tracking
       RAMs need two accesses per cell.
     - High
     - The cell link, owner, free list and frame state RAMs are 1R1W, and the
       host port gets only the write slots the network ports leave.
     - ``ingress`` (65-byte frames at line rate on every port), ``hub_cell_rate`` (all ten ports at 65 bytes with a full-rate host, no drop, audit sweeps under load)
   * - 11
     - A control block started just before a start window delays the gated
       frame past two port clocks, and an ungated replay can run while the
       replayed frame's gate is closed.
     - High
     - The transmitter starts no control block that would overlap a pending
       window start, and none ahead of a gated packet whose window is open,
       except in the slot right after a link frame, which the projection
       counts. Both port kinds check a window at the clock that carries the
       start on their pins. A link frame waiting for its gate is projected
       from one port clock after the opening, so the next window does not
       open before it has run. Replays stay ungated, the gating target is
       measured on first transmissions, and a window that opens during a
       replay is a miss.
     - ``link_gate`` (gated starts within two port clocks with control blocks active), ``link_gate_chain`` (gated windows back to back at the projected ends), ``xgmac`` (uplink starts 0 to 12 ns after the opening at the launching edge), ``hub_gate_accuracy`` (an uplink and an endpoint link over 100 windows, the link with traffic from its endpoint and bit errors both ways, windows near a nak or replay left out, later frames of a window 0 to 12.8 ns behind the frame before as counted in clocks of their port).
   * - 12
     - A 64-byte express frame from an uplink sent to all eight endpoints
       reaches about 169 cycles for its eighth copy.
     - High
     - The lookup starts at 32 bytes and express frames take priority at every
       shared resource. The latency target is measured on the eighth copy.
     - ``hub_latency_express`` (eighth copy of an eight-way fan-out)
   * - 13
     - With one frame in flight per context, back-to-back 64-byte frames reach
       only 39 to 50% of line rate on an uplink.
     - High
     - The scheduler keeps a projected timeline per context and dispatches
       while it is less than the fetch lead ahead, so several short frames are
       in flight.
     - ``hub_line_rate`` (back-to-back 64-byte frames on both uplinks and the host port)
   * - 14
     - An endpoint port sends a steady backlog of 64- to 256-byte packets, each
       start window opening at the end of the packet before. No gap is left
       for an ack or credit return, so the endpoint runs out of credit or
       replay space and finally re-syncs.
     - High
     - Control-block slots are reserved in the projected timeline at a bounded
       interval, and counted when a frame is checked against its gate.
     - ``sched`` (one control-block slot counted per link frame), ``hub_short_backlog`` (64- to 256-byte packets backlogged toward an endpoint that also sends, no replay or re-sync)
   * - 15
     - Two preemptable classes share one egress context. A class 1 frame cut by
       its own gate closing occupies the context until the gate reopens, so
       class 0 sends almost nothing in its own window.
     - High
     - A preemptable frame is dispatched only if all of it fits before its
       gate closes. A frame delayed past the close, or one that misses its
       window, is aborted and requeued with its buffer reference kept.
     - ``gate`` (preemptable frames dispatched only when they fit), ``link_putback`` and ``link_putback_sweep`` (the link aborts a late or missed copy, gives back its credit and discards copies up to the resume flag), ``sched`` (put-back reports, order at the queue heads, release on the done report and the resume flag), ``eqm`` (pushes to the queue heads under random traffic), ``hub_putback_windows`` (two preemptable classes in alternating windows), ``hub_putback_hold`` (a preemptable packet caught by a hold cannot end before its gate closes, so it is aborted, put back and sent again, and every frame arrives once and in order), ``hub_putback_open`` (1500-byte packets of a class open in every entry wait out the hold and are never put back), ``hub_credit_clamp_giveback`` (copies lost when their link goes down are reported done with code 1, counted as port-down drops and not as sent, so the frames counted match the frames the endpoint receives).
   * - 16
     - Software steps PTP time back by 1 s while traffic flows. Start windows
       and projections are now 1 s ahead, so every network port stops for 1 s.
     - High
     - Projections, start windows and shaper time run on a free-running count
       that is never stepped. A step restarts both gate walkers, and waiting
       frames get new windows.
     - ``gate`` (backward PTP step in mid-traffic), ``xgmac`` (windows on local time across steps)
   * - 17
     - A double-bit error in the queue link entry that names B as A's
       successor makes B and every descriptor behind it unreachable, so the
       class stops until core reset.
     - High
     - A second coded copy of each next-descriptor index is kept in a
       separate RAM, written at the same enqueue and read when the first copy
       fails its check.
     - ``eqm`` (a queue of 204 copies with every first-copy link damaged, drained by dequeue and by the flush). With both copies damaged, the copies behind the cut are released by the queue sweep: ``eqm`` (six cuts in mid-traffic with put-backs, and a cut right behind a put-back copy that sits behind another put-back), ``hub_qlink_double`` (every cell and descriptor free after drain), ``hub_qlink_cuts`` (one queue cut nine times, held after its seventh cut until the sweep has ended, then every cell and descriptor free)
   * - 18
     - Link frame 50 is nak'd and its replay RAM word has a double-bit error.
       The re-sync resumes at 50, reads the same word and re-syncs again
       without end.
     - High
     - That sequence number is replayed as an aborted link frame with a good
       CRC, its kind and class kept outside the replay RAM. The credits of
       its unsent cells are given back and the link continues.
     - ``link_ram_double`` (uncorrectable replay words sent as aborted frames while the link continues)
   * - 19
     - An express copy cut by a link loss is counted as sent, and a copy whose
       last link frame is unacknowledged at a re-sync without state is
       counted both as sent and as ``DROP_PORT_DOWN``.
     - Medium
     - The link counts every copy of both contexts itself, as sent when its
       last link frame is acknowledged and as a port-down drop when it is lost
       with the link or its last frame is unacknowledged at a re-sync without
       state. The core counts no link copy.
     - ``hub_link_copy_counts`` (an express copy cut by a PCS loss, two copies unacknowledged at an endpoint reset and an express copy partly sent at one, each counted once)
   * - 20
     - A nak outside the window is a nak received and a protocol error in the
       same link clock. The link's one event source for both keeps only the
       protocol error, and other counts that meet on one source are lost the
       same way.
     - Medium
     - Every count of a link has a lane of its own in ``ptl_link_stats``, which
       adds up counts that arrive while its last event waits.
     - ``hub_link_stat_pair`` (three naks outside the window, each counted as a nak and a protocol error), ``hub_link_stat_burst`` (corrections of every payload word in overlapping replays on all eight links, counted in full)
   * - 21
     - A shaped preemptable copy is put back after its dispatch charged the
       shaper, and it is charged again when it is dispatched again. A class
       whose copies are often put back falls below its idle slope by one
       frame per put-back.
     - Medium
     - The push of a put-back copy to its queue head gives its shaper the
       whole charge back, capped at hiCredit, so the copy is charged once.
       Since case 27 the words of its aborted attempt are kept off that
       give-back.
     - ``hub_cbs_putback`` (a shaped class of 1500-byte frames put back by a hold in most cycles still sends its idle slope over its open time, less hiCredit minus loCredit and one frame)
   * - 22
     - Uplink and host copies are counted as sent at dispatch. A gated uplink
       copy held by a received local fault until its window closes is
       discarded unsent but counted as sent, with no ``DROP_LATE``, and a
       poisoned uplink or host copy is counted both as sent and as
       ``DROP_POISON``.
     - Medium
     - Every port counts its own copies. The uplink counts a copy as sent
       when its last byte leaves, with the stored length taken at the
       crossing, and as ``DROP_LATE`` when it discards it. The host port
       counts at the ``tlast`` transfer. Neither counts a poisoned copy, and
       the core makes no count at dispatch.
     - ``hub_uplink_late_counts`` (eight gated uplink copies held by a local fault, each counted late and none as sent), ``hub_poison_copy_counts`` (copies poisoned on two links, uplink 8 and the host port, none counted as sent), ``xgmac`` (sent, late, poisoned and underrun copies counted against the frames on the line), ``host`` (good and flagged copies counted against the frames at the AXI slave)
   * - 23
     - The fit check asks for the projected time plus 16 ns plus one 64 ns
       window unit, because the start window's span is carried in 64 ns
       units. An express window 20 ns longer than its frame is never
       eligible, so its copies wait uncounted until the list changes.
     - Medium
     - The span is carried in 8 ns units, which still cover the look-ahead
       horizon, and the check asks for two of them on top of the 16 ns. The
       specification states the margin, and a frame is eligible whenever
       its gate is open 48 ns longer than its projected time plus guard band.
     - ``hub_gate_fit_margin`` (60-byte class 7 frames on link 0 and uplink 9 in windows 48 ns longer than their projected time, each started inside its window), ``gate`` (dispatched frames end before their gate closes)
   * - 24
     - A link frame is handed to the port crossing only after its CRC check,
       and its words then cross at one per link clock, so a 64-byte express
       packet leaves the link 24.6 core cycles after its terminator against 8
       in the latency budget.
     - Low
     - The link writes each link frame into its crossing as the words arrive
       and publishes the frame at its check. A frame that fails the check is
       taken back whole, so the core never sees it.
     - ``hub_rx_latency`` (4.1 core cycles to leave the link), ``link_ber`` and ``hub_link_errors`` (bad link frames taken back from the crossing), ``port_xing_frames`` (words published in random groups)
   * - 25
     - Admission makes the first enqueue of a frame wait for its reference
       count, and it flagged the copy of the first destination step as that
       first enqueue. When the lowest destination of a frame is dropped, the
       count is written on the drop step and no enqueue is flagged, so the
       counter of written counts drifts up by one and wraps at eight. A frame
       whose own count then wraps it to zero waits for ever, its other copies
       fill the enqueue buffer, and every ingress port stops. In long
       saturation runs this overflowed an uplink crossing and took endpoint
       links down through their replay limit.
     - High
     - The flag goes with the first admitted copy of the frame.
     - ``hub_admit_first_dropped`` (40 frames to links 0 and 3 that lose their link 0 copy for space, each followed by a frame to the other seven links, all delivered)
   * - 26
     - An uplink frame that meets a full ingress crossing is never counted as
       ``DROP_FIFO_OVERFLOW``. A frame cut there ends with a length error and
       is counted as runt or oversize, and one dropped whole at its start is
       not counted at all. Only ``ERR_FIFO_OVERFLOW`` is raised.
     - Low
     - A cut frame ends with its own word error, which admission counts as
       ``DROP_FIFO_OVERFLOW``. The MAC counts frames dropped whole in a
       statistics event of that counter.
     - ``xgmac`` (a cut frame ends with the overflow error and is not counted by the MAC, a frame dropped whole is counted once)
   * - 27
     - A head copy whose projected time plus guard band and margin is longer
       than every open interval of its class never fits. It waits for good,
       is never counted and blocks every copy behind it (60-byte express
       packets on link 0 whose class 7 opens for 276 ns).
     - High
     - Each walker keeps the longest open interval per class over a whole
       cycle of the list. A head that does not fit now and is longer than
       that interval is dequeued ahead of its context's classes, released
       without being sent and counted as ``DROP_LATE`` at its port, using no
       endpoint or shaper credit.
     - ``hub_late_express`` (all 30 packets counted late), ``gate`` (drops,
       counts and releases agree), and the bound of 256 cycles in the gate
       checker
   * - 28
     - After a swap the longest interval of the old list would drop copies
       that the new list fits, and a first cycle read after a start or swap
       sees an interval across the cycle start in part only.
     - Medium
     - The figure is hidden while a swap is armed and is latched at the
       second wrap of the walker after a start or swap cut.
     - ``gate`` (300 ns figure after two cycles, none while armed, 1,000 ns
       after two cycles of the new list), ``hub_late_swap``
   * - 29
     - A class that is closed in every entry, or whose longest interval
       cannot hold the guard band alone, would have every copy dropped as
       late although no frame of it could ever be sent with that list.
     - Low
     - Such a class keeps its copies queued, as behind any closed gate, until
       a list that opens it is swapped in or the guard band is lowered.
     - ``hub_gate_never_open``, ``hub_gate_swaps`` (20 us guard band),
       ``gate`` (class 3 of link 2 kept, then sent)
   * - 30
     - A credited frame's promise ends when its link reports the cells, at
       the frame's check, but the ingress context takes the cells later. In
       between the cells show as unpromised, and an uplink frame, a host
       frame or a drop-class frame can take them, after which the credited
       frame takes cells promised to another class. Frames in reception,
       spares and the commit pipeline also took cells and descriptors on
       counts that did not show them (lowest unpromised count -107 cells in
       saturation).
     - High
     - Every take is checked when it is made, on counts that are at most
       two pops and one grant old, and its floor covers them. Credited
       frames may take the pool down to zero, and everything else stops at
       the margins, which cover the credited cells and frames between a
       link's check and the buffer (112 cells and 107 frames of 10 copies).
     - ``hub_saturation_pool`` and its seeds 2 to 4 (the pool check on in every top-level test), ``hub_pool_burst``, ``hub_pool_grant_pop``, ``hub_pool_thresh_live`` and ``hub_pool_reset_core`` (the pool at its floor while every port starts a frame, grants meet takes, thresholds change and the core is reset), ``ingress`` (takes at and below the margin)
   * - 31
     - Credited frames with more copies than their promise take
       descriptors down to zero. Endpoints that keep their returns back and
       send 60-byte broadcasts at fan-out 2 (2 descriptors promised, 10
       taken per frame) empty the unpromised descriptors, and a unicast
       hold-class frame within its own promise is then dropped as
       ``DROP_FANOUT``.
     - High
     - Only the copies within a credited frame's own promise (its cells
       times its fan-out, in port order) may take the pool down to zero.
       Its further copies stop at the 1,088-descriptor margin like copies
       without credit.
     - ``admit`` (credited broadcasts with the pool under the margin)
   * - 32
     - A start word of a frame without credit that waits for a head cell
       while the pool is at its margin blocks the link's crossing, which
       both contexts share. A credited frame behind it waits as long as
       egress frees nothing, and its link may reach the replay limit.
     - High
     - Such a frame is dropped whole at its start word as
       ``DROP_NO_SPACE`` and takes no cell. A credited frame takes its head
       cell at floor 0.
     - ``ingress`` (uplink and drop-class frames dropped at their start word while credited frames take the pool below the margin)
   * - 33
     - With the pool at its margin, uplink frames wait for head cells until
       their crossing overflows, so congestion raises
       ``ERR_FIFO_OVERFLOW`` and counts ``DROP_FIFO_OVERFLOW`` instead of
       ``DROP_NO_SPACE``.
     - Medium
     - The fix of case 32. An uplink frame never waits for a cell.
     - ``ingress``, ``hub_saturation_pool`` (no error bit set)
   * - 34
     - A write of ``PORT_FANOUT`` rescales the promised descriptors at once,
       because they were the credit outstanding times the fan-out of the
       moment. Raising every fan-out from 2 to 4 with 4,992 descriptors
       promised promises 9,984 of 8,192.
     - Medium
     - The promised descriptors are kept per (link, class): a grant adds its
       cells times the fan-out at the grant, a return takes away its cells
       times the fan-out of the moment, and they go to zero with the
       promised cells.
     - ``credit`` (fan-out and class mode written with credit outstanding)
   * - 35
     - A write of ``hold_classes`` that makes a drop class a hold class
       pulls its outstanding credit window into the promise without any
       check against the pool, so 8 links with 32 cells each take the pool
       126 cells below zero at once.
     - Medium
     - The promised cells are kept per (link, class) as well, raised only
       by hold-class grants and lowered by returns, whatever the class mode
       is later.
     - ``credit`` (fan-out and class mode written with credit outstanding)
   * - 36
     - The floor of a take without credit was given as "more than 128" in
       one place and "at least 128 after the take" in another.
     - Low
     - One rule, with both bounds: a take without credit never leaves fewer
       than 128 unpromised and is always made with 130 or more before it.
     - ``ingress`` (pool floor checked in every cycle)
   * - 37
     - A core reset in the middle of a host frame loses that frame without a
       count in either direction. The crossings are emptied, so the core
       never sees the frame end, and the host port counted only its sent
       copies.
     - Low
     - The host port counts a frame from the host that was still open when
       the core went down as ``DROP_TRUNCATED``, and a copy to the host that
       it had begun as ``DROP_PORT_DOWN``. Both counts wait in the host
       clock domain until the core is up again.
     - ``host`` (core down in mid-frame both ways, one count of each),
       ``hub_reset_core_host_cut`` (both counters read 1 and the sent
       counter 0 after the reset)
   * - 38
     - An uplink copy that waits to start when a fault is received is
       discarded and counted as ``DROP_LATE``, although it missed no window
       and the fault has taken its port down.
     - Low
     - Such a copy counts as ``DROP_PORT_DOWN``, like every other copy lost
       with its port. A copy discarded for its window alone stays
       ``DROP_LATE``.
     - ``xgmac`` (two copies pushed into a remote fault, one gated, both
       counted as port-down and none as late), ``hub_late_uplink`` (gated
       copies waiting at a fault on uplink 9 add up with the sent ones only
       as port-down drops)
   * - 39
     - A copy whose middle link frame is replaced by an abort after an
       uncorrectable replay RAM word is counted as sent, with the bytes of
       its later frames only, once its last frame is acknowledged, although
       the endpoint dropped the packet at the abort. The specification counts
       such a copy as nothing.
     - Low
     - The walker of the replay store marks a packet broken at an abort and
       counts no sent copy at its last frame. The copy stays uncounted,
       because the endpoint may hold the original frame and the link cannot
       tell, and ``ERR_REPLAY_ECC`` reports it.
     - ``link_ram_double`` (copies counted as sent never exceed the packets
       the peer delivered)
   * - 40
     - The queue manager and egress read arrays of 88 queues, 19 contexts
       and three FIFO entries by indexes wide enough to pass their ends.
       Simulation gives x there and synthesis any value, so the proofs of
       their netlists give no answer while that x must match.
     - Low
     - Each such read goes through a copy of its array padded with zeros to
       every value of the index. No read falls outside its array, and
       behaviour in range is unchanged.
     - ``eqm``, ``egress``, ``fifo``, the top-level tests of the queue path,
       and the synthesis-only equivalence target (both blocks proved with x
       matched)
   * - 41
     - A put-back copy of a shaped class gets its whole dispatch charge back,
       so the part of it that went out before the abort at its gate close is
       never charged. With a hold in every gate cycle, class 2 of link 2 put
       719.6 kbit on the wire, whole frames and aborted attempts together,
       where the idle slope allows 673.8 kbit.
     - Medium
     - The link reports in ``EVT_PUTBACK`` the words of the copy's link
       frames in the aborted attempt, and the push gives the shaper back the
       dispatch charge less those words.
     - ``hub_cbs_abort_charge`` (the traffic of ``hub_cbs_putback``, with the wire bits of whole frames and aborted attempts within the idle slope times the open time plus hiCredit minus loCredit and one frame)
   * - 42
     - The drain of ``hub_saturation_2`` ends with 28 class 0 copies still
       queued to endpoint link 5 after 2 ms. Whether a unit holds the queue
       (a missing ``EVT_DONE`` would stop the context for good once 16 copies
       wait) or the link is still busy could not be told from the ports.
     - Medium
     - None in the scheduler or the link. Link 5 was busy for the whole
       drain and sent 2.07 ms of projected wire time, so the backlog that
       admission let build up is longer than the window. Two progress bounds
       are now asserted, so a stalled context or a lost report fails at once.
     - ``ctx_served`` and ``copy_reported`` in the scheduler's checker, in every test; ``hub_saturation_2`` finishes its drain within the window that the testbench computes
   * - 43
     - A host that holds ``m_axis_tready`` low from the middle of a copy
       through a core reset and its init sweep gets the next copy appended
       to the cut one, because the host port closed a cut copy only while
       the core was down. The cut copy is also never counted.
     - Medium
     - The host port keeps a cut copy owed its flagged one-byte ``tlast``
       beat until the beat on ``m_axis`` has been taken, and takes no word
       of a later copy meanwhile. The port-down count is made with the
       flagged beat, so it comes once whenever the beat goes out. The host
       checker asserts the flagged close.
     - ``host`` (core down and up again with ``m_axis_tready`` held low),
       ``hub_reset_core_host_held`` (held beat, flagged close and a fresh
       next copy in that order, one port-down drop and one sent copy)
   * - 44
     - A core reset in the middle of an uplink frame loses it without a
       count in either direction. On the transmit side the encoder then
       drains the first copy after the reset as the rest of the cut one, so
       that copy is lost uncounted as well.
     - Medium
     - The uplink counts a received frame still open at the crossing when
       the core goes down as ``DROP_TRUNCATED``. An open copy gets an empty
       poisoned end word from the MAC itself and counts as
       ``DROP_PORT_DOWN``, and copies that wait to start while the core is
       down are discarded as at a fault.
     - ``xgmac`` (core down in mid-frame both ways, one count of each and
       the next frame each way whole), ``hub_reset_core_uplink_cut`` (both
       counters of uplink 9 read 1 after the reset and the next four
       copies out of it arrive in order)
   * - 45
     - The link puts copy A back, and its domain is reset before the
       scheduler has pushed A back. The scheduler ended the put-back at the
       port-down edge and released every copy read out, A included, so A was
       neither sent nor counted. A loss of ``link_pcs_up`` was suspected too,
       but there the crossing stays up and the put-back ends as usual, and
       the link does not stay in its discarding state after the link is up.
     - Medium
     - A port that goes down during a put-back keeps the episode. Every copy
       from the first put back on counts as reported put back with no wire
       words, the preemptable reader drops what is left of them, and once
       the port is up they are pushed back and sent, or flushed after the
       hold-off as ``DROP_PORT_DOWN``.
     - ``hub_putback_link_reset`` (every class 0 copy arrives in order, no copy counted twice), ``hub_putback_link_down`` (every copy sent or dropped once, none discarded after link-up), ``sched`` (port resets inside put-backs)
   * - 46
     - A nak of a preemptable link frame arrives just before a hold's tag.
       The replay started without looking at the hold, so preemptable data
       went out in the express window.
     - Medium
     - A replay whose next link frame is preemptable and carries payload
       waits until the release, with everything behind it. Express and empty
       abort link frames of a replay still go.
     - ``link_hold_replay`` (bit errors and holds, no preemptable link frame with payload, new or replayed, starts inside a hold), ``a_replay_not_held`` in the link checker
   * - 47
     - ``hub_putback_windows`` on list seed 3: class 0 of port 3 sends
       97.97% of what its windows allow. Of 147 frames sent back to back, 95
       start one link clock and 21 two clocks after the end of the one
       before. Every gated link frame was projected one clock after its
       window opened, so each frame of a run cost an idle clock, and a start
       that was late by more cost the frames behind it too. About 100 ns of
       each window went unused and the last frame no longer fitted.
     - Medium
     - The scheduler adds the clock only to a frame that waits for its gate
       or its fetch. The link starts a packet no earlier than the start of
       the packet before plus its projected words, and until a few clocks
       past that packet's projected end compares windows with the copy taken
       at its start plus 6.4 ns a clock.
     - ``hub_putback_windows_3`` (frames of a run back to back, but 98.96% against 99%, a known failure), with ``hub_gate_accuracy``, ``hub_hold_timing``, ``link_gate`` and ``link_gate_chain`` for the start accuracy
   * - 48
     - ``hub_pool_thresh_live`` on list seed 83 writes ingress reservations
       of 0 to 2,000 cells under traffic. The reservations came to more than
       the buffer, so the shared pool was empty and link 4 class 2 was
       granted only its own 11 cells. Its head packet of 1,399 bytes needs
       22, so it waited for good with every cell of the buffer free.
     - High
     - Every hold class has a floor of its reservation or 24 cells (one
       tagged 1,522-byte frame), whichever is more, used in its ceiling and
       in the unused floors kept out of the shared pool. The specification
       gives the limits under which a waiting packet of up to 1,522 bytes is
       always granted, and ``ERR_CONFIG`` is raised past them.
     - ``credit`` (every class reserved at 0 is granted 24 cells), ``hub_pool_thresh_live`` on seed 83 (no endpoint frame lost or held, and a pass when the test allows ``ERR_CONFIG``, which the listed test does not yet), four more seeds (not yet)
   * - 49
     - 64 hold classes share 6,656 descriptors, 104 each. At fan-out 10 the
       share was turned into cells by dividing by 16, which gives 6 cells, and
       even 27 classes at fan-out 10 got only 13 of the 24 cells of a long
       packet.
     - High
     - Every hold class has a descriptor floor of 24 cells at its fan-out,
       and the share is divided among the classes after the floors. The
       descriptor room is turned into cells at the exact fan-out by
       comparators against its multiples.
     - ``credit`` (27 classes at fan-out 10 and 34 at fan-out 8 each hold 24 cells), the top-level test of long packets at high fan-out with the pool check (not yet)
   * - 50
     - Link 0 class 2 takes 4,013 cells through alpha while link 1 class 2
       holds 39, both idle. A write raises class 2 of link 1 to 4,030 cells,
       and it is granted them. Link 4 then comes up with a 24-cell packet and
       finds 21 cells, with the floors summing to only 4,078.
     - High
     - The check covers commitments and not only settings: per hold class
       its floor or its cells in use and outstanding, whichever is more, and
       the promise still held by former hold classes, in cells and
       descriptors. Apart from case 59, grants never take the commitments
       past 8,064 cells or 6,656 descriptors, so only a write can, and it
       raises ``ERR_CONFIG``. The hub cannot take back credit, so the specification
       states that the guarantee returns once that credit is used or its
       link re-synced, and gives the safe write order.
     - ``credit`` (limits passed by settings and by a raised reservation, error once on each entry), ``cells_past_after_write`` in the grant checker. The case of credit held above the floors before the write has no test yet
   * - 51
     - A class at fan-out 10 holds 55 cells (550 descriptors). Its fan-out
       is lowered to 2 and it sends two 24-cell packets, leaving 7 cells and
       454 descriptors promised against a new ceiling of 371. It is never
       granted again and waits with 7 cells for a 24-cell packet.
     - High
     - At each visit the scan cuts the pair's promised descriptors to its
       promised cells times its present fan-out, unless a return of the pair
       meets the visit. This only lowers the promise.
     - ``credit`` (a class with 24 cells at fan-out 10 lowered to 2 promises 48 descriptors after the next visit), ``promise_in_fanout`` in the grant checker
   * - 52
     - ``MAX_FRAME`` raised to 1,600 and a reservation of 11 cells: the floor
       of 24 cells is below the 25 cells of a 1,596-byte packet, and the class
       waits as in case 48 with no error.
     - Medium
     - No change to the floor, because the task of the floor is the
       1,522-byte frame and the grant unit does not see ``MAX_FRAME``. The
       specification states that a hold class taking longer packets needs a
       reservation of at least their cells, and that their descriptors beyond
       24 cells come from the share.
     - Not covered by a test
   * - 53
     - All floors sum to 8,063, so the shared pool holds 1 cell. A class with
       alpha 16 is visited first and granted 16 cells, and a class that comes
       up after it finds 9 cells for a 24-cell packet.
     - Medium
     - A grant takes a class past its floor only by what the shared pool
       holds above the floor guard of 150 cells. The guard covers the
       credited cells between the links and their contexts (112), the longest
       frame, whose cells return before its free reaches the cells in use
       (30), and returns while the sums are taken (8).
     - ``credit`` (a class with alpha 128 alone on 500 cells stops at 326, and a class coming up later gets its floor), ``floor_guard`` in the pool checker
   * - 54
     - A hold class at fan-out 0 promises no descriptors, so eight such
       classes reserved at 1,008 cells can promise the whole pool and hold the
       host and the uplinks off for good.
     - Medium
     - A hold class at fan-out 0 raises ``ERR_CONFIG`` (index bit 2), and the
       specification requires a fan-out of at least 1.
     - ``credit`` (a fan-out of 0 on one hold class raises the error alone)
   * - 55
     - An error raised at every pass of the scan is captured again as soon as
       software re-arms ``ERR_FIRST``, so a later ECC error is never the first
       error. Sums taken over a pass can also mix entries from before and
       after two writes that keep the total.
     - Medium
     - The sums are taken every cycle in two register stages, and the error
       is raised once when a limit is first passed, again only after the
       condition has ended. ``ERR_FIRST`` reads port 0 and the limits past in
       ``ERR_FIRST_INDEX``. The write order is given, and 64 hold classes at
       the reset reservation of 128 cells are outside the limits.
     - ``credit`` (one error with both limits past, none when the settings return within them, one on each new entry), ``config_index`` in the pool checker
   * - 56
     - The shared pool and the descriptor room left by the floors are
       negative under load. Taken unsigned, 2,464 - 6,144 wraps and gives a
       ceiling of 294 descriptors instead of 96.
     - Low
     - Both are signed and taken as zero when negative, and the sums are 23
       bits per link and 26 over the links.
     - ``credit`` (random traffic with 688 descriptors above the margin, floors past the descriptor limit)
   * - 57
     - The endpoint's own receive space for a hold class is below 24 cells.
       It clamps every grant, never sends a long packet, and the cells the hub
       counts as outstanding stay promised.
     - Low
     - No change, because the hub cannot see the endpoint's setting. The
       specification states it as a condition of the guarantee.
     - Not covered by a test
   * - 58
     - With 688 free descriptors above the margin and 32 hold classes at
       fan-out 2, the descriptor floors (1,536) do not fit. The first 14
       classes in the scan take their floors and the rest get nothing while
       the load lasts.
     - Medium
     - While the free descriptors cannot hold the floors, each class gets an
       equal share of them as before. Only when the floors are past 6,656,
       so that they cannot fit at idle either, may a class that has its share
       be granted the rest of its floor, and only when the unpromised
       descriptors hold all of it.
     - ``credit`` (every hold class granted after each drain at 688 descriptors above the margin, and with 64 classes at fan-out 10 one class of the 6,656 gets its floor)
   * - 59
     - A class below its floor has cells between its link's report and
       their commit, which count neither as outstanding nor as in use. A
       visit then grants it up to those cells past its floor, and the cell
       commitments can pass 8,064 without a write.
     - Medium
     - No fix. Counting the cells at the report would need every reported
       cell to be matched by a later commit or free of the same pair, which
       has not been shown for frames that end before their commit. The
       overshoot is at most the class's cells in that window, and it is
       reported as ``ERR_CONFIG``.
     - ``cells_past_after_write`` in the grant checker (unit tests only), no top-level test yet
   * - 60
     - Uplink 8 sends a window of short gated frames queued back to back.
       Each frame starts on the first clock on which its window is open, in
       lane 0, up to one clock after the start of the frame before plus that
       frame's projected time. The start reports move the projection later by
       that much, so the lateness adds up along the run, about 2.3 ns a frame
       and up to 196 ns over a window. Gaps between the frames are 12 to 23
       bytes, the deficit idle count never removes an idle and no frame starts
       in lane 4. Frames behind another start up to 35.2 ns after the end of
       the frame before.
     - High
     - The window of a gated uplink copy now opens at its gate's opening, or
       at the dispatch when the gate is already open, and its span runs from
       there to the same latest start. The projection, the fit check, the
       shaper charge and the start record keep the projected start. Two
       causes held the frames back: the window, which opened at the
       projection, and the encoder's window check, which began a clock after
       it took the metadata, although the metadata arrives with the last
       word of the frame ahead. The encoder now checks from the cycle that
       takes the metadata, so a frame can start in the next column, in lane
       4. In the fit tests the gaps behind a queued frame are 9 to 15 bytes,
       about half of those frames start in lane 4, later starts are within
       5.8 ns either side of the end of the frame before, and no run falls
       more than 7.7 ns behind the opening plus the projected times.
     - ``hub_uplink_fit``, ``_2`` and ``_3``, which fail on a later start
       over 12.8 ns, a gap outside 9 to 15 bytes or no start in lane 4,
       ``hub_uplink_wire_gated`` and ``_2`` (gaps, lane-4 starts and fits in
       two gated windows a cycle), ``hub_uplink_wire_rate`` (ungated, 12.0000
       bytes a gap on average). ``gate`` checks that the projection follows
       late starts.
   * - 61
     - With the uplink projection late as in row 60, the scheduler admits a
       short frame into the end of a window that the wire no longer has room
       for. The uplink discards it at the close and counts it as
       ``DROP_LATE``, 0 to 3 frames in 110 windows, with no fault. A hold
       class in such a window would lose frames the same way (by reasoning,
       not tested).
     - High
     - Fixed with row 60. The uplinks keep to their projections, and the fit
       tests count no ``DROP_LATE`` in 110 windows on either uplink.
     - ``hub_uplink_fit``, ``_2`` and ``_3``
   * - 62
     - A frame from the host is cut by a reset of the host domain two or
       three beats after its first, before any of its words has crossed to
       the core. The core never sees it and the host side that took it is in
       reset, so it is counted nowhere. Frames cut five beats in or later are
       counted as ``DROP_TRUNCATED``. Run on the earlier RTL, the test of the
       fix showed that a frame cut just after its first beat was not counted
       either, nor were frames cut after 2 or 3 beats, while those cut after 4
       to 6 beats were.
     - Medium
     - The host port toggles a flag for every first beat it takes. The flag
       is reset with the core and not with the host domain. The core keeps
       the number of frames taken whose metadata word the ingress has not
       read, and in the fourth core clock in which it sees the port down it
       counts that number once as ``DROP_TRUNCATED`` at the host port. A frame
       whose metadata word was read is truncated by the ingress as before. A
       frame whose words had all entered the crossing without being read is
       now counted too.
     - ``hub_reset_host_beats`` (reset with the first beat offered, after 1
       to 6 beats, between frames and just after the last beat),
       ``hub_reset_host_counts``, ``hub_reset_host_counts_2``,
       ``hub_host_cut_beats`` (three lines, a reset after each of beats 1 to
       8, each cut frame counted once and sent again), ``host`` (the flag
       keeps every first beat across a reset)
   * - 63
     - A gated uplink frame first in its window starts up to 1.9 ns before
       its gate opens by the core's time, most often after a reset of the
       uplink's domain. The port's copy of time has no fault. Its error
       against the core's time is a sawtooth of -3.7 to +3.7 ns that repeats
       every 800 ns, because the snapshot reaches the port through the
       synchronizer in two or three port clocks, and a reset or a small clock
       offset only moves the point of it that an opening sees. The encoder's
       start decision sees that error as -2.7 to +3.7 ns, 0.5 ns early from
       the half nanosecond the copy adds to centre its truncation. With a
       look-ahead of 12 ns for a start column that reaches the pins 12.8 ns
       after the decision, the first start fell 2.9 ns before to 9.9 ns after
       the opening. The endpoint links have the same copy and looked ahead
       19 ns for 19.2 ns. Link 5 in ``hub_gate_accuracy`` with a reset of its
       domain started 15 first frames 0.0 to 1.1 ns before the opening.
     - Medium
     - The uplink encoder looks ahead 9 ns to the opening, which leaves
       3.8 ns for the copy running ahead, and keeps 12 ns for the latest
       start. A start column is then never before the opening by the core's
       time and at most 12.9 ns after it, by the error above. A copy running
       late can put a start at most 3.5 ns past the latest start, as before,
       and the frame still ends inside the 12-byte gap that its projected
       time counts after it, so the close takes no margin and the 22 ns of
       the uplink fit check are not spent on it. A first start in lane 4
       gains nothing, because the window check, the start record and the
       tests all time a start at its column. The link opens a window 4 ns
       later on its copy and holds control blocks back until then, so its
       first start falls 0.5 to 13.3 ns after the opening, 0.5 ns over the
       two port clocks of the requirements at the worst point of the copy's
       error. Without that hold a control block took the 4 ns and put two
       first starts 24.5 and 27.3 ns late.
     - ``hub_reset_uplink_counts`` and ``hub_reset_uplink9_counts`` (first
       starts 1.1 to 10.8 ns, none outside its gate, both fail on row 68),
       ``hub_gate_accuracy`` with
       ``+reset_link`` (link 5 first starts 4.1 to 10.4 ns over 106 windows,
       no list line yet)
   * - 64
     - A poisoned uplink copy discarded unsent for its window or a fault is
       counted by the uplink as ``DROP_LATE`` or ``DROP_PORT_DOWN`` and by
       the core as ``DROP_POISON``. Both counts lower the number of handed
       copies that the core keeps for the uplink, so a later reset of the
       uplink's domain misses one copy in flight.
     - Medium
     - The uplink counts a discarded copy when its last word has been
       drained, where the poison is known, and counts nothing for a poisoned
       one.
     - ``xgmac`` (poisoned copies that miss their windows and poisoned
       copies discarded in a remote fault count nothing at the uplink),
       ``hub_poison_copy_counts``, ``hub_uplink_late_counts``,
       ``hub_ledger_uplink_poison_fault`` and ``_2`` (six copies poisoned
       while waiting for their window at a fault, each counted once)
   * - 65
     - After a core reset the host port and the uplinks send the counts of
       copies cut by it, or sent whole across it, once the core is up. A
       host that holds ``m_axis_tready`` low past the init sweep sends its
       count after new copies were handed to it, and that count lowers the
       number kept for a new copy, so a later reset of the host domain
       misses that copy.
     - Medium
     - The ports mark the counts of copies handed before a core reset with
       bit 7 of the ``EVT_STAT`` code. The core adds them to their counter
       and keeps them out of the number of handed copies. The endpoint links
       do not mark theirs yet, which needs a new copy to be handed before the
       link's count of a copy lost at the core reset reaches the core.
     - ``hub_reset_core_host_held_counts`` (cut copy held, next copy handed
       and then lost in a host domain reset, two port-down drops), ``host``
       (cut copies and a held ``tlast`` beat counted with the mark, the next
       copy without), ``xgmac`` (cut copy counted with the mark)
   * - 66
     - An express link copy is poisoned by an uncorrectable cell and the link
       then goes down while the copy is on the wire. The egress reader
       counts it as ``DROP_POISON`` and the link as ``DROP_PORT_DOWN``, and
       both counts lower the number of handed copies that the core keeps for
       the link.
     - Medium
     - The core alone counts a poisoned link copy. Each transmit context of
       the link keeps the poison flag of the copy's last word and counts
       nothing for a poisoned copy. A copy abandoned in mid-packet is counted
       when its last word has been drained, where the flag is known, and a
       poisoned preemptable copy lost with the link reports its end with
       ``code`` 0, so the core counts its poison as for one sent.
     - ``hub_poison_link_down`` (one count, poisoned), ``hub_ledger_express_poison_loss``
       (two lines of eight rounds, a PCS loss or a domain reset at a random
       time after the damage, every copy counted once)
   * - 67
     - A poisoned link copy whose first link frame is found uncorrectable in
       the replay RAM while its packet is still being sent is counted by the
       link as a replaced copy and by the core as ``DROP_POISON``.
     - Low
     - The link counts a copy whose packet it ends for a replaced link frame
       when its context has drained the copy's last word, and counts nothing
       if that word carries the poison flag (see row 66).
     - ``hub_poison_replaced`` (one count, poisoned), ``hub_ledger_replaced_poison``
       (two lines of three rounds), ``link_replace`` (six replaced copies,
       each counted once)
   * - 68
     - With the fix of row 60, an uplink frame queued behind another starts
       when its gap of 9 to 15 bytes allows, up to 2.4 ns before the start of
       the frame before plus that frame's projected time, which counts a gap
       of 12 bytes. ``hub_gate_accuracy`` takes that point as the schedule of
       a later frame and counts starts in whole clocks between the edges of
       the start columns, so a lane-4 start counts 3.2 ns early. It fails 85
       later starts on uplink 8 at -0.8 to -5.6 ns.
     - Medium
     - None yet. The schedule of a frame behind another on an uplink, and so
       the point from which the two port clocks of the requirements count,
       has to be settled between the deficit idle count and the test.
     - ``hub_gate_accuracy`` (fails)
   * - 69
     - An uplink frame whose start character is in lane 2, lane 5 or lanes 1
       to 3 is not taken as a frame at all. Nothing is counted, although a
       start in any lane but 0 and 4 is a framing error.
     - Low
     - The receiver opens a frame on a start character in any lane but 0
       and 4, ends it at once with a framing error and discards the rest up
       to its terminator. A stray start after the terminator in the same
       column opens its frame on the next word.
     - ``xgmac`` (starts in each of lanes 1 to 3 and 5 to 7, in lanes 1 to 3
       and 2 and 3 together, and after a terminator in the same column),
       ``hub_uplink_start_lanes``
   * - 70
     - ``MAX_FRAME``, ``REPLAY_CFG`` and ``RTAG_CFG`` drive the link and
       uplink logic straight from the core registers. A write under traffic
       can be sampled as a mix of old and new bits for one port clock, for
       example a replay limit going from 8 to 7 read as 0, which forces a
       re-sync without state.
     - Medium
     - The global settings cross with the port settings in each port
       crossing's handshake. The core holds a copy of both until the port has
       loaded it, and a port sees the core up only once it holds a copy.
     - ``port_xing`` (settings seen at the port only as offered together and
       only at a handshake load), ``hub_settings_crossing``
   * - 71
     - The constraints put every clock in an asynchronous group, and nothing
       bounds the paths that this cuts: the gray-coded FIFO pointers, the
       data announced by a synchronized request (held settings, time
       snapshot, published FIFO pointer, APB address and data) and the FIFO
       storage read mux. Placement and repair may stretch them freely.
     - Medium
     - Every path from one clock to another has a maximum delay of one
       capture period without the clock tree latencies, and no hold check.
       The sign-off report gives the worst slack of each clock pair, and the
       report check fails a block whose crossing paths are timed without the
       bound, not at all, or late.
     - ``make pnr`` of the uplink form of the port crossing (sign-off
       document, Layout)
   * - 72
     - A host frame of 40 bytes directed to link 4 goes out as a 40-byte
       packet. An endpoint drops a packet under 60 bytes as a runt, so short
       host frames, such as a 58-byte PTP Sync message, are lost at the
       endpoints.
     - High
     - The link transmitter pads a packet under 60 bytes with zeros to 60,
       masking the bytes past the end of its last word, and writes the zero
       words to the replay RAM too. The replay store keeps the packet's own
       length for the sent count and a flag that replays the frame at 60
       bytes.
     - ``hub_link_runt`` (a 40-byte frame to link 4 and one frame of each
       length from 1 to 59 bytes to the links, each received as 60 bytes with
       zeros behind the frame, sent bytes counted as stored), ``link_runts``,
       ``link_runts_ber`` (replays of padded frames)
   * - 73
     - A link packet refused at the check of its first link frame (100 bytes
       with ``K_END_MORE``, ``K_ABORT``, or over ``max_frame`` minus 4) is
       counted nowhere, because the receiver publishes an error end only for
       a packet that is already open.
     - Medium
     - A packet refused at its first link frame owes the core a metadata word
       and a close word, which are written at the check and in the idle
       clocks after it. A frame whose header comes while words are still owed
       is refused and replayed. A first link frame over the length limit
       keeps its words, so the core counts it as oversize.
     - ``hub_link_first_frame`` (two framing drops and two oversize drops
       counted), ``link_rx``
   * - 74
     - With a replay limit of 1 and an endpoint holding its acks, the re-sync
       at the limit can fall between the choice of a replayed link frame and
       its start word. The frame never leaves, but 'Link frames resent' has
       counted it.
     - Low
     - The link counts a resent frame at its start word.
     - ``hub_link_resent_count`` (26 replay time-outs from 1.0 to 3.5 us,
       counter equal to the replayed start words on the wire)
   * - 75
     - 'Naks sent' is counted when the receiver asks for a nak. A nak waiting
       for its block slot behind a link frame is dropped by a re-sync at the
       replay limit, and stays counted although it never left.
     - Low
     - The link counts a nak when its block starts.
     - ``hub_link_nak_count`` (damaged link frames from the endpoint during
       26 replays that end in a re-sync, counter equal to the naks the
       endpoint received)
   * - 76
     - Unlisted offsets of the gate blocks (+0x28 to +0x3C) and of the gate
       list and shaper windows (+0x08, +0x0C, +0x30 to +0x3C) complete without
       ``apb_pslverr``. The other blocks and windows flag theirs.
     - Low
     - ``ptl_gate`` flags them, reads them as zero and passes none of them
       on to the gate units or the windows.
     - ``hub_gate_holes`` (every read and write of the 72 offsets flagged,
       the listed registers around them unchanged)
   * - 77
     - Link copies shorter than 60 bytes are projected at their own length,
       so the gate check, the projections, the shaper charge and the put-back
       give-back count a 40-byte packet as 30 words while the link pads it to
       60 bytes, 40 words. Such a copy is admitted to a window 64 ns too
       short, and a copy behind it is projected 64 ns early.
     - Medium
     - The gate check (``wire_ns_of``) and the window stage
       (``link_words_of``, which also gives the shaper charge and the
       give-back) count a link copy under 60 bytes as 60 bytes, as they do on
       an uplink. The link counts the words of such a packet at 60 bytes for
       the hold of the packet behind it and for the words of an aborted
       attempt.
     - ``hub_window_short`` (40-byte copies in a 250 ns opening counted late),
       ``hub_window_short_run`` (40-byte copies back to back at least 256 ns
       apart), ``sched`` (projections of
       copies of 1 to 300 bytes against a model that pads)
   * - 78
     - A gated express link copy that fits its gate is dropped as
       ``DROP_LATE`` on an idle link. A 60-byte copy dispatched at the fetch
       floor with its gate closing 441 ns after the view's base passes the
       check with 2 ns to spare and gets a window of two units (8 ns). The
       link opens it 4 ns late on its copy of local time, and the copy moves
       by 6 or 7 ns a clock, so whether a clock falls inside depends on where
       the dispatch lands in the 50 ns cadence of the copy's reloads. Where
       none does, the link reports a miss and the copy counts as late.
     - High
     - The room of the check on a link is 17 ns (``LINK_FIT_NS``), so a window
       is at least four units (16 ns) long: 4 ns of late opening and 12 ns,
       the largest step of the copy between two clocks, which comes at a
       reload. The check takes the fetch floor 173 ns after the view's base,
       where the window stage puts it, instead of 168 ns. A gated link packet
       that waits when the run time of its context would end keeps that time
       until it starts, since a return to the copy there can step by 15 ns.
       The uplink keeps 22 ns, which leaves a waiting frame 20 ns of window
       where it needs 15 ns. The example of the specification moves to
       274 ns.
     - ``hub_window_fit``, ``_2`` and ``_3`` (610 pairs each, swept over the
       cycle and then around the narrowest window with 17 list bases, every
       60-byte copy sent in its gate and only the 128-byte copies late;
       before the fix 23 copies lost on one line and 50 or more on the
       others), ``hub_link_fit`` and ``hub_uplink_fit`` (three lines each)
   * - 79
     - ``apb_rst_n`` reaches the register file and the interrupt output
       without a synchronizer, so its release comes at any point of the
       ``apb_clk`` cycle and can break the recovery time of the APB flops
       under an access that starts in the first cycle after it.
     - Medium
     - The APB reset goes through a reset synchronizer on ``apb_clk`` like the
       other domains' resets and is released two clock edges after the pin.
     - ``hub_reset_sync_apb_release`` (pin released at eight points of the
       clock period, the reset inside rises at the second edge and the first
       access completes normally)
   * - 80
     - A write to 0x003A and a read of 0x0039 answer with ``apb_pslverr``
       instead of reaching ``SCRATCH``, because the register file compares
       and decodes every address bit.
     - Medium
     - The register file takes the word address from ``apb_paddr`` on entry,
       so the ``STATUS`` answer and every unit decoder see bits 1:0 as zero.
     - ``hub_reset_sync_byte_address`` (unaligned writes and reads of a
       global, an interrupt, a time base and a port register, and
       ``STATUS``)
   * - 81
     - ``TIME_SEC_LO``, ``TIME_SEC_HI``, ``TIME_FRAC``, ``LOCAL_NS`` and
       ``LOCAL_SEC_LO`` read what was latched before a core reset, or a random
       value after power-on, until the first ``TIME_NS`` read.
     - Low
     - The latch registers of the time base are reset to zero.
     - ``hub_reset_sync_time_latch``, ``hub_reset_sync_time_latch_x`` (reads
       before any ``TIME_NS`` read after power-on and after a core reset)
   * - 82
     - A reset of one port domain reaches the core in the middle of a core
       clock cycle. Each crossing FIFO reset both sides from the AND of both
       resets with asynchronous assertion, so ``rd_valid``, ``wr_ready``,
       ``wr_free`` and the read data of the core side changed between core
       clock edges under core registers that the port reset does not clear,
       and a core reset did the same to the port sides. The snapshot flags of
       the time copy and the register answer to the APB side were reset the
       same way while the other domain could be sampling them.
     - High
     - Each FIFO side stops at once only on its own reset and at its own
       clock edge on the other side's, through a four-phase reset handshake
       (``ptl_xing_reset``). A side clears its pointers only while the other
       side is stopped and holds its copies of the other side's pointers at
       zero until it starts again. The handshake flops are reset only while
       both resets are asserted. The snapshot flags and the register answer
       are no longer reset.
     - ``fifo_reset_edge`` (both FIFOs, both directions, each reset at seven
       points between the other side's edges), the checkers of both FIFOs
       (outputs move only at their own edges), formal ``async_fifo``,
       ``frame_fifo`` and ``frame_fifo_banks``
   * - 83
     - A stream with a history length of 1 drops every frame after the first
       as ``DROP_ROGUE``, because the recovery table makes d at least the
       history length rogue and the next number has d = 1.
     - Medium
     - A history length of 1 passes d = 1 and drops d = 0 as a duplicate.
       Every other history length keeps the window of 802.1CB, in which d
       from 1 to the history length minus 1 is new.
     - ``hub_recovery_history_one`` (in-order and plain mode),
       ``hub_ports_history_1_in_order``, ``_1_plain``, ``_2_*``, ``_32_*``,
       ``frer`` (table at history lengths 1, 8 and 32)
   * - 84
     - The port hold-off and the recovery reset timeout are counted in whole
       microseconds of a free-running tick, whose first tick can come at
       once, so they fire between T - 1 and T µs. An uplink down for 3,465 ns
       with a 4 µs hold-off is flushed, and the twin of a recovered frame
       5,235 ns after it with a 6 µs timeout passes as a new first frame.
     - Medium
     - Both wait for one tick more than their setting and fire between T
       and T + 1 µs, never early. A hold-off of zero still flushes at once.
     - ``hub_holdoff_phase``, ``hub_recovery_timeout_phase`` (12 trials
       each at random phases), ``frer`` (a twin just under the timeout at
       every phase of the microsecond, sweep resets never before the timeout)
   * - 85
     - Under random load with broadcasts and no express class, the
       preemptable context of link 5 asks for a cell for 73 core cycles while
       links 0 to 4 are served several times, and its link frame ends with
       ``K_END_MORE`` after 64 or 128 bytes. The cell and descriptor read
       ports keep one round-robin pointer for every context, and each grant to
       an uplink, host or express context moves it past the top, so the next
       preemptable grant goes to the lowest-numbered requester again.
     - Medium
     - Each priority level of both read ports has a pointer of its own that
       only grants at that level move. The egress checker bounds the wait of
       a requesting context to one grant to each other member of its level.
     - ``hub_cell_read_fairness`` (three seeds, no preemptable link frame
       ends short), ``egress`` (preemptable link contexts beside streaming
       uplinks and host, passed over at most 7 times)
   * - 86
     - With express copies on every link behind a slow dispatch output, a
       preemptable link context is passed over 26 times at the scheduler's
       serve stage while others of its level are served again. The serve
       stage puts express contexts ahead of the rest through one round-robin
       pointer, and each express grant sends it back to the lowest-numbered
       requester of the other contexts.
     - Medium
     - The express contexts and the other contexts have a pointer each, which
       only grants at that level move. The scheduler checker bounds the wait
       of a requesting context to one grant to each other member of its level.
     - ``sched`` (every level kept full behind a dispatch output ready 30%
       of cycles, passed over at most 10 times)
   * - 87
     - A core reset clears the request and the acknowledgement synchronizer
       of the settings handshake in ``ptl_port_xing``, so the core side
       reloads its held copy at the next core edge while the port may be
       loading it for the request in flight. Separately, the port's view of
       the core and the egress FIFO's stop come from two synchronizers of the
       core reset, which can resolve an edge apart, so a port could take an
       egress word after it sees the core down. Neither shows in a zero-delay
       simulation.
     - Medium
     - The request and its acknowledgement are reset only while both sides
       are in reset, and the held copy is loaded only out of core reset and
       once the port has acknowledged. The port sees the core up only while
       every egress FIFO runs, and sees egress words only while it sees the
       core up. The crossing checker asserts both.
     - ``port_xing``, ``port_xing_x``, ``port_xing_frames`` (eight more core
       resets at random phases of the handshake, checker fails on a reload
       while the port loads)
   * - 88
     - Both uplinks send 60-byte broadcasts back to back at line rate while
       every port drains. The copy stage needs 297.6 M of the 320 M cycles a
       second, and each admitted copy also waits whenever egress takes the
       single port of the descriptor RAM, the free descriptor list or the
       queue link RAMs, or the write port of the tag RAM for a clear. 66 to
       70 frames of 300 per uplink are dropped at the ingress FIFO as
       ``DROP_FIFO_OVERFLOW`` (2 with 80-byte frames).
     - Medium
     - The descriptor, free descriptor list and queue link RAMs have a read
       and a write port, and the tag RAM is split into two banks by the
       lowest descriptor bit, so a clear is written beside a set of the other
       bank. Admission then hands out a copy every cycle whatever egress does.
       The two tag banks were later replaced by queued bits in flops (row 91).
     - ``hub_uplink_broadcast_rate``, ``hub_uplink_broadcast_rate_80``
   * - 89
     - Every endpoint holds its credit and the host sink is stalled while
       both uplinks flood 60-byte broadcasts and the host sends 167 frames to
       the links. The uplink copies take the unpromised descriptors down to
       the 1,088 margin, which leaves nothing for the host frames that
       already have their cells when the host hold is raised, and three of
       them are dropped as ``DROP_NO_DESC``.
     - High
     - Copies outside a promise from the network ports stop at the host hold
       level of 1,288. Host copies, like credited copies within their
       promise, may take the pool down to zero, because the credited frames
       and host frames on their way need at most 1,270 below that level
       and may reach admission in either order.
     - ``hub_host_desc_hold``
   * - 90
     - Link 0 classes 0 to 4 become hold classes at fan-out 10 while the
       endpoint still holds 32 cells of drop-class credit in each, and the
       uplinks flood broadcasts into stalled links. The reports of the
       endpoint's 160 one-cell broadcasts take nothing off the promise, but
       admission took each frame's cells times its fan-out as its promise,
       so their copies go below the host hold level and take the
       descriptors of the host frames and credited frames on their way. A
       fan-out raised after the grant does the same.
     - High
     - The credit manager passes the descriptors each report took off the
       promise to admission, which keeps them per (link, class). Every frame
       of the class claims its cells times the fan-out from them as far as
       they go, and only a credited frame's copies within that claim may go
       below the floor.
     - ``admit`` (frames with none and with half of their descriptors
       released). No top-level test shows the loss yet.
   * - 91
     - Both uplinks flood broadcasts while a port-down flush clears a tag
       every cycle, or while the free list hands out descriptors of one
       parity, which the release order can bring about. Tag clears wait for
       a cycle in which their bank has no set, the four clear slots fill and
       enqueues wait for them. 500 enqueues beside a flush with even
       descriptors took 1,473 cycles.
     - High
     - The queued bit of each descriptor is kept in a flop. A clear lowers
       it in its own cycle and only a set writes the tag RAM, which is one
       bank again, so no clear of egress, a flush or the sweep takes a cycle
       from an enqueue. A set wins over a clear of its own descriptor.
     - ``eqm`` (500 enqueues beside a flush of two ports, in 500 cycles)
   * - 92
     - Both uplinks send 60-byte broadcasts at line rate while endpoint link
       0 sends 60-byte broadcasts too. The copy stage needs 336.7 M
       destinations a second of its 320 M, and 6 and 14 of 300 uplink frames
       are dropped as ``DROP_FIFO_OVERFLOW``.
     - High
     - The commit pick serves the uplink contexts first, then the express
       link contexts, the other link contexts and the host, and an enqueue
       of an uplink frame's copy goes ahead of a put-back. The links wait on
       credit and in their receive crossing, the host on ``s_axis_tready``
       and the put-back in the scheduler.
     - ``hub_uplink_rate_beside_link``, ``hub_uplink_rate_link_packets``
       (four lines), ``hub_uplink_rate_express_links``,
       ``hub_uplink_rate_putback``, ``ingress``, ``eqm``
   * - 93
     - The host sends a directed frame of 7 to 10 bytes. The ingress fills
       its missing source bytes with zeros, so it reads as
       02:00:00:00:00:00, which in the testbench is a station behind
       endpoint link 0. Admission learned that address on the host port
       because it learned directed frames. A later host frame to the
       station found only the host port and was dropped as
       ``DROP_NO_ROUTE``.
     - High
     - Admission learns no directed frame, as the interface specification
       asks, and no frame under 12 bytes, which holds no whole source
       address.
     - ``hub_ports_host_learning``, ``admit``
   * - 94
     - A stream with recovery stops, while frames of other streams reach
       the elimination stage in every cycle (a queue of frames of one
       stream that wait on each other's updates, or admission holding
       them back). The timeout sweep takes only cycles that no frame
       wants, so it never visits the stopped stream, whose reset is
       never counted.
     - Medium
     - After 63 cycles without a visit the sweep holds new frames at the
       input until it has taken its next cycle, so every stream is
       visited at least once in 1,024 such waits. A frame of the stopped
       stream still makes its own reset on arrival.
     - ``frer``, ``hub_ports_recovery_timeout_count``
   * - 95
     - Both uplinks send 60-byte broadcasts at line rate and endpoint link
       1 floods express broadcasts, so with the uplinks first and strict
       order below them the uplinks and link 1 take every commit slot. The
       preemptable context of link 2 gets none, its receive crossing stays
       full and refuses every link frame, and after 8 replays of the 6 us
       timeout its endpoint re-syncs and hold-class frames are lost.
     - High
     - Each level of the commit pick below the uplinks that has waited
       through 32 commits is due and goes ahead of the levels that are not,
       and due levels take turns, so every link and the host is served
       within a bound while the uplinks leave room.
     - ``hub_uplink_rate_starve``, ``_3``, ``ingress`` (commit wait),
       ``ingress_pick`` proof
   * - 96
     - Both uplinks send 60-byte broadcasts at line rate beside an express
       flood of endpoint link 1 and hold-class traffic of link 2, so
       admission drops a copy in nearly every cycle. The statistics lane
       that holds the drop counters takes one update a cycle and is shared
       with the other port counters, so admission's event queue fills and
       28 drop events are lost. Their copies are neither sent nor counted.
     - High
     - Each (port, reason) has an accumulator that adds up the drops of all
       four drop sources in the cycle they happen, and a flusher hands the
       non-zero ones round robin to a drop bank of their own. Every other
       count source either comes first in its bank or holds its event until
       the statistics unit takes it.
     - ``hub_uplink_rate_starve_2``, ``hub_drop_counts_overload`` (two
       lines), ``stats``, ``stats_drops`` and ``stats_drops_fair`` proofs
   * - 97
     - Every endpoint link closes class 0 at a common time while class 7
       is express, and both uplinks and the host broadcast. The port event
       source's queue waits behind a window miss count for the shared lane
       that admission's drops fill, and a sent frame or byte count queued
       behind it is lost (one to three per draw).
     - High
     - As row 96. The port events hold a count until it is taken, and the
       sent counts have lanes that only the port events use.
     - ``hub_sent_counts_putback`` (three lines), ``stats``,
       ``count_sampler``, ``link_loss``, ``credit``, ``frer_count``
   * - 98
     - ``MAX_FRAME`` holds 2,295. A 1,940-byte uplink frame passes the MAC's
       length check, the ingress cuts it at 30 cells and admission counts it
       as ``DROP_TRUNCATED`` rather than ``DROP_OVERSIZE``.
     - Low
     - The register block hands the ports at most 1,924, and the register
       reads back as written.
     - ``hub_max_frame_clamp``, ``regs``
   * - 99
     - Both uplinks and the host send 60-byte broadcasts at line rate while
       an endpoint link sends express packets to an idle link. The ports ask
       for more destinations than the copy stage hands out, the 19 frames
       between the commit pick and admission fill with host frames, and an
       express packet takes up to 314 core cycles.
     - High
     - The ingress counts the destinations of every frame committed and not
       yet past admission's first stage. The preemptable link contexts and
       the host frames that are not express are held while their frame would
       find more than 24 of them ahead.
     - ``hub_latency_express_overload`` (three lines),
       ``hub_latency_express_uplinks``, ``ingress``
   * - 100
     - As row 99, with a gate that counts the frames of the held levels. With
       one frame allowed the links fall to 62.7% of their rate, and with two
       an express packet still takes 183 cycles.
     - High
     - The gate counts the destinations of the frames of every level, as in
       row 99, so the uplinks' frames count and a unicast frame counts one.
     - ``hub_cell_rate``, ``hub_cell_rate_pool``,
       ``hub_latency_express_overload``
   * - 101
     - Seven endpoint links send preemptable broadcasts and the host sends a
       frame of an express class to an idle link. The host commits last and
       its context is held, so the express frame waits until the host level
       is due, about 320 cycles.
     - Medium
     - A host frame of an express class commits at the express level and is
       never held.
     - ``hub_latency_express_host``, ``ingress``
   * - 102
     - Admission drops a copy in every cycle while a port sends counts. A
       count that waits for the statistics unit in its port's pending
       register holds the port's start, done and credit events behind it.
     - Medium
     - Timing and credit events pass a held count, and a port whose pending
       event is a count sits out of the shared slot while the count output
       is held, so errors and stamps of other ports still go.
     - ``hub_port_events``, ``hub_link_counters``, ``hub_link_stat_burst``
       (the held case itself is covered by the checker only)
   * - 103
     - Seven links put back 16 copies each at a common gate close while an
       express frame reaches admission. The put-backs take the queue link
       RAM ahead of every enqueue but an uplink copy, so the copy stage and
       every frame behind it stop for 112 cycles.
     - High
     - A put-back that passes a waiting enqueue lets it go next, so the copy
       stage keeps at least half its rate through a burst.
     - ``eqm`` (checker), ``hub_uplink_rate_putback`` (three lines),
       ``hub_putback_*``. The latency under a put-back burst was not
       measured.
   * - 104
     - Both uplinks send untagged 60-byte broadcasts to every port and the
       links and the host keep frames waiting. A due level commits 10 copies
       whatever is ahead, which leaves about 1% of the copy stage spare, so
       after a stall of 21 cycles the copies ahead stay high for about 2,300
       cycles and an express frame can take up to about 161 cycles.
     - Medium
     - A due level may commit only while its frame finds at most 34 copies
       ahead, and after 16 more commits it goes whatever is ahead, so no
       level is shut out.
     - ``ingress_pick`` proof, ``ingress``, ``hub_uplink_rate_starve`` and
       ``_3``. The case itself was not measured.
   * - 105
     - The host sends a broadcast of a class that is not express and then an
       express frame, beside the uplinks and a link at line rate. The host
       has one receive context, so the express frame waits behind the held
       broadcast until the host level is due, about 300 cycles.
     - Medium
     - None. The host's frames keep their order in one context, and the
       latency target is measured with load on the other ports.
     - Not tested
   * - 106
     - An endpoint link sends preemptable broadcasts at line rate beside the
       uplinks and then an express packet. The preemptable context waits at
       the commit pick, the receive crossing that both contexts share fills,
       and the express packet waits behind preemptable words or behind a
       refused link frame that is replayed.
     - Medium
     - None. The latency target is measured with load on the other ports.
     - Not tested
