Task unit (cw_task)
~~~~~~~~~~~~~~~~~~~

The task unit admits every CmdSN-bearing request into its session window, keeps the
256-entry task table, collects WRITE data with R2Ts, submits READ and WRITE commands to
the flash backend in CmdSN order per session, fetches backend completions and decides when
an entry is free again. It keeps a working copy of every task record in its own RAM and
mirrors each change into the ``task_cmd`` and ``sess_seq`` context tables, which pdurx,
pdutx and erl read.

Structure
^^^^^^^^^

================== ===================================================================
File               Contents
================== ===================================================================
cw_task_hdr        header intake, CDB decode, session configuration read
cw_task_decode     opcode, LUN, LBA, length and fast-path decision from the BHS
cw_task_window     session starts, window, reorder ring, credits, NOP-Ins and pings, ITT insert
cw_task_pick       round-robin choice of the window step and its session
cw_task_itt        ITT table: the key of every task, compared in parallel
cw_task_free_list  free list of entry indices, loaded after reset
cw_task_engine     event arbiter, task records and their forwarding, pending R2Ts
cw_task_update     update of a record by its event, R2T decisions, task end
cw_task_request    header requests: allocation, Data-Out and SNACK lookup, Login slot
cw_task_address    task buffer, header record and login slot addresses from registered bases
cw_task_gate       output queues held until the context mirror has been written
cw_task_submit     submission entries and the backend doorbell
cw_task_complete   completion ring fetch and epoch filter
cw_task_reassign   recovery command intake, Data-In restart point of a reassignment
cw_task_orphan     Time2Retain deadlines of connections with waiting tasks
================== ===================================================================

The window stage and the engine are each a single in-order pipeline. The window stage
handles one session event a cycle (a header, an engine event, a delivery, a submission, a
credit update, a session start, a NOP-In or a ping). The engine picks an event in the issue
cycle, reads its record in the read cycle and updates it in the update cycle that follows,
forwarding its last write, so two events for one task may follow back to back. The issue cycle
ends at the read address, which is registered in one copy for each group of six record macros
(three macro columns, 192 bits of the record). The task buffer, header record and login slot
addresses are formed in the update cycle from the registered task index and connection.

An event's effects on the status retention lists (the ExpStatSN of a ``pdu_end`` and the clearing
of a connection that went down) are applied in its read cycle, together with the update of the
event before it, so they keep the order of the events. The engine picks an event only while each
of its output queues has room for three more entries: the picked one and the two in the read and
update cycles. ``cw_task_checker`` fails on any engine push into a full queue. Run ``task/backpressure``
withholds 75 % of the ready cycles of every output and is the unit run that fills these queues to
their last entry.

Session state
^^^^^^^^^^^^^

The window stage keeps one 393-bit record per session in a ``cw_sram_1r1w`` of 32 words
(nine 32x46 register files after synthesis). Only the bits its arbiters need are flops:
the started flag of each session, the deliver, submit, credit and NOP-In request bits, a
closed-window bit, a short-of-entries bit and a yielded bit of each session, the count of open
slots without an entry, the count of running sessions, the sum of their quotas, and for each
connection its borrowed entries, its session and two ping bits.

================= ====== ==========================================================
Field             Bits   Contents
================= ====== ==========================================================
tsih              16     TSIH of the running session instance
exp, max          32, 32 ExpCmdSN and MaxCmdSN
window            7      open window slots (MaxCmdSN - ExpCmdSN + 1)
held              9      delivered or immediate entries not yet free
retained          9      entries kept for ERL 1 or 2 after their status
lag               7      delivered slots not yet submitted
quota, erl        9, 2   last session parameters seen
last_conn         6      connection of the last request, for NOP-Ins
closed            1      window at zero
unbacked          7      open slots that hold no entry yet
occupied          64     ring slot holds an entry
ready             64     ring slot committed
go                64     ring slot may be submitted
direct            64     ring slot holds a request that collects no data
================= ====== ==========================================================

A step is picked in one cycle, which also reads its record, and is executed in the next,
which writes the record back. A record written in the cycle of a read is taken from a
register instead of the RAM, so steps of one session may follow back to back. A record of
a session that was never started reads as zero. The header at the head of intake stays
there until it is accepted, so it is picked again only after its execute cycle. Engine events are popped when they are picked. The engine request queue is
offered a step only while it holds at most one entry, which leaves room for the steps in
the execute and pass cycles.

Normal operation
^^^^^^^^^^^^^^^^

A header from pdurx (``HDR_COMMAND`` or ``HDR_NON_SCSI``) waits for its session
configuration. A request of a session that does not run under the TSIH of that configuration
is answered with ``HDR_DISCARD``. Its CmdSN offset from ExpCmdSN is computed in the execute
cycle from the record just read. A non-immediate request is admitted when its offset is below
the open window and its ring slot (CmdSN modulo 64) is empty, and it takes the entry that its
slot set aside (see Credits). An immediate request is admitted when an entry is spare (free,
backing no open slot and not kept back for a session that is not running), its connection has lent out fewer than two entries and the session's open window
slots and held entries number less than its quota plus 8 (two per connection of the session). An
immediate ping of up to 16 KiB takes no entry (see Pings). A refused immediate request is answered with
``HDR_TOO_MANY_IMMEDIATE``, so pdurx skips its data and erl sends a Reject with reason 0x06.
A refused NOP-Out that answers a NOP-In and any other refused request are answered with
``HDR_DISCARD``. Either answer consumes nothing. An immediate Text, Task Management or Logout
request without a data segment takes no entry at all: it is answered with
``HDR_HEADER_TO_FIRMWARE`` and pdurx hands its header to fw, which queues it with flag bit 3
(no entry), so firmware answers it without a completion. An admitted request takes an entry
from the free list, marks its ring slot and is answered once the entry is written:

=================== ================================================= ============================
Request             Verdict                                           data_addr, data_limit
=================== ================================================= ============================
fast READ or WRITE  ``HDR_ACCEPT``                                    task buffer, WRITE length
other SCSI command  ``HDR_TO_FIRMWARE``                               task buffer, buffer size - 64
non-SCSI request    ``HDR_ACCEPT``                                    task buffer, buffer size - 64
Login Request       ``HDR_ACCEPT``, task_index = session              login slot + 64, 8192
no entry to borrow  ``HDR_TOO_MANY_IMMEDIATE`` (immediate request)    none
immediate ping      ``HDR_PING``, no entry, or                        ping area, 16384
up to 16 KiB        ``HDR_TOO_MANY_IMMEDIATE`` while the area is busy
no data (see below) ``HDR_HEADER_TO_FIRMWARE``, no entry              none
Data-Out            ``HDR_ACCEPT`` or ``HDR_PROTOCOL_ERROR``          task buffer, transfer length
                                                                      (unsolicited: its end)
=================== ================================================= ============================

The task buffer is ``task_buffer_base + (index << task_buffer_shift)``. A request for firmware
keeps its data from offset 0 and its header record at ``data_limit``, the last 64 bytes of the
buffer, where pdurx writes the 48-byte BHS and 16 zero bytes. The transfer of a SCSI command
off the fast path is capped at the buffer size less 64 for the same reason. The login slot of
a connection is ``control_base + (conn << 15)``, with the header record at its start and up
to 8192 bytes of data 64 bytes above it. pdurx passes the header of a refused PDU to erl itself,
so ``data_addr`` of ``HDR_PROTOCOL_ERROR`` carries nothing. Solicited Data-Out names its task through the Target
Transfer Tag, which holds the task index in bits 7:0 and a 4-bit generation in bits 11:8.
Unsolicited Data-Out is found through the ITT table (see ITT table). Either way the entry must be
collecting data on the same connection.

pdurx refuses a PDU whose data would pass ``data_limit``, places none of it and has erl send a
Reject with reason 0x04. task uses this for the unsolicited data that the session keys forbid. A
SCSI command with the W bit whose immediate data ImmediateData = No or FirstBurstLength forbids is
answered with a data limit of 0, so the command is rejected and its entry released without consuming its CmdSN. An
unsolicited Data-Out gets the end of the task's unsolicited part as its limit (the immediate data
length with InitialR2T = Yes, else FirstBurstLength or the transfer length), and
``HDR_PROTOCOL_ERROR`` when that part has no room above the immediate data.

The engine and the submission stage keep ``task_buffer_base``, ``task_buffer_shift``,
``control_base``, ``backend_sq_base`` and ``sense_base`` in their own flops, which follow the configuration one
cycle later, and the completion fetch keeps the ring mask of ``backend_cq_shift`` in the same way.
The engine adds the header record and login offsets to its copies in the cycle after, so its slot
bases settle two cycles after the configuration. The start-up order (Cicada-TOE interface, section Start-up and reset) writes the
bases in step 2 and sets backend drained in step 5, so they have settled before the first command
is accepted.

``pdu_end`` with commit = 1 sets the ring slot ready. Commit = 0 releases the entry and its
slot, so the initiator's retry with the same CmdSN is accepted. The ring is delivered in
CmdSN order: ExpCmdSN advances over ready slots, one a cycle. A delivered READ is queued
for submission. A delivered WRITE collects its data. Immediate data and, with InitialR2T
= No, unsolicited data up to FirstBurstLength are expected first, and R2Ts of at most
MaxBurstLength cover the rest in the R2TSN window described below. The WRITE is submitted
once every byte of its transfer has been counted. The ring slot of a delivered task stays
taken until the task is submitted, and submission follows the ring, so the backend and
the firmware queue both see each session's commands in CmdSN order. Immediate requests
bypass the ring and are submitted as soon as their data is complete.

Submission writes a 64-byte ``backend_sqe_t`` at ``backend_sq_base + tail * 64`` and
requests the write of the new tail to ``backend_sq_doorbell`` right behind it, so every
entry has a doorbell write of its own. dma holds the doorbell until the entry's B response
has returned (see the DMA engine, Writes). ``sq_tail`` is the tail of the last doorbell
write that completed. While ``cfg.backend_enable`` (``RegCtrl`` bit 1) is clear, no new entry
is written and the requests wait in the submission queue in their order. Entries already
written still get their doorbell, and setting the bit again resumes the queue from its head.
Requests wait
for the submission stage in a queue with room for every task (256 entries, a RAM), so a full
submission ring holds back only the submissions and never the header answers to pdurx. The
tag holds ``cfg.epoch``, the generation and the task index. A ``cq_doorbell`` message
carries the backend's completion tail. The unit reads up to 64 entries a request, drops entries whose
epoch differs from ``cfg.epoch``, and for each completion sends ``TXW_DATA_IN`` (a good
READ) or ``TXW_STATUS`` to pdutx. A good READ also sends ``tx_prefetch`` from the same
engine cycle. The sense length of a completion travels in ``tx_work.reason``.

A Login Request (opcode 0x03 in the BHS) is accepted whatever the state of its session, with
no CmdSN check, no session start, no entry and no quota. It only uses the login slot of its
connection. Its answer carries the session in ``task_index``, and pdurx returns it in
``pdu_end``, where ``data_sn`` = 0x03 marks the PDU as a login. Commit = 1 sends
``fw_request`` with ``EXC_LOGIN``, task 0, the slot start as record address and the data 64
bytes above it at once, outside the CmdSN order. Commit = 0 sends nothing.

A ``pdu_end`` with ``task_valid`` = 0 comes from a header that was answered without an entry
(discarded, refused for immediate data or handed to firmware with its header), from a ping in the
ping area or from a login. Such an end touches no entry, and only its ExpStatSN, its ping flag and,
for a login, its session are used. A ``pdu_end`` commits or releases a provisional entry only if
the entry's connection matches.

Firmware commands and non-SCSI requests go to ``fw_request`` in CmdSN order, with the header
record and the start of the task buffer as addresses. The ``fw_request`` queue is a RAM with room for
one request for every task entry and one login for every connection, plus the three that the engine
may still push, so while each initiator waits for a Login Response before its next Login Request the
engine never waits for firmware to pop the exception queue. A NOP-Out ping that holds an entry (a
non-immediate ping, or an immediate one with more than 16 KiB of data) becomes
``TXW_NOP_REPLY`` with its data from the start of the task buffer. A NOP-Out with ITT 0xffffffff only advances the window.
Firmware ends a SCSI command with ``fw_completion``, which sends its Data-In or status like
a backend completion, and ends a non-SCSI request the same way, which frees its entry.

ITT table
^^^^^^^^^

Unsolicited Data-Out and SNACKs name their task by ITT, and ``cw_task_itt`` finds it from the
session and the ITT. The table has one entry for each task index, with the 37-bit key (session
above ITT) and a valid bit. Every admitted request writes its key into the entry of the task index
it takes, so the insert never fails and every ITT that is unique within its session is found,
whatever values the sessions use. The engine event that frees the task (``SESS_RELEASE`` or
``SESS_FREE``) carries its index and clears the valid bit.

A lookup compares the header's key with every valid entry in the header's execute cycle. The
entries are compared in 32 groups of eight, and each group registers whether it matched and its
lowest matching entry. In the next cycle the lowest group that matched gives the task index, which
goes to the engine with the request. Every lookup is therefore answered in the same time as any
other header, and the header stage never waits for the table. When two live tasks of a session hold
the same ITT, which only an initiator that reuses a live ITT can cause, the lookup names the one
with the lower task index.

The session and connection state of the unit is kept in RAM, but this table is in flops, because
every lookup compares all 256 keys at once. It is never read by address. At the reduced size it
has 32 entries of 34 bits in four groups.

========================================== ===================================================
Item                                       Cost
========================================== ===================================================
lookup                                     none, answered in the cycle after the header's
                                           execute cycle like any other header
flops                                      9,472 key bits, 256 valid bits, 32 group match
                                           bits and 96 entry bits
compare                                    256 compares of 37 bits
RAM                                        none
========================================== ===================================================

R2T window
^^^^^^^^^^

Every R2T of a WRITE, regular or recovery, keeps its range in one of 16 slots of the task record,
the slot of its R2TSN modulo 16. The R2Ts in the window are those from ``r2t_oldest`` up to
``r2t_sn - 1``. The task record grows by these fields:

================= ============ =====================================================================
Field             Bits         Contents
================= ============ =====================================================================
``r2t_oldest``    16           R2TSN of the oldest R2T in the window
``unsol_left``    21           unsolicited bytes above the immediate data not yet placed
``r2t_slots``     16 x 65      per slot: busy, recovery, start, end and, for a regular R2T, the
                               bytes of its range not yet placed (``left``)
================= ============ =====================================================================

A Data-Out is counted against the range it starts in: the busy regular slot whose range holds its
Buffer Offset (16 compares of the update cycle), or the unsolicited part. It counts at most the
bytes its range still waits for, so a Data-Out that arrives again after its range is complete, or
one outside every waiting range, is placed but not counted. The PDUs of a range may arrive in any
order. A WRITE is submitted once ``data_placed`` reaches its transfer length.

A recovery R2T asks again for part of the unsolicited part or of a regular range, and those bytes are
counted there when they arrive. The oldest R2T leaves the window when its range is complete. A
recovery R2T is complete once it is the oldest, because the range it lies in has an older R2TSN and
has left, or once the unsolicited part is complete. One R2T leaves per engine pass, and a pass that
retires one marks the task pending, so the R2T vector retires the next one or sends a new R2T. A new
regular R2T needs ``r2t_sn - r2t_oldest`` below MaxOutstandingR2T after the pass. A recovery R2T
needs only a free slot. When all 16 are taken, the task ends as after a digest error at ERL 0, and
the range of a gap counts as answered.

A Data-Out at ERL 1 or 2 with DataSN above 0 that starts beyond ``data_next`` (the end of the
highest Data-Out seen) reveals a gap only when DataPDUInOrder and DataSequenceInOrder are both Yes.
The recovery R2T then asks for the bytes from ``data_next``, or from the start of the range the
PDU falls in when that is higher, up to the PDU. A Data/R2T SNACK names R2Ts by R2TSN. When every
one of them lies in the window, task resends them one a pass from their slots, with their old
R2TSN, offset and length, and skips any that has left meanwhile.

At ERL 0 a ``RECOVER_DIGEST_ERROR`` takes the lost bytes off their range without counting them, and
no R2T is sent for the task afterwards. Once its window is empty and its unsolicited part is
complete, the task goes to the submission queue with a sense request instead of a backend request.
The submission stage writes 64 bytes to ``sense_base + task * 64``: the SenseLength 18 and the
fixed-format sense data of the iSCSI condition protocol service CRC error (sense key ABORTED
COMMAND, ASC 0x47, ASCQ 0x05). When the write has completed, it answers like a backend
completion with CHECK CONDITION and sense length 18, and the engine sends the status. A sense
write waits for no ring entry and for no ``backend_enable``, but it does wait behind the requests
queued before it. A failed sense write does not stop the submission stage. erl drops the task's
connection, and the completion then carries sense length 0.

A reassigned WRITE restarts from the lowest byte that may be missing: the end of its immediate data
while its unsolicited part is incomplete, else the start of its oldest R2T, else the next R2T
offset. Every byte below that point has been placed.

Credits
^^^^^^^

Each session counts its open window slots (MaxCmdSN - ExpCmdSN + 1) and its held entries
(delivered or immediate, not yet free). MaxCmdSN advances only while the sum stays within
the session quota (``sess_cfg.quota``, or ``default_quota`` when zero) and the ring keeps
room for every undelivered and unsubmitted slot. A slot also needs a spare entry: the window
stage counts the open slots of all sessions that hold no entry yet (``unbacked`` in each record
and their total in a flop) and opens a slot only while the free list holds more entries than
that total. An admitted non-immediate request takes one of the entries so set aside, so it always
finds one, and a slot whose entry is released again (``SESS_RELEASE``) counts as open without an
entry. The total counts a released entry from the cycle the engine queues its ``SESS_RELEASE``, when
the entry reaches the free list, so no credit step sees it as spare before its slot is counted again.
Quotas may therefore sum above 256. A credit step also leaves one spare entry for every
session that is not running (32 less the running count), and immediate requests never take these,
so a session that starts while the others sit idle on open windows finds at least one. The window
stage keeps the total of open slots without an entry plus these kept-back entries in a flop, formed
from their next values, so a credit step and an immediate request compare that flop with the free
count. While fewer than 32 sessions run, their
windows can therefore stay below their quotas even when the quotas fit in the table. A credit step
that finds too few spare entries opens what
it can and marks the session as short. Every entry that returns to the free list gives each short
session another credit step. A session that still has open slots opens no more while another
session is short, and is marked as yielded, so it gets another credit step once no session is
short.

While the quotas of the running sessions add up past 256, a session also keeps at most its share
of open slots without an entry (``unbacked``). The share is 256 divided by the running sessions,
rounded down and capped at 64, and comes from a 33-entry table indexed by the running count, so a
session that stops sending holds no more than its share and the others can always take the rest.
A session start takes its window under the same rule, and a session that was not running may also
take its own kept-back entry, so it starts with at least one slot and then grows as the others use
their slots. The window stage keeps the running count, the quota sum and the quota that each
session adds to it in flops, updated by every start, stop and header step, and registers the share
for the next step. A start forms its own share in its pick cycle from the sum with its session's
quota replaced by the new one, and from the running count it will have, so a start that replaces a
running instance counts only the new quota. A start is therefore not picked while a header or
another start executes, because either may change the sum. Slots opened before the quotas passed
256 stay open until they are used, because MaxCmdSN never decreases.

Immediate requests take only spare entries, and may go past the quota by up to 8 entries a
session, because RFC 7143 (section 4.2.2.1) asks a target to take one immediate Task Management
request and one other immediate request on every connection at any time. An immediate Task
Management request has no data and takes no entry, so the two entries a connection lends go to
requests of any kind. Each connection counts its borrowed entries in 2 bits. A borrow adds one, and
the ``SESS_RELEASE`` or ``SESS_FREE`` event of a borrowed entry takes one away. While a session
holds such entries, no credit is given back to it.

Pings
^^^^^

An immediate NOP-Out ping (ITT other than 0xffffffff) with at most 16 KiB of data takes no entry
and no window slot. The window stage passes its header to the engine as ``ENG_PING``, with the
ping's ExpStatSN in the CmdSN field, and the engine answers it from the ping area state of the
connection, one 34-bit word per connection in a 64-word ``cw_sram_1r1w``:

============ ====== ===============================================================
Field        Bits   Contents
============ ====== ===============================================================
busy         1      an accepted ping with data owns the ping area
echoed       1      its echo has left, and stat_sn holds the echo's StatSN
stat_sn      32     StatSN of the echo
============ ====== ===============================================================

A ping without data is always answered with ``HDR_PING`` and leaves the word alone. A ping with
data is answered with ``HDR_PING``, the ping area (``control_base + (conn << 15) + 16384``) as
``data_addr`` and 16384 as ``data_limit`` when the area is free, and the word becomes busy. The
area is free when it is not busy, or when its echo has left and the ping's ExpStatSN has passed the
echo's StatSN. Because ExpStatSN never moves back on a connection, the ping's own ExpStatSN is the
newest one task could compare. A busy area gives ``HDR_TOO_MANY_IMMEDIATE``.

pdurx marks the ``pdu_end`` of such a ping (``ping`` = 1) and returns its ITT. With commit = 1 the
engine sends ``TXW_PING_ECHO`` with the ITT, the data length and the ping area address. With commit
= 0 no echo is sent, and a ping with data frees the area. The echo's ``task_index`` holds the
connection in its low bits and, above them, a count of the connection's drops, which the update
stage keeps in flops (2 bits at both sizes). pdutx reports the StatSN of an echo with data as
``TXDONE_PING`` with the echo's ``task_index``, and the engine then marks the word echoed if it is
still busy and the count in the report is the connection's count. ``RECOVER_CONN_DOWN`` frees the
area of its connection and advances its count, so the report of an echo sent before a drop never
marks the area of a ping taken after it. A report would have to lag by four drops of its
connection to match again. The word is
read in the issue cycle of the ping header or of the ``TXDONE_PING``, written in the update cycle,
and the write of the cycle of the read is forwarded. A ping with data and a ``TXDONE_PING`` always
write the word back, unchanged when they leave the area as it was, so the write enable does not
wait for the StatSN compare. Every word is cleared with the records after
reset.

ctx passes every firmware write of a ``sess_cfg_t`` to task (``sess_setup``) and completes the
write only once task has queued it. A valid configuration whose TSIH is not the one the session runs
under starts the session: ExpCmdSN = ``initial_cmd_sn`` and a window of min(quota, 64) slots, or
fewer when fewer entries are spare, the slots of a session it replaces and the entry kept back for
a session that was not running counting as spare. The
record and its ``sess_seq`` mirror, which carries the TSIH, are written at once, so every PDU from
then on carries the window, and firmware reads the mirror before it sends the final Login Response.
A configuration written invalid stops the session and hands back its slots. A valid one with the
running TSIH changes nothing, because the quota and ERL of each request header are taken anyway.

``TXDONE_CREDIT`` marks a task's status as sent and ``TXDONE_ACKED`` frees the entry, bumps
its generation and removes its ITT. At ERL 1 and 2 ``TXDONE_ACKED`` instead appends the task
to its connection's retention list in ``cw_task_retain``, which holds the lists in StatSN
order (next pointers, StatSN and generation in two 256-entry ``cw_sram_1r1w``, the newest
ExpStatSN of each connection in a third). Every ``pdu_end`` taken by the engine records its
ExpStatSN and asks for a walk of its connection. The walk compares the head's StatSN with
that ExpStatSN and, when it has been passed, hands the task back to the engine as a retire
event, which frees it like ``TXDONE_ACKED`` at ERL 0 if its generation still matches and its
status is sent. The walk then goes on with the next head. ``RECOVER_CONN_DOWN`` empties the
connection's list, and the sweep ends its tasks as before. A session whose window had closed sends
``TXW_NOP_WINDOW`` on the connection of its last request when it reopens.

While a session's window is closed at ERL 1 or 2, or while any session is short of entries, each
of its connections whose retention list holds a task gets a ``TXW_NOP_EXPSTATSN`` (a ping, Target
Transfer Tag ``0x80000000`` plus the connection). A connection is armed after reset, when a status
(``TXW_STATUS``, ``TXW_DATA_IN``, ``TXW_NOP_REPLY`` or ``TXW_PING_ECHO``) leaves task for it on
``tx_work``, and when two ticks of a free-running
65,536-cycle timer have passed since its last ping. Its ping leaving on ``tx_work`` disarms it.
For the pings a session counts as short only while its quota, ring and share would allow more open
slots than the entries that back no open slot, the kept-back ones included, can back. A session
held below its quota only by the kept-back entries is therefore not short here, and the
connections of the other sessions are not pinged after every status for it. The window stage keeps this in a second bit of each session,
set and cleared with the short-of-entries bit by credit steps and starts.
``tx_work`` is where statuses and pings of a connection take the order pdutx sends them in, so only
one ping is on its way from the window stage to ``tx_work`` at a time. The request bit of a connection (list not empty, session closed or some session short, armed) is registered,
a round-robin arbiter over the 64 bits loads one candidate register, and the candidate's step reads
the session record and sends the ping only if the window is still closed or a session is still
short. The session of each connection is kept in a flop array written by ``SESS_RETAIN``. Every
``tx_work``, ``hdr_rsp`` and ``fw_request`` leaves at the earliest in the cycle ctx accepts
the last context write made before it, so a reader never sees an older entry.

Command latency
^^^^^^^^^^^^^^^

A READ passes the window stage twice: as a header and when its commit delivers it. A
commit of the slot at ExpCmdSN delivers it in the same execute cycle instead of setting a
ring bit for a later step. A request that collects no data (no W bit) and has no older
delivered slot waiting is delivered and submitted by one engine step (``submit`` set in
``ENG_DELIVER``), and its ring slot is freed at delivery. Any other task is submitted after
its ``SESS_GO``, and a GO of the oldest delivered slot submits it in the same execute
cycle. A header from pdurx starts its session configuration read in the cycle it arrives,
and the response loads the head register in the cycle it returns, when nothing is queued
ahead of them. A request from the window stage reaches the engine in the cycle it is offered
when its queue is empty. A ``pdu_end`` from pdurx does so only when its queue is empty and no
other engine source asks in that cycle. Otherwise it is queued and takes its turn in the
arbiter, because its valid arrives late in the cycle and the task index it selects loads every
copy of the record read address. The entry's beats go to dma from the cycle its request is
accepted, and its doorbell request follows two cycles after the entry request, so dma can issue
the doorbell's AW in the cycle after the entry's B. The specification's budget from the last byte
of a Command PDU to the backend doorbell is 80 cycles. ``make test``, run ``top/perf``,
measures it, and the known issues give the figure.

Errors and task end
^^^^^^^^^^^^^^^^^^^

============================ ==============================================================
Event                        Action
============================ ==============================================================
``RECOVER_DIGEST_ERROR``     ERL 0: no R2T follows, and the task ends with CHECK CONDITION
                             and sense data once its R2Ts are answered, instead of being
                             submitted. ERL 1 and 2: a ``TXW_RECOVERY_R2T`` asks for the lost
                             range again with the next R2TSN and takes a slot of the task's
                             R2T window (see R2T window above)
``RECOVER_TASK_ABORT``       the task ends once it is neither in the ring nor at the backend
``RECOVER_CONN_DOWN``        a 256-cycle sweep releases provisional entries and ends every
                             task of the connection below ERL 2 once the backend no longer
                             holds it. ERL 2 SCSI tasks keep their entries and wait, and
                             the entries of other requests end at every level
``RECOVER_CONN_QUIET``       Time2Retain has run out: a sweep ends the waiting tasks of the
                             connection as above
``RECOVER_STATUS_ACK``       a sweep frees the waiting tasks of the connection whose status
                             StatSN lies before ``recover.sn``
``RECOVER_REASSIGN``         a waiting task moves to ``new_conn`` and continues (see the error
                             recovery unit, Connection recovery at level 2)
submission write error       every later submission stops, and dma drops the doorbell of the
                             failed entry and every later one (dma reports the error to
                             firmware). A failed sense write stops nothing
completion read error        read once more from the first failed entry, and a second failed
                             read stops fetching until reset (dma retries each burst first)
============================ ==============================================================

erl sends ``RECOVER_CONN_DOWN`` only after pdurx has stopped the connection and its writes
have completed, so no freed buffer is written again. Only ``RECOVER_TASK_ABORT`` ends the task
named in ``recover.task_index``. The sweep kinds carry task index 0, which they leave alone.

Every recovery message passes ``cw_task_reassign`` on its way to the engine. The unit takes one
message at a time, giving a Time2Retain end of ``cw_task_orphan`` the first turn, and hands it on
after one cycle. A reassignment with a nonzero ExpDataSN first reads the task's ``task_tx`` word and
chooses the Data-In restart point one cycle after the read returns.
``cw_task_orphan`` runs on the free-running clock and holds the task clock open only while a
connection is due.

Reset
^^^^^

Reset clears every record (256 cycles), reloads the free list and forgets every session.
Headers are held, not answered, until ``init_done`` is set and firmware has set ``RegCtrl``
bit 3 (backend drained). Firmware sets it only once the backend has finished or aborted every
command from before the reset, so no old command can touch a reused buffer.

Verification
^^^^^^^^^^^^

The unit test (``dv/unit/task``) drives four sessions of four connections with READ,
WRITE, Text, NOP-Out and other SCSI commands sent out of CmdSN order, data digest errors
with later retries, duplicate and out-of-window CmdSNs, and random backpressure on every
port. It models ctx, dma, DRAM, the backend (including stale-epoch completions), pdutx and
firmware, and checks CmdSN order at the backend and firmware, R2T offsets, lengths and
outstanding counts, single allocation of every entry, WRITE data completeness at
submission, the quota on every ``sess_seq`` write, and full windows (ExpCmdSN and MaxCmdSN
from the model) once traffic ends. Every immediate ping is checked against a model of its
connection's ping area: the verdict, the area address and limit, and the echo with its ITT and
length. Every run also checks that the first move of each
non-immediate request past the ring (to ``TASK_SUBMITTED``, ``TASK_FIRMWARE`` or
``TASK_SENDING`` in ``task_cmd``) follows CmdSN within its session, whatever its kind. It also
checks each answer against the ``task_cmd`` image that a reader sees in the cycle the answer
leaves, a write accepted in that cycle included. A header answer that takes an entry must find
the request's ITT there, an R2T must find an ``r2t_sn`` above its own R2TSN, a Data-In or status
must find ``TASK_SENDING`` and a firmware request ``TASK_FIRMWARE``. Each
run resets the unit in mid-traffic and checks that nothing is answered before the epoch is
set. At the end it sends Login Requests on connections 40 to 42 for an unconfigured
session and for an active one, and checks the control slot of each answer, the ``EXC_LOGIN``
request, the slot handed back after a data digest error (no request for it), and that no task
or session entry is written meanwhile.

Three directed runs check the ordering rules of sessions with several connections:

========= ===========================================================================
Run       Case
========= ===========================================================================
wrap      a 64-slot window that spans the CmdSN wrap is filled from four connections
          with the ExpCmdSN request held back, then probed one past MaxCmdSN, with a
          duplicate and below ExpCmdSN (all dropped), three rounds
ordered   four sessions of 16 slots mix READ, WRITE, other SCSI commands and
          non-immediate Text, NOP-Out, Task Management and Logout requests, sent in
          random order over four connections each, six rounds
idle      32 sessions whose quotas sum to 256: 16 hold every window slot but the
          ExpCmdSN one, 15 keep their windows open after one command, and the last
          session runs four full windows, then all finish
========= ===========================================================================

Eleven directed runs check session starts, spare entries, shares and pings:

=============== ======================================================================
Run             Case
=============== ======================================================================
setup           each session mirrors ExpCmdSN = ``initial_cmd_sn`` and MaxCmdSN =
                ``initial_cmd_sn + min(quota, 64) - 1`` as soon as its configuration is
                written, for quotas 8 (default), up to 12, 64 and 100. Session 1 is then
                stopped (its command is dropped) and started again under a new TSIH
                with another initial CmdSN, and its commands reach the backend in order
oversubscribed  eight sessions of quota 64 (InitialR2T, no immediate data) send 80 READs and
                WRITEs each, every command as soon as the mirrored MaxCmdSN allows and
                Data-Out only now and then. Every header must be answered within 5,000
                cycles, all commands must finish, and at rest every open window must be
                at most its share of 32 and the windows must sum to 232 (256 less one
                entry for each of the 24 sessions not running). With every spare entry
                set aside, an immediate ping of 16 bytes and one without data must then
                both be answered, with no entry taken
share           eight sessions of quota 64. Sessions 0 to 3 run 80 commands each as in
                oversubscribed and stop sending, and then no window may be above 32.
                Sessions 4 to 7 then run 80 commands each, and at rest every window must
                be at most 32 and the windows must sum to 232
share_ping      ERL 1, four sessions of quotas 64, 64, 64 and 36 set aside the table but
                the 28 kept-back entries, and session 0
                holds 32 READs whose statuses wait only on ExpStatSN with 32 slots still
                open. A fifth session starts short of entries with at most its kept-back
                slot, and a ping must go to a connection of session 0 within 20,000
                cycles. After the answers the fifth session must open more than one slot
                and finish a window of commands
share_quiet     ERL 1, four sessions of quota 64, so session 3 stays below its quota only
                because of the 28 kept-back entries. Session 0 then holds 32 READs whose
                statuses wait only on ExpStatSN with 32 slots open, and no ping may be sent
                in 20,000 cycles. After the answers the windows must sum to 228
share_late      four sessions of quota 64 run 80 commands each and go idle with their
                windows open, which must then sum to at most 228. Session 4 starts and
                must get at least one slot and run 16 commands, each sent once the
                mirrored MaxCmdSN allows it with no wait above 20,000 cycles. Session 5
                then does the same while session 4 is idle
share_immediate four sessions of quotas 64, 64, 64 and 32 open their windows, which leaves 4
                entries beyond those kept back. One immediate request on each of their 16
                connections is held before its end, and exactly 4 must take an entry.
                Session 4 then starts and must get at least one slot, and after the
                releases it runs 16 commands
share_replace   four sessions of quota 30 run and session 4 starts with quota 200, which
                must open 51 slots (its share of the table). New instances of session 4
                with quota 64 and then 200 must open 64 and 51 slots, each the window that
                the quotas after its start allow
ping            ERL 1. Quota 2: a READ on connection 0 completes while a WRITE on
                connection 1 waits for data, and the ping must go to connection 0 only,
                once. Quota 1 on connection 2: the ping is answered with the READ's own
                StatSN, and the next ping must come 65,536 to 131,088 cycles later; then
                an immediate NOP-Out's echo must bring a ping at once. Each answer that
                frees the entries must reopen the window with ``TXW_NOP_WINDOW``
ping_area       ERL 0, immediate pings that take no entry: one without data, 4096 bytes,
                100 bytes whose ExpStatSN equals the echo's StatSN (refused with
                ``HDR_TOO_MANY_IMMEDIATE``), one on another connection and one without
                data (both answered), 16 KiB with ExpStatSN past the echo (answered), a
                ping with a data digest error that frees its area, and 16 KiB and one
                byte, which borrows an entry and is echoed from its task buffer
ping_stale      ERL 0. The echo report of a ping with data is held while its connection
                drops and a new ping takes the area. A ping whose ExpStatSN passes only the
                held echo must be refused, once with the new ping's echo sent and once while
                its data still arrives, and a ping past the new echo must be answered
=============== ======================================================================

Two directed runs check the end of a request that was answered without an entry:

================= ===================================================================
Run               Case
================= ===================================================================
refused_end       ERL 0. A ping with 100 bytes is refused for a busy ping area, and
                  its ``pdu_end`` (``task_valid`` = 0, task 0) waits in the engine
                  queue while ``tx_work`` is held full of echoes. A READ on the same
                  connection then takes task 0, and it must complete once ``tx_work``
                  drains
refused_end_first as ``refused_end``, with the refused ping's ``pdu_end`` sent before
                  ``tx_work`` is held
================= ===================================================================

Two directed runs fill the ITT table. All 32 sessions run at quota 8 with InitialR2T = No, so
their windows set aside the whole table, and each run has three rounds of a full window of READs
and WRITEs from every session with 5% data digest errors. Statuses are acknowledged only at the
end of a round, so every command must be answered ``HDR_ACCEPT`` with all 256 entries live, every
command whose digest failed must be taken again under its ITT, every unsolicited Data-Out, sent
once the table is full, must name its task, and a Data-Out under an ITT that no task of its
session holds must be answered ``HDR_PROTOCOL_ERROR``.

=========== =====================================================================
Run         Case
=========== =====================================================================
itt_alike   every session numbers its ITTs alike, from 0x00010000 up in the first
            and last round and by steps of 0x00010000 in the second
itt_collide every session uses ITTs whose keys (session above ITT) leave one
            remainder modulo x^7 + x^3 + 1, so all 256 live tasks would meet in
            one set of a hashed table of 128 sets
=========== =====================================================================

The run ``itt_lookup`` times the ITT lookup. Four sessions run at ERL 1 with InitialR2T = No,
FirstBurstLength 4096 and one outstanding R2T of 512 bytes. Session 0 holds sixteen WRITEs of
8 KiB on connection 0, eight under ITTs that meet in one set of that hashed table and eight under
ITTs that each have a set of their own, and the other sessions hold one WRITE each on their own
connections. With the unit otherwise quiet, an unsolicited Data-Out and an R2T SNACK for each
WRITE of session 0 must be answered in the same number of cycles, counted from the cycle the
header is taken, as those for the first WRITE in a set of its own. A Data-Out must name its task
and the unsolicited limit, and a SNACK must be served with the R2T resent. Then two bursts of 16
headers go in back to back, each an R2T SNACK for every WRITE of one group alternating with an
unsolicited Data-Out of another connection. The burst for the WRITEs in one set must take no more
cycles, and keep no Data-Out waiting longer for its answer, than the burst for the others.

The run ``backend_pause`` is the random traffic of ``seed1`` with ``cfg.backend_enable``
cleared for spans of up to 2,000 cycles (``+backend_pause=`` gives the chance per thousand
cycles of a change, at least 200 cycles apart). It fails when a submission entry is requested
more than two cycles after the bit was cleared, unless that request was already waiting, and
unless at least 10 pauses occurred and 5 of them were followed within 8 cycles of the
re-enable by an entry write. CmdSN order at the backend is checked as in every run.

The run ``stopped_setup`` gates the unit's clock as the top level does, while ``free_clk`` keeps running.
The unit is reset with every configuration field at zero, and the set-up (ring bases and sizes, epoch 2,
``init_done`` and backend drained) is then written while the clock is stopped. The run fails if the set-up
opens the clock. The backend writes one completion of epoch 1 at index 0 and rings the doorbell with tail 1.
``cq_head`` must read 1 within 2,000 cycles and stay there, and the completion must not reach the engine.
Two sessions then run a window of commands each through the rings.

The run ``fw_held`` keeps firmware from taking any request. Two SCSI commands for firmware wait with
their completions held back, two READs of connection 3 have sent their status, six READs wait at the
backend and three WRITEs have an R2T outstanding. A Login Request then ends on each of connections 8 to
63, and ``fw_request`` must still have room. While none is popped, each of the following must finish
within 3,000 cycles: the firmware and backend completions, a connection drop of connection 3 with its
waiting tasks released by a status acknowledgement and an abort, and a drop of connection 0 whose READs
and WRITEs are reassigned to connection 1. A further firmware command must then join the queue without
an answer. Once firmware pops, the logins must leave in order and every command must finish.

The run ``erl2`` checks level 2 on one session. Connection 0 drops with three READs whose status
has been sent and three WRITEs with R2Ts outstanding (one with part of its data). Every task must
wait and send nothing. The tasks are then reassigned to connection 1, the second READ with
ExpDataSN 1 against a rebase point of segment length 512, and each READ must send its Data-In
again from its rebase point, each WRITE must get R2Ts for the rest and a finished WRITE its
status. Data SNACKs for the READ restarted at DataSN 1 must then be rejected when they begin at
DataSN 0 and answered with a replay from DataSN 1. A second reassignment of a task that no longer waits must change nothing. Next, four
tasks of connection 2 wait with a Time2Retain of 2 seconds while the time base runs 4096 us a
cycle, and they must end no earlier than two units and no later than four units plus 3,000
cycles after the drop. Last, three READs of connection 3 wait, ``RECOVER_STATUS_ACK`` must free
the two whose StatSN it passes, and ``RECOVER_TASK_ABORT`` must free the third. Finally an
immediate NOP-Out ping, sent while the open window holds the whole quota, must be answered.

Five directed runs drive WRITEs on one session and check every R2T, recovery R2T and status that
task sends against the expected sequence. The testbench acts as pdurx, so a Data-Out beyond its
data limit or refused by task is ended without commit and places nothing. It keeps a map of the
bytes placed, and every WRITE that reaches the backend must have each byte of its transfer placed,
with ``data_placed`` in ``task_cmd`` equal to the number of distinct bytes.

================= ==========================================================================
Run               Case
================= ==========================================================================
dataout_order     ERL 1, DataPDUInOrder = No: four 12 KiB WRITEs whose bursts arrive as
                  shuffled 512-byte PDUs, with no R2T before a burst is complete and a PDU
                  of a finished burst sent again. At ERL 2 with DataSequenceInOrder = No
                  and MaxOutstandingR2T 2, three 16 KiB WRITEs whose pairs of bursts are
                  interleaved. Both keys Yes: a skipped PDU gets a recovery R2T for its 512
                  bytes alone
r2t_window        ERL 1 and 2, MaxOutstandingR2T 2: R2T 1 answered before R2T 0 holds back
                  R2T 2, an R2T SNACK resends R2T 0, a SNACK with RunLength 0 resends R2T 2
                  and 3, and SNACKs for an R2T that has left or was never sent are rejected
unsolicited       immediate data under ImmediateData = No (of a fast WRITE and of a SCSI
                  command with the W bit for firmware) and beyond FirstBurstLength gets a
                  data limit of 0, and the retry without it completes. Unsolicited Data-Out
                  under InitialR2T = Yes is refused, and beyond FirstBurstLength gets a limit
                  that pdurx rejects
digest_erl0       ERL 0, MaxBurstLength 1024: a data digest error in burst k (k from 0 to 4)
                  of a 16 KiB WRITE. No R2T follows, the status waits for the rest of burst
                  k, and it is CHECK CONDITION with sense length 18 and the sense bytes of
                  ABORTED COMMAND, 0x47/0x05 in the sense area. The WRITE is not submitted
digest_immediate  ERL 0, MaxBurstLength 1024, MaxOutstandingR2T 1 (runs ``_r2t0``, ``_r2t4``
                  and ``_last``): an 8 KiB WRITE with the I bit, each R2T answered by one
                  Data-Out with the F bit, and a data digest error on the Data-Out of R2T 0,
                  4 or 7. The error empties the window, so the status must follow at once
                  with the sense data of ``digest_erl0``. No R2T follows, the WRITE is not
                  submitted, and its borrowed entry must be free again afterwards
dataout_random1   ERL 1, 60 random WRITEs, three at a time, with keys drawn from the seed
to 3              (both ordering keys No in runs 1 and 3, both Yes in run 2). The initiator
                  shuffles or interleaves the Data-Out of its sequences as the keys allow,
                  fails the data digest of 4% of them, and with DataSequenceInOrder = No
                  loses 5% of the R2Ts and asks for them with an R2T SNACK once nothing else
                  is left to send. Every recovery R2T must match a failed Data-Out, every
                  WRITE must end GOOD, and the run fails without digest errors or SNACKs
================= ==========================================================================

Two small testbenches check the recovery front end on its own. ``dv/unit/task_orphan`` drives
``cw_task_orphan`` with a time base that moves by a random step below one unit a cycle, and starts
connections the way sweeps do (one start a sweep, at least 256 cycles apart, or a few cycles apart for
back-to-back sweeps), with 0 to ``+seconds=`` seconds or 7200. Its model keeps time in 64-bit
microseconds and checks that every expiry names a started connection, comes no earlier than the unit
boundary after ``start + seconds`` units and no later than 300 steps after it, and that a new start
on a waiting connection moves its deadline. ``dv/unit/task_reassign`` offers recovery commands and
Time2Retain ends with random back pressure, answers the ``task_tx`` reads from its own table of
random rebase points, and compares every message to the engine with the restart point its model
chooses (the rebase point, DataSN 0 when ExpDataSN is not mapped, or an offset past the end when
every byte was sent). It also checks that only a reassignment with a nonzero ExpDataSN reads
``task_tx``. Each run fails unless enough mapped and unmapped ExpDataSNs, ExpDataSNs past the last
byte, Time2Retain ends and repeated starts occurred. The runs ``above_burst`` and ``short_tail``
first reassign a READ sent in 64 KiB segments under a 4 KiB MaxBurstLength at ExpDataSN 2, and one
sent in 1000-byte segments at ExpDataSN 9 of 10, both of which must restart from the rebase point.

============================== ==================================================================
Run                            Case
============================== ==================================================================
``task_orphan/seed1``          steps up to 8192 us, 60% pops
``task_orphan/fast``           steps up to 16384 us, 90% pops, more starts
``task_orphan/stall``          10% pops, waits of at most 2 seconds
``task_orphan/wrap``           the time base starts one unit below 2^32
``task_reassign/seed1``        30% stall on every handshake
``task_reassign/stall``        70% stall
``task_reassign/nostall``      no stall
``task_reassign/above_burst``  30% stall, the 64 KiB segment case first
``task_reassign/short_tail``   30% stall, the 1000-byte segment case first
============================== ==================================================================

Not built yet
^^^^^^^^^^^^^

* The unit test sends recovery messages only in the runs ``erl2``, ``digest_erl0``,
  ``digest_immediate_*`` and ``dataout_random*``. The ERL 0 and 1 connection-down sweep is not
  simulated at unit level.
* The completion ring head is not reported to firmware.

