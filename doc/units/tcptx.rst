TCP transmit unit (cw_tcptx)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TCP transmit unit owns all sender state of the 64 connections. It decides
what each connection sends, cuts the PDU stream in the transmit rings into
segments, fetches the bytes into an on-chip staging buffer, and drives the MAC
transmit port. It also processes the ACK fields that tcprx passes on, keeps the
RTT estimate, the RTO and the congestion window, arms and cancels the RTO,
persist and keepalive timers, and sends pure ACKs, window updates, probes, FIN,
RST and firmware raw frames.

Every decision about a connection is taken in one place, the context pipeline,
which reads the send context, changes it and writes it back. The ACK fields
(the ACK number, window, timestamps and SACK blocks) are filled in only when a
frame starts to leave, from a fresh read of the receive context.

Structure
^^^^^^^^^

==================== ==================================================================
File                 Contents
==================== ==================================================================
cw_tcptx             input and output queues, DMA read sharing, wiring
cw_tcptx_sched       per-connection event bits, ready vector, round robin, operation
                     issue
cw_tcptx_ctxpipe     send context and configuration reads, hazard tracking, last
                     stage, write-back, the NextSeg cursor store
cw_tcptx_ackproc     ACK processing, RTT, RTO inputs, congestion window, SACK
                     scoreboard merge, commands
cw_tcptx_pipe        pipe estimate of SACK recovery from the scoreboard
cw_tcptx_segment     send decision, retransmission timeout, persist and keepalive
cw_tcptx_slotload    two-entry slot cache per connection and slot reads from DRAM
cw_tcptx_prefetch    early payload reads on ``tx_prefetch``
cw_tcptx_fetch       segment layout, payload reads, header and data digests,
                     checksum, staging writes, digest write-back
cw_tcptx_mac         departure: receive context read, headers, checksums, MAC output
cw_tcptx_packer      byte packer used by fetch
cw_tcptx_macpack     byte packer of the MAC output, with a one-beat lead
cw_tcptx_pkg         local types, and the send context fields kept in reserved bits
==================== ==================================================================

Operations and the context pipeline
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

All work on a connection is an operation that passes once through the context
pipeline. The scheduler issues at most one operation a cycle, in this order of
priority:

=============== =====================================================================
Operation       Source
=============== =====================================================================
``OP_OPEN``     ``conn_cmd`` CONN_OPEN
``OP_FIN``      ``conn_cmd`` CONN_FIN
``OP_DROP``     ``conn_cmd`` or ``erl_cmd`` CONN_DROP
``OP_CLOSE``    ``conn_cmd`` CONN_CLOSE
``OP_STOP``     ``conn_cmd`` CONN_STOP, or another ``erl_cmd``
``OP_ACK``      one entry of ``ack_fields``
``OP_SENT``     a frame has left: its ACK number and window are recorded
``OP_HINT``     one ``tx_hint``: the new ``stream_end``
``OP_SERVICE``  the round robin over the ready vector
=============== =====================================================================

A connection has one operation in flight at a time, and one takes about 20
cycles from issue to retire. A connection that receives a segment every 8
cycles therefore always has a held ACK when its previous operation retires, so
two rules keep the operations below ``OP_ACK`` from waiting behind it forever.
An ``OP_ACK`` takes the hint at the head of the hint queue with it when the
hint belongs to the same connection and the slot cache can be written. It then
carries the hint's ``stream_end``, extends the stream as an ``OP_HINT`` would
and copies the hint into the cache. After an ``OP_ACK`` has been issued while a
departure report of its connection waited, that report goes ahead of the next
``OP_ACK``. A held ACK loses nothing while it waits, because newer ACKs of the
connection replace it.

Each operation carries a snapshot of the connection's event bits (ACK owed,
forced ACK, RTO, persist and keepalive expiry, peer FIN, connection down, no
frame queued, slot load pending), and every operation ends with the same send
decision. An ACK that opens the window can therefore send the next segment in
the same operation.

The pipeline reads the send context and the connection configuration at once,
on their own ports. Up to four operations may be in flight between issue and
the first stage. Each operation and its two responses are written into RAMs of
eight words, so no context waits in flops while it is queued. Only a count of
the operations in flight is kept in flops. When both responses have arrived,
the operation enters ten compute stages (five of ACK processing, one hold
stage, four of send decision) and the last stage writes the context back and
emits its outputs. A connection is busy from issue until its write-back has
been accepted, and the scheduler issues no second operation for a busy
connection. Because ctx answers a read that follows a write with the written
data, no forwarding is needed.

The three RAMs read the oldest entry whenever both of its responses are there,
whether or not the pipeline stalls, because the stall signal arrives late in
the cycle and cannot drive the read enables of every macro. The first stage
takes the words in the cycle after the operation starts and keeps its own copy
while it stalls.

The stages carry only the fields that they or a later stage read. Three RAMs
keep the rest once per operation, written in operation order and read together
as the operation enters the last stage:

=================== ============= ==================================================
Store               Written       Contents
=================== ============= ==================================================
held (16 words)     first stage   header fields of the configuration, and the early
                                  fields of the send context: ``snd_wl1``,
                                  ``snd_wl2``, ``rtt_seq``, ``rtt_stamp``,
                                  ``last_ack_sent``, ``last_window_sent``,
                                  ``ip_id``, ``mark_seq`` and ``last_rx_us``
slot (8 words)      hold stage    slot cache entry of the send position (slot index
                                  and contents)
settled (8 words)   scoreboard    ``srtt_us``, ``rttvar_us``, ``rto_us``, the
                    merge         scoreboard, ``mark_valid``, ``mark_slot`` and
                                  ``fin_acked``
=================== ============= ==================================================

The ACK stages only compare the early fields against the ACK or replace them
whole (on an open, a sent report, an ACK or a window update), so the first stage
forms their values after the ACK from its own compares, and no ACK stage carries
them. The first stage takes ``past_mark`` from ``mark_seq`` for the same reason.
The settled fields are final once the ACK has been applied and the scoreboard
merged, because the send decision stages never change them. The last stage
builds the write-back from the settled store, the early fields and the carried
fields, and changes ``ip_id``, ``rtt_seq``, ``rtt_stamp``, ``rto_us`` and the
mark on top. Note that a send decision stage must never write a settled field.
The context pipeline checker compares the stored copy with the carried one in
every simulation and fails the run if they differ. The ACK stages no longer
write the early fields, so the context that leaves them holds the values from
before the ACK in those fields, and ``dv/unit/tcptx_recovery`` folds the early
fields back in as the context pipeline does.

The send context port carries one request at a time. A pending write-back goes
before the next read. Write-backs wait in a two-entry queue whose context words
are in a RAM, read as the write takes the port. The compute is split so that a
stage holds about one 32-bit add or compare. ``make synth-units UNITS="pdurx
tcptx"`` meets setup at WC with +159.0 ps, from ``m_axis_tx_tready`` to
``raw_sent`` (6 cells). No endpoint of the ACK, pipe estimate or send decision stages and
no path from ``dma_rd.req_ready`` has less than 500 ps of setup slack there. The
closest endpoints of the context pipeline (+473.8 ps) are the inputs of its
first-stage RAM. The limits of the configuration (RTO,
persist, keepalive, retry limits and ``tx_lead_bytes``) are taken from a
register, one cycle behind the configuration port. The last stage waits while
the timer command queue is full, whether or not it arms a timer, so the stage
enable never waits for the timer decision.

An event leaves the last stage into a slot of its connection (64 slots, one
event each), and a round-robin arbiter over the connections with an event
waiting moves one into the event queue whenever the queue has room. The last stage waits for an event only
when its connection's slot is still taken. While erl takes no event, commands
and the operations of other connections therefore go on, and the command queues
keep taking firmware's and erl's commands. The events of one connection leave in
order, and those of different connections can leave in another order than they
were raised.

The retransmission cursor of SACK recovery (below) is kept in one register
file macro of 64 words, although it has only 2,560 bits, because the flops
and read multiplexer of a flop table cost far more area. A connection has
one operation in flight, so the cursor is never read and written on the same
word in one cycle, and the checker asserts this. The last ACK and window sent
per connection (MAC stage) and the running data digests (fetch stage) are kept
in one such macro each.

The ready vector has one bit per connection and is the OR of: data ready, an
owed or forced ACK with no frame of the connection queued, a timer expiry, a
peer FIN and a connection-down event. Connections that are busy in the pipeline
are masked. A ``cw_arbiter`` picks among them round robin, and service
operations are issued only while a segment descriptor slot is free.

The number of frames that each connection has queued, staged or leaving is
kept in a 64-entry RAM (``cw_sram_1r1w``, four bits a word). Only a zero bit
per connection is held in flops, for the ready vector and for the
``frames_idle`` flag of an operation. Note that at 256 bits the wrapper builds
the RAM from flops, as it does for every RAM below 4096 bits. A queued frame updates the count at once
and clears the zero bit in the same cycle. A departure waits in an eight-entry
queue until the RAM port is free of queued frames. This means the zero bit can
rise a few cycles after the frame has left, but it never rises early. When an
update reads a connection that the previous cycle wrote, the written word is
forwarded. While the zero bit is set, the count is taken as zero whatever the
RAM holds, because reset does not clear the RAM. The MAC starts no frame while
the departure queue has fewer than two free entries.

Send context
^^^^^^^^^^^^

The unit owns ``tcp_tx_ctx_t``. It uses the fields below. Fields that the
package does not have yet are kept in the reserved bits (``tx_ext_t`` in
``cw_tcptx_pkg``).

======================== ============================================================
Field                    Use
======================== ============================================================
``state``                ESTABLISHED at open, then the FIN states, CLOSED or DOWN
``snd_una``              oldest unacknowledged sequence number
``snd_nxt``              next sequence number to send, rewound to ``snd_una`` by an RTO
``snd_max``              highest sequence number sent, the reference for the RTO
``snd_wl1/wl2``          segment sequence and ACK of the last window update
``snd_wnd``              peer window in bytes (``window_scaled`` from tcprx)
``cwnd``, ``ssthresh``   congestion window and slow start threshold
``bytes_acked``          byte count of congestion avoidance, RescueRxt in SACK recovery
``dupacks``              duplicate ACK count, saturating at 7
``recover``,             recovery point (``snd_max`` when recovery began or the last
``in_recovery``          RTO fired), and fast recovery in progress
``sack_board``,          the lowest four SACKed ranges above ``snd_una``, lowest first
``sack_count``
``srtt_us``,             smoothed RTT, variance and base RTO in microseconds
``rttvar_us``,
``rto_us``
``rtt_active``,          the timed segment end and its send time
``rtt_seq``,
``rtt_stamp``
``backoff``              RTO backoff exponent
``retx_count``           RTO expiries since the last new ACK
``keepalive_count``      keepalive probes since the last ACK
``last_ack_sent``,       ACK number and window field of the last frame that left
``last_window_sent``
``ip_id``                IPv4 identification of the next frame
``una_slot``,            slot index at or before ``snd_una``, and the bytes of the stream
``una_slot_offset``      from its start to ``snd_una``
``nxt_slot``,            slot of ``snd_nxt`` and the offset of ``snd_nxt`` in it
``nxt_slot_offset``
``stream_end``           end of the PDU stream from the latest hint
``fin_requested``,       firmware asked for a FIN, and it has been sent
``fin_sent``
``rto_armed``,           the timer has been armed and not cancelled
``persist_armed``
``mark_valid``,          a slot end that the sender has passed: slot index and end
``mark_slot``,           sequence (reserved bits)
``mark_seq``
``last_rx_us``           time of the last ACK, for the keepalive idle time (reserved bits)
``persist_shift``        persist backoff exponent (reserved bits)
``fin_acked``,           our FIN acknowledged, the peer's FIN seen (reserved bits)
``peer_fin``
``rst_pending``,         a RST or probe that waits for a descriptor slot (reserved bits)
``probe_pending``
``retx_pending``         one retransmission from ``snd_una`` is owed (reserved bits)
``rxt_len``              bytes from ``snd_una`` up to HighRxt of RFC 6675, 18 bits
                         (reserved bits)
======================== ============================================================

Opening a connection
""""""""""""""""""""

CONN_OPEN is issued only once no frame of the connection is queued, staged or
leaving, no slot read of it is outstanding and the scheduler holds no ACK entry
of it, so nothing of an earlier use of the connection index reaches the new one.
As it is issued it clears the slot cache entries of the connection and their
pins, the last ACK and window sent, the sequence edge and the halt (see Closing
and dropping), and it counts the open (see Uses of a connection). It then reads
the configuration and, if its ``valid`` bit is set, writes a fresh context: ``snd_una``, ``snd_nxt``, ``snd_max`` and ``stream_end`` at
``iss + 1``, ``snd_wl1 = irs + 1``, ``snd_wl2 = iss + 1``, ``snd_wnd =
peer_window << snd_wscale``, the initial window of RFC 5681, section 3.1
(two, three or four segments by MSS), ``ssthresh`` at 2^30, ``rto_us`` from
``rto_initial_us`` and ``last_ack_sent = irs + 1``. The peer window is taken as
the window field of the last handshake segment that firmware saw. With
keepalive enabled, the keepalive timer is armed with the idle time.

Segmentation
^^^^^^^^^^^^

A slot of the transmit ring holds one PDU. Its bytes on the wire are the BHS
(48), the header digest (4, if on), the data, zero pad to a multiple of four,
and the data digest (4, if on and the data length is not zero). The sequence
space of the connection is the concatenation of these images. A segment never
spans two slots, so a segment is always a byte range of one slot image.

Segments are cut at the send position. This is ``snd_nxt``, or ``snd_una`` while
``retx_pending`` is set (see Loss recovery). A data segment is sent when the send
position is below ``stream_end``, its slot is in the slot cache, and the usable
window ``min(snd_wnd, cwnd) - (snd_nxt - snd_una)`` is positive. Data is sent in
every live state, because after our FIN a rewind may still have data to resend.
Its length is the smallest of:

* the rest of the slot,
* the data up to ``stream_end``,
* the MSS less 12 bytes when timestamps are on (SACK blocks are never put on a
  data segment, so the payload never needs more room),
* ``tx_lead_bytes`` (at least 64) while no frame with payload is queued, staged
  or leaving (a pure ACK or another control frame does not count),
* the bytes up to ``snd_max`` when the segment is a retransmission, so a
  segment is either wholly a retransmission or wholly new,
* the usable window.

A segment that the window cuts below what the other limits allow is held back
while data is in flight (sender silly window avoidance), and sent once nothing
is in flight. PSH is set on the segment that ends a slot.

Slot cache and slot reads
"""""""""""""""""""""""""

Each connection has two cache entries, chosen by bit 0 of the slot index. An
entry holds the slot index, the sequence number at which the slot starts in the
stream and the slot contents. A slot hits only when both the index and the start
match the send position, because a slot that pdutx has rewritten keeps its index
(in a ring of two slots the next slot of one parity always has the index of the
old one). The send decision forms the start as the send position less its slot
offset in its first stage and compares it in the second. For the rescue from the
slot before ``snd_nxt`` it compares the end of the entry, its start plus its
wire length, with ``snd_max`` instead. A hint enters with the start
``stream_end`` less the wire length of its contents. A slot read names the start
it is made for (or, for the rescue, the end), and the loader tags the slot with
it, so a read that returns the old contents of a slot that pdutx has rewritten
meanwhile only causes another miss.

A hint is written into its entry unless that entry is pinned. An entry is pinned
while it holds the live contents (index and start matched) of the next slot to
send or of the one after it. When the slot of the send position is missing, the
operation
requests a 64-byte read of the slot from DRAM at ``tx_ring_base + ((conn <<
tx_ring_shift) + slot) * 64``, and the connection waits until the slot has
arrived. When a segment is sent from a slot and the following slot is neither
cached nor the stream end, the following slot is read at once, so that its
descriptor does not wait. One slot read per connection is outstanding at a
time. Slot indices wrap at ``2^tx_ring_shift``.

The context pipeline works out the ring index ``(conn << tx_ring_shift) +
slot`` only. The ring base is added where the address is used, as the slot
read leaves the load queue and as the fetch stage lays out the segment (for the
digest write-back), so no stage has the variable shift and two 40-bit adds in
one cycle. Both adds take ``tx_ring_base`` from a register, and the slot read
waits in a one-entry register with its address before it goes to dma, so no
path runs from the configuration port to the DMA port. A slot read therefore
leaves one cycle after it reaches the head of the load queue.

The slot loader and the fetch stage each pass a read on to the port in the cycle
it is ready and then treat it as issued. A read that the port does not take at
once waits in a held register of its own, and the port is offered the held read
until it is taken. No further read of that source is offered meanwhile, so reads
still leave in order. ``dma_rd.req_ready`` therefore loads only the valid flops of
the held registers and of the port lock, never a queue enable.

Staging buffer, checksum and digests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Segment descriptors (connection, sequence, flags, length, slot offset, the slot
contents and the header fields of the connection) go to the fetch stage. The
slot contents and the header fields are not carried down the stages of the
context pipeline. The header fields are placed in the held store when the
operation leaves its first stage, and the slot contents in the slot store when
it leaves the hold stage. Both are read back as the operation enters the last
stage, because the stages keep order and never drop an operation. The stages
carry only the slot index, the data length and digest flags of the slot, and
the timestamp and SACK flags of the header.

The slot cache is read beside the cursor store in the hold stage, after the ACK
stage has settled the send position. The send position is the NextSeg cursor,
``snd_una`` or ``snd_nxt``, and these may lie in different cache entries, so the
entry of the send position is picked only there, and the same entry goes to the
slot store. The checker asserts that every data descriptor carries the contents
of the slot it names, stays inside that slot and sets PSH exactly at its end.

The fetch stage places the segment on the slot image and reserves staging
space for it before it issues the payload read, so a read never waits for
space. Several reads may be outstanding, and responses return in order.

Early payload reads
"

When task hands a completed READ to pdutx, it also sends ``tx_prefetch`` with
the connection, the data address and the length. The unit reads the 16-byte
blocks that hold the first 128 bytes of the data (fewer for shorter data) into
one of two entries, ahead of the slot reads and the payload reads. The hint of
the first Data-In PDU arrives about 50 cycles later, after pdutx has written
the slot, so the bytes are on chip by the time its first segment is laid out.

A data segment whose slot data address equals the address of an entry uses
the entry up, whether or not it takes its bytes from it. It takes them when its
data ends inside the blocks read, and then no payload read is issued. The
assembly waits for each block as it would for a DMA beat, so a segment may
use an entry whose read is still in flight. An entry is also dropped 1023
cycles after its notice, and when a new notice names the same address. A
notice is dropped when both entries are in use or a read request is still
waiting for the port, and the segment then reads its payload as usual.

These rules keep an entry from outliving the task data it holds. The first
data segment of a task always has the data address of the notice, and it
passes the fetch stage before the task can end and its buffer be reused.

An AXI error on an early read marks the frame that uses the entry, exactly as
an error on its own payload read would.

The staging buffer holds 4096 beats of eight bytes, which is three jumbo frames
with room to spare. The payload is packed from lane 0 and summed for the TCP
checksum as it is written. The pieces are:

* the BHS from the slot, with the header digest recomputed over it,
* the data from DRAM, realigned from the 16-byte DMA beats,
* the pad,
* the data digest.

The data digest is computed on first transmission, over the data and pad bytes
above ``snd_max`` (the pad is covered by the digest, RFC 7143, section 13.1),
and kept per connection across the segments of one slot. When the data and pad
of a slot have been sent once, the digest is written back into the slot
(bytes 56 to 63: the flags with ``data_digest_valid`` set, and the digest). A
retransmission takes the digest from the slot. A segment starting in the
middle of the data continues the running digest of its connection.

Departure
^^^^^^^^^

The fetch stage passes the frame record to the MAC stage when it starts to
assemble the frame, and the payload sum and error flag once the last byte is
staged. A frame starts to prepare about twelve beats before the previous frame
ends. The MAC stage reads the receive context and builds the header and its
sums while the payload is still being staged. It then waits for the payload
sum, folds the checksum and starts the frame, so frames leave back to back. The
fields filled at departure are:

================ ==================================================================
Field            Value
================ ==================================================================
ACK number       ``rcv_nxt``
window           ``(rcv_adv - rcv_nxt) >> rcv_wscale``, at most 65535
TSval            ``time_base.ts_now``
TSecr            ``ts_recent``
SACK blocks      ``ooo_blocks``, at most four, or three with timestamps, on pure ACKs
                 only
================ ==================================================================

The window is taken from ``rcv_adv`` so that the edge advertised is the one
tcprx accepts, with its receiver silly window avoidance. The sums of the
pseudo header and the header are added to the staged payload sum, then folded.
The IPv4 header checksum is computed the same way. A frame shorter than 60
bytes is padded with zeros, which the IP length does not count.

The header, the staged payload and the padding are packed into MAC beats. The
staged beats are read from the first header beat on, and the padding is
appended to the final chunk, so only the last header chunk can be shorter than
a beat before the end of the frame. A frame starts on the MAC only once two
beats of it (or all of it) are packed. The spare beat covers the short header
chunk, so a frame, once started, leaves without an idle beat. The unit test
``dv/unit/tcptx_macpack`` checks the packer on random chunk sequences with MAC
backpressure, input gaps and resets in mid-frame, and the checker asserts that
no frame has an idle beat on the MAC port.

ACKs owed
"""""""""

An ACK is owed after ``ack_now``, ``window_update`` or ``force_ack`` on
``rx_event``, and after a delayed-ACK expiry. tcprx raises one of these, or arms
the delayed-ACK timer, whenever ``rcv_nxt`` moves, so a debt left by a frame
that carried an older ACK number is always followed by a request. Every frame of the connection
carries an ACK, so ACKs coalesce with data. A pure ACK is sent only when an ACK
is owed and no frame of the connection is queued or staged. When a frame
leaves, the owed bit is cleared if no request arrived after the frame read the
receive context. A forced request is cleared the same way, except that a data
frame leaving while out-of-order blocks exist (and SACK is enabled) does not
clear it. A pure ACK with the blocks follows.

A pure ACK is dropped at departure when it is no longer owed: the ACK number
and window equal the last ones sent (kept per connection in the MAC stage) and
no forced request is pending. This keeps a delayed-ACK expiry, after data has
already carried the ACK, from sending a duplicate ACK that the peer would count
as a loss signal.

The ACK number and window of every frame that left go back through the
pipeline as ``OP_SENT`` and are written to ``last_ack_sent`` and
``last_window_sent``, where tcprx reads them. A frame does not start while the
queue of these records is full.

ACK processing
^^^^^^^^^^^^^^

The scheduler holds one ACK entry. While its operation waits for a busy
connection, a newer entry of the same connection replaces it, because the newer
cumulative ACK and window cover the older ones. A run of ACKs on one connection
therefore drains at one entry a cycle, and ACKs that alternate between
connections drain at about one entry every four cycles. A replaced entry is
counted when the newer entry repeats its ACK number and window with no payload,
SYN or FIN. The count (``dup_more``, at most 7) and whether the first entry of
the run had no payload travel with the operation, so folding loses no duplicate
ACK.

For each ACK entry that reaches the pipeline on a live connection:

* An ACK with ``snd_una < ack <= snd_max`` is new. ``snd_una`` moves to it,
  ``retx_count`` and ``dupacks`` clear, and the RTO restarts if data remains
  outstanding, or is cancelled otherwise.
* The window is taken when ``snd_una <= ack <= snd_max`` and either
  ``snd_wl1 < seq``, or ``snd_wl1 = seq`` and ``snd_wl2 <= ack``
  (RFC 9293, section 3.10.7.4). A non-zero window also ends persist.
* An ACK equal to ``snd_una`` with no payload, the same window and data
  outstanding counts a duplicate (RFC 5681, section 2). Folded repeats count
  too.
* Every ACK records ``last_rx_us`` and clears ``keepalive_count``.

The RTT is timed for one segment at a time: a first transmission that finds no
segment timed stores its end and ``now_us``. An ACK at or beyond that end gives
a sample, and a retransmission timeout cancels the timing (Karn's rule). The
filters follow RFC 6298, section 2, with shifts: the first sample sets SRTT to
R and RTTVAR to R / 2, and later samples set RTTVAR to RTTVAR - RTTVAR / 4 +
\|SRTT - R\| / 4 and SRTT to SRTT - SRTT / 8 + R / 8. The RTO is SRTT +
max(1, 4 * RTTVAR), clamped to ``rto_min_us`` and ``rto_max_us`` and to 24
bits. A sample clears the backoff. The delay armed is the RTO shifted by the
backoff and clamped to ``rto_max_us``.

The congestion window grows by min(bytes acknowledged, 2 * MSS) in slow start
(``cwnd < ssthresh``) and, in congestion avoidance, by one MSS each time the
acknowledged bytes reach ``cwnd`` (appropriate byte counting, RFC 3465). No
divider is used. ``cwnd`` is capped at 2^30 and never falls below one MSS.
During fast recovery it follows the rules below instead.

Loss recovery
^^^^^^^^^^^^^

Fast retransmit and fast recovery follow RFC 5681, section 3.2, with the NewReno
changes of RFC 6582. The ACK stage applies them as follows.

================================ ==================================================
Event                            Action
================================ ==================================================
third duplicate ACK, not in      ``ssthresh = max(FlightSize / 2, 2 * MSS)`` with
recovery, ACK above ``recover``  FlightSize = ``snd_max - snd_una``,
                                 ``cwnd = ssthresh + dupacks * MSS``,
                                 ``recover = snd_max``, ``in_recovery`` and
                                 ``retx_pending`` set, RTT timing cancelled
duplicate ACK in recovery        ``cwnd`` grows by one MSS per duplicate
partial ACK (below ``recover``)  ``cwnd`` deflates by the bytes acknowledged, plus
                                 one MSS back if they were at least one MSS (at
                                 least one MSS remains), ``retx_pending`` set
full ACK (at or above            ``cwnd = min(ssthresh, max(snd_max - ack, MSS) +
``recover``)                     MSS)``, recovery ends
RTO                              ``recover = snd_max``, recovery ends, duplicates
                                 cleared, scoreboard kept
================================ ==================================================

A duplicate ACK at or below ``recover`` does not start recovery, so a
retransmission timeout is not followed by a false fast retransmit (RFC 6582,
section 3.2, step 2). The retransmission timer restarts on every new ACK,
partial ACKs included, which is the Slow-but-Steady variant of RFC 6582,
section 4.1.

Limited transmit (RFC 3042) lets the first and second duplicate ACK outside
recovery send new data. While ``dupacks`` is 1 or 2, the send decision uses
``cwnd + 2 * MSS`` in place of ``cwnd``, so up to two segments more than
``cwnd`` can be outstanding. ``cwnd`` itself does not change. A loss with only
one or two segments behind it therefore still produces three duplicate ACKs
when the window allows more data.

While ``retx_pending`` is set the send position is ``snd_una`` with its slot
position ``una_slot`` and ``una_slot_offset``. One segment is sent from there,
marked as a retransmission, without ``snd_nxt``, ``snd_max`` or the RTT timing
changing. The segment ignores ``cwnd`` but stays inside ``snd_wnd``, and a
closed window keeps the retransmission owed. Sending it clears ``retx_pending``,
and the send position goes back to ``snd_nxt``. New data then goes out as the
inflated window allows. A slot that ``una_slot_offset`` has passed is skipped by
moving ``una_slot`` on, which also releases it on ``tx_acked``.

The operation that sets ``retx_pending`` clears the connection's slot cache and
sends nothing, as an RTO does. The next operation loads the slot of ``snd_una``
from the transmit ring, so the retransmission takes its bytes, and the data
digest written back into the slot, from DRAM. No unacknowledged byte is held on
chip.

SACK scoreboard
"""""""""""""""

On a connection that negotiated SACK, every acceptable ACK is merged into the
scoreboard, which holds up to four blocks in ``sack_board``, sorted by their
left edge. A block of the ACK is taken when it lies in (``ack``,
``snd_max``] and is not empty. A first block that lies inside the second is a
D-SACK (RFC 2883, section 4) and is ignored, and so is a block at or below the
ACK. A stored block is kept when its left edge is still above the ACK and no
taken block overlaps or touches it. Otherwise the new block replaces it,
because a receiver reports each of its out-of-order runs whole (RFC 2018,
section 4). The lowest four of the taken and kept blocks become the new
scoreboard.

The merge runs over four stages of the ACK stage:

======= ===================================================================
Stage   Work
======= ===================================================================
1       block checks, the D-SACK test, overlap of every stored block with
        every new block, left edges as offsets from the ACK
2       first two layers of the sort of the new blocks, compaction of the
        kept blocks, the SACKed bytes of both sets
3       last sort layer, then the smaller of new block *i* and kept block
        3 - *i*, which gives the lowest four as a bitonic sequence
4       two layers that sort the bitonic sequence
======= ===================================================================

Recovery also starts when the merged blocks show ``snd_una`` lost (IsLost of
RFC 6675, section 4: at least three blocks, or more than 2 * MSS bytes SACKed),
counted over every taken and kept block before the lowest four are chosen.

Note that the bound of four blocks drops the highest ranges first. A dropped
range is treated as not SACKed, which can cost a needless retransmission (by
the rescue or after an RTO) but never skips data, and it comes back when the
peer reports it again.

SACK recovery
"""""""""""""

On a connection that negotiated SACK, recovery follows RFC 6675. Entry sets
``cwnd`` and ``ssthresh`` to max(FlightSize / 2, 2 * MSS). Duplicate ACKs do
not inflate ``cwnd``, partial ACKs do not deflate it, and the full ACK leaves it
at ``ssthresh``. While in recovery, new data is sent only when ``cwnd - pipe
>= MSS``, and the peer's window still limits ``snd_nxt``.

The retransmissions come from NextSeg (RFC 6675, section 4), which sends from a
cursor at HighRxt. ``rxt_len`` holds HighRxt as an offset from ``snd_una``, and
a 64-entry store in ``cw_tcptx_ctxpipe`` (``cw_sram_1r1w``, 40 bits) holds the
slot and slot offset of the cursor. The store is read beside the hold stage and
written with the context. When ``rxt_len`` is zero the cursor is the position
of ``snd_una``, so the store needs no reset and an ACK that passes HighRxt
needs no cursor update.

Each operation in recovery takes one of these steps, in order:

==================================== ==============================================
Case                                 Step
==================================== ==============================================
``retx_pending`` (entry, or a        one segment from ``snd_una``, pipe ignored
partial ACK at or above HighRxt and  (RFC 6675, section 5, step 4.3)
RescueRxt)
cursor inside a SACKed block         move the cursor to the right edge of the block
cursor below the right edge of the   one segment of up to one MSS from the cursor,
highest block, and its hole lost or  cut at the next block, while
no new data to send (rules 1 and 3)  ``cwnd - pipe >= MSS``
cursor at or above the highest       the rescue (rule 4): one segment that ends at
block, no new data to send,          ``snd_max``, of up to one MSS, never starting
RescueRxt below ``snd_una``,         below HighRxt or in an earlier slot, while
``snd_nxt`` at ``snd_max``           ``cwnd - pipe >= MSS``
otherwise                            new data (rule 2) as ``cwnd - pipe`` allows
==================================== ==============================================

Each segment that the cursor sends moves ``rxt_len`` and the cursor past it, so
every hole is sent again once per episode, lowest first, as pipe allows. A
partial ACK below HighRxt owes no retransmission, because NextSeg has already
sent what lies below it. During SACK recovery ``bytes_acked`` holds RescueRxt.
Entry sets it to ``snd_una``, the first retransmission moves it to the end of
that segment or to ``recover`` if the segment runs past it, and the rescue sets
it to ``recover``, so RescueRxt never lies above ``recover`` and the rescue is sent at
most once per episode and only after the first retransmission has been
acknowledged. A partial ACK below RescueRxt owes no retransmission either, so
after the rescue only NextSeg resends.

The rescue is cut from the slot of ``snd_nxt`` when ``snd_nxt`` lies inside a
slot, and otherwise from the slot before it, whose end is ``snd_max``. Its start
is worked out from the slot offset of ``snd_nxt`` or the wire length of the slot
before, so it needs neither the cursor nor a slot walk. It moves neither HighRxt
nor the cursor.

A retransmission that reaches the data digest of its slot must carry the digest
that the first transmission wrote back. A cached slot copy that was taken before
the write-back (a hint, or a load before the first transmission) is therefore
loaded again from the ring before such a retransmission, and the checker
asserts that no retransmission reaches the digest without it.

Whether the hole at the cursor is lost (IsLost of RFC 6675, section 4) comes
from ``cw_tcptx_pipe`` in time for the hold stage, which picks the send
position and its cache entry. It counts the blocks that start above HighRxt and
sums their sizes. Lower holes have at least as much SACKed data above them, so
the lowest hole above HighRxt is the only one that can be lost when a higher
one is, and rule 1 needs no search. New data counts as ready when ``snd_nxt``
is below ``stream_end`` and below the peer's window edge.

The implementation differs from RFC 6675 in these ways:

* IsLost at the cursor takes the blocks above HighRxt as disjoint, as a
  receiver reports them. Overlapping or touching blocks can only make the hole
  count as lost sooner, so it is then resent ahead of new data.
* A segment of new data that the peer's window cuts short is held back (sender
  silly window avoidance) even when a hole that is not yet lost could go in its
  place, and the connection waits for the next ACK.
* A partial ACK at or above both HighRxt and RescueRxt resends ``snd_una`` at
  once, as NewReno would (RFC 6582), where RFC 6675 waits for NextSeg.
* The cursor runs only while ``snd_max - snd_una`` is below 256 KiB (the 18 bits
  of ``rxt_len``). Above that, recovery sends only the retransmission from
  ``snd_una``.

pipe is computed in ``cw_tcptx_pipe`` from the context after the ACK, in five
stages that run beside the last ACK stage, the hold stage and the first three
send decision stages. All positions are taken as offsets from ``snd_una``. For
the ``sack_count`` blocks of the sorted scoreboard, block *i* with edges *L*
and *R*:

================== ============================================================
Value              Definition
================== ============================================================
below(*i*)         the highest right edge of blocks 0 to *i* - 1, zero for block 0
new(*i*)           bytes of block *i* above below(*i*), that is *R* - max(*L*,
                   below(*i*)) or zero
hole(*i*)          *L* - below(*i*) if positive, else zero
sequences(*i*)     blocks *j* >= *i* with a non-zero hole(*j*)
above(*i*)         the sum of new(*j*) for *j* >= *i*
lost(*i*)          sequences(*i*) >= 3, or above(*i*) > 2 * MSS
top gap            ``snd_max - snd_una`` less the highest right edge
================== ============================================================

pipe is the top gap plus, for every hole, the whole hole if it is not lost, or
only its bytes below HighRxt if it is. This is SetPipe of RFC 6675, section 4,
applied to the union of the blocks, so overlapping and nested blocks are
handled. Each hole is one run of bytes for which IsLost gives the same answer,
so no per-segment approximation is made. The checker asserts that pipe is never
negative, never exceeds ``snd_max - snd_una`` and equals it when the
scoreboard is empty.

An RTO during recovery sets ``recover`` to ``snd_max`` and ends recovery, and
neither the third duplicate ACK nor the scoreboard starts a new recovery until
an ACK passes ``recover`` (RFC 6675, section 5.1). The scoreboard is kept and
HighRxt goes back to ``snd_una``. The sender then walks from ``snd_una`` under
slow start as after any RTO, but moves ``snd_nxt`` over every SACKed block and
cuts each segment at the next block, so no SACKed byte is sent again.

Released slots
""""""""""""""

``tx_acked`` reports ``una_slot``, the first slot not wholly acknowledged, so
every slot before it (modulo the ring size) may be reused. Slot ends are known
only for the slots that the sender has passed, and two are tracked: the end of
slot ``nxt_slot - 1``, which is ``snd_nxt - nxt_slot_offset``, and one mark
set when the sender finishes a slot and no mark is pending. An ACK at or
beyond either moves ``una_slot``. While a connection sends without pause the
reports therefore come about once a round trip, in steps of the slots sent in
that time. The ring must hold at least two windows of slots.

Timers
^^^^^^

Each operation issues at most one timer command. The choice is, in order: the
keepalive arm of an open or a keepalive expiry, an RTO arm (first segment
outstanding, restart after a new ACK, or re-arm after a timeout), a persist
arm, an RTO cancel. A cancel that loses is done by clearing ``rto_armed``
only, and an expiry of a timer whose armed bit is clear is ignored. An arm that
loses keeps the connection ready, so a later operation arms it. Every delay is
clamped to the range 1 to 2^30 - 1 microseconds that the timer takes. The
delayed-ACK timer is never armed here. Its expiry makes an ACK owed.

Retransmission timeout
""""""""""""""""""""""

An RTO expiry with ``rto_armed`` set and data outstanding counts
``retx_count``. An expiry that finds ``retx_count`` at ``retx_limit`` (or at 15, the
counter's top) drops the connection (RST, DOWN, EVT_RETX_LIMIT), so the segment has
been retransmitted ``retx_limit`` times. Otherwise ``ssthresh`` becomes max((``snd_max`` -
``snd_una``) / 2, 2 * MSS) on the first expiry and is held on later expiries of
the same data (RFC 5681, section 3.1), ``cwnd`` becomes one MSS, fast recovery
ends as described under Loss recovery, the backoff goes up by one, the RTT timing is cancelled,
``snd_nxt`` goes back to ``snd_una`` and ``nxt_slot`` to ``una_slot``, the
slot cache of the connection is cleared, and the RTO is armed with the new
backoff. The next operations walk the slots again from ``una_slot``. A slot
whose length is not larger than the offset is skipped with one operation, so
``una_slot`` may lag behind ``snd_una``. An ACK above the rewound ``snd_nxt``
(the peer had the data and only its ACKs were lost) moves ``snd_nxt``,
``nxt_slot`` and ``nxt_slot_offset`` up to the new ``snd_una``, so no later
segment starts below the peer's receive edge.

Persist and keepalive
"""""""""""""""""""""

With a zero window and data waiting or outstanding, the persist timer is armed
with ``persist_min_us`` shifted by ``persist_shift`` (clamped to
``persist_max_us``). Its expiry sends a probe, a pure ACK with sequence number
``snd_una - 1``, shifts the interval and re-arms. A non-zero window ends it.
While the window is zero the RTO is not armed, and an RTO expiry only cancels
it. A peer that keeps answering the probes is therefore never dropped for the
retransmission limit, and data owed to it (a slot with an R2T, for example)
waits in the transmit ring. The ACK that opens the window runs the send
decision in the same operation and re-arms the RTO for data still outstanding.
No segment reaches past ``snd_una + snd_wnd``, which the checker asserts on
every data descriptor.

The keepalive timer is armed at open with ``keepalive_idle_ms * 1000``. At its
expiry the idle time ``now_us - last_rx_us`` is compared with the idle setting.
A connection that heard from the peer re-arms for the rest. A connection idle
long enough with nothing outstanding sends a probe (sequence ``snd_una - 1``)
and re-arms with the interval. After ``keepalive_probes`` probes without an
answer it is dropped (RST, DOWN, EVT_KEEPALIVE). Because ``now_us`` has 32
bits, idle times above about 71 minutes are cut to that.

Closing and dropping
^^^^^^^^^^^^^^^^^^^^

CONN_FIN sets ``fin_requested``. When all data up to ``stream_end`` has been
sent, a FIN segment with sequence ``stream_end`` is sent, ``snd_nxt`` and
``snd_max`` become ``stream_end + 1`` and the state becomes FIN-WAIT-1 (or
LAST-ACK after a peer FIN). A rewind resends the FIN in the same way. The ACK
of the FIN moves FIN-WAIT-1 to FIN-WAIT-2, and CLOSING or LAST-ACK to CLOSED
with EVT_CLOSED. A peer FIN (``fin_received``) moves ESTABLISHED to
CLOSE-WAIT, FIN-WAIT-1 to CLOSING and FIN-WAIT-2 to CLOSED with EVT_CLOSED. The
unit keeps no TIME-WAIT. After both FINs, the ACK of the peer's FIN is still
sent.

CONN_DROP, from firmware or erl, on a live connection sends a RST with ACK, sets
DOWN and reports EVT_DROPPED in the operation that queues the RST, which may be a
later one when no descriptor slot is free. Firmware and erl therefore learn of the
drop only after the RST has been queued. A CONN_DROP of erl on a connection that is
no longer live is answered with EVT_DROPPED at once. The retransmission and
keepalive limits report their event in the operation that decides the drop.
CONN_STOP sets DOWN and
CONN_CLOSE sets CLOSED, both without a segment. ``conn_down`` on ``rx_event``
(a RST from the peer) sets DOWN. A connection that is DOWN or CLOSED sends
nothing and ignores ACKs and expiries until it is opened again. A RST that still
waits for a descriptor slot when CONN_CLOSE is carried out is not sent, because
firmware may rewrite the configuration once the connection is closed, and the
close reports the EVT_DROPPED of that drop.

Frames that were queued or staged before the stop must not leave either. The
scheduler keeps a halt bit per connection. It is set when CONN_STOP, CONN_DROP
or CONN_CLOSE enters the command queue of firmware or erl, again when the
command is issued, on ``conn_down`` and when the unit drops the connection
itself, and it is cleared when CONN_OPEN is issued. The MAC stage drops every
frame of a halted connection that has not started, apart from a RST, in the
way it drops a pure ACK that is no longer owed, so its staging space is freed
and its departure is counted. A frame whose first beat is on the port when the
halt is set leaves whole. The fetch stage writes back no data digest for a
halted connection. A command of erl waits behind a firmware command of the
same connection in the scheduler, so a stop of erl never overtakes an open.

Because queued frames are dropped, the peer's receive edge can lie below
``snd_max``, and RFC 5961, section 3.2, has the peer take a RST only at that
edge. The MAC stage therefore keeps, per connection in a register file macro,
the end of the data and FIN that have left (32 bits), written as each such
frame starts and read as the next frame of the queue is taken. A RST goes out
with that edge as its sequence number, or with ``snd_una`` when nothing of the
current use has left.

Uses of a connection
""""""""""""""""""""

The scheduler counts the CONN_OPEN commands of each connection modulo four, as
pdutx does. pdutx stamps each hint with its count, and tcptx stamps each
``tx_acked`` report. A hint whose count is one below the connection's count
belongs to an earlier use (the slot writer of pdutx can still post it after the
close and the open) and is dropped without an operation. A hint whose count is
one above waits at the head of the hint queue until the open has been issued
here. pdutx drops a ``tx_acked`` report of an earlier use in the same way.

Raw frames
^^^^^^^^^^

A ``raw_frame`` is read from DRAM into the staging buffer and sent as it is,
with no header, checksum or padding. Raw frames share the fetch stage with
segments, which go first.

Headers
^^^^^^^

The header comes from the configuration: Ethernet with ``remote_mac`` as
destination and ``local_mac`` as source (most significant byte first on the
wire), an 802.1Q tag with ``vlan_tci`` when ``vlan_present`` is set, then IPv4
(version 4, IHL 5, ``traffic_class`` as TOS, DF set, ``hop_limit`` as TTL, the
low 32 bits of the addresses) or IPv6 (``traffic_class``, ``flow_label``,
``hop_limit``). The TCP header carries the ports, the flags, and the options
NOP, NOP, timestamps, then NOP, NOP, SACK, so its length is always a multiple
of four.

Messages
^^^^^^^^

=================== ====== =========================================================
Port                Dir    Content and rules
=================== ====== =========================================================
``ack_fields``      in     queued (four entries) and held as described under ACK
                           processing
``rx_event``        in     ready always high, sets the event bits
``timer_expiry``    in     ready always high
``tx_hint``         in     queued (two entries), copied into the slot cache, dropped when
                           it carries the open count of an earlier use
``slot_writes``     in     one bit per connection: while set, the connection's slot
                           reads and digest write-back wait
``conn_cmd``,       in     queued (two entries each)
``erl_cmd``
``raw_frame``       in     queued (two entries)
``tx_prefetch``     in     ready always high, starts an early payload read
``timer_cmd``       out    queued (four entries), RTO, persist and keepalive only
``event_out``       out    EVT_DROPPED, EVT_RETX_LIMIT, EVT_KEEPALIVE, EVT_CLOSED,
                           queued (four entries) behind one slot per connection
``tx_acked``        out    ``acked_slot`` is the first slot not wholly acknowledged, with
                           the open count of the connection
``tcp_tx``          ctx    owner, whole-word read and write-back per operation
``tcp_rx``          ctx    read once per frame at departure
``conn_cfg``        ctx    read once per operation
``dma_rd``          dma    slot reads (tag 0, region TX_RING), payload reads (tag 1,
                           region TASK_BUFFER, also for data in the sense or control
                           areas), raw frames (tag 1, region FW_RING) and early
                           payload reads (tag 2, region TASK_BUFFER), which go
                           first
``dma_wr``          dma    data digest write-back, one 8-byte write per slot
MAC transmit        out    frames without FCS, ``tuser`` held low
=================== ====== =========================================================

No queued input is accepted during reset or in its first cycle, and no
operation is issued before ``cfg.init_done``. While ``cfg.stop`` is set, no
service operation is issued, so no new segment is built. ACKs and commands are
still processed.

Errors
^^^^^^

A frame whose payload or raw frame read got an AXI error response is dropped
at the MAC stage before its first beat, so no byte of the failed read is
offered on ``m_axis_tx``. This works because the TCP checksum is in the header,
so the whole payload has been read before the frame starts. A dropped segment
is handled like a lost one. The sender state is not changed, the sequence edge
used for the RST of a drop does not move, and the data would be sent again
after an RTO. A dropped raw frame is counted by ``raw_sent`` as if it had been
sent. An AXI error on a slot read leaves the slot out of
the cache and does not wake the connection, so the read is tried again only on
its next event (an ACK, a hint or an expiry), never in a loop. dma reports both errors to firmware. An
error on a raw frame is reported with connection 0 and changes no connection. An error on a payload or
slot read is reported with its connection, which the block then stops itself. The data digest
write-back completion is not checked.

Reset
^^^^^

Reset clears every queue, the event bits, the ready vector, the frame count zero bits,
the pipeline valid bits, the staging reservation, the slot cache valid bits, the
halt bits and the open counts.
The context words are not touched, so every connection must be opened again.
Frames in the staging buffer are lost. ``busy`` is high while any event bit,
queue, operation, slot read, staging frame or output is pending.

Recovery tests
^^^^^^^^^^^^^^

Two unit tests check loss recovery. You run them with ``make test
TEST='tcptx_re*'``.

``dv/unit/tcptx_recovery`` drives the ACK stage alone with random ACKs
(duplicates, steps forward, old ACKs, window changes, folded runs of up to
seven repeats, and in the SACK runs up to four blocks in random order, some of
them stale). Its reference sender applies RFC 5681, 6582 and 3465 one ACK at a
time, or RFC 6675 in the SACK runs, and merges the blocks into its own
scoreboard by the rules of SACK scoreboard above, with lists and insertion.
After every operation it compares ``snd_una``, ``cwnd``, ``ssthresh``,
``recover``, ``in_recovery``, ``retx_pending``, ``dupacks``, ``bytes_acked``
(RescueRxt in SACK recovery), ``rxt_len``, the scoreboard, the window with
limited transmit, and whether the cursor lies below the highest block and the
rescue may go. It also feeds ``cw_tcptx_pipe`` from the ACK stage and compares
pipe with its own SetPipe, which merges the blocks into disjoint sequences and
walks the holes between them. A retransmission of up to one MSS from
``snd_una`` is sent now and then during recovery, and in SACK recovery HighRxt
also moves up as NextSeg would move it, RescueRxt follows the first
retransmission up to ``recover``, and now and then a rescue sets RescueRxt to ``recover``. After
every operation it also compares IsLost of the first unSACKed byte at or above
HighRxt, over the union of its blocks, with the one the pipe estimate gives the
hold stage. The two must agree when the blocks are disjoint, and the design may
only see the hole lost sooner when they overlap or touch.

``dv/unit/tcptx_retransmit`` runs the context pipeline with models of the
context stores, the slot cache and its loads, the scheduler, the timer and a
peer that acknowledges every segment (with SACK blocks, most recent first, in
the SACK runs). First transmissions are lost on a fixed pattern, some in pairs.
In the zero-window runs the peer closes its window for 90,000 or 300,000
cycles and announces the reopening with a window update. The test checks that
new data follows ``snd_max`` exactly, that no segment passes the peer's window,
that a probe carries ``snd_una - 1`` and goes only into a closed window, that no
connection event (such as a drop) is raised, that no retransmission reaches
above ``snd_max``, that the third duplicate ACK and every partial ACK that
NextSeg has not covered are followed by a retransmission from the ACK before
any new data, that every data segment names the slot and slot offset of its
sequence number, carries that slot's contents and sets PSH exactly at the slot
end, and that the peer ends up with the whole stream. The context pipeline
checker is bound in this test too. In the SACK runs
recovery also starts when the reported ranges show ``snd_una`` lost, no
retransmission in recovery starts below HighRxt, and no retransmission, in
recovery or after a timeout, resends a byte of the lowest four ranges that the
peer has reported. The ``sack_holes`` run loses every fifth first transmission,
and some of the following ones too, so that a window holds several holes, and
uses a path delay of 100 cycles each way, so that enough data is SACKed above
its holes for IsLost to find some of them lost. The
``sack_tail`` run loses nothing on the fixed pattern in its last 100 slots, so
the window grows again, and then loses the first segments of the eighth and
seventh slots from the end and the last segment of the stream. Recovery starts
on the holes, and the last segment, above every SACKed byte, can only come back
by the rescue or a timeout. The run uses a path delay of 200 cycles each way,
so the window holds the whole tail when recovery starts, and requires a rescue.
Every rescue must end at the highest byte sent, follow an ACK above RescueRxt,
come once per episode and leave HighRxt where it was, and a partial ACK below
RescueRxt must not be followed by a retransmission from the ACK. Note that a
last segment lost with no segment behind it starts no recovery, so there RFC
6675 gives no rescue and the RTO recovers it. The ``sack_digest`` run repeats
the tail pattern with pairs of losses and data digests on. Its slot model
writes the digest into the ring once the first transmission has passed the
slot end, and every retransmission that reaches the digest must carry that
digest. The ``sack_rescue_bound`` run loses every fifth first transmission, and
often the one after it, so that retransmissions from ``snd_una`` run past
``recover`` into data first sent during recovery. The context pipeline checker
asserts in every run that RescueRxt never lies above ``recover`` in SACK
recovery. In the ``sack_stall`` and ``newreno_stall`` runs the timer queue
reports full in 30% or 50% of the cycles at random, which stalls the last
stage.

========================= ===================================================
Run                       Result (``make test TEST='tcptx_re*'``)
========================= ===================================================
tcptx_recovery, 5 runs    pass, 40,888 to 41,259 ACKs each, 1,905 to 2,317
                          recoveries, 910 and 970 of them from the scoreboard,
                          1,588 to 3,097 limited transmit windows, 20,000 pipe
                          checks each, in the SACK runs 9,189 and 9,293 with a
                          lost hole, 7,582 and 7,649 kept blocks, 836 and 835
                          boards cut to four blocks, 471 and 527 partial ACKs
                          below HighRxt, 823 and 877 rescues ready, 72 and 80
                          rescues sent, 12 partial ACKs each below RescueRxt,
                          8,462 and 8,569 checks with the cursor hole lost,
                          no board with overlapping blocks
tcptx_retransmit, 12 runs all pass, 9 to 56 fast retransmits, 0 to 75
                          retransmissions after partial ACKs, 1 to 27 by
                          NextSeg in the SACK runs, 1 timeout in
                          ``sack_holes``, 4 probes in ``zero_window``, one
                          rescue and no timeout in ``sack_tail``, one rescue
                          and 11 retransmissions that carry the data digest
                          in ``sack_digest``, 19 timeouts and 24 NextSeg
                          retransmissions in ``sack_rescue_bound``
``*_stall``, 2 runs       pass, 21 timeouts and 10 NextSeg retransmissions
                          in ``sack_stall``, 28 fast retransmits in
                          ``newreno_stall``
========================= ===================================================

Stop and reuse tests
^^^^^^^^^^^^^^^^^^^^

``dv/unit/tcptx_reuse`` runs the whole unit with models of the context
stores, DRAM (reads take their data as the request is taken), the slot writer
of pdutx (each slot is written to the ring as its hint is taken, and
``slot_writes`` stays set for 10 to 50 cycles), and a peer that acknowledges
the data in order. The MAC takes a beat in 85% of the cycles. The bench fails
any frame that leaves with ``tuser`` set. Each connection
runs a series of uses of its index, each with a new ISS, new ports, and its own
VLAN tag and digest settings chosen at random. A use other than the last is
stopped after 1,500 to 6,000 cycles by erl CONN_STOP, erl CONN_DROP, firmware
CONN_STOP or firmware CONN_CLOSE, while the MAC is held for 300 to 2,100
cycles, so frames of the connection wait in the staging buffer. Up to two slots
that the slot writer had started are posted only after the next CONN_OPEN has
been taken. The bench waits for EVT_DROPPED after a drop, closes the
connection and opens it again. It reads two counts from the unit for its report
only: the frames that the MAC stage drops for a halt and the hints dropped as
stale.

The peer identifies the use of every frame by its port. It fails the run when a
frame of a stopped use starts more than four cycles after the stop was taken
(the RST of a drop is allowed once, and only at the peer's receive edge), when
a frame does not carry the VLAN tag of
its use, when a payload byte differs from the use's own stream of BHS, header
digest, data, pad and data digest (digests computed by the bench), when a
segment leaves a hole, and when the last use does not deliver its whole stream.
In the inbound runs the peer also sends a 10-byte segment on every connection of
its last use at a fixed interval, which reaches the unit as an ACK entry that
repeats the peer's last ACK, while the PDUs are posted 38 cycles apart. These
runs fail when a hint waits more than 200 cycles for ``tx_hint.ready``.
In the read error runs, each use other than the last is stopped in another
way. The next payload read of the connection is answered with SLVERR on its
first beat, which carries 0xee in every byte. erl CONN_STOP follows 200 to
1,500 cycles after the error response, so that frames of the connection reach
the MAC stage before the halt. From the error on, the peer accepts holes in the
stream of the use. These runs also fail when the number of frames that the MAC stage drops for a read error
differs from the number of failed reads. Two raw frames of 100 bytes are
queued at the start, and the read of the first gets SLVERR. The run fails
unless exactly the second leaves the MAC, byte for byte, and ``raw_sent``
counts both.
In the stall runs the ready of the timer, event and release queues is drawn
again in 3% of the cycles, and is low after a draw with a chance of 40% or
80%. The queues fill, so the context pipeline stops with operations waiting
behind its last stage.
The ``events_held`` run holds ``event_out`` for good, so the event queue fills
with the answers to erl's drops. It fails when a command of firmware or erl is
not taken within 1,000 cycles, when an event leaves while the output is held,
or when any connection does not get exactly one ``EVT_DROPPED`` per drop once
the output moves again.

===================== ======================================== ====================================
Run                   Stimulus                                 Result (``make test
                                                               TEST='tcptx_reuse'``)
===================== ======================================== ====================================
``stop_reuse``        4 connections, 12 uses, rings of 8       pass, 511 frames, 44 stops, 139
                      slots, 40 PDUs a use                     frames of stopped uses dropped, 39
                                                               of 48 late hints dropped
``stop_reuse_busy``   8 connections, 8 uses, rings of 16       pass, 700 frames, 56 stops, 107
                      slots, 60 PDUs a use                     frames dropped, 41 of 52 late hints
                                                               dropped
``ring2``             4 connections, one use, rings of two     pass, 1,375 frames
                      slots, 300 PDUs
``ring2_reuse``       4 connections, 12 uses, rings of two     pass, 547 frames, 44 stops, 29
                      slots, 40 PDUs a use                     frames dropped, 42 of 47 late hints
                                                               dropped
``inbound``           one connection, one use, rings of 16     pass, 401 frames, 3,570 inbound
                      slots, 400 PDUs, a segment in every 8    segments, longest hint wait 0 cycles
                      cycles
``inbound_many``      4 connections, one use, rings of 16      pass, 802 frames, 6,524 inbound
                      slots, 200 PDUs, a segment on each       segments, longest hint wait 36 cycles
                      connection every 16 cycles
``stall_busy``        as ``stop_reuse_busy``, outputs stalled  pass, 709 frames, 56 stops, 101
                      40% of the time                          frames dropped, 47 of 59 late hints
                                                               dropped
``stall_heavy``       as ``stop_reuse_busy``, outputs stalled  pass, 698 frames, 56 stops, 102
                      80% of the time                          frames dropped, 48 of 62 late hints
                                                               dropped
``stall_inbound``     as ``inbound_many``, outputs stalled     pass, 803 frames, 6,558 inbound
                      40% of the time                          segments, longest hint wait 32 cycles
``events_held``       ``event_out`` held for good, 12 drops  pass, every command taken, 12
                      of connections that are not live, 40     ``EVT_DROPPED`` after the output
                      ``CONN_UPDATE``, a stop and a close      moves again
``read_error``        4 connections, 6 uses, rings of 8        pass, 503 frames, 20 failed payload
                      slots, 40 PDUs a use, read error stops   reads, 20 frames dropped for them,
                                                               one raw frame dropped, 2 counted
``read_error_busy``   8 connections, 4 uses, rings of 16       pass, 651 frames, 24 failed payload
                      slots, 60 PDUs a use, read error stops,  reads, 24 frames dropped for them,
                      outputs stalled 40% of the time          one raw frame dropped, 2 counted
===================== ======================================== ====================================

Completion latency
^^^^^^^^^^^^^^^^^^

Before the early payload reads, ``make test``, run ``top/perf``, measured 183
cycles from a backend completion to the first Data-In payload byte at the MAC,
against the 120 cycles of the specification. A trace of that run gives these
steps, in cycles after the completion doorbell:

=========================================================== =============
Step                                                        Cycle
=========================================================== =============
completion queue read issued                                2
completion entry back from DRAM                             40
task engine takes the completion, ``tx_prefetch`` sent      41, 43
pdutx takes the work, context read, slot built              44, 54, 57
slot and status ring copy written, both B responses back    59 to 92
``tx_hint`` taken, ``OP_HINT`` issued                       93, 94
context read back, segment descriptor out                   99, 109
payload read issued, first beat back                        112, 151
frame record to the MAC stage                               162
first frame beat, first Data-In byte                        175, 183
=========================================================== =============

With the early payload read and the rest of the current design, ``make test``,
run ``top/perf``, measures 115 or 116 cycles for each of its 64 samples, within
the 120 cycles of the specification.

Measured in the unit harness
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The scratch harness drives the unit with models of ctx (2 to 4 cycle
responses, 20% stalls), dma (30-cycle read latency), the peer, pdutx and the
timer, and checks every frame with an independent parser (IPv4 and TCP
checksums, payload bytes against a reference stream with its own CRC32C
digests, window, MSS, SACK and timestamp fields).

======================================================== ===========================
Case                                                     Result
======================================================== ===========================
8192-byte PDUs with both digests, MSS 8960, steady state 98 to 99% of open MAC
                                                         cycles carry data
hint to the first MAC beat, idle connection, 4 KiB data  94 to 102 cycles
32 ACK entries on one connection, back to back           32 cycles
32 ACK entries alternating over four connections         128 to 138 cycles
======================================================== ===========================

Not built yet
^^^^^^^^^^^^^

* Lean ACK stages. The five ACK stages still carry every send context field
  that one of them reads or writes. Only the nine early fields wait in the
  held store instead, and the send decision stages and the queues around the
  pipeline are lean.
* The rescue retransmission is produced by one unit run (``sack_tail``). No
  top-level run is known to produce one.
* SACK blocks on data segments. They are always sent on a pure ACK instead.
* TIME-WAIT, and keepalive idle times above about 71 minutes.
* The slot cache holds two slots per connection. Slots that pdutx posts further
  ahead are read from DRAM. In a ring of two slots the entry of the slot just
  finished stays pinned as the slot after the next one, so the hint of its new
  contents is not kept and the slot is read from DRAM.
