Timed event queue
=================

``krk_event_queue`` holds the timed events of one sequencer output. The
trigger kind feeds a pulse-trigger port and the acquire kind feeds the
integrator of the same channel. Every sequencer has one of each in the full
build, so the chip has 32 queues.

Design
------

The queue keeps its events in ``QUEUE_DEPTH`` slots and their order in a
sorted array of as many positions. A slot holds the key of an event, its
identifier, period, payload and next key. A position holds only a valid bit and
a slot number, so the sorted array is five bits wide. Position 0 names the
head, which is the next-deadline register. The key of a trigger event is its
deadline {cycle, phase}. The key of an acquire event is its release time, the
deadline cycle minus ``ACQ_LEAD``, so both kinds compare their head with the
timestamp in the same way.

Every operation finishes in one cycle:

- Insert compares the new key with the key of every slot in parallel, looks up
  the result of each position by its slot number and shifts the positions
  behind the new one up by one. An equal key goes behind the events already
  held, so equal deadlines leave in push order. The key is written into the
  slot of the event in the same cycle.
- Fire takes position 0, or a due event behind it, and shifts the positions
  above it down by one.
- Cancel compares the identifier with every slot, looks up each position in
  the same way and compacts the surviving positions in four levels of two-way
  multiplexers, each level moving a survivor by one binary digit of the number
  of cancelled positions below it.

All three can happen in the same cycle. The slot of an event stores its next
key (key plus period), computed when the event is taken, so a periodic re-arm
needs no adder in front of the array.

The head is read from its slot with a decoded slot number and an AND-OR tree,
and compared with the timestamp of the next cycle (``time_next_i`` from
``krk_timebase``) by equality only. Every slot is compared with that timestamp
in the same way, so that a due event behind the head can be found. The
timebase decides each of its loads a cycle ahead and chooses the next
timestamp from registers with registered selects, so the net into every queue
of the chip starts at a three-way multiplexer of registers. The longest paths
run through the slot compares, the position look-up and the array
multiplexers. The serial-number compare that finds a late head is registered,
so a late head leaves in the cycle after it became late.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, asynchronous active-low reset
   * - ``time_next_i``
     - in
     - low 32 bits of the timestamp of the next cycle
   * - ``late_fire_i``
     - in
     - ``LATE_FIRE`` of the sequencer: 0 drops late events, 1 fires them
   * - ``flush_i``
     - in
     - discards every event, a level while a software reset is held
   * - ``push_valid_i``, ``push_ready_o``, ``push_event_i``
     - in, out, in
     - new event (``event_t``), and for an acquire its ``acq_payload_t`` in
       the low bits of the payload
   * - ``cancel_i``
     - in
     - cancel by identifier (``cancel_t``)
   * - ``trigger_o``
     - out
     - trigger port register (trigger kind)
   * - ``acq_event_o``, ``acq_ready_i``
     - out, in
     - acquire event and the integrator's ready (acquire kind)
   * - ``error_o``
     - out
     - late-event and chain-end records, at most one per cycle
   * - ``index_i``
     - in
     - sequencer index, the instance of the record source (unit 1 for the
       trigger kind, 2 for the acquire kind)
   * - ``status_o``
     - out
     - ``queue_status_t``: events held (0 to 16), next deadline and phase (zero
       when the queue is empty), ``LATE_COUNT`` and ``CANCEL_MISS``
   * - ``control_i``
     - in
     - ``queue_control_t``: the clears of the two counters

Parameters are ``KIND`` (``krk_event_queue_pkg::QUEUE_TRIGGER`` or
``QUEUE_ACQUIRE``), ``DEPTH`` and ``TIME_W``. The last two exist for the proofs
and keep their defaults in the chip.

Timing
------

The rules below are what you see at the ports. Cycle *c* has timestamp TS(c).

- An event taken in cycle *p* (``push_valid_i`` and ``push_ready_o`` high)
  fires on time when its key is TS(p) + 3 or later and no earlier event
  stands in its way. An event with a key of TS(p) + 2 or earlier is late.
- ``push_ready_o`` is low while ``flush_i`` is high, in reset and in the first
  cycle after reset, when 16 events are held, and when a taken event still
  waits behind a re-arm or a chain end. It depends on ``flush_i`` and otherwise on registers.
- The decision for the port in cycle *c* + 1 is made in cycle *c*. A trigger
  shows on ``trigger_o`` for exactly one cycle. An acquire is offered on
  ``acq_event_o`` in the cycle whose timestamp is its release time. If
  ``acq_ready_i`` is low in that cycle the acquire is late. With
  ``late_fire_i`` set it stays on the port with the late flag until the
  integrator takes it, and no other acquire leaves meanwhile.
- A late event leaves in its first cycle at the head, and an event that
  becomes late while it is the head leaves in the next cycle. It leaves one
  cycle later when a cancel brought it to the head from the third position or
  further back, or when the previous pop writes its own record in that cycle.
  It also waits while the placement of a taken acquire waits. With
  ``late_fire_i`` set a late acquire also waits until the acquire port is
  free. A late trigger fired with ``late_fire_i`` set reaches the port in the
  cycle after it leaves.
- When the head does not leave in a cycle, the first event behind it whose key
  cycle is the timestamp of the next cycle leaves on time in its place. A late
  head that is dropped leaves as one that fires late does, so it takes the
  cycle of a due event behind it.
- A periodic event that leaves (fired, or dropped as late) is placed again in
  the following cycle with its next key. That placement goes first, so a taken
  event waits one cycle. The chain ends instead, with a chain-end record, when
  the next deadline is less than two cycles after the timestamp of the cycle
  after the pop, which is the port cycle of a trigger. For an acquire the next
  deadline, not the next release time, is compared. An acquire that stays on
  the port leaves its queue when the integrator takes it, so the take counts
  as its pop. Its placement then also waits while an event leaves on time or
  a periodic event leaves. A taken event waits one cycle behind a chain end
  too, because the queue keeps that cycle for the placement before it
  compares the deadline, and ``push_ready_o`` comes from registers.
- A cancel in cycle *c* removes every event with the identifier that has not
  reached the port by cycle *c*: the sorted positions (including a head due to
  leave in that cycle), a taken event that waits, a pending re-arm, and an
  acquire waiting on the port. A trigger on the port in cycle *c*, or an
  acquire taken in cycle *c*, has fired. The cancel then stops its re-arm and
  counts as found. An event taken in the same cycle as the cancel is kept. A
  cancelled event writes no record.
- A flush in cycle *c* discards every event, including a waiting acquire, from
  the port cycle *c* + 1 on. It writes no record and ignores a cancel in the
  same cycle.
- Records leave on ``error_o`` one cycle after the decision. Both causes carry
  the identifier in detail bits 39:32 and the deadline cycle in 31:0, for a
  chain end the deadline of the event that fired last. Detail bits 42:40 are
  zero. Every record also counts in ``LATE_COUNT``.
- While re-arms fill every cycle, pushes wait. Fifteen periodic events with a
  period of fifteen cycles do that, and the sequencer then stalls until one is
  cancelled.

Verification
------------

``make test-event_queue_trigger`` and ``make test-event_queue_acquire`` run
the unit testbench. It compares every output in every cycle with a reference
model of the rules above, kept as a plain sorted list, and checks each fire
against the deadline it was pushed with. It runs directed tests (shortest
lead, equal deadlines with both late policies, full queue, periodic chains and
a chain end after a forward jump, a cancel at every offset from two cycles
before to two cycles after a fire, flush, reset in mid-traffic, an integrator
that refuses an acquire, a due event behind a late head that waits for a
record, a cancel or a load, and a periodic acquire held at the port) and then
150,000 cycles of random traffic with timestamp jumps and resets. The port
checker of the proofs is bound into the queue in this testbench.

``make formal-event-queue`` proves the ordering, double-fire, cancel, loss and
period properties and the resolution bound of the trigger kind by k-induction,
and runs the resolution bound of the acquire kind to a fixed depth. Verification (Formal proofs) lists the properties, the assumptions and
the depths.
