PDU receive (cw_pdurx)
~~~~~~~~~~~~~~~~~~~~~~

cw_pdurx turns each connection's in-order byte stream into iSCSI PDUs. It finds PDU
boundaries across chunk edges, collects the BHS, checks the CRC32C header and data digests,
places Data-Out, immediate data and the data and headers of requests for firmware in the task
buffer, places Login Requests in the connection's login slot and the data of immediate pings in its
ping area, and tells task and erl what it has
seen.

The unit is a pipeline of three stages, all of which advance together:

#. The parse stage holds the state of the connection whose chunk is being read. Each cycle it
   cuts the head beat at the end of the current phase and passes the bytes of that phase on.
#. The check stage folds the bytes into the running CRC (cw_crc32c, 8 bytes a cycle at any
   byte offset), merges BHS bytes into the header register, checks digests, and runs the header
   dispatch that talks to task.
#. The place stage computes the DRAM address, realigns the bytes to 16-byte DRAM beats with
   strobes, groups the beats into write requests, and releases PDU ends and stops once the
   writes before them have completed.

Parsing
^^^^^^^

A PDU is read as a sequence of phases: BHS (48 bytes), AHS (TotalAHSLength words), header
digest, data, pad, data digest. A phase of length zero is skipped. The digests are present when
the connection's ``header_digest`` or ``data_digest`` flag is set, and the data digest only
when DataSegmentLength is not zero (RFC 7143, section 13.1). The pad is the 0 to 3 bytes that
bring the data segment to a multiple of 4, and it is covered by the data digest.

A beat is consumed in one cycle while it stays inside one phase. A phase that ends inside a
beat costs one extra cycle for the rest of the beat, so a PDU costs at most 5 extra cycles. A
header that ends inside its chunk costs the round trip to task (see below).

Digests are checked without storing the received digest. The CRC runs over the digest bytes as
well, and the register then holds the residue 0xB798B438 when the digest is right. The digest
is sent least significant byte first, as in the CRC examples of RFC 3720, appendix B.4. The CRC
is reseeded with all ones after each header and at the end of each PDU.

Context
^^^^^^^

The parser context of each connection lives in the PDU receive table of ctx, which pdurx owns.
It is read when a chunk's first beat enters the unit and written back after the chunk's last
byte, so a header split over any number of chunks resumes exactly. The context queue holds up
to four chunk starts ahead of the parser. A chunk that follows a chunk of the same connection
is not read at all. The parser keeps its state and continues. Any other chunk is read from ctx.
When a write-back is issued, every queued entry of the same connection takes the written value,
because its read may have been issued before the write. Writes leave the unit ahead of reads,
so no read issued later can pass them.

A context read takes a few cycles, so the parser can wait at the start of a chunk while the
input FIFO fills behind it. The input FIFO holds 16 beats, enough to cover a context read
that waits behind a write-back. Once the FIFO has filled to that depth, the next chunk's
context is ready when the current chunk ends, and a change of connection costs the input no
cycle.

The table holds the fields of ``pdu_rx_ctx_t``. pdurx also keeps the connection settings in the
9 bits the package leaves reserved.

.. list-table:: Parser context
   :header-rows: 1

   * - Field
     - Use
   * - ``bhs``
     - BHS bytes received so far, in wire order
   * - ``phase``, ``remaining``, ``bhs_count``
     - current phase, bytes left in it, BHS bytes received
   * - ``crc``
     - running CRC register (not inverted)
   * - ``dest``, ``task_index``, ``task_valid``
     - where the current data segment goes and the task it belongs to
   * - ``buffer_offset``
     - next byte's offset in the task buffer
   * - ``control_offset``
     - next byte's offset in the connection's 32 KiB control area
   * - ``session``, ``header_digest``, ``data_digest``
     - copied from the connection configuration at CONN_OPEN (reserved bits)
   * - ``format_error``, ``end_wanted``
     - the current PDU ends with commit = 0, and it produces a ``pdu_end`` (reserved bits)

Headers and task
^^^^^^^^^^^^^^^^

After a header and its digest have passed, pdurx sends the header to task and waits for the
answer before it reads further bytes of that connection. How the other connections fare depends
on where the header ends:

* A header that ends its chunk is parked. The parser goes on with the next chunk at once, and
  chunks of other connections flow while task decides. A later chunk of the parked connection
  waits at the head of the input until the answer has been applied, and so does a stop of that
  connection.
* A header with more bytes of its chunk behind it holds the parser, and with it every
  connection, until the answer arrives, because those bytes are ahead of all others in the
  input FIFO.

The check stage copies each dispatched header into its own register, apart from the running BHS
and CRC registers that every chunk load overwrites. When the answer to a parked header
arrives, the check stage writes the resolved context (phase, data length, destination, task,
offsets and the BHS) to the connection's context in one cycle, ends a PDU without data at once,
and clears the connection's wait bit. Queued context entries of that connection take the
written value like any write-back. When the parser has read no other chunk since the park,
the answer is applied to its state as well, so a chunk that continues the parked connection
still needs no context read.

The dispatch holds one header at a time. A second header, or the end of a PDU with a data digest,
waits in the check stage until the first header is answered, while data runs of other
connections go on. The header record of a request for firmware, the wait before an error report and the
release of a parked header each take over the place stage input for their cycles. They start only when no
placement group is open, and runs continue until the open group is flushed, because the place
stage merges a group into shared partial beats. A stop of any connection closes the open group,
possibly after its last beat has been queued, so the write port marks the final beat of each DMA
request (``last``) from the request's beat count rather than from the queued beat.

.. list-table:: Dispatch by opcode
   :header-rows: 1

   * - Opcode
     - Action
   * - SCSI Command
     - ``hdr_req`` with ``HDR_COMMAND``
   * - Data-Out
     - ``hdr_req`` with ``HDR_DATA_OUT``
   * - NOP-Out, Text, Task Management, Logout
     - ``hdr_req`` with ``HDR_NON_SCSI``. A NOP-Out that answers a NOP-In (ITT 0xFFFFFFFF) is
       sent too, so its ExpStatSN reaches task. task is expected to discard it.
   * - Login Request
     - ``hdr_req`` with ``HDR_NON_SCSI`` and ``immediate`` = 1, whatever the I bit says
   * - Data/R2T SNACK or DataACK whose BegRun and RunLength fit 16 bits
     - ``hdr_req`` with ``immediate`` = 1 and CmdSN holding BegRun in bits 31:16 and RunLength in bits
       15:0, of kind ``HDR_SNACK`` (task finds the task by ITT) or, for a DataACK, ``HDR_DATA_OUT``
       (task finds it by Target Transfer Tag). task answers ``HDR_DISCARD`` or ``HDR_PROTOCOL_ERROR``.
       The ``pdu_end`` keeps kind ``HDR_SNACK``
   * - any other SNACK
     - ``rx_error`` with ``RXERR_SNACK``, no ``hdr_req``, data discarded
   * - any other opcode
     - ``rx_error`` with ``RXERR_FORMAT``, data discarded, no ``pdu_end``

The header request carries the connection's session, the I bit, CmdSN (bytes 24 to 27), ITT,
TTT and the BHS. The I bit of a Data-Out is passed as 0, because task takes an immediate lookup for a
SNACK. AHS bytes are covered by the header digest but are not passed on.

The answer ``hdr_rsp`` decides where the data segment goes.

.. list-table:: Placement by verdict
   :header-rows: 1

   * - Verdict
     - Command and Data-Out
     - Non-SCSI request
   * - ``HDR_ACCEPT``
     - data at the task buffer plus offset
     - data at the task buffer from offset 0, 64-byte record at offset ``data_limit``. A Login
       Request instead has its record at the start of the login slot and its data at ``data_addr``
       (login slot + 64)
   * - ``HDR_TO_FIRMWARE``
     - as ``HDR_ACCEPT``, and a Command PDU also gets the record at offset ``data_limit``
     - not given
   * - ``HDR_DISCARD``, ``HDR_TASK_SET_FULL``
     - data discarded
     - data discarded
   * - ``HDR_PROTOCOL_ERROR``
     - data discarded, ``RXERR_FORMAT``
     - data discarded, ``RXERR_FORMAT``
   * - ``HDR_TOO_MANY_IMMEDIATE``
     - data discarded, ``RXERR_IMMEDIATE``
     - data discarded, ``RXERR_IMMEDIATE``
   * - ``HDR_HEADER_TO_FIRMWARE``
     - not given
     - the PDU ends at once and its BHS is parked until fw takes it on ``fw_header`` (an immediate
       request without data). If the connection's place for the request is taken,
       ``RXERR_IMMEDIATE`` and the PDU ends with commit = 0
   * - ``HDR_PING``
     - not given
     - data at ``data_addr`` (the ping area, control area + 16 KiB), no record. The PDU ends as a
       ping, also when its data is discarded

The task buffer address is computed from ``task_index`` (``task_buffer_base`` plus the index
shifted by ``task_buffer_shift``), and ``data_addr`` must equal it. The checker asserts this.
The offset is 0 for immediate data and the Buffer Offset for Data-Out. The record holds the 48
BHS bytes and 16 zero bytes. task gives a ``data_limit`` of the buffer size less 64 for a request
for firmware, so the record sits in the last 64 bytes of the buffer, 8192 for a Login Request,
whose slot starts at ``control_base`` + c x 32 KiB, and 16384 for a ping in the ping area. ``data_addr`` of ``HDR_PROTOCOL_ERROR`` is not
used. pdurx checks that offset plus DataSegmentLength does not exceed ``data_limit``. If it does,
the data is discarded, ``RXERR_FORMAT`` is reported and the PDU ends with commit = 0.

Every PDU except a Login Request is also checked against the target's MaxRecvDataSegmentLength
(``conn_cfg_t.target_max_recv_dsl``). pdurx keeps that value for each connection in a 64 x 24
``cw_sram_1r1w`` macro, written at ``CONN_OPEN`` and ``CONN_UPDATE``, reads it as the header is
dispatched and compares the DataSegmentLength in the next cycle. A longer data segment is treated
as a failed limit check whatever the verdict: the data is discarded, ``RXERR_FORMAT`` is reported
(so erl sends a Reject with reason 0x04) and the PDU ends with commit = 0. A SNACK with such a data
segment is reported as ``RXERR_FORMAT`` instead of ``RXERR_SNACK``. A Login Request is bounded by
the 8192 bytes of its slot, the limit RFC 7143 sets for the login phase.

The answer is judged in the cycle it arrives. The limit sum is formed while the request waits, so a
parked Command PDU without data is released in the cycle after its answer, and its ``pdu_end`` follows
through the place stage.

Requests for firmware
^^^^^^^^^^^^^^^^^^^^^

An immediate Text, Task Management or Logout request without data that task answers with
``HDR_HEADER_TO_FIRMWARE`` is ended at once and only its header waits for fw. The check stage writes
its BHS and session to a park table of 128 entries (``cw_sram_1r1w``), which gives every connection
one place for a Task Management request and one for a Text or Logout request, the two immediate
requests that RFC 7143 (section 4.2.2.1) asks a target to accept on a connection. A bit per place
marks it taken. The request is then released or resolved like any answer without data: its
``pdu_end`` (commit = 1, task_valid = 0) leaves through the place stage, the context is written back,
the connection's wait bit clears and its later chunks go on. Nothing in the receive path therefore
waits for fw, also while its exception queue is full.

A request whose place is already taken is refused in the same way as an immediate request that task
answers with ``HDR_TOO_MANY_IMMEDIATE``. Its header digest has already been checked, it has no data
to skip, ``RXERR_IMMEDIATE`` is reported with the BHS (so erl sends a Reject with reason 0x06) and the
PDU ends with commit = 0. The place is read in the cycle the answer arrives, so a place that fw frees
in that cycle counts as taken.

A round-robin arbiter picks one connection with a parked request at a time, reads the entry and
offers the header on ``fw_header``. When both places of a connection are taken, the older request is
offered first, so fw sees the parked requests of one connection in the order they arrived. Requests of
different connections can reach fw in another order, and a parked request can reach fw after the PDUs
that follow it on its connection have ended. The place is free once fw has taken the header.

A stop of a connection is taken as soon as no header of the connection is at task. It clears both
places of the connection and withdraws the offer on ``fw_header`` if one of its requests is being
offered, so no parked request of a stopped connection is offered again. A header that fw takes in the
cycle of the stop stays with fw. ``busy`` stays set while a request is parked.

PDU end
^^^^^^^

Every PDU that had a ``hdr_req``, and every SNACK, produces one ``pdu_end`` after its data
digest has been checked and after every DMA write issued before it has completed.

.. list-table:: pdu_end fields
   :header-rows: 1

   * - Field
     - Value
   * - ``kind``
     - from the opcode (``HDR_SNACK`` for SNACK)
   * - ``task_index``
     - from ``hdr_rsp``, 0 for a SNACK that went to erl
   * - ``task_valid``
     - 1 when ``task_index`` names an entry, which is when the verdict was ``HDR_ACCEPT``,
       ``HDR_TO_FIRMWARE`` or ``HDR_TASK_SET_FULL`` and the PDU is not a Login Request
   * - ``commit``
     - 1 unless the data digest failed, a limit check failed, the verdict was
       ``HDR_PROTOCOL_ERROR`` or a write of the connection failed
   * - ``final_flag``, ``exp_stat_sn``
     - F bit and ExpStatSN of the BHS
   * - ``offset``
     - Buffer Offset for Data-Out, else 0
   * - ``data_sn``
     - DataSN for Data-Out. For every other PDU it holds the opcode in bits 5:0, so task can
       tell a Login Request, which has no task entry, from the other requests
   * - ``length``
     - DataSegmentLength
   * - ``ping``
     - 1 when task answered the header with ``HDR_PING``, so task can free the ping area of a ping
       that ends with commit = 0
   * - ``itt``
     - ITT of the BHS, which task puts in the echo of a ping

A Command PDU therefore reaches task as committed only after its immediate data and data
digest have been checked. With commit = 0 task releases the provisional entry and no CmdSN is
consumed. Data-Out progress is counted by task from ``pdu_end``, which is sent only after the
writes are done.

Errors
^^^^^^

.. list-table:: Receive errors
   :header-rows: 1

   * - Kind
     - Sent when
     - ``task_index`` / ``task_valid``
   * - ``RXERR_HEADER_DIGEST``
     - the header digest fails. The connection is stopped and nothing after the header is
       delivered.
     - 0 / 0
   * - ``RXERR_DATA_DIGEST``
     - the data digest fails. The data has been written but the PDU ends with commit = 0.
     - from ``hdr_rsp`` / as in ``pdu_end``
   * - ``RXERR_FORMAT``
     - unknown opcode, a limit check failed, or ``HDR_PROTOCOL_ERROR``
     - as above
   * - ``RXERR_SNACK``
     - a SNACK arrives
     - the connection's session, so erl can read its error recovery level / 0

Each error carries the BHS. Errors of one connection leave in the order they are found.
Login Requests and unknown opcodes are not reported as ``RXERR_UNEXPECTED``.

Every error except ``RXERR_HEADER_DIGEST`` and a SNACK of type DataACK is answered by a Reject,
whose data is the BHS that the error carries. pdurx writes nothing to DRAM for it. Before it sends
the error, the check stage holds the parse stage until every write taken so far has completed, so a
data digest error is reported after the PDU's ``pdu_end`` has left the place stage.

Error backlog
^^^^^^^^^^^^^

Errors wait in a queue of four on their way to erl. A connection whose errors sit in that
queue is marked on ``error_backlog``, and the top level passes the mark to tcprx, which then
holds back that connection's bytes through its receive window. A connection that floods
refused pings or malformed requests therefore cannot fill the queue and stop the input of
every other connection.

.. list-table:: Error backlog port
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``error_backlog[ConnCount]``
     - out
     - bit C is set while the error queue holds an error of connection C

The unit keeps a count per connection of the queue's entries, raised at the push and lowered at
the handshake on ``rx_error``. Both events are registered before the counters, and the bits are
flops, so a bit follows the queue two cycles late. ``busy`` stays set while a registered event
has not yet reached its counter, because the top level stops the unit's clock as soon as
``busy`` and its wake inputs are low. The vector feeds no ready of the unit.

Connection commands
^^^^^^^^^^^^^^^^^^^

Commands from fw and erl are taken without waiting for task, the place stage or the input, so
the pdurx bit of ``RegConnCmdStatus`` clears within a few cycles of the write. Two cases wait: an
open or update while the previous open or update of either source is still held, and a stop of the
connection whose open or update is held.

``CONN_STOP`` and ``CONN_DROP`` (from fw or erl) set the connection's bit in a pending vector of 64
bits and are done at once. The parse stage takes pending stops one at a time, in round-robin
order over the connections, as soon as it advances and the connection has no header at task. This
includes a stop taken while the parser waits for the answer to another connection's header. A stop
also drops the requests the connection has parked for fw (see Requests for firmware). Taking the stop marks the
connection stopped, and a stop marker then travels down the pipeline behind every byte already
taken, closes the open write, and the connection is reported on ``stopped`` after every write
before it has completed. Chunks of a stopped connection are consumed and dropped. Two stops of one
connection that are both pending give one report. Reports of different connections can leave in
another order than their commands. After reset every connection is stopped until it is opened.
``CONN_FIN`` and ``CONN_CLOSE`` are taken and ignored.

``CONN_OPEN`` is held in a one-entry register. It starts once every earlier stop of its
connection has been taken by the parse stage, waits until no chunk of the connection is queued or
being parsed, reads the connection configuration, stores its ``target_max_recv_dsl`` and writes a
fresh context (phase BHS, CRC seed). ``rx_chunk`` is not accepted while the register holds a
command, so the open applies between the chunks before and after it.

``CONN_UPDATE`` changes the digests and the session of an open connection between two PDUs.
It is held and waits like ``CONN_OPEN`` (and also for a chunk end still in the check stage), reads the
connection configuration, then reads the stored context once every queued write-back has been
issued. It stores ``target_max_recv_dsl`` and writes the context back with ``header_digest``,
``data_digest`` and ``session`` from the configuration and every stream field unchanged. The next chunk of the connection reads the
context again, so the new digests apply from the next byte. A stopped connection stays
stopped.

An open or update of a connection that still has a chunk in the unit, a header at task or a
pending stop waits for the pipeline, and so does the next open or update. Firmware opens a
connection only after its down event, which follows its ``stopped`` report, and updates it only
when the initiator waits for the final Login Response, so the documented procedures are not
expected to give either case.

DMA writes
^^^^^^^^^^

Bytes are merged into 16-byte beats aligned to DRAM, with strobes on the bytes written. A
write request covers at most one 256-byte aligned line and never more than one run of bytes
(one chunk's part of one data segment). The request is issued once all its beats are held, and
its beats follow it. The tag is a running request count. Completion tags are not used, because
completions return in order. A completion with ``error`` set poisons the connection of its
request until the connection's stop has passed: every ``pdu_end`` of that connection then leaves
with commit = 0, so task never counts bytes whose write failed. dma and firmware report the error
itself.

Ordering and hazards
^^^^^^^^^^^^^^^^^^^^

* Chunks are processed in arrival order. Frame store chunks go before drains because tcprx
  sends them first. pdurx has no priority of its own.
* A stop is ordered behind all bytes the parse stage had taken for that connection when it took
  the stop.
* The unit holds one header at a time, so ``hdr_req`` and ``hdr_rsp`` alternate.
* Bytes, PDU ends and errors of one connection stay in stream order, because a connection with a
  header at task takes no further chunk and no stop until the answer has been applied. A request
  parked for fw holds nothing of its connection.
* A write-back and a later read of the same context are resolved inside the unit, as described
  under Context.

Reset
^^^^^

Reset clears the pipeline, the queues, the counters and the header dispatch, and marks every
connection stopped. No input is accepted during reset or in the first cycle after it. Context
contents are not touched, so each connection must be opened again.

Verification
^^^^^^^^^^^^

The unit test (dv/unit/pdurx) builds PDU streams for six connections with random opcodes, AHS,
data lengths, padding, header and data digests on or off per connection, bad data digests, and
a bad header digest followed by garbage. It cuts the streams into chunks of 1 to 9000 bytes,
interleaves them, and counts how many BHSs were split over three or more chunks (the test fails
if none was). A model of task answers each header with random verdicts and limits, and hands
most immediate Text, Task Management and Logout requests without data to firmware (the test
fails if none went). It answers an accepted immediate ping of up to 16 KiB with ``HDR_PING``,
unless an earlier ping with data of the connection has not ended, which it refuses with
``HDR_TOO_MANY_IMMEDIATE`` as task does while the ping area is busy. Expected
values come from the PDU description and a bitwise CRC32C in the testbench. It checks every
``hdr_req``, ``pdu_end``, ``rx_error``, ``fw_header`` and ``stopped`` per connection in order, and every
written byte (value, exactly once, strobes, beat count, last flag, region). It also checks that
each ``pdu_end`` follows the completion of its bytes, and that ``stopped`` follows the
completion of the connection's writes. Runs vary backpressure on every output, input gaps, and
a reset in mid-traffic. The ``quiet_stops`` run stops and reopens a sixth connection without
traffic 60 times while the other five place their data, so that stops close open groups. The checker cw_pdurx_checker asserts the handshakes, the write request
shape, the neighbours' contracts and the parser invariants.

Every error must carry the BHS of its PDU, and the test fails unless some of the errors it checked
are answered by a Reject. A write that the model does not expect fails the run, so no byte of a
rejected header may reach the control area. cw_pdurx_check_checker asserts that a data digest
error finds the header dispatch idle and that no run is taken while the dispatch holds the place
stage input.

Two runs (``switch`` and ``switch_seed7``) measure the cost of a context switch. Each
connection carries one Data-Out PDU of 6000 bytes, and its header is answered first. The
data then arrives in chunks of 17 to 256 bytes that change connection at every chunk, with
no input gap and no backpressure, while the context store answers in 2 to 5 cycles. The run
counts the cycles from the first to the last timed beat and fails if any of them carried
no beat, or if fewer than 100 context switches were timed.

The design review rows on command acceptance after the data digest and on non-immediate requests that
carry a CmdSN are covered by this test: a bad data digest on a command with immediate data
gives ``pdu_end`` with commit = 0, and NOP-Out, Text, Task Management and Logout requests all
produce a ``hdr_req`` for task's ordering.

Two runs (``overlap`` and ``overlap_seed9``) hold back the answer to a SCSI Command that ends
its chunk on connection 0, while the other five connections stream Data-Out data in chunks of
17 to 256 bytes with no input gap and no backpressure. The run counts the beats it sends for the
other connections and fails unless every one of them is taken while the answer is held, with no
input cycle lost, and unless connection 0 has sent exactly one ``hdr_req`` and no ``pdu_end`` by
then. A second command of connection 0, queued behind the others, must not be requested until
the first answer is given. The usual model checks then cover every byte and PDU end.

Two runs stop the pipeline for good while commands arrive. ``header_held`` never answers a
header parked on connection 0, and ``ends_held`` never takes a ``pdu_end`` once 40 PDUs of
connection 0 have filled the place stage. In each, erl stops a connection that waits for the
pipeline, and firmware then writes ``CONN_UPDATE``, ``CONN_STOP``, ``CONN_FIN``, two ``CONN_OPEN``
and a second ``CONN_UPDATE``. The run fails unless each command is taken within 1,000 cycles and the
update has reached the stored context. The pipeline is then let go and the usual checks cover the
rest.

A last phase opens one connection with digests off and sends a Login Request that task places
in the login slot. ``CONN_UPDATE`` then turns both digests on and changes the session, and the
test checks that the stored context changed only in those fields. A Text Request, a Login
Request with a bad data digest (commit = 0) and a good one follow with digests. A second
update turns the digests off again before a NOP-Out and a login.

A ping phase then opens every connection afresh, turns digests on for one of them and sends five
immediate pings, each once the one before has ended: 4000 bytes, no data, 300 bytes with a bad
data digest, 500 bytes refused with ``HDR_TOO_MANY_IMMEDIATE`` and 16 KiB. The data must land in
the ping area, every end must be marked as a ping with its ITT, the bad digest must end with
commit = 0, and the refused ping must place nothing and be reported as ``RXERR_IMMEDIATE``. The
run ``ping_area`` runs only this phase.

In every run the testbench counts the errors of each connection from the push into the unit's
error queue to their handshake on ``rx_error``. A run fails when a bit of ``error_backlog`` differs
from its count being non-zero after the count has been steady for three cycles, and the full runs
fail unless the vector was ever set. The run ``error_backlog`` sends two refused pings on
connection 2 and an unknown opcode on connection 4 while ``rx_error`` is not taken. Exactly those
two bits must then stay set for 300 cycles and clear once the errors are taken. The testbench
gates the unit's clock on ``busy`` and the valid of every input, as the top level does, and a run
fails when the vector changes after a cycle without ``busy`` or when the clock never stopped.

Three runs keep ``fw_header`` from being taken, as fw does while its exception queue is full. In
``firmware_held`` an immediate Task Management request of connection 0 is parked and a Command PDU
of connection 1 follows it. A stop of connection 3, which has no traffic, must be reported within
2,000 cycles. In ``firmware_parked`` connection 0 parks a Task Management request that ends its
chunk and connection 2 a Text request. A Text request of connection 0 follows in mid-chunk and takes
its second place, and 12 Command PDUs of connection 0, 12 Data-Out PDUs of connection 1 and 12
Command PDUs of connection 3 follow in chunks of 300 bytes. Every one of those PDUs, the parked
requests included, must end within 4,000 cycles, before fw has taken any request.
erl then stops connection 0 and firmware reopens it behind the pending stop. The stop must be
reported, the open must write a fresh context, and a ``CONN_UPDATE`` of connection 3 must be taken
within 1,000 cycles and reach the stored context. Once ``fw_header`` is taken again, exactly the
request of connection 2 must reach fw. ``firmware_refused`` is the same with an immediate Logout
request of connection 0 after its Text request, while both places of the connection are taken. It
must be reported as ``RXERR_IMMEDIATE`` and end with commit = 0 within the same bound. The random
runs give pdurx no request to refuse. Their task model discards a request whose park place it finds
taken, because fw may free the place before the answer arrives.

Not built yet
^^^^^^^^^^^^^

* A header that does not end its chunk still holds every connection for the task round trip.
  Parking it would need its chunk's remaining beats set aside from the input FIFO.
* The dispatch holds one header at a time. A second header waits for the first answer.
* AHS contents are not passed to task or firmware.
