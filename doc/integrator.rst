Weighted integrator and discriminator
=====================================

Each readout channel has one ``krk_integrator`` and one ``krk_discriminator``.
The integrator multiplies every complex sample of a window by its weight and
sums the products into 48-bit accumulators. The discriminator scales the sums to
the reported IQ, rotates them and classifies the point. ``krk_readout_regs``
holds the register window of all channels and routes weight accesses to the
channel that owns the address. The arithmetic and the register map are those of
the interface specification. This page describes how the units meet it and the
timing rules that a model of them needs.

Integrator
----------

The integrator has two window contexts, A and B. A context owns a run slot for
the window being integrated (or waiting to open), a booking slot for the next
window, and the accumulators, which hold a finished window's sums until its
result has left. A context is busy from the acquire that books it until the
result of its last window has left.

The weight memory is one 256 x 128 single-port RAM with four weights per word.
Its cycles rotate through four slots, with slot 0 in the first cycle after
reset:

.. list-table::
   :header-rows: 1

   * - Slot
     - Use
   * - 0
     - next word of the window in context A
   * - 1
     - next word of the window in context B
   * - 2
     - first word of the next window of context A, otherwise the host
   * - 3
     - first word of the next window of context B, otherwise the host

The first word of a window is read into its own buffer while the previous
window of the context still runs, so windows of any length from 48 to 1,024
follow each other in one context with no gap. A host write reads the word,
merges the new weight and writes the whole word back in a later host slot. A
window reads each word once, so it uses either the old or the new word.

Multiply and accumulate
~~~~~~~~~~~~~~~~~~~~~~~

The mixer output is 29 bits (``MIX_W``) with seven fraction bits
(``MIX_FRACTION``) below the scale that the accumulators keep. The integrator
registers the sample once for both contexts. In the multiply stage each context
forms the four 45-bit products of *i* and *q* with *wi* and *wq*, shifts each
one right arithmetically by seven bits and registers it as 38 bits
(``PRODUCT_W``), which holds every shifted product. The accumulate stage
sign-extends the products to 48 bits (``ACC_W``) and adds *ii* - *qq* to
``acc_i`` and *iq* + *qi* + 1 to ``acc_q``, starting from zero on the first
sample of the window.

The shift rounds each product toward minus infinity, which loses half an LSB on
average. The losses of the two products cancel in the difference and add up to
one LSB in the sum, so the Q sum adds 1 for every sample to give it back. The
fraction is dropped from each product rather than from the sum, as the
specification's formula requires, and both sums match it bit for bit.

The accumulators neither saturate nor flag an overflow. The mixer output stays
within 201,320,448 in magnitude (six lanes of 13-bit samples times the peak
cosine of 8,388,352, over 2^10), and a window of 1,024 such samples with
full-scale weights stays below 2^46.6. A 29-bit sample beyond that range, which
only a testbench can apply, can wrap the accumulators in a long window.

Order store
~~~~~~~~~~~

Every acquire that is taken, accepted or refused, enters an order store of
``ACQ_ORDER_DEPTH`` entries. ``acq_ready_o`` is low while the store is full and
in the first cycle after reset. Results leave from the head of the store, at
most one per cycle. A window is complete ``INTEGRATOR_LATENCY`` cycles after its
last sample entered and leaves as soon as it is at the head. A refused entry is
complete in the cycle after it was taken, and a retired entry from the cycle
after its retirement. A retired entry does not leave in a cycle in which an
acquire is taken, so that its error record and a refusal never meet on
``error_o``. The store is a register array rather than a FIFO, because every
entry counts loads and a retirement marks entries in place.

Refused and retired entries are paced, so that they neither crowd the window
results of the channel out of the record path staging nor reach the link
transmitter in a burst. Two registers keep the pacing state:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - ``owed_q``
     - results that have left and whose credit (``credit_i``) has not come
       back, 4 bits
   * - ``gap_q``
     - cycles since the last result left, saturating at ``PACE_GAP`` (10)

A refused or retired head leaves when ``owed_q`` is at most ``PACE_OWED`` (1)
and ``gap_q`` has reached ``PACE_GAP``. It also leaves, one per cycle, while a
context holds a finished result (``done_o``) or a window that is about to end
(``ending_o``). A context raises ``ending_o`` while its open window has at most
``PACE_AHEAD`` (5) samples left and in the two cycles of the multiply and
accumulate stages behind the last sample. That covers the seven cycles before
the result is complete, one for every entry that can be ahead of it, so a
window result never waits for pacing. Only an acquire taken in those cycles
can hold back a retired entry, and the window behind it, by one cycle.

Booking
~~~~~~~

An acquire with deadline *D* that is taken in cycle *a* goes to the first of
these that applies:

#. context A when it is idle,
#. context B when it is idle,
#. context A when it can be booked,
#. context B when it can be booked,
#. otherwise it is refused.

A busy context can be booked when its booking slot is free, its newest window
ends at or before *D*, and every window of the other context that is older than
that newest window has opened and ends at or before *D* - 3 (``BOOK_GAP``). The
end of a window is its first sample's timestamp plus its length: the opening
timestamp once it has opened, *D* before. The windows of a context are those in
its ended, run and booking slots, so the booking logic compares *D* with up to
three end times of the other context.

The gap of three cycles is exact. An older window of the other context that
ends at *E* takes its last sample into the integrator in cycle *E* + 5 and its
result leaves in cycle *E* + 8. The newest result of the booked context is then
first in line from *E* + 9, and the new window opens on the sample of *D*, which
reaches the integrator in cycle *D* + 6. With *E* = *D* - 2 the window would
open one cycle late. Requiring the older window to have opened keeps a late
window, whose end is not yet known, from delaying the new one. Windows of
1,024 cycles opened every 512 cycles alternate between the contexts with no
refusal, as do chains of any length in which each window opens at least three
cycles after the previous one and no earlier than the end of the one before
that.

An acquire is also refused when its length is outside 48 to 1,024 or its base
plus length passes the end of the weight memory.

Opening
~~~~~~~

The sample tag on ``tag_i`` is the timestamp, epoch and load strobe delayed by
``SAMPLE_TO_INTEGRATOR`` cycles, so a sample carries the timestamp that it had
at the converter port, including a jump at a load. One delay line in
``krk_readout`` serves all sixteen integrators and the capture buffer, which
takes the whole 64-bit timestamp from it. A window opens on the first sample
that meets all of these:

* it was at the port in the cycle the acquire was taken or later,
* its tag, or the tag of an earlier sample that met the first condition, has
  reached *D* in serial-number arithmetic,
* the context's previous window has taken its last sample, and the previous
  window's result is at the head of the order store or has left,
* the context holds the first weight word of the window,
* it is not the cycle after a load in which the window is retired.

In normal operation the acquire is taken ``ACQ_LEAD`` cycles before *D* and the
window opens on the sample of *D*. The first word is then held in time, because
it is read within four cycles after the acquire is taken, or while the previous
window of the context runs. Only a window that takes the place of a retired one
can wait for its word (see Loads). An acquire taken after *D*, or a forward load
that jumps over *D*, opens the window on the sample of the cycle the acquire was
taken or on the first sample after the jump. The window then runs
for its full length by count, whatever the tags do.

The run slot and the booking slot each keep the second condition in a due bit
(``run_due_q``, ``book_due_q``). It is set on the first sample that meets the
first two conditions, moves with the booking into the run slot, and is cleared
when the window opens or is retired. A window kept at a load can have its
deadline just under 2^31 cycles behind the new timestamp, so that its tags
reach *D* for only a few cycles. Without the due bit a window that waits for
the previous result during those cycles would then wait about 2^31 cycles
(6.4 s).

Loads
~~~~~

The first stage of the shared tag line in ``krk_readout`` holds ``time_i.load``
and the timestamp of the previous cycle, and reaches the integrator on
``prior_tag_i``. In the cycle after a load, each context compares the deadline
of its waiting run window and of its booking with that timestamp and retires
each one whose deadline lies from ``ACQ_LEAD`` + 1 to 2^31 cycles ahead
(``far_ahead``). The upper end is included because a deadline exactly 2^31
cycles ahead never reads as reached. A retired run slot takes the booking if the
booking stays, a retired booking is dropped, and the order store marks the entry
with the same sequence number as retired. A first or next weight word that was
read for a retired window is discarded, and no weight read starts in that cycle.
An acquire taken in the load cycle or the cycle after it is booked against the
contexts as they were before the retirement. Windows that are open keep running
and their results keep their place.

The window that takes the place of a retired run window, whether the booking
that stays or an acquire taken in the retiring cycle, has no first word, since
the word held belonged to the retired window. Its word is read in the next
first-word slot of the context (slot 2 for A, slot 3 for B) after the retiring
cycle, skipping any other cycle in which a window of the context is retired, and
it is held from the second cycle after the read. After a single load in cycle
*L* the word is therefore held by cycle *L* + 7. A window that is due before
then, such as a booking whose deadline was reached before the load, waits for
the word. It opens late with the late flag, on the sample of the first cycle in
which it holds the word and meets the other conditions, as a late acquire does,
and runs its full length by count.

An acquire that waited at the port while the store was full can be taken after a
backward load with its deadline far ahead. When an acquire is taken in a cycle
without a load and ``far_ahead`` holds for its deadline and ``time_i``, the
store takes it as a retired entry at once and no context is booked. It is
complete from the next cycle and leaves under the same pacing and error record
as any retired entry.

Each order store entry holds a 3-bit load count. It starts at 1 when the
acquire is taken in a load cycle, otherwise at 0, and counts every later load
up to ``LOAD_COUNT_MAX``. The result leaves with the count including its own
cycle. The discriminator counts the loads of its six stages in the same way,
and the router those of the cycles in which the result is tested.

Result flags
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - taint
     - any integrated sample was tainted
   * - invalid
     - any integrated sample was invalid
   * - sync
     - ``time_i.load`` was high in a cycle from the one in which the acquire was
       taken to the port cycle of the window's last sample
   * - late
     - the acquire carried its late flag, or the opening tag differs from *D*
   * - refused, erasure
     - the acquire was refused or retired

A refused or retired result carries zero accumulators, the epoch in force when
the acquire was taken and *D* extended to 40 bits as the timestamp nearest to
the one in that cycle, and a retired result also carries the sync flag. Any
other result carries the epoch and the timestamp of its first sample. A refusal
raises ``error_o`` in the cycle after the acquire was taken, and a retirement in
the cycle after its result left.

Ports
~~~~~

.. list-table:: ``krk_integrator``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous reset
   * - ``channel_i``
     - in
     - ``CHANNEL_W`` bits
     - channel index for the tag and the error source, tied at the instance
   * - ``time_i``
     - in
     - ``time_info_t``
     - timestamp, epoch and load strobe of the current cycle
   * - ``prior_tag_i``
     - in
     - ``sample_tag_t``
     - timestamp, epoch and load strobe one cycle after ``time_i``, from the
       first stage of the shared tag line
   * - ``tag_i``
     - in
     - ``sample_tag_t``
     - low 40 bits of the timestamp, epoch and load strobe of the sample on
       ``sample_i``, ``SAMPLE_TO_INTEGRATOR`` cycles after ``time_i``
   * - ``sample_i``
     - in
     - ``cplx_sample_t``
     - mixer output with seven fraction bits, ``SAMPLE_TO_INTEGRATOR`` cycles
       after the port
   * - ``acq_i``, ``acq_ready_o``
     - in, out
     - ``acq_event_t``, logic
     - acquire from the queue, taken when valid and ready
   * - ``weight_req_i``, ``weight_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - weight access, weight index in address bits 11:2
   * - ``result_o``
     - out
     - ``window_result_t``
     - one result per acquire, in acquire order
   * - ``credit_i``
     - in
     - ``record_credit_t``
     - local records of the channel that left the record path staging or were
       not staged, one cycle after
   * - ``error_o``
     - out
     - ``error_event_t``
     - refused or retired acquire, source unit ``SRC_INTEGRATOR`` with
       instance ``channel_i``
   * - ``context_busy_o``
     - out
     - 2 bits
     - bit 0 context A busy, bit 1 context B busy
   * - ``order_count_o``
     - out
     - 4 bits
     - acquires held in the order store

Discriminator
-------------

The discriminator is a six-stage pipeline: rounding add, shift and saturation,
matrix products, distance to each threshold, state and margin test, and the
output register. A result samples ``params_i`` when it enters and carries the
parameters that later stages need, so a new set applies from the next result
that enters and never mixes with the old one inside a result. A refused window
keeps state 0, zero IQ and the erasure flag. Shifts of 48 to 63 give zero IQ,
as the formula does.

.. list-table:: ``krk_discriminator``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and asynchronous reset
   * - ``load_i``
     - in
     - logic
     - load strobe, counted into the result's load count
   * - ``params_i``
     - in
     - ``disc_params_t``
     - active parameter set
   * - ``window_i``
     - in
     - ``window_result_t``
     - integrator result
   * - ``result_o``
     - out
     - ``result_t``
     - ``DISCRIMINATOR_LATENCY`` cycles after the window result

Readout registers
-----------------

``krk_readout_regs`` decodes the readout window for every channel and answers
one cycle after the request. A write of ``COMMIT`` with bit 0 set copies the
shadow set to the active set at the end of that cycle, so ``STATUS`` bit 2
(commit pending) always reads 0. After reset both sets hold a zero shift, the
identity matrix (``M00`` = ``M11`` = 0x4000), zero thresholds and a zero
margin. ``REFUSED_COUNT`` counts the integrator's error events and
``RESULT_COUNT`` counts the discriminator's results.

Weight accesses arrive on their own port. Address bits 19:12 select the
channel, a channel past the last one answers DECERR, and any other access is
passed to the channel's integrator one cycle later and its answer returned one
cycle after it arrives.

.. list-table:: ``krk_readout_regs`` (parameter ``CHANNELS``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - readout register window
   * - ``weight_req_i``, ``weight_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - weight memory window
   * - ``channel_weight_req_o``, ``channel_weight_rsp_i``
     - out, in
     - one per channel
     - to and from each integrator's weight port
   * - ``params_o``
     - out
     - ``disc_params_t`` per channel
     - active sets
   * - ``context_busy_i``, ``order_count_i``
     - in
     - 2 and 4 bits per channel
     - integrator status for ``STATUS``
   * - ``refused_i``, ``result_i``
     - in
     - 1 bit per channel
     - counter increments (``error_o.valid``, ``result_o.valid``)

Tests
-----

``make test-integrator`` and ``make test-integrator_random`` run the integrator
testbench with the discriminator behind it. A model written from the rules
above predicts every output in every cycle: ready, status, error events, each
result's fields and cycle, and the discriminator result. For a window that reads
a word while the host writes it, the model accepts the sums of any combination
of the word versions the window could have read. The directed part covers every
booking order, windows of 1,024 cycles every 512 cycles, back-to-back windows of
48 to 51 and random lengths, a held result, refusals that fill the order store,
full-scale samples and weights over 1,024 cycles, host traffic during windows,
late acquires, loads at each cycle of the lead and the window, bad samples and
reset in mid-window.

The testbench applies only samples that the mixer can produce, because larger
29-bit samples can overflow the accumulators. Random samples are uniform from
-201,320,448 to 201,320,448, with either end taken one time in sixteen. The
full-scale case applies -201,320,448 to I and Q with weights of -32,768 and
32,767 over 1,024 cycles, which comes within one part in 65,536 of the largest
sum in that range, and checks the I sum against 1,024 x 103,074,496,560 (about
2^46.58). A tone of the same amplitude follows.

Every integrator target (``make test-integrator``, ``test-integrator_booking``,
``test-integrator_random``, ``test-integrator_min_windows`` and
``test-integrator_min_windows_reduced``) also runs four windows of 48 cycles with
constant samples and weights and checks their sums against values computed from the
specification's formulas outside the model. Each of these faults changes the
sums of at least one case: a Q sum without the added 1, products rounded to
nearest instead of shifted, and the fraction dropped from the sum of a cycle
instead of from each product.

.. list-table::
   :header-rows: 1

   * - *i*
     - *q*
     - *wi*
     - *wq*
     - I sum per sample
     - Q sum per sample
   * - 100
     - -100
     - 1
     - 1
     - 1
     - 0
   * - -1
     - -1
     - 1
     - 1
     - 0
     - -1
   * - -201,320,421
     - 201,320,399
     - -32,768
     - 32,767
     - 1,578,448
     - -103,074,477,104
   * - 123,456,789
     - -98,765,431
     - 32,767
     - -32,768
     - 6,320,023,141
     - -56,888,116,715

The testbench stands in for the channel's record path staging of ten records.
It stages each result seven cycles after it leaves, takes the head once every 1
or 16 cycles (16 when all sixteen channels wait), returns the credit in the next
cycle, and fails on an eleventh staged record. Twelve refused acquires behind a
long window leave exactly ``PACE_GAP`` cycles apart. The peak rate case has
windows of 48 cycles every 24 cycles with three refused acquires behind every
fifth window and the head taken once per 16 cycles. It runs once at each of the
16 phases of the take. Every window result leaves ``INTEGRATOR_LATENCY`` cycles
after its last sample, and the staging holds at most five records
(``make test-integrator``).

A backward load of 10^6 cycles is applied while context A runs a window of 1,024
cycles, B holds a finished result behind it, a window waits to open in B and A
holds a booking. Every acquire yields exactly one result, in acquire order, the
two waiting ones retired with two error records. The load falls in the last
cycles of the long window, so the four results leave 10 to 31 cycles after it,
the two retired ones paced, and the test allows 1,040 cycles. The channel then
runs six overlapping windows with no flag. An acquire that waits at the port
behind a full order store (a long window and seven refused acquires) across a
backward load of 10^6 cycles is retired as it is taken, with the sync flag and
an error record, and the next window integrates. Without that rule the channel
does not drain. Loads that leave a waiting window 7 to 10 cycles ahead show the
retirement boundary at ``ACQ_LEAD``, and loads that leave it 2^31 - 1, 2^31 and
2^31 + 1 cycles ahead show the boundary at 2^31, where the first two retire it
and the third keeps it. A booking exactly 2^31 cycles ahead is retired while the
two open windows go on. Three, four and five loads in one window give load
counts of 3, 4 and 4 through the discriminator.

Three cases hold a window for longer than its deadline reads as reached after a
load. A forward load of 600 cycles lets a booking of A and a window in the run
slot of B pass the booking rule while the window of 1,024 cycles in A still has
about 600 cycles to run. A second load then leaves the booking 2^31 + 20 or 2^31 +
1 cycles ahead of the new timestamp, in its lead or 10 cycles after its
deadline, and the window of B two cycles further. Both are kept and open late
with the sync flag, and their results leave 638 to 655 cycles after the load.
Without the due bits neither of them opens.

A backward load retires the window waiting in the run slot of A and keeps the
booking behind it, which was due before the load and lies 2^31 + 20 cycles
ahead of the new timestamp. The load falls 0 to 4 cycles before the result
ahead of the booking leaves, with the long window of B started at each of the
four phases of the slot rotation. The model reads the booking's first word in
the slot that the rules above give, and the booking opens 4 to 7 cycles after
the load, late and with the sync flag. In 17 of the 20 cases it waits for its
word.

``make test-integrator_booking`` runs, for every length from 48 to 1,024, a
chain of five windows whose openings alternate gaps of *N* - 3 and 3 cycles, so
that from the third window on each opens exactly at the end of the one before
the previous one, and every window opens while the previous one integrates. No
window is refused or late. The same chain one cycle tighter, at lengths 48, 333
and 1,024, has exactly one refusal. ``make test-discriminator`` checks the
register map, counters, weight routing, boundaries, margins, clipping, every
shift, and commits while results stream through.
