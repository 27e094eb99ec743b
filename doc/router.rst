Result router
=============

``krk_router`` delivers every local and remote result to the request slots of
all sequencers at a fixed latency, folds masked results into parity results,
keeps the last result of every bus slot and passes the result streams on to the
record path and the link transmitter. The rules a request follows are those of
the interface specification (Results, Result router), and where it leaves the
cycle open the RTL makes the choices given here.

Structure
---------

The result bus has ``2 * N_CHANNELS + N_PARITY`` slots: local channels,
remote channels, then parity units. Local and remote results are registered
once on entry, and these registers drive ``local_o`` and ``remote_o``. In the
same edge the router loads the kept result of each bus slot, so in every cycle
the kept result is the result on the bus, or the newest earlier one when the
bus slot is empty. Each parity unit looks at the results as they enter the
router, so its result is kept in the same edge as the channel results.

Every sequencer has a ``krk_wait_unit`` with ``N_REQ_SLOTS`` request slots. A
slot stores the bus index of its source when it is armed and reads only that
kept result, through one multiplexer that serves both the test at arming and
the test in every waiting cycle. Testing a kept result again while waiting
gives the answer it gave before, so reading the kept result instead of the bus
changes nothing that the sequencer can see. The match logic of a slot is thus
one multiplexer and one serial compare of the opening cycle.

The select of a slot is a one-hot AND-OR tree over every kept result. At 24
qubits the bus has 52 slots (24 local, 24 remote and 4 parity), against 36 at
sixteen. Both need a 6-bit bus index and six levels of two-input OR, so the
select is no deeper, but each kept result now loads 96 slot inputs instead of
64. The latencies in the table below are the same at every size. Synthesized
alone at 24 qubits, the wait unit has 11,889 cells and 1,383.0 um², and at the
slow corner its worst setup slack is 1,200.1 ps (from ``arm_i`` to the slot
status) and 1,902.9 ps between flops, at the 3.0 ns clock:

.. code-block:: sh

   make synth-unit UNIT=krk_wait_unit SYNTH_KEEP_MODULES= \
     VERILOG_DEFINES="-DKRK_ASAP7_MACROS -DKRK_QUBITS=24" SYNTH_BUILD=$PWD/build/synth_wait_24

.. list-table:: Timing
   :header-rows: 1

   * - Event
     - Cycle
   * - result at ``local_i`` or ``remote_i``
     - *r*
   * - result on the bus, ``local_o`` and ``remote_o`` valid
     - *r* + 1
   * - ``slot_status_o`` shows the slot filled
     - *r* + 2
   * - last member of a parity unit at its input
     - *r*
   * - parity result on the bus
     - *r* + 1
   * - slot armed on that parity unit shows it filled
     - *r* + 2
   * - ``arm_i`` valid, kept result qualifies
     - *a*
   * - slot shows filled
     - *a* + 1

The router takes the timestamp on four ports, and ``krk_control`` drives each
from a copy of its own (``krk_time_copy``). Every copy is loaded from the
timebase's next value, so the four ports carry the same time in every cycle,
and the assertion ``time_copies_agree`` checks this. Each port drives one share
of the load bit's fanout:

.. list-table::
   :header-rows: 1

   * - Port
     - Drives
   * - ``local_time_i``
     - kept local results, their load counts and the register view
   * - ``remote_time_i``
     - kept remote results and their load counts
   * - ``parity_time_i``
     - kept parity results, and the load and epoch of the parity units
   * - ``wait_time_i``
     - the hidden flags and the epoch of the wait units

A single copy drove every kept result, and at 24 qubits that load bit missed
the clock by 61.1 ps in the drive-only chip. If you instantiate the router
alone, connect the same time to all four ports.

Kept results
------------

The kept result of a bus slot in cycle *t* is the newest result on that bus
slot in cycle *t* or earlier. A result on the bus in the arming cycle is
therefore the kept result, which is how an arm and a qualifying result in the
same cycle fill the slot. A timestamp load in cycle *t* drops every result kept
up to and including cycle *t*, so an arm in a load cycle finds nothing. A
result that enters the router in the load cycle is on the bus in *t* + 1 and is
kept from then on, and the epoch test decides whether it qualifies.

An accepted parity arm in cycle *a* drops the kept result of that unit in the
same way, and a unit that would complete in cycle *a* is restarted instead, so
a slot re-armed on the unit never sees the result of the previous arm.

A kept result carries the load count it entered with, and the wait and parity
units see that count plus a load in the current cycle. A load in any cycle
between entry and test would have dropped the kept result, so the count seen is
exactly the number of loads up to the test. A result on the bus in a load
cycle is tested with that load counted, whether it fills a request slot or
joins a parity unit, exactly as its kept copy would be. A request slot and a
parity unit skip a result whose count is ``LOAD_COUNT_MAX``, whatever its
epoch.

Request slots
-------------

When several requests meet on one slot in a cycle, the first of these applies:

#. software reset of the sequencer: the slot is cleared,
#. arm: old content is discarded, the kept result is tested,
#. release: the slot is cleared,
#. qualifying result on the bus: the slot fills,
#. link gap pulse: the slot remembers the gap while it is armed and unfilled.

A link gap in the arming cycle is remembered. An arm of a source that does not
exist (kind 3, or an index past the channel or parity count) arms the slot,
which then never fills, so a ``WAIT`` on it ends by timeout.

.. list-table:: ``slot_status_t``
   :header-rows: 1

   * - Slot
     - filled
     - state
     - flags
   * - not armed
     - 0
     - 0
     - 0
   * - armed, waiting
     - 0
     - 0
     - link_gap only
   * - filled
     - 1
     - result state
     - result flags

Parity units
------------

A unit accepts an arm only from ``parity_arm_i`` of its bound owner, and only
for its own unit index, so an arm by any other sequencer is ignored even if the
sequencer failed to halt. In the first cycle after the arm, the unit tests the
kept result of every masked channel together with the results entering that
cycle, and from then on it tests the entering results. The earlier of the two
counts when both qualify. When the first cycle is a load cycle, the load has
dropped the older kept results, and the unit tests only the results on the bus,
with the load counted. An entering result is tested with the count it carries,
which for a local result already includes a load in that cycle, while a remote
result has seen no load. A software reset of the owner cancels the unit and
ignores the owner's arms while it is held. The unit stays armed across a
timestamp load, and its members must still carry its own epoch. The unit counts
the loads from its arm cycle on, and its result leaves with that count, so a
slot rejects a parity result after four loads like any other.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Behaviour
   * - 0x000 + 4u
     - ``PARITY_OWNER(u)``
     - read and write, bit 8 bound, bits 4:0 owner
   * - 0x020
     - ``REMOTE_RECORD_ENABLE``
     - read and write, one bit per remote channel in 31:0, drives
       ``remote_record_enable_o``
   * - 0x100 + 16c + 4w, *c* from 0 to 31
     - ``LAST_RESULT(c, w)``
     - read only, writes are ignored with OKAY

The owner field keeps all five bits as written. A unit whose owner names a
sequencer at or above ``N_SEQUENCERS`` (24 to 31 at 24 qubits) is bound to
none, because the owner is compared whole and never reduced to the index
width of the chip. The bits of
``REMOTE_RECORD_ENABLE`` at and above ``N_CHANNELS`` are not stored, so they
read as zero.

``LAST_RESULT`` spans the 32 channels of the format, offsets 0x100 to 0x2FC.
The record has the result record layout, with the 9-bit tag in bits 123:115.
A channel at or above ``N_CHANNELS`` keeps no result, so all four words read
as zero (record type 0) with an OKAY response.

Reading word 0 of ``LAST_RESULT(c)`` copies the whole record into a snapshot.
Words 1 to 3 of the same channel then return the snapshot until word 0 of any
channel is read again. A read of word 0 of an absent channel counts as such a
read and leaves a snapshot of zeros. Words 1 to 3 of a channel that is not in
the snapshot return the live record. Every other offset in the window answers
DECERR. Each access is answered in the cycle after the request.

Verification
------------

``make test-router_random`` runs ``dv/unit/router/tb_krk_router.sv`` against
the model in ``krk_router_model_pkg``. It runs the directed cases (latency,
stale result of an earlier round, result before the arm, arm and result in one
cycle, load between result and arm, results after three, four and five loads
with the epoch of the waiting request, parity members and request results on
the bus in a load cycle, parity members in state 2 or erased, parity re-arm
and ownership, link gap, software reset, a parity unit owned by the last
sequencer over the top local and remote channels with requests on both,
register window with the last results and mask bits of absent channels and an
owner beyond the last sequencer) and 120,000 cycles of random traffic with a
reset in mid-traffic every 20,000 cycles. The delivery properties of
``dv/formal/router/krk_router_check.sv`` run as concurrent assertions in the
same test. ``make test-router_random_q24`` runs the same bench at 24 qubits,
with 52 bus slots and 24 wait units.

``make formal-router`` proves the same properties by k-induction, together
with the parity units and the slots armed on a parity unit or on no source.
Verification (Formal proofs) gives its size, its properties and its run time.
