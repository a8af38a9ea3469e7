DMA engine (cw_dma)
~~~~~~~~~~~~~~~~~~~

``cw_dma`` is the block's only AXI4 master. It serves five read clients and six write clients. Each client
request is cut into INCR bursts of 16-byte beats, the bursts of all clients are arbitrated round robin onto
the AR and AW channels, and the responses are sorted back to their clients by AXI ID. Read data returns to
each client in request order, and each write request is completed with one ``done`` after all of its B
responses.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``cw_dma``
     - client port gathering, AR and AW arbiters and registers, W channel, outstanding count, error
       reports, busy and idle
   * - ``cw_dma_splitter``
     - two-entry request queue and the burst cutter, one per client
   * - ``cw_dma_read_client``
     - burst slots, the return buffer of 16 beats per slot, the completion-ring retry and the output queue of
       one read client
   * - ``cw_dma_write_client``
     - the 32-beat data buffer, burst slots, completion order and write reports of one write client
   * - ``cw_dma_pkg``
     - burst descriptor, buffer sizes, and the slot count and first read ID of each read client

AXI IDs
^^^^^^^

Every outstanding burst has an ID of its own, so a response selects its slot directly and no ID is ever
shared by two bursts in flight. Each client owns an aligned block of IDs, so the upper ID bits name the
client and the lower bits the slot. A client uses its slots in a ring. A read slot is reused once its beats have gone to the client, a write slot once
its burst has retired, and in both cases only after its error report (if any) has been taken.

.. list-table::
   :header-rows: 1

   * - Client
     - Read IDs
     - Write IDs
   * - tcptx
     - 0 to 7 (``rd_tcptx``)
     - 8 to 11 (``wr_tcptx``)
   * - tcprx
     - 8 to 11 (``rd_tcprx``)
     - 4 to 7 (``wr_tcprx``)
   * - task
     - 16 to 23 (``rd_task``)
     - 16 to 19 (``wr_task``)
   * - pdutx
     - 24 to 31 (``rd_pdutx``)
     - 12 to 15 (``wr_pdutx``)
   * - pdurx
     -
     - 0 to 3 (``wr_pdurx``)
   * - fw
     - 12 and 13 (``rd_fw``)
     - 20 to 23 (``wr_fw``)

tcprx and fw share the eight read IDs from 8 to 15. The tcprx drain keeps at most four 256-byte pieces in
flight, and a piece never crosses a 256-byte boundary of the reassembly area, so four slots are enough for
it while the reassembly base is 256-byte aligned. With another base a piece can take two bursts, and fewer
pieces are then in flight. fw reads one 48-byte
request header at a time, which takes two bursts when it crosses a 4 KiB page. The ID stays 5 bits wide and
every other read client keeps its eight slots. Read IDs 14 and 15 and write IDs 24 to 31 are never used.
fw has a read client of its own because a request header must never wait behind reassembly data, whose
beats tcprx takes only as fast as pdurx takes chunks. A response with an ID that has no burst outstanding is a protocol error
of the slave, and the bound checker reports it.

Splitting
^^^^^^^^^

A request covers the beats from ``addr`` rounded down to 16 bytes to its last byte, which is
``ceil((addr[3:0] + len) / 16)`` beats. Its bursts are cut at every 256-byte boundary, so a burst has at
most 16 beats and never crosses a 4 KiB page. Only the first burst of a request can start inside a 256-byte
block. Every burst has ``arsize``/``awsize`` 16 bytes and INCR type. Each client has a two-entry request
queue in front of its cutter, so ``req_ready`` depends only on queue room, ``cfg.init_done`` and
``cfg.stop``. A request that finds the queue empty and the cutter free goes into the cutter in the cycle it
is accepted. Requests of one client are cut and issued in order. Requests of different clients are
independent.

At most 32 bursts are outstanding, counted from the cycle a burst enters the AR or AW register until its
last R beat or its B response. A read burst is issued while fewer than 32 are outstanding and a write burst
while fewer than 31, so a read and a write issued in the same cycle never exceed the limit.

Reads
^^^^^

A read burst is issued only when its slot is free. The slot owns 16 beats of the client's return buffer
(128 beats for eight slots), so the buffer space is reserved before the AR is sent and ``rready`` is always high. R beats are
written into the slot at their beat position. The client side walks the slots in issue order and moves each
beat into a four-entry output queue as soon as it has arrived, so beats of a later burst that arrive early
simply wait. ``rsp_ready`` can stall the client's queue without any effect on the R channel.

Each returned beat carries ``error`` set when that beat's RRESP was not OKAY (EXOKAY counts as an error,
because the block never issues exclusive accesses). ``last`` marks the final beat of the request and ``tag``
is the request's tag.

A read of ``REGION_BACKEND_CQ`` is handled differently, because a failed completion-ring read is retried
once. Its beats are held in the slot until the burst has finished. If any beat of the burst failed, the
same burst is issued again with the same ID and writes over the slot. Only the result of the second
attempt is delivered, with its own error bits. A retry has priority over new bursts of the same client and
does not count again against the outstanding limit.

A read of ``REGION_REASSEMBLY`` is also held in its slot until the burst has finished, and it is not
retried. If any beat of the burst failed, every beat of it is delivered with ``error`` set, so tcprx can
drop the burst whole before any of its bytes reach pdurx.

Writes
^^^^^^

Write beats are taken into the client's 32-beat data buffer whenever it has room, independently of the
request queue. A write burst is issued only when all of its beats are held and not claimed by an earlier
burst, so the W channel never waits for a client. task's client is the one exception. task sends the beats
of a request on consecutive cycles from the cycle the request is accepted, so its burst is issued as soon
as its first beat is held, and the W channel waits at most for beats that arrive one a cycle. A submission
entry's AW is therefore valid two cycles after its request is accepted.

A write of ``REGION_BACKEND_DB`` (the backend doorbell) is held until every earlier burst of its client has
its B response, so the entries it announces are in DRAM before the backend can see the new tail. A B
response counts for the hold in the cycle it arrives, so the doorbell's AW is valid in the next cycle. Once any write of the client has failed, no doorbell burst of the
client is issued again before reset. Its beats are dropped and its request completes with ``error``,
because a doorbell past a failed entry would let the backend run a stale one. The W channel sends the bursts in AW order, one beat a
cycle, with the client's strobes unchanged and ``wlast`` on the burst's final beat. When no earlier burst
is still waiting for its W beats, the first beat of a burst is valid in the same cycle as its AW. W beats
do not wait for the AW handshake, because an AXI master must not wait for ``awready`` before it drives
``wvalid``.

B responses may return in any order across IDs. Each client retires its bursts in issue order and raises
``done_valid`` for one cycle when the last burst of a request retires, with the request's tag and
``error`` set if any B response of the request was not OKAY. The data of a request is in DRAM when its
``done`` is seen.

Error reports
^^^^^^^^^^^^^

Every burst whose last attempt got a non-OKAY response produces one ``dma_error`` message to fw.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``region``
     - region of the client request
   * - ``conn``
     - connection (or task) named in the client request
   * - ``write``
     - 1 for a write burst
   * - ``addr``
     - start address of the failing burst, 16-byte aligned

dma does not act on the error itself. The client sees the error bit on its data or its ``done``, and fw
sorts the report by region: a per-connection or per-task region stops that connection, a backend ring or
doorbell stops all backend submissions. A report waits in its slot until the error port takes it, and the
slot is not reused before then, so a stalled ``error_out`` never stalls R or B and no report is lost.

Stop, busy and idle
^^^^^^^^^^^^^^^^^^^

While ``cfg.stop`` is set, no client request is accepted and no AR or AW is loaded, so no burst starts on
AXI. Every burst already loaded is finished: the W beats of its AW are sent and its R beats and B response
are taken. Bursts that have not reached the AR or AW register wait, among them the later bursts of a request
cut before the stop and completion-ring retries. If the stop bit is cleared without a reset, they are issued
as before.

Only task's client loads an AW before all of its beats are held (section Writes). task sends the beats of an
accepted request from a queue of its own on consecutive cycles, whatever the stop, so every loaded AW gets
its beats.

``busy`` is high while any of these holds: a request is queued or being cut, a slot is in use (burst
outstanding, beats not yet taken by the client or a report not yet taken), a beat is in an output queue or a
data buffer, a ``done`` is being raised, AR, AW or W holds a valid beat, the W order queue is not empty, an
error report is offered, or the outstanding count is not zero.

``idle.data`` is high while ``cfg.stop`` is set and nothing is on AXI: AR, AW and W hold no valid beat, the W
order queue is empty, and no burst waits for its last R beat or its B response. A count of its own follows
the bursts on AXI from the load of their AR or AW to that response, retries included. Work held for a client
does not hold ``idle``, because the stop keeps it from AXI. This covers read beats not yet taken by the
client, write beats of bursts not yet issued, bursts waiting to issue and error reports not yet taken. Once
``idle`` is high it stays high until the stop bit is cleared. It is combinational from ``cfg.stop`` and
registered state, so it is correct while the clock gate is closed.

Reset
^^^^^

Reset clears every queue, slot, counter and register valid bit. Bursts outstanding at the reset are
forgotten, so the AXI port must be reset with the block unless ``idle`` was seen first. Requests are
accepted again only after ``cfg.init_done``.

Checker
^^^^^^^

``dv/sva/cw_dma_checker.sv`` is bound to every ``cw_dma`` instance and checks:

- AR, AW and W valid and payload stay stable until ready, R and B are never stalled,
- every burst has 16-byte beats, INCR type, at most 16 beats, an aligned address and no 4 KiB crossing,
- no W beat before its AW is valid, and ``wlast`` exactly on the last beat of the burst,
- at most 32 bursts outstanding, and every R beat and B response matches an outstanding ID,
- no client request accepted while stopped or before ``cfg.init_done``,
- per read client, returned beats carry the request's tag and ``last`` on the computed final beat,
- per write client, ``done`` in request order with the request's tag, and the client's own beats: strobes
  only on the bytes of ``[addr, addr + len)``, ``last`` on the final beat, with beats that arrive ahead of
  their request framed once it is accepted and never more of them than the data buffer holds,
- a doorbell AW of task only while every earlier write of task has its B response, and task's beats of one
  request on consecutive cycles,
- ``idle`` only with stop set, no AR, AW or W valid, no burst outstanding and no W beat owed, and once
  ``idle`` is high, no AR or AW valid and ``idle`` still high for as long as stop stays set,
- no unknown control out of reset.

Limits
^^^^^^

A read client has at most eight bursts (128 beats) in flight and a write client four, so one client alone
can be limited by DRAM latency above about 128 cycles for reads. tcprx has four read slots, which match
the four pieces its drain keeps in flight, and fw two. A write request whose data never arrives
holds its client and keeps ``busy`` high. A request length of zero is not supported.
