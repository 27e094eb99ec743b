# Karakul-QRS

Karakul-QRS is a 16-qubit dispersive readout and real-time feedback sequencer
for a controller ASIC on ASAP7 at 333.33 MHz. It demodulates two 2 GS/s, 12-bit
IF feedlines into sixteen weighted-integration channels with three-state
discrimination, and runs sixteen timed drive sequencers that branch on a
measurement within 32 cycles of its last sample.

```
 feedline 0 ──► ingress ──┐
 feedline 1 ──► ingress ──┼──────────────────────────────────────► capture buffer
                          ▼
              NCO and mixer bank ──► 16 x integrator ──► 16 x discriminator
                 (16 channels)             ▲ acquire             │ results
                                           │                     ▼
 sync_i ──► timebase          16 x acquire queue        result router ◄── link receiver ◄── link_rx
                                           ▲           (wait, parity) ──► link transmitter ──► link_tx
                                           │                │    │
 AXI4-Lite ──► host registers     16 x sequencer ◄──────────┘    ▼
 irq_o ◄────── notification                │               record path ──► result DMA ──► AXI4 master
                                           ▼
                                 16 x trigger queue ──► 16 pulse-trigger ports
```

The specification is [doc/interface.rst](doc/interface.rst). It gives the ports,
the register map, the instruction set, the record formats and every rule the
tests check. The register header for software is [sw/krk_regs.h](sw/krk_regs.h),
with the register map, the record layouts, the result flags and the error codes.
The design review and the test that covers each finding are in
[doc/design_review.rst](doc/design_review.rst).

## Release 1.0

This tree is release 1.0 of the 16-qubit full and drive-only chips. Every
unit and feature of the first release of the requirements is built and tested
at the top level against the reference model (Features), every target is
measured (Measured results), and the known issues hold no missing feature, no
known data loss and no hang. Layout was run unit by unit, and the units that
still miss are listed in Layout and Known issues with their best runs. The
later work of the requirements (a third feedline and 24 qubits, a lookup-table
decoder, excited-state promotion readout, on-chip histograms and multi-chip
time transfer) is not part of the release.

## Builds

| Build | Top | Qubits | File list |
|---|---|---|---|
| Full chip | `krk_qrs_top` | 16 | `rtl/krk_full.f` |
| Drive-only chip | `krk_qrs_drive_top` | 16 | `rtl/krk_drive.f` |
| Full chip, reduced | `krk_qrs_top` | 4 | `rtl/krk_full_q4.f` |
| Drive-only chip, reduced | `krk_qrs_drive_top` | 4 | `rtl/krk_drive_q4.f` |
| Full chip, 24 qubits | `krk_qrs_top` | 24 | `rtl/krk_full_q24.f` |
| Drive-only chip, 24 qubits | `krk_qrs_drive_top` | 24 | `rtl/krk_drive_q24.f` |

The define `KRK_QUBITS` sets the size (16 by default). The reduced builds have
two feedlines, four channels and four sequencers, for gate-level runs and quick
tests. The 24-qubit chips have three feedlines, 24 readout channels and 24
sequencers, a result bus of 52 slots and a shortest window of 72 cycles, and
their drive-only chip takes its results from the 24-qubit full chip. Every
unit of a channel or a sequencer is the same at every size. `make lint` and
`make elab` cover all six builds. The sizes and the behaviour of absent units
are given in [doc/interface.rst](doc/interface.rst).

Every build uses one record, link and instruction format, version 2, with room
for 32 qubits: 5-bit channel and sequencer indices (a 9-bit tag), 32-bit masks
(`ARM_PARITY` and `BARRIER` take theirs from sequencer registers), error
records with a source unit and instance, and a link header that carries the
version. `VERSION` gives the format version and the build's sizes (0x02101002
in the full chip of 16 qubits). The windows and mask bits of channels and
sequencers that a chip lacks read as zero. The release had version 1, with
4-bit indices, and a chip of version 2 drops its link packets, counted and
reported.

The size select and the format came after release 1.0. At 16 qubits they
change the encodings above and no other function. The chip RTL of the size
select and format version 2 is called the format-2 RTL below. The chip RTL of
this tree, the present RTL, differs from it in two units: the capture buffer
selects the entry word with the source of a `CTRL` write in the cycle of the
write, and the event queue lets a due event pass a late head that stays and
decides the re-arm of an acquire held at its port when the integrator takes
it. Figures not repeated on the present RTL say format-2 RTL. The decoder unit
and the RAM tilings of its tables are instantiated by no chip, so they change
no chip netlist.

All builds come from one source tree. The drive-only chip has the sixteen
sequencers, their trigger queues, the router, the link receiver, the record
path with the result DMA and the host interface, and no readout path, link
transmitter or capture buffer.

## The 24-qubit chip

The 24-qubit full chip has three feedlines, 24 readout channels with their
integrators and discriminators, 24 sequencers and the link in both
directions, and its drive-only chip has 24 sequencers and the link receiver.
They come from the same source tree as the 16-qubit chips, with the lists
`rtl/krk_full_q24.f` and `rtl/krk_drive_q24.f`. Every unit of a channel or a
sequencer is unchanged. The result bus has 24 local, 24 remote and 4 parity
slots with the same latency of 2 cycles, the barrier takes the largest of 24
cursors, the error collector has 104 sources, and a link packet takes the 16
lowest channels that have a result, so the results of 24 windows that end in
one cycle go in two packets. The shortest window is 72 cycles, which keeps
the local record rate at two thirds of a record per cycle. The record path
keeps ten staged records per channel. A pool shared between channels would
need nine places per channel to keep the rule that a window result always
finds room, so it was not built.

The soaks and the layouts at 24 qubits below
ran on the format-2 RTL, except the link registers' layout, which ran on the RTL before
the link transmitter counted its set bits with one function. Both soaks gave
the same figures as on that earlier RTL. A Yosys
equivalence check of the transmitter found the counting change equal to the
RTL before it at 4, 16 and 24 qubits, and the link benches pass on it.

| Figure at 24 qubits | Target | Measured | Measured by |
|---|---|---|---|
| Last sample to conditional trigger, one and 24 channels | at most 32 cycles | a predicated `PLAY` at L + 26 and a `BRANCH` then `PLAY` at L + 29 fire on time; path 22 cycles, 10 cycles of margin | `make test-top_latency_24` |
| Across the link, 24 results of one cycle | at most 32 cycles more, 64 in all | packets of 16 and 8 results, the second header at L + 27 and its trailer at L + 32; a predicated `PLAY` at L + 46 and a `BRANCH` then `PLAY` at L + 49 fire on time for the second packet; path 29 cycles for one result, 42 for 24 and 56 for 48 in four packets | `make test-top_link_24_results_24`, `make test-top_link_latency_24` |
| Local results at the peak rate, 24 channels, both contexts, 72-cycle windows, with a link peer | no local result lost while the ring has space | all 2,304 local results on the ring | `make test-top_record_rate_24` |
| One channel flooding refused acquires beside 23 channels at the full rate | no record of the 23 lost, the flooding channel's losses counted | all 1,104 results of the other channels on the ring in window order; the flooding channel's 16 refused results on the ring, its 1,920 late acquires counted | `make test-top_flood_refused_24` |
| Short window ending inside a long one | results in window order | the wait on the short window filled only after the long window's result | `make test-top_short_in_long_24` |
| Robustness at 24 qubits, single chip, the faults of `make soak` | zero hangs, zero unflagged results | over 810,556 cycles, 46,903 triggers and 45,182 results, with 197 early or late syncs and 387 glitches: zero hangs and zero unflagged results, only the three broken sequencers halted, and the 1,155 error records equal the model's count | `make soak SOAK_QUBITS=24` |
| Robustness at 24 qubits, full chip to drive-only chip, the faults of `make soak-two` | zero hangs, zero unflagged results | over 1,019,275 cycles and 38,171 packets (35 lost, 33 corrupted), 54,888 local and 54,796 remote results on the rings, and 109,976 branch decisions: zero hangs and zero unflagged results, only the six broken sequencers halted | `make soak-two SOAK_QUBITS=24` |
| Full chip timing at the slow corner before placement, 24 qubits | no negative slack at 3.0 ns | on the present RTL: 6,240,973 cells, 1,129,789.4 um² with macros, worst setup slack 293.9 ps between flops (the timebase's decided sync load into the next timestamp input of the 48 event queues), no failing endpoint; synthesis 51 min, timing 9 min | `make synth-full_q24` |
| Drive-only chip timing at the slow corner before placement, 24 qubits | no negative slack at 3.0 ns | on the present RTL: 1,628,423 cells, 534,270.5 um² with macros, worst setup slack 564.8 ps between flops (inside a sequencer), no failing endpoint; synthesis 24 min, timing 6 min | `make synth-drive_q24` |
| Units at 24 qubits, slow corner before placement | no negative slack at 3.0 ns | link transmitter 13,366 cells and 925.3 ps, barrier 36,895 cells and 1,261.7 ps, error collector of 104 sources 38,734 cells and 1,083.3 ps, wait unit of 52 bus slots 11,889 cells and 1,200.1 ps | `make synth-unit UNIT=... SYNTH_QUBITS=24` |
| Layout at 3.0 ns of the units whose parameters differ at 24 qubits, both corners | every net routed, no router violation, no negative setup slack at WC or hold slack at BC and WC | on the format-2 RTL, every net routed and no violation: wait unit 14,452 cells at 17.4 %, setup 526.2 ps at WC, hold 10.4 ps at BC and 47.0 ps at WC; link receiver 16,173 cells, 1,449.8, 9.6 and 54.3 ps; link transmitter 18,838 cells, 591.0, 11.8 and 41.6 ps; global registers 3,728 cells, 841.8, 11.7 and 27.1 ps; router registers 9,166 cells, 1,074.7, 12.0 and 31.3 ps; host 15,335 cells at 6.1 %, 634.1, 10.9 and 79.0 ps; parity unit 16,284 cells at 7.9 %, 87.3, 14.0 and 66.9 ps. The link registers passed in an earlier run (2,097 cells, 1,637.2, 10.7 and 24.8 ps), and the NCO channel's RTL does not depend on the size, so its 16-qubit row holds. The barrier, the reduced router and the error collector miss; see Known issues | `make pnr UNIT=... PNR_QUBITS=24` |

## The lookup-table decoder

The specification of format version 3 in [doc/interface.rst](doc/interface.rst)
(Lookup-table decoder) gives two decoders behind the router. Each takes a
10-bit syndrome from up to ten results with the serial of its `ARM_DECODE`,
looks it up in a table of 1,024 entries that the host loads, and puts a {Z, X}
correction pair for every sequencer on a bus slot of its own, three cycles
after the last result. In difference mode the table is indexed by detection
events against a reference that each decode moves to the syndrome the
correction will leave. [doc/decoder.rst](doc/decoder.rst) describes the unit.

The unit `krk_decoder`, with its correction and flip tables on one
`fakeram7_256x256` and one `fakeram_256x64`, is built, linted in every file
list and tested alone. It is not yet instantiated in the router, so the
chips of this tree are still format version 2 and have no decoder, no
`ARM_DECODE`, no serial on `ARM_PARITY`, no decoder registers and no decode
record (see Known issues).

| Figure of the decoder unit | Target | Measured | Measured by |
|---|---|---|---|
| Closed loop on a distance-3 surface-code patch, difference mode | | every single X, Z and Y data error corrected exactly once and every measurement error undone in the next round, erased rounds covered by the next decode, then 400 random events, at 16 and 24 qubits | `make test-decoder_loop test-decoder_loop_q24` |
| Decode rules and table against the model | | every output in every cycle equal to the model over the directed rules, all 1,024 entries written and read back, and 150,000 random cycles at 4, 16 and 24 qubits | `make test-decoder_rules test-decoder_table test-decoder_random` and their `_q24` and `_q4` forms |
| Proof at two channels | | at most one slot per arm, only from the current arm, never before every enabled source delivered, the syndrome equal to the first qualifying results, and a slot exactly three cycles after the last one unless cancelled, by BMC to depth 12 (11 for the slot fields and the table port); induction does not close | `make formal-decoder` |
| Unit timing at the slow corner before placement | no negative slack at 3.0 ns | 14,315 cells, 5,108.7 um² with macros, worst slack 1,317.4 ps; at 24 qubits 20,146 cells and 1,244.1 ps | `make synth-unit UNIT=krk_decoder`, `make synth-unit UNIT=krk_decoder SYNTH_QUBITS=24` |

## Running

```
make lint      # Verilator -Wall and slang on the four builds, Verible format check
make test      # unit and top-level tests, closing with "N passed, N failed"
make coverage  # line, branch and cover-point coverage of rtl/ from the data make test left
make elab      # Yosys read_slang of the four builds: no latch, loop, undriven or multiply driven net
make mutants   # the deliberate one-line faults of dv/mutants.tsv against their catching tests
make formal    # SymbiYosys proofs of the event queue, router, integrator, record path, DMA engine and decoder
make accuracy  # 200,000 readout shots against the float64 model
make sfdr      # NCO spurious-free dynamic range at twelve frequency words
make soak      # the long robustness soak, outside make test
make soak-two  # the long two-chip robustness soak with link faults, outside make test
make mutant-equiv ID=M027              # the eqy proof of the surviving mutant
make synth-unit UNIT=krk_event_queue   # synthesis and slow-corner timing of one unit
make synth     # the full chip, make synth-drive for the drive-only chip
make synth-timing UNIT=krk_qrs_top     # time the chip netlist already synthesized
make gls       # active_reset with netlists in the chip, in Verilator; GLS_CHIP=drive for the drive-only chip
make gls-x GLS_CHIP=drive              # the drive-only chip netlist from X through reset, in Icarus
make gls-x-units                       # the netlists of the full chip's own units from X, in Icarus
make gls-compare                       # the discriminator netlist beside its RTL, bit for bit
make pnr UNIT=krk_timebase             # layout of one unit at both corners, make pnr for every unit
```

CI runs `bash .ci/run`, which installs its packages and calls `make ci`
(`lint`, `test`, `coverage`, `elab`, `formal` and `mutants`). [doc/build.rst](doc/build.rst)
describes the targets and the test conventions, and
[doc/verification.rst](doc/verification.rst) gives the formal proofs with their
sizes and assumptions. The tools are Verilator 5, slang, Yosys with read_slang,
Verible, SymbiYosys, g++, Python 3 with NumPy and SciPy, and for synthesis the
OpenROAD flow scripts with the ASAP7 platform.

## Features

These work and are tested at the top level:

- Sample ingress per feedline with running DC removal, saturation and overrange
  taint, frozen-lane detection with round-robin frozen-lane records, and
  saturating error counters.
- NCO and mixer bank: sixteen 32-bit phase accumulators, six lane phases per
  cycle, 24-bit cosine and sine from a 2,048-segment quarter-wave table with
  first-order correction, complex mixing and the six-to-one sum into 29-bit
  samples, realigned at every timestamp load.
- Weighted integrators with 1,024 complex weights, 48-bit accumulators, two
  window contexts with exact booking, and an order store that keeps one result
  per window in window order, refused acquires included, and paces refused
  and retired results against credits from the record path. Acquires that a
  backward timestamp load leaves far ahead, also one taken after the load, are
  retired with a flagged result.
- Discriminators with shift, rounding and saturation, a 2 x 2 matrix, two
  boundaries, a margin erasure and double-buffered parameters.
- Result router with kept last results, four request slots per sequencer,
  not-before, alignment-epoch and load-count rules, and four owner-bound parity
  units.
- Sixteen sequencers with the whole instruction set of the specification,
  one instruction per cycle and two extra cycles for a taken branch,
  4,096-instruction memories with byte parity, halts of one sequencer on a
  broken instruction stream, and barriers with level-sensitive breaks and a
  timeout.
- Timed event queues of 16 entries with a next-deadline register, one-cycle
  insert, fire, periodic re-arm and cancel by identifier, late events
  dropped or fired flagged, and a due event that passes a late head that
  cannot leave.
- Timebase with a synchronous, deglitched sync input, alignment, expected-period
  alarm, realignment and missing-sync detection.
- Feedback link: a transmitter that packs up to sixteen exported results into a
  CRC-16 packet as soon as the port is free, and a receiver that checks framing,
  CRC and sequence numbers, releases a packet's results in one cycle and flags
  pending waits on a gap or on the transmitter drops that a header reports. Tested between a full chip and a drive-only chip.
- Record path and result DMA: local results at strict priority from ten staged
  per channel, enabled remote results and error records into a 128-record
  buffer, AXI4 INCR bursts of up to 16 beats with up to four outstanding,
  ring-phase bits, an overflow record that counts the drops on a full ring and
  in the record path and survives a ring set-up, a turn for the buffered
  records after an overflow record written alone, so that a ring freed one
  index at a time cannot hold them back, and a coalesced notification armed by
  the host.
- Capture buffer of 2,048 entries for a raw feedline or one channel's mixer
  output, started by a register write or by the next acquire of a channel.
- Host interface with the AXI4-Lite slave, the register bus, the global
  registers, timed starts, the interrupt and an error-record collector.

## Measured results

Each row says whether it was measured on the present RTL, on the format-2
RTL or on the release RTL before the size select. The layout figures are in Layout.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Last sample to conditional trigger, one and sixteen channels | at most 32 cycles | a predicated `PLAY` at L + 26 and a `BRANCH` then `PLAY` at L + 29 fire on time; measured path 22 cycles, 10 cycles of margin | `make test-top_latency` |
| Across the link, full chip to drive-only chip, sixteen channels | at most 32 cycles more, 64 in all | a predicated `PLAY` at L + 40 and a `BRANCH` then `PLAY` at L + 43 fire on time; measured path 29 cycles for one result, 36 for sixteen and 44 for thirty-two in two packets | `make test-top_link_latency` |
| Sequencer issue rate | | one instruction per cycle, a taken branch two more; loops of 1, 2 and 4 instructions take 3, 4 and 6 cycles | `make test-sequencer_full` |
| Local results at the peak rate, sixteen channels, both contexts, 48-cycle windows, with a link peer at 1.6 results per cycle | no local result lost while the ring has space | all 1,536 local results on the ring, the lost remote results equal to `RECORD_DROP_COUNT` | `make test-top_record_rate` |
| Local results at the peak rate with four refused acquires behind a window on every channel, a backward load retiring held acquires, random AXI4 stalls and a link peer | no local result lost while the ring has space | all 1,728 local results on the ring in window order per channel; the records dropped are error records only | `make test-top_record_paced` |
| AXI4 slave stalled for 10,000 cycles under full traffic | every loss reaches the ring | overflow records on the ring count the drops on the full ring and in the record path, and with the register counts add up to the results the model produced | `make test-top_record_stall` |
| NCO SFDR over 65,536 samples | at least 85 dBc | on the present RTL: lowest 150.2 dBc over 36 figures at twelve frequency words (cosine at 0x55555555, spur at DC); every cosine and sine of the 2^27 first-quadrant phases within 1.02 LSB of 24 bits | `make sfdr` |
| Integrated IQ against the float64 model, 200,000 shots | within 2 LSB | on the present RTL: largest error 0.502 LSB, rms 0.289 LSB, mean -0.000 LSB in I and +0.000 LSB in Q. All 200,000 results were taken from the host ring while the AXI4-Lite master stalled at random, in two testbench processes side by side (17 min 55 s beside layout runs) | `make accuracy ACCURACY_PARTS=2` |
| State agreement, 200,000 shots | at least 99.99 % | on the present RTL: 100.0000 % (200,000 of 200,000), no miss, and the erasure flag differs on 2 shots, each inside the tolerance of the float band edge. Same run as above | `make accuracy ACCURACY_PARTS=2` |
| Longest windows with loud tones, 1,024 shots | within 2 LSB | largest error 0.500 LSB, rms 0.289 LSB | `make test-accuracy_long` |
| Plain tones of 600 and 1,800 codes at eight round-grid frequency words (1/16, 1/32, 1/12 and k/48 of the sample rate), 1,024-cycle windows, constant full-scale and random weights, 768 results | within 2 LSB | largest error 0.789 LSB, at 1/32 under the constant weights | `make test-accuracy_round_grid` |
| Tones at fs/4, fs/8 and 3fs/8 with phase offsets of zero, the quarter turns and random, 2,880 results | within 2 LSB | largest error 0.946 LSB, at fs/4 with a random phase offset under the constant weights | `make test-accuracy_phase_grid` |
| Noiseless tones of 2,040 codes at eleven words, 2,816 results | within 2 LSB | largest error 1.099 LSB, at 3fs/8 under the constant weights; 312 float results saturate, and for them the clip flag and the saturated value are compared | `make test-accuracy_full_scale` |
| Detuned tones under weights that rotate every 2 to 16 cycles, clean and with noise, 2,560 results | within 2 LSB | largest error 0.871 LSB, a matched filter at fs/4 with a clean tone of 2,040 codes | `make test-accuracy_rotating` |
| Robustness, single chip: saturation bursts, frozen lanes, invalid gaps, glitched, early and late syncs with realignment, three broken instruction streams | zero hangs, zero unflagged results | over 790,684 cycles and 29,648 results, with 205 early or late syncs and 375 glitches: zero hangs and zero unflagged results, only the three broken sequencers halted, and the 827 error records collected equal the model's count. Run on the format-2 RTL, with the same figures as on the release RTL | `make soak` |
| Robustness, full chip to drive-only chip: saturation bursts, frozen lanes, invalid gaps, glitched, early and late syncs with realignment, link packet loss and bit flips at 1e-3 each, three broken instruction streams on each chip | zero hangs, zero unflagged results | over 994,408 cycles and 27,730 packets (27 lost, 25 corrupted), with 166 early or late syncs and 438 glitches, 32,941 local and 32,883 remote results and 1,552 error records on the rings, all as the models expect, and 68,909 branch decisions: zero hangs and zero unflagged results, and only the six broken sequencers halted. Run on the format-2 RTL, with the same figures as on the release RTL | `make soak-two` |
| Full-chip timing at the slow corner before placement | no negative slack at 3.0 ns | on the present RTL: 4,116,299 cells, 750,779.0 um² with macros, worst setup slack 449.4 ps between flops (the timebase's sync sample into the next timestamp input of the acquire queues), no failing endpoint; synthesis 37 min, timing 9 min beside the other chip syntheses | `make synth` |
| Drive-only chip timing at the slow corner before placement | no negative slack at 3.0 ns | on the present RTL: 1,066,661 cells, 353,815.1 um² with macros, worst setup slack 629.8 ps between flops (inside a sequencer), no failing endpoint | `make synth-drive` |
| Unit timing at the slow corner before placement | no negative slack at 3.0 ns | every unit has positive slack. On the present RTL: sine unit 13,545 cells and 1,135.7 ps, mixer 25,393 cells and 817.8 ps, NCO channel 90,586 cells and 701.5 ps, integrator 41,099 cells and 481.3 ps, its window context 17,969 cells and 447.4 ps, capture buffer 4,334 cells and 1,397.0 ps, timebase 6,135 cells and 1,475.2 ps. The flattened NCO and mixer bank was not synthesized again | `make synth-unit UNIT=...`, see [doc/synthesis.rst](doc/synthesis.rst) |
| Top-level test on netlists in Verilator, full chip | passes | on the present RTL: `active_reset` passes with the router (194,841 cells), the 16 discriminator (14,845 cells each) and the timebase (6,135 cells) netlists in the RTL full chip, with the project's flop and latch models in place of the platform's, 5,208 cycles and 6 triggers matched | `make gls` |
| Top-level test on netlists in Verilator, drive-only chip | passes | on the present RTL: `link_loss`, the active-reset loop across the link with a lost packet, passes with the router, link receiver (8,323 cells) and timebase netlists in the RTL drive-only chip beside an RTL full chip, 9,255 cycles with 11 packets received and the lost round flagged | `make gls GLS_CHIP=drive` |
| Whole chip netlists at four qubits in Verilator | passes | the drive-only chip netlist of the format-2 RTL (250,919 cells) passes `link_loss` beside an RTL full chip, 9,255 cycles with 11 packets and the lost round flagged; the full chip netlist (788,011 cells) passed `active_reset`, 5,208 cycles and 6 triggers matched, on an earlier format-2 RTL and was not run again | `make gls GLS_SCOPE=chip GLS_QUBITS=4 GLS_CHIP=drive`, `make gls GLS_SCOPE=chip GLS_QUBITS=4` |
| Whole chip netlists at four qubits from X in Icarus | every control output known after reset | known from the first reset cycle and for 200 cycles after it: the drive-only chip on the format-2 RTL, the full chip on an earlier format-2 RTL (7.7 GB to compile), not run again | `make gls-x GLS_QUBITS=4 GLS_CHIP=drive`, `make gls-x GLS_QUBITS=4` |
| Discriminator netlist beside its RTL | every output bit equal | 20,000 cycles and 9,965 results, every bit equal | `make gls-compare` |
| Drive-only chip netlist from X in Icarus | every control output known after reset | on the netlist (994,561 cells) of the format-2 RTL: known from the first reset cycle and for 200 cycles after it. Icarus took 10.0 GB to compile and 4.0 GB to run | `make gls-x GLS_CHIP=drive` |
| Netlists of the units only the full chip has, and the timebase, from X in Icarus | every control output known after reset | link transmitter, integrator, discriminator, ingress, capture and readout registers: every control output known from the first reset cycle, the capture buffer, the integrator (41,099 cells and its macro) and the timebase (6,135 cells, with loads, syncs and a missing sync after reset) again on the present RTL. The NCO and mixer bank passed on earlier RTL (801,141 cells) and was not run again since its change | `make gls-x-units`, `make gls-x-unit-krk_capture`, `make gls-x-unit-krk_integrator`, `make gls-x-unit-krk_timebase` |
| Layout of every unit at 3.0 ns, both corners | every net routed, no router violation, no negative setup slack at WC or hold slack at BC and WC | see Layout below | `make pnr UNIT=...` |
| Event queue proofs | | order, no double fire, no fire after cancel, no loss and a kept period proved by k-induction at depth 3 (4 entries, 12-bit time, both kinds); the resolution bound proved by k-induction at depth 4 for the trigger kind and by BMC at depth 18 for the acquire kind; 288 s beside three layout runs | `make formal-event-queue` |
| Router proof | | no lost or duplicated tag for local, remote and parity requests, parity arms only from the bound owner, no fill from a missing source, proved by k-induction at depth 3 (2 channels, 2 sequencers, 1 parity unit, 2 slots); 32 s | `make formal-router` |
| Integrator order store proof | | one result per acquire taken, in acquire order, refused and retired ones included, proved by k-induction at depth 2 (one channel, 8-entry store); 27 s | `make formal-integrator` |
| Timebase proof | | every load decided a cycle ahead (`LOAD_NOW`, alignment, realignment and their values) equal to the load that its cycle finds, and the timestamp counting up by one without a load, proved by k-induction at depth 3 with `sync_i` and the register port free; covers reach a `LOAD_NOW` in the cycle of an alignment and of a realignment; 4 s | `make formal-timebase` |
| Record path proof | | every staged result written once and in order per source, or counted as dropped, proved by k-induction at depth 4 (2 channels, ten staged records per channel, 8-record buffer); 31 s | `make formal-record-path` |
| DMA engine proof | | every record written to the ring once and in order or counted, every overflow record carrying the counts of its start, a lone overflow record waiting for enable, and the engine idle in the cycle after its last response, proved by k-induction at depth 4 (4-record buffer, bursts of up to 2, 2 outstanding, rings of 2 to 16 records); a buffered record written, dropped or cleared within 18 cycles, proved by k-induction at depth 20 (2-record buffer, slave wait of at most 1 cycle, no record path drops); 309 s for its tasks one after another on six cores; with record path drops, within 24 cycles, proved by k-induction at depth 26 (same sizes), 276 s in the `make formal` of the eight-job CI run | `make formal-dma-engine`, `make formal-dma-engine-drops` |
| Mutants | 30 faults, survivors killed or proved equivalent | 103 rows, 48 of them in control logic, ten drawn on the decoder's lines, four on the mended event queue's, four on the changed lines of the NCO channel, sine unit, integrator context and capture buffer, and two on the timebase's changed lines. 99 are killed by their catching tests, and M027, M069, M070 and M094 survive their tests and are proved equivalent by eqy. None is waived | `make mutants` in the six-job CI run below, `make mutant-equiv ID=M094` |
| Line and branch coverage of `rtl/` over every test | at least 90 % of lines and 90 % of branches, every cover point hit | on the present RTL: lines 100.0 % (4,183 of 4,183, of which 2,052 are the case lines of the generated sine table) and branches 99.4 % (3,342 of 3,360); lowest module `krk_discriminator` at 100.0 % and 87.5 %, whose two misses Verilator 5.052 does not count; all 178 cover points hit | `make coverage` in the six-job CI run below, see [doc/verification.rst](doc/verification.rst) |
| CI run on a fresh clone with an empty HOME | half an hour for lint, test, coverage, elab, formal and mutants on 8 cores, well under two hours on 2 | present RTL, six jobs pinned to six cores (`CI_JOBS=6 taskset -c 0-5`) beside the two-core run below: 73 min 23 s, `6 passed, 0 failed` (test 205 passed and 5 known, mutants 99 killed and 4 proved equivalent); lint 112 s, test 38 min 7 s, coverage 9 s, elab 111 s, formal 10 min 25 s, mutants 20 min 54 s. Two jobs pinned to the other two cores (`CI_JOBS=2 taskset -c 6,7`) in the same time: 155 min 35 s, `6 passed, 0 failed`, over the two-hour limit; lint 175 s, test 95 min 49 s, coverage 14 s, elab 164 s, formal 15 min 58 s, mutants 37 min 50 s. Neither ran on a quiet machine; see Known issues | `HOME= CI=true CI_JOBS=6 taskset -c 0-5 bash .ci/run`, `HOME= CI=true CI_JOBS=2 taskset -c 6,7 bash .ci/run` |

## Layout

Both chips are far above the 40,000 cells of one layout run, so `make pnr`
lays out the distinct units one at a time, each flattened at its chip
parameters, with the stock OpenROAD flow and the same `syn/config.mk` and
`syn/constraint.sdc` as synthesis. The record path, the router and the NCO
channel are past 40,000 cells alone and are laid out at reduced sizes (record
path with four channels, router with two sequencers and one parity unit, NCO
channel with two of its six lanes), the integrator by its window context, and
the error collector at the full chip's 70 sources. A unit passes when every net is
routed, the router leaves no violation, and no setup slack at WC and no hold
slack at BC or WC is negative at 3.0 ns. Runs with the reset timed also fail
a negative recovery or removal slack at either corner, or a missing one in a
unit that has flops with an asynchronous clear, and the table gives the worst
of each over both corners. Each figure below was measured by
`make pnr UNIT=` with the unit's name; [doc/synthesis.rst](doc/synthesis.rst)
(Layout) gives the full table. A few units take their own flow settings from
`syn/pnr.mk`, each with its reason: a lower utilization for units with many
pins for their cells, a 50 ps hold margin for the capture buffer and the
sequencer, whose macro clock pins end far from their flops, the platform's hold
buffers for the error collector, whose flops load from its ports, and a lower
placement density for the integrator and its window context. No unit needs an
ECO or a metal change. `syn/pnr_fastroute.tcl`, which set a global routing
layer adjustment of 12 % for an earlier capture buffer run, is no longer used
by the flow; it ran with `syn/pnr.mk` at commit b889571.

| Unit | Cells | Setup WC (ps) | Hold BC (ps) | Hold WC (ps) | Recovery (ps) | Removal (ps) | State | Measured by |
|---|---|---|---|---|---|---|---|---|
| `krk_timebase` | 6,778 | 1,206.8 | 7.1 | 32.5 | 1,637.8 | 32.5 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_timebase` |
| `krk_time_copy` | 357 | 1,960.2 | 62.2 | 27.2 | 2,098.2 | 38.0 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_time_copy` |
| `krk_link_regs` | 2,092 | 1,592.3 | 11.0 | 24.6 | 1,873.4 | 37.6 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_link_regs` |
| `krk_parity_unit` | 10,967 | 194.7 | 15.1 | 54.6 | 2,171.4 | 63.3 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_parity_unit` |
| `krk_sincos` | 12,799 | 900.2 | 11.1 | 46.2 | no clear | no clear | pass, every net routed, no violation, on the present RTL; it has no flop with an asynchronous clear, so it has no recovery or removal check | `make pnr UNIT=krk_sincos` |
| `krk_dma_regs` | 2,746 | 1,371.4 | 12.1 | 22.1 | 2,004.5 | 22.7 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_dma_regs` |
| `krk_ingress` | 6,786 | 467.3 | 7.9 | 29.6 | 1,856.2 | 39.5 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_ingress` |
| `krk_global_regs` | 3,375 | 904.6 | 11.7 | 21.0 | 1,869.8 | 26.9 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_global_regs` |
| `krk_link_tx` | 11,966 | 949.3 | 11.8 | 33.3 | | | not laid out again with the reset timed; before it: pass, every net routed, no violation | `make pnr UNIT=krk_link_tx` |
| `krk_dma_engine` | 9,682 and 2 `fakeregfile_128x64` | 366.2 | 11.4 | 34.3 | 2,044.1 | 51.2 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_dma_engine` |
| `krk_discriminator` | 18,706 | 759.1 | 12.9 | 53.4 | | | not laid out again with the reset timed; before it: pass, every net routed, no violation | `make pnr UNIT=krk_discriminator` |
| `krk_router_regs` | 6,373 | 1,262.5 | 12.2 | 23.8 | 2,108.6 | 23.8 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_router_regs` |
| `krk_link_rx` | 11,517 | 1,450.0 | 10.4 | 40.7 | 2,023.4 | 57.4 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_link_rx` |
| `krk_capture` | 11,121 and 2 `fakeram7_2048x39` | 373.2 | 41.3 | 135.1 | 1,742.6 | 166.4 | pass, every net routed, no violation, on the present RTL with the reset timed, at 14 % utilization | `make pnr UNIT=krk_capture` |
| `krk_host` | 12,532 | 608.1 | 8.7 | 69.5 | 1,425.6 | 118.0 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_host` |
| `krk_mixer` | 25,539 | 810.9 | 15.2 | 43.3 | 2,216.4 | 58.3 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_mixer` |
| `krk_readout_regs` | 45,357 | 1,133.5 | 6.0 | 65.9 | | | not laid out again with the reset timed; before it: pass, every net routed, no violation | `make pnr UNIT=krk_readout_regs` |
| `krk_record_path` | 36,771 at 4 channels | 1,180.7 | 11.8 | 65.7 | | | not laid out again with the reset timed; before it: pass, every net routed, no violation | `make pnr UNIT=krk_record_path` |
| `krk_event_queue` | 28,826 | 216.5 | 12.7 | 59.7 | 1,761.9 | 69.8 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_event_queue` |
| `krk_wait_unit` | 10,137 | 668.4 | 12.9 | 36.7 | 2,078.9 | 40.0 | pass, every net routed, no violation, on the present RTL with the reset timed | `make pnr UNIT=krk_wait_unit` |
| `krk_barrier` | 25,194 | 1,116.2 | 8.4 | 52.6 | | | not laid out again with the reset timed; before it: pass, every net routed, no violation, third attempt at 30 % utilization | `make pnr UNIT=krk_barrier` |
| `krk_nco_channel` | 25,663 at two lanes (90,586 at six in synthesis) | 823.4 | 9.0 | 42.6 | 2,162.2 | 54.5 | pass, every net routed, no violation, on the present RTL with the reset timed, at two of its six lanes | `make pnr UNIT=krk_nco_channel` |
| `krk_integrator` | 41,099 and 1 macro (synthesis, present RTL) |  |  |  | | | not run on the present RTL, whose integrator passes 40,000 cells, so its window context, which holds the changed multiply and accumulate, is laid out alone (next row); in the release: first attempt stopped by the machine's memory limit in detailed routing, second stopped after 1 h 36 min with 5,612 violations left by the first iteration of detailed routing; global routing again at the same settings left no overflow, with the cells packed into two thirds of the core, so a placement density of 0.45 is now set | `make pnr UNIT=krk_integrator` |
| `krk_integrator_context` | 20,035 | 293.3 | 11.1 | 51.3 | 2,167.8 | 57.6 | pass, every net routed, no violation, on the present RTL with the reset timed, at a placement density of 0.45 | `make pnr UNIT=krk_integrator_context` |
| `krk_sequencer` | 30,507 and 4 `fakeram7_2048x39` (layout, third attempt) | -31.8 | 10.5 | 126.0 | | | miss: the third run of the release met hold and missed setup at WC on the path from the constant `index_i` port, behind 22 hold buffers; two runs on the format-2 RTL with that port false-pathed were killed for lack of memory in detailed routing, with 118.2 ps of setup slack at WC after global routing | `make pnr UNIT=krk_sequencer` |
| `krk_error_collector` | 27,836 at 70 sources (synthesis) |  |  |  | | | miss after three attempts; first stopped in pin placement (4,483 pins at 40 %), second, at 30 %, stopped in clock tree synthesis when hold repair reached its limit of 17,804 `BUFx2` cells with -132.5 ps left at WC on `staged_q[217]`, behind an input port; third, with the platform's hold buffers allowed, closed hold at clock tree synthesis with 7,805 hold buffers and no setup violation, but the first iteration of detailed routing left 14,281 violations at 13 GB, and the run was stopped in the second; a fourth, on a larger core at 24 % utilization and density 0.45, is set and was not run, because it needs about 15 GB | `make pnr UNIT=krk_error_collector` |
| `krk_router` | 333,455 at full size, 40,864 at 2 sequencers and 1 parity unit (synthesis) |  |  |  | | | not run: its 8,084 pins need a core of 13 % utilization (set in `syn/pnr.mk`) and its cells pass the size of one run, so it needs the machine alone | `make pnr UNIT=krk_router` |

## Limits of the specification

The record path loses no local result while the ring has space. A local
result is still dropped, counted in `RECORD_DROP_COUNT` and reported in the
next overflow record, when the AXI4 slave stays below the local result rate on
average, or when refused and retired results sent ahead of windows exceed on
average the record rate that the slave leaves spare. No finite staging absorbs
either, so the host must keep up.

At 24 qubits a link packet carries 16 results, so a result of a channel above
the sixteen lowest can wait up to 30 cycles for its packet. Refused and
retired results, which the integrator paces at ten cycles, can then overflow
a channel's transmit queue of two while more than 16 channels send. Such a
result is dropped, counted and reported, and the receiver's waits see the
gap.

## Known issues

Each line is a target not yet met or run, or a weakness found by a test, a
probe or by reading.

- CI on two cores took 155 min 35 s on the present tree, over the two-hour
  limit, in a run pinned to two cores while a six-job CI run used the other
  six. The same check on a quiet machine took 84 min 36 s before the load and
  sync-load tests were added. No quiet two-core run of the present tree was
  made, so whether it fits two hours is not known.
- `timebase_write_cycle` fails, listed in `dv/known_issues.txt`. A
  `LOAD_VALUE` write that is in force from the cycle that accepts an aligning
  pulse gives TS(e) the old value and E the new one, so the next pulse on time
  raises an alarm. A `SYNC_PERIOD` written after an alignment with a period of
  zero counts a missing sync in its first cycle in force, although the
  timestamp has not passed E + `SYNC_PERIOD`/2. The specification takes one
  value of each register for the whole cycle. In those two cycles the model of
  the timebase testbench follows the RTL, so the test `timebase` does not
  check them.
- `top_sync_due_missing` and `top_sync_due_missing_24` fail, listed in
  `dv/known_issues.txt`. A realigning pulse whose edge is at E + 98, with
  `SYNC_PERIOD` 200 and `SYNC_WIDTH` 4, is accepted in the first cycle whose
  timestamp is past E + `SYNC_PERIOD`/2. The chip counts a missing sync as
  well, moves E on by a period and realigns to that E, where the test expects
  no missing sync and a realignment to E. The specification's Sync section
  does not say exactly which cycle accepts a pulse, so the two readings differ
  by one cycle, and the specification must settle it.
- `top_sync_due_alarm_time` and `top_sync_due_alarm_time_24` fail, listed in
  `dv/known_issues.txt`. The error record of a sync alarm with `REALIGN` set
  carries the timestamp that the realignment loads, where the test expects the
  timestamp of the cycle that accepted the pulse, before the load. The ring
  checker's tolerance of 24 cycles hides the difference except on large jumps.
- The timebase's loads are decided a cycle ahead, but no test writes
  `SYNC_ARM`, `REALIGN`, `LOAD_VALUE` or `SYNC_PERIOD` at the top level in the
  cycle in which a sync load is decided, and no top-level test meets a
  `LOAD_NOW` with a realignment. The timebase unit testbench places those
  writes at every cycle around an accept, and `make formal-timebase` proves
  the decisions equal to those of the load cycle.
- The capture buffer ignores a start bit in the write that clears its
  software reset, while the reference model starts a capture there. The
  specification says only that a start in the write that sets the software
  reset is ignored. No test writes such a start.
- A change of a running capture's source between a raw feedline and a channel
  moves the time base of the later entries by the mixer's delay line, so entry
  n no longer holds port cycle `START_TIME` + n. The specification does not
  cover a source change in mid-capture.
- The lookup-table decoder is not yet part of the chips. The unit, its
  tables, its bench, its proof and its synthesis are done, but the router
  does not instantiate it, the bus and wait units have no decoder slots, and
  the sequencer, the parity units, the router registers, the host window of
  the tables, the record path and the link are still format version 2. So
  `ARM_DECODE`, `ARM` of kind 3, the serial of `ARM_PARITY`, the decode record,
  version 3 and every top-level decoder test (the closed loop with its
  latency of L + 28 and L + 31, across the link, the refused source writes of
  design review row DRD-4, resets and timeouts) are not built. The register
  header, the assembler, the record decoder and the reference model of the
  chips have no decoder yet, and the decoder has not been laid out.
- Two of the decoder's mutant rows (M087 and M095) fall on lines of the
  decoder's simulation-only checker, because the draw does not leave out the
  code under `ifndef SYNTHESIS`, so they test the checker rather than the
  design. They stay in the table as drawn.
- Before placement one `BUFx2` drives the timebase's next timestamp into
  every event queue of a chip, with about 740 ps of slew into the 32 queues of
  the full chip. That net carries the worst path of the full chip at 16 and at
  24 qubits (`make synth`, `make synth-full_q24`), and it has not been laid out
  as part of a chip.
- Layout with the reset timed, which checks the recovery and removal of every
  clear at both corners, ran on the present RTL for 18 of the 27 entries
  of `PNR_UNITS`, and each of them passes (Layout). They include every unit
  whose RTL changed since the format-2 release: the sine unit, the mixer, the
  integrator's window context, the NCO channel at two lanes, the capture
  buffer, the event queue and the timebase. The whole integrator and the whole NCO channel
  pass the 40,000 cells of one run and were not laid out. The other units were not laid
  out again, so their layouts, which ran with a false path from `rst_ni`,
  check no recovery or removal. Before the reset was timed, layout passed on
  22 of the 26 entries, laid out on the release RTL, and four missed. The sequencer's best complete run, its third,
  met hold and missed setup at WC by 31.8 ps on the path from its constant
  `index_i` port, behind 22 hold buffers. That port now has a false path in
  the sequencer's own constraints (`syn/constraint_sequencer.sdc`, with its
  reason), and both runs with it on the format-2 RTL were killed by the kernel
  for lack of memory in detailed routing, at 12.5 and 14.7 GB beside another
  layout, after hold closed at clock tree synthesis and with 118.2 ps of
  setup slack at WC after global routing. The integrator needs the machine
  alone and was not run again (placement density 0.45 set). The error
  collector's third run left 14,281 router violations after the first
  iteration of detailed routing at 13 GB, and its next run on a larger core
  (24 % utilization, density 0.45, set in `syn/pnr.mk`) needs about 15 GB and
  was not started. The router at its reduced size was never run, because its
  8,084 pins need a core of 13 % utilization and its 40,864 cells pass the
  size of one run, so it needs the machine alone or a smaller reduced size.
  Detailed routing takes 3 to 15 GB per unit on this machine of 24 GB, which
  limits the runs more than the two slots do.
- The release of the chip reset is timed only unit by unit. Each unit laid
  out alone times the recovery and removal of its clears from the reset input
  delay of `syn/constraint.sdc`, but no chip is laid out, so the reset tree
  of a whole chip, from the reset synchronizer to about 60,000 asynchronously
  reset flop bits in the full chip and 34,000 in the drive-only chip, is
  timed by no run. Synthesis timing leaves recovery and removal out, because
  the reset nets are not buffered before placement.
- Both soaks, the whole-chip netlist runs at four qubits and the drive-only
  chip's X check were run on the format-2 RTL and not repeated on the present
  RTL, which changes the NCO, the mixer, the integrator's products, the
  capture buffer, the event queue and the timebase. The gate-level top-level
  runs at 16 qubits (`make gls`, `make gls GLS_CHIP=drive`) and the X checks
  of the capture buffer, the integrator and the timebase were run again. The
  event queue's netlist and the NCO and mixer bank's were not checked from X
  on the present RTL.
- The NCO bank test (`nco_mixer`) compares every output with a bit-exact model
  and meets every table segment at 300 or more distinct lane phases, but a
  slope fault confined to one segment moves only about 2.5 % of its phases,
  so it is caught by chance rather than for certain. The SFDR sweep
  (`nco_sfdr`, `make sfdr`) compares 2^22 phases with the same model.
- The chip reference model checks the reported I and Q of a window against
  one tolerance, the larger of the two that the specification's error terms
  give, so the smaller of the two is not checked at its own bound.
- In the chip reference model a due trigger that passes a late head does not
  delay that head when the event that passes ends its own chain. No test
  reaches the case.
- At 16 qubits the gate-level top-level test has run only with unit netlists
  inside the RTL chips (router, discriminators, link receiver and timebase).
  The whole drive-only chip netlist (about a million cells) ran out of memory
  in its hierarchical verilation beside layout runs, the whole full chip
  netlist was not run in Verilator, and it needs about 30 GB in Icarus. The
  drive-only chip netlist of the format-2 RTL passes the X check from X in
  Icarus (`make gls-x GLS_CHIP=drive`, 10.0 GB). The units that only the
  full chip has pass the X check one by one (`make gls-x-units`), on the
  release RTL. At the reduced size of four qubits the drive-only chip netlist
  of the format-2 RTL (250,919 cells) passes `link_loss` in Verilator and the X
  check in Icarus, and the full chip netlist (788,011 cells) passed
  `active_reset` and the X check on an earlier format-2 RTL, before the
  barrier's padded tree, the transmitter's 16-channel packets, the NCO select
  and the router's timestamp copies, and was not run again
  (doc/build.rst, Gate-level simulation).
- Verilator 5.052 simulates the sequential primitives of the ASAP7 cell models
  out of order (a value can pass two flops at one edge), so the Verilator
  gate-level runs use the flop and latch models of `dv/gls`, which follow the
  cells' Liberty functions. Gate-level passes of earlier releases were made
  with the platform models and carry less weight.
- The ten-record staging doubles the record path. A staging pool shared
  between channels would be much smaller and is not designed.
- Neither soak fills a ring, so both write no overflow record and do not reach
  the DMA engine's turn for buffered records behind one. Their figures are the
  same with and without that change.
- The acquire queue's resolution bound is proved only to depth 18 (BMC),
  which covers events that fall due in the first five cycles. The trigger
  queue's bound is proved by k-induction. For the acquire kind the induction
  does not close, because a periodic acquire that leaves late can be placed
  again already late, and the harness's wait budget does not bound how long
  such re-arms hold a staged push.
- The DMA engine's record bound (a buffered record written, dropped or cleared
  within 18 cycles of entering the buffer, or 24 cycles while the record path
  drops) is proved only at a 2-record buffer and for a slave that waits at
  most one cycle.
- The specification's bound of 10 cycles on the oldest buffered record, under
  a slave that accepts every address at once and a ring with space, is worked
  out by hand and not checked at the top. `top_dma_drop_turns` checks the
  bound in bursts with the ring freed one index at a time. A second scenario
  written for the cycle bound kept four bursts outstanding most of the time,
  never met the slave conditions and was not landed.
- Verilator 5.052 does not count the first arm of an `if` that ends in a
  `return` inside a function, so eight branches read as missed, and its line
  coverage counts only procedural lines.
- A host register access reaches a unit at the earliest two cycles after a
  software reset bit clears, so the first-cycle register access of the reset
  tests is the first the host can make. The reference model performs the
  ingress, NCO, readout and capture writes and `QUEUE_CANCEL` at the cycles
  that the specification gives, but it applies the instruction memory, weight
  and DMA writes at their response, and it does not delay a write that waits
  behind a read. No test that the model times overlaps a write with a read.
- A start pulse that reaches a sequencer in the two cycles after its
  `SOFT_RESET` bit clears is lost, and its `START_MASK` bit is cleared with no
  record, as specified. Write `START_MASK` after the response of the releasing
  write.
- The model applies a program's `CANCEL` at its issue, while the sequencer
  makes it wait for its push buffers, so the tests keep cancels away from the
  cycle before a fire. The model fails a test, as undecided, when a `QUEUE_CANCEL` reaches
  the queues within eight cycles of a program `CANCEL` of the same sequencer
  or meets a push or fire that the model knows only to a range of cycles.
- The model keeps a range of issue cycles for a barrier release, and for the
  push after a full queue only where an earlier issue was known to a range, and the link port check keeps a slack of 4 cycles
  around resets. The first instruction after a start is expected in exactly
  one cycle, and a late trigger or acquire in exactly one cycle when its
  issue is known.
- The model knows the integrator's take and leave cycles only to within three
  cycles, gives a window whose opening sample is uncertain an opening slack of
  8 cycles, and matches a record's timestamp to within 24 cycles, or up to
  2,000 cycles late in the ring checks, where records wait for the DMA engine. It fails
  a test as undecided when a `QUEUE_FLUSH` meets events in a push buffer.
- The clock gates that doc/synthesis.rst (Area) measured for the error
  collector, the readout registers and the record path are not in the RTL.
- Layout at 24 qubits (`make pnr UNIT=... PNR_QUBITS=24`) passed on nine of
  the twelve units whose parameters differ, seven of them on the format-2 RTL
  (see The 24-qubit chip). The barrier's first attempt, at 20 %, closed
  hold at clock tree synthesis and was stopped unfinished in the first
  iteration of detailed routing, with 8,005 violations at 70 % of it and
  14.3 GB. The router at its reduced size (11,804 pins, 59,515 cells)
  and the error collector of 104 sources (6,557 pins) were not run. The link
  registers' pass is of an earlier run whose log was lost with the machine.
  The record path is laid out at four channels at either size, the same RTL,
  and the readout registers' reduced size is the 16-channel block.
  Every layout at 24 qubits ran with a false path from `rst_ni`, so none of
  them checks recovery or removal.
- In the two-chip soak the full chip's converter faults start about a
  thousand cycles before the soak's own ring is enabled, so error records
  raised in between are not written and are excused (3 at 24 qubits in `make
  soak-two SOAK_QUBITS=24`). With any record excused, the ring check skips its
  `DROP_COUNT` and overflow checks on that ring. Drawing the faults after the
  ring set-up changes the soak's random stream and was not done.
- The two-core CI run shared its two cores with layout and gate-level runs,
  so its time is that of a busy machine, not of a quiet one.
