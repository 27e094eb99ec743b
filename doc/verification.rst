Verification
============

Karakul-QRS is verified by self-checking tests at two levels. The hardest
units have SystemVerilog testbenches of their own (the ingress and the NCO use
C++ harnesses), each with a model written from the specification. The C++
top-level harness runs the full chip, the drive-only chip, or both joined by
the link, against the transaction-level reference model (``model::Chip``) and a
scoreboard, with its own AXI4-Lite master, AXI4 slave memory, converter, qubit,
link and waveform-generator models. Expected values come from the models,
never from the design. Every test runs in ``make test``, with assertions on and
from random initial state, and Build and test flow describes how a test is
written and registered.

Coverage is measured over the same runs. Each test model is built with
Verilator line and user coverage, each test leaves its data in its own folder,
and ``make coverage`` merges the data and checks the figures and the cover
points below.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Level
     - Tests
     - Checked against
   * - Unit, SystemVerilog
     - ``barrier``, ``common_*``, ``discriminator``, ``dma_directed``,
       ``dma_random``, ``event_queue_trigger``, ``event_queue_acquire``,
       ``host``, ``error_collector``, ``integrator``, ``integrator_booking``,
       ``integrator_random``, ``integrator_min_windows``,
       ``integrator_min_windows_reduced``, ``link``, ``link_reduced``,
       ``link_q24``, ``barrier_q24``, ``host_drive``, ``host_q4``,
       ``host_q24``, ``host_drive_q24``, ``error_collector_q24``,
       ``dma_directed_q24``, ``dma_random_q24``, ``router_random``,
       ``router_random_q24``, ``decoder_loop``, ``decoder_rules``,
       ``decoder_table``, ``decoder_random``, their ``_q24`` forms,
       ``decoder_table_q4``, ``decoder_random_q4``,
       ``sequencer_full``, ``sequencer_drive``, ``timebase``
     - a model class in the testbench, and for the event queue and the router
       the checkers that the proofs also use
   * - Unit, C++
     - ``ingress``, ``ingress_q24``, ``nco_mixer``, ``nco_mixer_q24``,
       ``nco_sfdr``
     - bit-exact C++ models, and a NumPy FFT for the SFDR
   * - Top level, one chip
     - every ``top_*`` test on ``krk_top_full`` or ``krk_top_drive``, the
       ``top_*_reduced`` tests on the full or drive-only chip at 4 qubits, and
       the ``top_*_24`` tests on the chips of 24 qubits
     - the reference model and the scoreboard
   * - Top level, two chips
     - ``top_two_chip_sync`` and every ``top_link_*`` and ``top_soak_two``
       test
     - two reference models, with the receive side of the drive-only chip's
       model fed from the words its port received
   * - Accuracy
     - ``accuracy``, ``accuracy_loud``, ``accuracy_long``,
       ``accuracy_round_grid``, ``accuracy_phase_grid``,
       ``accuracy_full_scale``, ``accuracy_rotating``
     - the float64 NumPy model

Test plan
---------

Each row below is a feature or rule of the specification, the tests that
exercise it and the cover points that show that its case occurred. In a row
with a cover point that was hit, every top-level test named hits at least one
of the row's points. A cover
point is a ``KRK_COVER`` in one of the files of ``dv/cover/``, bound into the
unit so that the RTL is left unchanged, or one of the designers' ``KRK_COVER``
lines in the RTL (marked RTL). A cover point holds when it is hit on any
instance in any test, unit or top level. The bound cover points are compiled
into both top-level models and into the unit benches of the timebase, the
router and the event queue. Where a row has no test or no cover point, it says
so.

Time and sync
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - The timestamp starts from zero after reset and ``LOAD_NOW`` loads
       ``LOAD_VALUE``, each load incrementing the epoch
     - ``timebase``, ``top_load_backward``, ``top_epoch_loads``,
       ``top_load_due``
     - none
   * - A pulse shorter than ``SYNC_WIDTH`` is a glitch and only counts
     - ``timebase``, ``top_sync``, ``top_soak``
     - ``sync_glitch``
   * - Alignment on the next accepted pulse after ``SYNC_ARM``, on both chips
       alike
     - ``timebase``, ``top_sync``, ``top_two_chip_sync``, ``top_sync_due``,
       ``top_sync_due_two``
     - ``sync_align``
   * - An off-cycle edge raises the alarm, and with ``REALIGN`` set loads the
       expected value
     - ``timebase``, ``top_sync``, ``top_soak``, ``top_soak_two``
     - ``sync_alarm_kept``, ``sync_realign``, ``error_sync_alarm``
   * - A missing sync is counted and recorded
     - ``timebase``, ``top_sync``, ``top_soak``
     - ``sync_missing``, ``error_sync_missing``
   * - ``LOAD_NOW`` wins over a sync load in the same cycle
     - ``timebase``, ``formal-timebase`` (cover), ``top_sync_due``
     - ``load_now_meets_sync``
   * - An event due on the first timestamp after a load fires on time, and
       one that a load skips is late, for host and sync loads, forward and
       backward
     - ``top_load_due``, ``top_load_due_drive``, ``top_load_due_24``,
       ``top_sync_due``, ``top_sync_due_drive``, ``top_sync_due_24``
     - none
   * - A result that has seen four loads fills no request slot and joins no
       parity unit, with a load in its test cycle counted
     - ``top_epoch_loads``, ``router_random``, ``top_parity_load``
     - none

Ingress, NCO and mixer
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - An invalid cycle enters as zeros with the invalid flag and is counted
     - ``ingress``, ``top_ingress``, ``top_soak``
     - ``ingress_invalid_cycle``, ``result_invalid``
   * - Overrange and full-scale samples are tainted and counted
     - ``ingress``, ``top_ingress``, ``top_soak``
     - ``ingress_overrange``, ``result_taint``
   * - A frozen lane is tainted, counted once per run and recorded, and its
       records leave one per cycle, in round-robin order of the lanes
     - ``ingress``, ``top_ingress``, ``top_frozen_short``,
       ``top_soak_frozen_pair``, ``top_frozen_fair``
     - ``error_frozen_lane``
   * - A write of ``FROZEN_RUN`` below the run of a lane
     - ``top_frozen_run_write``
     - none
   * - The DC estimate follows the untainted samples, ``RUN`` freezes it and a
       ``DC_VALUE`` write wins over the update
     - ``ingress``, ``top_capture_mixer``
     - ``ingress_dc_write_meets_update``
   * - A ``DC_VALUE`` write accepted in *h* applies from the sample of port
       cycle *h* + 3
     - ``top_capture_dc_write``
     - none
   * - The error counters saturate, and a clear wins over an increment
     - ``ingress``
     - none
   * - A counter clear accepted in *h* wipes the increment of the sample of
       port cycle *h* + 2 and keeps those after it
     - ``top_ingress_clear_cycle``
     - none
   * - A load takes a ``PHASE`` written in *h* when it shows in *h* + 4, and
       not when it shows in *h* + 3
     - ``top_capture_phase_load``
     - none
   * - Lane phases, sine and cosine within 1.07 LSB of 24 bits, mixing and
       rounding into 29 bits, restarted at every load
     - ``nco_mixer``, ``nco_mixer_q24``, ``nco_mixer_short_reset``,
       ``top_capture_mixer``, ``accuracy``
     - none
   * - The mixer rounds its sums at 2^10 and keeps seven fraction bits, each
       integrator product drops them, ``acc_q`` adds 1 in every cycle, and a
       mixer capture entry rounds to the integrator's scale
     - ``top_capture_exact``, ``top_capture_mixer``, ``integrator``,
       ``accuracy``
     - none
   * - NCO purity of at least 85 dBc
     - ``nco_sfdr`` (five frequencies), ``make sfdr`` (twelve)
     - none
   * - Integrated IQ within 2 LSB of the float model at round-grid
       frequency words, phase offsets of zero and quarter turns, full-scale
       and noiseless tones and weights that rotate every few cycles
     - ``accuracy_round_grid``, ``accuracy_phase_grid``,
       ``accuracy_full_scale``, ``accuracy_rotating``
     - none

Weighted integration and discrimination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - A window integrates *N* samples from *D* with weights *B* + *n* into
       48-bit accumulators
     - ``integrator``, ``accuracy``, ``accuracy_loud``, ``accuracy_long``
     - none
   * - Two contexts per channel, so a window opens while the previous one
       integrates
     - ``integrator``, ``integrator_booking``, ``top_overlap``
     - ``window_opens_while_other_integrates``, ``both_contexts_busy`` (RTL)
   * - Bookings, and staggered windows of any length never refused
     - ``integrator_booking``, ``top_booking_stagger``, ``top_open_wait``
     - ``open_behind_pending`` (RTL), ``open_waits_for_result`` (RTL)
   * - A refused acquire yields an erasure result in its place and an error
       record
     - ``integrator``, ``top_overlap``, ``top_record_refused``,
       ``top_link_tx_drop``
     - ``refused_for_contexts`` (RTL), ``error_acquire_refused``,
       ``result_erasure``
   * - A full order store holds the acquire in its queue, where it becomes late
     - ``integrator_random``, ``top_acquire_stranded``
     - ``queue_acquire_held``, ``queue_acquire_late``
   * - A late acquire opens late with the late flag, on the first sample at
       the port in its take cycle or later
     - ``integrator``, ``integrator_random``, ``top_sync``,
       ``top_periodic_late_acquire`` (opening cycle and IQ checked)
     - ``open_late`` (RTL), ``result_late``
   * - A backward load retires held acquires with a flagged result and a
       record, a deadline exactly 2^31 away included, and a reached deadline
       stays reached while its window waits
     - ``integrator``, ``top_load_backward``, ``top_retire_booking``,
       ``top_retire_run_booking``
     - ``retired_run`` (RTL), ``retired_booking`` (RTL),
       ``retire_with_booking_kept`` (RTL), ``error_acquire_retired``
   * - A window that takes the place of a retired run window reads its first
       weight word again and opens only once it holds the word, late with the
       late flag when it is due before then
     - ``integrator`` (20 load offsets at the four slot phases)
     - ``open_waits_for_word`` (RTL)
   * - At the top, a booked window behind a retired run window opens on its
       own first weight word, late and with the sync flag, and gives the IQ
       of the model, after a forward load and a backward load placed on the
       first-word slots measured from a raw capture
     - ``top_booking_first_word``
     - ``open_waits_for_word`` (RTL)
   * - Results leave in acquire order, one per cycle
     - ``integrator``, ``integrator_random``
     - ``held_result`` (RTL)
   * - A load inside a window sets the sync flag
     - ``top_sync``, ``top_load_backward``
     - ``load_in_open_window``, ``result_sync``
   * - A host weight write and a window on the same word
     - ``integrator``
     - ``host_write_waits_for_slot`` (RTL), ``word_bypass`` (RTL)
   * - Shift, rounding and saturation with the clip flag
     - ``discriminator``, ``integrator``, ``top_booking_stagger``,
       ``accuracy_long``
     - ``clipped`` (RTL)
   * - The matrix and two boundaries give states 0, 1 and 2
     - ``discriminator``, ``accuracy``, ``top_random_reset``
     - ``result_state_1``, ``result_state_2``
   * - The margin test marks an erasure
     - ``discriminator``, ``top_overlap``, ``top_sync``, ``accuracy``
     - ``erased_by_margin`` (RTL)
   * - ``COMMIT`` applies from the next result that enters
     - ``discriminator``, ``top_commit_result``
     - ``commit_meets_result``

Router, parity and waits
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Request slots take the first result of their source, serial and epoch
       at or after the not-before cycle, also from the kept result
     - ``router_random``, ``top_stale_result``, ``top_active_reset``
     - ``wait_filled_by_result``
   * - An arm and a qualifying result in the same cycle fill the slot
     - ``router_random``
     - none (the router checker's cover ``filled_at_arm`` runs in the unit
       test only)
   * - A load clears the kept results, so a result from before a load never
       fills a later request
     - ``top_stale_result``, ``top_epoch_loads``
     - none
   * - Only the owner arms a parity unit, and any other ``ARM_PARITY`` halts
       its sequencer
     - ``top_parity_owner``
     - ``error_not_owner``
   * - Parity state, erasure and flags over the members
     - ``router_random``, ``top_parity_owner``
     - ``parity_result``, ``parity_result_state_1``
   * - Re-arming restarts a unit, and units stay armed across loads
     - ``router_random``, ``top_parity_load``
     - ``parity_rearm_while_armed``, ``parity_armed_across_load``
   * - Parity units with remote members
     - ``top_parity_remote``
     - none
   * - ``WAIT`` ends with the result or by timeout with the default state and
       the timeout flag
     - ``top_result_timeout``, ``sequencer_full``
     - ``wait_filled_by_result``, ``wait_timeout_default``
   * - A slot that fills in the deadline cycle wins over the timeout
     - ``top_result_timeout``
     - ``wait_result_meets_timeout``
   * - A timeout after a link gap carries the link_gap flag
     - ``top_link_loss``, ``top_soak_two``
     - ``wait_timeout_link_gap``

Lookup-table decoder
~~~~~~~~~~~~~~~~~~~~

The decoder has a unit bench of its own (``dv/unit/decoder``), which is not
yet part of a chip. It drives one ``krk_decoder`` with results and with kept
results exactly as the router presents them to a parity unit, and compares
every output in every cycle with the model class of
``krk_decoder_model_pkg``: the bus slot and the decode record with their cycle
and contents, the reference, ``armed_o`` and ``busy_o``, and each table
answer. The specification fixes no latency for a table access, so the bench
accepts ``table_done_o`` from the cycle after the request up to 16 cycles
later. It runs at 16 and 24 qubits, and the table and random tests also at
four.

``decoder_loop`` uses the table of a distance-3 rotated surface-code patch
with four X-type and four Z-type stabilizers over nine data qubits, where
data qubit *q* is driven by sequencer *q*. The generator
``dv/tests/cases/surface_d3/surface_d3.py`` gives every syndrome the Pauli
correction of fewest qubits that produces it (then fewest X and Z parts, then
the lowest qubits), so a syndrome of one data error gets a correction of
weight one, and each flip is the syndrome of its correction. The bench keeps
the data qubits as X and Z frames, measures the stabilizers from them, plays
every unflagged correction back on them and checks that the patch ends with no
syndrome and no logical error. It injects every single data error and every
measurement error in turn, then 400 random events (a data error, a
measurement error, or a data error in a round with an erased ancilla) with the
X-type stabilizers starting at random values under a first-round mask.
``decoder_patch_table`` checks that the committed table matches its
generator.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Each source takes the first result with the arm's serial and epoch,
       fewer than four loads and an opening at or after not-before, from the
       kept result from *x* + 1 on or as it enters
     - ``decoder_rules``, ``decoder_random``
     - ``decoder_kept_member``
   * - A result of another serial never fills the syndrome, and the decoder
       stays armed
     - ``decoder_rules``, ``decoder_random``
     - none
   * - Two sources on one channel take the same result
     - ``decoder_rules``, ``decoder_random``
     - ``decoder_shared_channel_decode``
   * - No enabled source completes in *x* + 1 with syndrome 0
     - ``decoder_rules``, ``decoder_random``
     - ``decoder_empty_decode``
   * - Syndrome bits, erasure and flags, and the slot in *r* + 3 with the
       arm's epoch, the not-before cycle and the loads from *x* to *r* + 3
     - ``decoder_rules``, ``decoder_random``, ``decoder_loop``
     - ``decoder_erasure_decode``
   * - Direct mode, difference mode and the first-round mask
     - ``decoder_loop``, ``decoder_random``
     - ``decoder_direct_decode``, ``decoder_difference_decode``,
       ``decoder_first_round_decode``
   * - The reference becomes the syndrome XOR the flip, except on erasure and
       in direct mode, and a ``DECODER_CTRL`` write clears it
     - ``decoder_loop``, ``decoder_random``
     - ``decoder_difference_erasure``, ``decoder_reference_clear``
   * - In a closed loop every single data error is corrected exactly once and
       a measurement error is undone in the next round, an erased round is
       covered by the next, and a re-arm in mid-collection leaves a decode of
       both rounds
     - ``decoder_loop``, ``decoder_loop_q24``
     - none
   * - A cancel or re-arm from *x* to *r* + 2 cancels the decode, a re-arm
       collects from its own cycle, and *r* + 3 is too late to cancel
     - ``decoder_rules``, ``decoder_random``
     - ``decoder_rearm_collecting``, ``decoder_rearm_at_completion``,
       ``decoder_rearm_cancels_lookup``, ``decoder_cancel_collecting``,
       ``decoder_cancel_lookup``
   * - The decoder stays armed across loads, and the load count saturates at
       four
     - ``decoder_rules``, ``decoder_random``
     - ``decoder_armed_across_load``, ``decoder_load_in_lookup``
   * - Every word of all 1,024 entries written and read back, the write hold,
       flips zero above bit 9 and word 3 zero
     - ``decoder_table``, ``decoder_table_q24``, ``decoder_table_q4``
     - ``decoder_table_hold_write``, ``decoder_table_correction_write``,
       ``decoder_table_flip_write``, ``decoder_table_low_read``,
       ``decoder_table_high_read``, ``decoder_table_flip_read``,
       ``decoder_table_zero_word``
   * - The pairs of absent sequencers read zero from the table and on the
       slot
     - ``decoder_table_q4``, ``decoder_table``, ``decoder_random_q4``,
       ``decoder_random``
     - none
   * - One answer per accepted table request, the port not ready until it,
       and a request while not ready ignored
     - ``decoder_table``
     - none
   * - Resets in mid-collection and in *r* + 1, with a table access and an
       arm in the first cycle after reset. The table keeps its entries, and the
       write hold and the reference are zero
     - ``decoder_rules``, ``decoder_random``
     - none

Sequencers and barriers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Every opcode, ALU function and branch condition
     - ``sequencer_full``, ``sequencer_drive``, ``top_frame_phase``
     - none
   * - One instruction per cycle, two more for a taken branch
     - ``sequencer_full``, ``top_latency``
     - none
   * - ``ADVANCE``, ``ADVANCE_R`` and ``CURSOR_SYNC`` move the cursor
     - ``sequencer_full``, ``top_active_reset``
     - none
   * - A predicated ``PLAY`` and a ``BRANCH`` on a result
     - ``top_active_reset``, ``top_latency``, ``top_random_reset``
     - none
   * - The frame phase in every trigger is the modular sum of its updates
     - ``top_frame_phase``
     - none
   * - Barrier members leave together with the latest cursor
     - ``barrier``, ``top_barrier``
     - ``barrier_released``
   * - A barrier breaks on an idle, done, halted or mismatched member, or by
       timeout
     - ``barrier``, ``top_barrier``
     - ``error_barrier_broken``, ``error_barrier_timeout``
   * - ``ARM_PARITY`` takes its masks from ``rs`` and ``rt`` and ``BARRIER``
       from ``rs`` when they issue, a register written just before included,
       and a mask bit of a channel or sequencer that the chip lacks is an
       illegal instruction
     - ``top_parity_masks``, ``top_parity_masks_reduced``,
       ``top_barrier_masks``, ``top_barrier_masks_reduced``,
       ``sequencer_full``
     - ``error_illegal_opcode``
   * - A fault halts only its sequencer with a record, and its queued events
       still fire
     - ``top_halts``, ``top_halts_drive``, ``top_drive_only``,
       ``sequencer_full``, ``sequencer_drive``
     - ``error_illegal_opcode``, ``error_imem_parity``, ``error_pc_range``,
       ``error_timeline``, ``error_acquire_illegal``
   * - A host write to instruction memory takes a fetch cycle
     - ``sequencer_full``, ``top_host``
     - none

Timed event queues
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Sixteen entries in deadline order, equal deadlines in push order, each
       firing on its cycle and phase
     - ``event_queue_trigger``, ``event_queue_acquire``, ``top_frame_phase``
     - none
   * - A full queue stalls the sequencer
     - ``event_queue_trigger``, ``event_queue_acquire``,
       ``top_rearm_push_wait``, ``top_rearm_push_wait_24``
     - ``queue_full``
   * - A fire of a periodic event frees no slot of a full queue, because its
       re-arm takes the slot back. A periodic event whose chain ends frees its
       slot from the cycle after its port cycle, and a late push that is
       dropped holds its slot until it leaves at the head
     - ``top_rearm_push_wait``, ``top_rearm_push_wait_24``
     - ``queue_full``, ``queue_late_dropped``
   * - A late event is dropped or fired flagged, counted and recorded, never
       both
     - ``event_queue_trigger``, ``event_queue_acquire``, ``top_latency``,
       ``top_sync``, ``top_record_drive``, ``top_periodic_late``
     - ``queue_late_dropped``, ``queue_late_fired``, ``queue_acquire_late``,
       ``trigger_fired_late``, ``error_late_event``
   * - Periodic re-arm one period after the previous deadline, and the chain
       end measured from the cycle after the event leaves, dropped or fired,
       trigger or acquire
     - ``event_queue_trigger``, ``top_resets``, ``top_load_backward``,
       ``top_sync``, ``top_periodic_late``, ``top_periodic_late_acquire``
     - ``queue_rearm``, ``error_chain_end``
   * - A late event pushed after its deadline leaves in its first cycle at the
       head, so a late trigger or acquire reaches its port four cycles after
       its issue, or five when a re-arm is placed first
     - ``event_queue_trigger``, ``event_queue_acquire``,
       ``top_periodic_late``, ``top_periodic_late_acquire``, ``top_latency``
     - ``queue_late_fired``, ``queue_acquire_late``, ``trigger_fired_late``
   * - A due event passes a late head that waits for a record, a cancel or a
       load, so the port is never idle in its cycle
     - ``event_queue_trigger``, ``event_queue_acquire``,
       ``top_late_behind_record``, ``top_load_due``, ``top_sync_due``
     - none
   * - A periodic acquire held at the port leaves its queue when the
       integrator takes it, and its chain ends there when it fell behind
     - ``event_queue_acquire``, ``top_acquire_held_chain_end``
     - none
   * - A push waits one cycle behind a re-arm or a chain end
     - ``event_queue_trigger``, ``top_rearm_buffer``, ``top_rearm_buffer_24``,
       ``top_chain_end_buffer``, ``top_chain_end_acquire``,
       ``top_rearm_push_wait``, ``top_rearm_push_wait_24``
     - ``queue_push_meets_rearm``
   * - ``CANCEL`` removes every entry with the identifier, a miss is counted,
       and a cancel in the firing cycle stops the re-arm
     - ``event_queue_trigger``, ``event_queue_acquire``,
       ``top_load_backward``, ``top_result_timeout``
     - ``queue_cancel_miss``, ``queue_cancel_meets_fire``,
       ``queue_acquire_cancelled``
   * - A cancel of a one-shot event on the port, or of an acquire taken, in
       its cycle counts as found, and a cancel one cycle later is a miss
     - ``event_queue_trigger``, ``event_queue_acquire``
     - none
   * - A ``QUEUE_CANCEL`` reaches the queues in *h* + 4. An event on the port
       or taken in that cycle fires once, counts as found and does not re-arm,
       and an event due in the next cycle is removed
     - ``top_queue_cancel``, ``top_queue_cancel_acquire``
     - none
   * - A flush overrides a cancel in the same cycle
     - ``event_queue_trigger``
     - ``queue_flush_meets_cancel``

Host interface and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - OKAY, SLVERR and DECERR as the response table gives them, in both
       builds
     - ``host``, ``top_host``, ``top_host_drive``, ``top_capture_drive``
     - none
   * - A write and a read pending together, the write first
     - ``host``, ``top_host``
     - ``write_meets_read`` (RTL)
   * - Instruction words in two halves, and weights, read back
     - ``top_host``
     - none
   * - ``VERSION`` gives the format version and the sizes of each chip at
       each size built
     - ``top_version_register``, ``top_version_register_drive``,
       ``top_version_register_reduced``,
       ``top_version_register_drive_reduced``, ``host``, ``host_drive``,
       ``host_q4``
     - none
   * - The windows of channels and sequencers that the chip lacks, below 32,
       read as zero with OKAY and ignore writes, their mask bits read as zero,
       and the drive-only chip's missing units answer DECERR
     - ``host``, ``host_drive``, ``host_q4``, ``top_absent_windows``,
       ``top_absent_windows_drive``, ``top_absent_windows_reduced``
     - ``absent_unit_write``, ``absent_unit_read`` (RTL)
   * - The register header compiles as C99, its sizes, flags, record types,
       error sources and causes, opcodes and sequencer states equal the
       testbench's,
       and a result and an error record built with its word and mask defines
       decode to the same fields in the testbench. Its register field masks
       and detail fields are not checked.
     - ``regs_header``
     - none
   * - ``irq_o`` follows status and enable, and a cause that meets a clear
       leaves the bit set
     - ``host``
     - ``clear_meets_cause`` (RTL)
   * - A write is in force from *h* + 3, or *h* + 4 in the timebase and
       sequencer windows, with *h* as in the interface specification (Host
       interface).
       ``START`` and a passed ``START_TIME`` start a sequencer in *h* + 3,
       and ``irq_o`` follows ``IRQ_ENABLE`` and an ``IRQ_STATUS`` clear from
       *h* + 3
     - ``top_start_release``, ``top_start_time_compare``
     - none
   * - A masked start compares the timestamp with ``START_TIME`` as an
       unsigned 64-bit value, exactly across a timestamp load
     - ``top_start_time_compare``
     - none
   * - The error collector stages one record per source and drops a record
       whose source still holds one
     - ``error_collector``, ``top_sync``, ``top_link_latency``
     - ``events_together`` (RTL), ``event_dropped`` (RTL)
   * - Latency from the last sample to a conditional trigger, on one chip and
       across the link
     - ``top_latency``, ``top_link_latency``
     - none

Feedback link
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Packets of up to sixteen results with CRC-16 and sequence numbers, one
       result per channel, the next header right after a trailer
     - ``link``, ``top_link_packet``, ``top_link_latency``
     - ``tx_full_packet``, ``tx_header_after_trailer``
   * - A result that finds its channel queue full is dropped, counted and
       recorded
     - ``top_link_tx_drop``, ``link``
     - ``tx_drop``, ``error_link_tx_drop``
   * - Clearing the enable finishes the packet on the port
     - ``link``
     - ``tx_disable_in_packet``
   * - The receiver drops a packet on a CRC or framing error and reports a gap
     - ``link``, ``top_link_errors``, ``top_link_idle_inside``,
       ``top_link_bad_count``, ``top_link_random``
     - ``error_link_crc``, ``error_link_framing``, ``error_link_gap``
   * - Remote results of a packet reach the router together with the remote
       flag
     - ``top_link_packet``, ``top_link_latency``, ``top_record_drive``
     - ``result_remote``
   * - A good packet of another format version is dropped whole, counted and
       recorded, and the next good packet is a gap, so the waits it would have
       filled end by timeout with their flags
     - ``link``, ``link_reduced``, ``top_link_version``,
       ``top_link_version_reduced``
     - none
   * - An entry of a channel at or above the receiver's count is dropped,
       counted and reported once per packet, and the other entries are used
     - ``link``, ``link_reduced``, ``top_link_channel_range``,
       ``top_link_channel_range_reduced``,
       ``top_link_channel_range_drive_reduced``
     - none

Record path, result DMA and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Local results at strict priority, remote and error records after them,
       and drops on full staging
     - ``dma_directed``, ``dma_random``, ``top_record_rate``,
       ``top_record_refused``, ``top_record_paced``, ``top_record_stall``
     - ``local_burst`` (RTL), ``local_dropped`` (RTL),
       ``error_dropped_at_watermark`` (RTL)
   * - Bursts of up to sixteen beats, four outstanding, split at multiples of
       sixteen and at the ring end, with ring-phase bits
     - ``dma_directed``, ``dma_random``, ``top_dma_ring``, ``top_record_rate``,
       ``top_dma_soft_reset``
     - ``dma_longest_burst``, ``four_outstanding`` (RTL), ``dma_second_lap``
   * - A full ring drops records and writes an overflow record when space
       frees
     - ``top_dma_full_ring``, ``dma_random``
     - ``dma_ring_full_drop``, ``overflow_written`` (RTL)
   * - A ring set-up keeps both overflow counts for the first burst into the
       new ring, and an overflow record with no record behind it in the buffer
       waits for ``CTRL`` enable
     - ``dma_directed``, ``top_dma_setup_overflow``
     - ``setup_keeps_counts`` (RTL), ``overflow_waits_for_enable`` (RTL)
   * - With record path drops pending and every burst start finding one free
       ring index, overflow records written alone and bursts of buffered
       records alternate, and the oldest waiting local record is in the first
       or second burst after it becomes the oldest. The host frees one index
       in force in the cycle after each burst start, and the slave holds each
       address until then, so no ring-full drop comes between two bursts. At
       least 150 turns with 20 local records in them must be reached, every
       record is on the ring or counted, and both overflow totals match
       ``DROP_COUNT`` and ``RECORD_DROP_COUNT``. The 10-cycle bound applies
       only where the slave accepts every address at once, which the held
       address rules out in this run, so the test prints the longest wait in
       cycles and does not check it.
     - ``top_dma_drop_turns``
     - none
   * - An error response stops the DMA until its software reset
     - ``top_dma_error``, ``dma_directed``
     - ``dma_error_response``
   * - Coalesced notification by count, by timer and on an arm with records
       pending
     - ``top_dma_coalesce``, ``top_record_order``
     - ``dma_notify``, ``arm_with_pending`` (RTL)
   * - Every window reaches the ring once, in window order per channel
     - ``top_record_order``, ``top_record_rate``
     - none
   * - Raw and mixer captures, started by a write or by the next acquire
     - ``top_capture_raw``, ``top_capture_mixer``, ``top_capture_rules``
     - ``capture_done``, ``capture_armed_by_acquire``
   * - A write of ``CTRL`` that selects the source and starts the capture
       puts the new source in every entry, entry 0 included
     - ``top_capture_source_start``
     - none
   * - A load in mid-capture
     - ``top_capture_mixer``
     - ``capture_load_while_busy``
   * - A restart while busy, and the SLVERR data window while a capture runs
     - ``top_capture_rules``
     - none
   * - The capture windows answer DECERR in the drive-only build
     - ``top_capture_drive``
     - none

The 24-qubit chips
~~~~~~~~~~~~~~~~~~

The tests below run at 24 qubits beside the whole suite at sixteen. The
size-generic tests of the set (``top_latency_24``, ``top_active_reset_24``,
``top_record_rate_24``, ``top_chip_reset_traffic_24``, ``top_min_windows_24``,
``top_version_register_24``, ``top_absent_windows_24``,
``top_link_latency_24``, ``top_link_packet_24``, ``top_link_loss_24``,
``top_parity_remote_24``) check at 24 what they check at sixteen.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule
     - Tests
     - Cover points
   * - Every channel integrating at once, to a predicated ``PLAY`` and to a
       ``BRANCH`` then ``PLAY``, within 32 cycles of the last sample
     - ``top_latency_24``
     - none
   * - A packet takes the 16 lowest channels that have a result, the others
       go in the next one, and the second packet of 24 results meets the
       Latency figures across the link
     - ``top_link_24_results_24``, ``top_link_latency_24``,
       ``top_link_24_results``, ``link_q24``
     - ``tx_full_packet``
   * - One channel flooding refused acquires loses only its own records,
       counted, while the others run minimum windows at the full rate
     - ``top_flood_refused_24``, ``top_flood_refused``
     - none
   * - A short window inside a long one on one channel: results in window
       order, the wait on the short one filled after the long one's result
     - ``top_short_in_long_24``, ``top_short_in_long``
     - none
   * - Parity and waits on channels 16 to 23, local and remote
     - ``top_wide_parity_24``, ``top_parity_remote_24``
     - none
   * - A barrier of 24 sequencers leaves at the largest cursor, and breaks on
       a member never started
     - ``top_wide_barrier_24``, ``barrier_q24``
     - ``barrier_released``, ``error_barrier_broken``
   * - The third feedline through ingress, the NCO select of three (a write
       of 3 keeps the select) and the raw capture (source 3 gives zeros)
     - ``top_third_feedline_24``, ``nco_mixer_q24``, ``ingress_q24``
     - none

Robustness and accuracy
~~~~~~~~~~~~~~~~~~~~~~~

The short soaks (``top_soak``, ``top_soak_frozen_pair`` and ``top_soak_two``)
run in ``make test``, and ``make soak`` and ``make soak-two`` run the long ones.
They inject saturation bursts, frozen lanes, invalid gaps, glitched, early and
late syncs, link loss and bit flips and three broken instruction streams, and
count hangs and unflagged results. ``top_soak_24`` runs the short single-chip
soak on the 24-qubit chip, with faults on all three feedlines. The accuracy tests hold integrated IQ and
states to the float64 model. Their targets and results are in the README.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Corner case
     - Tests
     - Cover points
   * - A window opens on a channel whose previous window is still integrating
     - ``top_overlap``, ``integrator``, ``integrator_booking``
     - ``window_opens_while_other_integrates``
   * - A sync realigns the NCO phases in the middle of a window
     - ``top_sync`` (realignment under traffic), ``top_soak``, ``top_soak_two``
     - ``sync_realign``, ``load_in_open_window``, ``result_sync``
   * - A result and its timeout land on the same cycle
     - ``top_result_timeout``
     - ``wait_result_meets_timeout``
   * - A link packet is lost during an active-reset loop
     - ``top_link_loss``, ``top_soak_two``
     - ``wait_timeout_link_gap``, ``error_link_gap``
   * - A sequencer waits on a readout that was cancelled by identifier
     - ``top_result_timeout``, ``top_load_backward``
     - ``queue_acquire_cancelled``, ``wait_timeout_after_cancel``

Resets
------

Each reset is applied alone while its unit carries traffic, and an access is
presented in the first cycle after the reset ends. For the chip reset that
cycle is the first one in which the synchronized reset is released. For a
software reset it is the first cycle in which the bit reads clear, and the
access is the one that the specification names for that cycle, if any,
besides a host access. A host register access reaches a unit at the earliest
two cycles after the bit reads clear, because the slave performs an access
queued behind the releasing write only after that write is answered, so the
register access cover points count the first access the host can make.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Reset
     - Tests
     - Cover points
   * - Chip reset ``rst_ni``
     - ``top_resets``, ``top_dma_reset_response``, ``top_capture_rules``,
       ``top_chip_reset_traffic`` (reset in a cycle with a trigger, a burst
       with part of its data sent, a half-taken AXI4-Lite write and link words
       both ways; ports closed through the release; active reset after),
       ``top_register_reset``, ``top_register_reset_drive`` (every readable
       register against its reset value after the reset from random flop
       values, after a ring set-up and after traffic that leaves registers of
       every window away from their reset values)
     - ``chip_reset_in_traffic``, ``chip_reset_access_after``
   * - Sequencer ``SOFT_RESET``
     - ``top_resets``, ``top_seq_reset_release``, ``top_start_release``
       (port idle from the fifth cycle after the setting write, with a
       trigger one cycle before, on and after; a start pulse in the third or
       fourth cycle after the releasing write lost with its mask bit
       disarmed; ``START_MASK`` right behind the release and after its
       response)
     - ``seq_reset_in_traffic``, ``seq_reset_access_after``
   * - Link transmitter, ``TX_CTRL`` bit 1
     - ``top_link_resets``, ``top_link_tx_reset_after`` (results in the last
       held cycle, the first clear cycle and the one after, between packets
       and after a cut packet)
     - ``tx_reset_in_packet``, ``tx_reset_cuts_packet``,
       ``tx_reset_access_after``, ``tx_reset_result_after``
   * - Link receiver, ``RX_CTRL`` bit 1
     - ``top_link_resets``, ``top_link_rx_reset_packet`` (reset inside a
       packet, held past its trailer or released inside it),
       ``top_link_rx_header_after`` (release one cycle before, on and one
       cycle after a header)
     - ``rx_reset_in_packet``, ``rx_reset_header_after``
   * - DMA, ``CTRL`` bit 1
     - ``top_dma_soft_reset``, ``top_dma_reset_response``,
       ``top_dma_reset_record_after`` (arrivals while held counted in
       ``DROP_COUNT``, the record of the first clear cycle on the ring at
       index 0)
     - ``dma_reset_with_bursts``, ``dma_reset_record_after``,
       ``dma_reset_access_after``
   * - Capture, ``CTRL`` bit 3
     - ``top_capture_rules``, ``top_capture_reset_release``
     - ``capture_reset_in_capture``, ``capture_reset_access_after``

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Bad input
     - Tests
     - Cover points
   * - Saturated or overrange samples
     - ``top_ingress``, ``top_soak``, ``accuracy_long``
     - ``ingress_overrange``, ``result_taint``
   * - Frozen lane
     - ``top_ingress``, ``top_frozen_short``, ``top_soak_frozen_pair``
     - ``error_frozen_lane``
   * - Invalid converter cycle
     - ``top_ingress``, ``top_soak``
     - ``ingress_invalid_cycle``, ``result_invalid``
   * - Glitched or off-cycle sync
     - ``top_sync``, ``top_soak``, ``top_soak_two``
     - ``sync_glitch``, ``error_sync_alarm``, ``error_sync_missing``,
       ``result_sync``
   * - Corrupted or lost link packet
     - ``top_link_errors``, ``top_link_loss``, ``top_link_random``,
       ``top_soak_two``
     - ``error_link_crc``, ``error_link_framing``, ``error_link_gap``,
       ``wait_timeout_link_gap``
   * - Broken instruction stream
     - ``top_halts``, ``top_halts_drive``, ``top_drive_only``,
       ``top_parity_owner``, ``top_soak``
     - ``error_illegal_opcode``, ``error_imem_parity``, ``error_pc_range``,
       ``error_timeline``, ``error_not_owner``, ``error_acquire_illegal``
   * - Acquire that cannot integrate
     - ``top_overlap``, ``top_record_refused``, ``top_link_tx_drop``,
       ``top_load_backward``
     - ``error_acquire_refused``, ``error_acquire_retired``
   * - Late event
     - ``top_latency``, ``top_sync``, ``top_record_drive``
     - ``error_late_event``, ``error_chain_end``, ``queue_late_dropped``,
       ``queue_late_fired``
   * - Broken barrier
     - ``top_barrier``
     - ``error_barrier_broken``, ``error_barrier_timeout``
   * - Host ring full
     - ``top_dma_full_ring``
     - ``dma_ring_full_drop``, ``overflow_written`` (RTL)
   * - AXI4 error response to the result DMA
     - ``top_dma_error``
     - ``dma_error_response``
   * - Result dropped by the link transmitter
     - ``top_link_tx_drop``
     - ``tx_drop``, ``error_link_tx_drop``

Coverage
--------

``make coverage`` reads the ``coverage.dat`` that each test wrote into
``build/tests/NAME/`` during ``make test``, and runs first only the tests whose
data is missing. It merges the data with ``verilator_coverage`` into
``build/coverage/merged.dat`` and ``merged.info`` (lcov format), and then
prints the figures per module and per ``rtl/`` folder and the cover points
that were not hit.

A line is a source line of ``rtl/`` that holds a statement of an ``always``
block or a function, and it is covered when a statement on it ran. Verilator
gives a continuous assignment no line point, so lines count the procedural
code only (2,148 line points in 13,365 lines of ``rtl/``). The branches are
both arms of every ``if``, including the implicit ``else``, both arms of every ``?:``,
also in continuous assignments, and every ``case`` item, including
``default``. Lines and branches of every instance are joined, so a line counts
once whatever the number of channels or sequencers. The testbenches, the
macro models and the formal checkers carry no counters
(``dv/coverage.vlt``).

``make coverage`` fails when:

* a test of ``make test`` left no coverage data,
* the whole design is below 90 % of its lines or 90 % of its branches,
* a cover point of ``dv/cover/`` or of the RTL was never hit and is not on
  ``dv/coverage_known_misses.txt``,
* a point on that list was hit, or no longer exists,
* a file of ``dv/cover/`` that holds cover points is compiled into no test,
* an exclusion of ``dv/coverage_exclusions.txt`` matches no point.

Each exclusion names a file, a text of the source line and the reason, and it
removes the lines and branches on every source line of that file that contains
the text. Only assertion bodies, unreachable defaults of full cases and the
like may be excluded.

Every test of ``make test`` is counted, including the C++ harnesses of the
ingress and the NCO and the three accuracy runs. Only the lines and branches of
``rtl/`` enter the figures, whichever bench compiled them.

Results
~~~~~~~

The figures below were measured by ``make coverage`` in the ``.ci/run`` of
this tree on a fresh clone, on the data of its ``make test``, in which all 108
tests that ``make list-tests`` gives ran, passed and wrote coverage data. Three
exclusions were applied: the unreachable ``default`` of the weight memory's
host state machine, whose case names all four states, and the one-level arms
of the barrier's final stage, which only a two-sequencer barrier takes. The
functions of ``rtl/pkg/`` carry no line points (``dv/coverage.vlt``), because
only the ingress harness keeps them as code of their own, and it calls none
of them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/common/``
     - 37 of 37, 100.0 %
     - 26 of 26, 100.0 %
   * - ``rtl/control/``
     - 818 of 818, 100.0 %
     - 430 of 436, 98.6 %
   * - ``rtl/host/``
     - 286 of 286, 100.0 %
     - 270 of 274, 98.5 %
   * - ``rtl/link/``
     - 214 of 214, 100.0 %
     - 90 of 91, 98.9 %
   * - ``rtl/readout/``
     - 779 of 779, 100.0 %
     - 576 of 580, 99.3 %
   * - ``rtl/top/``
     - 14 of 14, 100.0 %
     - 16 of 16, 100.0 %
   * - Whole design
     - 2,148 of 2,148, 100.0 %
     - 1,408 of 1,423, 98.9 %

Percentages are rounded down. ``krk_nco_mixer`` reaches all 14 of its lines
and all 24 of its branches, through the ``nco_mixer`` test. The lowest module
is ``krk_discriminator``, with all 100 of its lines and 14 of its 16 branches
(87.5 %).

Eight of the 15 missed branches, both of the discriminator's among them, are
the first arm of an ``if`` that ends in a ``return`` inside a function
(``near`` and ``count_load`` in the discriminator, ``count_load`` in the parity
unit and the router, ``key_le`` in the event queue, ``count_up`` in the
timebase and the DMA registers). Verilator 5.052 does not count such an arm
when it runs. In a small module whose ``count_load`` takes the arm 15 times,
its point stays at 0, while the same function written with a local variable
and one ``return`` counts 15. These eight therefore say nothing about the
tests, and they would be measured if the functions were written that way. The
other seven are real misses:

* saturation of the counters of the DMA engine and of the DMA, global and link
  registers, which needs 2^32 events, and of the ingress run length, which
  needs 65,535 equal codes on one lane (five branches),
* the failing arm of the event queue's sort check, which only an assertion
  reads and a correct queue never takes,
* a booking retired in the cycle in which the run window of its context takes
  its last sample (``krk_integrator_context``).

All 125 cover points were hit, and ``dv/coverage_known_misses.txt`` is empty.
``make coverage`` fails on any point that is not hit, so a point that a later
change leaves unreached fails CI until a test reaches it or the list names it
with its reason.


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
module checks them. The event queue and timebase harnesses read the RTL with
its assertions. The other harnesses read it with ``SYNTHESIS`` defined,
because those modules also hold implications that Yosys does not accept.

The router, integrator and record path harnesses hold reset low in the first
cycle only, and the event queue and timebase harnesses can also reset their
unit later. Every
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
     - 3 (induction), 4 (trigger resolution bound, induction), 18 (acquire
       resolution bound), 16 (cover)
     - proved, trigger bound proved, acquire bounded run passed, covers
       reached
     - 288 s
   * - ``formal-router``
     - ``krk_router``, 2 channels, 2 sequencers, 1 parity unit, 2 request
       slots
     - smtbmc bitwuzla (induction), yices (cover)
     - 3 (induction), 10 (cover)
     - proved, covers reached
     - 32 s
   * - ``formal-decoder``
     - ``krk_decoder``, 2 channels (4 members), tables in flops
     - smtbmc bitwuzla (bound), yices (cover)
     - 12 (``control``, ``syndrome``), 11 (``fields``), 16 (cover)
     - bounded runs passed, covers reached
     - 143 s
   * - ``formal-timebase``
     - ``krk_timebase``
     - smtbmc bitwuzla (induction), yices (cover)
     - 3 (induction), 24 (cover)
     - proved, covers reached
     - 4 s, ``make formal-timebase`` alone
   * - ``formal-integrator``
     - ``krk_integrator``, one channel, 8-entry order store, 2 contexts
     - smtbmc bitwuzla (induction), yices (cover)
     - 2 (induction), 12 (cover)
     - proved, covers reached
     - 27 s
   * - ``formal-record-path``
     - ``krk_record_path``, 2 channels, 10 staged local records per channel,
       buffer of 8 records, watermark 6, 4 error records
     - smtbmc yices
     - 4 (induction), 16 (cover)
     - proved, covers reached
     - 31 s
   * - ``formal-dma-engine``
     - ``krk_dma_engine``, buffer of 4 records (2 for the record bound),
       bursts of up to 2 records, 2 bursts outstanding, burst wait of 2
       cycles, rings of 2 to 16 records
     - smtbmc yices
     - 4 (induction, at buffers of 4 and 2), 20 (record bound, induction),
       16 (cover)
     - proved, record bound proved, covers reached
     - 319 s
   * - ``formal-dma-engine-drops``
     - ``krk_dma_engine``, buffer of 2 records, the other sizes as above,
       record path drops in any cycle
     - smtbmc yices
     - 26 (record bound, induction)
     - record bound of 24 cycles proved
     - 276 s

The times are wall-clock times of one ``make formal`` on two cores
(``taskset -c 6,7``) of the shared build machine, while other jobs kept its
load near 30. ``make formal`` took 4 min 28 s in all, of which 130 s were CPU
time. A second run, while a chip model compiled on the same cores, took
5 min 28 s and 173 s of CPU time, with 258 s for the event queue. The record
path time is from a later run of ``make formal-record-path`` alone, after its
staging grew to ten records, with the machine's load near 26. The figures of
``make formal`` as a whole predate the DMA record bound. The DMA engine time
is that of its five tasks run one after another (``sby -j 1``) on six cores
(``taskset -c 2-7``) with the load near 11, of which the record bound took
263 s and the proof at a buffer of 2 records 10 s. ``make formal-dma-engine``
runs two of its tasks at a time. The time of ``formal-dma-engine-drops`` is
that of its task in the ``make formal`` of an eight-job ``.ci/run`` beside two
layout runs, with 373 s of process time. A first run of the same task script
through sby alone, beside two layout runs at a load near 25, took 1,362 s. The event queue time is that of one ``make
formal-event-queue`` (two tasks at a time) beside three layout runs, of which
the induction of the trigger resolution bound took 4 min 48 s.
Note that yices does not close the integrator induction within ten
minutes, so that task uses bitwuzla, and a run that has not closed the
induction after 150 seconds stops and fails.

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
   * - fires in deadline order, equal deadlines in push order, and a due
       event may pass one that is already late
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
     - ``resolved_within_bound``, ``lemma_wait_within_budget``,
       ``lemma_wait_keys_near``, ``lemma_wait_overdue_from_key``,
       ``lemma_wait_rearm_go``
     - induction (trigger kind), bounded (acquire kind)

The induction runs on both kinds with timestamp loads of up to eight cycles
either way. The resolution bound runs without loads and, for the acquire kind,
with an integrator that is always ready, and it takes the other properties as
proven. The unit testbench checks the same bound of 150 cycles with loads and
a refusing integrator.

For the trigger kind the bound is proved by k-induction at depth 4. The
harness gives every held event a wait budget: its lateness (the timestamp
minus its key) plus a limit on the cycles before it leaves the array must not
exceed 11 (``lemma_wait_within_budget``). A watched event's overdue count
never exceeds its lateness (``lemma_wait_overdue_from_key``), so it is
resolved within 12 cycles.

An entry in the array counts one cycle for each entry ahead of it, and a
second for each periodic entry ahead, for its chain end or its re-arm. It
counts one more while a late head waits for its lateness flag or for a
chain-end record. While an event is at most one cycle late, every free place
adds two cycles, because a push can still sort ahead of it. A staged push
counts the cycles in which re-arms hold it in the stage. The harness finds
them by following the periodic events in the array and a pending re-arm for
up to eight cycles, each leaving as soon as it is due, or behind a late head
that waits in the cycle of its key, and coming back one period later. One-shot events are left out of this run, because a cancel can
remove one and let the run go on, and each one ahead of the push counts one
cycle. The budget is computed on 8-bit offsets from the timestamp, which are
exact because every key stays within 16 cycles behind and 10 cycles ahead of
it (``lemma_wait_keys_near``). ``lemma_wait_rearm_go`` ties the chain-end
decision of a pending re-arm to its key.

For the acquire kind the bound is a bounded run to depth 18, which covers
events that fall due in the first five cycles, so it is a bound on those
events and not a proof for all of them. The same lemmas do not close its
induction. An acquire that leaves late is placed again with a release time
that can already be past, because its chain goes on while its deadline is
ahead, so three periodic acquires can hold a staged push for longer. With the
run followed for 12 cycles, the induction fails at depth 4 with a budget of
11 or 9 cycles, and at depth 5 with a budget of 10 cycles (8 minutes). Each
counterexample to the induction starts with periodic acquires 5 to 10 cycles
late that hold a push one or two cycles late for seven to nine cycles.
Whether such a start can be reached from reset was not decided.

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

Timebase
~~~~~~~~

The timebase decides each timestamp load in the cycle before it, and its own
assertions tie every decision to the load that the cycle of the load finds.
The proof closes them by k-induction with ``sync_i`` and the register port
free. The only assumption (``request_apart``) is the host's rule that no
request follows another in the next cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - a ``LOAD_NOW`` decided ahead is the one in the request register
     - ``host_load_decided_ahead``
   * - a sync load decided ahead happens exactly when the cycle aligns or
       realigns, with the value of that load
     - ``sync_load_decided_ahead``, ``align_value_decided_ahead``,
       ``realign_value_decided_ahead``
   * - the next timestamp is the counter of the next cycle, which counts up by
       one without a load
     - ``next_is_following_now``, ``counts_up_without_load``,
       ``plus_one_tracks_now``

The cover task reaches an alignment, a realignment on a pulse of its own and a
``LOAD_NOW`` in the cycle of an accepted pulse, of an alignment and of a
realignment. The assertions compare two decisions that read the same
registers, so a fault in the alarm compare that both share is left to the unit
testbench, whose model checks every output in every cycle.

Integrator order store
~~~~~~~~~~~~~~~~~~~~~~

The harness keeps a ring of every acquire taken, with the refusal and the
retirement at the port (an acquire taken far ahead after a backward load) that
the integrator decides. Every result must carry the serial of the oldest
entry, and a refused entry must give a refused and erased result. Accepted and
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

The harness drives the integrator's view of the shared tag line's first
stage from the timestamp and load of the previous cycle, as ``krk_readout``
does. The record credits are free, and one assumption (``credit_owed``) keeps
them at or below the records that the channel owes, as the record path
guarantees. No other input is constrained. The weight memory, its read and
return strobes, the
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
format gives it. A staged result keeps only its serial, so the reference
queue expects the written tag to carry the channel of the staging it left,
whatever channel bits the arriving tag held. The buffer count from the DMA engine is free. The results
that a software reset clears from the staging are neither written nor
counted, as the specification allows. ``drops_counted`` is the one assertion
that states where a dropped result is counted.

DMA engine
~~~~~~~~~~

The harness numbers the records that it pushes, with a serial number in bits
3:0, and follows the engine's decisions to start a burst, read a beat and drop
a record, so the burst planning stays free. It keeps the bursts started and not
yet read, the beats read and not yet taken on W, the lengths of the bursts
waiting for their response, and its own issue position, ring phase, ``HEAD``,
error flag and both overflow counts. A drop adds to the ring count unless an
error response has been taken, the record path's drops add to the path count,
and an overflow burst takes both counts at its start. A ring set-up clears the
issue position, phase and ``HEAD`` of the shadow and keeps the counts, and the
clear at the end of a software reset also clears the counts and discards the
buffer. ``CTRL`` enable is a free input in every cycle, and the harness counts
the records pushed and not yet claimed by a burst or a drop.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - every record beat on W is the oldest record read and not dropped, with
       the ring phase of its burst, so records reach the ring in push order
       and none twice
     - ``record_in_order``
   * - an overflow record carries both counts taken when its burst started,
       so every drop is in exactly one overflow record
     - ``overflow_record_counts``, ``overflow_leads``
   * - W presents a beat only after it was read, with ``wlast`` on the last
       beat of its burst
     - ``w_beat_expected``
   * - AW presents the ring base plus 16 bytes per issued index and the burst
       length
     - ``aw_at_issue_position``
   * - a burst holds 1 to 2 records, ends by the next multiple of 2, leaves
       one ring index free and never starts in a set-up cycle, in software
       reset or after an error response
     - ``burst_fits``
   * - with enable clear, a burst starts only with an unclaimed record in the
       buffer, and an idle engine that takes no record stays idle, so no
       set-up write meets ``STATUS`` busy
     - ``lone_overflow_waits_for_enable``, ``idle_while_disabled``
   * - a pending overflow record starts as soon as a burst can start and the
       ring has space, once enable is set or a record waits in the buffer,
       unless the waiting records have their turn
     - ``overflow_starts``
   * - after a burst that held an overflow record alone, with no drop, set-up
       or software-reset clear since, a burst starts as soon as a burst can
       start and the ring has space if a record waits, and it carries no
       overflow record
     - ``records_take_turn``, ``overflow_leads``
   * - every drop reaches ``DROP_COUNT`` in the next cycle
     - ``drop_reported``
   * - ``HEAD`` moves by the length of each OKAY burst and stops at an error
       response
     - ``head_at_acknowledged``
   * - the engine is idle in the cycle after the response to its last
       outstanding burst, unless it started a burst in the response cycle
     - ``idle_after_last_response``
   * - a record pushed into the buffer has its beat accepted on W, is dropped
       at the ring or is cleared by a software reset at most 18 cycles after
       the cycle in which it enters the buffer (record bound tasks only)
     - ``delivered_within_bound``

The lemmas (``lemma_buffer``, ``lemma_buffer_serials``, ``lemma_bursts``,
``lemma_flight``, ``lemma_flight_data``, ``lemma_responses``,
``lemma_ring_state``, ``lemma_counts``, ``lemma_ring_order``,
``lemma_unanswered`` and ``lemma_watch_placed``) tie the shadow to the buffer
contents, the burst and output queues, the response lengths and the ring
registers. ``lemma_flight`` also keeps the beats in flight in whole bursts.
The proof was also run on copies of the engine with one planted fault each.
It failed for a ring set-up that clears the ring count, a burst start allowed
in the set-up cycle, a buffer read at the claim pointer, path drops counted
after an error response, an overflow burst that starts with enable clear and
an empty buffer (``lone_overflow_waits_for_enable`` and
``idle_while_disabled``), and an overflow burst that waits for enable with
records in the buffer (``overflow_starts``). The idle property is a bound of
one cycle, and the induction proves it at every depth. It does not bound the
time that the slave takes.

The harness assumes these guarantees of the specification:

* the record path never pushes into a full buffer and never pushes an
  overflow record,
* the ring base and size change only in a set-up cycle, a set-up comes only
  when the engine was idle and out of software reset in the cycle before, and
  ``TAIL`` is then 0,
* ``TAIL`` moves forward by at most the records pending at the ``HEAD`` of
  the cycle before, and is 0 in a set-up cycle, in the cycle after it and in
  the cycle after a software-reset clear, as the register window gives it,
* the slave answers a burst only after it has taken its address and its last
  beat.

It also limits the proof in these ways:

* the ring holds at most 16 records, while the index stays 8 bits wide,
  because the engine puts 8 index bits into the address within a 4 KB page,
* only the serial number and the record type of a pushed record are followed.
  The other bits are free and not checked, and the DMA unit tests compare
  every bit.

The record bound follows one record, which a free input picks as it is pushed,
through the buffer and the beats in flight (``lemma_watch_placed``) until its
beat is accepted on W, it is dropped at the ring or a software reset clears
the buffer. Its age is 0 in the cycle after the push, when the record is in
the buffer, and counts up from there. The task ``deliver`` proves
``delivered_within_bound`` by k-induction at depth 20, and takes every other
assertion of the harness as proven. The task ``prove_small`` proves them at
the same buffer of 2 records, without the assumptions below. The task
``deliver_cover`` shows under the same assumptions that a record can reach an
age of 7 before its beat is accepted, and that it can be dropped or cleared.
Both tasks run at a buffer of 2 records with the other sizes as above, and
they leave out the assertions on record contents, so that Yosys removes the
data path.

These two tasks add four assumptions, which the other tasks leave out:

* the slave holds ``awready`` and ``wready`` low for at most one cycle of a
  presented address or beat, and answers within one cycle once a burst has
  its address and its last beat accepted,
* the record path drops nothing (``path_drop_count_i`` is 0),
* the host holds a software reset until the clear at its end, because a
  software reset cleared early stops bursts while it is set and adds to the
  wait,
* ``TAIL`` leaves reset at 0, as the register window gives it.

The bound of 18 cycles is an estimate from these sizes. Ahead of a record on
W there can be the four beats of two outstanding bursts, the record before it
in the buffer and one overflow record, so seven beats with its own, of at most
two cycles each. The read from the buffer adds two cycles and the burst wait
two more. The estimate leaves out the cycles in which W waits for a burst to
start, so the induction is what shows the bound. The induction also closes at
17 cycles, so 18 is not tight.

The task ``deliver_path_drops`` (``make formal-dma-engine-drops``) proves the
same property with the record path free to drop in every cycle, at a bound of
24 cycles, by k-induction at depth 26. It has the same sizes and
assumptions as ``deliver`` apart from the record path drops. Without the turn
of the buffered records the bound does not hold. While either overflow count is
non-zero every burst is then led by an overflow record, and when the ring has
exactly one free index at each start and the host frees one index in the cycle
after each start, every burst holds the overflow record alone and the buffered
records wait for as long as the record path keeps dropping.
``records_take_turn`` rules this out, because the burst after an overflow
record written alone carries the oldest waiting record. At these sizes a record
can have the record before it, two overflow records written alone and the beats
of two outstanding bursts ahead of it. Whether 24 cycles is tight was not
measured.

The unit carries the planning rules as concurrent assertions
(``no_start_when_stopped``, ``overflow_leads``, ``records_take_turn``,
``turn_taken_at_once``, ``lone_overflow_waits_for_enable``, ``burst_fits_ring``,
``burst_within_boundary``, ``drop_reported``, ``idle_after_last_response``,
``record_read_written`` and ``setup_when_quiet``), which every test that
contains the engine checks. Record order and loss are checked in simulation by
the scoreboards of the DMA unit testbench and the top-level ring check.

Lookup-table decoder
~~~~~~~~~~~~~~~~~~~~

The harness drives ``krk_decoder`` at 2 channels, so 4 members, with both
tables in the flop model of ``krk_ram_sp``, and connects
``krk_decoder_check``. The checker keeps a shadow of the decoder written from
the section Lookup-table decoder of the interface specification. The shadow
takes the arm of cycle *x*, tests from *x* + 1 the kept result and the entering
result of every member that an enabled source names, the kept one first, and
keeps the state and flags of the first qualifying result of each. It
completes in the cycle *r* in which no member is left and expects the slot in
*r* + 3, unless a cancel or an arm comes from *x* to *r* + 2. A cancel in the
cycle of an arm wins over the arm, as in a parity unit. The decoder unit
testbench can connect the same checker, in which each property is a concurrent
assertion.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - at most one slot per arm
     - ``one_slot_per_arm``
   * - a slot comes only from the current arm, in *r* + 3, and never after a
       re-arm or ``cancel_i`` from *x* to *r* + 2
     - ``slot_only_when_due``
   * - a slot comes only when every enabled source delivered a qualifying
       result (serial, epoch, loads and not-before) from *x* + 1 to *r*
     - ``slot_after_delivery``
   * - syndrome bit *b* is 1 when the first qualifying result of its source
       is in state 1, and 0 otherwise or for a disabled source
     - ``syndrome_of_first_results``
   * - every decode that is not cancelled puts its slot on the bus exactly
       ``DECODE_LATENCY`` cycles after the last member
     - ``slot_when_due``
   * - the slot carries the OR of the flags taken, erasure for a member in
       state 2 or erased, the arm's epoch and not-before and the loads from
       *x* to *r* + 3, and the decode event matches the slot
     - ``slot_fields``, ``event_with_slot``
   * - the pairs of absent sequencers are zero
     - ``absent_pairs_zero``
   * - the table address is the syndrome, the syndrome XOR the reference or
       the syndrome AND the first-round mask
     - ``address_of_syndrome``
   * - the reference changes only in *r* + 3 of a difference-mode decode
       without erasure, and is zero after a clear
     - ``reference_held``
   * - ``armed_o`` is high from *x* + 1 to *r*
     - ``armed_while_collecting``
   * - every accepted table access is answered once, ``table_ready_o`` stays
       low until the answer, and a write, word 3, the flip bits above bit 9
       and the pairs of absent sequencers answer zero
     - ``table_done_once``, ``table_ready_held``, ``table_answer_zero``

``slot_after_delivery`` does not use the shadow's collection. It records the
members that delivered since the arm and looks three cycles back from the
slot.

The proof is a bounded run from reset in three tasks. The task ``control``
checks ``one_slot_per_arm``, ``slot_only_when_due``, ``slot_when_due`` and
``armed_while_collecting`` to a depth of 12 cycles, the task ``syndrome``
checks ``syndrome_of_first_results``, ``slot_after_delivery``,
``address_of_syndrome`` and ``reference_held`` to 12 cycles, and the task
``fields`` checks ``slot_fields``, ``event_with_slot``,
``absent_pairs_zero`` and the table port assertions to 11 cycles. Reset is
held in cycle 0, so within 12 cycles a decode armed in cycle 1 can wait up to
seven cycles for its members, two decodes can follow one another, or a table
write can come ahead of a decode. The task ``cover`` shows a decode with all four members, a syndrome
with its first and last bits set, a decode after a table access, a decode
cancelled in *r* + 2 and a second decode, all within 10 cycles.

``make formal-decoder`` took 143 s (208 s of CPU time) with the machine's
load near 10. A run of the same tasks without the table port assertions took
241 s with the load near 12.

k-induction does not close, because the harness is written from the ports and
ties no register of the decoder to its shadow. The members still pending and
the states already taken are visible at no port. A start in which the
decoder's collection differs from the shadow's agrees with every property for
as long as the free inputs hold the members back, so no depth rules it out.
An induction of the task ``control`` at depth 8 fails on
``armed_while_collecting`` from such a start, in which the shadow waits for a
member that no enabled source names, so no run from reset reaches it.

The harness assumes these guarantees of the specification:

* the kept results are those that the router hands to a parity unit, the
  last result on the bus, dropped by a load, with the load counted, and in a
  load cycle only the result on the bus in that cycle,
* a result is in state 0, 1 or 2,
* an enabled source names a channel below 2,
* the set-up, a clear of the reference and a table request come only while
  the shadow has no arm, decode or slot pending and not in the cycle of an
  arm, table requests come one at a time, and no arm comes while a table
  access is open.

Results, loads, epochs, arms, cancels and the set-up between decodes are
otherwise free. The proof leaves out:

* the contents of the tables, which start free and are not followed, so the
  correction and the flip of the entry read are not checked, and the
  reference after a decode is taken from ``reference_o``,
* the time that a table access takes and the data that it reads or writes,
  which the decoder unit tests check,
* ``busy_o``,
* behaviour beyond the depth, in particular a collection that lasts longer
  than the bound and a long run of decodes.

Not proved
~~~~~~~~~~

The record bound is proved only at a buffer of 2 records and for a slave that
waits at most one cycle. No proof covers the DMA register window, which the
DMA tests check.

Mutants
-------

Build and test flow, section Mutants, describes the mutant table, how its
rows are drawn and run, and the verdicts. The rows of the lookup-table decoder
are given here.

Lookup-table decoder
~~~~~~~~~~~~~~~~~~~~

Rows M087 to M096 were drawn on the lines that the decoder added to
``krk_decoder.sv`` and ``krk_decoder_table.sv``, five of them in control
logic, with this command:

.. code-block:: text

   make mutants-draw MUTANT_CHANGED_SINCE=492ec8f MUTANT_COUNT=10

The decoder is the only change to the unit folders since that commit, and
the draw leaves out packages and ``rtl/common``. Each row's catching test is
the decoder unit test whose phases reach its line. The table was committed
first, and the ten rows were then run on their own with this command:

.. code-block:: text

   scripts/mutants.py run --jobs 2 --only M087 M088 M089 M090 M091 M092 M093 M094 M095 M096

.. list-table::
   :header-rows: 1
   :widths: 8 22 30 14 26

   * - Row
     - Line
     - Fault
     - Test
     - Verdict
   * - M087
     - ``krk_decoder.sv`` 434
     - The shadow's slot flag set when no slot is valid
     - ``decoder_rules``
     - ``KILLED`` by the assertion ``one_slot_per_arm``
   * - M088
     - ``krk_decoder.sv`` 141
     - The syndrome folds the sources that take nothing
     - ``decoder_rules``
     - ``KILLED`` by the assertion ``syndrome_of_first_results``
   * - M089
     - ``krk_decoder_table.sv`` 119
     - The table request held in every cycle but the accepting one
     - ``decoder_table``
     - ``KILLED``, ``table_rdata_o`` differs from the model
   * - M090
     - ``krk_decoder_table.sv`` 95
     - The idle table port answers when no request is accepted
     - ``decoder_table``
     - ``KILLED``, ``table_done_o`` without a request
   * - M091
     - ``krk_decoder.sv`` 260
     - The select stage valid unless stopped, ``||`` for ``&&``
     - ``decoder_rules``
     - ``KILLED``, ``busy_o`` high while idle
   * - M092
     - ``krk_decoder.sv`` 170
     - An arm leaves the decoder unarmed
     - ``decoder_rules``
     - ``KILLED``, ``armed_o`` low after an arm
   * - M093
     - ``krk_decoder.sv`` 150
     - The sources still to come, ``|`` for ``&``
     - ``decoder_rules``
     - ``KILLED`` by the assertion ``idle_decoder_waits_for_none``
   * - M094
     - ``krk_decoder_table.sv`` 135
     - The correction RAM enabled with ``||`` for ``&&``
     - ``decoder_table``
     - ``SURVIVED``, then ``EQUIVALENT`` by ``make mutant-equiv ID=M094``
   * - M095
     - ``krk_decoder.sv`` 396
     - The shadow takes an entering result with four loads
     - ``decoder_random``
     - ``KILLED`` by the assertion ``syndrome_of_first_results``
   * - M096
     - ``krk_decoder.sv`` 119
     - Each source selects no member, ``&`` for ``|``
     - ``decoder_rules``
     - ``KILLED``, ``armed_o`` high after the results arrived

No row is waived. The run took 1 min 57 s, the baseline runs of the three
tests included, and every kill came within 16 s of its row's start. M094
survived that run, which had no proof for it yet. Once ``dv/eqy/M094.eqy`` was
committed, ``scripts/mutants.py run --jobs 1 --only M094`` ran the row again
with its proof and gave ``EQUIVALENT`` in 4 min 52 s.

Rows M087 and M095 fall in the shadow of the decode rules, which is
simulation-only code of ``krk_decoder.sv`` that the draw does not tell apart
from the design. They are faults of the checker, not of the decoder, and the
shadow's own assertions catch them. They stay in the table, because a row
leaves it only when it does not build or its line is gone.

The mutant of M094 enables the correction RAM whenever the held table request
names a correction word, not only in the read state. The extra accesses are
reads, so the RAM holds the same rows, and every row that a lookup or a host
answer uses was read in the cycle before by both designs. Only the correction
that the slot and the decode record carry while they are not valid differs.
``dv/eqy/M094.eqy`` compares the two decoders with that correction masked by
its valid bit, replaces the RAM wrapper by a model that keeps its read
register and holds the array in a black box that both designs share, and
proves the whole decoder as one partition by induction. The proof took 4 min
30 s and 4.6 GB of memory. As a check of the set-up, the same file was run on
a copy whose lookup no longer reads the correction RAM. It was not proved: the
induction ended undecided after 7 min 35 s, and the fallback PDR run was
stopped after 21 min without a result.
