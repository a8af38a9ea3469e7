Known issues
============

This list gives every failing test, every missed or unmeasured target, every feature that is not built yet and
every weakness found so far. Each entry is one line and its reason. A figure names the make target that
measured it.

Failing tests
-------------

These runs are listed in ``dv/known_failures.txt``. They run in ``make test`` and are reported as known
failures, so they do not fail CI.

.. list-table::
   :header-rows: 1

   * - Run
     - Reason
   * - ``top/perf_mid_segment``
     - A Command PDU followed by 1056 bytes in its segment is acted on only once the TCP checksum of the
       whole segment has passed, about 130 beats after its last byte, so it misses the 80-cycle command
       latency target (median 201, worst 204 cycles).
   * - ``top/perf_command_pair``, ``top/perf_command_pair_plain``, ``top/perf_command_pair_v6_vlan``
     - Two 4 KiB READs whose Command PDUs share one segment, 32 samples on four connections. The second
       Command PDU, which ends the segment, takes 94, 93 and 95 cycles from its last byte to the AW of its
       backend doorbell, and the first takes 81 over IPv6 on a VLAN, so they miss the 80-cycle command
       latency target (section Targets).
   * - ``erl/random_erl1``
     - Level 1 with PDUs spoiled both ways. The initiator loses the status-bearing Data-In of StatSN n and
       discards the next one (StatSN n + 1) for a data digest error, then sends a Data SNACK for the second
       and a Status SNACK for n in one segment. The block answers the Data SNACK first, with StatSN n + 1,
       and the initiator model, which wants StatSN without gaps, fails before the replay of n arrives. RFC
       7143 sets no order between the answers to two SNACKs. The previous version answered the Status
       SNACK first in this run. The run passes with the receive hold alone and fails once the port timing changes of pdutx and tcptx are added; which of those changes moves the order was not isolated.
   * - ``multi/mix_full_nops_8``
     - Full 1514-byte frames of immediate pings without data, 28 headers a frame, back to back over eight
       connections in two sessions. 255 frames are dropped as ``DROP_STORE_FULL``. pdurx dispatches one
       header at a time, and a probe of this run (signals sampled in the testbench, not a make target) saw
       about one header every 19 cycles, 8 of them waiting for task's answer, with the parser waiting for an
       answer in 60% of the cycles, at most 122 of the 128 pool items of pdutx in use and one to three
       connections held at a time. 28 headers a frame therefore take about 530 cycles against 192 on the
       wire, and only connections whose answers back up are held back, so the frame store fills behind the
       others.
   * - ``multi/flood_nops_8``, ``multi/flood_small_8``, ``multi/flood_write_4``
     - Floods of immediate pings on eight connections (full frames, or 64-byte frames) or on four
       connections with WRITEs behind the pings. 237, 510 and 57 frames are dropped as ``DROP_STORE_FULL``,
       which fits the header rate of pdurx found in ``multi/mix_full_nops_8`` (no probe of these runs). The initiators resend, pings and the command connections' commands wait on them
       beyond the runs' limits of 600,000 cycles, and in ``flood_write_4`` the first WRITE of each
       connection is not done in that time.
   * - ``multi/flood_window``
     - One connection floods 8,000 pings. 10,746 frames are dropped as ``DROP_OUT_OF_WINDOW``, the window is 0
       after the flood and stays closed although 182 of 183 zero-window probes are answered, and 863 pings are
       neither answered nor refused. The cause has not been found. The block also takes the byte of a
       zero-window probe when the advertised window is zero only because the window field is rounded down
       at the window scale (see ``erl/flood_logout`` below).
   * - ``loss/flood_wrap``
     - A flood of 6,000 pings across the sequence wrap. One frame is dropped as ``DROP_STORE_FULL`` and the
       block sends duplicate ACKs that no segment asked for. The run passed on the previous version of the
       design, and the change that moves it was not isolated.
   * - ``erl/flood_logout``, ``multi/flood_nops_1``
     - A flood of pings followed by a Logout Request, and a flood of 1,000 pings on one connection. Every
       check of the runs passes, but tshark reports a lost segment and its ACK on two frames with no
       impairment to explain them, so ``check_pcap.py`` fails. In both captures the initiator sends a
       one-byte zero-window probe while the block advertises a window field of 0, the block takes the byte
       (its window is above zero, rounded down at the window scale) and acknowledges it, and tshark, which
       does not count the byte of a zero-window probe, flags the initiator's next segment as following a
       lost one. ``multi/flood_nops_1`` passed on the previous version of the design and ``erl/flood_logout``
       on the one before it. Which change moves the probe onto a zero window field was not isolated.
   * - ``loss/flood_reorder``, ``loss/flood_loss``
     - One connection floods pings beside READs and WRITEs, with frames reordered and duplicated, or 1% of
       frames lost both ways. Answers, Rejects and data are right, but 67 (``flood_reorder``) and 45
       (``flood_loss``) frames are dropped as ``DROP_STORE_FULL``. In ``flood_loss`` 359 frames are dropped
       as ``DROP_OUT_OF_WINDOW`` and the run then waits on the initiators' timeouts. In the capture of a run
       of the same scenario on the design before its last port timing changes, most such frames were pure
       ACKs of the initiator whose sequence number lay past the block's latest right edge, which rounding
       of the window field moves back by up to one scale unit, but inside an edge it had advertised before.
   * - ``loss/flood_random_1``, ``loss/flood_random_2``, ``loss/flood_random_3``
     - Random pings, Text Requests, READs, WRITEs and short floods on eight connections of a clean link.
       168, 141 and 92 frames are dropped as ``DROP_STORE_FULL`` when several connections flood at once, and the initiators
       then wait on their retransmission timeouts, so the runs' check that something is answered within
       400,000 cycles fails.
   * - ``erl/flood_session_abort``, ``erl/flood_session_abort_erl1``, ``erl_reduced/flood_session_abort``
     - Both connections of a session flood pings at once before the session is aborted. Frames are dropped
       as ``DROP_STORE_FULL`` while both are held back, the initiators resend, and the block sends duplicate
       ACKs that no segment asked for.
   * - ``erl/flood_drop``, ``erl/flood_drop_plain``, ``erl_reduced/flood_drop``
     - A flooding connection is dropped while held back and reinstated, and a second flood follows. Every
       answer, the reassigned READ and the second flood are right, but one frame is counted as
       ``DROP_OUT_OF_WINDOW`` on a clean link. Which frame it is has not been found.
   * - ``erl/flood_digest``, ``erl_reduced/flood_digest``
     - A flood with both digests and one Data-Out whose data digest the run spoils on purpose. Every check
       of the run passes, but the capture check's PDU walk counts the spoiled Data-Out as a problem, so the
       run fails on its own checker.
   * - ``erl/itt_set_timing_64``, ``erl/itt_set_timing_16_plain``, ``erl_reduced/itt_set_timing_8``
     - A WRITE of 2,048 bytes sent as 16 unsolicited Data-Out of 128 bytes in one segment, with the Command
       PDU of another session right behind the segment. The Data-Out are placed up to 613 cycles after
       their last byte and the other command takes 673 cycles to the AW of its backend doorbell (549 and
       609 without digests), whether the set of the WRITE's ITT holds no live task or 63 (7 at reduced
       size). The runs therefore pass their check against the control set and miss the 80-cycle command
       latency target. The SNACK samples then stop on a Reject with reason 0x04. The testbench sends its
       DataACK SNACKs with Target Transfer Tag 0xffffffff for READs that have sent no Data-In, but a DataACK
       names its task by that tag (RFC 7143, section 11.16), so these SNACKs are outside the protocol and
       look up no ITT.
   * - ``erl/itt_set_8``, ``erl_reduced/itt_set_8``, ``erl/itt_set_64``, ``erl/itt_set_64_erl0``
     - Every task of a set with 8 or 64 live tasks ends GOOD with the data of the flash model, and every
       R2T and Data SNACK for them is answered, but tshark decodes one initiator segment that starts with a
       SCSI Command PDU whose F bit is clear as a malformed packet, so ``check_pcap.py`` fails. The cause
       was not looked into.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - State
   * - command to backend
     - at most 80 cycles
     - missed for a Command PDU in mid-segment: followed by 1056 bytes of a ping in its segment it takes a
       median of 201 and at worst 204 cycles over eight samples (``make test``, run ``top/perf_mid_segment``),
       because its segment's TCP checksum is checked at the segment's end before any byte is delivered.
       Met for a Command PDU that ends its segment with no other Command PDU in it, 72 cycles over 64 READs
       on four connections (``make test``, run ``top/perf``), and for the first of two Command PDUs in one
       segment over IPv4, 80 cycles with both digests (runs ``top/perf`` and ``top/perf_command_pair``) and
       78 without (``top/perf_command_pair_plain``). Missed by 1 cycle for that first Command PDU over IPv6 on
       a VLAN, 81 cycles (``top/perf_command_pair_v6_vlan``). Missed for the second of two Command PDUs in one
       segment, which ends the segment: 94 cycles with both digests, 93 without and 95 over IPv6 on a VLAN,
       every sample the same (runs ``top/perf_command_pair``, ``_plain`` and ``_v6_vlan``, 32 samples each).
       pdurx dispatches one header at a time, so the second header request reaches task 19 cycles after the
       first, and the second entry's AW waits until the first doorbell has been issued. The engine's read
       stage, which registers the record read address for the clock, adds a cycle to every engine step
       that a command takes on its way to the backend. A probe run of the
       scenario (``+probe``) on the version before the descriptor of rxparse left its queues directly put
       the cycles of a command that ends its segment at: 6 in rxparse (4 to the checksum
       verdict, 2 to the descriptor), 9 in tcprx up to the frame store read (8 to the commit), 16 from the
       read to the header request to task (7 beats of a 52-byte PDU and the header digest), 9 waiting for
       task's header answer, 5 to the PDU end, 7 in task to the submission request and 24 in dma (2 to the
       entry's AW, 20 to its B response with 4 W beats and the DRAM model's 16, 2 to the doorbell AW).
       Missed for a Command PDU right behind a segment of 16 unsolicited Data-Out of 128 bytes of another
       session: 673 cycles with both digests and 609 without (``make test``, runs ``erl/itt_set_timing_64``
       and ``erl/itt_set_timing_16_plain``), while the Data-Out ahead of it are placed up to 613 cycles after
       their last byte. Where these cycles go was not measured
   * - completion to first Data-In byte
     - at most 120 cycles
     - met: at most 116 cycles over 64 samples (``make test``, run ``top/perf``). pdutx posts the hint as the slot
       write starts, and the early payload fetch is in use
   * - READ throughput
     - 23 Gb/s with 64 KiB commands over 8 connections, 9000-byte frames, both digests
     - met: 25.45 Gb/s (``make test``, run ``multi/throughput_read``)
   * - WRITE throughput
     - the same
     - met: 24.46 Gb/s (``make test``, run ``multi/throughput_write``)
   * - command rate
     - 600,000 4 KiB READs a second over 64 connections at depth 4, 1500-byte frames, backend 80 us
     - met: 695,313 a second over a 300,000-cycle window, with no frame dropped (``make test``, run
       ``multi/command_rate``)
   * - power
     - 64 idle connections at no more than 10% of the READ throughput case
     - missed: the idle case takes 49.4 mW against 67.2 mW for the READ case at the typical corner, 73.5%
       (``make power``, on the whole-design netlist of the previous version's RTL with the activity of this
       version's runs, 139,634 of 195,214 registers and all 11 clock gates annotated, every other pin
       propagated by OpenSTA). Leakage is 45.8 mW of both figures and the RAM macros take 46.8 mW of the
       idle case, so the ratio is set by the macro models' leakage and standby power, which clock gating
       does not reach. Switching and internal power fall from 21.4 mW to 3.5 mW. Every macro model of the
       platform leaks a flat 128.9 uW, and the 350 macros of the previous version's RTL (``make synth``) leak 45.1 mW,
       so no change of the logic can bring the idle case below 67 % of that READ case (chapter Layout,
       power and netlist simulation, section Leakage of the RAM macros). No change of the logic was
       tried
   * - clock
     - 390.625 MHz at the slow corner
     - met at synthesis. The whole design, on this version's RTL before the forwarding select of the task
       records was split, with 60 ps of setup and 40 ps of hold uncertainty, maps to 1,191,347 cells and
       meets setup at WC with +80.9 ps, the worst path in task, with no failing endpoint (``make synth``).
       Hold at BC fails by at most 41.9 ps on 19,735 endpoints before hold repair, which only the layout
       does, and the unbuffered reset net has -336.7 ps of setup, which buffering in layout must fix. The
       changed units were also run one by one on this version's RTL (``make synth UNIT=<unit>``) and meet
       setup at WC: task +40.6 ps and dma +233.3 ps. task's record-to-mirror path gave -117.6 ps in a unit
       run before the select was split and +88.8 ps in the whole-design run, so its slack moves by about
       200 ps between runs. No layout has confirmed any of these figures
   * - coverage
     - 90% of the line and branch points of every unit and of the whole RTL, and every cover point hit
     - lines and branches met by every unit and every library cell, 98.0% of line and 97.4% of branch
       points over the whole RTL (``make coverage``). 5 of the 69 cover points have no hit. Each is listed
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
     - met for streams whose requests are answered as fast as they come. rxparse takes 512 back-to-back
       64-byte frames in 4,096 cycles with no cycle refused and no drop (``make test``, run
       ``multi/rx_line_rate``). One connection whose requests need answers faster than they can leave is held
       back by its window without a drop (runs ``multi/receive_stall``, ``multi/receive_stall_small``,
       ``multi/mix_full_nops``, ``multi/flood_reject``, ``multi/flood_write``), but several connections that
       do so at once still drop frames (``multi/mix_full_nops_8`` and the flood runs under Failing tests). tcprx takes a segment every 4.63 cycles over 8
       connections and every 3.97 cycles on one, in order and out of order (run ``tcprx/rate``). No input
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
- erl and task answer the Status, Data, R2T and R-Data SNACK and the DataACK at levels 1 and 2. The
  recovery R2T is sent after a Data-Out digest error and, with DataPDUInOrder and DataSequenceInOrder both
  Yes, for a Data-Out skipped inside a sequence, but not for a skipped last Data-Out of a sequence, which
  no later PDU reveals. A Data SNACK or R-Data SNACK is answered only for READs that took the fast path.
- At level 2 the tasks of a dropped connection wait for Time2Retain, and reinstatement and task reassignment
  by ``RegErlCmd`` kinds 7 and 2 are built, and ``task/erl2``, ``erl/drop_read``, ``erl/drop_write``,
  ``erl/drop_read_smaller_segment``, ``erl/drop_reuse`` and ``erl/header_digest_in_erl2`` pass.
- The report of a ping echo carries a 2-bit count of its connection's drops, so a report that reaches task
  four drops of its connection after its echo left would be taken for the current ping's. No run reaches
  more than one drop between an echo and its report (unit run ``task/ping_stale``).
- Verilator 5.052 places a string declared in a nested block of a task in module scope, so copies of one
  task started together from a loop of ``fork ... join_none`` share it. The rate runs keep no such string
  across a wait. The other top-level tests were not searched for the same pattern.
- ``make formal`` proves the library FIFO (no word lost, duplicated or reordered), the arbiter's grant and
  wait bound and task's free list without a bound. The CmdSN order of commands leaving task's session
  window, dma's read return path and the timer's expiries are checked only by bounded model checks (depths 12,
  11 and 12), and none of them shows that an armed timer fires at all or that it fires from its wheel slot.
- ``make mutants`` runs the whole table, but three rows of rxparse (M36, M39 and M40) survive with no
  killing test and are reported as known survivors (section Weaknesses).
Weaknesses
----------

Receive and transmit
~~~~~~~~~~~~~~~~~~~~

- task's firmware request queue has room for one request for every task entry and one login for every
  connection. An initiator that sends a Login Request before it has the answer to its previous one adds a
  request beyond that count. Enough of them while firmware does not pop the exception queue fill the queue,
  and task then answers no header of any connection until firmware pops, so pdurx and the frame store
  reads of tcprx wait on every connection and frames can be dropped as ``DROP_STORE_FULL``.
- While the exception queue is full, unmatched frames wait for room for their records. ``RegFwRxTail``
  does not move, and a frame that finds no free slot for 512 cycles is dropped as ``DROP_FW_RING_FULL``, so
  the SYN of a connection that firmware hands over meanwhile is resent on the initiator's timer.
- Segments and commands use only three of the four places in flight of tcprx, because the last one is
  kept for a drain report. Over 8 connections this costs 0.7 cycles a segment in ``tcprx/rate`` (4.63
  cycles). The interval over several connections grows with the context read latency, which was not
  measured with ``cw_ctx``.
- pdurx dispatches one header at a time, about 19 cycles a header with task's answer (probe of
  ``multi/mix_full_nops_8``), so a stream of PDUs shorter than about 150 bytes arrives faster than pdurx
  takes it, and the receive hold does not react to that. pdurx also still stops all of its connections
  while its rx_error queue holds more than two errors, and while task waits for room for an answer. The receive hold keeps this short for one flooding connection, but
  the bytes already passed to pdurx when a hold rises are parsed in full, so several connections that
  flood at once still fill the shared queues and drop frames (the flood runs under Failing tests). Setting
  aside a waiting connection's bytes inside pdurx, or sending several answers in one segment, is not built.
- Answers without a window slot leave at about one every 38 cycles per connection, because pdutx builds one
  step per connection at a time and tcptx sends one segment per PDU (a probe of ``multi/mix_full_nops`` on
  the previous version, not a make target). A held connection therefore gets echoes at that rate.
- A hold that the drain alone waits on lets one piece of 256 bytes through every 16,384 cycles. The bound
  was chosen without a sweep, and no run was made without it on the final RTL, so it is not known whether
  any run still needs it.
- The drain serves one extent at a time, so extents of other connections wait behind a held one, and a
  connection whose newest extent is the active one waits at commit when all eight places are taken,
  because the active extent cannot grow.
- The block accepts bytes up to its internal right edge, which the window field rounds down at the window
  scale, so it takes the byte of a zero-window probe while the advertised window is zero. The rounded
  advertised right edge can also move back by up to one scale unit as rcv_nxt moves while the internal
  edge stays, and the initiator's pure ACKs past it are dropped as ``DROP_OUT_OF_WINDOW`` with their ACK
  information (``loss/flood_loss``).
- tcprx sheds the payload of a segment once its frame store read has waited 4,096 cycles for room, a bound
  chosen without a sweep, and counts it as ``DROP_STORE_FULL`` like a frame that found the store full, so
  firmware cannot tell the two apart. The peer resends shed or cut data only on its retransmission timer,
  because no duplicate ACK is sent for it. No unit run reaches the shedding, and which top-level runs
  reach it on this version was not measured.
- tcptx's context pipeline reads its three RAMs in every cycle that the head is complete, also while the
  pipeline stalls (about 2.5 reads a pop in ``tcptx_reuse/stall_heavy``).
- The connection table takes every set of 64 keys only with high probability. Keys chosen so that two share
  both CRC-16s, or so that four share a first-table set and four more share the second-table set of a
  ninth, are refused with ``CTAB_CLASH`` or ``CTAB_FULL``, and such a connection stays with firmware. An
  initiator that picks its own ports can build such keys, because the CRCs are unkeyed. No overflow store
  is built.
- A drain read that fails on AXI drops its extent from the failed burst on and gives it no report, so
  ``drain_active`` stays set until firmware stops the connection on the ``EVT_AXI_ERROR`` it gets. The
  unit run ``tcprx/drain_error`` covers it. No top-level run on this version injects that error yet.
  Reassembly bursts are held in dma until their last beat, which delays every drain piece by up to 16 beats.
- After a failed drain read the drain still reads the rest of that extent from DRAM and discards it, and a
  later extent of the same connection, queued before firmware stops it, is drained and delivered, so bytes
  behind the lost range can reach pdurx until the stop. A per-connection mark that drops the later extents
  is not built.
- tcprx commits a lone in-order segment 8 cycles after it takes it in the unit testbench (``make test``,
  run ``tcprx/rate``, whose context model answers two cycles after a read), not about 4. The reads now
  leave in the cycle of the take and the decision has three stages, but the same measurement was not made
  on the RTL before. Overlapping the context reads and
  decisions with the frame's arrival would need rxparse to send the descriptor before the checksum
  verdict and tcprx to hold the commit for it, which is not built. Joining a context response in the
  cycle it arrives would put the response port, the history multiplexer and a 32-bit subtraction in one
  cycle, which the unit run's input delay of 1,024 ps does not leave room for.
- tcprx offers its context reads in the cycle of the take, and rxparse offers the segment descriptor
  straight from the heads of its branch queues, so a path runs from rxparse's queue outputs through the
  tcprx entry to the ctx request ports in one cycle. Each unit meets its own port budget, but the path has
  not been timed in a whole-design synthesis.
- rxparse (64,463 cells) and tcprx (90,227 cells) are still over the 60,000 cells that one layout run can
  route at reduced size (``make synth-units SIZE=reduced``). tcprx misses setup at WC by 18.1 ps on the
  three read index outputs in that run, a path that has since been shortened but not synthesized again. The largest flop groups left in tcprx are the write-back history (1,900 flops),
  the block network (1,522), the expander (1,234) and the drain (1,039).
- pdurx still waits for task's header answer before it ends a Command PDU without data (9 cycles in
  ``top/perf``), because ``pdu_end`` carries the task index that only the answer gives. Removing the wait
  needs task to find the provisional entry of an end by its connection.
- The frame store read of a segment, its chunk beats and the read queue's head are now passed on in the
  cycle they appear when nothing is queued, so ``fs_read_req`` and ``rx_chunk`` depend combinationally on
  the expander registers and on ``fs_read_data``. These paths meet the clock in the whole design (``make synth``),
  and tcprx alone meets them with +55.1 ps under a unit run's port delays (``make synth UNIT=tcprx``).
- ``top/axi_error_drain`` injects the error at the top level. It checks that no byte from above the hole is
  placed and that the WRITE never reaches the backend, so it cannot tell whether a byte of the failed burst
  reached pdurx without being placed.
- A FIN that arrives beyond ``rcv_nxt``, above a hole or during a drain is discarded, so the peer must send
  it again.
- A Reject holds one of the four header buffers of pdutx from the moment erl hands it over until its
  commit. The buffers are shared with firmware PDUs and status replays, so Rejects that wait for a
  connection whose transmit ring is full can hold back the firmware PDUs and replays of other connections.
- The rejected header travels on chip from erl to pdutx (a queue of two 390-bit entries in erl, 385 more
  bits in the commit register of pdutx, and the entry queue of its slot writer, two entries of the header
  and the slot). Neither unit has been synthesized with it.
- A Reject's data stays correct for its retransmissions only while ``tx_ring_shift`` is at most 8, as the
  interface document requires. Nothing in the block checks the setting.
- Nothing in the block refuses a ``tx_ring_shift`` of 0, which the interface document forbids. With it
  pdutx sends one PDU on the connection and then finds no room in the ring.
- The RST of a drop carries the end of the data that has left the MAC. When a segment was lost on the
  way, the peer's receive edge lies below it, and a peer that follows RFC 5961 answers with a challenge
  ACK, which the dropped connection does not answer.
- The RST of a drop at the retransmission or keepalive limit is reported at once, not when it is queued.
  When firmware closes the connection before a descriptor slot frees, the RST is not sent.
- tcptx's command queues (two entries each) are emptied by the context pipeline, which still waits for a
  full timer queue, a full release queue to pdutx, its context write-back, and an event of a connection
  whose event slot is still taken. A command can wait for these, but not for the event queue alone.
- In pdurx, CONN_OPEN or CONN_UPDATE of a connection that still has a chunk in the unit, a header at task
  or a stop not yet taken by the parse stage waits for the pipeline, and the next open or update waits
  behind it. The procedures of the interface document are not expected to give such a command, and no run
  has produced one.
- CONN_OPEN in tcptx waits for the frames, slot reads and the held ACK entry of the old use, but not for
  ACK entries of it still in the four-entry input queue. Such an entry would be applied to the new
  context, where its ACK number from the old sequence space is almost always ignored. No run produces it.
- The halt of a stopped connection acts on frames that have not started on the MAC port. A frame whose
  first beat is offered when the stop is taken leaves whole.
- The two entries that a connection lends to immediate requests are counted in 2 bits a connection in
  task.
- A stop, drop or RST of one connection in tcprx waits until every reassembly write of the unit has
  completed, not only those of that connection. A write leaves only with its frame store read, which queues
  behind the reads of direct chunks, so the stop can still wait for pdurx to take direct chunks committed
  before it. It also waits for a drain chunk of its own connection that pdurx has begun to take (at most 31
  beats).
- Extents that a stop drops keep their places in tcprx's drain queue and report places until they reach
  the head. Behind a live extent that waits for pdurx they can make new extents wait at commit, which ends
  in shedding after 4,096 cycles. Commands do not wait for them.
- Between the MAC and the commit stage of tcprx only about a dozen frames can wait (eight frame records and
  four segments in flight), far fewer than the frame store holds. A stall of the commit stage longer than that
  still drops frames as ``DROP_STORE_FULL`` while the store has room. The stalls found so far (a full backend
  ring, a slow pdurx, a long drain on one connection) no longer stop the commit stage.
- The drain queue folds a new extent into a waiting one of its connection only when no place is left in the
  queue or among the report places, and into the head only while its connection is held. When eight
  waiting extents belong to connections that are all still draining, a further extent still waits at
  commit. Folding is exercised by ``tcprx/drain_merge``, ``tcprx/hold_eight`` and ``loss/i2t_sack_only``.
- tcptx runs one operation at a time per connection, about 20 cycles each. While a connection receives a
  segment every 8 cycles, its hints ride on its ACK operations and alternate with its departure reports,
  so it sends about one PDU every 40 cycles. Status PDUs that come faster than that on such a connection
  wait in pdutx. This was not measured beyond ``multi/rx_ping_rate``.
- tcptx holds every slot read and digest write-back of a connection while any hinted slot of that connection
  is still being written, not only the access to that slot, and a status replay waits the same way.
- The tcprx rate figures come from the unit testbench's context model (two cycles of read latency), not from
  ``cw_ctx``.
- With a closed peer window and data outstanding, tcptx probes with the persist timer and never drops a peer
  that has stopped answering.
- A Status SNACK for the StatSN of a READ answered after an R-Data SNACK replays the PDU that first
  carried the status, not the SCSI Response with the SNACK Tag, because that response is not copied to
  the status ring. RFC 7143, section 11.16.3, asks for the latest content.
- A Data-In replay, also one for an R-Data SNACK, reads the task's buffer and transmit entry on each
  step, and nothing holds the task entry until the replay has ended. This was found by reading the
  RTL and has not been probed.
- A first retransmission that runs past ``recover``, which stops RescueRxt at ``recover``, is produced only
  by the unit run ``tcptx_retransmit/sack_rescue_bound``.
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

- The specification's Errors table gives no answer for a DataACK SNACK at ERL 1 and 2. A DataACK whose
  Target Transfer Tag is 0xffffffff, for a READ that has sent no Data-In, is answered with a Reject of reason
  0x04 (seen in ``erl/itt_set_timing_64``). RFC 7143 has a DataACK carry the tag of the Data-In whose A bit
  it answers, so such a DataACK breaks the protocol, but the table does not say so.
- erl's event queue holds 256 events, four for each use of every connection. The count of four rests on
  reading tcprx and tcptx (one FIN and one RST from tcprx, one of ``EVT_CLOSED``, the two limits and
  ``EVT_DROPPED`` from tcptx, one down event of erl's stop), and no check proves it. After a stop for a peer
  RST, tcptx is not stopped, and whether a late ``EVT_CLOSED`` or limit event of that use can reach erl after
  its down event has been popped was not shown either way. If it can, one connection can hold five events.
- Drops and session aborts through ``RegErlCmd`` of connections that are already down each add an event
  beyond that count. Enough of them while firmware does not pop fill erl's queue, and erl then takes no
  input except AXI errors, so tcprx's commands, tcptx's events and ``RegErlCmd`` wait until firmware pops.
- A task acknowledged by TCP in the cycle in which its connection's retention list is emptied for a
  connection drop is left out of the list. At ERL 1 the sweep frees it, at ERL 2 it waits for reassignment
  or Time2Retain.
- erl swallows the ``EVT_DROPPED`` that tcptx reports for erl's own drop, so firmware sees one event per stop.
  If tcptx never reports the drop (the connection was already down on its side), the mark stays until the
  connection is opened again.
- A Data SNACK for DataSNs never sent, or for a READ that did not end with GOOD status, gets no PDU and no
  Reject. A reassignment whose ExpDataSN follows every Data-In sends only the status and leaves the
  task no rebase point, so a second reassignment of that READ resends its Data-In from DataSN 0.
- A replayed Data-In without the S bit carries the task's status StatSN, which differs from the original
  when another status went out in between (RFC 7143 section 11.7.4 makes the field valid only with S set).
- At level 2 a command accepted but not yet delivered when its connection drops also waits, so an initiator
  retry with the same CmdSN is dropped as a duplicate. A reassigned WRITE solicits again every byte from
  the start of its oldest R2T in the window, also bytes that had arrived above it. ExpDataSN 0 of a READ resends
  every Data-In from DataSN 0. ExpDataSN 0 of a WRITE numbers its R2Ts from the oldest one outstanding at
  the drop, which the initiator sees twice when it had received them. A session abort at level 2
  leaves its tasks waiting, and a reassignment can race a Time2Retain expiry of the same task.
- A replayed status whose status-ring entry holds another StatSN is dropped without a PDU or a Reject. A long
  Status SNACK run keeps the SNACK at the head of erl's error queue for up to 257 turns.
- The recovery R2T and the release of retained entries by ExpStatSN are covered only by
  ``top/random_digest_errors`` at ERL 2, which does not check WRITE status while digest errors are on.
- The AXI error runs do not check the ``EVT_DROPPED`` that now follows ``EVT_AXI_ERROR``.
- task counts Data-Out bytes per R2T range, not per byte. A PDU that the initiator sends twice inside a
  sequence whose R2T is still in the window counts twice, so the WRITE can be submitted with bytes of
  that range missing. RFC 7143 forbids such a repeat, and no run makes one. A Data-Out that repeats
  immediate data under InitialR2T = No is placed again (not counted), because its data limit bounds only
  its end.
- A task keeps at most 16 R2Ts, regular and recovery, in its window. A recovery R2T that finds all 16
  slots taken is not sent, and the task ends with CHECK CONDITION as after a digest error at ERL 0. A gap
  that the gap check finds is asked for only from the start of the R2T range of the PDU that revealed it,
  so a gap that also covers the end of the previous range leaves that range waiting. No run reaches
  either case.
- The R2T slots add 937 bits to the task record (1,713 bits a task in its 256-word RAM and in the
  engine's forwarding register). The update cycle matches a Data-Out against the 16 slot ranges and
  counts and retires in the same cycle. Mapped alone to generic two-input gates by Yosys and ABC,
  ``cw_task_update`` takes about 31,700 cells against 13,100 before the slots, with a longest path of
  108 gates against 111. It has not been through synthesis or timing for ASAP7.
- A Data-In restart or Data SNACK replay walks one pdutx pass per PDU between the rebase point and its
  first DataSN, up to 65,535, and the connection's other PDUs wait meanwhile. A restart or replay that
  starts at or above a MaxBurstLength that is not a power of two also holds every pdutx step for 21
  cycles while its burst position is divided out.
- Slots opened before the quotas of the running sessions passed 256, or before more sessions started, stay
  set aside until the initiator uses them. If sessions that hold such slots stop sending, a session that
  starts later runs on the one entry kept back for it (and whatever the others return) for as long as they
  stay idle, so its commands go one at a time.
- An immediate request with data, a NOP-Out answer and a ping with more than 16 KiB of data take only spare
  entries, so with every free entry set aside for open windows they are refused (reason 0x06) or dropped.
- The engine keeps the TASK SET FULL status of a request whose ITT was not taken (``task_set_full``), which
  no request reaches, because every admitted request's ITT is taken.
- While a window is closed at ERL 1 or 2 and a connection's retained entries wait for its ExpStatSN, task
  keeps its clock running for the ping timer, and it pings that connection every 65,536 to 131,072 cycles
  for as long as no answer frees the entries.
- An entry of a request that is not a SCSI command ends at connection down at every level, but while
  firmware holds the request the entry is freed only by firmware's completion.
- A connection has one login slot. A Login Request sent before the answer to the previous one overwrites
  the slot, which only an initiator that breaks the login exchange can do.
- A READ that firmware completes with GOOD and a residual, whose CDB asks for more than the EDTL, gets
  EDTL less the residual of Data-In, which is short of the EDTL that RFC 7143 (section 11.4.5.1) moves for
  an overflow. The interface document states this behaviour.
- The task keeps 16 bits of a CDB's transfer length, so a READ or WRITE of 65,536 blocks or more that
  firmware completes with a residual takes the direction of the residual from the truncated length.
- A WRITE whose EDTL is longer than its CDB's length has all EDTL bytes solicited before it goes to
  firmware, and its residual is then reported as an underflow for bytes that crossed the wire.
- The end of a Data-Out that task refused no longer moves the data position of the task its lookup named.
  At ERL 1 and 2 a later Data-Out can then find that gap and ask for the range again. No run covers it.
- At ERL 1 or 2 a ping with data is refused (reason 0x06) while the initiator's ExpStatSN stays below the
  StatSN of the last echo, for example while it recovers a lost status, although it holds that echo.
  RFC 7143 (section 4.2.2.1) asks a target to take one immediate request per connection at any time.
- The window stage counts a released entry as unbacked from the cycle its release is queued. The gap that
  this closes (an entry spare for a few cycles before its slot counts again) was found by reading, and no
  run was shown to reach it.

Registers and power
~~~~~~~~~~~~~~~~~~~

- A firmware PDU counts as sent when its slot is committed to the transmit ring, not when it leaves the MAC.
- Records do not carry the header record address.
- tcprx has four dma read slots, which cover the four pieces in flight of its drain only while the
  reassembly base is 256-byte aligned. With another base a piece can take two bursts, so fewer pieces are
  in flight. The interface document does not require the alignment.
- The interrupt moderation fields are 8 bits, so at most 255 events or 255 us.
- fw's own gate status cannot be judged from ``RegPowerStatus``, because the APB access opens fw's gate.

Testbench
~~~~~~~~~

- The quiesce runs rarely catch a stop that fails to hold new bursts in dma. On a copy of the RTL without
  the hold, ``top_reduced/quiesce_digest_writeback`` passed at its own seed and at six of eight other seeds,
  and failed at two on the testbench's check that no AXI transfer starts after idle. The checker property
  for the same rule has not been seen to fire.
- The transmit monitor logs a frame of the block that a reset cuts as a drop, but no run cuts one, so that
  logging has never run. ``check_pcap.py`` lets the first logged drop of a connection explain every later
  loss item on it, so a drop logged for a reset also hides later losses on that connection.
- No run clears the stop bit without a reset, and the quiesce rounds wait for every backend command before
  they stop, so a stale completion across the reset is not exercised there.
- The unit run ``task/itt_lookup`` checks the answer time of R2T SNACKs and unsolicited Data-Out, not of Data
  SNACKs, and does not complete its WRITEs. At the top level only the ``erl/itt_set_*`` runs send SNACKs for
  tasks that share a set, and their timing samples send DataACKs, which look up no ITT.
- Only the unit run ``pdurx/firmware_refused`` refuses an immediate request without data whose place in
  pdurx is taken. The random pdurx runs avoid the case, and no top-level run produces it.
- The runs ``multi/event_*`` and ``multi/exception_queue_full_*`` keep one queue unpopped while the other is
  popped. No run keeps both queues unpopped at once, and ``erl/exception_queue_drop_*`` covers
  reassignment and reinstatement with the exception queue full only at ERL 2.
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
- The reference model checks StatSN in wire order. A Data-In without status or an R2T that the block sends
  again after a SNACK carries the StatSN of its first transmission, and the model accepts that value or the
  current one, because RFC 7143 leaves the field of a Data-In without status reserved. The initiator model
  still learns a lost status only from the next status-bearing PDU, R2T or NOP-In, not from a Data-In.
- The reference model sees a Data-In only after the initiator's recovery, so the first transmission of a
  Data-In that the initiator lost or discarded is checked for its StatSN alone, and its resend is checked
  against the model's own mapping. An R2T sent again after an R2T SNACK is checked for its offset and
  length, not its Target Transfer Tag.
- For a WRITE with unsolicited data that the keys forbid, the model accepts CHECK CONDITION without
  checking whether the task reached the backend. Under DataPDUInOrder No or DataSequenceInOrder No it
  predicts no recovery R2T for a Data-Out left out, and no run leaves one out under those keys. With
  both keys Yes it judges a gap also from a Data-Out with DataSN 0, where the specification looks only at
  DataSN above 0. The two differ only when the last Data-Out of a burst is left out, which no run does.
- The host model drops a frame with a bad IP or TCP checksum without failing the run. Only ``loss/holes``
  checks the checksum of every frame the block sends, so another run that meets a bad checksum can recover
  by retransmission and pass.
- ``erl/retain`` runs the time base at one cycle a microsecond through ``RegCyclesPerUs`` while the task
  waits, so the Time2Retain unit of 2^20 us passes in about a million cycles. The TCP timers of the
  dropped connection are idle meanwhile, and no other connection is open.
- An R-Data SNACK is answered only after every Data-In and the status that the task had already queued
  on its connection, so a READ asked for in mid-transfer is sent to its end and then again from the
  acknowledged DataSN. The initiator model relies on this order. Only ``erl/drop_read_rdata_snack``
  sends an R-Data SNACK, once, right after a reassignment. No run sends one for a READ whose status
  was not GOOD, carried sense data or had a residual, or at level 1, and no run sends a Data SNACK or
  a reassignment after a resend, so the rebase point that the resend moves is untested.
- dma and fw have no unit testbench and are tested through the top-level tests. rxparse has a unit
  testbench only for its connection table, tcptx only for its MAC packer, retransmission and recovery, and
  pdutx only for its release lists and its Data-In build.
- A stop that closes a placement group of pdurx after the group's last beat was queued is produced only by
  the unit run ``pdurx/quiet_stops``. ``erl/drop_write_late_b`` drops a connection during a WRITE with late
  B responses but has not been seen to reach that case.
- The reference model bounds ExpCmdSN and MaxCmdSN (within the quota, never past the initiator's next
  CmdSN, never backwards on one connection) but does not predict them. Only ``erl/window_first_nop`` and
  ``erl/window_first_reject`` check the values before the first command, and no run checks the window
  size after a release.
- The command window check (the initiator's CmdSN against the highest MaxCmdSN from the block, and the
  windows of the Login Responses) runs only in ``quota_overbook``, ``quota_exact``, ``idle_sessions`` and
  the ``share_`` runs. The slot sum check of the ``share_`` runs (open slots seen by the initiators plus
  their unanswered requests, against the task table) has no self-test. In ``erl/share_staggered`` no
  immediate request is refused, so the Reject of reason 0x06 is not reached there.
  It takes the MaxCmdSN of every PDU in wire order, before the initiator holds PDUs behind a gap, so it
  can pass a command that the initiator sent on a window it had not yet taken.
- In ``erl/quota_exact`` the immediate Text requests borrow an entry only while the second half of the
  sessions logs in (4 of 96 at seed 140). Once every window is open to its quota, the others are refused
  with reason 0x06, which the interface document allows.
- The tests ``erl_reduced`` and ``top_reduced`` define ``CW_SIZE_REDUCED`` in their file lists, so
  ``make test`` builds a top-level bench for each of them at either ``SIZE``.
- The stop runs take the stop at 64 cycles after the AXI error response or the write of ``RegErlCmd``,
  a bound that the specification does not give. A whole frame that starts later fails the run.
- The initiator model stamps its current ExpStatSN in every PDU, DataACK SNACKs included, unless a run
  holds it with ``hold_exp_stat_sn``. So only the ping runs of the command window reach a closed window
  that waits on ExpStatSN alone.
- The host model does not check the VLAN tag of the block's frames. Only ``erl/index_reuse`` does, and
  only the stop runs check that nothing leaves a stopped connection.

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
  one per connection or task. ``cover_check_condition`` is also reached by a digest error at ERL 0. The
  error level points count only Data-Out data digest errors as task applies them, with the level of the
  task's session, so header digest, format and protocol errors are not counted per level, and
  ``cover_snack_level0`` counts only SNACKs that reach erl on ``rx_error``, whose session erl looks up.
- ``cover_reset_mid_traffic`` is hit once in ``top/reset_quiesce`` too, where the scenario also resets the
  block at its start. This has not been looked into.
- With coverage a top-level test took about 14 minutes to build on this machine under shared load, against
  about 10 minutes without it, and four top-level builds at once exceeded the build limit of 1,200 s
  (``BUILD_TIMEOUT``) under a load average above 40. Builds with coverage also exceeded the limit of 2,400 s
  under a load average of 48.

Backend submission
~~~~~~~~~~~~~~~~~~

- Every submission entry has its own doorbell write, which dma holds until the entry's B response. An entry
  behind it waits in dma's request order until that doorbell has been issued, so submissions of the block
  follow each other about 21 cycles apart at the DRAM model's latency (run ``top/perf_command_pair``).
- After any failed write of task's dma client, dma drops every later doorbell until reset, not only the
  doorbell of the failed entry.
- task's submission beats go to AXI without being held first, so the W channel waits for a beat of task
  when task's data stalls. task sends them on consecutive cycles, which the dma checker asserts.

Implementation
~~~~~~~~~~~~~~

- The answer counts of pdutx (64 counters of 8 bits and a flag for each of the 128 pool items) and the error
  counts of pdurx (64 counters of 3 bits) are flops, not RAM, because every counter can move in the cycle
  that any connection's item or error moves and tcprx reads every connection's bit.
- The reduced sizes (8 connections, 4 sessions, 32 tasks) are set by the define ``CW_SIZE_REDUCED`` in
  ``cw_pkg``, not by parameters of ``cw_toe``, because the message structs take their widths from the
  package sizes. One simulation or netlist holds exactly one size, and a reduced netlist can only be checked
  against testbenches built with the same define (``SIZE=reduced``).
- At reduced size (``make synth-units SIZE=reduced``) erl maps to 14,371 cells, timer to 23,483, fw to
  51,650, dma to 59,361, pdurx to 71,887, pdutx to 102,791, ctx to 149,212 and task to 151,868, so pdurx,
  pdutx, ctx and task are over the 60,000 cells a layout run can route as well as rxparse and tcprx (below),
  and nothing has been cut from them. task misses setup at WC by 152.5 ps in that run, from its configuration
  port to ``record_base_q``, whose base is now registered ahead of the adder without a reduced-size run
  since. tcptx has no reduced-size figure on this version, because its run had not
  finished.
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
  but each wrapper is below 4,096 bits, so all of them are still flops.
- The pdutx scheduler reads the list head one cycle before the item, so every step reaches the context stage
  one cycle later than before the list rewrite, and a release of the acknowledgement list takes 3 cycles.
- The five ACK stages of tcptx still carry every send context field that one of them reads or writes. Nine
  early fields (256 bits) and the operation time wait in the held store instead, and the keepalive times
  no longer ride down the stages. Before the last two changes and the settled store macro tcptx mapped to
  284,417 cells and 49,287 flops (``make synth UNIT=tcptx``). The figures after them, and any figure of
  tcptx at reduced size, have not been measured, so whether tcptx fits the 60,000 cells of a layout run
  at reduced size is not known. The send decision stages carry only what they read, and the queued operations, context
  responses, write-backs, held fields, slot contents and settled fields are in RAMs. Each of these RAMs keeps
  one word in flops at its output, as every macro behind the RAM wrapper does. The operation, response and
  slot RAMs are eight words deep for at most four entries, because at four words the wrapper would build them
  from flops. The settled store is forced into a macro for the same reason.
- The last stage of the tcptx context pipeline stalls while the timer command queue is full, even for an
  operation that arms no timer.
- Hold at BC is missed by up to 22.8 ps at RAM macro inputs that are driven straight from a flop or a
  port, in tcptx, dma and rxparse (``make synth-units``), until hold repair after placement. In tcptx the
  context response ports drive the response RAMs directly.
- The keepalive idle time is capped near 71 minutes by the 32-bit microsecond time base, and the base RTO near
  16.7 s by its 24-bit field.
- M36, M39 and M40 (rxparse) survive with no killing test and are listed in
  ``dv/mutants/known_survivors.txt``, which ``make mutants`` reports as known survivors. They cannot be
  waived, because M01 and M07 hold the two waivers. M39 (``ext_lane < 3'd5`` to ``<=`` in
  ``cw_rxparse_header.sv``) and M40 (``+`` to ``-`` in the end of the MAC-kept bytes of a beat in
  ``cw_rxparse_verify.sv``) were drawn for ``top/corpus``, pass every other run of ``top`` with the fault
  applied, and also pass ``top/corpus_lanes``. That run sends 1 to 45 nonzero bytes after the IP end in every
  lane, tagged and untagged, and IPv6 extension header chains of every kind the parser follows with every ending.
- Every extension header that the parser follows is a multiple of 8 bytes long (RFC 8200, sections 4.3 to
  4.6), so it starts in the lane of the IPv6 header, lane 6 untagged or lane 2 tagged. If ``ext_lane`` is
  the lane of an extension header's first byte, it never equals 5, the only value at which M39's compare
  differs, and M39 is equivalent. What ``ext_lane`` counts is not given by the specification, so this has
  not been confirmed.
- M36 survives ``top/corpus`` (``second >= walk_len_q`` changed to ``second > walk_len_q`` on line 194 of
  ``cw_rxparse_options.sv``), as M17 did on the line before the rewrite. When the walk's second option of a
  cycle lands exactly on the end of options shorter than 40 bytes, the byte there is zero or a NOP, so the
  fault either changes nothing or adds one walk cycle that does not change the result. When it lands on byte
  40, ``eol_q``, ``bad_q`` and ``next_q`` are read one place past their ends, which the simulation does not
  turn into a different result. No check of the walk's cycle count or of indexes past the arrays is built.
  M36 also passes ``top/corpus_lanes``, whose option walks end exactly on the data offset with payload
  behind them that would parse as a bad option or a timestamp. In synthesis a read past the end of an
  array has no defined value, so M36 is not an equivalent at 40 bytes of options, and only a gate-level run
  or a check of the walk's indexes could show it.
- M33 and M34 stand on lines whose code appears twice in their files, so they cannot be found again if their
  lines move.
- M01's proof names M02 as its control fault, and M02 has left the table, so ``make mutant-proofs`` now
  fails M01 before it starts. No other task row changes ``cw_task_engine`` or a module below it. On the previous version the partition step of M01's control
  finished without the Yosys segmentation fault (with ``cw_task_retain`` kept as a black box) and split the
  task engine into 9,439 partitions. With one job it proved 1,115 partitions of the control equivalent in 51 minutes. On the partition
  ``cw_task_engine.next``, which holds the line of M02, ``abc pdr`` found the outputs different in frame 0,
  but the replay of that trace in ``yosys-smtbmc`` with Yices ended after 33 minutes in a broken pipe, so eqy
  stopped with an error and no counterexample. The target therefore failed M01 (``control M02: eqy returned 1
  without a counterexample``) and was stopped during M07. At about 3 s a partition the whole control would
  take about 7 hours, and M01 itself has not been proved. The M01 waiver still rests on its written
  argument, and the eqy proof that its row cites was made on an earlier task engine, before the read stage and
  the ping area. In this version the sweep index also addresses the ping area RAM, still only while
  ``clearing_q`` is set.
  eqy also warns that it cannot find ``clearing_q`` and ``clear_index_q``, the registers that the
  configuration leaves out of the match, so that part of the setup has not taken effect.
- The bounded checks of the session window, the read return path and the timer are no proofs beyond their
  depths. The session window check runs one session with ``SESS_COMMIT`` and ``SESS_GO`` events only, the
  read return check runs 2 slots of bursts of up to 2 beats behind a pass-through splitter, and the timer
  check cannot reach a timer that fires from a wheel slot within its 12 cycles. An unbounded ``abc pdr`` run
  of the read return path with 4 slots gave no result in 7 minutes.
- The free list proof reads a reduced package of 8 entries and assumes that entries are released only while
  in use and taken only after the load, which ``cw_task_free_list_checker`` checks in simulation.
- The FIFO proof of the RAM form replaces ``cw_sram_1r1w`` with a model that keeps 2 bits a word and ties the
  other 1023 bits of every word to zero, so a fault that mixes up only the high bits of a word is not covered.
- ``make formal`` took 583 s with two jobs on a machine with a load average above 50, above the 5 minutes it
  aims at, although its proofs used only 46 s of processor time.
- In the one ``make formal JOBS=2`` run with the three bounded checks (1,913 s, on a machine with no free
  memory), both ``dma_read`` tasks gave no result within the 900 s of ``FORMAL_TIMEOUT``, so the target
  failed. Run alone just after it, ``dma_read`` passed both tasks in 18 s. The ``cmdsn`` tasks took 365 s and
  364 s, and CmdSN order is the slowest of the new checks.
- ``cw_dma_read_client_checker`` has passed only ``top/rw_v4_digests``, without coverage. Its first version
  failed ``top/rw_v4_digests`` and ``multi/throughput_read`` on a beat's data, because its queue of 24 bursts
  had 5-bit pointers. The corrected checker (32 bursts) has not run in ``multi/throughput_read``, because that
  build timed out on the loaded machine. The new assertions of ``cw_timer_checker`` and
  ``cw_task_window_checker`` passed the ``timer`` and ``task`` unit tests with and without coverage, and
  ``top/rw_v4_digests`` without coverage. ``cw_task_window_checker`` was not run against a planted fault.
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
