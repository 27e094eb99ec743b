DSP front end
=============

The front end of the readout path is one sample ingress per feedline
(``krk_ingress``) and the NCO and mixer bank (``krk_nco_mixer``). The ingress
cleans and flags the converter samples two cycles after the port, and the bank
turns them into one complex sample per channel four cycles later, so the
complex sample of port cycle *c* reaches the integrator in cycle *c* + 6. The
behaviour at the ports and registers is that of the interface specification,
which leaves a few choices to the implementation.

Sample ingress
--------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - logic
     - clock, asynchronous active-low reset
   * - ``feedline_i``
     - ``logic [FEEDLINE_W-1:0]``
     - index of the feedline, tied at the instance
   * - ``adc_i``
     - ``adc_word_t``
     - converter word of port cycle *c*
   * - ``ingress_o``
     - ``ingress_word_t``
     - cleaned word of port cycle *c*, in cycle *c* + 2
   * - ``reg_req_i``, ``reg_rsp_o``
     - ``reg_req_t``, ``reg_rsp_t``
     - register window ``WIN_INGRESS`` + ``feedline_i`` * ``INGRESS_STRIDE``
   * - ``error_o``
     - ``error_event_t``
     - frozen-lane error event, in the cycle of the sample's output
   * - ``irq_o``
     - logic
     - one-cycle pulse with every error event

The input ``feedline_i`` selects the register window and the instance of the
error source, whose unit is ``SRC_INGRESS``. It is a port rather than a
parameter, so the feedlines share one module in synthesis. The readout has
``N_FEEDLINES`` of them, two at four and sixteen qubits and three at 24.

Pipeline
~~~~~~~~

The DC estimate of a cycle depends on the estimate of the cycle before, and
the specification lets a sample use the estimate updated by every earlier
cycle. The loop therefore has one cycle, and its input (the sum and count of
the untainted samples) must be ready when the samples leave the first
register. The ingress classifies the samples in the port cycle itself:
full-scale codes, run lengths against ``FROZEN_RUN``, taint, and the lane sum.
About 1.8 ns of logic follows the converter inputs, so their maximum input
delay must stay below about 1.1 ns.

In the second cycle the estimate is rounded and subtracted, and the loop forms
``dc + ((sum * 2^16 - count * dc) >>> SHIFT)``. The product ``count * dc`` is
built from three shifted copies of ``dc``, so the loop holds one short
compressor, two carry-propagate adds and the shifter. The estimate is a 28-bit
two's-complement value with 16 fraction bits and wraps on overflow, which only
a ``SHIFT`` below 3 with a large offset can cause.

When two or more lanes freeze in the same cycle, ``FROZEN_COUNT`` counts every
lane and their error events leave one per cycle. The waiting lanes are picked
round robin by ``krk_rr_pick``, whose pointer moves only when an event leaves,
so each waiting lane is served within six cycles however often the other
lanes freeze. The detector compares the run length with the current
``FROZEN_RUN`` in every valid cycle and keeps the frozen state of the previous
valid cycle, so a write of ``FROZEN_RUN`` needs no special case. A lane whose
run already has the new value or more freezes on its next valid sample, and a
lane whose run falls below it is released.

Register timing
~~~~~~~~~~~~~~~

A request that is valid in cycle *w* is registered and performed in cycle
*w* + 1 and answered in cycle *w* + 2. The ingress is a pipeline, so a request
acts on the samples of a port cycle as follows.

.. list-table::
   :header-rows: 1

   * - Request in cycle *w*
     - Acts on
   * - write ``DC_CTRL``
     - the estimate updates of port cycles *w* + 1 and later
   * - write ``DC_VALUE``
     - replaces the estimate, the update of port cycle *w* is lost, samples of
       port cycle *w* + 1 and later see the new value
   * - write ``FROZEN_RUN``
     - samples of port cycle *w* + 2 and later
   * - write of a counter
     - clears it, the increment of port cycle *w* is lost
   * - read of ``DC_VALUE`` or a counter
     - the value after port cycle *w* - 1
   * - read of ``FROZEN_LANES``
     - the lane state after port cycle *w*

An address outside the instance's own window, or an offset that is not in the
map, is answered DECERR.

NCO and mixer bank
------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - logic
     - clock, asynchronous active-low reset
   * - ``ingress_i``
     - ``ingress_word_t [N_FEEDLINES]``
     - ingress outputs, the word of port cycle *c* in cycle *c* + 2
   * - ``time_info_i``
     - ``time_info_t``
     - timebase output of the current cycle, not delayed
   * - ``reg_req_i``, ``reg_rsp_o``
     - ``reg_req_t``, ``reg_rsp_t``
     - register window ``WIN_NCO``, channel *n* at *n* * ``NCO_STRIDE``
   * - ``sample_o``
     - ``cplx_sample_t [N_CHANNELS]``
     - complex sample of port cycle *c*, in cycle *c* + 6

Phase path
~~~~~~~~~~

Each channel has one 32-bit accumulator. In every cycle it takes the phase
offset when ``time_info_i.load`` is set, and its own value otherwise, and adds
6 *f*. The lane phases are that base plus *k* *f*, from the multiples 1 *f* to
6 *f* that are formed once when ``FREQ`` is written and kept per channel. The
phase path starts in the port cycle, two cycles ahead of the samples, and
reaches the multipliers after four registers. That is why the load strobe
must reach the bank undelayed. The ingress words pass one register before
they fan out to the channels, so each sample meets its cosine and sine at the
multipliers.

Sine table
~~~~~~~~~~

The first quadrant is split into 2,048 segments of width 2 *h*. The table
holds the mean of the sine over each segment,
round(2048 * 32767 * sin(x0) * sin(h) / h) for the segment middle *x0*, a
26-bit value with three bits below the output LSB. It is stored as two octant
halves of 1,024 entries, ``krk_sincos_table`` with ``Upper`` clear for segments
0 to 1,023 and with ``Upper`` set for segments 1,024 to 2,047. The cosine of
segment *i* is entry 2,047 - *i*, which lies in the other half, so each
oscillator reads one entry from each half. The table file is generated, so you
change it by editing ``scripts/gen_sincos_table.py`` and running
``python3 scripts/gen_sincos_table.py``, which rewrites
``rtl/readout/krk_sincos_table.sv``.

The oscillator splits its phase as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 31:30
     - quadrant
     - swaps and negates the first-quadrant values
   * - 29:19
     - segment *i*
     - sine entry *i*, cosine entry 2,047 - *i*
   * - 18:3
     - residual *r*
     - offset from the segment middle
   * - 2:0
     - dropped
     - none

The offset from the segment middle, with half a residual step added, is
2 *r* + 1 - 2^16 in units of 2^-28 of a quadrant. The offset is multiplied
by the constant 102,944 (pi/8 times 2^18), and the product is rounded and
shifted right by 18, which gives the angle *a* as 16 bits in units of 2^-26
radian. The offset is odd, so the product never falls on a rounding tie and
the angle stays symmetric about the segment middle.
The oscillator then forms

.. code-block:: text

   sin(x) = S + a C
   cos(x) = C - a S

where *S* and *C* are the sine and cosine entries. The slopes are the top 16
bits of the 26-bit entries (the entry shifted right by 10). Each product is
rounded to eight guard bits below the table's fraction (add 2^7, shift right
by 8) and added to the entry shifted left by 8. The sum is rounded to the
24-bit output (add 2^10, shift right by 11), and the quadrant swaps and
negates the result. The full scale is 8,388,352 (256 x 32767). The oscillator
has three registers: table read, correction products, sum and quadrant.

.. list-table:: Largest error of the cosine and sine in LSB, ``make sfdr``
   :header-rows: 1

   * - Source
     - Largest error
   * - table and correction, before the final rounding
     - 0.519
   * - truncation of the three dropped phase bits
     - 0.049
   * - final rounding
     - 0.5
   * - output at any phase
     - 1.018

These figures come from the model in ``dv/unit/nco/nco_model.h``, which
``make sfdr`` evaluates at each of the 2^27 resolved phases of the first
quadrant. The other quadrants only swap and negate these values. The model
builds its table from the generator's formula and follows the arithmetic
above, and ``nco_sfdr`` and ``nco_mixer`` compare it with the design bit by
bit at every phase they visit. The output therefore stays inside the 1.07 LSB of the
specification and never reaches -2^23.

Every rounding in the oscillator is to nearest, and the table holds segment
means, because the accumulated IQ of a long window is sensitive to a bias of
the cosine and sine that is far below one LSB. The tangent at the segment
middle lies above the concave sine, so middle values would raise the gain by
h^2 / 6 (2.5e-8). A truncated angle would turn every output by 2^-27 radian,
and truncated products would bias it. Over the 2^22 phases of the sweep in
``make sfdr``, the mean error of the sine and of the cosine, and their mean
error toward the sign of the exact value, are below 0.0003 LSB. The gain
against 8,388,352 exp(j phase) is 1 + (-1.2e-10 + 7.2e-10 j). Its imaginary
part is a phase lead of 2^-33 turn, because the dropped bits are taken as 4
and average 3.5.

Mixer
~~~~~

Each channel keeps ``FEEDLINE_W`` bits of the feedline select in ``CTRL`` bits
1:0, so with two feedlines bit 1 is not stored, reads as zero and ignores
writes. With three feedlines both bits are stored, and a write of 3 names no
feedline and leaves the select unchanged, so the mixer only ever selects one
of the ``N_FEEDLINES`` words. The assertion ``feedline_present`` checks every
stored select.

The channel multiplies every lane of that feedline by its cosine and sine
(13 x 24 bits into 36) and sums the six products of each kind in one 39-bit
adder tree, which starts from the rounding constant 512. The sine sum is
subtracted, which gives the negated quadrature of the specification. The sums
are shifted right by ``MIX_SHIFT`` (10) into the 29-bit output, which cannot
overflow.

The output keeps ``MIX_FRACTION`` (7) bits below the scale that the integrator
accumulates, and the integrator drops them from each product. Rounding at the
integrator's scale would be biased at some frequency words. When the lane
phases repeat within a few cycles (at words k x 2^32 / 48, among them fs/16 and
fs/4) and the tone is steady, the sums repeat too, and rounding drops the same
fraction in every cycle. Under constant weights that adds up like a gain
error. Half an LSB dropped in every cycle of a 1,024-cycle window under a
full-scale weight moves a product term of the window sum by
0.5 x 32767 x 1024 / 2^21, about 8 LSB, at a ``SHIFT`` of 21. The seven extra
bits make every dropped fraction 128 times smaller, which gives the bound on
the mixer's rounding in the section Accuracy of the interface specification.

Capture source
~~~~~~~~~~~~~~

The capture buffer (``krk_capture``) takes its raw source from the converter
words at the port, before the ingress. With ``CTRL`` bit 2 clear the source
field selects the feedline in its low ``FEEDLINE_W`` bits, which is bit 8 with
two feedlines and bits 9:8 with three. A value of 3 with three feedlines
selects a zero word, which has the valid bit clear, so every entry of the
capture is zero.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``nco_sfdr``
     - one channel at five frequency words, 65,536 interleaved lane samples
       each: every sample within 1.07 LSB of the exact value and equal to the
       model, and the SFDR of sine, cosine and cos + j sin at least 85 dBc. A
       sweep of 2^22 phases in steps of 0x9E3779B9 then checks every sample in
       the same way, the mean error and the mean error toward the sign of the
       exact value within 0.005 LSB, and the complex gain error below 1e-9
   * - ``nco_mixer``
     - the whole bank against the model: every output bit-exact, taint,
       valid, latency, phase restart on loads (also in consecutive cycles),
       new random words before each of 24 loads, many invalid cycles, round
       frequency words with offsets on sixteenths of a turn, register
       read-back, every value of the feedline select, DECERR, reprogramming,
       and reset in traffic. It also fails unless every table segment is met
       by at least 300 distinct checked lane phases, and at least 500 checked
       sums above zero and 500 below fall exactly halfway between two outputs
   * - ``nco_mixer_q24``
     - the same at 24 qubits, with 24 channels spread over three feedlines,
       feedline 2 in traffic and a write of 3 that keeps the select
   * - ``nco_mixer_short_reset``
     - traffic around a reset of two cycles, the shortest that the reset
       synchronizer gives, then reprogramming and traffic, with every output
       bit-exact and the assertions of ``krk_mixer`` on
   * - ``ingress``
     - one ingress against a model: samples, taint, frozen runs for every
       limit, simultaneous freezes, five lanes freezing in every cycle beside
       a sixth that freezes once, ``FROZEN_RUN`` writes below, above and
       around a running lane and back from zero, DC estimate with every
       control, counters with clear against increment and saturation, error
       events and the longest wait of each (at most five cycles), DECERR, and
       reset in traffic

``make sfdr`` runs the capture at twelve frequency words, prints each figure
and bounds every phase from the model. The lowest SFDR is 150.2 dBc, for the
cosine at one third of the sample rate, whose largest spur is at DC because
its rounding errors repeat every three samples. The frequency words with many
low bits set, the irrational ratios and the words near Nyquist all reach
154 dBc or more. In the 2^22-phase sweep the largest error of a single lane
is 0.997 LSB for the sine and 1.006 LSB for the cosine.

An early unplaced Yosys and OpenSTA run at the slow corner with a 3.0 ns clock
and 0.6 ns input delays, rather than the 750 ps of the project constraints,
gave 2.4 ns for the ingress DC loop, 1.8 ns from the converter inputs to the
first ingress registers with no input delay, 1.6 ns for the channel
accumulator from the load strobe and 1.9 ns for the 13 x 16-bit mixer
multipliers. The runs of ``make synth-unit`` and ``make pnr`` on these blocks
are in Synthesis and timing, where ``krk_ingress`` and ``krk_sincos`` pass
layout at both corners.
