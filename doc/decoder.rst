Lookup-table decoder
====================

``krk_decoder`` collects one syndrome bit from each of up to ten results,
reads the entry of the syndrome from its correction and flip tables and drives
the correction on its bus slot three cycles after the last result. It follows
the interface specification (Lookup-table decoder), and this guide gives the
structure and the cycle of each step. ``krk_decoder_table`` holds the two
RAMs and the host access to them. The chips of this release do not
instantiate the decoder yet.

Collection
----------

The decoder sees the members as a parity unit does: member *m* below
``NumChannels`` is local channel *m*, and member ``NumChannels`` + *c* is
remote channel *c*. Each member is qualified once per cycle, from its kept
result (``last_i``) and from its entering result (``member_i``), against the
arm's serial, epoch, not-before cycle and the load limit. The kept result
counts when both qualify. Each source then selects its member through a
one-hot AND-OR over all members, decoded from ``DECODER_SOURCE``, so the
select is ten multiplexers of 13 bits (qualified, state 1, erased and the
flags) and costs about as much as one parity unit each. Two sources on one
channel select the same member and take the same result in the same cycle.

Each enabled source is pending from the arm until it takes a result. The
cycle in which none is left pending is the completion cycle *r*, and the
syndrome, the erasure and the OR of the flags of that cycle go straight into
the address register. A decoder with no enabled source completes in *x* + 1.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Registers loaded at the end of the cycle
   * - *x*
     - ``arm_valid_i``, serial, first-round bit, not-before and epoch taken
     - ``armed_q``, pending sources
   * - *x* + 1 to *r*
     - members qualified and taken, syndrome folded
     - syndrome, erasure, flags
   * - *r*
     - last source taken, table address formed
     - ``lookup_q`` (syndrome, address, flags, epoch, loads, not-before)
   * - *r* + 1
     - both rows read at address bits 9:2, ``busy_o`` high
     - ``select_q``
   * - *r* + 2
     - entry selected by address bits 1:0, absent pairs cleared, reference
       formed, ``busy_o`` high
     - ``slot_q``, ``correction_q``, ``reference_q``
   * - *r* + 3
     - ``slot_o`` and ``decode_o`` valid
     -

The table address is the syndrome in direct mode. In difference mode it is
the syndrome XOR ``reference_q``, or the syndrome AND the first-round mask for
an arm with the first-round bit. The reference register is loaded at the end
of *r* + 2 with the syndrome XOR the entry's flip, for a difference decode
without erasure, so the next address formed in *r* + 3 or later uses it.
``clear_reference_i`` clears it and wins over an update in the same cycle.

A ``cancel_i`` or ``arm_valid_i`` stops the decode in every stage up to
*r* + 2. In *x* to *r* it disarms the collection, in *r* + 1 it keeps the
decode out of ``select_q`` and in *r* + 2 out of the slot register, so neither
the slot nor the reference update follows. ``busy_o`` then falls in the next
cycle. A
re-arm in the completion cycle restarts the collection and drops the
completion. A cancel together with an arm leaves the decoder disarmed, as in
the parity unit. The read of a row that a cancel drops still takes place and
is ignored.

``slot_o.loads`` counts the loads from *x* on. The count moves with the decode
through each stage, and the load in *r* + 3 is added as the slot leaves, so
``load_i`` reaches ``slot_o`` through logic alone.

Tables
------

Entry *n* is in row *n*\ [9:2], place *n*\ [1:0], of two single-port RAMs of
256 rows with one cycle of read latency:

.. list-table::
   :header-rows: 1

   * - RAM
     - Row
     - Place *p*
     - ASAP7 macro
   * - correction
     - 256 bits
     - bits 64\ *p* + 63 to 64\ *p*
     - ``fakeram7_256x256``
   * - flip
     - 64 bits
     - bits 16\ *p* + 9 to 16\ *p*, bits 16\ *p* + 15 to 16\ *p* + 10 written zero
     - ``fakeram_256x64``

Both are ``krk_ram_sp`` instances, which pick the macros under
``KRK_ASAP7_MACROS`` and keep the array in flops otherwise. The RAMs are not
reset. The correction pairs of absent sequencers are cleared where the entry
leaves the row, for the bus slot and for a host read alike, so they read as
zero whatever the RAM holds.

The host port takes one request in ``TABLE_IDLE`` and answers it once:

.. list-table::
   :header-rows: 1

   * - Request
     - Cycles after acceptance
     - Action
   * - word 0 write
     - 1
     - write hold loaded at acceptance
   * - word 3, read or write
     - 1
     - answers zero
   * - read of word 0, 1 or 2
     - 2
     - row read, then the word answered from it
   * - word 1 or word 2 write
     - 2
     - row read, then written back with the entry's place replaced

``table_ready_o`` is low from the cycle after acceptance up to and including
the cycle of ``table_done_o``, and while ``rst_ni`` is low, because the state
register cannot take a request then. It is high again from the first cycle
after the reset. A write back is done in the cycle of
``table_done_o``, so a request taken after it reads the new entry. The lookup
drives the RAMs only while the host port is idle, which the register block
guarantees by taking table requests only while the decoder is unbound.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``source_channel_present``
     - no enabled source names a channel at or above ``NumChannels``
   * - ``enabled_sources_delivered``
     - at completion every enabled source has had a qualifying result since
       the arm, found by a direct member index in a shadow of the collection
   * - ``syndrome_of_first_results``, ``flags_of_first_results``
     - the syndrome, flags and erasure are those of the first qualifying
       result of each source
   * - ``one_slot_per_arm``
     - at most one slot after each arm
   * - ``slot_after_live_arm``
     - a slot follows a completion three cycles earlier, after an arm with no
       cancel since, and no cancel or re-arm in *r* to *r* + 2
   * - ``table_idle_while_decoding``
     - no table request while armed or busy
   * - ``lookup_never_meets_request``
     - a lookup read only while the host port is idle
   * - ``ready_when_closed``, ``done_once_per_request``, ``answer_in_time``
     - one ``table_done_o`` per accepted request, within two cycles
   * - ``reference_held``
     - the reference changes only on a clear or with the slot of a difference
       decode without erasure
   * - ``armed_or_busy``
     - never armed and busy together

``dv/cover/krk_decoder_cover.sv`` is bound to every instance and counts each
decode mode, erasure, the empty and shared-source decodes, a member taken from
its kept result, the cancels and re-arms in collection, at completion and in
the lookup, and each kind of table access.

Synthesis
---------

Synthesized alone with its two macros and timed at the slow corner against
the 3.0 ns clock, the decoder has no failing endpoint at either size:

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Area with macros (um²)
     - Worst setup slack (ps)
     - Flop to flop (ps)
   * - ``make synth-unit UNIT=krk_decoder``
     - 14,315
     - 5,108.7
     - 1,317.4
     - 1,929.6
   * - ``make synth-unit UNIT=krk_decoder SYNTH_QUBITS=24``
     - 20,146
     - 5,755.8
     - 1,244.1
     - 1,815.4

The macros take 3,439.9 um² of each area. At 16 qubits the worst path runs
from ``load_i`` to the load count of ``slot_o``, and at 24 qubits from a kept
result (``last_i``) through its qualification and its source's select into
the collected flags. Between flops the worst path at both sizes
starts at the not-before register and runs through a member's qualification
and its source's select, into the lookup stage at 16 qubits and into the
collected flags at 24.
