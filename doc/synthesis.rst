Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow scripts on the ASAP7
platform and timed with OpenSTA at the slow corner against the 333.33 MHz
clock. The setup is in ``syn/``. ``config.mk`` is the flow configuration of
both chips, ``constraint.sdc`` holds the timing constraints, ``synth.mk`` adds
the make targets and ``timing.tcl`` writes the timing report. You can
synthesize one unit at a time or the whole full chip, and both produce the same
report.

Running
-------

Set ``FLOW_HOME`` to the ``flow`` folder of OpenROAD-flow-scripts, then run
from the repository root:

.. code-block:: sh

   make synth-unit UNIT=krk_event_queue   # one module at its default parameters
   make synth                             # the full chip, krk_qrs_top

``synth-unit`` takes any module of the full-chip file list as ``UNIT``. Each
run works in ``build/synth/MODULE/``, which is the flow's ``WORK_HOME``, and
prints its progress and then the summary of the timing report.

.. list-table::
   :header-rows: 1

   * - File in ``build/synth/MODULE/``
     - Contents
   * - ``synth.log``
     - output of the flow's synthesis steps
   * - ``results/asap7/MODULE/base/1_2_yosys.v``
     - synthesized netlist
   * - ``reports/asap7/MODULE/base/synth_stat.txt``
     - cell count and area by cell type
   * - ``timing.rpt``
     - constraint check, the 20 worst endpoints, the worst path with fanout,
       load and slew, and the summary
   * - ``timing.log``
     - output of the timing run

The summary gives the cell count and the area (macros included, in um²), the
macros, the worst setup slack, the total negative slack with the number of
failing endpoints, and the worst slack between two flops. The last figure
leaves out the port budgets, so it shows what the unit itself needs.

The flow only reruns synthesis when a source, a library or the SDC file has
changed. Note that it depends on every file of the file list, so a change to
any unit synthesizes the unit you name again. A unit takes from under a minute
(``krk_ingress``) to over an hour and a half (``krk_nco_mixer``), and
``make synth`` takes hours, so run the large ones in the background.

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
     - the ``.sv`` files of ``rtl/krk_full.f``, or ``rtl/krk_drive.f`` with
       ``KRK_BUILD=drive``
   * - Macros
     - ``fakeram7_2048x39``, ``fakeram_256x128`` and ``fakeregfile_128x64``
       from the platform
   * - Corners
     - ``WC`` for setup, ``WC`` and ``BC`` loaded
   * - Hierarchy
     - flattened for ``synth-unit``, large modules kept for ``synth``

Because the RAM wrappers place a macro for every array over 4,096 bits, the
flow's memory limit (``SYNTH_MEMORY_MAX_BITS``) is raised only to 4,608 bits.
That admits the 256 x 18 quarter-wave sine tables, which Yosys infers as ROMs
and maps to gates. Any other array over 4,096 bits stops synthesis.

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
   * - ``rst_ni``
     - false path from the port

The port budgets assume that a flop in the neighbouring block launches or
captures every port, so each side of a port has a quarter of the period. The
same file serves a unit, where the ports are the unit's own, and a chip top.
``sync_i`` is synchronous to the reference clock that the chips share, so it is
timed like any other input. The reset is asserted asynchronously and released
through the reset synchronizer, so no path from ``rst_ni`` is timed.

The netlist is timed before placement, so there is no wire load and the clock
is ideal. Recovery and removal checks are turned off, because the reset nets
are not buffered until placement. Every flop data pin, macro pin and output is
timed. Expect some of the margin below to go to wires and clock skew in
layout.

Measured results
----------------

All figures are at the slow corner with the 3,000 ps period. Each unit was
measured with ``make synth-unit UNIT=MODULE`` and the module's default
parameters. The bank (``krk_nco_mixer``) holds one ``krk_nco_channel`` and one
``krk_mixer`` per channel, and each ``krk_nco_channel`` holds six
``krk_sincos``. The ``krk_sincos`` row was measured after the sine table
gained its unbiased segment means and rounded correction. The
``krk_nco_channel`` and ``krk_nco_mixer`` rows were measured before that change
and have not been run again.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Area (um²)
     - Macros
     - Worst slack (ps)
     - Flop-to-flop slack (ps)
   * - ``krk_event_queue``
     - 29,317
     - 3,568.8
     - none
     - 812.4
     - 1,483.4
   * - ``krk_integrator``
     - 34,030
     - 5,818.6
     - 1 ``fakeram_256x128``
     - 787.4
     - 1,098.8
   * - ``krk_discriminator``
     - 14,591
     - 2,006.3
     - none
     - 883.2
     - 1,490.0
   * - ``krk_sincos``
     - 4,772
     - 545.2
     - none
     - 1,286.2
     - 1,893.7
   * - ``krk_nco_channel``
     - 28,482
     - 3,291.4
     - none
     - 1,085.2
     - 1,680.0
   * - ``krk_mixer``
     - 18,104
     - 2,212.3
     - none
     - 1,042.4
     - 1,691.8
   * - ``krk_nco_mixer``
     - 742,195
     - 88,047.2
     - none
     - 538.1
     - 1,053.1
   * - ``krk_ingress``
     - 5,719
     - 776.5
     - none
     - 552.2
     - 1,075.9
   * - ``krk_sequencer``
     - 17,561
     - 15,647.9
     - 4 ``fakeram7_2048x39``
     - 962.7
     - 1,485.0
   * - ``krk_router``
     - 333,455
     - 34,929.7
     - none
     - 1,062.9
     - 1,716.3
   * - ``krk_timebase``
     - 5,915
     - 870.1
     - none
     - 1,113.3
     - 1,523.6
   * - ``krk_barrier``
     - 19,346
     - 2,385.2
     - none
     - 1,396.4
     - 2,109.8
   * - ``krk_host``
     - 6,931
     - 849.8
     - none
     - 1,011.4
     - 2,310.6

No unit has a failing path. In every unit the worst path starts or ends at a
port, so a 750 ps port budget takes part of its margin. In ``krk_host`` it runs
from ``now_i`` to ``start_o`` with no flop in between, so it carries both
budgets. The NCO and mixer bank has the least margin (538.1 ps), from the
timestamp input to a phase accumulator, and the ingress follows (552.2 ps),
from the converter samples to the lane sum.

The event queue fires, re-arms and inserts in one cycle. Its worst path
between flops starts at the identifier of a stored entry and runs through the
cancel compare, the count of cancelled entries below each position, the
compaction shift and the insert select into the deadline of another entry. It
arrives after 1,426.4 ps, with 1,483.4 ps of slack.

What was not run
----------------

The host interface was measured without the record FIFO, the result DMA and
the capture buffer, which are not yet in the RTL. The link transmitter and
receiver are not yet in the RTL either. The drive-only chip was not
synthesized with these targets. Hold timing at the fast corner and timing
after placement belong to ``make pnr``.

``make synth`` of the full chip has not finished. Its first run stopped at the
flow's memory check on the error collector's staging array, which now sits in
flops. The second run kept the large modules apart and was still mapping them
after an hour, when it was stopped. The unit runs add up to more than 2.5
million cells, so expect the full chip to take several hours, and ``make pnr``
to need unit-by-unit or reduced-size runs.
