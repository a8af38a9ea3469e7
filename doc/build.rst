Building and checking
=====================

Every check runs from the top of the repository through ``make``. CI runs ``make lint test elab coverage formal
mutants`` through ``.ci/run``, which first installs the Debian packages the tests use (``tshark`` and
``python3-scapy``), checks that every tool is on ``PATH`` and fails with the name of any tool that is missing.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build, in the simulation and the synthesis view
   * - ``make test``
     - builds every test folder with Verilator and runs each line of its ``runs`` file
   * - ``make test TEST=<glob>``
     - the tests whose folder name matches the glob, for example ``make test TEST='cw_sram*'``. A glob
       with a slash picks runs by test and run name, for example ``make test TEST='top/rw_*'``, and commas
       separate several globs (``TEST='erl,top/rw_*'``)
   * - ``make elab``
     - Yosys reads each shipped build and finds unintended latches, combinational loops, undriven and multiply
       driven nets
   * - ``make coverage``
     - runs ``make test`` (unless the same ``make`` call has already run it) and checks the line and branch
       coverage of every unit and the test plan's cover points
   * - ``make model``
     - runs the Murphi models through ``model/run.sh``
   * - ``make mutants``
     - applies the drawn RTL faults of the enabled units and runs the test that should catch each one
   * - ``make mutant-proofs``
     - proves with eqy that each fault waived as equivalent does not change its module
   * - ``make formal``
     - runs the SymbiYosys property proofs of ``dv/formal/`` (section Formal proofs)
   * - ``make pnr``
     - lays out each unit at the reduced sizes with the stock OpenROAD flow and checks routing, DRC and
       slack at WC and BC
   * - ``make power``
     - runs OpenSTA ``report_power`` on the netlist of ``make synth`` with the activity of the READ
       throughput run and the idle run, and checks the idle case against 10 % of the READ case
   * - ``make netlist-sim``
     - runs a READ and WRITE test on the reduced netlist in Verilator and the reset check from unknown
       state in Icarus
   * - ``make clean``
     - removes ``build/``

Every product goes under ``build/`` (``BUILD=<folder>`` moves it). ``JOBS=<n>`` sets how many tests build and
run at a time (default: the number of cores). The top-level benches, which take longest to build, start first,
those with the most runs ahead. A check that cannot run, because a file or a tool is missing, fails.

``SIZE=reduced`` builds the design at the sizes used for layout (8 connections, 4 sessions and 32 tasks) by
defining ``CW_SIZE_REDUCED`` for ``make lint``, ``make elab``, ``make test`` and the synthesis targets. The
products go to folders of their own (``build/lint-reduced/``, ``build/elab-reduced/``,
``build/tests-reduced/`` and ``build/synth-reduced/``). The default is ``SIZE=full``. At reduced size you
would normally run only the top-level runs you need, for example::

   make test TEST='top/rw_v4_plain' SIZE=reduced

The table gives the wall-clock time of each CI target, measured on an 8-core machine that other jobs shared
(load average 25 to 45), and an estimate for 8 free cores. The estimate for ``make test`` starts from about 25
minutes for ``make lint test elab mutants`` without coverage on 8 cores.

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Estimate on 8 free cores
   * - ``make lint``
     - 54 s
     - about 30 s (29 s of CPU time)
   * - ``make elab``
     - 110 s
     - about 1 minute (61 s of CPU time)
   * - ``make test`` with coverage
     - library, unit and ``env_smoke`` tests, ``JOBS=4``: 15 minutes. The other five top-level tests did not
       finish building (below)
     - 5 to 6 minutes more than without coverage
   * - ``make coverage`` after ``make test``
     - 11 s for the data of 110 runs, and 16 minutes for the same data once the machine had run out of free
       memory
     - under a minute
   * - ``make mutants``
     - not run as a whole with every unit enabled. A top-level row took 15 to 28 minutes
       (``python3 scripts/mutants.py run --jobs 2``, load average 30 to 50), nearly all of it in the build,
       and two builds ran into the 2,400 s build limit at a load average near 50
     - 20 to 25 minutes with every unit enabled at ``JOBS=8`` (below)
   * - ``make formal``
     - not measured
     - not known

With every unit enabled, ``make mutants`` builds the top-level testbench 15 times (14 rows and the baseline)
and unit testbenches 23 times (16 rows and 7 baselines). A top-level mutant build took 445 to 450 s of
processor time, of which Verilator's conversion is about 30 s and the C++ compile the rest. Of the top-level
runs that the table names, ``rw_v4_digests`` and ``rw_r2t_solicited`` took about 4 s of processor time and
``corpus`` 18 s. ``random_digest_errors_erl0`` and ``reset_quiesce`` were not run. The top-level builds
alone come to about 6,750 s of processor time, or 14 minutes on 8 free cores if they were perfectly packed.
The estimate adds the unit rows and the tail of the last builds, each of which compiles in two streams. Mutant
builds already leave out coverage and tracing. ``make mutants`` therefore cannot fit into the half hour that
CI aims at together with ``make test``. Whether the whole CI run stays within 120 minutes depends on ``make
test`` with coverage, which has not been timed as a whole.

A mutant changes one module, and between the baseline build and the build of M17 only 2 of the 364 generated
C++ files differed. Verilator groups the generated files into two fast and two slow compile units (``-j 2``),
so such a change recompiles two of the four. Compiling each generated file on its own behind an object cache
(``OBJCACHE=ccache``), with the baseline built before the faults, would recompile only the changed files.
This has not been built or measured.

Coverage slows the build of a top-level test from about 10 to about 14 minutes (``JOBS=2``, one build of
``multi`` with and one without coverage at the same time) and the runs ``multi/throughput_read`` and
``multi/throughput_write`` from 153 s and 168 s to 181 s and 209 s. The build limit ``BUILD_TIMEOUT`` is
therefore 2,400 s by default, because four top-level coverage builds at once exceeded 1,200 s on a shared
machine. It only guards against a hung compiler and is no part of any check.

Builds
------

A shipped build is a top module with its file list. ``LINT_TOPS`` names the builds that ``make lint`` checks
(default ``cw_toe``), and ``ELAB_TOPS`` those that ``make elab`` reads (default the same). The file list of a
build ``<top>`` is ``rtl/<top>.f`` unless ``FILES_<top>`` says otherwise. The library alone has the check top
``cw_lib_top`` (``lint/cw_lib_top.sv``, file list ``lint/cw_lib_top.f``), which instantiates every cell at
the sizes the design uses. You can check the library on its own with::

   make lint elab LINT_TOPS=cw_lib_top

File lists hold paths relative to the top of the repository and may include other lists with ``-f``.

Lint
----

``scripts/lint.sh`` runs four checks on each build and reports each as PASS or FAIL, with the log under
``build/lint/<top>/``:

- ``verilator --lint-only -Wall`` on the simulation view,
- the same with ``-DSYNTHESIS`` and the macro stubs of ``syn/macros/``,
- ``slang --top <top>`` with the options of ``lint/slang.args``,
- the same with ``-DSYNTHESIS`` and the macro stubs.

Every warning fails the check. The waivers live in two files, each with its reason on the line above:

.. list-table::
   :header-rows: 1

   * - File
     - Waivers
   * - ``lint/verilator.vlt``
     - unused inputs and undriven outputs of the macro stubs in ``syn/macros/``
   * - ``lint/slang.args``
     - ``-Weverything -Werror`` less useless casts (parameterised widths) and unused module definitions (a
       build need not use every library cell), and no warnings from the macro stubs

A waiver in the RTL itself is a ``verilator lint_off`` comment with its reason on the same or the previous
line.

Tests
-----

A test is a folder in ``dv/lib/``, ``dv/unit/`` or ``dv/top/tests/``. It holds a testbench top
``tb_<folder>`` in ``tb_<folder>.sv``, a file list ``files.f`` and a file ``runs`` with one line per run: a run
name followed by plusargs, for example ``seed1 +seed=1 +cycles=200000``. Folder names must be unique across the
three places, because the folder name is the test name.

``scripts/run_tests.py`` builds each test into ``build/tests/<name>/`` with::

   verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 -Wall \
     lint/verilator.vlt lint/verilator_tb.vlt --coverage-line --coverage-user \
     -f <folder>/files.f --top-module tb_<name>

The coverage options are left out with ``COVERAGE=0``. They slow the long runs by about a fifth and a top-level
build by about two fifths (see the table of target times above), far less than a second pass of the suite would
cost, so ``make test`` and ``make coverage`` share one build and one set of runs.

The RTL is held to the lint waivers. ``lint/verilator_tb.vlt`` adds the testbench waivers, which apply only to
files under ``dv/``: blocking assignments in clocked testbench processes, declarations with initial values, and
comparisons that a generic checker makes constant for some parameters.

Each run is started from the top of the repository with its plusargs and ``+verilator+rand+reset+2
+verilator+seed+<n>``, so every run starts from a random initial state. The seed ``<n>`` is derived from the
text of the run line, so a run always gets the same seed. The plusarg ``+out_dir=<path>`` names the run's own
folder, ``build/tests/<name>/<run>/``, for its outputs (pcap files, for example). The log of each run is
``build/tests/<name>/<run>.log``. With coverage the run also gets ``+verilator+coverage+file+<run
folder>/coverage.dat``, and the data file of an earlier run is deleted first.

A run passes when it exits with status 0 and has printed a line ``TEST PASSED``. A testbench prints that line
only when every check has passed. Every testbench that waits on the design has a cycle watchdog whose expiry
fails the run. In ``erl_snack``, ``tcptx_recovery`` and ``tcptx_retransmit`` it is set by ``+watchdog=<n>``
(20,000,000 cycles by default). ``regmap`` compares constants and does not wait. A build error, a missing file
or a run that exceeds its wall-clock limit (``RUN_TIMEOUT``, 600 s by default) is a failure. The runner prints each result as it comes and ends with the line ``N passed, M failed``.

Known failures
~~~~~~~~~~~~~~

``dv/known_failures.txt`` lists runs that are known to fail, one per line: a test name or ``test/run``, then
the reason. A listed run still runs. If it fails it is reported as ``KNOWN FAIL`` and counted as failed, but
``make test`` still passes. If it passes, ``make test`` fails, so that you remove it from the list. An entry
without a reason or one that matches no test also fails ``make test``. Zero tests found is a failure.

Coverage
--------

``make coverage`` runs ``scripts/coverage.py`` after ``make test``. It takes the ``coverage.dat`` of every run
in the ``runs`` files. A run that has no log, or that passed without writing its data file, fails the target.
A run that failed contributes nothing and is named. ``verilator_coverage`` merges the files into
``build/coverage/merged.dat`` and writes ``coverage.info`` (lcov) and the annotated sources (``annotated/``,
uncovered lines marked with ``%``) next to it.

The script then adds up each coverage point of the source over every test, instance and parameter set, so a
point counts as hit when any run reached it in any instance. Line coverage is Verilator's, one point per block
of statements, and branch coverage has one point per arm of each ``if`` and ``case``. The figures are given
for each folder under ``rtl/`` (a unit, or ``pkg``, ``if`` and ``top``), for each library cell as
``lib/<cell>``, and for the whole RTL as ``rtl``. The target is 90% of the line points and 90% of the branch
points of every row. A row without any point fails.

Every cover point of the testbench and the checkers under ``dv/`` is listed with its hit count, and one that
was never hit fails. A ``cover property`` is named by its file and label (``cw_toe_cover.cover_cmdsn_wrap``),
a covergroup bin by its hierarchy. The report goes to ``build/coverage/report.txt`` and the uncovered points of
each unit, by file and line, to ``build/coverage/uncovered.txt``.

Two lists go with the target. ``dv/coverage_exclusions.txt`` names points left out of the figures, one per
line, tab separated: the file, the exact text of the line where the point starts, and the reason. Only code
that no input can reach by design may be listed, and the section Coverage of the verification document gives
every entry. ``dv/known_coverage_misses.txt`` follows the rule of the known failures: an entry ``<row> lines
<figure>%`` or ``<row> branches <figure>%``, or ``cover <name>``, then the reason. A listed item below target
is reported as ``KNOWN MISS`` and does not fail the target. It fails when it meets its target, when its
figure falls below the listed one, or when it matches nothing, and every unlisted item below target fails.

Elaboration
-----------

``scripts/elab.sh <top> <file list>`` runs ``syn/elab.tcl`` in Yosys. It reads the build with ``read_slang``
and ``-DSYNTHESIS`` together with the macro stubs, and fails on:

- any latch outside ``cw_clock_gate`` (after ``proc``),
- any net or variable that nothing drives, which the reader ties to an unknown value,
- any problem that ``check`` reports after ``flatten``, which covers combinational loops, undriven wires and
  multiple drivers,
- any loop that ``scc`` finds.

The log, the flattened design and the check reports are in ``build/elab/<top>/``.

Formal proofs
-------------

``make formal`` runs ``scripts/formal.py``, which runs ``sby`` on every task of every ``dv/formal/<proof>/*.sby``,
``JOBS`` at a time, each in ``build/formal/<proof>_<task>/`` with its log beside it. A task passes only when sby
ends with ``PASS``. A failed assertion, an undecided induction, an error, a missing tool or a task that runs past
``FORMAL_TIMEOUT`` (900 s by default) fails the target. Each result is printed as it comes, with its engine,
whether it is unbounded or bounded and at what depth, and its run time, and the target ends with the line
``N passed, M failed``. The properties and their figures are in the verification document, section Formal
proofs. ``python3 scripts/formal.py fifo`` runs the tasks of one proof, and ``fifo/flops_depth4`` one task.

Layout, power and netlist simulation
------------------------------------

``make pnr``, ``make power`` and ``make netlist-sim`` are not part of CI. They are described in the
chapter Layout, power and netlist simulation. ``make pnr`` takes ``PNR_UNITS`` (default every unit) and
``NUM_CORES`` (default 2). ``make power`` reads the products of ``make synth`` under ``BUILD``, and ``make
netlist-sim`` those of ``make synth SIZE=reduced``.

Models
------

``make model`` runs ``model/run.sh`` and fails if that script is missing. It is not part of CI.

Mutants
-------

The mutation check keeps 30 one-line RTL faults in ``dv/mutants/table.tsv``, one row each:

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - ``M`` and a number. A number is never reused, so the numbers of removed rows stay unused
   * - ``unit``, ``file``, ``line``
     - where the fault goes
   * - ``old``, ``new``
     - the line's code before and after the fault, without indentation or comment
   * - ``test``
     - the test folder name and run that should catch it, as ``test/run``
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``waiver``
     - empty, or the reason a surviving fault is accepted (at most two in the table)

The shares are: rxparse 3, tcprx 3, tcptx 3, pdurx 3, task 3, pdutx 3, erl 2, dma 3, ctx 2, timer 3, fw 2.
``python3 scripts/mutants.py draw --unit <unit> [--test <test>/<run>]`` draws a unit's share once. It lists
the lines of ``rtl/<unit>/*.sv`` that carry logic and that at least one fault operator changes, sorts them
into control lines (conditions, state updates, enables) and datapath lines, picks lines with ``shuf`` so that
the 30 rows end up half control and half datapath, picks each line's operator with ``shuf`` and appends the
rows. The operators are: ``==`` and ``!=`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``,
``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, a ``!`` or ``~`` dropped, a decimal constant plus one,
``+`` and ``-`` swapped, and an ``if`` condition tied to ``1'b0`` or ``1'b1``. The catching test defaults to
the first run of ``dv/unit/<unit>``. A unit that already has rows is never drawn again, and a row leaves the
table only if it does not build or its line is gone. ``--refill`` adds rows for such a unit up to its share,
never on a line drawn before, neither at its place nor where its code now stands. Commit the rows before any
run.

``python3 scripts/mutants.py run [--unit <unit>] [--jobs <n>] [<id> ...]`` builds each named test once on the
unchanged tree. Meanwhile it copies the tree to ``build/mutants/<id>/tree`` for each row, applies the row
(finding the line again if it has moved), and builds the test. The first row built for a given run runs that
run on the unchanged build, and every row of that run waits for the result. A row's test runs only once its
baseline has passed. Baselines and rows of the top-level benches start first, in the same order as in ``make test``.
``--jobs`` sets how many builds and runs go on at a time (default ``JOBS``, else 2), and
``make mutants`` passes ``JOBS`` on. A failing run, including a cycle-watchdog ``$fatal``, kills the fault. A passing run
means the fault survived. A build error, a wall-clock timeout, a baseline that fails or a line that is gone is
an error. Mutant builds switch off Verilator's lint and style warnings, because a fault often leaves a signal
unused.

``make mutants`` runs the rows of the units listed in ``dv/mutants/enabled.txt``, one unit per line, and fails
on any error or unwaived survivor, and when no unit is enabled. A unit is added to that file when its own tests
first pass, and every unit is enabled now, so ``make mutants`` runs the whole table. The units without a unit
testbench of their own (dma and fw) and most rows of rxparse, tcptx, pdutx and erl name a top-level run as the
catching test, so each of those rows builds the whole testbench.

A survivor that no test kills yet and that is not proved equivalent is listed in
``dv/mutants/known_survivors.txt`` with its reason, one row a line. ``make mutants`` reports it as a known
survivor and does not fail on it, as ``make test`` treats a known failure. A listed row that is killed, a
listed id that is not in the table and a line without a reason are errors. The known-issues list gives every
listed survivor.

A row whose line no longer reads its ``old`` code is found again only where exactly one line of its file
does. Its ``line`` column is then moved to that line. A row whose code is no longer in its file, or is in it
more than once and not at its line, has lost its line and leaves the table, and ``--refill`` draws its
replacement. A survivor that leaves this way is put back as an extra row with its original fault on the line
that now does the same job. ``--extra <id>`` tells ``--refill`` that such a row fills no place of the unit's
share. These rows have left or changed since they were drawn:

.. list-table::
   :header-rows: 1

   * - Row
     - Change
   * - M25
     - left, because its line appears twice in ``cw_pdutx_build.sv``. M33 replaces it
   * - M29
     - left, because its line now reads ``end else if (...)``. M34 replaces it
   * - M12
     - left, because its line no longer reads as drawn in ``cw_pdurx_check.sv``. M35 replaces it
   * - M02, M03
     - left, because the R2T window replaced the burst end they changed in ``cw_task_update.sv``. M37 and
       M38 replace them
   * - M17, M18
     - left, because the option walk of ``cw_rxparse_options.sv`` was rewritten. M39 and M40 replace them,
       and M36 puts M17's fault, a survivor, back on the line that now ends the walk's second option
   * - M33, M34
     - their code now appears twice in their files, so their ``line`` columns were set by hand to the line
       that does the job they were drawn on (the BHS assembly of ``cw_pdutx_build.sv`` and the replay clear
       of ``cw_erl.sv``)
   * - M10
     - caught by ``pdurx/seed2`` instead of ``pdurx/seed1``, whose login phase changed with request storage
       and no longer reaches the fault
   * - M20
     - caught by ``tcptx_macpack/steady`` instead of ``top/rw_v4_digests``, which it survived. The MAC stage
       of ``cw_tcptx_mac`` zeroes every byte above the count of a chunk, and only the packer's own testbench
       drives those bytes with random values
   * - M23
     - caught by ``pdutx_ack/seed2`` instead of ``top/rw_r2t_solicited``, which it survived. The fault withdraws
       a release that waits for ``done_ready``, and the release list testbench now checks that such a release
       is held
   * - M27
     - caught by ``top/random_seed1``, whose DRAM model lowers ``arready``, instead of ``top/rw_v4_digests``
   * - M30, M33, M34
     - caught by ``erl/session_abort``, ``top/rw_datain_64k`` and ``erl/status_snack_then_digest``, runs added
       for them, instead of their first tests, which they survived

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A surviving fault can only be waived as equivalent with a proof that is kept in the repository. Each such row
has an eqy configuration ``dv/mutants/proofs/<id>.eqy``, and ``make mutant-proofs`` reruns all of them. For
every proof it copies ``rtl/`` and ``syn/`` twice to ``build/mutant_proofs/<id>/``, applies the row to the
second copy only (finding the line again if it has moved), writes a flat file list into each copy and runs
``eqy`` with the copies as gold and gate. The log is ``build/mutant_proofs/<id>/eqy.log``.

Each configuration reads the whole design with ``read_slang``, makes the faulty module the top under its name
in ``cw_toe`` (for example ``cw_timer$cw_toe.u_timer``), so that it needs no wrapper for its interface ports,
and keeps every ``cw_sram_1r1w`` as a black box. The registers that the fault touches are left out of the
match and start from their reset values. Every partition is proved over time with ``abc pdr``. The ``sat``
strategy of eqy is not used, because it passed the partition of ``event_where_q[9:8]`` under the fault of row
M09, which gives the register a different value one clock later.

Each configuration also names a control fault (a line ``# control: <row>``), a row of the table that is killed
by simulation and changes the file of the proved module or of a module below it (found from the module's
instances in ``rtl/``). The proved module is the one named by the configuration's first ``hierarchy -top``
line. Before it proves the waived fault, the target runs the same configuration against the control and
requires eqy to show at least one partition different. This checks that the setup can fail at all.

The configuration of M01 also keeps ``cw_task_retain`` as a black box, in gold and gate alike, because eqy's
partitioning of the whole task engine ended in a Yosys segmentation fault. Both faults of the M01 proof lie
outside ``cw_task_retain``, and a black box whose inputs are matched cannot hide a difference that reaches
them.

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Unmatched registers and their start values
     - Control
   * - M01
     - ``cw_task_engine`` (``u_task.u_engine``)
     - ``clearing_q`` = 1, ``clear_index_q`` = 0
     - M02
   * - M07
     - ``cw_timer`` (``u_timer``)
     - ``command_older_q`` = 0, ``command_valid_q`` = 0
     - M09

The target fails when a row is not in the table or carries no ``equivalent`` waiver, when its configuration
names no control or the control changes a file outside the proved module, when the control is not shown different, when a fault
leaves its file unchanged, when eqy fails without a counterexample, and when any partition that eqy started for
the waived fault is not proved equivalent. Each proof runs eqy with one job.

On this version ``make mutant-proofs`` showed the control of M07 (row M09) different in the partition of
``event_where_q[9:8]`` and proved all 452 partitions of M07 equivalent. It failed M01, whose partitioning then
ended in a Yosys segmentation fault, before ``cw_task_retain`` was kept as a black box. With the black box, the
partition step of M01's control (M02) finished and gave 9,439 partitions. One job proved 1,115 of them
equivalent in 51 minutes, and then the trace replay of the one partition that ``abc pdr`` found different
ended in a broken pipe, so the target failed M01 for want of a counterexample. The M01 waiver
rests on its written argument until the whole proof has run.

