Architecture
============

Pintle-TSN (``ptl_hub``) is a store-and-forward switch with eleven ports.
Ports 0 to 7 are the 2.5 Gb/s endpoint links, ports 8 and 9 the 10 Gb/s
Ethernet ring uplinks and port 10 the host stream port. Every frame is written
once into a shared buffer of 8,192 cells of 64 bytes. A frame sent to N ports
gets N copy descriptors that point at the same chain of cells, and a
reference count frees the chain after the last copy has been read. The
switching core runs at 320 MHz and every port runs in its own 156.25 MHz
domain.

.. code-block:: text

   link 0..7  ──► ptl_link  ──┐                                   ┌──► ptl_link  ──► link 0..7
   XGMII 0..1 ──► ptl_xgmac ──┼─► port crossings ─► ptl_ingress ─► cell RAM ─► ptl_egress ─► ptl_xgmac ──► XGMII
   AXIS in    ──► ptl_host  ──┘                        │                   └──► ptl_host  ──► AXIS out
                                                       ▼
        ptl_parser ─► ptl_fdb ─► commit: ptl_psfp ─► ptl_frer ─► ptl_admit ─► ptl_eqm ─► ptl_sched ─► ptl_egress
        ptl_bufmgr (free lists, chains, reference counts, audit)        ptl_credit ◄─► ptl_link
        APB4 ─► ptl_regs, ptl_stats, ptl_irq                             ptl_timebase ─► time copy in every port

Clock and reset domains
-----------------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``core_clk``, 320 MHz
     - ``core_rst_n``
     - everything between the port crossings, registers and statistics
   * - link i
     - ``link_clk[i]``, 156.25 MHz
     - ``link_rst_n[i]``
     - link layer of endpoint i and its replay RAM
   * - uplink j
     - ``xgmii_clk[j]``, 156.25 MHz
     - ``xgmii_rst_n[j]``
     - MAC j, both directions
   * - host
     - ``host_clk``, 156.25 MHz
     - ``host_rst_n``
     - AXI4-Stream slave and master
   * - APB
     - ``apb_clk``
     - ``apb_rst_n``
     - APB4 slave and the interrupt output

Every clock is asynchronous to every other. Resets are asserted
asynchronously and released through a synchronizer. Frames cross between a
port and the core in gray-pointer asynchronous FIFOs of 64-bit words with a
sideband (``xword_t``: start, end, valid bytes, error code, express). The
first word of every frame in either direction is a metadata word
(``in_meta_t`` on ingress, ``eg_meta_t`` on egress). Events such as credit
returns, started and done reports, link status and transmit timestamps cross
in small asynchronous FIFOs of their own (``port_evt_t``). Port configuration
is quasi-static and crosses by handshake, and so do the global settings that
the ports use (``MAX_FRAME``, ``REPLAY_CFG`` and ``RTAG_CFG``). The core holds
a copy of both while the port loads it, so a port takes a write whole, and the
port sees the core up only once it holds a copy. The request and its
acknowledgement are reset only while both sides are in reset, so a core reset
leaves a load in progress alone and the copy is not reloaded until the port
has acknowledged it. All of this sits in one
``ptl_port_xing`` per port, which also keeps the port's copy of PTP time.

A reset of one side of a crossing FIFO must not reach the other side's logic
between that side's clock edges, and a side must never sample the other's
pointers while they jump back to zero. So each FIFO side runs a small reset
handshake (``ptl_xing_reset``). Its own reset stops a side at once, and the
side then asks the other side for a flush at its next clock edge. The other
side stops at its own edge when it sees the request, clears its pointers and
answers, and only then does the requesting side clear its own pointers and
withdraw the request. Each side starts again when both handshakes are over and
both resets have ended. A side holds its copies of the other side's pointers
at zero until it starts, so it first samples them when they no longer jump.
A side also stops as soon as a two-flop synchronizer shows it the other
side's reset. Two synchronizers of one reset can resolve an edge apart, so the
port sees the core up only while every egress FIFO of the port runs, and it
sees an egress word only while it sees the core up. An uplink that sees the
core go down therefore gets no further word of the copy it was sending, and
its count of cut copies stays right.
The handshake flops themselves are reset only while both resets are asserted,
so a reset in the middle of a handshake cannot break it. For example, a reset
of link 3's domain stops the core side of its ingress FIFO at the second or
third core clock edge after it, and the core may read a word or two that
the link wrote before its reset. The frame in progress is then cut as before.
After a core reset a hardware sweep
writes every state RAM with a valid check code and fills the free lists, which
takes at most 16,500 core cycles and ends with ``init_done``. Most of that
is the stream statistics, 16 counters for each of 1,024 streams cleared one a
cycle.

Frame path
----------

An endpoint link has two receive contexts (express and preemptable), and the
uplinks and the host port have one each, so the core has 19 ingress contexts.
The contexts are numbered 2i (link i express), 2i+1 (link i preemptable),
16 and 17 (uplinks) and 18 (host), and egress uses the same numbering.

``ptl_ingress`` packs each context into a staging register of one cell and
writes whole cells. While a frame is in progress its context holds one spare
cell taken from the free list, so the successor of every cell is known when
the cell is written. The spare left at the frame's end becomes the next
frame's head, and a context that stays idle for 1 us gives its spare back. As
soon as the first 32 bytes are staged the header goes to ``ptl_parser`` and
``ptl_fdb``, and the lookup result waits in the context. The parser also marks
the frame express or preemptable from its class at the ingress port, and
express frames take priority at the cell, write and header picks, which have
room for every network port at line rate. At the commit pick the uplinks go
first (see the copy stage below). Each
copy then takes the mode of its class at its egress port, because preemption
is set per egress port and class, so one frame can leave express on one link
and preemptable on another. The host port gets only the
cell write slots that the ten network ports leave. Every cell a context takes
is checked against the unpromised pool at that moment (see Unpromised pool
below), so frames without credit never use the cells the endpoints were
granted.

At the frame's end the context enters the commit pipeline with the check
result, the length and the lookup result. ``ptl_admit`` handles one frame per
cycle. It first takes out of the destinations every disabled port and every
port whose queues the port event unit has flushed after its hold-off, and then
checks every destination against the buffer thresholds in parallel,
writes one copy descriptor per admitted destination at one per cycle, sets
the reference count to the number of copies and appends each copy to queue
(port, class) in ``ptl_eqm``. A frame with no admitted copy is freed at once.
Enqueue waits for the frame's last cell write, so egress never reads an
unwritten cell.

The copy stage hands out one destination a cycle, admitted or dropped, so
it has 320 M destinations a second. A 60-byte broadcast from an uplink has
ten destinations, so both uplinks at line rate (14.88 M frames a second each)
take 297.6 M of them. Every admitted copy pops a free descriptor, writes the
descriptor, writes a queue link entry and sets a queue tag, while egress
reads descriptors and link entries, clears tags and pushes released
descriptors back at up to about 80 M copies a second. The descriptor, free
descriptor list and queue link RAMs therefore have a read and a write port.
The queued bit of each descriptor sits in a flop and only a set writes the
tag RAM, so the tag clears of egress, of a port-down flush (up to one a
cycle) and of the sweep take no cycle from an enqueue, whatever the
descriptor numbers.

An enqueue still gives way in two cases. An enqueue that meets a dequeue of
its own queue waits one cycle (see Requests that meet), and a put-back takes
the link RAM write and the tag set for one cycle per copy, ahead of every
enqueue but that of an uplink frame's copy. A put-back of 16 copies on each of
the 8 links at a common gate close therefore takes 128 cycles.

The uplinks have no back-pressure, and their ingress crossings hold 32 words
(three 60-byte frames), so they must get the copy stage whenever they need it.
Every other port can wait: an endpoint link on credit and on its receive
crossing, which refuses a link frame that does not fit so that the link
replays it, the host on ``s_axis_tready`` and a put-back in the scheduler. The
commit pick therefore serves four levels, each round robin with its own
pointer: the two uplink contexts, the express frames (the express link
contexts, and the host context when its frame is of an express class), the
preemptable link contexts and the other host frames. Strict order below the uplinks would let the
uplinks and an express flood take every slot, and a link whose receive
crossing stays full of preemptable words refuses every link frame until its
endpoint reaches the replay limit (8 replays of a 6 us timeout) and
re-syncs. So each level below the uplinks counts the commits it waits
through, and after 32 it is due and goes ahead of the levels that are not.
Due levels take turns through a round-robin pointer of their own. Taking
them in level order instead would let long runs of uplink commits make the
express and preemptable levels due again and again ahead of a host level
that was due first. The uplinks are never passed. With the uplinks leaving
one commit in about fourteen, a level waits at most about 32 + 3 x 14
commits of up to 10 cycles for its turn (2.3 us), so a preemptable context
behind those of the seven other links waits about 18.5 us at most, well
inside the 48 us after which its endpoint would re-sync. Frames reach the copy stage in commit order, so
an uplink frame waits at most for the frames already past the pick, and in
``ptl_eqm`` a put-back is held while an uplink frame's copy waits to be
enqueued. The uplinks can take up to 297.6 M destinations a second and the
other ports share the rest.

The frames between the commit pick and the end of admission's first stage
form a queue that the copy stage drains at one destination a cycle, and an
express frame committed behind it waits for all of it. When the ports
together ask for more than 320 M destinations a second this queue would
fill with the frames of the ports that can wait (up to 19 frames of 10
copies), and an express frame would take about 300 cycles instead of 100.
So the ingress keeps the destination count of every frame it commits in a
FIFO of 19 entries, popped by admission's report as the frame leaves its
first stage, and sums them. The preemptable link level and the host level
are held while the sum plus the largest frame of the level passes 24,
unless the sum is zero. Counting the copies of every level, and not the
frames of the held ones, matters: a frame count either let the queue fill
behind the uplinks or cost the links a third of their rate. Twenty-four
is above the 13 to 15 destinations the copy stage hands out while a frame
travels from commit to report, so the gate holds nothing back while the
copy stage keeps up, and the line-rate tests kept their rates. The hold
is a register, so a frame that starts to wait in the cycle it is set may
pass it once by its own copies. A held level keeps counting the takes it
waits through. Once due it may go while the sum with its frame stays within
34, because due turns that ignored the sum would use up nearly all the room
that both uplinks leave, and the copies ahead would then stay high for
thousands of cycles after a stall. After 16 more takes it goes whatever the
sum, so the uplinks and an express flood that keep the sum high cannot shut
it out. That stretches the wait above to about 48 + 3 x 14 commits, or
2.8 us a turn, and a preemptable context behind those of the seven other
links waits about 22.5 us at most, still inside the 48 us. For example, an endpoint link sending 60-byte
broadcasts at line rate needs 39.1 M destinations a second, and beside both
uplinks at line rate it gets at most 22.4 M. Its context then waits at the
commit pick, its receive crossing fills and refuses link frames, and the
endpoint slows to the rate the hub takes. The put-backs cannot be starved,
because the uplinks leave at least one cycle in about fourteen.

``ptl_sched`` keeps a projected timeline for each egress context: the time at
which the port will have sent everything dispatched to it. It dispatches to a
context while that projection is less than a fetch lead ahead of now, so
several short frames can be in flight and a 10 Gb/s port never waits for a
fetch. The highest eligible class wins. ``ptl_egress`` fetches the copy's
descriptor, walks the cell chain by the next pointer stored with each cell's
first beat and pushes words into the context's egress FIFO. Once the last
cell is fetched it releases the copy. Cells are freed after every copy has
been read, while an endpoint link keeps its own copy in its replay RAM.

The 19 readers share one descriptor read port and one cell read port. The
cell port serves four levels in turn: uplink and host contexts whose port FIFO
is down to half, express link contexts, the other uplink and host contexts,
and last the preemptable link contexts. The descriptor port has the same
levels without the first. Each level has a round-robin pointer of its own that
only its own grants move, so a requesting context waits for at most one grant
to each other member of its level. A shared pointer would be sent past the top
by every grant to a higher level, and the preemptable context of a
high-numbered link would then wait behind the lower links for longer than its
FIFO lasts.

A copy on a link's preemptable context may still be put back after it was
read, so ``ptl_sched`` records it in a small store per link
(``ptl_sched_putback``, 16 copies) and releases it only on the link's done
report. A put-back report stops the context. Once every copy in the store is
reported and read out, the put-back copies are pushed to the heads of their
queues in ``ptl_eqm``, newest first, so each queue gets them back in their
old order. A push waits for its queue's refill and takes the link RAM ahead
of enqueues and flushes.

Frames of one ingress context are committed in arrival order, and the copies
in one queue leave in enqueue order. Frames from different contexts may
commit in either order.

Buffer
------

The cell RAM is two banks of 8,192 entries, one per 256-bit beat. Bank 0 is
written on even core cycles and read on odd ones and bank 1 the other way
round, so the buffer takes exactly one cell write and one cell read every two
cycles (81.9 Gb/s each) with single-port RAMs. Every 64-bit lane carries a
(72,64) SECDED code, and bank 0 also holds the cell's next pointer with its
own code.

.. list-table::
   :header-rows: 1

   * - RAM
     - Entries
     - Contents
     - Ports
   * - cell data, two banks
     - 8,192 each
     - 256 data bits and their check bits, next pointer in bank 0
     - 1RW, fixed even and odd phases
   * - cell link
     - 8,192
     - next cell
     - 1R1W
   * - cell owner
     - 8,192
     - free, or allocated with head cell and generation
     - 1R1W
   * - free cell list
     - 8,192
     - cell index
     - 1R1W FIFO with a prefetch in flops
   * - frame state
     - 8,192, by head cell
     - reference count, building, freeing, generation, cell count
     - 1R1W
   * - copy descriptor
     - 8,192
     - ``desc_t``
     - 1R1W
   * - queue link
     - 8,192
     - next descriptor, its length and head cell
     - 1R1W
   * - queue link copy
     - 8,192
     - the same entry with its own check code
     - 1R1W
   * - queue tag, two banks
     - 4,096 each
     - queued, queue, epoch, head cell and length
     - 1R1W
   * - free descriptor list
     - 8,192
     - descriptor index
     - 1R1W FIFO with a prefetch in flops
   * - replay, per link
     - 4 KiB
     - link frames as sent
     - 1RW

A frame is known by its head cell. Freeing a frame walks its chain through
the cell link RAM, pushes each cell on the free list and marks it free in the
owner RAM. If a link entry fails its check, the walk takes the copy stored in
the cell RAM. The leak audit sweeps the owner RAM in spare read cycles. A cell
marked allocated whose owner frame is not live, building or freeing with the
same generation is a candidate, and a candidate seen again on the next sweep
is freed, counted and reported. Spares are owned by their context, so the
audit never takes them.

``ptl_eqm`` writes every queue link entry twice, into the queue link RAM and
into a second RAM, each copy whole and with its own SECDED code. A read that
fails in the first RAM takes the second. If both fail, the queue is cut at its
head and the copies behind the cut can no longer be reached. Their frames
still hold a reference, so the cell audit would never see them as dead.

To get them back we keep a tag per descriptor in a 1R1W RAM
(``ptl_eqm_tag``): queued, queue, epoch, head cell and length. An enqueue or a
put-back push sets it with the queue's epoch, and a dequeue or flush clears
it. A cut advances the queue's epoch, so every copy
lost behind it is left with a set tag of an old epoch, and no copy that is
still reachable has one. The cut also starts a sweep that reads each tag once
and releases such copies through the flush path, which gives the release to
the buffer manager exactly as for a port-down flush. For example, if queue 17
holds copies 5, 9 and 12 and the link entry of 5 fails in both RAMs while 5 is
dequeued, the epoch of queue 17 moves from 0 to 1, and the sweep finds 9 and 12
with epoch 0 and releases them.

The tags are kept in two banks by the lowest bit of the descriptor, each
with one write port. The init sweep after reset takes them first, then an
enqueue or a push, which never share a cycle. The clears of dequeued, flushed
and released copies wait in four slots until a cycle in which their bank has
no set, so an enqueue and a dequeue still share a cycle, and an enqueue waits
only while all four slots are full. Sets come in nearly every cycle during a
broadcast flood, so a single bank would leave the clears too few cycles, and
the slots would fill. A set of a descriptor cancels a clear of the same
descriptor that is still waiting, because the set is newer. This matters for a put-back: its clear was queued at its
dequeue and may still wait when the copy is pushed back. A push waits for
the end of the init sweep, so the init never overwrites its tag.

A push holds off the drain of the slots, and a sweep release adds a clear.
If the four slots were full, the release in a push cycle would find no slot
and its tag would stay set, so the copy would be released again by the next
sweep. To avoid this a release never takes a push cycle. It costs the sweep
a cycle at most.

For example, copies 3 and 7 of queue 40 are dequeued, the link puts both
back, and the scheduler pushes 7 and then 3. Queue 40 now reads 3, 7 and the
rest, with 7 linked behind 3. If the link entry of 3 then fails in both RAMs
at its dequeue, 7 and every copy behind it are left with the old epoch, and
the sweep releases each of them once.

The sweep reads one tag at a time and does not need a bypass. A tag that is
written, or has a clear waiting, while its read is in flight belongs to a copy
that is still reachable, so we skip it. This also covers the copy handed out
just before a cut: its clear is either in the RAM or still waiting when the
sweep reads it, so it is never taken for a lost one.

The epoch has 3 bits, so it comes back to the same value after eight cuts.
If a queue were cut eight times before the sweep reached a copy behind its
first cut, that copy would look current again and never be released. We
count, per queue, the old epochs that may still sit in tags the sweep has not
read. The count drops to zero whenever the sweep is idle, because the sweep
only stops a full pass after the last cut. Once a queue has seven old epochs
outstanding, the queue manager treats it as busy until the sweep ends, so no
dequeue reads its links and no further cut can happen. For example, a queue
cut seven times in 1 us stays held for about 77 us, and its eighth cut then
starts a fresh sweep with its old epochs all gone.

All RAMs sit behind ``ptl_ram_1rw`` and ``ptl_ram_1r1w``. Arrays of more than
4,096 bits map to PDK macros there, and every size is a parameter so that
layout can run at reduced sizes.

Endpoint links
--------------

The link layer frames packets into link frames of at most 256 payload bytes,
each with a 12-bit sequence number and a CRC-32, and keeps every link frame in
a 4 KiB replay RAM until it is acknowledged. The receiver accepts only the
expected sequence number with a good CRC, acknowledges cumulatively and sends
one nak at its first bad or missing frame. On a nak or a replay timeout the
transmitter resends from the oldest unacknowledged frame. A packet under 60
bytes, which only the host sends, is padded with zeros in the transmitter,
so its link frame and its stored copy in the replay RAM carry 60 bytes. The
replay store keeps the packet's own length for the sent count and a flag
that sends the frame again at 60 bytes. A replay whose next
link frame is preemptable and carries payload waits while a preemption hold
is in effect, because it would otherwise put preemptable data on the wire in
the express window. Credits per class count 64-byte cells, and nothing is
sent without credit. The wire format and
every rule of the protocol are given in the interface specification.

A bad link frame is replayed, so it must leave no trace in the ingress
stream. Rather than hold a link frame in the link until its CRC check, we
write its words into the port crossing as they arrive and let the check
decide whether the core gets them. The crossing of a link
(``ptl_frame_fifo``) has a write pointer and a published pointer. Reassembly
plans the frame from its header, writes a close word and the metadata word
at once and each payload word as the next one arrives, and keeps the last
payload word back until the check. A passed check writes that word with its
end marks and publishes the frame in the same clock. A failed check moves
the write pointer back to the published one. If the check finds a rule that
needed the whole frame broken (an abort, say), the frame is taken back and
its packet's error end is published in its place. When that frame is the
first of its packet, the error end is a metadata word and a close word,
which do not fit in the clock of the check. We write what we can there and
the rest in the idle clocks before the next frame's header, and a header that
comes while words are still owed refuses its frame like a full crossing. A
first frame over the length limit is the exception: its words stay and the
close word follows them, because the core tells an oversize packet from a
runt by the bytes it received. A word that finds the crossing full marks the
frame as not fitting, so it is refused and replayed, and the writer never
waits.

The published pointer can jump by a whole frame, so it cannot cross in gray
code. It crosses as bundled data: the writer holds it in a register, toggles
a request and changes the register again only after the acknowledge has come
back. The core loads it when it sees the request change. The read pointer
still crosses in gray code, because it moves by one.

For a 64-byte express packet the last word now leaves the link 2 link clocks
(4.1 core cycles) after the edge that takes its terminator: one clock for the
frame's end and one for the check. The handshake adds about 3 core cycles,
and the ingress context then reads the metadata word and eight data words at
one a cycle, so the packet is in the ingress context 16.1 core cycles after
its terminator and committed after 21.0. The receiver before this one
forwarded a frame only after its check, at one word a link clock, and its
last word left the link after 24.6 core cycles. Note that the crossing stage
is now longer than its 6 core cycles in the latency budget, because the core
can no longer take words while the frame is still arriving. The two stages
together take 16.1 core cycles against 14 in the budget.

A packet that the receiver has to close early (a new first frame while it is
open, or a re-sync without state) leaves the link with the word error
``WERR_TRUNCATED``, and ``ptl_admit`` counts it as ``DROP_TRUNCATED``.
Fragment, class and abort errors stay ``WERR_FRAMING``. The link reports its
state to the core in ``EVT_LINK_STATE`` with value bits {kept, state[1:0],
up}, and a re-sync without state as ``EVT_RESYNC``.

An uplink frame cut at a full ingress crossing ends with ``WERR_OVERFLOW``,
which ``ptl_admit`` counts as ``DROP_FIFO_OVERFLOW``. A frame that loses its
metadata word there never reaches the core, so the MAC counts it itself with a
statistics event.

Credit
------

``ptl_credit`` holds, for every (link, class), the transmit counts G and C
toward the endpoint and the hub's own grant count H, outstanding grants and
receive space (32 cells after reset). The scheduler charges C when it takes a
copy from its queue, and its eligibility check subtracts the cells of
dispatches still in flight. Grants are decided for one (link, class) pair
every 2 cycles, at most 16 cells per visit. A hold class may grow to its
floor (its reservation, but at least the 24 cells of a 1,522-byte frame) plus
alpha times the pool left after the unused floors, less its cells in use, and
a drop class to its credit window. Past its floor a class takes only what the
shared pool holds above the floor guard of 150 cells, so credit that an
endpoint sits on never eats another class's floor. For descriptors each hold
class gets its floor of 24 cells at its fan-out plus an equal share of what
the floors leave of the free descriptors less 1,536, so the promises of all
hold classes fit even when every endpoint sits on its credit and a class
visited late still finds its floor and share. We divide by the number of
hold classes rounded up to a power of two, which costs at most half the
share but needs only a shift. The descriptor room is turned into cells at
the exact fan-out by a row of 16 comparators against the constant multiples
of the fan-out, because rounding the fan-out up to a power of two would give
a class at fan-out 10 only 15 cells of a 240-descriptor floor.

``ptl_credit_sums`` adds up, per link and then over the links in two register
stages, the promised cells and descriptors, the unused floors, the
descriptor floors and the commitments (a hold class's floor or its cells in
use and outstanding, whichever is more, and the same in descriptors). A third
stage compares the commitments with 8,064 cells and 6,656 descriptors, and
``ptl_credit_grant`` raises ``ERR_CONFIG`` when one of them, or a hold class
at fan-out 0, first appears. The grant scan therefore sees the sums two
cycles old, which the floor guard covers for the unused floors. At each
visit the scan also cuts the pair's promised descriptors to its promised
cells times its present fan-out. Grants and syncs from a link that
is not up are dropped, since they belong to the counts from before the link
went down. A grant is sent
to the link as ``EVT_CREDIT_GRANT`` with the increment in value[15:0] and the
new total in value[31:16], followed by ``EVT_CREDIT_SYNC`` of that total. On
``EVT_RESYNC`` every count of that link restarts at zero, and a sync of 0 goes
out per class once the link is up again. The credit window reads and writes
the counts directly, so it never shows busy.

Unpromised pool
---------------

Two counts decide every take from the buffer. ``FREE_CELLS`` is kept by
``ptl_bufmgr`` and falls in the cycle after a cell leaves the free list. The
promised cells come from ``ptl_credit_grant``. Next to the credit
outstanding of each (link, class), which the grant policy uses, it keeps the
promised cells and promised descriptors of the pair. A hold-class grant adds
its cells and its cells times the fan-out, a return takes away its cells and
its cells times the fan-out of the moment (neither below zero, and the
descriptors go to zero with the cells), and a restart of the link clears
them. The unit sums both per link and then over the links in two register
stages, and adds the grants of the last two cycles on top until the sums
hold them. A grant therefore shows in the promise from the second cycle
after its decision. The descriptors use ``FREE_DESC`` and the promised
descriptors in the same way. We keep the promise apart from the outstanding
credit because the class modes and the fan-out can be written at any time.
Had the sums read the outstanding credit of the classes that are hold
classes now, a write of ``hold_classes`` would pull a drop class's window
into the promise at once, and a write of ``PORT_FANOUT`` would rescale every
promised descriptor. As it is, link returns, frees and register writes only
raise the unpromised count, so it can fall only through grants and takes,
and we check both.

A cell leaves the pool when ``ptl_ingress`` pops it from the free list
prefetch, at most one per cycle. Each context says with its request whether
it takes the cell for a credited frame, which is an open frame on an
endpoint link whose class was a hold class of that link when the frame
started. In cycle t the ingress computes from the two registered counts
whether a credited take (at least 2 cells unpromised) and any other take (at
least 128 + 2) may go ahead, and registers both results. The pick in cycle
t + 1 uses them. The 2 cover the pop of cycle t, which the counts do not show
yet, and the pop of t + 1 itself, so every take leaves the pool at or above
its floor on the counts it was decided on. The free count falls at t + 2.

The grant decision of cycle t sees the counts of cycle t, which hold every
earlier grant because grants are decided every other cycle. It gives a hold
class at most the unpromised cells less 128. The takes of cycles t, t + 1 and
t + 2 are decided on counts without this grant, which is at most three cells,
so the pool still holds 125 cells after them. The unpromised cells therefore
never fall below zero, whatever the traffic, and this needs no bound on
anything outside the buffer manager, the grant unit and the ingress pick.

The descriptor bound is taken a cycle earlier, in the visit that computes the
pair's room, from the unpromised descriptors less the grant of the cycle
before, which the promise does not hold yet. The comparators that turn the
room into cells at the exact fan-out then sit in that stage and not in the
decision. Admission hands out at most one descriptor in the decision cycle,
so a grant leaves at least 1,535 descriptors unpromised, far above the 1,288
of the host hold.

The margin of 128 is there for liveness, so that credited frames never wait.
The link reports a frame's cells when the frame passes its check, and the
frame's words reach the core only after that check. Between that report and
the takes the credited cells hold no promise, and they may also be taken
before the report has reached the counts. Both cases are bounded by what one
link can have between its check and its contexts:

* 12 cells in its port crossing. The crossing holds 64 words, and a 65-byte
  packet of two cells needs a metadata word and 9 data words, so at most six
  such packets fit. Smaller or larger packets bring fewer cells per word.
* 2 cells not yet taken by its two contexts, which take one cell ahead of
  the data.
* The report crosses the link's event FIFO and passes one register in
  ``ptl_credit`` and the two sum stages, well under the 65 core cycles in
  which a 2.5 Gb/s link delivers one cell, so no further cell arrives in that
  time.

Eight links give 8 x 14 = 112 cells, and the three takes decided on counts
without a grant make 115. With takes without credit and grants both stopping
at 128, credited traffic still finds at least 13 free cells. Packets under 60
bytes are runts and break this bound, because a packet of one data word is
reported as a whole cell. A flood of them can make credited frames of the
same link wait, but it never breaks the promise.

A credited frame may start without a head cell, and the context then takes its
head at the credited floor. A context without credit whose next cell is
refused by the gate cuts its frame when it needs that cell, which is when a
data word arrives for the last slot of its current cell and it holds no next
cell. The frame record takes the word error ``WERR_NO_SPACE``, and from then
on the context discards the frame's words as it does past 30 cells. The end of
the frame still closes the current cell, so the chain ends normally.
``ptl_psfp`` and ``ptl_frer`` treat the frame like any bad frame, and
``ptl_admit`` counts it as ``DROP_NO_SPACE``. Credited frames and the host
context wait instead. A frame without credit that finds no head cell when its
start word arrives waits for one while the gate is open, which is a few
cycles, and a context that has given its spare back asks for a head cell again
while a start word waits. If the gate is shut, the context takes the start
word at once with ``WERR_NO_SPACE`` and discards the rest of the frame. Such a
frame ends without any cell: its record is marked as written at its end, it is
committed with no cells, and admission counts it and sends no reference count
for it. Waiting instead would block the link's crossing, which both contexts
of a link share, so a credited frame behind it would wait too, and an uplink
crossing would overflow. A cut frame asks for no further cell, since one taken
for a frame that ends without a cell would stay held.

Descriptors are taken in the copy stage of ``ptl_admit``, one per admitted
copy. The unpromised descriptors it uses are a cycle old, so it subtracts the
descriptors popped in the last two cycles, the copies of the frame still in
the copy stage and 4 more. The first copies of a credited frame, up to its
claim on the descriptors its reports released (below), and every copy of a host frame go ahead
if at least one descriptor remains after that, and any other copy if more
than 1,288 remain. The first stage ranks the destinations in port order as
before and compares each rank with both limits. Copies beyond a credited
frame's own promise would otherwise take the pool down to zero, and they stay
queued for as long as egress holds them, so no margin could cover them. The
grants keep 1,536 unpromised, which covers the stale counts in the same way
as for cells. The descriptor margin
covers the credited frames between the link's check and the copy stage, whose
descriptors left the promise with their cells:

* 7 frames in each link crossing (a 60-byte packet needs 9 words), 56 in all
* 2 frame records in each of the 16 link contexts, 32 in all
* 1 in the ingress commit register
* 18 in the commit pipeline (8 in the stream filter, 8 in the recovery
  queue, 1 in admission and 1 whose counts are a cycle old)

These 107 frames have at most 10 copies each, which gives 1,070, and the
margin is 1,088. The host frames that already have their cells need
descriptors in the same way. The host is held when 1,288 or fewer
descriptors are unpromised (see Flow control and admission in the interface
specification). The hold is registered from the unpromised count, which is
itself a cycle old, so the ingress pick sees counts two cycles old. From then
on the host frames without copies are the two in the host context and those
in the commit register and the commit pipeline, 21 at most. The register and
the 18 pipeline slots are shared with the credited frames, so the two groups
together hold at most 56 + 32 + 1 + 18 + 2 = 109 frames, 1,090 descriptors
at 10 copies each.

A credited frame's promise is only what its reports released. A report takes
its cells at the fan-out of the moment off its class's promise, down to zero,
so a drop class that became a hold class, or a fan-out raised after the
grant, releases less than the frame's cells times its fan-out. The credit
manager therefore passes each report's released descriptors to admission,
which keeps them per (link, class). Every frame of the class claims its cells
times the fan-out from them, as far as they go, and only a credited frame's
copies within that claim may go below the floor.

We keep both groups below one level. A copy outside a promise from a network
port (an uplink frame, a drop-class frame, or a credited frame's copy past its
promise) stops at 1,288, the level of the host hold, so it never takes a
descriptor that either group needs. The two groups take from the pool below
in whatever order their frames reach the copy stage, so neither may stop at a
floor of its own. A host copy at a floor of 1,088 would be refused once the
credited frames had taken the room above it, although the pool still held the
host's 200. Both therefore go down to zero. Every take below 1,288 belongs to
one of the two groups and lowers their need by the same one, so the pool
always holds at least what the frames on their way still need, at most 1,090
descriptors, which leaves 198 for the 4 in hand and the stale counts. Note
that the hold does not stop every new host frame. A frame of up to 56 bytes
starts on the head cell that its context already holds and needs no new
cell, and it is one of the two frames of the host context counted above. As an example, take both uplinks flooding
broadcasts into stalled links. Their copies stop with about 1,293
descriptors left, the host keeps sending, and its copies take the pool down
through 1,288, at which point the hold is raised with at most 20 host frames
behind it, all of which find their descriptors.

Cells need no such level. The host context takes its cells under the rule
for takes without credit, but it waits for a refused cell instead of cutting
its frame, and every cell of a host frame is in hand before the frame reaches
admission. A host frame is therefore delayed while the network floods the
pool down to its cell margin, and it continues as soon as egress frees cells.

1,288 plus one grant of 240 descriptors (16 cells at fan-out 15) gives 1,528,
which stays below the 1,536 that the grants keep.

A released descriptor counts in ``FREE_DESC`` from its push into the free
descriptor list, and it reaches the prefetch that feeds admission about five
cycles later. A copy admitted on the count when the prefetch is empty waits
in the copy stage for the refill and is never dropped for it.

The gate adds two comparisons of registered counts in front of the pick and
changes nothing in the pick or the free list port, so one cell can still
leave the free list every cycle and the cell write rate stays at one every
two cycles.

Time
----

``ptl_timebase`` keeps PTP time as 48-bit seconds, 30-bit nanoseconds and a
32-bit fraction and adds a programmable increment (nominally 3.125 ns) every
core cycle. Next to it runs local time, which takes the same increment but
never steps. Projections, start windows and the shapers run on local time, so
a step never moves a frame that is already dispatched. Gate lists, base and
swap times and timestamps use PTP time.

Each port keeps a copy of both times, loaded from a snapshot every 16 core
cycles and advanced by its nominal period in between. The copies stay within
0.75 port clock of core time. Receive and transmit timestamps come from the
PTP copy. Start windows are compared with the local copy, and the links and
MACs report starts and misses in it.

Scheduling and gating
---------------------

``ptl_gate`` runs one look-ahead walker per network port. It reads the
operating gate list 8 us ahead of PTP time and turns it into open intervals
per class, and both the scheduler's fit check and the present gate state come
from these intervals. A base or swap time more than about 1 s ahead is
retried every 0.5 s. A hold or release reaches the link as ``EVT_HOLD`` with
code[0] the hold and value the local time tag at which it applies. Each
port's ``ptl_gate_port`` holds its registers, list RAM, start and swap jobs
and hold state, and its ``ptl_gate_walk`` the walker itself, the interval
queue of each class, the present gate states and the longest interval figure.

The projected start of a copy is the latest of its context's projection,
its gate's opening and a fetch floor of 160 ns after the dispatch, and a
gated copy's window has a finite span. A link copy's window opens at the
projected start. An uplink copy's window opens at the gate's opening (or at
the dispatch, when the gate is already open), while the projection, the fit
check, the shaper charge and the start record keep the projected start.

The pick and serve stages of the scheduler stay in ``ptl_sched``. Stages 2
and 3, which give a dequeued frame its wire time, its window and its shaper
charge, are in ``ptl_sched_window``, the projections of the contexts and
their dispatch holds in ``ptl_sched_backlog``, and the release of late drops
in ``ptl_sched_late``, beside the put-back store ``ptl_sched_putback``. The
equivalence proof of the scheduler in parts keeps its three parts, the gate
unit, the shapers and the rest, and the new sub-units fall in the rest.

A port starts a gated frame on its first clock inside the window, up to a
clock after the window opens. The scheduler projects a frame that waits for
its gate or its fetch from the opening itself and a frame behind another from
that one's projected end, and the link keeps the next packet of a run from
starting before the one ahead has had its projected time in whole clocks. So
frames queued back to back go out back to back, each up to one clock after
its projection, and a start that was late by part of a clock is not passed
on. Until a few clocks past the projected end of a packet the link also
compares windows with the copy of local time taken at that packet's start
plus 6.4 ns a clock, so a reload of the copy does not make it miss a clock.

An uplink frame behind another is held by its gap and not by its window. Its
projected time counts the average gap of 12 bytes, but the deficit idle
count lets the gap run from 9 to 15 bytes so that the start lands in lane 0
or 4. We used to open the uplink window at the projection as on a link. The
encoder then started every such frame on the first whole clock after its
projection, in lane 0, and the gaps came out at 12 to 19 bytes. The start
reports passed the lateness on to the projection once it crossed 16 ns, so a
window of short frames fell up to 190 ns behind, and the fit check admitted
frames at the end of the window that the wire had no room for. The encoder
also checks the window of a frame from the cycle that takes its metadata, so
a frame whose metadata arrives with the last word of the frame ahead can
start in the next column.

We used to project the first frame of a window from one clock after the
opening, as the latest clock the link could start it on. The second frame's
window then opened a clock after the first one's earliest end, and the link
waited for it. On list seed 3 of ``hub_putback_windows`` we traced where the
frames of a window lost 16 to 28 ns against the test's ideal, which starts
at the gate's opening counted on the simulation clock from the core reset
release. PTP time starts about 12 ns after that release, the link model
samples the start word 3.2 ns after the edge that launches it, and the first
start comes up to a clock after the opening, none of which the scheduler can
change. The clock more that every frame after the first lost came from this
projection. The rest of the loss was at the end of the window, where the fit
check asked for 32 ns of margin and the 8 ns units of the span lost up to 8
more.

The span travels in the metadata word in 11 bits of 4 ns (``WIN_UNIT_NS``),
which covers 8,184 ns and so the whole look-ahead horizon, in the bit the
word used to spend on an express flag that the crossing word already
carries. The scheduler rounds the span down, so a port never starts a frame
after its latest start by its copy of local time. The window's latest start
is the gate close less the frame's time and guard band, with no margin of
its own, because the ports compare the window with the time at which the
start reaches the pins.

The fit check in ``ptl_gate`` asks for the frame's projected time, its
guard band and a room of 17 ns on a link (``LINK_FIT_NS``), so that every
window it passes holds a port clock and an idle port sends the frame. The
room is spent as follows on a link.

* The link opens a window 4 ns late on its copy of local time
  (``COPY_EARLY_NS``), so that a first start is never before the opening by
  the core's time.
* The copy moves by 6.4 ns a clock and by up to 5.2 ns more when it is
  reloaded, because the capture every 16 core cycles lands 1.2 ns later in
  the port clock each time and wraps once in five or six. In whole
  nanoseconds that is up to 12 ns from one clock to the next. A span of
  4 + 12 = 16 ns, four whole units, therefore always holds a clock.
* The open and latest start come from a view of the gates four core cycles
  (12.5 ns) older than the dequeue's time sample, and the window stage takes
  12 ns off the open and 13 ns off the latest start, which costs 1 ns.

Together that is 4 + 12 + 1 = 17 ns. The check takes the projected start
of a frame behind another 8 ns later for the age of its view, which with
the projection's own rounding is 4 to 6 ns more than it needs, and it rounds
the frame's time up, so neither costs room. The fetch floor of an idle
context is 160 ns after the dequeue, 172.5 ns after the base of the view,
and the check takes it at 173 ns, so a frame on an idle context gets the
same window as one that waits for its gate.

The link compares a packet that waits in a run of packets with the time
counted from the start of the packet before (see above). Going back to the
copy there could move its time by up to 15 ns in one clock, more than the
span allows for, so a gated packet that waits when that count would end
keeps it until it starts.

An uplink looks ahead 9 ns to the opening and 12 ns to the latest start, so
its window needs 3 + 12 = 15 ns, which four units cover. The uplink asks for
22 ns (``UPLINK_FIT_NS``), so a frame that waits for its gate gets at least
20 ns. A frame behind another is held by its gap, not by its window, which
opened with the gate. It starts up to three bytes of deficit idle and half a
column (5.6 ns) after its projection, and a copy running early closes the
window up to 2.9 ns early by the core's time. With the units and the lag
that is 12.5 ns, of which the later start the check takes for a frame
behind another covers 4 ns. The rest of the 22 ns is left for a run that
falls behind its projections by less than the start reports pass on.
For example, a 60-byte express packet (256 ns on a link, 257 ns as the check
rounds it) fits an opening of 274 ns or more when it waits for the gate.
With these figures class 0 of port 3 sends 100.32%, 100.80% and 100.25% of
what its windows allow on list seeds 3, 5 and 7.

A frame longer than every open interval of its class is dropped as late
instead of waiting for good. Each walker keeps, per class, the longest span
it has pushed in the cycle it is reading (a running maximum, with the span
length computed in the cycle of the push) and latches it at every wrap of
the list. A class that is open at the wrap and pushed no span counts as open
throughout, and one that pushed none and is closed never opens. We skip the
first wrap after a restart or a swap cut, because the class state the walker
starts from is not the one the list leaves at its end, so an interval that
runs across the first cycle start is seen short. The figure is capped at the
horizon less the fetch lead (7,600 ns), since nothing longer can be fitted,
and it is hidden while a swap is armed. ``ptl_gate`` compares it with the
same need as the fit check and flags a head that neither fits now nor ever
can (``gate_sched_late``). A class whose figure cannot hold the guard band
and margin alone carries no frame at all, so we leave its copies queued as
for a class that never opens, until software lowers the guard band.

The scheduler picks a flagged queue ahead of the eligible classes of its
context, needing only the port up, the dispatch hold down and no put-back
stop, so a late drop never waits for the backlog or the reader. The copy is
dequeued as usual but leaves stage 3 as a release instead of a dispatch. It
charges neither the backlog, the shaper nor the start tracker, and the
credit manager's dequeue snoop is masked for it, since the endpoint never
sees the cells. Releases wait in a four-entry FIFO that shares the
scheduler's release port with the put-back store, which goes first, and the
scheduler counts each drop through a fourth drop source of the statistics.
For example, a 60-byte class 7 packet on a link whose class 7 opens for
273 ns needs 257 + 17 ns at the check, so two cycles after the list starts
every such packet is dropped within a few cycles of reaching the head.

A context is skipped for 10 cycles after a
dispatch, until the charge has reached its projection. A link aborts a
preemptable copy that misses its window or can no longer end before its gate
closes, reports it with ``EVT_PUTBACK`` and discards later copies up to the
resume flag. The scheduler keeps every preemptable link copy it has
dispatched until the link reports it done or put back (``ptl_sched_putback``),
pushes put-back copies to the heads of their queues in their old order, and
sets the resume flag on the next copy it dispatches to that context. The
link reports with each put-back the words its aborted attempt put on the
wire, and the store keeps them with the copy's record. Each push hands the
copy's projected wire bits back to its shaper less 16 bits for each of those
words, two cycles later in the charge slot the push took from the dequeue.
So an aborted attempt costs its shaper what it really used of the wire, and
the copy sent again pays its full charge once more.

A reset of the link's domain empties the crossing, and with it the reports of
the copies behind the one put back. We used to end the put-back there and
release everything read out, which let a copy the link had already put back
go uncounted and unsent. Now the store keeps the episode when the port goes
down during it. It takes every copy from the first put back on as reported
put back with no wire words, and it raises ``sched_egress_link_discard`` so
that the preemptable reader of that link drops what it still holds of them,
since the link that comes back up would send them as fresh copies. Once the
port is up and the reader has read them all, the push goes as usual. A loss
of ``link_pcs_up`` needs nothing of this, because the crossing stays up and
the link goes on discarding and reporting until it sees the resume flag.

The start tracker in ``ptl_gate`` matches each context's start and miss
reports with its records of the dispatches, in order. A reset of the link's
domain used to leave the records of the copies it lost, so from then on each
report was taken against the copy dispatched before its own, and the first
copy of every express window pushed the projection about a list cycle late.
On list seed 97 of ``hub_reset_link_counts``, link 0's push at 728.5 us of
local time came a few cycles after the fit check had passed class 7's next
copy. That copy went out with the pushed projection, a window opening
18.7 us later with a span of 0, and was dropped as late. Every window after
the reset carried one or two copies, although the queue held many. The scheduler now
flushes the records of every context of a port while the core sees its
crossing in reset, for the links, the uplinks and the host port alike.

Two progress bounds are checked by assertions in simulation. The first is
that a context is served. Take a context that is open (port up, reader room,
projection under the fetch lead, no dispatch skip, link hold or put-back
stop) and has an eligible queue (not empty, not busy, and the gate fit, the
shaper and the endpoint credit all allow its head copy). It dispatches within
128 core cycles, counting only cycles in which the dispatch buffer has room
and no put-back push takes the cycle. Express contexts go first, but each is
skipped for 10 cycles after a dispatch and closes once its projection reaches
the 400 ns fetch lead, which two 60-byte copies (256 ns each) already do. So
the eight express contexts take about 24 of those cycles at most. The
express contexts and the other eleven have a round-robin pointer each, which
only grants at that level move, so each of the other ten contexts is served at
most once before ours. A shared pointer would go back to the lowest-numbered
requester after every express grant.

The second is that a link reports its copies. A copy read out to a
preemptable link context is reported within 131,072 core cycles (410 us) of
its read-out or of the report before it, not counting cycles in which the
link is held, unless the link goes down. The copy may wait for its window
(at most the 8 us horizon and the 400 ns fetch lead) and takes 5.8 us at
most itself, cut at every 64-byte boundary. It may also wait behind eight
replays (the default ``replay_limit``) of a 6 us timeout and 13.1 us of
replay RAM each, 153 us in all, after which the link re-syncs. We double the
sum for express frames that take up to half of the link, and round up to a
power of two. Without this check a lost ``EVT_DONE`` would show only as a
context that stops for good once its store holds 16 copies.

Statistics
----------

Counters live in RAM and are updated by read-modify-write, one update a
cycle in each bank. The received frame and byte counters of every port
(64p + 0 and 1) and the sent ones (64p + 2 and 3) get lanes of their own,
the other port counters and the globals share a general bank, the drop
counters (64p + 32 to 63) have a drop bank and the stream counters a bank of
their own. No source may lose an event, so the sources fall into two kinds.
The commit's received counts and admission's stream drops cannot wait, and
come first in their lanes, ahead of window reads. Every other count source
holds its event until the unit takes it (``count_ready``), and each of them
keeps adding up what arrives meanwhile, so it loses nothing by waiting. The
drop sources cannot wait either, and admission alone can drop a copy to a
different counter in every cycle, so they do not go through queues. Each
(port, reason) has a 14-bit accumulator that adds up the drops of all four
sources in the cycle they happen, and a flusher hands the non-zero ones round
robin to the drop bank as waiting updates. Between two flushes of one
accumulator at most the other 230 are flushed, each within 5 cycles, so it
gathers at most 4,620 of its 16,383. A read of a drop counter adds the
accumulator and the flush register to the bank's value in the cycle the read
takes its slot, so reads stay exact. The sent counters
(64p + 2 and 3) are counted by the ports and reach the statistics as
``EVT_STAT`` events through the port event hub, like every other port count.

An endpoint link counts its own copies, because only the link knows whether
the peer got them. The replay store walks behind AS one link frame a clock,
adds up each context's payload bytes and counts a copy as sent when its
``K_END_LAST`` frame is freed by an ack or by a kept-state resume. Copies
lost with the link, and copies whose last frame is still unacknowledged at a
re-sync without state, are counted as port-down drops. A context whose walk
meets an abort marks its packet broken until the next first link frame, and
the packet's last frame then counts nothing. An abort inside a packet only
comes from a stored frame replaced after an uncorrectable replay RAM word,
and whether the endpoint still got that copy whole is unknown to the link.
A copy whose packet the transmitter ends for such a frame counts as replaced
when its context has drained its last word. The core counts no link copy
itself except a poisoned one, and a context that drains a last word with the
poison flag counts nothing for that copy, whether it was lost with the link
or replaced. A poisoned preemptable copy lost with the link therefore reports
its end with ``code`` 0, so that the core counts its poison. Every count of
the link goes through ``ptl_link_stats``, which keeps one lane per counter and
adds to a lane while its event waits, so two counts that land in the same or
in consecutive clocks both arrive. For example, a nak outside the window is a
nak received and a protocol error in the same clock, and both lanes count it.

The uplinks and the host port count their copies in the same way, with
``ptl_link_stats`` lanes for frames, bytes and drops. An uplink pads short
frames and inserts R-tags on the way to its encoder, so the stored length and
the poison flag of each copy are taken as its words leave the crossing and
wait in a small FIFO until the encoder ends the copy. A copy that went out
whole counts as sent with that length. One that the encoder discards because
its window passed counts as late, and one it discards because a fault came
while it waited counts as a port-down drop, since the fault takes the port
down. A poisoned copy counts only as ``DROP_POISON``, which the egress reader
reports. The host port counts a copy at its ``tlast`` transfer unless the
bad-frame flag is set.

A core reset empties the host crossings, so the core never learns of a host
frame that the reset cut. The host port counts those itself. Its input side
marks a frame open from its first beat until its last word enters the
crossing, and a frame still open when the core goes down is a truncated drop.
Its output side counts a copy as a port-down drop when the core goes down
after the copy's metadata word was taken and before its ``tlast`` beat. Both
go through the same ``ptl_link_stats`` as the sent counts, which hold them in
the host clock domain until the core is up and ``init_done`` has cleared the
statistics.

The flagged beat that closes a cut copy can only be loaded once the beat
already on ``m_axis`` has gone, and the host may hold that beat past the end
of the init sweep. So the output side keeps a cut flag from the moment the
core goes down until the flagged beat is loaded, and while it is set it takes
no word from the egress crossing, even with the core up again. The port-down
count is made when the flagged beat is loaded, which is once whatever the
host does with ``m_axis_tready``.

An uplink counts its cut frames in the same way, with its port-down lane
and one more lane of its ``ptl_link_stats`` for truncated frames. On the receive side the push stage reports a frame
as cut when the core goes down while the frame is accepted and its end word
(or the error word it still owes) has not entered the crossing. On the
transmit side the emptied crossing never delivers the end word of a copy
that was open, and the encoder would then drain the next copy as the rest
of the cut one after an underrun. So the MAC feeds an empty poisoned end
word into the frame builder for an open copy as soon as the core is down,
and marks that copy as cut in its length FIFO. The encoder also discards
every copy that waits to start while the core is down, as it does at a
fault. A cut copy then counts as a port-down drop either at that discard or
when its end word leaves the encoder, and the copy behind it starts clean.

A reset of the host domain empties the host crossings too. A frame whose
metadata word the ingress had read is then truncated there, as for a link. A
frame taken just before the reset may have no word in the core yet, and the
host side that took it is in reset, so the core learns of it another way. The
input side toggles a flag for every first beat it takes, in a flop that is
reset with the core and not with the host domain. In the core
``ptl_host_loss`` keeps the number of frames taken whose metadata word the
ingress has not read. In the fourth core clock in which it sees the port down,
it counts that number as ``DROP_TRUNCATED`` at the host port, as a statistics
event put ahead of the port's own events, and starts again from zero. For
example, a reset two beats into a frame, while a short frame before it still
waits whole in the crossing, leaves 2 in that number and adds 2 to the
counter.

The flag and the port's up signal cross in separate synchronizers, so the last
toggle before a reset can arrive one clock after the port is seen down, which
the four clocks cover with room to spare. The port takes no new frame until
five host clocks after its reset began (reset release, core-up synchronizer,
accept enable), which is well after the count. So a toggle that arrives after
the count belongs to a new frame, and it waits in the number for its metadata
word.

Unit interfaces
---------------

The shared package ``ptl_pkg`` defines every width and every struct that
crosses a unit boundary. Every handshake is valid and ready, and a payload
holds until it is accepted. The cell RAM is the one exception, because its
phases are fixed: a cell write is accepted only in the even cycle and a cell
read only in the odd one.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Payload
     - Rate
   * - port crossing
     - ``ptl_ingress``
     - ``xword_t``
     - one word per cycle per port
   * - ``ptl_bufmgr``
     - ``ptl_ingress``
     - free cell index
     - one per cycle
   * - ``ptl_ingress``
     - ``ptl_bufmgr``
     - ``cell_wr_t``
     - one cell every two cycles
   * - ``ptl_ingress``
     - ``ptl_parser``, ``ptl_fdb``
     - ``hdr_req_t``, then ``lookup_rsp_t`` back
     - one per cycle
   * - ``ptl_ingress``
     - ``ptl_admit``
     - ``commit_t``
     - one frame per cycle
   * - ``ptl_admit``
     - ``ptl_bufmgr``
     - ``desc_t``, ``ref_set_t``
     - one copy per cycle
   * - ``ptl_admit``
     - ``ptl_eqm``
     - ``enq_t``
     - one copy per cycle
   * - ``ptl_sched``
     - ``ptl_eqm``
     - queue number, then ``qentry_t`` back
     - one per cycle
   * - ``ptl_sched``
     - ``ptl_egress``
     - ``dispatch_t``, and ``release_t`` of reported copies
     - one per cycle
   * - ``ptl_sched``
     - ``ptl_eqm``
     - put-back push, ``qentry_t``
     - one per cycle
   * - ``ptl_egress``
     - ``ptl_bufmgr``
     - ``cell_rd_t``, then ``cell_rsp_t`` back
     - one cell every two cycles
   * - ``ptl_egress``
     - ``ptl_bufmgr``, ``ptl_admit``
     - ``release_t``
     - one per cycle
   * - ``ptl_egress``
     - port crossing
     - ``xword_t``
     - one word per cycle per context
