Karakul-QRS interface specification
===================================

Karakul-QRS is a readout and feedback block for sixteen superconducting qubits,
and for 24 in its larger size. It takes two (three) intermediate-frequency
feedlines from converters at 2 GS/s, demodulates them into sixteen (24)
channels, integrates each readout window against a programmed weight function
and classifies the point as state 0, 1 or 2. Sixteen (24) sequencers run
programs that place pulse triggers and readout windows on a common timeline
and can branch on a measurement a few tens of nanoseconds after its last sample.

Everything runs on one clock of 333.33 MHz (3.000 ns). A converter delivers six
samples per feedline in every cycle, so a point on the timeline is a cycle number
and a sample phase from 0 to 5.

This document specifies what you see at the ports and in the registers. The
register header ``sw/krk_regs.h`` carries the same register map, record
layouts, result flags and error codes for software, and the shared package
``rtl/pkg/krk_pkg.sv`` carries every width, record layout and instruction
encoding named here.

Builds
------

Two chips come from one source tree, at each size of the size select. The
table gives them at sixteen qubits.

.. list-table::
   :header-rows: 1

   * - Build
     - Top module
     - Contents
   * - Full
     - ``krk_qrs_top``
     - Two feedlines, sixteen readout channels, sixteen sequencers with trigger
       and acquire queues, result router, link transmitter and receiver, host
       interface
   * - Drive-only
     - ``krk_qrs_drive_top``
     - Sixteen sequencers with trigger queues, result router, link receiver,
       host interface. No readout path, acquire queues or link transmitter.

The drive-only chip takes its results from a full chip across the link. In it
``ACQUIRE`` is an illegal instruction and the router's local slots never carry a
result. Register windows of absent units answer DECERR.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``N_FEEDLINES``
     - 2
     - converter feedlines (full build)
   * - ``N_LANES``
     - 6
     - samples per feedline per cycle
   * - ``N_CHANNELS``
     - 16
     - readout channels, one per qubit
   * - ``N_SEQUENCERS``
     - 16
     - drive sequencers, sequencer *n* owns channel *n*
   * - ``N_PARITY``
     - 4
     - parity units in the router
   * - ``N_REQ_SLOTS``
     - 4
     - request slots per sequencer
   * - ``QUEUE_DEPTH``
     - 16
     - entries per timed event queue
   * - ``ACQ_ORDER_DEPTH``
     - 8
     - acquires held per channel by the integrator
   * - ``ACQ_LEAD``
     - 8
     - cycles by which an acquire leaves its queue ahead of its window

Size select
~~~~~~~~~~~

The define ``KRK_QUBITS`` selects the size of the package. It is 16 unless the
build defines it, and the ``_q4`` file lists define it as 4 for gate-level runs
of a whole chip netlist and for quick tests. The port widths above and below
follow the size. The logic of a channel or a sequencer, ``N_PARITY``,
``N_REQ_SLOTS`` and the queue depths do not change with it.

.. list-table::
   :header-rows: 1

   * - ``KRK_QUBITS``
     - ``N_FEEDLINES``
     - ``N_CHANNELS``, ``N_SEQUENCERS``
     - Result bus slots
     - Shortest window
     - File lists
   * - 16 (default)
     - 2
     - 16
     - 36
     - 48 cycles
     - ``rtl/krk_full.f``, ``rtl/krk_drive.f``
   * - 4
     - 2
     - 4
     - 12
     - 48 cycles
     - ``rtl/krk_full_q4.f``, ``rtl/krk_drive_q4.f``
   * - 24
     - 3
     - 24
     - 52
     - 72 cycles
     - ``rtl/krk_full_q24.f``, ``rtl/krk_drive_q24.f``

The result bus has 2 x ``N_CHANNELS`` + ``N_PARITY`` slots. The shortest window
is the larger of 48 and 3 x ``N_CHANNELS`` cycles, and the shortest period of a
periodic ``ACQUIRE`` equals it. The error collector takes 3 x ``N_SEQUENCERS`` +
``N_CHANNELS`` + ``N_FEEDLINES`` + 5 sources in the full chip (71 at sixteen
qubits) and 2 x ``N_SEQUENCERS`` + 4 in the drive-only chip.

One format serves every size. A channel or sequencer index is 5 bits wherever
it appears (tags, records, link entries, instruction fields and registers), and
a mask of channels or sequencers is 32 bits, so the format has room for 32
qubits. The format version is 2. It is given in ``VERSION`` and in every link
header, and the released format of 4-bit indices was version 1. Both tops stop
elaboration at any other size than 4, 16 and 24 qubits. The drive-only chip of
a size takes its results from the full chip of the same size, and a chip of 16
qubits can take the first sixteen channels of a 24-qubit chip, because its
receiver drops the results of the others (see Receiver).

A chip of fewer than 32 qubits has indices and mask bits that name units it
does not have. They behave as follows:

- Mask bits of absent sequencers or channels in ``START_MASK``,
  ``SEQ_DONE_STATUS``, ``SEQ_HALT_STATUS``, ``TX_EXPORT_MASK`` and
  ``REMOTE_RECORD_ENABLE`` read as zero and ignore writes.
- The register windows of absent channels and sequencers below 32 (NCO,
  readout, weights, sequencer and instruction memory) and their last-result
  records in the router window read as zero and ignore writes, with an OKAY
  response. The windows of the units that the drive-only chip lacks answer
  DECERR, as before.
- An ``ARM`` of a local or remote channel that is absent, an ``ARM_PARITY``
  whose mask registers set the bit of an absent channel and a ``BARRIER`` whose
  mask register sets the bit of an absent sequencer are illegal instructions.
  An ``ARM_PARITY`` that names an absent channel halts with the illegal
  instruction cause also when the sequencer does not own the unit.
- A parity owner register that names an absent sequencer binds the unit to no
  sequencer, so every ``ARM_PARITY`` of it halts with the not-owner cause.
- The link receiver drops each result entry of a channel at or above its own
  ``N_CHANNELS``, counts it and reports it (see Receiver). The other results of
  the packet are used.
- A capture whose ``CTRL`` source is an absent channel writes entries with the
  valid bit clear, and an arm whose trigger channel is absent never starts.

Ports
-----

All ports are synchronous to ``clk_i`` and sampled on its rising edge. An input
presented during cycle *c* is sampled at the edge that ends cycle *c*. An output
for cycle *c* is driven from a register and is valid for the whole of cycle *c*.

.. list-table:: Ports of ``krk_qrs_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 333.33 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, asynchronous assert, released through a two-stage
       synchronizer
   * - ``adc_valid_i``
     - in
     - 2
     - one bit per feedline, the six samples of this cycle are valid
   * - ``adc_overrange_i``
     - in
     - 2 x 6
     - per-sample overrange flag from the converter
   * - ``adc_sample_i``
     - in
     - 2 x 6 x 12
     - two's-complement samples, ``adc_sample_i[f][k]`` is lane *k*; lane 0 is
       the earliest sample of the cycle
   * - ``sync_i``
     - in
     - 1
     - sync pulse, synchronous to the reference clock shared by the chips
   * - ``link_rx_valid_i``
     - in
     - 1
     - receive word valid
   * - ``link_rx_sop_i``
     - in
     - 1
     - receive start-of-packet marker, with the header word
   * - ``link_rx_data_i``
     - in
     - 64
     - receive word
   * - ``link_tx_valid_o``
     - out
     - 1
     - transmit word valid
   * - ``link_tx_sop_o``
     - out
     - 1
     - transmit start-of-packet marker
   * - ``link_tx_data_o``
     - out
     - 64
     - transmit word
   * - ``s_axil_*``
     - in/out
     - 
     - AXI4-Lite slave, 24-bit address, 32-bit data: ``awvalid``, ``awready``,
       ``awaddr``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``,
       ``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``rvalid``,
       ``rready``, ``rdata``, ``rresp``, each with the ``_i`` or ``_o`` suffix
       of its direction
   * - ``m_axi_*``
     - out/in
     - 
     - AXI4 master, write channels only, 64-bit address, 128-bit data:
       ``awvalid``, ``awready``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``,
       ``bvalid``, ``bready``, ``bresp``
   * - ``trig_valid_o``
     - out
     - 16
     - pulse trigger of sequencer *n* fires in this cycle
   * - ``trig_wave_o``
     - out
     - 16 x 10
     - waveform identifier
   * - ``trig_amplitude_o``
     - out
     - 16 x 16
     - amplitude scale, unsigned
   * - ``trig_frame_phase_o``
     - out
     - 16 x 16
     - frame phase, one turn is 2^16
   * - ``trig_fine_delay_o``
     - out
     - 16 x 3
     - sample phase 0 to 5 within the cycle
   * - ``trig_late_o``
     - out
     - 16
     - the trigger fires after its deadline
   * - ``irq_o``
     - out
     - 1
     - level interrupt

The drive-only top has the same ports without ``adc_*`` and ``link_tx_*``.

The AXI4 master uses ID 0, INCR bursts (``awburst`` = 1) of 16-byte beats
(``awsize`` = 4) and full strobes. It only writes, and only for the result DMA,
so ``awvalid`` and ``wvalid`` stay low while the DMA is disabled and idle.

Time
----

The timestamp is a 64-bit cycle counter. Each cycle has one timestamp value,
written TS(c) for cycle *c*, and TS(c+1) = TS(c) + 1 except where a load sets a
new value. After reset the timestamp starts from zero within the first cycles
after the synchronized reset release. Align it with ``sync_i`` or
``LOAD_NOW`` before you rely on its absolute value.

A sample presented at the converter port in cycle *c* carries timestamp TS(c).
A time point is written {cycle, phase}, where sample phase *p* is lane *p* of
that cycle. Event deadlines hold the low 32 bits of the cycle and the 3-bit
phase, and they are compared with the timestamp in serial-number arithmetic:
deadline *d* is reached when the 32-bit difference TS - *d* has its top bit
clear. A deadline must therefore lie within 2^30 cycles (3.2 s) of the
timestamp when its event is pushed. The sequencer halts with a timeline error
rather than push an event further ahead.

Every timestamp load (``LOAD_NOW``, sync alignment and sync realignment)
increments a 2-bit alignment epoch. Results carry the epoch in force when their
window opened, and requests for results carry the epoch in force when they were
armed, so that a result from before a load never satisfies a request made after
it.

Because the epoch has two bits, a result also counts the loads it has seen,
from the cycle the integrator took its acquire to the cycle in which a request
slot or a parity unit tests it (see `Result router`_), both included,
saturating at four. A parity result counts the loads from the cycle its unit
was armed, that cycle included. A result that has seen four loads never fills a
request slot and never joins a parity unit, since a request armed four loads
later would carry the same epoch. It is still recorded.

Sync
----

``sync_i`` is synchronous to the reference clock that the full and drive-only
chips share. It is captured by one ordinary flop, which is constrained with
minimum and maximum input delays like every other input, so the capture cycle is
exact and two chips given the same pulse align to the same cycle.

A pulse whose first high cycle at the port is *e* is accepted when ``sync_i``
has been high for ``SYNC_WIDTH`` consecutive cycles (*e* to
*e* + ``SYNC_WIDTH`` - 1). A pulse that falls before that is a glitch and only
increments ``GLITCH_COUNT``. Everything below refers to accepted pulses and
their edge cycle *e*.

Alignment
  Set ``SYNC_ARM``. The next accepted pulse loads the timestamp so that TS(e)
  reads ``LOAD_VALUE``. The new value first shows in cycle
  *e* + ``SYNC_WIDTH`` + 1, which reads ``LOAD_VALUE`` + ``SYNC_WIDTH`` + 1.
  ``SYNC_ARM`` clears, ``ALIGNED`` sets and the next expected edge is
  E = ``LOAD_VALUE`` + ``SYNC_PERIOD``.

Expected period
  With ``ALIGNED`` set and ``SYNC_PERIOD`` non-zero, every accepted pulse is
  compared with E. An edge with TS(e) = E is on time. Any other edge raises the
  alarm: ``ALARM`` status, ``ALARM_COUNT``, an error record and the
  ``SYNC_ALARM`` interrupt cause. With ``REALIGN`` set the timestamp is then
  loaded so that TS(e) reads E. In both cases E advances by ``SYNC_PERIOD``.

Missing sync
  In the first cycle whose timestamp is greater than E + ``SYNC_PERIOD``/2
  (rounded down), with no accepted pulse, ``MISSING_COUNT`` increments, an error
  record with the timestamp of the next cycle is written and E advances by
  ``SYNC_PERIOD``.

With ``SYNC_PERIOD`` zero, pulses after the alignment only increment
``SYNC_COUNT``. ``SYNC_COUNT`` counts every accepted pulse. Write
``SYNC_PERIOD`` before the alignment: a non-zero period written later is
measured against the old expected edge, which has usually passed, so a missing
sync is reported at once.

``LOAD_NOW`` loads ``LOAD_VALUE`` without touching ``ALIGNED`` or E. When it
meets a sync load in the same cycle, ``LOAD_NOW`` wins.

A load changes the timestamp under every unit at once. Timed events compare
against the new value, so events whose deadlines were jumped over are reported
late. Windows that straddle a load carry the sync flag.

Converter input and ingress
---------------------------

Each feedline has its own ingress with a latency of two cycles.

A cycle with ``adc_valid_i[f]`` low is invalid. Its six samples enter the
readout path as zeros marked invalid, and the DC estimate and frozen-lane
detectors hold. Its overrange flags and codes are ignored, so the cycle counts
only in ``INVALID_COUNT`` and never in ``OVERRANGE_COUNT`` or
``FULLSCALE_COUNT``.

A valid sample is tainted when its overrange flag is set, when its code is
-2048 or +2047, or when its lane is frozen. Taint travels with the sample to the
result and never changes the sample value.

A lane is frozen when it repeats one code. The run length of a lane counts the
consecutive valid cycles that carried the same code in that lane, starting at 1
and saturating at 65,535. A different code ends the run. In a valid cycle the
lane is frozen when ``FROZEN_RUN`` is not zero and the run length, that cycle
included, is at least ``FROZEN_RUN``, and then its sample is tainted. The lane
freezes in a valid cycle in which it is frozen and was not frozen in the
previous valid cycle of the same run. Each time it freezes, ``FROZEN_COUNT``
increments, an error record is written and the ``INGRESS`` interrupt cause is
raised. With an unchanged ``FROZEN_RUN`` a lane freezes once per run, on the
sample with which the run reaches ``FROZEN_RUN``. ``FROZEN_RUN`` of zero
disables the detector, and no lane is frozen.

Frozen-lane records wait in the ingress, one per lane, and leave one per cycle
in round-robin order of the lanes. The record that leaves is that of the first
waiting lane after the lane of the previous record, counting upward and
wrapping from lane 5 to lane 0, and after a reset lane 0 comes first. A lane
that freezes again before its record has left is reported by that one record,
with the newer code. A freeze in port cycle *c* updates a waiting record that
leaves in *c* + 2 or later. A record that leaves earlier keeps its code, and
the new freeze gets a record of its own. A record that does not wait is raised
two cycles after the port cycle of the sample that froze its lane. Behind the
records of other lanes it waits at most five cycles more, so a lane that froze
in port cycle *c* has its record raised at the latest in cycle *c* + 7. Records
leave in invalid cycles too. The collector then takes them as it takes every
record (see Error record), so a frozen-lane record can still be dropped there
when the earlier record of its feedline has not moved into the collector's
buffer.

A write of ``FROZEN_RUN`` applies from the sample of port cycle *h* + 4 (see
Host interface). It does not restart the runs. A lane whose run goes on and
already has the new length or more is frozen on its next valid sample and
freezes there, with one ``FROZEN_COUNT`` increment and one record. A write that
raises ``FROZEN_RUN`` above the run length of a frozen lane leaves its next
samples untainted until the run reaches the new value, where the lane freezes
again and is counted and reported again. A write of zero leaves no lane frozen,
and the next non-zero write freezes at once every lane whose run already has
that length.

The DC estimate *dc* is a signed fixed-point value with 16 fraction bits and
resets to zero. In each valid cycle with ``RUN`` set it is updated from the
untainted samples of that cycle:

.. code-block:: text

   err = sum over untainted lanes k of (x_k * 2^16 - dc)
   dc  = dc + (err >>> SHIFT)

``RUN`` clear freezes the estimate. A write of ``DC_VALUE`` replaces it and
takes priority over that cycle's update. Every sample, tainted or not, leaves the
ingress as

.. code-block:: text

   y_k = x_k - ((dc + 2^15) >>> 16)

a 13-bit signed value, where *dc* is the estimate after the updates of all
cycles before the sample's own cycle.

The four error counters (``OVERRANGE_COUNT`` counts samples with the overrange
flag, ``FULLSCALE_COUNT`` samples at a full-scale code, ``FROZEN_COUNT`` frozen
runs, ``INVALID_COUNT`` invalid cycles) are 32 bits and saturate. A write of any
value clears a counter. When the clear and an increment meet in one cycle, the
clear wins and that increment is lost.

NCO and mixer
-------------

Each channel selects a feedline and has a 32-bit frequency word *f* and a
32-bit phase offset *p*. One turn is 2^32. Lane *k* of the sample at port cycle
*c* is mixed with phase

.. code-block:: text

   phi_k(c) = p + 6 * f * (c - c_L) + k * f      (mod 2^32)

where *c_L* is the port cycle in which the most recent timestamp load first
shows its new value. Every load therefore restarts every channel at its phase
offset, with lane 0 of the sample in cycle *c_L*. A change of *f* or *p* takes
effect cleanly only at the next load, so write them while the channel is not
integrating and then load the timestamp.

The cosine and sine are 24-bit values within 1.07 LSB of
8388352 cos(2 pi phi / 2^32) and 8388352 sin(2 pi phi / 2^32), where 8,388,352
is 256 x 32767. They come from a constant quarter-wave table with a
first-order correction, and their spurious-free dynamic range is at least
85 dBc.

The mixer forms one complex sample per channel per cycle:

.. code-block:: text

   SI = sum over k of  y_k * cos(phi_k)
   SQ = sum over k of -y_k * sin(phi_k)
   i  = (SI + 512) >>> 10
   q  = (SQ + 512) >>> 10

*i* and *q* are 29-bit signed and cannot overflow. They keep seven fraction
bits below the scale that the integrator accumulates. The complex sample is
tainted when any of its six samples is tainted and invalid when its cycle was
invalid. The complex sample of port cycle *c* reaches the integrator in cycle
*c* + 6.

Weighted integration
--------------------

Each channel has a weight memory of 1,024 complex weights, each a 16-bit signed
real part *wi* and imaginary part *wq*. A readout window is opened by an
``ACQUIRE`` with a length *N* of ``WINDOW_MIN`` to 1,024 cycles (``WINDOW_MIN``
is 48, or 72 at 24 qubits), a weight base *B* (the
instruction gives *B*/4) and a deadline cycle *D*. The window integrates the
complex samples of port cycles *D* to *D* + *N* - 1. Sample *n* of the window
uses weight *B* + *n*:

.. code-block:: text

   acc_i = sum over n of (((i_n * wi_n) >>> 7) - ((q_n * wq_n) >>> 7))
   acc_q = sum over n of (((i_n * wq_n) >>> 7) + ((q_n * wi_n) >>> 7) + 1)

Each product drops the seven fraction bits of the mixer output. The dropped
fractions of the difference cancel on average, and the added 1 gives back the
average loss of the sum. The accumulators are 48 bits wide, and the sum of the
longest window with full-scale samples and weights stays below 2^46.6.

Acquire events leave their queue ``ACQ_LEAD`` cycles before *D*. The
integrator holds up to ``ACQ_ORDER_DEPTH`` acquires per channel, accepted or
refused. When that store is full it does not take the next acquire, which then
stays in its queue and becomes late by the queue's rules.

Each channel has two window contexts, so a new window can open while the
previous one is still integrating. A context is busy from the acquire that
books it until its result has left the integrator. Each context also holds one
booking for the window after its current one. An acquire takes the first of
these that applies:

#. context A when it is idle,
#. context B when it is idle,
#. a booking of context A, when A has no booking yet, its newest window ends
   at or before *D*, and every window of context B that is older than that
   newest window has opened and ends at or before *D* - 3,
#. the same booking of context B, with the roles of A and B exchanged.

A window ends at its opening time plus *N*, or at *D* plus *N* while it has not
opened, and the ends are compared in serial-number arithmetic. The windows of a
context are those that are not retired and whose results have not left the
integrator. An acquire is refused when
none applies, when *N* is outside ``WINDOW_MIN`` to 1,024, or when *B* + *N*
exceeds 1,024.

A window also waits to open until the result of the previous window of its
context is the next to leave the integrator. The third condition makes that
true by *D*, because the older windows of context B are then three cycles past
their end and their results have left. It is exact: with *D* - 2 the new window
would open one cycle late. Staggered windows of any length therefore never
meet a refusal when each opens at least three cycles after the previous one
and no earlier than the end of the one before that. A late acquire, a load
while older windows are held, or a refused or retired result that leaves
between the previous window's result and the new window's first sample can
still make a window wait, each such result by one cycle, and the window then
opens late with the late flag.

A refused acquire opens no window but still yields a result, in its place in
the window order, with the erasure and refused flags only, state 0, zero IQ,
opening time *D* and the epoch in force when it was taken, and it writes an
error record.

A window opens on the sample of port cycle *D*. When that sample has already
passed by the time the acquire is taken, because the acquire left its queue late
or a load moved the timestamp forward, the window opens on the first sample
that was at the converter port in the cycle the acquire was taken or later and
whose timestamp has reached *D*. The opening time in the result is always the timestamp of the
first integrated sample. The result carries the late flag when its acquire
event was late or when the window opened on a sample after *D*. An acquire that
its queue releases late but still in cycle *D* or earlier opens on *D* and is
flagged late by its event alone.

The deadline of a window counts as reached from the first sample on which the
window may open and whose timestamp has reached *D*. It stays reached until the
window opens or is retired, whatever the timestamps of later samples are. A
window that waits for the previous window of its context therefore opens as soon
as that wait ends, even when a load has since moved the timestamp back before
*D*, and even when a load left *D* just under 2^31 cycles behind the new
timestamp, where serial-number arithmetic reads it as ahead again a few cycles
later. Such a window opens on a sample whose timestamp differs from *D* and
carries the late and sync flags.

A load can leave a held acquire far ahead of the new timestamp. A deadline *D*
is far ahead of a timestamp TS when the 32-bit difference *D* - TS lies from
``ACQ_LEAD`` + 1 to 2^31. A deadline exactly 2^31 cycles away is included,
because it is neither reached nor ahead in serial-number arithmetic and its
window would never open. In the cycle after a load, every acquire that the
integrator holds, whose window has not opened and whose deadline is far ahead of
the new timestamp, is retired. Every other held acquire is kept. Its deadline
then lies at most ``ACQ_LEAD`` cycles ahead of the new timestamp or has been
reached. Only a load that moves the timestamp backward retires acquires, because
an acquire is taken at most ``ACQ_LEAD`` cycles before its deadline. Acquires
taken in the load cycle are included, and a window that would open in the cycle
after the load is retired instead. A retired acquire opens no window. It yields
its result in its place in the window order, with the erasure, refused and sync
flags, state 0, zero IQ, opening time *D* and the epoch in force when it was
taken, and it writes an error record with the acquire-retired cause when that
result leaves. It frees its context or booking for the acquires taken from the
second cycle after the load on. Windows that are open at the load keep
integrating for their *N* cycles and carry the sync flag.

A window opens only once the integrator holds its first weight word. The word is
read ahead of the window. Only a kept window that was booked behind a retired
window of its context can wait for it, because the word held belonged to the
retired window and has to be read again. The integrator reads the first words of
context A in cycles 2, 6, 10 and so on, and those of context B in cycles 3, 7,
11 and so on, counted from cycle 0, the cycle before the timestamp first reads 1
after reset. The read takes the first such cycle from the second cycle after the
load on, skipping a cycle in which a further load retires a window of the same
context. From the second cycle after the read the window may open, on the sample
that enters the integrator in that cycle, which was at the port six cycles
before. After a single load in cycle *L* that is cycle *L* + 7 at the latest. A
window that waits for its word opens late with the late flag and still
integrates *N* samples.

An acquire can also wait at its queue's port, while the order store is full,
across a backward load and be taken afterwards. An acquire that is taken in a
cycle without a load, and whose deadline is far ahead of the timestamp of that
cycle, is retired as it is taken. It books no context and is not refused, even
when its length or base is out of range. It yields the retired result described
above and writes the error record with the acquire-retired cause when that
result leaves.

Results leave the integrator in acquire order per channel, at most one per
cycle. A window result leaves in the cycle in which it is complete, three
cycles after its last sample entered the integrator (cycle *L* + 9 for a last
sample at the port in cycle *L*), or right after an older window result of its
channel that leaves later. A refused result is complete from the cycle after
its acquire was taken, and a retired result from the cycle after its
retirement. A refused or retired result is paced. It leaves in the first cycle
in which it is complete and at the head of the order, and one of these holds:

#. the channel owes at most one record to the record path (see Record path),
   and at least 10 cycles have passed since the previous result of the channel
   left, so that one that left in cycle *p* allows this one from *p* + 10,
#. a window of the channel is complete and its result has not left, or it
   will be complete within seven cycles (from cycle *L* + 2 on).

A retired result also never leaves in a cycle in which the integrator takes an
acquire, so that its error record and a refusal do not meet. The second rule
sends every result that the order store can hold ahead of a window result
before that window result is complete, so pacing never delays a window result.
Only acquires taken in those seven cycles can hold back a retired result ahead
of it, and with it the window result, by one cycle each.

A record of the channel is owed from the cycle after its result leaves the
integrator up to the cycle in which the record path returns its credit. The
result reaches the record path in cycle *r* + 7 when it leaves the integrator
in cycle *r*. The record path returns the credit in the cycle after it picks
the record for the buffer, or in the cycle after the record arrives when it is
not staged (enable clear, software reset or staging full), and the credits of
all staged records in the cycle after a software reset clears them. A result
that leaves in cycle *r* and is picked in cycle *g* is therefore owed from
*r* + 1 to *g* + 1, and one that is not staged from *r* + 1 to *r* + 8, both
included. After a reset the channel owes nothing and the first paced result
does not wait for the gap.

Result flags from the window:

* taint, when any integrated sample was tainted,
* invalid, when any integrated cycle was invalid,
* sync, when a timestamp load happened in any cycle from the one in which the
  integrator took the acquire to the port cycle of the last sample, both
  included,
* late, refused and erasure as described above.

Weights are written and read one per host access. A window that reads the
memory word (four weights) that a host write changes in the same four-cycle
period uses either the whole old word or the whole new word. To avoid that, load
weights while the channel is idle.

Discrimination
--------------

The discriminator turns the accumulators into the reported IQ and a state six
cycles after the integrator.

.. code-block:: text

   I = sat24((acc_i + 2^(SHIFT-1)) >>> SHIFT)         (no rounding term when SHIFT = 0)
   Q = sat24((acc_q + 2^(SHIFT-1)) >>> SHIFT)
   u = (M00 * I + M01 * Q) >>> 14
   v = (M10 * I + M11 * Q) >>> 14
   state   = 0 if u < T0, else 1 if v < T1, else 2
   erasure = |u - T0| < MARGIN, or state != 0 and |v - T1| < MARGIN

``sat24`` saturates to 24-bit signed and sets the clip flag when it does.
``M00`` to ``M11`` are 16-bit signed with 14 fraction bits, ``T0`` and ``T1``
are 32-bit signed and ``MARGIN`` is 31-bit unsigned. The matrix rotates and
scales the IQ plane so that the first boundary separates state 0 from states 1
and 2 and the second separates state 1 from state 2. A refused window keeps
state 0, zero IQ and the erasure flag.

The host writes a shadow parameter set and then ``COMMIT``. The shadow set
becomes active at once for the next result that enters the discriminator, and
every result carries its own set through the pipeline, so a result is
discriminated wholly with the old set or wholly with the new one. After reset
the active and shadow sets have ``SHIFT`` 0, ``M00`` = ``M11`` = 0x4000 (the
identity) and every other parameter zero.

Accuracy
~~~~~~~~

The reported IQ is compared with a float64 model that uses the same integer
samples, the same DC estimate, exact cosine and sine of amplitude 32767, no
mixer rounding and the same weights, and divides by 2^(9 + ``SHIFT``). At
``SHIFT`` 21 or more, the reported I and Q of a result without the clip flag
stay within 2 LSB of this model for tones of any frequency word, phase offset
and level up to the converter's full scale, with or without noise, and for any
window and any weights up to full scale. Four errors separate the two:

.. list-table::
   :header-rows: 1

   * - Source
     - Size per complex sample
     - In the reported IQ
   * - cosine and sine
     - within 1.07 LSB of 24 bits per lane, times the sample
     - fixed by the lane phase. It adds up over the window when the lane
       phases repeat over a few table phases, and reaches 1.27 LSB for a
       full-scale tone at fs/4 under constant full-scale weights in a
       1,024-cycle window
   * - mixer rounding
     - within 0.5 LSB of *i* and *q*, which is 2^-8 of the accumulated scale
     - at most 0.125 LSB in a 1,024-cycle window under any full-scale weights
   * - dropped product fractions
     - within one accumulator unit per cycle
     - at most 0.0005 LSB
   * - final rounding
     - 
     - at most 0.5 LSB

The table stores the mean of each segment and rounds its angle and correction
to nearest, so over all phases its error has no mean and its gain differs from
8,388,352 by less than 1e-9. A biased table would act as a gain error that
grows with the IQ.

For any samples, including sequences chosen against the table error, the error
of the reported I and Q is below

.. code-block:: text

   B = (sum over n of (|wi_n| + |wq_n|) * (1.07 * sum over k of |y_k,n| / 2^17 + 2^-8)
        + N) / 2^SHIFT + 0.5

where *y_k,n* is lane *k* of sample *n* of a window of *N* cycles. Smaller
shifts give more resolution and a larger error in LSB. The accuracy runs use a
shift of 21.

Results
-------

Tags
~~~~

A measurement tag is 9 bits, {channel, serial}: the 5-bit channel of the
acquiring sequencer and the 4-bit serial of its ``ACQUIRE``. A
result received over the link keeps its tag and is marked remote.

Result flags
~~~~~~~~~~~~

The same ten flags appear in result records, on the result bus and in the
register that ``WAIT`` writes.

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Meaning
   * - 0
     - erasure
     - state is unreliable: margin test failed, a parity member was erased or in
       state 2, or the window was refused
   * - 1
     - taint
     - a sample of the window was saturated, overrange or from a frozen lane
   * - 2
     - invalid
     - the window contained an invalid converter cycle
   * - 3
     - sync
     - a timestamp load fell inside the window or its lead
   * - 4
     - late
     - the window opened after its deadline
   * - 5
     - refused
     - no integration took place, see the error record
   * - 6
     - clip
     - the reported IQ saturated
   * - 7
     - remote
     - the result came over the link
   * - 8
     - timeout
     - the wait ended without a result, state is the default
   * - 9
     - link_gap
     - the link receiver lost a packet, or the transmitter dropped a result,
       while the wait was pending

Result record
~~~~~~~~~~~~~

Every result is a 128-bit record (``result_record_t``). On the host ring it is
written as one 16-byte beat, little-endian.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127
     - ring phase, written by the DMA, zero elsewhere
   * - 126:124
     - record type: 1 local result, 2 remote result, 4 error, 5 overflow, 0 none
   * - 123:115
     - tag, channel in 123:119 and serial in 118:115
   * - 114:113
     - state
   * - 112:103
     - flags, bit 103 is erasure
   * - 102:101
     - epoch
   * - 100:88
     - zero
   * - 87:64
     - I, 24-bit signed
   * - 63:40
     - Q, 24-bit signed
   * - 39:0
     - low 40 bits of the opening timestamp

A local result record never has the remote, timeout or link_gap flag. A remote
result record has the remote flag and the six flags of its link entry, zero I
and Q, and the opening time that the receiver rebuilt (see Receiver).

Error record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127
     - ring phase
   * - 126:124
     - record type 4
   * - 123:120
     - source unit
   * - 119:115
     - source instance (sequencer, channel or feedline index, else 0)
   * - 114:107
     - cause
   * - 106:64
     - detail
   * - 63:0
     - timestamp of the cycle the error was raised. For halts, late events,
       chain ends, barrier records and refused or retired acquires that cycle
       is free, and the records of one source keep the order of their events.

.. list-table:: Error sources and causes
   :header-rows: 1

   * - Unit, instance
     - Cause
     - Code
     - Detail
   * - 0, sequencer
     - illegal instruction
     - 0x01
     - opcode in 17:12, program counter in 11:0
   * - 0, sequencer
     - instruction memory parity
     - 0x02
     - as above
   * - 0, sequencer
     - program counter out of range
     - 0x03
     - as above
   * - 0, sequencer
     - timeline error
     - 0x04
     - as above
   * - 0, sequencer
     - parity unit not owned
     - 0x05
     - as above
   * - 0, sequencer
     - ``ACQUIRE`` in the drive-only build
     - 0x06
     - as above
   * - 1, sequencer (trigger queue), 2, sequencer (acquire queue)
     - late event
     - 0x10
     - identifier in 39:32, deadline cycle low 32 bits in 31:0
   * - 1 or 2, sequencer
     - periodic chain end
     - 0x11
     - as above
   * - 3, feedline
     - frozen lane
     - 0x20
     - lane in 14:12, code in 11:0
   * - 4, 0
     - sync alarm
     - 0x30
     - low 43 bits of the edge timestamp
   * - 4, 0
     - missing sync
     - 0x31
     - low 43 bits of the expected timestamp
   * - 5, sequencer
     - barrier broken
     - 0x40
     - barrier mask in 31:0, the sequencer's own bit included
   * - 5, sequencer
     - barrier timeout
     - 0x41
     - as above
   * - 6, 0
     - link CRC error
     - 0x50
     - received sequence number in 15:0
   * - 6, 0
     - link framing error
     - 0x51
     - word count in 15:0
   * - 6, 0
     - link gap
     - 0x52
     - header drop field in 39:32, expected sequence number in 31:16,
       received in 15:0
   * - 6, 0
     - link packet of another format version
     - 0x54
     - header version in 23:16, received sequence number in 15:0
   * - 6, 1
     - link result of a channel the receiver lacks
     - 0x55
     - results dropped in 36:32, lowest dropped channel in 28:24, received
       sequence number in 15:0
   * - 7, 0
     - link transmit drop
     - 0x53
     - mask of the channels whose result was dropped in 31:0
   * - 9, channel
     - acquire refused
     - 0x60
     - serial in 35:32, deadline cycle low 32 bits in 31:0
   * - 9, channel
     - acquire retired by a load
     - 0x61
     - as above

Detail bits outside the fields given are zero. No unit raises source unit 8 or
a unit above 9. In particular the
result DMA writes no error record. An AXI4 error response sets its ``STATUS``
error bit and raises the ``DMA_ERROR`` cause instead (see Error response),
because the DMA that would carry the record has stopped.

Error records pass through a collector on their way to the record path. The
host reads the latest one in ``LAST_ERROR0`` to ``LAST_ERROR3`` and counts them
in ``ERROR_COUNT``, whether or not the result DMA is enabled. The collector
stages one record per source and moves one staged record per cycle into a
two-entry buffer, oldest first. The buffer hands one record per cycle to the
record path and is never held back by it. Every source can raise a record in
the same cycle without loss. A record is dropped, counted in
``ERROR_DROP_COUNT`` and raises the ``RECORD_DROP`` cause when its source still
holds an earlier record that has not moved into the buffer yet.

Result router
~~~~~~~~~~~~~

The router drives a result bus with one slot per local channel, one per remote
channel and one per parity unit. A local result leaves its discriminator in the
cycle *r*, in which the parity units test it. It is on the result bus in cycle
*r* + 1, in which the request slots test it, and reaches every wait unit in
cycle *r* + 2. The router also keeps
the last result of every slot. Every timestamp load and every reset clears the
kept results.

Each sequencer has four request slots. A request slot is armed with a source
(local channel, remote channel or parity unit), a serial, a not-before cycle
and the current epoch. A result qualifies for the request when it is on the
requested source, has the requested serial (parity results have no serial),
carries the same epoch, and opened at or after the not-before cycle in
serial-number arithmetic. The first qualifying result fills the slot and later
ones are ignored. At arming the slot's kept result is tested the same way, so a
result that arrived before the arm is not lost. An arm and a qualifying result
in the same cycle fill the slot. Re-arming a slot discards what it held. A load
clears every result kept up to and including its cycle, so an arm in the load
cycle finds nothing kept. A result that has seen four loads (see `Time`_)
qualifies for no request.

A completed ``WAIT`` disarms its slot. A ``WAIT`` on a slot that is not armed
ends by timeout.

Results of an earlier round never satisfy a later request, as long as the later
request's not-before cycle is after the earlier window opened. ``ACQUIRE`` with
the arm option gives exactly that, because its not-before is its own deadline.

Parity units
~~~~~~~~~~~~

The host binds each parity unit to one owner sequencer with
``PARITY_OWNER``. Only the owner can arm its unit. An ``ARM_PARITY`` by any
other sequencer, or of an unbound unit, is an illegal instruction that halts
that sequencer.

The owner arms its unit with a local channel mask, a remote channel mask and a
not-before cycle. The unit takes the first qualifying result (any serial) of
each masked channel, and when the last member arrives it puts on its bus slot
one result:

* state 1 when an odd number of members are in state 1, else state 0,
* erasure when any member was in state 2 or erased,
* the OR of the members' flags,
* opening time equal to the arm's not-before cycle, and the arm's epoch.

Like a request slot, an armed unit also tests the kept result of each masked
channel, so members that arrived before the arm count. Re-arming restarts the
unit, discards its previous result and cancels a completion due in the same
cycle. A unit armed with both masks empty completes at once with state 0. Parity
units stay armed across timestamp loads.

Wait and timeout
~~~~~~~~~~~~~~~~

``WAIT`` stalls the sequencer until its request slot is filled or the timestamp
reaches the wait deadline. A slot that fills in the deadline cycle wins over the
timeout. A slot that is filled when its ``WAIT`` first tests it wins over the
timeout, also after the deadline. On a timeout the destination register gets
the default state with the timeout flag, and also the link_gap flag when the
link receiver detected a gap while the slot was armed. A ``WAIT`` that times out
carries the link_gap flag of a gap whose trailer was at the port in cycle *t*,
while its slot was armed, only when it times out in cycle *t* + 4 or later. A
cancelled acquire never opens its window, so a wait on it ends by timeout.

Lookup-table decoder
--------------------

Format version 3 adds two lookup-table decoders to the router of every build
and every size, the drive-only chip included. A decoder collects one syndrome
bit from each of up to ten measurement results, looks the syndrome up in a
table that you load, and puts a correction for every sequencer on its own
result bus slot, where any sequencer can wait on it and branch. The chips of
this tree are format version 2 and contain no decoder yet. This section
specifies the decoder and every change that format version 3 makes elsewhere,
and the other sections describe version 2 until the decoder is built in.

.. list-table:: Decoder sizes
   :header-rows: 1

   * - Quantity
     - Value
   * - decoders, ``N_DECODERS``
     - 2
   * - syndrome bits, ``SYNDROME_W``
     - 10
   * - table entries per decoder
     - 1,024, one per syndrome value
   * - table entry
     - a 64-bit correction and a 10-bit syndrome flip
   * - result bus slots
     - 2 x ``N_CHANNELS`` + ``N_PARITY`` + ``N_DECODERS`` (38 at 16 qubits,
       54 at 24)
   * - staged decode records
     - 2 per decoder

A table entry holds a correction pair {Z, X} for each of the 32 sequencers that
the format can name. The pair of sequencer *s* is bits 2\ *s* + 1 (Z) and
2\ *s* (X) of the correction. The syndrome flip is the change that the
correction makes to the syndrome once the sequencers have played it. The pairs
of sequencers that the chip lacks read as zero.

Set-up and binding
~~~~~~~~~~~~~~~~~~

You bind each decoder to one owner sequencer with ``DECODER_OWNER``, as a
parity unit is bound with ``PARITY_OWNER``. Only the owner can arm it. The
table, the sources, ``DECODER_CTRL`` and ``DECODER_FIRST_MASK`` can be written
only while the decoder is unbound, and the table can be read only then. Such
an access while the decoder is bound answers SLVERR and changes nothing, so a
lookup never meets a host access on the table. The other decoder registers can
be read at any time.

Syndrome bit *b* comes from the channel named by ``DECODER_SOURCE(d, b)``. A
write of an enabled source that names a channel the chip lacks answers SLVERR
and changes nothing. A local source names a channel that the chip lacks when
the channel is ``N_CHANNELS`` or more, and on the drive-only chip always. A
remote source does when the channel is ``N_CHANNELS`` or more. A disabled
source is stored as written, and its syndrome bit is 0.

Arming and collection
~~~~~~~~~~~~~~~~~~~~~

The owner arms its decoder with ``ARM_DECODE``, which names the decoder, a
request slot of the owner, a serial, the first-round bit and a signed offset.
The decoder is armed with not-before = cursor cycle + offset, the serial and
the current epoch, and the request slot is armed for the decoder's bus slot
with the same not-before, as for ``ARM_PARITY``. The arm reaches the decoder in
cycle *x*, the cycle in which an ``ARM_PARITY`` issued in its place would reach
its parity unit.

For each enabled source the armed decoder takes the first qualifying result of
that channel. A result qualifies when it has the arm's serial, carries the
arm's epoch, has seen fewer than four loads and opened at or after the
not-before cycle in serial-number arithmetic. Like a parity unit, the decoder
tests the result kept for each source channel from cycle *x* + 1 on, so a
result that arrived before the arm, or in cycle *x*, counts. Two sources may
name one channel, and both take the same result. Syndrome bit *b* is 1 when
the result taken for it is in state 1 and 0 otherwise, state 2 included.

Let *r* be the cycle in which the last enabled source takes its result, which
is the cycle in which a parity unit armed with the same members would
complete. A decoder with no enabled source has *r* = *x* + 1 and syndrome 0.
The syndrome is complete in cycle *r*, the table row is read in *r* + 1 and
the correction is on the decoder's bus slot in cycle *r* + 3, where request
slots test it. It reaches the wait units in *r* + 4. The decoder is disarmed
from *r* + 1 and takes no further result for that arm.

The bus slot carries the correction, the OR of the flags of the results taken,
erasure when any of them was in state 2 or had the erasure flag, the arm's
epoch and the not-before cycle as its opening time. It counts the loads from
the arm cycle *x*, that cycle included, like a parity result. It has no serial.
Each wait unit takes from a decoder slot only the pair of its own sequencer, as
the 2-bit state of the result. ``WAIT`` writes the pair and the flags to its
destination register, so bit 0 of the state is the X correction and bit 1 the
Z correction. Test one of them with ``BRANCH MASK_EQ``. A predicated ``PLAY``
compares both bits with its predicate state, which suits a table that gives
each sequencer only one kind of correction, as a decoder of one stabilizer type
does.

A decode that is cancelled puts nothing on the bus, changes no reference and
writes no decode record. A re-arm by the owner, a software reset of the owner
and a write of ``DECODER_OWNER`` each cancel the decode of the current arm when
they reach the decoder in cycle *r* + 2 or earlier, collection included. A
re-arm then restarts collection from its own cycle, so a re-arm and the
completion of the earlier arm in one cycle leave only the new arm. The owner's
software reset cancels its decoders in *h* + 4 of the ``CTRL`` write, as it
cancels its parity units, and a write of ``DECODER_OWNER`` cancels in *h* + 2 of
that write. Decoders stay armed across timestamp loads. A source that never
delivers leaves the decoder armed, and the waits on it end by timeout with the
default state and their flags.

Table address and reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each decoder has a 10-bit reference, which is zero after reset and after every
write of ``DECODER_CTRL``. You can read it in ``DECODER_REFERENCE``.

In direct mode (``DECODER_CTRL`` difference clear) the table address is the
syndrome, the first-round bit is ignored and the reference never changes.

In difference mode the table address is the syndrome XOR the reference, so the
table is indexed by detection events. An arm with the first-round bit set uses
the syndrome AND ``DECODER_FIRST_MASK`` instead. Set a mask bit for each
stabilizer whose first value is known to be 0, and clear it for a stabilizer
with a random first value, which then raises no event.

After a difference-mode decode without the erasure flag the reference becomes
the syndrome XOR the flip of the entry that was read. That is the syndrome
that the qubits will show once the correction has been applied, so a
correction is not played again in the next round. The new reference is in
force from cycle *r* + 3, and ``DECODER_REFERENCE`` reads it from then on. A
decode with the erasure flag and a cancelled decode leave the reference as it
was, so the next decode covers both rounds.

The correction of a decode with the erasure flag is only a guess from a
syndrome with an unknown bit, and you must not apply it. Skip it on the
erasure flag and decode again in the next round. When the first round of a
sequence is erased, arm the next round with the first-round bit again.

Table access
~~~~~~~~~~~~

Entry *n* of decoder *d* is at 0x400000 + 0x4000 *d* + 16 *n*:

.. list-table::
   :header-rows: 1

   * - Word
     - Read
     - Write
   * - 0
     - correction bits 31:0
     - held in the decoder's write hold; the table does not change
   * - 1
     - correction bits 63:32
     - writes the correction {written word, write hold} to entry *n*
   * - 2
     - flip in bits 9:0, zero above
     - writes the flip from bits 9:0 to entry *n*
   * - 3
     - zero
     - ignored

Write word 0 and then word 1 of the same entry to change a correction. The
write hold is one register per decoder, it is zero after reset, and a word 1
write uses its value whatever entry word 0 named. A write answers once the
table holds the new entry, so a later read returns it. The pairs of sequencers
that the chip lacks read as zero whatever was written. The table has no reset,
so load every entry that a syndrome can reach before you bind the decoder.

Decode records
~~~~~~~~~~~~~~

When bit *d* of ``DECODE_RECORD_ENABLE`` is set, every decode of decoder *d*
that puts a correction on the bus also writes a decode record:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127
     - ring phase
   * - 126:124
     - record type 3
   * - 123:122
     - decoder
   * - 121:112
     - syndrome
   * - 111:102
     - table address
   * - 101:92
     - flags of the bus slot
   * - 91:90
     - epoch
   * - 89:64
     - low 26 bits of the not-before cycle
   * - 63:0
     - correction, with the pairs of absent sequencers zero

Decode records enter the record path as a source of their own with two staged
records per decoder, taken from the decoders in round-robin order. In each
cycle a staged decode record enters the buffer when no local or remote result
does, ahead of the error records. A decode record that finds its staging full
is dropped and counted in ``RECORD_DROP_COUNT``, which raises the
``RECORD_DROP`` cause. Local results keep their strict priority and their
no-loss rule.

Registers
~~~~~~~~~

The decoder registers are in the router window (0x005000):

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x024
     - ``DECODE_RECORD_ENABLE``
     - RW
     - bits 1:0, one per decoder; reset 0
   * - 0x040 + 4\ *d*
     - ``DECODER_OWNER(d)``
     - RW
     - bit 8 bound, bits 4:0 owner sequencer; reset unbound; every write
       cancels the decoder's arm
   * - 0x800 + 0x100\ *d*
     - ``DECODER_CTRL(d)``
     - RW
     - bit 0 difference mode; reset 0; a write sets the reference to zero;
       SLVERR while bound
   * - 0x804 + 0x100\ *d*
     - ``DECODER_FIRST_MASK(d)``
     - RW
     - bits 9:0; reset 0; SLVERR on a write while bound
   * - 0x808 + 0x100\ *d*
     - ``DECODER_REFERENCE(d)``
     - RO
     - bits 9:0, the reference
   * - 0x80C + 0x100\ *d*
     - ``DECODER_STATUS(d)``
     - RO
     - bit 0 armed (collecting), bit 1 decode in progress (*r* + 1 to
       *r* + 2)
   * - 0x840 + 0x100\ *d* + 4\ *b*
     - ``DECODER_SOURCE(d, b)``
     - RW
     - bit 8 enable, bit 7 remote, bits 4:0 channel; reset 0; SLVERR on a write
       while bound or of an enabled source naming an absent channel

Like every router register, a write is performed in *h* + 2 and is in force
from *h* + 3. A table access takes the table in *h* + 2 and answers when it is
complete, which is at most three cycles later. While the router is in reset
the table takes no access.

Instructions
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
   * - 0x29
     - ``ARM_PARITY``
     - unit 57:56, slot 55:54, local mask register rs 53:50, remote mask
       register rt 49:46, serial 45:42, offset 15:0
   * - 0x2B
     - ``ARM_DECODE``
     - decoder 57:56, slot 55:54, serial 53:50, first round 49, offset 15:0

``ARM`` with source kind 3 arms a request slot for the bus slot of the decoder
named by the source index. A decoder index of ``N_DECODERS`` or more arms a
slot that never fills, so its ``WAIT`` ends by timeout.

``ARM_DECODE`` of a decoder that is unbound, bound to another sequencer or
numbered ``N_DECODERS`` or more is an illegal instruction. The sequencer halts
with an error record of source unit 0 and cause 0x07 (decoder not owned),
detail as for cause 0x05, and raises the ``SEQ_HALT`` cause.

A parity unit takes only members with the serial of its ``ARM_PARITY``, by the
same qualification as a decoder. Before version 3 it took any serial.

Other changes of version 3
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``VERSION`` bits 31:24 and the link header's version field read 3, so the
  full chip of 16 qubits reads 0x03101002, and a receiver drops packets of
  version 2.
* Record type 3 is the decode record.
* The sequencer ``SOFT_RESET`` also clears the decoders that the sequencer owns.
* Decode records stage as above, and the record path sources are local
  results, remote results, decode records and error records, in that order of
  priority.

Where requests meet on a decoder the outcome is:

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - re-arm and the completion of the earlier arm in one cycle
     - the earlier decode is cancelled, the new arm collects
   * - ``ARM_DECODE`` and the owner's software reset or a ``DECODER_OWNER``
       write in one cycle
     - the cancel wins and the decoder stays disarmed, so a ``WAIT`` on it
       ends by timeout
   * - re-arm, owner's software reset or ``DECODER_OWNER`` write and a decode
       in *r* + 1 or *r* + 2
     - the decode is cancelled, nothing on the bus, reference unchanged, no
       record
   * - ``DECODER_OWNER`` write that unbinds while armed
     - cancelled in *h* + 2, unbound from *h* + 3
   * - table, source, control or first-round mask access and a bound decoder
     - SLVERR, no change
   * - decoder slot fill and the wait's timeout in one cycle
     - the result wins
   * - a decode record and a full staging
     - the record is dropped and counted

Instruction set
---------------

Each sequencer runs its own program of up to 4,096 64-bit instructions. It has
sixteen 32-bit registers ``r0`` to ``r15`` (``r0`` reads as zero and ignores
writes), a time cursor {cycle, phase} with a 64-bit cycle, four 16-bit frame
phases ``f0`` to ``f3`` and a 12-bit program counter. It issues at most one
instruction per cycle and runs ahead of the timeline: timed instructions only
push events, which fire later on their deadlines.

When a sequencer starts, its program counter is ``START_PC``, its cursor is
{TS of the start cycle, 0} and its frame phases are zero. The registers keep
their values, so the host can pass parameters in them.

Opcodes sit in bits 63:58. Fields not listed are ignored and should be zero.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
   * - 0x00
     - ``NOP``
     - 
   * - 0x01
     - ``HALT``
     - 
   * - 0x02
     - ``JUMP``
     - target 11:0
   * - 0x03
     - ``BRANCH``
     - cond 57:54, rs 53:50, rt 49:46, mask 45:30, value 29:14, target 11:0
   * - 0x04
     - ``DBNZ``
     - rs 53:50, target 11:0
   * - 0x08
     - ``ALU``
     - func 57:54, rd 53:50, rs 49:46, rt 45:42
   * - 0x09
     - ``ALUI``
     - func 57:54, rd 53:50, rs 49:46, imm 31:0
   * - 0x10
     - ``ADVANCE``
     - phase 34:32, cycles 31:0
   * - 0x11
     - ``ADVANCE_R``
     - rs 53:50
   * - 0x12
     - ``CURSOR_SYNC``
     - margin 31:0
   * - 0x18
     - ``PLAY``
     - wave 57:48, amplitude 47:32, frame 31:30, id 29:22, period register
       21:18, predicate enable 17, predicate negate 16, predicate register
       15:12, predicate state 11:10, offset 9:0
   * - 0x19
     - ``ACQUIRE``
     - serial 57:54, length 53:43, base/4 42:35, id 34:27, period register
       26:23, arm enable 22, arm slot 21:20, offset 19:8
   * - 0x1A
     - ``CANCEL``
     - id 57:50, acquire queue 49, trigger queue 48
   * - 0x20
     - ``FRAME_ADD``
     - frame 57:56, imm 15:0
   * - 0x21
     - ``FRAME_ADD_R``
     - frame 57:56, rs 53:50
   * - 0x28
     - ``ARM``
     - slot 57:56, source kind 55:54, source index 53:49, serial 48:45,
       offset 31:0
   * - 0x29
     - ``ARM_PARITY``
     - unit 57:56, slot 55:54, local mask register rs 53:50, remote mask
       register rt 49:46, offset 15:0
   * - 0x2A
     - ``WAIT``
     - slot 57:56, rd 55:52, default state 51:50, timeout 31:0
   * - 0x30
     - ``BARRIER``
     - mask register rs 53:50, rd 41:38, timeout 31:0

Flow
~~~~

``JUMP`` and ``BRANCH`` go to an absolute target. ``DBNZ`` decrements ``rs``
and jumps when the result is not zero. ``BRANCH`` conditions:

.. list-table::
   :header-rows: 1

   * - Cond
     - Taken when
   * - 0 ``EQ``
     - rs = rt
   * - 1 ``NE``
     - rs != rt
   * - 2 ``LT``
     - rs < rt, signed
   * - 3 ``GE``
     - rs >= rt, signed
   * - 4 ``LTU``
     - rs < rt, unsigned
   * - 5 ``GEU``
     - rs >= rt, unsigned
   * - 6 ``MASK_EQ``
     - (rs AND mask) = value, mask and value zero-extended
   * - 7 ``MASK_NE``
     - (rs AND mask) != value

``HALT`` ends the program. The sequencer goes to ``DONE`` and raises the
``SEQ_DONE`` interrupt cause. Events it pushed before stay in their queues and
fire on their deadlines. Execution that runs past address 4,095 halts with
a program-counter error.

Issue rate
~~~~~~~~~~

A running sequencer issues one instruction per cycle while it follows memory
order and no instruction waits. A taken ``JUMP``, ``BRANCH`` or ``DBNZ`` adds
two cycles before its target issues, and a ``BRANCH`` or ``DBNZ`` that is not
taken adds none. A loop of *n* instructions closed by a taken ``DBNZ``
therefore takes *n* + 2 cycles per iteration.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - each instruction in memory order
     - 1
   * - taken ``JUMP``, ``BRANCH`` or ``DBNZ``
     - 1 + 2
   * - one iteration of a loop of 1, 2 or 4 instructions
     - 3, 4 or 6

A ``PLAY`` or ``ACQUIRE`` whose queue has room does not wait, so sixteen
``PLAY`` instructions in a row push sixteen events in sixteen consecutive
cycles. An instruction that waits (``WAIT`` for its result, ``BARRIER`` for its
group, a timed instruction for room in a full queue) holds every instruction
behind it.

Registers
~~~~~~~~~

``ALU`` computes ``rd = rs func rt`` and ``ALUI`` computes ``rd = rs func imm``.
Functions are 0 ``ADD``, 1 ``SUB``, 2 ``AND``, 3 ``OR``, 4 ``XOR``, 5 ``SHL``,
6 ``SHR`` (logical) and 7 ``SRA`` (arithmetic), all modulo 2^32. Shifts use the
low five bits of the second operand. Load an immediate with ``ALUI ADD rd, r0,
imm``.

Timeline
~~~~~~~~

``ADVANCE`` adds {cycles, phase} to the cursor with a carry from the phase into
the cycle; a phase field of 6 or 7 is illegal. ``ADVANCE_R`` adds
{``rs[31:3]``, ``rs[2:0]``} and halts with a timeline error when ``rs[2:0]`` is
6 or 7. ``CURSOR_SYNC`` sets the cursor to the later of itself and {TS + margin,
0}, where TS is the timestamp when the instruction executes. Use it after a
wait or a barrier to bring a program that fell behind back ahead of the
timeline.

Events
~~~~~~

``PLAY`` pushes a trigger event with deadline {cursor cycle + offset, cursor
phase}. Its payload is the waveform, the amplitude and the current value of the
named frame phase. With the predicate enabled the event is pushed only when
(``r[pred_reg][1:0]`` = predicate state) differs from predicate negate; a
suppressed ``PLAY`` does nothing else.

``ACQUIRE`` pushes an acquire event for the sequencer's own channel with
deadline cycle cursor cycle + offset, plus one when the cursor phase is not
zero, and phase 0. Windows always start on a cycle boundary. With arm enable
set it also arms request slot ``arm slot`` for {local, own channel, serial,
not-before = deadline cycle} before the event is pushed.

The period of a ``PLAY`` or ``ACQUIRE`` is the value of the named period
register (``r0`` gives zero). Zero means a one-shot event. A non-zero period
must be at least 2 cycles and below 2^24, and for ``ACQUIRE`` at least
``WINDOW_MIN``, or
the sequencer halts with a timeline error. So does any event whose deadline is
2^30 cycles or more ahead of the timestamp.

The identifier is 8 bits and names the event for cancellation. ``CANCEL``
removes every entry with that identifier from the selected queues of the
sequencer. An acquire that has already left its queue is not cancelled.

Each queue has a push buffer of two events in front of it, and the queue takes
one buffered event per cycle while it holds fewer than 16. A ``PLAY`` or
``ACQUIRE`` waits only while its buffer is full, so two more issue while a
queue is full, and the sequencer stalls on the third until an entry leaves.
The buffer counts as full from the start of a cycle, so an instruction that
finds two events in it waits even when the queue takes one of them in that
cycle.

Frames
~~~~~~

``FRAME_ADD`` adds the immediate and ``FRAME_ADD_R`` adds ``rs[15:0]`` to the
named frame phase, modulo 2^16. The frame phase in every trigger equals the
modulo sum of the updates that the sequencer executed before the ``PLAY``
since it started.

Results
~~~~~~~

``ARM`` arms a request slot with source kind 0 (local channel), 1 (remote
channel) or 2 (parity unit), a source index and a serial, with not-before cursor
cycle + offset (offset is signed). Kind 3 is illegal. A parity index of
``N_PARITY`` or more arms a slot that never fills, so its ``WAIT`` ends by
timeout.

``ARM_PARITY`` arms the parity unit with the local channel mask in ``rs`` and the
remote channel mask in ``rt``, read when the instruction issues, and with
not-before cursor cycle + sign-extended offset. It arms request slot ``slot``
for that unit with the same not-before. ``r0`` gives an empty mask.

``WAIT`` waits on request slot ``slot`` until the deadline cursor cycle +
timeout. The destination register receives the result word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 1:0
     - state, or the default state on a timeout
   * - 11:2
     - result flags, bit 2 is erasure and bit 11 is link_gap
   * - 31:12
     - zero

Test the state with ``BRANCH MASK_EQ`` or predicate a ``PLAY`` on it.

Barrier
~~~~~~~

``BARRIER`` stops the sequencer until every sequencer in the mask has reached a
``BARRIER`` with the same mask. The mask is the value of ``rs`` when the
instruction issues. The sequencer is always a member, whether or not
its own bit is set. All members leave in the same cycle, each with its cursor
set to the latest cursor among them, and ``rd`` = 0.

The barrier breaks when, at any cycle of the wait, a member is idle, done,
halted, in reset or waiting at a ``BARRIER`` with a different mask, or when the
timeout (in cycles from the arrival of the sequencer) runs out. The waiting
members then leave with ``rd`` = 1 and their cursors unchanged, an error record
is written and the ``BARRIER`` interrupt cause is raised.

Halts
~~~~~

These faults halt the sequencer that met them and no other: an undefined
opcode, ALU function, branch condition or source kind, or an ``ADVANCE`` phase
of 6 or 7 (illegal instruction), a parity error on fetch, a program counter past
the end of memory, a timeline error, an ``ARM_PARITY`` of a unit it does not
own, and an ``ACQUIRE`` in the drive-only build. The sequencer stops fetching,
goes to ``HALTED`` with the cause in its status, writes an error record and
raises the ``SEQ_HALT`` interrupt cause. Events it already pushed stay in its
queues and fire.

Timed event queues
------------------

Each sequencer has a trigger queue feeding its pulse-trigger port and, in the
full build, an acquire queue feeding the integrator of its channel. Each queue
holds 16 events sorted by deadline {cycle, phase}, with equal deadlines in push
order. The head is the next-deadline register that the host can read.

A trigger event fires at the port in the cycle whose timestamp equals its
deadline cycle, with the deadline phase on ``trig_fine_delay_o``. The port
carries at most one trigger per cycle. An event that cannot fire on its exact
cycle is late: it was pushed after its deadline, the timestamp jumped over it,
another event of the same queue fired in that cycle, or a late event ahead of
it was dropped in its place.

An acquire event leaves its queue in the cycle whose timestamp is its deadline
cycle minus ``ACQ_LEAD``. It is late when it cannot leave in that cycle, also
when the integrator's acquire store is full.

Every late event increments the queue's ``LATE_COUNT``, writes an error record
and raises the ``LATE`` interrupt cause. The sequencer's ``LATE_FIRE`` bit then
decides: clear drops the event, set fires it as soon as the port is free, with
``trig_late_o`` set (or the late flag on the acquire). So every event fires on
time, or is reported late, and never both.

A periodic event, after it fires or is dropped, is pushed again with deadline
one period after its previous deadline, so late firing does not drift the
schedule. When that next deadline is less than two cycles after the timestamp
of the cycle after the event leaves its queue, the chain ends instead:
``LATE_COUNT`` increments and an error record with the chain-end cause is
written. For a trigger that fires, that is the cycle in which it is on the
port. The rule is the same for a dropped event and for an acquire, so an
acquire chain that has fallen behind the timestamp ends rather than re-arming
late until it catches up. For example, a periodic trigger of period 2 that
meets another trigger with the same deadline cycle *C* is late, leaves the
queue in *C* at the earliest, and ends its chain, because *C* + 2 is less
than two cycles after *C* + 1. See the event queue guide for the cycle in which a late event
leaves.

``CANCEL`` removes every entry with the identifier in one cycle. A cancel that
meets the cycle in which an entry with that identifier fires also stops its
re-arm, and counts as found. So after a cancel completes, the identifier never
fires again unless it is pushed again. A cancel that finds nothing increments
``CANCEL_MISS``.

A queue takes one new event per cycle, and a periodic re-arm goes first. A
periodic event keeps its place in a full queue through the cycle in which it
is on the port, also when its chain ends there, so a buffered push takes that
place from the next cycle. A late event that is to be dropped leaves at the
head, as one that fires late does, and keeps its place until then.

A load does not move queued events. After a backward load their deadlines lie
further ahead and they fire when the timestamp reaches them again. To discard
them at once, flush the queue with ``QUEUE_FLUSH``, cancel them by identifier,
or hold the sequencer in ``SOFT_RESET``, which also clears its queues.

An acquire that waits for the integrator to take it has not left its queue, so
a ``CANCEL`` of its identifier removes it and counts as found. A flush empties
the queue from the next cycle, writes no records and overrides a cancel in the
same cycle.

Latency
-------

The path from a readout window to a conditional trigger has fixed latencies:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - From the last sample at the port
   * - Ingress
     - 2
     - 2
   * - NCO and mixer
     - 4
     - 6
   * - Integrator final accumulate
     - 3
     - 9
   * - Discriminator
     - 6
     - 15
   * - Router to wait unit
     - 2
     - 17
   * - Wait release to queue insert, predicated ``PLAY``
     - 5
     - 22
   * - Queue insert, fire and port register
     - 4
     - 26

For a window whose last sample is at the port in cycle *L*, a ``WAIT`` with
deadline *L* + 17 or later receives the result, and a predicated ``PLAY``
directly after it fires on time when its deadline cycle is *L* + 26 or later.
A ``BRANCH`` on the result followed by a ``PLAY`` at the target needs *L* + 29.
Both are inside the 32-cycle target, with all channels integrating at once,
because every channel has its own pipeline. Results leave a channel in window
order, so a window that ends before an older window of its own channel has its
result after that window's result. The figures above hold for a window that
ends after every older window of its channel.

Across the link the target is 32 cycles more, 64 in all. With a zero-latency
channel between the chips and the results of *k* windows whose last samples
are at the port in cycle *L*, the transmitter sends the header in *L* + 17 and
the trailer in *L* + 18 + ceil(*k*/2), and the results reach the wait units of
the other chip five cycles after the trailer. With all sixteen channels in one
packet that is *L* + 31, 14 cycles after a local wait unit. A predicated
``PLAY`` on the other chip then fires on time from *L* + 40, and a ``BRANCH``
followed by a ``PLAY`` from *L* + 43. A second result of a channel goes in the
next packet, whose header follows the trailer directly. At 24 qubits the
results of 24 windows go in two packets of 16 and 8. The second header follows
the first trailer in *L* + 27 and its trailer is in *L* + 32, so its results
reach the other chip's wait units in *L* + 37, a predicated ``PLAY`` fires on
time from *L* + 46 and a ``BRANCH`` followed by a ``PLAY`` from *L* + 49.

Host interface
--------------

The AXI4-Lite slave takes one write and one read at a time. A write is pending
once both its address and its data have arrived. When a write and a read are
both pending in the same cycle, the write is performed first, so a read of the
address being written returns the new value. Responses:

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - access completed
     - OKAY
   * - address not a multiple of 4, or a write with ``wstrb`` other than 0xF,
       in any window
     - SLVERR
   * - access refused by the unit: instruction memory of a sequencer in
       software reset, capture buffer read while a capture runs, is armed or
       is in software reset, refused DMA ring set-up or ``TAIL`` write
     - SLVERR
   * - window or offset not mapped, or a unit absent from the build
     - DECERR
   * - window of a channel or sequencer that the chip lacks, below 32
     - OKAY, reads as zero and the write is ignored

A write to a read-only register is ignored and answered OKAY. Reserved bits read
as zero. No transfer is accepted while ``rst_ni`` is low or during the reset
synchronizer's release.

The cycles of a write are counted from *h*. For a write that finds the slave
idle, *h* is the cycle of the later of its AW and W handshakes, and its request
reaches the unit in *h* + 2. A read is in progress from the cycle after its AR
handshake up to the cycle in which its unit answers. A write whose handshakes
complete while a read is in progress is issued only in the cycle after that
read's unit answers, and *h* is then the cycle of that answer. A unit answers
*L* cycles after the request reaches it, so the unit of a read whose AR
handshake is in cycle *a* and that finds the slave idle answers in
*a* + 2 + *L*. The answer is always in the cycle before the R response is first
valid.

.. list-table:: Acknowledge delay of a read
   :header-rows: 1

   * - Target
     - *L*
   * - global, readout, router, feedback link, result DMA and capture control
       registers
     - 1
   * - timebase, ingress, NCO and sequencer registers
     - 2
   * - instruction memory
     - 3, or 2 when refused
   * - capture buffer
     - 2, or 1 when refused
   * - weights
     - 5 to 7 with the weight memory otherwise idle, more while the integrator
       reads the first weights of a window
   * - misaligned address, unmapped window, unit absent from the build, channel
       or sequencer that the chip lacks
     - 0, answered by the slave itself

Instruction words are written as two 32-bit halves: the low half at offset 0 of
the word is held, and the high half at offset 4 writes the whole 64-bit word
with its parity. Each sequencer holds one low half, whatever its address, so
you write the two halves of one instruction in turn, low half first. The held
low half is not reset, so after ``rst_ni`` a high half written before any low
half stores an undefined low half with matching parity. A read
returns the addressed half of the stored word. A host access to the
instruction memory of a running sequencer takes one of its fetch cycles.
Weights are written one complex weight per access, imaginary part in bits
31:16 and real part in 15:0.

Interrupt
~~~~~~~~~

``irq_o`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
Status bits are set by their causes and cleared by writing 1. A cause that sets
a bit in the same cycle as the host clears it leaves the bit set.

The host polls the result ring while records remain and sleeps otherwise.
Before it sleeps it arms the notification; an armed notification fires the
``NOTIFY`` cause when the pending record count reaches ``COALESCE_COUNT`` or
the oldest pending record has waited ``COALESCE_TIMER`` cycles, and firing
disarms it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``NOTIFY``, the result DMA notification fired
   * - 1
     - ``SEQ_DONE``, a sequencer reached ``HALT`` or was stopped
   * - 2
     - ``SEQ_HALT``, a sequencer halted on a fault
   * - 3
     - ``SYNC_ALARM``, off-cycle or missing sync
   * - 4
     - ``LATE``, a late event or a chain end
   * - 5
     - ``INGRESS``, a frozen lane
   * - 6
     - ``BARRIER``, a broken barrier
   * - 7
     - ``DMA_ERROR``, an AXI4 error response to the result DMA
   * - 8
     - ``LINK``, a link receive error or a transmit drop
   * - 9
     - ``RECORD_DROP``, the collector or the record path dropped a record

Register map
------------

Addresses are byte addresses on the AXI4-Lite port. Every register is 32 bits.
Counters are 32-bit, saturate, and clear on any write, with the clear winning
over a same-cycle increment. "W1C" bits clear when written with 1. "Pulse"
bits act when written with 1 and read as zero.

.. list-table:: Windows
   :header-rows: 1

   * - Base
     - Size
     - Contents
   * - 0x000000
     - 4 KB
     - global registers
   * - 0x001000
     - 4 KB
     - timebase and sync
   * - 0x002000
     - 0x100 per feedline
     - ingress
   * - 0x003000
     - 0x20 per channel
     - NCO
   * - 0x004000
     - 0x80 per channel
     - integrator and discriminator
   * - 0x005000
     - 4 KB
     - result router
   * - 0x006000
     - 4 KB
     - feedback link
   * - 0x007000
     - 4 KB
     - result DMA and notification
   * - 0x008000
     - 4 KB
     - capture control
   * - 0x010000
     - 0x1000 per sequencer
     - sequencer and its queues
   * - 0x100000
     - 0x8000 per sequencer
     - instruction memory, 8 bytes per instruction
   * - 0x200000
     - 0x1000 per channel
     - weight memory, 4 bytes per weight
   * - 0x300000
     - 32 KB
     - capture buffer, 16 bytes per entry

Global
~~~~~~

Every global register resets to zero. ``IRQ_STATUS`` and ``IRQ_ENABLE`` use
bits 9:0, one per cause. ``SEQ_DONE_STATUS``, ``SEQ_HALT_STATUS`` and
``START_MASK`` use bits 31:0, one per sequencer, and the bits of absent
sequencers read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B524B31
   * - 0x004
     - ``VERSION``
     - RO
     - bits 31:24 format version (2), 23:16 ``N_SEQUENCERS``, 15:8
       ``N_CHANNELS`` (the remote channels of the drive-only chip), 7:0
       feedlines (0 in the drive-only chip); 0x02101002 in the full chip of
       16 qubits
   * - 0x008
     - ``BUILD``
     - RO
     - bit 0 set in the full build
   * - 0x00C
     - ``SCRATCH``
     - RW
     - no effect
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - interrupt causes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - interrupt enables, reset 0
   * - 0x020, 0x024
     - ``START_TIME_LO``, ``_HI``
     - RW
     - timestamp for a masked start, compared unsigned with the timestamp of
       every cycle
   * - 0x028
     - ``START_MASK``
     - WO
     - writing arms a start of every sequencer in the mask, in place of the
       armed set, for the first cycle whose timestamp is at or after
       ``START_TIME``; all start in that cycle (see the host interface guide,
       Start at a time); reads as zero
   * - 0x030
     - ``SEQ_DONE_STATUS``
     - W1C
     - bit per sequencer that reached ``DONE``
   * - 0x034
     - ``SEQ_HALT_STATUS``
     - W1C
     - bit per sequencer that halted on a fault
   * - 0x040
     - ``ERROR_COUNT``
     - counter
     - error records collected
   * - 0x044
     - ``ERROR_DROP_COUNT``
     - counter
     - error records dropped
   * - 0x050 to 0x05C
     - ``LAST_ERROR0`` to ``3``
     - RO
     - latest error record, word 0 is bits 31:0; reading word 0 holds the other
       three words for a consistent read, and words 1 to 3 always read the
       copy held by the last read of word 0 (zero before the first one)

Timebase
~~~~~~~~

Every timebase register resets to zero except ``SYNC_WIDTH``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000, 0x004
     - ``TIME_LO``, ``TIME_HI``
     - RO
     - timestamp; reading ``TIME_LO`` holds ``TIME_HI`` for a consistent read,
       and ``TIME_HI`` always reads the copy held by the last read of
       ``TIME_LO``
   * - 0x008, 0x00C
     - ``LOAD_VALUE_LO``, ``_HI``
     - RW
     - value for ``LOAD_NOW`` and sync alignment
   * - 0x010
     - ``CTRL``
     - RW
     - bit 0 ``LOAD_NOW`` (pulse: the timestamp shows ``LOAD_VALUE`` in
       *h* + 4), bit 1 ``SYNC_ARM`` (clears on alignment), bit 2 ``REALIGN``;
       every write also writes bits 1 and 2, so a ``LOAD_NOW`` write must
       repeat them to keep an arm or the realignment
   * - 0x014
     - ``SYNC_WIDTH``
     - RW
     - bits 7:0, 1 to 255 cycles, reset 4; zero acts as 1; write it only while
       ``sync_i`` is low, because a pulse in progress is measured against the
       old and the new width
   * - 0x018
     - ``SYNC_PERIOD``
     - RW
     - bits 31:0, expected cycles between syncs, 0 disables the check
   * - 0x01C
     - ``STATUS``
     - RO/W1C
     - bit 0 ``ALIGNED`` (set by the first alignment, cleared only by
       ``rst_ni``), bit 1 ``ALARM`` (W1C), bit 2 ``ARMED`` (a copy of
       ``SYNC_ARM``)
   * - 0x020
     - ``EPOCH``
     - RO
     - alignment epoch, bits 1:0, reset 0
   * - 0x024
     - ``GLITCH_COUNT``
     - counter
     - rejected short pulses
   * - 0x028
     - ``ALARM_COUNT``
     - counter
     - off-cycle syncs
   * - 0x02C
     - ``MISSING_COUNT``
     - counter
     - missing syncs
   * - 0x030
     - ``SYNC_COUNT``
     - counter
     - accepted syncs
   * - 0x034, 0x038
     - ``EXPECTED_LO``, ``_HI``
     - RO
     - next expected edge timestamp E

Ingress (per feedline)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``DC_CTRL``
     - RW
     - bit 0 ``RUN`` (reset 0), bits 12:8 ``SHIFT`` (reset 10)
   * - 0x004
     - ``DC_VALUE``
     - RW
     - DC estimate, bits 27:0 signed with 16 fraction bits, read
       sign-extended to 32 bits; a write of bits 27:0 replaces it
   * - 0x008
     - ``FROZEN_RUN``
     - RW
     - bits 15:0, run length that freezes a lane, 0 disables, reset 0
   * - 0x010
     - ``OVERRANGE_COUNT``
     - counter
     - samples with the overrange flag
   * - 0x014
     - ``FULLSCALE_COUNT``
     - counter
     - samples at -2048 or +2047
   * - 0x018
     - ``FROZEN_COUNT``
     - counter
     - times a lane froze
   * - 0x01C
     - ``INVALID_COUNT``
     - counter
     - invalid cycles
   * - 0x020
     - ``FROZEN_LANES``
     - RO
     - bits 5:0, lanes frozen at the last valid cycle

NCO (per channel)
~~~~~~~~~~~~~~~~~

Every NCO register resets to zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``FREQ``
     - RW
     - frequency word, one turn per 2^32 samples
   * - 0x004
     - ``PHASE``
     - RW
     - phase offset applied at every timestamp load
   * - 0x008
     - ``CTRL``
     - RW
     - bits 1:0 feedline select; with two feedlines bit 1 reads as zero and
       ignores writes, and with three a write of 3 leaves the select unchanged

Readout (per channel)
~~~~~~~~~~~~~~~~~~~~~

The first eight registers are the shadow discriminator set and read back the
shadow values, not the active ones.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``SHIFT``
     - RW
     - bits 5:0, 0 to 47; larger values give zero IQ
   * - 0x004 to 0x010
     - ``M00``, ``M01``, ``M10``, ``M11``
     - RW
     - bits 15:0, signed, 14 fraction bits
   * - 0x014, 0x018
     - ``THRESHOLD0``, ``THRESHOLD1``
     - RW
     - signed 32-bit, ``T0`` and ``T1`` of Discrimination
   * - 0x01C
     - ``MARGIN``
     - RW
     - bits 30:0
   * - 0x020
     - ``COMMIT``
     - pulse
     - bit 0 makes the shadow set active between two results
   * - 0x024
     - ``STATUS``
     - RO
     - bit 0 context A busy, bit 1 context B busy, bits 7:4 acquires held
   * - 0x028
     - ``REFUSED_COUNT``
     - counter
     - refused acquires, counted as they are taken, and retired acquires,
       counted as their results leave the integrator (one per error record
       of cause 0x60 or 0x61)
   * - 0x02C
     - ``RESULT_COUNT``
     - counter
     - results that left the discriminator, refused and retired results
       included

Router
~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000 + 4u
     - ``PARITY_OWNER(u)``
     - RW
     - bit 8 bound, bits 4:0 owner sequencer; reset unbound
   * - 0x020
     - ``REMOTE_RECORD_ENABLE``
     - RW
     - bits 31:0, one per remote channel whose results enter the record path,
       reset 0
   * - 0x100 + 16c + 4w
     - ``LAST_RESULT(c, w)``
     - RO
     - kept result of local channel *c* as a result record, word *w*; reading
       word 0 of a channel holds its words 1 to 3 until word 0 of another
       channel is read, and words 1 to 3 of any other channel read its kept
       result as it is; record type 0 when none is kept

Feedback link
~~~~~~~~~~~~~

Every register resets to zero. In the drive-only build the transmit registers
(0x000 to 0x010) read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``TX_CTRL``
     - RW
     - bit 0 enable, bit 1 software reset (level)
   * - 0x004
     - ``TX_EXPORT_MASK``
     - RW
     - bits 31:0, local channels whose results are sent
   * - 0x008
     - ``TX_PACKET_COUNT``
     - counter
     - packets whose trailer was sent
   * - 0x00C
     - ``TX_SEQUENCE``
     - RO
     - bits 15:0, sequence number of the next header
   * - 0x010
     - ``TX_DROP_COUNT``
     - counter
     - results dropped on a full channel queue
   * - 0x020
     - ``RX_CTRL``
     - RW
     - bit 0 enable, bit 1 software reset (level)
   * - 0x024
     - ``RX_PACKET_COUNT``
     - counter
     - good packets, gaps included
   * - 0x028
     - ``RX_CRC_ERROR_COUNT``
     - counter
     - packets dropped for CRC
   * - 0x02C
     - ``RX_FRAMING_ERROR_COUNT``
     - counter
     - framing errors
   * - 0x030
     - ``RX_GAP_COUNT``
     - counter
     - gaps, from a sequence number or a drop field
   * - 0x034
     - ``RX_SEQUENCE``
     - RO
     - bit 16 set when the receiver holds an expectation, bits 15:0 the next
       expected sequence number
   * - 0x038
     - ``RX_VERSION_ERROR_COUNT``
     - counter
     - packets dropped for another format version
   * - 0x03C
     - ``RX_CHANNEL_DROP_COUNT``
     - counter
     - result entries dropped for a channel at or above ``N_CHANNELS``

A write of ``TX_CTRL`` or ``RX_CTRL`` takes effect in *h* + 3 (see Host
interface). A result at the transmitter or a word at the receive port in that
cycle already sees the new enable and software reset bits.

Result DMA and notification
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``CTRL``
     - RW
     - bit 0 enable, bit 1 software reset (level); reset 0
   * - 0x004
     - ``STATUS``
     - RO
     - bit 0 error (an AXI4 error response, cleared by the software reset),
       bit 1 busy (records in the record path or the buffer, or a burst not
       complete), bit 2 notification armed
   * - 0x008, 0x00C
     - ``RING_BASE_LO``, ``_HI``
     - RW
     - ring base address, bits 11:0 read as zero; reset 0
   * - 0x010
     - ``RING_SIZE``
     - RW
     - ring size in records, a power of two from 16 to 2^20; reset 16
   * - 0x014
     - ``HEAD``
     - RO
     - index of the next record the DMA acknowledges
   * - 0x018
     - ``TAIL``
     - RW
     - index of the next record the host reads; reset 0
   * - 0x01C
     - ``DROP_COUNT``
     - counter
     - records dropped at the ring: ring full, after an error response, or
       arriving in software reset
   * - 0x020
     - ``COALESCE_COUNT``
     - RW
     - pending records that fire the notification; reset 0
   * - 0x024
     - ``COALESCE_TIMER``
     - RW
     - cycles the oldest pending record may wait; reset 0
   * - 0x028
     - ``NOTIFY_ARM``
     - pulse
     - bit 0 arms the notification
   * - 0x02C
     - ``PENDING``
     - RO
     - records acknowledged and not yet consumed, (``HEAD`` - ``TAIL``) modulo
       ``RING_SIZE``
   * - 0x030
     - ``RECORD_DROP_COUNT``
     - counter
     - records dropped in the record path before the buffer, also reported in
       overflow records

A write of ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` sets the ring up:
``HEAD``, ``TAIL`` and the issue position return to 0 and the next record is on
the first lap. Pending overflow counts are kept (see Full ring and overflow
record). Such a write is refused with SLVERR, and changes nothing, while
``CTRL`` enable or software reset is set or ``STATUS`` busy is set. A
``RING_SIZE`` that is not a power of two from 16 to 2^20 is refused the same
way. A ``TAIL`` is accepted only when it lies from the current ``TAIL`` up to
``HEAD`` in ring order and is below ``RING_SIZE``. Any other ``TAIL`` is
refused with SLVERR and the old value is kept, so the host can never hand the
DMA space that it has not been given. The check uses the ``HEAD`` of the cycle
in which the write is performed, which is never behind a ``HEAD`` that the host
has read.

Capture
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``CTRL``
     - RW
     - bit 0 start (pulse), bit 1 arm a start on the next window of the
       trigger channel (pulse), bit 2 source is a channel's complex mixer
       output (else a raw feedline), bit 3 software reset (level), bits 12:8
       source channel or feedline, bits 20:16 trigger channel; bits 0 and 1
       read as zero, and a write with both set starts and does not arm;
       reset 0
   * - 0x004
     - ``STATUS``
     - RO
     - bit 0 busy, bit 1 done, bit 2 armed or waiting for the start point
   * - 0x008, 0x00C
     - ``START_TIME_LO``, ``_HI``
     - RO
     - timestamp of the port cycle held in entry 0
   * - 0x010
     - ``COUNT``
     - RO
     - entries written by the current or last capture, 0 to 2,048

Sequencer (per sequencer)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``CTRL``
     - RW
     - bit 0 ``START`` (pulse), bit 1 ``STOP`` (pulse), bit 2
       ``SOFT_RESET`` (level, see Resets), bit 3 ``LATE_FIRE`` (level, reset
       0 = drop late events); bits 0 and 1 read as zero; every write also
       writes bits 2 and 3, so a ``START`` or ``STOP`` write must repeat
       ``LATE_FIRE``
   * - 0x004
     - ``STATUS``
     - RO
     - bits 2:0 state (0 idle, 1 running, 2 waiting, 3 at barrier, 4 done, 5
       halted, 6 in reset), bits 15:8 halt cause (the error cause 0x01 to 0x06
       of the halt, zero after a start and in reset)
   * - 0x008
     - ``PC``
     - RO
     - program counter, bits 11:0
   * - 0x00C
     - ``START_PC``
     - RW
     - first instruction, bits 11:0, reset 0
   * - 0x010, 0x014
     - ``CURSOR_LO``, ``_HI``
     - RO
     - cursor cycle
   * - 0x018
     - ``CURSOR_PHASE``
     - RO
     - cursor phase, bits 2:0
   * - 0x01C
     - ``PARITY_INJECT``
     - RW
     - bit 0: host instruction writes store parity bit 0 inverted; reset 0
   * - 0x020 + 4f
     - ``FRAME(f)``
     - RO
     - frame phase *f*, bits 15:0
   * - 0x040 + 4r
     - ``REG(r)``
     - RW
     - register *r*; a write takes effect only while ``STATUS`` reads idle,
       done or halted and is ignored in every other state; ``REG(0)`` reads
       zero
   * - 0x080
     - ``TQ_STATUS``
     - RO
     - trigger queue: bits 4:0 occupancy, bit 8 head valid, bits 18:16 head
       phase
   * - 0x084
     - ``TQ_NEXT_DEADLINE``
     - RO
     - trigger queue head deadline cycle, low 32 bits; zero, like the head
       phase, while the queue is empty
   * - 0x088
     - ``TQ_LATE_COUNT``
     - counter
     - trigger queue late events and chain ends
   * - 0x08C
     - ``TQ_CANCEL_MISS``
     - counter
     - trigger queue cancels that found nothing
   * - 0x090 to 0x09C
     - ``AQ_*``
     - as above
     - the same four for the acquire queue, whose head deadline is the window
       deadline *D* (the event leaves ``ACQ_LEAD`` cycles earlier); all four
       read zero in the drive-only build
   * - 0x0A0
     - ``QUEUE_CANCEL``
     - pulse
     - bits 7:0 identifier, bit 8 trigger queue, bit 9 acquire queue; the write
       is answered once the cancel has reached every selected queue, and a
       write with bits 8 and 9 clear does nothing
   * - 0x0A4
     - ``QUEUE_FLUSH``
     - pulse
     - bit 0 trigger queue, bit 1 acquire queue; the push buffer of a queue
       is emptied with it

Cycles of a write are counted from *h* (see Host interface), and the sequencer
window performs a write in *h* + 3. A sequencer takes a start pulse, from
``START`` or from ``START_MASK``, only in a cycle in which it is in ``IDLE`` or
``DONE`` and its software reset is not in force, and that cycle is its start
cycle. ``STATUS`` reads running from the cycle after it. A start pulse in any
other cycle is lost. ``START`` is a start pulse in *h* + 3. A ``START`` in a
write that sets ``SOFT_RESET`` or in the write that releases it is lost, so you
write it in a write of its own after the release.

``STOP`` acts in *h* + 3. A running sequencer completes no instruction from
that cycle on, ``STATUS`` reads done from *h* + 4, and its
``SEQ_DONE_STATUS`` bit and the ``SEQ_DONE`` cause are set from *h* + 5.
Events already in its push buffers still reach its queues, and the queues keep
firing what they hold. ``STOP`` has no effect in any other state.

``LATE_FIRE`` is in force from *h* + 4, so it decides for every late event that
leaves its queue from *h* + 4 on.

Memory windows
~~~~~~~~~~~~~~

Instruction *n* of sequencer *s* is at 0x100000 + 0x8000 *s* + 8 *n* (low half)
and + 4 (high half). Weight *n* of channel *c* is at 0x200000 + 0x1000 *c* +
4 *n*. Entry *n* of the capture buffer is at 0x300000 + 16 *n*, words 0 to 2
holding its 78 bits and word 3 reading zero.

Resets
------

``rst_ni`` resets every control register of the block. The datapath needs no
reset and produces no valid output until the control state lets it. Memory
contents are not cleared.

After ``rst_ni`` every register reads zero except where its table gives
another reset value (``ID``, ``VERSION``, ``BUILD``, ``SYNC_WIDTH``, the
``SHIFT`` field of ``DC_CTRL``, ``RING_SIZE``, and ``M00`` and ``M11`` of the
discriminator sets). Every sequencer is idle with its program counter,
registers, cursor and frames at zero, every queue is empty, and no result is
kept.

Each software reset is a level in a control register and clears exactly its
unit while it is held:

.. list-table::
   :header-rows: 1

   * - Software reset
     - Clears
     - Ports and registers while held
   * - Sequencer ``SOFT_RESET``
     - the sequencer (state, program counter, registers, cursor, frames), its
       trigger and acquire queues and push buffers, its request slots, the
       parity units it owns, its barrier membership (which breaks a barrier it
       is in); not ``START_PC``, ``LATE_FIRE``, ``PARITY_INJECT``, the queue
       counters or the instruction memory
     - its trigger port is idle; its instruction memory answers SLVERR; its
       register window stays accessible, and writes of ``REG(r)`` are ignored;
       acquires already in the integrator complete and yield results
   * - Link receiver ``RX_CTRL`` bit 1
     - packet state, sequence expectation, results not yet released
     - received words are ignored; registers stay accessible
   * - Link transmitter ``TX_CTRL`` bit 1
     - packet on the port, waiting results (not the sequence number)
     - ``link_tx_valid_o`` low; registers stay accessible
   * - DMA ``CTRL`` bit 1
     - after the bursts already started are complete: the record path staging,
       the record buffer, ``HEAD``, ``TAIL``, the issue position and ring
       phase (as after a ring set-up), the pending overflow counts, ``STATUS``
       error and the notification arm
     - no new burst starts, but every started burst is completed with all its
       data beats and its response; records that arrive are dropped and counted
       in ``DROP_COUNT`` when ``CTRL`` enable is set; the register window stays
       accessible; ``DROP_COUNT``, ``RECORD_DROP_COUNT`` and the set-up
       registers keep their values
   * - Capture ``CTRL`` bit 3
     - the running or armed capture, done and ``COUNT``; not the buffer
     - the data window answers SLVERR; ``CTRL`` stays writable

Sequencer software reset
~~~~~~~~~~~~~~~~~~~~~~~~

The cycles here count from *h* of the ``CTRL`` write that sets or clears
``SOFT_RESET`` (see Host interface). The reset is in force from *h* + 4 of the
write that sets the bit up to *h* + 3 of the write that clears it.

When the bit is set, the sequencer runs as before up to *h* + 3, and an
instruction that completes in *h* + 3 still reports ``DONE`` or its halt. From
*h* + 4 no instruction completes. ``STATUS`` reads in reset from *h* + 5, and
the program counter, registers, cursor and frames read zero from then on.

Its queues are flushed in every cycle in which the reset is in force, so they
discard every event from port cycle *h* + 5 on and read empty from *h* + 5. A
trigger on the port in *h* + 4 or earlier still goes out, because its queue
decided it in the cycle before. An acquire on the acquire queue's port in
*h* + 4 or earlier that the integrator takes in that cycle opens its window and
yields its result, and one that the integrator has not taken by *h* + 4 is
discarded without a record. The queues raise no late or chain-end record after
*h* + 4. The request slots read empty from *h* + 5. The parity units that the
sequencer owns are cancelled in *h* + 4, so none of them completes from that
cycle on. The barrier sees the sequencer inactive from *h* + 5.

When the bit is cleared, the sequencer leaves its reset in *h* + 4 and is in
``IDLE`` from *h* + 5, which ``STATUS`` shows. It takes a start pulse from
*h* + 5 on. A start pulse in *h* + 3 or *h* + 4 is lost, and a ``START_MASK``
pulse also clears its mask bit, so that sequencer misses a start that the rest
of its mask takes. The B response of the releasing write is valid from *h* + 5
at the earliest, so a ``START_MASK`` written after that response is always in
time, and so is a ``START_TIME`` later than a timestamp that you read after it.
Its queues take pushes and its instruction memory takes accesses again from
*h* + 4.

Contention
----------

Where two requests meet on one address or resource the outcome is:

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - host write to instruction memory and a fetch
     - the host access takes the fetch cycle, the sequencer stalls one cycle
       and then fetches the new word
   * - host weight write and a window reading the same word
     - the window uses the whole old word or the whole new word, order free
   * - ``CANCEL`` and the firing of an entry with that identifier
     - the entry fires (it was due), its re-arm is suppressed, the cancel counts
       as found
   * - sequencer ``CANCEL`` and host ``QUEUE_CANCEL`` on one queue
     - the sequencer's cancel first, the host's one cycle later
   * - a result and its timeout in the same cycle
     - the result wins
   * - ``ARM`` and a qualifying result in the same cycle
     - the slot fills
   * - two windows of one channel finishing in the same cycle
     - the older result leaves first, the other one cycle later
   * - sequencer push and periodic re-arm on one queue
     - the re-arm first, the push one cycle later, also when the re-arm ends
       the chain and places nothing
   * - host write of a counter and an increment
     - the write clears, the increment is lost
   * - host clear of a status bit and a new cause
     - the bit stays set
   * - host write of ``DC_VALUE`` and an estimate update
     - the written value
   * - AXI4-Lite read and write pending together, same address or not
     - the write first
   * - ``COMMIT`` and a result inside the discriminator
     - the new set applies from the next result that enters

Errors
------

.. list-table::
   :header-rows: 1

   * - Bad input
     - What the block does
   * - saturated or overrange samples
     - taint flag on the result, counters
   * - frozen lane
     - taint flag, counter, error record, ``INGRESS`` cause
   * - invalid converter cycle
     - zero samples, invalid flag on the result, counter
   * - glitched or off-cycle sync
     - glitch counter, or alarm with counter, error record and cause; sync flag
       on windows across a load
   * - corrupted or lost link packet
     - packet dropped, counters, error record; waits end by timeout with the
       link_gap flag
   * - broken instruction stream
     - that sequencer halts with an error record
   * - acquire that cannot integrate
     - erasure result with the refused flag, error record
   * - late event
     - dropped or fired flagged, counted, error record
   * - host ring full, or record path full
     - records dropped and counted, overflow record when space frees
   * - AXI4 error response to the result DMA
     - DMA stopped with error status and ``DMA_ERROR`` cause until its software
       reset, later records dropped and counted

Feedback link format
--------------------

A packet is a header word, result words and a trailer word, each 64 bits, sent
on consecutive cycles with ``sop`` on the header.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - header
     - 63:48
     - sequence number, +1 per packet
   * - header
     - 47:40
     - result count, 1 to 16
   * - header
     - 39:32
     - results dropped by the transmitter since the previous header, 0 to
       255
   * - header
     - 31:24
     - format version, 2
   * - header
     - 23:0
     - zero
   * - result
     - 63:32, 31:0
     - two result entries, the first in 63:32; the second is zero when the
       count is odd
   * - trailer
     - 63:16
     - zero
   * - trailer
     - 15:0
     - CRC-16, polynomial 0x1021, initial value 0xFFFF, over the header and
       result words, most significant bit first, no reflection, no final XOR

A result entry is 32 bits: channel in 31:27, serial in 26:23, state in 22:21,
erasure, taint, invalid, sync, late and clip flags in 20:15 (erasure in bit
15), and the low 15 bits of the opening cycle in 14:0. The refused flag is not
sent, and a refused result arrives with its erasure flag.

Transmitter
~~~~~~~~~~~

While ``TX_CTRL`` enable is set and its software reset is clear, the
transmitter takes every local result of a channel set in ``TX_EXPORT_MASK``. A
result that leaves its discriminator in cycle *r* reaches the transmitter in
cycle *r* + 1. Each channel has a queue of two results.

The port is free in a cycle in which it is idle or carries a trailer. In every
free cycle in which a result waits or arrives, a packet starts. It takes the
oldest waiting result of every channel, or the arriving result of a channel
with none waiting, so it holds at most one result per channel. A packet holds
at most 16 results, so at 24 qubits, when more than 16 channels have a result,
it takes the 16 lowest of them and the others wait for the next packet. Its
header is at the port in the next cycle. A result that leaves its
discriminator in cycle *r* is therefore in a header at *r* + 2 when the port is
free in *r* + 1 and no older result of its channel waits, and otherwise in a
later header. Entries go in ascending channel order. A packet of *k* results
has its trailer at the port ceil(*k*/2) + 1 cycles after its header, and the
header of the next packet can follow the trailer directly. A lone result is
sent at once and never waits for others.

The sequence number is 0 after reset and increases by one with every header
sent. ``TX_SEQUENCE`` shows the number of the next header.

A channel queue never overflows while its channel yields at most two results in
any ``WINDOW_MIN`` - 1 consecutive cycles. A packet lasts at most ten cycles.
With up to 16 channels it takes one result of every waiting channel, so the
older of two waiting results leaves within ten cycles. At 24 qubits a waiting
result can be passed over by the packet on the port and by two more, because
the other channels have at most 46 results in 71 cycles, so it leaves within
30 cycles. Integrated windows meet that bound, since each of the two contexts
of a channel opens a window of at least ``WINDOW_MIN`` cycles only after its
previous window ended. Refused and retired acquires yield results without a
window and can exceed it. The integrator paces them (see Weighted
integration), so that a refused or retired result arrives at least ten cycles
after the previous result of its channel, by which time a lone waiting result
of the channel has left in a packet. Refused and retired results alone,
however many, therefore never overflow a queue of a chip of up to 16 qubits.
At 24 qubits a lone result can wait up to 30 cycles, so refused and retired
results paced at ten cycles can overflow a queue while more than 16 channels
send. The ones that the integrator
sends ahead of a window result without pacing arrive one per cycle and can
still overflow it together with window results. A result that arrives while
its channel holds two waiting results, in a cycle in which no packet takes a
result of its channel, is dropped. Drops increment ``TX_DROP_COUNT`` by the number of results and, in
the cycle after the arrival, raise an error record with source unit 7 and
cause 0x53 and the
``LINK`` interrupt cause.

Every header carries in bits 39:32 the number of results dropped since the
previous header, saturating at 255. A header carries every drop of a result
that reached the transmitter before the header's port cycle and that no earlier
header carried. A result that reaches the transmitter and is dropped in that
port cycle itself, while the header is on the port, is carried by the next
header. With up to 16 channels no result is dropped in a cycle in
which a packet starts, so a header never misses a drop of the cycle in which it
was formed. At 24 qubits a channel that the packet passes over can drop in
that cycle, and the header formed in that cycle carries the drop. Drops that no header has
carried yet are kept while the enable is clear and through the software
reset, and only ``rst_ni`` clears them. Results discarded by a clear enable or
a software reset are not drops. The receiver treats a non-zero drop field as a
gap (see Receiver), so a wait on a dropped result ends with the link_gap flag
when the next packet arrives before its timeout.

Clearing the enable stops new packets and discards the waiting results and
every result that arrives while it is clear. A packet that has started is
sent to its trailer.

While the software reset is set, ``link_tx_valid_o`` is low from the cycle
after the bit is set, and a packet on the port stops without its trailer. The
receiver then counts a framing error, and because the cut packet used its
sequence number, the next good packet is a gap. Waiting results are discarded,
and the sequence number and the counters keep their values. A result that
arrives in the first cycle in which the bit reads clear starts a packet, whose
header is at the port in the next cycle.

Receiver
~~~~~~~~

The receiver takes the words at its port while ``RX_CTRL`` enable is set and its
software reset is clear. The words of a packet are on consecutive cycles. The
receiver checks the CRC before any result of a packet is used, then puts every
result of the packet on the remote-channel bus slots in one cycle. The results
of a good packet whose trailer is at the receive port in cycle *t* enter the
router in cycle *t* + 3 and reach every wait unit in cycle *t* + 5.

A remote result carries the epoch in force in cycle *t* + 3, has seen no load,
and has the remote flag set in addition to the six flags of its entry. Its
opening cycle is rebuilt as the latest cycle at or before TS(*t*) whose low 15
bits are those of the entry, which is exact for results less than 32,768 cycles
old when both chips have aligned their timestamps to the same sync pulse.
Header bits 23:0, trailer bits 63:16 and the second entry of the last word of
a packet with an odd count are ignored.

A good packet whose header version is not 2 is dropped whole after its CRC
check, as a packet with a CRC error is. None of its results is used, it sets no
expectation and is not counted in ``RX_PACKET_COUNT``,
``RX_VERSION_ERROR_COUNT`` increments, an error record with
source unit 6, instance 0 and cause 0x54 is written and the ``LINK`` interrupt
cause is raised. The next good packet is
then a gap, so a wait that the dropped packet would have filled ends by timeout
with the link_gap flag. A chip of the released format sends zero in the version
field.

In a good packet of version 2, an entry whose channel is at or above the
receiver's ``N_CHANNELS`` is dropped and the other entries are used as usual.
``RX_CHANNEL_DROP_COUNT`` increments by the number of dropped entries, and one
error record per packet, with source unit 6, instance 1 and cause 0x55, gives
their number and the lowest dropped channel, and raises the ``LINK`` interrupt
cause. It comes from a source of its own,
so a gap of the same packet is reported as well. The record carries the same
timestamp as the packet's other records would.

The receiver expects the sequence number of the previous good packet plus one.
After a reset, during a software reset and while ``RX_CTRL`` enable is clear it
has no expectation, and the first good packet sets it. A good packet is a gap
when it has any other sequence number than the expected one, or when its
header drop field is not zero, with or without an expectation. A gap is
counted once in ``RX_GAP_COUNT`` and reported by one error record with cause
0x52 and the ``LINK`` interrupt cause, also when the packet has both an
unexpected number and a non-zero drop field, and its results are used. The
record carries the drop field in detail bits 39:32, the expected number in
31:16 and the received number in 15:0. Without an expectation the expected
field repeats the received number, so a gap from the drop field alone shows
equal numbers. The results and the gap reach the router together in *t* + 3,
and every request slot that is armed and not filled in that cycle gets the
link_gap flag. There is no retry.

A packet is dropped for one of these errors, each counted and reported by an
error record with source unit 6, instance 0:

.. list-table::
   :header-rows: 1

   * - Case
     - Cause
     - Detail in 15:0
   * - trailer bits 15:0 differ from the CRC
     - 0x50
     - received sequence number
   * - a cycle without ``valid`` before the trailer
     - 0x51
     - words of the packet received, header included
   * - ``sop`` before the trailer, which also starts a new packet
     - 0x51
     - words of the packet received, header included
   * - header count of 0 or over 16
     - 0x51
     - 1
   * - two entries of one channel, with a good CRC and version 2
     - 0x51
     - words of the packet, trailer included

A word without ``sop`` outside a packet is ignored and counted as a framing
error with detail 0. After any framing error the receiver ignores words without
``sop`` up to the next cycle without ``valid``, with no further error, so a run
of stray words or the rest of a broken packet counts once. When a ``sop`` that
ends a packet carries a bad count, one framing error is counted, for the packet
it ended. A record carries TS(*x* + 2), where *x* is the port cycle of the word
that revealed the error (the empty cycle for a missing ``valid``), and the
``LINK`` interrupt cause is raised with it.

Clearing the enable and setting the software reset have the same effect.
Received words are ignored, the packet in progress and the expectation are
dropped, and a packet is released only when the receiver is enabled and out of
reset in every cycle from its header to *t* + 2. It is counted in
``RX_PACKET_COUNT``, or in its error counter with its error record, when the
receiver is enabled and out of reset in every cycle from its header to *t* + 1,
even when its results are then discarded. A header at the port in the first
cycle in which the receiver is enabled and out of reset again is taken.

Record path and result DMA
--------------------------

The record path turns local results, remote results and error records into
128-bit records (see Result record and Error record) and passes them through a
buffer of 128 records to the result DMA. The DMA writes them to a ring of
``RING_SIZE`` records at ``RING_BASE`` in host memory, record *n* after the ring
set-up at index *n* modulo ``RING_SIZE``, 16 bytes per index. The host owns
``TAIL``. It reads the records from ``TAIL`` up to ``HEAD`` and then writes the
index after the last record it has read into ``TAIL``.

.. list-table:: Record path sizes
   :header-rows: 1

   * - Quantity
     - Value
   * - record buffer
     - 128 records
   * - error watermark
     - 96 records
   * - local result staging
     - 10 records per channel
   * - remote result staging
     - 1 record per channel
   * - error record staging
     - 4 records
   * - longest burst
     - 16 beats
   * - bursts outstanding
     - 4
   * - burst wait
     - 8 cycles

Record path
~~~~~~~~~~~

Each source has its own staging, and a record that finds its staging full is
dropped and counted in ``RECORD_DROP_COUNT``, which also raises the
``RECORD_DROP`` cause.

.. list-table::
   :header-rows: 1

   * - Source
     - Peak input rate
   * - local result of channel *c*
     - ``N_CHANNELS`` results in one cycle, at most one per cycle on each
       channel; two per ``WINDOW_MIN`` cycles from windows, and refused or
       retired results paced by the integrator
   * - remote result of channel *c* with bit *c* of ``REMOTE_RECORD_ENABLE``
       set
     - up to 16 results in one cycle from the link, at most one per three cycles
       on each channel, because a packet carries at most one result of a
       channel and takes at least three words
   * - error record
     - one per cycle from the error collector

In each cycle one record enters the buffer unless it is full. A staged local
result goes first, taken from the channels in round-robin order. Without one, a
staged remote result goes, also in round-robin order of the channels. Without
either, the oldest staged error record goes. An error record whose turn comes
while the buffer holds 96 records or more is dropped and counted in
``RECORD_DROP_COUNT`` instead. The records of one source keep their order. A
record leaves the buffer when its beat is read for a burst or when it is
dropped at the ring.

Local results have strict priority, so they are limited only by the rate at
which the DMA empties the buffer. The DMA takes one record per cycle from the
buffer when the AXI4 slave accepts one beat per cycle, and also when the ring
is full, because records are then dropped at one per cycle. While the buffer
takes one record per cycle, a staged local record is picked within
``N_CHANNELS`` cycles,
because the round-robin order serves every other channel at most once before
it.

Each channel stages ten local results. For each local result the record path
returns a credit to the integrator of its channel, as Weighted integration
describes. The integrator sends a refused or retired result under pacing only
while the channel owes at most one record, so paced results alone never leave
the channel owing more than two. The other local results leave without pacing.
These are window results and the refused or retired results that the second
pacing rule sends ahead of a window result.

A window result always finds room when its channel owes at most two records in
the cycle in which the integrator takes the window's acquire. Every result of
the channel that leaves from that cycle until the window result leaves was
held in the order store ahead of the acquire, because results leave in acquire
order. The store holds ``ACQ_ORDER_DEPTH`` (8) acquires, so at most seven
results leave ahead of the window result, however closely two windows end and
whether or not pacing holds them. At most nine records of the channel are then
staged or on their way when the window result arrives, and it takes the tenth
place. This needs no pick of the channel in the meantime, so it holds on every
channel at once.

A channel owes more than two records only after results that left without
pacing, until the record path has picked them. The record path picks records at one record per cycle
over all channels while the buffer has space, so a channel owes at most two
again soon after its burst unless the records of all channels arrive faster
than the buffer is emptied. A local result can therefore be lost in two cases,
and no finite staging absorbs either of them:

* the AXI4 slave accepts fewer beats on average than the local results arrive,
  which at the peak rate of every channel is two thirds of a beat per cycle,
* refused or retired results sent ahead of windows arrive on average faster
  than the record rate that the slave leaves spare beside the window results.

Every loss is counted in ``RECORD_DROP_COUNT`` and reported in the next
overflow record.

While ``CTRL`` enable is clear, no record enters the record path and none is
counted. Records that entered before are still written. To set up a new ring,
you clear enable, wait until ``STATUS`` busy reads 0 and then write the set-up
registers.

Bursts
~~~~~~

A burst holds 1 to 16 records and ends at the latest before the next ring
index that is a multiple of 16. Because the ring base is 4 KB aligned and the
ring size is a multiple of 16 records, a burst crosses no 4 KB boundary and no
ring end. A burst also ends where the ring space ends. The DMA keeps at most
``RING_SIZE`` - 1 records that the host has not consumed, counting the records
of bursts not yet acknowledged.

A burst starts in the first cycle in which it can reach its end with the
records in the buffer. Otherwise it starts with the records present once they
have waited 8 cycles, counted from the later of the cycle the first of them
entered the buffer and the start of the previous burst. A burst cannot start
while four bursts are outstanding, while the address of the previous burst has
not been accepted, while the ring has no space, after an error response or in
software reset, and these cycles add to the wait. A burst led by an overflow
record and the burst of buffered records that follows an overflow record
written alone start without the wait, as Full ring and overflow record
describes. A burst cannot start in the cycle after another burst starts,
because the address of that burst is presented then.

The address of a burst is presented from the cycle after it starts, and its
data beats follow in order on W, either before or after the address is
accepted. ``awvalid`` and ``wvalid`` never wait for ``awready`` or
``wready``, and each is held with a stable payload until it is accepted.
``bready`` is low while ``rst_ni`` is low and for at most three cycles after
it rises, during the reset synchronizer's release. It is high at all other
times, also during the software reset. A response that arrives with no burst
outstanding breaks the AXI4 protocol. The DMA ignores it, and in simulation an
assertion of the DMA engine stops the run on it. A burst is outstanding from
its start until its response.

Responses arrive in order. An OKAY response advances ``HEAD`` by the length of
its burst. Bit 127 of every record is the ring phase, which is 1 on the first
lap after the ring is set up, 0 on the second lap and so on. After a reset or a
software reset the ring is on its first lap again. A host that polls memory
finds the record at ``TAIL`` new when its phase bit is that of the host's own
lap.

Full ring and overflow record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the ring has no space, the record at the head of the buffer is dropped,
one per cycle, counted in ``DROP_COUNT`` and added to the ring count. Every
record that the record path drops, each one counted in ``RECORD_DROP_COUNT``,
is added to the path count. An overflow record brings both losses to the
ring.

While either count is non-zero, the next burst starts as soon as a burst can
start and the ring has space, without waiting for records. Its first beat is
the overflow record. The records that entered the buffer before that cycle
follow it, as many as the burst can hold with the overflow record in its first
place and the same ends as any other burst. Both counts restart at 0 when that
burst starts.

A burst with room for one record only, because one ring index is free or the
next index is a multiple of 16, carries the overflow record alone, also when
records wait in the buffer. The burst after any burst that carried an overflow
record alone gives the buffered records their turn. If records that entered the
buffer before its start cycle are waiting (in the buffer, in no started burst
and not dropped), it carries no overflow record, even with a count pending. It
starts as soon as a burst can start and the ring has space, without waiting for
records, and holds the waiting records from the oldest on, as many as it can
with the same ends as any other burst. The counts go on growing and are written
in the overflow record of the burst after it. If no record is waiting at its
start, the next burst follows the rules above. A record dropped on a full ring,
a ring set-up or a software reset between the two bursts cancels the turn. The
overflow record is then again the first record written once the ring frees
space, and the drops counted before a set-up still lead the first burst into
the new ring. While every burst has room for one record only, the ring never
fills and the record path keeps dropping, overflow records and bursts of
buffered records therefore alternate on the ring.

The oldest waiting record is in the first or the second burst that starts
after it becomes the oldest, unless it is dropped on a full ring before. When
the slave accepts every address in the cycle it is presented, fewer than four
bursts are outstanding and the ring has space in every cycle, that burst
starts at most 10 cycles after the record becomes the oldest waiting record
(8 cycles of wait before the first burst, and a second burst two cycles after
an overflow record written alone).

A record path drop that ``RECORD_DROP_COUNT`` counts at the end of cycle *x* is
in the overflow record of the first burst with an overflow record that starts
after cycle *x*. A drop counted in the cycle in which a burst with an overflow
record starts therefore goes into the next overflow record, and so does a drop
counted while a burst of buffered records takes its turn. A burst starts in
the cycle before its address is first presented on AW. Drops on the ring and in
the record path after an error response are in neither count, and a software
reset clears both. A ring set-up keeps both counts, so the drops counted before
it are reported in the overflow record that leads the first burst into the new
ring.

An overflow record with no record behind it in the buffer waits for ``CTRL``
enable. A ring set-up is made with enable clear, and its first write gives
the ring space, so without this rule the overflow burst could start between
the set-up writes and make the later ones meet ``STATUS`` busy.

.. list-table:: Overflow record
   :header-rows: 1

   * - Bits
     - Field
   * - 127
     - ring phase
   * - 126:124
     - record type 5
   * - 123:64
     - zero
   * - 63:32
     - records dropped in the record path since the previous overflow record,
       saturating at 2^32 - 1
   * - 31:0
     - records dropped on a full ring since the previous overflow record,
       saturating at 2^32 - 1

Error response
~~~~~~~~~~~~~~

A SLVERR or DECERR response sets ``STATUS`` error and raises ``DMA_ERROR``.
``HEAD`` keeps its value and does not move again, not even on OKAY responses of
later bursts. No burst starts after the response, and the bursts already
started are completed with all their beats. The records in the buffer and the
records that arrive later are dropped and counted in ``DROP_COUNT`` but not in
the overflow count. The DMA stays stopped until its software reset.

Software reset
~~~~~~~~~~~~~~

You set ``CTRL`` bit 1, wait until ``STATUS`` busy reads 0 and clear the bit.
The DMA first completes every burst it has started and takes their responses,
and starts none. It then clears its state as listed in Resets and holds it
clear until the bit is cleared. Records that arrive in the meantime are dropped
and counted in ``DROP_COUNT`` when ``CTRL`` enable is set. In the first cycle
after the bit is cleared the DMA takes records and register accesses as usual,
and writes the next record at index 0 on the first lap of the ring it had.

Notification
~~~~~~~~~~~~

The notification follows ``PENDING``, the number of records written and
acknowledged that the host has not consumed (``HEAD`` - ``TAIL``). A write of
``NOTIFY_ARM`` while ``PENDING`` is non-zero fires ``NOTIFY`` at once, so a
record that arrives between the host's last poll and its arm is never
stranded. Otherwise the armed notification waits for ``PENDING`` to become
non-zero, then fires in the first cycle in which ``PENDING`` reaches
``COALESCE_COUNT`` or ``COALESCE_TIMER`` cycles have passed since it became
non-zero, whichever comes first. Firing disarms it. A ``COALESCE_COUNT`` of 0
or 1 fires on the first record, and a ``COALESCE_TIMER`` of 0 fires as soon as
``PENDING`` is non-zero.

``HEAD`` moves in the cycle after the OKAY response is taken, and ``NOTIFY`` is
set in ``IRQ_STATUS`` two cycles after the cycle in which the notification
fires. An arm that meets a change of ``PENDING`` in the same cycle sees the old
value. Because ``PENDING`` only grows while the notification is armed, unless
you write ``TAIL``, the arm never misses a record either way. A ``TAIL`` write
that brings ``PENDING`` to zero restarts the timer.

Capture buffer
--------------

The full chip has a capture buffer of 2,048 entries of 78 bits for calibration.
A capture writes one entry per cycle, from entry 0 to entry 2,047, each holding
the source of one port cycle in time order, and then stops with ``STATUS``
done. A write of ``CTRL`` can select the source and start the capture at once,
and entry 0 then holds the new source.

.. list-table::
   :header-rows: 1

   * - Source
     - Entry bits
   * - raw feedline *f* (``CTRL`` bit 2 clear, bit 8 selects *f*, or bits 9:8
       with three feedlines, where 3 gives entries of zero)
     - sample of lane *k* in 12 *k* + 11 to 12 *k*, two's complement, overrange
       flag of lane *k* in bit 72 + *k*; all zero for a cycle with
       ``adc_valid_i`` low
   * - mixer output of channel *c* (``CTRL`` bit 2 set, bits 12:8 select *c*)
     - I in 21:0, Q in 43:22, both two's complement and rounded to the
       integrator's scale, (i + 64) >>> 7 and (q + 64) >>> 7, taint in bit 44,
       valid in bit 45, zero above

A raw entry holds the samples as they were at the converter port, before DC
removal. A mixer entry holds the complex sample of one port cycle that the
integrator of channel *c* sees, rounded as above. ``START_TIME`` gives the timestamp of the
port cycle in entry 0, so entry *n* holds port cycle ``START_TIME`` + *n* unless
a load changed the timestamp during the capture.

A write of ``CTRL`` with bit 0 set starts a capture at once, and
``START_TIME`` tells which port cycle entry 0 holds. A write with bit 1 set arms
a start instead: the first acquire that the integrator of the trigger channel
takes afterwards, refused or not, sets the start point to its deadline cycle
*D*, and the capture starts with port cycle *D*, or with the first port cycle
whose timestamp has passed *D* when that cycle is already gone. A start while a
capture runs restarts it from entry 0, and a start also cancels an arm and a
start point that is waited for. Arming stops a running capture and clears
done.

While a capture runs, is armed or waits for its start point, the data window
answers reads with SLVERR. Writes to the data window are ignored and answered
OKAY. Bit 3 of ``CTRL`` is the software reset of the unit: while it is set the
capture stops, armed and done clear, ``COUNT`` reads zero, the data window
answers SLVERR and a start or an arm in the same write is ignored. The buffer
contents survive it and ``rst_ni``. ``CTRL`` stays writable throughout.
