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

The first quadrant is split into 256 segments of width 2 *h*. The table
(``krk_sincos_table``, written by ``scripts/gen_sincos_table.py``) holds the
mean of the sine over each segment, round(8 * 32767 * sin(x0) * sin(h) / h)
for the segment middle *x0*, an 18-bit value with three fraction bits. The
cosine of segment *i* is entry 255 - *i*, so each oscillator reads the table
twice. The table file is generated, so you change it by editing the script and
running ``python3 scripts/gen_sincos_table.py``, which rewrites
``rtl/readout/krk_sincos_table.sv``.

A phase is split into a 2-bit quadrant, an 8-bit segment and a 12-bit
residual. The residual gives the offset *d* from the segment middle, to which
half a residual step is added so that the dropped low bits cost no bias. The
oscillator then forms

.. code-block:: text

   sin(x) = S(x0) + d C(x0)
   cos(x) = C(x0) - d S(x0)

where *S* and *C* are the table entries. The offset *d* is scaled by pi/2 as
a constant product and rounded to 2^-20 radian, and the slopes are taken from
the top 12 bits of the entries. The products are rounded to eight bits below
the table's fraction, and the sums are rounded to 16 bits and mapped to the
quadrant by swapping and negating. Before the final rounding the error stays
below 0.19 LSB, so every output is within one LSB of the rounded ideal and
never reaches -32768. The oscillator has three registers: table read,
correction products, sum and quadrant.

Every rounding in the oscillator is to nearest, and the table holds segment
means, because the accumulated IQ of a long window is sensitive to a bias of
the cosine and sine that is far below one LSB. The tangent at the segment
middle lies above the concave sine, so middle values would raise the gain by
h^2 / 6 (1.6e-6). A truncated angle would turn the output by 2^-21
radian, and truncated products with only three guard bits would add a bias of
about 0.01 LSB. Over every phase that the oscillator resolves, the outputs
exceed the rounded ideal in magnitude by 0.0011 LSB on average, and the gain
against 32767 exp(j phase) is 1 + 4.1e-8.

Mixer
~~~~~

Each channel keeps ``FEEDLINE_W`` bits of the feedline select in ``CTRL`` bits
1:0, so with two feedlines bit 1 is not stored, reads as zero and ignores
writes. With three feedlines both bits are stored, and a write of 3 names no
feedline and leaves the select unchanged, so the mixer only ever selects one
of the ``N_FEEDLINES`` words. The assertion ``feedline_present`` checks every
stored select. The channel multiplies every lane of that feedline by its
cosine and sine (13 x 16 bits into 28), and sums the six products of each kind with the
rounding constant in one adder tree. The sine sum is subtracted, which gives
the negated quadrature of the specification. The 31-bit sums are shifted by 9
into the 22-bit output, which cannot overflow.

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
       each: every sample within one LSB of the rounded ideal, and the SFDR
       of sine, cosine and cos + j sin at least 85 dBc. A sweep over all 2^22
       resolved phases then checks that the mean error, and the mean error
       toward the sign of the ideal, stay within 0.005 LSB and that the
       complex gain error stays below 1e-7
   * - ``nco_mixer``
     - the whole bank against a model with the ideal rounded cosine and sine:
       each output inside the interval that one LSB of table error allows,
       taint, valid, latency, phase restart on loads (also in consecutive
       cycles), register read-back, every value of the feedline select,
       DECERR, reprogramming, and reset in traffic
   * - ``nco_mixer_q24``
     - the same at 24 qubits, with 24 channels spread over three feedlines,
       feedline 2 in traffic and a write of 3 that keeps the select
   * - ``ingress``
     - one ingress against a model: samples, taint, frozen runs for every
       limit, simultaneous freezes, five lanes freezing in every cycle beside
       a sixth that freezes once, ``FROZEN_RUN`` writes below, above and
       around a running lane and back from zero, DC estimate with every
       control, counters with clear against increment and saturation, error
       events and the longest wait of each (at most five cycles), DECERR, and
       reset in traffic

``make sfdr`` runs the capture at twelve frequency words and prints each
figure. The lowest is 95.5 dBc, for the sine at one sixth of the sample rate,
where the rounding error repeats every six samples. The frequency words with
many low bits set, the irrational ratios and the words near Nyquist all reach
106 dBc or more.

An early unplaced Yosys and OpenSTA run at the slow corner with a 3.0 ns clock
and 0.6 ns input delays, rather than the 750 ps of the project constraints,
gave 2.4 ns for the ingress DC loop, 1.8 ns from the converter inputs to the
first ingress registers with no input delay, 1.6 ns for the channel
accumulator from the load strobe and 1.9 ns for the mixer multipliers. The
runs of ``make synth-unit`` and ``make pnr`` on these blocks are in Synthesis
and timing, where ``krk_ingress`` and ``krk_sincos`` pass layout at both
corners.
