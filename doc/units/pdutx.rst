PDU transmit unit (cw_pdutx)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PDU transmit unit turns transmit work from the task unit, the error recovery unit and
firmware into iSCSI PDUs. It builds one PDU per step: it reads the connection's transmit
context and the other context words it needs, assembles the 48-byte BHS, writes the 64-byte
slot into the connection's transmit ring in DRAM, and posts the slot to tcptx as a hint as
the write starts. Status-bearing PDUs are also copied into the status ring. The unit
keeps StatSN per connection and fills every PDU with ExpCmdSN and MaxCmdSN from the session
sequence word.

Structure
^^^^^^^^^

================== ===================================================================
File               Contents
================== ===================================================================
cw_pdutx_lists     work intake, item store, per-connection work lists, scheduler
cw_pdutx_fwread    firmware PDU and status replay headers read into four on-chip header
                   buffers, and the rejected headers of Rejects
cw_pdutx_context   context reads for each step, with credits for the responses
cw_pdutx_build     PDU decisions, BHS assembly and the commit of each step
cw_pdutx_slot      slot and status ring writes, hints as the write starts, open writes
cw_pdutx_ack       per-connection release lists and ``TXDONE_ACKED``
================== ===================================================================

Work lists
^^^^^^^^^^

Every piece of work becomes an item in an on-chip item store of 384 entries. Entries 0 to
255 belong to the tasks: a task completion (``TXW_DATA_IN``, ``TXW_STATUS``) and a ping reply
(``TXW_NOP_REPLY``) use the entry of their task index, so the task lists are linked through
task indices and need no allocation. Entries 256 to 383 form a pool for R2Ts, NOP-Ins that
carry no task (the echo of a ping in the ping area among them), Rejects, resends and firmware PDUs. Each connection has one list, linked in
a next-pointer RAM (``cw_sram_1r1w``, 384 x 9), and items leave it in the order they arrived.
The list heads and tails are kept in two 64 x 9 RAMs of the same kind. Flops hold only a
non-empty bit per connection and a linked bit per item, which is set when an item gets a
successor and cleared when the item is appended. A pop always takes the item of its step,
which is the list head, so the linked bit tells whether the list empties. Otherwise the pop
reads the link and the head moves in the next cycle, so the connection is not offered to the
scheduler in that cycle. An append that starts a list waits for one cycle when a head moves
in the same cycle, because both write the head RAM. The tail is read when the item is taken,
and only the intake appends, so it cannot move before the append. A task's R2Ts and its
status therefore reach the wire in the order task sent them.

One item a cycle is taken from ``task_work``, ``erl_work`` and the firmware header reader,
in rotation. A pool item waits while the pool is full. A 64-entry round robin chooses among
connections that have work, have room in their transmit ring and have no step in flight.
A connection command and an acknowledgement from tcptx take the same path and go before
builds. A chosen step waits one cycle in a holding register while the head of its list is
read, and the item is read as it moves on, so a step reaches the context stage two cycles
after it is chosen. A ring of ``1 << tx_ring_shift`` slots holds at most ``(1 << tx_ring_shift) - 1``
unacknowledged slots.

Answer backlog
^^^^^^^^^^^^^^

Some requests take no command window slot but still need an answer PDU, so a connection that
floods them can fill the pool faster than its answers leave. The lists therefore count, per
connection, the queued pool items of these kinds:

* ``TXW_PING_ECHO``, the echo of an immediate ping
* ``TXW_REJECT``
* ``TXW_DATA_RESEND``, the replay of a Data or R-Data SNACK
* ``TXW_FIRMWARE`` with ``status_replay`` set, the replay of a Status SNACK

R2Ts, Data-In and status are bounded by the command window and are not counted. The NOP-Ins
``TXW_NOP_WINDOW`` and ``TXW_NOP_EXPSTATSN`` are the target's own and are owed at most once per
window reopening or ping timer, and holding the receive path would only delay the NOP-Out that
``TXW_NOP_EXPSTATSN`` asks for. Firmware's own PDUs are paced by firmware and each holds one of
the four header buffers, so they are not counted either.

.. list-table:: Answer backlog port
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``answer_backlog[ConnCount]``
     - out
     - bit C is set while connection C has ``cw_pkg::AnswerHoldItems`` (4) or more of these items
       queued

An item is counted as it is appended while its connection is open, and a flag per pool item marks
it. Its pop uncounts it when the connection is still open under the open count that the item
carries. A stop or an open of the connection sets its count to zero, so the items of an earlier use
are discarded later without being uncounted. The count never goes below zero, because an item left
from four opens earlier carries the current open count again. Appends, pops and commands are
registered before the 64 counters and the bits are flops, so a bit follows its list two cycles late.
``busy`` stays set until a registered event has reached its counter, because the top level stops the
unit's clock once ``busy`` and its wake inputs are low. The top level passes the vector to tcprx,
which holds back the connection through its receive window.

Steps and context
^^^^^^^^^^^^^^^^^

A step reads, in parallel, the connection's ``pdu_tx`` word and ``conn_cfg`` word, and the
``task_cmd`` and ``task_tx`` words of the item's task. When ``conn_cfg`` returns, the
session's ``sess_cfg`` and ``sess_seq`` words are read. Up to four steps are in flight, and
the response queues are sized by these credits, so a response is never refused. The build
takes three stages: the PDU kind and segment length, the fields and counters, then the BHS
and the commit. The commit writes ``pdu_tx`` and ``task_tx`` back, passes the slot to the
writer, and sends task notices. A connection gets its next step only after its previous
step's context writes have been accepted, so every read sees the last write and no
forwarding is needed.

===================== =================================================================
Context word          Fields used
===================== =================================================================
``pdu_tx``            ``stat_sn``, ``exp_stat_sn`` (set at open), ``ring_tail``,
                      ``ring_acked``, ``stream_end``
``conn_cfg``          ``session``, ``tx_ring_shift``, ``header_digest``, ``data_digest``,
                      ``datain_segment_len``, ``iss``, ``stat_sn``
``sess_cfg``          ``erl``, ``max_burst_len``
``sess_seq``          ``exp_cmd_sn``, ``max_cmd_sn``
``task_cmd``          ``kind``, ``generation``, ``lun``, ``blocks``, ``edtl``, ``r2t_sn``
``task_tx``           written: rebase point, ``next_data_sn``, ``stat_sn``, status flags
===================== =================================================================

The ``list_head``, ``list_tail``, ``list_valid`` and ``nop_pending`` fields of ``pdu_tx`` and
``next_task`` of ``task_tx`` are not used, because the lists are kept on chip.

PDUs
^^^^

All offsets below are BHS byte offsets. Every PDU carries ExpCmdSN (28) and MaxCmdSN (32)
and the connection's current StatSN (24). Only status-bearing PDUs advance StatSN, and
only they are copied to the status ring.

.. list-table::
   :header-rows: 1

   * - Work
     - PDU
     - StatSN
     - Status ring
   * - ``TXW_DATA_IN``
     - Data-In PDUs, then a SCSI Response unless the status was folded
     - advances at the status
     - yes, at the status
   * - ``TXW_STATUS``
     - SCSI Response
     - advances
     - yes
   * - ``TXW_R2T``, ``TXW_RECOVERY_R2T``
     - R2T
     - unchanged
     - no
   * - ``TXW_NOP_REPLY``
     - NOP-In with the ping's ITT and data from its task buffer
     - advances
     - yes
   * - ``TXW_PING_ECHO``
     - NOP-In with the ping's ITT and the data of the connection's ping area, no task
     - advances
     - yes
   * - ``TXW_NOP_WINDOW``
     - NOP-In, ITT and TTT 0xffffffff
     - unchanged
     - no
   * - ``TXW_NOP_EXPSTATSN``
     - NOP-In, ITT 0xffffffff, TTT 0x80000000 plus the connection
     - unchanged
     - no
   * - ``TXW_REJECT``
     - Reject with the reason, data is the rejected BHS from ``reject_header``, sent from the status ring
       entry
     - advances
     - yes, with the rejected BHS
   * - ``TXW_DATA_RESEND``
     - Data-In replay (``cw_pkg::datain_replay_t``, see the erl unit): PDUs from the given DataSN,
       rebuilt from the rebase point, with the folded status and its old StatSN on the last one. An
       R-Data replay instead sends every PDU to the last byte with the current segment length,
       moves the task's rebase point to its first PDU and ends with a SCSI Response that carries
       the SNACK Tag and the old StatSN
     - unchanged
     - no
   * - ``TXW_STATUS_RESEND``
     - SCSI Response with the given StatSN
     - unchanged
     - no
   * - ``TXW_FIRMWARE``
     - firmware BHS from DRAM, fields filled as flagged
     - as flagged
     - if advanced
   * - ``TXW_STATUS_REPLAY``
     - the status ring entry of the given StatSN sent again, ExpCmdSN and MaxCmdSN filled (read by the
       firmware header reader, dropped when the entry holds another StatSN)
     - unchanged
     - no

Data-In PDUs carry S bytes each, where S is ``datain_segment_len`` (8192 when zero), except
the last one of the item and any PDU cut short by a burst end. Bursts end on the multiples of
MaxBurstLength from offset 0. A burst counter starts with the first PDU of a ``TXW_DATA_IN`` or
``TXW_DATA_RESEND`` item at MaxBurstLength less the item's start offset modulo MaxBurstLength, and
sets the F bit when it runs out. The F bit is also set on the last PDU. For a power-of-two
MaxBurstLength, or a start offset below it, the modulo is a mask or the offset itself. Otherwise the
step waits in front of the first stage while a divider works it out, one quotient bit a cycle (21
cycles), which only a restart or a replay that starts at or above MaxBurstLength needs. At ERL 1
and 2 the A bit is set wherever F is, and those PDUs carry the Target Transfer Tag and LUN for the
DataACK. DataSN starts at 0 for a completion and at the given DataSN for a resend. The first
Data-In of an item writes the rebase point (DataSN, offset, S) into ``task_tx``.

A restart (``TXW_DATA_IN`` with ``reason`` bit 2) and a replay without ``offset_given`` begin at the
rebase point and step through the PDUs below their first DataSN without sending them, cut with the
S of the rebase point and the burst ends. Every PDU from the rebase point on therefore has the offset
and length it was first sent with, also when S exceeds MaxBurstLength or does not divide it. A
skipped PDU costs one pass through the pipeline.

Status is folded into the last Data-In (F and S bits, status in byte 3, residual in 44)
when the status is GOOD and the completion has no sense data. Otherwise a SCSI Response
follows, whose ExpDataSN (36) is the number of Data-In PDUs for a READ and ``task_cmd.r2t_sn``
for any other task. For a fast-path READ (``task_cmd.kind`` is ``KIND_READ``) the Residual Count is
the difference between ``task_cmd.edtl`` and the CDB length (``blocks`` shifted by the LUN's block
shift), and for any other task it is ``tx_work.residual``.

A non-zero residual is an underflow (U) when ``task_cmd.edtl`` exceeds the CDB length and an overflow
(O) when it is below. This rule applies to every task of kind ``KIND_READ`` or ``KIND_WRITE``, and to a
``KIND_FIRMWARE`` task with non-zero ``blocks``, because only a READ or WRITE CDB gives the decoder a
transfer length. It is needed because firmware completes a WRITE off the fast path after all its EDTL
bytes have been placed. Any other task, and one whose CDB length equals the EDTL, is an underflow when
fewer bytes than ``task_cmd.edtl`` moved and an overflow otherwise. The bytes moved are the end of the
PDU for a Data-In, ``tx_work.offset`` for a SCSI Response after Data-In, and ``tx_work.length`` (the
bytes placed) for any other SCSI Response.

A SCSI Response with sense data points its data segment at ``sense_base + task * 64``. That
entry must hold the data segment as sent: the 2-byte big-endian SenseLength followed by the
sense bytes, so the data length is ``sense_len + 2`` and ``sense_len`` is at most 62.

The Target Transfer Tag of an R2T and of a Data-In with the A bit is ``cw_pkg::ttt_t``: the
task index in bits 7:0 and ``task_cmd.generation`` in bits 11:8. The LUN field holds the LUN
index in byte 1 (single-level addressing). Firmware PDUs take their data from ``addr + 48``
with ``data_len`` bytes, and their DataSegmentLength is always rewritten from ``data_len``.

Slots, hints and rings
^^^^^^^^^^^^^^^^^^^^^^

Slot ``i`` of connection ``c`` is at ``tx_ring_base + ((c << tx_ring_shift) + i) * 64`` and
holds a ``tx_slot_t``. Beat 0 of the 64-byte write carries bits 127:0, so the BHS occupies
the first 48 bytes in wire order. A status copy goes to ``status_ring_base + (c * 256 +
(StatSN mod 256)) * 128``, in the first 64 bytes of the entry. The stream length of a slot is
48, plus 4 with the header digest, plus the data length padded to 4, plus 4 with the data digest
when the data length is not zero. ``stream_end`` starts at ``iss + 1`` and advances by that length.

The writer sends the slot (and its copy) to ``dma_wr``. A hint carries the slot, its contents, the new ``stream_end`` and the open
count of the connection (below), and is sent in the cycle in which the slot's write starts, so tcptx can send the first transmission
from the hint while the write is on its way. The ``slot_writes`` level has one bit per
connection, set from the hint until every ``done`` of that connection's hinted slots has
arrived. tcptx reads no slot of a connection from DRAM and writes back no data digest into
it while its bit is set, and a status replay of that connection waits too, so no DRAM access
can pass a slot or status write.

A Reject is written the other way round. Its data is the rejected header, which follows the
slot in its status ring entry at offset 64, and tcptx fetches the data of a first transmission
without looking at ``slot_writes``. The writer therefore writes the whole 128-byte entry (slot,
header and 16 zero bytes) first and posts the Reject's hint only once that write has completed.
The hint is followed by the write of the transmit slot, without a second status copy.

The writer keeps slots in a queue of four and the entries of Rejects in a queue of two, and a slot
takes a place in both when it is a Reject. One write is issued at a time on ``dma_wr``. The head
slot goes first when it can be hinted, and the entry at the head of its queue goes whenever no hint
is offered, so the entries of later Rejects are written while an earlier Reject waits for its
completion. Completions arrive in request order and entries are written in slot order, so a Reject
at the head of the slot queue may be hinted when at least one completed entry has not yet been
taken. Up to eight writes (a slot with its copy counts as one, and so does an entry) wait for
their ``done``. In the unit
bench, whose writes complete 40 to 60 cycles after their last beat with at most four outstanding,
the writer posts one Reject or one status-bearing PDU every 30 to 32 cycles on a single connection.

erl sends the rejected BHS on ``reject_header`` beside every ``TXW_REJECT`` of ``erl_work``. The
Reject does not enter the lists directly. It goes to the header reader, which stores the BHS in a
free header buffer without a DRAM read and passes the item on, so a Reject holds a header buffer
from then until its commit, like a firmware PDU. A Reject is taken ahead of a new header read and of
a response beat of one, so that neither ``reject_header.ready`` nor ``fw_pdu.ready`` depends on
``dma_rd.rsp_valid`` in the same cycle. In the cycle a Reject is taken, ``dma_rd.rsp_ready`` is low.

The build stage and the header reader use a copy of the configuration that is registered in the
unit, so the region bases and the block size shifts reach their adders one cycle after they change.
Firmware changes region bases only while the block is stopped.

Task notices
^^^^^^^^^^^^

=================== ===================================================================
Notice              Sent when
=================== ===================================================================
``TXDONE_CREDIT``   the commit of the task's status-bearing PDU (folded Data-In, SCSI
                    Response or ping reply), with that PDU's StatSN
``TXDONE_R2T_SENT`` the commit of an R2T
``TXDONE_ACKED``    tcptx has acknowledged the slot of that status-bearing PDU, with the
                    same StatSN
``TXDONE_PING``     the commit of a ``TXW_PING_ECHO`` with data, with its StatSN and the
                    echo's own ``task_index``. An echo without data sends no notice
=================== ===================================================================

The status-bearing PDU is the last slot of its task, so every slot that points into the
task's buffer or sense entry has been acknowledged when it has. The unit keeps a release
list per connection in ring order and walks it on each ``tx_acked``: a task is released
while its last slot lies between the previous and the new acknowledged slot. The links
between the tasks of a list are kept in a 256 x 8 RAM, read together with the head's slot
entry, and the heads and tails in two 64 x 8 RAMs. A link written to the task just read, in
its read cycle or while it is checked, is taken from a register instead. An append is
registered and linked one cycle after it arrives, while its tail is read, and a tail written
in that cycle is forwarded. The walk reads the head again for every task it releases (three
cycles a task). An append that starts a list has the head write port first, and the head
left by a pop waits in a register until the port is free. A clear of the connection during
the walk sends it back to read the head. ``TXDONE_ACKED``
does not wait for ExpStatSN, which the task unit checks before it frees the entry. A task's
``TXDONE_CREDIT`` always leaves before its ``TXDONE_ACKED``.

Connection commands
^^^^^^^^^^^^^^^^^^^

``CONN_OPEN`` writes a fresh ``pdu_tx`` word: StatSN and ExpStatSN from
``conn_cfg.stat_sn``, ring tail and acknowledged slot 0, and ``stream_end`` at
``iss + 1``. Firmware must load ``stat_sn`` with the StatSN of the first status
the block sends (the last Login Response StatSN plus one) before the open. ``CONN_DROP``,
``CONN_STOP`` and ``CONN_CLOSE`` mark the connection closed and forget its release list.
``CONN_UPDATE`` reloads StatSN and ExpStatSN from ``conn_cfg.stat_sn`` and keeps the ring,
the stream end and the lists.

The lists count the ``CONN_OPEN`` commands of each connection modulo four, as tcptx does. The
slot writer stamps each slot with the count of its connection as the commit hands it over (the
step holds its connection until then, so no open comes between) and sends the count with the
hint, so tcptx can drop a hint of an earlier use that the writer posts after a close and an
open. A ``tx_acked`` report carries tcptx's count, and the lists drop one whose count differs
from their own without a step, because it belongs to an earlier use of the ring. Each item is
stamped with the count as it is appended, and an item whose count differs from the connection's
when its step is read is discarded like the work of a closed connection, so work left in the list
at a close is never built for the next use. A firmware PDU whose opcode is 0x23 (Login Response) is sent
without digests whatever the connection configuration says: its slot has
``header_digest_on`` and ``data_digest_on`` cleared and its stream length counts no digest
bytes, because the initiator starts digests only after the final Login Response.
Work still queued for a closed connection is discarded without a PDU, and its tasks are
ended by the task unit's connection-down sweep. ``CONN_FIN`` changes nothing here.

Errors
^^^^^^

An AXI error on a slot, status copy or firmware header is reported to firmware by the dma
unit with the connection, and the block stops the connection itself. A firmware header or status
ring entry whose read got an error response on any beat is dropped with its header buffer, so no
item is built from it and the PDU is not sent. The unit still posts the hint,
because its contents are correct on chip, and ``stream_end`` stays consistent.

Reset
^^^^^

Reset empties every list, the pool, the header buffers and every queue, and clears the
connection flags. No input is taken until ``init_done`` is set. The ``pdu_tx`` words are not
cleared, because each connection must be opened again. ``busy`` is high while any list holds
work or any step, write or notice is pending. Release lists that only wait for an
acknowledgement do not hold ``busy``, because ``tx_acked`` wakes the unit. Reports of ``tx_acked``
wait in a queue of two in front of the lists, so that ``tx_acked.ready`` does not depend on the
connection a report names, and a queued report holds ``busy``.

Not built yet
^^^^^^^^^^^^^

* A Status SNACK resend rebuilds the SCSI Response from the work item instead of copying
  the status ring entry, so its ExpDataSN comes from ``task_cmd.r2t_sn``.
* A firmware PDU must have no AHS.

Verification
^^^^^^^^^^^^

The unit is tested at the top level, and four of its modules also alone. Its bound checker
(``dv/sva/cw_pdutx_checker.sv``) asserts stable handshakes on every output, slot-shaped DMA writes
(or one whole status ring entry for a Reject), reader ports that never write, response queues that
never overflow, single allocation of pool items, one step per connection at a time, a
DataSegmentLength that matches the slot's data length, and a Reject that takes the rejected header
of its own connection.

``dv/unit/pdutx_lists`` drives ``cw_pdutx_lists`` alone on up to eight connections with work from
all three sources, connection commands, acknowledgements with current and old open counts, and a
model of the later stages that finishes every step in order after 1 to 20 cycles, now and then
without ring room or with an update that keeps the item. Its reference model keeps every list in
arrival order, and every step must carry the head of its connection's list, discarded exactly when
the connection is closed or the item belongs to an earlier use. A bit of ``answer_backlog`` must
equal whether the model's list holds ``AnswerHoldItems`` answers of the connection's current use,
once that has been steady for two cycles. The unit's clock is gated on ``busy`` and the valid of
every input, as the top level does, and a run fails when the vector changes after a cycle without
``busy`` or when the clock never stopped. The random runs fail unless the backlog rose often enough
and a stop or open met a backlog, and no run may leave an item in a list for four opens.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``directed``
     - connection 3 without ring room: eleven R2Ts, Data-In, statuses, NOP-Ins and firmware PDUs
       give no backlog, three echoes and a Reject raise it, and it falls when three answers are
       left. Three echoes queued after the clock has stopped give no backlog. Then six echoes and
       a stop, which clears it, and an open at once with echoes of the earlier use still queued,
       behind which three echoes give no backlog and four do
   * - ``seed1``
     - 3,000 items on four connections, half of them answers, a command every 300 cycles on average
   * - ``seed2``
     - 3,000 items on eight connections, 70 % answers, 40 % stalls, finish latency up to 20
       cycles, no ring room after half of the builds
   * - ``seed3``
     - 3,000 items on two connections, 30 % answers offered in 40 % of the cycles, a command every
       100 cycles on average

``dv/unit/pdutx_ack`` drives ``cw_pdutx_ack`` alone on up to eight connections with random appends in
ring order, acknowledged ranges, connection clears and back pressure on ``tx_done``. Its reference
model keeps a queue per connection, in which an append takes effect one cycle after it arrives and a
clear drops the queue and any append of that cycle or the one before. Every release must be the model's
head of the job's connection with its StatSN and a slot inside the acknowledged range. When a walk
ends, the model's list must be empty or its head must lie outside the range, unless the connection was
cleared during the walk. A release that is offered while ``done_ready`` is low must be offered again
unchanged on the next cycle, unless a clear arrived in the cycle it was offered, because a clear may withdraw
the release of its connection. A run fails unless every job has been walked and at least one task has been
released. The log gives the count of head port waits, tail forwards, disturbed walks and releases held for
ready.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``seed1``
     - 2,000 jobs on four connections, 25 % back pressure, a clear every 333 cycles on average
   * - ``seed2``
     - 2,000 jobs, 60 % back pressure, no clears
   * - ``seed3``
     - 3,000 jobs on two connections, 10 % back pressure, a clear every 200 cycles on average
   * - ``busy``
     - 3,000 jobs on eight connections, an append in 90 % of the cycles, no back pressure

``dv/unit/pdutx_fwread`` drives ``cw_pdutx_fwread`` alone with firmware PDUs at random DRAM
addresses and Rejects with random headers, against a DMA model that returns each header read in
order as 16-byte beats from the aligned address below it, with random gaps. The items are taken
with random back pressure, and each header buffer is released a few cycles after its item. Every
firmware item must carry the connection, flags and length of its submission and the data address
48 bytes above it, and its header buffer must hold the 48 DRAM bytes at the submission's address.
Every Reject item must carry the connection, task, ITT and reason of its Reject and the header that
came with it. Items of each kind must come in the order they were taken, no item may name a header
buffer that has not been released, no response beat may be taken in the cycle of a Reject, and no
input may be taken before ``enable``. Status replays read entries whose StatSN matches, so each
must give a replay item with the entry's header, data address and length. With ``+error`` a share
of the reads gets an error response on one or more beats, whose bytes are all 0xee, and such a read
must give no item. A run fails unless every submission, replay and Reject has come out or was
dropped for an error, and at least one Reject was taken while a last response beat was offered.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``seed1``
     - 3,000 submissions and 1,500 Rejects, 30 % back pressure on beats and items
   * - ``busy_reads``
     - 3,000 submissions and 3,000 Rejects offered in 90 % and 60 % of the cycles, beats in 95 %,
       10 % back pressure, buffers released within two cycles
   * - ``slow_items``
     - 2,000 submissions and 1,000 Rejects, items taken in 20 % of the cycles, buffers held up to
       12 cycles
   * - ``sparse_beats``
     - 2,000 submissions and 2,000 Rejects, a beat in 25 % of the cycles, Rejects offered in 80 %
   * - ``replays``
     - 2,000 submissions, 2,000 replays and 1,000 Rejects
   * - ``failed_reads``
     - 3,000 submissions, 3,000 replays and 1,500 Rejects, 20 % of the reads failed
   * - ``failed_reads_busy``
     - as ``busy_reads`` with 2,000 replays and 50 % of the reads failed

``dv/unit/pdutx_build`` drives ``cw_pdutx_build`` alone with the Data-In steps of one READ, as the
scheduler would: each step carries the item that the previous step finished with and the
``task_tx`` word it wrote back, and the outputs see random back pressure. Its reference model cuts
the task into PDUs of a segment length with a short PDU at each burst end, from offset 0 for the
first transmission and from the offset of the restart DataSN for a reassignment, so the PDUs below
a restart keep their first cut. A scenario sends the first transmission, stopped after a random
number of PDUs to model a drop, then one to three reassignments with new segment lengths and Data
SNACK runs from the rebase DataSN up. Each restart hands over the rebase point as
``cw_task_reassign`` does. Every Data-In must match the model in DataSN, offset, length, buffer
address, F and A bits, and the PDU that carries the status must have the S bit, and the U or O bit
and Residual Count of the EDTL against the CDB length. A restart at the DataSN after the last byte
must send only a SCSI Response with that ExpDataSN and the same residual. The random runs fail
unless enough restarts, replays, PDUs cut by a burst end, odd MaxBurstLengths and residuals
occurred.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``above_burst``
     - 64 KiB segments under a 4 KiB MaxBurstLength, dropped after two Data-In, restarted at DataSN
       2 with 512-byte segments, then a Data SNACK for DataSN 2 to 4
   * - ``short_tail``
     - an 8 KiB READ in 1000-byte segments under a 4 KiB MaxBurstLength (96-byte PDU at each burst
       end), restarted at DataSN 9 after its status was sent
   * - ``snack_in_burst``
     - restarts inside the first burst (1000-byte segments on both connections, and 512 then 1024),
       then Data SNACKs for the PDUs at and after the short one at the burst end
   * - ``odd_burst``
     - MaxBurstLength 3000, reassigned twice with 700 and 1500-byte segments, Data SNACKs after each
   * - ``residual``
     - EDTLs 1, 100, 512 and 4096 bytes above and below the CDB length, with a replay of the whole
       task, a restart at the last DataSN and a restart after the last byte
   * - ``firmware_residual``
     - firmware completions of 16-block tasks with EDTLs 1, 100 and 512 bytes above and below the CDB
       length: SCSI Responses with all or none of the EDTL placed, and READs of GOOD status with the
       status in the last Data-In, each with the O or U bit of the EDTL against the CDB length. Then
       commands without blocks whose residual direction follows the bytes moved
   * - ``ping_echo``
     - echoes of pings on connection 5: ``TXW_PING_ECHO`` without data, with 4096 bytes and with
       16 KiB, each a NOP-In with the ITT, the next StatSN and the ping area's data, which writes no
       ``task_tx`` word, waits for no acknowledgement and reports ``TXDONE_PING`` only with data.
       Then a ``TXW_NOP_REPLY`` of 16 KiB and one byte from the task buffer, reported as a status
   * - ``seed1``, ``seed2``, ``seed3``
     - 300 random scenarios each (1 to 255 blocks, EDTL equal, above or below, power-of-two or any
       MaxBurstLength up to 40,512 and segment lengths up to 65,536), 20 %, no and 60 % back
       pressure

``dv/unit/pdutx_slot`` drives ``cw_pdutx_slot`` alone with Rejects, status-bearing PDUs with their
copies and plain slots, on one to eight connections, against a DMA model that accepts at most four
writes at a time and completes them in request order after a latency drawn per write. Every hint
must come in the order of the jobs with the job's connection, slot, stream end, contents and open
count, and a Reject must be hinted only after its status entry write has completed. Every write
must go to the address of a job that expects it, with the right size and data, and a slot or its
copy must not be requested before the job's hint. ``writes_open`` must be set for a connection from
the cycle after a hint until every write of its hinted slots has completed, and cleared within four
cycles after that. Hints and write requests must be held unchanged until they are taken. A run fails
unless at some time two or more Reject entries were written and not yet completed (three for
``rejects``), and the rate runs also fail when the mean interval between hints exceeds 38 cycles.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``rejects``
     - 2,000 Rejects on one connection offered back to back, write latency 40 to 60 cycles, at most
       one hint every 38 cycles
   * - ``pings``
     - 2,000 jobs on one connection, half of them Rejects and the rest with status copies, at most
       one hint every 38 cycles
   * - ``seed1``
     - 3,000 jobs on four connections, 30 % Rejects, 20 % back pressure on every port
   * - ``seed2``
     - 3,000 jobs on eight connections, 60 % Rejects, 40 % back pressure, write latency 10 to 90 cycles
   * - ``seed3``
     - 3,000 jobs on two connections offered in 30 % of the cycles, 20 % Rejects, 10 % back pressure
