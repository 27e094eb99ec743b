Sequencer and barrier
=====================

Each drive sequencer (``krk_sequencer``) runs one program from its own
4,096-word instruction memory and issues at most one instruction per cycle.
Instructions pass through four steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Module
     - Work
   * - Fetch
     - ``krk_seq_fetch``
     - reads one word per cycle from ``krk_ram_sp`` (4,096 x 72), checks the
       byte parity and fills a three-entry fetch buffer
   * - Decode
     - ``krk_seq_fetch``
     - classifies the buffer head, or the word arriving from memory when the
       buffer is empty, flags illegal fields and selects the register operands
   * - Execute
     - ``krk_seq_control``, ``krk_seq_alu``, ``krk_seq_timeline``
     - reads the register file, computes, moves the cursor and frames, arms
       request slots, waits, and checks every event against the timeline
   * - Push
     - ``krk_seq_timeline``
     - holds up to two events per queue until the queue takes them

All architectural state (registers, cursor, frames, program counter) is
written at the end of the execute cycle, so an instruction always sees the
results of the one before it and the pipeline needs no bypass. The register
window and the host side of the instruction memory are in ``krk_seq_regs``.

A word read from memory is decoded in the cycle it arrives when the fetch
buffer is empty, and enters execute in the next cycle without passing through
the buffer. This keeps a taken jump to two extra cycles. The target is read in
the cycle after the jump executes, decoded in the next cycle and executed in
the one after. Without the bypass the word would wait one more cycle in the
buffer.

Timing
------

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - start to first instruction in execute
     - 3
   * - instructions in memory order that do not wait
     - 1 each
   * - taken ``JUMP``, ``BRANCH`` or ``DBNZ``, extra cycles before the target
       executes
     - 2
   * - loop of 1, 2 or 4 instructions closed by a taken ``DBNZ``, per
       iteration
     - 3, 4 or 6
   * - result shown by the router in cycle *R* to the ``WAIT`` completing
     - 0 (the ``WAIT`` completes in *R*)
   * - predicated ``PLAY`` right after that ``WAIT``, push accepted by the queue
     - *R* + 2
   * - ``BRANCH`` on the result, ``PLAY`` at the target, push accepted
     - *R* + 5
   * - last member's ``BARRIER`` request to the barrier's answer
     - 5 at sixteen qubits, 6 at 24 and 3 at four, plus 1 for each other
       group that completes in the same cycle at a lower index
   * - broken or timed-out barrier to the answer
     - 1

An event that the queue takes in cycle *p* fires on time when its deadline is
TS(*p*) + 3 or later (Timed event queue, Timing). A predicated ``PLAY`` therefore
fires on time with a deadline of *R* + 5 or later and a ``PLAY`` behind a
``BRANCH`` with *R* + 8 or later, against the budgets of *R* + 9 and *R* + 12.

A ``PLAY`` whose push buffer has room retires in one cycle, so sixteen
``PLAY`` instructions in a row push one event per cycle into a queue that
accepts every cycle.

A host access that reads or writes the instruction memory takes the memory
port for one cycle, and the sequencer fetches nothing in that cycle. Writes of
a low half only load the holding register. After a host write the fetch buffer
is refilled from the next instruction to execute, so a word that was already
fetched is replaced by the new one.

Hazards
-------

Three cases hold an instruction in execute beyond the usual cycle:

* A ``WAIT`` ignores the status of its slot for two cycles after this
  sequencer arms or releases that slot, because the router shows the change
  one cycle after the request.
* A ``CANCEL`` waits until the push buffers of the selected queues are empty,
  so that it reaches the queue after every event pushed before it.
* A ``PLAY`` or ``ACQUIRE`` waits while its push buffer is full. The buffer
  counts as full from the start of a cycle, so a ``PLAY`` or ``ACQUIRE`` that
  finds two events in it waits even when the queue takes one of them in that
  cycle.

A ``WAIT`` computes its deadline in its first execute cycle and tests for a
timeout from the second one. A result that is shown in the deadline cycle wins.
``CURSOR_SYNC`` uses the timestamp of its first execute cycle.

``ARM_PARITY`` reads its local mask from ``rs`` and its remote mask from
``rt``, and ``BARRIER`` reads its sequencer mask from ``rs``. Decode selects
these registers as it does the operands of ``ALU``, and execute reads them, so
a mask written by the instruction just before is used without a stall. A
``BARRIER`` takes its mask in its first execute cycle and holds it while it
waits.

Faults
------

A fault is taken in execute, after every older instruction has completed, so
the state of the sequencer is exactly that before the faulting instruction.
Events already in the push buffers still reach their queues.

.. list-table::
   :header-rows: 1

   * - Cause
     - Found in
     - Program counter in the record
   * - illegal instruction
     - decode, or execute for the mask registers of ``ARM_PARITY`` and
       ``BARRIER``
     - the instruction
   * - instruction memory parity
     - fetch
     - the instruction
   * - program counter past the end
     - fetch, after address 4,095 completes without a jump
     - 4,095, with opcode 0
   * - timeline
     - execute: the deadline is 2^30 cycles or more ahead in the full 64-bit
       difference, a period is 1 or 2^24 or more, an acquire period is below
       48, or an ``ADVANCE_R`` phase is 6 or 7
     - the instruction
   * - parity unit not owned
     - execute
     - the instruction
   * - ``ACQUIRE`` in the drive-only build
     - decode
     - the instruction

Decode refuses an ``ARM`` of a local or remote channel at or above
``N_CHANNELS``. The masks of ``ARM_PARITY`` and ``BARRIER`` are only known in
execute, which refuses a set bit at or above ``N_CHANNELS`` in either parity
mask and at or above ``N_SEQUENCERS`` in the barrier mask. An ``ARM_PARITY``
that both names an absent channel and arms a unit it does not own halts as an
illegal instruction.

Every halt writes one error record with source unit 0 and the sequencer index
as instance. Its detail holds the opcode in bits 17:12 and the program counter
in bits 11:0.

A ``PLAY`` whose predicate suppresses it is not checked, because it pushes
nothing. ``START`` is refused in ``HALTED``, and a software reset returns the
sequencer to ``IDLE``. ``STOP`` ends a running program as ``DONE``.

Start, stop and software reset
------------------------------

``krk_seq_regs`` registers every request of the window before it decodes it.
``START`` and ``STOP`` are decoded from that register and reach
``krk_seq_control`` in the decode cycle. The start pulse of ``START_MASK``
comes straight from the compare in the global registers and is ORed with
``START``.
``SOFT_RESET`` is a register behind the same decode, so it acts from the cycle
after the decode cycle. Its output aborts execute, flushes the fetch buffer,
clears the registers, the cursor and the frames, drives the flush input of the
queues and the push buffers, and resets the request slots and the owned parity
units in the router.

The run state enters ``RESET`` in the cycle after the level rises. After the
level falls the state stays in ``RESET`` for one more cycle and then moves to
``IDLE``, and a start is taken only in ``IDLE`` or ``DONE``. A start pulse in
the decode cycle of the releasing write or in the cycle after it is therefore
lost, and the global registers have already disarmed the mask bit of a
``START_MASK`` pulse. The cycles, counted from *h* of the write, are in the
interface specification (Host interface and Resets).

Barrier
-------

``krk_barrier`` sees every sequencer's request: waiting, active, its mask
with its own bit set, its cursor and its timeout cycle. A group is complete
when every member of a mask waits with that same mask. Breaks are evaluated
in every cycle from the current requests, so a member that is idle, done,
halted, in reset or waiting with a different mask breaks the group at once.
The earliest timeout among the waiting members breaks the whole group, unless
the group is already complete. Every member of a broken group leaves in the
same cycle, and one error record per group carries source unit 5 with its
lowest member as instance, and the mask in detail bits 31:0. Records of groups that break in the same cycle follow one
per cycle.

The largest cursor of a complete group is found by a tree of 67-bit compares
with one compare per stage, which keeps each stage inside the 3.0 ns cycle.
One group enters the tree per cycle, and it leaves only if it stayed complete
through every stage. The tree has ceil(log2 ``N_SEQUENCERS``) compare stages
after the stage that picks the group, so the answer comes that many cycles
plus one after the last request. With 24 sequencers the tree is padded to 32
leaves. A padding leaf has a zero key, as a non-member has, and a zero key
never exceeds the key of a member. The extra stage makes the release one
cycle later than at sixteen qubits, while the depth of each stage stays one
compare and a multiplexer.

Synthesis
---------

Both modules are synthesized alone with ``make synth-unit UNIT=krk_sequencer``
and ``make synth-unit UNIT=krk_barrier`` and timed before placement at the slow
corner, with the 750 ps input delay of the chip constraints. Their cells and
slack are in Synthesis and timing (Measured results).

Tests
-----

``make test-sequencer_full`` and ``make test-sequencer_drive`` run
``dv/unit/sequencer/tb_krk_sequencer.sv`` for both builds. The testbench loads
programs through the register window, with simple queue, router and barrier
stand-ins, and checks pushed events, arms, cancels, wait results, the latency
after a result, every halt cause, ``STOP``, the software reset, host writes to
a running program and a reset in mid-traffic. It takes the parity and barrier
masks from registers written by the instruction just before, by a ``WAIT`` and
by the host, and checks that a mask bit or an ``ARM`` index of a channel or
sequencer that the chip lacks halts as an illegal instruction. It also measures and prints the
issue rates in the timing table: sixteen back-to-back ``PLAY`` pushes, the
extra cycles of 32 taken ``JUMP``, ``BRANCH`` and ``DBNZ`` instructions against
32 ``NOP``, and the cycles per iteration of the three loops from the
difference between 10 and 50 iterations. ``make test-barrier`` runs
``dv/unit/barrier/tb_krk_barrier.sv``: a normal release with the largest
cursor, a member never started, a member halted before the others arrive,
cyclic mismatched masks, timeouts, completion against a timeout, a reset
while members wait, and 400 random rounds. ``make test-barrier_q24`` runs it
with 24 sequencers and adds a barrier of all 24 whose largest cursor is on
the last member, a pair at cursor zero on the top two leaves, two groups across
sixteen that complete together, a member above sixteen that never started,
mismatched masks across sixteen and a timeout of a group above sixteen with
one member missing.
