Cicada-TOE specification
========================

Cicada-TOE (``cw_toe``) is an iSCSI target offload engine for one 25GbE port. Firmware sets up each TCP
connection and logs the initiator in. From then on the block carries the connection: it parses received frames,
checks sequence numbers and windows, finds PDU boundaries, checks digests, places Data-Out at its buffer offset
and hands commands to the flash backend in CmdSN order. It answers with Data-In, R2T, SCSI Response and NOP-In,
which it numbers, segments, checksums and retransmits itself. Login, text, task management, logout and commands
other than READ and WRITE go to firmware through the exception queue, and firmware sends its replies through
the same transmit path.

The block holds 64 connections, 32 sessions of up to four connections each and 256 tasks. It has one clock,
``clk``, at 390.625 MHz (2.56 ns), which carries the line at 64 bits a cycle, and one synchronous active-low
reset, ``rst_n``. Every negotiated value is read from the context at run time, per session or per connection.

The layout is run at reduced sizes: 8 connections, 4 sessions and 32 tasks. These sizes are not parameters
of ``cw_toe``, because the message structs of ``cw_pkg`` take their widths from them. Instead the define
``CW_SIZE_REDUCED`` sets ``ConnCount``, ``SessCount`` and ``TaskCount`` in the package, and every unit follows.
``SIZE=reduced`` passes it to ``make lint``, ``make elab``, ``make test`` and the synthesis targets. Firmware
reads the sizes that the block was built with from ``RegSizes``. A context table keeps its full width at
reduced size, and a context struct that is narrower than its table is zero-extended into it, so the bit
positions of fields above a connection, session or task index move down with the index width.

The ports, the register map and the firmware procedures are given in the interface document (Cicada-TOE
interface). This document describes the inside of the block: its units, its context tables, the messages
between units, the DRAM structures, the ordering rules, error handling and reset.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - State it owns
   * - ``cw_rxparse``
     - Ethernet with one 802.1Q tag, IPv4 and IPv6, TCP header and options, IP and TCP checksums, connection
       lookup in two 4-way hashed tables, the receive frame store, unmatched frames to firmware.
     - frame store, connection hash tables
   * - ``cw_tcprx``
     - Sequence, window, RST and SYN checks, timestamps and PAWS, up to four out-of-order blocks per
       connection with their bytes in the reassembly area, in-order delivery to pdurx from the frame store
       and from DRAM, SACK blocks in recency order, ACK fields to tcptx, delayed or immediate ACK decision,
       zero-window probe answers.
     - TCP receive context
   * - ``cw_tcptx``
     - All sender state, the connection scheduler, segmentation, ACK processing, RTT and RTO, congestion
       control, fast retransmit with NewReno recovery and limited transmit, SACK recovery (scoreboard, pipe
       and NextSeg), probes, FIN and RST, header building, payload fetch, data digests, checksums and the MAC
       transmit port. Also sends firmware raw frames.
     - TCP send context, staging buffer
   * - ``cw_timer``
     - Microsecond time base, TCP timestamp clock and a hierarchical timer wheel for RTO, delayed ACK, persist
       and keepalive on every connection.
     - wheel slots and timer lists
   * - ``cw_ctx``
     - The context tables in SRAM macros, port arbitration, write-to-read forwarding and the init sweep.
     - every context table
   * - ``cw_pdurx``
     - PDU boundaries, BHS and AHS extraction, CRC32C digests, data placement and dispatch of every PDU.
     - PDU receive context
   * - ``cw_task``
     - CmdSN window and ordering, task table, ITT lookup, READ and WRITE fast path, R2T decisions, backend
       submission and completion, credits.
     - session sequence state, task table, ITT table, reorder rings
   * - ``cw_pdutx``
     - Data-In, R2T, SCSI Response, NOP-In, Reject and firmware PDUs, StatSN, transmit ring and status ring.
     - PDU transmit context, task transmit entries
   * - ``cw_erl``
     - Digest and format errors, Reject, connection drop, and later SNACK, recovery R2T, reinstatement and task
       reassignment.
     - recovery bookkeeping
   * - ``cw_dma``
     - The AXI4 master for every unit.
     - outstanding table, data buffers
   * - ``cw_fw``
     - APB registers, configuration, indirect context access, exception and event queues, firmware PDU and raw
       frame submission, completion doorbell, interrupts.
     - registers, queues

Each unit sits behind its own ``cw_clock_gate``. The gate is open while the unit reports ``busy``, while any
valid is high at one of its inputs, while its force bit or the global force bit is set, and during reset. A unit
therefore never misses the first transfer after it has been idle.

Registered copies of configuration fields and of ``init_done`` are clocked by the free-running clock, not by
the unit's gated clock. A copy therefore holds the value of the cycle before, whether or not the unit's clock
runs, and the input that wakes a unit is handled with the present configuration. A value formed from a copy
through further registers settles one cycle later for each register.

Library cells
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cell
     - Use
   * - ``cw_clock_gate``
     - The only latch in the design. In synthesis it is the ASAP7 integrated clock gate.
   * - ``cw_sram_1p``
     - One-port RAM without write mask, one cycle read. Maps to the ASAP7 fakeram macros in synthesis.
   * - ``cw_sram_1r1w``
     - One read and one write port. Maps to the ASAP7 fakeregfile macros in synthesis.
   * - ``cw_fifo``
     - First-word fall-through FIFO in flops, or in ``cw_sram_1r1w`` when large.
   * - ``cw_crc32c``
     - CRC32C update over 1 to 8 contiguous bytes at any lane in one cycle.
   * - ``cw_csum``
     - Ones' complement sum of a 64-bit beat with byte enables.
   * - ``cw_arbiter``
     - Round-robin arbiter whose pointer moves only when the grant is taken.

Data flow
---------

A received frame enters ``cw_rxparse``, which writes it into the frame store, parses its headers, checks its
checksums and looks up its connection. Only after the frame has ended with a good verdict does rxparse send a
segment descriptor to ``cw_tcprx``, so no unverified byte reaches any other unit. tcprx checks the segment
against the receive context, trims it to the window, reads the in-order payload from the frame store and
streams it to ``cw_pdurx`` as a chunk. It sends the ACK fields of every accepted segment to ``cw_tcptx`` and
releases the frame.

pdurx finds the PDU boundaries in each connection's byte stream, checks the digests and asks ``cw_task`` about
every header that needs a task (a SCSI Command, a Data-Out, a request that carries a CmdSN). It writes immediate
data and Data-Out at the task buffer address plus the Buffer Offset. The data of a request for firmware goes
to the task buffer of its entry from offset 0, with a header record in the last 64 bytes of the buffer, and the
data of a Login Request goes to the login slot of its connection. When a PDU has ended, its digest has passed and its DRAM writes have completed,
pdurx reports the end to task.

Some requests each ask for an answer PDU without taking a command window slot: an immediate ping is echoed
by a NOP-In, and a ping that finds its ping area busy is refused with a Reject. Such answers leave one at a time
per connection, far slower than a full frame of pings brings them. A connection whose answers back up is
therefore held back by its own receive window. pdutx raises the connection's bit of ``answer_backlog`` while
it has ``AnswerHoldItems`` (4) or more echoes, Rejects, Data-In replays or status replays queued, and pdurx
raises its bit of ``error_backlog`` while the ``rx_error`` queue holds an error of it. While either bit is set,
tcprx writes the connection's in-order bytes to its reassembly area instead of passing them to pdurx, as it does
behind a drain, so rcv_nxt moves on and is acknowledged but the delivery pointer, and with it the advertised
right edge, stays. The drain starts no extent and issues no piece of a held connection. The bytes that tcprx
had passed to pdurx before the bit rose are still parsed, and their answers can still fill the shared queues
for a while. After 16,384 cycles in which a hold alone has stopped the drain, one piece of 256 bytes is let
through, so no hold stops a connection for good, and a stop of the connection overrides the hold.

task orders commands by CmdSN per session and submits READs at once and WRITEs once all their data is placed.
The backend reads 64-byte submission entries from the submission ring in DRAM, moves the data and writes 16-byte
completion entries, then writes its new completion tail into the block's doorbell register. task fetches the
completions and hands each one to ``cw_pdutx``, which builds the Data-In and status PDUs, writes them as 64-byte
slots into the connection's transmit ring and posts a hint to tcptx as each write starts. At the same time task
sends tcptx the data address, so the payload fetch starts while the slot is being built. tcptx segments the stream, fetches headers
and payload from DRAM, computes digests and checksums in the staging buffer and sends the frames to the MAC.

Context tables
--------------

Every table has exactly one writer. The macros have one port and no write mask, so each owner performs whole
word read-modify-write through its own port. ``cw_ctx`` arbitrates all ports of one table round robin, takes one
access per table per cycle and answers every port in request order. A read accepted after a write to the same
entry returns the written data, whichever port issued the write, so no reader sees a value older than the last
write accepted. An owner that reads an entry again before its own write-back forwards its pending result
internally. Firmware reads every table and writes only the two configuration tables through the indirect access
window.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries x bits
     - Macros
     - Writer
     - Readers
   * - connection configuration (``conn_cfg_t``)
     - 64 x 768
     - 3 x fakeram7_64x256
     - fw
     - rxparse, tcprx, tcptx, pdurx, pdutx, fw
   * - TCP receive (``tcp_rx_ctx_t``)
     - 64 x 512
     - 2 x fakeram7_64x256
     - tcprx
     - tcptx, fw
   * - TCP send (``tcp_tx_ctx_t``)
     - 64 x 1024
     - 4 x fakeram7_64x256
     - tcptx
     - tcprx, fw
   * - PDU receive (``pdu_rx_ctx_t``)
     - 64 x 512
     - 2 x fakeram7_64x256
     - pdurx
     - fw
   * - PDU transmit (``pdu_tx_ctx_t``)
     - 64 x 256
     - fakeram7_64x256
     - pdutx
     - erl, fw
   * - session configuration (``sess_cfg_t``)
     - 32 x 256
     - fakeram7_64x256
     - fw
     - task, pdurx, pdutx, erl, fw
   * - session sequence (``sess_seq_t``)
     - 32 x 128
     - flops (4,096 bits)
     - task
     - pdutx, erl, fw
   * - task command (``task_cmd_t``)
     - 256 x 256
     - fakeram7_256x256
     - task
     - pdurx, pdutx, erl, fw
   * - task transmit (``task_tx_t``)
     - 256 x 128
     - fakeram_256x128
     - pdutx
     - task, erl, fw

The field layout of every table, message and DRAM structure is listed in the section on shared types at the end
of this document. After reset the init sweep writes zero to every entry of every table. No port accepts a
request before the sweep has finished, and a connection, session or task is valid only once its owner has
written it since the sweep.

Cross reads between the receive and transmit pipelines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two TCP pipelines read each other's context. Each read goes through ctx and is forwarded, so it is at most
one update old only when the other side's write is still inside its own pipeline. The table gives the reason
this is safe.

.. list-table::
   :header-rows: 1

   * - Reader
     - Field
     - Why a value one update old is safe
   * - tcprx
     - ``snd_max``
     - tcptx writes ``snd_max`` back before the segment that advanced it reaches the MAC, so a peer cannot
       acknowledge bytes that tcprx has not yet seen as sent. An ACK above the value read is answered with an ACK
       and dropped, which is the required action for an ACK of unsent data.
   * - tcptx
     - ``rcv_nxt``
     - Read when the frame starts to leave. A newer value only makes tcptx owe another ACK, because an ACK is
       owed while ``rcv_nxt`` differs from ``last_ack_sent``.
   * - tcptx
     - ``deliver_ptr`` (window)
     - The right edge only moves forward before the window is scaled, so an older value advertises a smaller
       window, never one that overruns the reassembly area. The edge the peer sees can move back by less than
       2^rcv_wscale bytes (RFC 7323, section 2.4). The newer edge is sent with the next ACK.
   * - tcptx
     - ``ooo_blocks``
     - SACK blocks are advisory (RFC 2018). An older set is still true data held by the receiver.
   * - tcptx
     - ``ts_recent``
     - TSecr echoes a value the peer sent earlier, which RFC 7323 permits while a newer segment is in flight.

No timer decision crosses the pipelines. tcptx arms and cancels the RTO against its own exact ``snd_max`` and
``snd_una``. tcprx passes ACK fields through a FIFO that tcptx drains at least once every 8 cycles, and sets the
per-connection event bits (ACK now, forced ACK, window update, FIN received, connection down), which never block.

Messages between units
----------------------

Every connection between two units is a SystemVerilog interface with modports: ``cw_msg_if`` for valid-ready
messages, ``cw_ctx_if`` for context ports, ``cw_dma_rd_if`` and ``cw_dma_wr_if`` for DMA clients, ``cw_cfg_if``
for the configuration broadcast and ``cw_level_if`` for levels (time base, ctx ready, dma idle, clock enables,
open slot writes).
A message moves on a cycle with valid and ready both high. Once valid is high, valid and the payload hold until
the transfer. Channels marked *never blocks* have their ready tied high at the consumer.

.. list-table::
   :header-rows: 1

   * - Channel
     - From
     - To
     - Payload
     - Rule
   * - ``rx_segment``
     - rxparse
     - tcprx
     - ``rx_segment_t``
     - Sent only after the frame's checksum verdict. Every frame id is released exactly once.
   * - ``fs_read_req``, ``fs_read_data``
     - tcprx, rxparse
     - rxparse, tcprx
     - ``fs_read_req_t``, ``fs_read_data_t``
     - Payload returned with its first byte in lane 0.
   * - ``fs_release``
     - tcprx
     - rxparse
     - ``fs_release_t``
     - After the last read of the segment's payload (to pdurx or to DRAM) or the segment's drop.
   * - ``rx_chunk``
     - tcprx
     - pdurx
     - ``rx_chunk_t``
     - In-order stream bytes of one connection, first byte in lane 0, only the last beat partial. A chunk
       comes from the frame store or from the reassembly area, and chunks of different connections
       interleave only at chunk boundaries.
   * - ``ack_fields``
     - tcprx
     - tcptx
     - ``ack_fields_t``
     - One entry per accepted segment, drained at one entry every 8 cycles or faster.
   * - ``rx_event``
     - tcprx
     - tcptx
     - ``rx_event_t``
     - Never blocks.
   * - ``tcprx_timer``, ``tcptx_timer``
     - tcprx, tcptx
     - timer
     - ``timer_cmd_t``
     - Arm (re-arm) or cancel one timer of one connection.
   * - ``timer_expiry``
     - timer
     - tcptx
     - ``timer_expiry_t``
     - Held, never dropped, while tcptx stalls it.
   * - ``hdr_req``, ``hdr_rsp``
     - pdurx, task
     - task, pdurx
     - ``hdr_req_t``, ``hdr_rsp_t``
     - One response per request, in order. pdurx takes no more bytes of that connection until the response.
   * - ``pdu_end``
     - pdurx
     - task
     - ``pdu_end_t``
     - Sent after the data digest and after every DRAM write of the PDU has completed.
   * - ``rx_error``
     - pdurx
     - erl
     - ``rx_error_t``
     - Digest errors, format errors and SNACKs.
   * - ``task_work``, ``erl_work``
     - task, erl
     - pdutx
     - ``tx_work_t``
     - One PDU or PDU sequence to build.
   * - ``tx_prefetch``
     - task
     - tcptx
     - ``tx_prefetch_t``
     - Sent with the completion, so the payload fetch starts early.
   * - ``tx_hint``
     - pdutx
     - tcptx
     - ``tx_hint_t``
     - Sent as the slot's DRAM write starts. The ``slot_writes`` level of pdutx keeps the connection's
       slot reads and digest write-back in tcptx waiting until the write has completed.
   * - ``tx_acked``
     - tcptx
     - pdutx
     - ``tx_acked_t``
     - Slots wholly acknowledged by the peer.
   * - ``tx_done``
     - pdutx
     - task
     - ``tx_done_t``
     - Credit return, buffer release and R2T sent.
   * - ``fw_request``, ``fw_completion``
     - task, fw
     - fw, task
     - ``fw_request_t``, ``fw_completion_t``
     - Requests are released in CmdSN order.
   * - ``fw_header``
     - pdurx
     - fw
     - ``fw_header_t``
     - Immediate Text, Task Management and Logout requests without data, with their header. They take
       no entry.
   * - ``cq_doorbell``
     - fw
     - task
     - new completion tail
     - Carries each backend doorbell write.
   * - ``fw_pdu``, ``raw_frame``
     - fw
     - pdutx, tcptx
     - ``fw_pdu_t``, ``raw_frame_t``
     - Firmware submissions.
   * - ``conn_cmd_*``
     - fw
     - tcprx, tcptx, pdurx, pdutx
     - ``conn_cmd_t``
     - Open, FIN, drop, close, stop and update.
   * - ``erl_tcptx_cmd``, ``erl_pdurx_cmd``, ``pdurx_stopped``
     - erl, erl, pdurx
     - tcptx, pdurx, erl
     - ``conn_cmd_t``, ``conn_cmd_t``, ``conn_t``
     - Connection drop and the stop handshake.
   * - ``recover``, ``fw_erl_cmd``
     - erl, fw
     - task, erl
     - ``recover_t``
     - Task end, connection down and reassignment.
   * - ``tcprx_event``, ``tcptx_event``, ``erl_event``
     - tcprx, tcptx, erl
     - erl, erl, fw
     - ``conn_event_t``
     - erl forwards every connection event to firmware.
   * - ``reject_header``
     - erl
     - pdutx
     - ``reject_header_t``
     - The rejected BHS of each ``TXW_REJECT`` on ``erl_work``, in the same order.
   * - ``rxparse_drop``, ``tcprx_drop``
     - rxparse, tcprx
     - fw
     - ``drop_reason_e``
     - Never blocks.
   * - ``dma_error``
     - dma
     - fw, erl
     - ``dma_error_t``
     - AXI error responses sorted by region. Never blocks.
   * - ``ctx_access_req``, ``ctx_access_rsp``
     - fw, ctx
     - ctx, fw
     - ``ctx_access_req_t``, ``ctx_access_rsp_t``
     - Indirect context access.

DMA clients
~~~~~~~~~~~

Every DMA request names its address, byte length, tag, region and connection. ``cw_dma`` splits requests into
INCR bursts of at most 16 beats that never cross a 4 KiB boundary and keeps at most 32 bursts outstanding. Read
data returns per client in request order as 16-byte beats aligned to DRAM, so the first beat holds the bytes from
the address rounded down to 16. A write's data is sent as the same aligned beats with strobes on the requested
bytes. A write is issued on AXI only when all its data is held, and its completion is reported to the client
after every B response has returned. Data written is used by another unit or master only after that completion.

DRAM layout
-----------

.. list-table::
   :header-rows: 1

   * - Region
     - Address
     - Contents
   * - task buffers
     - ``task_buffer_base + (task << task_buffer_shift)``
     - Data-In source and Data-Out destination
   * - sense area
     - ``sense_base + task * 64``
     - sense data of SCSI Responses
   * - reassembly areas
     - ``reassembly_base + (conn << reassembly_shift)``
     - out-of-order receive data
   * - transmit rings
     - ``tx_ring_base + ((conn << tx_ring_shift) + slot) * 64``
     - one ``tx_slot_t`` per PDU sent
   * - status rings
     - ``status_ring_base + (conn * 256 + StatSN mod 256) * 128``
     - status-bearing PDUs until ExpStatSN passes them, and after a Reject's slot the header it carries
   * - control data
     - ``control_base + conn * 32 KiB``
     - login slot at 0 (header record, data from 64, up to 8192 bytes), ping area of 16 KiB at 16 KiB
   * - backend submission ring
     - ``backend_sq_base + index * 64``
     - ``backend_sqe_t``
   * - backend completion ring
     - ``backend_cq_base + index * 16``
     - ``backend_cqe_t``
   * - firmware receive ring
     - ``fw_rx_ring_base``
     - unmatched frames

A transmit ring slot holds the BHS in wire order, the data address and length, the digest flags and the data
digest. On the wire a slot occupies 48 bytes of BHS, 4 bytes of header digest when header digests are on, the
data padded to a multiple of 4, and 4 bytes of data digest when data digests are on and the data is not empty.
The data digest is computed on the first transmission and written back into the slot, where retransmissions
find it. The header digest is always recomputed from the BHS. Every retransmission, whether after an RTO, a
third duplicate ACK, a partial ACK, by NextSeg or as the rescue of RFC 6675, reads its payload from DRAM again,
so no unacknowledged payload byte is held on chip. Its slot is read from DRAM again unless the slot cache still
holds it, and a retransmission that reaches the data digest uses a slot copy read after the digest was written
back.

The backend tag holds the epoch, the task's generation and the task index. Firmware sets a new epoch after each
reset, so a completion from before the reset is recognised and dropped.

Ordering rules
--------------

- A frame's payload leaves the frame store only after the frame's verdict.
- pdurx receives each connection's bytes in stream order and sends pdu_end only after the PDU's data digest has
  passed (or failed) and every DRAM write of the PDU has completed.
- A SCSI Command reaches task's ordering only after the whole PDU, its data digest included, has been checked. A
  command discarded for a data digest error consumes no CmdSN, so the initiator's retry with the same CmdSN is
  accepted.
- Every PDU that carries a CmdSN goes through task's ordering, as a token when it is not a SCSI command, and is
  released in CmdSN order. Immediate PDUs bypass the ordering and do not advance ExpCmdSN.
- The backend sees each session's commands in CmdSN order. A WRITE is submitted once all its data is placed,
  and later commands of its session wait behind it.
- Whenever DRAM is written and then read or handed to another master, the write completion comes first: payload
  before its Data-Out is counted, submission entry before its doorbell, slot before its read-back or data digest
  write-back. The hint may go ahead of the slot write, because tcptx sends the first transmission from the hint
  and waits on ``slot_writes`` before any DRAM access to the connection's slots.
- StatSN advances only on status-bearing PDUs, and DataSN runs without gaps within a task.
- A connection command of firmware is taken without waiting for firmware to pop the exception queue, the
  event queue or the firmware receive ring. Firmware requests of task wait in a queue with room for one
  request for every task entry and one login for every connection, and events wait in erl's queue of 256,
  four for every connection. The waits that remain are listed in the known issues, section Weaknesses.

Rules settled from the design review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- **Provisional task entries.** After a SCSI Command's header digest has passed, task checks its CmdSN and
  allocates a provisional entry, so immediate data has a buffer address while it arrives. The entry is committed
  when the data digest passes and released on a data digest error, a duplicate CmdSN or a connection drop. The
  data of a discarded command is consumed and dropped.
- **Quota counts entries.** A session's quota counts both the open window slots and the entries it retains
  after status (waiting for TCP acknowledgement or ExpStatSN). The default quota is 8, so 32 sessions never hold
  more than the 256 entries for their windows.
- **Every open slot is backed.** A window slot opens only while the free list holds more entries than the open
  slots of all sessions that have no entry yet, so each open slot has a free entry set aside and an in-window
  command waits for none. Quotas may sum above 256. The windows then share the entries, and a session
  opens fewer slots than its quota allows until entries return, and while the quotas of the running sessions
  add up past 256 no session sets aside more than 256 divided by the running sessions. Slots opened for a
  running session also leave one free entry for every session that is not running. A session starts when
  firmware writes its configuration, with the window its quota, its share and the spare entries allow (its
  own kept-back entry included, so at least one slot unless immediate requests hold that entry), and every
  PDU from then on carries that window.
- **Pings for ExpStatSN.** While a session's window is closed at ERL 1 or 2, or any session is short of
  entries, task pings (NOP-In with Target Transfer Tag ``0x80000000`` plus the connection index) every
  connection of the session whose retained entries wait only on its ExpStatSN. One ping is outstanding on a
  connection. Another is sent once a status has been sent on that connection after the last ping, or 65,536
  to 131,072 cycles after the last ping while the condition holds, so an answer that carried an older
  ExpStatSN is followed by another ping.
- **Immediate requests.** An immediate request takes only an entry that no open slot has set aside.
  An immediate ping of up to 16 KiB takes none. It is echoed from its header, and its data from the ping
  area of its connection, which a second ping with data finds busy (Reject 0x06) until the initiator's
  ExpStatSN has passed the StatSN of the first one's echo. An immediate request borrows an entry beyond the quota, up to two on each connection for requests of any kind. RFC 7143 (section 4.2.2.1) asks a target to take one immediate
  Task Management request and one other immediate request, and a Task Management request has no data segment,
  so it takes no entry and both lent entries serve requests with data. An immediate request that finds no entry to borrow is answered by
  a Reject with reason 0x06 and its data is skipped. pdurx keeps the header of an immediate request without
  data in one of two places of its connection (Task Management, and Text or Logout) until fw has room for
  it, and refuses a request whose place is taken in the same way. A NOP-Out that answers a NOP-In borrows nothing and is
  dropped when no entry is spare, because it asks for no answer. Its ExpStatSN is still taken.
- **Request storage.** A request that goes to firmware keeps its data and header record in the task buffer of
  its entry, so it never waits for storage and no small pool per connection can run out. A Login Request
  takes no entry and uses the login slot of its connection, because only one login is outstanding on a
  connection.
- **Rejects in the status ring.** A Reject takes its data from the 48 bytes that follow its slot in its
  status ring entry. pdutx writes that entry (the slot, then the rejected header) and waits for its write
  to complete before it posts the hint and writes the transmit slot, because tcptx fetches the data of a
  first transmission without waiting for the status copy. The header stays there for as long as the
  entry, so a Status SNACK can ask for any Reject that the ring still holds, and no other limit applies
  to the number of Rejects waiting for ExpStatSN. This relies on the bound on ``tx_ring_shift`` that the
  interface document gives in section DRAM structures.
- **Task end after connection down.** When a connection goes down, erl first stops pdurx for that connection.
  pdurx answers only when it has stopped and every DRAM write it issued for that connection has completed. Only
  then does task end or free the connection's tasks, so no late Data-Out byte lands in a reused buffer.
- **Backend drain after reset.** After a reset, task allocates no entry until firmware sets the backend-drained
  control bit, which it does once the backend has completed or aborted every command from before the reset and
  its DMA has ended.
- **Forced ACKs.** tcprx raises a forced ACK for an out-of-order, duplicate, unacceptable or keepalive-probe
  segment. An ACK is owed while ``rcv_nxt`` differs from the last ACK sent, a window update is due or a forced
  ACK is pending, and the forced ACK is cleared only by a frame whose receive context was read after the
  request.
- **SACK blocks and the MTU.** A data segment carries SACK blocks only when they fit within the MSS with its
  payload. Otherwise it leaves without them and a pure ACK carries them.

Rules from the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two Murphi models (chapter Protocol models, at the end of this document) were checked before the receive
reassembly and error recovery RTL was written. Every rule in their section Decisions for the specification is
part of this specification. The rules for error recovery level 1 and SNACK describe units that are not built
yet. Of the level 2 rules, the one that forgets a command not yet delivered when its connection drops is not
built (see the error recovery unit). The RTL has not been compared with the list rule by rule.
The top-level scenarios that carry the models' counterexamples are listed in the verification document.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - frame error flag, bad checksum, runt, oversize, IP fragment
     - drop and count
   * - no offloaded connection
     - firmware receive ring
   * - frame store or firmware ring full
     - drop and count
   * - segment outside the window, PAWS failure, ACK above ``snd_max``
     - send an ACK and drop
   * - RST outside the window
     - drop silently
   * - RST with exact sequence
     - connection down, event to firmware
   * - RST or SYN inside the window without exact match
     - challenge ACK (RFC 5961)
   * - fifth out-of-order block
     - drop the segment, keep the four held blocks, count, forced ACK
   * - FIN beyond ``rcv_nxt``, above a hole or behind a drain
     - ignore the FIN, keep the data, the peer sends the FIN again
   * - connection stop or RST with reassembly writes or a drain outstanding
     - the stop commits once every reassembly write has completed and no drain chunk of the connection is
       half sent. The blocks, the connection's queued extents and its drain pieces are discarded, and no byte
       of it from DRAM reaches pdurx after the stop
   * - retransmission or keepalive limit
     - RST, connection down, event
   * - header digest error
     - RST, connection down, nothing more delivered. ``EVT_HEADER_DIGEST`` is the only event of the drop
   * - data digest error
     - Reject and discard, then for the task of a Data-Out a recovery R2T for the lost range (ERL 1 and 2).
       At ERL 0 no R2T is sent for the task after the error, and once every outstanding R2T has been
       answered the task ends with CHECK CONDITION and fixed-format sense data for the iSCSI condition
       protocol service CRC error: sense key ABORTED COMMAND, ASC 0x47, ASCQ 0x05 (RFC 7143, sections 7.8
       and 11.4.7.2). A discarded Command PDU consumes no CmdSN. The recovery R2T takes the next R2TSN
       and a place in the task's R2T window (see the rule below the table)
   * - Data-Out with DataSN above 0 beyond the end of the task's Data-Out seen so far, at ERL 1 and 2
       with DataPDUInOrder and DataSequenceInOrder both Yes
     - recovery R2T for the skipped range, the Data-Out itself is placed and counted. With either key No
       the PDUs of a task may arrive in any order within the R2Ts, and nothing is a gap
   * - unsolicited data that the keys forbid: immediate data with ImmediateData=No or beyond
       FirstBurstLength, unsolicited Data-Out with InitialR2T=Yes or beyond FirstBurstLength
     - Reject with reason 0x04 and nothing placed (RFC 7143, sections 13.11 and 13.14). A rejected Command
       PDU consumes no CmdSN, as after a data digest error, so later commands wait until the initiator
       sends a command with that CmdSN again
   * - CmdSN outside the window
     - drop silently
   * - protocol error in a PDU, SNACK at ERL 0
     - Reject
   * - Status SNACK at ERL 1 and 2
     - the PDUs that carried the named StatSNs are sent again from the status ring when every one of
       them has been sent, is not acknowledged and is among the last 256. Otherwise a Reject with reason
       0x04
   * - Data/R2T SNACK at ERL 1 and 2
     - for a WRITE, the named R2Ts are sent again when all of them are outstanding. For a READ, the
       named Data-In PDUs are rebuilt from the task buffer, with the offset and length each was first
       sent with, and sent again while the task holds its status, when BegRun is at or above both
       the last DataACK and the DataSN from which a reassignment restarted the READ. Otherwise a
       Reject with reason 0x04
   * - DataACK SNACK at ERL 1 and 2
     - no answer. Data-In below its BegRun can no longer be asked for by a Data SNACK
   * - R-Data SNACK at ERL 1 and 2, BegRun and RunLength 0, for a READ that took the fast path and
       holds its status or is sending its Data-In
     - every Data-In from the acknowledged DataSN (see the rule below the table) is sent again with
       the connection's current segment length, then a SCSI Response that carries the SNACK Tag.
       Otherwise a Reject with reason 0x04
   * - backend error completion
     - CHECK CONDITION with sense
   * - AXI error in a per-connection or per-task region
     - ``EVT_AXI_ERROR`` and interrupt at once, then the connection is stopped without a segment and
       ``EVT_DROPPED`` follows once its receive path has stopped and its tasks have been handed to task
   * - AXI error on a backend ring or doorbell
     - a failed submission entry or doorbell write stops backend submission until reset, interrupt. A
       completion-ring read is retried at once; a failed retry is reported (interrupt) and the entries are
       read once more, and a second failed retry stops the completion fetch until reset. Completion-ring
       errors do not stop submission
   * - connection down
     - ERL 2 tasks wait for reassignment, other tasks end when the backend no longer holds them
   * - ERL 2 task still waiting when Time2Retain (``sess_cfg.retain_seconds``) has run out
     - the task ends as after a drop at ERL 0 and 1, its entry is freed when the backend no longer
       holds it
   * - TASK REASSIGN for a waiting task (``RegErlCmd`` kind 2)
     - the task continues on the new connection. A WRITE gets R2Ts for every byte from the first one
       not received, numbered from the request's ExpDataSN, or from the oldest R2T outstanding at
       the drop when ExpDataSN is 0 or above the task's next R2TSN. A READ sends its Data-In from ExpDataSN through the rebase point with
       the new segment length, with F bits where the first transmission had them, and its status
       again with a new StatSN

Every stop of a connection queues exactly one down event for firmware, the one the table names for
its cause. A drop that erl asks tcptx for is not reported a second time as ``EVT_DROPPED``.

At ERL 1 and 2 the outstanding R2Ts of a task form a window in R2TSN order, and recovery R2Ts hold
a place in it like any other R2T (RFC 7143, section 11.8). An R2T leaves the window once every byte
it asked for has been placed and every R2T with a lower R2TSN has left. An R2T with R2TSN n is sent
only when every R2T numbered n - MaxOutstandingR2T or lower has left. A recovery R2T is sent at once
even when the window is full, because the burst that lost the bytes cannot leave without them. The
window holds at most 16 R2Ts, and a task whose recovery R2T finds it full ends as after a data digest
error at ERL 0. A Data/R2T SNACK may name any R2Ts in the window, whatever their R2TSNs, and they are
sent again. A Data-Out byte is counted once, against the R2T or unsolicited range it falls in, and a
WRITE is submitted only when every byte of its transfer has been counted.

Data-In bursts end on the multiples of MaxBurstLength from offset 0, also when a reassignment
restarts a READ in mid-burst. The F bit then falls where the first transmission had it.

An R-Data SNACK is answered after the Data-In and the status that the task has already queued on
its connection, so the initiator always sees the task's status before the resend (RFC 7143, section
11.16.3). The resend starts at the BegRun of the last DataACK, or at the DataSN from which a
reassignment restarted the READ when that is higher, because the ExpDataSN of the TASK REASSIGN
acknowledges the Data-In below it. Its first Data-In carries that DataSN and the byte offset that
DataSN had, and the DataSN then grows by one per PDU. Bursts keep their boundaries on the multiples
of MaxBurstLength. No Data-In of the resend carries status, and each carries the connection's next
StatSN. The SCSI Response that follows has the status, sense data and StatSN of the status sent
before, the SNACK Tag in bytes 20 to 23, a residual worked out from the CDB length and the EDTL, and
an ExpDataSN one above the last resent DataSN. The resend becomes the task's rebase point, so a later
Data SNACK or reassignment numbers its Data-In as the resend did.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low and during the init sweep that follows,
``s_axis_rx_tready`` is low, no AXI request or MAC frame is started, and ``pready`` is low, so no port accepts a
transfer while the logic behind it is in reset. Control state is reset. Context RAM contents are never used
before the sweep has written them. A reset forgets every connection, and firmware sets the block up again.

Firmware normally quiesces first. The stop bit makes the block refuse new frames and requests and start no
new AXI burst. Every burst already started on AXI is finished, with all of its W beats sent and its R and B
responses taken, and the idle bit reports when no AXI transfer is outstanding. Work that the stop holds back
inside the block does not delay the idle bit, and the reset drops it. A reset in mid-traffic without that
drain is supported only when the block's AXI port is reset with it, so both sides abandon the outstanding
bursts. It is allowed only when the MAC client ports are reset with the block as well, so a frame cut by the
reset is discarded on both sides.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - command to backend
     - 80 cycles from the MAC beat with the last byte of a SCSI Command PDU to the AW handshake of the backend
       doorbell write, wherever the PDU lies in its segment
   * - completion to Data-In
     - 120 cycles from the APB write of the completion doorbell to the MAC beat with byte 0 of the Data-In BHS
   * - READ and WRITE throughput
     - 23 Gb/s of SCSI data with 64 KiB commands over 8 connections, 9000-byte frames, both digests on
   * - command rate
     - 600,000 4 KiB READs a second over 64 connections at queue depth 4, 1500-byte frames, 80 us backend
   * - power
     - 64 idle connections at no more than 10% of the READ throughput case

Unit descriptions
-----------------

.. include:: units/rxparse.rst
.. include:: units/tcprx.rst
.. include:: units/tcptx.rst
.. include:: units/timer.rst
.. include:: units/ctx.rst
.. include:: units/pdurx.rst
.. include:: units/task.rst
.. include:: units/pdutx.rst
.. include:: units/erl.rst
.. include:: units/dma.rst
.. include:: units/fw.rst

Shared types
------------

.. include:: generated/pkg_types.rst

.. include:: models.rst
