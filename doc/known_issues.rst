Known issues
============

This list gives every failing test, every missed or unmeasured target, every feature that is not built yet and
every weakness found so far. Each entry is one line and its reason. A figure names the make target that
measured it.

Failing tests
-------------

These runs are listed in ``dv/known_failures.txt``. They run in ``make test`` and are reported as known
failures, so they do not fail CI. The section Open failures of the verification document gives the stimulus,
the expected result and what was seen for most of them.

.. list-table::
   :header-rows: 1

   * - Run
     - Reason
   * - ``erl/immediate_reserve``
     - The block resets the connection when a fifth Reject is due while four wait for ExpStatSN, because
       Rejects still use four reject records per connection. The run also expects two immediate Text
       requests to borrow an entry, where the specification lends one entry for Task Management and one for
       any other immediate request on a connection, so its expectation needs that rule.
   * - ``erl/drop_text``
     - After a drop at ERL 2 with two Text requests held by firmware, the run pops both records without
       completing them, so a request entry stays held and only 7 of 8 READs reach the backend at once. The
       specification has firmware complete every request entry it was given, even after the down event,
       and the run has not been brought to that rule.
   * - ``erl/reject_snack``
     - The block resets the connection when the initiator leaves a fifth Reject unacknowledged by
       ExpStatSN, so the Reject that the initiator lost is never asked for by a Status SNACK.
   * - ``erl/random_erl1``
     - The scoreboard expects StatSN 1296091568 in a Data-In that carries 1296091569. The last Data-In of
       ITT 0x1d, which carried the status before it, was dropped by the initiator model's loss impairment,
       and the reference model is told of a PDU only when the initiator model delivers it. The R2T window
       failure that this run showed before is gone.
   * - ``erl/random_erl2``
     - A Data SNACK for DataSN 0 and 1 of ITT 0x15, after DataSN 0 was lost and DataSN 1 failed its data
       digest, brings DataSN 0 again but never DataSN 1, so the task does not end within the run's
       400,000 cycles. The run passed on the previous version. Not analysed.
   * - ``loss/t2i_mix_long``
     - tcptx resends 831324..831376 with no duplicate ACK, no partial ACK and 6 cycles after the RTO was
       restarted, which the sender check takes as a spurious retransmission. The run passed on the
       previous version. Not analysed.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - State
   * - command to backend
     - at most 80 cycles
     - met: 74 to 76 cycles over 64 READs on four connections, each Command PDU ending its segment
       (``make test``, run ``top/perf``). A Command PDU in mid-segment, with a second Command PDU
       behind it in its segment, takes 82 cycles, which the specification does not bound. A probe run of the
       scenario (``+probe``) put the cycles of a command that ends its segment at: 6 in rxparse (4 to the checksum
       verdict, 2 to the descriptor), 9 in tcprx up to the frame store read (8 to the commit), 16 from the
       read to the header request to task (7 beats of a 52-byte PDU and the header digest), 9 waiting for
       task's header answer, 5 to the PDU end, 7 in task to the submission request and 24 in dma (2 to the
       entry's AW, 20 to its B response with 4 W beats and the DRAM model's 16, 2 to the doorbell AW)
   * - completion to first Data-In byte
     - at most 120 cycles
     - met: at most 115 cycles over 64 samples (``make test``, run ``top/perf``). pdutx posts the hint as the slot
       write starts, and the early payload fetch is in use
   * - READ throughput
     - 23 Gb/s with 64 KiB commands over 8 connections, 9000-byte frames, both digests
     - met: 25.14 Gb/s (``make test``, run ``multi/throughput_read``)
   * - WRITE throughput
     - the same
     - met: 24.50 Gb/s (``make test``, run ``multi/throughput_write``)
   * - command rate
     - 600,000 4 KiB READs a second over 64 connections at depth 4, 1500-byte frames, backend 80 us
     - met: 694,010 a second over a 300,000-cycle window, with no frame dropped (``make test``, run
       ``multi/command_rate``)
   * - power
     - 64 idle connections at no more than 10% of the READ throughput case
     - missed: the idle case takes 49.4 mW against 67.2 mW for the READ case at the typical corner, 73.5%
       (``make power``, on the whole-design netlist of the previous version's RTL with the activity of this
       version's runs, 139,634 of 195,214 registers and all 11 clock gates annotated, every other pin
       propagated by OpenSTA). Leakage is 45.8 mW of both figures and the RAM macros take 46.8 mW of the
       idle case, so the ratio is set by the macro models' leakage and standby power, which clock gating
       does not reach. Switching and internal power fall from 21.4 mW to 3.5 mW. Every macro model of the
       platform leaks a flat 128.9 uW, and the 350 macros of this version (``make synth``) leak 45.1 mW,
       so no change of the logic can bring the idle case below 67 % of that READ case (chapter Layout,
       power and netlist simulation, section Leakage of the RAM macros). No change of the logic was
       tried
   * - clock
     - 390.625 MHz at the slow corner
     - met by task (+65.7 ps, ``make synth UNIT=task``) and by tcprx (+51.3 ps, ``make synth UNIT=tcprx``) on
       this version's RTL, less the request storage change in task, which came after the task figure. The
       other units met it on earlier RTL (``make synth-units``). tcptx, pdutx, pdurx, rxparse, dma and fw
       changed since their last synthesis, so their slack on this version is not known. The whole design
       has not been synthesized on this version's RTL. On the previous version's RTL it maps to 1,147,635
       cells and misses setup at WC by 222.9 ps on 10 endpoints, all in the tcptx context pipeline from
       the segment stage's output to its response counters (``make synth``)
   * - coverage
     - 90% of the line and branch points of every unit and of the whole RTL, and every cover point hit
     - lines and branches met by every unit and every library cell, 97.0% of line and 96.4% of branch
       points over the whole RTL (``make coverage``). 15 of the 68 cover points have no hit. Each is listed
       with its reason in ``dv/known_coverage_misses.txt``, which ``make coverage`` reports as known misses
   * - layout
     - every unit routed at reduced size, no router DRC violation, no negative setup or hold slack at WC and
       BC
     - not reached. ``make pnr`` is built. erl at reduced size (9,923 cells) had no setup or hold violation
       after clock tree synthesis and global routing, with the port delays measured from the unit's own
       clock sinks, and its global routing left no overflow on 10,447 nets. timer (23,483 cells, earlier
       RTL) reached +10.1 ps of hold after 1,161 hold buffers. Detailed routing of erl was still running
       when this version was written, so no unit has a DRC count or a final slack (``make pnr``). No other
       unit has been laid out
   * - netlist simulation
     - one READ and WRITE test on the synthesized netlist, and every control output known after reset from X
     - not run. ``make netlist-sim`` is built and fails, because the reduced whole-design netlist that it
       reads has not been made. The last ``make synth SIZE=reduced`` was ended by the kernel when the
       machine ran out of memory
   * - receive rates
     - one 64-byte frame every 8 cycles in rxparse, one segment every 8 cycles in tcprx, no idle cycle at a
       pdurx context switch
     - met. rxparse takes 512 back-to-back 64-byte frames in 4,096 cycles with no cycle refused and no drop
       (``make test``, run ``multi/rx_line_rate``). tcprx takes a segment every 4.21 cycles over 8
       connections and every 4.94 cycles on one, in order and out of order (run ``tcprx/rate``). No input
       cycle is lost at a pdurx context switch (runs ``pdurx/switch`` and ``pdurx/switch_seed7``), and other
       connections' chunks flow while a header waits for task (runs ``pdurx/overlap``,
       ``pdurx/overlap_seed9``)

Not built yet
-------------

- tcptx follows NextSeg of RFC 6675 with these differences: IsLost at the cursor takes the SACK blocks as
  disjoint, new data that the peer's window cuts short is held back even when a hole that is not yet lost
  could go, a partial ACK at or above HighRxt and RescueRxt resends ``snd_una`` at once as in RFC 6582, and
  the NextSeg cursor runs only while less than 256 KiB is outstanding. After an RTO the sender goes back to ``snd_una`` under slow start and skips
  SACKed blocks, but does not resume NextSeg proper. The scoreboard keeps the four lowest blocks.
- erl and task answer the Status, Data and R2T SNACK and the DataACK at levels 1 and 2. The R-Data SNACK is
  answered by a Reject (reason 0x04). Resegmentation after an R-Data SNACK (RFC 7143, section 11.16.3),
  with the SCSI Response that carries the SNACK Tag, is not built, so ``erl/drop_read_rdata_snack`` still
  expects the Reject. The recovery R2T is sent after a Data-Out digest error and for a Data-Out skipped
  inside a sequence, but not for a skipped last Data-Out of a sequence, which no later PDU reveals. A Data
  SNACK is answered only for READs that took the fast path.
- At level 2 the tasks of a dropped connection wait for Time2Retain, and reinstatement and task reassignment
  by ``RegErlCmd`` kinds 7 and 2 are built, and ``task/erl2``, ``erl/drop_read``, ``erl/drop_write``,
  ``erl/drop_read_smaller_segment``, ``erl/drop_reuse`` and ``erl/header_digest_in_erl2`` pass. A READ
  restarted in mid-burst steps from its rebase point to the restart DataSN, so its bursts keep the
  boundaries of the first transmission for any MaxBurstLength, but only when the rebase point lies on
  a burst boundary. A second reassignment of the same READ with a MaxBurstLength that is not a power
  of two counts its bursts from the first restart point.
- An immediate NOP-Out ping still takes a free entry, outside the two that its connection lends, and is
  echoed from its task buffer, because the ping area of the control data is not used yet. A ping is
  therefore refused with reason 0x06 while every entry is taken, for example by tasks that wait for
  reassignment or ExpStatSN (design review rows 1 and 21).
- Rejects still keep the rejected header in one of four reject records per connection (now at 12 KiB in the
  control area), and a fifth Reject while four wait for ExpStatSN drops the connection. The status ring
  entry is 128 bytes, but pdutx does not copy the rejected header after the Reject's slot (design review
  row 26).
- ``make formal`` proves the library FIFO (no word lost, duplicated or reordered), the arbiter's grant and
  wait bound and task's free list. The proofs of CmdSN order of commands leaving task, of dma's read return
  path and of an armed timer firing once at its slot are not built.
- The mutants of rxparse, tcptx, pdutx, dma, erl and fw (rows M17 to M34) are not in ``make mutants``
  (``dv/mutants/enabled.txt``), because their run has not been completed: of the rows run, M17, M20 and M23
  survived and no waiver is left for them, and a row took 810 s to 3,352 s on a loaded machine.

Weaknesses
----------

Receive and transmit
~~~~~~~~~~~~~~~~~~~~

- A drain read that fails on AXI drops its extent from the failed burst on and gives it no report, so
  ``drain_active`` stays set until firmware stops the connection on the ``EVT_AXI_ERROR`` it gets. The
  unit run ``tcprx/drain_error`` covers it. No top-level run on this version injects that error yet.
  Reassembly bursts are held in dma until their last beat, which delays every drain piece by up to 16 beats.
- After a failed drain read the drain still reads the rest of that extent from DRAM and discards it, and a
  later extent of the same connection, queued before firmware stops it, is drained and delivered, so bytes
  behind the lost range can reach pdurx until the stop. A per-connection mark that drops the later extents
  is not built.
- tcprx commits an in-order segment 8 cycles after it takes it (one issue cycle, two cycles of context
  read, one through the response queue and four decision stages), not about 4. Overlapping the context
  reads and decisions with the frame's arrival would need rxparse to send the descriptor before the
  checksum verdict and tcprx to hold the commit for it, which is not built.
- pdurx still waits for task's header answer before it ends a Command PDU without data (9 cycles in
  ``top/perf``), because ``pdu_end`` carries the task index that only the answer gives. Removing the wait
  needs task to find the provisional entry of an end by its connection.
- The frame store read of a segment, its chunk beats and the read queue's head are now passed on in the
  cycle they appear when nothing is queued, so ``fs_read_req`` and ``rx_chunk`` depend combinationally on
  the expander registers and on ``fs_read_data``. This has not been through ``make synth`` yet.
- ``top/axi_error_drain`` injects the error at the top level. It checks that no byte from above the hole is
  placed and that the WRITE never reaches the backend, so it cannot tell whether a byte of the failed burst
  reached pdurx without being placed.
- A FIN that arrives beyond ``rcv_nxt``, above a hole or during a drain is discarded, so the peer must send
  it again.
- A stop, drop or RST of one connection waits until every reassembly write and drain of tcprx has finished,
  not only those of that connection.
- Between the MAC and the commit stage of tcprx only about a dozen frames can wait (eight frame records and
  four segments in flight), far fewer than the frame store holds. A stall of the commit stage longer than that
  still drops frames as ``DROP_STORE_FULL`` while the store has room. The stalls found so far (a full backend
  ring, a slow pdurx, a long drain on one connection) no longer stop the commit stage.
- The drain queue folds a new extent into a waiting one of its connection only when the queue is full. When
  four waiting extents belong to connections that are all still draining, a further extent still waits at
  commit. Folding is exercised by ``tcprx/drain_merge`` and ``loss/i2t_sack_only`` only.
- tcptx holds every slot read and digest write-back of a connection while any hinted slot of that connection
  is still being written, not only the access to that slot, and a status replay waits the same way.
- The tcprx rate figures come from the unit testbench's context model (two cycles of read latency), not from
  ``cw_ctx``.
- With a closed peer window and data outstanding, tcptx probes with the persist timer and never drops a peer
  that has stopped answering.
- The rescue retransmission is produced only by the unit run ``tcptx_retransmit/sack_tail``. The order of
  NextSeg rules 1, 2 and 3 is checked in ``tcptx_recovery`` through IsLost at the cursor, but no run checks
  the order of the segments that leave, and no run builds a scoreboard with overlapping blocks.
- A retransmission that reaches a data digest waits until a slot copy with the written-back digest is in the
  slot cache, and loads the slot again for it. Because the digest write-back completion is not checked, a
  load that overtakes the write-back is simply repeated. No run reaches that reload, because the unit test
  fills its slot cache by loads only and the top-level runs do not report it. The checker asserts the digest
  on every retransmission that reaches it.
- The four-block scoreboard can cost needless retransmissions of SACKed data when the peer reports more than
  four out-of-order ranges.
- An early payload fetch entry is kept from going stale by rules only: the first data segment at its address
  uses it, and it expires after 1,023 cycles. READs finished through firmware reuse the task buffer without
  a notice to tcptx.
- After an RTO the block resends in lead-sized segments, one per ACK, which makes RTO recovery slow.
- Every fast or partial-ACK retransmission costs one slot read from DRAM and one more context operation.
- In the two fast recoveries of ``loss/t2i_mix_long`` the retransmission leaves 2,000 and 1,100 cycles after
  the third duplicate ACK reaches the block, and 10 and 5 new segments go out first. The loss check passes
  them because its NextSeg rule order uses SACK information older than 8000 cycles. The delay does not come
  from the slot write hold, since the run is the same cycle for cycle with that hold removed.

Error recovery
~~~~~~~~~~~~~~

- A connection is dropped when a fifth Reject is needed while four earlier Rejects wait for the initiator's
  ExpStatSN, because each connection has four reject records. No run reaches that limit.
- A DataACK SNACK at ERL 0 takes no reject record and drops the connection.
- A task acknowledged by TCP in the cycle in which its connection's retention list is emptied for a
  connection drop is left out of the list. At ERL 1 the sweep frees it, at ERL 2 it waits for reassignment
  or Time2Retain.
- erl swallows the ``EVT_DROPPED`` that tcptx reports for erl's own drop, so firmware sees one event per stop.
  If tcptx never reports the drop (the connection was already down on its side), the mark stays until the
  connection is opened again.
- A Data SNACK for DataSNs never sent, or for a READ that did not end with GOOD status, gets no PDU and no
  Reject. An R2T SNACK is rejected while a recovery R2T has broken the R2TSN numbering.
- A replayed Data-In without the S bit carries the task's status StatSN, which differs from the original
  when another status went out in between (RFC 7143 section 11.7.4 makes the field valid only with S set).
- At level 2 a command accepted but not yet delivered when its connection drops also waits, so an initiator
  retry with the same CmdSN is dropped as a duplicate. WRITE reassignment assumes that every byte below its
  restart point (the placed prefix, or the first hole that a digest error or a gap opened) has been
  placed, which fails when an R2T was lost and a later burst arrived first. ExpDataSN 0 of a READ resends
  every Data-In from DataSN 0. ExpDataSN 0 of a WRITE numbers its R2Ts from the oldest one outstanding at
  the drop, which the initiator sees twice when it had received them. A session abort at level 2
  leaves its tasks waiting, and a reassignment can race a Time2Retain expiry of the same task.
- A replayed status whose status-ring entry holds another StatSN is dropped without a PDU or a Reject. A long
  Status SNACK run keeps the SNACK at the head of erl's error queue for up to 257 turns.
- The recovery R2T and the release of retained entries by ExpStatSN are covered only by
  ``top/random_digest_errors`` at ERL 2, which does not check WRITE status while digest errors are on.
- The AXI error runs do not check the ``EVT_DROPPED`` that now follows ``EVT_AXI_ERROR``.
- The bytes that recovery R2Ts still have to bring (``data_missing``) are taken off by every placed
  Data-Out below the highest one seen, also by the data of an R2T that the initiator had lost and asked
  for again with an R2T SNACK. When such data and a digest error meet in one task, the recovery R2Ts can
  leave the R2T window before their bytes are placed, and the next R2T can exceed MaxOutstandingR2T. Only
  the first hole is located (``hole_offset``), so a WRITE reassigned with two holes open solicits from
  the first one and places the bytes between them again. No run reaches either case.
- A Data-In restart walks one pdutx pass per PDU between the rebase point and the restart DataSN, up to
  65,535, and the connection's other PDUs wait meanwhile. When the new segment length does not divide
  what is left of the burst at the restart, the last PDU of that burst is short and a later Data SNACK
  for the PDUs after it maps DataSN to the wrong offset.
- An immediate request with data borrows an entry that the quota sum does not back, so with every quota in
  use an in-window command of another session can wait for a free entry. No run reaches that case.
- The pdu_end of a header that task answered without an entry (discarded, rejected with reason 0x06 or
  handed to firmware with its header) names task 0. task acts on it only when entry 0 is provisional on the
  same connection, which the order of PDUs on a connection rules out. This is reasoned, not checked.
- An entry of a request that is not a SCSI command ends at connection down at every level, but while
  firmware holds the request the entry is freed only by firmware's completion.
- A connection has one login slot. A Login Request sent before the answer to the previous one overwrites
  the slot, which only an initiator that breaks the login exchange can do.

Registers and power
~~~~~~~~~~~~~~~~~~~

- A firmware PDU counts as sent when its slot is committed to the transmit ring, not when it leaves the MAC.
- The header fetch of exception records shares tcprx's DMA read client and takes priority on it, which limits
  tcprx to 8 outstanding reads. Records do not carry the header record address.
- The interrupt moderation fields are 8 bits, so at most 255 events or 255 us.
- fw's own gate status cannot be judged from ``RegPowerStatus``, because the APB access opens fw's gate.

Testbench
~~~~~~~~~

- ``check_pcap.py`` accepts tshark's "Unknown SCSI exchange" message in every top-level run, because tshark
  4.4 skips PDUs that follow a reassembled PDU in the same TCP segment, and accepts "ACKed segment that wasn't
  captured" after a logged impairment. The scoreboard still matches every Data-In to its command.
- The loss test moves the time base by writing the timer's microsecond counter from the testbench, the only
  place where a test reaches inside the block. The PAWS runs move it in jumps rather than idling.
- The lead-segment check of ``loss/lead_busy_port`` is a heuristic (a payload of ``RegTxLeadBytes`` without
  PSH after 200 busy cycles).
- The multi-connection runs never add a connection to a session that already has commands running. The rate,
  power, ``many``, ``statistics``, ``idle_sessions`` and ``loss/drain_8conn`` runs raise the initiator's
  minimum RTO to 1,000,000 cycles, because with 20,000 cycles the initiator timed out while its own segments
  still waited in the testbench's MAC receive queue.
- The capture check prints the block's ACK delay but does not judge it, because the specification sets no
  bound under load. The loss sender check holds the block to an expected congestion window with slack for
  the block's ACK processing lag and a few upper-bound choices (section Loss recovery test of the
  verification document). It does not model the restart window after idle. No self-test trace covers the
  top of the ``recover`` range stopping after the first retransmission of a recovery.
- The reference model predicts the F bit of a reassigned task's Data-In as if burst counting continued from
  the original boundaries, which the specification now states. The random error recovery
  runs lose no R2T. Their network PDU corruption changes only the data of Data-In and of solicited Data-Out,
  one Data-Out of each WRITE, each Data-In offset once and a Data-In only while the initiator has no gap
  open, because the initiator model asks for a DataSN once and delivers a PDU that fills a later gap ahead
  of the PDUs held behind an earlier one. The model checks the R2TSN window of the specification only when
  a regular R2T is sent, and does not check that the recovery R2Ts leave it.
- The reference model is told of a target PDU only when the initiator model delivers it, so a Data-In
  with status that the initiator's loss impairment drops is never counted, and the model then expects
  the StatSN of that status in the next PDU.
- The block answers an R-Data SNACK with a Reject (reason 0x04), as the specification states, although
  RFC 7143, section 11.16.3, has the initiator use an R-Data SNACK after reassignment to a connection with
  another MaxRecvDataSegmentLength and the target resegment.
- The first version of the task unit run ``task/idle`` held more live tasks and met TASK SET FULL at 221 live
  tasks under the former 64-set ITT hash. The committed run holds fewer. The hash now has 128 sets with the
  session spread over them, and ``multi/idle_sessions`` passes with it.
- Design review rows 6 and 15 have no top-level run.
- rxparse, tcptx, pdutx, dma and fw have no unit testbench and are tested through the top-level tests.

Coverage
~~~~~~~~

- Verilator gives a continuous assignment no line point (only the arms of a ``?:`` get branch points) and
  gives the functions of a package no point at all, so ``cw_pkg`` and the unit packages are not measured.
- Several cover points of ``cw_toe_cover`` observe a necessary part of their case only, as the section Coverage
  of the verification document states. ``cover_split_header_hole`` counts deliveries and drain reads since the
  connection's previous header, not the bytes of the header. ``cover_cmdsn_wrap`` does not see whether the
  window is full. ``cover_rst_outside_window`` takes any out-of-window drop within 32 cycles of an RST segment.
  ``cover_syn_offloaded`` does not see where the SYN lies in the window. ``cover_fin_above_hole``,
  ``cover_stop_with_reassembly`` and ``cover_zero_window_r2t`` keep one flag or count for the whole block, not
  one per connection or task. ``cover_check_condition`` is also reached by a digest error at ERL 0, and the
  level points take the level of the last session that pdurx read.
- ``cover_frame_after_reset`` had no hit in ``top/reset_quiesce`` and ``top/reset_mid_traffic``, although the
  reset scenario offers a MAC frame in the first cycle after reset, and ``cover_reset_mid_traffic`` was hit
  once in ``top/reset_quiesce`` too, where the scenario also resets the block at its start (``make
  coverage`` data of the two runs). Neither has been looked into.
- With coverage a top-level test took about 14 minutes to build on this machine under shared load, against
  about 10 minutes without it, and four top-level builds at once exceeded the build limit of 1,200 s
  (``BUILD_TIMEOUT``) under a load average above 40.

Backend submission
~~~~~~~~~~~~~~~~~~

- Every submission entry has its own doorbell write, which dma holds until the entry's B response. An entry
  behind it waits in dma's request order until that doorbell has been issued, so submissions of the block
  follow each other about 24 cycles apart at the DRAM model's latency.
- After any failed write of task's dma client, dma drops every later doorbell until reset, not only the
  doorbell of the failed entry.
- task's submission beats go to AXI without being held first, so the W channel waits for a beat of task
  when task's data stalls. task sends them on consecutive cycles, which the dma checker asserts.

Implementation
~~~~~~~~~~~~~~

- The reduced sizes (8 connections, 4 sessions, 32 tasks) are set by the define ``CW_SIZE_REDUCED`` in
  ``cw_pkg``, not by parameters of ``cw_toe``, because the message structs take their widths from the
  package sizes. One simulation or netlist holds exactly one size, and a reduced netlist can only be checked
  against testbenches built with the same define (``SIZE=reduced``).
- At reduced size rxparse maps to 114,477 cells and tcprx to 114,768 (``make synth-units SIZE=reduced``), both
  over the 60,000 cells a layout run can route, because the reduced sizes shrink only the per-connection,
  per-session and per-task tables. Nothing was cut from them. timer maps to 23,483 cells. tcptx, ctx, pdurx,
  task, pdutx, erl, dma and fw have no reduced-size figure, because the run was stopped under machine load
  and Yosys of the tcptx run was ended by signal 9.
- Only ``top/rw_v4_plain`` and ``top/rw_v4_digests`` have been run at reduced size. Unit testbenches and other
  top-level runs may assume 64 connections, 32 sessions or 256 tasks.
- A ``pdu_end`` that arrives while another engine source asks is queued and waits at least one cycle, where
  before it took its round-robin turn in the cycle it arrived. ``make test``, run ``top/perf``, still measures
  90 to 95 cycles from command to backend. The read address of the 22 register file macros of the task
  records is driven without buffers before placement, so its slack after placement is not known. The
  256-entry submission queue of task and the 256-entry frame store read queue of tcprx are
  new RAMs, and the per-connection counters of open slot writes in pdutx are 256 flops.
- The R2T window of recovery R2Ts adds 50 bits to every task record (``data_missing``, ``hole_offset``,
  ``recovery_outstanding`` and ``recovery_ahead``) and a hole count, a 5-bit window sum and a second
  retire path to the update stage of the task engine, and the restart walk adds a skip path to stage 1 of
  the pdutx build. Neither unit has been synthesized with them, so their effect on the record macros and
  on timing is not known.
- An R2T sent from the pending vector of the task engine is picked a cycle before its issue, so successive
  R2Ts of one task through that vector are three cycles apart instead of two.
- The list heads, tails and next pointers of pdutx are in RAM wrappers with one read and one write port,
  but each wrapper is below 4,096 bits, so all of them are still flops. The whole design of this version
  has not been synthesized (the RTL before it mapped in 5,998 s, ``make synth``).
- The pdutx scheduler reads the list head one cycle before the item, so every step reaches the context stage
  one cycle later than before the list rewrite, and a release of the acknowledgement list takes 3 cycles.
- The five ACK stages of tcptx still carry every send context field that one of them reads or writes. Only
  nine early fields (256 bits) now wait in the held store instead, and their effect on the cell and flop
  count of tcptx at full size has not been measured (``make synth UNIT=tcptx`` was not run on this version).
  The send decision stages carry only what they read, and the queued operations, context
  responses, write-backs, held fields, slot contents and settled fields are in RAMs. Each of these RAMs keeps
  one word in flops at its output, as every macro behind the RAM wrapper does. The operation, response and
  slot RAMs are eight words deep for at most four entries, because at four words the wrapper would build them
  from flops.
- The last stage of the tcptx context pipeline stalls while the timer command queue is full, even for an
  operation that arms no timer.
- Hold at BC is missed by up to 22.8 ps at RAM macro inputs that are driven straight from a flop or a
  port, in tcptx, dma and rxparse (``make synth-units``), until hold repair after placement. In tcptx the
  context response ports drive the response RAMs directly.
- The keepalive idle time is capped near 71 minutes by the 32-bit microsecond time base, and the base RTO near
  16.7 s by its 24-bit field.
- Of the mutants M17 to M34 of the units without a unit testbench (rxparse, tcptx, pdutx, dma, erl, fw),
  which ``make mutants`` does not run yet, M17 survived ``top/corpus`` and M18 was killed by it, M20
  survived ``top/rw_v4_digests``, M23 survived ``top/rw_r2t_solicited`` and M26 was killed by
  ``top/rw_v4_digests`` (``python3 scripts/mutants.py run`` by row). The other rows have no result.
- M20 survives (``4'(lane) < in_count`` changed to ``<=`` in ``cw_tcptx_macpack.sv``), so the byte just past
  the valid count of a beat is no longer zeroed. It has neither a killing test nor an eqy proof.
- M23 survives (``end else if (job_pop)`` tied to ``1'b1`` in ``cw_pdutx_ack.sv``). It has neither a killing
  test nor an eqy proof.
- M17 survives (``second >= walk_len_q`` changed to ``second > walk_len_q`` in ``cw_rxparse_options.sv``). It
  is probably equivalent, because the walk only reaches the position at the end of the options through
  ``succ_q``, which skips NOPs, and an option kind at that position is marked bad or end of list. It has
  neither a killing test nor an eqy proof, and it cannot be waived, because M01 and M07 hold the two waivers.
- M33 and M34 stand on lines whose code appears twice in their files, so they cannot be found again if their
  lines move.
- ``make mutant-proofs`` now lets the control fault lie in any module below the proved one, and the M01
  configuration keeps ``cw_task_retain`` as a black box, because eqy's partitioning of the whole task engine
  ended in a Yosys segmentation fault after 13 minutes. ``make mutant-proofs`` on this version showed the
  control of M07 (M09) different in 1 of 452 partitions and then proved all 452 partitions of M07 equivalent,
  in 130 minutes in all, but failed M01 on that segmentation fault. The run of the new M01 setup had not
  finished when this version was written, so the M01 waiver still rests on its written argument.
- ``make formal`` has no proof yet of the CmdSN order of commands leaving task, of the ownership of dma's read
  return slots and output space, of nothing lost in dma's read return path, or of an armed timer firing once at
  its slot. The free list proof reads a reduced package of 8 entries and assumes that entries are released only
  while in use and taken only after the load, which ``cw_task_free_list_checker`` checks in simulation.
- The FIFO proof of the RAM form replaces ``cw_sram_1r1w`` with a model that keeps 2 bits a word and ties the
  other 1023 bits of every word to zero, so a fault that mixes up only the high bits of a word is not covered.
- ``make formal`` took 583 s with two jobs on a machine with a load average above 50, above the 5 minutes it
  aims at, although its proofs used only 46 s of processor time.
- The new checks of ``cw_fifo_checker`` (reference queue) and ``cw_task_free_list_checker`` were run in
  ``cw_fifo``, ``task`` and the five top-level runs of the mutant baseline (``top/corpus``,
  ``top/rw_v4_digests``, ``top/rw_r2t_solicited``, ``top/random_digest_errors_erl0``, ``top/reset_quiesce``),
  which were built without Verilator's lint and style warnings, as every mutant build is. They have not run in
  the other tests.
- ``make test`` takes longer than the ten minutes that CI aims at.
- ``make power`` counts toggles from the start of its window to the end of each run, because Verilator
  ignores ``$dumpoff`` for SAIF. The READ window includes the ramp-down of the last 16 commands and the
  idle window the force-bit checks that open every clock gate for a few cycles.
- ``make power`` leaves the RAM macro outputs to OpenSTA, which finds no function for them and gives them no
  activity, so logic fed only by RAM reads is underestimated in both runs. The macro models drive random
  values when not read, so their toggles are not used. Flops with generated names (15 of 2,181 in erl) are
  propagated from their inputs rather than annotated.
- The power idle window contains the APB polling of ``RegPowerStatus`` every few cycles, so fw is clocked
  through the whole idle window.
- ``make pnr`` spaces unit pins one track apart, because erl has 4,088 pins, which did not fit its die edge
  at two tracks. A unit with more pins for its area can still fail pin placement. The floorplan step uses
  ``REMOVE_ABC_BUFFERS``, which the flow marks as deprecated.
- A change to a layout setting in ``syn/config.mk`` changes the setup stamp of ``syn/synth.sh``, so the next
  ``make pnr`` or ``make synth`` maps every unit again.
- ``make netlist-sim`` simulates only the reduced netlist, and only one top-level run.
- ``make netlist-sim`` has never run to its end, so neither check has been tried on a netlist, and the time
  and memory of the Verilator build of the reduced netlist are not known. The bench is compiled with
  ``CW_NETLIST``, under which the ``+probe`` option of ``top/perf`` stops the run, because the probe reads
  unit interfaces that the netlist does not have.
- In unit layout the port delays are measured from a clock sink of the unit once the clock tree exists
  (chapter Layout, power and netlist simulation, section Port delays after clock tree synthesis). The
  minimum and maximum delay of a port share one sink, so setup at the ports is optimistic and hold at the
  ports pessimistic by up to the skew of the unit's tree (33 ps at WC in erl). In timer, hold repair after
  clock tree synthesis inserted 1,161 buffers for 348 endpoints that failed by up to 121.7 ps (``make
  pnr``), among them the ``time_base`` outputs, which come straight from flops. Part of that repair may be
  the pessimism of the shared sink.
- The port delay model of the layout assumes that the clock tree of the whole chip reaches the flops at the
  ports of neighbouring units within the span of each unit's own sink latencies. No target checks that.
- ``syn/pnr_io_clock.tcl`` moves the port delays by wrapping the flow's ``clock_tree_synthesis`` command,
  and it finds the earliest and the latest sink in the text of ``report_clock_latency`` at BC. An unreadable
  report stops the step, but a flow version that builds the tree through another command would skip the
  move without notice.
