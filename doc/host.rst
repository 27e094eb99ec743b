Host interface, error collector and result DMA
==============================================

The host interface (``krk_host``) turns AXI4-Lite transfers into accesses on
the internal register bus. It holds one write and one read, decodes the address
into a unit window and sends that unit a one-cycle request. The unit answers
with one acknowledge, and its response code and read data go back on the B or R
channel unchanged. The global registers (``krk_global_regs``) sit behind the
same bus as one more unit inside the host.

Chip sizes
----------

The host, the error collector and the record path take their sizes from
``KRK_QUBITS``, and nothing else in them changes with the size. ``START_MASK``,
``SEQ_DONE_STATUS`` and ``SEQ_HALT_STATUS`` hold one bit per sequencer of the
chip, and the bits above read as zero. The error collector has one source per
unit that raises error records, and its count is checked at elaboration
against the rule of the interface specification (Sizes).

.. list-table::
   :header-rows: 1

   * - Chip
     - ``VERSION``
     - Error sources
     - Absent units in each window of 32
   * - full, 4 qubits
     - 0x02040402
     - 23
     - 4 to 31
   * - drive-only, 4 qubits
     - 0x02040400
     - 12
     - 4 to 31
   * - full, 16 qubits
     - 0x02101002
     - 71
     - 16 to 31
   * - drive-only, 16 qubits
     - 0x02101000
     - 36
     - 16 to 31
   * - full, 24 qubits
     - 0x02181803
     - 104
     - 24 to 31
   * - drive-only, 24 qubits
     - 0x02181800
     - 52
     - 24 to 31

Transfers
---------

The AW and W channels are taken independently and held until the B response is
taken, and AR is held until the R response is taken. So the slave has at most
one write and one read in hand, and ``awready``, ``wready`` and ``arready``
stay low until the response of the held transfer is accepted. A write is ready
to run once both its address and its data are held. When a write and a read
are both ready in the same cycle, the write runs first.

All ready and valid outputs are registers reset by the synchronized reset, so
they are low while ``rst_ni`` is low, during the two cycles of the reset
synchronizer and in the first cycle after its release.

The decode of the address is registered, so a request reaches its unit in the
second cycle after the transfer is complete at the slave. The table gives the
cycles from the handshake of the last of AW and W (or of AR) to the cycle in
which ``bvalid`` (or ``rvalid``) is first high, for a unit that acknowledges
*L* cycles after its request.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycles
   * - global register (*L* = 1)
     - 4
   * - unit window
     - 3 + *L*
   * - local answer (SLVERR, DECERR or an absent unit)
     - 3

The cycles of a write are counted from *h*, the cycle of the later of its AW
and W handshakes, so its request reaches the unit in *h* + 2. That holds for a
write that finds the slave idle. A write that waits behind a read in progress
is issued only in the cycle after that read's unit answers, and every cycle
given from *h* then moves later by the same wait.

Unless a register table gives another cycle, a unit performs a write in
*h* + 2, the cycle in which the request reaches it. A written value is in force
from *h* + 3. From that cycle the register reads it and the logic behind the
register acts on it. A clear and a write of 1 to clear act in *h* + 2 itself,
so a hardware update of the same register in *h* + 2 meets them with the
outcome given in the interface specification (Contention). The global
registers follow this rule, so ``irq_o`` follows an ``IRQ_ENABLE`` write or an
``IRQ_STATUS`` clear from *h* + 3 and a new ``START_TIME`` is compared from
*h* + 3. A read that follows a write always returns the new value, because the
slave performs it only after the write is complete.

The timebase, ingress, NCO and sequencer windows and the instruction memory
windows register the request once more before they decode it. They perform a
write in *h* + 3, so a written value is in force from *h* + 4, and a pulse
bit, a clear and a write of 1 to clear act in *h* + 3. An instruction memory
access takes the memory port in *h* + 3. The ingress handles the samples of
a port cycle in two stages, so the DSP front end guide (Register timing)
gives the port cycle that a write meets: ``FROZEN_RUN`` applies from the
samples of port cycle *h* + 4, ``DC_CTRL`` and ``DC_VALUE`` from those of
*h* + 3, and a counter clear wipes the increment of the samples of *h* + 2.
A ``QUEUE_CANCEL`` reaches its queues in *h* + 4, and one cycle later for
every cycle in which a ``CANCEL`` of the program takes the cancel port.

What ``START``, ``STOP`` and ``SOFT_RESET`` do from these cycles on is given in
the interface specification, in Sequencer (per sequencer) and Resets.

Responses
---------

The host itself answers the errors that need no unit. An address that is not a
multiple of four, or a write whose ``wstrb`` is not 0xF, is answered SLVERR
before the window is decoded, so a misaligned address in an unmapped window is
SLVERR too. An address outside every window, or in the window of a unit that
the build does not contain, is answered DECERR. Every other response comes
from the unit, which answers DECERR for an unmapped offset in its window and
SLVERR when it refuses the access.

The NCO, readout, weight, sequencer and instruction memory windows each span
32 units, because the format names channels and sequencers with 5-bit
indices. An access to a unit at or above ``N_CHANNELS`` or ``N_SEQUENCERS`` in
a window that the build has is answered OKAY by the host, reads zero and
changes nothing, and no unit sees a request. SLVERR for a misaligned address
or a partial ``wstrb`` still takes precedence there. The drive-only build has
no NCO, readout, weight or capture unit, so those windows answer DECERR
whole. An address past the 32 units of a window is unmapped.

.. list-table:: Register bus targets
   :header-rows: 1

   * - Target
     - Window
     - Builds
     - *L*
   * - global registers
     - 0x000000, 4 KB
     - both
     - 1
   * - timebase
     - 0x001000, 4 KB
     - both
     - 2
   * - ingress *f*
     - 0x002000 + 0x100 *f*
     - full
     - 2
   * - NCO
     - 0x003000, 0x20 per channel, 32 channels
     - full
     - 2
   * - readout
     - 0x004000, 0x80 per channel, 32 channels
     - full
     - 1
   * - router
     - 0x005000, 4 KB
     - both
     - 1
   * - feedback link
     - 0x006000, 4 KB
     - both, transmit registers read zero in the drive-only build
     - 1
   * - result DMA
     - 0x007000, 4 KB
     - both
     - 1
   * - capture control
     - 0x008000, 4 KB
     - full
     - 1
   * - sequencer *s*
     - 0x010000 + 0x1000 *s*, 32 sequencers
     - both
     - 2, and 4 or more for ``QUEUE_CANCEL``
   * - instruction memory *s*
     - 0x100000 + 0x8000 *s*, 32 sequencers
     - both
     - 2 for a write or a refusal, 3 for a read
   * - weights
     - 0x200000, 0x1000 per channel, 32 channels
     - full
     - 5 or more, see below
   * - capture buffer
     - 0x300000, 32 KB
     - full
     - 1 for a write or a refusal, 2 for a read

The last column is the acknowledge delay *L* of the Transfers table. A
``QUEUE_CANCEL`` that selects a queue is answered one cycle later for every
cycle in which a ``CANCEL`` of the program holds that queue's cancel port. A
weight access is a read of the memory word of four weights, merged and
written back for a write, and each memory access waits for a cycle that the
integrator of the channel leaves free. With the memory otherwise idle a read
is answered with *L* from 5 to 7 and a write with *L* from 7 to 10.

Start at a time
---------------

A write of ``START_MASK`` arms the sequencers in its mask and replaces the
armed set, and a write of zero disarms it. In every cycle *c* in which a set is
armed and TS(c), the timestamp of cycle *c* itself, is at or after
``START_TIME`` in an unsigned 64-bit compare, the host drives a start pulse to
every armed sequencer in cycle *c* and disarms the whole set. Both registers
are global registers and are in force from *h* + 3 of their write, so a
``START_MASK`` write with ``START_TIME`` already passed starts its set in
*h* + 3, the same cycle in which a ``START`` written to a sequencer's ``CTRL``
starts it. A set armed earlier whose pulse falls in *h* + 2 of a new
``START_MASK`` write still receives it, and the new set is armed from *h* + 3.

The pulse disarms every bit of the set, whether its sequencer takes the start
or not. A sequencer takes a start only in ``IDLE`` or ``DONE`` and outside its
software reset (see Resets in the interface specification for the cycles), so
a member that is running, halted or in reset misses the start that the rest
of the set takes, and its bit is not armed any more. Write ``START_TIME``
before ``START_MASK``, because each half of ``START_TIME`` is compared from its
own *h* + 3 and an armed set can fire on a value that is half written.

The start pulse comes from a combinational compare of the timestamp with
``START_TIME``, so it lands in the exact cycle even right after a timestamp
load. The compare and the start logic of the sequencer share one cycle, which is
a path to watch in synthesis.

Error collector
---------------

Every unit that raises error records drives an ``error_event_t`` into the
collector (``krk_error_collector``): the sequencers, the trigger and acquire
queues, the timebase, the barrier, the ingress of each feedline, the link
receiver and transmitter, and the integrator of each channel. The link
receiver drives two sources, the second (``link_rx_channel_error``) for the
result entries of channels that the chip lacks, so one packet can report a gap
and a dropped channel together. Each event names its source as a unit and an
instance index, which go into the record unchanged. The collector keeps each
event in a staging register of its source with a ticket, which every event raised in the same
cycle shares. The timestamp of that cycle is written once per ticket into a
table of 128 times (one ``fakeregfile_128x64``), which is read one cycle ahead
of the ticket's turn. A time written in the cycle in which its row is read is
taken from a bypass register, because the macro returns the old row then. One
staged event per cycle moves into the record buffer, which has two entries on
the chip (``DEPTH``) because the record path never holds it back. Events move
in order of the cycle in which they were raised, and events raised in the same
cycle move in round-robin order of their sources.

The tickets are ``$clog2(N_SOURCES + 1)`` bits wide, because every ticket in
use holds at least one staged event. The 104 sources of the full chip of 24
qubits need 7 bits, so their 105 tickets still fit the 128 rows of the time
table and the table stays one macro. A collector of more than 127 sources
stops at elaboration. The pick of the next staged event is one round-robin
pick over all sources, so it grows by one level of logic from 71 to 104
sources. Synthesized alone at 104 sources, the collector has 38,734 cells
and 6,153.8 um² with its macro, and at the slow corner its worst setup slack
is 1,083.3 ps (from ``event_i`` to the drop count) and 1,112.7 ps between
flops, at the 3.0 ns clock:

.. code-block:: sh

   make synth-unit UNIT=krk_error_collector VERILOG_TOP_PARAMS="N_SOURCES 104" \
     SYNTH_KEEP_MODULES= SYNTH_BUILD=$PWD/build/synth_collector_104

An event is dropped and counted in ``ERROR_DROP_COUNT`` when its source still
holds a staged event that does not move in that cycle. That happens when the
buffer is full, or when a source raises events faster than the buffer takes
them while other sources are also waiting. Events that arrive at free staging
registers are all kept, even when every source raises one in the same cycle.

The buffer output is a stream of 128-bit error records, one per cycle, that is
never held back. Each record is counted in ``ERROR_COUNT``, kept in
``LAST_ERROR0`` to ``3`` and passed to the record path.

Interrupt causes are set in the cycle after the events arrive, dropped or not:

.. list-table::
   :header-rows: 1

   * - Error causes
     - Interrupt cause
   * - 0x01 to 0x06 (sequencer halts)
     - ``SEQ_HALT``
   * - 0x10, 0x11 (late event, chain end)
     - ``LATE``
   * - 0x20 (frozen lane)
     - ``INGRESS``
   * - 0x30, 0x31 (sync alarm, missing sync)
     - ``SYNC_ALARM``
   * - 0x40, 0x41 (barrier)
     - ``BARRIER``
   * - 0x50 to 0x55 (link receive errors, transmit drop)
     - ``LINK``
   * - 0x60, 0x61 (acquire refused, acquire retired)
     - none

A dropped record raises ``RECORD_DROP``. ``SEQ_DONE`` and ``SEQ_HALT`` are also
raised by the done and halt pulses of the sequencers, which set
``SEQ_DONE_STATUS`` and ``SEQ_HALT_STATUS``. The timebase also raises
``SYNC_ALARM`` on its own, in the cycle in which its event reaches the
collector, so ``IRQ_STATUS`` shows an alarm or a missing sync one cycle before
the collector would set it.

Record path and result DMA
--------------------------

``krk_dma`` sits in the control subsystem of both builds. It holds the record
path (``krk_record_path``), the DMA engine (``krk_dma_engine``) and the
register window (``krk_dma_regs``). The router passes on its registered local
and remote results and ``REMOTE_RECORD_ENABLE``, and the error collector
passes on its records. In the drive-only build the local results are never
valid, so the chip records its error records and the remote results that you
enable.

The record path stages ten local records per channel, one remote record per
channel and four error records, and builds each result record field by field as
it is staged. A staged record leaves out its channel number, which its place in
the staging gives, and the channel is put back as the record is picked. It also
leaves out the fields that its source never sets: the IQ, the refused, timeout
and link gap flags of a remote result, whose remote flag is always set, and the
remote, timeout and link gap flags of a local result. Two round-robin arbiters,
one over the local staging and one over the remote staging, pick at most one
record per cycle, local first. The picked record is registered and written into
the record buffer in the next cycle. The record path decides with the buffer
count of the engine plus that registered record, so it never writes into a full
buffer.

The staging is the same at every size, ten local records for each channel, so
the chip of 24 qubits stages 240 local records. A pool shared between the
channels is not built. The rule that a window result always finds room holds on
every channel at once (see the interface specification, Record path), so a
shared pool that keeps that rule must still hold nine records of every channel
at the same time and saves no place, while it would add a free list and an
order per channel. While the buffer takes one record per cycle, a staged local
record waits at most ``N_CHANNELS`` - 1 picks of other channels, and the
assertion ``local_picked_within_channels`` checks that bound in every test
that contains the record path.

For each channel the record path returns credits to the integrator on
``local_credit_o``: one in the cycle after it picks a local record, one in the
cycle after a local result arrives that it does not stage, and in the cycle
after a software reset the number of records that the reset cleared. Every
local result comes back as exactly one credit, which the integrator uses to
pace its refused and retired results. In the drive-only build the credits are
left unconnected.

The record buffer is ``krk_ram_1r1w`` of 128 x 128 bits, which is two
``fakeregfile_128x64`` macros side by side. The engine keeps three pointers
into it: written, claimed by a burst or a drop, and read. A burst planner
decides in each cycle whether to start a burst, start a burst led by the
overflow record or drop the oldest unclaimed record. Its decision uses the
ring space, the distance to the next multiple of 16 ring indexes, the
unclaimed records, the two overflow counts and a wait counter of 8 cycles. The
engine adds the record path's drop count of each cycle (``drop_count_o``, the
same increment as ``RECORD_DROP_COUNT``) to the path count, also in the cycle
in which an overflow burst takes the counts so far, and stops adding after an
error response. An overflow burst claims one record fewer than its length. A
started burst loads the AW register and pushes a descriptor (length, ring
phase, overflow flag and both counts) into a four-entry queue for the W side
and its length into a four-entry queue for the responses. The W side builds
the overflow record in place of the first beat of an overflow burst, and
otherwise reads one record per cycle from the buffer while its four-entry
output queue has room for the data in flight, puts the ring phase into bit 127,
and presents the queue head on W. Because the macro returns data only in the
cycle after the read, every read lands in the output queue, and W never reads
the macro output directly. A drop is taken only when the W side has read every
claimed record, so drops and reads move the read pointer in order.

The engine takes ``CTRL`` enable from the register window for one decision
only. An overflow burst starts with enable clear only when at least one
unclaimed record is in the buffer, even if the burst ends before that record.
With the buffer empty it waits for enable. A burst that holds buffered records
therefore starts and is led by the overflow record whether enable is set or
not, which is how the records that entered before enable was cleared still
reach the ring.

A ring set-up reaches the engine as a pulse in the cycle after the accepted
register write. The engine starts no burst in that cycle, because its issue
position and ``HEAD`` still belong to the old ring, and at the end of it
returns both to 0 and the ring phase to 1. The two overflow counts are kept.
You make a set-up with enable clear and ``STATUS`` busy at 0, so the buffer is
empty, and the overflow record waits for enable although the first set-up write
already gives ring space. The set-up writes can therefore come any number of
cycles apart, and none of them meets ``STATUS`` busy. Once you set enable, the
overflow record leads the first burst at index 0 of the new ring with both
counts. ``STATUS`` busy is also set in the cycle in which a burst starts,
because the burst is outstanding from that cycle.

The register window holds ``TAIL`` and the notification. ``PENDING`` is
(``HEAD`` - ``TAIL``) masked by the ring size. A 32-bit counter holds the
cycles since ``PENDING`` became non-zero. The notification fires from the
armed state when ``PENDING`` reaches ``COALESCE_COUNT`` or the counter reaches
``COALESCE_TIMER``, and an arm with ``PENDING`` non-zero fires at once. The
``NOTIFY``, ``DMA_ERROR`` and ``RECORD_DROP`` causes reach ``IRQ_STATUS``
through the same set inputs as the other causes.

The path from ``TAIL`` through the ring space, the burst length and the next
issue index to the ring phase and the AW address register is the longest in
the engine. The cells and slack of each module, synthesized alone with
``make synth-unit``, are in Synthesis and timing (Measured results), and the
layout of the engine and the register window in its Layout section.

Tests
-----

``make test-host`` runs the host with a reset synchronizer and stand-in units
that answer after random delays. It checks identification, scratch, every error
response, a read and a write of one address presented together, back-pressure
on B and R, a reset in the middle of a write, accesses in the first cycle after
reset, the interrupt clear against a cause in the same cycle, the timed start,
the error count and last error, and the windows of absent channels and
sequencers, which must answer OKAY with zero data and send no request.
``make test-host_drive`` runs the same bench as the drive-only chip, whose
readout and capture windows answer DECERR, ``make test-host_q4`` runs it at
four qubits, and ``make test-host_q24`` and ``make test-host_drive_q24`` run
both chips at 24 qubits, where ``VERSION`` must read 0x02181803 and 0x02181800
and the units 24 to 31 of every window are absent. ``make
test-error_collector`` checks the collector against a scoreboard:
simultaneous events, drops behind a full buffer, order of arrival, timestamps,
interrupt causes and the field positions of the error record under random
traffic. ``make test-error_collector_q24`` runs the same bench with the 104
sources of the full chip of 24 qubits.

``make test-dma_directed`` and ``make test-dma_random`` run ``krk_dma`` with its
own AXI4 slave memory, which accepts the address and the data with random
delays, answers each burst after a random delay and can answer a chosen burst
with SLVERR or DECERR. The testbench is also the host. It reads the ring up to
``HEAD``, checks every record against the records it sent (content, ring
phase, order of each source), writes ``TAIL``, and at the end checks that
every record sent is in the ring or counted as dropped. The slave checks each
burst address against the next ring index, the burst length, 4 KB and ring
end crossings, ``wlast``, the strobes and at most four bursts outstanding.
The directed test covers the register window and refused writes, ring wraps
with the phase bit on rings of 16 and 1,024 records (the latter across a 4 GB
boundary), four bursts outstanding, the peak local rate at one beat per cycle
with and without remote results and error records at full rate, a full ring
with drops and the overflow record, both error responses followed by the
software reset, the software reset in mid-burst with an access and a record
in the first cycle after it, records while disabled, remote enables, the error
watermark, a slave that stalls longer than the buffer holds three times at
the peak rate, notification by count, by timer, by an arm with records pending
and by an arm at twelve offsets around the record that makes ``PENDING``
non-zero, a ring set-up and overflow records with enable clear. The set-up
follows a full ring and a burst of drops in the record path, so both overflow
counts are pending. Its three writes come six cycles apart with enable clear
and must all be accepted, and no burst may start until enable is set. The
first burst must then put the overflow record alone at index 0 of the new ring
with both counts. In the other case enable is cleared while the buffer still
holds records behind a full ring. When the host returns the ring, the overflow
record must lead the next burst at once with a buffered record after it. When
the host returns the ring again after the buffer has drained, no burst may
start until enable is set. The random test runs long ring wraps with random
delays. After the error watermark and the stalled slave the overflow records
must count every drop in ``RECORD_DROP_COUNT`` (the old overflow record
counted none), and in every scenario the credits of each channel must equal
its local results. ``make test-dma_directed_q24`` and ``make
test-dma_random_q24`` run both at 24 channels. The peak local rate there is
two results per channel every ``WINDOW_MIN`` (72) cycles, which is two thirds
of a record per cycle, as at sixteen channels.

``top_dma_reset_response`` resets the full chip while four bursts wait for
their responses, and the testbench's slave presents a SLVERR response through
the reset and the two cycles of the synchronizer's release. Any cycle of that
period with ``bready``, ``awvalid``, ``wvalid`` or an AXI4-Lite ready high
fails the test. Accesses presented from the first cycle after ``rst_ni`` rises
must be answered as after any reset, and a new ring must take its first burst
at index 0. The test then sets the DMA software reset with bursts outstanding,
which must still take their responses, checks that no burst starts once they
are complete, and releases it with a read of ``HEAD`` right behind.
