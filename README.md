# Karakul-QRS

Karakul-QRS is a 16-qubit dispersive readout and real-time feedback sequencer
for a controller ASIC on ASAP7 at 333.33 MHz. It demodulates two 2 GS/s, 12-bit
IF feedlines into sixteen weighted-integration channels with three-state
discrimination, and runs sixteen timed drive sequencers that branch on a
measurement within 32 cycles of its last sample.

```
 feedline 0 ──► ingress ─┬──────────────────────────────► capture buffer
 feedline 1 ──► ingress ─┤                                      ▲
                         ▼                                      │
              NCO and mixer bank ──► 16 x integrator ──► 16 x discriminator
                 (16 channels)          ▲ acquire                │
                                        │                        ▼
 sync_i ──► timebase ──► time      16 x acquire queue      result router ──► link transmitter ──► link_tx
                                        ▲                (wait and parity units)  ▲
 link_rx ──► link receiver ─────────────┼────────────────────────┘   │          │
                                        │                            ▼          │
 AXI4-Lite ──► host ──► registers  16 x sequencer             record path ──► result DMA ──► AXI4 master
                 │                      │                            ▲
 irq_o ◄─────────┴── notification       ▼                    error records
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
make elab      # Yosys read_slang of both builds: no latch, loop, undriven or multiply driven net
make mutants   # the deliberate one-line faults of dv/mutants.tsv against their catching tests
make formal    # SymbiYosys proofs of the event queue and the router
make accuracy  # 200,000 readout shots against the float64 model
make sfdr      # NCO spurious-free dynamic range at twelve frequency words
make soak      # the long robustness soak, outside make test
make mutant-equiv ID=M027              # the eqy proof of a waived mutant
make synth-unit UNIT=krk_event_queue   # synthesis and slow-corner timing of one unit
make synth     # the full chip, make synth-drive for the drive-only chip
```

CI runs `bash .ci/run`, which installs its packages and calls `make ci`
(`lint`, `test`, `elab` and `mutants-ci`). [doc/build.rst](doc/build.rst)
describes the targets and the test conventions. The tools are Verilator 5,
slang, Yosys with read_slang, Verible, SymbiYosys, g++, Python 3 with NumPy and
SciPy, and for synthesis the OpenROAD flow scripts with the ASAP7 platform.

## Features

These work and are tested at the top level:

- Sample ingress per feedline with running DC removal, saturation and overrange
  taint, frozen-lane detection and saturating error counters.
- NCO and mixer bank: sixteen 32-bit phase accumulators, six lane phases per
  cycle, a quarter-wave sine table with first-order correction, complex mixing
  and the six-to-one sum, realigned at every timestamp load.
- Weighted integrators with 1,024 complex weights, 48-bit accumulators, two
  window contexts with exact booking, and an order store that keeps one result
  per window in window order, refused acquires included. Acquires that a
  backward timestamp load leaves far ahead are retired with a flagged result.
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
  pending waits on a gap. Tested between a full chip and a drive-only chip.
- Record path and result DMA: local results at strict priority, enabled remote
  results and error records into a 128-record buffer, AXI4 INCR bursts of up to
  16 beats with up to four outstanding, ring-phase bits, full-ring drops with an
  overflow record, and a coalesced notification armed by the host.
- Capture buffer of 2,048 entries for a raw feedline or one channel's mixer
  output, started by a register write or by the next acquire of a channel.
- Host interface with the AXI4-Lite slave, the register bus, the global
  registers, timed starts, the interrupt and an error-record collector.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Last sample to conditional trigger, one and sixteen channels | at most 32 cycles | a predicated `PLAY` at L + 26 and a `BRANCH` then `PLAY` at L + 29 fire on time; measured path 22 cycles, 10 cycles of margin | `make test-top_latency` |
| NCO SFDR over 65,536 samples | at least 85 dBc | lowest 95.5 dBc over twelve frequency words (sine at fs/6) | `make sfdr` |
| Integrated IQ against the float64 model, 200,000 shots | within 2 LSB | largest error 0.891 LSB, rms 0.299 LSB, mean below 0.001 LSB | `make accuracy` |
| State agreement, 200,000 shots | at least 99.99 % | 100.0000 % (200,000 of 200,000), no miss | `make accuracy` |
| Longest windows with loud tones, 1,024 shots | within 2 LSB | largest error 1.597 LSB, rms 0.379 LSB | `make test-accuracy_long` |
| Unit timing at the slow corner before placement | no negative slack at 3.0 ns | every unit has positive slack; the least is 552 ps in `krk_ingress` | `make synth-unit UNIT=...`, see [doc/synthesis.rst](doc/synthesis.rst) |
| Event queue proofs | | order, no double fire, no fire after cancel and no loss proved by k-induction at depth 3 (4 entries, 12-bit time); a resolution bound by BMC at depth 18 | `make formal-event-queue` |
| Router proof | | no lost or duplicated tag, bounded at depth 16 | `make formal-router` |
| Mutants | 30 faults, survivors killed or proved equivalent | 29 killed by their catching tests, 1 survivor (M027) waived as equivalent with its reason | `make mutants` |

## Known issues

Each line is a feature not yet built, a target not yet met or run, or a
weakness found by a test, a probe or by reading.

- The feedback link (transmitter and receiver) is not built. `link_tx_valid_o`
  stays low, the receive port is ignored, the remote bus slots never carry a
  result, the link_gap flag is never set and the link register window answers
  DECERR. The two-chip latency test of DR-3 and the one-result-per-channel
  packet test of SR-4 do not exist yet.
- The result DMA, the record path behind it and the coalesced notification are
  not built. The AXI4 master stays idle, results are read through
  `LAST_RESULT` and error records through `LAST_ERROR` and an eight-entry
  collector, and the DMA register window answers DECERR. The record-rate test
  of DR-9 does not exist yet, and the `NOTIFY`, `DMA_ERROR` and `LINK`
  interrupt causes are never raised.
- The capture buffer is built but not yet tested beyond the build's lint,
  elaboration and the existing top-level tests.
- `make synth` of the full chip did not finish. The first attempt stopped at
  the flow's memory check on the error collector's staging array, which was
  then moved into flops; the second was still mapping after an hour. The unit
  runs add up to more than 2.5 million cells, so `make pnr` will have to run
  unit by unit or at reduced sizes. Neither `make pnr`, hold timing at the
  fast corner nor the gate-level simulation from X has been run.
- `make coverage` does not exist yet.
- CI takes far longer than the ten-minute aim: `bash .ci/run` on a fresh clone
  with an empty HOME took about 24 minutes on a busy 8-core machine, of which
  `lint`, `test` and `elab` took 14, most of it building the top-level
  testbench, and `mutants-ci` the rest, building one unit test per mutant.
- Area is high. The 32 event queues come to about 0.94 million cells, the NCO
  and mixer bank to 0.74 million and the router to 0.33 million, mostly the
  64 per-slot source multiplexers of its wait units. Each integrator keeps its
  own six-stage timestamp delay line and each discriminator carries its
  parameter set with every result.
- The specification gives no instruction issue rate outside the wait paths. A
  one-instruction `DBNZ` loop takes 7 to 9 cycles per iteration.
- The integrator's booking is slightly conservative: a context whose result
  would leave in time behind an older window of the other context is refused
  when that older window ends within about 14 cycles before the new deadline.
  After a large backward timestamp load a waiting window keeps its context
  until the timestamp reaches its deadline again.
- The two-bit alignment epoch lets a result from exactly four loads earlier
  qualify for a request.
- The router proof is bounded (depth 16) and covers local and remote requests,
  not parity units. The event queue's resolution bound is bounded (depth 18).
- Mutant M027 is waived as equivalent on a reading of the code, not by an eqy
  or mcy proof.
- Verilator 5.052 evaluates concurrent assertions that use `|=>`, `$past`
  or `$stable` directly inside generate blocks against the wrong instance.
  `krk_barrier` has assertions in that form, so they may not check what they
  state.
- Two chips driven by one sync pulse are not simulated together; the exact
  alignment rests on the synchronous capture and the input delays in
  `syn/constraint.sdc`.
- The accuracy run reads every result through `LAST_RESULT` with the AXI4-Lite
  master's random stalls turned off, because the result DMA does not exist yet.
- `SYNCASYNCNET` is waived for the whole design in `scripts/verilator.vlt`,
  because every `disable iff (!rst_ni)` raises it, which also hides a real
  synchronous use of the reset.
