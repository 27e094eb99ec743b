# Karakul-QRS

Karakul-QRS is a 16-qubit dispersive readout and real-time feedback sequencer
for a controller ASIC on ASAP7 at 333.33 MHz. It demodulates two 2 GS/s, 12-bit
IF feedlines into sixteen weighted-integration channels with three-state
discrimination, and runs sixteen timed drive sequencers that branch on a
measurement within 32 cycles of its last sample.

```
 feedline 0 ──► ingress ─┐                      ┌──────────────► result records
 feedline 1 ──► ingress ─┤                      │
                         ▼                      │
              NCO and mixer bank ──► 16 x integrator ──► 16 x discriminator
                 (16 channels)          ▲ acquire                │
                                        │                        ▼
 sync_i ──► timebase ──► time      16 x acquire queue      result router ◄── link rx
                                        ▲                   (wait units,  ──► link tx
 AXI4-Lite ──► host ──► registers  16 x sequencer ◄──────── parity units)
                 │                      │
 irq_o ◄─────────┘                      ▼
                                  16 x trigger queue ──► 16 pulse-trigger ports
```

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [sw/krk_regs.h](sw/krk_regs.h).

## Builds

| Build | Top | File list |
|---|---|---|
| Full chip | `krk_qrs_top` | `rtl/krk_full.f` |
| Drive-only chip | `krk_qrs_drive_top` | `rtl/krk_drive.f` |

## Running

```
make lint     # Verilator -Wall and slang on both builds, Verible format check
make test     # unit and top-level tests, closing with "N passed, N failed"
make elab     # Yosys read_slang of both builds: no latch, loop, undriven or multiply driven net
```

CI runs `bash .ci/run`, which installs its packages and calls `make ci`.

## Features

This section is filled in as units land.

## Measured results

This section is filled in as measurements are taken.

## Known issues

This section is filled in as units land.
