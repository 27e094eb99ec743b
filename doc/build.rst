Build and test flow
===================

Every check runs from the repository root through ``make``, and every output
goes to ``build/``, which you can delete at any time. The two chips are
described by their file lists, ``rtl/krk_full.f`` (top ``krk_qrs_top``) and
``rtl/krk_drive.f`` (top ``krk_qrs_drive_top``). A file list holds one
``+incdir+`` option and then one source path per line, relative to the
repository root and in compile order, so you can append a unit's files at the
end of the list.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on the four builds, then a Verible
       format check of every file under ``rtl/``
   * - ``make test``
     - Builds and runs every unit and top-level test, then prints one line per
       test and closes with ``N passed, N failed``
   * - ``make coverage``
     - Merges the coverage data that ``make test`` left in each test folder,
       after running only the tests whose data is missing, and checks the
       line, branch and cover-point figures of ``rtl/``
   * - ``make elab``
     - Reads each build into Yosys and fails on a latch, a combinational loop,
       an undriven signal or a net with conflicting drivers
   * - ``make mutants``
     - Applies every row of ``dv/mutants.tsv`` to a copy of the tree and runs
       the row's catching test
   * - ``make mutants-draw``
     - Draws new mutant rows and appends them to ``dv/mutants.tsv``
   * - ``make mutant-equiv ID=...``
     - Runs the eqy proof that the mutant of one row is equivalent
   * - ``make ci``
     - Runs ``lint``, ``test``, ``coverage``, ``elab``, ``formal`` and
       ``mutants`` in that order, and counts each as one check
   * - ``make lint-common``, ``make elab-common``
     - Lint and elaboration of the package and the common blocks alone
   * - ``make format``
     - Rewrites every file under ``rtl/`` in the Verible style
   * - ``make formal``
     - Runs the proofs that the fragments add to ``FORMAL_TARGETS``
   * - ``make test-NAME``, ``make list-tests``
     - Runs one test, or lists the test names
   * - ``make soak``, ``make soak-two``
     - Runs the long single-chip and two-chip robustness soaks, which are too
       long for ``make test``; their short forms (``top_soak``,
       ``top_soak_two``) run in ``make test``
   * - ``make accuracy``, ``make sfdr``
     - Runs the 200,000-shot accuracy run and the NCO purity run
   * - ``make synth``, ``make synth-drive``, ``make synth-unit UNIT=...``
     - Synthesizes and times a chip or one unit, outside CI (see Synthesis and
       timing)
   * - ``make pnr UNIT=...``, ``make pnr``
     - Lays out one unit, or every unit of ``PNR_UNITS`` in turn, outside CI
       (see Synthesis and timing, Layout)
   * - ``make gls``, ``make gls-x``, ``make gls-x-units``, ``make gls-compare``
     - Runs a top-level test on netlists in Verilator, a netlist from X
       through reset in Icarus, and the discriminator netlist beside its RTL,
       outside CI (see Gate-level simulation)
   * - ``make clean``
     - Removes ``build/``

You can run every target in parallel with ``make -jN``, and every build step
takes its jobs from that one pool, including the compile of each verilated
model. A check that cannot run is a failure. For example, ``make lint`` fails
while a top module does not exist yet.

Lint
----

Verilator and slang lint each build as separate jobs (``lint-verilator-full``,
``lint-slang-full`` and so on), so with ``make -k lint`` you see both reports
even when one of them fails.

Every Verilator waiver is a ``lint_off`` line in ``scripts/verilator.vlt``, and
each one has a comment above it that gives its reason. Do not put
``verilator lint_off`` comments in the RTL. The one exception is the assertion
macros in ``rtl/include/krk_assert.svh``, which turn ``SYNCASYNCNET`` off
around each ``disable iff`` and around the reset checks of
``KRK_ASSERT_ON_RESET``. Verilator keeps only the first synchronous use of
each net, so a waived assertion can hide a synchronous use of the reset in the
logic. The Verilator lint of each build therefore runs a second pass with
``SYNTHESIS`` defined, which drops the assertions and reports
``SYNCASYNCNET`` alone. Slang warnings are errors, and
``make lint`` also enables slang's checks for inferred latches, variables that
are never assigned and undriven output ports. If the format check fails, run
``make format`` and review the change before you commit it.

Elaboration
-----------

``scripts/elab.sh`` reads a build with ``read_slang -D SYNTHESIS``, so the
concurrent assertions are left out as in synthesis. After ``proc`` it
rejects any latch cell, and after ``flatten`` it runs ``check -assert``, which
rejects combinational loops, conflicting drivers and used wires without a
driver. The reader ties a variable that is never assigned to x, so the script
also rejects any signal tied to an x constant. Note that an incomplete
assignment in ``always_comb`` shows up as a logic loop, with the source line,
rather than as a latch. The Yosys log of each build is in
``build/elab/BUILD/yosys.log``.

Assertions
----------

Every module includes ``krk_assert.svh`` and calls the macros without a
trailing semicolon.

.. list-table::
   :header-rows: 1

   * - Macro
     - Use
   * - ``KRK_ASSERT(name, prop, clk, rst_n)``
     - Concurrent assertion, disabled while ``rst_n`` is low
   * - ``KRK_ASSERT_KNOWN(name, sig, clk, rst_n)``
     - ``sig`` has no X or Z bit
   * - ``KRK_ASSUME(name, prop, clk, rst_n)``
     - Concurrent assumption, for formal runs
   * - ``KRK_COVER(name, prop, clk, rst_n)``
     - Cover point
   * - ``KRK_ASSERT_ON_RESET(name, prop, clk)``
     - Concurrent assertion with no disable, for a property that reads a
       reset as data
   * - ``KRK_ASSERT_INIT(name, cond)``
     - Parameter check at elaboration, kept in synthesis

A failing assertion prints its name with ``$error``, which stops
a Verilator simulation with a non-zero exit status. The concurrent macros
expand to nothing when ``SYNTHESIS`` is defined.

Memories in simulation
----------------------

``krk_ram_sp`` and ``krk_ram_1r1w`` return read data in the cycle after the
read and in no other cycle. In Verilator they return random data after a
write, after an idle cycle and, for ``krk_ram_1r1w``, after a read of the row
written in the same cycle, because the macros do not specify these cases. You
must register read data that you need later. With ``+define+KRK_ASAP7_MACROS``
the wrappers place the ASAP7 macros, whose simulation models are in
``dv/models/``. Arrays of 4,096 bits or fewer stay in flops, and any other size
without a tiling stops elaboration.

.. list-table::
   :header-rows: 1

   * - Wrapper and size
     - Macros
   * - ``krk_ram_sp`` 256 x 128
     - one ``fakeram_256x128``
   * - ``krk_ram_sp`` 4,096 x 72
     - four ``fakeram7_2048x39``, two deep and two wide
   * - ``krk_ram_sp`` 2,048 x 78
     - two ``fakeram7_2048x39``, side by side
   * - ``krk_ram_1r1w`` 128 x 128
     - two ``fakeregfile_128x64``, side by side

Beside the RAM wrappers, both file lists hold ``krk_sync_cell``, a two-flop
synchronizer whose flops reset asynchronously to ``RESET_VALUE``. No chip of
this tree instantiates it.

Tests
-----

A simulation passes when it exits with status 0, prints a line that begins
with ``PASS`` and prints no line that begins with ``FAIL`` or ``%Error``, with
or without a simulation time in brackets before it (``[5039] %Error``). Print
``FAIL`` and a reason for every mismatch, and print progress as the test runs.
Each test is built with ``--assert`` and ``-Wall``, and warnings are errors. It
starts from random state (``--x-assign unique``, ``--x-initial unique`` and
``+verilator+rand+reset+2``) with its own fixed seed. ``make test SEED=N``
replaces every seed for one run. A test is stopped after ``TEST_TIMEOUT``
seconds of wall time (1,200 by default), or ``TIMEOUT_NAME`` for the test ``NAME``, and a
timeout is a failure. The build log, run log and result of a test are in
``build/tests/NAME/``.

To add the tests of a unit, you write ``dv/unit/UNIT/unit.mk``. The Makefile
includes every such fragment, and ``dv/top/top.mk`` for the top-level harness,
so you never edit the Makefile. A testbench takes one line, with the test name,
the testbench top, the sources, the seed and optionally extra Verilator flags
and run-time arguments:

.. code-block:: make

   QUEUE_FILES := $(KRK_COMMON_FILES) rtl/control/krk_event_queue.sv \
     dv/unit/event_queue/tb_krk_event_queue.sv

   $(eval $(call krk_sv_test,queue_order,tb_krk_event_queue,$(QUEUE_FILES),7))
   $(eval $(call krk_sv_test,queue_cancel,tb_krk_event_queue,$(QUEUE_FILES),8,,+cancel))

``KRK_COMMON_FILES`` holds the include directory, the package and the common
blocks, and ``KRK_MACRO_MODELS`` holds the macro models. Add a flag such as
``-Wno-UNUSEDSIGNAL`` only for a test that needs it. Any other program, such as
the C++ harness, is registered with ``krk_cmd_test``, which takes the test name,
the prerequisites that build the program and the command that runs it. The same
pass rule applies.

Test builds
-----------

Tests whose testbench top, sources and flags are identical share one build,
because the seed and the plusargs only matter at run time. The build is placed
under the first such test (``build/tests/integrator/obj`` also serves
``integrator_booking`` and ``integrator_random``), and a failed build writes a
failing result for every test that shares it. A parameter given with ``-G`` is
a flag, so it makes a separate build.

Each bench is verilated without ``--build`` and then compiled with the model's
own makefile from a recursive make, as one C++ file, which avoids the
precompiled headers and the repeated header parsing of a split build. The
compiles go through ccache (``OBJCACHE``), with its cache in ``build/ccache``,
so a rebuild of an unchanged file costs nothing. The Verilator runtime
(``verilated.o``, ``verilated_timing.o``, ``verilated_threads.o``,
``verilated_cov.o`` and ``verilated_covergroup.o``) is compiled once, with
``-Os``, into ``build/sim-runtime`` (``make sim-runtime``), and every bench
copies it. The C++ harnesses of the NCO and ingress benches take a second copy
from ``build/sim-runtime/harness``. A bench whose makefile would compile the
runtime with other commands compiles its own and says so in its build log.

Verilator copies the body of a task into every place that calls it. The link
and event queue benches therefore run their per-cycle checks and models in a
process of their own, woken once per cycle by the task that advances the
clock. Called from about 150 places, the checks had made 63 MB of C++ in the
link bench.

Each build writes ``build.time`` and each run ``run.time`` (user, system and
wall seconds) beside its log, and the summary of ``make test`` prints them
with their totals.

Most unit tests run for well under a second, so their benches are compiled
with ``KRK_SIM_OPT`` (``-O0``), which takes about half the CPU time of
``-Os``. The benches whose tests run long enough to repay the optimization
are listed in ``KRK_LONG_BENCHES`` in the Makefile and are compiled with
``KRK_SIM_OPT_LONG`` (``-Os``). For example, ``event_queue_trigger`` runs
for about 15 CPU seconds at ``-Os`` and for about 180 at ``-O0``. The link
bench stays at ``-O0``, because it builds in about 20 CPU seconds there and
64 at ``-Os``, for a run only 10 seconds shorter.

``make test`` runs in two passes. The first verilates both top-level models
while the harness and its tests compile, and builds the runtime. The second
compiles the two models ahead of everything else, then builds the unit
benches and runs every test, with the longest runs (listed in
``KRK_LONG_TESTS``) started first. Make starts ready targets in the order of
their prerequisites, so this order keeps the longest chain (verilation, model
compile, link, ``accuracy_long``) busy from the start.

``make test-NAME`` runs one test, and ``make test-A test-B`` runs several in
one make and summarizes them together, so that two tests that share a build
never build it at the same time.

The CPU time of each step of ``make test`` is given below, measured in one
``make ci`` with 8 jobs on a shared machine with a load of about 15, when the
suite held 25 unit tests and 44 top-level tests. Wall time on such a machine
tells you little. The unit bench builds took 2,418 CPU seconds when every test
had its own ``--binary`` build at ``-Os``.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU seconds
   * - Unit bench builds (21 builds for 25 tests)
     - 1,050
   * - Verilator runtime, once
     - 18
   * - Verilation of ``krk_qrs_top`` and ``krk_qrs_drive_top``
     - 43 and 20
   * - C++ compile of the full and drive-only models
     - 301 and 133
   * - Harness, models and top-level tests (55 files)
     - 157
   * - Top-level test runs (44) and accuracy runs (3)
     - 367 and 178
   * - Unit test runs (25)
     - 93
   * - ``make lint`` and ``make elab``
     - 55 and 129

Coverage
--------

Every test model is built with Verilator line and user coverage
(``KRK_COVERAGE_FLAGS`` in ``dv/coverage.mk``), and each test writes its
counters to ``build/tests/NAME/coverage.dat`` as it ends, so the suite runs
once for both ``make test`` and ``make coverage``. A test that you run by
hand writes coverage only when you give ``+verilator+coverage+file+PATH``,
which the accuracy driver takes as ``--coverage PATH``. The SFDR test passes
it to its frequency-set capture only. Its phase sweep is a second run of the
same program, which would overwrite the file, and it reaches no line or branch
that the first run misses.

The cover points of the test plan are bound into the units from
``dv/cover/``, which holds one file per unit (``krk_UNIT_cover.sv``) with the
cover module and its ``bind`` statement, and the helper that counts the
cycles after a software reset (``krk_cover_release.sv``). The top-level models
compile the files of their build (``KRK_COVER_POINTS_full`` and
``KRK_COVER_POINTS_drive`` in ``dv/coverage.mk``), and a unit bench adds those
of its own units to its sources:

.. code-block:: make

   TIMEBASE_FILES := $(KRK_COMMON_FILES) rtl/control/krk_timebase.sv \
     $(call krk_cover_points,timebase) dv/unit/timebase/tb_krk_timebase.sv

Add only units that the bench contains, because a cover module reads the
internal signals of its unit and imports its packages. The timebase, router
(``parity_unit``) and event queue benches carry their points this way.

``make coverage`` runs ``scripts/coverage.py``, which merges the data into
``build/coverage/merged.dat`` and ``merged.info``, prints lines and branches
per module and per ``rtl/`` folder, lists every cover point that was not hit
and closes with ``PASS coverage`` or one ``FAIL coverage`` line per reason. To
exclude a line, add it to ``dv/coverage_exclusions.txt`` as
``FILE | TEXT | REASON``, where ``TEXT`` is part of the source line. The rules
and the figures are in Verification (Coverage).

The cost of the instrumentation was measured with two ``make -j4 test`` runs
from an empty ``build/`` on one eight-core machine that other jobs shared at a
load average of about 25, so the times are only a guide.

.. list-table::
   :header-rows: 1

   * - Run
     - Wall time
     - CPU seconds
   * - Without coverage
     - 25 min 26 s
     - 1,602
   * - With coverage
     - 44 min 49 s
     - 2,519
   * - With coverage, less the three accuracy tests
     - 
     - 2,328

In the run without coverage the three accuracy tests stopped at once, because
SciPy was not installed yet. They passed in the run with coverage and took 191
CPU seconds when run again alone. Like for like, coverage therefore adds about
726 CPU seconds (45 %) to ``make test``. The split between the builds and the
runs was not measured. ``make coverage`` then takes about 2 seconds.

The C++ harnesses and the accuracy runs were counted later, and their extra
cost was measured one program at a time on the same shared machine. The
accuracy runs use the top-level testbench, which has the counters already, so
each of them only writes one more file of about 370 KB. The mixer bank harness
is compiled at ``-O0`` (``KRK_SIM_OPT``), because with coverage it takes about
350 CPU seconds to compile at ``-Os``.

.. list-table::
   :header-rows: 1

   * - Test
     - Build, without and with coverage
     - Run, without and with coverage
   * - ``nco_mixer``
     - 30 CPU s at ``-Os``, 81 CPU s at ``-O0``
     - 0.25 and 2.6 CPU s
   * - ``nco_sfdr``
     - not measured
     - 1.5 and 2.0 CPU s
   * - ``ingress``
     - not measured
     - 0.04 and 0.04 CPU s
   * - ``accuracy``
     - none, the testbench is shared
     - 49.8 and 51.0 CPU s, within the spread between runs

Top-level testbench
-------------------

The top-level testbench is a C++ harness in ``dv/top`` around the Verilated
chips. Each top is verilated once into a model library of its own
(``Vkrk_full`` and ``Vkrk_drive`` under ``build/top-tb``), and the harness, the
testbench models, the reference model and every test are compiled once and
linked into three executables. You choose the test with ``+test=NAME`` and list
the tests of an executable with ``--list``.

.. list-table::
   :header-rows: 1

   * - Executable
     - Chips
     - Tests
   * - ``krk_top_full``
     - one full chip
     - ``KRK_TEST(name, true)`` and ``KRK_TEST(name, false)``
   * - ``krk_top_drive``
     - one drive-only chip
     - ``KRK_TEST(name, false)``
   * - ``krk_top_two``
     - a full chip and a drive-only chip
     - ``KRK_TWO_CHIP_TEST(name)``

The define ``KRK_QUBITS`` selects the size of a build, and ``dv/top/top.mk``
passes the same value to Verilator and to the C++ compile, because the harness
and the reference model take every count and mask from ``dv/top/sizes.h``. The
widths of the format (5-bit channel and sequencer indices, 32-bit masks) are
named constants of their own there and do not change with the size.

.. list-table::
   :header-rows: 1

   * - Size
     - Folder
     - Executables
     - Tests
   * - 16 qubits (default)
     - ``build/top-tb``
     - all three
     - every ``top_*`` test
   * - 4 qubits (reduced)
     - ``build/top-tb-reduced``
     - ``krk_top_full``, ``krk_top_drive``
     - ``top_*_reduced``
   * - 24 qubits
     - ``build/top-tb-24``
     - all three
     - ``top_*_24``

``make top-tb-reduced`` builds the reduced chips and ``make top-tb-24`` the
24-qubit ones. A test is registered at 24 qubits with ``krk_top_test_24``,
which takes the arguments of ``krk_top_test``. ``make soak SOAK_QUBITS=24``
and ``make soak-two SOAK_QUBITS=24`` run the long soaks on the 24-qubit
chips, ``make synth-full_q24`` and ``make synth-drive_q24`` synthesize them
in ``build/synth-q24/``, and ``make synth-unit UNIT=... SYNTH_QUBITS=24``
synthesizes a unit at its 24-qubit parameters there. ``make pnr
PNR_QUBITS=24`` lays out the units whose parameters differ at 24 qubits in
``build/pnr-q24/``, and ``make pnr UNIT=... PNR_QUBITS=24`` one of them.

At 4 and 24 qubits the executables link the harness, the sources whose
functions other tests call, and only the test sources that register a test of
that size, so ``--list`` shows those tests. ``make top-tb-24-objects`` still
compiles every source at 24 qubits.

``make top-tb`` builds all three. The generated evaluation code is compiled
with ``TOP_TB_OPT_FAST`` (``-Os``) and the constructor and initialization code
with ``TOP_TB_OPT_SLOW`` (``-O0``), and you can override either on the command
line. A change to the harness or a test recompiles only that file and relinks.

Each chip is one ``Harness`` with its own AXI4-Lite master, AXI4 slave memory,
converter, qubit and waveform-generator models, reference model
(``model::Chip``), scoreboard and link port. A test receives the first chip as
``tb``. In a two-chip test ``tb`` is the full chip and ``tb.peer()`` the
drive-only chip. The clock, the sync source, the watchdog and the verdict are
shared, so ``tb.tick()`` advances both chips and one pulse on ``tb.sync``
reaches both. The drive-only chip's triggers act on the full chip's qubit
models, so a loop that measures on one chip and drives from the other closes.

The reference model predicts every packet of the transmitter from the local
results of the exported channels: its header cycle, sequence number, drop
count and entries, and any result dropped on a full channel queue. A header
counts the drops from the cycle in which the packet before it started, so a
drop in the cycle of a header is counted in the next one. The link port of the
chip decodes each packet at the transmit port and holds it against that
prediction, with the framing, the CRC (computed bit by bit) and the zero
fields. A header must come in its predicted cycle, or within 64 cycles when
the model knows a result's cycle only to a range. A packet may stop short only
within four cycles of a transmitter software reset. The receive side of the
model is fed with the words that the drive-only chip's port actually gets, so
it predicts the released remote results, the link_gap flags, the counters and
the error records from them.

In a two-chip run the link channel (``tb.bench().channel()``) carries the
full chip's transmit port to the drive-only chip's receive port. The full
chip's receive port is idle.

.. list-table::
   :header-rows: 1

   * - Call
     - Effect on the channel
   * - ``set_delay(cycles)``
     - fixed pipeline delay, 0 by default, so that a word sent in cycle *c*
       is received in cycle *c*
   * - ``set_drop_probability(p)``, ``drop_packet(index)``
     - the packet is lost
   * - ``set_flip_probability(p)``, ``flip_bit(index, word, bit)``
     - one bit of one word is inverted
   * - ``set_truncate_probability(p)``, ``truncate_packet(index, words)``
     - only the first words of the packet arrive
   * - ``set_idle_probability(p, cycles)``, ``idle_before(index, cycles)``
     - idle cycles before the packet, which delay it and everything after it
   * - ``idle_inside(index, word, cycles)``, ``sop_inside(index, word)``
     - an idle cycle, or a start-of-packet marker, inside the packet
   * - ``inject(words)``, ``inject_packet(words)``
     - words of the test's own after everything already queued

Packets are indexed from 0 in sending order. Probabilities are drawn per packet
from the test seed, and a fault given for an index replaces the draw.
``packets()`` lists every packet with its cycles and fault.

Result ring
-----------

Every top-level test runs with the result DMA enabled. Before the test
starts, each chip sets up a ring of 2^20 records and enables the DMA, and the
AXI4 slave model holds ``awready`` and ``wready`` low at random in 20 % of the
cycles each, which still keeps up with the peak record rate. The testbench
reads the ring from memory and never from the registers, so the ring does not
change the timing of a test. When the test ends, the harness waits until no
record has been made or written for 600 cycles, disables the DMA and matches
the ring against the reference model:

* Local and remote results per channel in window order, with every field.
* Error records per source in order, with every field. The timestamp must lie
  from 24 cycles before to 2,000 cycles after the cycle in which the model
  raised the error, because a late event is stamped when it was pushed.
* Every record that the ring lacks is counted in ``DROP_COUNT``,
  ``RECORD_DROP_COUNT`` or ``ERROR_DROP_COUNT``.

Arrival cycles are not compared. A refused result that can leave while a
window result of its channel is complete or due within seven cycles leaves at
once, and the model predicts its cycle exactly. The model accepts any other
refused or retired result up to 48 cycles later than the results ahead of it
allow, because its pacing waits for credits from the record path, which the
model does not follow. A weight that was never written is unknown, so a window
that reads one has no expected IQ or state. A hardware reset stops the ring,
and only the records made before it are matched.

A test that sets up a ring of its own (``RingReader``) releases the default
ring first, which is matched at that point. A test that must check results
through the registers alone calls ``tb.release_default_ring()`` and gives the
reason in its header comment. The accuracy runs take every result from the
default ring, so the AXI4-Lite master keeps its random stalls.

``top_record_paced`` and ``top_record_stall`` drive sixteen channels at the
peak rate (both contexts, 48-cycle windows) with a host that reads the ring
and sleeps on the notification.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``top_record_paced``
     - four refused acquires behind one window per run on every channel, a
       link peer sending eight results every 305 cycles, a slave that stalls
       in 10 % of the cycles, then a backward load that retires the newest
       acquire of channels 0, 5 and 10
     - every local and remote result on the ring, ``DROP_COUNT`` zero, and
       ``RECORD_DROP_COUNT`` and ``ERROR_DROP_COUNT`` equal to the error
       records missing
   * - ``top_record_stall``
     - a slave that accepts nothing for 10,000 cycles
     - overflow records whose bits 31:0 add up to ``DROP_COUNT`` and bits
       63:32 to ``RECORD_DROP_COUNT``, which with ``ERROR_DROP_COUNT`` account
       for every record missing
   * - ``top_acquire_stranded``
     - two 1,024-cycle windows and six refused acquires that fill the order
       store, a ninth acquire held at the queue's port with ``LATE_FIRE`` set,
       and a backward load of 10^6 cycles
     - the ninth acquire retired with erasure, refused and sync and an error
       record with cause 0x61, and a later window whose ``WAIT`` of 60 cycles
       gets a clean state 1

Known issues
------------

``dv/known_issues.txt`` lists tests that are known to fail, one per line, with
the test name and then the reason. A listed test still runs. If it fails it is
reported as ``KNOWN`` with its reason and does not fail ``make test``, and the
number of known failures is printed above the closing line. If it passes it is
reported as passing with a note to remove it from the list.

Mutants
-------

``dv/mutants.tsv`` holds deliberate one-line faults in the RTL. A fault is only
ever applied to a copy of the tree. It is never written to ``rtl/``, and no
parameter or define of the design selects it. Each row has an identifier, the
file and line, the unit, the class (``control`` or ``data``), the old and new
text of the line, the catching test and an optional waiver reason. A row is
committed before it is first run. Later draws only add rows, and a row is
removed only when it does not build or its line is gone.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs every row of the table, and ``make ci`` calls it. It
builds the Verilator runtime and then runs every catching test on the unchanged
tree in one make, which reuses the benches that ``make test`` has already
built. A test that ``make test`` has already passed is not run again when its
result is newer than every file of the tree and than its bench, its command
(``build/tests/NAME/command``) is the one that make would give it now and its
wall time was under ``MUTANT_TIMEOUT``. In ``make ci`` this takes every
catching test from the ``test`` target. A row whose catching test fails
there is reported as ``BASELINE`` and is not run.

Each other row is then copied to ``build/mutants/ID/``, where its fault is
applied. Only the bench of its catching test is built there, as in
``make test`` but at ``-O0`` throughout, and links the runtime of the
unchanged tree. The benches of ``KRK_LONG_BENCHES`` and the fast files of the
top-level model are built at ``-Os`` by ``make test``, which tripled the
build of a mutant of ``router_random`` while its run stops within seconds. Most verilated C++ files of a mutant equal
those of the unchanged bench, so ``scripts/mutant_compile.py``, which the run
sets as Verilator's ``OBJCACHE``, copies the unchanged bench's object for each
such file. It compiles the file when the file or any generated header differs,
which happens for every file when a fault renames a member of the model.
For a top-level test the unchanged tree's harness and runtime objects are
copied in with their times, so only the chip model is verilated and compiled
again. The test runs with the command that make gives it and is stopped at
its first ``FAIL`` or ``%Error`` line, which already decides the verdict.
``MUTANT_JOBS`` rows run at a time, by default as many as the jobs of your
``make -jN`` or, without ``-j``, one per core. The rows that took longest in
the previous run start first, from the times kept in
``build/mutants/durations.tsv``. Each verdict is printed as it comes, with the
wall time of its row and the CPU seconds of its build and of its run, and the
run closes with its wall time, the CPU seconds of every row's builds and runs
and ``N passed, N failed``.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - ``KILLED``
     - The test failed, by a check, an assertion or the testbench's own cycle
       watchdog
   * - ``SURVIVED``
     - The test passed
   * - ``EQUIVALENT``
     - The test passed, and the row's eqy proof (``dv/eqy/ID.eqy``) shows
       that the mutant cannot be told apart from the design
   * - ``NOBUILD``
     - The mutant did not build
   * - ``TIMEOUT``
     - The test ran past ``MUTANT_TIMEOUT`` seconds of wall time (300 by
       default)
   * - ``GONE``
     - The old text is no longer in the file
   * - ``NOTEST``
     - The row names no catching test
   * - ``BASELINE``
     - The catching test fails without the fault

Only ``KILLED``, ``EQUIVALENT``, or ``SURVIVED`` on a row with a waiver
reason, counts as a pass. A build error or a wall-clock time-out is never a
kill. A survivor gets a new test that checks the specified behaviour, with
expected values from the specification or a model, or an eqy proof. At most
two rows may be waived without a proof, and the run fails if more are.

A proof is run only when the row's test passes. ``make mutant-equiv ID=M027``
runs the proof of row M027 alone. It writes the mutated file to
``build/eqy/M027/gate`` and runs ``dv/eqy/M027.eqy`` there, and it passes only
when eqy proves every partition.

Drawing rows
~~~~~~~~~~~~

``make mutants-draw`` lists the mutable lines of ``rtl/readout``,
``rtl/control``, ``rtl/host`` and ``rtl/link``, shuffles them with ``shuf``,
whose random source is derived from the phrase in ``scripts/mutant-seed.txt``,
and adds 30 rows, half of them from control lines. A control line is a line
inside ``always_ff`` or ``always_comb`` that names a state, valid, ready or
enable signal, is a case item, or is the condition of an ``if`` or ``case``.
The fault of each line is picked from a fixed list of operators: ``==`` and
``!=`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``+`` and ``-`` swapped,
``&&`` and ``||`` swapped, ``&`` and ``|`` swapped, ``1'b0`` and ``1'b1``
swapped, a constant bit index plus one, and an inverted ``if`` condition.

With ``MUTANT_MODULES`` the draw takes two rows from each named module, one
control line and one data line. A module without control lines, or without
data lines, leaves that row to the other named modules, so that half of the
new rows stay in control logic. A module with no line that an operator
applies to gets no row, and the draw says so.

After a draw you fill in the catching test of each new row and commit the
table before you run it.

Results
~~~~~~~

The table holds 66 rows, 33 of them in control logic, over the timebase,
sequencer (fetch, control, timeline, ALU, registers and barrier), event queue,
router (wait, parity and core), ingress, NCO and mixer bank, integrator,
discriminator, readout registers, capture buffer, link (transmitter,
receiver, registers and CRC) and host (registers, error collector, record path
and DMA). The identifiers run from M001 to M067, and M036 is not in the table.
Rows M039 to M054 were drawn with this command:

.. code-block:: text

   make mutants-draw MUTANT_MODULES="krk_crc16 krk_discriminator krk_mixer krk_sincos krk_sincos_table krk_router krk_barrier krk_parity_unit krk_seq_fetch krk_time_copy"

The sine table and the timestamp copy got no row, because no operator of the
list applies to any of their lines. Rows M055 to M066 were drawn once the
changes to their files had landed, with this command:

.. code-block:: text

   make mutants-draw MUTANT_MODULES="krk_capture krk_record_path krk_link_tx krk_dma_engine krk_error_collector krk_readout_regs"

Row M067 was written by hand for the retire that the sequencer's timeline
takes for its cursor and frame instructions, which leaves out the check of
an ADVANCE_R phase.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rows
   * - ``KILLED``
     - 65
   * - ``EQUIVALENT``
     - 1 (M027, the reset value of a sync flag that is cleared whenever a
       window is booked)
   * - ``SURVIVED``, ``NOBUILD``, ``TIMEOUT``, ``GONE``, ``BASELINE``
     - 0

No row is waived. Every kill is a failed check or assertion of the catching
test. Two of them end on a testbench's own cycle bound: the sequencer program
that never ends (M022) and the DMA that never drains (M038).

The counts of rows M001 to M054 come from one run of ``make mutants
MUTANT_JOBS=3`` over the table as it was then, the eqy proof of M027
included, with the benches of the unchanged tree already built. Rows M055 to
M066 were run on their own with ``scripts/mutants.py run --jobs 3 --only
M055 ... M066``, which took 18 min 36 s, and all twelve were killed. Row
M067 was run on its own with ``scripts/mutants.py run --jobs 1 --only
M067``, and its test failed after 93 s on the assertion
``timeline_retire_exact``. The
machine was shared with other builds at a load average of 15 to 25 on 8 cores,
so every job had well under one core. The earlier run in the table was made
before objects were copied from the unchanged bench, and M027 was proved apart
from it by ``make mutant-equiv ID=M027`` in 3 min 56 s. The ``make mutants`` of the CI run of
this tree ran all 66 rows on two jobs in 35 min 15 s, with the verdicts of
the table.

.. list-table::
   :header-rows: 1

   * - Run
     - Wall time
     - CPU time
   * - ``make mutants MUTANT_JOBS=3``
     - 18 min 30 s
     - 36 min 8 s
   * - The same without copied objects and without the proof
     - 43 min 25 s
     - 54 min 52 s

The run on eight cores was not measured. From the CPU time, ``make mutants``
with eight jobs on an otherwise idle machine should take about 6 minutes, and
with three jobs about 13 minutes.

Gate-level simulation
---------------------

The gate-level runs take the netlists of the stock flow, with the ASAP7 cell
models of the platform (the ``*RVT*.v`` files and ``empty.v`` under
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the macro models in
``dv/models/``. The Verilator runs take the flops and latches from
``dv/gls/krk_asap7_seq_cells.v`` instead (see Sequential cells in Verilator),
and they verilate the larger netlist modules as hierarchical blocks (see
Hierarchical verilation).
``make gls`` runs one top-level test in Verilator with the C++ harness.
``make gls-x`` starts a chip netlist from X in Icarus and checks that every
control output is known once reset ends. ``make gls-x-units`` does the same
for the units that only the full chip has and for the timebase, and ``make gls-compare`` runs the
discriminator netlist beside its RTL in Verilator. None of them runs in CI.

The sign-off runs are made on the whole netlist of each chip at the reduced
size of four qubits, because the full chip netlist at 16 qubits is too large
for either simulator on this machine (see Results). You choose the chip with
``GLS_CHIP``, the size with ``GLS_QUBITS`` and, for ``make gls``, the scope
with ``GLS_SCOPE``:

.. code-block:: sh

   make gls GLS_SCOPE=chip GLS_QUBITS=4                 # active_reset on the full chip netlist
   make gls GLS_SCOPE=chip GLS_QUBITS=4 GLS_CHIP=drive  # link_loss on the drive-only chip netlist
   make gls-x GLS_QUBITS=4                              # reset from X on the full chip netlist
   make gls-x GLS_QUBITS=4 GLS_CHIP=drive               # reset from X on the drive-only chip netlist
   make gls                          # unit netlists in the RTL full chip at 16 qubits
   make gls GLS_CHIP=drive           # unit netlists in the RTL drive-only chip
   make gls-x-units                  # reset from X on unit netlists of the full chip
   make gls-compare                  # discriminator netlist against its RTL

On the full chip the test is ``active_reset``, the measure-then-conditional
pulse loop in both of its forms. The drive-only chip has no readout, so it
runs ``link_loss`` with an RTL full chip of the same size on its link. There
the full chip measures, the drive-only chip plays the X pulse on the remote
result, and one packet of the loop is lost. Both tests use the seeds of
``make test`` and the pass rule of Tests.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``GLS_CHIP``
     - ``full``
     - ``full`` or ``drive``
   * - ``GLS_QUBITS``
     - 16
     - 16, or 4 for the chips of ``rtl/krk_full_q4.f`` and
       ``rtl/krk_drive_q4.f`` (see Chip sizes)
   * - ``GLS_SCOPE``
     - ``units``
     - ``units`` runs the RTL chip with the units of ``GLS_UNITS`` as
       netlists, ``chip`` runs the whole chip netlist
   * - ``GLS_UNITS``
     - ``krk_router krk_discriminator krk_timebase`` (full),
       ``krk_router krk_link_rx krk_timebase`` (drive)
     - units replaced by their netlists
   * - ``GLS_X_UNITS``
     - ``krk_link_tx krk_integrator krk_discriminator krk_ingress
       krk_capture krk_nco_mixer krk_readout_regs krk_timebase``
     - units that ``make gls-x-units`` starts from X
   * - ``GLS_CYCLES``
     - 200
     - cycles checked after reset by ``make gls-x`` and ``make gls-x-units``
   * - ``GLS_COMPARE_CYCLES``
     - 20,000
     - cycles compared by ``make gls-compare``
   * - ``GLS_COMPARE_MODELS``
     - ``project``
     - ``platform`` runs ``make gls-compare`` with the sequential cells of
       the platform, which shows the Verilator fault
   * - ``GLS_TIMEOUT``
     - 7,200
     - seconds after which a test or an Icarus run fails
   * - ``GLS_MEMORY_KB``
     - 16,000,000
     - virtual memory cap of verilation and of Icarus, in KiB
   * - ``GLS_X_ARGS``
     - none
     - extra plusargs of the Icarus runs, such as ``+reset_cycles=0`` for a
       run without reset, which must fail on a chip
   * - ``GLS_HIER_BLOCKS``
     - see Hierarchical verilation
     - netlist modules that Verilator builds as hierarchical blocks, none
       for a flat model

A chip netlist at 16 qubits is the one of ``make synth`` or
``make synth-drive`` in ``build/synth/``, or in the folder that you give as
``SYNTH_BUILD``. At four qubits it is the one of ``make synth-full_q4`` or
``make synth-drive_q4`` in ``build/synth-q4/`` (``SYNTH_BUILD_Q4``). If the
netlist is missing, ``make gls GLS_SCOPE=chip`` and ``make gls-x`` synthesize
it there without the timing step. A netlist that is present is used as it
is, so you must delete it, or run the synthesis target again, after a change
of the RTL.

Chip sizes
~~~~~~~~~~

The define ``KRK_QUBITS`` sets the number of channels and sequencers in
``krk_pkg`` (see the interface specification, Size select). The reduced file
lists ``rtl/krk_full_q4.f`` and ``rtl/krk_drive_q4.f`` hold
``+define+KRK_QUBITS=4`` and include the default list of their chip with
``-f``. ``syn/file_list.mk`` reads such a list in line order and expands each
nested list, and ``syn/config.mk`` passes its sources, include folders and
defines to the flow, so the synthesis of a ``KRK_BUILD`` of ``full_q4`` or
``drive_q4`` reads the same sources as Verilator does. The gate-level flow
takes its RTL sources for ``GLS_SCOPE=units``, and the defines of the Icarus
compile, from the same expanded list. The reduced chips have the names of
the full-size tops, so their netlists, models and logs go to folders with
``-q4`` in the name.

A reduced chip has the ports of the full-size chip except for the trigger
ports, which are ``N_SEQUENCERS`` wide, since the format's widths do not change
with the size. ``make gls`` at four qubits links the netlist with the
harness objects and, for the drive-only chip, the RTL full chip of
``build/top-tb-reduced`` (see Top-level testbench), which ``make gls`` builds
if they are missing. That testbench has no two-chip runner, so the drive-only
run compiles ``dv/top/main.cpp`` for the two-chip bench at four qubits into
its own folder (``main_two.o``).

Unit netlists
~~~~~~~~~~~~~

Each unit of ``GLS_UNITS`` is synthesized with the flow settings of
``make synth``, its modules kept and merged, into ``build/gls/synth/UNIT/``
(``build/gls/synth-q4/UNIT/`` at four qubits). It is read from the full
chip's file list of the size, which holds every unit. The step stops before
timing and runs again only when a source changes. It clears
``SYNTH_KEEP_MODULES``, because Yosys stops when a module named there, such
as ``krk_time_copy``, is missing from the unit. Every unit in the default
lists is used at its default parameters, so one netlist serves all of its
instances (the sixteen discriminators, for example).
``dv/gls/prefix_modules.py`` renames the kept modules below the unit's top
with the unit name in front, because a kept FIFO or wait unit would otherwise
clash with the RTL module of the same name. The RTL file of the unit is left
out of the build.

The router and the link receiver have unpacked array ports, which the netlist
flattens into one vector per port with element 0 in the top bits. Each of them
runs behind a wrapper of the same name in ``dv/gls/``, which packs and unpacks
the arrays around the renamed netlist (``krk_router_netlist``). A unit with
unpacked array ports and no wrapper will not verilate.

Hierarchical verilation
~~~~~~~~~~~~~~~~~~~~~~~

Verilator flattens a design before it orders the logic, so its memory grows
with the number of cell instances, by about 15 kB each. ``make gls`` therefore
passes ``--hierarchical`` and names the modules of ``GLS_HIER_BLOCKS`` as
``hier_block`` in ``build/gls/CHIP-SCOPE/hier.vlt``. Verilator then builds
each of these modules once, in a process of its own, however many instances
it has, and the model of the chip calls the compiled blocks. The link adds
the library of each block, which ``model/hier_libs`` lists. The lists below
hold at both sizes, because the merge step keeps the same modules at four
qubits as at 16.

.. list-table::
   :header-rows: 1

   * - Scope
     - Hierarchical blocks
   * - ``units``
     - the top of each unit netlist (``krk_router_netlist``,
       ``krk_link_rx_netlist``, ``krk_discriminator``, ``krk_timebase``)
   * - ``chip``, drive-only
     - ``krk_event_queue``, the five sequencer modules (``krk_seq_alu``,
       ``krk_seq_control``, ``krk_seq_fetch``, ``krk_seq_regs``,
       ``krk_seq_timeline``), ``krk_wait_unit``, ``krk_parity_unit`` and
       ``krk_record_path``
   * - ``chip``, full
     - the same, with the two event queue modules under the names that the
       merge step gives them, and ``krk_discriminator``,
       ``krk_integrator``, ``krk_mixer`` and ``krk_nco_channel``

The first Verilator process reads every source, writes the make file of the
blocks and ends. ``make gls`` gives it a make command that does nothing,
because Verilator would otherwise run that make file itself and hold its own
memory until the last block is done. The make file then verilates the blocks
one at a time and the model of the chip last, with the time and memory of the
largest process in ``model/blocks.log``. Note that every block process reads
every source before it keeps its own module, so a block costs about as much
memory as the first process.

Sequential cells in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every flop and latch of the platform models is built from a sequential UDP
(``altos_dff``, ``altos_dff_sr_0``, ``altos_latch`` and the rest). Verilator
5.052 turns each such UDP into a block that runs on every change of the clock
and writes the UDP output with blocking assignments. It then puts the blocks
of all flops on one clock into one function in an order of its own choice.
Where the block of a flop comes after the block of the flop that feeds it,
the flop reads the value its driver took at the same edge, so a new value
passes two flops in one cycle. Icarus schedules a UDP output as an event and
does not do this. The combinational cells are built from gate primitives and
are not affected.

The Verilator runs therefore leave out the sequential cell file of the
platform and take ``dv/gls/krk_asap7_seq_cells.v`` in its place. It models
every cell of that file (flops with and without asynchronous set and reset,
latches, clock gates and scan flops) from the ``ff``, ``latch`` or
``statetable`` group of the cell's Liberty file, with nonblocking writes. The
Icarus runs keep the platform models, so that the X checks see the platform's
own X behaviour.

The flop with asynchronous preset and clear (``DFFASRHQNx1``, the only one
in the netlists) also takes the value of a low pin at each clock edge. The
harness drives ``rst_ni`` low before the first evaluation, so Verilator sees
no falling edge of the reset. On a seed whose initial state already holds the
reset synchronizer's output low, no flop behind it saw an edge either, and
each left reset with its random initial state.

``make gls-compare`` shows the fault and its fix on the discriminator. It
drives the RTL and the renamed netlist (``krk_discriminator_netlist``) with the
same random inputs, 20,000 cycles by default, and fails on any output bit that
differs once the eight-cycle warm-up after reset has passed. The discriminator
has no state beyond its pipeline, so every output bit must match. With
``GLS_COMPARE_MODELS=platform`` it runs on the platform's sequential cells.

Reset from X
~~~~~~~~~~~~

``make gls-x`` compiles ``dv/gls/krk_gls_x_tb.sv`` with the chip netlist in
Icarus, where every flop starts as X and every macro output is X until its
first clock. The testbench imports ``krk_pkg``, which is compiled with the
defines of the chip's file list, so its port widths follow the size. It ties
every input to a known idle value, with the AXI response ready inputs high,
and holds ``rst_ni`` low for 16 cycles from time zero. It then releases the
reset and samples the outputs at the falling clock edge of each of the next
``GLS_CYCLES`` cycles. The run fails on an X or Z bit in any of these
outputs:

- ``trig_valid_o``
- ``link_tx_valid_o`` and ``link_tx_sop_o`` (full chip)
- ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
  ``s_axil_arready_o`` and ``s_axil_rvalid_o``
- ``m_axi_awvalid_o``, ``m_axi_wvalid_o`` and ``m_axi_bready_o``
- ``irq_o``

The log also gives the reset cycle in which these outputs first became known,
and notes data outputs that are still unknown at the end, which do not fail
the run. Verilator has no X, so ``make gls`` starts from random state as
``make test`` does.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/gls/CHIP-SCOPE/sources.f``
     - sources of the Verilator build (``CHIP-q4-SCOPE`` at four qubits, as
       for every folder below)
   * - ``build/gls/CHIP-SCOPE/model/verilate.log``, ``blocks.log``,
       ``build.log``
     - first verilation, verilation of the hierarchical blocks and the chip,
       and C++ compile of the gate-level model
   * - ``build/gls/CHIP-SCOPE/test/run.log``
     - test output, which ends with its time and peak memory
   * - ``build/gls/CHIP-x/compile.log``, ``run.log``
     - Icarus compile and run
   * - ``build/gls/x-units/UNIT/compile.log``, ``run.log``, ``result``
     - Icarus compile, run and verdict of one unit of ``make gls-x-units``
   * - ``build/gls/compare-MODELS/build.log``, ``run.log``
     - build and run of ``make gls-compare``

Reset from X on units
~~~~~~~~~~~~~~~~~~~~~

The full chip netlist at 16 qubits is too large for Icarus on this machine
(see Results), so ``make gls-x-units`` runs the same check at that size on
unit netlists. At four qubits ``make gls-x`` covers the whole full chip. The
``make gls-x`` run of the drive-only chip covers the sequencers, event queues,
router, timebase, link receiver, host registers and DMA, because both chips
use the same source of these units. The units of ``GLS_X_UNITS`` are those
that only the full chip has, the NCO and mixer bank being the largest, and
the timebase. The
link transmitter drives ``link_tx_valid_o`` and ``link_tx_sop_o`` of the
chip, and each readout unit drives a handshake that reaches the router, the
capture path or the host. Each unit is synthesized as for ``make gls`` and
compiled with ``dv/gls/krk_gls_x_unit_tb.sv``, which selects it with a define
(``KRK_GLS_X_LINK_TX`` and so on). The testbench ties every input to zero,
holds ``rst_ni`` low for 16 cycles from time zero and then fails on an X or Z
bit in any of these outputs during the next ``GLS_CYCLES`` cycles. The
timebase is also driven after reset with a ``LOAD_NOW``, an alignment, a
glitch, a realignment and a missing sync, and its register reads, loads and
error events are checked against the specification, because an idle run
would leave its load paths unused:

.. list-table::
   :header-rows: 1

   * - Unit
     - Control outputs checked
   * - ``krk_link_tx``
     - ``tx_valid_o``, ``tx_sop_o``, ``packet_sent_o``, ``error_o.valid``
   * - ``krk_integrator``
     - ``acq_ready_o``, ``weight_rsp_o.ack``, ``result_o.valid``,
       ``error_o.valid``, ``context_busy_o``
   * - ``krk_discriminator``
     - ``result_o.valid``
   * - ``krk_ingress``
     - ``ingress_o.valid``, ``reg_rsp_o.ack``, ``error_o.valid``, ``irq_o``
   * - ``krk_capture``
     - ``reg_rsp_o.ack``, ``data_rsp_o.ack``
   * - ``krk_nco_mixer``
     - ``reg_rsp_o.ack`` and the ``valid`` bit of every ``sample_o`` channel
   * - ``krk_readout_regs``
     - ``reg_rsp_o.ack``, ``weight_rsp_o.ack`` and the ``valid`` bit of every
       ``channel_weight_req_o`` channel

Every unit runs even when an earlier one fails, and the target closes with
``gls-x-units: N passed, N failed``.

Results
~~~~~~~

The runs at four qubits below were made on the RTL of format version 2, one
after the other, on an 8-core machine with 24 GB that other jobs shared. Each
netlist was synthesized by the synthesis step of ``make gls-x`` (``gls-synth-TOP``),
which stops before timing, and ``make gls`` then used it as it was. The cell
counts come from ``synth_stat.txt`` and include every instance of a kept
module. Every Verilator run took its sequential cells from
``dv/gls/krk_asap7_seq_cells.v`` (with the clock-edge reset of Sequential
cells in Verilator) and built the hierarchical blocks of Hierarchical
verilation, and the models were compiled with ``TOP_TB_OPT_FAST=-O1`` on the
command line, which compiles faster than the default ``-Os``. Memory is the
peak resident size of the largest process.
The full chip rows are of the format-2 RTL before the 24-qubit changes (the
barrier's padded cursor tree, the link transmitter's 16 results per packet
and its counting function, the NCO bank's three-feedline select, the router's
four timestamp copies and the shared CRC start value), and were not run again.
The drive-only chip rows are of the present RTL, on which they were run again
on a quieter machine. On the earlier RTL the drive-only chip netlist had
250,955 cells, and the same runs passed with the same cycle and packet counts.

.. list-table::
   :header-rows: 1

   * - Netlist at four qubits
     - Cells
     - Synthesis
   * - drive-only chip (``krk_qrs_drive_top``), present RTL
     - 250,919
     - 194 s
   * - full chip (``krk_qrs_top``)
     - 788,011
     - 856 s

.. list-table::
   :header-rows: 1

   * - Command
     - Result
     - Time and peak memory
   * - ``make gls GLS_SCOPE=chip GLS_QUBITS=4``
     - ``active_reset`` passes, 5,208 cycles, 6 triggers matched and none
       late, 4 records on the ring, all as the reference model expects
     - first process 56 s and 3.7 GB, blocks and chip 1,206 s and 4.1 GB,
       C++ compile 660 s with two jobs, test 17 s, 1,939 s in all
   * - ``make gls GLS_SCOPE=chip GLS_QUBITS=4 GLS_CHIP=drive``
     - ``link_loss`` passes with an RTL full chip at four qubits, 9,255
       cycles. The drive-only chip received 11 packets and matched its 3
       triggers, the lost round took the timeout default with the
       ``link_gap`` flag, and the full chip sent and checked 12 packets
     - first process 15 s and 1.5 GB, blocks and chip 213 s and 1.2 GB, C++
       compile 150 s with two jobs, test 4 s, 383 s in all
   * - ``make gls-x GLS_QUBITS=4``
     - passes: every control output is known from the first reset cycle and
       for the 200 cycles after reset. ``s_axil_rdata_o`` and
       ``m_axi_wdata_o`` stay unknown, since no read or write was made
     - Icarus compile 106 s and 7.7 GB, run 156 s and 3.1 GB
   * - ``make gls-x GLS_QUBITS=4 GLS_CHIP=drive``
     - passes, with the same notes as the full chip
     - Icarus compile 18 s and 2.6 GB, run 37 s and 1.0 GB

On the RTL before format version 2, with the flop model before its clock-edge
reset, the drive-only chip passed as above on most seeds of the initial state
and failed on seeds 14 and 17, and the full chip failed ``active_reset`` on
seeds 4 and 13 from cycle 6 like a chip that was never reset, because
Verilator never saw a reset edge on the flops held in reset from the first
evaluation. The runs of ``GLS_X_ARGS=+reset_cycles=0``, which must fail, were
made there: 2,202 and 1,802 unknown control values in the 200 cycles.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
     - Time and peak memory
   * - ``make gls-compare``
     - passes at 16 qubits, 20,000 cycles and 9,965 results with every output
       bit equal, on a discriminator netlist read from the expanded file
       list
     - synthesis 76 s, build and run 152 s in all

At four qubits each Icarus run takes about 0.6 s per cycle on the full chip
and 0.25 s on the drive-only chip, from reset through the 200 cycles, so both
fit well within an hour. The full chip netlist at 16 qubits has 3,067,695
cells, four times as many as at four qubits, and by the 7.7 GB of its Icarus
compile here it would need about 30 GB, more than the machine has.

The following were not run at four qubits:

- ``make synth-full_q4`` and ``make synth-drive_q4``, so the reduced chips
  have not been timed.
- ``make gls`` and ``make gls-x-units`` with ``GLS_QUBITS=4`` and unit
  netlists, which the whole chip netlists make unnecessary at this size.

The four runs at 16 qubits in the table below were made on the present RTL,
with the size select and format version 2, one after the other on the 8-core
machine with 24 GB beside two layout runs. ``make gls`` synthesized its unit
netlists itself (router 65 s, discriminator 51 s, timebase 23 s and link
receiver 19 s), and ``make gls-x GLS_CHIP=drive`` took the netlist of
``make synth-drive`` of the same RTL (see the synthesis guide, Chips). For
these runs the link receiver's wrapper in ``dv/gls`` passes the receiver's
channel error port, which the chip connects since format version 2, and
without which the drive-only chip did not verilate. The cell counts come from
``synth_stat.txt`` and include every instance of a kept module. Every
Verilator run took its sequential cells from ``dv/gls/krk_asap7_seq_cells.v``
and built its hierarchical blocks as in Hierarchical verilation, and every
gate-level model was compiled with ``TOP_TB_OPT_FAST=-O1`` on the command
line, which compiles faster than the default ``-Os`` and still runs the test
in seconds. Memory is the peak resident size of the largest process.

.. list-table::
   :header-rows: 1

   * - Command
     - Netlists
     - Result
     - Time and peak memory
   * - ``make gls``
     - router (194,841 cells), discriminator (14,845 cells, 16 instances)
       and timebase (6,135 cells) in the RTL full chip, on the present RTL
     - ``active_reset`` passes, 5,208 cycles, 6 triggers matched and none
       late, 4 records on the ring, all as the reference model expects
     - first process 29 s and 1.7 GB, blocks and chip 402 s and 3.3 GB,
       C++ compile 641 s with two jobs at ``-Os``, test 9 s, 24 min 49 s in
       all with the unit syntheses, beside other builds
   * - ``make gls GLS_CHIP=drive``
     - router, link receiver (8,323 cells) and timebase in the RTL drive-only
       chip, on the present RTL
     - ``link_loss`` passes, 9,255 cycles. The drive-only chip received 11
       packets and matched its 3 triggers, the lost round took the timeout
       default with the ``link_gap`` flag, and the full chip sent and checked
       12 packets
     - first process 16 s and 1.1 GB, blocks and chip 274 s and 3.3 GB,
       C++ compile 620 s at ``-Os``, test 21 s, 16 min 39 s in all
   * - ``make gls-x GLS_CHIP=drive``
     - the drive-only chip netlist of ``make synth-drive`` (994,561 cells)
     - passes: every control output is known from the first reset cycle
       and for the 200 cycles after reset. ``s_axil_rdata_o`` and
       ``m_axi_wdata_o`` stay unknown, since no read or write was made
     - Icarus compile 89 s and 10.0 GB, run 157 s and 4.0 GB
   * - ``make gls-x GLS_CHIP=drive GLS_X_ARGS=+reset_cycles=0``
     - the same netlist, never reset
     - fails as it must, with 1,802 unknown control values in the 200 cycles
     - run 127 s and 4.0 GB, on the compile above

The runs below were made on the release RTL, before the size select, or on
the RTL before the release's last three changes (the timeline's own retire,
the trigger queue's port identifier and the reset of the capture start time),
on an 8-core machine with 24 GB that three layout runs of up to 11 GB each, a
chip synthesis and other jobs kept at a load average near 15, so the wall
times are long. On the release RTL ``make gls`` passed with a router of
198,245 cells, discriminators of 14,839 cells and a timebase of 6,284 cells
in 492 s, and ``make gls GLS_CHIP=drive`` passed with a link receiver of
7,576 cells in 9,236 cycles. Memory is given for the unit runs both for the largest
process and for the sum with the first process (see below).

.. list-table::
   :header-rows: 1

   * - Command
     - Netlists
     - Result
     - Time and peak memory
   * - ``make gls GLS_CHIP=drive GLS_UNITS="krk_link_rx krk_timebase"``
     - link receiver and timebase in the RTL drive-only chip, with the first
       process ending before the blocks
     - ``link_loss`` passes, as above
     - first process 3 s and 0.21 GB, blocks and chip 34 s and 0.37 GB, C++
       compile 81 s, test 6 s
   * - ``make gls-compare``
     - discriminator beside its RTL, without hierarchical blocks
     - passes, 20,000 cycles and 9,965 results with every output bit equal
     - build 136 s and 0.44 GB, run 1 s
   * - ``make gls GLS_CHIP=drive GLS_SCOPE=chip``
     - the drive-only chip netlist of ``make synth-drive`` (1,001,060 cells,
       41 MB of Verilog), at an 8 GB cap
     - not finished. The first process and six of the nine blocks
       (``krk_event_queue`` and the five sequencer modules) were verilated.
       The kernel then stopped the ``krk_record_path`` block, which was
       started with ``oom_score_adj`` 1000, when the layout runs left no
       memory free. The other two blocks, the model of the chip, its
       compile and the test were not reached
     - first process 63 s and 4.4 GB, each block 24 s to 54 s and 1.7 GB,
       7 min 25 s in all until the stop
   * - ``make gls-x GLS_CHIP=drive``
     - the drive-only chip netlist (980,969 cells) of the RTL after these
       three changes and before the DMA engine's change that gives buffered
       records a turn behind an overflow record
     - passes: every control output is known from the first reset cycle
       and for the 200 cycles after reset. ``s_axil_rdata_o`` and
       ``m_axi_wdata_o`` stay unknown, since no read or write was made
     - synthesis without the timing step 2,376 s, Icarus compile 244 s and
       9.9 GB, run 210 s and 4.0 GB

The drive-only chip netlist was also tried twice with the first process
waiting for the blocks. Both tries were stopped by hand to leave memory to the
layout runs, when the first process held 4.3 GB, a block 1.7 GB more, and
less than 1.3 GB was left free. No process came near the 8 GB cap, but the model of the chip
was never reached, so whether the whole run fits is not known.

Every Verilator run above was made with the first process ending before the
blocks, as ``make gls`` now does. The flat models took 6.5 GB on the full chip and
3.7 GB on the drive-only chip on earlier RTL. A hierarchical
verilation takes longer than a flat one, because every block process reads
every netlist again.

These runs of earlier RTL were not repeated:

.. list-table::
   :header-rows: 1

   * - Command
     - Netlists
     - Result
     - Time and peak memory
   * - ``make gls-compare GLS_COMPARE_MODELS=platform``
     - discriminator with the platform's sequential cells
     - fails as it must, 19,992 of 20,000 cycles differ and every result
       leaves the netlist three cycles before the RTL
     - build 21 min, run 2 s
   * - ``make gls GLS_SCOPE=chip``, flat
     - the full chip netlist of ``make synth`` (65 MB of Verilog)
     - verilation fails: Verilator runs out of memory at the 10 GB cap
       (``GLS_MEMORY_KB=10000000``) before it writes any C++
     - 61 s and 9.9 GB until the failure

The discriminator unit testbench (``tb_krk_discriminator``, seed 33) was also
run by hand on earlier RTL with the discriminator netlist in place
of the RTL, which no make target does. It makes 30,368 checks on 9,104
results.

.. list-table::
   :header-rows: 1

   * - Sequential cells in Verilator
     - Failed checks
   * - all from the platform
     - 13,784
   * - ``DFFHQx4_ASAP7_75t_R`` (1,396 instances) from ``dv/gls``, the rest
       from the platform
     - 7,468
   * - ``DFFASRHQNx1_ASAP7_75t_R`` (6 instances) from ``dv/gls``, the rest
       from the platform
     - 9,104
   * - all from ``dv/gls``
     - 0, with the state counts of the RTL (7,171, 824 and 1,109)

Both flop types of the netlist are therefore simulated wrongly, each on its
own. The Verilator runs of earlier releases used the platform cells,
so their passes carry less weight than the runs above.

``make gls-x-units`` gave the results below, each unit from X through 16
reset cycles and 200 cycles after them. Every control output of every unit
was known from the first reset cycle on. The rows are of this release's RTL,
in which an integrator window waits for its first weight word, except the NCO
and mixer bank, whose row is of earlier RTL because its Icarus
compile needs 7.3 GB. Run again with ``GLS_X_ARGS=+reset_cycles=0``, the link
transmitter, integrator, ingress, capture and discriminator fail as they
must. The readout registers pass without a reset too, because each of their
checked outputs takes a known value from the idle inputs at the first clock
edge.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Icarus compile, run and peak memory
   * - ``krk_link_tx``
     - 9,173
     - passes
     - 2 s and 0.12 GB, 3 s
   * - ``krk_integrator``
     - 41,099 and one ``fakeram_256x128``
     - passes on the present RTL (``make gls-x-unit-krk_integrator``)
     - 3.9 s and 0.45 GB, 4.1 s
   * - ``krk_discriminator``
     - 14,839
     - passes
     - 2 s and 0.18 GB, 3 s
   * - ``krk_ingress``
     - 5,971
     - passes
     - 2 s and 0.10 GB, 2 s
   * - ``krk_capture``
     - 4,334 and two ``fakeram7_2048x39``
     - passes on the present RTL (``make gls-x-unit-krk_capture``)
     - 0.7 s and 0.07 GB, 0.4 s
   * - ``krk_readout_regs``
     - 31,177
     - passes
     - 12 s and 0.49 GB, 59 s
   * - ``krk_nco_mixer``
     - 801,141
     - passes on earlier RTL with the 16-bit sine unit, not run on the
       present RTL
     - 105 s and 7.3 GB, 126 s and 3.1 GB
   * - ``krk_timebase``
     - 6,135
     - passes on the present RTL (``make gls-x-unit-krk_timebase``), and
       fails as it must without a reset
     - 1.4 s and 0.11 GB, 4.4 s

The following were not run at 16 qubits on this release:

- ``make gls GLS_CHIP=drive GLS_SCOPE=chip`` to its end, for the lack of
  memory described above. You can run it again on a quieter machine with
  ``GLS_MEMORY_KB=8000000``.
- ``make gls GLS_SCOPE=chip`` and ``make gls-x`` on the full chip netlist
  of ``make synth`` (4,116,299 cells on the present RTL). Its Icarus compile ran out of memory
  at the 12 GB cap in an earlier release, and scaled from the drive-only
  chip, which took 10.0 GB for a third of the cells, it needs about 30 GB,
  more than the machine has. In Verilator the first process alone would need about 7 GB
  by the size of the netlist, as it needed 4.3 GB for the 41 MB of the
  drive-only chip. ``make gls-x-units`` covers the units that only the full
  chip has instead.
- The readout as one netlist (``krk_readout``), which holds about two million
  cells by the difference of the two chips, for the same reason.
- ``make gls-x-units`` on the present RTL, whose rows above are of the
  release RTL.

Continuous integration
----------------------

CI runs ``.ci/run``. It installs any missing Debian packages and NumPy and
SciPy with pip, checks that every tool it needs is present, and then runs
``make ci`` with one job per core (``nproc``), or with ``CI_JOBS`` jobs if you
set it. The output is grouped by target (``--output-sync=target``). Each of
the six targets (``lint``, ``test``, ``coverage``, ``elab``, ``formal`` and
``mutants``) counts as one check, and a failing target does not stop the
later ones. The run ends with the line ``N passed, N failed`` over the six
targets and exits with a non-zero status if any failed. ``coverage`` merges
the data that ``test`` left, so it adds seconds, not a second run of the
suite.

``make ci`` prints the wall time of each target after it. CI allows two hours,
and a CI machine may have only two cores, so the CPU seconds of each target
matter more than its wall time. Half of the CPU seconds of a run is the least
wall time that it can take on two cores.

Cost of each target
~~~~~~~~~~~~~~~~~~~

The figures below were measured on the eight-core machine, shared with layout
runs, in a fresh copy of the tree with an empty build folder. Each target ran
alone, in the order of ``make ci``, as

.. code-block:: text

   /usr/bin/time -f '%e %U %S' make -j4 --output-sync=target -k TARGET

and its CPU seconds are the user and system seconds of make and all its
children. The first run is of the tree before the changes of this section,
the second of this tree. The machine's load average was 14 to 20 during the
first run and 5 to 10 during the second. The C++ that the first and second
``make test`` compiled is the same code, and it took 14 % fewer CPU seconds in
the second run, so about 14 points of every drop below come from the lighter
load. ``lint``, ``elab`` and ``formal`` are not changed here and were measured
once, in the second run.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU s before
     - Wall before
     - CPU s now
     - Wall now
   * - ``lint``
     - not measured
     - not measured
     - 172
     - 71 s
   * - ``test`` (175 tests)
     - 4180
     - 49 min 29 s
     - 3402
     - 18 min 6 s
   * - ``coverage``
     - 2
     - 2 s
     - 2
     - 2 s
   * - ``elab``
     - not measured
     - not measured
     - 178
     - 53 s
   * - ``formal``
     - not measured
     - not measured
     - 943
     - 5 min 58 s
   * - ``mutants`` (85 rows)
     - 3026
     - 24 min 18 s
     - 2391
     - 13 min 30 s

Every test passed in both runs, ``coverage`` printed the same report, and
every mutant row had the same verdict (82 ``KILLED``, 3 ``EQUIVALENT``).
From the table, the CPU seconds of the whole run are about 8500 before and
7090 now, so no two-core run can take less than 71 and 59 minutes.

The merged tree, with the decoder's tests, proof and mutant rows added to the
figures above, was then run as CI runs it, on a fresh clone with an empty
HOME and two jobs pinned to two cores:

.. code-block:: text

   HOME= CI=true CI_JOBS=2 taskset -c 0,1 bash .ci/run

It passed all six checks in 68 min 32 s: ``lint`` 104 s, ``test`` 1,887 s
(188 tests), ``coverage`` 3 s, ``elab`` 87 s, ``formal`` 521 s and
``mutants`` 1,506 s (95 rows). The two cores were shared with layout and
gate-level runs on the other cores' memory and caches, and at times with
their processes, so a quiet two-core machine can be faster. The same tree
with eight jobs (``HOME= CI=true bash .ci/run``), beside one layout run for
most of it, passed in 30 min 30 s: ``lint`` 93 s, ``test`` 782 s,
``coverage`` 4 s, ``elab`` 58 s, ``formal`` 301 s and ``mutants`` 588 s.

The present RTL, with the 24-bit sine unit, the 29-bit mixer output and four
more accuracy and NCO tests, was run the same two ways. With two jobs pinned
to two cores on an otherwise quiet machine it passed all six checks in
84 min 36 s: ``lint`` 116 s, ``test`` 2,670 s (197 tests), ``coverage`` 5 s,
``elab`` 114 s, ``formal`` 645 s and ``mutants`` 1,524 s (102 rows). With
eight jobs beside one layout run it passed in 32 min 6 s: ``lint`` 75 s,
``test`` 876 s, ``coverage`` 6 s, ``elab`` 62 s, ``formal`` 313 s and
``mutants`` 588 s. The tone tests of the accuracy driver take most of the
growth of ``test``: ``accuracy_full_scale``, ``accuracy_phase_grid`` and
``accuracy_rotating`` take about 310, 230 and 230 CPU seconds.

For the tree of the first and second runs above, the CPU seconds of
``make test`` split into builds and runs as follows. A
build figure is the sum of the compiler's and Verilator's own CPU seconds,
logged for each call, and a run figure is the sum of the ``run.time`` files
that ``scripts/test-summary.sh`` adds up.

.. list-table::
   :header-rows: 1

   * - Part of ``make test``
     - CPU s before
     - CPU s now
   * - C++ of the top-level models at 16 qubits (full and drive-only)
     - 372
     - 330
   * - C++ of the top-level models at 24 qubits
     - 545
     - 484
   * - C++ of the top-level models at 4 qubits
     - 139
     - 117
   * - Verilator runs of the six top-level models
     - 121
     - 107
   * - C++ of the top-level harness, models and tests, at all three sizes
     - 302
     - 260
   * - Unit benches, Verilator and C++
     - 538
     - 437
   * - Verilator runtimes
     - 26
     - 27
   * - Runs of the top-level tests
     - about 1690
     - 1276
   * - Runs of the unit tests
     - about 400
     - 330

The CPU seconds of ``make mutants`` split into these parts, from the lines
that ``scripts/mutants.py`` prints and the process time in each eqy log:

.. list-table::
   :header-rows: 1

   * - Part of ``make mutants``
     - CPU s before
     - CPU s now
   * - Builds of the 85 mutant benches
     - 2206
     - 1681
   * - Runs of the 85 mutants
     - 240
     - 253
   * - Baseline runs of the 22 catching tests
     - 139
     - 0
   * - eqy proofs of M027, M069 and M070
     - 385
     - 399

The builds of the mutants of ``router_random`` fell from 616 to 203 CPU
seconds. The second ``make mutants`` still compiled the Verilator runtime
again in each top-level row, and its five top-level rows took 64 to 69 CPU
seconds of build each. With the runtime objects copied, the same rows took 51
to 59 (``scripts/mutants.py run --jobs 4 --only M055 M056 M057 M058 M082
M018 M003``, with the same verdicts), of which about 35 s is Verilator.

What was changed
~~~~~~~~~~~~~~~~

* The Verilator runtime (``KRK_RUNTIME_OPT``) is compiled at ``-O2``. Every
  assertion of a model calls the runtime's assertion control at each clock
  edge, and at ``-Os`` those calls took 17 % of a top-level run in ``perf``.
  The same executable of ``top_capture_raw`` ran in 20.2 s of CPU time
  instead of 24.9 s, with the same coverage data.
* ``make mutants`` builds every mutant bench at ``-O0``, including the long
  benches and the top-level model's fast files, which ``make test``
  optimizes for their runs (see Running the table).
* The mutants' baseline takes the passes that ``make test`` left, rather than
  running the catching tests a second time.
* A mutant of a top-level test copies the Verilator runtime objects of the
  unchanged tree, which its model makefile otherwise compiled again.

Two cuts were measured and left out. Compiling the top-level tests' C++ at
``-O0`` rather than ``-O1`` saved nothing, because their compile is spent in
the shared headers. Leaving out coverage from the mutant benches saved about 12 %
of the ``sequencer_full`` build, within the spread of the shared machine, and
nothing at ``-O0`` for ``router_random``, while it would need a second
Verilator runtime for the mutants.
The compiler cache hit 9 of 855 compiles in a fresh ``make test``, because no
compile repeats within one run, and the mutant trees copy unchanged objects
without it. It only pays when a build folder is used again.

The runs of the top-level tests, and the compile of the six top-level models,
remain the largest costs of ``make test``. In ``make mutants``, each row
still verilates its bench, about 35 CPU seconds for the top-level model and
10 s for the sequencer and timebase benches.
