Firmware interface (cw_fw)
~~~~~~~~~~~~~~~~~~~~~~~~~~

``cw_fw`` is the APB4 slave of the block. It holds the configuration that every unit reads on
``cfg``, gives firmware indirect access to the context tables, passes connection and connection table
commands, carries the exception and event queues, the firmware PDU, raw frame and completion
submissions, the backend completion doorbell, interrupt moderation and the statistics. The register
map, the moderation rule and the firmware procedures are given in the interface document (Cicada-TOE
interface). This chapter describes the inside.

Structure
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cw_fw``
     - APB handshake, status registers, exception and event queues, AXI error capture
   * - ``cw_fw_irq``
     - interrupt status, mask and moderation
   * - ``cw_fw_stats``
     - drop, AXI error and activity counters
   * - ``cw_fw_fetch``
     - header read of each firmware request before its record is queued
   * - ``cw_fw_config``
     - configuration registers, LUN table and the ``cw_cfg_t`` broadcast
   * - ``cw_fw_submit``
     - submission queues, connection commands, connection table commands, context window, completion
       doorbell, recovery commands
   * - ``cw_fw_rxring``
     - writer of unmatched frames into the firmware receive ring

APB access
^^^^^^^^^^

An access is served in the first cycle of its access phase in which ``ctx_ready`` is high. Its side
effects happen in that cycle, and ``pready`` rises in the next, so every access has one wait state.
``pready`` is a register cleared by reset, so it is low during reset and until the context sweep has
ended. ``pslverr`` comes with ``pready`` for an unmapped address, a write to a read-only register and a
command that cannot be taken in that cycle. A refused write changes nothing.

Messages
^^^^^^^^

The submission queues (``fw_pdu``, ``raw_frame``, ``fw_completion``, ``erl_cmd``) are four-entry
``cw_fifo`` instances pushed by register writes. A connection command is held in one register with a
pending bit per unit (tcprx, tcptx, pdurx, pdutx), and each bit clears on its unit's handshake.
Ops 0 to 5 (``CONN_OPEN`` to ``CONN_UPDATE``) are legal. Only ``CONN_OPEN`` also pushes a
connection-open command to erl. ``CONN_UPDATE`` needs none, because erl keeps no state that the
update changes. The
connection table and context window handle one command at a time. ``cq_doorbell`` holds one tail in
transfer and one newer tail behind it, so a doorbell write is never refused and the latest tail always
reaches task.

``rxparse_drop``, ``tcprx_drop`` and ``dma_error`` have ready tied high. A drop increments the counter
of its reason, and two drops with the same reason in one cycle add two.

Statistics and sent counters
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``cw_toe`` gathers one pulse per activity into ``fw_activity_t`` and registers it on the free-running
clock before it reaches fw on ``activity``, so the gate enable of fw comes from a flop. The pulses are:

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - ``rx_frame``
     - ``s_axis_rx`` beat with ``tlast`` taken
   * - ``tx_frame``
     - ``m_axis_tx`` beat with ``tlast`` taken, ``tuser`` low
   * - ``rx_pdu``
     - ``hdr_req`` transfer (pdurx to task)
   * - ``tx_pdu``
     - ``tx_hint`` transfer (pdutx to tcptx), one per transmit ring slot
   * - ``retransmit``
     - ``retransmit`` of tcptx, a data segment descriptor that starts below ``snd_max``
   * - ``digest_error``
     - ``rx_error`` transfer of kind ``RXERR_HEADER_DIGEST`` or ``RXERR_DATA_DIGEST``
   * - ``raw_sent``
     - ``raw_sent`` of tcptx, the last beat of a raw frame
   * - ``pdu_sent``
     - ``fw_sent`` of pdutx, the commit of a firmware PDU's slot

``RegFwPduSent`` and ``RegRawTxSent`` count the sent pulses in ``cw_fw_submit``, next to the counts of
PDUs and frames taken from the queues. ``RegBeSqTail`` and ``RegBeCqHead`` read the ``sq_tail`` and
``cq_head`` levels of task.

Exception queue
^^^^^^^^^^^^^^^

The queue is a 16-entry ``cw_fifo`` of ``exception_record_t`` (it maps to a RAM in synthesis).
Records from the receive ring writer go first, because the writer holds ring slots until its record
leaves. The head record is read word by word through the window, and a write to ``RegExqPop`` removes
it.

``cw_fw_fetch`` takes one ``fw_request`` at a time. It reads the 48 header bytes at ``record_addr``
(three 16-byte beats, region ``REGION_CONTROL`` for a login slot and ``REGION_TASK_BUFFER`` for the
header record at the end of a task buffer) and offers the record with the header in its ``bhs``
field. A beat with the error bit zeroes the header and sets flag bit 2, and a login sets flag bit 3.
The record waits while a ring record is offered in the same cycle. An immediate request without
data comes from pdurx on ``fw_header`` with its header, and its record (flag bit 3, task 0, no data)
waits for both other sources. Requests are rare (logins, text, task management and commands
firmware must handle), so one read at a time is enough. The read uses fw's own read client of dma
(``dma_rd``, two slots), so it never waits behind the reassembly data of tcprx. A failed read is
reported by dma with the request's region and connection like any other AXI error.

Receive ring writer
^^^^^^^^^^^^^^^^^^^

The ring is disabled after reset and becomes live with the first write to ``RegFwRxShift``, so you
must write ``RegFwRxBaseLo`` and ``RegFwRxBaseHi`` before it. A frame is accepted when the ring is live
and has a free slot (the slot counter minus ``RegFwRxHead`` is below the ring size), the writer has room
for one more record (four) and its previous request has been accepted by dma. The stop bit refuses new
frames. A frame that is refused for 512 cycles is dropped by rxparse and counted as
``DROP_FW_RING_FULL``, which is also what happens to an unmatched frame that arrives before the ring is
live. The first beat issues a ``dma_wr`` request for the slot, two
MAC beats are packed into each 16-byte DRAM beat, and bytes beyond 2048 are consumed without being
written. The first 48 bytes are kept for the record. The record waits in a queue until the write's
``done`` has returned, and the published tail ``RegFwRxTail`` advances when the record enters the
exception queue. A failed write sets bit 0 of the record's reserved bytes.

Interrupts and configuration
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``cw_fw_irq`` holds status, mask and, for each of the four groups, an 8-bit count, a timer flag, a
32-bit deadline and an active flag. The count and the active flag update with the status bits, so a
count threshold raises ``irq`` in the cycle the status bit appears. The deadline is compared with
``now_us`` on ``free_clk`` into ``due``, which keeps fw busy until the active flag has been set one cycle
later. While a group waits for its deadline only this comparator toggles. ``irq`` is the OR of the
active groups, combinational from registers. A status bit that is set and cleared in one cycle stays
set. ``cfg.epoch`` reads zero until the backend-drained control bit is set, because task allocates no
entry while the epoch is zero.

Power control
^^^^^^^^^^^^^

``RegPowerCtrl`` drives ``cfg.unit_clock_force`` and ``RegCtrl`` bit 2 drives ``cfg.force_clock_on``.
``cw_toe`` opens the gate of each unit with ``unit_enable = busy | wake | unit_clock_force |
force_clock_on | !rst_n``, where ``wake`` is the OR of the valids at the unit's inputs, and
``RegPowerStatus`` reads ``unit_enable`` on ``clock_on``. fw itself wakes on ``psel``, its message
inputs and the activity pulses, and stays clocked while a queue, a submission, a header read or a
moderation deadline is pending.

Reset
^^^^^

Reset clears every queue, command register and counter, loads the reset defaults and disables the
firmware receive ring until ``RegFwRxShift`` is written again. ``free_clk`` clocks only the moderation
deadline comparator.

Checker
^^^^^^^

``cw_fw_checker`` asserts stable valid and data on every output until its transfer, the APB response
rules (``pready`` only in an access phase, never in the cycle after reset or before ``ctx_ready``,
never twice in a row, ``pslverr`` only with ``pready``), ``irq`` against the active groups, no active
group without an enabled status bit, a group without moderation equal to its status and mask,
``init_done`` against ``ctx_ready``, that no refused context write is issued, that one connection
command goes to all four units, that the event-bit inputs are never stalled, the ring write shape
(2 KiB aligned, 1 to 2048 bytes, contiguous strobes from lane 0), data and completions never ahead of
their request, and that a frame's beats add up to its length.

Verification
^^^^^^^^^^^^

The top-level test ``fw_regs`` checks the unit through the block's ports:

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
   * - ``irq_moderation``
     - the ``irq`` line in every cycle, and reads of ``RegIrqStatus`` and ``RegIrqActive``, against a
       model of the moderation rule, for count, time, both, mask and clear on all four groups
   * - ``statistics``
     - every statistics counter against the frames, PDUs, retransmissions and digest errors the
       testbench made or saw, the drop counters over a window of MAC-error and ring-full frames, and
       ``RegBeSqTail`` and ``RegBeCqHead`` against the backend model
   * - ``statistics_header_digest``
     - as ``statistics``, then a NOP-Out with a flipped header digest, which must count one digest
       error, no received PDU and raise ``EVT_HEADER_DIGEST``
   * - ``sent_indications``
     - every read of ``RegRawTxSent`` against the raw frames seen at the MAC port, ``RegFwPduSent``
       against the PDUs firmware submitted
   * - ``request_header``
     - the header bytes of a Text Request record against the BHS the initiator sent, and a record
       whose header read fails (flag bit 2, zero header, ``EVT_AXI_ERROR``, ``RegAxiErrorInfo``)
   * - ``power_gates``
     - gate enables on an idle block, each ``RegPowerCtrl`` bit, ``RegCtrl`` bit 2, and every
       ``RegPowerStatus`` read against ``unit_enable`` of its access cycle

The register header test (``dv/unit/regmap``) covers the map. The unit has no unit test of its own.

Not built yet
^^^^^^^^^^^^^

* ``CtrlBackendEnableBit`` is stored without effect, because ``cw_cfg_t`` has no field for it.
