Pintle-TSN interface specification
==================================

The hub (``ptl_hub``) is a store-and-forward switch with eleven ports. Ports 0 to 7 are endpoint links that run the hub's own link protocol over a 16-bit PCS interface, ports 8 and 9 are 10G Ethernet uplinks on XGMII, and port 10 is the host stream port on AXI4-Stream. Every frame is stored once in a shared buffer of 8,192 cells of 64 bytes, and a frame sent to several ports is read once per copy from the same cells. Software controls the hub through a 32-bit APB4 slave and one interrupt line.

This document defines everything that can be seen at the ports and in the registers. A testbench and a reference model can be written from it alone. Numbers and codes come from the shared package ``ptl_pkg``, and the identifiers used here are those of the package.

Conventions
-----------

Byte 0 of a bus word is bits 7 to 0 and goes first on every interface. Multi-byte fields in frames and blocks are big-endian unless stated otherwise. A byte with its K flag set is a control symbol. A cell is 64 bytes, and a packet or frame of L bytes occupies ceil(L/64) cells. All counters and sequence numbers wrap, and "a is after b" for sequence numbers means that (a - b) modulo the sequence space is between 1 and half the space minus 1.

Ports
-----

Every input is sampled and every output driven on the rising edge of the clock given in the table. Resets are active low and asynchronous at the pins. Inside, each reset is released through a synchronizer in its own domain two clock edges after the pin rises.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 16 14 26

   * - Port
     - Dir
     - Width
     - Clock
     - Reset
     - Description
   * - ``core_clk``
     - in
     - 1
     - 
     - 
     - Switching core clock, 320 MHz.
   * - ``core_rst_n``
     - in
     - 1
     - 
     - 
     - Core reset.
   * - ``link_clk``
     - in
     - 8
     - 
     - 
     - Link clock of endpoint i in bit i, 156.25 MHz.
   * - ``link_rst_n``
     - in
     - 8
     - 
     - 
     - Link reset of endpoint i.
   * - ``link_pcs_up``
     - in
     - 8
     - ``link_clk[i]``
     - ``link_rst_n[i]``
     - PCS of link i is locked and its data is valid.
   * - ``link_rx_data``
     - in
     - 8 × 16
     - ``link_clk[i]``
     - ``link_rst_n[i]``
     - Received link word, byte 0 in bits 7:0.
   * - ``link_rx_k``
     - in
     - 8 × 2
     - ``link_clk[i]``
     - ``link_rst_n[i]``
     - K flags of the received bytes.
   * - ``link_tx_data``
     - out
     - 8 × 16
     - ``link_clk[i]``
     - ``link_rst_n[i]``
     - Transmitted link word.
   * - ``link_tx_k``
     - out
     - 8 × 2
     - ``link_clk[i]``
     - ``link_rst_n[i]``
     - K flags of the transmitted bytes.
   * - ``xgmii_clk``
     - in
     - 2
     - 
     - 
     - XGMII clock of uplink j, 156.25 MHz, one 64-bit transfer per rising edge.
   * - ``xgmii_rst_n``
     - in
     - 2
     - 
     - 
     - Uplink reset.
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - 2 × 64, 2 × 8
     - ``xgmii_clk[j]``
     - ``xgmii_rst_n[j]``
     - Receive data and control, lane 0 in bits 7:0 and ``rxc[0]``.
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - 2 × 64, 2 × 8
     - ``xgmii_clk[j]``
     - ``xgmii_rst_n[j]``
     - Transmit data and control.
   * - ``host_clk``
     - in
     - 1
     - 
     - 
     - Host port clock, 156.25 MHz.
   * - ``host_rst_n``
     - in
     - 1
     - 
     - 
     - Host port reset.
   * - ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``
     - in
     - 64, 8, 1
     - ``host_clk``
     - ``host_rst_n``
     - Frames from the host.
   * - ``s_axis_tuser``
     - in
     - ``HOST_TUSER_IN_W``
     - ``host_clk``
     - ``host_rst_n``
     - ``host_tuser_in_t``, sampled with the first beat of a frame.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - ``host_clk``
     - ``host_rst_n``
     - Handshake of the host-to-hub stream.
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``
     - out
     - 64, 8, 1
     - ``host_clk``
     - ``host_rst_n``
     - Frames to the host.
   * - ``m_axis_tuser``
     - out
     - ``HOST_TUSER_OUT_W``
     - ``host_clk``
     - ``host_rst_n``
     - ``host_tuser_out_t`` on the first beat, zero on the others except the bad-frame flag.
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - ``host_clk``
     - ``host_rst_n``
     - Handshake of the hub-to-host stream.
   * - ``apb_clk``
     - in
     - 1
     - 
     - 
     - APB clock, asynchronous to every other clock.
   * - ``apb_rst_n``
     - in
     - 1
     - 
     - 
     - APB reset.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - ``apb_clk``
     - ``apb_rst_n``
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 16
     - ``apb_clk``
     - ``apb_rst_n``
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - ``apb_clk``
     - ``apb_rst_n``
     - Write data, byte strobes, protection (ignored).
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - ``apb_clk``
     - ``apb_rst_n``
     - Read data, ready, error.
   * - ``irq``
     - out
     - 1
     - ``apb_clk``
     - ``apb_rst_n``
     - Interrupt, high while an enabled error status bit is set.

Clocks run up to 200 ppm apart from their nominal rates and have no phase relation. The PCS, XGMII PHY and host models hand over data in the clock of their port.

Reset of one domain
~~~~~~~~~~~~~~~~~~~

Each reset affects only its own domain, and the rest of the hub keeps running. No port accepts a transfer (``s_axis_tready``, link credit, a received frame) while the logic behind it is in reset or initializing, and every crossing between two domains is emptied when either side is reset. The side in reset stops at once. The other side stops at one of its own clock edges, at most three of its clocks after the reset is asserted, so its outputs never change between its clock edges. It may pass a few more words in that time, all of them whole and in order. Neither side moves data again until both have cleared the crossing and both resets have ended. Both clocks must therefore run while a reset is asserted. The table gives what is seen during each reset and at the first access after it.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Reset
     - During the reset
     - After it ends
   * - ``core_rst_n``
     - Every port sends idles (links ``K_IDLE``, uplinks idle columns) and drops what it receives without counting it. A host or uplink frame cut by the reset in either direction is the exception, and it is counted once the core is up again (see Core reset on an uplink and Host port). ``s_axis_tready`` is low. ``m_axis_tvalid`` is low apart from a beat that was already presented and the flagged beat that closes a cut copy to the host. Links go down. APB reads return zero with ``apb_pslverr``, except ``STATUS``. Registers take their reset values.
     - The init sweep takes at most 16,500 core cycles and writes every state RAM, fills the free lists, clears learned FDB entries, sets every VLAN to all ports and every stream to in-order mode. ``STATUS.init_done`` then rises and the first APB access after it completes normally. Ports come up only after ``init_done``, links re-sync without state, and a frame is accepted only if it starts after its port came up. Statistics read zero, apart from the counts that the host port and the uplinks make for frames that were in flight at the reset (see Core reset on an uplink and Host port) and the links' counts of the copies they were sending, which each link counts at most once as ``DROP_PORT_DOWN`` after ``init_done`` (see Copy counts).
   * - ``link_rst_n[i]``
     - ``link_tx_data`` is ``K_IDLE`` in both bytes with ``link_tx_k`` 11. Received words are ignored. The core sees the port down. Frames being received from it are dropped as truncated. Every copy handed to it that it has not yet counted, and every copy the egress reader drops for it meanwhile, is counted by the core as ``DROP_PORT_DOWN``, apart from the copies of a put-back that the scheduler pushes back (see Copy counts). Its queues are flushed after its hold-off.
     - The link initializes without state in epoch 1 (see Init and re-sync). Its first words are idles and then a control block start. Credit toward it is zero until the endpoint grants it.
   * - ``xgmii_rst_n[j]``
     - ``xgmii_txd`` carries idle columns (0x07 in every lane, ``txc`` all ones). Received data is ignored. The port is down as for a link. Every copy handed to it that it has not yet counted, and every copy the egress reader drops for it meanwhile, is counted by the core as ``DROP_PORT_DOWN`` (see Reset of the uplink domain).
     - The first frame received is one whose start character arrives after the port is up. The transmitter starts with idles and a full deficit idle count.
   * - ``host_rst_n``
     - ``s_axis_tready`` and ``m_axis_tvalid`` are low. Frames in flight on the host port are dropped and released. Every frame from the host whose first beat was taken and whose end the core had not read is counted once as ``DROP_TRUNCATED`` at the host port (see Host port). Every copy handed to the host port that it has not yet counted, and every copy the egress reader drops for it meanwhile, is counted by the core as ``DROP_PORT_DOWN`` (see Host port). Frames queued for the host stay queued.
     - ``s_axis_tready`` rises once both sides of the crossing are out of reset and the core is up, and the first beat offered then is accepted as the start of a frame. ``m_axis_tvalid`` rises with the first beat of a whole frame.
   * - ``apb_rst_n``
     - An access in progress is abandoned, ``apb_pready`` is low and ``irq`` is low. Core registers keep their values.
     - The first access completes normally. ``irq`` follows the error status again within four APB clocks.

A core register access that is abandoned by an APB reset either takes effect completely or not at all.

Endpoint link protocol
----------------------

Each endpoint link carries one 16-bit word and two K flags per link clock (156.25 MHz, 2.5 Gb/s) in each direction. Byte 0 is ``data[7:0]`` with flag ``k[0]`` and goes first, byte 1 is ``data[15:8]`` with ``k[1]``. The protocol is the same in both directions, so the hub and the endpoint each run one transmitter and one receiver. Whatever is said below about "the transmitter" and "the receiver" holds for either end.

The link moves packets. A packet is one Ethernet frame without its FCS, from the destination address to the end of the payload. The hub accepts packets of 60 to ``max_frame`` minus 4 bytes from a link and sends packets of 60 to 1,518 bytes to it. A shorter host frame is padded with zeros to 60 bytes, and the padding is sent, stored and replayed like the rest of the packet. A packet is carried in one or more link frames of at most 256 payload bytes. Link frames are numbered, protected by a CRC-32 and kept by the transmitter until acknowledged, and a lost or damaged link frame is sent again together with every later one (go-back-N). Between link frames the transmitter sends control blocks, which carry acknowledgements, credit and the init handshake.

Symbols
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Symbol
     - Code
     - Use
   * - ``K_IDLE``
     - 0xBC
     - Idle. Both bytes of a word with nothing else to send, and byte 1 after a terminator that falls in byte 0.
   * - ``K_SLF``
     - 0xFB
     - Start of a link frame. Sent as both bytes of one word.
   * - ``K_SCB``
     - 0x5C
     - Start of a control block. Sent as both bytes of one word.
   * - ``K_END_LAST``
     - 0xFD
     - Terminator of the last link frame of a packet.
   * - ``K_END_MORE``
     - 0xF7
     - Terminator of a link frame that more link frames of the same packet follow.
   * - ``K_ABORT``
     - 0xFE
     - Terminator of a link frame whose packet is abandoned. The receiver drops the packet.

A start word carries the same start symbol in both bytes. A word with a start symbol in one byte only, or a K byte in any place not listed here, is a framing error, and the receiver then discards bytes up to the next start word.

Link frame
~~~~~~~~~~

A link frame is a start word followed by a byte stream packed two bytes per word: a 4-byte header, 0 to 256 payload bytes, a 4-byte CRC and a 1-byte terminator. If the terminator falls in byte 0 of a word, byte 1 is ``K_IDLE``. A link frame with P payload bytes therefore takes 1 + ceil((P + 9) / 2) words, which is 38 words for 64 bytes and 134 words for 256 bytes.

The header is ``link_hdr_t``, sent from bit 31 down (byte 0 is bits 31 to 24).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:28
     - ``version``
     - Always 0. A link frame with another version is a framing error.
   * - 27
     - ``express``
     - 1 for an express packet, 0 for a preemptable one.
   * - 26:24
     - ``tclass``
     - Traffic class of the packet. Credit is charged to and returned for this class.
   * - 23:12
     - ``seq``
     - Sequence number of the link frame.
   * - 11:7
     - ``frag``
     - Index of the link frame within its packet, 0 for the first.
   * - 6
     - ``first``
     - 1 on the first link frame of a packet, which must have ``frag`` 0.
   * - 5:0
     - ``rsvd``
     - Sent as 0, ignored on receipt.

The CRC is the Ethernet CRC-32 (zlib's ``crc32``) over the header bytes, the payload bytes and one extra byte equal to the terminator code, although the terminator itself is sent after the CRC. A terminator that is turned into another terminator on the way therefore fails the check. The CRC is sent low byte first. For example, an express link frame of class 7 with sequence number 5, ``frag`` 0 and ``first`` 1 has header 0x0F005040. With payload 11 22 33 44 and terminator ``K_END_LAST`` the CRC is 0x33B2BE4A, and the bytes after the start word are 0F 00 50 40 11 22 33 44 4A BE B2 33 FD, followed by ``K_IDLE`` in byte 1 of the last word.

Every link frame of a packet except the last carries a multiple of 64 payload bytes, so a link frame boundary is always a cell boundary counted from the start of the packet. A link frame with no payload is allowed only with ``K_ABORT``.

Control block
~~~~~~~~~~~~~

A control block is a start word of two ``K_SCB`` bytes, a 4-byte body (``link_cb_t``, bit 31 first) and a 2-byte check, 4 words in all with no terminator. The check is CRC-16/CCITT-FALSE over the body (Python ``binascii.crc_hqx(body, 0xFFFF)``), sent high byte first. For example, an ack of sequence number 0x123 has body 10 00 01 23 and check 0xB857. A block that fails its check, has an unknown type or is cut by a start word is dropped and counted, and nothing else happens.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:28
     - ``cb_type``
     - ``CB_ACK`` 1, ``CB_NAK`` 2, ``CB_CREDIT`` 3, ``CB_SYNC`` 4, ``CB_INIT`` 5.
   * - 27
     - ``flag``
     - ``CB_INIT`` only: 1 if the sender kept its state. 0 otherwise.
   * - 26:24
     - ``tclass``
     - Class of a ``CB_CREDIT`` or ``CB_SYNC``. 0 otherwise.
   * - 23:16
     - ``aux``
     - ``CB_INIT`` only: bits 7:4 the peer epoch the sender has seen, bit 1 set when the sender is up, bit 0 set when bits 7:4 are valid. 0 otherwise.
   * - 15:0
     - ``value``
     - Depends on the type, see below.

.. list-table::
   :header-rows: 1

   * - Type
     - Value
   * - ``CB_ACK``
     - Bits 11:0 give the sequence number of the newest link frame received in order. The ack covers it and every earlier one.
   * - ``CB_NAK``
     - Bits 11:0 give the sequence number the receiver expects. Every earlier link frame is acknowledged, and this one and every later one must be sent again.
   * - ``CB_CREDIT``
     - Credits returned to the class, as an increment of 1 to 65,535 cells.
   * - ``CB_SYNC``
     - The sender's cumulative count of credits granted to the class since the link came up, modulo 2^16.
   * - ``CB_INIT``
     - Bits 15:12 give the sender's init epoch, bits 11:0 its next expected sequence number.

Control blocks are sent only between link frames, never inside one. The transmitter may send one control block before each link frame, and any number when it has no link frame to send. Pending blocks go in this order: ``CB_INIT``, ``CB_NAK``, ``CB_ACK``, ``CB_CREDIT`` (classes in turn), ``CB_SYNC`` (classes in turn). The one exception is that after a ``CB_ACK`` a pending ``CB_CREDIT`` or ``CB_SYNC`` goes before the next ``CB_ACK``, because under two-way traffic an ack is pending after almost every link frame and would otherwise hold the credit back for good. Delaying an ack by one slot costs nothing, since acks are cumulative. One pending ack is kept and updated to the newest value, and the credit returned to one class accumulates in one pending block until it is sent. Sending a ``CB_SYNC`` of a class clears that class's pending ``CB_CREDIT``, because the sync value already includes it. Sending both would count the same grant twice. Because a control block slot is allowed before every link frame, the scheduler counts 4 words for it in the projected time of every link frame, whether or not a block is sent (see Scheduling and gating). When link frames run back to back, a block waits at most one link frame plus one slot (138 words), and an ack passed over by that exception waits at most two link frames and two slots (276 words).

The transmitter starts no control block that would still be running when a pending start window opens, and none while a gated packet waits to start in a window that is already open. The one exception is the slot right after a link frame. A block in that slot may run into the next window, because the projected time of the link frame before already counts it, so frames behind one another in open windows still leave room for acks and credit. The transmitter also sends no block between the cut of a preemptable link frame and the express packet that caused the cut unless the express packet is not yet ready.

Sequence numbers and acknowledgement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 12 bits wide in each direction, and express and preemptable link frames share one space. A number s is after ES when (s - ES) modulo 4,096 is 1 to 2,047, and before ES when it is 2,048 or more. The transmitter keeps the next sequence number (NS) and the oldest unacknowledged one (AS). It numbers each new link frame NS and then adds one. It may start a new link frame only if fewer than 64 link frames are outstanding and the replay RAM has room for the whole frame. Each stored frame takes its header, payload and CRC rounded up to a multiple of 8 bytes, so the 4,096-byte RAM holds at least 15 full-size link frames.

The receiver keeps the next expected sequence number (ES) and handles each link frame as follows.

.. list-table::
   :header-rows: 1

   * - Link frame received
     - Action
   * - Good CRC, version 0, ``seq`` equal to ES
     - Accepted. ES is incremented, the payload goes to reassembly, an ack of the frame's number becomes pending and the nak episode ends.
   * - Good CRC, ``seq`` before ES
     - A duplicate from a replay. Discarded, and an ack of ES minus 1 becomes pending.
   * - Good CRC, ``seq`` after ES
     - Discarded. A nak of ES is sent unless one was already sent in this episode.
   * - Bad CRC, framing error, bad version, or more than 256 payload bytes
     - Discarded and counted. A nak of ES is sent unless one was already sent in this episode.
   * - Good frame that did not fit in the port crossing
     - Discarded like a bad frame, so the receiver sends a nak and the frame is replayed later. It can only happen while the core holds back the ingress path.

The receiver writes the words of a link frame into the port crossing as they arrive, but the core sees none of them until the frame is accepted. A discarded frame is taken back from the crossing whole, so a frame with a bad CRC, a framing error, a bad version, a duplicate or one out of sequence never reaches the core, not even in part. The crossing of a link holds 64 words, so the longest link frame (a close word, the metadata word and 32 payload words) fits while up to 30 earlier words still wait for the core. A frame that finds no room for one of its words does not fit, and is discarded as given in the last row of the table.

A nak episode starts with the first discarded frame after an accepted one and ends when the next frame is accepted, so the receiver sends at most one nak per episode. The ack of a duplicate is needed because the ack of the original may have been lost, and without it the transmitter would replay the same frames until its replay limit.

The transmitter handles acks and naks as follows. Values are compared modulo 4,096 against AS and NS.

.. list-table::
   :header-rows: 1

   * - Block received
     - Action
   * - ``CB_ACK`` v with v from AS to NS minus 1
     - AS becomes v + 1, and the frames before it are freed. The replay count is cleared and the replay timer restarts if frames remain outstanding.
   * - ``CB_ACK`` v with v equal to AS minus 1
     - Nothing. It repeats an earlier ack.
   * - ``CB_NAK`` v with v from AS to NS
     - AS becomes v as for an ack of v minus 1. If v is not NS, a replay from v starts.
   * - Any other ack or nak value
     - Ignored and counted as a protocol error (64p + 14). A nak is also counted as received (64p + 9). It can only come from a damaged block that passed its check.

Replay
~~~~~~

A replay resends the stored link frames from a given sequence number up to NS minus 1 in their original order, with their original headers, payload, CRC and terminators. The transmitter finishes the link frame in progress first. It sends no new link frame until the replay has caught up with NS. A replay consumes no credit and is not gated, but its preemptable link frames with payload wait out a preemption hold and start only if they end before the next one (see Preemption hold and release).

The replay timer runs while frames are outstanding. It restarts whenever AS advances and whenever a replay starts, and when it reaches ``replay_timeout_ns`` (default 6,000 ns) a replay from AS starts. If an ack and the timer's expiry fall in the same link clock, the ack wins and the timer restarts. If a nak and the expiry meet, one replay starts.

Acks and naks keep arriving during a replay. In every link clock the transmitter applies a received ack or nak first, then a timer expiry, and only then selects the next link frame, so a selection never uses a pointer that the same clock's ack has made stale. An ack that moves AS past the replay pointer moves the pointer to AS, and the replay ends if AS reaches NS. A nak during a replay restarts the replay from the nak's value after the frame in progress. Space freed by an ack can be reused at once. A new frame is written into the replay RAM only while it is sent for the first time, which is never during a replay, so it cannot overwrite a frame that a replay is still reading.

The replay count counts the replays started since AS last advanced. When a replay would start with the count already equal to ``replay_limit`` (default 8), the transmitter instead starts a re-sync without state and raises ``ERR_REPLAY_LIMIT``.

The replay RAM is protected by SECDED. A corrected word is counted and used. A word that cannot be corrected does not stop the link. The transmitter sends that sequence number again as a link frame with the original header, payload length and terminator position, with ``K_ABORT`` as terminator, zero bytes in place of the payload and a good CRC over what it sends. The header fields that matter (``express``, ``tclass``, ``frag``, ``first``) and the payload length are kept in flops outside the RAM for this reason. It raises ``ERR_REPLAY_ECC`` and carries on with the replay. A receiver that had already accepted the original frame sees the substitute as a duplicate and discards it. A receiver that had not treats it as any other aborted link frame, so both ends count the same cells. If the packet of that frame is still being sent for the first time, its remaining cells are not sent and are given back as credit, and once the replay has caught up the transmitter ends the packet with a link frame of no payload and ``K_ABORT``. The empty abort is needed because a receiver that had accepted the original frame still holds the start of the packet, and it would otherwise wait for the rest for ever.

Packets and reassembly
~~~~~~~~~~~~~~~~~~~~~~

The receiver keeps one reassembly context for express packets and one for preemptable ones, and an accepted link frame goes to the context of its ``express`` bit. A link frame with ``first`` 1 starts a packet. If that context still holds an unfinished packet, the old packet is dropped as truncated (``DROP_TRUNCATED``). A link frame with ``first`` 0 must have the ``tclass`` of the open packet and ``frag`` one higher than the previous link frame, and every link frame but the last must carry a multiple of 64 bytes. A packet that breaks one of these rules is dropped as a framing error (``DROP_FRAMING``), and so are the following link frames of that context up to the next one with ``first`` 1. A packet that ends with ``K_ABORT`` is dropped as a framing error too. A packet is complete at ``K_END_LAST``, and it is then checked for length (60 bytes to ``max_frame`` minus 4). A packet that grows past ``max_frame`` minus 4 is cut at the link frame that passes the limit and dropped as oversize (``DROP_OVERSIZE``), so no link packet is stored longer than 30 cells. These checks decide only the packet. The link frame has already been accepted by its sequence number, so a malformed packet never causes a replay. When a rule that needs the end of the link frame (an abort, a fragment that is not a multiple of 64 bytes, a packet over ``max_frame``) drops a packet, the words of that link frame are taken back from the crossing at its check and only the packet's error end is published in their place. If that link frame is the first of its packet, the error end is a metadata word and a close word, so the drop is counted like any other. A first link frame over ``max_frame`` minus 4 keeps its words, and the close word follows them, because the core counts a packet as oversize or runt by the bytes it received.

Preemption
~~~~~~~~~~

Express packets are never cut. Packets longer than 256 bytes still go as several link frames, but an express packet's link frames are sent one after the other with at most control blocks between them.

A preemptable link frame in progress is ended early at its next 64-byte payload boundary, counted from the start of the packet, when an express packet is ready to start or a hold is in effect. An express packet is ready when its first word has reached the port and its start window, if it has one, is open. The cut link frame ends with ``K_END_MORE``, or with ``K_END_LAST`` if the boundary is the end of the packet. The express packets go out, and then the preemptable packet resumes in a new link frame with ``frag`` one higher and ``first`` 0, provided no hold is in effect. For example, a 1,000-byte preemptable packet cut after 128 bytes goes as fragments of 128, 256, 256, 256 and 104 bytes with ``frag`` 0 to 4, and the express packet sits between the first two.

The egress data of a packet must reach the link without a gap inside a cell. If it runs dry at a cell boundary, the link frame ends there with ``K_END_MORE`` and the packet resumes when data is back. If it runs dry inside a cell, the packet is ended with ``K_ABORT`` and its unsent cells are given back. Neither is expected while the core runs.

A preemptable packet must finish while its gate is open. The scheduler dispatches it only if all of it fits before its gate closes, but express packets, holds and replays can still delay it. The link does not see the gate. It takes the close of the packet's start window as the latest time at which the packet may stand at its start, and it counts the packet's progress in projected time (see Dispatch and windows). For b payload bytes sent that is 3.2 ns per byte plus 64 ns for the first link frame and 64 ns for each full 256 bytes, where 64 ns stands for the framing and the control block slot of a link frame. The packet can still end before its gate closes as long as the port's local time, less the projected time of what has been sent, is before the close of its window. A packet that goes out without a pause keeps that difference at its start time.

Once the difference reaches the window's close, the gate will close before the packet can end. The transmitter then ends the link frame in progress at once with ``K_ABORT``, or, if the packet is suspended between link frames, sends a link frame of that packet with no payload and ``K_ABORT`` ahead of any other preemptable link frame. An express packet that is ready goes first. The abort link frame is not gated and is sent during a hold too. An ungated packet, or one whose window has no close, is never aborted this way. That includes a packet of a class whose gate stays open past the look-ahead horizon (see Dispatch and windows). The copy is then put back as described below, and it is sent again from its start in a later window.

For example, take a gated 512-byte packet that starts 100 ns before its window closes and is cut after 128 bytes for an express burst of 160 ns. The cut link frame takes 70 words (448 ns), while its 128 bytes count 473.6 ns, so the packet stands 125.6 ns before its close when the burst starts. It passes the close 125.6 ns into the burst, and when the burst has left the link sends the empty abort link frame instead of the next fragment.

Put-back
~~~~~~~~

The link puts a preemptable copy back when it aborts it at its gate close as above, or when the copy cannot start in its start window. An express copy is never put back, and one that misses its window is dropped as ``DROP_LATE``. A put-back copy gives back the credit of its cells that were not sent (n minus k as for any abort, or n for a copy that never started), and it is counted as a preemptable packet aborted at gate close or as a window miss (port counters 18 and 17).

After a put-back the link discards every later copy already dispatched to its preemptable context. It takes each metadata word, discards the words of the copy, gives back all its cells and reports the copy as put back. It goes on doing so until the first copy whose metadata word carries the resume flag (bit ``META_RESUME_BIT``, 15, of ``seq_or_tag``), which it takes and sends as usual. The resume flag of a copy that arrives while the link is not discarding has no effect. The express context goes on sending throughout.

The link reports the end of every copy of its preemptable context to the core as a port event (``port_evt_t``). These events cross to the core with the others and are not visible at the pins, but the scheduler's put-back depends on them.

.. list-table::
   :header-rows: 1
   :widths: 18 42 8 10 8 14

   * - Event
     - Raised when
     - ``express``
     - ``tclass``
     - ``code``
     - ``value``
   * - ``EVT_STARTED``
     - The start word of the copy's first link frame is chosen.
     - 0
     - copy's class
     - 0
     - local time
   * - ``EVT_DONE``
     - The terminator of the copy's last link frame is chosen, or the copy is ended without a put-back (poisoned, egress data run dry, link lost, dropped at a re-sync).
     - 0
     - copy's class
     - 0 or 1
     - local time
   * - ``EVT_PUTBACK``
     - The copy is put back, or discarded after a put-back, and the link has taken its last word.
     - 0
     - copy's class
     - 0
     - wire words of the attempt

The ``code`` of ``EVT_DONE`` is 1 for a copy lost with the link, which is a copy in progress when the link went down, one whose metadata word was taken while it was down, or one dispatched before a re-sync without state and taken after it, and 0 for every other copy. A poisoned copy lost with the link also reports 0, because the core counts it as poisoned (see Copy counts). The core releases the copy on either code, and the count of the copy is left to the link (see Copy counts).

The ``value`` of ``EVT_PUTBACK`` counts the words that the copy's own link frames took on the wire in the attempt that ended with the put-back. Each link frame counts from its start word to the word of its terminator, 1 + ceil((P + 9) / 2) words for P payload bytes, and the abort link frame counts too, with P = 0 if it is the empty one. Control blocks and replays are not counted. A copy that never started, and a copy discarded after a put-back, report 0. For example, a copy sent as link frames of 256 and 256 bytes and then aborted in its third link frame after 192 bytes reports 134 + 134 + 102 = 370 words.

Every copy whose metadata word reaches the preemptable context ends with exactly one ``EVT_DONE`` or ``EVT_PUTBACK``, and these come in dispatch order. ``EVT_MISS`` is never sent for the preemptable context. A copy that started and is then put back has already sent ``EVT_STARTED``, and its ``EVT_PUTBACK`` takes the place of ``EVT_DONE``. A copy put back before it started sends ``EVT_PUTBACK`` only. The events of one copy come in the order ``EVT_STARTED``, ``EVT_CREDIT_GIVEBACK`` (if any), then ``EVT_DONE`` or ``EVT_PUTBACK``, and the end event of a copy comes before the ``EVT_STARTED`` of the next. Express copies send ``EVT_STARTED`` and ``EVT_MISS`` as before and no end event.

A link that goes down or re-syncs while it discards after a put-back goes on discarding. Every copy it takes meanwhile, also while it is down, is reported as put back and not counted, because the scheduler pushes all of them back and marks the first copy it dispatches afterwards with the resume flag. A put-back copy is therefore sent after the link is up again, or counted once as ``DROP_PORT_DOWN`` if its queue is flushed after the hold-off.

A reset of the link's domain empties the crossing, so no event comes for a copy dispatched before it, and the link forgets a put-back in progress. The scheduler still pushes back a put-back it had seen start (see Put-back under Scheduling and gating), and the core counts the copies of one it had not seen as port-down drops (see Copy counts). A core reset empties the scheduler too.

Copy counts
~~~~~~~~~~~

The link, and not the core, counts the copies of both its contexts, because only the link knows whether a copy reached the peer. Every copy it takes is counted at most once, as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Copy
     - Counted as
   * - Its last link frame (``K_END_LAST``) is acknowledged, or freed by a kept-state resume
     - Sent (64p + 2 and + 3, with the bytes of all its link frames less any padding, so with its bytes as stored)
   * - In progress when the link went down, metadata word taken while it was down, or dispatched before a re-sync without state and taken after it (express or preemptable), and not poisoned
     - ``DROP_PORT_DOWN``
   * - Last link frame sent but still unacknowledged at a re-sync without state
     - ``DROP_PORT_DOWN``
   * - Express copy that misses its start window
     - ``DROP_LATE``
   * - Poisoned, that is, its last word carries the poison flag, whether it was sent, lost with the link or had a link frame replaced
     - ``DROP_POISON`` (counted by the core)
   * - Put back, or discarded after a put-back
     - Nothing. It is counted when it is sent again, or by the core as ``DROP_PORT_DOWN`` when its queue is flushed.
   * - A link frame of it replaced by an abort after an uncorrectable replay RAM word
     - Replaced copy (64p + 20), neither sent nor a drop, once its last link frame is acknowledged, or once its last word is drained if its packet was still being sent
   * - Being sent, or with its last link frame unacknowledged, at a core reset
     - ``DROP_PORT_DOWN``, unmarked, at most once and after ``init_done``. A copy still in the egress crossing at the reset is not counted.

A poisoned copy is counted by the core alone, and the link counts nothing for a copy whose last word carries the poison flag. The core counts the poison of an express copy when the egress reader finds the uncorrectable cell, and that of a preemptable copy when the scheduler takes the copy's ``EVT_DONE`` with ``code`` 0. The link sees the poison only on the last word, so it makes its count of a copy abandoned in mid-packet, by the loss of the link or for a replaced link frame, when it has drained that word from the crossing. A poisoned copy that the link puts back, or discards after a put-back, is not counted then, because it returns to its queue and is read again, so it is counted once when it ends after a later dispatch. For example, a poisoned preemptable copy that is aborted at its gate close, put back and sent again in a later window adds 1 to ``DROP_POISON`` when the link reports its second attempt done, and nothing at its put-back. A poisoned express copy whose link goes down while it is on the wire adds 1 to ``DROP_POISON`` when the reader reads its last cell, and the link counts nothing for it when it drains the copy's last word.

A copy cut by the loss of the link is lost even if the link resumes with kept state, because the cut ends its packet at the peer. Its link frames that were sent before the loss are replayed and acknowledged as usual, and they count toward nothing. A copy whose last link frame was cut in its CRC or terminator has sent all its payload and is recorded whole (see Init and re-sync), so it is counted as sent once that frame is acknowledged, or as ``DROP_PORT_DOWN`` at a re-sync without state. For example, a 600-byte copy goes as link frames of 256, 256 and 88 bytes. If the link goes down while the second frame is on the wire, the copy is one port-down drop, whatever the re-sync decides. If it goes down after the third frame's terminator and before its ack, the copy is counted as sent after a kept-state resume and as one port-down drop after a re-sync without state.

A copy with a replaced link frame has a counter of its own, because the link cannot know its fate. If the endpoint had accepted the original frame before the replay, it discards the substitute as a duplicate and can still receive the copy whole. If it had not, the abort drops the packet there. So the copy is counted neither as sent nor as a drop, but once as a replaced copy. The link counts it when the last link frame of the copy is acknowledged, whether that is the replaced frame or a later one, and a second replaced frame of the same copy adds nothing. When the replaced frame belongs to the packet still being sent, the link ends the packet (see Replay) and counts the copy when it has drained the copy's last word, since it will have no last link frame. If that word carries the poison flag, the copy is counted only as ``DROP_POISON``, by the core. A re-sync without state while the last link frame of the copy is still unacknowledged counts it as ``DROP_PORT_DOWN`` as in the table, and not as replaced. ``ERR_REPLAY_ECC`` reports every replaced link frame as well. For example, a 600-byte copy goes as link frames of 256, 256 and 88 bytes, and the endpoint naks the first one while the second is on the wire. The replay then finds the stored payload of the first frame uncorrectable, so the copy is ended by an empty abort link frame after the replay and counted as replaced once its last word is drained. Had the nak come after the third frame went out, the copy would be counted as replaced when the third frame is acknowledged.

A sent copy is counted when its last ack arrives, which is a few microseconds after its last byte left. The counts reach the core as ``EVT_STAT`` events, one per kind of count. Counts of one kind that arrive while the previous event of that kind still waits for the crossing are added to it, so no count is lost however close together they come.

A reset of the link's domain loses everything the link holds: the copies in its egress crossing, in progress and sent but not yet acknowledged, and the counts that still wait in the link or in the event crossing. The core therefore keeps, for each link, the number of copies handed to the link that the link has not yet accounted for. A copy is handed when its metadata word enters the crossing. It is accounted for by the first of the following.

* The core takes a copy count of the link (64p + 2, 64p + 20, ``DROP_PORT_DOWN`` or ``DROP_LATE``) from the event crossing. The count accounts for as many copies as its amount.
* The scheduler takes the copy's ``EVT_PUTBACK`` as a report (see Put-back under Scheduling and gating).
* The core counts the copy as ``DROP_POISON`` (see above), for an express copy when the egress reader finds its uncorrectable cell and for a preemptable copy when the scheduler takes its ``EVT_DONE`` with ``code`` 0. The link counts nothing for it.

When the core sees the crossing in reset, it adds that number to the port's ``DROP_PORT_DOWN`` counter and starts again from zero. It leaves out the handed copies of a put-back that the scheduler pushes back, because they return to their queues and are counted when they are sent or flushed. The copies that the egress reader drops while the crossing is in reset never reach the link, and the core counts each of them as ``DROP_PORT_DOWN`` when the reader has read it out, again unless the scheduler pushes it back. So every copy handed to a link is counted exactly once at the port, by the link or by the core. The cases at the edges are settled as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - At the reset of the link's domain
     - Counted
   * - A copy count still in the link or in the event crossing
     - The count is lost, and the core counts the copies it stood for as ``DROP_PORT_DOWN``, even a copy that the peer has acknowledged. Counts of other kinds (naks, replays, link ups) are lost too and not made up.
   * - A put-back whose first ``EVT_PUTBACK`` is still in the crossing
     - The scheduler never sees it. The copy put back and every later copy handed to the context are counted as ``DROP_PORT_DOWN`` by the core, and their cells are released.
   * - A put-back whose first ``EVT_PUTBACK`` the scheduler has taken
     - Its copies are pushed back and not counted, whether they were handed, reported or still in the reader.
   * - A copy whose metadata word entered the crossing and whose last word had not
     - Handed, so it is counted as ``DROP_PORT_DOWN`` by the core at the reset, unless it is an express copy that the reader had already counted as ``DROP_POISON``. A poisoned cell that the reader finds after the reset no longer counts.
   * - A poisoned preemptable copy whose ``EVT_DONE`` the scheduler had not taken
     - ``DROP_PORT_DOWN``, counted by the core at the reset like any other handed copy, or nothing if the scheduler pushes it back.
   * - A copy the egress reader drops whole because the crossing is in reset
     - ``DROP_PORT_DOWN``, counted by the core. A poisoned one is counted only as ``DROP_POISON``, and one that the scheduler pushes back is not counted.
   * - A core reset
     - Nothing. Statistics restart from zero, and the core's number of handed copies with them.

For example, suppose a link holds express copy A, which the peer has acknowledged while its sent count still waits in the event crossing, express copy B, which is in progress, and preemptable copy C, whose metadata word is in the egress crossing. A reset of the link's domain then adds 3 to ``DROP_PORT_DOWN`` and nothing to 64p + 2. If the link had instead put back preemptable copy D, dispatched just before C, and the scheduler had taken that report, C would return to its queue with D and the core would add 2.

Credit
~~~~~~

A transmitter sends a packet only when it holds credit of the packet's class for every cell of it. For each class the transmitter keeps a cumulative granted count G and a cumulative consumed count C, both modulo 2^16, and the credit in hand is G minus C. A packet of L bytes needs ceil(L/64) credits, which are consumed when the scheduler takes it from its queue for its first transmission. Replays consume nothing.

A link frame accepted in order occupies ceil(P/64) cells of the class in its header at the receiver, P being its payload length, whatever then happens to the packet. Because every link frame but the last of a packet carries whole cells, the receiver counts exactly the cells the transmitter sent. Link frames the link layer discards (bad, duplicate or out of order) occupy nothing. The receiver grants credit again when it frees the space, after the packet is delivered or dropped, and a grant is sent as ``CB_CREDIT``. Every sync period (``sync_period_ns``, default 10,000 ns) it also sends one ``CB_SYNC`` per class with its cumulative grant count. The hub grants credit to an endpoint according to its admission state, described under Flow control and admission. Each hub grant goes out as a ``CB_CREDIT`` of the increment followed by a ``CB_SYNC`` of the new total.

The transmitter updates its counts as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Update
   * - Packet of n cells dispatched
     - C increases by n. Dispatch requires G minus C to be at least n.
   * - ``CB_CREDIT`` of v
     - G increases by v. If G minus C would exceed the configured receive space of the class, G becomes C plus that space and ``ERR_CREDIT_OVER`` is raised.
   * - ``CB_SYNC`` of v
     - If v is before G (v minus G, as a signed 16-bit number, is negative) or v minus C is negative, the sync is ignored and ``ERR_CREDIT_UNDER`` is raised. If v minus C exceeds the receive space, G becomes C plus the space and ``ERR_CREDIT_OVER`` is raised. Otherwise G becomes v.
   * - Packet of n cells ended by ``K_ABORT`` after k cells had at least one byte sent
     - C decreases by n minus k (give-back). If G minus C would then exceed the receive space, G becomes C plus that space and ``ERR_CREDIT_OVER`` is raised.
   * - Dispatched packet that misses its window, is discarded after a put-back or is flushed before its first byte
     - C decreases by n.

Give-back lowers the consumed count and never raises the granted count. A give-back added to G would be undone by the next sync, which carries only the grants the receiver made, and the credit would be lost for good. All events of one cycle that touch one class are applied together in that cycle, so a give-back and a dispatch never overwrite each other. The scheduler reads the credit in hand several cycles before the dispatch reaches C, so its check subtracts the cells of every dispatch of the same class that is still in its pipeline. Without that term two packets dispatched in consecutive cycles would both be checked against the same credit. A sync replaces G, and it repairs any returns that were lost on the way because the receiver counted them in its grant total. The receive space of each class is configured in the credit window. It is 32 cells after reset and must be at most 32,767 cells.

A clamp on a grant or sync sets the credit in hand to the whole receive space, although cells charged to copies not yet sent may still come back as give-backs. A give-back is therefore clamped in the same way, so that after any sequence of grants, syncs, clamps and give-backs the credit in hand never exceeds the receive space. C keeps every give-back, so no credit is lost, and the next sync restores G from the receiver's own count. For example, with a space of 20, C at 4 and 4 cells still unsent, a grant that would take G past 24 is clamped to G = 24. The give-back of the 4 cells then makes C 0 and G 20. This bound is proved for any number of cycles for one (link, class) pair with the receive space held constant. A receive space written below the credit in hand is reached as the credit is used, and every later grant, sync or give-back is clamped to it.

A ``CB_CREDIT`` or ``CB_SYNC`` that reaches the core while the link is not up was received before the link went down, and it is dropped without an error. After a core reset or a re-sync without state it would otherwise be checked against the new counts and the reset receive space, and after a kept-state resume the peer sends a ``CB_SYNC`` for every class anyway. Give-backs are applied whether the link is up or not. So after a core reset in mid-traffic no ``ERR_CREDIT_OVER`` or ``ERR_CREDIT_UNDER`` is raised unless an endpoint breaks the rules after its link is up again.

With these rules the cells in flight toward the receiver plus the cells it holds never exceed its advertised space. A credit-sync that arrives while the count is at zero with a packet waiting lets the packet go in the next cycle.

Init and re-sync
~~~~~~~~~~~~~~~~

A link is down, initializing or up. It is down while ``link_pcs_up`` is low, while its own domain is in reset and while the core is not ready. It then sends idles and discards everything it receives. When the cause ends, or when a re-sync is forced, the link starts initializing with a new init epoch (the previous epoch plus 1, modulo 16). The epoch counter is 0 after a reset of the link domain, so the first epoch is 1.

While initializing, the link sends no link frame and no control block other than ``CB_INIT``, and it discards received link frames and every other control block. It sends a ``CB_INIT`` every 1,024 link clocks and whenever it receives one from the peer. Each ``CB_INIT`` carries the sender's epoch and ES in ``value``, its kept-state flag in ``flag``, and in ``aux`` the peer epoch it has seen (bits 7:4, valid when bit 0 is set) and whether it is up (bit 1). A ``CB_INIT`` with ``aux`` bit 0 clear is a request and one with bit 0 set an acknowledge. The link records the epoch, ES and kept-state flag of the ``CB_INIT`` it receives, and it goes up when it receives an acknowledge that carries its own epoch, because the peer then holds its values and it holds the peer's.

An up link answers a ``CB_INIT`` of the recorded peer epoch with a ``CB_INIT`` acknowledge when the sender is not up, so an acknowledge lost after the link went up is repaired by the peer's next request. It ignores one whose sender is up, so two up links never bounce blocks between them. A ``CB_INIT`` with a different peer epoch means that the peer has started a new re-sync, and the link starts one too. So does a ``CB_INIT`` with ``aux`` bit 0 clear, whatever its epoch. A request reaches an up link only from a peer that restarted, because the acknowledge that let the link go up was sent after the peer's last request. This matters after a reset of the peer's link domain. Its epoch counter restarts with it, so its first epoch is 1 again and may equal the epoch the link recorded at power-up.

An initializing link that receives an acknowledge of its own epoch before it has recorded any ``CB_INIT`` of the peer in this epoch does not go up. Such a block may be a stale answer to the same epoch number used before a reset. The link records the peer's values and starts its next epoch instead, and the handshake then completes in the new epoch. In a normal handshake this costs one more exchange of blocks.

A side has kept its state if it was up before, its link domain and its core have not been reset since, and the re-sync was not forced by its own replay limit. The kept-state flag is fixed when the epoch starts and is sent unchanged in every ``CB_INIT`` of that epoch, also after the side went up. As soon as a side knows that the epoch will end in a restart (it started without state, or it received a ``CB_INIT`` of the peer with ``flag`` 0), it counts its state as lost, so a handshake that is cut short by another link loss never offers the old state again. When the link goes up, both sides decide the same way from the two flags.

.. list-table::
   :header-rows: 1

   * - Flags
     - Outcome
   * - Both kept
     - The transmitter frees every frame before the peer's ES and replays from it. The receiver keeps ES and its reassembly contexts. Credit counts continue, and each side sends a ``CB_SYNC`` for every class at once. If the peer's ES is not between AS and NS, the link raises ``ERR_REPLAY_LIMIT`` and starts a new re-sync without state.
   * - Either lost
     - NS, AS and ES restart at zero. Outstanding link frames are dropped and counted, and partly sent or received packets are dropped. A copy whose last link frame is among them is counted as a port-down drop at the egress port, and a packet partly received from the peer as ``DROP_TRUNCATED`` at the ingress port. A copy that was still in progress had already been counted as a port-down drop when the link went down. G, C, the hub's grant count and its outstanding grants restart at zero for every class. Once the link is up the hub sends a ``CB_SYNC`` of 0 for every class, and each receiver then grants its free receive space as it stands.

A link frame or block sent by a side that has just gone up can reach a peer that is still initializing and be discarded. Replay, nak and the periodic sync repair this like any other loss.

A re-sync is forced by the replay limit, by a peer ES outside the window, by a ``CB_INIT`` of a new peer epoch and by a request received while up. Loss of ``link_pcs_up`` takes the link down at once.

When the link leaves the up state, the transmitter does not finish the link frame in progress. It sends ``K_IDLE`` from the next word on, so the peer sees the frame cut by idles, which is a framing error. For a kept-state resume the frame is recorded in the replay RAM as follows.

.. list-table::
   :header-rows: 1

   * - Link frame cut
     - Recorded under its sequence number
     - Its packet
   * - New link frame, cut before its CRC
     - A link frame with no payload and ``K_ABORT``
     - Ended by the record, so no continuation follows
   * - New link frame, cut in its CRC or terminator (all payload sent)
     - The whole link frame with its own terminator and CRC
     - Continues after the resume with the next ``frag``, unless the frame was its last
   * - Empty ``K_ABORT`` continuation
     - The same empty ``K_ABORT`` link frame
     - Counted as sent, so it is not sent twice
   * - None (packet suspended between its link frames)
     - Nothing
     - Ended after the resume by an empty ``K_ABORT`` continuation

The replay after the resume then brings the peer exactly one end for every packet it holds open. The link's state is reported in the port status register, and each entry to the up state is counted.

Uplinks
-------

The uplinks are 10G Ethernet MACs on 64-bit XGMII with the usual control characters (idle 0x07, start 0xFB, terminate 0xFD, error 0xFE, sequence 0x9C). Lane 0 is bits 7:0 with ``rxc[0]`` or ``txc[0]`` and goes first. Frames on the wire carry preamble, SFD and FCS. The hub stores a frame without its FCS and recomputes the FCS on transmit.

Receive
~~~~~~~

A frame starts with the start character in lane 0 or lane 4, followed by six bytes 0x55 and the SFD 0xD5. Any other start column, or any control character other than terminate inside the frame, is a framing error. A start character in any other lane opens a frame that is dropped once as a framing error, and its bytes up to the next terminator are discarded. This holds also for a column with start characters in several of lanes 1 to 3 and 5 to 7, and for a start after the terminator in the column that ends the frame before. The receiver needs at least 5 bytes of gap between frames. Every frame is stamped at its timestamp point (see Timestamps).

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - Drop reason
   * - Framing
     - Bad start column or a control character inside the frame.
     - ``DROP_FRAMING``
   * - Runt
     - Wire length with FCS (and with any R-tag) under 64 bytes.
     - ``DROP_RUNT``
   * - Oversize
     - Wire length with FCS, less the R-tag if one was removed, over ``max_frame`` (default 1,522).
     - ``DROP_OVERSIZE``
   * - FCS
     - CRC-32 over the frame does not match its FCS.
     - ``DROP_CRC``

When a frame breaks more than one rule, framing is reported first, then length, then FCS. An oversize frame is cut as soon as it crosses the limit, and the rest of it is discarded. Frames are only taken while the core is up. A frame that meets a full port FIFO at its start is discarded whole, and one that meets it later is cut, both counted as ``DROP_FIFO_OVERFLOW`` with ``ERR_FIFO_OVERFLOW``. Neither happens at line rate with the core running.

R-tag
~~~~~

The R-tag carries the 802.1CB sequence number of a replicated stream on the uplinks. It is 6 bytes long: the EtherType from ``RTAG_CFG`` (default 0xF1C1), two reserved bytes sent as zero and ignored on receipt, and the 16-bit sequence number, all big-endian. It is placed right after the source address, or right after the 802.1Q tag if the frame carries one. For example, a tagged frame of stream sequence 0x1234 reads DA, SA, 81 00, TCI, F1 C1 00 00 12 34, and then the frame's own EtherType.

The receiver removes an R-tag found at bytes 12 to 17, or at bytes 16 to 21 after an 802.1Q tag, and passes its sequence number to the core with the frame. A copy sent on an uplink carries an R-tag when its stream has sequence generation (with the number generated) or when the frame arrived with an R-tag (with the same number, so a frame passing along the ring keeps its number). The FCS covers the tag. Copies to the endpoint links and the host port never carry one.

Transmit
~~~~~~~~

A frame starts in lane 0 or lane 4, whichever comes first after the gap. The transmitter keeps a deficit idle count, so every gap, counted from the terminate character to the next start, is 9 to 15 bytes and the average is exactly 12 bytes at full load. A frame shorter than 60 bytes is padded with zeros to 60 bytes before the R-tag is inserted. A poisoned copy is sent whole with its FCS inverted. If the egress data runs dry inside a frame (never expected), the frame is ended with an error character and a terminate, and ``ERR_FIFO_OVERFLOW`` is raised.

A gated copy carries a start window. The frame starts on the first clock inside the window at which the gap allows it. A frame that cannot start before the window closes is discarded unsent and counted as ``DROP_LATE`` at the port. A copy that is waiting to start when a fault is received, gated or not, is discarded unsent too, because no frame may start while the fault lasts. The fault takes the port down, so that copy is counted as ``DROP_PORT_DOWN`` at the port, even when its window had also passed.

The uplink counts its own copies, each exactly once, when the copy leaves the transmitter. A copy whose last byte went out is counted as sent (64p + 2 and + 3, with its bytes as stored, so neither padding, R-tag nor FCS is counted). A copy discarded for its window is counted as ``DROP_LATE``, and one discarded for a fault as ``DROP_PORT_DOWN``. A poisoned copy is counted only as ``DROP_POISON``, by the core, also when it is discarded for its window or a fault, and one ended by an underrun only by its ``ERR_FIFO_OVERFLOW``. A discarded copy is therefore counted only when its last word has been drained from the transmitter, because the poison is marked on that word. The counts reach the core as ``EVT_STAT`` events in the same way as the link's (see Copy counts).

Core reset on an uplink
~~~~~~~~~~~~~~~~~~~~~~~

A core reset cuts the uplink frames that are in flight, and the uplink counts each of them once, as the host port does:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Frame at the moment the core goes down
     - Counted at the uplink as
   * - Received frame that the uplink had begun to pass to the ingress crossing and whose last word had not yet entered it
     - ``DROP_TRUNCATED``
   * - Copy whose metadata word was taken from the egress crossing and whose last word had not been taken
     - ``DROP_PORT_DOWN``

The rest of a cut received frame is discarded. A cut copy that had started on the wire ends within a few clocks, with an error character and a terminate if its data runs dry first and otherwise with an inverted FCS, so the peer drops it either way. Every copy that waits to start while the core is down is discarded unsent and counts as ``DROP_PORT_DOWN``, as at a fault, whether it was cut or whole. A gated copy that had already been discarded for its window keeps its ``DROP_LATE``, and a copy that had started on the wire with all its words past the crossing goes out whole and counts as sent. No ``ERR_FIFO_OVERFLOW`` is raised for a cut copy, and the first copy after the reset is sent whole. The uplink keeps these counts while the core is down and sends them after ``init_done``, so they are the first counts of the uplink after the reset.

The counts of copies handed before a core reset carry bit 7 set in their ``EVT_STAT`` code. The core adds such a count to the counter given by bits 5 to 0 like any other, but it does not take it from the number of handed copies that it keeps for a reset of the port's domain (see Reset of the uplink domain), because the core reset cleared that number and it stands only for copies handed since. Without the mark, a count that arrives after a new copy was handed would account for the new copy, and a later reset of the domain would leave that copy uncounted. The uplink takes every copy that ends while the core is down as handed before the reset, because the transmitter ends every such copy within a few microseconds, far inside the init sweep. The endpoint links send no marked counts.

For example, a core reset in the middle of a 1,518-byte frame received on uplink 9 and of a 1,500-byte copy being sent on it leaves counters 64 × 9 + 32 + ``DROP_TRUNCATED`` and 64 × 9 + 32 + ``DROP_PORT_DOWN`` at 1 each. A frame that had wholly entered a crossing before the reset is lost with the crossing and is not counted.

Reset of the uplink domain
~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset of the uplink's domain (``xgmii_rst_n``) loses the copies in its egress crossing and in the transmitter, and the counts that have not yet reached the core. The core counts these copies as it does for a link (see Copy counts under the endpoint link protocol). It keeps the number of copies handed to the uplink, whose metadata word entered the crossing, that are not yet accounted for by a copy count of the uplink (64p + 2, ``DROP_LATE`` or ``DROP_PORT_DOWN``) or by a poisoned end that the core counts as ``DROP_POISON``. When the core sees the crossing in reset, it adds that number to the uplink's ``DROP_PORT_DOWN`` counter and starts again from zero, and it counts every copy the egress reader drops while the crossing is in reset as one more. A copy ended by an underrun, which is never expected, is counted by no one and stays in that number, so a later reset of the domain counts it as ``DROP_PORT_DOWN``.

For example, suppose uplink 8 has sent copy A, whose sent count still waits in the event crossing, is sending copy B, and holds copy C in the egress crossing, while copy D, discarded for its window, has had its ``DROP_LATE`` count taken by the core. A reset of the uplink's domain then adds 3 to counter 64 × 8 + 32 + ``DROP_PORT_DOWN`` and nothing to 64 × 8 + 2.

Fault signalling
~~~~~~~~~~~~~~~~

A local fault is the sequence ordered set 9C 00 00 01 in lane 0 or lane 4, a remote fault is 9C 00 00 02. Four ordered sets of one kind, each within 128 columns of four lanes (64 transfers) of the previous one, set that fault, and 64 transfers without one clear it. While a local fault is received the transmitter sends remote fault ordered sets instead of idles. While a remote fault is received it sends idles only. No frame starts while either fault is present, a frame in progress is completed, and the port counts as down (``PORT_STATUS`` bits 3 and 4, ``ERR_PORT_DOWN`` on the change).

Host port
---------

The host port carries frames without FCS on two 64-bit AXI4-Stream interfaces. ``tkeep`` must be contiguous from byte 0, all ones on every beat but the last, and not zero. A beat that breaks this rule ends its frame with a framing drop, and the beats after it up to ``tlast`` are discarded with it. Host frames of 1 to 1,518 bytes are taken, and a longer frame is cut at 1,518 bytes and dropped as oversize. A host frame shorter than 60 bytes is padded with zeros to 60 bytes by the endpoint link or uplink that sends it, and counted there with its bytes as stored.

A copy to the host is counted as sent when its ``tlast`` beat is transferred without the bad-frame flag, with the bytes of its beats. A poisoned copy is counted only as ``DROP_POISON``, by the core. Host copies have no start window, so none is ever late.

A core reset cuts the host frames that are in flight, and the host port counts each of them once:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Frame at the moment the core goes down
     - Counted at the host port as
   * - Frame from the host whose first beat was taken and whose last word had not yet entered the ingress crossing
     - ``DROP_TRUNCATED``
   * - Copy to the host whose metadata word was taken from the egress crossing and whose ``tlast`` beat had not yet been presented
     - ``DROP_PORT_DOWN``

The rest of a cut frame from the host is taken and discarded once the core is up again. A cut copy to the host that had started on ``m_axis`` is ended with a one-byte ``tlast`` beat that carries the bad-frame flag. That beat is presented in the clock after the beat already on ``m_axis`` is transferred, or at once if no beat is waiting. This holds however long the host keeps ``m_axis_tready`` low, also when the core is up again before then, and no beat of a later copy is presented before the flagged beat. A copy whose ``tlast`` beat had been presented counts as sent when that beat is transferred. The host port keeps these counts while the core is down and sends them after ``init_done``, when the statistics have been cleared, so they are the first counts of the host port after the reset. A copy whose flagged beat is presented only after ``init_done`` is counted then, once and still as ``DROP_PORT_DOWN``. These counts, and the sent count of a copy whose ``tlast`` beat was on ``m_axis`` while the core was down, are marked as counts of copies handed before the reset, as on an uplink (see Core reset on an uplink). This matters most here, because the host can hold such a beat until long after new copies were handed to the port. For example, a core reset in the middle of a 1,500-byte frame from the host and of a 1,000-byte copy to the host leaves counters 64 × 10 + 32 + ``DROP_TRUNCATED`` and 64 × 10 + 32 + ``DROP_PORT_DOWN`` at 1 each. A frame that had wholly entered a crossing before the reset is lost with the crossing and is not counted.

Suppose instead that the host holds ``m_axis_tready`` low from the fifth beat of a copy until after ``init_done``, and a new copy to the host is queued meanwhile. When ``m_axis_tready`` rises, the fifth beat is transferred, then the flagged one-byte ``tlast`` beat, and then the new copy from its first beat with its own ``tuser``. The cut copy adds 1 to ``DROP_PORT_DOWN`` and the new copy 1 to the frames sent.

A reset of the host port's domain (``host_rst_n``) loses the copies in its egress crossing and on ``m_axis``, and the counts that have not yet reached the core. The core counts them as for an uplink (see Reset of the uplink domain): every copy handed to the host port that is not accounted for by a copy count of the port (64p + 2 or ``DROP_PORT_DOWN``) or by a poisoned end counted as ``DROP_POISON``, and every copy the egress reader drops while the crossing is in reset, is counted once as ``DROP_PORT_DOWN`` at the host port.

The same reset cuts the frames from the host. Every frame whose first beat was taken (``s_axis_tvalid`` and ``s_axis_tready`` high) and whose last word the core had not read from the ingress crossing is counted once as ``DROP_TRUNCATED`` at the host port by the core. This holds whatever beat the reset lands on, the clock right after the first beat included, and also for a frame whose words had all entered the crossing. A first beat that was offered but not taken belongs to no frame, and the host offers its frame again once ``s_axis_tready`` rises. For example, a reset two beats into a 500-byte frame, while a 60-byte frame before it still waits whole in the crossing, adds 2 to counter 64 × 10 + 32 + ``DROP_TRUNCATED``.

The host-to-hub stream may stall at any beat. ``s_axis_tready`` is low during reset, while the core is down, in the clock after the first beat of every frame whose first beat keeps the ``tkeep`` rule (so a 64-byte frame takes 9 clocks) and whenever the hub holds the host's traffic back for space (see Flow control and admission). The hub-to-host stream never inserts gaps inside a frame unless ``m_axis_tready`` is low.

.. list-table::
   :header-rows: 1

   * - ``host_tuser_in_t`` field
     - Bits
     - Meaning
   * - ``directed``
     - 23
     - 1 sends the frame to ``dest_mask`` without a lookup. VLAN membership, learning and stream filtering are skipped, and thresholds still apply.
   * - ``dest_mask``
     - 22:13
     - Network ports (0 to 9) of a directed frame.
   * - ``class_valid``, ``tclass``
     - 12, 11:9
     - 1 gives the frame this class instead of the one from its PCP.
   * - ``ts_req``, ``ts_tag``
     - 8, 7:0
     - Request a transmit timestamp for every copy of the frame, reported with this tag in the transmit timestamp FIFO.

.. list-table::
   :header-rows: 1

   * - ``host_tuser_out_t`` field
     - Bits
     - Meaning
   * - ``rsvd``
     - 87:85
     - Bit 85 is the bad-frame flag, set on the ``tlast`` beat of a poisoned copy or of a frame cut by a reset. The host must discard such a frame. Bits 87:86 are zero.
   * - ``in_port``
     - 84:81
     - Ingress port of the frame.
   * - ``tclass``
     - 80:78
     - Class of the frame.
   * - ``ts``
     - 77:30 seconds, 29:0 nanoseconds
     - Receive timestamp, PTP seconds and nanoseconds of the frame's timestamp point at its ingress port (see Timestamps).

The fields are valid on the first beat of a frame and zero on the others, except the bad-frame flag. A receive timestamp is restored from a compact stamp (two bits of seconds and the nanoseconds), so it is exact for frames that reach the host within one second of their arrival.

Frame handling
--------------

Every frame goes through the same steps between its last byte in and its first byte out: classification, lookup, stream filter, replication and elimination, admission, queueing and scheduling. Frames from one ingress port and kind leave every egress queue in the order they arrived. Frames from different ports may pass each other.

Classification and lookup
~~~~~~~~~~~~~~~~~~~~~~~~~

A frame with TPID 0x8100 at bytes 12 and 13 is tagged, and its PCP and VID come from the tag. An untagged frame, or one with VID 0, takes the port's ``pvid``, and an untagged frame has PCP 0. The class is ``pcp_to_class`` of the PCP, unless the link header or the host sideband gives one. Preemption is set per egress port and class, as in IEEE 802.1Qbu. A copy to an endpoint link is sent as an express packet when its class has its bit set in ``express_classes`` of that egress link, and as a preemptable packet otherwise. The copies of one frame can therefore leave express on one link and preemptable on another. For example, with class 5 express at link 0 and preemptable at link 3, a class 5 frame that link 0's endpoint sends as an express packet goes out to link 3 as a preemptable packet and may be cut there, and a frame from link 3 to link 0 in the same class goes the other way round. Until its destinations are known, a frame takes express priority in the core when its class is express at its ingress port, and from its egress queue on a copy takes it when its class is express at its egress port. Express traffic goes ahead of preemptable traffic at every shared resource of the core, whatever port it came from.

The FDB is searched with the destination address and the VID. A hit gives the entry's port mask, and a miss floods the frame to every port. The result is then reduced to the members of the VID, less the ingress port and less disabled or down ports. A frame whose ingress port is not a member of its VID is dropped. A hit also gives the stream handle, if the entry has one. Streams are therefore identified by destination address and VID.

A port counts as down for the lookup once its queues have been flushed after its hold-off (``PORT_STATUS`` bit 6), and until it is up again. During the hold-off it still takes copies, so a port that comes back in time loses nothing. For example, with the default hold-off of 100 µs, an uplink whose ring segment is cut takes copies for 100 µs, which are then flushed as ``DROP_PORT_DOWN``, and from then on it is left out of every result. A frame left with no port is dropped as ``DROP_NO_ROUTE``.

A frame with a unicast, non-zero source address that is not dropped by a length, CRC or VLAN check is learned, unless it is a directed host frame or a host frame under 12 bytes, which holds no whole source address. Learning writes the source address and VID with the ingress port into the way that holds the key, or else into the lowest free way, or else over the learned way with the highest age. Static entries are never changed by learning. A sweep starts every aging period and adds one to the age of every learned entry, and an entry found at age 2 is removed. An entry that has not been learned again is therefore removed after two to three periods. Learning is best effort and may be skipped under load.

Stream filter and meter
~~~~~~~~~~~~~~~~~~~~~~~

A frame with a stream handle whose filter is enabled is checked in this order: block, gate, maximum SDU, meter. Block drops every frame of the stream (``DROP_FILTER``). A closed stream gate drops the frame (``DROP_GATE``). A frame longer than the maximum SDU is dropped (``DROP_SDU``). The length checked is the stored length, which includes a VLAN tag but neither FCS nor R-tag. The meter is a two-rate bucket pair in the MEF 10.3 style, colour blind and without coupling. Both buckets fill by their rate every microsecond up to their size, and a frame of L bytes is green if the committed bucket holds at least L (which then pays), yellow if the excess bucket does, and red otherwise. Red frames are dropped (``DROP_METER``), and yellow ones too when the filter's ``drop yellow`` bit is set. A frame dropped here changes no bucket. A frame dropped for an earlier reason (see Drop reasons) never reaches the filter and is not counted as matched.

Replication and elimination
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a stream with generation, every admitted frame takes the stream's next 16-bit sequence number, and every copy to an uplink carries it in an R-tag. For a stream with recovery, frames arriving with a sequence number (from an R-tag) run the 802.1CB vector recovery algorithm with the stream's history length. Let d be the sequence number minus the last number passed, as a signed 16-bit value. The history holds the last number passed and the numbers up to history length minus 1 below it. A new number may be up to history length minus 1 ahead of it, as in 802.1CB, except that a history length of 1 passes the next number (d = 1) and drops a repeat of the last one (d = 0).

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - First frame after a reset of the stream's recovery
     - Passed. It sets the last number and the history.
   * - d at least the history length (at least 2 for a history length of 1), or d at most minus the history length
     - Dropped as ``DROP_ROGUE``.
   * - 0 < d < history length, or d = 1 for a history length of 1
     - Passed. The history shifts by d, and the numbers skipped are counted as lost.
   * - -history length < d <= 0 and the history bit is set
     - Dropped as ``DROP_DUPLICATE``.
   * - -history length < d <= 0, bit clear, in-order mode
     - Dropped as ``DROP_OUT_OF_ORDER``.
   * - -history length < d <= 0, bit clear, in-order mode off
     - Passed late and its history bit set, as in 802.1CB.

When no frame of the stream has been passed for the reset timeout, the recovery state is reset and counted, and the next frame is passed as the first. The timeout is counted in whole microseconds of a free-running count, so a frame finds the stream reset from a point between the timeout and 1 µs after it, never before. Such a frame makes the reset and its count itself. For a stream that receives no further frame, the reset is made and counted by a sweep that visits the streams in turn, one in each core cycle that no frame or window access needs. Without frames or window accesses every stream is visited once in 1,024 cycles (3.2 µs), and the reset is counted at most 4.3 µs after the timeout. Frames slow the sweep down, but after 63 cycles without a visit new frames are held at the input until the sweep has made its next visit. Under any traffic a stream is therefore visited at least once in 1,024 such waits, each of at most 64 cycles plus the time admission takes to report the frames already in flight.

Latent error detection compares, every test period, the frames discarded as duplicates with the frames passed, and counts an error when the difference exceeds the threshold.

The stream state is updated only when at least one copy of the frame is admitted. A frame dropped for space therefore uses no sequence number and never makes its twin a duplicate. Frames of one stream see each other's updates in commit order, even in consecutive cycles. A window access to a stream, filter or meter entry waits until the updates already in flight have landed.

The per-stream counters (Statistics, 0x1000 + 16s) count as follows. Matched counts every frame of the stream that was not dropped for an earlier reason. Passed counts frames of which at least one copy was admitted. Meter drops counts every ``DROP_METER`` of the stream, so a yellow frame dropped by ``drop yellow`` is counted there as well as in meter yellow frames. Meter yellow frames counts every yellow frame, dropped or not. Lost sequence numbers adds d minus 1 at each pass with d greater than 1. Recovery resets counts resets by the timeout only, not those made by a window write.

Flow control and admission
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each class of each port is a drop class or a hold class (``hold_classes``). A copy to a drop class is dropped for space (``DROP_NO_SPACE``) when its egress queue uses more cells than its egress reservation plus alpha times the free cells that are not promised. A hold class is never dropped for space at egress. It is held at ingress instead:

* An endpoint link holds a class by credit. The hub grants credit to a hold class of endpoint p only while the cells of (p, class) in use plus the credit outstanding stay below its floor plus alpha times the shared pool, both described below. Every grant promises its cells, and its descriptors at the port's fan-out, to that class, and drop classes and uplinks see only unpromised cells and descriptors. A drop class of an endpoint is granted its credit window (credit window, DATA3) whenever the cells come in, and its frames may be dropped for space.
  The hub visits one (link, class) pair every 2 core cycles in turn and grants at most 16 cells per visit. Every hold class has a floor E, which is its ingress reservation or 24 cells (``LONG_PACKET_CELLS``, one tagged 1,522-byte frame), whichever is more. A hold class is granted up to E plus alpha times the shared pool, less the cells it has in use and outstanding. The shared pool is the unpromised cells less the 128-cell margin, less the unused floors of all hold classes, where the unused floor of a class is E less its cells in use and outstanding when that is positive. A grant takes a class past its own floor only by what the shared pool holds above 150 cells (the floor guard), so credit above the floors never uses the unused floors of other classes, however large alpha is. The floor guard covers cells that the counts of a decision show as free too early: the 112 credited cells between a link's check and its contexts (see Unpromised pool), the 30 cells of the longest frame, which are back on the free list before its free reaches the cells in use, and 8 cells that return to the free list while the unused floors are summed. The shared pool and the share are zero when the difference is negative. Every grant also stays within the unpromised cells less 128. The grants never promise the last 128 unpromised cells or the last 1,536 unpromised descriptors, so the host, the uplinks and the drop classes find cells and descriptors even when every endpoint holds its credit (see Unpromised pool). A drop class is granted up to its credit window.
  Every hold class also has a descriptor floor F of 24 cells times its fan-out (``PORT_FANOUT``). The descriptors a hold class promises (see Unpromised pool) stay within F plus an equal share of what the floors leave, and within the unpromised descriptors less 1,536. The share is the free descriptors less 1,536, promised or not, less the sum of F over the hold classes of all endpoint links, divided by the number of those hold classes rounded up to a power of two. When traffic leaves fewer free descriptors than the floors need, the floors are set aside and each class gets the free descriptors less 1,536 divided in the same way, so that a class visited late in the scan still finds some while earlier classes hold theirs. The floors fit again once the traffic has left. When the sum of F is past 6,656, so that the floors cannot fit even then, a class that has its share may also be granted the rest of its floor whenever the unpromised descriptors less 1,536 hold all of it. A hold class must have a fan-out of at least 1, because at fan-out 0 it promises no descriptors and nothing then keeps its credit from the cells the host and the uplinks need. A grant is the largest number of cells whose descriptors at the class's exact fan-out fit both limits. For example, with 8,192 free descriptors and 48 hold classes at fan-out 2, the floors take 48 x 48 = 2,304 descriptors, the share is (6,656 - 2,304) / 64 = 68, and a class holds at most (48 + 68) / 2 = 58 cells of credit. At fan-out 10 a class with 250 descriptors of room can hold 25 cells of credit, where a fan-out rounded up to 16 would give it 15. The floors and shares together never exceed the descriptors the grants may promise, so a class visited late in the scan still finds them while earlier classes hold theirs. The ingress reservations of the hold classes are kept in cells but not in descriptors.
  A window written below the credit outstanding of a drop class takes nothing back. The class is granted again once its outstanding credit is below the new window. One grant of the link decided before the write command may still reach the link after it.
* The host port holds by lowering ``s_axis_tready``, also inside a frame. The host has no credit, so its frames may use only unpromised cells and descriptors. Its context takes cells under the rule for takes without credit (see Unpromised pool), and it takes no new cell while 1,288 or fewer free descriptors are unpromised. The host then waits until egress has freed more. A host frame is never cut for space.
  Descriptors are taken only when admission hands out the copies, so the hold must cover every host frame that already has its cells when the hold is raised, on top of the descriptor margin (1,088) for credited frames on their way. The hold is decided on counts two core cycles old. Up to 21 such host frames can be on their way (two in the host context, one in the ingress commit register, eight in the stream filter, eight in the recovery queue, one in admission and one whose counts are still a cycle old), each with at most 10 copies. The commit register and the 18 slots behind it are shared with the credited frames of the margin, so at most 109 frames (1,090 descriptors) of both kinds are on their way together, within the 1,288. No copy of a network port's frame without credit is admitted at or below this level (see Unpromised pool), so the 1,288 descriptors below it are left to these frames. Every copy of a host frame is admitted while at least 0 descriptors stay unpromised after it, so a host frame taken by the host port is never dropped for want of a descriptor.
  The descriptors the grants keep back must exceed the host hold plus one grant (240 descriptors at fan-out 15), or the host is held for good once every endpoint holds its credit. The 1,536 descriptors meet this (1,288 + 240 = 1,528).
* The uplinks have no flow control. Their frames take cells from the unpromised pool while they are received and are cut and dropped for space when the pool is at its margin. At admission they are checked against their ingress reservation and dropped for space when it is used up.

The reservations of the uplinks, the host and the drop classes are threshold floors only. They are not set aside from what the grants may promise, and a frame within its reservation is still cut when the unpromised pool is at its margin. Setting them aside would take most of the buffer at the reset values (88 egress pairs of 64 cells and 16 uplink pairs of 128 cells come to 7,680 cells). The unused reservations of the hold classes are kept out of the dynamic share of the grants, as described above, but the grants do not set them aside either.

Every hold class with a packet of up to 1,522 bytes waiting is granted credit for the whole packet once the hub's other traffic has left and the ingress contexts have given back their spares (1 µs), whatever the other classes hold as idle credit, while both commitments below stay within their limits and every hold class has a fan-out of at least 1. The commitment of a hold class is its floor or its cells in use and outstanding, whichever is more, in cells, and its descriptor floor or its promised descriptors, whichever is more, in descriptors. A class that is no longer a hold class adds the cells and descriptors it still has promised.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Sum over all (link, class) pairs
     - Limit
     - Reason
   * - Cell commitments
     - 8,064 cells
     - 8,192 cells less the 128-cell margin
   * - Descriptor commitments
     - 6,656 descriptors
     - 8,192 descriptors less the 1,536 the grants never promise

With no other traffic the cell commitments are 8,064 less the shared pool, so a waiting class finds its unused floor unpromised exactly when the shared pool is zero or more. Grants below a floor take unpromised cells and unused floor alike, and grants above the floors leave the floor guard in the shared pool, so grants never take the commitments past 8,064. The descriptor ceilings of the hold classes add up to at most the free descriptors less 1,536, so the grants never take the descriptor commitments past 6,656 either. Otherwise only writes raise the commitments past their limits: a raised reservation or fan-out, a new hold class, or a hold class made a drop class while it still holds a promise. The exception is a class below its floor with cells between its link's report and their commit, which count neither as outstanding nor as in use. A visit in that time can grant it up to those cells past its floor, and that is reported as well. The hub never takes back credit it has granted, so such a state lasts until the endpoints use their credit or their links re-sync without state.

For example, 64 hold classes reserved at up to 24 cells (1,536 cells) and at fan-out 4 (64 x 96 = 6,144 descriptors) are within both limits. At the reset reservation of 128 cells at most 63 hold classes fit (8,064 cells), and at fan-out 10 only 27 hold classes do (6,480 descriptors). Software should therefore write reservations and fan-outs before it sets ``hold_classes``, and lower values before it raises others. Reservations and fan-outs may be written in the other order only while no commitment can pass its limit.

The credit manager sums both commitments and the descriptor floors of the hold classes in two register stages, every cycle, and checks for a hold class at fan-out 0. It raises ``ERR_CONFIG`` (``ERR_STATUS`` bit 15, with first-error capture, see Interrupts and first error) in the cycle a sum passes its limit or a hold class at fan-out 0 appears, and again only after that condition has ended. Outside the limits the hub still grants every hold class up to its floor whenever the unpromised cells less 128 and the unpromised descriptors less 1,536 have room for the rest of it. A waiting packet is then sent once traffic stops, unless idle credit of other classes holds what it needs. For example, 64 hold classes at fan-out 10 each get 104 descriptors (10 cells) of the 6,656, and the one class that then finds 140 of the remaining 256 descriptors unpromised is granted the rest of its floor.

The guarantee has two conditions that the hub cannot see. The endpoint's receive space for a hold class must be at least 24 cells, or the endpoint clamps the grants and never sends a long packet. A hold class that takes packets longer than 1,522 bytes (``MAX_FRAME`` raised) needs a reservation of at least their cells, and at a fan-out above 0 such a packet also needs its descriptors from the share, because the descriptor floor covers 24 cells only.

The sums that the grants and the check use are two cycles old, and the promised descriptors of a pair are cut to its promised cells times its present fan-out at each visit of the scan.

Unpromised pool
~~~~~~~~~~~~~~~

The promised cells are counted per (link, class). A grant adds its cells when the class is a hold class at the time of the grant, and the link's reports of cells received for that class take them away again, down to zero. The promised descriptors are counted in the same way: a grant adds its cells times the class's fan-out at the time of the grant, a report takes away its cells times the fan-out at the time of the report, and a class whose promised cells reach zero has no promised descriptors left either. A re-sync without state clears both counts of the link. So a write of ``hold_classes`` or ``PORT_FANOUT`` changes later grants and reports only, and it never raises a promise already made. For example, a drop class that becomes a hold class brings none of its outstanding credit into the promise, and a class whose fan-out is raised from 2 to 4 keeps the descriptors it promised at 2 and gives them back as its credit comes back. A lowered fan-out cuts the promised descriptors of the pair to its promised cells times the new fan-out at the next visit of the grant scan, when no report of the pair lands in that visit. A class whose fan-out is lowered from 10 to 2 with 55 cells promised thus keeps 110 descriptors and not 550. The unpromised cells are the free cells less the promised cells, and the unpromised descriptors are the free descriptors less the promised descriptors. From ``init_done`` on, in every core cycle and under any traffic, the free cells are at least the promised cells and the free descriptors at least the promised descriptors.

Cells leave the free list while a frame is received, one ahead of the data: each ingress context holds the cell it fills and, while a frame is open, the one after it. A context also holds a head cell for its next frame while it is idle. Every cell is taken against the unpromised cells at the moment it is taken, as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Cell taken for
     - Never leaves fewer unpromised than
     - Allowed whenever at least this many are unpromised before it
   * - A frame of a hold class of an endpoint link (a credited frame), including its head cell when the context holds none
     - 0
     - 2
   * - Anything else: the head cell of an idle context, uplink frames, host frames and frames of the drop classes of an endpoint link
     - 128 (the cell margin)
     - 130

Between the two bounds a take may go either way, because the counts it is decided on can miss the take of the cycle before. One cell leaves the free list per cycle, so an allowed take can still wait a few cycles for its turn. A frame is credited when its metadata word names a class that is a hold class of its link at that moment.

A credited frame that finds no cell waits, and its link stops taking words until a cell is free. An uplink frame or a drop-class frame of an endpoint link that needs a cell the rule refuses is cut. The rest of it is discarded, and the frame is dropped and counted as ``DROP_NO_SPACE`` at its ingress port. It is not checked further, so it never reaches the stream filter or recovery and changes no meter or sequence state. Such a frame that starts on a context without a head cell while its takes are refused is dropped whole in the same way, takes no cell, and is counted once, so it never waits in its port crossing. A host frame is held through ``s_axis_tready`` instead and is never cut. For example, with 140 cells unpromised and one 1,500-byte uplink frame arriving at an idle hub, the frame takes cells until 128 or 129 are left and is then cut, about 11 cells in, and the credited frames of the endpoints still find every cell they were granted.

Descriptors are taken at admission, one per admitted copy, in the same way. The copies of a credited frame up to its claim, counted in ascending port order, and every copy of a host frame are admitted while the unpromised descriptors stay at least 0 after them. Each report of a link's class passes the descriptors it took off the promise to admission, and each frame of that class claims its cells times the fan-out from them, as far as they go. So a frame of a drop class that became a hold class after its credit was granted, or of a class whose fan-out was raised after the grant, has less claim than its cells times the fan-out, and its further copies count as copies without credit. Further copies of a credited frame and every other copy without credit (uplink frames and frames of the drop classes of an endpoint link) are admitted only while more than 1,288 stay unpromised, the level of the host hold. Admission decides on counts a cycle old and keeps 4 descriptors more in hand, so a copy may be refused with up to 4 descriptors above these floors. A copy refused here is dropped as ``DROP_FANOUT`` (credited frame) or ``DROP_NO_DESC``. For example, a credited 60-byte broadcast at fan-out 2 has two copies within its claim and eight that must find the pool above 1,288. A descriptor counts in ``FREE_DESC`` from its release, and a copy admitted on that count waits up to about five core cycles for the descriptor to reach admission. It is never dropped for that wait.

Copy rate
~~~~~~~~~

Admission hands out one copy or dropped copy per core cycle, 320 M a second, and both uplinks sending 60-byte broadcasts at line rate need 297.6 M of them. An uplink cannot be held back, so its frames are committed to admission ahead of those of the other ports, and the copies of an uplink frame are enqueued ahead of put-backs. Express frames take their turns next (frames of the express link contexts, and host frames whose class is express at the host port), then the other link frames, and the other host frames last. Each of these three groups that has waited through 32 commits of any port goes ahead of the groups that have not, and groups that have waited so long take turns, so none is shut out while the uplinks leave room. They wait for their turn on credit, in their receive crossing (which refuses a link frame that does not fit, and the link replays it) and on ``s_axis_tready``. So the uplinks keep line rate whatever the other ports send, and the other ports share what the uplinks leave. For example, while both uplinks send 60-byte broadcasts at line rate, an endpoint link that broadcasts 60-byte packets at its own line rate (39.1 M destinations a second) gets at most 22.4 M, and its packets are taken more slowly.

The destinations of the frames committed but not yet past admission's first check are counted, each frame by its lookup's destination ports without the input port. A link frame that is not express, and a host frame that is not express, is committed only while nothing is counted, or while the count with its own destinations stays within 24. A group that has waited through 32 commits may go while that count stays within 34, and after 16 more commits it goes whatever is counted. So an express frame is never queued behind a long run of frames of the ports that can wait, whatever they send, and those ports are held back on credit, in their receive crossing and on ``s_axis_tready`` as above.

The margins keep room for the credited frames between the link and the buffer. The link reports a frame's cells, and so ends its promise, when the frame passes its check. The frame's cells are taken a little before or after that report reaches the counts, and its descriptors only when admission hands out its copies. So up to 112 credited cells (14 per endpoint link) and up to 107 credited frames of 10 copies each can be on their way without a promise, and the margins of 128 cells and 1,088 descriptors cover them. The 200 descriptors of the host hold lie on top of the descriptor margin, and both are kept below the 1,288 at which other copies without credit stop. The derivation is given in the architecture document. The grants never promise the last 128 unpromised cells or the last 1,536 unpromised descriptors, so takes without credit and grants leave the same room.

Only a fault takes a cell or descriptor past these checks. A free list entry that fails its check is lost and raises ``ERR_LINK_ECC``, and it lowers the free cells or descriptors, and so the unpromised ones, by one.

Every threshold is a reservation plus alpha times the unpromised free cells, rounded down, and each (port, class) has its own ingress and egress pair in the thresholds window (see Table windows). Alpha is 2 to the power (e minus 8) for a 4-bit exponent e, so exponent 8 gives alpha 1, exponent 0 gives 1/256 and exponent 15 gives 128. For example, a drop class with egress reservation 16 and exponent 4 may hold 16 + 1,000 / 16 = 78 cells in its queue while 1,000 unpromised cells are free, and a copy that would take it past 78 is dropped. The egress pair of a port applies to its drop classes. The ingress pair applies to the hold classes of an endpoint link, through the grants, and to every class of an uplink. The ingress pairs of the host port and of the drop classes of an endpoint link are kept and read back but have no effect, because the host is held back through ``s_axis_tready`` by the unpromised pool alone, and a drop class of an endpoint gets its credit window. After reset every ingress pair holds reservation 128 with exponent 8, and every egress pair reservation 64 with exponent 8.

A window write replaces the whole entry, and admission and the grant scan read an entry in one cycle, so each decision uses either the old or the new entry and never a mix of the two. Every decision made after the write command's APB access has completed uses the new entry. Changing a threshold while traffic flows loses and leaks no cell: cells already counted stay counted, and only later decisions see the new limit.

Thresholds are checked against counts that include every earlier frame except one committed in the cycle just before, so frames to one queue in consecutive cycles can pass a threshold by one frame. Descriptors are checked after thresholds, one copy at a time in ascending port order. A copy that finds no descriptor is dropped as ``DROP_NO_DESC``, or as ``DROP_FANOUT`` when it belongs to a credited frame whose promise is used up. A frame with no admitted copy is freed at once.

When a port has been down for longer than its hold-off, its queues are flushed, one descriptor per cycle, and each copy is counted as ``DROP_PORT_DOWN`` at that port. A port that comes back before the hold-off keeps its queues. The hold-off is counted in whole microseconds of a free-running count, so the flush comes between the hold-off and 1 µs after it, never before. A hold-off of zero flushes as soon as the port is down.

Drop reasons
~~~~~~~~~~~~

Every dropped frame or copy is counted once, by reason, at the port given here, and also per stream for the reasons marked so.

.. list-table::
   :header-rows: 1
   :widths: 22 54 12 12

   * - Reason
     - Cause
     - Port
     - Stream
   * - ``DROP_CRC``
     - Uplink FCS error.
     - ingress
     - 
   * - ``DROP_RUNT``
     - Uplink frame under 64 bytes on the wire, or link packet under 60 bytes.
     - ingress
     - 
   * - ``DROP_OVERSIZE``
     - Frame over ``max_frame`` (link packet over ``max_frame`` minus 4, host frame over 1,518 bytes).
     - ingress
     - 
   * - ``DROP_FRAMING``
     - XGMII framing error, bad host ``tkeep``, link packet with a fragment, class or length error, or ended by ``K_ABORT``.
     - ingress
     - 
   * - ``DROP_TRUNCATED``
     - Frame cut because its port went down or was reset, host frame lost whole in its crossing at a reset of the host domain, host frame cut by a core reset, link packet left open by a new first link frame or by a re-sync without state, or frame longer than 30 cells (1,920 bytes) as stored.
     - ingress
     - 
   * - ``DROP_NO_ROUTE``
     - No destination left after the lookup.
     - ingress
     - 
   * - ``DROP_VLAN``
     - Ingress port not a member of the frame's VID.
     - ingress
     - 
   * - ``DROP_FILTER``
     - Stream blocked, or frame received on a disabled port.
     - ingress
     - yes
   * - ``DROP_GATE``
     - Stream gate closed.
     - ingress
     - yes
   * - ``DROP_SDU``
     - Frame over the stream's maximum SDU.
     - ingress
     - yes
   * - ``DROP_METER``
     - Red frame, or yellow with drop yellow.
     - ingress
     - yes
   * - ``DROP_DUPLICATE``
     - Recovery found the sequence number already passed.
     - ingress
     - yes
   * - ``DROP_ROGUE``
     - Sequence number outside the history window.
     - ingress
     - yes
   * - ``DROP_LATE``
     - Copy that could not start in its window (uplink or express link copy), or head copy longer than every open interval of its class (see Frames that fit no interval).
     - egress
     - 
   * - ``DROP_OUT_OF_ORDER``
     - Recovery in in-order mode found a frame behind the last one passed.
     - ingress
     - yes
   * - ``DROP_NO_SPACE``
     - Ingress (uplink) or egress (drop class) over threshold, or frame without credit cut at reception because the unpromised pool was at its margin.
     - ingress for a frame, egress for a copy
     - 
   * - ``DROP_NO_DESC``
     - No descriptor for the copy.
     - egress
     - 
   * - ``DROP_FANOUT``
     - Credited frame with more copies than its promise and the free pool cover.
     - egress
     - 
   * - ``DROP_PORT_DOWN``
     - Copy flushed from a port down past its hold-off, copy in progress when the port went down, uplink copy waiting to start when a fault came, copy to the host cut by a core reset, link copy whose last link frame was unacknowledged at a re-sync without state, or copy lost in a reset of the domain of its link, uplink or host port.
     - egress
     - 
   * - ``DROP_POISON``
     - Copy sent aborted or with a bad FCS after an uncorrectable cell error.
     - egress
     - 
   * - ``DROP_FIFO_OVERFLOW``
     - Ingress port FIFO full.
     - ingress
     - 

A frame that meets several reasons is counted once, under the first of: truncated, cut for space at reception, FIFO overflow, framing, runt or oversize, CRC, VLAN, no route, filter, gate, SDU, meter, rogue, duplicate, out of order, no space. Framing, length and CRC follow the port's own order (see Receive), so an XGMII error character inside a frame with a bad FCS counts as ``DROP_FRAMING``. A frame cut by a full FIFO or cut for space is not checked further.

Scheduling and gating
---------------------

Each port has eight queues, one per class. An endpoint link has two egress contexts (express and preemptable) and every other port one. Within a context the highest eligible class goes first (class 7 highest), and express contexts are served before the others. The host port uses strict priority only.

Time
~~~~

The hub keeps two times. PTP time is the clock software steers with increment, rate and steps, and it is used for gate list base and swap times and for timestamps. Local time advances by exactly the same amount every core cycle but never steps. Projections, start windows and shaper credit run on local time, so a step of PTP time never moves a frame that is already dispatched and never stalls a port. Each port keeps a copy of both times, loaded every 16 core cycles and within 0.75 port clock of the core's times. A port compares start windows with its copy of local time and reports starts and misses in local time, and it stamps frames with its copy of PTP time.

Timestamps
~~~~~~~~~~

A port stamps a frame with the PTP time of its message timestamp point, which 802.1AS places at the start of the frame as it crosses the port's interface. The point is a rising clock edge of the port, the one at which the interface transfers the word, column or beat given below. That is the edge at which the receiving side samples it, so on an output it comes one clock after the edge at which the hub launches the word. Transmit and receive use the same point.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Port
     - Timestamp point
   * - Endpoint link
     - The start word of the packet's first link frame on ``link_tx_data`` or ``link_rx_data``. A packet received again after a replay is stamped at the start word of the first link frame that was accepted.
   * - Uplink
     - The column on ``xgmii_txd`` or ``xgmii_rxd`` that holds the first byte after the SFD. This interface transfers all eight lanes on one rising edge, so the column is the one after the start column whether the frame starts in lane 0 or lane 4, and the point is one clock (6.4 ns) after the start character.
   * - Host
     - The first beat of the frame, at the edge where ``tvalid`` and ``tready`` are both high.

A stamp is the port's copy of PTP time at that edge. The copy is within 0.75 port clock of the time base, so a stamp is within 6.4 ns (one port clock) of the PTP time the time base holds at the timestamp point, with no further offset. For example, an uplink that launches a start column at the edge of PTP time 1,000.0 ns has it taken by the PHY at 1,006.4 ns and the next column at 1,012.8 ns, so the transmit stamp reads between 1,007 and 1,019 ns.

Gate control lists
~~~~~~~~~~~~~~~~~~

Each network port has a list of up to 256 entries in each of two banks. An entry holds eight gate states, an operation and an interval. The operating list starts at its base time and repeats every cycle time. Entries run one after the other for their intervals, and the list is cut at the end of the cycle, so an entry may run short and entries past the cycle end are skipped. If the base time is in the past, the list starts at the base time plus the smallest number of whole cycles that is not in the past. Before a list starts every gate is open, and with ``GCL_CTRL.enable`` clear every gate is open.

Each port has one look-ahead walker that reads the operating list 8 µs ahead of PTP time and turns it into open intervals per class. The scheduler checks frames against these intervals, and the present gate state is taken from them too. A base or swap time more than about 1 s ahead is beyond the walker's reach. It is tried again every 0.5 s until it comes within range.

Software writes the admin bank and its length, base and cycle, sets the swap time and writes ``GCL_CTRL.swap``. At the swap time the admin bank becomes the operating bank and starts from its own base time. A swap time less than 10 µs ahead of the present PTP time when ``swap`` is written is refused, ``swap`` clears and ``ERR_GCL_SWAP`` is raised. While a swap is armed, writes to either bank through the window are refused with ``WSTATUS.error``, and writes to ``GCL_ADMIN_LEN``, ``GCL_ADMIN_BASE_*``, ``GCL_ADMIN_CYCLE`` and ``GCL_SWAP_*`` are dropped with ``apb_pslverr``. The look-ahead walker passes the swap time one horizon before it comes and from there on follows the new list, so a frame that would run across the swap time is checked against the old list up to the swap and the new one after it. A swap that lands inside a guard band is handled the same way.

A frame of class c is eligible only if the gate of c is open from its projected start until its projected end plus ``GCL_GUARD``. A gate that stays open for longer than the look-ahead horizon (8 µs) counts as open for any frame that needs at most 7,600 ns with the margin below.

The check asks for room beyond the frame's projected time and ``GCL_GUARD``: 17 ns on an endpoint link and 22 ns on an uplink, so that every window it passes holds a port clock. A link opens a window 4 ns late on its copy of local time (see Dispatch and windows), and the copy moves by up to 12 ns from one port clock to the next when it is reloaded, so a link needs a window of 16 ns and an uplink, which looks ahead 3 ns less to the opening than to the latest start, one of 15 ns. The window is carried in 4 ns units and taken from a view of the gates a few core cycles old, which costs 1 ns more. An uplink frame behind another can also start up to three bytes of deficit idle and half a column after its projection. The check rounds the projected time up to whole nanoseconds, which adds up to 3 ns to long frames, and takes the projected start of a frame behind another 9 ns later, for the age of its view. A frame that waits for its gate is therefore eligible when the gate stays open for its projected time plus ``GCL_GUARD`` plus 19 ns (25 ns on an uplink), and a frame behind another when its gate is open from its projected start until 29 ns after its projected end plus ``GCL_GUARD`` (34 ns on an uplink). A frame on an idle port is projected from 160 ns after its dispatch, and the check needs its gate open from there. For example, a 60-byte express packet on a link projects to 256 ns, and the check rounds it to 257 ns. It is eligible in an opening of 274 ns with no guard band, and it waits for the next opening in one of 273 ns.

Frames that fit no interval
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A head copy that no open interval of its class can ever fit would block its queue for good, so it is dropped instead. Each port keeps, per class, the longest open interval of one whole cycle of the operating list. An interval that runs across the end of the cycle counts whole, and an interval longer than 7,600 ns (the 8 µs horizon less the 400 ns fetch lead) counts as 7,600 ns. A class that is open in every entry therefore has a longest interval of 7,600 ns.

A head copy is dropped when all of the following hold:

* ``GCL_CTRL.enable`` is set, no swap is armed, and the longest interval of the class is known (see below).
* The longest interval is longer than ``GCL_GUARD`` plus the room of the check (17 ns on a link, 22 ns on an uplink), so the class can carry some frame.
* The copy does not fit its gate now.
* Its projected time plus ``GCL_GUARD`` plus that room is longer than the longest interval. The check uses its own rounding of the projected time, which adds up to 3 ns, so a copy within 3 ns of the limit can go either way.

The copy is taken from its queue without being sent. It uses neither endpoint credit nor shaper credit, its buffer reference is released, and it is counted once as ``DROP_LATE`` at its egress port (64p + 32 + 14). It is not a window miss (64p + 17), and the port sees nothing of it. It is dropped ahead of the other classes of its context, whatever the backlog of the context, but not while the port is down, its queue is held after a cut, or a put-back is in progress on its context. Once the conditions hold, it leaves its queue within 256 core cycles. For example, with class 7 of a link open for 273 ns in every cycle, every 60-byte express packet of class 7 is dropped, because the check needs 257 + 17 ns.

The longest interval is known once the walker has read two whole cycles of the operating list since it last started (enable, PTP step) or since it moved to a new list at a swap. One cycle would not do, because an interval that runs across the start of the first cycle is seen in part only. While the figure is not known, and while a swap is armed, a copy that does not fit waits at the head of its queue as before, so a copy that the new list can fit is never dropped on the figure of the old one. For example, after a swap to a list with a 5 µs cycle that starts at the swap time, drops resume 2 µs after the swap time, because the walker reads the list 8 µs ahead.

A class that is closed in every entry of the operating list has no interval, and its copies are never dropped for their length. They stay queued while the list keeps the gate closed, as they would behind any closed gate, and leave once a list that opens the gate is swapped in or gating is disabled. Meanwhile further copies of the class meet the queue's threshold like those of any stalled queue. A class whose longest interval is no longer than ``GCL_GUARD`` plus the room of the check can carry no frame with that guard band, and its copies wait in the same way until the guard band is lowered or a list with longer intervals is swapped in.

These rules cover the special lists as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - List
     - Outcome
   * - Class open in every entry, or a list of one entry with the class open
     - Longest interval 7,600 ns. Only a copy that needs more than that with its guard band and margin is dropped.
   * - List of one entry with the class closed
     - The class never opens, and its copies wait.
   * - Cycle time longer than the 8 µs look-ahead
     - Same rules. The figure is known two cycles after the walker starts.
   * - ``GCL_GUARD`` plus the room of the check shorter than the longest interval
     - A copy whose projected time plus guard band and margin is longer than the interval is dropped.
   * - ``GCL_GUARD`` plus the room of the check as long as the longest interval or longer
     - The class can carry no frame, and its copies wait until the guard band is lowered.
   * - Gating disabled
     - Every gate is open and nothing is dropped for its length.

When PTP time steps, the walker restarts from the new time, and frames not yet dispatched get their windows from the new schedule. Frames already dispatched keep their windows in local time. They cover at most the fetch lead (400 ns), and the gating target is not measured in the 2 µs after a step.

Dispatch and windows
~~~~~~~~~~~~~~~~~~~~

The scheduler keeps for each context the projected local time at which the port will have sent everything dispatched to it. It dispatches to a context while that projection is less than the fetch lead (400 ns) ahead of now, so several short frames can be in flight. A class is eligible when its queue is not empty, its gate fits the head frame as above, its CBS credit is not negative, the endpoint credit covers the head frame (link ports), and, for preemptable classes, no hold is in effect.

Nothing is dispatched to a port while it is not up (``PORT_STATUS`` bit 0 clear). Its copies stay queued, so a port that comes back before its hold-off sends them then. A copy dispatched just before the port went down ends as the port's own rules say.

The projected time of a frame on the wire is:

.. list-table::
   :header-rows: 1

   * - Port
     - Projected time
   * - Endpoint link
     - 6.4 ns per word, summed over the packet's link frames, each taking 1 + ceil((P + 9) / 2) words plus 4 words for the control block slot before it. A packet under 60 bytes counts as 60 bytes.
   * - Uplink
     - 0.8 ns per byte for max(L, 60) + 24 bytes (preamble, FCS and average gap). An R-tag is not counted, because it is only known once the descriptor is read, and the port's start reports correct the projection.
   * - Host
     - 6.4 ns per 8-byte beat.

Because a control block slot is counted before every link frame, back-to-back short frames on a link always leave room for acks and credit returns, and a frame that is checked against its gate already pays for the blocks that may precede it.

A frame whose window opens after its projection (it waits for its gate or its fetch) is projected from that opening, and a frame dispatched behind another from that one's projected end. The port starts the first on its first port clock inside the window, up to one clock after the opening, and the fit check allows for that clock. The link starts every packet no earlier than the start of the packet before it in the same context plus that packet's projected time counted in whole port clocks, unless that packet was abandoned. A window that opens before the packet ahead has had its projected time on the wire therefore never lets a packet start early, even with no control block pending. Frames queued back to back go out back to back, and a start that was late by part of a clock is not passed on along the run. An uplink cannot start the next frame before the wire is free, and it starts it in the first lane (0 or 4) that the gap and the deficit idle count allow. A run of uplink frames so keeps the average gap of 12 bytes that its projections assume. For example, take 60-byte frames on a link whose gate opens at 10,000 ns. The first has its window open at 10,000 ns and is projected from there, so the second's window opens at 10,256 ns (40 words of 6.4 ns later) and the third's at 10,512 ns. If the first starts on the clock at 10,003.1 ns, the second starts 40 clocks later at 10,259.1 ns, back to back with it, and the third at 10,515.1 ns.

A dispatched copy carries a start window. The copy's projected start is the latest of its context's projection, the gate's opening and 160 ns after the dispatch, which is the time the port needs to fetch the first words. On a link the window opens at the projected start. On an uplink it opens at the gate's opening, or at the dispatch when the gate is already open, and the port starts the frame as soon as the gap allows. An uplink frame behind another may start up to three bytes before its projection and seldom on a whole clock, and a window that opened at the projection would hold it to the next clock. For a gated copy it closes at the latest start that still lets the frame end (plus guard band) before the gate closes. An ungated copy has a window with no close, and so does a copy whose gate interval is still open at the end of the look-ahead horizon, such as one of a class that is open in every entry of the list. A hold, a replay or express traffic can delay such a copy but never puts it back. The port starts the frame on the first port clock whose local time is inside the window and reports the start. That clock is the one that carries the start character or start word on the port's pins, so a port compares the window with its copy of local time advanced by its own start latency, rounded down to whole nanoseconds. The copy can run up to 3.7 ns ahead of the core's time, so for the opening a port looks ahead that much less (9 ns on an uplink, whose start column reaches the pins 12.8 ns after the decision, and 15 ns on a link, whose start word takes 19.2 ns). A first start is then never before the opening by the core's time. The latest start keeps the whole look-ahead. Until eight port clocks past the projected end of a packet, an endpoint link uses instead the copy at that packet's start advanced by 6.4 ns for every port clock since, for the windows of the same context, and a gated packet that is waiting at that point keeps that time until it starts. The copy is reloaded from the core every 16 core cycles and can move by a few nanoseconds at a reload, and a packet queued right behind another must not miss the clock on which the one before has had its projected time. The start report carries the local time of the clock at which the port chose the start. The scheduler takes the start and miss reports of each context in dispatch order, against the projected starts of its dispatches. A copy that started late moves the projection of its context later by that much, and a copy that missed its window pulls it back by the part of its projected time still ahead. While the core sees a port's crossing in reset, the scheduler forgets the dispatches of that port's contexts that have not been reported, because their reports never come. A copy that cannot start in its window (a replay or an express frame held the link, or a fault) is handled as follows:

* On an uplink or a link's express context it is discarded unsent and counted as ``DROP_LATE`` by the port.
* On a link's preemptable context it is put back at the head of its queue, keeping its buffer reference, and sent later in a new window (see Put-back under the endpoint link protocol). It is not counted as a drop. It can only happen when a replay or express traffic delays the packet past its window.

A preemptable packet is dispatched only if all of it, at its projected time, fits before its gate closes. If express packets, holds or replays delay it past its gate's close, the link aborts it as described under Preemption, and it is put back at the head of its queue in the same way. Its credit is given back for the cells not sent, and it consumes its credit again when it is dispatched again.

Put-back
~~~~~~~~

Every copy dispatched to a link's preemptable context ends with exactly one report from the link, ``EVT_DONE`` when it was sent or lost with the link (``code`` 1) or ``EVT_PUTBACK`` when it was put back, in dispatch order. A put-back report has ``express`` 0, the copy's class in ``tclass``, ``code`` 0 and the wire words of the aborted attempt in ``value``. A copy that started before it was put back has already reported ``EVT_STARTED``, and a copy put back before it started reports neither ``EVT_STARTED`` nor ``EVT_MISS``.

The scheduler keeps each copy of these contexts, with its queue and buffer reference, until its report arrives. A copy reported done is released then, so its cells stay in use while the link may still need them. The core counts no copy of an endpoint link as sent, neither at its dispatch nor at its report. The link counts every copy of both contexts itself, as sent or as a drop (see Copy counts under the endpoint link protocol), so a copy put back and sent again counts once. A copy with a link frame replaced after an uncorrectable replay RAM word is counted by the link as a replaced copy instead, and a poisoned copy only by the core. When a link puts a copy back, it also discards every later copy already dispatched to that context and reports each as put back. The scheduler stops dispatching to the context at the first ``EVT_PUTBACK`` and waits until every copy it dispatched there has been reported and read out by the egress reader. It then puts the reported copies back at the heads of their queues, in their original order and ahead of everything queued there, and resumes. The first copy dispatched to the context after that carries the resume flag (bit ``META_RESUME_BIT`` of ``seq_or_tag`` in the metadata word), and the link discards the words of that context until it sees the flag. For example, copies A (class 3), B (class 5) and C (class 3) are dispatched in that order and the link puts A back while sending it. Queue 3 then starts with A and C and queue 5 with B, and whichever is dispatched first carries the resume flag. The context's projection starts again from the present time, and the express context and the other ports are not held meanwhile.

The credit of a copy is consumed when it is dispatched. The link gives back the credit of the cells it did not send, and the copy consumes its credit again when it is dispatched again.

A shaped class is charged at every dispatch. An aborted attempt has used the wire, so, as 802.1Qav charges any transmission, it is charged for the time its link frames were on the wire, which is 6.4 ns for each word that the link reports in ``EVT_PUTBACK``. When the scheduler pushes a put-back copy back to the head of its queue, the shaper gets back what the dispatch took less the charge for those words, and nothing if the words would cost more than the dispatch took. The give-back raises the credit, but not above hiCredit. A copy put back before it started, or discarded after a put-back, gets its whole charge back. The dispatch that sends a copy whole is charged as usual, so the copy costs its shaper its projected time once plus the wire time of every attempt that was aborted. For example, a 1,500-byte copy (810 words projected) that is aborted in its third link frame after 704 bytes, as in the example under Put-back of the endpoint link protocol, reports 370 words. Its push gives back 810 minus 370, which is 440 words, and the copy sent whole in the next window costs its shaper 1,180 words (7,552 ns) in all.

On a link's metadata word ``seq_or_tag`` holds the resume flag and, in bits 7 to 0, the transmit timestamp tag, and never an R-tag sequence number. The scheduler keeps at most 16 copies per preemptable context and dispatches no more to it while it holds 16. When a link's port crossing is reset, the copies that were read out to it and not yet reported are released without a report, because the reset ends them unsent, and so is every copy that the egress reader drops while the port is down. The core counts them as ``DROP_PORT_DOWN`` (see Copy counts under the endpoint link protocol).

A put-back that the scheduler has seen start (its first ``EVT_PUTBACK`` arrived before the core saw the crossing in reset) is not ended by a reset of the crossing. The copy put back and every copy dispatched to the context after it are pushed back as if the link had reported them put back, with no wire words, once the crossing is out of reset and the egress reader has read every one of them out. Until then the reader drops their words rather than hand them to the link that comes back up, which knows nothing of the put-back. These copies are then sent in later windows, or flushed with the port's queues after its hold-off and counted as ``DROP_PORT_DOWN``. For example, if the link puts A back, B and C follow it, and the link's domain is reset before C is reported, A, B and C all return to the heads of their queues. A put-back whose first ``EVT_PUTBACK`` was still in the crossing at the reset is lost with it. The scheduler then releases its copies like any other copies lost in the reset, and the core counts them as ``DROP_PORT_DOWN``. A loss of ``link_pcs_up`` or a re-sync leaves the crossing up, so the link reports every copy itself and the put-back ends as usual.

Preemption hold and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set-and-hold entry asserts hold at its start time, and a set-and-release entry releases it. Hold has no effect on uplinks and the host port. While hold is in effect a link cuts a preemptable packet in progress at its next 64-byte boundary and starts no preemptable link frame other than an abort link frame, so express traffic finds the link free. This includes replays.

Hold and release reach a link ahead of time, each with the local time at which it applies (its tag), and the link applies each at its tag and not when it arrives. It compares the tag with its local time plus the 19 ns by which a start word trails the decision to send it, so the wire changes at the tag within one link clock. From the tag on no preemptable start word leaves, and the preemptable link frame in progress, which cannot be a replayed one, ends at most 64 payload bytes and its CRC and terminator later (35 words, 224 ns). Before the tag the preemptable stream runs as usual. To find the link free when an express window opens, a set-and-hold entry must therefore start at least 224 ns before the window plus the guard band the window's first frame needs. After the release tag preemptable link frames may start again. For example, with a hold tagged at 10,000 ns and a preemptable link frame that has sent 40 bytes by then, the frame ends with ``K_END_MORE`` after its 64th byte and its terminator leaves by 10,224 ns at the latest.

A replayed link frame is never cut, because it must go out as it was stored. A replayed link frame that is preemptable and carries payload therefore starts only while no hold is in effect and only if its terminator leaves before the tag of the next hold. Otherwise it waits until that hold's release. The link knows the length of the frame before it starts it, because the header fields and the payload length of every stored link frame are kept in flops beside the replay RAM (see Replay). It allows for fetching the stored words, so a frame that would end less than 64 ns before the tag may wait too. The check counts the holds that reached the link at least two link clocks before the decision to send the frame's start word. A replayed express link frame or empty abort link frame goes ahead at any time. Control blocks still go while a replay waits, and the replay timer keeps running.

A replay keeps sequence order, so while it waits, the express link frames behind it and every new link frame wait too. An express copy whose start window opens during the wait cannot start, and when its window closes it is dropped unsent like any express copy that misses its window. It is reported to the core as ``EVT_MISS`` and counted as ``DROP_LATE`` and as a window miss (port counter 17). A preemptable copy that misses its window is put back as usual. A nak or a replay timeout shortly before a hold can therefore cost the express frames of that hold. For example, take a hold tagged at 10,000 ns and released at 12,500 ns, and a nak that arrives at 9,850 ns while the next stored link frame carries 256 bytes (134 words, 857.6 ns). That frame cannot end by 10,000 ns, so it starts after 12,500 ns, and an express copy whose window runs from 10,200 ns to 10,712 ns is dropped as ``DROP_LATE``. Had the nak come at 9,000 ns, the replayed frame would have gone out at once and ended before the tag.

The link keeps up to eight changes that are not yet due. A change that repeats the state before it is dropped. When a ninth arrives, the link drops the last release and the hold after it, so it only holds longer. A tag that is already due on arrival applies at once.

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

Each network port has two shapers, each on one class. The shaper follows 802.1Qav on the projected timeline. Credit, in bits, grows at the idle slope while the class has a frame waiting or credit below zero, and a frame is charged at dispatch by its projected time multiplied by the send slope (idle slope minus port rate). Credit is limited to hiCredit and loCredit, and it is set to zero when the queue empties with credit above zero. A class is eligible only when its credit is zero or more. The gate of a shaped class freezes its credit while closed. An aborted attempt of a put-back copy is charged for its time on the wire and the rest of its charge is given back (see Put-back under Scheduling and gating). In what follows, the wire bits of a shaped class count every frame sent whole at its projected time and every aborted attempt at its reported words, both at the port rate. Over any time in which a shaped class is backlogged and its port has spare time, its wire bits are at least the idle slope times the part of that time in which its gate is open and no hold is in effect, less hiCredit minus loCredit, and less one frame of the class. Over any time, its wire bits are at most the idle slope times the part of that time in which its gate is open, plus hiCredit minus loCredit, plus one frame of the class.

Buffer and memory errors
------------------------

The buffer holds 8,192 cells and 8,192 copy descriptors. A frame is stored once as a chain of cells, and each copy of it holds a reference. The frame's cells return to the free list after its last copy has been read and sent, or dropped. When traffic has stopped for 2 µs every cell and every descriptor is free again, and ``FREE_CELLS`` and ``FREE_DESC`` both read 8,192.

Every RAM of the buffer and the queues carries SECDED, and the tables carry parity at least. A corrected error is counted (statistics 0x2C0 onward) and has no other effect. An uncorrectable error is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - RAM
     - Outcome of an uncorrectable error
     - Error
   * - Cell data
     - The copy being read is poisoned. An endpoint link ends the link frame in progress with ``K_ABORT`` and a good CRC and gives back the cells not sent, an uplink sends the frame with an inverted FCS, and the host port sets the bad-frame flag. The rest of the chain is still walked and every cell is freed. Every other copy of the same frame meets the same error and ends the same way.
     - ``ERR_CELL_ECC``, index = cell
   * - Cell link
     - The free walk takes the next pointer stored with the cell's data instead.
     - ``ERR_LINK_ECC``
   * - Copy descriptor
     - The copy is sent without R-tag or timestamp request and released through the head cell kept in the queue link entry. A copy to the host also loses the sideband kept in the descriptor, so its ``in_port`` and ``ts`` read 0, and its ``tclass`` is the class of its queue.
     - ``ERR_DESC_ECC``, index = descriptor
   * - Queue link
     - Each next-descriptor index is stored twice, in the queue link RAM and in a second RAM with its own SECDED code. Both copies hold the whole entry. When the first copy fails, the second is used, so the rest of the queue is kept. When both fail, the queue is cut at its head, and the queue sweep releases the copies behind the cut (see below). Both cases are counted (statistics 0x2C0 + 10 and + 11).
     - ``ERR_QLINK_ECC``, index = descriptor
   * - Frame state
     - The frame is quarantined and never freed, so a wrong reference count can never free cells still in use.
     - ``ERR_FRAME_ECC``
   * - Cell owner
     - The audit skips the cell in this sweep and reads it again in the next.
     - ``ERR_OWNER_ECC``, index = cell
   * - Replay RAM
     - See Replay.
     - ``ERR_REPLAY_ECC``
   * - FDB and VLAN (parity)
     - An FDB way that fails parity is a miss in lookups, reads back with ``WSTATUS.ecc`` and is cleared by the next aging or flush sweep of its set. A VLAN entry that fails parity counts every port as a member.
     - counted

The leak audit reads the cell owner RAM in spare cycles and finishes a sweep in at most 0.2 ms. A cell that is marked allocated while its frame is not live, building or freeing with the same generation is a candidate. A candidate seen again with the same owner in the next sweep is freed, counted and reported as ``ERR_LEAK``. Cells held by an ingress context as spares are owned by that context and never taken by the audit. A context that stays idle for 1 µs returns its spare.

Every descriptor also has a tag in the queue manager, written when its copy is enqueued or put back at the head of its queue, and cleared when the copy is dequeued, flushed or released by the sweep. The tag holds the queue, the queue's epoch at that write, the head cell and the frame length, under its own SECDED code. A put-back copy is therefore released by the sweep like any other copy when a later cut of its queue leaves it behind. A put-back is not taken until the init sweep after core reset has written every tag. Each queue has a 3-bit epoch that a cut advances, so the copies behind a cut keep tags with an old epoch. A copy enqueued in the same cycle as the cut of its queue takes the new epoch and stays in the queue.

A cut starts the queue sweep, which reads the 8,192 tags in turn, one every three core cycles, and ends 8,192 tags after the last cut (77 µs at 320 MHz). A copy whose tag is set with an old epoch of its queue is released like a port-down flush, and its frame is freed once its last copy is gone. These releases are not counted as drops. A tag that fails its check is skipped and raises ``ERR_QLINK_ECC`` with the descriptor as index, and a corrected tag is counted with the queue link corrections (0x2C0 + 4). A copy whose tag fails its check and that was left behind a cut is not released. Its frame still counts it, so the leak audit never takes its cells either, and its cells and descriptor stay allocated until the next core reset. After a cut, every cell and descriptor is free again once traffic has stopped and the sweep has ended.

A queue can be cut at most seven times during one sweep, because an eighth cut would bring back the epoch of the copies behind the first one. After its seventh cut the queue is held, as if busy, until the sweep has ended. Its copies stay queued and are neither dispatched nor flushed meanwhile, but it still takes enqueues and put-backs. For example, a queue cut seven times within a few microseconds is held for up to 77 µs, and its eighth cut starts a new sweep.

Performance targets
-------------------

The targets below are measured by the testbench at the ports, with the definitions given here.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Target
     - Measured as
     - Limit
   * - Express latency, idle link
     - From the clock edge at which the last byte of an express frame is presented at its ingress port (XGMII column with the terminate, link word with the terminator, ``tlast`` beat accepted) to the clock edge at which the start word of its first link frame appears on ``link_tx_data`` of an endpoint link that has nothing else to send. Measured with background load on the other ports, for a single copy and for the eighth copy of a frame sent to all eight links, with credit in hand and the gate open.
     - 160 core cycles (500 ns)
   * - Express latency behind a preemptable frame
     - As above, with a preemptable packet being sent on the egress link when the express frame arrives.
     - 160 core cycles plus 128 link byte times (909.6 ns)
   * - Gate closed
     - For every first transmission of a gated class, from its start word or start character to its last terminator or last byte. Control blocks, replays and abort link frames are exempt.
     - Never while the class's gate is closed (PTP time of the port)
   * - Gate accuracy
     - For a frame waiting when its gate opens, with the port otherwise idle, the port time of the clock that carries its start minus the scheduled start (the gate opening, or the end of the previous frame if later).
     - 0 to 2 port clocks (12.8 ns)
   * - Saturation
     - All ten network ports loaded with random 64 to 1,522-byte frames, 30% sent to two or more ports, over at least 10,000 frames per port. Lossless classes are hold classes.
     - No hold-class frame lost, each port at least 99% of what its gates and shapers allow
   * - Recovery
     - Link bit error rate 1e-5, 5% of credit returns dropped, one ring direction cut mid-run.
     - Every stream delivers each frame exactly once and in order, every cell free at the end

"What its gates and shapers allow" is the sum of the projected times of the frames offered, as defined under Scheduling and gating, limited by open gate time and the shaper's idle slope. An endpoint link therefore counts its control block slots as used. The gate accuracy target is not measured for frames whose window opens during a replay, within 2 µs of a PTP step, or within one maximum frame of a swap.

Requests that meet
------------------

Where two requests can meet on one address or resource, the outcome is fixed as below. Where the table says the order is free, the testbench must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Error event and W1C of the same ``ERR_STATUS`` bit in one cycle
     - The bit stays set.
   * - New error and the write that clears ``ERR_FIRST.valid``
     - The new error is captured.
   * - Two errors in one cycle with the capture empty
     - The one from the lower source is captured. Which source is lower is free.
   * - ``TIME_NS`` read and a step or rate change in the same cycle
     - The read latches the time either before or after the change, never a mix. The order is free.
   * - ``STAT_LO`` read and an increment of the same counter
     - The read returns the count before or after the increment (order free), and ``STAT_HI`` always matches it.
   * - ``TXTS_INFO`` read and a new stamp with the FIFO full
     - The pop is done first, so the stamp is kept.
   * - Window command while the window is busy
     - The command is dropped and ``WSTATUS.error`` is set.
   * - Window write and a hardware update of the same entry (learning, aging, meter, stream state)
     - Applied in the order they reach the table. A window write replaces the whole entry. The order is free when both arrive in one cycle.
   * - Learning and a static entry of the same key
     - A static entry is never changed by learning. A window insert replaces a learned entry of the same key.
   * - Gate list or admin register write and an armed swap
     - The write is refused, with ``WSTATUS.error`` for the window and ``apb_pslverr`` for the registers.
   * - Port configuration change during a frame
     - Each frame is handled under one setting, old or new, and all its copies alike. ``pcp_to_class``, ``pvid`` and ``enable`` apply to the frames that the core classifies after the change reaches it, which can include a frame whose last byte arrived just before the write. ``express_classes`` of an egress link applies to the copies dispatched after the change reaches the scheduler.
   * - ``MAX_FRAME``, ``REPLAY_CFG`` or ``RTAG_CFG`` written under traffic
     - Every link and uplink takes the old or the new value whole, within 1 µs of the write.
   * - A grant and cell or descriptor takes in the same cycle or the two after it
     - The takes are decided on counts that do not yet show the grant. The grant leaves at least 128 cells and 1,536 descriptors unpromised, so every take stands and the promise holds.
   * - Several contexts that need a cell while the pool is near its margin
     - One cell leaves the free list per cycle, and each take is checked against the counts after the takes before it. Which context wins is free. A frame without credit that loses is cut only if the pool is at its margin when it needs the cell.
   * - Enqueue and dequeue of the same queue in one cycle
     - The dequeue goes first and the enqueue waits one cycle.
   * - Enqueue and put-back in one cycle
     - A copy of an uplink frame goes first and the put-back waits. Any other copy waits for the put-back.
   * - Flush of a down port and a dequeue of the same queue
     - The dequeue goes first.
   * - Frames from two ingress contexts committed close together
     - Their order is free. Each context's own frames keep their order, and recovery sees frames in commit order.
   * - Two frames of one stream committed in consecutive cycles
     - The second sees the first's update of the stream and meter state.
   * - Credit dispatch, give-back, return and sync of one class in one cycle
     - A link passes one credit event per cycle, so a return and a sync never meet. Whatever event arrives is applied in the same cycle as a dispatch, and C takes the dispatch and a give-back in one write.
   * - Scheduler credit check and dispatches of the same class still in flight
     - The check subtracts the cells of every dispatch of that class not yet written into C.
   * - Ack and replay timer expiry in one link clock
     - The ack wins and the timer restarts.
   * - Nak and replay timer expiry in one link clock
     - One replay starts, from the nak's value.
   * - Ack or nak during a replay
     - See Replay. The replay pointer never points at a freed frame.
   * - New frame write and replay read of the replay RAM
     - Never at once. No new frame is written until the replay has caught up.
   * - Cell write and cell read of the same cell
     - Never at once. A copy is queued only after the last cell of its frame has been written.
   * - Free walk and leak audit on the same cell
     - The audit sees the cell either allocated or free. A cell is only taken after two sweeps see it dead with the same owner.
   * - Port reset and a copy being sent to it
     - The copy is dropped as port-down and released.
   * - Control block and a pending start window
     - The block is not started if it would still run when the window opens.
   * - Express packet and a preemptable link frame in progress
     - The preemptable link frame is cut at its next 64-byte boundary.

Registers
---------

Software sees the hub as 64 KiB of 32-bit registers on the APB4 slave. Addresses are byte addresses, and every register is word aligned. A write changes only the bytes whose ``apb_pstrb`` bit is set, in the window data registers as everywhere else, and ``apb_pprot`` is ignored. An access to an address not listed here completes with ``apb_pslverr`` asserted, reads as zero and changes nothing. Most accesses cross to the core clock and back, so ``apb_pready`` stays low for a few cycles of both clocks. An access that gets no answer from its unit within 1,023 core cycles completes with ``apb_pslverr``. While the core is in reset or running its init sweep, reads return zero and writes are dropped, both with ``apb_pslverr``, except for ``STATUS``, which always answers.

Access types are RO (read only), RW, W1C (write 1 to clear), W1S (write 1 to set or start), WO (reads as zero) and RC (reading has a side effect, given in the table). Reset values are those after a core reset. Fields not listed read as zero and must be written as zero.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x50544C01
     - [31:8] 0x50544C ("PTL"), [7:0] version 1.
   * - 0x0004
     - ``STATUS``
     - RO
     - 0x00000000
     - [0] ``init_done``, set when the init sweep after core reset has finished. [1] ``audit_busy``, set while a leak audit sweep or a queue sweep runs. A leak audit sweep that has started runs to its last cell after ``AUDIT_CFG.enable`` is cleared, so the bit clears at most 0.2 ms after the enable is cleared.
   * - 0x0008
     - ``FREE_CELLS``
     - RO
     - 0x00000000
     - [13:0] cells not held by a frame or by a context spare. It reads 8,192 whenever no traffic has passed for 2 µs, after the init sweep too. Right after ``init_done`` it reads 8,173, because each of the 19 ingress contexts takes its spare cell at once and returns it after 1 µs idle.
   * - 0x000C
     - ``FREE_DESC``
     - RO
     - 0x00000000
     - [13:0] descriptors on the free list. It reads 8,192 after the init sweep and whenever every queue is empty.
   * - 0x0010
     - ``PORT_UP``
     - RO
     - 0x00000000
     - [10:0] one bit per port, set while the port is out of reset, initialized and (for a link) up.
   * - 0x0020
     - ``RTAG_CFG``
     - RW
     - 0x0000F1C1
     - [15:0] ``rtag_ethertype``, EtherType of the R-tag on the uplinks.
   * - 0x0024
     - ``MAX_FRAME``
     - RW
     - 0x000005F2
     - [11:0] ``max_frame``, longest frame in bytes with FCS and without R-tag (default 1,522). Values above 1,924 act as 1,924.
   * - 0x0028
     - ``SYNC_PERIOD``
     - RW
     - 0x00002710
     - [29:0] ``sync_period_ns``, credit-sync period of the endpoint links in ns (default 10,000).
   * - 0x002C
     - ``REPLAY_CFG``
     - RW
     - 0x00081770
     - [15:0] ``replay_timeout_ns`` (default 6,000). [19:16] ``replay_limit`` (default 8).
   * - 0x0030
     - ``AUDIT_CFG``
     - RW
     - 0x00000001
     - [0] enable the background leak audit.
   * - 0x0034
     - ``AGE_CFG``
     - RW
     - 0x00003A98
     - [15:0] aging period in units of 10 ms (default 150 s). A learned entry not hit for two periods is removed. 0 stops aging.
   * - 0x0038
     - ``SCRATCH``
     - RW
     - 0x00000000
     - [31:0] no function.

Interrupts and first error
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every error event sets the sticky bit of its kind in ``ERR_STATUS``. ``irq`` is high while any bit of ``ERR_STATUS`` that is also set in ``ERR_ENABLE`` is set. It is a level output in the APB clock domain. The first error after the capture was cleared fills ``ERR_FIRST`` and ``ERR_FIRST_INDEX``, which then hold until software writes 1 to ``ERR_FIRST.valid``. Clearing ``valid`` leaves the port, kind and ``ERR_FIRST_INDEX`` of the last capture in place until the next capture. Bit k of ``ERR_STATUS`` belongs to the error kind with code k in ``err_kind_e``.

A port raises ``ERR_PORT_DOWN`` each time bit 0 (up) of its ``PORT_STATUS`` falls, whatever the cause: loss of the PCS or PHY, a port reset, a re-sync of an endpoint link or a fault on an uplink. The error carries the port, and ``ERR_FIRST_INDEX`` reads 0 for it. Ports that go down together raise one error each, lowest port first, and a port that goes down again before its error is raised raises it once. A core reset raises nothing.

The credit manager raises ``ERR_CONFIG`` when the credit commitments pass their limits (see Flow control and admission). The error carries port 0. ``ERR_FIRST_INDEX`` reads bit 0 set when the cell commitments are past 8,064 cells, bit 1 set when the descriptor commitments are past 6,656 descriptors and bit 2 set when a hold class has fan-out 0.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0040
     - ``ERR_STATUS``
     - W1C
     - 0x00000000
     - [1] replay limit, [2] replay RAM uncorrectable, [3] credit over-return, [4] credit underflow, [5] cell ECC, [6] descriptor ECC, [7] cell link ECC, [8] frame state ECC, [9] leak, [10] ingress FIFO overflow, [11] port down, [12] gate list swap refused, [13] queue link ECC, [14] cell owner ECC, [15] credit configuration (see Flow control and admission).
   * - 0x0044
     - ``ERR_ENABLE``
     - RW
     - 0x00000000
     - [15:1] interrupt enable per bit of ``ERR_STATUS``.
   * - 0x0048
     - ``ERR_FIRST``
     - RO, W1C
     - 0x00000000
     - [31] ``valid`` (W1C, clearing it re-arms the capture). [11:8] port. [4:0] kind.
   * - 0x004C
     - ``ERR_FIRST_INDEX``
     - RO
     - 0x00000000
     - [15:0] index of the first error: cell, descriptor, queue, sequence number or stream, depending on the kind.
   * - 0x0050
     - ``ERR_SET``
     - WO
     - 
     - [15:1] writing 1 sets the bit in ``ERR_STATUS`` as an error of that kind would, without first-error capture.

If an error event and a W1C write to the same bit meet in one cycle, the bit stays set.

Time base
~~~~~~~~~

The PTP clock adds ``INCR_NS``.``INCR_FRAC`` plus the signed ``RATE_ADJ`` to its time every core cycle, carrying the fraction into nanoseconds and the nanoseconds into seconds at 10^9. Local time has the same format and advances by exactly the same amount, but steps are never applied to it. A read of ``TIME_NS`` latches the PTP time and the local time of that cycle, and the other time registers return the latched values, so software reads ``TIME_NS`` first.

A step is loaded into the ``STEP_*`` registers and started by writing ``STEP_CTRL.go``. In offset mode the signed step is added to the PTP time, in absolute mode the PTP time is set to the step value with fraction zero. ``go`` reads 1 until the step has been applied, which takes at most 8 core cycles. Writes to the ``STEP_*`` registers while ``go`` is set are dropped.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0080
     - ``TIME_NS``
     - RC
     - 0x00000000
     - [29:0] nanoseconds of PTP time. Reading latches the rest of both times.
   * - 0x0084
     - ``TIME_SEC_LO``
     - RO
     - 0x00000000
     - [31:0] latched seconds, low word.
   * - 0x0088
     - ``TIME_SEC_HI``
     - RO
     - 0x00000000
     - [15:0] latched seconds, high bits.
   * - 0x008C
     - ``TIME_FRAC``
     - RO
     - 0x00000000
     - [31:0] latched fraction of a nanosecond.
   * - 0x0090
     - ``INCR_NS``
     - RW
     - 0x00000003
     - [3:0] whole nanoseconds added per core cycle.
   * - 0x0094
     - ``INCR_FRAC``
     - RW
     - 0x20000000
     - [31:0] fraction added per core cycle, in units of 2^-32 ns (3.125 ns in all by default).
   * - 0x0098
     - ``RATE_ADJ``
     - RW
     - 0x00000000
     - [31:0] signed correction added to the increment every cycle, in units of 2^-32 ns.
   * - 0x00A0
     - ``STEP_NS``
     - RW
     - 0x00000000
     - [29:0] nanoseconds of the step. [31] negative (offset mode only).
   * - 0x00A4
     - ``STEP_SEC_LO``
     - RW
     - 0x00000000
     - [31:0] seconds of the step, low word.
   * - 0x00A8
     - ``STEP_SEC_HI``
     - RW
     - 0x00000000
     - [15:0] seconds of the step, high bits.
   * - 0x00AC
     - ``STEP_CTRL``
     - W1S
     - 0x00000000
     - [0] ``go``, reads 1 while the step is pending. [1] ``absolute``, 1 sets the time, 0 adds the offset.
   * - 0x00B0
     - ``LOCAL_NS``
     - RO
     - 0x00000000
     - [29:0] latched nanoseconds of local time.
   * - 0x00B4
     - ``LOCAL_SEC_LO``
     - RO
     - 0x00000000
     - [31:0] latched seconds of local time, low word.

Transmit timestamps
~~~~~~~~~~~~~~~~~~~

A frame sent with a timestamp request is stamped at its timestamp point (see Timestamps). The stamp goes into a 16-entry FIFO with the port number and the request's tag. A stamp that finds the FIFO full is dropped and sets ``TXTS_STATUS.overflow``.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00C0
     - ``TXTS_STATUS``
     - RO, W1C
     - 0x00000000
     - [4:0] entries in the FIFO. [16] ``overflow`` (W1C).
   * - 0x00C4
     - ``TXTS_INFO``
     - RC
     - 0x00000000
     - [31] valid. [11:8] port. [7:0] tag. Reading pops the head entry into ``TXTS_NS`` and ``TXTS_SEC``. With the FIFO empty it reads 0 and pops nothing.
   * - 0x00C8
     - ``TXTS_NS``
     - RO
     - 0x00000000
     - [29:0] nanoseconds of the popped entry.
   * - 0x00CC
     - ``TXTS_SEC``
     - RO
     - 0x00000000
     - [31:0] seconds of the popped entry, low word.

Port registers
~~~~~~~~~~~~~~

Each port p (0 to 10) has a block at 0x0400 + 0x40 × p. The first four registers hold ``port_cfg_t``. A change reaches the port within 64 core cycles and 64 port clocks. It is applied at a frame boundary, so no frame is handled under a mix of old and new settings.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``PORT_CTRL``
     - RW
     - 0x00010001
     - [0] ``enable``. A disabled port drops what it receives (counted as filter drops at the port) and is taken out of every destination set. [27:16] ``pvid``, VID of untagged frames (default 1).
   * - +0x04
     - ``PORT_PCP_MAP``
     - RW
     - 0x00FAC688
     - [23:0] ``pcp_to_class``, class of PCP n in bits 3n+2 to 3n (default class equals PCP). Untagged frames use PCP 0.
   * - +0x08
     - ``PORT_CLASS_MODE``
     - RW
     - 0x00000000
     - [7:0] ``express_classes``, classes this port sends as express (endpoint links only), and classes given express priority in the core on their way from this port or to it (see Classification and lookup). [15:8] ``hold_classes``, classes that are held back instead of dropped (see Flow control).
   * - +0x0C
     - ``PORT_HOLDOFF``
     - RW
     - 0x00000064
     - [15:0] ``down_holdoff_us``, time a port may be down before its queues are flushed (default 100 µs).
   * - +0x10
     - ``PORT_STATUS``
     - RO
     - 0x00000000
     - [0] up. [2:1] link state, 0 down, 1 initializing, 2 up on a link. An uplink reads 2 while up and 0 otherwise, and the host port reads 0. [3] local fault received, [4] remote fault received (uplinks). [5] preemption hold in effect. [6] queues flushed since the port went down.
   * - +0x14
     - ``PORT_FANOUT``
     - RW
     - 0x22222222
     - [4c+3:4c] descriptors promised per credit cell of class c (default 2). Used on endpoint ports only.

Gate control registers
~~~~~~~~~~~~~~~~~~~~~~

Each network port p (0 to 9) has a block at 0x0800 + 0x40 × p. Times are PTP times. The list entries themselves are written through the gate control list window.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``GCL_CTRL``
     - RW
     - 0x00000000
     - [0] ``enable``. With it clear every gate is open. [1] ``swap`` (W1S), arms the swap at ``GCL_SWAP_*`` and reads 1 until the swap has been applied. [4] ``oper_bank`` (RO), bank in use.
   * - +0x04
     - ``GCL_ADMIN_LEN``
     - RW
     - 0x00000001
     - [8:0] entries of the admin list, 1 to 256.
   * - +0x08
     - ``GCL_ADMIN_BASE_NS``
     - RW
     - 0x00000000
     - [29:0] base time of the admin list, nanoseconds.
   * - +0x0C
     - ``GCL_ADMIN_BASE_SEC``
     - RW
     - 0x00000000
     - [31:0] base time of the admin list, seconds (low word).
   * - +0x10
     - ``GCL_ADMIN_CYCLE``
     - RW
     - 0x000F4240
     - [29:0] cycle time in ns (default 1 ms).
   * - +0x14
     - ``GCL_SWAP_NS``
     - RW
     - 0x00000000
     - [29:0] swap time, nanoseconds.
   * - +0x18
     - ``GCL_SWAP_SEC``
     - RW
     - 0x00000000
     - [31:0] swap time, seconds (low word).
   * - +0x1C
     - ``GCL_GUARD``
     - RW
     - 0x00000000
     - [15:0] guard band in ns. A frame must end this long before its gate closes.
   * - +0x20
     - ``GCL_OPER_LEN``
     - RO
     - 0x00000001
     - [8:0] entries of the operating list.
   * - +0x24
     - ``GCL_OPER_CYCLE``
     - RO
     - 0x000F4240
     - [29:0] cycle time of the operating list.

Table windows
~~~~~~~~~~~~~

Large tables are reached through windows of 0x40 bytes. Software writes the data registers, then ``CMD`` with an operation and an index, and polls ``WSTATUS.busy``. A read fills the data registers when ``busy`` clears. A write to ``CMD`` while ``busy`` is set is dropped and sets ``WSTATUS.error``. Data registers keep their values between operations. Hardware updates of the same entry (learning, aging, meter buckets, stream state) and window writes are applied in the order they reach the table, and a window write always replaces the whole entry.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``CMD``
     - WO
     - 
     - [15:0] index. [19:16] operation: 0 read, 1 write, 2 insert by key, 3 delete by key, 4 flush. Operations 2 to 4 exist only where the window says so.
   * - +0x04
     - ``WSTATUS``
     - RO
     - 0x00000000
     - [0] ``busy``. [1] ``error`` (bad index, busy, or key not found or table full), cleared by the next accepted command. [2] ``ecc``, the entry read had an uncorrectable error. [17:16] way chosen or found by the last insert or delete.
   * - +0x10 to +0x2C
     - ``DATA0`` to ``DATA7``
     - RW
     - 0x00000000
     - Entry fields, as given for each window.

.. list-table::
   :header-rows: 1

   * - Base
     - Window
     - Index
     - Entry
   * - 0x1000
     - FDB
     - {set[9:0], way[1:0]}
     - DATA0 MAC[31:0]. DATA1 [15:0] MAC[47:32], [27:16] VID. DATA2 [10:0] port mask, [25:16] stream, [26] stream valid, [28] valid, [29] static, [30] multicast, kept for software. It changes nothing in forwarding, where a hit sends to the entry's port mask either way. DATA3 [7:0] age (RO). Insert and delete take the key from DATA0 and DATA1. Flush removes every learned entry.
   * - 0x1040
     - VLAN
     - VID
     - DATA0 [10:0] member ports. The init sweep sets every VID to all ports.
   * - 0x1080
     - Stream (FRER)
     - stream
     - DATA0 [0] generation, [1] recovery, [2] in-order mode (set by the init sweep), [3] latent error detection, [9:4] history length 1 to 32, [31:16] reset timeout in µs. DATA1 [15:0] generation sequence (RW), [31:16] recovery sequence (RO). DATA2 [31:0] history bits (RO). DATA3 [15:0] latent error threshold, [31:16] latent test period in ms. A write clears the recovery state.
   * - 0x10C0
     - Stream filter (PSFP)
     - stream
     - DATA0 [0] filter enable, [1] block (drop every frame of the stream), [2] gate open, [3] meter enable, [4] drop yellow, [15:8] meter, [26:16] maximum SDU in bytes (0 disables the check).
   * - 0x1100
     - Meter
     - meter
     - DATA0 [23:0] CIR, DATA1 [23:0] CBS in bytes, DATA2 [23:0] EIR, DATA3 [23:0] EBS in bytes. Rates are in units of 1/16 byte per µs. DATA4 [23:0] committed bucket (RO), DATA5 [23:0] excess bucket (RO). A write fills both buckets.
   * - 0x1140
     - Gate control list
     - {port[3:0], bank, entry[7:0]}
     - DATA0 [7:0] gate states, one bit per class, 1 open. [9:8] operation, 0 set, 1 set-and-hold, 2 set-and-release. DATA1 [31:0] interval in ns. A write to the operating bank is refused with ``error``.
   * - 0x1180
     - Credit-based shaper
     - {port[3:0], shaper}
     - DATA0 [0] enable, [3:1] class. DATA1 [31:0] idle slope in kb/s. DATA2 [31:0] hiCredit in bits, signed. DATA3 [31:0] loCredit in bits, signed. The send slope is the idle slope minus the port rate.
   * - 0x11C0
     - Credit
     - {link[2:0], class[2:0]}
     - DATA0 [15:0] receive space of the endpoint (clamp limit) in cells, RW. DATA1 [15:0] G, [31:16] C toward the endpoint, RO. DATA2 [15:0] hub grant count, RO. DATA3 [13:0] credit window the hub grants to a drop class, RW (default 32). It must be at least the cells of the longest packet of the class (24 cells at the default ``max_frame``), because a smaller window stalls the class for good once such a packet waits. DATA0 resets to 32. Commands complete at once, and ``WSTATUS.busy`` never reads 1.
   * - 0x1200
     - Thresholds
     - {port[3:0], class[2:0]}
     - DATA0 [13:0] ingress reservation in cells, [19:16] ingress alpha exponent. DATA1 [13:0] egress reservation, [19:16] egress alpha exponent. Alpha is 2 to the power (exponent minus 8). Ports 0 to 10 are valid, so the index runs to 87. DATA0 resets to 0x00080080 and DATA1 to 0x00080040 in every entry. Commands complete at once, and ``WSTATUS.busy`` never reads 1.

The FDB set of a key is ``binascii.crc_hqx(mac + vid, 0xFFFF) & 0x3FF``, with the six MAC bytes in wire order followed by the VID as two bytes, high byte first. Insert writes the key into the way that already holds it, or else the lowest free way, and sets ``error`` if all four are taken by other keys.

Statistics
~~~~~~~~~~

Counters are 64 bits wide, count from zero after a core reset, wrap at 2^64 and are never cleared by a read. No count is lost, whatever the traffic. A drop is included in every ``STAT_LO`` read that starts after it, and a count made by a port reaches its counter a few cycles after the hub takes it from the port's crossing. Reading ``STAT_LO`` returns the low word of the selected counter and latches its high word in the same RAM read, so ``STAT_HI`` read next gives the matching high word even if the counter has since carried. ``STAT_LO`` holds ``apb_pready`` low until the read is done.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x1400
     - ``STAT_SEL``
     - RW
     - 0x00000000
     - [15:0] counter index. [31] auto-increment, adds one to the index after each ``STAT_HI`` read.
   * - 0x1404
     - ``STAT_LO``
     - RC
     - 0x00000000
     - [31:0] low word of the selected counter. Reading latches the high word.
   * - 0x1408
     - ``STAT_HI``
     - RO
     - 0x00000000
     - [31:0] high word latched by the last ``STAT_LO`` read.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
   * - 64p + 0, + 1
     - Frames and bytes received on port p. Every frame that reaches the core is counted, whether it is dropped or forwarded, with the bytes of it that were stored (without FCS).
   * - 64p + 2, + 3
     - Frames and bytes sent on port p, counted by the port itself. Endpoint links count a copy when its last link frame is acknowledged (see Copy counts), uplinks when its last byte leaves and the host port at its ``tlast`` beat. A poisoned, late, lost or replaced copy is not counted here.
   * - 64p + 4
     - Link frames or frames received with a bad CRC or FCS.
   * - 64p + 5
     - Link framing errors. A bad symbol, a missing terminator or more than 256 payload bytes counts here whatever the CRC. Otherwise a bad CRC counts as a CRC error (64p + 4), and a bad version counts here only with a good CRC.
   * - 64p + 6
     - Link frames discarded as out of sequence or duplicate.
   * - 64p + 7
     - Control blocks dropped for a bad check or unknown type.
   * - 64p + 8, + 9
     - Naks sent, counted as their block starts, and naks received.
   * - 64p + 10, + 11
     - Replays started by the timer, and link frames resent, counted at their start word.
   * - 64p + 12
     - Link up events.
   * - 64p + 13
     - Link frames dropped unacknowledged at a re-sync without state.
   * - 64p + 14
     - Ack or nak values out of range (protocol errors).
   * - 64p + 15
     - Replay RAM words corrected.
   * - 64p + 16
     - Credit clamps and ignored syncs.
   * - 64p + 17
     - Window misses.
   * - 64p + 18
     - Preemptable packets aborted at gate close.
   * - 64p + 19
     - Preemption cuts.
   * - 64p + 20
     - Link copies with a link frame replaced after an uncorrectable replay RAM word, whose fate the link cannot know (see Copy counts).
   * - 64p + 32 + r
     - Drops of reason r (``drop_reason_e``), counted at the port given under Drop reasons.
   * - 0x2C0 + 0 to 9
     - Buffer words corrected, buffer words uncorrectable (cell, descriptor, link, free list and frame state RAMs together, in + 0 and + 1), + 2 to + 3 reserved, queue link corrected, + 5 to + 7 reserved, leaked cells freed, audit sweeps.
   * - 0x2C0 + 10, + 11
     - Queue link entries taken from the second copy, queue link entries lost with both copies.
   * - 0x2C0 + 12 to 14
     - Learn requests dropped for a full queue, learn requests dropped for a set of four static entries, FDB and VLAN parity errors.
   * - 0x1000 + 16s + 0 to 12
     - Stream s: frames matched, frames passed, filter drops, gate drops, SDU drops, meter drops, meter yellow frames, duplicates, rogue frames, out-of-order drops, lost sequence numbers, recovery resets, latent errors.

Protocol model results
----------------------

The link retry, credit and put-back protocols are checked in Murphi with four models in ``dv/protocol``, which ``make model`` runs in rumur on every core of the machine (``MODEL_THREADS`` sets another thread count). Each run must finish within five minutes. The sizes and times below were measured with ``MODEL_THREADS=2`` on a machine with a load average of 35 to 70 on 8 cores, so they are upper bounds for an idle machine.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Model
     - Contents
     - Size and result
   * - ``ptl_link_msg.m``
     - Message model of the hub transmitter and the endpoint receiver, which stands for either receiver of the link: go-back-N with ack, nak, replay timer, replay limit and replay RAM capacity, poison abort, put-back of the packet in progress (no link frame when its window passed before the start, an empty abort frame between its link frames, or the link frame in progress carrying its cell and ending with ``K_ABORT``) with give-back and requeue, replay RAM errors, a receive crossing that refuses a good link frame in sequence, credit returns, credit-sync, init and re-sync with and without kept state, link loss, endpoint reset and a reset of the hub's link domain, which sets its epoch back to the reset value. The receiver sends its control blocks in the order of the transmitter as built (nak, ack, credit, sync, with a pending credit or sync going ahead of the next ack once an ack has gone), clears its pending blocks while it is not up and sends a sync at once after a kept-state resume. The channel may lose any control block and corrupt any link frame. A block a state does not expect, an ack or nak out of range, a clamp or an ignored sync is an error.
     - Sequence space 6, 2 frames outstanding, receive space 2 cells, replay limit 1, 3 packets of 1 or 2 cells, 2 blocks per channel, and any 1 fault (a lost block, a corrupted frame, a refused frame, a premature timer, an abort or put-back, a replay RAM error, a link loss or an endpoint reset): 5.4 million states in 42 s, no error. The drain property (every packet delivered once and in order, every credit back) runs with 2 packets: 2.2 million states and its liveness pass in 67 s, no error. The reset of the hub's link domain runs with 2 packets and without the drain property: 2.4 million states in 20 s, no error. Any 2 faults run with 2 packets and without the drain property: 31.3 million states in 280 s at a load average of about 40, and in 461 s at about 55, no error.
   * - ``ptl_putback.m``
     - Message model of the put-back between the scheduler and one link's preemptable context. The scheduler dispatches the heads of two class queues against their credit. The link takes the metadata words in order, sends each copy one cell per link frame, and may put the copy in hand back at any time (window passed before the start, gate close between link frames with an empty abort frame, or gate close inside a link frame). It then discards every copy up to the first with the resume flag. A hold may start or end between any two link frames and stops every preemptable link frame except the empty abort, and one copy may end poisoned. Give-backs, ``EVT_DONE`` and ``EVT_PUTBACK`` reach the scheduler in one ordered crossing. The scheduler stops at the first ``EVT_PUTBACK``, waits for every report, pushes the put-back copies to the heads of their queues in dispatch order and sets the resume flag on its next dispatch. The peer reassembles the packets and grants the cells it frees.
     - 4 packets of 2, 1, 1 and 1 cells in classes 0, 1, 0 and 1, receive spaces of 3 and 2 cells, up to 3 copies dispatched, any number of put-backs and holds and 1 poisoned copy. Checked: every copy ends with one report in dispatch order, a packet is delivered at most once and in order within its class, credit in hand plus the cells the peer holds plus the cells charged to copies not yet sent or given back equal the receive space, and from every state all packets can be delivered with all credit back. 4,132 states in under a second, no error. With the link's discard or the resume flag removed, it fails with a packet overtaken in its class.
   * - ``ptl_credit_pipe.m``
     - The scheduler's credit counters of one endpoint cycle by cycle: check in stage 1, dispatch in stage 2, C written in stage 3, one credit event per cycle from the port (return, sync, give-back), a port queue that sends one cell per cycle and may abort, and an endpoint that frees cells and may lose its blocks.
     - 2 classes, 4 packets, receive space 2 per class, 2 lost blocks, 1 abort. 382,341 states in 125 s with the drain property, no error. With the in-flight term removed it fails (case 5 below).
   * - ``ptl_replay_pipe.m``
     - The transmitter's replay pointers cycle by cycle: ack or nak first, then the timer, then frame selection, then the word on the wire, with the replay RAM read one clock ahead of the wire, the side table, the write pointer and a receiver that acks and naks.
     - 6 frames of 1 or 2 words, 3 outstanding, 4 RAM slots, 3 faults. 37,035 states in 1 s, no error.

The models leave out the following. The message model has a single class, because classes have separate counters and the blocks of one class stay in order, and the pipeline model checks two classes side by side. The reverse direction is the same protocol, and the hub's grants from admission are covered by the endpoint's free choice of when it grants. The message model treats every packet as preemptable and keeps one copy in hand, so the discard of later copies after a put-back is checked in the put-back model, which in turn takes the link below it as lossless and in order. Neither model has the express context, whose packets only delay the preemptable ones, or ``EVT_STARTED``. A hold is left out of the message model because it only delays link frames, new or replayed, which its transmitter may do at any time anyway. Hold and release are applied at any point between link frames, which covers every time tag, and the queue of eight pending changes and the tag arithmetic are not modelled. The receive crossing is modelled by its effect: a frame is published whole at its check or not at all, and one that does not fit is refused. The put-back model has no link loss or reset during a put-back, and the sync that follows every hub grant is taken to carry the newest total when it is sent. Control block checks that pass a damaged block are not modelled, since the protocol only counts and ignores their effects. Epochs are 2 bits wide instead of 4, and counts and sequence numbers wrap at the small sizes given above, which exercises wrap at every step. The drain property is not checked together with the hub's link reset or with two faults, because at 2 packets its liveness pass alone would take hours. Two faults are checked only at 2 packets, which is over the budget at 3.

Directed cases
~~~~~~~~~~~~~~

Each rule the models forced is covered by a directed test. The stimulus is given from the endpoint BFM's side. The put-back model and the changes of the message model for the put-back, the control block order and the receive crossing found no counterexample, so they added no case.

.. list-table::
   :header-rows: 1
   :widths: 6 40 36 18

   * - Case
     - Stimulus
     - Expected
     - Test
   * - 1
     - Endpoint grants 2 cells of class c with a ``CB_CREDIT`` pending and sends a ``CB_SYNC`` of the new total first. Then it sends no ``CB_CREDIT`` for those cells. As a negative check, the BFM also sends the stale ``CB_CREDIT`` after the sync.
     - The hub's G equals the sync value. The stale return in the negative check is clamped with ``ERR_CREDIT_OVER``, and credit in hand never exceeds the space.
     - ``hub_model_case1``
   * - 2
     - Endpoint resets while the hub kept its state. In the new epoch the endpoint sends ``CB_INIT`` with ``flag`` 0, goes up on the hub's acknowledge, and its next ``CB_INIT`` (answer to a repeated hub request) still carries ``flag`` 0.
     - The hub restarts at zero (NS, AS, ES, G and C), drops its unacked link frames as port-down and counts them.
     - ``hub_model_case2``
   * - 3
     - Hub reaches its replay limit (nak every replay). The endpoint answers the hub's ``CB_INIT`` (``flag`` 0), the hub goes up, and the link is lost before the endpoint receives the hub's acknowledge. The PCS comes back.
     - In the new epoch the endpoint sends ``flag`` 0 and both sides restart at zero. No ``ERR_REPLAY_LIMIT`` follows from a peer ES outside the window.
     - ``hub_model_case3``
   * - 4
     - The hub's ``CB_INIT`` acknowledge to the endpoint is dropped after the endpoint went up and the hub did not. The endpoint BFM keeps repeating its requests.
     - The hub answers each request whose ``aux`` bit 1 is clear, the endpoint goes up, and neither side sends further ``CB_INIT`` after both are up.
     - ``hub_model_case4``
   * - 5
     - With 2 credits in hand for class c, a 1-cell packet and then a 2-cell packet of class c are queued in consecutive core cycles, and no return arrives.
     - Only the 1-cell packet is dispatched. The 2-cell packet waits for one more credit, and the endpoint never sees more than its space.
     - ``hub_model_case5``
   * - 6
     - During a replay after a timer expiry, the endpoint sends an ack that covers the frame at the replay pointer and the next one.
     - The transmitter skips the acknowledged frames and continues from the first unacknowledged one. No acknowledged link frame is resent after the ack has been taken.
     - ``hub_model_case6``
   * - 7
     - Force an uncorrectable replay RAM word in the first link frame of a 3-fragment preemptable packet that the endpoint has already accepted, drop the ack, let the timer expire while the second fragment is not yet sent.
     - The substitute frame goes out with ``K_ABORT``, zero payload and a good CRC, then an empty ``K_ABORT`` continuation after the replay. The endpoint drops the packet, the hub gives back the unsent cells, raises ``ERR_REPLAY_ECC`` and keeps the link up. Credit balances when traffic stops.
     - ``hub_model_case7``
   * - 8
     - As case 7, but the endpoint has not accepted the original frame.
     - The endpoint accepts the substitute in sequence, drops the packet and frees its cells. The credit balances in the same way.
     - ``hub_model_case8``
   * - 9
     - Drop the ack of a link frame the endpoint accepted and let the timer expire.
     - The endpoint discards the replayed duplicate and acks ES minus 1, and the hub frees the frame without reaching its replay limit.
     - ``hub_model_case9``
   * - 10
     - With the link up in epoch 1 on both sides and frames outstanding, reset the hub's link domain for 1 to 3 µs. The endpoint keeps its state and stays up.
     - The hub's first ``CB_INIT`` after the reset carries epoch 1 and ``aux`` bit 0 clear. The endpoint starts a new re-sync, both sides restart at zero, and no ack or nak falls outside the hub's window.
     - ``hub_model_case10``
   * - 11
     - The endpoint is initializing with hub epoch 1 recorded and repeats its acknowledge, and the hub's link domain is reset so that the acknowledge is the first endpoint block the hub receives in its new epoch 1.
     - The hub does not go up on it. It moves to epoch 2, the handshake completes there, and both sides restart at zero.
     - ``hub_model_case11``


Formal proofs
-------------

``make formal`` runs SymbiYosys on the proofs in ``dv/formal``. Each proof wraps one unit at a small size in a property module that drives it from an abstract environment, and each must finish within five minutes on one core. A proof that is bounded says so in its ``.sby`` file, and an undecided proof fails. The same properties are concurrent assertions in the bound checkers of ``dv/checkers``, so every unit test of the buffer manager, the queue manager and the FRER unit checks them as well.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Proof
     - Size and environment
     - Properties and result
   * - ``bufmgr_freelist``
     - The free cell list alone at 8 cells, the RAMs uncorrupted. The environment pushes only cells that are not free and pops only when a cell is offered.
     - The list holds exactly the free cells (conservation), a cell handed out is free, so no cell is handed out twice or is twice on the list, and no push overflows. Proved in full by k-induction at depth 3, with an invariant over every place a cell can be (list slots, read registers, prefetch).
   * - ``eqm``
     - The queue manager at 4 descriptors, the link RAMs uncorrupted. Copies are enqueued to queues 0 and 1 of port 0 and queue 8 of port 1, and either port may go down. The scheduler asks only for eligible queues, and a descriptor is offered again only after it has left.
     - A copy leaves (by dequeue or by the port-down flush) only from the queue it was linked into and only once, one watched queue hands its copies out in the order they came, its count equals the copies linked in and not left, and no sweep runs. Bounded at depth 14, which leaves nine cycles of traffic after the tag init, in 222 s at a load average of about 60 on 8 cores (90 s on a lighter load before).
   * - ``eqm_push``
     - As for ``eqm``, and the scheduler may also put back any copy it has dequeued and not yet put back, to the queue it left.
     - The properties of ``eqm``, with a put-back copy at the front of its queue, and a push never meets a refill of its queue, a dequeue, an enqueue or the tag init. Bounded at depth 12, in 58 s at a load average of about 60. A put-back copy is first dequeued again at step 9.
   * - ``eqm_one_copy``
     - The queue manager at 4 descriptors with queues 0 and 8 wired, the other queues tied off and every port up. The link RAM models of the proof flip two bits of any read of the first or the second copy of a link entry, but never of both copies of one read. SECDED flags two flipped bits as uncorrectable.
     - The properties of ``eqm``: a refill takes the second copy when the first fails, order and count are kept and nothing is cut. Bounded at depth 14, in 87 s at a load average of about 70 on 8 cores. A dequeue after a refill that took the second copy is first reachable at step 12.
   * - ``eqm_cut``
     - As for ``eqm_one_copy``, at 2 descriptors, and a read may have both copies damaged, which cuts the queue.
     - A copy leaves only from its own queue and at most once, in order, and the counts hold with the copies behind a cut taken out. A copy behind a cut is never dequeued. Every sweep release is such a copy, released once, with its own head cell, cell count, port and class, which is what the buffer manager's reference release needs. Once the sweep has checked its last tag, no copy behind a cut is left unreleased. Bounded at depth 16, in 117 s at a load average of about 70 on 8 cores. The last tag check of a sweep that released a copy is first reachable at step 15, so the check that every lost copy is released runs only in the last step of the bound.
   * - ``stats_drops``
     - The drop accumulators of the statistics unit at 2 ports, 2 reasons and 2 drop sources with 4-bit accumulators. The drop events and the flush's ready are free.
     - For every counter, the drops made equal the amounts that the flushes hand to the drop bank plus the amount a read adds for it, until an accumulator overflows. A flush not taken is held unchanged and never carries zero. Proved in full by PDR in 14 s.
   * - ``stats_drops_fair``
     - As for ``stats_drops`` with 5-bit accumulators, and every flush taken by its second cycle.
     - The properties of ``stats_drops``, every accumulator that is not zero reaches the flush within 12 cycles, and no accumulator overflows. Proved in full by PDR in 24 s.
   * - ``frer``
     - The FRER unit at 2 streams, with a flight queue of 2 and a write buffer of 4. Before the first frame the environment may write stream 0's recovery, in-order and history length fields through the window, with the reset timeout and generation off. Frames of stream 0 or 1 carry 3-bit sequence numbers, and admission reports every frame in order and admits none that FRER marked for a drop.
     - Stream 0 admits each sequence number at most once, and in in-order mode only in increasing order, and the update of every reported frame is back in its output register when the report comes. Bounded at depth 24, in 120 s at a load average of about 60 on 8 cores (160 s in an earlier run at 54). The second admission of stream 0 is first reachable at step 20.
   * - ``frer_resets``
     - As for ``frer``, with a flight queue of 1 and a microsecond of one core cycle. The environment may also set stream 0's reset timeout (0 to 7 µs), and it may write the stream through the window at any time, also between frames.
     - The properties of ``frer``, counted from the last reset of stream 0's recovery. A frame that found its stream timed out carries the reset itself, and the timeout sweep and a window write reset the stream between frames. Bounded at depth 28, in 54 to 92 s depending on the load. A reset carried by a frame is first reachable at step 20 and one by the sweep at step 24. A frame admitted after a window write with a number that was admitted before it is first reachable at step 26, and after a timeout reset at step 27.
   * - ``frer_ram``
     - As for ``frer``, with a flight queue of 3. FRER keeps one frame of each stream in flight, so frames of no stream may come as well, and with them three frames fill the queue and the third goes through the queue RAM.
     - The properties of ``frer``. The send side first reads a frame back from its RAM at step 11 and the report side at step 12, and a frame whose report entry came back from the RAM is first admitted at step 15. Bounded at depth 20, in 50 to 200 s depending on the load (200 s at a load average of about 65 on 8 cores). A second admission of stream 0 whose report entry came from the RAM was not reached within 19 steps, so the at-most-once and order checks see a frame from the RAM only as the first admission.

The buffer manager is proved on its free list only. The frame state pipeline and the free walk, where reference counts and chains live, are checked by the conservation and reference count assertions of the buffer manager's checker in simulation, and are not proved. The queue manager's put-back is proved two steps shallower than the rest of the queue manager. The queue link fault proofs wire two queues of different ports and keep every port up, and the cut proof runs at 2 descriptors, so a cut during a port-down flush, a sweep over more tags and damaged tags are checked by the queue manager's checker in simulation only. That checker also asserts that every sweep release carries the lost copy's head cell, cell count, port and class, and that every lost copy whose tag reads clean is released by the end of the sweep. Damaged tags are not injected in any proof. The FRER proofs cover the elimination of one stream, with and without recovery resets. The proof with resets runs with a flight queue of one frame to close in time, so the interleaving of a reset with several frames in flight is checked only by the checker in simulation. A flight queue of one or two frames fits in the output registers of ``ptl_frer_queue``, so only ``frer_ram`` reaches its RAM path, which the ``frer`` unit tests also check at 8 entries against the order model of the queue checker.
