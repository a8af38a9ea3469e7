TCP receive
~~~~~~~~~~~

``cw_tcprx`` checks every received segment against the connection's receive
context, delivers the in-order payload to pdurx and tells tcptx what it has to
acknowledge. It owns the TCP receive context. rxparse sends a segment
descriptor only after the frame's checksum verdict, so nothing that tcprx
commits can come from an unverified frame.

Bytes that arrive above a hole are written to the connection's reassembly
area in DRAM and described by up to four out-of-order blocks in the receive
context. When a segment closes the first hole, the bytes from the old
``rcv_nxt`` to the end of the block are read back and delivered to pdurx
through the same ``rx_chunk`` port (the drain).

Pipeline
^^^^^^^^

Segments (``rx_segment``), connection commands (``conn_cmd`` from firmware and
``erl_cmd`` from erl) and drain reports from the unit's own drain enter one
pipeline and are handled in the order they are taken. A waiting report is taken
first, and a command of firmware goes before one of erl. Each item reads three
context entries of its connection: the receive context (owner port), the send
context (for ``snd_max`` and ``last_ack_sent``) and the connection
configuration. All three reads are offered in the cycle the item is taken,
and a read that ctx does not take at once stays offered from the issue stage.
A write-back waits in the receive port's request register and goes ahead of
any read, and a read is offered only while no write-back waits, so no read
ever passes a queued write-back. The item then passes three decision stages,
with every 32-bit sequence compare in a stage of its own, and commits from the
third: the new receive context is written back and every message of the item
is queued in the same cycle.

A command of firmware is taken into a one-entry command register whenever the
register is empty, without waiting for the pipeline, and the register passes it
on to the entry. While the register holds a command, segments are not taken,
so a segment taken after a command is handled after it. CONN_FIN and
CONN_UPDATE change nothing in the unit. They are taken in any cycle, even with
the register full, and dropped. Firmware waits for its commands to be taken,
and the receive path can wait for firmware (pdurx waits for task, and task for
the exception queue), so the take of a command must never wait for the pipeline.

The ``rate`` run reports the cycles from the take of a lone in-order segment
to its commit, taken as the cycle before its ACK fields leave. With the
testbench's context model it measures 8 cycles. That run was not made on the
RTL before the take-cycle reads and the three-stage decision, so the gain has
not been measured.

The fields that only the ACK fields carry (window, TSecr and the SACK blocks)
do not pass through the decision stages. They wait in a queue from the take
and rejoin the segment at its commit. The waiting items, the context responses,
these fields and the ACK fields queue sit in register file macros, although
each is below the flop limit of the RAM wrapper. The request register holds
no copy of its write-back. It points at the newest or the second newest entry
of the write-back history, because no third item can commit while a
write-back waits.

At most four items are in flight from entry to commit, and segments and
commands enter only while fewer than three are, so the last place always stays
free for a drain report. A stored segment can wait at commit for a report
place (see Drain), and a place is given back only when its report enters the
pipeline, so without that place a full pipeline could wait on itself. An item waits at the
join before the decision stages while an older item of the same connection is
still deciding, so the decision always starts from the newest context. A read
may be accepted by ctx before the write-back of an older item of the same
connection. The last four write-backs are therefore kept in a history, and the
newest matching entry replaces the read data. Four entries cover every
write-back that a read can miss, because a read waits behind at most one
queued write-back and three older items in flight.

The entry ports take an item every cycle while ctx takes the reads at once,
and every second cycle otherwise. Items of different connections follow each
other without a stall. The interlock holds a segment until the older segment
of its connection has committed. The out-of-order block network
(``cw_tcprx_blocks``) runs alongside the three decision stages, so the
out-of-order path adds no stage. The measured intervals are in the
Verification section.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``cw_tcprx``
     - entry, context reads, join with forwarding, commit, report queue
   * - ``cw_tcprx_reassembly``
     - open job counts, extent credits, and the expander, writer and drain below
   * - ``cw_tcprx_decide``
     - classification, trimming, ACK decisions and the new context
   * - ``cw_tcprx_blocks``
     - out-of-order block network and the byte ranges to write
   * - ``cw_tcprx_expand``
     - jobs into frame store reads and DRAM write requests, cut at the area end
   * - ``cw_tcprx_deliver``
     - frame store reads, frame releases and the ``rx_chunk`` arbiter
   * - ``cw_tcprx_write``
     - 8-byte to 16-byte packer, ``dma_wr`` requests and completions
   * - ``cw_tcprx_drain``
     - extent queue, ``dma_rd`` requests and the 16-byte to 8-byte unpacker

Acceptance
^^^^^^^^^^

Each segment is classified in this order. The first rule that matches
decides.

====================================================== ======================== ==================
Condition                                              Action                   Drop counter
====================================================== ======================== ==================
connection not ESTABLISHED or CLOSE-WAIT               drop                     DROP_OUT_OF_WINDOW
timestamps agreed, no TSopt, no RST                    drop silently            DROP_PAWS
TSval older than TS.Recent, no RST (PAWS)              ACK, drop                DROP_PAWS
not acceptable, RST                                    drop silently            DROP_OUT_OF_WINDOW
not acceptable, neither RST nor SYN                    ACK, drop                DROP_OUT_OF_WINDOW
RST with SEG.SEQ = RCV.NXT                             connection down          none
RST elsewhere in the window                            challenge ACK, drop      none
SYN, in the window or not                              challenge ACK, drop      none
ACK bit clear                                          drop                     DROP_BAD_HEADER
SEG.ACK above ``snd_max``                              ACK, drop                DROP_OUT_OF_WINDOW
otherwise                                              accepted                 none
====================================================== ======================== ==================

Acceptability is the test of RFC 9293, section 3.10.7.4, with RCV.WND =
``rcv_adv - rcv_nxt`` and a segment length that counts SYN and FIN. The
timestamp rules are those of RFC 7323, sections 3.2 and 5.3. The RST and SYN
rules are those of RFC 5961, sections 3.2 and 4.2, so a SYN gets a challenge
ACK wherever its sequence number lies. Challenge ACKs are not rate-limited.
The idle rule of RFC 7323 for TS.Recent older than 24 days is not applied.

An accepted segment always sends its ACK fields to tcptx. Its payload is
trimmed at the front to ``rcv_nxt`` and at the tail to ``rcv_adv``. In
CLOSE-WAIT the text of an accepted segment is ignored. In ESTABLISHED the
trimmed payload takes one of three paths:

======================================================= ==================================
Segment                                                 Path
======================================================= ==================================
starts at or below ``rcv_nxt``, reaches no block, no    direct: read from the frame store
drain running                                           and sent to pdurx
starts at or below ``rcv_nxt`` and reaches a block, or  stored in order: written to DRAM,
a drain is running                                      ``rcv_nxt`` moves, drain extent
starts beyond ``rcv_nxt``                               stored ahead: written to DRAM,
                                                        blocks updated
======================================================= ==================================

A FIN is accepted only on the direct path, with no block open, when the whole
payload fits and its own sequence number is inside the window. A FIN beyond
``rcv_nxt``, above a hole or behind a running drain is ignored (its data is
handled normally), so the peer sends it again and it is taken once the stream
below it has been delivered.

TS.Recent takes SEG.TSval when SEG.TSval is not older than TS.Recent and
SEG.SEQ is not above ``last_ack_sent`` of the send context (RFC 7323, section
4.3).

Acknowledgements
^^^^^^^^^^^^^^^^

tcprx decides what is owed and tcptx sends it. The rules are:

* ``force_ack`` for a PAWS failure, an unacceptable segment (which includes a
  duplicate, a keepalive probe at ``rcv_nxt - 1`` and a probe of a closed
  window), a challenge, an ACK above ``snd_max`` and every segment with text
  that starts beyond ``rcv_nxt``, stored or dropped. tcptx clears a forced
  request only when a frame leaves whose receive context was read after the
  request.
* ``ack_now`` for an accepted FIN, a window update, in-order data that arrives
  while a block is open (it fills all or part of a gap, RFC 5681, section 4.2),
  and the second full-sized segment (payload at least the connection's MSS)
  since the last ACK. A drain report that moves the right edge past a window
  below the threshold also raises ``ack_now`` with ``window_update``.
* otherwise, for in-order data on either path, the delayed-ACK timer is armed
  with ``cfg.delack_us`` unless it is already running.

The count of unacknowledged full-sized segments restarts when ``last_ack_sent``
in the send context equals ``rcv_nxt``, that is when tcptx has acknowledged
everything. The timer is known to be running while ``delack_armed`` is set and
its deadline, kept in the context, lies in the future. Because the deadline is
compared with the time base, tcprx never depends on seeing the expiry, which
goes to tcptx.

Receive window
^^^^^^^^^^^^^^

The right edge is ``deliver_ptr + 2^reassembly_shift``. ``rcv_adv`` holds the
edge that tcprx allows, and it moves only when the new edge is at least
min(area / 2, MSS) beyond it (receiver silly window avoidance, RFC 9293,
section 3.8.6.2.2). A window update is due when the edge moves while the window
left after the segment is below that threshold. The edge follows
``deliver_ptr``, which only the direct path and drain reports move, so a
connection's advertised window shrinks while its drain runs and no byte that
waits in DRAM is ever overwritten. Out-of-order bytes are never written above
``rcv_adv``.

Out-of-order blocks
^^^^^^^^^^^^^^^^^^^

A connection holds at most four blocks (``ooo_blocks[0]`` to
``ooo_blocks[ooo_count - 1]``), each the sequence range [``left``, ``right``)
of bytes held in DRAM. Blocks are disjoint, never touch, lie above
``rcv_nxt`` and end at or below ``rcv_adv``. They are kept in recency order:
the block that holds the newest stored segment is ``ooo_blocks[0]`` and the
others keep their previous order, which is the order of RFC 2018, section 4.
Entries past ``ooo_count`` are zero.

The block network compares the trimmed segment with all four blocks at once,
as offsets from ``rcv_nxt`` so sequence wrap needs no special case. A block
touches the segment when they overlap or meet. Stage 1 forms the offsets,
stage 2 makes every compare (segment against each block, and the blocks
against each other for their order in the window), and stage 3 selects the
result with multiplexers.

============================================ =====================================================
Segment beyond ``rcv_nxt``                   Result
============================================ =====================================================
touches no block, fewer than four held       new block first, the others follow
touches no block, four held                  dropped and counted as DROP_OOO_LIMIT, the four
                                             blocks are kept unchanged
touches one block (either edge, or inside)   that block grows to the union and moves first
touches two or more blocks                   they merge with the segment into one block, first
============================================ =====================================================

A segment at or below ``rcv_nxt`` that touches blocks merges with all of them,
``rcv_nxt`` moves to the right end of the merged block, and that block leaves
the list. The other blocks keep their order.

Only bytes not already held are written. The segment is cut at every sorted
block into at most five gaps, each gap becomes one frame store read and one
DRAM write, and a gap that crosses the end of the reassembly area is cut in
two. The frame store reads wait in a 256-entry queue in commit order, so a slow
pdurx backs up into the frame store and the commit stage keeps taking segments.
A job that finds the expander idle is loaded in the cycle after its commit, and
a read that finds the queue empty is offered to the frame store in the cycle
the expander produces it, so the frame store read of an in-order segment is
offered in the cycle after its commit.
A DRAM write request is issued together with its frame store read, so no write
waits in dma for data that is queued behind a chunk that pdurx has not taken.
Byte ``s`` of connection ``c`` is written at
``reassembly_base + (c << reassembly_shift) + (s mod 2^reassembly_shift)``.
A duplicate wholly inside a block writes nothing and releases its frame at
once.

Drain
^^^^^

Each stored in-order segment queues an extent, the range from the old to the
new ``rcv_nxt``, with ``drain_active`` set in the context. An extent starts
only after every frame store delivery and every DRAM write committed before it
has finished, so pdurx sees each connection's bytes in sequence order and
never reads DRAM ahead of a write. Deliveries finish in order, and so do
writes, so each queued extent holds the number of older jobs of each kind
still open and counts them down as they finish.

The drain reads an extent in pieces of at most 256 bytes that do not cross a
256-byte boundary of the area, with up to four pieces outstanding, and each
piece is one chunk on ``rx_chunk``. The reassembly area must therefore be at
least 256 bytes (``reassembly_shift`` of 8 or more).

``rx_chunk`` changes source only between chunks. A frame store chunk goes
first, but a drain chunk that has waited behind four frame store chunks is
sent next, so neither side starves. The drain offers the first beat of a chunk
only in a cycle in which ``rx_chunk.ready`` is high, so that beat is taken in
the cycle it is offered and no drain chunk waits on the port before it has
begun. pdurx raises ``ready`` without looking at ``valid``, which this relies
on. When the last byte of an extent has been
taken, a report carries the extent's end back into the pipeline. The report
sets ``deliver_ptr``, moves the right edge as described above, and clears
``drain_active`` once ``deliver_ptr`` equals ``rcv_nxt``. Until then new
in-order bytes of the connection are stored in order and drained behind the
earlier bytes.

The extent queue has eight entries (``ExtentDepth``). When no place is left,
either because the queue is full or because every report place is taken, a new
extent that continues a waiting extent of the same connection is added to that
extent: its end moves to the new end and its job counts take the new extent's
counts. The two are then drained and reported as one. The extent at the head
is grown only while its connection is held (see Receive hold), because it
cannot start then. A head that grew with every segment would take new job
counts each time and might never start. So a sender that keeps going during a
long drain does not stop the commit stage. A new extent that finds no place
and nothing to join waits at commit.

Every open extent holds a place in the eight-entry report queue, which is
checked at commit, so a report never waits for room. A place is given back when
its report enters the pipeline, when the extent is discarded after a failed
drain read, or when it is dropped at a stop of its connection.

The unit cannot wait on itself. A report can always enter, because the
fourth place in flight is kept for it and every other entry condition depends
only on ctx. Every other wait at commit depends on a consumer outside the unit
(tcptx, the timer, firmware events, the frame store, pdurx and dma) or on the
drain, and the drain in turn waits only for pdurx, dma, report queue room,
which the places guarantee, and a receive hold, which is bounded. A segment
that waits for a place therefore commits as soon as the report in the fourth
place has entered.

A segment whose frame store read or DRAM write cannot be queued waits at
commit for room, and that room depends on pdurx and dma. pdurx can in turn
wait for tcptx to send a PDU, and tcptx for the peer's ACKs, which are behind
the waiting segment. A stored segment that waits for an extent place behind
held extents is in the same position. So once a segment has waited 4,096
cycles for room or a place, the unit sheds the payload of every segment that
needs a read or a write until room opens. A shed segment leaves the receive context as it was, sends no
event or timer command, releases its frame and is counted as
``DROP_STORE_FULL``, but its ACK fields still go to tcptx. The peer sends the
shed bytes again after its retransmission timeout. Segments without payload,
reports and commands commit as usual while shedding.

A drain read that fails on AXI delivers nothing. dma fails a reassembly burst
as a whole (every beat carries ``error``), and a piece is one burst, so the
drain drops the failed piece and every later piece of the same extent before
any of their bytes enter the unpacker. The extent gets no report, so
``deliver_ptr`` and ``drain_active`` stay as they were, and the later extents
of other connections drain as usual. dma reports the error to fw, which
stops the connection as for any AXI error in a region of one connection.

Receive hold
^^^^^^^^^^^^

The ``rx_hold`` input has one bit per connection. cw_toe raises it while the
connection's answers are backed up in pdutx (``answer_backlog``) or its errors
wait in the rx_error queue of pdurx (``error_backlog``). A held connection is
slowed down through TCP flow control rather than by stopping pdurx, which would
stop every connection.

While the bit is set, an in-order segment with payload of an established
connection takes the stored path exactly as behind a drain. Its new bytes are
written to the reassembly area, ``rcv_nxt`` advances and is acknowledged under
the usual rules, ``drain_active`` is set and an extent is queued, but
``deliver_ptr`` stays. The advertised window (``deliver_ptr`` plus the area
size, less ``rcv_nxt``) therefore shrinks with every held byte, and the peer
stops once it is closed. A FIN that comes with held payload is ignored, as
behind a drain, and the peer sends it again. Segments without payload are not
affected by the hold.

The drain starts no extent of a held connection and issues no new piece of the
active extent while its connection is held. A piece already issued completes,
so pdurx still receives at most four pieces of 256 bytes of that connection
after the bit rises. When the bit drops, the extents drain in order and their
reports move ``deliver_ptr`` and the right edge as usual. Extents of other
connections that queue behind a held extent wait for it, because the drain
runs one extent at a time.

The hold is only a hint. Whatever its value and whenever it changes, pdurx
receives the same bytes of every connection in the same order, and only the
timing differs. After the hold has stopped the drain for 16,384 cycles, one
piece (or the start of an extent) is let through, and the count starts again.
So a hold that is never dropped cannot stop a connection for good, whatever
raises it. A stop never waits for a held extent, because it drops the extents
of its own connection and does not wait for those of others.

The bit is registered at the unit's entry. The decision pipeline takes it into
stage 2 from that register, indexed by the item's registered connection, and
carries it to the commit with the path it chose. The drain looks up the bits of
the active and the head extent one cycle ahead, so no 64-to-1 multiplexer
lies on a path of the commit or the issue.

Stopping, FIN, RST and reset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

============================================ =====================================================
Event                                        Outcome
============================================ =====================================================
FIN beyond ``rcv_nxt``, above a hole or      ignored, the data is stored or delivered, a forced or
behind a drain                               immediate ACK is sent as for any such segment
RST with SEG.SEQ = ``rcv_nxt`` while holes   commits once every reassembly write of the unit has
are open or a drain runs                     completed and no chunk of the connection is half sent
                                             (see below). The blocks are discarded, ``ooo_count``
                                             and ``drain_active`` are cleared, the connection's
                                             extents and drain pieces are dropped and the state
                                             becomes DOWN. Stream bytes below ``rcv_nxt`` that
                                             have not reached pdurx are not delivered, as RFC
                                             9293, section 3.10.7.4, flushes the queues on a reset
CONN_DROP, CONN_STOP or CONN_CLOSE while a   the same wait and the same drop at commit. A report
write or drain is outstanding                that arrives afterwards finds the connection down and
                                             changes nothing
CONN_OPEN                                    accepted only when no report is queued or in flight.
                                             It waits and drops at commit like a stop only when the
                                             connection is ESTABLISHED or CLOSE-WAIT. In any other
                                             state the connection has no write, extent or piece
                                             left to deliver, because every way into that state
                                             waited and dropped at commit, and a segment of a
                                             connection in that state starts neither
reset in mid-drain or with writes open       the pipeline, the extents, pieces and reports are
                                             emptied. Bytes left in DRAM are never read, because
                                             every connection must be opened again, which clears
                                             the blocks
============================================ =====================================================

A stop does not wait for the drain. In the cycle it commits, the queued
extents of its connection are marked and later leave the queue unread, an
active extent of the connection issues no further piece, and the pieces of the
connection already issued to dma are marked. Their beats are still taken from
dma, because the read client is shared with fw, and are dropped in the
unpacker, so no byte of the connection from DRAM reaches ``rx_chunk`` from the
cycle of the stop on. Frame store chunks of the connection that committed
before the stop are still delivered. pdurx drops the chunks of a stopped
connection in any case (PDU receive, section Connection commands). Dropped
extents and pieces raise no report. A dropped extent gives its report place
back when it reaches the head of the queue, the active extent at the stop, and
an extent whose last piece was already issued when that piece leaves the
unpacker. The marks are set by connection at the stop, so a piece of the
connection issued after a later CONN_OPEN is delivered.

Two waits remain at commit. Every reassembly write of the
unit must have completed, so no DMA write of the connection is open when it is
written down. A write, however, leaves only when its frame store read does, and
that read queues behind the frame store reads of direct chunks, so a stop can
still wait for pdurx to take the direct chunks committed before it. A chunk of
the connection that pdurx has begun to take is finished first, because pdurx
parses a chunk only as a whole. That is at most 31 beats, which only pdurx can
take.

CONN_FIN and CONN_UPDATE are taken in every case.

Context
^^^^^^^

====================== ================================================================
Field                  Use
====================== ================================================================
``state``              ESTABLISHED after CONN_OPEN, CLOSE_WAIT after a FIN, DOWN after a
                       RST with exact sequence, CONN_DROP or CONN_STOP, CLOSED after
                       CONN_CLOSE
``rcv_nxt``            next sequence number expected
``deliver_ptr``        next sequence number to send to pdurx
``rcv_adv``            right edge of the window that tcprx accepts
``ts_recent``          TS.Recent
``last_ack_seq``       SEG.ACK of the last accepted segment
``ooo_count``,         out-of-order blocks, newest first
``ooo_blocks``
``unacked_segments``   full-sized segments since the last ACK, saturating at 3
``delack_armed``       delayed-ACK timer armed by tcprx
``fin_received``       a FIN has been accepted
``drain_active``       an extent of the connection has not been reported yet
``frames_accepted``    count of accepted segments, wrapping
``delack_deadline``    time at which the delayed-ACK timer falls due
====================== ================================================================

``rx_ctx_t`` in ``cw_tcprx_pkg`` has the same layout as ``tcp_rx_ctx_t``, with
``delack_deadline`` at context bits 474:443, next to ``state``.

CONN_OPEN writes a fresh context: ``rcv_nxt`` and ``deliver_ptr`` are
``irs + 1``, ``rcv_adv`` is ``irs + 1`` plus the area size, and ``ts_recent``
is ``peer_ts_recent`` from the configuration. Every other field is zero.
CONN_DROP and CONN_STOP set DOWN, CONN_CLOSE sets CLOSED, and all three cancel
the delayed-ACK timer if it is armed. CONN_FIN and CONN_UPDATE leave the context and the
timer as they are.

Fields that tcptx reads
^^^^^^^^^^^^^^^^^^^^^^^

tcptx reads ``state``, ``rcv_nxt``, ``rcv_adv``, ``ts_recent``, ``fin_received``,
``ooo_count`` and ``ooo_blocks`` when a frame starts to leave. It advertises
``(rcv_adv - rcv_nxt) >> rcv_wscale``, sends ``rcv_nxt`` as the ACK number,
``ts_recent`` as TSecr and ``ooo_blocks[0]`` to ``ooo_blocks[ooo_count - 1]``
in index order as SACK blocks, as many as fit. ctx returns
the last write accepted before the read, so the values may be one write-back
old. That is safe for each field:

* An older ``rcv_nxt`` acknowledges less than was received. The ACK debt stays,
  because tcptx owes an ACK while ``rcv_nxt`` differs from the last ACK sent.
* An older ``rcv_adv`` with the matching ``rcv_nxt`` describes an edge that was
  valid when it was written, and the edge never moves left.
* An older ``ts_recent`` is an older TSval of the peer, which PAWS at the peer
  accepts.
* An older ``state`` or ``fin_received`` delays the reaction by one frame. The
  event bits on ``rx_event`` carry the change as well.

tcprx reads ``snd_max`` and ``last_ack_sent`` from the send context. An older
``snd_max`` is smaller, so at worst a valid ACK is taken as too high and
answered with an ACK. tcptx writes ``snd_max`` back before the segment that
advanced it reaches the wire, so that does not happen in practice. An older
``last_ack_sent`` makes the TS.Recent rule stricter and leaves the segment
count higher, which can only bring an ACK forward.

Messages
^^^^^^^^

============== ======= =================================================================
Port           Dir     Content and rules
============== ======= =================================================================
rx_segment     in      segment descriptor, after the checksum verdict
conn_cmd       in      CONN_OPEN, CONN_DROP, CONN_STOP, CONN_CLOSE, and CONN_FIN and
                       CONN_UPDATE, which are dropped at the take
erl_cmd        in      CONN_STOP of each stop that erl makes
fs_read_req    out     frame store read of each delivered segment and of each gap to store
fs_read_data   in      payload beats, first byte in lane 0
fs_release     out     every frame with ``in_store`` set exactly once, after its last read has
                       ended or at its drop
rx_chunk       out     one chunk per delivered segment or drain piece, ``first`` and ``last``
                       marked
ack_fields     out     every accepted segment, window already scaled by ``snd_wscale``,
                       SACK blocks zeroed unless SACK was agreed, ``ts_present`` only with
                       timestamps agreed
rx_event       out     ``ack_now``, ``force_ack``, ``window_update``, ``fin_received``,
                       ``conn_down``, sent only when a bit is set
timer_cmd      out     TIMER_DELACK arm with ``cfg.delack_us``, or cancel
event_out      out     EVT_PEER_FIN, EVT_PEER_RST
drop           out     drop reason of each counted drop
tcp_rx         ctx     owner port, read and write-back
tcp_tx         ctx     read only
conn_cfg       ctx     read only
dma_wr         DMA     one request per gap piece, region REASSEMBLY, byte strobes only on
                       the piece's bytes, completions counted in order
dma_rd         DMA     one request per drain piece, region REASSEMBLY
============== ======= =================================================================

A descriptor with ``in_store`` clear comes from a frame that found the frame
store full. Its payload was not kept and rxparse has already released the
frame, so the segment is judged as a segment without data and its frame is
not released again. Its ACK, window, SACK blocks, timestamps and RST are taken
as from any other segment, as RFC 9293, section 3.10.7.4 asks when no data can
be accepted, and the peer sends the cut payload again. Its ACK fields carry
``payload_len`` as sent, so tcptx does not count a cut data segment as a
duplicate ACK (RFC 5681, section 2).

All messages of one item are queued at its commit, so each output carries them
in segment order. Every output may be held by its consumer. The pipeline stops
at the commit stage until every output queue has room. No input is accepted
while ``cfg.init_done`` is low or the unit is in reset. The unit takes
``init_done`` from a flop, so its first input can be taken one cycle after the
level rises. No other unit offers tcprx input in that cycle. The reassembly
base and shift and ``delack_us`` are registered in the unit too, so a change of
them reaches tcprx one cycle after the register is written.

Reset
^^^^^

Reset empties every queue, the history and the pipeline. Frames held by the
unit are not released, because rxparse is reset with it and forgets its frame
store. The context is not touched, and every connection must be opened again.

Verification
^^^^^^^^^^^^

``dv/unit/tcprx`` holds a receiver model written from RFC 9293, RFC 7323,
RFC 5961, RFC 2018 and RFC 5681. It keeps a byte map of what each connection
has received above ``rcv_nxt``, and from it derives the expected blocks in
recency order, the bytes that must be written to DRAM (each exactly once, at
its area offset), the delivered stream and the ACK values. Every stream byte
is a function of its connection and sequence number, so the monitor checks
each delivered byte in order per connection, wherever it came from. Every
context write-back is compared with the model (state, ``rcv_nxt``,
``deliver_ptr``, ``rcv_adv``, blocks, ``drain_active``). ACK fields, drops,
timer and firmware events are compared in order, and event bits in order per
connection. Models of ctx, the frame store, the DMA ports (DRAM as a byte map,
in-order completions, write strobes checked against the request) and every
consumer apply random backpressure. A write-back that stops a connection fails
the run if a DMA write of that connection is still open, and a drain beat of a
connection on ``rx_chunk`` after the cycle its stop committed fails it too.
The drain reports that were open at a stop may come or not, and each that
comes must leave the stopped context unchanged.

In the random runs the stimulus holds a connection's next segment until its
drain has been reported, so the model can apply the report in order. The
directed case ``behind_drain`` holds the DRAM reads instead and sends in-order
data while the drain waits. The hold cases change a connection's ``rx_hold``
bit only once every segment of it has committed, so the model knows the path
of each segment, and apply the reports of a held connection's extents when its
hold drops.

================ ===============================================================
Run              Purpose
================ ===============================================================
seed1            random mix of in-order, duplicate, partial, out-of-order, hole
                 fill, out-of-window, RST, SYN, PAWS, probe and FIN segments,
                 with a reset in mid-traffic
small_window     the same with a 2 KiB area, so tails are trimmed, windows
                 update and writes wrap the area
backpressure     25% ready on every output, 40% on the frame store and DMA
full_rate        every output ready, 5 us delayed-ACK timer
ooo_random_seed5 8 KiB area, other seed
ooo_random_seed6 two connections, so blocks fill up and fifth blocks drop
ooo_long         20,000 segments with a 128 KiB area
new_block        two separate blocks, then the holes filled
extend           a block grown at both edges, adjacent and overlapping
bridge           two and three blocks joined, exactly and with overlap
cover            one segment over four blocks (five write ranges)
duplicate        duplicates inside blocks move them first
close            partial fill, then the first and the last hole closed
fifth            four blocks held, two fifth blocks dropped, then growth and a
                 bridge while full
wrap             sequence numbers across 2^32 and writes across the end of a
                 2 KiB area
fin_holes        FIN above a hole and beyond ``rcv_nxt`` ignored, then taken
rst_holes        RST at ``rcv_nxt`` with two blocks open
drop_busy        CONN_DROP while a write completion is held must wait for it.
                 CONN_STOP while the drain reads are held must commit within
                 2,000 cycles, and none of the bytes read may reach
                 ``rx_chunk``
reset_drain      reset with a drain and a write outstanding, then traffic
drain_error      the first drain read of one connection fails with its beats
                 poisoned: none of its bytes and none of the rest of its extent
                 reach ``rx_chunk``, no report comes, the other connection
                 drains behind it, then the connection is stopped
behind_drain     in-order data, a block and a FIN behind a held drain
rate             segments back to back, failing above 8 cycles a segment, and
                 the drain rate, failing below 7.5 bytes a cycle
report_wait      sixteen connections each close a hole with the drain reads held,
                 so every report place is taken while fills wait at commit and
                 the pipeline is full, then the reads are released and every
                 report and fill must complete
hold_steer       in-order segments of a held connection go to DRAM with no
                 chunk, the window shrinks and ``deliver_ptr`` stays, then the
                 extents drain in order after the hold. A stop of another
                 connection then commits within 2,000 cycles while a held
                 connection's extents wait, and they drain after the hold
hold_mid_drain   the hold rises while an extent of 9,800 bytes drains: no piece
                 is issued after it takes effect and at most five pieces of
                 bytes arrive. Held on for 40,000 cycles it lets one to three
                 pieces through, and the rest arrives after it drops
hold_eight       eight connections held at once with an extent each, while
                 further segments of them and of two other connections commit
                 without waiting for an extent place
hold_random      holds raised and dropped at random on several connections
                 with in-order, overlapping, out-of-order and hole-filling
                 segments, 8 KiB area. No drop is allowed. A held connection
                 that delivers a byte fails the run
hold_random_8    the same over eight connections with a 64 KiB area and 50%
                 ready on the frame store and DMA
open_stalled     ``rx_chunk`` stopped for good with an extent queued, then an
                 open of a closed connection must commit and segments of other
                 connections must pass it, and CONN_UPDATE and CONN_FIN must be
                 taken within 1,000 cycles. Every byte comes out once
                 ``rx_chunk`` restarts
update_stalled   the same with a stop of another connection and segments
                 offered at the entry: an open fills the command
                 register, and CONN_UPDATE and CONN_FIN must still be taken
                 within 1,000 cycles. The stop and the open must both have
                 committed 1,000 cycles later, with ``rx_chunk`` still stopped
stop_stalled     ``rx_chunk`` stopped for good while connection 0 drains an
                 extent of 2,600 bytes and connection 1 has an extent queued
                 behind it. A stop of connection 1, an open of it and a stop of
                 connection 0 must each commit within 2,000 cycles, the last
                 with drain reads of connection 0 still open. Connection 0 is
                 opened again with a new extent queued behind the dropped
                 pieces. Once ``rx_chunk`` restarts, only the bytes of the new
                 openings may come out, and all of them must
cut_ack          eight descriptors of cut frames with and without payload, in
                 order and ahead of a block, some with SACK blocks, must pass
                 their ACK fields on with the length as sent and without a
                 frame release, then stored data continues the stream and the
                 RST of a cut frame takes the connection down
================ ===============================================================

The ``rate`` run of ``make test TEST=tcprx`` measured these figures, with
every output ready and a context read latency of two cycles. Over 8
connections the interval is set by the three places in flight that segments
may use:

======================================== ================================
Path                                     Interval
======================================== ================================
in-order, 8 connections, 8-byte payloads 4.63 cycles a segment
in-order, one connection                 3.97 cycles a segment
out-of-order, 8 connections              4.63 cycles a segment
out-of-order, one connection             3.97 cycles a segment
drain of 17,520 bytes                    8.00 bytes a cycle
======================================== ================================

Known limits
^^^^^^^^^^^^

The block network has not been through synthesis, so
its fit in one 2.56 ns stage is not measured.
