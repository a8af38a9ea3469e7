Cicada-TOE interface
====================

``cw_toe`` is seen through five port groups: the MAC receive and transmit streams, an AXI4 master into
DRAM, an APB4 slave for registers and an interrupt. Firmware sets the block up through the registers,
prepares and consumes data in DRAM, and the flash backend exchanges commands with the block through
rings in DRAM and one doorbell register. The C header ``include/cw_toe_regs.h`` gives every register
offset, bit position and reset default of this document.

Ports
-----

The block has one clock, ``clk`` (390.625 MHz), and one synchronous active-low reset, ``rst_n``. Every
port is sampled and driven on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Group
     - Direction
     - Signals and timing
   * - MAC receive
     - slave
     - AXI4-Stream ``s_axis_rx_t*``: ``tdata`` 64, ``tkeep`` 8, ``tlast``, ``tuser`` (frame error, valid
       with ``tlast``), ``tready``. Byte 0 of a beat is in ``tdata[7:0]``. ``tready`` is low during reset
       and the context sweep.
   * - MAC transmit
     - master
     - AXI4-Stream ``m_axis_tx_t*`` with the same signals. ``tuser`` is held low. A frame, once started,
       has no idle beat.
   * - DRAM
     - master
     - AXI4 ``m_axi_*``: 128-bit data, 40-bit address, 5-bit ID, INCR bursts of 16-byte beats, at most 16
       beats, never across 4 KiB, at most 32 bursts outstanding. No request is started during reset or
       the context sweep.
   * - Registers
     - slave
     - APB4 ``paddr`` (16-bit byte address), ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot`` (ignored), ``prdata``, ``pready``, ``pslverr``. Every access has exactly one wait state
       once the block is ready. ``pready`` is low during reset and until ``RegStatus.init_done``.
   * - Interrupt
     - output
     - ``irq``, active-high level, raised while any interrupt group is active (``RegIrqActive``, see
       Interrupt moderation).

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. A write honours ``pstrb`` on storage
registers. A write to a command register acts on the whole word. Reads of a command register return
zero unless its row says otherwise. ``pslverr`` is returned, and nothing changes, for an unmapped or
unaligned address, a write to a read-only register (RO) and a command that cannot be taken (the row
gives the condition). Bits not listed read as zero and are ignored on write. Addresses of 40-bit
DRAM values are split into a Lo register (bits 31:0) and a Hi register (bits 39:32 in bits 7:0).
A register whose row gives no reset value reads an undefined value until it is written or its command
completes. Every busy, done, pending, valid and error bit reads 0 after reset.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``RegId``
     - RO
     - 0x43570100
     - block identity
   * - 0x004
     - ``RegCtrl``
     - RW
     - 0
     - bit 0 stop, bit 1 backend enable, bit 2 force every clock on (clock gating off), bit 3
       backend drained
   * - 0x008
     - ``RegStatus``
     - RO
     - 0
     - bit 0 init done, bit 1 idle (stop set and no AXI transfer outstanding), bit 2 backend submission
       stopped
   * - 0x00C
     - ``RegIrqStatus``
     - RW1C
     - 0
     - bits 0 to 6, one per interrupt source (table below)
   * - 0x010
     - ``RegIrqMask``
     - RW
     - 0
     - bits 0 to 6, 1 enables the source
   * - 0x014
     - ``RegIrqModCount``
     - RW
     - 0
     - bits 8g+7:8g, event count threshold of interrupt group g (0 to 3), 0 turns the count rule off
   * - 0x018
     - ``RegIrqModTime``
     - RW
     - 0
     - bits 8g+7:8g, time threshold of interrupt group g in microseconds, 0 turns the time rule off
   * - 0x01C
     - ``RegEpoch``
     - RW
     - 0
     - bits 15:0, epoch put into every backend tag once ``RegCtrl`` bit 3 is set
   * - 0x020
     - ``RegPowerCtrl``
     - RW
     - 0
     - bits 10:0 force the clock of one unit on, indexed like ``unit_e``
   * - 0x024
     - ``RegPowerStatus``
     - RO
     - 
     - bits 10:0, clock gate enable of each unit in the access cycle, indexed like ``unit_e``
   * - 0x028
     - ``RegIrqActive``
     - RO
     - 0
     - bits 3:0, interrupt groups that drive ``irq``
   * - 0x02C
     - ``RegSizes``
     - RO
     - 
     - sizes the block was built with: bits 7:0 connections, 15:8 sessions, 31:16 tasks

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Group
     - Set when
   * - 0
     - 0 (requests)
     - a record enters the exception queue
   * - 1
     - 1 (events)
     - an event enters the event queue
   * - 2
     - 0 (requests)
     - an unmatched frame has been written to the firmware receive ring
   * - 3
     - 2 (errors)
     - an AXI error response was reported
   * - 4
     - 2 (errors)
     - an AXI error hit a backend ring or doorbell
   * - 5
     - 3 (transmit)
     - a firmware PDU has been sent (``RegFwPduSent`` counts it)
   * - 6
     - 3 (transmit)
     - a raw frame has been sent (``RegRawTxSent`` counts it)

A status bit records its event whatever the mask and the moderation say. A status bit that is set and
cleared in the same cycle stays set.

Interrupt moderation
~~~~~~~~~~~~~~~~~~~~

The sources are gathered in four groups, and each group has its own count threshold *C* (its field of
``RegIrqModCount``) and time threshold *T* (its field of ``RegIrqModTime``, in microseconds of
``RegTimeNow``). A group is pending while one of its status bits is set and enabled in ``RegIrqMask``.
A group event is a cycle in which one or more enabled sources of the group set their status bit.

* While the group is not pending and has no event, it is idle: its count is 0 and its timer is stopped.
* The count adds one for every group event and saturates at 255.
* The timer starts in the first cycle in which the group has an event or is pending, with a deadline of
  ``RegTimeNow`` in that cycle plus *T*.
* The group becomes active when the count reaches *C* (if *C* is not 0), or once ``RegTimeNow`` has
  reached the deadline (if *T* is not 0), whichever comes first. With *C* and *T* both 0 the group is
  active whenever it is pending.
* An active group stays active until it is no longer pending, which makes it idle again.

``irq`` is high while any group is active, and ``RegIrqActive`` shows which. A count that reaches *C*
raises ``irq`` in the same cycle as the status bit of the event. A deadline raises ``irq`` between one
and three cycles after ``RegTimeNow`` has reached it, so the delay from the first event is between
*T* - 1 and *T* microseconds. Opening a mask bit on a status bit that is already set makes the group
pending, so its timer starts then, but it adds no count. Firmware ends an active group by clearing its
status bits (or masking them), and the next event of the group starts a new count and a new timer.
The reset value of both registers turns moderation off, so ``irq`` then follows ``RegIrqStatus`` and
``RegIrqMask`` directly.

Clock gating
~~~~~~~~~~~~

Each unit (``unit_e``) has its own clock gate. The gate of a unit is open in a cycle when the unit
reports work in progress (a queue that is not empty, a transfer in flight or, for the timer, a wheel
slot or timer that has fallen due), when a valid is high at one of its inputs, when its
``RegPowerCtrl`` bit or ``RegCtrl`` bit 2 is set, and during reset. On an idle block, with open
connections but no traffic and no timer near expiry, every gate except the timer's stays closed, and the
timer opens only for its due slots.

``RegPowerStatus`` reads the gate enables of the access cycle. Bit 10 (fw) always reads 1, because
the access itself opens the gate of fw. A ``RegPowerCtrl`` or ``RegCtrl`` write takes effect in the
cycle after the write. For activity measurements in simulation the enables are the signal
``unit_enable`` of ``cw_toe``, one bit per unit indexed like ``unit_e``.

Time base and TCP limits
~~~~~~~~~~~~~~~~~~~~~~~~

All are RW except ``RegTimeNow``. Times are in microseconds unless the name says milliseconds.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Contents
   * - 0x040
     - ``RegCyclesPerUs``
     - 23:0
     - 100000
     - clock cycles per microsecond, 8 fraction bits
   * - 0x044
     - ``RegTsTickShift``
     - 4:0
     - 10
     - TCP timestamp clock is the time base shifted right by this
   * - 0x048
     - ``RegTxLeadBytes``
     - 15:0
     - 128
     - payload limit of a segment started while no frame is staged (TxLeadSegmentBytes)
   * - 0x04C
     - ``RegRtoMin``
     - 31:0
     - 200000
     - RTO lower limit
   * - 0x050
     - ``RegRtoMax``
     - 31:0
     - 60000000
     - RTO upper limit
   * - 0x054
     - ``RegRtoInitial``
     - 31:0
     - 1000000
     - RTO before the first RTT sample
   * - 0x058
     - ``RegDelack``
     - 31:0
     - 40000
     - delayed ACK time
   * - 0x05C
     - ``RegPersistMin``
     - 31:0
     - 200000
     - persist timer lower limit
   * - 0x060
     - ``RegPersistMax``
     - 31:0
     - 60000000
     - persist timer upper limit
   * - 0x064
     - ``RegKeepaliveIdle``
     - 31:0
     - 7200000
     - keepalive idle time, milliseconds
   * - 0x068
     - ``RegKeepaliveIntvl``
     - 31:0
     - 75000
     - keepalive probe interval, milliseconds
   * - 0x06C
     - ``RegKeepaliveProbes``
     - 7:0
     - 9
     - unanswered probes before the connection is dropped
   * - 0x070
     - ``RegRetxLimit``
     - 7:0
     - 15
     - retransmissions of one segment before the connection is dropped, at most 15 (larger values act as 15)
   * - 0x074
     - ``RegDefaultQuota``
     - 15:0
     - 8
     - session quota used when ``sess_cfg.quota`` is zero
   * - 0x078
     - ``RegTimeNow``
     - 31:0
     - 
     - RO, current time base in microseconds

DRAM regions and backend rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All are RW with reset 0 unless given.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Contents
   * - 0x100, 0x104
     - ``RegTaskBufBaseLo``, ``Hi``
     - task buffer base
   * - 0x108
     - ``RegTaskBufShift``
     - bits 4:0, log2 of the task buffer stride, reset 20
   * - 0x110, 0x114
     - ``RegSenseBaseLo``, ``Hi``
     - sense area base
   * - 0x120, 0x124
     - ``RegReasmBaseLo``, ``Hi``
     - reassembly area base
   * - 0x128
     - ``RegReasmShift``
     - bits 4:0, log2 of the reassembly area stride, reset 16
   * - 0x130, 0x134
     - ``RegTxRingBaseLo``, ``Hi``
     - transmit ring base
   * - 0x140, 0x144
     - ``RegStatusRingBaseLo``, ``Hi``
     - status ring base
   * - 0x150, 0x154
     - ``RegControlBaseLo``, ``Hi``
     - control data base (login slots and ping areas), 32 KiB aligned
   * - 0x200, 0x204
     - ``RegBeSqBaseLo``, ``Hi``
     - backend submission ring base
   * - 0x208
     - ``RegBeSqShift``
     - bits 3:0, log2 of the submission ring entries
   * - 0x20C
     - ``RegBeSqTail``
     - RO, bits 15:0, the submission tail of the last doorbell write whose B response has returned
   * - 0x210, 0x214
     - ``RegBeSqDoorbellLo``, ``Hi``
     - DRAM or device address the block writes the new submission tail to
   * - 0x220, 0x224
     - ``RegBeCqBaseLo``, ``Hi``
     - backend completion ring base
   * - 0x228
     - ``RegBeCqShift``
     - bits 3:0, log2 of the completion ring entries
   * - 0x22C
     - ``RegBeCqHead``
     - RO, bits 15:0, the index of the next completion entry the block will read. It moves only over
       entries read without an AXI error
   * - 0x230
     - ``RegBeCqDoorbell``
     - command, bits 15:0 the backend's new completion tail. Never refused
   * - 0x234
     - ``RegBeStatus``
     - RO. bit 0 submission stopped by an AXI error, bit 1 a completion read failed on its retry (stays set
       until reset). The block then reads those entries once more, and stops fetching completions until reset
       if that read fails on its retry too. Bit 2 a doorbell is waiting for task
   * - 0x300, 0x304
     - ``RegFwRxBaseLo``, ``Hi``
     - firmware receive ring base, 2 KiB aligned
   * - 0x308
     - ``RegFwRxShift``
     - bits 3:0, log2 of the ring's slot count. The ring is disabled after reset and the first write to
       this register enables it, so write ``RegFwRxBaseLo`` and ``Hi`` first. Until then unmatched frames
       are dropped and counted as ``DROP_FW_RING_FULL``
   * - 0x30C
     - ``RegFwRxHead``
     - bits 15:0, slots firmware has consumed (free-running)
   * - 0x310
     - ``RegFwRxTail``
     - RO, bits 15:0, slots the block has filled (free-running)

Queues and submissions
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x400
     - ``RegExqStatus``
     - RO
     - bit 31 a record is present, bits 20:16 records queued
   * - 0x404
     - ``RegExqPop``
     - command
     - removes the head record. Refused when the queue is empty
   * - 0x440 to 0x47C
     - ``RegExqData``
     - RO
     - the 16 words of the head record, zero when empty
   * - 0x480
     - ``RegEvqStatus``
     - RO
     - bit 31 an event is present, bits 20:16 events queued, bits 11:8 head event kind
       (``conn_event_e``), bits 5:0 head event connection
   * - 0x484
     - ``RegEvqPop``
     - command
     - removes the head event. Refused when the queue is empty
   * - 0x500, 0x504
     - ``RegFwPduAddrLo``, ``Hi``
     - RW
     - DRAM address of the PDU to send (BHS followed by its data)
   * - 0x508
     - ``RegFwPduLen``
     - RW
     - bits 23:0, data segment length
   * - 0x50C
     - ``RegFwPduCtrl``
     - command
     - queues the PDU: bits 5:0 connection, bit 8 fill StatSN, bit 9 advance StatSN, bit 10 fill
       ExpCmdSN and MaxCmdSN. Refused when four PDUs are queued
   * - 0x510
     - ``RegFwPduStatus``
     - RO
     - bit 31 queue not empty, bits 20:16 queued, bits 15:0 PDUs taken by the transmit path
       (free-running)
   * - 0x514
     - ``RegFwPduSent``
     - RO
     - bits 15:0, PDUs sent (free-running). A PDU counts as sent once it has been written into its
       connection's transmit ring, from where TCP sends it and, when needed, sends it again
   * - 0x540, 0x544
     - ``RegRawTxAddrLo``, ``Hi``
     - RW
     - DRAM address of a complete Ethernet frame
   * - 0x548
     - ``RegRawTxLen``
     - RW
     - bits 13:0, frame length in bytes
   * - 0x54C
     - ``RegRawTxCtrl``
     - command
     - queues the frame. Refused when four frames are queued
   * - 0x550
     - ``RegRawTxStatus``
     - RO
     - as ``RegFwPduStatus``, for raw frames
   * - 0x554
     - ``RegRawTxSent``
     - RO
     - bits 15:0, raw frames sent (free-running). A frame counts from the second cycle after its last
       beat has left the MAC transmit port. A frame whose read failed is counted when it is dropped
   * - 0x580
     - ``RegFwCmpTask``
     - RW
     - bits 7:0, task index of the command firmware completes. At reduced size only its low TaskWidth
       bits are kept
   * - 0x584
     - ``RegFwCmpStatus``
     - RW
     - bits 7:0 SCSI status, bits 15:8 sense length
   * - 0x588
     - ``RegFwCmpResidual``
     - RW
     - Residual Count of the SCSI Response. The block sets the O or U bit (section Login and other
       requests)
   * - 0x58C
     - ``RegFwCmpGo``
     - command
     - queues the completion. Refused when four completions are queued

Connections and context
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x600
     - ``RegConnCmd``
     - command
     - bits 5:0 connection, bits 10:8 ``conn_op_e``. Sent to tcprx, tcptx, pdurx and pdutx. Refused while
       the previous command is pending, for an op above 5, and for ``CONN_OPEN`` while four recovery
       commands are queued. Reads back the last command
   * - 0x604
     - ``RegConnCmdStatus``
     - RO
     - bit 31 pending, bits 3:0 pending at tcprx, tcptx, pdurx, pdutx. A command does not wait for you to
       pop the exception queue, nor the event queue while you keep to section Connection events and drops
   * - 0x608
     - ``RegConnTableCmd``
     - command
     - bits 5:0 connection, bits 9:8 ``conn_table_op_e``. Refused while busy
   * - 0x60C
     - ``RegConnTableStatus``
     - RO
     - bit 31 busy, bit 30 done, bits 9:8 ``conn_table_status_e``, bits 5:0 connection
   * - 0x610
     - ``RegErlCmd``
     - command
     - bits 2:0 kind, bits 13:8 connection, bits 21:16 new connection, bits 31:24 task (or session). Kind
       1 drops a connection, 0 aborts a task, 2 reassigns a waiting task from the connection to the new
       connection, 5 aborts every connection of a session, 7 releases the waiting tasks of a dropped
       connection whose status is acknowledged. Kinds 2 and 7 take ``RegErlArg`` with them. Refused for
       another kind or when four commands are queued
   * - 0x614
     - ``RegErlStatus``
     - RO
     - bit 31 queue not empty, bits 20:16 queued
   * - 0x618
     - ``RegAxiErrorInfo``
     - RO
     - bit 31 an error was seen since reset, bits 3:0 region, bit 4 write, bits 13:8 connection of the
       last error
   * - 0x61C, 0x620
     - ``RegAxiErrorAddrLo``, ``Hi``
     - RO
     - address of the last AXI error
   * - 0x624
     - ``RegErlArg``
     - RW
     - argument of the next ``RegErlCmd``: ExpDataSN for kind 2, ExpStatSN for kind 7. Its value at the
       ``RegErlCmd`` write is queued with the command
   * - 0x700
     - ``RegCtxSelect``
     - RW
     - bits 3:0 table (``ctx_table_e``), bits 15:8 entry. Refused while busy
   * - 0x704
     - ``RegCtxCmd``
     - command
     - 1 reads the entry into ``RegCtxData``, 2 writes ``RegCtxData`` to it. Refused while busy, for an
       entry beyond the table, an unknown table or command, and a write to a table other than
       connection configuration (0) or session configuration (5). A refusal sets the error bit
   * - 0x708
     - ``RegCtxStatus``
     - RO
     - bit 0 busy, bit 1 the last command was refused
   * - 0x780 to 0x7FC
     - ``RegCtxData``
     - RW
     - 32 words, word 0 holds entry bits 31:0. Writes are refused while busy
   * - 0x800 to 0x83C
     - ``RegLunTable``
     - RW
     - one word per LUN: bit 31 valid, bits 19:16 log2 of the block size, bits 15:0 namespace

Statistics
~~~~~~~~~~

The counters are RO, 32 bits, wrap, and are cleared only by reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Contents
   * - 0x900 + 4 x reason
     - frames dropped for ``drop_reason_e`` reason 0 to 11, by rxparse and tcprx together
   * - 0x930
     - bursts whose last attempt got an AXI error response. A read that succeeds on its retry is not
       counted or reported
   * - 0x980
     - frames received at the MAC port (every beat with ``tlast`` taken), including frames with the error
       flag and frames dropped later
   * - 0x984
     - frames sent at the MAC port, raw frames included
   * - 0x988
     - PDUs received, counted once each when their header has passed its digest and format checks,
       including PDUs that fail their data digest later
   * - 0x98C
     - PDUs sent, counted once each when written into a transmit ring. A TCP retransmission does not
       count again, a resend by error recovery does
   * - 0x990
     - data segments sent again, each segment whose first byte was sent before
   * - 0x994
     - header and data digest errors found on received PDUs

A counter moves one or two cycles after its event, and counts at most one event a cycle.

Exception records
-----------------

Each record is 64 bytes, read as 16 words from ``RegExqData``.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - bits 7:0 kind (``exception_kind_e``), 15:8 connection, 23:16 session, 31:24 task
   * - 1
     - bits 23:0 flags (bit 0 the ring write failed, bit 1 the header was read from a header
       record in DRAM, bit 2 that read failed with an AXI error, bit 3 the request holds no task
       entry), bits 31:24 data address bits 7:0
   * - 2
     - data address bits 39:8
   * - 3
     - data length in bytes
   * - 4 to 15
     - the 48 header bytes in wire order, byte 0 in bits 7:0 of word 4

The block never produces ``EXC_NOP_OUT``, because it answers every NOP-Out itself, and the value stays
reserved. Requests for firmware (``EXC_LOGIN`` to ``EXC_SCSI_CMD``) carry their header in words 4 to 15. Where
the request was given storage, the block first writes the header into a 64-byte header record in
DRAM and reads it back into the record before the record enters the queue (flag bit 1). If that
read gets an AXI error, flag bit 2 is set, words 4 to 15 are zero and the error is also reported as
an AXI error on the connection. The data address and length words point at the data segment, or at
the data a command collected, and the length is zero when there is no data. The storage depends
on the request:

.. list-table::
   :header-rows: 1

   * - Request
     - Task field and storage
     - Header record
     - Data
   * - non-immediate Text, Task Management, Logout, and a SCSI command off the fast path
     - the task entry that its window slot reserved
     - last 64 bytes of the entry's task buffer
     - task buffer from offset 0
   * - immediate request with a data segment (not a ping)
     - an entry borrowed outside every window
     - last 64 bytes of the entry's task buffer
     - task buffer from offset 0
   * - immediate request without a data segment
     - none (flag bit 3, task field 0)
     - none, the header comes on chip
     - none
   * - Login Request
     - none (flag bit 3, task field 0)
     - login slot of the connection
     - login slot from offset 64

Non-immediate requests and commands arrive in CmdSN order per session. Logins and immediate requests with
a data segment arrive in the order of their connection's byte stream, and so do the immediate requests
without a data segment of one connection among themselves. An immediate request without a data segment
can reach you before or after the requests and commands around it on its connection, because the block
ends it at once and goes on with the connection while its header waits for room in the exception queue.
A Task Management request must therefore find the tasks it covers by CmdSN, not by the order of arrival. The header record is written before the data
placement of the request is reported complete, and it is never read by the block again after the
exception record has been queued. An unmatched frame (``EXC_UNMATCHED``) has its slot address as
data address, its full frame length as data length and its first 48 bytes in words 4 to 15.

DRAM structures
---------------

.. list-table::
   :header-rows: 1

   * - Structure
     - Address
     - Owner
   * - task buffer of task t
     - ``task_buffer_base + (t << task_buffer_shift)``. An entry of a request for firmware holds
       the data from offset 0 and the header record in the last 64 bytes, so such a request or
       command takes at most 2^task_buffer_shift - 64 bytes of data
     - the block while the task is held, otherwise free. Firmware reads the data of a request
       until it completes the entry
   * - sense data of task t
     - ``sense_base + t x 64``
     - firmware writes it before completing the task with a sense length. The block writes it for a
       WRITE that it ends with CHECK CONDITION after a data digest error at ERL 0
   * - reassembly area of connection c
     - ``reassembly_base + (c << reassembly_shift)``
     - the block
   * - transmit ring of connection c
     - ``tx_ring_base + ((c << tx_ring_shift) + slot) x 64``. Every connection must use the same
       ``tx_ring_shift``, from 1 to 8. One slot of a ring always stays empty, so a ring holds
       ``(1 << tx_ring_shift) - 1`` PDUs and a ring of one slot (``tx_ring_shift`` 0) does not work
     - the block
   * - status ring of connection c
     - ``status_ring_base + (c x 256 + StatSN mod 256) x 128``. An entry holds the 64-byte slot of
       a status-bearing PDU. For a Reject the 48 bytes of the rejected header follow at offset 64,
       and the slot's data address points at them. ``tx_ring_shift`` must be at most 8, so the slot
       of a Reject is acknowledged before 256 later status-bearing PDUs can reuse its entry
     - the block. An entry is kept until the initiator's ExpStatSN has passed its StatSN
   * - login slot of connection c
     - ``control_base + c x 32 KiB``. The header record at offset 0, up to 8192 bytes of data from
       offset 64
     - the block writes it for each Login Request, firmware reads it until it answers the request
   * - ping area of connection c
     - ``control_base + c x 32 KiB + 16 KiB``, 16 KiB of data of an immediate NOP-Out ping
     - the block, busy from the ping until the initiator's ExpStatSN has passed the StatSN of its
       NOP-In
   * - backend submission entry i
     - ``backend_sq_base + i x 64`` (``backend_sqe_t``)
     - the block writes, the backend reads after the doorbell
   * - backend completion entry i
     - ``backend_cq_base + i x 16`` (``backend_cqe_t``)
     - the backend writes, the block reads after ``RegBeCqDoorbell``
   * - firmware receive slot s
     - ``fw_rx_ring_base + (s mod 2^fw_rx_ring_shift) x 2048``
     - the block fills slots up to ``RegFwRxTail``, firmware owns them until it moves ``RegFwRxHead``

A frame longer than 2048 bytes is truncated to its first 2048 bytes. The block never writes a slot that
firmware has not released, and publishes a slot in ``RegFwRxTail`` only after its write has completed.
When no slot is free, frames are held briefly and then dropped with reason ``DROP_FW_RING_FULL``.

Backend protocol
----------------

The block writes a 64-byte ``backend_sqe_t`` at the ring tail, waits for the B response of that write, and
then writes the new tail, zero-extended to 32 bits, as one 4-byte write to ``RegBeSqDoorbell``'s address.
Ring indices run modulo the ring size, and the block fills the submission ring to at most its size less
one entry from the ``sq_head`` of the last completion. ``byte_count`` is the CDB's transfer length, which
may differ from the EDTL. ``residual`` must be 0, and a backend that moves less than ``byte_count``
completes with CHECK CONDITION and sense. At reduced size the tag is 29 bits, and the fields above it
sit three bits lower. Every entry gets its own doorbell
write. After a failed entry or doorbell write no further doorbell is written until reset. The tag holds the epoch (``RegEpoch``),
the task's generation and the task index. The backend moves the data, writes a 16-byte
``backend_cqe_t`` with the same tag, and then writes its new completion tail to ``RegBeCqDoorbell``. The
block drops a completion whose epoch differs from the current one. A doorbell written while an older
one is still waiting replaces the waiting one, so only the newest tail is used. The backend must write
a completion entry before the doorbell that covers it.

Firmware procedures
-------------------

Start-up and reset
~~~~~~~~~~~~~~~~~~

1. Release reset and wait until an APB access completes (``pready`` stays low until the context sweep
   has ended) or ``RegStatus.init_done`` is 1.
2. Write the DRAM bases and strides, the backend rings and doorbell address, the firmware receive ring,
   the LUN table and any limits that differ from the defaults.
3. Write ``RegEpoch`` with a value that differs from the one before the reset.
4. Wait until the backend has completed or aborted every command issued before the reset and its DMA
   has ended.
5. Set ``RegCtrl`` bit 3 (backend drained). Until then no PDU is taken on any connection, Login
   Requests included, so no stale backend transfer can touch a reused task buffer.

Set ``RegCtrl`` bit 1 (backend enable) before the first command is expected. While the bit is clear,
READ and WRITE commands are accepted and WRITE data is collected as usual, but no entry is written to
the backend submission ring. The commands wait in task in their CmdSN order, and setting the bit again
submits them in that order. Entries written before the bit was cleared are still announced through the
doorbell. Clearing the bit does not stop the completion ring, so commands the backend already holds
complete as usual.

To quiesce before a reset, set ``RegCtrl`` bit 0 (stop) and wait until ``RegStatus`` bit 1 (idle) is
1. From the stop on, no AXI burst starts, and idle rises once the bursts already started have ended. It
then stays 1 for as long as the stop bit is set, and you can reset the block without its AXI port. A
reset without that drain is allowed only when the AXI port of the block is reset with it, and only when
the MAC client ports are reset with the block as well, so a frame cut by the reset is discarded on both
sides. Either way every connection is forgotten.

Connection handover
~~~~~~~~~~~~~~~~~~~

Firmware completes the TCP handshake itself with raw frames and the receive ring, and hands
the connection over before the login. It then:

1. writes the connection's ``conn_cfg_t`` with ``RegCtxSelect`` (table 0), ``RegCtxData`` and
   ``RegCtxCmd`` = 2, and waits until ``RegCtxStatus`` bit 0 is 0. The entry is valid, holds
   the handover state, has both digests off, names the session index firmware chose for this
   login in ``session``, and has ``stat_sn`` = the first StatSN firmware will use. The
   session's ``sess_cfg_t`` stays invalid,
2. inserts the connection into the lookup table with ``RegConnTableCmd`` (op 0) and checks
   ``RegConnTableStatus`` for ``CTAB_OK``,
3. writes ``CONN_OPEN`` to ``RegConnCmd`` and waits until ``RegConnCmdStatus`` bit 31 is 0.

To use a session index again, write its ``sess_cfg_t`` invalid once the last connection of the old
session has been deleted. The write stops the session in the block, and its requests are dropped
until the next login writes a valid configuration.

Frames of the connection that arrive before step 2 completes go to the firmware ring. Firmware passes
their payload on by building the state it writes in step 1, so the order of these frames against the
handover is decided by firmware.

The lookup table hashes the key that the insert reads from ``conn_cfg_t`` with two CRC-16s, both
seeded with 0xFFFF and run most significant bit first over remote address, local address, remote port
and local port, with IPv4 addresses zero-extended to 16 bytes. The key may go to a set of 4 ways in
either of two tables of 64 sets, picked by bits 5:0 of the CRC with polynomial 0x1021 and of the CRC
with polynomial 0x8005. ``RegConnTableStatus`` bits 9:8 then read:

.. list-table::
   :header-rows: 1

   * - Value
     - Insert
     - Delete
   * - 0 ``CTAB_OK``
     - The connection was inserted.
     - The connection was removed.
   * - 1 ``CTAB_FULL``
     - Both sets of the key are full.
     - never
   * - 2 ``CTAB_CLASH``
     - A held connection has both CRCs of the key, because it has the same key or, with a chance of
       2^-32 for a distinct key, the same CRCs.
     - never
   * - 3 ``CTAB_NOT_FOUND``
     - never
     - The connection is not in the table under the key its ``conn_cfg_t`` holds now.

Distinct keys drawn at random are refused with a chance of about 5 in 10^7 for a full table of 64. A
refused connection stays with firmware, whose ring receives its frames.

Login and other requests
~~~~~~~~~~~~~~~~~~~~~~~~

The login runs on the offloaded connection. Each Login Request is accepted in any session state,
without a CmdSN check, a task entry or a window credit. Its header record and data are placed in the
login slot of its connection, and it reaches the exception queue as ``EXC_LOGIN`` as soon as its
data digest has passed, with the session from ``conn_cfg.session``, task 0 and flag bit 3 set. A
request that fails its data digest never reaches firmware. The slot holds one request, so firmware
must have read the record before it answers, which holds because the initiator waits for each Login
Response. The data segment of a Login Request may be up to 8192 bytes long, the
MaxRecvDataSegmentLength that RFC 7143 sets for the login phase. A longer one is answered by a Reject with reason 0x04 and its data is skipped. The StatSN of that
Reject is unspecified, and firmware should close the connection. Every other PDU is bounded by
``conn_cfg_t.target_max_recv_dsl``, which pdurx takes at ``CONN_OPEN`` and ``CONN_UPDATE``, and a
longer data segment is answered by a Reject with reason 0x04 and its data is skipped.

Firmware answers each Login Request through firmware PDU submission with the fill bits off, and
sets StatSN, ExpCmdSN and MaxCmdSN itself. A Login Response before the final one carries MaxCmdSN =
ExpCmdSN - 1 (no window), because an initiator keeps the highest MaxCmdSN it has seen and the block
decides the session's window only when the session starts. The block sends a Login Response (opcode 0x23) without
digests whatever the connection configuration says. When the login completes, and before it
submits the final Login Response, firmware:

1. writes the session's ``sess_cfg_t`` (table 5): valid, ERL, burst limits, InitialR2T,
   ImmediateData, MaxOutstandingR2T, quota, ``initial_cmd_sn`` = the CmdSN the initiator will
   use next and, at ERL 2, ``retain_seconds`` = DefaultTime2Wait + DefaultTime2Retain,
2. writes the negotiated ``conn_cfg_t`` fields: digests, MaxRecvDataSegmentLength both ways,
   ``datain_segment_len`` and ``stat_sn`` = the final Login Response's StatSN + 1,
3. writes ``CONN_UPDATE`` to ``RegConnCmd`` and waits until ``RegConnCmdStatus`` bit 31 is 0,
4. reads the session's ``sess_seq_t`` (table 6) until ``valid`` is 1 and ``tsih`` is the session's
   TSIH, and puts its ``exp_cmd_sn`` and ``max_cmd_sn`` into the final Login Response,
5. submits the final Login Response.

The block starts the session when step 1 writes a valid configuration under a TSIH that the
session index does not already run. It opens a window of min(quota, 64) slots from
``initial_cmd_sn``, or fewer while the open windows of other sessions set aside the free entries
(see below), and every PDU it sends for the session from then on carries these values. A later
connection of the same session writes the configuration under the same TSIH, which leaves the
running window as it is, and step 4 then reads the current values. ``CONN_UPDATE`` makes pdurx
take the digests, the session and ``target_max_recv_dsl`` from the configuration while it keeps its place in the byte
stream, and pdutx take StatSN from ``stat_sn``. tcprx and tcptx ignore it.

The quota bounds the open window slots and the entries a session holds. A window slot opens only
while a free entry is spare, and that entry is set aside for the slot, so a non-immediate request
(Text, Task Management, Logout, a SCSI command off the fast path) uses the entry that its
window slot reserved, so it never waits for storage. Quotas may sum above 256. The sessions then share
the entries, and a session's window may stay below its quota until entries return. The block keeps
one entry back for every session that is not running, so a session that starts gets at least one
open slot unless immediate requests hold that entry, and the windows of the running sessions can stay
below their quotas while fewer than 32 sessions run. While the quotas of the running sessions add up
past 256, a session sets aside entries for at most its share of open slots, 256 divided by the number
of running sessions and rounded down, so a session that stops sending keeps no more than that. A
window opened before the quotas passed 256 keeps its slots until the initiator uses them, because
MaxCmdSN never decreases. Its data segment, or the data of a command,
is placed in that entry's task buffer from offset 0 and its header record in the last 64 bytes of
the buffer. A non-immediate NOP-Out ping is answered by the block in CmdSN order, from the task
buffer of its entry, and never reaches firmware.

READ and WRITE (6), (10), (12) and (16) with only the R or only the W bit, a single-level LUN (byte 0
zero, byte 1 a LUN that the LUN table enables, bytes 2 to 7 zero), 1 to 65535 blocks, an LBA below 2^48
and a transfer that fits the task buffer take the fast path. A READ also needs an EDTL below 16 MiB, and
a WRITE an EDTL equal to its CDB's length. Any other command goes to firmware as a SCSI command off the
fast path. A command with the W bit goes there only after the block has solicited and placed its data up
to its EDTL, or up to the task buffer size less the 64-byte header record when the EDTL is larger. This
includes a WRITE whose EDTL is shorter or longer than its CDB's length. A SCSI command with the I bit is
taken at once, outside the CmdSN order, borrows one of its connection's two lent entries (Reject 0x06
when none is left) and then runs as any other command.

Immediate requests bypass the window and are stored as follows:

* An immediate request without a data segment takes no entry and no buffer. It reaches firmware with
  its header in the exception record, task 0 and flag bit 3 set.
* An immediate NOP-Out ping (ITT other than 0xffffffff) is answered by the block itself from its
  header and takes no entry. The NOP-In carries the ping's ITT and its data. The data, when it has
  any, is placed in the connection's ping area, which stays busy until the initiator's ExpStatSN
  has passed the StatSN of the NOP-In that echoes it. A ping whose data fails its digest, or whose
  connection drops, frees the area. A ping with more data than the 16 KiB of the ping area borrows
  an entry as below, and its echo is sent from the task buffer.
* Any other immediate request with a data segment borrows an entry that no window has reserved.
  A connection lends at most two entries at a time, to requests of any kind. RFC 7143 (section
  4.2.2.1) asks a target to take one immediate Task Management request and one other immediate
  request on each connection, and a Task Management request has no data segment, so it needs no
  entry. A session holds at most its quota plus two entries for each of its connections.
* An immediate NOP-Out that answers a NOP-In (ITT 0xffffffff) asks for no answer. It is dropped
  when it finds no spare entry, and its ExpStatSN is still taken.

An immediate request that finds no entry to borrow, a ping that finds its connection's ping area
busy, and an immediate request without a data segment while its connection already holds one of the
same kind that has not yet entered the exception queue (one Task Management request, and one Text or
Logout request) are answered by a Reject with reason 0x06 (too many immediate commands), and their data
is skipped. The initiator can send it again. No request waits for storage and none is discarded
without an answer. An immediate request takes only an entry that no open window slot has set
aside.

While a session's window is closed at ERL 1 or 2, or while any session is short of entries for its
window, the block pings (NOP-In with Target Transfer Tag ``0x80000000`` plus the connection index,
ITT 0xffffffff) every connection of the session whose acknowledged statuses still wait for its
ExpStatSN. It pings a connection again once it has sent a status on it after the last ping, or
65,536 to 131,072 cycles after the last ping while the condition holds. The initiator's answer
(NOP-Out with that Target Transfer Tag) carries the ExpStatSN that releases the entries.

Text, Task Management, Logout and other SCSI commands arrive as exception records. Firmware answers a request
by building the response PDU in DRAM (BHS followed by data) and writing ``RegFwPduAddr*``, ``RegFwPduLen``
and ``RegFwPduCtrl`` with the fill bits it needs. It then completes the entry named in the record with
``RegFwCmpTask``, ``RegFwCmpStatus``, ``RegFwCmpResidual`` and ``RegFwCmpGo``, which frees the task buffer
for a request that is not a SCSI command. For a SCSI command, firmware builds no PDU. It leaves any
Data-In data in the task buffer from offset 0 and completes the entry with ``RegFwCmp*``, and the
block then sends the Data-In (a READ with GOOD status) and the status. The Data-In carries the EDTL
less ``RegFwCmpResidual`` bytes.

Firmware gives only the Residual Count, and the block chooses the O or U bit of a non-zero count as
follows:

* A READ or WRITE (6), (10), (12) or (16) whose CDB length (transfer length times the LUN's block
  size) differs from the EDTL gets U when the EDTL is larger and O when it is smaller (RFC 7143,
  section 11.4.5.1). The fast path uses the same rule.
* Any other SCSI command, and a READ or WRITE whose CDB length equals the EDTL or whose transfer
  length is 0, gets U when fewer bytes than the EDTL moved and O otherwise. The bytes moved are the
  Data-In length for a READ with GOOD status and the bytes placed from the initiator for any other
  command. A non-zero count for a command without Data-In that had all its EDTL bytes placed, or
  none because its EDTL is 0, is therefore reported as O.

The block keeps only the low 16 bits of the transfer length, so for a READ or WRITE of 65536 blocks
or more the first rule compares the EDTL with the length of those low bits, and the second rule
applies when they are 0.

A record with flag bit 3 set names no entry and is not completed. The PDU buffer must stay unchanged
until the connection has been closed, because retransmissions read it again. A raw frame
buffer can be reused once ``RegRawTxSent`` has counted the frame. Frames are sent in the order they
were queued, so the n-th frame queued since reset is sent when the counter has moved n times.

Connection events and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Peer FIN, peer RST, retransmission and keepalive limits, header digest errors and drops appear in the
event queue. An AXI error in a region of one connection (task buffer, sense, reassembly, transmit ring,
status ring, control area) queues ``EVT_AXI_ERROR`` at once. The block then stops the connection
itself, without sending a segment, and queues ``EVT_DROPPED`` for it. Firmware decides whether the peer
gets a FIN or a RST. An error on a raw frame read is reported with region ``REGION_FW_RING`` and
connection 0, and the frame is not sent but is counted by ``RegRawTxSent``. An error on
the header or data of a firmware PDU is reported with region ``REGION_CONTROL`` or
``REGION_TASK_BUFFER`` and its connection, which the block stops. No byte of a read that got an AXI
error response is sent. A firmware PDU or status replay whose header read fails is not sent, and a
frame whose payload read fails is dropped before its first beat. The stop does not wait for room in the event queue. When a connection goes down, the entries of its requests that are not SCSI commands end at once,
at every error recovery level, because an initiator reassigns only SCSI tasks. An entry that
firmware holds is freed when firmware completes it, so firmware completes every entry it was
given, also after the down event. From the stop on, no segment leaves the connection apart from the RST of a drop, frames that have
not started on the MAC port are discarded, a frame whose first beat has been offered leaves whole, and segments that arrive are neither acknowledged nor delivered. A RST
that has not been queued when firmware closes the connection is not sent. A down event is queued only
after the block has stopped the connection's receive path and
handed its tasks to task, so firmware may then close it with ``CONN_CLOSE``, delete its table entry
(op 1) and reuse it. A new use of the connection starts from its own configuration only. Firmware drops a connection with ``RegErlCmd`` kind 1 and waits for its
``EVT_DROPPED`` event. A connection must not be reopened before its down event, or the ``EVT_CLOSED`` of a
connection that closed without one, has been popped.

Events that find the event queue full wait in the block, which holds 256 of them. One use of a
connection, from its open until the event above has been popped, queues at most four events, so the
block does not wait for you to pop events. Only drops and session aborts of connections that are already
down (``RegErlCmd`` kind 1 or 5) add an ``EVT_DROPPED`` each beyond that count. Once the 256 places are
full, erl takes no event, stop or recovery command until you pop, and only AXI errors still stop their
connections.

Connection recovery at level 2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At ERL 2 the tasks of a connection that goes down wait for reassignment instead of ending (see the
error recovery unit). They wait for ``retain_seconds`` from the session configuration, counted in
units of 2^20 µs, and then end as at ERL 0 and 1. You close and delete the old connection as after any
drop. To reinstate it when the initiator logs in again with the same CID, you:

#. accept the login on a free connection, which may be the old one once its down event has been
   popped and ``CONN_CLOSE`` has completed,
#. answer the first Login Request with a StatSN equal to its ExpStatSN (E), so the new connection
   continues the StatSN sequence of the old one, and set ``stat_sn`` as for any login,
#. after the final Login Response, write E to ``RegErlArg`` and ``RegErlCmd`` kind 7 with the old
   connection, which frees the waiting tasks of the old connection whose status E acknowledges.

An explicit Logout with reason "remove the connection for recovery" of a connection that is still up
is answered first, because a drop sends a RST and the connection then sends nothing. Submit the
Logout Response on that connection, wait until ``RegFwPduSent`` has counted it, and then drop the
connection with ``RegErlCmd`` kind 1. Its tasks then wait as above.

A TASK REASSIGN request (RFC 7143, section 11.5.1) reaches you as a task management exception on the
new connection. You answer it and then hand the task over:

#. If the session is not at ERL 2, answer with response 4 (allegiance reassignment not supported).
#. Find the task through the context window (``RegCtxSelect`` table 7, ``task_cmd_t``): the entry of
   the session whose ``itt`` is the one named by the request and whose state is not ``TASK_FREE``. When
   there is none, answer with response 1 (task does not exist). When its ``waiting`` bit is 0 and its
   connection is still up, answer with response 3 (task still allegiant).
#. Submit the Task Management Function Response with response 0 on the new connection and wait until
   ``RegFwPduSent`` has counted it, so the response leaves before anything the task sends.
#. Write the request's ExpDataSN (bytes 36 to 39) to ``RegErlArg``, then ``RegErlCmd`` kind 2 with the
   old connection, the new connection and the task index.
#. Complete the task management request's own entry with ``RegFwCmp*`` as for any request, unless
   its record has flag bit 3 set (an immediate request without data holds no entry).

The block then continues the task on the new connection. A WRITE gets R2Ts for all data not yet
received, numbered from the ExpDataSN you wrote (or from the oldest R2T outstanding at the drop when
it is 0), a READ sends Data-In from ExpDataSN with the new connection's ``datain_segment_len`` and
then its status, and any other task sends its status again. Every status carries the next StatSN of
the new connection. A reassign command for a task that is not waiting on the named connection is
dropped without a trace, so step 2 must have seen ``waiting`` set. A task reaches its Time2Retain
limit at the earliest ``retain_seconds`` x 2^20 µs after its drop, and you must not reassign a task
closer than one unit to that limit, because its end can overtake the command.

An R-Data SNACK that the initiator sends after the reassignment, or at any time at ERL 1 and 2, is
answered by the block without firmware (Cicada-TOE specification, section Errors). The SCSI Response
that ends the resend reads the task's sense data again, so you must leave the sense area of a task as
you wrote it until its entry is free.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Outcome
   * - a configuration register written while traffic runs
     - takes effect in the cycle after the write. The order against units reading it is free, so
       firmware changes region bases only while stopped
   * - a context entry written by firmware and read by a unit
     - ordered by the context store. Firmware writes an entry only while its connection or session is
       closed, so the order is free
   * - a context write to a table owned by a unit
     - refused, the owner stays the only writer
   * - ``RegCtxData`` while a command is busy
     - writes refused, reads return the old data
   * - ``RegBeCqDoorbell`` written twice before task takes it
     - the newer tail replaces the waiting one
   * - ``RegIrqStatus`` clear and a new event on one bit in one cycle
     - the bit stays set
   * - ``RegFwRxHead`` written while a frame arrives
     - a frame that finds no free slot waits up to 512 cycles, takes a slot that a ``RegFwRxHead``
       write frees in that time, and is otherwise dropped as ``DROP_FW_RING_FULL``
   * - the exception queue filled by the ring writer and by requests in one cycle
     - the ring record goes first, then a request whose header was read from DRAM, then an immediate
       request without data. The others wait
   * - the event queue filled by an AXI error and by erl in one cycle
     - the AXI error event goes first. If the queue is full the AXI error event is lost, but it is
       counted and latched in ``RegAxiErrorInfo``
   * - ``RegConnCmd`` and ``RegErlCmd`` on one connection
     - free order. A drop of a connection that is being opened leaves it down until it is opened again
   * - ``RegErlArg`` written while commands are queued
     - each queued command keeps the value it was written with
   * - a reassign command and the Time2Retain end of the same task
     - whichever reaches task first decides. An ended task ignores the reassign command
   * - a DRAM buffer given to ``RegFwPduAddr`` or ``RegRawTxAddr``
     - read by the block at any time until the conditions above, so firmware must not change it
   * - ``RegIrqModCount`` or ``RegIrqModTime`` written while a group counts or waits
     - a new count threshold, and a time threshold of 0, apply from the next cycle. Another time
       threshold applies from the next time the group starts its timer
   * - ``RegIrqMask`` closed on the last pending bit of an active group
     - the group becomes idle in the next cycle and ``irq`` falls with it
