# Cicada-TOE

Cicada-TOE (`cw_toe`) is an iSCSI target offload engine for one 25GbE port, written in SystemVerilog for
ASAP7 at 390.625 MHz. Firmware sets up each TCP connection and hands it over; the block then carries TCP and
iSCSI for up to 64 connections, 32 sessions and 256 tasks, and talks to a 25G MAC (AXI4-Stream), to DRAM and
the flash backend's queues (AXI4) and to firmware (APB).

```
 MAC receive                                                                    MAC transmit
     |                                                                               ^
     v                                                                               |
 cw_rxparse ---> cw_tcprx ---> cw_pdurx ---> cw_task ---> cw_pdutx ---> cw_tcptx ----+
     |              |  |           |            ^                          ^  ^
     |              |  +-----------|------------|----- ACK fields ---------+  |
     |              +------------> cw_timer ----|----- expiries --------------+
     |                             |            |
     |                             +--> cw_erl -+  digest and format errors, recovery
     v
   cw_fw  (APB registers, exception and event queues, firmware PDUs and raw frames, irq)

   cw_ctx  context tables of every unit        cw_dma  AXI4 master for every unit's DRAM traffic
```

## Features

The table lists what the RTL contains today and how it is tested. The specification, the interface
document and the known-issues list in `doc/` say what is not built yet.

| Area | In the RTL | Tested by |
| --- | --- | --- |
| Library cells (clock gate, RAM wrappers, FIFO, CRC32C, checksum, arbiter) | yes | `dv/lib/*` |
| Receive parsing: Ethernet, 802.1Q, IPv4, IPv6, TCP options, checksums, 4-way connection lookup in two tables, frame store | yes | `dv/top/tests/top` (corpus and traffic runs), `dv/top/tests/multi` (table runs), `dv/unit/rxparse_table`, `dv/unit/rxparse` |
| TCP receive: acceptability, trimming, PAWS, RST and SYN rules, ACK decisions, four out-of-order blocks per connection with reassembly in DRAM and the drain, SACK blocks, a connection whose answers back up held back by its window | yes, the hold in part (several connections flooding requests at once still drop frames) | `dv/unit/tcprx`, `dv/unit/pdutx_lists`, `dv/top/tests/loss`, `dv/top/tests/multi` |
| TCP transmit: segmentation, RTO with backoff, fast retransmit and NewReno recovery, SACK scoreboard kept across ACKs with the RFC 6675 pipe and NextSeg, limited transmit, persist and keepalive, zero window with R2Ts queued, early payload fetch | yes | `dv/unit/tcptx_recovery`, `dv/unit/tcptx_retransmit`, `dv/unit/tcptx_macpack`, `dv/top/tests/loss` |
| Timer wheel and time base | yes | `dv/unit/timer` |
| Context store with forwarding and init sweep | yes | `dv/unit/ctx` |
| PDU receive: boundaries, digests, placement, headers held apart while task answers so other connections flow | yes | `dv/unit/pdurx` |
| Sessions and tasks: CmdSN ordering across connections, session state in RAM, task table, R2T engine, backend queues with the backend enable bit | yes | `dv/unit/task`, `dv/top/tests/multi`, `dv/top/tests/top` |
| Requests for firmware kept in their task buffer, an 8192-byte login slot per connection, immediate pings echoed without an entry from a 16 KiB ping area per connection, two lent entries per connection for other immediate requests with data, Reject reason 0x06 when none is left or the ping area is busy, every Reject kept in the status ring with the header it carries | yes | `dv/top/tests/erl`, `dv/unit/task`, `dv/unit/pdurx`, `dv/unit/pdutx_build` |
| PDU transmit, AXI master | yes | `dv/unit/pdutx_ack`, `dv/unit/pdutx_build`, `dv/unit/pdutx_fwread`, `dv/unit/pdutx_lists`, `dv/unit/pdutx_slot`, `dv/top/tests/*` |
| Error recovery: level 0; at levels 1 and 2 the Status, Data, R2T and R-Data SNACK, DataACK, the recovery R2T after a Data-Out digest error or a Data-Out gap inside a sequence, counted against MaxOutstandingR2T, and status retention until ExpStatSN; at level 2 tasks that wait with Time2Retain, connection reinstatement, and task reassignment that restarts a READ on its burst boundaries and a WRITE from ExpDataSN | in part (no recovery R2T for a skipped last Data-Out of a sequence, SNACKs only for READs on the fast path) | `dv/top/tests/top`, `dv/top/tests/erl`, `dv/unit/erl_snack`, `dv/unit/task_orphan`, `dv/unit/task_reassign` |
| Registers, exception and event queues with header bytes, interrupt moderation, power control, statistics | yes | `dv/top/tests/fw_regs`, `dv/unit/regmap`, `dv/top/tests/multi` (power and statistics runs) |
| Login through the exception queue, READ and WRITE over IPv4 and IPv6 with VLAN, digests, R2T parameters, random traffic, resets, AXI errors, loss, reorder and duplication both ways, up to 64 connections in 32 sessions | yes | `dv/top/tests/*` against the reference model, with tshark on both captures |

## Running the checks

```
make lint test elab coverage formal mutants
```

This is the command that CI runs through `.ci/run`. `make test` is built with coverage, and `make coverage`
checks the line and branch coverage of every unit and the test plan's cover points over its runs. `make formal`
runs the SymbiYosys proofs. `make mutants` runs the drawn RTL faults of the units in `dv/mutants/enabled.txt`.
`make model` runs the Murphi protocol models, `make synth` and `make synth-units` synthesis and timing on
ASAP7 of the whole design and of each unit (`SIZE=reduced` for 8 connections, 4 sessions and 32 tasks),
`make pnr` the layout of each unit at reduced size, `make power` the power analysis, `make netlist-sim` the
simulation of the synthesized netlist, and `make mutant-proofs` the equivalence proofs behind the waived
mutants. None of these is part of CI. Layout runs unit by unit at reduced size, because the full design maps
to over a million cells and a layout run on a 24 GiB machine routes about 60,000. `doc/build.rst` describes
every target.

## Documents

| Document | Contents |
| --- | --- |
| `doc/specification.rst` | units, context tables, messages, DRAM structures, ordering, errors, reset |
| `doc/interface.rst` | ports, register map, backend protocol, firmware procedures |
| `doc/design_review.rst` | faults found in the plan, their fixes and covering tests |
| `doc/verification.rst` | the testbench, the reference model and the tests |
| `doc/known_issues.rst` | failing tests, missed targets and features not built yet |
| `doc/lib.rst` | the library cells and their mapping to the ASAP7 macros |
| `doc/models.rst` | the Murphi models of the message protocol and of the context pipelines |
| `doc/synthesis.rst` | `make synth` and its state |
| `doc/signoff.rst` | `make pnr`, `make power` and `make netlist-sim`, and their results |
| `doc/build.rst` | make targets, lint waivers, the test runner and the mutant flow |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| READ throughput, 64 KiB commands, 8 connections, 9000-byte frames, both digests | at least 23 Gb/s | 25.45 Gb/s | `make test`, run `multi/throughput_read` |
| WRITE throughput, same setup | at least 23 Gb/s | 24.46 Gb/s | `make test`, run `multi/throughput_write` |
| 4 KiB READs over 64 connections at depth 4, 1500-byte frames, backend 80 us | at least 600,000 a second | 695,313 a second, no frame dropped | `make test`, run `multi/command_rate` |
| last Command PDU byte to backend doorbell | at most 80 cycles | missed in mid-segment: median 201, worst 204 cycles with 1056 bytes behind the Command PDU in its segment (`top/perf_mid_segment`); missed for the second of two Command PDUs in one segment, 94 cycles (93 without digests, 95 over IPv6 on a VLAN), and by 1 cycle for the first of them over IPv6 on a VLAN (`top/perf_command_pair*`); missed right behind a segment of 16 unsolicited Data-Out of 128 bytes, 673 cycles (`erl/itt_set_timing_64`); met at 72 cycles for a Command PDU alone at the end of its segment and 80 for the first of two over IPv4 (`top/perf`) | `make test`, runs `top/perf`, `top/perf_command_pair*` and `top/perf_mid_segment` |
| completion doorbell to first Data-In byte | at most 120 cycles | at most 116 cycles | `make test`, run `top/perf` |
| rxparse, 64-byte frames | one every 8 cycles | 512 frames in 4,096 cycles, none refused or dropped; one connection whose requests need answers faster than they can leave is held back by its window without a drop (`multi/receive_stall*`, `multi/mix_full_nops`), but several doing so at once still drop frames (known issues, `multi/mix_full_nops_8` and the `flood_*` runs) | `make test`, run `multi/rx_line_rate` |
| tcprx, one segment | at most 8 cycles | 4.63 cycles over 8 connections, 3.97 on one, in order and out of order | `make test`, run `tcprx/rate` |
| pdurx, context switch | no lost cycle | none lost, and other connections flow while a header waits for task | `make test`, runs `pdurx/switch`, `pdurx/switch_seed7`, `pdurx/overlap` |
| worst setup slack at WC, 2.56 ns, with 60 ps of clock uncertainty | at least 0 | met by the whole design, +80.9 ps, no failing endpoint, the worst path in task, on this version's RTL before the forwarding select of the task records was split (`make synth`); the changed units were also run one by one on this version's RTL and meet it: task +40.6 ps and dma +233.3 ps (`make synth UNIT=<unit>`); tcprx (+38.1 ps), pdurx (+183.4 ps), erl (+526.9 ps), pdutx (+83.3 ps) and tcptx (+159.0 ps) are unchanged since their last unit runs | `make synth`, `make synth UNIT=<unit>`, `make synth-units` |
| line and branch coverage of every unit | at least 90% each | every unit met (whole RTL 98.0% of line and 97.4% of branch points); 5 of 69 cover points have no hit, each listed with its reason | `make coverage` |
| power, 64 idle connections against the READ throughput case | at most 10% | 49.4 mW against 67.2 mW, 73.5% on the previous version's netlist (missed). Every RAM macro model of the platform leaks a flat 128.9 uW, so the 350 macros of the previous version's RTL leak 45.1 mW and no change of the logic can bring the ratio below 67% | `make power` |
| layout of every unit at reduced size | routed, no DRC, no negative slack | not reached; erl passed clock tree synthesis and global routing without violations, no unit finished detailed routing | `make pnr` |
| netlist simulation, READ and WRITE on the reduced netlist and every control output known after reset | both pass | not run, the reduced whole-design netlist has not been made | `make netlist-sim` |

`doc/known_issues.rst` lists every miss and every failing test.
