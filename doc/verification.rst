Verification
============

The top-level testbench puts ``cw_toe`` between models of everything it talks to and checks what comes out
against a reference model written from the specification. The initiator, network, MAC, DRAM and pcap models
are the reusable environment in ``dv/top`` (see ``dv/top/README.rst``). The firmware, the flash backend, the
reference model and the invariant checkers live in ``dv/top/model``. Every top-level scenario is a run of one of
four tests, ``dv/top/tests/top`` for one connection a session, ``dv/top/tests/multi`` for sessions of several
connections, the loss recovery test ``dv/top/tests/loss`` and the error recovery test ``dv/top/tests/erl``, so
the whole design is built once for each. The register block runs have a test of their own
(``dv/top/tests/fw_regs``, see Register block runs).

Testbench architecture
----------------------

.. code-block:: text

   initiator TCP + iSCSI ── tap ── network i2t ── MAC rx driver ──▶ cw_toe ──▶ MAC tx monitor ── tap ── network t2i ──┐
        ▲                   │                                     ▲  │  ▲                        │                     │
        │               window check                          APB │  │  │ AXI                window check              │
        │                                                          │  │  ▼                                              │
        │                                            firmware model  │  DRAM model ◀── backend model (doorbell, rings)   │
        │                                                            │  │     ▲                                           │
        │                                            interrupt ◀─────┘  └── placement check                             │
        └──────────────────────────────────────────────────────────────────────────────────────────────────────────────┘
                      scoreboard: observes every PDU the initiator sends and receives, and every backend command

``cw_top_dut`` wires the block's flat ports to the environment's stream and AXI interfaces and to the APB
interface ``cw_top_apb_if``. ``cw_top_bench.svh`` is included by the test module. It holds the clock, the block
reset ``rst_n``, a separate reset ``axi_rst_n`` for the DRAM model, the cycle watchdog (``+cycles=``) and the
plusargs that set login parameters on both sides. ``cw_top_env`` builds and connects the models, opens
connections, and at the end checks the scoreboard, prints the figures, writes both MAC directions into one pcap
file and runs ``dv/tools/check_pcap.py`` on it with the impairment log. The run fails if that script fails.

Each test prints its progress and ends with ``TEST PASSED`` only after every check has passed. The first failed
check calls ``$fatal`` with the check's name and the values it saw.

Models
------

.. list-table::
   :header-rows: 1

   * - File
     - Model
   * - ``cw_top_apb.svh``
     - APB master with a lock shared by firmware and backend, a ``pready`` timeout and an error on ``pslverr``.
       Command writes that a full queue refuses are repeated. The class ``cw_top_regs`` encodes the register
       fields of the interface document and ``include/cw_toe_regs.h``.
   * - ``cw_top_layout.svh``
     - DRAM regions, ring sizes, the doorbell address and the LUN, shared by all models.
   * - ``cw_top_fw.svh``
     - Firmware, following the procedures of the interface document. It waits for init done, checks the block
       ID, programs regions, rings, timers, the LUN table and the epoch, then sets the backend-drained bit. It
       takes every exception record from ``RegExqData``. An ``EXC_UNMATCHED`` record gives the next receive
       ring slot, whose frame it reads from DRAM and compares with the 48 bytes of the record before it moves
       ``RegFwRxHead``. It answers a SYN to port 3260 from a port the test announced with a SYN-ACK raw frame.
       On the third ACK it writes ``conn_cfg`` (digests off, session index, ``stat_sn`` the first StatSN it
       will use), inserts the connection and issues ``CONN_OPEN``. Each Login Request arrives as an
       ``EXC_LOGIN`` record. The model checks the header against the connection's login slot and reads the keys
       from the slot, checks the data address and length, and answers with a Login Response through firmware PDU submission
       with every fill bit off. Before the final response it reads ``conn_cfg`` back and compares it with what
       it wrote, writes ``sess_cfg`` and the negotiated ``conn_cfg`` fields (``stat_sn`` the final StatSN plus
       one), reads ``sess_cfg`` back, issues ``CONN_UPDATE``, reads ``sess_seq`` until the session runs under
       its TSIH, and puts that ExpCmdSN and MaxCmdSN into the final response. Earlier responses carry
       MaxCmdSN = ExpCmdSN - 1. Text, Logout and Task Management requests are
       answered and completed with ``RegFwCmp*``, other SCSI commands end with CHECK CONDITION. A peer FIN is
       answered with ``CONN_FIN``. A connection that goes down is closed and deleted from the lookup table.

       The test names the session of each initiator port. Firmware gives the connections of a session the
       slots 0 to 3 in ``conn_cfg.conn_slot`` in the order of their SYNs. A Login Request with a nonzero TSIH
       must name the TSIH and ISID of that session, and the connection takes over the session-wide values of
       the leading login. Each ``sess_cfg`` write carries the valid bits and indices of every connection
       logged in so far. A test can give a session its own target settings (digests, segment limit,
       ordering flags, quota and the MSS through the MTU), and the model tells a scoreboard of every request
       record it takes.
   * - ``cw_top_backend.svh``
     - Flash backend. It watches DRAM writes to the doorbell address, reads new ``backend_sqe_t`` entries,
       checks opcode, epoch, buffer address, namespace and length, and waits a random latency. A READ writes
       a pattern derived from namespace, LBA and offset (or data written earlier) into the task buffer. A WRITE
       copies the task buffer at submission into its own flash image. It then writes ``backend_cqe_t`` entries
       and writes its completion tail to the completion doorbell over APB. It keeps the cycles of every
       doorbell AW and completion doorbell write for the latency figures. After a reset it can deliver the
       completions of commands from before the reset, with the old epoch, into the new ring.
   * - ``cw_top_ref.svh``
     - Reference model and scoreboard (below).
   * - ``cw_top_check.svh``
     - Invariant checkers (below) and the frame taps.
   * - ``cw_top_env.svh``
     - The environment of one test. It opens sessions of one to four connections, several sessions at a time,
       draws the negotiation of each session and the IP version and VLAN of each connection, and runs random
       READ and WRITE traffic on every session, each command on a connection picked at random. A delay stage
       between the initiator and the network holds each connection's frames for its own number of cycles, so
       commands of one session sent on different connections reach the block out of CmdSN order.

Reference model and scoreboard
------------------------------

The model predicts every target PDU from the initiator's commands and the negotiated values that firmware wrote
(Data-In segment length, MaxBurstLength, FirstBurstLength, InitialR2T, ImmediateData, MaxOutstandingR2T, error
recovery level and quota). It checks each PDU the initiator receives:

.. list-table::
   :header-rows: 1

   * - PDU
     - Predicted and checked
   * - Data-In
     - DataSN from 0 without gaps, Buffer Offset, length (segment length, shorter only at the end), F bit at the
       end of every MaxBurstLength sequence and at the end, S bit and GOOD status only on the last PDU, no
       residual flags, reserved TTT without the A bit, no A bit at ERL 0, every data byte against the flash
       model as it was when the backend took the command, and no Data-In before the backend has the command.
   * - R2T
     - R2TSN without gaps, offset after immediate and unsolicited data, desired length of at most
       MaxBurstLength, non-reserved TTT, no data segment, and an R2T beyond MaxOutstandingR2T only after the
       burst MaxOutstandingR2T earlier has been placed in DRAM (task index from the TTT).
   * - SCSI Response
     - Only for WRITE (a good READ folds its status), flags, response and GOOD status, ExpDataSN equal to the
       R2Ts sent, no residual and no data, every byte solicited, and only after the backend completion.
   * - every PDU
     - StatSN exact per connection from the login StatSN on, advanced only by status-bearing PDUs, checked
       in wire order before the initiator model loses or holds a PDU. A status sent again after a SNACK
       keeps its StatSN and must match the opcode and ITT first sent with it. ExpCmdSN
       and MaxCmdSN never go back on one connection in wire order (another connection of the session may
       carry an older window, and after a SNACK the initiator takes a resent PDU, which carries the current
       window, ahead of the PDUs it held behind the gap), MaxCmdSN at least ExpCmdSN - 1, the window no wider than the quota and ExpCmdSN never past the
       initiator's next CmdSN. Every PDU for a task arrives on the connection that sent its command. Reject,
       and any opcode the model does not predict, fail the test. NOP-In is accepted with its StatSN checked.
   * - command off the fast path
     - A command that misses a fast path condition of the interface document (a CDB other than READ and
       WRITE (6), (10), (12) and (16), a transfer length of 0 or a WRITE whose EDTL differs from the CDB's
       length) gets no backend submission. It gets no R2T either, unless it has the W bit, in which case
       its EDTL is solicited as for a WRITE on the fast path. Its status is checked by the run whose
       firmware completed it.
   * - Reject of a Data-Out
     - A Data-Out sent on a connection other than its command's must be answered on that connection with a
       Reject of reason 0x04 (RFC 7143, section 5.1, connection allegiance), and none of its bytes may be
       placed.

On the backend side each submission entry is matched to the oldest open command of the session it names with
the same LBA, length and direction. The scoreboard checks the session number, CmdSN order per session, that a
WRITE's task buffer holds every byte the initiator sent when it is submitted, and at the end that no predicted
PDU or command is left over. Tasks are kept per session, because ITTs are unique only within a session. On the
firmware side every request record that is not a login and not immediate must arrive in CmdSN order per session.

Invariant checkers
------------------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checker
   * - Every Data-Out byte is placed exactly once, at its offset
     - ``cw_top_place_check`` counts each strobed byte written into a task buffer. A second write of a byte
       fails at once. At submission a WRITE must have every byte of its length placed and none past it, a READ
       none. Offsets are checked by the scoreboard's content compare at submission.
   * - Commands other than immediate ones reach the backend in CmdSN order per session
     - the scoreboard at every submission entry
   * - StatSN and DataSN run without gaps
     - the scoreboard for StatSN, DataSN and R2TSN (the initiator model checks them too)
   * - Nothing is sent beyond the peer's window
     - ``cw_top_window_check`` keeps the largest right edge the initiator has advertised (ACK plus scaled
       window) and fails on any target segment that ends past it, except a one-byte window probe
   * - The block's ACK number never moves back, and a pure ACK that repeats the ACK number and window of
       the connection's previous segment (a duplicate ACK, RFC 5681 section 2) answers a segment that
       asks for one
     - ``cw_tb_ack_watch`` sees every frame offered to the MAC receive port and every frame the block sends.
       Each arriving segment that does not extend the in-order data allows one repeat: one out of order,
       old, ending at or below the highest byte seen before, or outside the window, a keepalive or window probe, one failing PAWS, one whose ACK is above
       what the block has sent or older than an earlier one, and a SYN or RST (RFC 5681 section 4.2,
       RFC 9293 section 3.10.7.4, RFC 5961). A keepalive of the block is not a repeat. On a clean link
       every frame offered must reach TCP, so a frame that the block drops shows up here as well: the
       segments behind it are out of order to the block and in order to the watch. A run can keep the
       watch's failures and report them next to its drop counters, and it still fails on each of them
   * - The block's TSecr is its TS.Recent (RFC 7323, sections 4.3 and 5.3)
     - ``cw_tb_ack_watch`` notes each first copy of new in-order data whose first byte was at or below an
       ACK that had left the block at least 200 cycles before the data was offered. Every segment with an
       ACK that covers such data must echo at least its TSval. A TSecr that lags by 2^30 or more passes,
       because a timestamp clock moved by half its range (``loss/paws_wrap``) has no order
   * - The initiator sends a non-immediate request only inside the window the block gave, and the
       firmware model opens no window of its own
     - ``cw_top_cmd_window_check``, attached to every session of a run that sets the environment's
       ``check_cmd_window`` (the runs ``quota_overbook``, ``quota_exact``, ``idle_sessions`` and the
       ``share_`` runs). It keeps the highest MaxCmdSN of any PDU from the block, Login Responses
       included, and fails on a non-immediate SCSI Command, Task Management, Text, Logout or NOP-Out
       request whose CmdSN lies past it or skips a number (RFC 7143, section 3.2.2.1). A Login Response before the final one must carry
       MaxCmdSN = ExpCmdSN - 1, and the final one may open at most min(quota, 64) slots. The run fails
       when the check saw no request or no Login Response
   * - No data past a digest error is delivered
     - ``cw_top_digest_check`` flips the data digest of chosen solicited Data-Out PDUs on the initiator's send
       buffer. The scoreboard then fails on a submission of that WRITE at ERL 0 and on one without a recovery
       R2T at ERL 1 and 2. At ERL 0 it expects CHECK CONDITION with fixed-format sense data, sense key
       ABORTED COMMAND and ASC/ASCQ 0x47/0x05, and fails on an R2T of the task that follows the Reject of
       its Data-Out.

The backend model also checks that every line of a submission entry had its B response before the doorbell
AW was issued.

Tests
-----

The test ``top`` runs one scenario per line of its ``runs`` file, chosen with ``+scenario=``. Each scenario is
a task in its own file in ``dv/top/tests/top``. The plusargs of ``cw_top_bench.svh`` set the negotiation on
both sides (``+digests``, ``+initial_r2t``, ``+immediate``, ``+fbl``, ``+mbl``, ``+mor``, ``+erl``, ``+mrdsl``,
``+mtu``).

.. list-table::
   :header-rows: 1

   * - Runs
     - Stimulus
     - Checks beyond the models
   * - ``rw_v4_plain``, ``rw_v4_digests``, ``rw_v6_vlan_plain``, ``rw_v6_vlan_digests``
     - login, then a 64 KiB READ, a 64 KiB WRITE and a READ of the written range, over IPv4 and over IPv6 with a
       VLAN tag, with both digests off and on
     - READ data against the flash model, flash contents after the WRITE, pcap
   * - ``rw_r2t_solicited``, ``rw_r2t_unsolicited``, ``rw_r2t_immediate``, ``rw_r2t_no_immediate``
     - the same with InitialR2T Yes and No, ImmediateData Yes and No, FirstBurstLength 8, 16 and 24 KiB,
       MaxBurstLength 8, 16, 32 and 64 KiB, MaxOutstandingR2T 1, 2 and 4, and 9000-byte frames
     - as above
   * - ``rw_datain_64k``
     - as ``rw_v4_digests`` with MaxRecvDataSegmentLength and MaxBurstLength 64 KiB, so each READ is
       answered by one Data-In with a 65,536-byte data segment
     - as above, with DataSegmentLength above 16 bits
   * - ``random_seed1``, ``random_seed2``
     - random READs and WRITEs of 1 to 128 blocks at depth 4 with InitialR2T No, with AXI ready and response
       stalls, read jitter, reordered responses, MAC transmit backpressure and backend latency from 50 to 2000
       cycles. ``random_seed2`` runs over IPv6 with a VLAN tag and without digests
     - status of every command, pcap
   * - ``random_digest_errors``
     - as above at ERL 2 with data digest errors on solicited Data-Out
     - digest invariant, Reject with reason data digest accepted only for those PDUs. The commands can
       finish only through the recovery R2T and the release of retained entries by ExpStatSN, but the
       status of a WRITE is not checked when digest errors are on
   * - ``random_digest_errors_erl0``, ``random_digest_errors_erl0_reuse``
     - as above at ERL 0. The second run sends 120 commands, and so more Rejects on one connection
     - as above, and no RST from the block
   * - ``reset_quiesce``
     - traffic, stop bit, idle bit, block reset without the AXI port
     - first cycle after reset (below), new login, READ and WRITE
   * - ``reset_mid_traffic``
     - block and AXI port reset with backend commands outstanding. The old completions are delivered with the
       old epoch after the new epoch is set
     - first cycle after reset, stale completions dropped (any PDU for them fails the scoreboard), new login,
       READ and WRITE
   * - ``quiesce_digest_writeback``
     - READs and WRITEs at depth 8 with both digests on, four rounds on a new connection each. Each round
       writes the stop bit once tcptx has held a data digest write-back behind an open transmit ring slot
       write of the connection for 1 to 9 cycles, then resets the block without the AXI port
     - ``RegStatus`` idle within 20,000 cycles of the stop with nothing outstanding at the DRAM model, no AR,
       AW or W valid and idle still set for 2,000 cycles after, at least one stop taken while the write-back
       waits, then a new login, WRITE and READ
   * - ``cq_reset_first_doorbell``, ``cq_reset_first_doorbell_plain``
     - traffic, then a block and AXI port reset while one READ is at the backend. After the set-up
       (``RegBeCqShift`` 6, a new epoch, drained and enable bits) and before any command, the backend
       completes that READ with the old epoch at index 0 and writes 1 to ``RegBeCqDoorbell``
     - ``RegBeCqHead`` reads 0 after the set-up and 1 within 2,000 cycles of the doorbell, no PDU for the
       stale completion, then a new login, READ and WRITE, and ``RegBeCqHead`` equal to the backend's tail
   * - ``corpus``
     - every case of ``dv/tests/cases/corpus/corpus.txt`` sent alone through the MAC, next to an idle IPv4
       connection and an idle IPv6 connection on VLAN 100; ``rst_exact`` last
     - per case (below), then a WRITE and a READ on both connections, then ``EVT_PEER_RST`` on the IPv4
       connection for ``rst_exact`` while the IPv6 connection still serves a READ
   * - ``corpus_lanes``
     - every case of ``dv/tests/cases/corpus/lanes.txt`` sent the same way (426 cases)
     - per case, then a WRITE and a READ on both connections
   * - ``perf``
     - four connections in four sessions with 9000-byte frames. 64 single 4 KiB READs taken in turn on the
       connections, each Command PDU ending its segment, then 64 pairs of READs sent at once, so the first
       Command PDU of each pair sits in mid-segment, then 16 x 64 KiB READs and WRITEs at depth 4 on one
       connection
     - prints both latencies per READ, the mid-segment latency per pair (measured from the MAC beat that
       carries the first PDU's last byte) and the throughput. Fails when a command that ends its segment or
       the first command of a pair exceeds 80 cycles, when a completion exceeds 120, or when a pair did not
       share its frame. Every figure is printed before the run fails. With
       ``+probe`` it also prints, per sample, when the command reached each handshake on its way to the
       doorbell

The test ``top_reduced`` (``dv/top/tests/top_reduced``) builds the scenarios of ``top`` with
``CW_SIZE_REDUCED`` defined in its file list, so its runs see 8 connections, 4 sessions and 32 task entries at
either ``SIZE``. Its run is ``quiesce_digest_writeback`` with a seed of its own.

In the first cycle after each reset ends, the reset scenario starts a register read and offers a MAC frame. The
frame's first beat is driven from the clock edge that ends reset, so ``s_axis_rx_tvalid`` is high in the first
cycle with ``rst_n`` high. The scenario fails if the frame is not offered then, if ``s_axis_rx_tready`` or
``pready`` is high, or an AXI request or a MAC transmit frame is valid, in that
cycle, and if the read does not return the block ID once the init sweep has finished.

For each corpus case the scenario reads all twelve drop counters before and after, and records the frames the
block sends. The counter that the case names must move by exactly one and every other counter must stay. A
``firmware`` case must reach the firmware ring, and no other case may. An ``ack`` or ``challenge_ack`` case must
be answered with a pure ACK that carries the connection's current SEQ and ACK, and every other case must get no
answer at all. No case may raise a connection event. Every mismatch is listed before the run fails. The corpus
frames are malformed on purpose, so this run skips the capture check. Three accepted cases fill the whole 40-byte
option space with a timestamp and NOPs (the timestamp in the first byte, in the third byte, and in the last
ten bytes), so the option walk ends exactly at the end of the options.

The lane cases move the parser's boundaries through every byte lane of a beat. You regenerate them with
``make_corpus.py --set lanes``, which builds the frames byte by byte and computes every checksum itself. They
are:

* Frames for an unused port, tagged and untagged, with nonzero bytes after the IP end, which must reach
  firmware because Ethernet padding is not summed. IPv4 frames carry 0 to 15 payload bytes and 1, 3, 8 or
  13 such bytes, and those with up to 7 payload bytes also 24 or 45. IPv6 frames, with and without a hop-by-hop header, carry 0 to 7 payload bytes and 3 or 13
  such bytes. Pure ACKs on both connections with such bytes must be accepted, and a frame with a bad
  checksum must stay dropped.
* IPv6 frames, tagged and untagged, with nine chains of hop-by-hop, destination options and routing headers
  of 8 to 48 bytes (up to six headers). Each chain ends in TCP, a fragment header, a routing header with
  Segments Left 1, ICMPv6, No Next Header or UDP, or has a payload length that ends inside the last
  extension header or inside the TCP header. The expected result is the one the drop rules and the IPv6
  extension header rules give, and tagged chains that end in TCP are also sent on the IPv6 connection,
  which must accept them.
* TCP headers with 4 to 40 bytes of options whose walk ends exactly at the data offset, followed by payload
  that would parse as a bad option or a timestamp. They must reach firmware.

The latency figures follow the specification's definitions. The first runs from the MAC receive beat that ends
the frame of the Command PDU to the AW handshake of the doorbell write. The second runs from the cycle in which
the APB write of the completion doorbell completes to the MAC transmit beat that carries byte 0 of the Data-In
BHS. The throughput figure is SCSI data bits over elapsed cycles at 2.56 ns. The throughput target over 8
connections and the command-rate target are measured by the test ``multi`` (section Multi-connection test).

The capture check is given ``--allow-message 'Unknown SCSI exchange'``. tshark 4.4 does not dissect the PDUs
that follow a reassembled PDU in the same TCP segment, so with commands queued behind a WRITE it misses the
READ commands and then reports their Data-In as an unknown exchange. The scoreboard matches every Data-In to
its command itself.

A run that gives a connection up at the initiator (``erl/header_digest_in_erl1`` and ``_erl2``) or has
firmware drop it (``erl/drop_*``) first waits until the block has reset that connection and then passes
``--allow-reset`` with the connection's initiator port. The check then accepts tshark's "Connection reset" warning on frames from the block to that port and
prints each of them. Firmware drops the old connection when the initiator reinstates it, and the block aborts
it with an RST because the initiator no longer reads it. A run whose initiators abort their connections
(``multi/event_queue_*``, ``multi/event_backlog_*`` and ``multi/exception_queue_full_*``) passes ``--allow-peer-reset`` with each of their ports, which accepts the warning on
the initiator's own RST. Every other reset fails the check.

The capture check also prints how long the block took to acknowledge the initiator's data: for every
initiator segment, the time from its capture at the receive port to the first block frame whose ACK covers it,
as a median, a 99th percentile and the longest with its frames. A segment above a hole waits for the hole. The
figure is reported and not judged, because RFC 1122 (section 4.2.3.2) and RFC 5681 (section 4.2) allow 500 ms,
far beyond any run, and the specification sets no bound of its own beyond ``RegDelack``, which
``multi/delayed_ack`` checks on an idle block.

tshark 4.4 cannot be told that a connection uses data digests, because its preference
``iscsi.enable_data_digests`` is obsolete (tshark refuses it as such). It frames each PDU without the data
digest and, when a PDU with data is followed by another in the same reassembly, may decode the digest as the
start of a header and report a malformed packet. With ``--walk-iscsi`` the check rebuilds both byte streams of
every connection from the capture, takes the digests that the Login Responses agreed, and walks every PDU:
opcode, AHS and data lengths, padding, and the CRC32C of every header and data digest (RFC 7143, section
13.12). Any stream gap, unknown opcode, wrong digest or trailing byte fails the run. A malformed iSCSI decode
by tshark is then accepted only in a frame whose bytes all lie in PDUs that the walk checked, and is printed.
The TCP analysis of tshark applies unchanged. The multi runs ``many``, ``statistics``, ``idle_sessions``,
``cmdsn_wrap``, the rate runs and ``rx_line_rate`` use it.

Design review and protocol model scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs each aim at one row of the design review or one test from the counterexamples of the protocol
models, as far as the block is built. Rows 1, 6 and 15 have their runs in the error recovery test
(``erl/credit_deadlock``, ``erl/drop_read_smaller_segment`` and ``erl/drop_reuse``), and model tests 1, 2, 6
and 7 have no run here. Row 12 has a run in the loss test.
Model test 5 (a connection drop while the immediate data write waits for its B response) and the cycle-exact
collisions of model tests 8 to 12 have no run yet either.

.. list-table::
   :header-rows: 1

   * - Runs
     - Row or model test
     - Stimulus
     - Checks beyond the models
   * - ``ordering``, ``ordering_plain``
     - row 2
     - four rounds of READ, non-immediate Text Request, READ, non-immediate NOP-Out ping and READ on one
       connection, with digests on and off
     - every READ against the flash, the Text Response keys, the NOP-In echo, five CmdSN per round and
       ExpCmdSN reaching the next CmdSN
   * - ``tail_loss_plain``, ``tail_loss_digests``
     - row 3
     - READs of 512 bytes to 64 KiB. The network drops the segment that ends each READ's Data-In stream once,
       after the initiator has acknowledged everything before it
     - the same segment is sent again (on the RTO), the READ completes with the flash data
   * - ``late_ack``
     - row 4
     - 32 READs of 16 KiB. A NOP-Out with the reserved ITT, which needs no answer, is sent 0 to 2480 cycles
       after the READ's first frame leaves, and is the initiator's last traffic
     - 12000 cycles later every initiator byte is acknowledged, the initiator had no timeout, at least one
       NOP-Out arrived while Data-In was leaving, and tshark finds no unexplained retransmission
   * - ``axi_error_sq``, ``axi_error_cq_retry``, ``axi_error_cq_twice``, ``axi_error_txring``,
       ``axi_error_dataout``
     - row 8
     - SLVERR on a submission entry write, on one and on two completion ring reads, on a transmit ring read
       (forced by dropping a READ's last segment so the block must retransmit) and on a Data-Out write, with
       two connections open
     - interrupt line and ``RegIrqStatus`` bits, ``RegAxiErrorInfo`` region, direction and connection,
       ``RegBeStatus`` stopped bits, no backend command after a failed entry write, a READ completing after
       a single completion ring error, ``EVT_AXI_ERROR`` for the connection and a READ on the other connection.
       The runs do not check the ``EVT_DROPPED`` that follows when the block stops the connection
   * - ``acks_probes``, ``acks_dup_ack``
     - row 19, model test 3
     - on an idle connection, a replayed data segment and keepalive probes at ``snd_nxt - 1`` with no data
       and with one byte. ``acks_dup_ack`` then drops the initiator's ACKs of a READ's tail and sends a
       duplicate data segment that carries that ACK instead
     - an ACK with the connection's numbers within 4000 cycles for each, the block's retransmission after the
       duplicate, a READ afterwards
   * - ``digest_retry_immediate``
     - rows 14 and 20
     - ERL 0, a 4 KiB WRITE sent whole as immediate data with a bad data digest, then the same Command PDU
       again with the same CmdSN
     - Reject of reason 0x02 whose data segment is the WRITE's header, no answer and no backend command for
       the discarded PDU, the retry completes with GOOD and the data in flash, a WRITE and a READ after it
   * - ``dataout_digest_erl0``, ``dataout_digest_erl0_seed63``
     - model test 4
     - ERL 0, a 16 KiB WRITE whose first solicited Data-Out has a bad data digest, and a READ with the next
       CmdSN
     - the Reject (reason 0x02, the Data-Out's header) comes before the WRITE's SCSI Response, CHECK
       CONDITION for the WRITE, no backend WRITE, the READ completes with the flash data

   * - ``axi_error_drain``
     - the error table of the specification (AXI error on a reassembly drain read)
     - InitialR2T No, a 64 KiB WRITE sent as unsolicited Data-Out. The network drops the segment that
       carries the first data byte of the third Data-Out, so the rest of the burst waits in the reassembly
       area, and every read of that connection's reassembly area is answered with SLVERR
     - a drain read gets the error, no byte of a Data-Out at or above the end of the hole is placed in a
       task buffer, the WRITE never reaches the backend and is never answered, ``EVT_AXI_ERROR`` and
       ``EVT_DROPPED`` for the connection, ``RegAxiErrorInfo`` names a reassembly read of that connection,
       and the other connection serves a READ and a WRITE. ``axi_error_drain_selftest`` runs the same
       stimulus without the error, and the watch on the task buffers must see bytes from above the hole
       placed (48,376 bytes in its run), which shows that the check can fail
   * - ``backend_enable``
     - ``RegCtrl`` bit 1
     - 48 READs and 8 KiB WRITEs at depth 8 on one connection. Firmware clears bit 1 after the twelfth
       command and sets it again 60,000 cycles later
     - no submission entry write starts from the second cycle after the clearing write until the bit is
       set again, at least three commands are sent meanwhile, submissions follow the setting write, and
       every command ends GOOD with the backend in CmdSN order (the scoreboard). Doorbells during the hold
       can only announce entries written before it and are reported
   * - ``retransmission_limit``, ``keepalive_limit``
     - error table, retransmission and keepalive limit
     - ``RegRetxLimit`` 2, ``RegRtoMax`` 2 ms, or keepalive on the connection with ``RegKeepaliveIdle`` and
       ``RegKeepaliveIntvl`` 1 ms and ``RegKeepaliveProbes`` 2. After a READ, every frame of the initiator is
       lost, in the first run once a 4 KiB READ has reached the backend, so its Data-In is never
       acknowledged
     - ``EVT_RETX_LIMIT`` or ``EVT_KEEPALIVE`` and no other down event, a RST at the initiator, the READ
       delivered with the flash data, and the first unacknowledged segment sent exactly three times (the
       first run) or exactly two keepalive probes at ``snd_nxt - 1`` (the second run)
   * - ``perf_mid_segment``
     - row 10
     - one 4 KiB READ at a time, queued with an immediate ping of 1000 bytes so that the ping follows the
       Command PDU in its segment, eight samples, 9000-byte frames
     - the Command PDU starts its frame and at least 1000 bytes follow it. The run prints the cycles from the
       receive beat with the Command PDU's last byte to the AW of the backend doorbell, and fails when a
       sample takes more than 80 cycles or when there is no sample
   * - ``perf_command_pair``, ``perf_command_pair_plain``, ``perf_command_pair_v6_vlan``
     - row 10
     - four connections in four sessions, with both digests, without digests, and over IPv6 on VLAN 100
       with both digests. DRAM answers in 16 cycles, the MAC transmit side is always ready and the backend
       takes 300 cycles. 32 samples of two 4 KiB READs queued at once on one connection, so both Command
       PDUs share one segment, with no other traffic
     - both Command PDUs lie whole in one frame, in the order they were queued, with no other Command PDU.
       Each figure runs from the receive beat with the Command PDU's last byte to the AW of the doorbell
       write whose tail first covers the command's backend entry. The run prints both figures per sample,
       then the minimum, maximum and mean of the first and of the second command, and fails when any
       figure exceeds 80 cycles or a figure has no sample

The AXI error runs end after their checks without the capture check and without waiting for the stopped
commands. The ``acks`` runs send their duplicates and probes straight to the MAC receive driver and log them
as duplicates for the capture check, which is told to allow keepalive items. RST handling (row 13) is covered
by the corpus cases ``rst_outside_window`` and ``rst_inside_window``.


Register block runs
~~~~~~~~~~~~~~~~~~~

The test ``fw_regs`` reuses the environment and adds monitors of its own at the ports: the ``irq`` line in
every cycle, every APB access with its access cycle, the frames and data segments at the MAC ports and the
gate enables ``unit_enable`` of ``cw_toe``. Each run stops the firmware model once the connection is up, so
the testbench alone touches the registers. The checks of each run are listed in the fw chapter of the
specification (Verification).

The moderation run replays the ``irq`` trace through a model of the rule of the interface document. The
cycle of a raw frame's event is exact (the cycle after its last beat), while the other events are known only
between two register polls, so the model runs twice, with every such event at its first and at its last
possible cycle, and the trace is checked wherever the two agree. A fault that raises ``irq`` one event late
fails the run. ``statistics_header_digest`` ends after its checks without the capture check, because it
sends a header digest error on purpose.

Quiesce test
~~~~~~~~~~~~

The test ``quiesce`` (``dv/top/tests/quiesce``) repeats the quiesce and reset of the interface document in
rounds, and ``quiesce_reduced`` builds the same rounds with ``CW_SIZE_REDUCED``. Each round opens one session
of two connections. The leader negotiates DataDigest CRC32C and the second connection none, and HeaderDigest
is drawn for each. The round then sends READs and WRITEs over both connections at queue depth 8, each on a
range of its own, and writes ``RegCtrl`` with the stop bit set at a point drawn from the seed. Firmware then
polls ``RegStatus`` every 8 cycles until the idle bit is 1.

The stop point is a command drawn from all of the round's commands and a fraction of the mean gap between
command issues after it. A run line can aim the stop at a DRAM access: after the drawn point the round waits
for the next handshake of that kind and then a drawn number of cycles up to ``+spread``.

.. list-table::
   :header-rows: 1

   * - ``+aim``
     - Next access
   * - ``tx_ring``
     - AW into the transmit rings (PDU headers and data digest write-backs)
   * - ``buffer_write``
     - AW into the task buffers (Data-Out placement)
   * - ``buffer_read``
     - AR from the task buffers (Data-In payload)
   * - ``reassembly``
     - AW or AR in the reassembly area
   * - ``completion``
     - backend completion written into the completion ring, before its doorbell
   * - ``none``
     - no aim

With ``+login=1`` the second connection logs in while the leader's traffic runs, and the stop comes up to
``+login_span`` cycles after its TCP handshake. The run fails if no stop found the login unfinished.

A monitor on the ``m_axi`` pins counts every AR until its last R beat, every AW until its B, and the W beats
that the AWs announce. The round fails when the idle bit is still 0 ``+idle_bound`` cycles after the stop
(50,000 by default), when the idle bit is 1 while a burst is open or W beats are owed, or when an AR, AW or W
valid is high in the ``+quiet`` cycles after idle (5,000 by default) while the stop bit stays set. The round
records the finding and goes on, so one run gives the rate of failing stops. After a hang the block is reset
with its AXI port.

Before the reset the round waits until the backend model has completed every command, ends its initiator
tasks and takes the firmware loop's turn and the APB bus, so that no firmware pass or register access spans
the reset. The block alone is then reset, every connection is forgotten as in ``reset_mid_traffic``, the
epoch advances and firmware sets the block up again. A last round without a stop runs all its commands to
their end, and the run ends with the usual final checks and the capture check.

.. list-table::
   :header-rows: 1

   * - Runs
     - Stimulus
   * - ``slot_digest_seed1`` to ``slot_digest_seed4``
     - 12 or 16 rounds of 40 commands, half of them WRITEs, up to 32 blocks each, the stop aimed at a
       transmit ring write
   * - ``dataout``
     - WRITEs only of up to 64 blocks with InitialR2T No and ImmediateData Yes, the stop aimed at Data-Out
       placement
   * - ``datain_digest``
     - READs only of up to 128 blocks, the stop aimed at a Data-In payload read
   * - ``login``
     - the stop during the second connection's login
   * - ``loss``
     - 2% of the initiator's frames dropped and 8% reordered, the stop aimed at a reassembly access
   * - ``completions``
     - backend latency from 2,000 to 6,000 cycles, the stop up to 40 cycles after a completion, and a quiet
       window of 8,000 cycles so that later completions arrive while the block is idle

``quiesce_reduced`` has ``slot_digest_seed1`` and ``slot_digest_seed2`` and the five other runs, each with
seeds of its own.

Loss recovery test
~~~~~~~~~~~~~~~~~~

The test ``dv/top/tests/loss`` builds the same environment and adds checks of the TCP sender and receiver
rules. Three taps sit in the loop: one between the MAC transmit monitor and the network (what the block sends),
one between the network and the initiator (what reaches the initiator), and one between the network and the
MAC receive driver (what reaches the block). They feed two checks per connection.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails the run on
   * - ``loss_sender_check``
     - a segment that mixes retransmitted and new bytes; a retransmission with fewer than three duplicate ACKs
       at the block, no partial ACK and less than ``RegRtoMin`` since the RTO was last restarted; no
       retransmission at ``snd_una`` within 8000 cycles of the third duplicate ACK or of a partial ACK in
       recovery; in NewReno recovery (no SACK) a retransmission that does not start at a cumulative ACK, or a
       second one for the same ACK; in SACK recovery a retransmission that skips a range that is lost by
       RFC 6675 (more than two segments SACKed above it), or resends bytes SACKed more than 8000 cycles
       earlier; in runs marked strict, a recovery retransmission of bytes the initiator already had; after an
       RTO, a first retransmission that does not start at ``snd_una``; a retransmission whose bytes differ
       from those first sent at the same sequence numbers; any segment that puts more bytes in
       flight than the expected congestion window, or ends past the right edge of the initiator's window;
       in SACK recovery, new data while a lost range waits, a retransmission of bytes that are not lost below
       HighRxt, and a second rescue retransmission (below)
   * - ``loss_receiver_check``
     - a cumulative ACK above the bytes that reached the block, more SACK blocks than the option space holds
       (three with timestamps, four without), a SACK block at or below the ACK or over bytes that never reached
       the block, overlapping blocks, and a first block that breaks RFC 2018, section 4 (below)
   * - scenario checks
     - the way the block had to recover (fast retransmit or RTO), drop counters, PAWS drops on either side,
       and whether the stimulus happened at all

Duplicate ACKs are counted as the transmit unit document defines them (ACK equal to ``snd_una``, no payload,
the same window, data outstanding). Recovery is entered on the third one, or earlier with SACK when RFC 6675
declares ``snd_una`` lost, and only when the ACK is above ``recover`` (RFC 6582). The block sets ``recover``
when it takes the third duplicate ACK, so the check knows it only as a range: from ``snd_max`` when that ACK
reached the block to ``snd_max`` 8000 cycles later. The block sets ``recover`` before it sends the first
retransmission of the recovery, so the top of the range stops rising once that retransmission plus the lag
below has passed, and only frames the block had already staged can raise it. An ACK inside the range may be
partial for the block, so a
retransmission at it is allowed but not owed, and recovery ends on an ACK at or above the top of the range.
After an RTO any byte from ``snd_una`` to the old ``snd_max`` may be sent again, because the block walks its
slots from ``snd_una``. This lasts until 8000 cycles after the ACK of the old ``snd_max``, because segments the
block committed before it took that ACK may still leave. The 8000 cycles allow for a slot read, the payload fetch and three jumbo
frames ahead in the staging buffer, and they are far below ``RegRtoMin`` (300 us, 117,000 cycles, in the
firmware model). Where the block's view of the ACKs may lag, only information older than 8000 cycles is held
against it. A congestion window below one MSS cannot be seen directly at the ports. It would show as a
missing retransmission after a partial ACK or after the RTO, which the check fails on. The window the
initiator advertised is checked for every segment by ``cw_top_window_check``.

The sender check keeps its own congestion window, driven by the ACKs as they reach the block. It starts at the
initial window of RFC 5681, section 3.1 (three segments for an SMSS of 1448 bytes, two for jumbo frames), plus
the bytes the login had acknowledged before the check was attached, because slow start can have grown it by
no more than that. SMSS is the initiator's MSS less 12 bytes when timestamps are on. Slow start adds the bytes
each ACK covers, at most 2 SMSS (RFC 3465, L = 2), and congestion avoidance adds one SMSS each time the bytes
acknowledged reach cwnd (RFC 3465, section 2.1). On entry to recovery, ``ssthresh`` is max(FlightSize / 2,
2 SMSS) with FlightSize taken at the top of the ``recover`` range. NewReno sets cwnd to ``ssthresh`` plus one
SMSS per duplicate ACK so far, adds one SMSS for each further one, deflates by the bytes a partial ACK covers and
adds one SMSS back when they are a full segment (RFC 6582, section 3.2). SACK recovery sets cwnd to
``ssthresh`` (RFC 6675, section 5). Recovery ends with cwnd at ``ssthresh``. An RTO sets ``ssthresh`` from the
flight and cwnd to one SMSS, and a second timeout of the same segment leaves ``ssthresh`` alone (RFC 5681,
section 3.1).

Every data segment the block sends is held to that window. Outside recovery a new segment may not end past
``snd_una`` plus cwnd, with two SMSS more while duplicate ACKs arrive (limited transmit, RFC 3042). In NewReno
recovery new data is held to ``snd_una`` plus the inflated cwnd, and the retransmission at ``snd_una`` is free
of it. In SACK recovery every segment but the first retransmission must start while pipe (RFC 6675 SetPipe,
from the scoreboard, the lost limit of IsLost and HighRxt) is at most cwnd less one SMSS. After an RTO the
unSACKed bytes from ``snd_una`` to the end of the go-back walk are held to cwnd. The order of retransmissions
follows NextSeg: a lost range first, lowest first, new data only when no lost range waits above HighRxt
(judged on SACK information that is 8000 cycles old), a retransmission of bytes that are not lost only at or
above HighRxt (rule 3) or as the one rescue of the recovery, which must hold the highest unSACKed byte
(rule 4). Nothing may end past the largest right edge that the initiator advertised, save a one-byte probe.

The check is exact where the standards are, and allows slack in these places:

- The block acts on an ACK only after it has passed the receive path, and segments it decided earlier are
  still staged for the MAC, so a segment is held to the largest cwnd of the last 500 + (SMSS + 78) / 2 cycles
  (1263 cycles at 1500 bytes, 5013 at 9000): the ACK path, and four full frames at line rate. During the same
  time after entry to recovery, the rules before it also pass.
- ``snd_una`` and the SACK blocks are taken as they reached the block, which is never less than the block
  knew. So the flight and pipe seen are never above the block's own, and a lost range judged from newer SACK
  blocks is held against the block only for the rule order.
- Slow start runs up to and including cwnd = ``ssthresh``, which RFC 5681 leaves to the sender, and L = 2 is
  also allowed in the slow start after an RTO, where RFC 3465 asks for L = 1.
- FlightSize at entry to recovery is taken at its largest, and an ACK inside the ``recover`` range may have
  ended the block's NewReno recovery, so cwnd is then at least ``ssthresh``. After SACK recovery the pipe
  rule still passes a segment for the lag above.
- The restart window after an idle period (RFC 5681, section 4.1) is not modelled, so an idle connection
  keeps the larger window. An RTO is recognised only from its retransmission on the wire.

The report line of each sender gives the number of flight, pipe and window checks, the least room that any
segment left under cwnd, and how far back in the lag the check had to look.

The first SACK block must hold the segment that caused the ACK, which is the newest segment the block has
processed. Frames reach the receiver check when they enter the MAC receive driver's queue, and the block may
hold many of them in its frame store before tcprx takes them, so the check does not guess the lag. It takes
the newest arrival above the hole that brought new bytes and lies in one of the ACK's blocks: the block has
certainly processed it, and no later arrival with new bytes yet, because such an arrival would be reported.
The first block must hold that arrival or a later one (a duplicate, or a segment the block could not keep).

The scenario ``selftest`` runs the sender check on made-up traces without the block: a correct NewReno
recovery, a correct SACK recovery, a SACK recovery with one rescue retransmission and an RTO must pass. A
retransmission after two duplicate ACKs, a missing fast retransmit, a second retransmission for one ACK, a SACK
recovery that skips the lowest hole, new data past the congestion window in NewReno and in SACK recovery, new
data while a lost range waits, a second rescue, a fifth segment in a 4000-byte initial window, slow start
that grows by more than 2 SMSS for one ACK, a segment past the peer's window, a second segment right after
an RTO and a retransmission with other bytes must each fail with the expected message. The receiver check is given one good set of SACK blocks and two
wrong ones (a block over bytes never received, a first block without the newest arrival). It also passes 20 frames through a network path with
``corrupt_pdu_ppm`` at one million and checks that each still has a good checksum and exactly one changed
payload byte, because no run of the block uses that impairment yet.

The testbench moves the block's time base with ``set_time_base`` in ``tb_loss.sv``. It writes the microsecond
counter of the timer's time base (``bench.dut.u_timer.u_base.now_q``) in steps of at most 2^30 us, 256 cycles
apart, while no timer is armed, and the counter runs on from each new value. This is the only place where a
test reaches inside the block.

.. list-table::
   :header-rows: 1

   * - Runs
     - Stimulus
     - Checks beyond the models
   * - ``checker_selftest``
     - made-up traces, no block
     - each trace judged as described above
   * - ``i2t_sack_ts``, ``i2t_plain``, ``i2t_sack_only``
     - 16 READs and WRITEs of up to 64 KiB at depth 4, digests on, 1% to 3% loss, 1% to 2% reordering and 1%
       duplication towards the block, with SACK and timestamps, with neither, and with SACK alone (80% WRITEs)
     - every Data-Out byte placed once at its offset, data against the flash, no frame-store drop, no PAWS
       drop at the initiator, pcap
   * - ``i2t_corrupt``
     - the same with 3% of the frames towards the block corrupted inside the checksummed bytes
     - each corrupted frame counted once by a checksum or header drop counter
   * - ``split_middle``, ``split_first``, ``split_last``
     - two READ and two WRITE commands whose header is cut at bytes 16 and 32 into three segments, and the
       second, first or third piece lost once, so it is sent again into a hole (row of the requirements'
       corner cases)
     - each command completes with the right data, each lost piece is retransmitted
   * - ``drain_8conn``
     - eight connections, two rounds of 64 KiB WRITEs at once, 9000-byte frames, digests on, the fourth
       data segment of connection 3 lost (design review row 12)
     - no frame-store drop, no segment dropped above the hole, recovery time printed
   * - ``holes``
     - three connections, ImmediateData Yes, InitialR2T No. An immediate ping with 1800 bytes of data in
       three segments, the middle one lost twice, and the initiator's FIN sent while the last segment waits
       above the hole. Then the same ping on another connection with the middle segment always lost, and
       firmware drops that connection while the block holds the last segment. Then a 16 KiB WRITE whose
       first 7200 bytes leave in 600-byte segments with segments 1, 3, 5, 7 and 9 lost once
     - the ping answered and the block's FIN after the repair with ``EVT_PEER_FIN`` and no down event, then
       exactly one down event (``EVT_DROPPED``) and a RST for the dropped connection, whose ping is never
       answered, then ``DROP_OOO_LIMIT`` counted, the WRITE in flash and a READ on the same connection.
       Every frame of the block must have good IP and TCP checksums
   * - ``sack_mtu``, ``sack_mtu_jumbo``
     - a 512 KiB READ while a WRITE loses one data segment and its first two retransmissions, at 1500 bytes
       with timestamps and at 9000 bytes without (design review row 18)
     - the network's MTU check on every frame at the connection's MTU, the initiator's MSS check on every
       segment, full-sized Data-In leaves while the hole is open, SACK blocks valid and at least one sent while
       the block holds data above the hole
   * - ``t2i_single``, ``t2i_multi_newreno``, ``t2i_multi_sack``, ``t2i_lost_retransmission``
     - after one 64 KiB READ without loss, four READs each losing Data-In segment 12, or segments 10, 14 and
       18 without and with SACK, or segment 12 and its first retransmission
     - sender check in strict mode, a fast retransmit and no RTO for each READ (an RTO for each READ in
       ``t2i_lost_retransmission``)
   * - ``t2i_lost_acks``
     - 16 READs with 30% of the initiator's pure ACKs lost after the login
     - sender check in strict mode, so only an RTO may resend anything
   * - ``t2i_mix_long``
     - 40 READs and WRITEs with 1.5% loss, 1% reordering and 1% duplication from the block and 1% loss towards
       it
     - sender check
   * - ``dma_late_b``
     - 24 WRITEs without digests or timestamps, MTU 552 so segments carry 512 bytes, bursts of 512 bytes, 5%
       of the initiator's frames lost and 10% reordered, every B response 80 cycles after the last W beat of
       its burst, so tcprx's reassembly data reaches dma ahead of its requests
     - every WRITE in flash, and the dma checker's framing of write beats that arrive ahead of their request
   * - ``zero_window_r2t``
     - a 32 KiB initiator buffer that stops being read, a READ that closes the window, then a 64 KiB WRITE with
       InitialR2T, MaxBurstLength 8 KiB and MaxOutstandingR2T 4, then the window opens after 400,000 cycles
     - while the window is closed only probes at ``snd_una - 1`` leave (at least two) and the WRITE does not
       end, then both commands complete and every R2T is checked by the scoreboard
   * - ``paws_half_range``, ``paws_wrap``
     - ``RegTsTickShift`` 0, the time base moved to 400 us before 2^31 or before 2^32 ahead of the login, the
       initiator's TSval stepped forward after it to 300 ticks before the same point, in steps of 2^30 that a
       READ each carries to the block, then 16 KiB WRITE and READ pairs until the time base has passed it
       (design review row 5). Then one pure ACK each way is given a TSval from before the crossing, with the
       TCP checksum patched
     - the TSvals of both sides pass the crossing with no PAWS drop on either side, then the stale ACK is
       dropped once by the block (``DROP_PAWS``, RFC 7323, section 5.3) and once by the initiator
   * - ``lead_busy_port``
     - 32 READs of 4 KiB at depth 4 beside 256 KiB READs on a second connection (design review row 9)
     - no lead segment (payload of ``RegTxLeadBytes`` without PSH) starts after the transmit port has carried
       frames without a pause for 200 cycles, and at least one starts after a pause, so the rule is seen to
       apply

   * - ``flood_reorder``
     - one connection sends 6,000 immediate pings (one in ten with 1 to 1024 bytes, a WRITE after every
       400th) at line rate with digests, beside a connection running READs and WRITEs of up to 128 blocks,
       with 5% of frames reordered and 2% duplicated
     - every ping answered or refused with Reject 0x06 exactly once as the ping area model decides, every
       Reject carrying the refused header, WRITE data in flash, no drop but the duplicates' and reordered
       copies', and the advertised right edge never moved back by a whole window scale unit
   * - ``flood_loss``
     - as ``flood_reorder`` with 4,000 pings, two command connections and 1% loss in both directions
     - as above, with ``DROP_OUT_OF_WINDOW`` and ``DROP_PAWS`` at most the duplicates, retransmissions and
       probes
   * - ``flood_random_1``, ``flood_random_2``, ``flood_random_3``
     - eight connections on a clean link, 40 random steps each: pings with and without data, Text Requests,
       READs and WRITEs of 1 to 32 blocks at depth 4, and in 6% of steps a burst of 50 to 400 pings; the
       second seed without digests, the third without timestamps
     - every answer as the model decides, no drop counter moved, no initiator retransmission, a READ on
       every connection at the end, no 400,000 cycles without progress while requests are owed
   * - ``flood_wrap``
     - a flood of 6,000 pings whose sequence numbers start 40,000 bytes below 2\ :sup:`32`, so the stream
       crosses the wrap and the reassembly area several times
     - as ``flood_random_1``

Error recovery runs
~~~~~~~~~~~~~~~~~~~

The test ``erl_reduced`` (``dv/top/tests/erl_reduced``) builds the same scenarios with ``CW_SIZE_REDUCED``
defined in its file list, so its runs see 32 task entries and 4 sessions at either ``SIZE``. Its runs are
``quota_overbook``, ``quota_overbook_seed2``, ``quota_exact``, ``idle_sessions``, the four ``share_``
scenarios, ``small_records``, ``small_digest0_mor2``, ``small_residual_cdb6`` and the ten
``immediate_digest`` runs, with the reduced sizes
the table below gives.

The test ``erl`` (``dv/top/tests/erl``) reuses the environment and attaches recovery to each initiator
connection it opens (``cw_tb_iscsi_erl``). This part sits between the connection's PDU parser and the
session, and behaves as an initiator at ErrorRecoveryLevel 1 and 2 does:

* A Data-In with a data digest error is discarded, and its DataSN is asked for again at once with a Data
  SNACK. A Data-In whose DataSN skips ahead draws a Data SNACK for the missing run.
* An R2T whose R2TSN skips ahead draws an R2T SNACK for the missing run.
* A status-bearing PDU, an R2T or a NOP-In whose StatSN skips ahead draws a Status SNACK for the missing
  run, unless a Data SNACK already asks for that status.
* While any run is missing, every later PDU of the connection is held, so the session, the scoreboard and
  the DataACK SNACKs see DataSN, R2TSN and StatSN in order. The scoreboard checks StatSN before this part,
  in wire order, so a status that the initiator loses is still counted. A retransmission fills its run from the start.
  A PDU below the expected number that fills no run is dropped as a duplicate.
* A Reject of reason 0x02 that carries a SCSI Command of an open task makes the initiator send the same
  Command PDU again, with the same ITT and CmdSN and the current ExpStatSN. The retry is not shown to the
  observers, because they have already seen the command once.
* The session sends a DataACK SNACK for every Data-In with the A bit, as it does without this part.
* A header digest error in a PDU from the target leaves the next PDU boundary unknown, so the initiator
  gives the connection up (RFC 7143, section 7.8): it reads nothing more from it and forgets its open runs
  and held PDUs. A header digest error that the run did not cause fails the run.
* A failed connection is reinstated by a login on a new TCP connection with the same CID, whose first
  Login Request carries the old connection's ExpStatSN. At level 2 the initiator then sends an immediate
  TASK REASSIGN (function 8) on the new connection for each open task of the old one, with ExpDataSN set
  to the next DataSN it expects for a READ and 0 for a WRITE, and takes the task's later PDUs on the new
  connection. At level 1 the run issues the command again as a new task.

The firmware model drops a connection with ``RegErlCmd`` kind 1 and waits for its down event. A Login
Request with the TSIH and CID of a logged-in connection of the session reinstates that connection: the
model drops it first if it is still up, answers with a StatSN equal to the request's ExpStatSN, and at
level 2 releases the acknowledged waiting tasks with kind 7 after the final Login Response. It writes
``retain_seconds`` as DefaultTime2Wait plus DefaultTime2Retain at level 2. A TASK REASSIGN is answered
as the interface document asks: response 4 below level 2, response 1 when no ``task_cmd_t`` entry of the
session holds the ITT, response 3 when the task is not waiting and its connection is up, and otherwise
response 0, sent and counted by ``RegFwPduSent`` before ``RegErlArg`` (ExpDataSN) and ``RegErlCmd`` kind 2.
The reference model predicts that response from the request, and moves a reassigned task to the new
connection with that connection's Data-In segment length. A READ goes on at the DataSN and offset where
the initiator stopped, or ends with a SCSI Response alone when every byte had arrived. A WRITE takes
R2Ts that go on in R2TSN and ask only for bytes not yet placed.

The same part holds the stimulus of these runs, applied inside the initiator after TCP, so the TCP
checksum is always right and only a digest can catch the change:

.. list-table::
   :header-rows: 1

   * - Member
     - Effect
   * - ``spoil_received_opcode``, ``spoil_received_skip``, ``spoil_received``
     - flips one byte in the data segment of a received PDU of that opcode, after skipping some
   * - ``lose_opcode``, ``lose_skip``, ``lose_count``
     - discards received PDUs of that opcode, as an initiator does with a PDU it cannot use
   * - ``spoil_length_opcode``, ``spoil_length``
     - flips a bit of DataSegmentLength in a sent PDU after its header digest was computed, so the
       target finds a header digest error and cannot know where the PDU ends
   * - ``spoil_header_opcode``, ``spoil_header_skip``, ``spoil_header``
     - flips a bit of the ITT of a received PDU of that opcode, after skipping some, so only the header
       digest catches it
   * - ``hold_ping_answers`` (on the connection)
     - keeps the NOP-Out answers to target pings until ``release_ping_answers``, so no PDU carries a newer
       ExpStatSN meanwhile
   * - ``hold_exp_stat_sn``, ``held_exp_stat_sn`` (on the connection)
     - stamps ``held_exp_stat_sn`` as ExpStatSN in every PDU sent, as an initiator that acknowledges
       status late

Data-Out digest errors use ``cw_top_digest_check`` and command digest errors use the connection's
``spoil_data_digests``, as in the ``top`` runs. Every run keeps the scoreboard, the placement, window
and digest checkers of the environment, checks the READ data and the flash contents against the backend
model, and fails at the end if a run is still missing or a PDU is still held. Runs are at level 1 unless
named otherwise.

.. list-table::
   :header-rows: 1

   * - Runs
     - Stimulus
     - Expected
   * - ``datain_digest``
     - a 64 KiB READ whose third Data-In is spoiled, then a 16 KiB READ whose last Data-In (with status) is
       spoiled
     - one Data SNACK each, the target sends the PDU again, both READs match the flash
   * - ``dataout_digest``
     - InitialR2T Yes, no immediate data, a 16 KiB WRITE whose first Data-Out has a bad data digest
     - one Reject of reason 0x02, a recovery R2T for the lost range, GOOD status and the data in flash
   * - ``control_slots``
     - five immediate Text requests with data on one connection while firmware leaves its exception queue
       unread, then a sixth once the first is answered
     - the first two reach firmware with their headers and data in their task buffers (the firmware model
       checks both) and are answered under their ITTs, the other three are answered by Rejects of reason
       0x06 that carry their headers, and the sixth borrows an entry again and is answered
   * - ``dataout_gap``
     - InitialR2T Yes, no immediate data, MaxBurstLength 16 KiB, MaxOutstandingR2T 1, a 64 KiB WRITE whose
       initiator leaves out the first Data-Out of the second burst
     - no Reject, one recovery R2T for exactly the 8 KiB left out with the next R2TSN (the model predicts
       it from the Data-Out sent), GOOD status and the data in flash
   * - ``command_retry``
     - a 4 KiB WRITE sent as immediate data with a bad data digest
     - one Reject of reason 0x02, the initiator retries with the same CmdSN, GOOD status, data in flash
   * - ``status_snack``
     - the SCSI Response of a 4 KiB WRITE is lost, then a NOP-Out ping
     - the ping's NOP-In shows the StatSN gap, one Status SNACK, the response comes again with its StatSN
   * - ``status_snack_then_digest``
     - as ``status_snack`` with solicited data only, then a 16 KiB WRITE whose first Data-Out has a bad data
       digest
     - as above, then one Reject of reason 0x02 for the Data-Out and no further replay, a recovery R2T,
       GOOD status and the data in flash
   * - ``r2t_snack``
     - MaxBurstLength 8 KiB, MaxOutstandingR2T 2, a 32 KiB WRITE whose first R2T is lost
     - the second R2T shows the gap, one R2T SNACK, the R2T comes again, GOOD status, data in flash
   * - ``dataack``
     - MaxBurstLength 16 KiB, a 64 KiB READ, then a ping and a Data SNACK for its DataSN 0
     - the A bit on every Data-In with F, one DataACK SNACK each and no Reject for them, then a Reject of
       reason 0x04 carrying the Data SNACK
   * - ``snack_gone``
     - after a READ and a ping: a Data SNACK for the ended READ, a Status SNACK for an acknowledged StatSN
       and one for a StatSN never sent
     - a Reject of reason 0x04 carrying each SNACK (RFC 7143, section 11.16), a READ afterwards
   * - ``snack_gone_erl0``
     - as ``snack_gone`` in a session at level 0
     - as ``snack_gone``
   * - ``credit_deadlock``
     - four sessions with quota 64 fill their windows with 512-byte WRITEs, backend latency 3000 cycles,
       while the initiators hold their answers to target pings. After 100,000 quiet cycles they answer, then
       each session writes 4 KiB
     - each session starts with its quota or what is left after one entry is kept back for each other
       session not running (64, 64, 64 and 36), every session is closed with all its entries waiting on ExpStatSN, its window does not reopen while
       it is quiet, and it holds at least one NOP-In with the Target Transfer Tag ``0x80000000`` plus its
       connection, each sent after a status that followed the previous one or 65,536 cycles after it.
       The answers reopen every window
   * - ``header_digest_erl0``, ``header_digest_erl1``, ``header_digest_erl2``
     - a READ, then an 8 KiB WRITE with immediate data whose DataSegmentLength is spoiled under its header
       digest, at levels 0, 1 and 2
     - the target resets the connection, firmware sees ``EVT_HEADER_DIGEST`` for it, and the WRITE never
       reaches the backend. The capture check is not run, because the PDU is malformed on purpose
   * - ``datain_digest_erl2``, ``dataout_digest_erl2``
     - as ``datain_digest`` and ``dataout_digest``, at level 2
     - as there
   * - ``immediate_ping``
     - three rounds of an 8 KiB READ followed by an immediate NOP-Out ping while the READ's status is not
       yet acknowledged
     - each ping answered within 200,000 cycles
   * - ``header_digest_in_erl1``, ``header_digest_in_erl2``
     - the header of the third Data-In of a 256 KiB READ is spoiled at the initiator, at levels 1 and 2
     - the initiator gives the connection up and reinstates it, firmware drops the old connection and the
       block resets it. At level 2 the READ is reassigned and finishes with the flash data, at level 1 it is issued again
   * - ``drop_read``, ``drop_write``
     - level 2, firmware drops the connection of a 1 MiB READ after DataSN 8, or of a 512 KiB WRITE
       (InitialR2T Yes, no immediate data, MaxBurstLength 64 KiB) once 64 KiB are placed. The initiator
       reinstates the connection and reassigns the task
     - TASK REASSIGN answered with response 0, then the rest of the READ from the DataSN where it stopped,
       or R2Ts for the bytes not yet placed. GOOD status, READ data and flash as the backend holds them
   * - ``drop_write_late_b``
     - as ``drop_write``, with every B response 30 to 40 cycles after the last W beat of its burst
     - as ``drop_write``, with the dma checker's framing of every client's write beats
   * - ``drop_read_smaller_segment``
     - as ``drop_read``, with MaxRecvDataSegmentLength 4096 on the new connection (8192 before), and the
       third Data-In after the reassignment spoiled
     - the Data-In after the reassignment in 4 KiB segments at the offsets of the old rebase point, one Data
       SNACK that is answered with the same 4 KiB PDU (design review row 6)
   * - ``drop_read_rdata_snack``
     - as ``drop_read``, with MaxRecvDataSegmentLength 4096 on the new connection, and an R-Data SNACK
       (BegRun 0, RunLength 0, SNACK Tag 0x5a5a) for the READ as soon as the TASK REASSIGN is answered,
       while the Data-In arrive on the new connection
     - the rest of the READ and its status as in ``drop_read``, then every Data-In again from the
       acknowledged DataSN in 4 KiB segments with no status, and a SCSI Response with the SNACK Tag,
       the StatSN of the status and ExpDataSN after the last resent DataSN (specification, section
       Errors). The reference model predicts each PDU, the run counts the resent Data-In from the
       initiator's own record of offsets, and no Reject may arrive
   * - ``exception_queue_drop_1``, ``_2``
     - level 2 (with and without digests). One session runs READs and WRITEs at depth 4. Two connections
       of a second session are dropped by firmware during a 1 MiB READ each. Firmware pops exception
       records in a loop of its own and serves the event queue apart from it. The first connection is
       reinstated and its TASK REASSIGN request is taken and kept. The final login that reinstates the
       second is held, and firmware pops nothing more. Every other free connection index is handed over,
       three join the loaded session and the rest form sessions of two, so the exception queue fills
       with Login Requests and more wait. While it stays full, firmware answers the kept request and
       writes ``RegErlCmd`` kind 2, then writes the held configuration, ``CONN_UPDATE`` and ``RegErlCmd``
       kind 7. Then it pops again and the second READ is reassigned
     - the queue fills as in ``multi/exception_queue_full_1`` and nothing is popped until the
       reinstatement has ended. The Task Management Function Response with response 0 arrives within
       100,000 cycles, the first READ then finishes on its new connection with the flash data, and the
       held login ends within 100,000 cycles. Every connection, table and context command clears its busy
       bit within 10,000 cycles. Then the second READ finishes with the flash data after its
       reassignment, every login ends within 2,000,000 cycles and a checked READ runs on every new
       connection. ``+others=0`` works as in ``multi/exception_queue_full_1``
   * - ``drop_read_odd_burst``
     - as ``drop_read``, with MaxBurstLength and FirstBurstLength 40 KiB, so the READ restarts 32 KiB into a
       burst
     - as ``drop_read``, with the F bit of the resent Data-In on the 40 KiB boundaries of the first
       transmission
   * - ``drop_reuse``
     - level 1, a 256 KiB WRITE whose frames are held 15,000 cycles on the way, its connection dropped by
       firmware once 16 KiB are placed, then 48 WRITEs of 8 KiB on another session
     - frames of the WRITE are still on the way at the drop. No byte lands in its task buffer after
       firmware has the down event until a new task's R2T names that buffer, and every later WRITE is in
       flash (design review row 15)
   * - ``backend_reset``
     - four READs held 40,000 cycles by the backend when the block is reset. Firmware writes the old READs'
       data into their buffers before it sets the drained bit, then four 8 KiB WRITEs take the same entries
       and the old completions arrive with the old epoch while the WRITEs are at the backend
     - at least one WRITE uses an entry of an old READ, every WRITE ends GOOD only after its own completion
       and its data is in flash (design review row 16)
   * - ``ping_reserved``
     - level 0, 32 sessions of two connections with quota 8, a READ on each session, then an immediate
       NOP-Out without data on each of the 64 connections, then one with 64 to 127 bytes of data on each
     - the NOP-In of the first round show every window open to its quota, so the windows reserve all 256
       entries, and every ping of both rounds is answered with its data within 400,000 cycles (design
       review row 21)
   * - ``immediate_reserve``
     - level 1, firmware leaves its queue unread while six immediate Text requests with data and two
       immediate pings with 512 bytes of data are sent back to back on one connection. Then a READ and an
       8 KiB WRITE on that connection, then firmware answers, and each rejected request is sent again behind
       a ping without data
     - exactly two Text requests reach firmware (the two entries a connection lends to immediate requests
       of any kind), every other request gets a Reject with reason 0x06 that carries its header, the second ping is rejected because
       the first one's echo holds the ping area, the READ and WRITE complete while firmware holds the
       requests, and every request is answered in the end (design review rows 22 and 24)
   * - ``reassign_full``
     - level 2, 16 sessions of quota 16. Fifteen level 0 sessions run one READ and stay idle with open
       windows, the level 2 session sends 16 READs of 64 KiB that the backend holds for 100,000 cycles.
       Firmware drops the connection, the initiator reinstates it and reassigns all 16 READs
     - all 16 READs at the backend, and before the drop the idle windows hold the 224 entries that the
       READs and the 16 entries kept back for sessions not running leave, every TASK REASSIGN
       answered with response 0, every READ complete with the flash data (design review row 23)
   * - ``drop_text``
     - level 2, firmware leaves a non-immediate and an immediate Text request with data unread when it
       drops the connection. After the down event it pops both records and completes their entries
       without a response, as the interface document asks. The initiator reinstates the connection, and
       a full window of 4 KiB READs follows with a backend latency of 30,000 cycles
     - the NOP-In of a ping after reinstatement shows the window open to the whole quota, and the backend
       holds a whole quota of READs at once (design review row 25)
   * - ``reject_snack``
     - level 1, six Data SNACKs for an ended READ sent back to back, each with its own BegRun. The initiator
       loses the fifth Reject
     - the sixth Reject shows the StatSN gap, the Status SNACK brings the fifth one again, and the six
       Rejects arrive in StatSN order with reason 0x04 and the header of their own SNACK. The connection
       stays up and serves a READ (design review row 26)
   * - ``login_data``
     - level 1, a leading login whose operational stage Login Request carries 8192 bytes of data, filled up
       by a vendor key ``X-com.example.Pad``
     - the login completes, firmware gets an ``EXC_LOGIN`` record with a data length of 8192 whose data
       address holds the bytes sent, and a READ follows
   * - ``text_too_long``
     - level 1, a target MaxRecvDataSegmentLength of 512, then an immediate Text Request with 516 bytes of
       data, one with 512 bytes and an immediate NOP-Out with 516 bytes
     - a Reject with reason 0x04 and the request's header for each 516-byte request, no ``EXC_TEXT`` record
       for the first one and no NOP-In, a Text Response to the 512-byte request, and a READ completes
   * - ``random_erl1``, ``random_erl2``
     - 40 READs and WRITEs of up to 64 KiB at depth 4, 0.5% frame loss both ways, 2% of the segments that
       carry Data-In or solicited Data-Out data changed on the wire in both directions (below), and before
       each command a 10% chance of a lost Data-In or SCSI Response. Pings follow until every task has
       ended. Level 1 with InitialR2T and MaxOutstandingR2T 2, level 2 with unsolicited data
     - every command GOOD, the data in flash and as the flash holds it, at least one SNACK sent or Data-Out
       rejected, at least one changed Data-In caught by its data digest and one changed Data-Out rejected,
       the PDU walk never lost, and every model check of the run
   * - ``random_erl1_dataout``
     - as ``random_erl1`` with only the Data-Out changed on the wire, no frame loss and no lost PDU
     - as above, each changed Data-Out answered by a Reject with reason 0x02 and a recovery R2T
   * - ``session_abort``
     - level 0, two sessions of two connections each. A 32 KiB READ and a 16 KiB WRITE on each connection of
       the first and a READ on each of the second, with the backend holding commands 40,000 to 50,000
       cycles, then ``RegErlCmd`` kind 5 for the first session
     - a reset on both connections of the first session and exactly one ``EVT_DROPPED`` for each, no
       segment but a reset on them afterwards, every task entry of the session freed, the second session's
       READs GOOD and a WRITE and READ on each of its connections, no event and no reset there
   * - ``retain``
     - level 2 with DefaultTime2Wait 0 and DefaultTime2Retain 1, so ``retain_seconds`` is 1. A READ that the
       backend holds for 200,000 cycles, then firmware drops its connection and sets ``RegCyclesPerUs`` to
       one cycle a microsecond until the task's entry is free. The initiator then reinstates the connection
       and asks for the READ with TASK REASSIGN
     - the task waiting after the drop, its entry freed no earlier than 2^20 us after the drop by
       ``RegTimeNow`` and only after the backend has completed it, the TASK REASSIGN answered with response
       1 (no task), then a window of the whole quota and a READ on the new connection
   * - ``write_shuffle_erl1``, ``write_shuffle_erl2``
     - DataPDUInOrder No, InitialR2T Yes, no immediate data, MaxBurstLength 4096, MaxOutstandingR2T 1,
       512-byte Data-Out. A 12 KiB WRITE whose initiator sends the eight Data-Out of each burst in the
       order of DataSN 2, 5, 0, 7, 3, 1, 6 and 4, each PDU with its own DataSN, offset and F bit
     - R2T 1 and 2 each once the burst before it is placed, no recovery R2T and no Reject, every byte
       placed once before submission, GOOD status and the data in flash
   * - ``write_shuffle_random_erl1``, ``write_shuffle_random_erl2``
     - DataPDUInOrder No, 24 WRITEs and READs of up to 32 KiB at depth 3 with every burst of Data-Out in a
       random order. Level 1 with solicited data, MaxBurstLength 4096 and 512-byte Data-Out, level 2 with
       immediate and unsolicited data, MaxBurstLength 8192, MaxOutstandingR2T 2 and 1024-byte Data-Out
     - every command GOOD, no recovery R2T and no Reject, the data in flash and as the flash holds it
   * - ``forbidden_immediate``, ``forbidden_dataout``, ``forbidden_first_burst``
     - a 4 KiB WRITE with unsolicited data that the keys forbid (RFC 7143, sections 13.11 and 13.14): 512
       bytes of immediate data under ImmediateData No, an unsolicited Data-Out of 512 bytes under InitialR2T
       Yes, or 1536 bytes of immediate data with FirstBurstLength 1024. A rejected command is sent again
       without data under its ITT and CmdSN
     - either one Reject with reason 0x04 that carries the offending PDU, after which the WRITE ends GOOD
       with the data in flash, or CHECK CONDITION. The model asks for R2Ts from offset 0 and no byte may
       be placed twice
   * - ``r2t_window_erl1``, ``r2t_window_erl2``
     - DataSequenceInOrder No, InitialR2T Yes, MaxBurstLength 4096, MaxOutstandingR2T 2. The initiator
       leaves R2T 0 of a 16 KiB WRITE unanswered and answers R2T 1, and after 40,000 cycles sends an R2T
       SNACK for R2T 0 (BegRun 0, RunLength 1), at levels 1 and 2
     - no R2T 2 while R2T 0 has not left the window (specification, section Errors), R2T 0 sent again with
       its offset and length, then R2T 2 and 3, no Reject, GOOD status and the data in flash
   * - ``dataout_digest_burst0`` to ``dataout_digest_burst4``
     - level 0, InitialR2T Yes, MaxBurstLength 1024, MaxOutstandingR2T 1, a 16 KiB WRITE whose Data-Out of
       burst k (0 to 4) has a bad data digest
     - one Reject with reason 0x02, no R2T after R2T k (rule 7 of the models' decisions), CHECK CONDITION
       with sense key ABORTED COMMAND and ASC/ASCQ 0x47/0x05 in fixed format (RFC 7143, sections 7.8 and
       11.4.7.2), no submission, and a READ afterwards
   * - ``reassign_long_segment``, ``reassign_odd_segment``
     - level 2, MaxBurstLength 4096. A READ on a connection with Data-In segments of 65536 bytes (32 KiB
       READ) or 1000 bytes (8 KiB READ), whose initiator stops reading after DataSN 1 or 8. Firmware drops
       the connection, the initiator reinstates it with 512-byte segments and sends TASK REASSIGN with
       ExpDataSN 2 or 9
     - the rest of the READ from offset 8192 in 512-byte Data-In, or one Data-In of 96 bytes at offset
       8096, with bursts ending on the multiples of MaxBurstLength (specification, section Errors), the
       status folded into the last Data-In, and the READ data as the flash holds it
   * - ``reassign_snack_burst_end``, ``reassign_snack_short``
     - level 2, MaxBurstLength 4096, a 64 KiB READ stopped after DataSN 1 with 1000-byte segments and
       restarted with 1000-byte segments, or stopped after DataSN 2 with 512-byte segments and restarted
       with 1024-byte segments. After the restart the initiator loses DataSN 4 and 5, or DataSN 6, and asks
       for them with one Data SNACK
     - each resent Data-In with the offset and length of its first transmission (96 bytes at 4000 and 1000
       at 4096, or 1024 bytes at 4096), and the READ data as the flash holds it
   * - ``reassign_snack_below``
     - as ``reassign_snack_burst_end`` with a restart at DataSN 3, no DataACK, and the new connection's
       ExpStatSN held at its value before the TASK REASSIGN. After the status a Data SNACK for DataSN 2
     - a Reject with reason 0x04 that carries the SNACK (rule 15 of the models' decisions), then a ping
       with the current ExpStatSN and a READ
   * - ``read_residual_1``, ``read_residual_100``, ``read_residual_512``, ``read_residual_4096``
     - level 0, a READ(10) of 16 blocks with an EDTL of 8192 - d and a READ(16) of 16 blocks with an EDTL
       of 8192 + d, for d of 1, 100, 512 and 4096
     - the smaller of the two lengths moved with the flash data, and the status Data-In with the O bit
       for the shorter EDTL and the U bit for the longer one, each with a Residual Count of d (RFC 7143,
       section 11.4.5.1)
   * - ``small_records`` (also at reduced size)
     - level 0, sessions 0 and 1, the requests on the second connection of session 1 while firmware
       leaves its queue unread: a Text Request with data in the window, immediate ones with and without
       data, ABORT TASK in the window and immediate, TEST UNIT READY in the window and immediate, then
       an opcode of 0x1c and a Data SNACK. Afterwards a Logout in the window and an immediate one on
       session 0
     - one record per request with its kind, connection, session and header, the data length and
       address, the header-in-DRAM flag and distinct tasks for requests that hold an entry, the
       no-entry flag and task 0 for the others (interface document, section Exception records). The
       login records of the connection carry task 0 and flags 0x00000a. Rejects for opcode 0x1c
       (reason 0x04) and the SNACK, and no record for either
   * - ``small_digest0_mor1``, ``small_digest0_mor2``, ``small_digest0_mor4``, ``small_digest0_last``
     - level 0, segments of 1024 bytes, MaxBurstLength 4096, a 16 KiB WRITE whose Data-Out at offset
       5120, 9216, 4096 or 15360 has a bad data digest, at MaxOutstandingR2T 1, 2, 4 and 1, with a
       64 KiB READ and an 8 KiB WRITE ahead of it and a READ after it on the same connection
     - one Reject of reason 0x02 carrying the spoiled Data-Out, no R2T of the task after it and at most
       k + MaxOutstandingR2T R2Ts for an error in burst k, CHECK CONDITION with ABORTED COMMAND and
       0x47/0x05, the flash unchanged, and the other three tasks GOOD with their data
   * - ``small_digest0_unsolicited``, ``small_digest0_unsolicited_mor4``
     - as above with InitialR2T No and FirstBurstLength 4096, the error in the unsolicited Data-Out at
       offset 2048, or after 1024 bytes of immediate data at MaxOutstandingR2T 4 at offset 3072
     - as above, with at most MaxOutstandingR2T R2Ts
   * - ``small_digest0_immediate``
     - as above with ImmediateData Yes, the error in the 1024 bytes of immediate data
     - one Reject of reason 0x02 carrying the Command PDU, the initiator's retry ends GOOD with the data
       in flash
   * - ``small_digest0_twice_burst``, ``small_digest0_twice_bursts``
     - as ``small_digest0_mor1`` with errors at 4096 and 6144 (one burst), or at MaxOutstandingR2T 2
       with errors at 1024 and 5120 (two bursts)
     - two Rejects and otherwise as ``small_digest0_mor1``
   * - ``immediate_digest_r2t4``, ``immediate_digest_r2t0``, ``immediate_digest_last`` (also at reduced
       size)
     - level 0, InitialR2T Yes, ImmediateData No, FirstBurstLength and MaxBurstLength 1024,
       MaxOutstandingR2T 1, segments of 1024 bytes. An 8 KiB WRITE with the I bit and CmdSN equal to
       ExpCmdSN, whose Data-Out for R2T 4, R2T 0 or the last R2T (7) has a bad data digest. Afterwards a
       READ of its range, two immediate 8 KiB WRITEs at once and one in the window
     - one Reject of reason 0x02 carrying the spoiled Data-Out, no R2T after it and none past R2T k,
       CHECK CONDITION with fixed-format sense data, ABORTED COMMAND and 0x47/0x05 (specification,
       section Errors), no backend entry for the WRITE, no byte placed past the ranges its R2Ts asked
       for, the flash unchanged, and the three later WRITEs GOOD with their data
   * - ``immediate_digest_mor2``, ``immediate_digest_mor2_last``, ``immediate_digest_mor4`` (also at
       reduced size)
     - as ``immediate_digest_r2t4`` at MaxOutstandingR2T 2 with the error on R2T 4 or 7, or at
       MaxOutstandingR2T 4 with the error on R2T 4
     - as ``immediate_digest_r2t4``, with at most k + MaxOutstandingR2T R2Ts for an error on R2T k
   * - ``immediate_digest_data`` (also at reduced size)
     - as ``immediate_digest_r2t4`` with ImmediateData Yes and 1024 bytes of immediate data, the error
       on R2T 4 at offset 5120
     - as ``immediate_digest_r2t4``
   * - ``immediate_digest_plain`` (also at reduced size)
     - as ``immediate_digest_r2t4`` without the I bit
     - as ``immediate_digest_r2t4``
   * - ``immediate_digest_erl1``, ``immediate_digest_erl1_plain`` (also at reduced size)
     - as ``immediate_digest_r2t4`` and ``immediate_digest_plain`` at level 1
     - one Reject of reason 0x02, a recovery R2T for exactly the 1024 bytes at offset 4096, GOOD status,
       one backend entry and the data in flash, and the later WRITEs as above
   * - ``small_residual_cdb6``, ``small_residual_cdb10``, ``small_residual_cdb12``,
       ``small_residual_cdb16`` (``cdb6`` also at reduced size)
     - level 0, READ and WRITE with a CDB of that size for 16 blocks and EDTLs of 8092, 8704 and 8192.
       Firmware takes the WRITEs whose EDTL differs and completes them with GOOD and the difference as
       residual
     - the READs move the smaller length with the flash data. Every status carries O for the shorter
       EDTL, U for the longer one and the difference as Residual Count (RFC 7143, section 11.4.5.1).
       The record of each WRITE that firmware takes points at its whole data in the task buffer
   * - ``small_residual_zero``
     - a READ(6) with transfer length 0 (256 blocks, SBC-3) and EDTL 8192, and a READ(10) with transfer
       length 0 and EDTL 4096, which firmware completes with GOOD and a residual of 4096
     - 8192 bytes of flash data with O and 122880, then no data with U and 4096
   * - ``small_residual_rdata``
     - level 1, READ(12) of 128 blocks with EDTLs of 64536 and 66536. An R-Data SNACK follows the first
       Data-In
     - the resend, then a SCSI Response with the SNACK Tag and the O or U bit and Residual Count of 1000
       (specification, section Errors)
   * - ``quota_overbook``, ``quota_overbook_seed2``
     - level 0, InitialR2T Yes, no immediate data. Sessions of quota 64 and one connection each, whose
       quotas add up past the task table (10 sessions at full size, 3 at reduced size), each with 80 READs
       and WRITEs of 512 bytes to 4 KiB at depth 64
     - every command GOOD, and never 300,000 cycles without a command finishing
   * - ``quota_overbook_erl1_depth8``, ``quota_overbook_erl2_depth8``, ``quota_overbook_erl1_depth32``,
       ``quota_overbook_erl2_depth32``, ``quota_overbook_erl1_depth128``, ``quota_overbook_erl2_depth128``
     - as ``quota_overbook`` at full size with both digests, at level 1 or 2 and depth 8, 32 or 128
     - as ``quota_overbook``
   * - ``quota_exact``
     - level 0, InitialR2T Yes, ImmediateData Yes. Sessions of one connection whose quotas add up to
       exactly the task table (4 of quota 64 at full size, 2 of quota 16 at reduced size), each with 80
       READs and WRITEs of 512 bytes to 4 KiB at depth 64. Each connection keeps one immediate Text
       request with 100 to 359 bytes of data outstanding, 24 in all, 3,000 cycles apart. Half of the
       sessions log in and start first, so the other half logs in while those requests borrow entries
     - every command GOOD, never 300,000 cycles without a command finishing, and every Text request
       answered or refused with a Reject of reason 0x06 within 400,000 cycles, at least one answered.
       Any other Reject fails
   * - ``idle_sessions``
     - level 1, quota 64, six sessions of one connection (four sessions of quota 16 at reduced size).
       Four of them (two) run a burst of 48 (12) WRITEs at once and then send nothing, so the statuses of
       the burst wait for an ExpStatSN that only an answer to a ping can carry. WRITEs are used because
       the DataACK of a READ's last Data-In acknowledges its status. The other sessions then run 80 READs
       and WRITEs each at depth 64 (16)
     - at least half of the idle sessions' statuses lie past the ExpStatSN of their last PDU other than
       a ping answer, every command GOOD, and never 300,000 cycles without a command of the busy
       sessions finishing
   * - ``share_mcs``, ``share_mcs_immediate``, ``share_mcs_erl2``
     - level 1 without immediate data, or level 0 or 2 with it, InitialR2T Yes. Sessions of two connections
       and quota 64 whose quotas add up past the task table (10 sessions at full size, 3 at reduced size),
       each with 80 READs and WRITEs of 512 bytes to 4 KiB at depth 64 spread over both connections. Each
       connection's frames reach the block up to 2,000 cycles late
     - every command GOOD, commands on every connection, and never 300,000 cycles without a command finishing.
       After every PDU the slots open to the initiators of the running sessions plus their non-immediate
       requests without an answer must not exceed the task table, because each of them holds an entry of its
       own (the slot sum)
   * - ``share_churn``, ``share_churn_seed2``
     - level 0, without and with immediate data (``_seed2`` without digests and at full size only), eight
       sessions of one connection and quota 64 (four of quota 24 at reduced size) at depth 64 (16). Three of
       them (two) stop after 24 commands and end in turn, by a Logout that closes the session or by a drop
       alone. Firmware drops and deletes the connection and writes the session entry invalid, and a new
       session logs in under the freed index and runs 96 commands. The quotas of the other sessions alone add
       up past the task table, and they run 400 commands each
     - the other sessions still running when each new session logs in, the final Login Response of each new
       session opening at least one slot, every command GOOD, the slot sum, and never 300,000 cycles without a
       command finishing
   * - ``share_staggered``, ``share_staggered_erl1``
     - level 0 or 1 (full size only), InitialR2T Yes, ImmediateData Yes. Sessions of two connections whose
       quotas add up to exactly the task table (4 of quota 64 at full size, 2 of quota 16 at reduced size) log
       in 30,000 cycles apart, each with 80 READs and WRITEs at depth 64 (16). From its login on, every
       connection keeps one immediate request outstanding, 16 in all and 3,000 cycles apart, in turn a Text
       request with 100 to 359 bytes of data and a ping with 573 to 3,627 bytes
     - every command GOOD, the slot sum, never 300,000 cycles without a command finishing, and every request
       answered (a ping with its own data) or refused with a Reject of reason 0x06 within 400,000 cycles, with
       at least one Text request and one ping answered. Any other Reject fails
   * - ``share_idle_start``, ``share_idle_start_erl1``
     - level 0, or level 1 with digests, six sessions of quota 64 (three of quota 16) run 48 (12) commands at
       once and fall silent, and an immediate ping on each brings its window. Two sessions (one) then log in
       one after another and run 24 (12) commands at depth 16 (8), each while every other session is idle. At
       the end every idle session runs a READ
     - every idle session has an open slot and together they hold at least half the task table, the final
       Login Response of each new session opens at least one slot, every command GOOD, the slot sum, and never
       300,000 cycles without a command of the new sessions finishing
   * - ``window_check_selftest``
     - PDUs built in the run and fed to the command window check, without the block: a non-final Login
       Response with a window, a final one wider than the quota, a command past MaxCmdSN, a skipped
       CmdSN, and the legal cases beside them
     - the four violations flagged and nothing else
   * - ``ping_each_conn``
     - quota 2, one session with connections A and B. A 512-byte READ on A, then a 128 KiB READ on B,
       whose initiator reads nothing and has a 16 KiB receive buffer. A acknowledges status only in its
       answer to a ping
     - a NOP-In with a Target Transfer Tag on A within 200,000 cycles of A's status, the window open
       again after A's answer while B's READ is still in flight, then both READs as the flash holds them
   * - ``ping_each_conn_both``
     - quota 2, connections A and B, a 512-byte READ on each. Both acknowledge status only in their
       answers to pings
     - a NOP-In with a Target Transfer Tag on A and on B within 200,000 cycles of both statuses, then
       the window open again
   * - ``ping_each_conn_traffic``
     - quota 2, connections A and B, six rounds of 16 READs and WRITEs of up to 4 KiB at depth 4 on
       either connection
     - every command GOOD, never 200,000 cycles without a command finishing
   * - ``ping_old_expstatsn``, ``ping_old_expstatsn_echo``
     - quota 1, one connection whose initiator stamps the ExpStatSN from before a READ in every PDU,
       the DataACK and the answer to the block's ping included, then takes the READ's status into its
       ExpStatSN and sends nothing (``_echo``: sends an immediate ping without data)
     - the window open again within 400,000 cycles of the old answer, then a READ
   * - ``window_first_nop``, ``window_first_reject``
     - quota 16, initial CmdSN 0xa0000010. After the final Login Response and before any command,
       firmware submits a NOP-In with ``RegFwPduCtrl`` bits 8 and 10 (``_nop``), or the initiator sends
       a PDU with opcode 0x1f (``_reject``)
     - the NOP-In, or a Reject with reason 0x04, with ExpCmdSN 0xa0000010 and MaxCmdSN 0xa000001f, then
       a READ and a WRITE
   * - ``session_reuse``
     - a session of one connection runs 8 commands, firmware drops, closes and deletes the connection
       and writes the ``sess_cfg_t`` entry all zero. A new session under the same session index logs in
       on another connection from CmdSN 0x50000000 and sends 12 commands
     - every command of the new session GOOD, and no assertion of the design fires
   * - ``stop_read_error``, ``stop_write_error``, ``stop_drop``
     - two sessions with READs and WRITEs of up to 32 KiB at depth 6. The next task buffer read (a
       Data-In payload) or write is answered with SLVERR, or firmware drops the first connection at
       level 2 while one of its READs is partway
     - no whole frame of the stopped connection starts later than 64 cycles after the error response
       or the write of ``RegErlCmd``, apart from one RST after a drop. The other session completes its
       commands
   * - ``index_reuse``
     - rings of four slots. A connection runs 8 READs and WRITEs and is dropped with a 64 KiB READ in
       flight. Its index is handed over again to a new session with a new tuple, other digests, another
       VLAN setting and another initial CmdSN, three times
     - every frame of a use with that use's VLAN setting, no frame of a use after its RST, every Login
       Response with the initial CmdSN of its own session, and every PDU with its own StatSN and digests
   * - ``ring_two_slots``
     - rings of two slots, two sessions over three connections, 512-byte Data-In, 40 READs and WRITEs a
       session, MAC ready held low in 15% of cycles
     - every model check of the run and every command GOOD

   * - ``flood_drop``, ``flood_drop_plain``
     - level 2 (and level 0 for ``_plain``), a connection floods immediate pings until its window is held
       back, then firmware drops it, the initiator reinstates it, a READ is reassigned and a second flood
       follows
     - no byte from before the drop reaches the new connection, no ping of the first flood answered on the
       new connection, every ping of the second answered once in order, no drop counter moved, the READ
       completes
   * - ``flood_logout``, ``flood_logout_erl0``
     - a flood of pings followed by a Logout Request in the same stream
     - the Logout Response after every echo, with the StatSN after the last echo, and the connection closed
   * - ``flood_snack``, ``flood_snack_large``
     - level 1, a flood of pings with data refused with Reject 0x06, one Reject lost and asked for again,
       then a Status SNACK for eight Rejects
     - every Reject resent with its first StatSN and the refused header
   * - ``flood_session_abort``, ``flood_session_abort_erl1``
     - both connections of a session flood pings and are held back when firmware aborts the session, while
       a second session runs READs
     - resets on the aborted connections, the other session's commands GOOD, no drop counter moved
   * - ``flood_digest``
     - header and data digests, a Data-Out with a bad data digest inside a flood of pings
     - a Reject 0x02 and a recovery R2T for the Data-Out, every ping answered, the WRITE GOOD
   * - ``fw_header_error_full``, ``fw_header_error_full_32``, ``fw_header_error_empty``
     - level 1, 12 sessions of two connections (32 for ``_32``). For ``_full`` firmware stops popping
       events and drops connections of other sessions with ``RegErlCmd`` kind 1 until 16 ``EVT_DROPPED``
       fill the event queue and goes on dropping until a drop is refused or no other connection is left,
       so erl holds drops it cannot report. Firmware then queues a NOP-In with 12 data bytes and
       the fill bits on a connection that is up, and the DRAM answers the first read burst of its BHS
       with SLVERR and 0xee in every byte. 20,000 cycles later the initiator pings on that connection
     - no frame, whole or aborted, carries eight or more 0xee bytes in a row, the connection sends no
       payload after the PDU was queued and no frame from 64 cycles after the error response on, the
       ping is not answered, the AXI error counter moves by one, ``RegAxiErrorInfo`` names a read in
       ``REGION_CONTROL`` or ``REGION_TASK_BUFFER`` on the connection and its address lies in the PDU.
       With the queue empty firmware also sees ``EVT_AXI_ERROR`` and then ``EVT_DROPPED``. Finally
       firmware serves its queue again and the other connection of the session serves a READ
   * - ``fw_data_error_full``, ``fw_data_error_empty``
     - as ``fw_header_error_full`` and ``_empty`` with a NOP-In of 1024 data bytes, whose 16 bytes from
       data offset 512 are answered with SLVERR
     - as ``fw_header_error_full`` and ``_empty``, except that the first bytes of the PDU may leave before
       the error response
   * - ``replay_error_full``, ``replay_error_empty``
     - as ``fw_header_error_full`` and ``_empty``, but with no drop past the 16 that fill the queue,
       because erl would hold the Status SNACK behind them. The initiator loses the SCSI Response of a 4 KiB
       WRITE on the connection, and the status ring of the connection is armed. A ping shows the StatSN
       gap, and the first status ring read, that of the Status SNACK replay, gets SLVERR
     - as ``fw_header_error_full`` and ``_empty``, without the payload check after the ping, and with the
       error in ``REGION_STATUS_RING`` at an address in the connection's status ring
   * - ``itt_share_same_1`` to ``itt_share_same_6``, ``itt_share_session``, ``itt_share_zero``
     - as ``quota_overbook`` (10 sessions of quota 64 and one connection) with a backend latency of 2,000
       to 6,000 cycles. Every session numbers its ITTs from 0x00010000 (``_same_``), from its session
       number times 65,536 (``_session``) or from 0 (``_zero``). The six ``_same_`` runs vary the seed,
       the digests, the level and ImmediateData
     - no command sent at or below the MaxCmdSN the initiator held is answered with TASK SET FULL
       (0x28), every command GOOD and checked by the scoreboard, and never 300,000 cycles without a
       command finishing
   * - ``itt_set_8``, ``itt_set_16_immediate``, ``itt_set_64``, ``itt_set_64_erl0``
     - one session whose initiator picks every ITT so that its keys would share one set of a 4-way table
       of 128 sets whose set is the remainder of the 37-bit key (session above ITT) divided by
       x^7 + x^3 + 1 (x^4 + x + 1 for 16 sets), the table the task unit had before its keys were compared
       in parallel. The test computes the sets itself. 8, 16 or 64 tasks,
       alternately a WRITE of FirstBurstLength plus two bursts and a 4 KiB READ, are issued at once against
       a backend latency of 3,000 to 6,000 cycles, in two rounds (one for ``_64``). InitialR2T is No, so
       each WRITE sends unsolicited Data-Out of 512 bytes, with immediate data in ``_16_immediate``. At
       level 1 the initiator loses the first R2T of every WRITE and the second Data-In of every READ and
       asks for them with R2T and Data SNACKs, and it sends a DataACK for every A bit. ``_64_erl0`` runs
       level 0 without SNACKs
     - more than four tasks live in the set at once, every task GOOD with the data of the flash model, one
       SNACK for every lost R2T and Data-In, and no command in its window answered with TASK SET FULL
   * - ``itt_set_timing_64``, ``itt_set_timing_16_plain``
     - two sessions of one connection each, 9000-byte MTU, fixed DRAM latency, backend latency 300 cycles.
       The first session sends a WRITE of FirstBurstLength (2,048 bytes) in Data-Out of 128 bytes, in one
       segment with its Command PDU, alternately into a control set and into a test set, computed as above. The
       backend holds the test WRITEs, so the test set grows by one live task a sample (64 or 16 samples of
       each set), while the control set never holds a live task during a sample. The second session sends a
       4 KiB READ at the same time each sample. Then, at level 1, the first session sends 16 segments of
       four DataACK SNACKs for held READs of the test set, and 16 for three held READs of
       the control set, each with a READ of its own behind them in the same segment, again with a READ of
       the second session beside each. ``_16_plain`` runs without digests and with immediate data
     - every Command PDU reaches the AW of its backend doorbell within 80 cycles of its last byte, the
       worst figure of the test set exceeds that of the control set by at most 8 cycles (``+slack``), for
       the Data-Out last byte to the AW that places its data, for the commands of the second session and
       for the commands behind SNACKs, and every held task ends GOOD with the data of the flash model

Each ``flood_*`` run of ``erl`` also checks that the ACK checker reports nothing, that the initiator needs
no retransmission and that a READ completes on every connection at the end. ``erl_reduced`` runs
``flood_drop``, ``flood_logout``, ``flood_snack``, ``flood_session_abort`` and ``flood_digest``, and
``itt_set_8`` and ``itt_set_timing_8``, which are ``itt_set_8`` and ``itt_set_timing_64`` with 8 test
samples, in a table of 16 sets.

The random runs change PDU bytes with the network's ``corrupt_pdu_ppm`` (``+t2i_corrupt_pdu`` and
``+i2t_corrupt_pdu``), which patches the TCP checksum so only the data digest can catch the change. A
change that hit a header would drop the connection, so the network is given a PDU walk
(``cw_tb_pdu_spans``). It follows both streams of the connection from the PDU boundary after the login,
reading each header as the sender's new bytes pass, checking its header digest, and recording where the data
segments of Data-In and Data-Out lie. Only bytes inside those data segments that a segment carries for the
first time are changed. A changed Data-Out is told to the model, which then expects the Reject and the
recovery R2T and does not check the placement of that task. The limits of this stimulus are listed in the
known issues. The ``+spoil_percent`` and ``+dataout_ppm`` faults inside the initiator remain for other runs.

The initiator model loses R2Ts only in ``r2t_snack``, because a lost last R2T shows behind no later
number.

Diagnosis
~~~~~~~~~

These plusargs help to look at a failure. None of them is used in ``runs``.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+verbose``, ``+debug``
     - print every segment and PDU, or the firmware and model steps
   * - ``+dump_at=N``, ``+dump_conn=C``
     - at cycle N, read the TCP, PDU receive and PDU transmit context of connection C through the context
       window and print them with the submission status registers
   * - ``+allow_tx_underrun``
     - let an idle beat inside a transmitted frame pass, to see what follows it
   * - ``+verilator+error+limit+100``
     - let the simulation continue past a bound checker's ``$error``

Multi-connection test
---------------------

The test ``multi`` runs the claims that need many connections and sessions. Each scenario is a task in its own
file in ``dv/top/tests/multi`` and reuses the environment of the test ``top``. Unless a run says otherwise,
every session draws its negotiation at random: header and data digests offered as ``CRC32C,None``, ``None``
or ``CRC32C`` against a target that prefers digests or not, ErrorRecoveryLevel 0 to 2, MaxBurstLength 16 KiB
to 256 KiB, FirstBurstLength 8 KiB to 64 KiB, InitialR2T, ImmediateData, MaxOutstandingR2T 1 to 4,
MaxRecvDataSegmentLength 4, 8 or 16 KiB on each side, both ordering flags, and an MSS from a target MTU of
1500, 4000, 8000 or 9000 bytes. Each connection draws IPv4 or IPv6 and a VLAN tag or none. Each connection
gets its own delay of 0 to 3000 cycles towards the block.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Checks beyond the models
   * - ``many``
     - 64 connections in 32 sessions of one to four connections, six random READs and WRITEs of 1 to 64
       blocks per session at depth 4, spread over the session's connections
     - every command GOOD, at least one pair of neighbouring CmdSNs reaching the block in the opposite order
   * - ``table_load``
     - 64 connections in 32 sessions whose initiator ports are chosen so that the keys fill both sets of
       eight set pairs of the connection table: four keys in a first-table set and four more with the same
       first-table set in one second-table set. Before the last connection, firmware inserts a key whose
       two sets are full and a key that differs from the first connection's key by the product of the two
       CRC polynomials in its address, and then sends a SYN with the key refused as full. Two commands on
       every connection follow
     - ``CTAB_OK`` for all 64 inserts, ``CTAB_FULL`` and ``CTAB_CLASH`` for the two others, the refused
       key's frame in the firmware receive ring
   * - ``table_pair``
     - firmware inserts 10.1.1.12 port 40015 to 10.1.0.1 port 3260 and 2001:db8::477 port 40032 to
       2001:db8::1 port 3260, whose first CRCs share set and bits 15:8, inserts the second once more and
       deletes both twice. Then an IPv4 and an IPv6 connection whose keys share the same bits are opened
       and carry four commands each
     - ``CTAB_OK`` for both inserts and deletes, ``CTAB_CLASH`` for the repeated insert,
       ``CTAB_NOT_FOUND`` for the second delete, every command GOOD
   * - ``table_random_1`` to ``table_random_3``
     - twelve rounds of 64 distinct random keys of an installation (10.1.1.n or 2001:db8::n77 with an
       initiator port from 32768 to 60999) inserted into an empty table, then deleted in a random order
     - ``CTAB_OK`` for every insert and delete, ``CTAB_NOT_FOUND`` for a second delete. The run prints how
       many rounds a single table of 8-bit fingerprints would have refused
   * - ``cmdsn_wrap``
     - one session of four connections (IPv4 and IPv6, with and without VLAN) with a quota of 64, first
       CmdSN 2^32 - 48, one READ per connection and then 160 READs and WRITEs queued at once, in turn on the
       four connections
     - CmdSN wraps, and for some cycles the window spans the wrap, every CmdSN in it has been sent and more
       commands wait for it
   * - ``ordering``, ``allegiance``
     - one session of three connections. Each round sends a READ, a non-immediate Text Request, a WRITE, a
       non-immediate NOP-Out ping, an ABORT TASK request and a READ, rotating over the connections, and a
       Logout of the last connection closes the run. ``allegiance`` sends the first Data-Out of two R2T bursts
       once more on another connection first
     - READ data, Text keys, NOP-In echo, every request answered, six CmdSNs per round, ExpCmdSN reaching the
       next CmdSN, every Text, Task Management and Logout request at firmware in CmdSN order, a Reject for
       each misdirected Data-Out
   * - ``idle_sessions``
     - 32 sessions of one connection whose quotas of 4 to 12 add up to 256. Sessions 16 to 23 (ERL 2) fill
       their quota once and fall silent, so their entries stay retained until ExpStatSN returns, and sessions
       24 to 31 stay idle with open windows. Sessions 0 to 15 fill their window twice, then every session
       fills its window once more
     - every burst of every session completes within 1,500,000 cycles
   * - ``statistics``
     - ``many`` with 8 connections in 4 sessions and four commands each
     - every statistics counter of the interface document against the models (below)
   * - ``power_idle``
     - 64 connections in 32 sessions, four 8 KiB READs on each, then idle
     - gate status (below)
   * - ``delayed_ack``
     - one session of two connections, one 4 KiB READ on each with a backend latency of 60,000 cycles
     - no retransmission timeout at the initiator, because the command segment must be acknowledged within
       ``RegDelack`` (20 us, 7,813 cycles) while the initiator's timeout is at least 20,000 cycles
   * - ``throughput_read``, ``throughput_write``
     - eight sessions of one IPv4 connection, 9000-byte frames, both digests, twelve 64 KiB READs or WRITEs per
       connection at depth 4, backend latency 200 to 400 cycles
     - at least 23 Gb/s of SCSI data (the specification's figure)
   * - ``command_rate``
     - 32 sessions of two IPv4 connections, 1500-byte frames, no digests, 4 KiB READs at random LBAs at depth
       4 on each connection, backend latency 31,250 cycles (80 us)
     - at least 600,000 commands a second (the specification's figure)
   * - ``login_queue_full_1`` to ``_4``
     - one session of one connection runs READs and WRITEs of 1 to 16 blocks at depth 8. A second
       connection logs in, and firmware holds its final Login Request for 30,000 cycles after the pop,
       popping nothing. Meanwhile it hands over the 62 other connections, whose handshakes it had kept
       back, and the 30 leading ones send their Login Requests, so the exception queue fills and the
       rest wait. Firmware then writes the configuration and ``CONN_UPDATE``
     - every connection, table and context command clears its busy bit within 10,000 cycles, the
       exception queue was not empty and at least one Login Request waited behind it at the
       ``CONN_UPDATE``, all 64 logins end within 2,000,000 cycles, then a checked READ on every new
       connection. The loaded session completes a command at least every 100,000 cycles, each checked
       against the flash model and the scoreboard, the block's ACK moves within 100,000 cycles whenever an
       initiator has more than one byte outstanding, and no frame is dropped as ``DROP_STORE_FULL``
   * - ``login_queue_join_1``, ``_2``
     - as above with the second connection joining the loaded session
     - as above
   * - ``login_queue_at_once_1`` to ``_4``
     - as above with READs alone and no hold, with all 63 logins started at once once every connection
       has been handed over
     - as above
   * - ``event_queue_full_1`` to ``_3``
     - 55 connections in 27 sessions with the negotiation drawn, four commands per session. Four
       sessions of two connections then keep READs and WRITEs of 1 to 16 blocks at depth 4 going, and
       firmware stops popping the event queue. It drops the four connections of two sessions with
       ``RegErlCmd`` kind 1, and the initiators of twenty sessions (40 connections) each send a FIN and
       then an RST, so 86 events are queued in all. Without a pop, firmware then sends ``CONN_STOP``,
       ``CONN_CLOSE`` and a table delete for one connection of a session of three, ``CONN_DROP`` for the
       second and ``RegErlCmd`` kind 1 for the third, reads a connection's configuration through the
       context window, and hands over two fresh connections and logs them in (``CONN_OPEN``,
       ``CONN_UPDATE``) with a READ on each. Finally it pops every event
     - every connection, table and context command clears its busy bit, and every ``RegErlCmd`` is
       accepted and leaves ``RegErlStatus`` empty, within 20,000 cycles. Each connection has exactly its
       expected events in order once all are popped: ``EVT_PEER_FIN`` then ``EVT_PEER_RST`` after a FIN
       and RST, one ``EVT_DROPPED`` after a drop, none after the stop and close or on a connection that
       stays up. The events are popped within 400,000 cycles and the queue is then empty. The
       configuration read matches what firmware wrote, the fresh connections' READs match the flash
       model, each loaded connection completes a command at least every 100,000 cycles, the block's ACK
       moves within 100,000 cycles whenever an initiator has more than one byte outstanding, and no
       frame is dropped as ``DROP_STORE_FULL``
   * - ``event_queue_small``
     - as above with eight ending sessions, one dropped session and two loaded sessions (36 events)
     - as above
   * - ``event_backlog_1``, ``event_backlog_2``
     - 64 connections in 32 sessions of two, negotiated alike at ERL 0, four READs and WRITEs per
       session. Firmware then stops popping events and every initiator sends a FIN. Once all FINs are
       acknowledged, each connection in a random order is ended by a RST of its initiator, by a
       retransmission limit (``RegRetxLimit`` 2) after its initiator falls silent and firmware submits a
       NOP-In, or by a drop (``RegErlCmd`` kind 1). ``event_backlog_2`` ends all 64 back to back, the
       other spaces them by up to 400 cycles. Firmware pops the events once every silenced and dropped
       connection has been reset, then opens all 64 indices again for 32 new sessions, which carry four
       READs and WRITEs each
     - every FIN acknowledged within 1,000,000 cycles and every RST within 6,000,000, and then exactly
       ``EVT_PEER_FIN`` followed by ``EVT_PEER_RST``, ``EVT_RETX_LIMIT`` or ``EVT_DROPPED`` for each
       connection, as its ending requires. Each event must be at the head of ``RegEvqStatus`` within
       2,000 reads after the previous pop, and while fewer than 32 are due the count field must be at
       least 1 and at most the number due. No event may follow the last within 20,000 cycles. Every new
       login must take an index whose down event was popped
   * - ``event_backlog_erl2``
     - as ``event_backlog_1`` at ERL 2
     - as above
   * - ``event_backlog_8``
     - as ``event_backlog_1`` with 8 connections in 4 sessions, so 16 events are held
     - as above
   * - ``exception_queue_full_1`` to ``_3``
     - one session runs READs and WRITEs at depth 8 (half WRITEs, READs alone, WRITEs alone). Idle
       connections of their own sessions are logged in, 6, 5 or 8 to be dropped and 2, 3 or 0 to be reset
       by their initiator, and 3, 4 or 2 talker connections. Firmware pops exception records in a loop of
       its own and serves the event queue apart from it. It holds the final login of a second connection
       before its configuration and then pops nothing more, takes one Text Request from each talker and
       keeps its entry, and hands over every other free connection index. These first take the free slots
       of the loaded and the talkers' sessions and the rest form sessions of three, so 24 to 27 Login
       Requests are sent at once and the exception queue fills. While it stays full, firmware writes ``RegErlCmd`` kind 1 for every
       connection to drop, back to back and again while refused, the initiators of the others send an
       RST, firmware completes the kept Text entries and then writes the held configuration and
       ``CONN_UPDATE``. Then it pops again
     - the queue count holds still for 10,000 cycles below the number of Login Requests sent before the
       drops, and has not changed and no record was popped after the ``CONN_UPDATE``. Every ``RegErlCmd``
       taken within 20,000 cycles, every connection down within 50,000 cycles of its command or RST with
       ``EVT_DROPPED`` or ``EVT_PEER_RST`` alone, served by ``CONN_CLOSE`` and a table delete, and each
       dropped connection reset towards its initiator. Every connection, table and context command clears
       its busy bit within 10,000 cycles, the kept Text entries are answered and the held login ends within
       100,000 cycles. Then every login and three Text exchanges per talker end within 2,000,000
       cycles and a checked READ runs on every new connection. The load and the stall watch are checked as
       in ``login_queue_full_1``, and no frame is dropped as ``DROP_STORE_FULL``. With ``+others=0`` no
       connection is added, so the steps run on a queue that is not full, which checks the run itself
   * - ``rx_line_rate``
     - eight sessions of one IPv4 connection without timestamps, half with a VLAN tag, a READ on each, then
       512 pure ACKs of 64 bytes (8 beats) back to back with no idle cycle, in turn on the eight connections
     - ``s_axis_rx_tready`` high for every beat, the burst taken in exactly 8 cycles a frame, the received
       frame counter moved by the frames sent and no drop counter moved. Then a keepalive probe on each
       connection must be answered and a READ must complete
   * - ``rx_ping_rate``
     - one IPv4 connection without digests or timestamps, a READ, then 107 immediate NOP-Out pings of 48
       bytes cut into 10-byte segments, 514 frames of 64 bytes or less back to back with no idle cycle
     - ``s_axis_rx_tready`` high for every beat, no drop counter moved, every ping answered or refused
       with a Reject of reason 0x06, and a READ completes
   * - ``rate_pings_early``, ``rate_pings_late``
     - one IPv4 connection without digests or timestamps, target and initiator MaxRecvDataSegmentLength
       32768, then 80 immediate NOP-Out pings with 0 bytes of data (20%), 1 to 512 (30%), 513 to 8192
       (20%), 16376 to 16384 (10%) or 16385 to 20480 (20%). Each header goes in 10-byte segments and each
       data segment in pieces of 10, 64, 1000 or 1448 bytes, back to back while less than 100 bytes wait to
       be sent. The initiator changes ExpStatSN only right before a ping without data, at once (early) or
       with a chance of one in five a step (late)
     - as ``rx_ping_rate``, and the model of the ping area below decides each ping of 1 to 16384 bytes:
       answered when the area is free, refused with reason 0x06 when it is busy. A ping without data is
       answered, a larger one answered or refused. The run must see the area both busy and free
   * - ``rate_commands``
     - as ``rate_pings_early`` with a backend latency of 60,000 cycles, then eight bursts of 3 to 6
       immediate READs of 1 to 16 blocks and WRITEs of 1 to 4 blocks of immediate data, each burst sent
       within the backend latency
     - every command either completes with the data the scoreboard expects or gets a Reject of reason
       0x06, at most 2 of each burst complete, at least one is refused, no frame dropped
   * - ``rate_pings_4``, ``rate_pings_8``, ``rate_commands_4``, ``rate_commands_8``
     - the same over two sessions of two connections, or four sessions of two, with 40, 12, 6 and 5 steps
       on each connection
     - as above, per connection
   * - ``rate_mixed``, ``rate_mixed_2``, ``rate_mixed_3``
     - four sessions of two connections, 20 steps on each: pings (40%), immediate commands (20%),
       commands in the window (30%) and quiet gaps of 100 to 3000 cycles (10%), ExpStatSN passed late,
       with three seeds
     - as above, and every command in the window completes as the scoreboard expects
   * - ``receive_stall``, ``receive_stall_small``, ``receive_stall_burst``, ``receive_stall_paced``
     - eight sessions of one IPv4 connection without digests or timestamps, a READ on each. The first
       connection takes its ping area with a 256-byte ping and holds its ExpStatSN, then sends immediate
       pings with 4 bytes of data: eight batches of 56 one every 1,000 cycles in full segments, the same
       in 10-byte segments (64-byte frames), one batch of 112 in full segments, or 16 batches of 28 one
       every 2,000 cycles in full segments. The other seven connections receive 64-byte pure ACKs back to
       back meanwhile
     - ``s_axis_rx_tready`` high for every beat, no drop counter moved, every ping of the batches refused
       with a Reject of reason 0x06 as the model of the ping area expects within 500,000 cycles, below the
       initiator's retransmission timeout, and a READ completes on every connection afterwards with no
       further drop. The READs are made even when an earlier check has failed, so a failing run still shows
       whether the receive path recovers
   * - ``mix_pings_digests``
     - one IPv4 connection with header and data digests and TCP timestamps, 120 immediate NOP-Out pings
       with 1 to 1024 bytes of data (one in ten without data), sent while less than 100 bytes wait.
       Every byte is cut into segments, three in four of which fill the smallest frame (64 bytes, or 72
       with timestamps), and the frames arrive back to back
     - ``s_axis_rx_tready`` high for every beat, no drop counter moved, the received frame counter moved
       by the frames sent, no initiator retransmission or timeout, every ping answered or refused as the
       ping area model of the ``rate_*`` runs decides, both outcomes seen, at least 200 frames that follow
       the previous one with no idle cycle
   * - ``mix_pings_2``, ``mix_pings_8``
     - as ``mix_pings_digests`` over one session of two connections (60 pings each), or two sessions of
       four (20 pings each)
     - as above, per connection
   * - ``mix_requests``
     - as ``mix_pings_digests`` with 100 requests: pings with data (35%) and without (10%), Text Requests
       in the window with 36 to 935 bytes of keys (20%), and WRITEs of 1 to 64 blocks (35%) with
       immediate data, unsolicited Data-Out up to a FirstBurstLength of 16 KiB and solicited Data-Out
     - as above, every Text Request answered once with F set and its data found in DRAM by firmware as
       sent, every WRITE GOOD with its data in flash
   * - ``mix_requests_8``
     - as ``mix_requests`` over two sessions of four connections, 30 requests each
     - as above, per connection
   * - ``mix_requests_busy_tx``
     - as ``mix_requests``, while a second session keeps two 128 KiB READs open until the last request
       is answered
     - as above, and every READ returns the data of the flash
   * - ``mix_erl1_snacks``
     - one ERL 1 session of two connections, MaxBurstLength 16 KiB, 60 requests each: pings (35%),
       WRITEs (30%) and READs of 33 to 96 blocks (35%), each sent once the one before has left the
       session's queue. After a request, with a chance of 15%, the initiator loses one of the next three
       SCSI Responses after TCP took it, asks for it with a Status SNACK once a later status shows the
       gap, and acknowledges every Data-In with the A bit with a DataACK SNACK
     - as ``mix_requests``, every gap filled, at least one Status SNACK and one DataACK SNACK sent
   * - ``mix_full_frames``
     - one connection without timestamps, 1500 requests queued while less than 12,000 bytes wait, so
       the segments carry the MSS of 1460 bytes and several PDUs each: pings without data (30%) and with
       1 to 256 bytes (30%), Text Requests (10%), WRITEs of 1 to 8 blocks (15%) and READs of 1 to 16
       blocks (15%)
     - as ``mix_requests``, with at least 100 frames that follow the previous one with no idle cycle
   * - ``mix_full_nops``, ``mix_full_nops_8``
     - as ``mix_full_frames`` with immediate pings without data only, 800 on one connection or 1000 on
       each of eight connections in two sessions, so a segment of 1460 bytes carries 28 headers of 52
       bytes and asks for as many NOP-In
     - as ``mix_full_frames`` (at least 50 frames back to back on one connection), and every ping
       answered

   * - ``flood_nops_1``, ``flood_nops_8``
     - full frames of immediate pings without data at line rate, 3,000 on one connection or 1,000 on
       each of eight connections in two sessions, while two other connections run WRITE and READ pairs
     - no drop counter moved, no initiator retransmission, every ping answered once in order, the
       flooding connections' windows falling and reopening, every command of the other connections done
   * - ``flood_small_8``
     - as ``flood_nops_8`` with 500 pings a connection in 64-byte frames of 10 stream bytes
     - as above
   * - ``flood_reject``
     - pings with data that find the ping area busy on one connection, while the others receive 64-byte
       frames back to back
     - as above, every ping refused with Reject 0x06 carrying its header
   * - ``flood_write``, ``flood_write_4``
     - digests on, on one or four connections of a session a WRITE whose Data-Out follows 200 pings in the
       same segments
     - as above, every WRITE's data in flash
   * - ``flood_window``
     - 8,000 pings on one connection, the initiator probing a zero window every 2,000 cycles
     - as above, the window closed at least once and reopened by a window update, every probe answered

The throughput runs measure the steady state. They sort the completion cycles of all commands and leave out
the first and the last two completions of every connection, so the ramp and the drain do not count. The figure
is the data of the commands that complete in between over the cycles between those two completions, at
2.56 ns a cycle. The command-rate run cannot finish millions of commands in a few minutes of simulation, so it
counts the commands that complete in a window of 300,000 cycles (768 us) that starts three backend latencies
after the traffic starts, by which time every connection has been at its full depth for two backend rounds.

The ``rate_*`` runs model the ping area of each connection from the PDUs on the wire. A ping of 1 to 16384
bytes that the model lets in holds the area until the initiator has sent an ExpStatSN above the StatSN of that
ping's NOP-In, and every ping of 1 to 16384 bytes in between must be refused. The model judges each ping with
its own ExpStatSN, as task does. The initiator changes its ExpStatSN only right before a ping without data,
but a PDU takes its ExpStatSN when it leaves the session's queue, so a ping that waited there behind a command
outside the window can carry a newer value than the PDU ahead of it. In a burst of immediate commands sent
within the backend latency no lent entry can come back, so at most two of them may complete.
The initiator's minimum retransmission timeout is 20,000 cycles (51 us) by default, far below the 1 s of
RFC 6298 (section 2.4), so that the loss runs recover quickly. When many initiators send at once, their
segments wait in the one MAC receive queue before the block sees them (over 100 us in ``many``, up to about
700 us in the rate runs, where 2 MiB wait in each direction), and the block may hold the ACK of a lone
command segment for ``RegDelack`` and then for the transmit port. With the default the initiator then times
out on segments that the block acknowledges within a few microseconds of taking them. The runs ``many``,
``statistics``, ``idle_sessions``, the rate runs, the power run and the loss run ``drain_8conn`` therefore
raise the minimum to 1,000,000 cycles, as a real initiator's timeout would be. The capture check still
applies, and it prints the block's ACK delay (section Tests). ``delayed_ack`` shows that an idle block sends
the delayed ACK in time. The rate runs also fail if any drop counter moved, because they inject no
impairment.

The ``mix_*`` runs leave ExpStatSN current, so a ping with data finds the ping area busy until the echo of
the ping that holds it has reached the initiator. They cut the stream as it is queued and once a cycle, so
Data-Out sent after an R2T, SNACKs and answers to target pings are cut as well, although a PDU that leaves
the session's queue when the window opens may go out before its first cut. Each run prints the frames
received, the cycles a frame, the frames that follow the previous one with no idle cycle, and the share
of cycles in which the transmit port carried a beat. It reads the drop counters every 1000 cycles of the
traffic and prints the interval in which one first moved.

The ``event_backlog_*`` runs hold 128 events in the block, two per connection, while the firmware of the
interface document may not pop any of them before every connection has gone down. Firmware answers each
popped ``EVT_PEER_FIN`` with ``CONN_FIN`` and each down event with ``CONN_CLOSE`` and a table delete, as it
does in the other runs, so ``CONN_FIN`` reaches connections that are already down. A firmware that pops
nothing never answers a FIN, so no ``EVT_CLOSED`` can arise. The ACKs of a silenced initiator are lost in
the network model, which logs them as drops for the capture check.

The power run reads ``RegPowerStatus`` over APB every 8 to 10 cycles, 4000 samples under traffic and 4000 samples
after 60,000 idle cycles, and prints the fraction of samples in which each unit's clock was on. Once idle, no
unit but fw may have its clock on in any sample, because no queue holds work, keepalive is off and every
timer has been cancelled. fw is left out because the samples are its own APB accesses. Under traffic, every
unit other than timer and erl must show its clock on at least once, so a status register stuck at zero fails.
Each bit of ``RegPowerCtrl`` must then turn its unit's status bit on, and ``RegCtrl`` bit 2 all of them.

The statistics check reads every counter once traffic has ended and the network has been quiet for 30,000
cycles. The twelve drop counters and the AXI error counter must read zero, because the run injects no
impairment. Received and sent frames must equal the frames of the MAC receive driver and the MAC transmit
monitor (handshake and raw frames included), received and sent PDUs the PDUs the initiator sent and received
on its connections (Login Requests and Responses, commands, Data-Out and SNACKs alike), retransmissions the target segments that the window checker saw start
below the highest sequence number already sent, and digest errors the digests the run spoiled.

These figures were measured by the runs of ``make test``. ``multi/throughput_read`` reaches 25.45 Gb/s of SCSI
data (63 commands of 64 KiB in 506,898 cycles) and ``multi/throughput_write`` 24.46 Gb/s (63 commands in
527,508 cycles), both above the specification's 23 Gb/s. ``multi/command_rate`` reaches 695,313 commands a
second (534 commands in its window of 300,000 cycles) with no frame dropped. ``power_idle`` finds every unit but fw
with its clock off in all 4000 idle samples. Under traffic the clock is on in 99.8% of the samples for tcptx,
99.7% for dma, 27% for ctx, 13% for rxparse, 9% for tcprx and timer, 5 to 7% for pdurx, task and pdutx, and
never for erl.

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL over every run of ``make test`` and counts
the hits of the test plan's cover points. The section Coverage of the build document says how the figures are
formed and how known misses are listed. The target is 90% of the line points and 90% of the branch points of
every unit, every library cell and the whole RTL, and at least one hit of every cover point.

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in ``cw_toe_cover`` (``dv/sva/cw_toe_cover.sv``),
which is bound to ``cw_toe`` in every top-level test. It observes only the block's ports, the interfaces between
the units and the ports of task's Time2Retain timer. A few counters of its own (AXI bursts open at the ports,
R2Ts whose burst has not ended, deliveries since a connection's last header) give the context that a case needs.
Where the interfaces do not show a case whole, the point observes a necessary part of it, and the table says
what is left out. The four unlabeled cover points of ``cw_rxparse_checker`` are reported by file and line.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Observes
     - Test plan item
   * - ``cover_split_header_hole``
     - a header request of a connection after at least three deliveries of its stream (``rx_chunk`` with ``first``) and a reassembly drain read since its previous header
     - corner case: a PDU header split over three segments, one of them retransmitted into a hole
   * - ``cover_cmdsn_wrap``
     - a non-immediate command with CmdSN below 2^28 whose session's previous command had CmdSN at or above 0xF0000000
     - corner case: CmdSN wrap with a full window (the window fill is not observed)
   * - ``cover_snack_after_reassign``
     - a Data/R2T SNACK after a ``RECOVER_REASSIGN`` since reset
     - corner case: a SNACK for Data-In after task reassignment
   * - ``cover_zero_window_r2t``
     - a segment with a zero window while an R2T has been sent whose burst has not ended (``pdu_end`` of a final Data-Out)
     - corner case: a zero window while R2Ts are outstanding
   * - ``cover_header_digest_drop``
     - ``EVT_HEADER_DIGEST`` from erl for the connection of the last header digest error
     - corner case: a header digest error that drops the connection
   * - ``cover_drop_mac_error``
     - ``rxparse_drop`` with ``DROP_MAC_ERROR``
     - error: frame error flag
   * - ``cover_drop_ip_checksum``
     - ``rxparse_drop`` with ``DROP_IP_CHECKSUM``
     - error: bad checksum
   * - ``cover_drop_tcp_checksum``
     - ``rxparse_drop`` with ``DROP_TCP_CHECKSUM``
     - error: bad checksum
   * - ``cover_drop_runt``
     - ``rxparse_drop`` with ``DROP_RUNT``
     - error: runt
   * - ``cover_drop_oversize``
     - ``rxparse_drop`` with ``DROP_OVERSIZE``
     - error: oversize
   * - ``cover_drop_fragment``
     - ``rxparse_drop`` with ``DROP_FRAGMENT``
     - error: IP fragment
   * - ``cover_unmatched_frame``
     - a beat on ``fw_frame``
     - error: no offloaded connection
   * - ``cover_drop_store_full``
     - ``rxparse_drop`` with ``DROP_STORE_FULL``
     - error: frame store full
   * - ``cover_drop_fw_ring_full``
     - ``rxparse_drop`` with ``DROP_FW_RING_FULL``
     - error: firmware ring full
   * - ``cover_drop_out_of_window``
     - ``tcprx_drop`` with ``DROP_OUT_OF_WINDOW``
     - error: segment outside the window
   * - ``cover_drop_paws``
     - ``tcprx_drop`` with ``DROP_PAWS``
     - error: PAWS failure
   * - ``cover_rst_outside_window``
     - ``DROP_OUT_OF_WINDOW`` within 32 cycles of a segment with RST
     - error: RST outside the window
   * - ``cover_peer_rst``
     - ``EVT_PEER_RST`` from tcprx
     - error: RST with exact sequence
   * - ``cover_syn_offloaded``
     - a segment with SYN on an offloaded connection
     - error: RST or SYN inside the window (the window test is not observed)
   * - ``cover_ooo_limit``
     - ``tcprx_drop`` with ``DROP_OOO_LIMIT``
     - error: fifth out-of-order block
   * - ``cover_fin_above_hole``
     - a segment with FIN between a reassembly write and the end of the next drain
     - error: FIN above a hole or behind a drain
   * - ``cover_stop_with_reassembly``
     - a stop, drop or close command to tcprx in the same interval
     - error: connection stop with reassembly outstanding
   * - ``cover_retransmission_limit``
     - ``EVT_RETX_LIMIT`` from tcptx
     - error: retransmission limit
   * - ``cover_keepalive_limit``
     - ``EVT_KEEPALIVE`` from tcptx
     - error: keepalive limit
   * - ``cover_data_digest``
     - ``rx_error`` with ``RXERR_DATA_DIGEST``
     - error: data digest error
   * - ``cover_recovery_r2t_digest``
     - a recovery R2T from task after a ``RECOVER_DIGEST_ERROR``
     - error: data digest error, recovery R2T
   * - ``cover_recovery_r2t_gap``
     - a recovery R2T from task with no digest recovery pending
     - error: Data-Out beyond the end seen so far
   * - ``cover_command_discarded``
     - ``hdr_rsp`` with ``HDR_DISCARD``
     - error: CmdSN outside the window
   * - ``cover_format_error``
     - ``rx_error`` with ``RXERR_FORMAT`` or ``RXERR_UNEXPECTED``
     - error: protocol error in a PDU
   * - ``cover_task_protocol_error``
     - ``hdr_rsp`` with ``HDR_PROTOCOL_ERROR``
     - error: protocol error in a PDU
   * - ``cover_snack_level0``
     - erl reads a valid session at level 0 for a SNACK it received
     - error: SNACK at ERL 0
   * - ``cover_status_resent``
     - ``TXW_STATUS_RESEND`` or ``TXW_STATUS_REPLAY`` work
     - error: Status SNACK answered
   * - ``cover_data_in_resent``
     - ``TXW_DATA_RESEND`` work
     - error: Data/R2T SNACK answered for a READ
   * - ``cover_snack_rejected``
     - a Reject with reason 0x04 from erl after a SNACK on ``rx_error``
     - error: a SNACK that cannot be answered
   * - ``cover_rdata_resent``
     - ``TXW_DATA_RESEND`` work from task with the R-Data mark
     - error: R-Data SNACK answered
   * - ``cover_dropped_without_axi_error``
     - ``EVT_DROPPED`` from erl with no AXI error since reset
     - connection down: a drop by firmware (``RegErlCmd`` kind 1) or a session abort
   * - ``cover_task_set_full``
     - ``hdr_rsp`` with ``HDR_TASK_SET_FULL``
     - error: ITT table full
   * - ``cover_check_condition``
     - status 0x02 in Data-In or status work from task
     - error: backend error completion (also reached by a digest error at ERL 0)
   * - ``cover_axi_error_connection``
     - ``dma_error`` in a per-connection or per-task region
     - error: AXI error in a per-connection or per-task region
   * - ``cover_axi_error_backend``
     - ``dma_error`` in a backend ring or doorbell region
     - error: AXI error on a backend ring or doorbell
   * - ``cover_axi_error_event``
     - ``EVT_AXI_ERROR`` from erl
     - error: AXI error in a per-connection region
   * - ``cover_connection_down``
     - ``RECOVER_CONN_DOWN`` from erl
     - error: connection down
   * - ``cover_time2retain_expired``
     - an expiry taken from task's Time2Retain timer (``u_task.u_orphan``)
     - error: Time2Retain run out
   * - ``cover_task_reassigned``
     - ``RECOVER_REASSIGN`` from erl
     - error: TASK REASSIGN, level 2
   * - ``cover_snack_data_r2t``
     - a SNACK of type 0 on ``hdr_req`` or ``rx_error``
     - SNACK type Data/R2T
   * - ``cover_snack_status``
     - a SNACK of type 1
     - SNACK type Status
   * - ``cover_snack_data_ack``
     - a SNACK of type 2
     - SNACK type DataACK
   * - ``cover_snack_rdata``
     - a SNACK of type 3
     - SNACK type R-Data
   * - ``cover_error_level0``
     - a Data-Out data digest error reaches its task (``RECOVER_DIGEST_ERROR``) in a session at level 0
     - recovery level 0
   * - ``cover_error_level1``
     - the same at level 1
     - recovery level 1
   * - ``cover_error_level2``
     - the same at level 2
     - recovery level 2
   * - ``cover_reset_quiesced``
     - ``rst_n`` falls with no AXI burst open at the ports, after traffic
     - reset after a quiesce
   * - ``cover_reset_mid_traffic``
     - ``rst_n`` falls with an AXI burst open
     - reset in mid-traffic
   * - ``cover_apb_after_reset``
     - ``psel`` in the first cycle after ``rst_n`` rises
     - access in the first cycle after reset
   * - ``cover_frame_after_reset``
     - ``s_axis_rx_tvalid`` in the first cycle after ``rst_n`` rises
     - access in the first cycle after reset
   * - ``cover_mac_rx_backpressure``
     - ``s_axis_rx_tvalid`` without ``s_axis_rx_tready``
     - backpressure, MAC receive
   * - ``cover_mac_tx_backpressure``
     - ``m_axis_tx_tvalid`` without ``m_axis_tx_tready``
     - backpressure, MAC transmit
   * - ``cover_axi_aw_backpressure``
     - ``m_axi_awvalid`` without ``m_axi_awready``
     - backpressure, AXI AW
   * - ``cover_axi_w_backpressure``
     - ``m_axi_wvalid`` without ``m_axi_wready``
     - backpressure, AXI W
   * - ``cover_axi_b_backpressure``
     - ``m_axi_bvalid`` without ``m_axi_bready``
     - backpressure, AXI B
   * - ``cover_axi_ar_backpressure``
     - ``m_axi_arvalid`` without ``m_axi_arready``
     - backpressure, AXI AR
   * - ``cover_axi_r_backpressure``
     - ``m_axi_rvalid`` without ``m_axi_rready``
     - backpressure, AXI R
   * - ``cover_apb_wait``
     - ``psel`` and ``penable`` without ``pready``
     - backpressure, APB

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` leaves out the bodies of the constant functions that only compute localparams.
Verilator evaluates them during elaboration, so no run can reach their coverage points. Every such point is
checked to have no hit.

.. list-table::
   :header-rows: 1

   * - File
     - Functions
     - Used for
   * - ``rtl/lib/cw_crc32c.sv``
     - ``update_matrix``
     - ``Matrix``
   * - ``rtl/lib/cw_sram_1p.sv``, ``rtl/lib/cw_sram_1r1w.sv``
     - ``shape_depth``, ``shape_width``, ``shape_cost``, ``cheapest_shape``
     - ``Shape``, ``MacroDepth``, ``MacroWidth``
   * - ``rtl/fw/cw_fw_irq.sv``
     - ``group_table``
     - ``GroupSources``
   * - ``rtl/rxparse/cw_rxparse_hash.sv``
     - ``seed_crc``, ``key_masks``
     - ``SeedCrc``, ``KeyMasks``

Nothing else is excluded. The assertions are in the bound checkers under ``dv/sva``, so the RTL has no
assertion-only code. Code behind ```ifdef SYNTHESIS`` is compiled only in the two macro tests of
``dv/lib`` (``cw_sram_1p_macros`` and ``cw_sram_1r1w_macros``), which define ``SYNTHESIS`` and so measure the macro
wrappers. Elsewhere that code is not compiled and has no coverage point. In the clock gate it is a single cell
instance without a statement. A file of declarations only (the interfaces in ``rtl/if``) has no coverage point
and forms no row. Verilator puts no coverage point into continuous assignments, apart from the branches of a
``?:`` operator, nor into the functions of a package, so the functions of ``cw_pkg`` and of the unit packages
are not measured and the target reports each such file.

Results
~~~~~~~

A complete ``make coverage`` of this version has not been run. On a machine shared with other jobs, with
``JOBS=4``, the library, unit and ``env_smoke`` tests built and ran with coverage in 15 minutes, and all 108 of
their runs passed. The five other top-level tests (``erl``, ``fw_regs``, ``loss``, ``multi``, ``top``) did not
build within the build limit of 1,200 s under a load average above 40, and a second build with a longer limit
was stopped unfinished. So no run has counted the cover points of ``cw_toe_cover`` yet, and
``dv/known_coverage_misses.txt`` has no entry, because its figures must come from a complete run.

Afterwards ``top`` was built with ``cw_toe_cover`` and ran ``top/reset_quiesce`` and ``top/reset_mid_traffic``,
which passed. In these two runs ``cover_reset_quiesced`` was hit once (in ``reset_quiesce``),
``cover_reset_mid_traffic`` and ``cover_apb_after_reset`` once in each run, and ``cover_mac_rx_backpressure``,
``cover_mac_tx_backpressure``, ``cover_apb_wait`` and ``cover_unmatched_frame`` many times.
``cover_frame_after_reset`` and the five AXI backpressure points had no hit.

The table gives the figures of the runs that did finish, together with ``multi/throughput_read`` and
``multi/throughput_write`` from a coverage build of the same RTL without ``cw_toe_cover``. They show what the
unit tests reach and are not the target's figures. In the same data the cover points 161 and 162 of
``cw_rxparse_checker`` (frame store full, firmware ring full) had no hit, and 159 and 160 had 1,697 and 32.

.. list-table::
   :header-rows: 1

   * - Row
     - Line points
     - Lines
     - Branch points
     - Branches
   * - ``ctx``
     - 15 of 16
     - 93.8%
     - 36 of 36
     - 100.0%
   * - ``dma``
     - 31 of 32
     - 96.9%
     - 79 of 88
     - 89.8%
   * - ``erl``
     - 43 of 59
     - 72.9%
     - 63 of 88
     - 71.6%
   * - ``fw``
     - 188 of 239
     - 78.7%
     - 131 of 148
     - 88.5%
   * - ``pdurx``
     - 162 of 166
     - 97.6%
     - 268 of 278
     - 96.4%
   * - ``pdutx``
     - 147 of 164
     - 89.6%
     - 219 of 252
     - 86.9%
   * - ``rxparse``
     - 118 of 136
     - 86.8%
     - 260 of 316
     - 82.3%
   * - ``task``
     - 193 of 215
     - 89.8%
     - 430 of 478
     - 90.0%
   * - ``tcprx``
     - 153 of 153
     - 100.0%
     - 239 of 240
     - 99.6%
   * - ``tcptx``
     - 325 of 348
     - 93.4%
     - 669 of 740
     - 90.4%
   * - ``timer``
     - 67 of 67
     - 100.0%
     - 67 of 68
     - 98.5%
   * - ``top``
     - 1 of 1
     - 100.0%
     - 2 of 2
     - 100.0%
   * - ``lib/cw_arbiter``
     - 7 of 7
     - 100.0%
     - 4 of 4
     - 100.0%
   * - ``lib/cw_clock_gate``
     - 1 of 1
     - 100.0%
     - 2 of 2
     - 100.0%
   * - ``lib/cw_crc32c``
     - 4 of 4
     - 100.0%
     - 2 of 2
     - 100.0%
   * - ``lib/cw_csum``
     - 4 of 4
     - 100.0%
     - 2 of 2
     - 100.0%
   * - ``lib/cw_fifo``
     - 10 of 10
     - 100.0%
     - 27 of 28
     - 96.4%
   * - ``lib/cw_sram_1p``
     - 3 of 3
     - 100.0%
     - 10 of 10
     - 100.0%
   * - ``lib/cw_sram_1r1w``
     - 3 of 3
     - 100.0%
     - 10 of 10
     - 100.0%
   * - ``rtl``
     - 1475 of 1628
     - 90.6%
     - 2520 of 2792
     - 90.3%

Formal proofs
-------------

``make formal`` proves properties of the library cells, of task's free list and session window, of dma's read
return path and of the timer wheel with SymbiYosys (see the build document, section Formal proofs). Each proof
has a harness in ``dv/formal/<proof>/`` that instantiates the unit at a small size, holds reset in the first
cycle and drives every other input freely, unless an assumption below says otherwise. Yosys's ``read_slang``
accepts only immediate assertions or a clocked ``assert property`` of one expression, so the harnesses state
their properties as immediate assertions. The same properties are concurrent assertions in the bound checkers,
which run in every simulation that includes the unit: ``cw_fifo_checker``, ``cw_arbiter_checker``,
``cw_task_free_list_checker``, ``cw_task_window_checker``, ``cw_dma_read_client_checker`` and
``cw_timer_checker``.

The proofs of the library cells and of the free list are unbounded. The checks of the session window, the read
return path and the timer are bounded. They show that no trace of up to the stated number of cycles from reset
breaks a property, and say nothing about longer traces. An unbounded proof of the read return path with 4 slots
was tried with ``abc pdr``, which gave no result in more than 7 minutes. Unbounded proofs of these units would
need helper assertions on their state, as the free list proof has.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Property
     - Engine and bound
     - Run time
   * - ``fifo/flops_depth3``, ``fifo/flops_depth4``
     - ``cw_fifo``, 4 bits wide, 3 and 4 words deep, so the words are in flops
     - A reference queue takes every accepted word. The head word equals the queue's oldest word whenever
       ``pop_valid`` is high, ``pop_valid`` is high exactly when the queue holds a word, ``count`` equals the
       queue's length and ``push_ready`` is high exactly when it is below the depth. So no word is lost,
       duplicated, reordered or changed.
     - ``abc pdr``, unbounded
     - 521 s and 540 s
   * - ``fifo/ram_depth4``
     - ``cw_fifo``, 1025 bits wide and 4 words deep, so the words are in the RAM behind its two-word output
       stage
     - as above. Only the low 2 bits of each word are free and the others are tied to zero, and
       ``cw_sram_1r1w`` is replaced by a model that stores those 2 bits with the wrapper's one-cycle,
       read-before-write timing (``cw_sram_1r1w_narrow.sv``)
     - ``smtbmc`` with Yices, k-induction of depth 2, unbounded
     - 134 s
   * - ``fifo/ram_depth4_one_output``
     - ``cw_fifo`` as above with a one-word output stage
     - as above, except that ``pop_valid`` is low in the cycle after a pop that left a word behind
     - ``smtbmc`` with Yices, k-induction of depth 2, unbounded
     - 9 s
   * - ``arbiter/count4``, ``arbiter/count5``
     - ``cw_arbiter`` with 4 and 5 requesters
     - The grant is one-hot and goes to a requester, ``grant_valid`` is high exactly when a request is,
       ``grant_index`` names the granted requester, and a requester that holds its request sees at most
       Count - 1 grants to others before its own
     - ``abc pdr``, unbounded
     - 3 s and 3 s
   * - ``free_list``
     - ``cw_task_free_list`` with 8 entries
     - An entry handed out (``take`` with ``available``) is not in use, no push into the list is refused, and
       once the list is loaded the free and the used entries add up to the entry count
     - ``smtbmc`` with Yices, k-induction of depth 3, unbounded
     - 45 s
   * - ``cmdsn/bmc``, ``cmdsn/cover``
     - ``cw_task_window`` with ``cw_task_pick`` and its RAMs, reduced size (``CW_SIZE_REDUCED``, 32 tasks,
       4 sessions), one session
     - Every ``ENG_DELIVER`` request carries the task of the session's next CmdSN, counted from the session's
       ``initial_cmd_sn``, and every request that submits a task (``ENG_SUBMIT``, or ``ENG_DELIVER`` with
       ``submit``) carries the task of the next CmdSN to submit. Such a task must be one the harness saw
       allocated and not yet submitted. The cover task reaches a delivery, an ``ENG_SUBMIT`` and a second
       submission.
     - ``smtbmc`` with Bitwuzla, bounded, depth 12. Cover with the same engine, depth 20
     - 365 s and 364 s
   * - ``dma_read/bmc``, ``dma_read/cover``
     - ``cw_dma_read_client`` with 2 slots of bursts of up to 2 beats (reduced ``cw_dma_pkg``) and its
       4-word output FIFO
     - A new burst takes only an AXI ID that has no burst open and no retry waiting, and a retry reissues only
       an ID that waits for one. The harness numbers each allocation and puts its slot, the allocation's
       parity and the beat index into the low data bits of every R beat, so every beat returned must carry
       the identity of the oldest burst still open and the next beat index, with its tag and ``last``. No
       beat is therefore lost, duplicated, reordered or taken from a slot that was reused too early. The unit
       stays busy while a burst is open. The cover task reaches a full burst, a retried burst and a reused
       slot.
     - ``abc bmc3``, bounded, depth 11. Cover with ``smtbmc`` and Bitwuzla, depth 20
     - 17 s and 6 s, run alone (see below)
   * - ``timer``
     - ``cw_timer`` with its time base, reduced size (8 connections, 32 timers), the wheel at its full 3 levels
       of 256 slots
     - For one timer chosen freely, an expiry comes only while the last command to reach it armed it and it
       has not fired since, and never before that command's time plus its delay. A timer therefore fires at
       most once per arm, not after a cancel and not at the deadline of an arm that a later command
       replaced.
     - ``abc bmc3``, bounded, depth 12
     - 79 s

The free list proof reads a reduced ``cw_pkg`` that declares only ``TaskCount`` (8), ``TaskWidth`` and
``task_t``, because the real package fixes 256 entries. The harness releases only entries in use, never the
entry handed out in the same cycle, and takes entries only once the list is loaded (``ready``), as the task
unit's allocation enable requires. ``cw_task_free_list_checker`` checks each of these in simulation. The
induction holds only with helper assertions on the free list's state: every entry is in exactly one place (in
the list's words between its read pointer and its count, in use, or still to be loaded), the write pointer is
the read pointer plus the count, and the count equals the load index while the list is loaded. The induction
of the RAM form of the FIFO likewise holds only with helper assertions on its state: the RAM's write pointer is
its read pointer plus its count, the FIFO's count is the sum of the RAM's count, the output stage's count and
the read in flight, at most two words are in the output stage or in flight, and every word in the output stage,
in the RAM read register and in the RAM equals the reference queue's word at its place.

The session window check replaces ``cw_task_itt`` with a model that answers from the low bits of the header's
ITT, because the table only steers the lookups. It ties the header session to 0 and its TSIH to 0,
and drives session starts of session 0 with TSIH 0 and a free quota, so the session starts once. The window
is capped at the ring's 64 slots by the start itself. The engine's events are limited to
``SESS_COMMIT`` for a slot the harness saw allocated and not yet committed, and ``SESS_GO`` for a slot
delivered and not yet let go. An entry taken from the free list is one the harness does not hold, and the
free count and the retention lists are free inputs. ``RELEASE``, ``FREE`` and
retain events, Data-Out and SNACK headers and a second session are not exercised by the check.
``cw_task_window_checker`` checks the same order for every session and every event in simulation.

The read return check replaces ``cw_dma_splitter`` with a pass-through that offers each harness request as
one burst, with the address and connection at zero and a 2-bit tag, and replaces ``cw_sram_1r1w`` with a model
that keeps the low 5 bits of each beat (``cw_sram_1r1w_narrow.sv``). R beats come only on an open ID, each
burst brings exactly its length plus one beats with ``last`` on the final one, the arbiter takes a burst only
while ``ar_valid`` is high, and a report is taken only while one is offered. ``cw_dma_read_client_checker``
compares the full data of every beat at the real size in simulation.

The timer check keeps the clock rate fixed after reset and the producers' delays below 2\ :sup:`30` µs, as
``cw_timer_checker`` checks. A bound of 12 cycles does not reach a timer that is placed in a wheel slot and
then fires from it. Going by the engine's states, that takes at least 16 cycles after its command is taken.
The check therefore covers the command path, the cancel and re-arm races with the expiry register and a timer
that is due when it is placed. A timer that fires from a slot is held to the same rules only by
``cw_timer_checker`` in simulation, and no check shows that an armed timer fires at all.

The times of ``cmdsn`` and ``timer`` come from one ``make formal JOBS=2`` run of 1,913 s on a machine with no
free memory left. Both ``dma_read`` tasks ran out of ``FORMAL_TIMEOUT`` in that run before their model was
prepared, so the target failed with 9 proofs passed and 2 failed. ``python3 scripts/formal.py dma_read`` run
just after it passed both tasks in 18 s. The same run gave 446 s, 462 s and 197 s for the three FIFO proofs,
2 s and 3 s for the arbiter and 64 s for the free list. The time of ``fifo/ram_depth4_one_output`` comes from
``python3 scripts/formal.py 'fifo/ram_depth4*'``, which ran the two RAM proofs one after the other on a shared
machine and gave 77 s for ``fifo/ram_depth4``. The two flop proofs then passed in 4 s and 6 s when run alone.

The table's run times of the library cells and the free list are wall-clock times of an earlier
``make formal JOBS=2`` run on a shared machine whose load average was above 50 on 8 cores. That run took 583 s, for which ``time`` reported 46 s of user time, and
``fifo/ram_depth4`` still failed its induction in it. Its time is that of a run of the proof alone after its
last helper assertion was added. At a load average near 11 the two ``abc pdr`` proofs of the FIFO took 18 s and
38 s.

Four proofs were run once against a planted fault in a copy of the RTL, and none passed. ``arbiter/count4``
with a pointer that never moves and ``fifo/flops_depth4`` with a pointer that wraps one word early failed an
assertion. ``free_list`` with a load that stops at index 3 and ``fifo/ram_depth4`` with the bypass word written
to the wrong output register ended with an undecided induction, because the base case of depth 2 or 3 is too
short to reach the fault.

The three bounded checks were run in the same way against planted faults, each in a copy of the RTL. Every
run but one failed an assertion:

.. list-table::
   :header-rows: 1

   * - Check
     - Planted fault
     - Failed assertion
     - Step
   * - ``dma_read/bmc``
     - a burst is offered while its slot is still busy (``ar_valid`` without ``!slot_busy_q[allocate_q]``)
     - an ID handed out while in use
     - 3
   * - ``dma_read/bmc``
     - a burst ends one beat early at the output (``head_end`` at ``head_len - 1``)
     - an ID handed out while in use, because the slot was freed with a beat still to come
     - 5
   * - ``dma_read/bmc``
     - the output beat index never advances inside a burst
     - a returned beat with the wrong identity
     - 6
   * - ``timer``
     - a command no longer clears a pending expiry of its timer
     - an expiry of a timer that is not armed
     - 6
   * - ``timer``
     - a timer counts as due one microsecond before its deadline (``op_delta_q <= 1``)
     - an expiry before the deadline
     - 6
   * - ``cmdsn/bmc``
     - the ring delivers from the slot after ``exp`` (``deliver_slot`` plus 1)
     - a delivered task with the wrong CmdSN
     - 8
   * - ``cmdsn/bmc``
     - the ring submits from the slot after the oldest delivered one (``submit_slot`` plus 1)
     - none, the check passed at depth 12
     - none

The submit fault shows only once a session holds two delivered commands that wait for their data and the
younger one is let go first. Going by the window's steps, that needs more than 12 cycles from reset, so
``cmdsn/bmc`` cannot catch it at its depth. ``cw_task_window_checker`` checks the same order in simulation but
was not run against this fault.

Mutation check
--------------

``make mutants`` applies each row of the mutant table to a copy of the RTL and runs the row's test against it
(see the build document, section Mutants). Every unit is enabled, so it runs all 31 rows. In the last full
run (``.ci/run`` on a clean clone, 8 rows at a time, 913 s), 26 rows were killed, M01 and M07 survived as
waived equivalents, and M36, M39 and M40 survived as listed known survivors, with no error. M38 is killed by
``task/seed1``, which compares the task unit's answers with the context mirror and sees a firmware request
leave while the image of its task still reads ``TASK_ORDERING``. M36, M39 and M40 were also run alone against
``top/corpus_lanes`` and survive it.

.. list-table::
   :header-rows: 1

   * - Rows
     - Catching test
     - Result
   * - M01, M37, M38
     - ``task/seed1``
     - M37 and M38 killed, M01 waived
   * - M04, M06, M15
     - ``tcprx/seed1``
     - killed
   * - M07, M08, M09
     - ``timer/short``
     - M08 and M09 killed, M07 waived
   * - M10, M11, M35
     - ``pdurx/seed2``, ``pdurx/seed1``
     - killed
   * - M13, M16
     - ``ctx/seed1``
     - killed
   * - M19, M36, M39, M40
     - ``top/corpus``
     - M19 killed, the others known survivors
   * - M20
     - ``tcptx_macpack/steady``
     - killed
   * - M21, M22, M26, M28
     - ``top/rw_v4_digests``
     - killed. M22 by the ACK and TSecr watch of the initiator model
   * - M23
     - ``pdutx_ack/seed2``
     - killed
   * - M24
     - ``top/rw_r2t_solicited``
     - killed
   * - M27
     - ``top/random_seed1``
     - killed
   * - M30
     - ``erl/session_abort``
     - killed
   * - M31, M32
     - ``top/reset_quiesce``
     - killed
   * - M33
     - ``top/rw_datain_64k``
     - killed
   * - M34
     - ``erl/status_snack_then_digest``
     - killed

M20 and M23 survive their top-level runs. M20 leaves the byte just above the count of a chunk in the MAC packer,
which the MAC stage always drives with zero, so only ``tcptx_macpack`` sees it. M23 withdraws a release that
waits for ``done_ready``, which ``pdutx_ack`` fails. M22 stops the record of the last ACK sent, so TS.Recent stops
moving and the TSecr check of ``cw_tb_ack_watch`` fails. M30 loses the session abort, M33 clears bits 23:16 of
DataSegmentLength, which only a data segment of 64 KiB or more shows, and M34 turns the next receive error after
a Status SNACK replay into a replay. The known-issues list describes the three known survivors.

Coverage of the design review
-----------------------------

.. list-table::
   :header-rows: 1

   * - Row
     - Covered by
   * - 7, 16
     - ``reset_mid_traffic`` (reset with backend commands outstanding, AXI port reset, stale completions with
       the old epoch) and ``reset_quiesce``
   * - 10, 11
     - ``perf``, 64 samples for a Command PDU that ends its segment and 64 with a second Command PDU behind it
       in its segment, on four connections, ``perf_command_pair`` and its variants for both Command PDUs of
       such a segment, and ``perf_mid_segment`` for one followed by 1000 bytes in its segment
   * - 13, 19 (in part)
     - ``corpus``: an RST outside the window gets no answer, a RST or SYN inside the window and an
       out-of-window or old-timestamp segment get an ACK with the current numbers
   * - 14, 20
     - partly by ``random_digest_errors`` (Data-Out only). A digest error on immediate data and the retry with
       the same CmdSN are not built yet.
   * - 18
     - loss runs ``sack_mtu`` and ``sack_mtu_jumbo`` (full-sized Data-In while the block holds a receive hole),
       with the network model's MTU check on every frame
   * - 5
     - loss runs ``paws_half_range`` and ``paws_wrap`` (time base moved near the crossing by the testbench)
   * - 9
     - loss runs ``lead_busy_port`` and ``lead_busy_port_seed162`` (no lead segment while the port is busy)
   * - 12
     - loss run ``drain_8conn``
   * - 2, 3, 4, 8, 14, 19, 20
     - the runs of the section Design review and protocol model scenarios
   * - 2 (several connections), 9, 17
     - ``multi/ordering`` and ``multi/allegiance``, ``multi/command_rate``, ``multi/idle_sessions`` (section
       Multi-connection test)
   * - 1 (in part)
     - ``multi/idle_sessions``: ERL 2 sessions whose retained entries fill their quota and who then fall
       silent must get through a full window again
   * - 1
     - ``erl/credit_deadlock``: ERL 1 sessions that hold the whole pool go quiet and must be asked for
       ExpStatSN by a NOP-In with a Target Transfer Tag
   * - 6
     - ``erl/drop_read_smaller_segment`` (section Error recovery runs)
   * - 15
     - ``erl/drop_reuse`` (section Error recovery runs)
   * - 16
     - ``erl/backend_reset`` (old READ data written before the drained bit, old completions while new
       WRITEs use the same entries)
   * - 21 to 26
     - ``erl/ping_reserved``, ``erl/immediate_reserve`` (rows 22 and 24), ``erl/reassign_full``,
       ``erl/drop_text`` and ``erl/reject_snack`` (section Error recovery runs)

Open failures
-------------

The runs that ``dv/known_failures.txt`` lists fail with the reasons given there. Runs are named as
test/run.
