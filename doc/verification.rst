Verification
============

Formal proofs
-------------

``make formal`` runs every proof that a unit fragment adds to
``FORMAL_TARGETS``, one make target per unit, and you can run one of them on
its own (``make formal-router``). Each target calls SymbiYosys on the ``.sby``
file in ``dv/formal/UNIT/`` with two jobs, and the work directories go to
``build/formal/``. A target passes only when every task of its file passes. A
failed property, an unknown result of an induction, a timeout and a tool error
all fail the target, and ``make formal`` then fails. A cover task fails when
one of its cover points is not reached.

Yosys reads the harnesses through ``read_slang``, which accepts immediate
assertions and clocked assertions of one expression. Each harness therefore
states its properties as single expressions over shadow state that it keeps
itself. The same rules are also written as concurrent assertions at the end of
the RTL modules (``KRK_ASSERT``), where every Verilator test that contains the
module checks them. The event queue harness reads the RTL with its assertions.
The other harnesses read it with ``SYNTHESIS`` defined, because those modules
also hold implications that Yosys does not accept.

The router, integrator and record path harnesses hold reset low in the first
cycle only, and the event queue harness can also reset the queue later. Every
other input is free except where the assumptions below say otherwise. Each
assumption is either a guarantee of the specification or a limit that keeps the
proof small, and the lists below say which.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit and size
     - Engine
     - Depth
     - Result
     - Time
   * - ``formal-event-queue``
     - ``krk_event_queue``, both kinds, 4 entries, 12-bit time
     - smtbmc bitwuzla (induction), yices (bound, cover)
     - 3 (induction), 18 (bound), 16 (cover)
     - proved, bounded run passed, covers reached
     - 198 s
   * - ``formal-router``
     - ``krk_router``, 2 channels, 2 sequencers, 1 parity unit, 2 request
       slots
     - smtbmc bitwuzla (induction), yices (cover)
     - 3 (induction), 10 (cover)
     - proved, covers reached
     - 32 s
   * - ``formal-integrator``
     - ``krk_integrator``, one channel, 8-entry order store, 2 contexts
     - smtbmc bitwuzla (induction), yices (cover)
     - 2 (induction), 12 (cover)
     - proved, covers reached
     - 27 s
   * - ``formal-record-path``
     - ``krk_record_path``, 2 channels, buffer of 8 records, watermark 6,
       4 error records
     - smtbmc yices
     - 4 (induction), 12 (cover)
     - proved, covers reached
     - 6 s

The times are wall-clock times of one ``make formal`` on two cores
(``taskset -c 6,7``) of the shared build machine, while other jobs kept its
load near 30. ``make formal`` took 4 min 28 s in all, of which 130 s were CPU
time. A second run, while a chip model compiled on the same cores, took
5 min 28 s and 173 s of CPU time, with 258 s for the event queue. Note that yices does not close the integrator induction within ten
minutes, so that task uses bitwuzla and stops, failing, after 150 seconds.

Event queue
~~~~~~~~~~~

The harness drives the queue and ``krk_event_queue_checker``, which follows
two watched one-shot identifiers and one cancelled identifier from the ports.
A third identifier is followed from its push through every re-arm. Its
expected key starts at the pushed key and moves on by exactly the period at
each fire or late record, so the proof shows that a periodic event keeps its
period.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Proof
   * - fires in deadline order, equal deadlines in push order
     - ``fires_in_deadline_order``, ``entries_in_key_order``
     - induction
   * - never fires twice, never both on time and late
     - ``fires_only_when_outstanding``, ``late_only_when_outstanding``,
       ``never_fired_and_late``, ``late_fire_follows_record``
     - induction
   * - never fires an identifier after its cancel
     - ``cancelled_never_fires``
     - induction
   * - never loses an accepted event
     - ``lemma_counts_match``
     - induction
   * - a periodic event fires one period after its previous fire, and a
       chain end names the last fire
     - ``period_fire_on_key``, ``period_record_on_key``,
       ``period_chain_names_last_fire``, ``periodic_slots_one_period_on``,
       ``rearm_one_period_on``
     - induction
   * - an event is resolved within 12 cycles of its deadline
     - ``resolved_within_bound``
     - bounded

The induction runs on both kinds with timestamp loads of up to eight cycles
either way. The bounded run takes the other properties as proven. Its depth of
18 cycles covers events that fall due in the first five cycles, so it is a
bound on those events and not a proof for all of them. It runs without loads
and, for the acquire kind, with an integrator that is always ready. The unit
testbench checks the same bound of 150 cycles with loads and a refusing
integrator.

The harness assumes these guarantees of the specification:

* the phase of a push is below 6,
* the timestamp counts up by one each cycle or jumps at a load.

It also limits the proof in these ways:

* a deadline lies from two cycles behind to eight cycles ahead of the
  timestamp, loads move the timestamp by at most eight cycles, and the
  timestamp stays below a horizon so that keys never wrap around the 12-bit
  time,
* a period is 0 or from 8 to 10 cycles, at least twice the depth so that a
  chain can run,
* four identifiers are used, and the payload holds only the identifier, which
  the queue passes on without looking at it,
* a watched identifier is pushed again only after its event has fired, been
  reported late, been cancelled or been flushed, and the two one-shot watches
  are pushed without a period,
* the integrator never holds ``acq_ready_i`` low for more than three cycles in
  a row (acquire kind).

Router
~~~~~~

The harness drives the router with ``krk_router_check``, which shadows every
request slot armed on a local or remote channel, and adds shadows of its own
for the parity units and for slots armed on a parity unit or on no source. A
parity shadow takes an arm only from the owner bound in ``PARITY_OWNER``, adds
each masked member once, the first time it qualifies, and completes when none
is left.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - a qualifying local or remote result is captured, and only the first
     - ``captured``, ``qualified``, ``first_result``
   * - a filled slot changes only on release, re-arm or software reset, and an
       unarmed slot shows nothing
     - ``holds``, ``idle_clear``
   * - a parity result folds every masked member once, and only after an arm
       of the bound owner
     - ``parity_result_expected``, ``member_taken_once``,
       ``idle_unit_waits_for_none``
   * - a slot armed on a parity unit fills with its first qualifying result
     - ``parity_captured``, ``parity_qualified``, ``parity_source_any_serial``
   * - a slot armed on no source never fills, and an unfilled slot shows only
       the link gap, so the wait ends with the timeout default
     - ``no_source_never_fills``, ``unfilled_shows_gap``,
       ``missing_source_never_fills``, ``unfilled_shows_gap_only``

No input is constrained. Results, loads, epochs, arms, parity arms, releases,
software resets, register requests and the link gap are all free. The choice
between a filled slot and the timeout is made by the sequencer, which is not
in this proof.

Integrator order store
~~~~~~~~~~~~~~~~~~~~~~

The harness keeps a ring of every acquire taken, with the refusal that the
integrator decides. Every result must carry the serial of the oldest entry,
and a refused entry must give a refused and erased result. Accepted and
retired windows are included, because the result of an accepted window
carries the serial that its context kept, not the one in the order store.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - one result per acquire taken, for the oldest one without a result
     - ``result_for_oldest``
   * - a refused acquire gives a flagged result
     - ``refused_flagged``
   * - the store holds every acquire taken and not yet answered
     - ``store_holds_all``, ``order_pointers_match_count``
   * - an accepted window's result leaves from the head of the store, after
       the result of the window before it in its context
     - ``result_matches_head_entry``, ``ended_window_in_one_stage``,
       ``ended_window_leaves_first``

No input is constrained. The weight memory, its read and return strobes, the
weight words, the multipliers, the products and the accumulators are replaced
by free values (Yosys ``cutpoint``). This only adds behaviour, so the proof
still holds for the real datapath. The proof shows order and the absence of
loss or duplication. It does not show that a window ever completes.

Record path
~~~~~~~~~~~

The harness keeps a reference queue of every local and remote result that the
record path takes, per channel, and follows the grants of the design, so the
arbitration stays free. The record written one cycle after a grant must be the
oldest result of the granted source.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - every granted result is written, oldest of its source first
     - ``granted_written``, ``local_grant_takes_oldest``,
       ``local_stage_contiguous``, ``remote_grant_takes_staged``
   * - no result is written that was not granted, so none twice
     - ``written_was_granted``, ``grant_from_staged``
   * - every dropped arrival is counted in ``drop_count_o``
     - ``drops_counted``
   * - every arrival in software reset is counted in ``discard_count_o``
     - ``discards_counted``
   * - no record is written into a full buffer
     - ``no_write_when_full``

The harness assumes that an error record carries record type 4, as the record
format gives it. The buffer count from the DMA engine is free. The results
that a software reset clears from the staging are neither written nor
counted, as the specification allows. ``drops_counted`` is the one assertion
that states where a dropped result is counted, so it is the one to change when
drops are counted in the overflow record.

Not proved
~~~~~~~~~~

The DMA engine has no proof. That a result in the buffer is written to the
ring or counted in the overflow record is checked by the DMA tests only.
