Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow scripts on the ASAP7
platform and timed with OpenSTA at the slow corner against the 333.33 MHz
clock. The setup is in ``syn/``. ``config.mk`` is the flow configuration of
both chips, ``constraint.sdc`` holds the timing constraints, ``synth.mk`` adds
the make targets, ``hier_timing.py`` times a netlist module by module with
``timing.tcl`` and writes the timing report, and ``merge_modules.tcl`` with
``merge_modules.py`` merges identical module copies before synthesis. You can
synthesize one unit, the full chip or the drive-only chip, and each run
produces the same report.

Running
-------

Set ``FLOW_HOME`` to the ``flow`` folder of OpenROAD-flow-scripts, then run
from the repository root:

.. code-block:: sh

   make synth-unit UNIT=krk_event_queue   # one module at its default parameters
   make synth                             # the full chip, krk_qrs_top
   make synth-drive                       # the drive-only chip, krk_qrs_drive_top
   make synth-timing UNIT=krk_qrs_top     # time the netlist already in the work area

``make synth`` is the same as ``make synth-full``. ``synth-unit`` takes any
module of the full-chip file list as ``UNIT`` and flattens it. Add
``SYNTH_HIERARCHICAL=1`` to keep the unit's modules apart as the chip targets
do. Each run works in ``build/synth/MODULE/``, which is the flow's
``WORK_HOME``, prints its progress, the time each step took and then the
summary of the timing report. ``synth-timing`` repeats only the timing step,
which took 2 to 8 minutes per chip, where the synthesis of a chip took 7 to
43 minutes. A target fails when synthesis or timing fails and when the worst
setup slack is negative.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``FLOW_HOME``
     - none
     - the ``flow`` folder of OpenROAD-flow-scripts
   * - ``SYNTH_CORES``
     - 2
     - cores given to the flow (``NUM_CORES``)
   * - ``SYNTH_MEMORY_KB``
     - 12,000,000
     - virtual memory cap of every flow step and every timing run, in KiB
   * - ``SYNTH_MODEL_CELLS``
     - 4,000
     - cells from which a kept module used more than once is timed alone and
       replaced by its timing model (see Hierarchical timing below)
   * - ``SYNTH_MODEL_CELLS_ONCE``
     - 200,000
     - the same for a module used once
   * - ``SYNTH_BUILD``
     - ``build/synth``
     - folder that holds one work area per module

.. list-table::
   :header-rows: 1

   * - File in ``build/synth/MODULE/``
     - Contents
   * - ``synth.log``
     - output of the flow's synthesis steps, with the merge report
   * - ``results/asap7/MODULE/base/1_2_yosys.v``
     - synthesized netlist
   * - ``reports/asap7/MODULE/base/synth_stat.txt``
     - cell count and area by cell type, per module when the hierarchy is kept
   * - ``logs/asap7/MODULE/base/1_2_yosys.log``
     - Yosys log, which ends with the elapsed time and peak memory
   * - ``timing.rpt``
     - one line per timing run, the summary and the ten worst paths of the
       whole netlist with the instances that each one crosses
   * - ``timing/NAME.rpt``
     - for each timed module, the constraint check, the 20 worst endpoints and
       the worst path of each path group
   * - ``timing/NAME.v``, ``timing/NAME.lib``, ``timing/NAME.log``
     - the part of the netlist that the run read, the timing model it wrote
       and the OpenSTA output

The summary gives the cell count and the area (macros included, in um²), the
macros, the worst setup slack, the total negative slack with the number of
failing endpoints, and the worst slack between two flops. The last figure
leaves out the port budgets, so it shows what the design itself needs. With
the hierarchy kept, the count and area include every instance of every module.

The flow only reruns synthesis when a source, a library or the SDC file has
changed. Note that it depends on every file of the file list, so a change to
any unit synthesizes the unit you name again. Run the chip targets in the
background, because each takes up to an hour.

Hierarchy and merged copies
---------------------------

The chip targets keep every module apart (``SYNTH_HIERARCHICAL=1``), so that
abc maps each module on its own and maps a module used many times only once.
The slang front end elaborates a module once per instance, though, so without
help the 96 sine units would reach abc as 96 modules. The flow's canonicalize
step therefore runs ``merge_modules.tcl``. It writes the elaborated design,
merges every module whose body matches that of another module once the
generated names are numbered by first use, and reads the result back. A merge
works from the leaves up, so two parents become equal when their children
have been merged. A module that is left with one copy takes its plain name
(``krk_nco_channel``). The merge report is in ``synth.log``.

A parameter that differs between instances keeps the copies apart, so a unit
that takes its instance index as a parameter is mapped once per instance. The
ingress takes its feedline index as an input port (``feedline_i``), tied at
the instance, for this reason. Note that a constant tied to the port of a kept
module does not propagate into it.

.. list-table::
   :header-rows: 1

   * - Module on the full chip
     - Instances
     - Distinct modules after the merge
   * - ``krk_sincos_table``
     - 192
     - 1
   * - ``krk_sincos``
     - 96
     - 1
   * - ``krk_nco_channel``, ``krk_mixer``
     - 16 each
     - 1 each
   * - ``krk_discriminator``
     - 16
     - 1
   * - ``krk_integrator_context``, ``krk_integrator_weights``
     - 32, 16
     - 1 each
   * - ``krk_integrator``
     - 16
     - 16, one per ``CHANNEL``
   * - ``krk_event_queue``
     - 32
     - 32, one per ``SEQ`` and ``KIND``
   * - ``krk_sequencer``, ``krk_seq_control``
     - 16 each
     - 16 each, one per ``SEQ``
   * - ``krk_seq_fetch``, ``krk_seq_alu``, ``krk_seq_regs``, ``krk_seq_timeline``
     - 16 each
     - 1 each
   * - ``krk_wait_unit``
     - 16
     - 1
   * - ``krk_parity_unit``
     - 4
     - 1
   * - ``krk_ingress``
     - 2
     - 1
   * - all design modules, cell and macro models left out
     - 644
     - 112

The table was measured while the sequencer, its control, the event queue and
the integrator took their index as a parameter. They now take it as an input
port, as the ingress does, and this document gives no merge count of the RTL
since that change.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - slang (``SYNTH_HDL_FRONTEND = slang``) with ``SYNTHESIS`` and
       ``KRK_ASAP7_MACROS`` defined
   * - Synthesis arguments
     - ``-noabc``, then the flow's own abc mapping against the slow-corner
       libraries with the 3,000 ps period
   * - Sources
     - the ``.sv`` files of ``rtl/krk_full.f``, or ``rtl/krk_drive.f`` for
       ``synth-drive``
   * - Macros
     - ``fakeram7_2048x39``, ``fakeram_256x128`` and ``fakeregfile_128x64``
       from the platform
   * - Corners
     - ``WC`` for setup, ``WC`` and ``BC`` loaded
   * - Hierarchy
     - flattened for ``synth-unit``, every module kept and identical copies
       merged for ``synth`` and ``synth-drive``

Because the RAM wrappers place a macro for every array over 4,096 bits, the
flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) is raised only to 26,624 bits.
That admits the two 1,024 x 26 halves of the quarter-wave sine table, which
Yosys infers as ROMs and maps to gates. Note that an array of 4,097 to 26,624
bits outside a RAM wrapper would therefore be kept in flops without an error,
so any new array of that size must go through a wrapper.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``clk_i``
     - 3,000 ps period, 50 ps uncertainty, ideal before clock tree synthesis
   * - Input delay, every input except ``clk_i``
     - 750 ps maximum, 150 ps minimum
   * - Output delay, every output
     - 750 ps maximum, 60 ps minimum
   * - ``rst_ni`` of a chip top
     - false path from the port through the reset synchronizer's clear

The port budgets assume that a flop in the neighbouring block launches or
captures every port, so each side of a port has a quarter of the period. The
same file serves a unit, where the ports are the unit's own, and a chip top.
``sync_i`` is synchronous to the reference clock that the chips share, so it is
timed like any other input. At a chip top ``rst_ni`` reaches only the clears of
the reset synchronizer, which asserts the chip reset at once and releases it
on a clock edge, so that one path is not timed. A unit's ``rst_ni`` is the
synchronized reset, so in a unit run the reset is an input like any other, and
its recovery and removal checks are timed from the port budgets.

The netlist is timed before placement, so there is no wire load and the clock
is ideal. Recovery and removal checks are turned off in synthesis timing
(``syn/timing.tcl``), because the reset nets are not buffered until placement.
Layout times them at both corners. Every flop data pin, macro pin and output is
timed. Expect some of the margin below to go to wires and clock skew in
layout.

Hierarchical timing
-------------------

Read flat into OpenSTA, the full chip ran out of memory twice on an earlier
netlist and needs about 18 minutes when it fits, so the timing step works on
the kept hierarchy from the bottom up instead. A kept module that is used more
than once and holds at least ``SYNTH_MODEL_CELLS`` cells is timed once, alone,
with ``constraint.sdc`` on its own ports. The count includes the modules below
it that have no model. The run then writes an extracted timing model of the
module with OpenSTA's ``write_timing_model``. Its parent is timed next with
that model read as a Liberty cell in place of the module's netlist, and so on
up to the chip top. ``hier_timing.py`` cuts each module's part out of the chip
netlist, leaves out the modules that already have a model and runs
``timing.tcl`` in the standalone ``sta`` under the memory cap. Smaller modules
stay in their parent's netlist and are timed there.

A module used once gets a model only from ``SYNTH_MODEL_CELLS_ONCE`` cells.
It saves no memory in its parent, and a model takes two searches per input
bit to write, so a module with wide ports, such as the router, takes minutes
to model and is better timed inside its parent.

The whole sequence runs twice. The first pass records, in every parent run,
the slew at each input and the load on each output of each model instance.
The second pass times every module again with the worst of these set on its
own ports (``set_input_transition`` and ``set_load``) and writes the models
again, and its figures are the ones reported. This matters where a parent
drives a model input from a heavily loaded net. With the ideal slew of an
unconstrained port, the first gate behind that input would look far faster
than it is.

Each run sorts its paths into three groups. The input and output groups start
at an input port or end at an output port, and the internal group holds every
path between flops, macros and models of that run. A path between two units
(the router and a sequencer, for example) is an internal path of the lowest
module that holds both, so it is timed with real logic on both sides exactly
once. The figures of the chip are combined as follows:

- the worst slack is the least of the internal groups of every run and of all
  groups of the top run,
- the total negative slack and the failing endpoints add up the failing
  endpoints of the same groups, each counted once per instance of its module,
- the flop-to-flop slack is the least of the internal groups.

The port groups of a module below the top are checked against the chip
budgets of 750 ps on each side. They are listed in ``timing.rpt`` but do not
count towards the chip figures, because the parent run times the same
boundary with the real logic on the other side. ``timing.rpt`` also sorts the
failing endpoints by the instances that their paths cross, and each run's
report shows the worst path of every such kind with its fanout, load and slew.

A model keeps the following from the module's own run:

- a setup and a hold value from each input to the clock, the worst over every
  flop, macro or model input that the input reaches, found with the slew set
  on that input,
- a delay from each input to each output that it reaches without a flop, the
  worst over all such paths, as a table over the output load,
- a delay from the clock to each output, as a table over the output load,
- the capacitance of each input and the area of the module.

It leaves out the following:

- every path that starts and ends inside the module, which is checked in the
  module's own run with the loads of the second pass on its outputs,
- the dependence on the input slew, since a model holds one value per input
  found at the worst slew over all instances, which is pessimistic for the
  other instances,
- the recovery and removal checks of the clears that ``rst_ni`` reaches, which
  synthesis timing turns off,
- clock latency, which is zero before clock tree synthesis,
- the fast corner.

Each model is a single worst value per pin, so a slack found through a model
is the worst of all paths through that pin. Expect a path through several
models to be slightly pessimistic. A netlist with no module above
``SYNTH_MODEL_CELLS`` (every flattened unit) is timed in one run, and its
figures are those of a flat run.

Measured results
----------------

All figures are at the slow corner with the 3,000 ps period. Each row is a
flattened run of ``make synth-unit`` with the arguments in its first column,
at the module's default parameters unless the row sets others. The bank
(``krk_nco_mixer``) holds one ``krk_nco_channel`` and one ``krk_mixer`` per
channel, and each ``krk_nco_channel`` holds six ``krk_sincos``.

The rows of the first table were run with ``SYNTH_CORES=2`` and at most two
runs at a time, after the error collector and the record path came to share one
round-robin pick. The integrator, event queue, readout register, capture and
error collector rows follow the changes under Area, the link rows the header
drop field, and the record path row its ten-record staging. Three rows are
older. The ``krk_dma`` and ``krk_integrator`` rows predate the ten-record
staging, its wider credits and the one-bit wider owed count of the integrator,
and the ``krk_dma_engine`` row predates the overflow record that counts record
path drops. The default parameters of these modules are those of the full chip,
except that the error collector has four sources by default and 70 on the chip,
so it was run at both sizes, and the drop count of the host is one bit wider by
default than on the chip. ``VERILOG_TOP_PARAMS`` passes top-level parameters to
the flow. The flow does not see a parameter change, so such a run needs its own
work area, given as an absolute path:

.. code-block:: sh

   make synth-unit UNIT=krk_error_collector VERILOG_TOP_PARAMS="N_SOURCES 70" \
     SYNTH_BUILD=$PWD/build/synth_chip_size

``syn/config.mk`` keeps ``krk_time_copy`` as a module of its own, and the flow
stops with "No such module: krk_time_copy" for a unit that does not contain
it. Add ``SYNTH_KEEP_MODULES=`` to the command line of such a unit, as the
runs under Area for the collector, the readout registers and the capture
buffer did.

The rows below were run on the present RTL, with its 24-bit sine unit, its
29-bit mixer output, the integrator's fraction drop and the timebase's loads
decided a cycle ahead. The integrator's window context is also given alone,
because it is laid out alone.

.. list-table:: Run on the present RTL
   :header-rows: 1

   * - ``make synth-unit`` arguments
     - Cells
     - Area (um²)
     - Macros
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - ``UNIT=krk_sincos``
     - 13,545
     - 1,425.2
     - none
     - 1,135.7
     - 1,641.8
   * - ``UNIT=krk_nco_channel``
     - 90,586
     - 9,527.6
     - none
     - 701.5
     - 1,323.5
   * - ``UNIT=krk_mixer``
     - 25,393
     - 3,112.0
     - none
     - 817.8
     - 1,461.6
   * - ``UNIT=krk_integrator``
     - 41,099
     - 6,579.7
     - 1 ``fakeram_256x128``
     - 481.3
     - 1,079.1
   * - ``UNIT=krk_integrator_context``
     - 17,969
     - 2,255.3
     - none
     - 447.4
     - 1,313.0
   * - ``UNIT=krk_capture``
     - 4,334
     - 7,203.6
     - 2 ``fakeram7_2048x39``
     - 1,397.0
     - 2,154.4
   * - ``UNIT=krk_timebase``
     - 6,135
     - 863.4
     - none
     - 1,475.2
     - 1,496.6

.. list-table:: Run on recent RTL
   :header-rows: 1

   * - ``make synth-unit`` arguments
     - Cells
     - Area (um²)
     - Macros
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - ``UNIT=krk_event_queue``
     - 22,988
     - 3,047.1
     - none
     - 667.5
     - 1,312.9
   * - ``UNIT=krk_readout_regs``
     - 31,177
     - 4,635.6
     - none
     - 1,646.8
     - 2,272.9
   * - ``UNIT=krk_crc16``
     - 226
     - 37.0
     - none
     - not timed
     - no flops
   * - ``UNIT=krk_link_tx``
     - 8,593
     - 1,293.9
     - none
     - 1,432.4
     - 2,081.8
   * - ``UNIT=krk_link_rx``
     - 7,496
     - 1,265.3
     - none
     - 1,428.6
     - 2,087.8
   * - ``UNIT=krk_link_regs``
     - 1,527
     - 221.8
     - none
     - 1,786.6
     - 2,325.3
   * - ``UNIT=krk_host``
     - 6,931
     - 849.8
     - none
     - 1,011.4
     - 2,310.6
   * - ``UNIT=krk_error_collector``
     - 6,644
     - 1,238.6
     - 1 ``fakeregfile_128x64``
     - 1,796.2
     - 2,322.6
   * - ``UNIT=krk_decoder``
     - 14,315
     - 5,108.7
     - 1 ``fakeram7_256x256``, 1 ``fakeram_256x64``
     - 1,317.4
     - 1,929.6
   * - ``UNIT=krk_decoder SYNTH_QUBITS=24``
     - 20,146
     - 5,755.8
     - 1 ``fakeram7_256x256``, 1 ``fakeram_256x64``
     - 1,244.1
     - 1,815.4
   * - ``UNIT=krk_error_collector VERILOG_TOP_PARAMS="N_SOURCES 70"``
     - 27,836
     - 4,477.4
     - 1 ``fakeregfile_128x64``
     - 1,268.5
     - 1,330.0
   * - ``UNIT=krk_record_path``
     - 92,903
     - 13,377.2
     - none
     - 1,112.3
     - 1,639.8
   * - ``UNIT=krk_dma_engine``
     - 5,775
     - 1,324.5
     - 2 ``fakeregfile_128x64``
     - 1,031.3
     - 1,654.9
   * - ``UNIT=krk_dma_regs``
     - 2,416
     - 324.1
     - none
     - 1,460.7
     - 2,074.6
   * - ``UNIT=krk_dma``
     - 55,092
     - 8,468.1
     - 2 ``fakeregfile_128x64``
     - 1,084.9
     - 1,542.5

The host interface (``krk_host``) gives the same figures as before, because the
record path, the DMA and the capture buffer are instantiated beside it and not
inside it. ``krk_dma`` holds the record path, the DMA engine and its registers.
``krk_crc16`` is combinational and has no clock port, so the constraints create
no clock and its timing step stops with an error. Its cells and area come from
the synthesis statistics. It is timed inside the transmitter and the receiver,
where the worst path of the receiver between flops ends at its CRC register.

The rows of the second table were run on earlier RTL and have not been run
again. The ``krk_nco_mixer`` row was measured with the 16-bit sine unit of
an earlier RTL. The flattened bank takes over an hour and a half, so it was not
repeated. The ``krk_wait_unit`` row predates its one-hot select (see
Area), and the ``krk_ingress`` row was measured with its feedline index as a
port.

.. list-table:: Run on earlier RTL, not rerun
   :header-rows: 1

   * - ``make synth-unit`` arguments
     - Cells
     - Area (um²)
     - Macros
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - ``UNIT=krk_discriminator``
     - 14,591
     - 2,006.3
     - none
     - 883.2
     - 1,490.0
   * - ``UNIT=krk_nco_mixer``
     - 742,195
     - 88,047.2
     - none
     - 538.1
     - 1,053.1
   * - ``UNIT=krk_ingress``
     - 5,411
     - 745.6
     - none
     - 602.5
     - 1,143.7
   * - ``UNIT=krk_sequencer``
     - 17,561
     - 15,647.9
     - 4 ``fakeram7_2048x39``
     - 962.7
     - 1,485.0
   * - ``UNIT=krk_router``
     - 333,455
     - 34,929.7
     - none
     - 1,062.9
     - 1,716.3
   * - ``UNIT=krk_wait_unit``
     - 15,414
     - 1,534.3
     - none
     - 1,228.8
     - 1,948.3
   * - ``UNIT=krk_barrier``
     - 19,346
     - 2,385.2
     - none
     - 1,396.4
     - 2,109.8

No unit has a failing path. In every unit the worst path starts or ends at a
port, so a 750 ps port budget takes part of its margin. In ``krk_host`` it runs
from ``now_i`` to ``start_o`` with no flop in between, so it carries both
budgets. Of the flattened runs, the NCO and mixer bank has the least margin
(538.1 ps), from the timestamp input to a phase accumulator, and the ingress
follows (602.5 ps), from the converter samples to the lane sum. Of the units
in the first table, the integrator has the least margin (546.6 ps, from
its ``prior_tag_i`` port) and the least between flops (1,075.2 ps), and the
event queue follows (667.5 ps).

The event queue fires, re-arms and inserts in one cycle. Its worst path
between flops starts at the pending re-arm and runs through the insert compare
of every slot, the position look-up and the array multiplexers into a
position. It has 1,312.9 ps of slack.

The router and the NCO and mixer bank were also synthesized with the
hierarchy kept and the copies merged, with ``make synth-unit UNIT=MODULE
SYNTH_HIERARCHICAL=1``. The counts include every instance. Both are larger
than the flattened runs because no logic is shared or folded across a kept
module's ports. The router row predates the one-hot select of the wait units
and was not run again. The bank was run again on the current RTL, with
``SYNTH_BUILD`` set apart from the flattened runs, and gave the same cells,
area and slacks as its earlier run. The router's wall time was taken on a
machine with a load average of about 40 on 8 cores, where each flow step got
12% to 17% of a core, and the bank's at a load average of 14 to 20, so the
CPU time is the better guide.

.. list-table::
   :header-rows: 1

   * - Module, hierarchy kept
     - Cells
     - Area (um²)
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
     - Synthesis, wall and CPU (s)
   * - ``krk_router``
     - 296,849
     - 31,537.2
     - 1,196.5
     - 1,863.3
     - 1,401 and 171
   * - ``krk_nco_mixer``
     - 801,141
     - 96,426.9
     - 1,496.6
     - 1,687.3
     - 521 and 245

The flattened bank took over an hour and a half, and the merged bank maps
five distinct modules. In the router the worst path runs from the arm request
port (``arm_i``) into the status of a request slot of wait unit 0, and the
worst path between flops from a kept result to the kept valid bit of parity
unit 0. In the bank the worst path runs from the timestamp input to a lane
phase register of a channel, and the worst path between flops from a cosine
output of a sine unit to a product register of the mixer. Timing took 1,097 s
for the router and 514 s for the bank.

Chips
-----

Both chips were synthesized by their targets on the present RTL, with every
module kept and the copies merged, and timed by the same targets' timing step
at the default settings. The runs shared a machine of 8 cores with a layout
run and the syntheses of the 24-qubit chips.

.. list-table::
   :header-rows: 1

   * - Chip and target
     - Cells
     - Area with macros (um²)
     - Worst setup slack (ps)
     - Worst flop-to-flop slack (ps)
     - Synthesis and timing wall time
   * - Full, ``make synth``
     - 4,116,299
     - 750,779.0
     - 449.4
     - 449.4
     - 2,218 s and 532 s
   * - Drive-only, ``make synth-drive``
     - 1,066,661
     - 353,815.1
     - 629.8
     - 629.8
     - 1,065 s and 294 s

Neither chip has a failing endpoint. The full chip holds 66
``fakeram7_2048x39``, 16 ``fakeram_256x128`` and 3 ``fakeregfile_128x64``, and
the drive-only chip 64 ``fakeram7_2048x39`` and 3 ``fakeregfile_128x64``. The
full chip timed 13 modules alone, the drive-only chip 5. Yosys took 1.4 GB at
its peak for the full chip and 0.8 GB for the drive-only chip.

The worst path of the full chip runs from the timebase's sync sample
(``sync_q``), which selects a sync load decided in the cycle before, through
the multiplexer of the next timestamp into the ``time_next_i`` input of the
acquire queues, which compare it with every slot. Before placement one
``BUFx2`` drives that net into all 32 queues. The timebase decides a
``LOAD_NOW``, an alignment and a realignment in the cycle before the load, so
the next timestamp is chosen from registers by registered selects and the
logic of the sync accept and the alarm compare stays out of this path. The
worst port path of the full chip runs from the converter samples
(``adc_sample_i``) into the ingress of each feedline (666.2 ps, with the
750 ps input budget).

In the drive-only chip the worst path runs from the operand index of a
sequencer's control through the register read of its ALU, the period and
lookahead checks of its timeline and the fault decision of its control into
its fetch buffer.

The timebase gives the sequencers, the router, the barrier and the readout
each a registered copy of the timestamp (``krk_time_copy``), loaded from the
timebase's next value, so that a copy equals the timebase in every cycle and
drives the loads of its own unit alone. ``syn/config.mk`` keeps the copy a
module of its own (``SYNTH_KEEP_MODULES``), because it is below the platform's
keep size, and flattened copies would merge back into one register.

The router takes four copies, one each for its local, remote and parity kept
results and one for its wait units. With a single router copy,
``make synth-drive_q24`` failed by -61.1 ps on 238 endpoints, every path
running from the load bit of that copy into the router's kept results, whose
52 bus slots it drove alone at 24 qubits, and ``make synth-full_q24`` by
-369.3 ps on 3,872 endpoints of the same kind. With the four copies both
chips meet timing (see The 24-qubit chips). A unit run of the router cannot
show the change, because there the time arrives at ideal input ports and the
copies are not part of it.

Before the copies, the timebase's own register drove ``time_o`` to every unit
through one small cell, a net of 197 to 613 loads with a slew of about 3.4 ns.
That run failed on both chips, every failing path starting at the timestamp:

.. list-table:: Without the timestamp copies
   :header-rows: 1

   * - Chip and target
     - Cells
     - Area with macros (um²)
     - Worst setup slack (ps)
     - Total negative slack (ps), failing endpoints
   * - Full, ``make synth``
     - 3,253,911
     - 651,355.5
     - -659.5
     - -4,386,459 over 11,207
   * - Drive-only, ``make synth-drive``
     - 1,056,416
     - 347,643.0
     - -230.9
     - -789,716 over 4,256

The failing paths ran into the sequencers' fetch buffers, program counters,
timelines and ALUs, the router's kept results through the parity units, the
barrier's error mask, the global registers' start compare, a discriminator's
path into a parity unit and the NCO lane phases. A flat run of the same two
netlists, with the whole chip in one OpenSTA session, gave -588.3 ps over
25,955 endpoints and -214.6 ps over 14,784 endpoints at the same worst
endpoints. The hierarchical figures are more pessimistic, because a model
holds the worst slew over all instances, and count fewer endpoints, because a
failing model input counts once however many flops it reaches. The cell
counts of that run also predate the smaller event queue and the shared delay
line of the integrators (see Area).

The 24-qubit chips
------------------

``make synth-full_q24`` and ``make synth-drive_q24`` synthesize the chips of
``rtl/krk_full_q24.f`` and ``rtl/krk_drive_q24.f`` in ``build/synth-q24/``
with the settings of the 16-qubit chips, and time them the same way. Both rows
are of the present RTL, from runs beside the 16-qubit chip syntheses and a
layout run.

.. list-table::
   :header-rows: 1

   * - Chip
     - Cells
     - Area (um², macros included)
     - Worst setup slack at WC
     - Synthesis and timing
   * - full chip, 24 qubits, ``make synth-full_q24``
     - 6,240,973
     - 1,129,789.4 (98 ``fakeram7_2048x39``, 24 ``fakeram_256x128``, 3
       ``fakeregfile_128x64``)
     - 293.9 ps, no endpoint failing
     - 3,041 s and 557 s
   * - drive-only chip, 24 qubits, ``make synth-drive_q24``
     - 1,628,423
     - 534,270.5 (96 ``fakeram7_2048x39``, 3 ``fakeregfile_128x64``)
     - 564.8 ps, no endpoint failing
     - 1,418 s and 350 s

The worst path of the full chip is the one of the 16-qubit chip, from the
timebase's decided sync load (``sync_load_q``) through the multiplexer of the
next timestamp into the ``time_next_i`` input of the acquire queues, here a
net into 48 queues. The worst path of the drive-only chip runs inside a
sequencer, from the control's operand index through the ALU and the timeline
into the fetch buffer. Yosys took 1.7 GB at its peak for the full chip and
1.2 GB for the drive-only chip.

The units alone meet timing at 24 qubits (``make synth-unit UNIT=...
SYNTH_QUBITS=24``; the error collector and the wait unit were run before that
option existed, with ``KRK_QUBITS=24`` added to the flow's defines on the
command line, which reads the same sources):

.. list-table::
   :header-rows: 1

   * - Unit at 24 qubits
     - Cells
     - Worst setup slack at WC
     - Flop to flop
   * - ``krk_link_tx``
     - 13,366
     - 925.3 ps
     - 1,543.9 ps
   * - ``krk_barrier``
     - 36,895
     - 1,261.7 ps
     - 2,029.3 ps
   * - ``krk_error_collector`` (104 sources)
     - 38,734
     - 1,083.3 ps
     - 1,112.7 ps
   * - ``krk_wait_unit`` (52 bus slots)
     - 11,889
     - 1,200.1 ps
     - 1,902.9 ps

Area
----

The event queues, the NCO and mixer bank and the router make up most of the
chip. The figures below come from the per-module sections of
``synth_stat.txt`` in the hierarchical runs above.

.. list-table:: Router, ``make synth-unit UNIT=krk_router SYNTH_HIERARCHICAL=1``
   :header-rows: 1

   * - Module
     - Instances
     - Cells per instance
     - Cells in all
     - Area in all (um²)
   * - ``krk_wait_unit``
     - 16
     - 15,132
     - 242,112
     - 24,035.1
   * - ``krk_parity_unit``
     - 4
     - 7,585
     - 30,340
     - 3,506.1
   * - ``krk_router``, own logic
     - 1
     - 20,410
     - 20,410
     - 3,574.6
   * - ``krk_router_regs``
     - 1
     - 3,987
     - 3,987
     - 421.5

The wait units hold 82% of the router's cells. Each of their 64 request slots
selects the kept result of its source from 36 bus slots of 51 bits, and Yosys
builds that selection from an array index as a tree of two-input
multiplexers, which ASAP7 has no cell for. The RTL now selects with a decoded
one-hot source and an AND-OR tree instead. It selects the same result for every
valid source, passes ``make test-router_random`` and ``make formal-router``,
and keeps the timing. ``make synth-unit UNIT=krk_wait_unit`` measured this,
the first row before the change (with the load count in the bus result, the
RTL measures 9,170 cells, 1,059.8 um² and 1,255.2 ps):

.. list-table::
   :header-rows: 1

   * - ``krk_wait_unit``
     - Cells
     - Area (um²)
     - Worst slack (ps)
   * - Array index (before)
     - 15,414
     - 1,534.3
     - 1,228.8
   * - One-hot AND-OR select (in the RTL)
     - 9,102
     - 1,040.3
     - 1,247.7

Across the 16 wait units that saves about 101,000 cells and 7,900 um², a third
of the router's cells and a quarter of its area. The router's own logic is
mostly the registered copies of the 32 results and the 16 full last results
that the host reads, which the specification needs.

.. list-table:: NCO and mixer bank, ``make synth-unit UNIT=krk_nco_mixer SYNTH_HIERARCHICAL=1``
   :header-rows: 1

   * - Module
     - Instances
     - Cells per instance
     - Cells in all
     - Area in all (um²)
   * - ``krk_sincos_table``
     - 192
     - 865
     - 166,080
     - 16,936.1
   * - ``krk_sincos``, own logic
     - 96
     - 3,221
     - 309,216
     - 38,652.2
   * - ``krk_mixer``
     - 16
     - 18,104
     - 289,664
     - 35,396.0
   * - ``krk_nco_channel``, own logic
     - 16
     - 1,486
     - 23,776
     - 3,743.0
   * - ``krk_nco_mixer``, own logic
     - 1
     - 12,405
     - 12,405
     - 1,699.6

Sine and cosine take 59% of the bank, the 192 tables mapped to gates and the
first-order correction of each lane. The mixer's 192 real multiplies take
most of the rest. Both follow from the six phases per cycle that the
converter rate sets.

Each of the 32 event queues fires, re-arms, inserts and cancels in one cycle,
as the specification requires. The queue used to carry the whole key of an
event in every sorted position (the 32-bit release time, the phase and the
identifier, 48 bits with the slot number), so the four compaction levels, the
pop shift and the insert select each moved 48 bits per position. The key now
sits in the slot with the rest of the event, and a position holds only a valid
bit and the slot number. The identifier and key compares run once per slot,
and each position looks up its result by its slot number. The head and the
entry behind it are read from their slots with a decoded slot number and an
AND-OR tree. The flop count is unchanged, because the keys moved from the
positions to the slots. ``make synth-unit UNIT=krk_event_queue`` measured each
step on the trigger kind:

.. list-table::
   :header-rows: 1

   * - ``krk_event_queue``
     - Cells
     - Area (um²)
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - Key in every position (before)
     - 29,528
     - 3,610.8
     - 752.8
     - 1,431.3
   * - Key in the slot, indexed head read
     - 25,491
     - 3,208.1
     - 692.5
     - 1,339.4
   * - Key in the slot, AND-OR head read (in the RTL)
     - 22,988
     - 3,047.1
     - 667.5
     - 1,312.9

That is 6,540 cells and 563.7 um² less per queue, a fifth of its cells. If the
acquire queues save as much, which was not measured, the 32 queues save about
209,000 cells and 18,000 um², six percent of the chip's cells. The worst path
now runs from the cancel identifier (``cancel_i``) through the slot compare,
the position look-up, the count and the compaction into a position. The worst
path between flops runs from the pending re-arm through the insert compare into
a position. The queue passes ``make test-event_queue_trigger``,
``make test-event_queue_acquire``, ``make formal-event-queue`` and the control
top-level tests.

Flops take a third of the remaining area. The 16 slots hold 2,272 of them, 142
bits each for the key, period, payload and next key, and the positions, the
push stage, the re-arm and the ports hold 503. Most of the logic is the 16
serial-number compares of 32-bit keys with the new key, the 16 identifier
compares, the head read and the write selects of the slots. The specification
sets these widths. A deadline may lie up to 2^30 cycles ahead and a load can
move the timestamp either way, so the key keeps all 32 bits, and a periodic
event keeps its 24-bit period and its payload until it is cancelled. Giving each
queue and sequencer its index as a port instead of a parameter lets the merge
map them once, which cuts the run time and not the area.

The integrators used to delay the timestamp, its epoch and the load bit by
``SAMPLE_TO_INTEGRATOR`` (6) cycles each, to line up with the sample. That
delay line of 258 flops now sits once in ``krk_readout`` and reaches the 16
integrators on their ``tag_i`` port, with the same timing at the integrator.
An integrator saves 225 flops rather than 258, because Yosys had merged the
first stage of its own line with the load registers that the integrator keeps.
``make synth-unit UNIT=krk_integrator`` measured:

.. list-table::
   :header-rows: 1

   * - ``krk_integrator``
     - Cells
     - Area (um²)
     - Flops
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - Own delay line (before)
     - 36,354
     - 6,083.5
     - 3,029
     - 865.1
     - 1,193.7
   * - Tag port (in the RTL)
     - 36,547
     - 6,028.2
     - 2,804
     - 920.3
     - 1,218.6

The area falls by 55.3 um² per integrator while the cell count rises by 193,
most likely because the tag now arrives at a port with the 750 ps input budget
instead of from a flop, and abc maps its compares for speed. In the chip the
tag comes from a flop. The shared line itself is 258 flops, about 94 um² at
the flop areas of the stat file (computed, not synthesized alone). Across the
chip that nets 3,342 flops and about 790 um². The integrator passes its three
unit tests and the readout top-level tests.

The integrator also kept two registers of its own that equal the first stage
of the shared line, the load bit and the low 32 bits of the timestamp of the
previous cycle, for the retirement check after a load. They now come from that
stage on the ``prior_tag_i`` port, with the same value in every cycle. The
same change added the pacing of refused and retired results, whose owed count
and gap counter take 8 flops. Both runs below used ``SYNTH_CORES=2`` and
``SYNTH_KEEP_MODULES=`` (empty), because the unit holds no timestamp copy:

.. list-table::
   :header-rows: 1

   * - ``krk_integrator``
     - Cells
     - Area (um²)
     - Flops
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - Own load registers, no pacing (before)
     - 36,547
     - 6,028.2
     - 2,804
     - 920.3
     - 1,218.6
   * - Load check from the shared line, pacing (in the RTL)
     - 36,229
     - 5,989.2
     - 2,779
     - 546.6
     - 1,075.2

The integrator loses 318 cells and 39.0 um², about 5,100 cells and 620 um²
over the 16 channels. The worst path now runs from ``prior_tag_i`` with the
750 ps input budget through the retirement compare into the weight address of
a context. In the chip that input comes straight from a flop of the shared
line, so the budget does not apply there. The flop-to-flop slack fell by
143.4 ps and keeps 1,075.2 ps.

A full-chip run after both changes, earlier than the one under Chips, showed
the effect on the chip. There the trigger queue fell from 29,093 to 23,196
cells and the acquire queue from 27,901 to 21,646, which saves 194,432 cells
over the 32 queues, and the integrator's own logic, apart from its contexts and
weights, from 6,051 to 5,632 cells. The 19 timestamp copies add 135 cells each.
The chip went from 3,253,911 to 3,051,713 cells.

The largest modules with a single instance on the full chip are the error
collector (39,915 cells), the readout registers (35,109) and the record path
(28,308). The chip run predates the four-record staging of the record path
and the shared round-robin pick, so each of the three was synthesized again
alone, flattened, at its chip parameters (see Measured results). Each
reduction below was then applied to a copy of the tree and measured in the
same way. None of them changes a port, a latency or a rate. The per-ticket
time and ``DEPTH`` 2 of the collector, the one-hot read select of the readout
registers, and the record path's channel taken from the staging index with its
reduced fields are now in the RTL, and the rows marked "in the RTL" were run on
it with ``make synth-unit``. The clock gates are not applied. In all three
modules about half of the area is flops, and ASAP7 has no flop with an enable,
so every flop that holds its value has a
multiplexer in front of it.

.. list-table:: Error collector, ``UNIT=krk_error_collector VERILOG_TOP_PARAMS="N_SOURCES 70"``
   :header-rows: 1

   * - RTL
     - Cells
     - Area (um²)
     - Macros
     - Flop-to-flop slack (ps)
   * - Time in every staged event (before)
     - 45,596
     - 7,061.5
     - none
     - 1,310.0
   * - Arrival time kept per ticket, on the copy
     - 27,439
     - 4,464.5
     - 1 ``fakeregfile_128x64``
     - 1,261.7
   * - Arrival time kept per ticket (in the RTL, ``DEPTH`` 8)
     - 27,836
     - 4,477.4
     - 1 ``fakeregfile_128x64``
     - 1,330.0
   * - Per-ticket time and ``DEPTH`` 2, on the copy
     - 23,487
     - 3,911.3
     - 1 ``fakeregfile_128x64``
     - 1,296.0
   * - Per-ticket time and ``DEPTH`` 2 (in the RTL, as on the chip)
     - 23,487
     - 3,902.2
     - 1 ``fakeregfile_128x64``
     - 1,251.0
   * - Both, and a clock gate per source, on the copy
     - 12,978
     - 3,011.8
     - 1 ``fakeregfile_128x64``
     - 1,343.5

The collector has 10,162 data flops, which take 3,704 um². Of these, 9,170
hold the 70 staged events of 131 bits and 992 the record buffer. Most of the
remaining cells are the hold multiplexers of the staged bits and the AND-OR
tree that selects the granted event. The 64-bit arrival time is nearly half
of every staged event, yet all events accepted in one cycle take the same
ticket and the same time. A table of 128 times indexed by the ticket can
hold it instead. The table is written at ``issue_q`` in every cycle that
accepts an event and read at ``serve_d``, one cycle ahead, so that the time is
ready when the events of the ticket leave. A time that is written in the cycle
in which it is read must bypass the table through a register, because the
macro then returns the old row. At most 70 tickets are open, so no live row is
overwritten. The table fills one ``fakeregfile_128x64``. Its depth should be
fixed at 128, because the 35 sources of the drive-only chip would otherwise
give a 64-row table in flops, larger than the times it replaces. With this
change ``make test-error_collector`` passes, and with the bypass removed it
fails on the record times.

The eight-entry record buffer never holds more than one record on the chip,
because the record path takes one record per cycle and never holds it back.
``krk_control`` therefore instantiates the collector with ``DEPTH`` 2, the
smallest depth of ``krk_fifo``, and the records leave on the same cycles. The
host, halt, capture, ingress, link error and DMA error top-level tests pass
with both changes. The unit default of four sources gains area (6,644 cells
and 1,238.6 um² against 8,154 and 1,143.3), because the macro is larger than
the 256 time flops it replaces there. Both changes together save 22,109 cells
and 3,159.3 um² in the RTL, nearly half of the collector, with a worst slack of
1,150.8 ps. That run adds ``DEPTH 2`` to ``VERILOG_TOP_PARAMS`` and has its own
``SYNTH_BUILD``. A clock gate per
staged event (see the record path below) saves another 10,509 cells and
900 um², and ``make test-error_collector`` passes with all three.

.. list-table:: Readout registers, ``UNIT=krk_readout_regs``
   :header-rows: 1

   * - RTL
     - Cells
     - Area (um²)
     - Flop-to-flop slack (ps)
   * - Indexed read select (before)
     - 35,262
     - 4,896.1
     - 2,280.4
   * - One-hot AND-OR read select, on the copy
     - 31,113
     - 4,632.0
     - 2,294.1
   * - One-hot AND-OR read select (in the RTL)
     - 31,177
     - 4,635.6
     - 2,272.9
   * - One-hot select and a clock gate per register
     - 21,568
     - 3,687.3
     - 2,288.7

The readout registers have 6,446 flops with asynchronous reset, which take
2,444 um². They hold the shadow and the active discriminator set of every
channel (165 bits each), the two 32-bit counters of every channel and the two
response registers. Synthesis already merges the 16 copies of the weight
request into one. The register read indexes the shadow sets and the counters
with the channel number, which Yosys builds as a tree of two-input
multiplexers over 229 bits. A decoded channel and an AND-OR tree, as in the
wait unit, save 4,149 cells and 264 um² on the copy. In the RTL they save 4,085
cells and 260.5 um², the worst slack going from 1,669.5 ps to 1,646.8 ps, and
``make test-discriminator`` and the readout top-level tests pass.

The shadow registers load only on a register write and the active set only on
a commit. One clock gate per shadow register and one per active set, 144
gates in all (``ICGx1_ASAP7_75t_R`` behind a wrapper), remove the hold
multiplexers of 5,280 flops. That saves a further 9,545 cells and 945 um².
``make test-discriminator`` passes with each of the two changes.

.. list-table:: Record path, ``UNIT=krk_record_path``
   :header-rows: 1

   * - RTL
     - Cells
     - Area (um²)
     - Flop-to-flop slack (ps)
   * - Channel in every staged record (before)
     - 47,747
     - 6,882.1
     - 1,730.9
   * - Channel taken from the staging index
     - 46,383
     - 6,667.3
     - 1,858.7
   * - Channel from the index and only the fields a source can set
     - 41,901
     - 5,981.5
     - 1,809.8
   * - A clock gate per staged record, alone
     - 28,129
     - 5,191.2
     - 1,814.0
   * - Channel from the index and a clock gate per staged record
     - 27,475
     - 5,047.0
     - 1,829.2

With four staged records per channel, the record path had 9,440 data flops,
which took 3,441 um². They held 64 local and 16 remote staged records of 110
bits (synthesis drops the 18 constant bits of a record), four error records and
the output record. The rest is mostly the hold multiplexers and the AND-OR tree
that selects the granted record from the 80. A staged record needs no channel
number, because its place in the staging gives it. A remote result carries no
IQ and sets only the six flags of its link entry and the remote flag, and a
local result never sets the timeout, link gap or remote flag. Remote staging
then needs 54 bits and local staging 103. ``make test-dma_directed`` and
``make test-dma_random`` pass with the channel change alone. With the fields
reduced as well, ``make test-dma_directed`` failed as long as its testbench
drove remote results with IQ and local results with the timeout and link gap
flags, which no unit produces. The stimulus now follows the result formats.

Each staged record loads only when its channel accepts a result into it. One
clock gate per staged record, 80 in all, removes the hold multiplexers of
8,800 flops and saves 19,618 cells and 1,691 um². ``make test-dma_directed``
and ``make test-dma_random`` pass on the gated copy, and on the copy that also
takes the channel from the index.

A clock gate changes the clock tree. Before gates are adopted, the wrapper
needs a latch model for simulation, which ``make elab`` must accept with a
reason, and timing needs clock-gating checks and a look at hold after clock
tree synthesis. None of that was run here.

The RTL now takes the channel of a staged record from its index and stages
only the fields that each source can set. The first change came with the
credit that the record path returns to each integrator for its local results
(16 times 3 bits), and the integrators' pacing kept the four-record staging.
Each run used ``SYNTH_CORES=2`` and ``SYNTH_KEEP_MODULES=``, the last one in a
work area of its own (``SYNTH_BUILD``):

.. list-table::
   :header-rows: 1

   * - ``krk_record_path``
     - Cells
     - Area (um²)
     - Flops
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - Channel in every staged record (before)
     - 47,747
     - 6,882.1
     - 9,635
     - 1,132.8
     - 1,730.9
   * - Channel from the index, credits
     - 46,707
     - 6,721.1
     - 9,363
     - 1,132.7
     - 1,758.4
   * - Channel from the index, credits, fields a source can set
     - 41,877
     - 6,023.9
     - 8,339
     - 1,226.6
     - 1,842.7
   * - Ten staged records per channel, 4-bit credits (in the RTL)
     - 92,903
     - 13,377.2
     - 18,403
     - 1,112.3
     - 1,639.8

The record path loses 5,870 cells and 858.2 um², an eighth of its cells,
with ``make test-dma_directed`` and ``make test-dma_random`` passing. The
clock gates were not applied, for the reasons above.

The local staging then grew from four to ten records per channel, so that a
burst that the order store sends ahead of a window result always fits (see
the specification, Record path). The credits grew to 4 bits. The record path
went from 41,877 to 92,903 cells and from 6,023.9 to 13,377.2 um², and its
flops from 8,339 to 18,403, nearly all of them in the 96 new staging places.
The worst slack, from ``local_i`` into the discard count, fell from 1,226.6
to 1,112.3 ps, and the flop-to-flop slack, from the staging valid bits into
the drop count, to 1,639.8 ps. The integrator and the chip were not
synthesized again after this change.

The capture buffer delayed the 64-bit timestamp by ``SAMPLE_TO_INTEGRATOR``
(6) cycles with its own line, alongside the integrators' shared line in
``krk_readout``. The shared line now carries the whole timestamp, and the
capture buffer takes its last stage on ``sample_time_i``. The capture entries
and ``START_TIME`` are unchanged. ``make synth-unit UNIT=krk_capture``
measured:

.. list-table::
   :header-rows: 1

   * - ``krk_capture``
     - Cells
     - Area (um²)
     - Flops
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - Own delay line (before)
     - 4,483
     - 7,307.8
     - 731
     - 1,797.4
     - 2,334.8
   * - Shared line (in the RTL)
     - 4,077
     - 7,165.9
     - 347
     - 1,744.4
     - 2,281.8

The capture buffer loses its 384 delay flops and 141.9 um². The shared line
gains the upper 24 bits of the timestamp in each of its six stages, 144 flops
or about 52 um² at the flop area of the stat file (computed, not synthesized,
because ``krk_readout`` holds the whole NCO and mixer bank). The chip
therefore saves 240 flops and about 90 um². The capture and readout top-level
tests pass.

Layout
------

Both chips are far above the 40,000 cells that one layout run can take on
this machine, so ``make pnr`` lays out the distinct units one at a time with
the stock flow, each flattened at its chip parameters. It uses the same
``config.mk`` and ``constraint.sdc`` as synthesis, so every port keeps its
maximum delay of a quarter of the period and its minimum delay of a twentieth
(inputs) or a fiftieth (outputs). The flow
routes the unit, extracts its parasitics and times it at the slow corner (WC)
and the fast corner (BC). ``syn/pnr_corners.tcl`` runs after the flow's final
report and writes, for each unit, the cell count without fill and tap cells,
the macros, the area, the utilization, the signal nets left without a wire,
the worst setup and hold slack of each corner, and the worst recovery and
removal slack of each corner. ``syn/pnr_report.py`` reads
those figures and the router's violation report and prints one line per unit.
A missing report, a missing figure or a line it cannot parse fails the unit.

.. code-block:: sh

   make pnr UNIT=krk_timebase   # one unit, in build/pnr/krk_timebase/
   make pnr                     # every unit of PNR_UNITS in turn, then the table
   make pnr-report              # the table of the units already laid out

A unit passes when every net is routed, the router leaves no violation, and
no setup slack at WC and no hold slack at BC or WC is negative at the 3.0 ns
clock, and no recovery slack at WC or BC and no removal slack at BC or WC is
negative. The corner report gives the worst recovery and removal slack of each
corner. A unit that reports none fails, unless its routed netlist holds no
flop with an asynchronous clear (``DFFASRHQNx1``), so that it has no such check,
as the sine unit does. The SDC has no timing exception
apart from the false path from a chip top's ``rst_ni`` into its reset
synchronizer, whose reason it gives. The reset tree of a whole chip is
timed only where a chip is laid out, which this tree does not do.

Clock tree synthesis repairs hold with a margin of 15 ps
(``HOLD_SLACK_MARGIN``) on every unit but the capture buffer. Without it the
routed timebase missed hold at BC by 2.5 ps. In the capture buffer routing
took 34 ps of hold from the data paths into the macros, whose clock pins end
far from the flops, so that the paths repaired to 15 ps ended at -19.3 ps at
BC, and the capture buffer is repaired with a margin of 50 ps. With it, the repair stopped on the tool's buffer limit
(20 % of the cells) in the DMA engine, the global registers and the link
receiver, whose many short paths from input ports and between flops all need
delay against the clock tree's insertion delay and the 50 ps clock
uncertainty. ``syn/pnr_hold.tcl`` raises that limit to 60 % for the repair at
clock tree synthesis and after global routing. The clock, the port delays and
the margin are unchanged. Units with many pins for their cells, and the
capture buffer, whose ``fakeram7_2048x39`` macros are 166.6 um tall, are
placed at a lower utilization (``pnr_settings`` in ``syn/pnr.mk``). The record
path (92,903 cells), the router (333,455 cells) and the NCO channel (90,586
cells) are past the 40,000 cells of one run, so they are laid out at reduced
sizes, the record path with four channels, the router with two sequencers and
one parity unit and the NCO channel with two lanes (``NumLanes``), and their
wait and parity units and the sine unit alone at full size. The integrator
(41,099 cells) is laid out by its window context, which holds its multipliers
and accumulators. The error collector is laid out
with the full chip's 70 sources.

The table below gives the runs made with a false path from ``rst_ni``, which
check no recovery or removal. The README's layout table gives the runs with
the reset timed and the units not yet laid out again that way.

.. list-table:: Layout at 3.0 ns, slow corner for setup, both corners for hold
   :header-rows: 1

   * - ``make pnr`` arguments
     - Cells
     - Macros
     - Area (um²)
     - Utilization
     - Setup WC (ps)
     - Hold BC (ps)
     - Hold WC (ps)
     - Violations, unrouted nets
     - Verdict
   * - ``UNIT=krk_timebase``
     - 7,048
     - none
     - 988.6
     - 43.7 %
     - 889.4
     - 6.9
     - 41.5
     - 0, 0
     - pass
   * - ``UNIT=krk_time_copy``
     - 356
     - none
     - 47.0
     - 15.6 %
     - 1,959.1
     - 60.5
     - 25.4
     - 0, 0
     - pass
   * - ``UNIT=krk_link_regs``
     - 1,718
     - none
     - 239.9
     - 21.7 %
     - 1,652.6
     - 9.7
     - 25.1
     - 0, 0
     - pass
   * - ``UNIT=krk_parity_unit``
     - 10,961
     - none
     - 1,127.0
     - 12.7 %
     - 197.6
     - 12.4
     - 55.9
     - 0, 0
     - pass
   * - ``UNIT=krk_sincos``
     - 4,629
     - none
     - 542.0
     - 40.0 %
     - 1,286.0
     - 15.7
     - 30.0
     - 0, 0
     - pass
   * - ``UNIT=krk_dma_regs``
     - 2,737
     - none
     - 352.5
     - 22.0 %
     - 1,353.7
     - 10.5
     - 22.9
     - 0, 0
     - pass
   * - ``UNIT=krk_ingress``
     - 7,111
     - none
     - 941.1
     - 43.5 %
     - 512.0
     - 11.5
     - 27.3
     - 0, 0
     - pass
   * - ``UNIT=krk_global_regs``
     - 3,492
     - none
     - 465.9
     - 25.4 %
     - 826.1
     - 11.2
     - 25.8
     - 0, 0
     - pass
   * - ``UNIT=krk_link_tx``
     - 11,966
     - none
     - 1,585.0
     - 49.2 %
     - 949.3
     - 11.8
     - 33.3
     - 0, 0
     - pass
   * - ``UNIT=krk_dma_engine``
     - 9,672
     - 2 ``fakeregfile_128x64``
     - 1,729.7
     - 46.8 %
     - 360.3
     - 11.6
     - 36.7
     - 0, 0
     - pass
   * - ``UNIT=krk_discriminator``
     - 18,706
     - none
     - 2,356.6
     - 46.6 %
     - 759.1
     - 12.9
     - 53.4
     - 0, 0
     - pass
   * - ``UNIT=krk_router_regs``
     - 5,477
     - none
     - 531.2
     - 20.5 %
     - 1,296.2
     - 10.9
     - 36.1
     - 0, 0
     - pass
   * - ``UNIT=krk_link_rx``
     - 10,149
     - none
     - 1,510.7
     - 47.9 %
     - 1,449.9
     - 10.3
     - 42.8
     - 0, 0
     - pass
   * - ``UNIT=krk_capture``
     - 9,481
     - 2 ``fakeram7_2048x39``
     - 7,644.2
     - 21.2 %
     - 1,502.2
     - 12.7
     - 87.2
     - 0, 0
     - pass
   * - ``UNIT=krk_host``
     - 11,874
     - none
     - 1,241.2
     - 10.3 %
     - 785.4
     - 9.4
     - 66.9
     - 0, 0
     - pass
   * - ``UNIT=krk_mixer``
     - 18,220
     - none
     - 2,237.9
     - 40.6 %
     - 1,025.8
     - 14.9
     - 48.8
     - 0, 0
     - pass
   * - ``UNIT=krk_readout_regs``
     - 45,357
     - none
     - 5,859.1
     - 50.7 %
     - 1,133.5
     - 6.0
     - 65.9
     - 0, 0
     - pass
   * - ``UNIT=krk_record_path``
     - 36,771 at 4 channels
     - none
     - 4,653.9
     - 50.6 %
     - 1,180.7
     - 11.8
     - 65.7
     - 0, 0
     - pass
   * - ``UNIT=krk_event_queue``
     - 26,635
     - none
     - 3,413.1
     - 44.8 %
     - 422.5
     - 12.3
     - 62.0
     - 0, 0
     - pass
   * - ``UNIT=krk_wait_unit``
     - 10,708
     - none
     - 1,186.9
     - 28.1 %
     - 505.4
     - 13.4
     - 35.4
     - 0, 0
     - pass
   * - ``UNIT=krk_barrier``
     - 25,194
     - none
     - 2,855.7
     - 36.1 %
     - 1,116.2
     - 8.4
     - 52.6
     - 0, 0
     - pass
   * - ``UNIT=krk_nco_channel``
     - 29,744
     - none
     - 3,477.0
     - 40.5 %
     - 862.1
     - 11.2
     - 51.1
     - 0, 0
     - pass

The timebase, link register and parity unit rows were laid out on the RTL of
the release before, which this release did not change. The other rows are of
this release's RTL. The DMA engine was laid out again, in 12 min 37 s, on the
RTL with the turn of buffered records behind an overflow record, which gives
its row. On the RTL before it, it passed with 9,690 cells and 454.9 ps of
setup at WC. The DMA engine missed hold at BC by 15.1 ps when it was
repaired without a margin. With the margin and the raised buffer limit it
passes, and its hold buffers take it from 6,338 to 9,690 cells. A register in
front of its macro pins, proposed before, would not have helped, because the
failing read address already comes straight from flops and the miss is the
macros' late clock pin against their 50 ps hold time.

The mixer and the readout registers passed on their first attempts, and the
record path, at four channels, on its second (its first did not finish). The
record path's run took 3 h 16 min, of which about 1 h 34 min it was held in
global routing to leave memory to the others. The readout registers, 31,177
cells in synthesis, came out of layout with 45,357, and their detailed routing
took 2 h 8 min at up to 13.6 GB. The capture buffer first passed on its third
attempt, with the 50 ps margin, after a floorplan that its macros did not fit
and a run that ended at -19.3 ps of hold at BC, and it passed again at the
first run on the RTL in which its start time resets, which gives its row. The
wait unit passed on its third attempt, at 25 % utilization, in 59 min,
after a first attempt that did not finish and a second, at 40 % utilization,
stopped in detailed routing with 14,159 violations. Its first detailed routing iteration again
left about 6,600 violations, which the later iterations cleared. The barrier
passed on its third attempt, at 30 % utilization, in 45 min, after a first
attempt stopped for the smaller units and a second, at 40 % utilization,
stopped by the memory limit in detailed routing with 4,199 violations. The
NCO channel passed on its first complete run, in 33 min, after a first
attempt stopped for the smaller units. The
event queue passed on its fourth attempt, the first on the RTL in which the
trigger queue keeps the identifier of the trigger on its port, in 1 h 41 min
beside the sequencer's run. Of its earlier attempts, on the RTL before that
change, the first, without the hold margin, missed hold at BC by 0.6 ps, the
second was stopped by the machine's memory limit in detailed routing and the
third passed. The link receiver passed on its
fourth attempt, after a stop on the hold buffer limit, a run that did not
finish and a run stopped by the memory limit with one violation left. The host
passed on its fourth attempt at 7 % utilization, after a pin placement at 40 %
that its 4,391 pins did not fit, a run that did not finish and a run stopped
to leave memory to the others.

Detailed routing takes most of a unit's run time and memory. It took 3 to
14 GB per unit on this machine, more for a larger die than for more cells
(the capture buffer took 8.5 GB for 9,291 cells at 21 % utilization, the
sequencer over 12 GB), so only two large units fit beside each other in
24 GB. The runs shared the machine with each other, the chip synthesis, the
simulations and a CI run, at a load average of 4 to 20. A detail route that
started with less than 9 GB free was held until 13 GB were free, and the wall
time of such a run includes the wait.

The sequencer's second run, with the cursor's own retire, met setup at WC
with 54.0 ps, where the first had missed it by 11.0 ps on the path from
``time_i`` through the event lookahead check. It missed hold at BC by
17.1 ps on the paths from the host write data register into the instruction
memory macros, the case that the 50 ps hold margin closed in the capture
buffer. Its third run, with that margin, met hold at both corners (10.5 ps at
BC and 126.0 ps at WC) and missed setup at WC by 31.8 ps. The failing path
starts at the sequencer's ``index_i`` port and reaches the timeline's cursor.
Hold repair placed 22 buffers, about 635 ps, behind that port, because its
minimum input delay of 150 ps arrives before the capture clock, which has about
300 ps of insertion delay, and the 50 ps margin asks for more. In the chips
``index_i`` is a constant of each sequencer instance, so the path does not
exist there, but the unit run times it as a port with the budget of every
other port. The unit run therefore reads ``syn/constraint_sequencer.sdc``,
which sources the common constraints and sets a false path from ``index_i``
with its reason.

The fourth run, with that false path, closed hold at clock tree synthesis
with 12,092 hold buffers and no setup violation, and after global routing it
had 118.2 ps of setup slack at WC, with hold repaired to the 50 ps margin by
242 more buffers. Its detailed routing was stopped twice by the machine's
memory, with the kernel ending the router. The first time it held 12.5 GB,
halfway through the first iteration, which had left 1,405 violations by then.
It was then started again from its global routing with the same settings, and
stopped at 14.7 GB, 40 % into the second iteration, after the first had left
6,241 violations and the second was at 4,839. Both times a unit in the other
slot and the work of other builds held 8 to 10 GB. Its detailed routing needs
about 15 GB, so it must run with no other large job on the machine.

The error collector's second run, at 30 % utilization, stopped in clock tree
synthesis when hold repair reached its limit of 17,804 buffers (60 % of
29,669 instances). The run was repeated up to the flow's ``cts`` stage with the
arguments of ``make pnr UNIT=krk_error_collector`` and stopped at the same
count with -132.5 ps on ``staged_q[217]``. That figure is the slack at WC,
because the repair reports the worse corner. At the stop the worst hold slack
was -76.7 ps at BC and -132.5 ps at WC, on 4,238 and 4,174 endpoints.

The path was read with OpenSTA on the design as it stood after clock tree
synthesis and before repair (``report_checks -path_delay min -format
full_clock_expanded``):

.. list-table:: Hold path to ``staged_q[217]`` after clock tree synthesis, before repair
   :header-rows: 1

   * - Figure
     - BC
     - WC
   * - Data arrival at the D pin (ps)
     - 174.1
     - 202.2
   * - Launch clock latency (ps)
     - 0.0
     - 0.0
   * - Capture clock latency (ps)
     - 226.8
     - 340.4
   * - Library hold time (ps)
     - 9.8
     - 22.4
   * - Hold slack (ps)
     - -112.4
     - -210.6

The startpoint is the input port ``event_i[192]``, bit 9 of the detail field
of source 3. It drives only its port buffer, and the path reaches the flop
through one AO21, the multiplexer that holds the staged bit. Of the 174.1 ps of
arrival at BC, 150 ps is the minimum input delay. The launch clock has no
latency, because an input delay is counted from the ideal clock edge, while
the capture clock passes the root buffer and five levels of a tree for 5,174
flops. With the 50 ps clock uncertainty and the 15 ps margin the path needs
127.4 ps more delay at BC and 225.6 ps at WC, so WC sets the repair.
Setup through the same D pin has 1,273.0 ps at WC and did not limit it.

The cause is the number of such paths, not a fault in the logic. The
collector loads every staged bit from its port in the cycle of arrival, as
specified. Of the 4,877 endpoints with negative hold slack at BC, 4,862 start
at an input port, and so do all 4,840 at WC. The platform's don't-use list
drops every ``xp`` cell and with them the hold buffers ``HB1xp67`` to
``HB4xp67``, so the repair had only ``BUFx2``, about 25 ps each at WC. The
repair visits the endpoints in order of slack. ``staged_q[217]``, the first,
received one buffer behind each driver of its path (the port, the port buffer
and the AO21) and went from -210.6 ps to -132.5 ps. The other endpoints used
the rest of the limit before the first pass ended, so the repair never
returned to it. Run on the same design with the limit at 100 %, the first
pass took 18,552 buffers and the repair stopped at 29,676 buffers with
-67.4 ps left at WC, so a higher limit alone does not close hold. Clock trees
built from clusters of 10 and of 40 flops (``CTS_CLUSTER_SIZE``) moved the
worst slack before repair by 8 ps and 3 ps, and both runs stopped at the
limit as well.

``syn/pnr.mk`` therefore gives the error collector a don't-use list that
keeps the hold buffers and still drops every other ``xp`` cell. On the same
placement the repair then closed hold with 16,913 buffers, nearly all
``HB4xp67``. Run from synthesis up to the ``cts`` stage with that list,
synthesis used 1,683 hold buffer cells, the port buffers became ``HB3xp67``,
and the repair closed hold with 7,805 buffers. After clock tree synthesis the
worst hold slack was 12.7 ps at BC and 20.0 ps at WC, with 552.4 ps of setup
at WC, in 44,101 instances. The third layout run, ``make pnr
UNIT=krk_error_collector`` with the list, closed hold at clock tree synthesis
with 7,805 hold buffers and no setup violation. The first iteration of
detailed routing then left 14,281 violations at 13 GB on the die of 30 %
utilization, whose cells now include the hold buffers, and the run was stopped
in the second iteration at the end of this release's work. A larger die would
give the router room, at the cost of its memory, which grows with die area.

The integrator's second run left 5,612 violations after the first iteration of
detailed routing. To find the congestion, its flow was run again at the same
settings as far as global routing (the ORFS ``grt`` target, with the arguments
that ``make pnr UNIT=krk_integrator`` passes). Global routing ended with no
overflow on any layer after one extra iteration, at 29.5 % of the derated M2
resource and 24.8 % of M3, and wrote no congestion report. The congestion does
not sit in one block of logic. Global placement reported 4,492 um² of movable
cells, 37.8 % of the free core. Read from the design after global routing, the
cells fill the left two thirds of the core at about the 0.60 target density
and leave the right third empty. Of the 5 um squares of the core outside the
macro and its halo, the median holds 53 % cell area and 30 % hold less than 10 %. The eight
22 x 16 multipliers of the two contexts, about half of the cells, take the
middle of the die. The six 128-bit weight word registers of the contexts lie
in a column along the macro's data pins, and the order store and the port
logic take the lower left corner. The routing guides of all three regions ask
for about as many M2 and M3 tracks as an average gcell holds. Clock tree
synthesis added 4,875 hold buffers to the 35,690 cells of placement, in the
same regions.

The integrator is therefore placed at a target density of 0.45 on the same
die (``pnr_settings`` in ``syn/pnr.mk``). A lower utilization would also
spread the cells, but it enlarges the die, and the router's memory grows with
die area, which stopped the first run. No RTL was changed.

At 0.45 the flow was run again as far as global routing, and detailed routing
was not run. The cells now cover the core apart from the macro. The median
5 um square holds 43 % cell area, 9 % of the squares hold less than 10 %, and
the fullest holds 65 % (84 % at 0.60). Global routing found no overflow
without an extra iteration. Its wires grew from 215,074 um to 232,339 um, so
that M2 rose to 34.0 % and M3 to 28.4 %, but the busiest 10 um square of the
routing guides now asks for 96 % of the M2 and M3 tracks of an average gcell,
against 119 % at 0.60. The longer wires cost setup slack. At WC after global
routing the worst path, from ``acq_i`` through the booking into the fetch
address of a context, fell from 364.3 ps to 62.7 ps. Hold repair after global
routing added 388 buffers, against 39 at 0.60.

These units have no passing layout yet:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - State
   * - ``krk_integrator``
     - 36,229 and 1 macro (synthesis)
     - not run again in this release, because it needs the machine alone and
       the machine was shared with two layout runs and the chip synthesis; first attempt stopped by the machine's memory limit in detailed routing after 2 h 34 min; second attempt stopped in the second iteration of detailed routing after 1 h 36 min, with 5,612 violations left by the first iteration at 11.4 GB; global routing again at the same settings left no overflow, with the cells packed into two thirds of the core; at a target density of 0.45, set in ``syn/pnr.mk``, global routing left no overflow and 62.7 ps of setup slack at WC; detailed routing not run
   * - ``krk_sequencer``
     - 30,507 and 4 ``fakeram7_2048x39`` (layout, third attempt)
     - first attempt: setup -11.0 ps at WC on the port path from ``time_i`` into the timeline's cursor; second attempt, with the cursor's own retire: setup 54.0 ps and hold 32.5 ps at WC, but hold -17.1 ps at BC into the instruction memory macros; third attempt, with the 50 ps hold margin: hold 10.5 ps at BC and 126.0 ps at WC, but setup -31.8 ps at WC from the ``index_i`` port, behind 22 hold buffers, into the timeline's cursor; every net routed and no violation in all three; fourth attempt, with ``index_i`` false-pathed: 118.2 ps of setup at WC after global routing, detailed routing stopped twice by the machine's memory (at 12.5 GB and 14.7 GB), 6,241 violations after the first iteration
   * - ``krk_error_collector``
     - 27,836 at 70 sources (synthesis)
     - first attempt stopped in pin placement (4,483 pins at 40 %); second attempt, at 30 %, stopped in clock tree synthesis when hold repair reached its buffer limit (17,804 ``BUFx2``) with -132.5 ps left at WC on ``staged_q[217]``; third attempt, with the hold buffers allowed, closed hold at clock tree synthesis with 7,805 hold buffers and no setup violation, but the first iteration of detailed routing left 14,281 violations at 13 GB, and the run was stopped in the second iteration at the end of this release's work; a fourth attempt, at 24 % utilization and a target density of 0.45, is set in ``syn/pnr.mk`` and was not run, because its detailed routing needs about 15 GB and the other slot never held a unit small enough beside it
   * - ``krk_router``
     - 333,455 at full size, 40,864 at 2 sequencers and 1 parity unit (synthesis)
     - not laid out at 2 sequencers and 1 parity unit, for the machine's time and memory in this release; the reduced router has 8,084 pins, which the core at 20 % would not hold, so ``syn/pnr.mk`` sets 13 %

The layout runs shared the machine with the simulations, the chip synthesis
and each other, at a load average of 12 to 40 on eight cores, so the sine unit
of 4,629 cells took 87 minutes, most of it in detailed routing.

Layout at 24 qubits
-------------------

``make pnr UNIT=... PNR_QUBITS=24`` lays a unit out at the 24-qubit size in
a work area of its own, with the settings of ``syn/pnr.mk`` for that size.
Twelve units have parameters that differ at 24 qubits. The record path and
the readout registers are left out for the reasons given there. A unit
passes on the same terms as at 16 qubits.

The ports of most units grow faster than their cells at this size, so pin
placement rather than routing sets their utilization. Pin placement finds
about 10.4 places per micron of core edge on M4 and M5, so a unit with P pins
and a synthesized area A fits below a utilization of A (41.8 / P)². Each unit
is given a utilization that leaves a tenth or more of the places spare. The
areas below are from the synthesis step that ``make pnr UNIT=...
PNR_QUBITS=24`` runs (the flow's ``synth`` target with the same arguments),
and the places are those that pin placement reported.

.. list-table:: Pins and utilization at 24 qubits
   :header-rows: 1

   * - Unit
     - Pins
     - Synthesized area (um²)
     - Utilization
     - Pin places
   * - ``krk_host``
     - 5,996
     - 1,015.9
     - 4 %
     - 6,660
   * - ``krk_parity_unit``
     - 5,329
     - 1,276.5
     - 6 %
     - 6,096
   * - ``krk_barrier``
     - 4,786
     - 4,681.8
     - 20 %
     - 6,396
   * - ``krk_link_rx``
     - 3,041
     - 1,861.5
     - 20 %
     - 4,040
   * - ``krk_wait_unit``
     - 2,967
     - 1,383.0
     - 15 %
     - 4,020
   * - ``krk_link_tx``
     - 2,937
     - 1,955.1
     - 30 %
     - 3,384
   * - ``krk_router_regs``
     - 2,903
     - 616.2
     - 10 %
     - 3,292
   * - ``krk_global_regs``
     - 379
     - 388.3
     - 20 %
     - 1,856

.. list-table:: Layout at 24 qubits, 3.0 ns, slow corner for setup, both corners for hold
   :header-rows: 1

   * - ``make pnr`` arguments
     - Cells
     - Area (um²)
     - Utilization
     - Setup WC (ps)
     - Hold BC (ps)
     - Hold WC (ps)
     - Violations, unrouted nets
     - Verdict
   * - ``UNIT=krk_global_regs PNR_QUBITS=24``
     - 3,728
     - 493.3
     - 25.6 %
     - 841.8
     - 11.7
     - 27.1
     - 0, 0
     - pass
   * - ``UNIT=krk_wait_unit PNR_QUBITS=24``
     - 14,452
     - 1,598.3
     - 17.4 %
     - 526.2
     - 10.4
     - 47.0
     - 0, 0
     - pass
   * - ``UNIT=krk_link_rx PNR_QUBITS=24``
     - 16,173
     - 2,277.5
     - 24.5 %
     - 1,449.8
     - 9.6
     - 54.3
     - 0, 0
     - pass
   * - ``UNIT=krk_router_regs PNR_QUBITS=24``
     - 9,166
     - 809.9
     - 13.2 %
     - 1,074.7
     - 12.0
     - 31.3
     - 0, 0
     - pass
   * - ``UNIT=krk_link_tx PNR_QUBITS=24``
     - 18,838
     - 2,420.0
     - 37.3 %
     - 591.0
     - 11.8
     - 41.6
     - 0, 0
     - pass
   * - ``UNIT=krk_host PNR_QUBITS=24``
     - 15,335
     - 1,555.6
     - 6.1 %
     - 634.1
     - 10.9
     - 79.0
     - 0, 0
     - pass
   * - ``UNIT=krk_link_regs PNR_QUBITS=24``
     - 2,097
     - not recorded
     - 21.9 %
     - 1,637.2
     - 10.7
     - 24.8
     - 0, 0
     - pass

The parity unit passed on its attempt at 6 % utilization in 44 min 27 s
(16,284 cells, 1,673.9 um², 7.9 % utilization, setup 87.3 ps at WC, hold
14.0 ps at BC and 66.9 ps at WC, no violation and no unrouted net), although
global routing had left 11.8 ps of negative setup slack at WC on the path from
``member_i`` to ``result_o``, which spends both port budgets across a core of
21,218 um². Earlier attempts stopped in pin placement at the 16-qubit
utilization (5,329 pins for 4,728 places) and at 7 % were lost with the
machine or stopped unfinished.

The global registers passed on their first attempt in 12 min 35 s, at a
peak of 2.2 GB, and the link receiver on its first in 32 min 54 s, at a peak
of 9.8 GB, after 2,270 violations in the first iteration of detailed routing.
The router registers passed on their first attempt at 10 % in 17 min 12 s,
at a peak of 4.6 GB, and the link transmitter on its first at 30 % in
45 min 8 s, at a peak of 6.2 GB, after 4,918 violations in the first
iteration. The host passed on its first attempt at 4 % in 41 min 57 s. Its
core of 25,333 um² took the router to a peak of 14.0 GB, more than any other
unit at this size, although it has fewer cells than the link transmitter.
The wait unit passed at 15 % utilization and a placement density of 0.30 in
1 h 30 min, of which detailed routing took 1 h 19 min at up to 8.5 GB. Its
first iteration left 13,081 violations and the sixth none. An earlier attempt
at the 0.60 density, in which placement had packed the cells into about a
quarter of the core, left 27,955 after the first iteration and was stopped. The link registers' row is from the RTL before the link
transmitter's counting function, which did not change them, and its work area
was lost with the machine, so its figures are those its report gave at the
time. The NCO channel has no size parameter, because the feedline select is in
``krk_nco_mixer``, so its 16-qubit row stands for both sizes.

These units have no passing layout at 24 qubits yet:

.. list-table::
   :header-rows: 1

   * - Unit
     - State
   * - ``krk_barrier``
     - the first attempt, at 20 %, closed hold at clock tree synthesis with
       14,262 hold buffers and no setup violation, was held at the start of
       detailed routing for memory, and was stopped unfinished in the first
       iteration of detailed routing, with 8,005 violations at 70 % of it and
       14.3 GB, to leave the machine to a CI run at the end of the work
   * - ``krk_router`` (2 sequencers, 1 parity unit)
     - not run; it has 59,515 cells and 11,804 pins in synthesis, which fill
       the places of a core at 11 %, so ``syn/pnr.mk`` sets 8 %, and it is past
       the 40,000 cells of one run
   * - ``krk_error_collector`` (104 sources)
     - not run; it has 6,557 pins and 5,612 um² in synthesis and is set to
       18 % with the target density of 0.45 of its 16-qubit setting

What was not run
----------------

- Hold timing at the fast corner and timing after placement were run by
  ``make pnr`` only on the units in the layout table above.
- The chips were timed with extracted models of their large modules, which
  keep the boundary arcs and leave the inside paths to each module's own run.
  A flat run of the current netlists was not made.
- The flattened ``krk_nco_mixer`` row predates the current sine table.
- The clock gates under Area were measured on copies and are not in the RTL.
- Neither chip was synthesized again after the router's load-cycle fix and
  the DMA engine's enable term.
