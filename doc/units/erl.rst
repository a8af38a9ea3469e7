Error recovery (cw_erl)
~~~~~~~~~~~~~~~~~~~~~~~

``cw_erl`` turns receive errors, AXI errors, connection events and firmware recovery commands into
Rejects, connection stops and task recovery. This version implements error recovery level 0. Of
levels 1 and 2 it has the Status SNACK, the R2T SNACK, the Data SNACK and the R-Data SNACK (all three
answered by task, see Data and R2T SNACK), the recovery R2T after a Data-Out data digest error or a skipped Data-Out, the
retention of task
entries until ExpStatSN (both in task) and the acceptance of DataACK. The section Behaviour at levels
1 and 2 below lists every difference that an initiator at those levels sees.

Structure
^^^^^^^^^

Each input (``pdurx_stopped``, ``rx_error``, ``tcprx_event``, ``tcptx_event``, ``fw_cmd``) enters a
two-entry ``cw_fifo``, so no ready depends on a valid. ``axi_error`` carries the AXI error reports of
``cw_dma``, which never wait, so it sets one pending bit per connection instead and is always ready.
A round-robin ``cw_arbiter`` picks one input head a cycle, together with the session abort sequencer
and the lowest connection with an AXI error pending. ``cw_erl_decide`` turns the chosen head and
the connection's state into one action, which pushes at most one entry into each of the six output
queues (``tx_work``, ``recover``, ``tcptx_cmd``, ``pdurx_cmd``, ``tcprx_cmd``, four entries each, and
``event_out``, 256 entries, see Event queue). A Reject also pushes its header into ``reject_header``
(two entries).
An input is taken only when every queue that its action pushes to has room, so an action is never
split and never waits for a queue it does not use. While the event queue is full, an AXI error is
taken past the arbiter, because its stop queues no event and the connection must stop without waiting
for firmware to pop. The arbiter keeps its grant in that cycle. A stop's ``pdurx_stopped`` input is
not served while an event from tcprx or tcptx waits at its input, so the down event of a connection
follows every event queued before it.

erl reports ``busy`` while any of its queues holds an entry, the event queue included, so its clock
runs while events wait for firmware and the queue can fill its output stage from the RAM.

The unit keeps three bits of state per connection:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``down``
     - the connection is closed or has gone down; errors on it are dropped and further down events are
       only forwarded. Set for every connection by reset.
   * - ``stopping``
     - a ``CONN_STOP`` has been sent to pdurx and its ``stopped`` answer is awaited
   * - ``cause``
     - the event to report to firmware once the stop has completed
   * - ``echo``
     - erl has sent ``CONN_DROP`` to tcptx, and the ``EVT_DROPPED`` that tcptx reports for it is still
       to come. Cleared when that event arrives or by ``CONN_OPEN``

Every stop also sends ``CONN_STOP`` to tcprx on ``tcprx_cmd``, so a segment that arrives after the
stop is neither acknowledged nor delivered. The table below names only the commands to pdurx and
tcptx.

Firmware re-arms a connection when it opens it. The ``CONN_OPEN`` command written to ``RegConnCmd``
also sends erl an open notice on ``fw_cmd`` (kind 6), which clears ``down`` unless a stop is still in
progress.

Actions
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Input
     - Action
   * - ``RXERR_HEADER_DIGEST``
     - ``CONN_DROP`` to tcptx (RST), ``CONN_STOP`` to pdurx, cause ``EVT_HEADER_DIGEST``
   * - ``RXERR_DATA_DIGEST``
     - ``TXW_REJECT`` with reason 0x02. For a Data-Out with a task, also ``RECOVER_DIGEST_ERROR`` with
       the Buffer Offset and DataSegmentLength of the failed PDU
   * - ``RXERR_SNACK`` of type DataACK on a session at level 1 or 2 (only a DataACK whose BegRun does
       not fit 16 bits comes to erl, see Data and R2T SNACK)
     - nothing. The DataACK answers the A bit that pdutx sets at these levels, and the task entries are
       released by ExpStatSN
   * - ``RXERR_SNACK`` of type Status on a session at level 1 or 2, whose run is replayable (see Status
       SNACK)
     - one ``TXW_STATUS_REPLAY`` per StatSN of the run
   * - ``RXERR_FORMAT``, ``RXERR_UNEXPECTED``, any other ``RXERR_SNACK``
     - ``TXW_REJECT`` with reason 0x04 (Protocol Error)
   * - ``RXERR_IMMEDIATE``
     - ``TXW_REJECT`` with reason 0x06 (too many immediate commands)
   * - ``axi_error`` in a per-connection region (task buffer, sense, reassembly, transmit ring,
       status ring, control) of an open connection
     - ``CONN_STOP`` to tcptx and to pdurx, cause ``EVT_DROPPED``. No segment is sent, so firmware
       decides what the peer is told. An error on a connection that is already down is dropped
   * - ``EVT_DROPPED`` from tcptx on a connection with ``echo`` set
     - nothing, ``echo`` is cleared. The stop that sent the ``CONN_DROP`` reports its own cause
   * - ``EVT_PEER_RST``, ``EVT_RETX_LIMIT``, ``EVT_KEEPALIVE``, ``EVT_DROPPED`` on an open connection
     - ``CONN_STOP`` to pdurx, the event becomes the cause
   * - any other event, or a down event on a connection that is already down
     - forwarded to ``event_out`` at once
   * - ``pdurx_stopped`` while stopping
     - ``RECOVER_CONN_DOWN`` to task, then the cause to ``event_out``. While ``echo`` is set the input
       is not taken
   * - ``pdurx_stopped`` on an open connection (a stop that firmware sent itself)
     - ``RECOVER_CONN_DOWN`` to task, the connection is marked down
   * - ``fw_cmd`` ``RECOVER_CONN_DOWN`` (drop connection)
     - as a header digest error, with cause ``EVT_DROPPED``. On a connection that is already down and
       not stopping, ``EVT_DROPPED`` is reported at once
   * - ``fw_cmd`` kind 5 (abort session, session in ``task_index``)
     - reads ``sess_cfg`` and drops every valid connection of the session in turn
   * - ``fw_cmd`` ``RECOVER_TASK_ABORT``, ``RECOVER_REASSIGN`` and other kinds
     - forwarded to task unchanged

Firmware sees exactly one down event for each stop of a connection: the cause. tcptx answers every
``CONN_DROP`` of erl with ``EVT_DROPPED``, as it queues the RST, or at once when the connection was
already down on its side (after a retransmission or keepalive limit, for example). Without the
``echo`` bit a header digest error would reach firmware as ``EVT_HEADER_DIGEST`` and ``EVT_DROPPED``,
and a drop by firmware (``RegErlCmd`` kind 1) as two ``EVT_DROPPED``. erl takes the ``pdurx_stopped``
of a stop only once ``echo`` has been cleared, so the cause reaches firmware after the RST has been
queued, and firmware cannot close the connection while its RST still waits. Other inputs are served
meanwhile.

A Reject carries ``ReservedTag`` as its ITT, the failed PDU's task index and, as data, the 48 bytes
of the rejected header.

Rejected headers
^^^^^^^^^^^^^^^^

RFC 7143 (section 11.17) asks for the complete header of the rejected PDU as the data of a Reject.
tcptx reads that data from DRAM at the first transmission and at every retransmission, and at level 1
a Status SNACK can ask for the Reject again by its StatSN. The header is therefore kept in the
Reject's status ring entry, right after its slot, and lives exactly as long as the entry.

#. pdurx reports every error that is answered by a Reject (a data digest error, a format error, a
   protocol error from task, an immediate request that task found no entry for, any SNACK other
   than a DataACK) with the 48 BHS bytes in ``rx_error.bhs``.
#. For each ``TXW_REJECT`` it queues on ``erl_work``, erl queues the connection and the BHS on
   ``reject_header`` (``reject_header_t``) in the same cycle. Both queues keep their order, so pdutx
   takes the header at the head of ``reject_header`` when it takes the Reject.
#. pdutx writes the Reject's status ring entry with the header at offset 64 and points the slot's
   data at it (see the pdutx unit).

No Reject waits for storage and none drops the connection, however many wait for ExpStatSN. A
DataACK that reaches erl at level 0 is rejected like any other SNACK.

Status SNACK
^^^^^^^^^^^^

At levels 1 and 2 a Status SNACK (RFC 7143, section 11.16) is answered by sending again the PDUs that
carried the StatSNs it names. Every PDU that advances StatSN is copied by pdutx into the status ring at
``status_ring_base + (c x 256 + StatSN mod 256) x 128``, and this copy is what is sent again. The copy
holds the BHS as it went out and the address and length of its data segment, which is the sense buffer
of a retained task, the task buffer for a Data-In with status, or for a Reject the rest of the status
ring entry itself. Those stay in place until the initiator's ExpStatSN passes the StatSN (see Rejected
headers and the task unit), so a replay sends the same bytes as the original.

erl reads the session's ``erl`` field and the connection's next StatSN (``pdu_tx_ctx_t.stat_sn``)
together, when the SNACK reaches the head of its input queue, and judges the SNACK one cycle after both
answers have arrived. With BegRun, RunLength and ExpStatSN taken from the SNACK's header and ``next`` the
next StatSN to be assigned, the run is replayable when, in serial arithmetic:

* ``next - BegRun`` is between 1 and 256, so every named StatSN has been sent and still has its status
  ring entry,
* BegRun is at or above the SNACK's ExpStatSN, so none of them is acknowledged, and
* RunLength is at most ``next - BegRun``. RunLength 0 names every StatSN from BegRun to ``next - 1``.

Any other Status SNACK is answered by a Reject with reason 0x04 (Protocol Error) that carries the
SNACK's header, as RFC 7143 asks for a SNACK that names a response that was not sent or is already
acknowledged.

A replayable SNACK stays at the head of the error queue while erl sends one ``TXW_STATUS_REPLAY`` (the
connection and one StatSN, ascending from BegRun) each time the queue wins arbitration. Other inputs are
served between the steps. A run of n StatSNs therefore takes n turns and never more than 256.

pdutx sends ``TXW_STATUS_REPLAY`` to its firmware header reader instead of the work lists. The reader
reads the 64-byte status ring entry and turns it into a firmware PDU item that keeps the BHS, takes the
data address and length from the entry, and fills in only ExpCmdSN and MaxCmdSN afresh. StatSN is not
advanced and the replay is not copied to the status ring again. The reader alternates between firmware
submissions and replays when both wait. A replay frees its header buffer like a firmware PDU, but it is
not counted as a firmware PDU sent, so ``RegFwPduSent`` moves only for what firmware submitted. An entry whose StatSN field differs from the StatSN asked for,
or that is not marked status bearing, is dropped without a PDU and without any report.

Data and R2T SNACK
^^^^^^^^^^^^^^^^^^

A Data/R2T SNACK (type 0) names its task by ITT, so it is answered by task, which holds the ITT
table and the task entry. pdurx sends it to task like a Data-Out header, as an immediate request
with BegRun in bits 31:16 and RunLength in bits 15:0 of the CmdSN field. A SNACK whose BegRun or
RunLength does not fit 16 bits goes to erl instead and is rejected, because task numbers no more
R2Ts or Data-In PDUs than that. task looks the ITT up in its ITT table and decides:

.. list-table::
   :header-rows: 1

   * - Task
     - Answer
   * - a WRITE collecting data, at level 1 or 2, whose outstanding R2Ts include every R2TSN named
     - the named R2Ts are sent again with their old R2TSN, Buffer Offset and Desired Data Transfer
       Length, in ascending order. No Reject
   * - a READ sending or holding its status, at level 1 or 2, with BegRun at or above both its
       acknowledged DataSN and the DataSN a reassignment restarted it from (``rebase_sn``)
     - a Data-In replay (below) from BegRun, RunLength PDUs (0: up to the last byte). No Reject
   * - anything else: no task with that ITT, another connection, level 0, a task that is ending,
       R2TSNs that are not outstanding, DataSNs below the acknowledged or restart DataSN
     - ``HDR_PROTOCOL_ERROR``, so pdurx reports the SNACK and erl sends a Reject with reason 0x04
       that carries it

An R-Data SNACK (type 3) with BegRun and RunLength 0 takes the same path as a Data/R2T SNACK, with
the request kind ``HDR_RDATA`` and its SNACK Tag in the CmdSN field. Any other R-Data SNACK goes to erl
and is rejected. For a READ on the fast path that is sending or holding its status, task sends pdutx
a Data-In replay with the rdata mark, beginning at the task's acknowledged DataSN, with the task's
status and sense length. pdutx answers it as the section Errors of the specification states. Every
other R-Data SNACK gets ``HDR_PROTOCOL_ERROR`` and a Reject of reason 0x04, as above.

A DataACK (type 2) names its task in the Target Transfer Tag, so pdurx sends it to task as a Data-Out
header with the same immediate mark and CmdSN layout, and task finds the entry without a lookup. When
the tag names a live READ of the same connection and generation, task keeps BegRun as the task's
acknowledged DataSN, and a later Data SNACK whose BegRun lies below it is rejected. The buffer itself
stays until ExpStatSN passes the status. A DataACK for a task that has ended, or one that does not move
the acknowledged DataSN on, is dropped without an answer, because the A bit asked for it. A DataACK at
level 0 for a live task is rejected with reason 0x04.

The outstanding R2Ts of a task are those from its oldest R2TSN up to its next one less one, because
they leave in R2TSN order, and each keeps its range in the slot of its R2TSN (see the task unit, R2T
window). task resends the named R2Ts one a pass through its R2T queue, recovery R2Ts included. A
second R2T SNACK for a task replaces a resend that is still in progress.

The Data-In replay request (``cw_pkg::datain_replay_t``) is packed by ``datain_replay_work()`` into
a ``TXW_DATA_RESEND`` work item for pdutx:

.. list-table::
   :header-rows: 1

   * - Field
     - Work item field
     - Meaning
   * - ``conn``, ``task_index``, ``itt``
     - the same
     - connection that sends, task, ITT
   * - ``data_addr``
     - ``data_addr``
     - the task buffer
   * - ``length``
     - ``length``
     - Data-In bytes of the whole task
   * - ``begin_sn``
     - ``sn``
     - first DataSN to send
   * - ``offset_given``, ``begin_offset``
     - ``reason[0]``, ``offset``
     - byte offset of ``begin_sn``. Without it, pdutx rebuilds the PDUs from the task's rebase point
       (``task_tx``) with the segment length the task was sent with, and skips those before
       ``begin_sn``
   * - ``run_length``
     - ``residual``
     - PDUs to send, 0 sends every PDU up to the last byte
   * - ``resegment``
     - ``reason[1]``
     - from ``begin_sn`` on, use the connection's current segment length, DataSN counting on from
       ``begin_sn``

A replayed Data-In has the offset, length, F and A bits that the original had. The PDU with the last byte carries the
task's status again, with its old StatSN and without advancing StatSN, when the status went with the
data (GOOD without sense). Its residual is worked out from the CDB length and the EDTL. A replay
writes neither ``task_tx`` nor the status ring. A skipped PDU costs one pass through the pdutx
pipeline. A SNACK that names DataSNs the task never sent is answered by nothing.

Event queue
^^^^^^^^^^^

Events leave erl through a 256-entry ``cw_fifo`` kept in a RAM macro and enter the 16-entry event
queue of ``cw_fw``. They leave in the order in which erl took their inputs. The queue is deep enough
that, while you follow the procedures of the interface document, no input of erl waits for you to pop
events, and neither do the units that feed erl.

One use of a connection, from its ``CONN_OPEN`` until its down event is popped, puts at most four
events into the queue:

.. list-table::
   :header-rows: 1

   * - Source
     - Events
   * - tcprx
     - one ``EVT_PEER_FIN``, because the FIN moves RCV.NXT past itself, and one ``EVT_PEER_RST``,
       because the RST takes the connection down in tcprx
   * - tcptx
     - one of ``EVT_CLOSED``, ``EVT_RETX_LIMIT``, ``EVT_KEEPALIVE`` and ``EVT_DROPPED``, because each
       ends the connection's TCP state. The ``EVT_DROPPED`` that answers a ``CONN_DROP`` of erl is
       swallowed (see Actions)
   * - erl
     - the down event of its stop. erl stops only a connection that is not down, and the connection
       stays down until it is opened again, so one use has one stop

A down event that starts a stop becomes the stop's cause and is not forwarded as well. Because a
connection is not reopened before its down event has been popped (interface document, section
Connection events and drops), 64 connections hold at most 64 x 4 = 256 events, and 16 of them can
already have moved on to the queue of ``cw_fw``. The bound also holds for a use that ends with a close
and no down event, which queues at most ``EVT_PEER_FIN`` and ``EVT_CLOSED``, provided that you pop those
before you open the connection again.

Firmware commands on a connection that is already down add events outside this bound. ``RegErlCmd``
kind 1, and kind 5 for each connection of the session, report ``EVT_DROPPED`` at once on a connection
that is down and not stopping. Only when these fill all 256 entries does erl wait: the input whose
action queues an event waits for you to pop, and the inputs behind it wait with it, except an AXI
error, which is taken past the arbiter as described under Structure.

Ordering and hazards
^^^^^^^^^^^^^^^^^^^^

``RECOVER_CONN_DOWN`` is sent only after pdurx has answered ``stopped``, and pdurx answers only once
every DRAM write it issued for the connection has completed. task therefore frees no buffer that a late
Data-Out could still reach. The event that caused the stop is queued behind the recovery message, so
firmware never sees a connection as down before its tasks have been handed to task, and must not reopen
it before that event. Events of a connection that arrive while its stop is in progress are forwarded at
once and can overtake the cause. Errors of a connection reach erl in the order pdurx found them, and
erl keeps that order per output queue.

An AXI error is reported to firmware by ``cw_fw`` (``EVT_AXI_ERROR``, at once) and stops the connection
through erl (``EVT_DROPPED``, once pdurx has stopped). Firmware handles the second event as any drop:
it closes the connection and may reopen it. The tasks of the connection are handed to task by
``RECOVER_CONN_DOWN``. They end at levels 0 and 1 and keep their entries at level 2 (see Behaviour at
levels 1 and 2).

Context
^^^^^^^

``sess_cfg`` is read for the session abort and for every SNACK, and ``pdu_tx`` for every SNACK. pdurx
names the session of a SNACK in ``rx_error.task_index``, and erl reads the session's ``erl`` field and
the connection's next StatSN before it takes the SNACK from its input queue. The session abort and the
SNACK lookup never overlap, because a session abort waits while a lookup is in flight and a lookup
waits for the abort's read. The ports ``sess_seq``, ``task_cmd`` and ``task_tx`` are held idle. erl
never writes context.

Reset
^^^^^

Reset empties every queue, marks every connection down and not stopping, and clears the session abort
sequencer. Nothing is taken before ``cfg.init_done``.

Checker
^^^^^^^

``cw_erl_checker`` asserts stable valid and data on every output until its transfer, that erl only
reads context and reads ``pdu_tx`` only for a SNACK at the head of its queue, that the commands to tcptx
are ``CONN_DROP`` or ``CONN_STOP`` and those to pdurx ``CONN_STOP``, that every ``tx_work`` is a
Reject or a status replay, that every Reject has reason 0x02, 0x04 or 0x06 and 48 bytes of data, and
that a stopping connection is always down.

Unit test
^^^^^^^^^

``dv/unit/erl_snack`` drives ``cw_erl`` alone with SNACKs of all four types on four connections whose sessions
run at levels 0, 1 and 2, and answers the ``sess_cfg`` and ``pdu_tx`` reads from its own tables. Its
reference model decides each SNACK without the serial arithmetic of the design: it walks back from the
next StatSN through at most 256 entries and stops at ExpStatSN, and a run is replayed only if every
StatSN of it was met on that walk. The expected ``tx_work`` sequence (kind, connection, StatSN, reason
and length) is compared in order, and so is the ``reject_header`` sequence, where each entry must be
the connection and the whole BHS of the SNACK that its Reject answers. Both take random back pressure,
and any output on the other four queues fails the test. About one SNACK in six aims at the far end of the status
ring, where ``next - BegRun`` is 255 to 257. The run ``seed4`` starts the StatSNs just below 2^32, so
the runs wrap. Each run fails unless replays, Rejects and dropped DataACKs all occurred.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+seed=``
     - random seed
   * - ``+snacks=``
     - number of SNACKs
   * - ``+stall=``
     - percentage of cycles with ``tx_work.ready`` low, and separately with ``reject_header.ready``
       low (default 20)
   * - ``+wrap=1``
     - start every connection's next StatSN between ``0xFFFFFF80`` and ``0x00000048``

``dv/unit/erl_stop`` (run ``stops``) checks three stops in order on open connections: an AXI error in
a task buffer must send ``CONN_STOP`` to tcptx, pdurx and tcprx and report ``EVT_DROPPED`` only after
``pdurx_stopped``; a drop by firmware must send ``CONN_DROP`` to tcptx and ``CONN_STOP`` to pdurx and
tcprx, and must report nothing for 200 cycles after ``pdurx_stopped`` until tcptx answers with
``EVT_DROPPED``, and then exactly one ``EVT_DROPPED``; a retransmission limit of tcptx must stop pdurx
and tcprx, send tcptx nothing and report ``EVT_RETX_LIMIT``. Each stop must also send one
``RECOVER_CONN_DOWN`` to task, and the unit must end idle. Run ``full_events`` holds
``event_out.ready`` low, fills the event queue with 256 FIN events of connections 4 to 6 and leaves
one more, of connection 1, at the input. An AXI error on connection 1 must then send ``CONN_STOP`` to
tcptx, pdurx and tcprx within 20 cycles, and once the queue drains the 257 FIN events must come in
order, followed by ``EVT_DROPPED`` of connection 1.

The runs ``held_events``, ``held_commands`` and ``held_commands_4`` (plusarg ``+held_events``) hold
``event_out.ready`` low while all 64 connections are opened and then, in six rounds that each visit
the connections in a random order, report a peer FIN from tcprx, are dropped by firmware, report a peer
RST from tcprx and a retransmission limit from tcptx, get tcptx's answer to the drop and report
``pdurx_stopped``. Each connection so queues the four events of the bound above, 256 in all. With
``+commands`` every fourth connection is instead stopped by firmware through ``pdurx_stopped`` and
gets eight task aborts and reassignments, offered alongside the rounds, and then a drop
(``RECOVER_CONN_DOWN``) that reports ``EVT_DROPPED`` at once, 208 events in all. Every input must be
taken within 16 cycles of being offered. After the rounds the events are held for ``+hold=`` cycles
(default 20,000), during which no event may come out, the unit must stay busy and the commands to
tcptx, pdurx and tcprx and the messages to task must all have come out. The events are then taken with
random gaps and must match, one for one and in order, the list that the testbench builds from the
rules in Actions as it offers the inputs.

The SNACK test does not cover pdutx's part (the status ring read and write and the StatSN check of the
entry), nor the Data and R2T SNACK, which task answers. The top-level test ``erl`` covers
them with an initiator that recovers at level 1:

.. list-table::
   :header-rows: 1

   * - Run
     - What it covers
   * - ``status_snack``
     - a lost SCSI Response, asked for again by a Status SNACK and replayed from the status ring
   * - ``r2t_snack``
     - a lost first R2T of a WRITE with two R2Ts outstanding, sent again after an R2T SNACK
   * - ``datain_digest``
     - a middle Data-In and a last Data-In with folded status that fail their data digest at the
       initiator, each replayed after a Data SNACK
   * - ``snack_gone``, ``dataack``
     - SNACKs for an ended task and for acknowledged or unsent StatSNs, rejected with reason 0x04
   * - ``header_digest_erl0``, ``_erl1``, ``_erl2``
     - a header digest error that resets the connection, with exactly one down event

Behaviour at levels 1 and 2
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Levels 1 and 2 are built only in part. An initiator that negotiates them sees the level 0 behaviour
above, with these differences and no others:

* Data-In carries the A bit wherever it carries the F bit, with the Target Transfer Tag and LUN set
  (see the pdutx unit), which is at most once every MaxBurstLength bytes as RFC 7143 (section
  11.7.2) allows. A DataACK SNACK is taken as the section Data and R2T SNACK describes, and frees no
  memory.
* A Status SNACK is answered as the section Status SNACK describes.
* A Data/R2T SNACK and an R-Data SNACK are answered as the section Data and R2T SNACK describes.
* After the Reject for a Data-Out with a data digest error, task sends a recovery R2T (RFC 7143,
  section 11.8) for exactly the failed PDU's range: Buffer Offset and Desired Data Transfer Length are
  the Buffer Offset and DataSegmentLength of the failed Data-Out, R2TSN is the task's next R2TSN, and
  the Target Transfer Tag is the task's own, as in every R2T. The Reject and the R2T reach pdutx
  through different queues, so their order on the wire is free. The initiator answers it with
  Data-Out whose DataSN starts at 0. The task ends normally once every byte has arrived.
* A recovery R2T counts against MaxOutstandingR2T until it leaves the task's R2T window (see Outstanding
  R2Ts below). It is sent even when the window is full, because the burst that lost the bytes cannot
  leave without them, but no new R2T follows until the window has room again. A task whose 16 R2T
  slots are all taken sends no recovery R2T and ends with CHECK CONDITION as at level 0.
* With DataPDUInOrder and DataSequenceInOrder both Yes, a Data-Out that the initiator skipped is
  asked for the same way. task keeps, per entry, the end of the highest Data-Out range it has seen in
  stream order (``data_next``, set to the immediate data length when the command is committed). A
  placed Data-Out with DataSN above 0 whose Buffer Offset lies above ``data_next`` leaves a gap, and task
  sends a recovery R2T from ``data_next``, or from the start of the R2T range that the Data-Out
  falls in when that is higher, to that Buffer Offset, with the task's next R2TSN, in the pass that
  ends the Data-Out. An R2T that the same pass would send waits for the next R2T pass. A Data-Out
  that failed its data digest moves ``data_next`` on as well, so its range is asked for once, by the
  digest path. DataSN 0 starts a sequence and is never judged. With either key No, PDUs may arrive
  in any order and no gap is judged. The gap check runs only at levels 1 and 2.
* A task entry, with its buffer and its status, is kept after TCP has acknowledged the task's last
  slot, until a PDU of the same connection ends whose ExpStatSN is above the StatSN of the task's
  status (serial arithmetic). Only then does its credit return to the session. A session whose window
  is closed while it holds entries with status sent gets one NOP-In with the Target Transfer Tag
  ``0x80000000`` plus the connection (see the task unit). The initiator must answer it with a NOP-Out
  that carries its ExpStatSN, or the session stays closed.
* When a connection of a level 2 session goes down, its tasks wait for reassignment as the section
  Connection recovery at level 2 describes.


Outstanding R2Ts
""""""""""""""""

The R2Ts of a task leave its window in R2TSN order, as the specification requires. task counts
every placed byte against the range of the R2T it falls in, or against the unsolicited part, so
the bytes that answer a recovery R2T complete the older range that lost them, and a burst answered
ahead of an older one does not let the older one leave. The task unit, section R2T window, gives the
fields. ``cw_task_checker`` asserts that a new regular R2T never makes the window hold more than
MaxOutstandingR2T R2Ts.

Connection recovery at level 2
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At level 2 a task keeps its allegiance to the connection it arrived on when that connection goes
down (RFC 7143, section 7.2). The task keeps its entry, its task buffer, its sense entry and its
completion, and waits until firmware reassigns it to another connection of the session, aborts it or
lets its Time2Retain run out. The ``RECOVER_CONN_DOWN`` sweep of task marks every such task as waiting
instead of ending it. A level 2 task whose ``retain_seconds`` is 0 is ended at once, as at levels 0
and 1.

While a task waits, nothing is sent for it:

* A backend or firmware completion is kept in the entry and the task moves to ``TASK_SENDING``
  without any transmit work.
* No R2T is sent, also when a WRITE is delivered in CmdSN order while it waits. A READ delivered
  while it waits is submitted to the backend as usual.
* ``TXDONE_ACKED`` and retire events of the old connection are ignored, so the task never enters the
  retention list of a connection that may be reused.
* A provisional entry is released by the sweep as at every level.

Time2Retain
"""""""""""

Firmware writes ``sess_cfg.retain_seconds`` with the session's DefaultTime2Wait plus
DefaultTime2Retain, in seconds. The task header stage copies it into each task when its command is
admitted. The waiting time is counted in units of 2^20 microseconds of ``RegTimeNow`` (about 1.05
seconds), on the free-running clock, so the task clock stays gated while tasks wait.

``cw_task_orphan`` keeps one deadline per connection in a 64 x 16 RAM. The first waiting task that
the sweep finds arms its connection with the deadline ``now + retain_seconds + 1`` units. The earliest
armed deadline is held in a register and compared with the unit count every cycle. When it is
reached, the unit reads the deadline of every armed connection (one a cycle, 64 cycles), marks those
that are due and finds the next earliest deadline. Each due connection is handed to task as
``RECOVER_CONN_QUIET``, which starts a sweep that ends the connection's waiting tasks exactly as the
level 0 and 1 sweep ends tasks: an entry is freed at once when neither the ring nor the backend holds
it, and otherwise when its command leaves the ring or its backend completion arrives. Tasks that were
reassigned in the meantime are not touched.

The Time2Retain end of a connection is therefore offered to task between ``retain_seconds`` and
``retain_seconds + 1`` units after the sweep of its drop reached its first waiting task, plus at most
200 cycles for the arm queue and two scans. Its sweep then takes 256 engine turns. A later drop of the
same connection index arms it again and moves the deadline of every task still waiting from the
earlier drop. The unit counts unit boundaries as the time base passes them, so a jump of the time
base by more than one unit in one cycle counts as a single unit.

Connection reinstatement
""""""""""""""""""""""""

Firmware logs in the new connection with the same CID as any new connection of the session and
then hands the waiting tasks over one at a time with reassign commands (see the interface
document, section Connection recovery at level 2). The new connection continues the StatSN sequence
at the ExpStatSN of its first Login Request, which RFC 7143 (section 11.12) defines as the initiator's
ExpStatSN of the old connection. Every status the initiator has not acknowledged is sent again on the
new connection with a new StatSN when its task is reassigned.

The waiting tasks whose status that ExpStatSN acknowledges will not be reassigned. Firmware releases
them with ``RegErlCmd`` kind 7 (``RECOVER_STATUS_ACK``), which names the old connection and carries the
ExpStatSN in ``RegErlArg``. Its sweep frees every waiting task of the connection in
``TASK_STATUS_SENT`` whose StatSN lies before the ExpStatSN (serial arithmetic). The StatSN of a task is
the one that its last ``TXDONE_CREDIT`` reported.

Task reassignment
"""""""""""""""""

``RegErlCmd`` kind 2 (``RECOVER_REASSIGN``) names the task, its old connection and the new connection,
and ``RegErlArg`` carries the ExpDataSN of the TASK REASSIGN request. erl forwards the command to task
unchanged. The command is carried out only when the task is waiting, belongs to the old connection
and is not being aborted. Any other reassign command is dropped without an answer, so firmware checks
the task before it answers the TASK REASSIGN (see the interface document). The task then belongs to
the new connection, stops waiting and continues from its state:

.. list-table::
   :header-rows: 1

   * - Task state
     - Action on the new connection
   * - ``TASK_ORDERING`` (READ and other commands), ``TASK_DRAINING``, ``TASK_SUBMITTED``,
       ``TASK_FIRMWARE``
     - nothing now. The completion is sent on the new connection when it arrives
   * - ``TASK_ORDERING``, ``TASK_COLLECTING`` (WRITE)
     - R2Ts for every byte from the first one not received to the end of the transfer, with the
       usual MaxBurstLength and MaxOutstandingR2T rules, sent at once when the task collects and
       after its delivery otherwise. The restart point is the end of the immediate data while
       unsolicited data is missing, else the start of the oldest R2T in the window, else the next
       R2T offset, and the bytes are counted afresh from there. The window starts
       empty. For a WRITE, ExpDataSN names the first R2T the initiator has not received (RFC 7143,
       section 7.2.2), so R2TSN goes on from it, and R2Ts lost with the old connection are
       numbered again. ExpDataSN 0 acknowledges no R2T, and neither does a value above the task's
       next R2TSN, which is ignored. R2TSN then goes on from the oldest R2T still outstanding at the
       drop (the oldest R2TSN of the task's window), because the
       outstanding R2Ts may have been lost with the old connection
   * - ``TASK_SENDING``, ``TASK_STATUS_SENT``, READ with GOOD status
     - Data-In from the begin DataSN given below, then the status, as a new completion
   * - ``TASK_SENDING``, ``TASK_STATUS_SENT``, any other task
     - the SCSI Response again, with the kept status, sense length and residual

Every status sent after a reassignment takes the next StatSN of the new connection, is copied to that
connection's status ring, and is retained until that connection's ExpStatSN passes it. A WRITE
reassignment assumes that the bytes below the restart point have all been placed, which holds when
DataPDUInOrder and DataSequenceInOrder are Yes and no R2T was lost before the drop. Bytes placed
above an open hole are asked for and placed again.

``cw_task_reassign`` passes the ExpDataSN of the request to the engine in ``recover.length`` as
received (all ones when it does not fit), because ``recover.sn`` carries the Data-In restart point.

Data-In after reassignment
""""""""""""""""""""""""""

A READ resumes from the rebase point that pdutx keeps in ``task_tx`` (``data_sn_base``,
``rebase_offset``, ``segment_len``, ``next_data_sn``, ``final_sent``). ``cw_task_reassign`` reads that
word before the command reaches the engine and chooses, for the ExpDataSN E of the request:

* when E is 0, above ``next_data_sn`` or below ``data_sn_base``: begin DataSN 0 and offset 0,
* when E equals ``next_data_sn`` and ``final_sent`` is set, so every byte has been sent: begin
  DataSN E and an offset past the end,
* otherwise: begin DataSN E and offset ``rebase_offset``.

The offset is limited to the length of the completion, and the choice takes one cycle after the read
returns. The engine then sends ``TXW_DATA_IN`` with the begin DataSN in ``sn``, the offset in
``offset``, the rest of the completion as ``length`` and, when E is mapped and data is left,
``reason`` bit 2 (restart). When no data is left, only the SCSI Response is sent, with ExpDataSN
equal to the begin DataSN.

A restart steps from the rebase point to the begin DataSN without sending, one skipped PDU a pass
through the pdutx pipeline, as a Data-In replay does. The skipped PDUs are cut as they were first
sent, with the segment length of the rebase point and a short PDU at each multiple of
MaxBurstLength, so E is mapped to the offset it had whatever the two lengths are. From E on, pdutx
builds the Data-In PDUs with the new connection's ``datain_segment_len``, numbers them from E, ends
the bursts where the first transmission did, folds a GOOD status without sense into the last one
and writes the new rebase point (E, its offset, new segment length) with the first. The engine
keeps E as ``rebase_sn`` in the task record.

Because every Data-In after the reassignment is numbered through the new rebase point, a Data SNACK
or R-Data SNACK that the initiator sends on the new connection afterwards maps its DataSN to the
offset the PDU was resent with, also when the new segment length is smaller. A SNACK that arrives on
the new connection before the reassignment names a task that is not yet allegiant to it and is
answered by a Reject. The old connection is down, so nothing it received is looked at.

Note that RFC 7143 (section 11.5) lets ExpDataSN 0 stand for the last DataACK. The block keeps no
DataACK reference for this purpose, so ExpDataSN 0 resends every Data-In from DataSN 0.

Level 2 limits
""""""""""""""

* A command that was accepted on the dropped connection but not yet delivered in CmdSN order is kept
  and waits like every other task, so the initiator must reassign it. A retry with the same CmdSN is
  dropped as a duplicate.
* A WRITE reassignment solicits from the start of the oldest R2T still in the window (or from the
  end of the immediate data while unsolicited data is missing), so data that arrived above that
  point is solicited and placed again.
* A restart walks one pipeline pass per skipped PDU, up to 65,535 passes, and the connection's
  other PDUs wait meanwhile.
* A session abort (kind 5) at level 2 drops the connections, so their tasks wait like after any drop.
  Firmware ends them with kind 0 or lets Time2Retain run out.
* The old connection's transmit work list drains one item a step after its close. Firmware must not
  reassign a task whose item may still be in that list, which the login of the new connection
  normally outlasts by far. The block does not check it.


Not built yet
^^^^^^^^^^^^^

* A DataACK frees no memory, because the task buffer is kept for the status anyway.
* A Status SNACK for the StatSN of a task that was answered after an R-Data SNACK replays the PDU
  that first carried the status, not the SCSI Response with the SNACK Tag, because that response is
  not copied to the status ring.
* The SCSI Response after an R-Data SNACK takes its StatSN from the task's status. Should the
  status not have been sent when the resend ends, which the order of the work list prevents, the
  response would carry the next StatSN without taking it.
* The gap check needs a later Data-Out of the same sequence. A skipped last Data-Out of a sequence,
  or a skipped first and last one, is not found, and the task waits. At level 0 no gap is judged.
  A gap that spans the end of one R2T range and the start of the next is asked for only from the
  start of the later range, and the earlier range waits.
* A Data SNACK is answered only for a READ on the fast path. A READ that firmware completed is
  rejected, because its Data-In length is not kept in the task entry.
* A Data SNACK for DataSNs that were never sent, or for a READ whose status was not GOOD, sends
  nothing and no Reject.
* Firmware PDUs and ping replies that advanced StatSN keep no data segment for a Status SNACK replay
  beyond what is listed below.
* A status ring entry is checked for its StatSN only when it is read for a replay. An entry that fails
  the check is dropped silently, so the initiator sees neither the status nor a Reject. With the range
  check above this can happen only when the SNACK names a StatSN whose status ring write has not
  completed yet.
* Whether the data segment of a replayed NOP-In (ping reply) or firmware PDU that advanced StatSN is
  still in place has not been checked. Only sense buffers, task buffers and the rejected headers in the
  status ring are known to be kept until ExpStatSN passes their StatSN.
* The context ports ``sess_seq``, ``task_cmd`` and ``task_tx`` are held idle.
* No confirmation from tcptx that it has stopped reading a connection's task buffers is awaited.
