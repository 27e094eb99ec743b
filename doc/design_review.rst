Design review
=============

The plan was reviewed before any design work against the requirements alone,
which gave the rows DR-1 to DR-11, and a second reading of the plan added six
cases (SR-1 to SR-6). A later reading of the landed RTL added the rows CR-1 to
CR-9, the rows CR-10 to CR-12 came from cases worked through the record path
and the order store, and the known issues fixed later added the rows from KI-1.
Each row gives the failing case, its severity, the fix now in the
specification, and the test or run that covers it. A test name is the name
``make test`` prints and ``make test-NAME`` runs.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Parity units were shared. Sequencer 2 arms unit 0 on channels 4 and 5,
       sequencer 9 re-arms it on 10 and 11, and sequencer 2 branches on the
       parity of the wrong channels with no flag.
     - high
     - Each unit is bound to one owner by ``PARITY_OWNER``. An ``ARM_PARITY``
       by any other sequencer halts it as not owner.
     - ``top_parity_owner``
   * - DR-2
     - A cancel of a periodic identifier in the cycle it fires missed the
       re-armed copy, which kept firing every period.
     - high
     - The cancel is also compared with the firing entry and suppresses its
       re-arm.
     - ``event_queue_trigger`` (cancel at every offset from two cycles before
       to two after the fire), ``formal-event-queue`` (k-induction)
   * - DR-3
     - Sixteen results at one per link word, with the CRC verdict at the
       trailer, arrived 34 to 36 cycles after the local path.
     - high
     - Two results per word with 16-bit opening times, release of a checked
       packet in one cycle on per-channel remote slots, count fixed at the
       header.
     - ``top_link_latency`` (sixteen and thirty-two results, last sample to a
       conditional trigger on the drive-only chip), ``link`` (packing and
       counts)
   * - DR-4
     - Arming took the cursor as not-before and ignored earlier results, so the
       natural active-reset order always timed out.
     - medium
     - ``ACQUIRE`` arms with its own deadline, ``ARM`` takes cursor plus a
       signed offset, arming checks the kept last result.
     - ``top_active_reset``, ``router_random`` (result before the arm)
   * - DR-5
     - A context was held until its window ended, so 1,024-cycle windows every
       512 cycles were refused every third time.
     - medium
     - A booking register per context.
     - ``integrator``, ``top_overlap`` (windows of 96 every 48 cycles)
   * - DR-6
     - A barrier hung when a member never started or halted first, or with
       cyclic mismatched masks.
     - high
     - Level-sensitive break and a timeout, with an error record.
     - ``top_barrier``, ``barrier``
   * - DR-7
     - A periodic event behind the timestamp re-armed behind it for ever and
       flooded the record path.
     - high
     - Minimum periods, and a chain end with a record when the next deadline
       is not ahead.
     - ``event_queue_trigger`` (forward jump), ``top_sync``
   * - DR-8
     - A realignment while an acquire was between its queue and its window lost
       the window or opened it unflagged.
     - medium
     - The integrator keeps each deadline, opens on reach-or-pass with the late
       flag, and sets the sync flag for a load in the lead or the window.
     - ``integrator`` (jumps in the lead and the window), ``top_sync``
   * - DR-9
     - Local results plus a peer's results over the link exceed one record per
       cycle, so local records were lost.
     - high
     - Remote results are recorded only when enabled, local results have
       strict priority.
     - ``dma_directed`` (peak local rate with remote results and errors at
       full rate, no local loss)
   * - DR-10
     - A full-scale tone with full-scale weights over 1,024 cycles wrapped a
       48-bit accumulator.
     - medium
     - The integrator drops the mixer's seven fraction bits from each
       product, so the sum stays below 2^46.6, and the reported IQ saturates
       with the clip flag.
     - ``integrator`` (full-scale case), ``make accuracy``
   * - DR-11
     - Fire, re-arm and insert in one cycle put an adder, a compare and a
       five-way select in series.
     - medium
     - Each entry stores its next deadline, one insert per cycle with the
       re-arm first.
     - ``make synth-unit UNIT=krk_event_queue``, whose flop-to-flop slack at
       the slow corner before placement is given in Synthesis and timing
       (Area)
   * - SR-1
     - After a timestamp load, the previous round's last result with the same
       tag and a later opening time filled a new request at once.
     - high
     - An alignment epoch on results and requests, and every load clears the
       kept results.
     - ``router_random``, ``top_stale_result``
   * - SR-2
     - Back-to-back windows of 49 cycles needed 13 weight words in 12.25 read
       slots, so wrong weights were applied without a flag.
     - high
     - A booked window's first word is read into its own buffer in slot 2 or 3
       ahead of host accesses.
     - ``integrator`` (lengths 48 to 51 back to back), ``top_overlap``
   * - SR-3
     - A context that still held an unsent result could be booked, and the new
       window overwrote it.
     - high
     - A context is busy until its result has left the integrator.
     - ``integrator`` (booking a context that holds an unsent result)
   * - SR-4
     - Two results of one channel in one link packet collided on its single
       remote slot.
     - medium
     - At most one result per channel in a packet, a second one starts the next
       packet.
     - ``top_link_packet`` (two windows of one channel ending two cycles apart
       during a long packet), ``link``
   * - SR-5
     - An asynchronous sync input made the alignment uncertain by one cycle
       between chips, with false alarms later.
     - medium
     - ``sync_i`` is synchronous to the shared reference clock, captured in an
       ordinary flop and constrained with input delays.
     - ``timebase`` (exact load cycle at three widths), ``top_sync``,
       ``top_two_chip_sync`` (two chips on one pulse, triggers of one deadline
       in the same cycle and phase), and the input delays in
       ``syn/constraint.sdc``
   * - SR-6
     - Acquires refused while two long windows ran owed ordered results that
       nothing could store.
     - high
     - An order store of eight acquires per channel, and back-pressure that
       leaves further acquires in their queue to become late.
     - ``integrator`` (refusals in a row), ``event_queue_acquire`` (acquire
       ready low)
   * - CR-1
     - A sequencer that must run ahead of the timeline spent most of a short
       loop refilling: a taken ``JUMP``, ``BRANCH`` or ``DBNZ`` cost three
       extra cycles, because the target word waited a cycle in the empty fetch
       buffer before decode, and no issue rate was specified.
     - medium
     - The word arriving from memory is decoded straight away when the buffer
       is empty. A taken jump costs two extra cycles, and the issue rates are
       in the specification.
     - ``sequencer_full``, ``sequencer_drive`` (back-to-back ``PLAY``, taken
       jumps against ``NOP``, loops of 1, 2 and 4 instructions),
       ``top_latency``
   * - CR-2
     - Twelve queue status signals and four counter clears per sequencer were
       repeated as loose ports through four modules and a testbench, where a
       swapped pair would still connect.
     - low
     - One queue status struct and one queue control struct per queue.
     - ``sequencer_full`` (queue status registers), ``event_queue_trigger``,
       ``event_queue_acquire``, ``formal-event-queue``
   * - CR-3
     - The sequencer index was a parameter of the sequencer, its execute stage
       and both event queues, so synthesis mapped 16 and 32 different copies.
     - low
     - The index is an input port tied to a constant at each instance.
     - ``sequencer_full`` (error source, barrier mask and acquire arm of
       sequencer 5), ``top_halts``, ``top_barrier``
   * - CR-4
     - Two barrier checks (an answer only to a waiting member, never two
       answers in a row) used ``$past`` and ``|=>`` inside a generate block,
       which Verilator 5.052 does not evaluate reliably.
     - medium
     - Both compare the next answer with the current cycle. Each fired on a
       scratch copy with the matching fault.
     - ``barrier``
   * - CR-5
     - Mutant M027 (reset value of ``book_sync_q``) was waived by reading alone.
     - low
     - Proved equivalent with eqy from reset for every input sequence. The
       sync flags, their valid bits and the nets that read them form one
       partition, and a change of the booking's sync value fails the same
       configuration.
     - ``make mutant-equiv ID=M027``
   * - CR-6
     - A backward load of 10^6 cycles left booked windows holding their
       contexts until the timestamp reached their deadlines again, and every
       later result of the channel waited behind them.
     - high
     - In the cycle after a load, held acquires whose window has not opened
       and whose deadline lies more than ``ACQ_LEAD`` cycles ahead are retired
       with the erasure, refused and sync flags and an acquire-retired error
       record, and free their context at once.
     - ``integrator`` (backward load with windows open, held and booked, and
       the retirement boundary)
   * - CR-7
     - The two-bit epoch repeats after four loads, so a result from four loads
       earlier filled a request with the same tag.
     - high
     - Results carry a saturating load count from the acquire to the request
       test. A result that has seen four loads fills no slot and joins no
       parity unit.
     - ``integrator`` (three, four and five loads in one window),
       ``router_random`` (four loads against a waiting request, three loads
       rejected by the epoch), ``formal-router``
   * - CR-8
     - A booking behind an older window of the other context was refused when
       that window ended 3 to 16 cycles before the new deadline, although the
       new window could have opened on time.
     - medium
     - Exact rule: the older windows of the other context must have opened and
       end at least three cycles before the deadline.
     - ``integrator_booking`` (chains of every length from 48 to 1,024, and
       one cycle tighter), ``integrator``
   * - CR-9
     - The channel index was a parameter of the integrator, so synthesis built
       sixteen different copies.
     - low
     - The index is an input port tied at the instance.
     - ``integrator``, ``make lint``, ``make elab``
   * - CR-10
     - A channel staged four local records. A window result, three refused
       acquires right behind it and the next window result of the channel left
       the integrator within a few cycles, and with every channel at the peak
       rate the fifth record found the staging full and was dropped while the
       ring had room.
     - high
     - The integrator paces refused and retired results against a credit per
       local record from the record path and a gap of ten cycles, and sends
       them at once only from seven cycles before a window result is complete.
       The staging holds ten records per channel, two that pacing can leave
       owed and the eight that the order store can send at once, so a window
       result finds room even when two windows end close together with
       refused results between them.
     - ``integrator`` (peak rate with the staging taken once per 16 cycles,
       which overflows without pacing), ``dma_directed`` and ``dma_random``
       (a credit per local result), ``top_record_paced``
   * - CR-11
     - A slave that stalled longer than the buffer holds lost records in the
       record path, and the ring showed no trace of them.
     - medium
     - The overflow record counts record path drops in bits 63:32, and leads
       the next burst whenever either count is non-zero.
     - ``dma_directed`` (error watermark and a stalled slave, which fail
       without the change), ``top_record_stall``
   * - CR-12
     - An acquire held at its queue's port behind a full order store across a
       backward load was taken with its deadline far ahead and held the
       channel's later results until the timestamp reached it.
     - high
     - An acquire taken in a cycle without a load and more than ``ACQ_LEAD``
       cycles ahead is retired as it is taken, with the same result and error
       record as a retirement by the load.
     - ``integrator`` (acquire held behind a long window and seven refusals,
       which does not drain without the change), ``top_acquire_stranded``
   * - KI-1
     - Channel 2 yields three results while a sixteen-result packet is on the
       port, and the transmitter drops the third. No sequence number is
       skipped, so the drive-only chip's wait on it ends by timeout without
       the link_gap flag, which software cannot tell from a slow link.
     - medium
     - Header bits 39:32 carry the drops since the previous header, and the
       receiver treats a non-zero drop field as a gap, counted and reported
       once, with the link_gap flag in *t* + 3.
     - ``link`` (drops during a long packet, a drop in a header cycle, drop
       fields with and without a sequence skip and without an expectation),
       ``top_link_tx_drop``
   * - KI-2
     - With ``FROZEN_RUN`` at 1, lanes 0 to 4 freeze on every sample and
       records left lowest lane first, so the record of lane 5 never left.
     - medium
     - Waiting records leave round robin from the lane after the last one
       reported, so a record waits at most five cycles and is raised by
       *c* + 7 for a lane frozen in port cycle *c*.
     - ``ingress`` (busy lanes 0 to 4 beside lane 5, longest wait checked in
       every phase), ``top_frozen_fair``
   * - KI-3
     - A write of ``FROZEN_RUN`` below the run length of a running lane had no
       rule. The RTL froze the lane at once and the model did not.
     - low
     - The rule of the RTL is specified: the lane is frozen whenever its run
       is at least the current value, and freezes, is counted and reported
       when it becomes frozen within a run, also after a write.
     - ``ingress`` (writes below, above and around a running lane and back
       from zero), ``top_frozen_run_write``
   * - KI-4
     - ``SYNCASYNCNET`` was waived for the whole design, because every
       ``disable iff`` raised it. A synchronous reset planted in
       ``krk_link_tx`` passed ``make lint``.
     - low
     - The macros turn the rule off around their ``disable iff`` alone, the
       reset synchronizer keeps its released stage in a variable of its own,
       and a second Verilator pass per build without assertions reports the
       rule alone, because Verilator keeps only the first synchronous use of a
       net.
     - ``make lint`` (the plant, on a scratch copy, fails the second pass of
       the full build)
   * - KI-5
     - The error collector kept a 64-bit time in each of its 70 staged events
       and an eight-entry buffer that never holds more than one record, the
       readout registers read their channels through an indexed multiplexer,
       and the capture buffer delayed the timestamp with a line of its own.
     - low
     - One time per ticket in a ``fakeregfile_128x64`` with a bypass,
       ``DEPTH`` 2 on the chip, a one-hot AND-OR read select, and the
       capture buffer on the shared delay line of ``krk_readout``. No port,
       latency or rule changes.
     - ``error_collector``, ``discriminator``, ``host``, the capture, host and
       halt top-level tests, ``make synth-unit`` (see Synthesis and timing,
       Area)
   * - KI-6
     - The two-chip model had no parity unit with remote members, so a
       drive-only sequencer branching on the parity of remote results was not
       checked, and a lost member could not be told from a stale one.
     - medium
     - The model's parity units take remote members and members kept before
       the arm. A round that loses a member on the link ends by the timeout
       default with its flag, never with a parity of stale members.
     - ``top_parity_remote`` (four clean rounds, a lost first, middle and last
       member)
   * - KI-7
     - Most top-level tests checked results through registers only, so a
       record lost or reordered on the way to the host ring went unseen, and
       the accuracy run read every result with the AXI4-Lite stalls off.
     - medium
     - Every top-level test runs with the DMA on and an AXI4 slave that stalls
       at random, and matches every record on the ring against the model
       when it ends. The accuracy run takes its results from the ring with the
       AXI4-Lite master's random stalls on. The check found the model's
       barrier fault that ``top_barrier`` now covers.
     - every ``top_*`` test, ``make accuracy``, ``top_barrier``
   * - KI-8
     - A parity unit armed in cycle *a* on a member that enters the router in
       *a*, with a timestamp load in *a* + 1, dropped the fresh member,
       because the load hid every kept result in the unit's first armed
       cycle. The ``WAIT`` then ended by timeout.
     - medium
     - In its first armed cycle during a load, the unit tests the results on
       the bus with the load counted. A member with four loads is still
       skipped.
     - ``router_random`` (members and results on the bus in a load cycle),
       ``formal-router``, the assertions ``fresh_member_joins`` and
       ``stale_member_skipped``, ``top_parity_load``
   * - KI-9
     - A ring set-up cleared the pending overflow counts, so drops counted
       before it never reached the ring.
     - medium
     - A ring set-up keeps both counts, and the overflow record leads the
       first burst into the new ring.
     - ``dma_directed``, ``top_dma_setup_overflow``, ``formal-dma-engine``
   * - KI-10
     - With the counts kept, the first set-up write gave the full ring space
       and the overflow burst started at once into a ring with the new low
       base and the old high base and size. The later set-up writes met
       ``STATUS`` busy and were refused.
     - high
     - An overflow record with no record behind it in the buffer waits for
       ``CTRL`` enable.
     - ``dma_directed``, ``top_dma_setup_overflow``, ``formal-dma-engine``
       (``lone_overflow_waits_for_enable``, ``idle_while_disabled``,
       ``overflow_starts``)
   * - KI-11
     - An overflow burst could start in the cycle of a set-up write, at the
       old issue position, and a set-up write in the cycle a burst started
       was accepted and cleared the issue position under it.
     - high
     - No burst starts in a set-up cycle, and ``STATUS`` busy includes the
       cycle in which a burst starts.
     - ``dma_directed``, the assertion ``setup_when_quiet``
   * - KI-12
     - The DMA engine was the one unit on the output path without a proof,
       so a record lost or written twice between the buffer and the ring was
       caught only by the tests that happened to reach it.
     - medium
     - A k-induction proof at a small size that every record is written once
       and in order or counted, that every overflow record carries the counts
       of its start, and that the engine is idle in the cycle after its last
       response, with the same rules as assertions in the engine.
     - ``formal-dma-engine``, ``dma_directed``, ``dma_random``
   * - KI-13
     - No test reset the chip with a trigger, a burst, a half-taken AXI4-Lite
       write and link words in flight, sent a record or a result into the
       first cycle after a DMA or transmitter software reset, reset the
       receiver inside a packet, or put a header on the first cycle after its
       release.
     - medium
     - Tests of each case. A host register access reaches a unit at the
       earliest two cycles after its bit clears, which Verification (Resets)
       states.
     - ``top_chip_reset_traffic``, ``top_dma_reset_record_after``,
       ``top_seq_reset_release``, ``top_capture_reset_release``,
       ``top_link_tx_reset_after``, ``top_link_tx_disable``,
       ``top_link_rx_reset_packet``, ``top_link_rx_header_after``
   * - KI-14
     - The cycle in which a ``TX_CTRL`` or ``RX_CTRL`` write takes effect was
       not specified, and the reference model applied it at the write
       response, which hid a result or header in the first cycle after a
       release.
     - low
     - The specification gives the third cycle after the handshakes, and the
       model applies the write there.
     - ``top_link_tx_reset_after``, ``top_link_rx_header_after``
   * - KI-15
     - The reference model applied ``COMMIT`` at its write response and had
       no rule that a window waits for the previous window of its context, so
       a commit in the cycle of a result and a window opened behind a held
       result were not checked.
     - low
     - The model applies ``COMMIT`` from the third cycle after its accept and
       follows the opening rule of Weighted integrator and discriminator
       (Opening).
     - ``top_commit_result``, ``top_open_wait``
   * - KI-16
     - A periodic trigger of period 2 met a one-shot on its deadline cycle.
       The model re-armed it and fired it every two cycles, the chip ended its
       chain, and the specification did not say from which cycle a dropped
       event measures its next deadline. For an acquire it said the deadline,
       so a chain far behind the timestamp would re-arm late until it caught
       up.
     - medium
     - Every periodic event measures its next deadline from the cycle after
       it leaves its queue, dropped or fired, trigger or acquire, so a chain
       behind the timestamp ends. The model follows it.
     - ``top_periodic_late``, ``top_periodic_late_acquire``, ``top_resets``
   * - KI-17
     - The specification and the integrator guide gave different first
       samples for a window whose acquire was taken after its deadline, up to
       five samples apart.
     - low
     - The window opens on the first sample at the converter port in the
       cycle the acquire was taken or later, as the chip does. The model
       follows it.
     - ``top_periodic_late_acquire``
   * - KI-18
     - A load that left a kept booking 2^31 + *x* cycles after the new
       timestamp let its deadline read as reached for *x* cycles only. Held
       longer, the window waited about 2^31 cycles (6.4 s). A deadline exactly
       2^31 away was neither retired nor reached.
     - high
     - A reached deadline stays reached until the window opens or is retired,
       and a deadline exactly 2^31 away counts as far ahead and is retired.
     - ``integrator`` (half-range cases), ``formal-integrator``,
       ``top_retire_run_booking``
   * - KI-19
     - The model put a parity result on the wait units one cycle after its
       last member, so it counted a load of the cycle after the result's bus
       cycle.
     - low
     - The result reaches the wait units with its last member, as the router
       timing gives.
     - ``top_parity_load``
   * - KI-20
     - Cover points that only unit benches reach were never counted, and the
       ingress, NCO, SFDR and accuracy harnesses wrote no coverage, so the
       NCO and mixer bank reached 71.4 % of its lines.
     - low
     - Each unit's cover points are bound from a file of their own, the unit
       benches carry their units' points, and every test writes coverage.
     - ``make coverage``
   * - KI-21
     - Layout hold repair stopped on the tool's buffer limit in units with
       many short port paths (DMA engine, global registers, link receiver).
     - medium
     - Hold repair may insert buffers up to 60 % of the cells
       (``syn/pnr_hold.tcl``). The clock and the port delays are unchanged.
     - ``make pnr``
   * - KI-22
     - A backward load retired the window waiting in a context's run slot and
       kept a booking that was due before the load. When the previous result
       of the context left within five cycles of the load, the booking had no
       first weight word, and the assertion ``first_word_ready_at_open``
       stopped the simulation. The window itself waited for its word.
     - medium
     - A window opens only once its first word is held. The word is read
       again in the context's next first-word slot after the retirement and
       is held by cycle *L* + 7, and a window that waits for it opens late
       with the late flag. The specification gives the slots and the cycle.
     - ``integrator`` (20 load offsets at four slot phases),
       ``formal-integrator``
   * - KI-23
     - The reference model ran a sequencer's first instruction one to seven
       cycles after its start and the instruction after a ``WAIT`` one to five
       cycles after the release, and decided a push one cycle after its issue.
       It took an acquire pushed after its deadline about 12 cycles before the
       chip and accepted a late trigger over up to ten cycles.
     - low
     - The model starts exactly three cycles before the first instruction
       executes, issues the instruction after a ``WAIT`` in the cycle after the
       release and decides a push from the third cycle after its issue, with a
       re-arm placed first. A late trigger or take is expected in exactly one
       cycle when its issue is known.
     - ``top_periodic_late``, ``top_periodic_late_acquire``, ``top_latency``
   * - KI-24
     - The cycles in which a sequencer's software reset closes its trigger
       port and in which a released sequencer can take a start were not
       specified. The model applied both in the third cycle after the
       handshakes, so it expected a trigger in the fourth cycle to be dropped
       and a ``START_TIME`` in the third or fourth cycle after the release to
       start the sequencer, which the chip does not do.
     - low
     - The specification gives the cycle of every register write, the port
       idle from *h* + 5, ``IDLE`` from *h* + 5 of the releasing write, and a
       start pulse before then lost with its mask bit, so a ``START_MASK``
       written after the releasing write's response is always taken. The
       model follows it.
     - ``top_start_release``, ``top_start_time_compare``
   * - KI-25
     - While either overflow count stays above zero, every burst start finds
       exactly one free ring index and the host frees one index in the cycle
       after each start, every burst carries only its overflow record. The
       buffered records are then neither written nor dropped for as long as
       the record path keeps dropping, so the specification sets no bound on
       their wait.
     - low
     - Fixed. The burst after an overflow record written alone carries the
       records that wait in the buffer and no overflow record, and the counts
       go into the overflow record of the burst after it (Full ring and
       overflow record). A drop on a full ring, a ring set-up or a software
       reset ends that turn.
     - ``make formal-dma-engine-drops`` (k-induction, in ``make formal``),
       ``dma_directed`` (``test_buffered_turn``), ``top_dma_drop_turns``
   * - KI-26
     - The capture ``START_TIME`` register had no reset, so ``START_TIME_LO``
       and ``_HI`` read a random value before the first capture and kept
       their value through ``rst_ni``.
     - low
     - The register resets to zero with the other capture registers.
     - ``top_register_reset``
   * - KI-27
     - A cancel that met a one-shot trigger on the port in its own cycle
       counted a miss in ``TQ_CANCEL_MISS``, because the trigger queue kept
       no identifier of the event on its port. The event fired once either
       way.
     - low
     - The trigger queue keeps the identifier of the trigger it fires and
       compares the cancel with it, as the acquire queue does with the
       acquire on its port.
     - ``top_queue_cancel``, ``event_queue_trigger``
   * - KI-28
     - The reference model applied the ingress, NCO, readout and capture
       writes and ``QUEUE_CANCEL`` at their AXI4-Lite response, so no test
       could tell a write one cycle early or late.
     - low
     - The model performs them at the cycles of the host interface guide and
       the ingress register timing, and new tests place a write in the cycle
       next to its effect.
     - ``top_queue_cancel``, ``top_queue_cancel_acquire``,
       ``top_ingress_clear_cycle``, ``top_capture_dc_write``,
       ``top_capture_phase_load``

The 24-qubit chip
-----------------

The plan for the 24-qubit chip was reviewed once in the same way. The size
select of the package gives the minimum window, the format of version 2 gives
the link header its version, and the 24-qubit chips carry the other fixes.
Tests named with ``_24`` run at 24 qubits, those with ``_reduced`` at four,
and the others at sixteen.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR24-1
     - A minimum window of 3 x ``N_CHANNELS`` cycles would fall to 12 cycles
       at a reduced size of four channels (6 at two), where one context cannot
       be fed two weight words in time.
     - high
     - The minimum window is the larger of 48 and 3 x ``N_CHANNELS`` cycles
       (``WINDOW_MIN`` in the package), and the minimum period of a periodic
       acquire follows it. Each top checks the minimum at elaboration.
     - ``integrator_min_windows``, ``integrator_min_windows_reduced``,
       ``top_min_windows``, ``top_min_windows_reduced``, ``make elab``
   * - DR24-2
     - Three periodic acquire chains of period 72 on every channel, or one
       broken program flooding refused acquires, add refused results to the
       0.67 per cycle of integrating windows and exceed one record per cycle.
     - medium
     - Refused and retired results stay paced per channel against record
       path credits, and the round-robin of the record path serves each
       channel's staged local record within ``N_CHANNELS`` picks, so a
       flooding channel loses only its own records, counted.
     - ``top_flood_refused_24`` and ``top_flood_refused``: one channel floods
       refused acquires while every other channel runs windows of the minimum
       length on both contexts; no result of the others is lost and every
       loss is counted; ``local_picked_within_channels`` (record path
       assertion)
   * - DR24-3
     - A chip of the released format feeds a chip of the new format. Its
       entries are misread with a good CRC (channel 3 serial 5 read as
       channel 6), and a wait branches on another qubit's result with no flag.
     - medium
     - The link header carries the format version in bits 31:24. The receiver
       drops a packet of another version whole after its CRC check, counts it
       in ``RX_VERSION_ERROR_COUNT`` and writes an error record (cause 0x54),
       so the waits it would have filled end by timeout with their flags.
     - ``top_link_version`` (drive-only chip, 16 qubits),
       ``top_link_version_reduced`` (full chip, 4 qubits): version fields 0
       and 3 with good CRCs, the counter, the records, the waits' timeout and
       link_gap flags; ``link`` and ``link_reduced`` (receiver bench)
   * - DR24-4
     - On one channel a 72-cycle window opened 200 cycles into a 1,024-cycle
       window ends first, and its result waits about 750 cycles behind the
       older result, so a wait on it can time out.
     - medium
     - No change. Results leave a channel in window order, and the
       specification (Latency) says that the latency figures hold for a
       window that ends after every older window of its channel.
     - ``top_short_in_long_24`` and ``top_short_in_long``: results in window
       order, the wait on the short window filled only after the long one's
       result
   * - DR24-5
     - Twenty-four results of one cycle on overlapping windows could put two
       results of a channel in one packet and lose one on its single remote
       slot.
     - medium
     - Already fixed in the released design (SR-4): a second result of a
       channel starts the next packet. At 24 qubits a packet takes the 16
       lowest channels that have a result and the rest go in the next one.
     - ``top_link_24_results_24``, ``top_link_packet_24``,
       ``top_link_latency_24``, ``link_q24`` (transmitter bench)

The lookup-table decoder
------------------------

The plan for the lookup-table decoder was reviewed once in the same way,
across ordinary operation, limits, errors, mode changes and the budgets. All
five findings changed the plan, and the specification (Lookup-table decoder)
carries the fixes. The decoder is built and tested as a unit, and it is not
yet part of a chip, so the top-level tests that the last column names as not
yet built follow when it is. The unit tests run at 16 and 24 qubits, and the
table and random tests also at four.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DRD-1
     - In difference mode the history took the raw syndrome. A data error on
       qubit *q* shows in round 2 and is corrected, round 3 reads 0, the
       address is the old syndrome again and *q* is corrected every round with
       no flag.
     - high
     - Each entry carries a 10-bit syndrome flip, and after each decode the
       reference becomes the syndrome XOR the flip.
     - ``decoder_loop`` and ``decoder_loop_q24``: a distance-3 patch in a
       closed loop in which every unflagged correction is played back on the
       bench's data qubits; every single data error is corrected exactly once
       and every measurement error is undone in the next round. The top-level
       closed loop is not yet built
   * - DRD-2
     - An erased member entered the history as 0, and the next round's
       address mixed a guessed bit with a real one, giving an unflagged wrong
       correction. A first-round arm after a lost round restarted from zero.
     - medium
     - A decode with the erasure flag, and a cancelled decode, leave the
       reference unchanged, so the next decode covers both rounds.
     - ``decoder_loop``: an erased first round and an erased round in mid
       sequence, the erasure decode not applied and the next round correcting
       unflagged, and a re-arm in mid-collection followed by a decode of both
       rounds; ``decoder_rules``: the reference unchanged by a cancel in each
       cycle up to *r* + 2. The top-level test is not yet built
   * - DRD-3
     - Members were taken with any serial. With the syndrome window cancelled
       by identifier, a later window of the same channel filled the syndrome
       bit, and the waits used the wrong measurement with no flag.
       ``ARM_PARITY`` had the same rule.
     - medium
     - ``ARM_DECODE`` names a serial that every member must match, and
       ``ARM_PARITY`` gains the same serial in format version 3.
     - ``decoder_rules``: a result of another serial never fills the
       syndrome and the decoder stays armed. The serial of ``ARM_PARITY`` and
       the top-level tests for both are not yet built
   * - DRD-4
     - A source naming a channel that the chip lacks was stored disabled with
       OKAY, so a drive-only chip of 16 qubits fed by a 24-qubit chip decoded
       with a syndrome bit stuck at 0 and no flag.
     - low
     - Such a write answers SLVERR and changes nothing.
     - The decoder's assertion ``source_channel_present`` in every decoder
       test. The register block that refuses the write, and its top-level
       tests on the drive-only chip and at four and 24 qubits, are not yet
       built
   * - DRD-5
     - A history validity rule applied in direct mode too, so every
       direct-mode decode after binding was an erasure and a program that
       skips erased corrections never corrected anything.
     - low
     - Direct mode ignores the reference and the first-round bit, and the
       validity rule is gone (DRD-2).
     - ``decoder_loop``: unflagged corrections in direct mode from the first
       decode; the top-level test is not yet built

The change of the NCO, the mixer and the integrator's products for the
accuracy target was reviewed in the same way, with cases worked through a
bit-exact model of the sine unit and the mixer that was checked against the
RTL. The rows NM-1 to NM-6 give the faults, and the specification (NCO and
mixer, Weighted integration, Accuracy) carries the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - NM-1
     - The 16-bit cosine and sine of a 256-segment table erred by up to
       0.67 LSB at a given phase. At words whose lane phases repeat
       (k x 2^32 / 48, fs/16), a tone of 1,800 codes under constant
       full-scale weights came out 60.73 LSB from the float model at
       ``SHIFT`` 21.
     - high
     - A 2,048-segment quarter table with the first-order correction gives
       24-bit values within 1.07 LSB of 256 x 32767 cos and sin.
     - ``accuracy_round_grid``, ``nco_mixer``, ``nco_sfdr``
   * - NM-2
     - Plain rounding of the mixer sum to the integrator's scale drops the
       same fraction every cycle at fs/4 with a zero phase offset, and a
       clean tone under constant weights drifted by up to 7.9 LSB.
     - high
     - The mixer output keeps seven fraction bits, and the integrator drops
       them from each product, which bounds the mixer's share at 0.125 LSB
       for any weights.
     - ``accuracy_phase_grid``, ``accuracy_full_scale``, ``integrator``,
       ``top_capture_exact``
   * - NM-3
     - A mixer that carried its rounding remainder into the next cycle
       shaped the error toward high frequencies. A clean tone at fs/4 with
       weights that rotate every three cycles came out 11.2 LSB from the
       float model.
     - high
     - No remainder is carried (NM-2).
     - ``accuracy_rotating``
   * - NM-4
     - The headline accuracy claim ignored saturation. A full-scale tone
       under full-scale weights reports 8,388,607 with the clip flag where
       the float model gives 12,569,856.8.
     - low
     - The claim holds for results without the clip flag.
     - ``accuracy_full_scale`` (saturating results)
   * - NM-5
     - Written as one 2,048-entry case, each table half was inferred as a
       53,248-bit ROM, over the synthesis memory limit.
     - low
     - Each half is its own 1,024-entry ROM of 26,624 bits.
     - ``make synth-unit UNIT=krk_sincos``
   * - NM-6
     - The oscillator's angle width check multiplied in 32 bits and
       overflowed, so it passed for the wrong reason and would have passed a
       15-bit angle too.
     - low
     - The check computes in 64 bits.
     - ``make lint`` (elaboration of the check)
