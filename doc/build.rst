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
     - Verilator ``--lint-only -Wall`` and slang on both builds, then a Verible
       format check of every file under ``rtl/``
   * - ``make test``
     - Builds and runs every unit and top-level test, then prints one line per
       test and closes with ``N passed, N failed``
   * - ``make elab``
     - Reads each build into Yosys and fails on a latch, a combinational loop,
       an undriven signal or a net with conflicting drivers
   * - ``make mutants``
     - Applies every row of ``dv/mutants.tsv`` to a copy of the tree and runs
       the row's catching test
   * - ``make mutants-ci``
     - The same run as ``make mutants``
   * - ``make mutants-draw``
     - Draws new mutant rows and appends them to ``dv/mutants.tsv``
   * - ``make mutant-equiv ID=...``
     - Runs the eqy proof that the mutant of one row is equivalent
   * - ``make ci``
     - Runs ``lint``, ``test``, ``elab`` and ``mutants-ci`` in that order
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
     - Synthesizes and times a chip or one unit, outside CI (see the
       synthesis document)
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
``verilator lint_off`` comments in the RTL. Slang warnings are errors, and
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
seconds (600 by default), or ``TIMEOUT_NAME`` for the test ``NAME``, and a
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
own makefile from a recursive make, so its C++ files compile in parallel within
the jobs of your ``make -jN``. The Verilator runtime (``verilated.o``,
``verilated_timing.o`` and ``verilated_threads.o``) is compiled once, with
``-Os``, into ``build/sim-runtime`` (``make sim-runtime``), and every bench
copies it. A bench whose makefile would compile the runtime with other
commands compiles its own and says so in its build log.

Most unit tests run for well under a second, so their benches are compiled
with ``KRK_SIM_OPT`` (``-O0``), which takes about half the CPU time of
``-Os``. The benches whose tests run long enough to repay the optimization
are listed in ``KRK_LONG_BENCHES`` in the Makefile and are compiled with
``KRK_SIM_OPT_LONG`` (``-Os``). For example, ``event_queue_trigger`` runs
for about 15 CPU seconds at ``-Os`` and for about 180 at ``-O0``. The link
bench stays at ``-O0``, because its test is hardly faster at ``-Os`` while
its build takes 600 CPU seconds instead of 240.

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
``make ci`` with 8 jobs on a shared machine with a load of about 15. Wall
time on such a machine tells you little. The unit bench builds took 2,418 CPU
seconds when every test had its own ``--binary`` build at ``-Os``.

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
results of the exported channels: its header cycle, sequence number and
entries, and any result dropped on a full channel queue. The link port of the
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

``make mutants`` runs every row of the table, and ``make mutants-ci``, which
``make ci`` calls, is the same run. It builds the Verilator runtime and then
runs every catching test on the unchanged tree in one make, which reuses the
benches that ``make test`` has already built. A row whose catching test fails
there is reported as ``BASELINE`` and is not run.

Each other row is then copied to ``build/mutants/ID/``, where its fault is
applied and only its own ``make test-TEST`` is run. The bench is built as in
``make test``, at ``-O0`` unless it is one of ``KRK_LONG_BENCHES``, and links
the runtime of the unchanged tree. Most verilated C++ files of a mutant equal
those of the unchanged bench, so ``scripts/mutant_compile.py``, which the run
sets as Verilator's ``OBJCACHE``, copies the unchanged bench's object for each
such file. It compiles the file when the file or any generated header differs,
which happens for every file when a fault renames a member of the model. ``MUTANT_JOBS`` rows run at a time, by
default as many as the jobs of your ``make -jN`` or, without ``-j``, one per
core. The rows that took longest in the previous run start first, from the
times kept in ``build/mutants/durations.tsv``. Each verdict is printed as it
comes, with the time of its row, and the run closes with its wall time and
``N passed, N failed``.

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
applies to gets no row, and the draw says so. The rows of the capture buffer,
the record path, the link transmitter, the DMA engine, the error collector and
the readout registers are drawn once the changes to those files have merged,
with this command:

.. code-block:: text

   make mutants-draw MUTANT_MODULES="krk_capture krk_record_path krk_link_tx krk_dma_engine krk_error_collector krk_readout_regs"

After a draw you fill in the catching test of each new row and commit the
table before you run it.

Results
~~~~~~~

The table holds 53 rows, 26 of them in control logic, over the timebase,
sequencer (fetch, control, timeline, ALU, registers and barrier), event queue,
router (wait, parity and core), ingress, NCO and mixer bank, integrator,
discriminator, link (receiver, registers and CRC) and host (registers, record
path and DMA). Rows M039 to M054 were drawn with this command:

.. code-block:: text

   make mutants-draw MUTANT_MODULES="krk_crc16 krk_discriminator krk_mixer krk_sincos krk_sincos_table krk_router krk_barrier krk_parity_unit krk_seq_fetch krk_time_copy"

The sine table and the timestamp copy got no row, because no operator of the
list applies to any of their lines.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Rows
   * - ``KILLED``
     - 52
   * - ``EQUIVALENT``
     - 1 (M027, the reset value of a sync flag that is cleared whenever a
       window is booked)
   * - ``SURVIVED``, ``NOBUILD``, ``TIMEOUT``, ``GONE``, ``BASELINE``
     - 0

No row is waived. Every kill is a failed check or assertion of the catching
test. Two of them end on a testbench's own cycle bound: the sequencer program
that never ends (M022) and the DMA that never drains (M038).

The counts come from one run of ``make mutants MUTANT_JOBS=3`` over the whole
table, the eqy proof of M027 included, with the benches of the unchanged tree
already built. The machine was shared with other builds at a load average of
15 to 25 on 8 cores, so every job had well under one core. The earlier run
in the table was made before objects were copied from the unchanged bench, and
M027 was proved apart from it by ``make mutant-equiv ID=M027`` in 3 min 56 s.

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

Continuous integration
----------------------

CI runs ``.ci/run``. It installs any missing Debian packages and NumPy and
SciPy with pip, checks that every tool it needs is present, and then runs
``make ci`` with one job per core (``nproc``), or with ``CI_JOBS`` jobs if you
set it. The output is grouped by target (``--output-sync=target``). Each of
the four targets counts as one check, and a failing target does not stop the
later ones. The run ends with the line ``N passed, N failed``
over the four targets and exits with a non-zero status if any failed.

Both runs below used a fresh clone with an empty ``HOME`` and closed with
``4 passed, 0 failed`` (``test`` 76 passed, ``mutants-ci`` 37 passed). The
times of lint, test and elab are taken from the end of ``make elab``.

.. list-table::
   :header-rows: 1

   * - Run
     - Lint, test and elab
     - Whole run
   * - 8 cores, default jobs, machine otherwise idle
     - 6 min 50 s
     - 14 min 58 s
   * - 2 cores (``taskset -c 6,7``), default jobs
     - 19 min 0 s
     - 42 min 57 s

The two-core run was pinned to two cores of the same machine while a chip
synthesis ran on the other six, so memory bandwidth was shared. On two cores
lint, test and elab stay above their ten-minute aim.
