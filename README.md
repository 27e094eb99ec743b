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
tests check. The register header for software is [sw/krk_regs.h](sw/krk_regs.h).
The design review and the test that covers each finding are in
[doc/design_review.rst](doc/design_review.rst).

## Builds

| Build | Top | File list |
|---|---|---|
| Full chip | `krk_qrs_top` | `rtl/krk_full.f` |
| Drive-only chip | `krk_qrs_drive_top` | `rtl/krk_drive.f` |

Both builds come from one source tree. The drive-only chip has the sixteen
sequencers, their trigger queues, the router, the link receiver, the record
path with the result DMA and the host interface, and no readout path, link
transmitter or capture buffer.

## Running

```
make lint      # Verilator -Wall and slang on both builds, Verible format check
make test      # unit and top-level tests, closing with "N passed, N failed"
make coverage  # line, branch and cover-point coverage of rtl/ from the data make test left
make elab      # Yosys read_slang of both builds: no latch, loop, undriven or multiply driven net
make mutants   # the deliberate one-line faults of dv/mutants.tsv against their catching tests
make formal    # SymbiYosys proofs of the event queue, router, integrator and record path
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
  cycle, a quarter-wave sine table with first-order correction, complex mixing
  and the six-to-one sum, realigned at every timestamp load.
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
  insert, fire, periodic re-arm and cancel by identifier, and late events
  dropped or fired flagged.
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
  in the record path, and a coalesced notification armed by the host.
- Capture buffer of 2,048 entries for a raw feedline or one channel's mixer
  output, started by a register write or by the next acquire of a channel.
- Host interface with the AXI4-Lite slave, the register bus, the global
  registers, timed starts, the interrupt and an error-record collector.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Last sample to conditional trigger, one and sixteen channels | at most 32 cycles | a predicated `PLAY` at L + 26 and a `BRANCH` then `PLAY` at L + 29 fire on time; measured path 22 cycles, 10 cycles of margin | `make test-top_latency` |
| Across the link, full chip to drive-only chip, sixteen channels | at most 32 cycles more, 64 in all | a predicated `PLAY` at L + 40 and a `BRANCH` then `PLAY` at L + 43 fire on time; measured path 29 cycles for one result, 36 for sixteen and 44 for thirty-two in two packets | `make test-top_link_latency` |
| Sequencer issue rate | | one instruction per cycle, a taken branch two more; loops of 1, 2 and 4 instructions take 3, 4 and 6 cycles | `make test-sequencer_full` |
| Local results at the peak rate, sixteen channels, both contexts, 48-cycle windows, with a link peer at 1.6 results per cycle | no local result lost while the ring has space | all 1,536 local results on the ring, the lost remote results equal to `RECORD_DROP_COUNT` | `make test-top_record_rate` |
| Local results at the peak rate with four refused acquires behind a window on every channel, a backward load retiring held acquires, random AXI4 stalls and a link peer | no local result lost while the ring has space | all 1,728 local results on the ring in window order per channel; the records dropped are error records only | `make test-top_record_paced` |
| AXI4 slave stalled for 10,000 cycles under full traffic | every loss reaches the ring | overflow records on the ring count the drops on the full ring and in the record path, and with the register counts add up to the results the model produced | `make test-top_record_stall` |
| NCO SFDR over 65,536 samples | at least 85 dBc | lowest 95.5 dBc over twelve frequency words (sine at fs/6) | `make sfdr` |
| Integrated IQ against the float64 model, 200,000 shots | within 2 LSB | largest error 0.891 LSB, rms 0.299 LSB, mean below 0.001 LSB; all 200,000 results taken from the host ring while the AXI4-Lite master stalls at random | `make accuracy` |
| State agreement, 200,000 shots | at least 99.99 % | 100.0000 % (200,000 of 200,000), no miss | `make accuracy` |
| Longest windows with loud tones, 1,024 shots | within 2 LSB | largest error 1.597 LSB, rms 0.379 LSB | `make test-accuracy_long` |
| Robustness, single chip: saturation bursts, frozen lanes, invalid gaps, glitched, early and late syncs with realignment, three broken instruction streams | zero hangs, zero unflagged results | over 790,684 cycles and 29,648 results, with 205 early or late syncs and 375 glitches: zero hangs and zero unflagged results, only the three broken sequencers halted, and the error records collected equal the model's count | `make soak` |
| Robustness, full chip to drive-only chip: saturation bursts, frozen lanes, invalid gaps, glitched, early and late syncs with realignment, link packet loss and bit flips at 1e-3 each, three broken instruction streams on each chip | zero hangs, zero unflagged results | over 993,296 cycles and 27,730 packets (27 lost, 25 corrupted), with 185 early or late syncs and 427 glitches, 32,941 local and 32,883 remote results and 1,437 error records on the rings, all as the models expect, and 68,909 branch decisions: zero hangs and zero unflagged results, and only the six broken sequencers halted | `make soak-two` |
| Full-chip timing at the slow corner before placement | no negative slack at 3.0 ns | on the RTL before this release's changes: 3,051,713 cells, 634,096.3 um² with macros; worst setup slack 476.3 ps (converter input into the ingress), 607.3 ps between flops, no failing endpoint | `make synth` |
| Drive-only chip timing at the slow corner before placement | no negative slack at 3.0 ns | 992,000 cells, 345,359.6 um² with macros, on the RTL with this release's record path, link and collector changes (965,335 cells before them); worst setup slack 609.5 ps, between flops, no failing endpoint | `make synth-drive` |
| Unit timing at the slow corner before placement | no negative slack at 3.0 ns | every unit has positive slack; the least is 538.1 ps in the flattened NCO and mixer bank (earlier RTL) and 546.6 ps in the integrator, from its `prior_tag_i` port, among the units run on the current RTL | `make synth-unit UNIT=...`, see [doc/synthesis.rst](doc/synthesis.rst) |
| Top-level test on netlists in Verilator, full chip | passes | `active_reset` passes with the router (206,939 cells) and timebase netlists in the RTL chip; with the 16 discriminator netlists added it fails, every result wait ending by timeout, because Verilator simulates the cell models wrongly (see known issues) | `make gls GLS_UNITS="krk_router krk_timebase"`, `make gls` |
| Top-level test on netlists in Verilator, drive-only chip | passes | `link_loss`, the active-reset loop across the link with a lost packet, passes with the router, link receiver and timebase netlists in the RTL drive-only chip beside an RTL full chip | `make gls GLS_CHIP=drive` |
| Drive-only chip netlist from X in Icarus, 965,335 cells (RTL before the record path and link changes) | every control output known after reset | known from the first reset cycle and for 200 cycles after it; Icarus took 9.7 GB to compile and 3.9 GB to run | `make gls-x GLS_CHIP=drive` |
| Layout of `krk_timebase` at 3.0 ns, both corners | every net routed, no router violation, no negative setup slack at WC or hold slack at BC and WC | 7,048 cells, 988.6 um², 43.7 % utilization; setup 889.4 ps at WC, hold 6.9 ps at BC and 41.5 ps at WC; no violation, no unrouted net | `make pnr UNIT=krk_timebase` |
| Layout of `krk_link_regs` at 3.0 ns, both corners | as above | 1,718 cells, 239.9 um², 21.7 % utilization; setup 1,652.6 ps at WC, hold 9.7 ps at BC and 25.1 ps at WC; no violation, no unrouted net | `make pnr UNIT=krk_link_regs` |
| Layout of `krk_parity_unit` at 3.0 ns, both corners | as above | 10,961 cells, 1,127.0 um², 12.7 % utilization; setup 197.6 ps at WC, hold 12.4 ps at BC and 55.9 ps at WC; no violation, no unrouted net | `make pnr UNIT=krk_parity_unit` |
| Layout of `krk_event_queue` at 3.0 ns, both corners, without the hold margin | as above | 22,549 cells, 3,104.5 um², 40.9 % utilization; setup 324.5 ps at WC, hold -0.6 ps at BC and 37.9 ps at WC, so the target is not met; no violation, no unrouted net | `make pnr UNIT=krk_event_queue HOLD_SLACK_MARGIN=0` |
| Layout of `krk_global_regs` at 3.0 ns, both corners | as above | 2,820 cells, 416.9 um², 22.8 % utilization; setup 830.3 ps at WC, hold -4.8 ps at BC and 8.2 ps at WC, so the target is not met; no violation, no unrouted net | `make pnr UNIT=krk_global_regs` |
| Layout of `krk_dma_engine` at 3.0 ns, both corners, RTL before the overflow change | as above | 6,338 cells and 2 `fakeregfile_128x64`, 1,399.3 um²; setup 976.6 ps at WC, hold -15.1 ps at BC and -0.6 ps at WC, so the target is not met; no violation, no unrouted net | `make pnr UNIT=krk_dma_engine` |
| Event queue proofs | | order, no double fire, no fire after cancel, no loss and a kept period proved by k-induction at depth 3 (4 entries, 12-bit time, both kinds); a resolution bound by BMC at depth 18; 198 s on two cores | `make formal-event-queue` |
| Router proof | | no lost or duplicated tag for local, remote and parity requests, parity arms only from the bound owner, no fill from a missing source, proved by k-induction at depth 3 (2 channels, 2 sequencers, 1 parity unit, 2 slots); 32 s | `make formal-router` |
| Integrator order store proof | | one result per acquire taken, in acquire order, refused and retired ones included, proved by k-induction at depth 2 (one channel, 8-entry store); 27 s | `make formal-integrator` |
| Record path proof | | every staged result written once and in order per source, or counted as dropped, proved by k-induction at depth 4 (2 channels, ten staged records per channel, 8-record buffer); 31 s | `make formal-record-path` |
| Mutants | 30 faults, survivors killed or proved equivalent | 65 rows, 32 of them in control logic. 64 are killed by their catching tests, and M027 survives its test and is proved equivalent by eqy. None is waived | `make mutants`, `make mutant-equiv ID=M027` |
| Line and branch coverage of `rtl/` over the counted tests | at least 90 % of lines and 90 % of branches, every cover point hit | lines 99.8 % (2,130 of 2,135) and branches 98.4 % (1,393 of 1,415); per folder at least 99.5 % of lines and 98.3 % of branches, lowest module `krk_nco_mixer` at 71.4 % and 79.2 %; 105 of 119 cover points hit, the other 14 listed in `dv/coverage_known_misses.txt`, so the cover-point target is not met | `make coverage`, see [doc/verification.rst](doc/verification.rst) |
| CI run on a fresh clone with an empty HOME | half an hour for lint, test, coverage, elab, formal and mutants on 8 cores | 8 cores: 21 min 36 s in all, `6 passed, 0 failed` (test 83 passed, mutants 65 passed); lint 55 s, test 6 min 49 s, coverage under 5 s, elab 40 s, formal 36 s, mutants 12 min 27 s; a layout run shared the machine. 2 cores: not measured with these targets; see [doc/build.rst](doc/build.rst) | `bash .ci/run` |

## Known issues

Each line is a feature not yet built, a target not yet met or run, or a
weakness found by a test, a probe or by reading. Release 1.0 is not declared
while layout has not run on every unit.

- `make pnr` has laid out six of the 25 units in the layout rows above, on
  the RTL as it stood at the start of this release's work. The timebase, the
  link registers and the parity unit pass. Three miss hold at the fast corner: the DMA engine
  by 15.1 ps into its record buffer macros after two attempts (the fix, a
  register in front of the macro pins, is not made), the global registers by
  4.8 ps after two attempts, and the event queue by 0.6 ps after one attempt
  without the hold margin that closed the same kind of path in the timebase.
  The other nineteen units and the router core have no layout figure,
  and the chips are timed before placement only. See
  [doc/synthesis.rst](doc/synthesis.rst) (Layout).
- The full chip was not synthesized again after the record path, integrator,
  link, ingress, collector, readout register and capture changes, so its cell
  count and slacks are those of the RTL before them. The record path alone
  grew from 41,877 to 92,903 cells with its ten-record staging. The drive-only
  chip was synthesized and timed again.
- The gate-level test has run only with unit netlists inside the RTL chips,
  never on a whole chip netlist, and the full chip netlist has not run from X,
  because Icarus needs about 30 GB for it. `make gls` fails on the full chip,
  because Verilator 5.052 simulates the ASAP7 cell models of the discriminator
  netlist wrongly. The same netlist passes its unit testbench with the cells'
  Liberty functions in their place. No RTL fault has been found. See
  [doc/build.rst](doc/build.rst) (Gate-level simulation).
- Cover points that no counted test hits are listed with their reasons in
  `dv/coverage_known_misses.txt`; `make coverage` reports them and fails on
  any other. Most are reached only by unit tests, whose benches do not carry
  the bound cover points.
- The `ingress`, `nco_mixer`, `nco_sfdr` and accuracy tests write no coverage
  data, so `krk_nco_mixer` reaches only 71.4 % of its lines, and Verilator
  line coverage counts only procedural lines.
- A local result can still be lost, counted in `RECORD_DROP_COUNT` and
  reported in the next overflow record, when the AXI4 slave stays below the
  local result rate on average, or when refused and retired results sent
  ahead of windows exceed on average the record rate that the slave leaves
  spare. No finite staging absorbs either.
- The ten-record staging doubles the record path. A staging pool shared
  between channels would be much smaller and is not designed.
- A write of the DMA's ring set-up registers clears a pending overflow count,
  so drops counted before it appear only in `DROP_COUNT` and
  `RECORD_DROP_COUNT`, never in an overflow record. Found by reading.
- A parity unit tests a member that enters in the cycle of a load with the
  member's load count before that load, while a kept result counts it. Found
  by reading, not tested.
- The DMA engine has no proof, so that a record in the buffer is written or
  counted in the overflow record is checked by the DMA tests only. The event
  queue's resolution bound is bounded (depth 18).
- The clock gates that doc/synthesis.rst (Area) measured for the error
  collector, the readout registers and the record path are not in the RTL.
- The CI time on two cores was not measured with the closure targets in CI.
  The last two-core measurement, of lint, test, elab and the per-unit
  mutants before this release, took 42 min 57 s.
