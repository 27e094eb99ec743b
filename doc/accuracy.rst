Readout accuracy
================

The accuracy run holds the readout path of the full chip to a float64 model of
the same path. Synthetic readout traces for sixteen qubits are driven into both
converter ports, every channel integrates one window per round, and the host
takes each result from the ring that the result DMA writes. The float model
takes the same integer samples, the same DC estimate, exact cosine and sine of
amplitude 32767, no mixer rounding and the same weights, and divides by
2^(9 + ``SHIFT``), as the Accuracy section of the interface specification
describes.
It then applies the discriminator formulas in floating point with the channel's
integer parameters. Besides the readout traces, three tests drive plain tones
at frequency words where the cosine and sine error adds up over the window
(see Plain tones), and one drives detuned tones under weights that rotate
every few cycles (see Rotating weights).

The run consists of three Python files and one top-level test:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/py/traces.py``
     - trace generator (NumPy and SciPy)
   * - ``dv/py/float_model.py``
     - float64 model of the DSP path, and the calibration that chooses
       weights and discriminator parameters
   * - ``dv/py/accuracy.py``
     - driver: calibrates, writes the traces, runs the testbench, compares
   * - ``dv/top/test_accuracy.cpp``
     - top-level test ``accuracy``: programs the chip, drives the traces and
       reads every result

Trace model
-----------

Each feedline carries eight qubits, channel *c* on feedline *c* mod 2. Channel
*c* has its own IF tone, and the tone's complex envelope depends on the qubit
state, so that after integration the three states form three Gaussian blobs in
the IQ plane. State 1 is a dispersive phase shift of 12 to 15 degrees from
state 0, and state 2 a further 13 to 17 degrees at 93 % of the amplitude. The
envelope passes through a first-order resonator response
(``scipy.signal.lfilter``), so it rings up at the start of the readout pulse and
follows every state change with the same time constant.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - IF frequency of channel *c*
     - (0.0473 + 0.0207 floor(*c*/2) + 0.0104 (*c* mod 2)) of the sample rate,
       odd frequency word
   * - tone amplitude
     - 55 to 76 codes, rising with the position on the feedline
   * - noise
     - 60 codes rms per sample, white and Gaussian
   * - DC offset
     - +3.3 codes on feedline 0, -5.6 codes on feedline 1
   * - resonator time constant
     - 50 samples
   * - T1 of state 1
     - 80,000 to 180,000 samples (40 to 90 us), state 2 relaxes twice as fast
   * - leakage from state 1 to state 2
     - probability 0.002 per readout pulse
   * - prepared states in the run
     - 0, 1 and 2 with probabilities 0.48, 0.48 and 0.04
   * - readout pulse
     - starts 16 cycles before the window and ends with it
   * - window
     - 256 cycles, one every 384 cycles, all sixteen channels together

The frequency plan keeps every other tone of the feedline, and every image,
at least 0.058 turns per cycle away from a channel's baseband after the
six-lane sum. A closer plan puts a slowly varying beat into the window and
widens the blobs.

During the pulse every qubit follows a continuous-time Markov chain: state 2
decays to state 1 at rate 2/T1, state 1 decays to state 0 at rate 1/T1 and
leaks to state 2 at the rate that gives the stated probability per pulse. The
waiting times come from ``scipy.stats.expon``, so a decay happens at an
exponentially distributed time inside the window and the envelope switches to
the new state's value from that sample on. The sum of the eight tones, the
noise and the offset is rounded to 12-bit codes. The driver stops if any code
reaches -2048 or +2047, because such a sample would taint its result.

Every trace is generated at run time from a fixed seed (``SEED``, default 31),
so a run repeats exactly. Trace cycle 0 is the cycle in which the timestamp
load first shows, so the tones are coherent with the NCOs. The NCO phase
offsets are non-zero and the tones carry the same offsets, so a design that
ignored ``PHASE`` would rotate every point.

Calibration
-----------

The driver chooses every parameter from a separate calibration trace of 480
rounds, in which each qubit is prepared in state 0, 1 or 2 with equal
probability, as a user would with labelled calibration shots. It uses the
float model's complex samples of each window.

* The weights are a matched filter: the mean complex sample of state 1 minus
  that of state 0, low-pass filtered (fourth-order Butterworth, forward and
  backward) to remove what the other tones leave in a finite average, then
  conjugated and scaled so that the largest real or imaginary part is 32767.
  The difference of the state 0 and state 1 blobs then lies along I.
* The blob centres are the medians of the labelled points, which the decayed
  shots do not pull.
* The first matrix row is the unit vector from the state 0 centre to the
  state 1 centre, and ``THRESHOLD0`` is the projection of their midpoint. The
  second row and ``THRESHOLD1`` are formed the same way from states 1 and 2.
  With 14 fraction bits a unit row is 16384, so *u* and *v* are in LSB of the
  reported IQ.
* ``MARGIN`` is half the blob width along the first axis, from the median
  absolute deviation of the state 0 points.
* ``SHIFT`` is 21.

The calibration prints each channel's parameters, blob width, state 0 to
state 1 separation and assignment fidelity.

Running it
----------

``make test`` runs seven short tests, and ``make accuracy`` runs the full
200,000 shots (12,500 rounds). All of them build the full-chip top-level
testbench first. The run times below are CPU seconds from one
``make -j2 test-accuracy test-accuracy_loud test-accuracy_long
test-accuracy_round_grid test-accuracy_phase_grid test-accuracy_full_scale``,
which took 829 CPU seconds and 7 min 9 s of wall time on the shared machine of
8 cores beside other builds. ``accuracy_rotating`` was timed alone with
``make test-accuracy_rotating``, which took 3 min 43 s of wall time. Most of a
tone test goes to loading 16,384 weights through AXI4-Lite, which takes 219,446
of the 283,299 cycles of ``accuracy_round_grid``, so a round costs far less
than another testbench run of sixteen channels.

.. list-table::
   :header-rows: 1

   * - Target
     - Shots
     - Trace
     - Run time
   * - test ``accuracy``
     - 2,048
     - as above
     - 55 s
   * - test ``accuracy_loud``
     - 1,024
     - every tone and the noise 2.5 times as loud, peaks of about 1,500 codes
     - 44 s
   * - test ``accuracy_long``
     - 1,024
     - as ``accuracy_loud``, with windows of 1,024 cycles every 1,088
     - 117 s
   * - test ``accuracy_round_grid``
     - 768
     - plain tones at round fractions of the sample rate (see Plain tones)
     - 103 s
   * - test ``accuracy_phase_grid``
     - 2,880
     - plain tones at fs/4, fs/8 and 3fs/8 under quarter-turn phase offsets
     - 223 s
   * - test ``accuracy_full_scale``
     - 2,816
     - noiseless plain tones of 2,040 codes
     - 288 s
   * - test ``accuracy_rotating``
     - 2,560
     - detuned tones under rotating weights (see Rotating weights)
     - 233 s
   * - ``make accuracy``
     - 200,000
     - as above
     - see Results

You can change the shot count of ``make accuracy`` with ``ACCURACY_SHOTS`` and
the seed of every run with ``SEED``. The 200,000 shots take 4,802,048 trace
cycles, so ``ACCURACY_PARTS`` can split the rounds over several testbench
processes that run side by side (see Several processes). The driver itself
also takes the window length, the period and the gain, so you can run other
cases by hand:

.. code-block:: sh

   make accuracy
   make accuracy ACCURACY_PARTS=3
   make accuracy ACCURACY_SHOTS=20000 SEED=5
   make test-accuracy_long
   python3 dv/py/accuracy.py --tb build/top-tb/krk_top_full --dir build/short \
     --shots 1024 --length 64 --period 384

The test programs the chip through AXI4-Lite in this order:

#. ``DC_VALUE`` of each feedline set to its offset with 16 fraction bits, with
   ``RUN`` left clear so the estimate stays frozen, and ``FROZEN_RUN`` of 64
   (0 for a noiseless tone test).
#. NCO frequency, phase offset and feedline, discriminator set and ``COMMIT``,
   and one weight per window cycle from base 0 for every channel.
#. A program on each sequencer that issues one ``ACQUIRE`` per round with
   serials 0 to 15 in turn, a loop of 16 acquires around ``DBNZ``.
#. A sync alignment, which loads the timestamp and starts every NCO at its
   phase offset, then a common start of all sixteen sequencers.

The test takes every result from the host ring that the DMA writes in every
top-level test, so the AXI4-Lite master keeps its random stalls. After the
last round it waits until the ring holds one record per window, then checks
that each channel has the record of every round's window (tag and opening
time). The test also compares every record with
the transaction-level reference model. At the end it checks ``RESULT_COUNT``,
``REFUSED_COUNT``, ``AQ_LATE_COUNT``, the four ingress counters and
``ERROR_COUNT``, and that every sequencer is done.

The driver then runs the float model on the same samples and compares every
result:

.. list-table::
   :header-rows: 1

   * - Check
     - Pass condition
   * - integrated IQ
     - I and Q each within 2 LSB of the float IQ, for every shot
   * - state
     - agreement with the float state of at least 99.99 % of the shots
   * - state miss
     - allowed only where the float margin is under 2 LSB
   * - erasure flag
     - agreement, except where the float *u* or *v* lies closer to the edge
       of the margin band than 2.83 LSB of IQ error plus one unit for the
       rounding of the matrix product
   * - clip flag
     - set where the float I or Q lies outside the 24-bit range, except where
       it lies within 2 LSB of an end of the range
   * - other flags
     - none set (no taint, invalid, sync, late or refused)
   * - epoch
     - the same in every result

The float margin is the distance in the IQ plane, in LSB of the reported IQ,
from the float point to the nearest boundary of the region of its state. For
state 0 that is the line *u* = ``THRESHOLD0``, and for states 1 and 2 the nearer
of the two lines.

Several processes
-----------------

With ``ACCURACY_PARTS`` above 1 the driver generates the same calibration and
the same trace as for one process, then cuts the rounds into that many parts,
each starting at a multiple of 16 rounds so that the serials stay in step.
Each part gets its own folder (``part0`` and on) with its slice of the trace
and a plan for its rounds. The slice starts 2,048 cycles before the part's
first window, as the whole trace does, and every phase offset in the plan is
advanced by the samples that the part skips. Every NCO phase word in a window
is then the one that the single process uses, so each window sees the same
samples at the same phases, and every window's integer IQ equals that of the
single process. Every part runs the testbench with the same seed and its own
checks. The driver then moves each
record to its round and opening time in the whole run and applies the checks
of the table above to all the shots at once, so the figures and the printed
misses cover the whole run. The run fails if any part exits with an error or
stops early. The ``--coverage`` option takes one process only.

Output
------

The run prints its progress, then these figures:

* the maximum, rms and mean IQ error in LSB, over I and Q of every shot,
* the state agreement and the number of misses,
* the number of shots whose erasure flag, clip flag or other flags differ, and
  the number of float results that saturate,
* the assignment fidelity of hardware and float model against the prepared
  state, which depends on the trace model and not on the design.

Each miss is printed on its own line with the shot, the channel, the float IQ,
the hardware IQ, the float state, the hardware state and the float margin. The
run ends with ``PASS accuracy`` or ``FAIL accuracy`` and the number of
failures. The files of a run are in ``build/accuracy``, or in
``build/tests/NAME/run`` for a test of ``make test``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``plan.txt``
     - schedule, DC values, channel registers and weights, read by the test
   * - ``samples.bin``
     - converter samples, little-endian 16-bit, six lanes of feedline 0 then
       six of feedline 1 per cycle
   * - ``hardware.txt``
     - every result record as read, and the final counters
   * - ``partN/plan.txt``, ``partN/samples.bin``, ``partN/hardware.txt``
     - the same for part *N* of a run with ``ACCURACY_PARTS`` above 1, in
       the part's own rounds and trace cycles

Plain tones
-----------

The tests ``accuracy_round_grid``, ``accuracy_phase_grid`` and
``accuracy_full_scale`` drive plain tones instead of readout traces, at
frequency words that are round fractions of the sample rate, rounded down. At
these words the NCO phases repeat, or nearly so, within a few cycles, so an
error of the cosine and sine table meets the same phases all through the
window instead of averaging out. A tone at the channel's own word is
correlated with that error, which is then largest under constant weights.

Each word gets one channel for every phase offset and weight set of its test.
One weight set is (32767, -32768) at every entry and the other is random over
the whole 16-bit range. A ``random`` phase offset draws its own ``PHASE`` for
each channel. The channels of one word share a feedline, and sixteen channels
fill one testbench run. A test with more channels runs the testbench again for
the next sixteen, one run after another (``--jobs`` runs more side by side),
and checks each run on its own. In each round a feedline plays one of its
words in turn, from a random angle, and the level steps through the amplitudes
each time the longer word list of the two feedlines starts again. A channel
therefore integrates its own tone in every round when its feedline carries
only its word, and otherwise in a share of the rounds, with the other tones of
the feedline in the rest. Every window is 1,024 cycles long, one every 1,088
cycles, with ``SHIFT`` 21, the identity matrix and both thresholds at 2^22.

.. list-table::
   :header-rows: 1

   * - Test
     - Frequency words (of the sample rate)
     - ``PHASE``
     - Tone
     - Shots
     - Testbench runs
     - Seed
   * - ``accuracy_round_grid``
     - 1/16, 1/32, 1/12, and *k*/48 for *k* of 1, 2, 5, 7 and 11
     - random
     - 600 and 1,800 codes, 30 codes rms of noise
     - 768
     - 1
     - 47
   * - ``accuracy_phase_grid``
     - 1/4, 1/8 and 3/8
     - 0, 1/4, 1/2 and 3/4 of a turn, and random
     - 600 and 1,800 codes, 30 codes rms of noise
     - 2,880
     - 2
     - 53
   * - ``accuracy_full_scale``
     - the eleven words above
     - 0 and random
     - 2,040 codes without noise
     - 2,816
     - 3
     - 59

At fs/4 every lane alternates between two phases half a turn apart. With a
phase offset of zero or a quarter turn these are multiples of a quarter turn,
and a random phase offset puts them elsewhere on the table.

With the DC offsets of the trace a 2,040-code tone reaches codes +2043 and
-2046, so no sample is tainted. Without noise a lane holds one code from the
start of the trace to the first tone, and so the driver writes
``FROZEN_RUN`` 0 for a noiseless test, which switches the frozen-lane detector
off. Under the constant weights a 2,040-code tone at the channel's own word
integrates to as much as 8.86e6 LSB, beyond the 24-bit range, so some results
of ``accuracy_full_scale`` saturate and carry the clip flag.

Every result must pass the checks of the accuracy run. The driver prints the
worst IQ error of each word, and of each phase offset and weight set at each
tone level and under the other tones of the feedline. The seed of a test is
replaced by ``SEED`` when you give it. The driver options ``--tones``,
``--phases``, ``--amplitudes`` and ``--noise`` run other cases by hand, where a
word or a phase offset is an integer or a fraction such as ``5/48``:

.. code-block:: sh

   python3 dv/py/accuracy.py --tb build/top-tb/krk_top_full --dir build/tones \
     --shots 768 --length 1024 --period 1088 --tones 1/4 1/12 \
     --phases 0 random --amplitudes 2040 --noise 0

Rotating weights
----------------

The test ``accuracy_rotating`` drives tones that are detuned from the
channel's frequency word, so that their baseband turns once every few cycles,
and integrates them under weights that turn at that rate. Weights that turn
against the baseband are the matched filter of such a tone. Constant weights
average out a mixer error that changes from one cycle to the next, but rotating
weights pick up the part of it at their own rate. A mixer that carried its
rounding remainder into the next cycle failed in this way, and the test
includes the failing cases of design review row NM-3 (tones W, A, B, C and D
below).

The weights of a channel turn once every *P* cycles:

.. code-block:: text

   wi_n = round(32767 cos(2 pi n / P))
   wq_n = round(32767 sin(2 pi n / P))      (n taken modulo |P|)

A negative *P* turns the other way. With *P* of 2, *wi* alternates between
+32767 and -32767 and *wq* is zero. A tone detuned by *D* cycles from the word
*f* plays the word *f* + *d*, where *d* is 2^32 / (6 *D*) rounded toward zero,
so that its baseband turns once every *D* cycles in the sense of weights with
*P* = *D*. Sample *m* of the trace, counted from trace
cycle 0 at six samples a cycle, is

.. code-block:: text

   x_m = round(L cos(2 pi (PH + m (f + d)) / 2^32 + a)) + offset

for a tone of *L* codes with phase word *PH* and angle *a*. The angle is
drawn afresh for every round unless the tone fixes it. The DC offsets are
rounded to whole codes (+3 on feedline 0, -6 on feedline 1), so the DC
estimate removes them exactly and a clean sample equals the rounded tone.

Each feedline carries eight channels of one or two words and plays the tones
of its words in turn, one tone a round. Each time its list starts again, the
noise steps between none and 30 codes rms, so every tone is played clean and
noisy in alternate passes. With noise a tone is played at no more than
2,040 - 8 x 30 = 1,800 codes, so that no sample reaches full scale, and
``FROZEN_RUN`` is 0 because of the clean rounds. Windows, ``SHIFT``, matrix and
thresholds are those of the plain tones. Most channels come in pairs of
periods +*P* and -*P*, so a tone detuned by *P* meets weights that turn with its
baseband and weights that turn against it. Against it they are the matched
filter and the IQ is large, though short of saturation. With it only the image
and the end of the window remain. Every word also plays a tone on the word
itself (tone A at fs/4).

.. list-table::
   :header-rows: 1

   * - Word
     - ``PHASE``
     - Weight periods *P*
     - Tones: *D* at *L* codes
   * - fs/4
     - 0x0A3D70A4
     - ±3, ±8, ±12, +16
     - W, B, C, D, -3 at 2,040, -8 at 1,500, -12 at 2,040, -16 at 1,800,
       +2 at 2,040
   * - fs/4
     - 0x12345678
     - +2
     - A
   * - fs/8
     - random
     - ±4, ±5, ±6, ±7
     - +4, -5 and +7 at 2,040, +5 and -6 at 1,800, -4, +6 and -7 at 1,500,
       0 at 2,040
   * - 1/12 of fs
     - random
     - ±9, ±10, ±11, ±13
     - +9, -10 and +13 at 2,040, +10 and -11 at 1,800, -9, +11 and -13 at
       1,500, 0 at 2,040
   * - 5/48 of fs
     - random
     - ±14, ±15
     - +14 and -15 at 2,040, +15 at 1,800, -14 at 1,500, 0 at 1,800
   * - 7/48 of fs
     - random
     - ±2, ±16
     - +2 and -16 at 2,040, +16 at 1,800, -2 and 0 at 1,500

The named tones are the cases of the design review, at fs/4:

.. list-table::
   :header-rows: 1

   * - Tone
     - *D*
     - Word played
     - *L*
     - *PH*
     - Angle
   * - W
     - 3
     - 0x4E38E38E
     - 1,909.48
     - 0x0A3D70A4
     - 1.5628 rad
   * - A
     - 0
     - 0x40000000
     - 2,000
     - 0x12345678
     - 2 pi x 27/64
   * - B
     - 3
     - 0x4E38E38E
     - 1,800
     - 0
     - random
   * - C
     - 8
     - 0x45555555
     - 1,750
     - 0
     - random
   * - D
     - 12
     - 0x438E38E3
     - 1,500
     - 0
     - random

The 32 channels fill two testbench runs of 80 rounds each, 2,560 shots with
seed 61. Every result must pass the checks of the accuracy run. The driver
prints the worst IQ error of every tone under each weight period of its word,
clean and noisy, then the worst of each kind of case. A tone on the channel's
word is one kind, and a detuned tone meets weights that turn with it, against
it, alternate at its rate or turn at another rate. Tones of the other word of
a feedline make one more kind. The options ``--rotating``, ``--detuned`` and
``--noise`` run other cases by hand. A channel is ``WORD:P[:PHASE]`` and a tone
is ``[NAME=]WORD:D:L[:PH[:ANGLE]]``, with the angle in radians or as a fraction
of a turn:

.. code-block:: sh

   python3 dv/py/accuracy.py --tb build/top-tb/krk_top_full --dir build/rotating \
     --shots 64 --length 1024 --period 1088 --rotating 1/4:3 1/4:-3 \
     --detuned 1/4:3:2040 1/4:-3:1800:0:1/8 --noise 0 30

Results
-------

``make accuracy ACCURACY_PARTS=2`` passed on the present RTL and gave the
figures below. The two parts held 6,256 and 6,244 rounds and took 2,469,797 and
2,467,045 cycles, with no disagreement with the transaction-level model. The
run took 17 min 55 s of wall time and 35 min of CPU time on the shared machine
of 8 cores beside other builds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - largest IQ error
     - 0.502 LSB (I 0.502, Q 0.501)
   * - rms IQ error
     - 0.289 LSB
   * - mean IQ error
     - -0.000 LSB in I, +0.000 LSB in Q
   * - state agreement
     - 100.0000 % (200,000 of 200,000), no miss
   * - erasure flag
     - differs on 2 shots, both inside the tolerance of the band edge
   * - other flags
     - differ on no shot, and no float result saturates
   * - assignment fidelity against the prepared state
     - 99.509 % in hardware and in the float model

``make accuracy ACCURACY_SHOTS=2048`` and ``make accuracy ACCURACY_SHOTS=2048
ACCURACY_PARTS=2`` both passed and gave the same I, Q, state and flags for
every one of the 2,048 shots (see Several processes).

The short tests gave the figures below, each over all the results of the test,
from ``make -j2 test-accuracy test-accuracy_loud test-accuracy_long``,
``make -j2 test-accuracy_round_grid test-accuracy_phase_grid
test-accuracy_full_scale`` and ``make test-accuracy_rotating``. Every test
passed every check of the driver, and the testbench found no disagreement with
the transaction-level model.

.. list-table::
   :header-rows: 1

   * - Target
     - Largest IQ error
     - rms IQ error
   * - ``make test-accuracy``
     - 0.501 LSB
     - 0.290 LSB
   * - ``make test-accuracy_loud``
     - 0.500 LSB
     - 0.289 LSB
   * - ``make test-accuracy_long``
     - 0.500 LSB
     - 0.289 LSB
   * - ``make test-accuracy_round_grid``
     - 0.789 LSB, at 1/32 of the sample rate under the constant weights with
       a tone of 1,800 codes
     - 0.292 LSB
   * - ``make test-accuracy_phase_grid``
     - 0.946 LSB, at fs/4 with a random phase offset under the constant
       weights
     - 0.299 and 0.315 LSB in its two runs
   * - ``make test-accuracy_full_scale``
     - 1.099 LSB, at 3/8 of the sample rate with a random phase offset under
       the constant weights. 312 of the 2,816 float results saturate.
     - 0.265, 0.264 and 0.268 LSB in its three runs
   * - ``make test-accuracy_rotating``
     - 0.871 LSB, at fs/4 under weights of period +12 with a clean tone of
       2,040 codes detuned by -12 cycles
     - 0.285 and 0.283 LSB in its two runs

Under the constant weights ``make test-accuracy_phase_grid`` gave at most
0.53, 0.75 and 0.77 LSB at fs/4, fs/8 and 3fs/8 with the phase offsets of zero
and the quarter turns, and 0.95, 0.94 and 0.77 LSB with a random phase offset.

``make test-accuracy_rotating`` gave the worst errors below for each kind of
case, in LSB. The largest errors are those of matched filters at fs/4, whose
results are large. No result of the test saturates, and the largest reaches
6,222,877 LSB.

.. list-table::
   :header-rows: 1

   * - Case
     - Clean
     - With noise
   * - weights turn against the tone (matched filter)
     - 0.87
     - 0.83
   * - weights turn with the tone
     - 0.51
     - 0.51
   * - weights alternate, tone detuned by 2 cycles
     - 0.61
     - 0.52
   * - tone on the NCO word
     - 0.51
     - 0.50
   * - tone detuned at another rate than the weights
     - 0.52
     - 0.50
   * - tone of the other word of the feedline
     - 0.50
     - 0.50

The named cases of the design review gave these worst errors without noise:

.. list-table::
   :header-rows: 1

   * - Case
     - Weights
     - Worst IQ error
   * - W
     - period +3
     - 0.37 LSB
   * - A
     - alternating
     - 0.00 LSB (I and Q are 0 in the chip and within 0.005 LSB of 0 in the
       float model)
   * - B
     - periods +3 and -3
     - 0.47 and 0.63 LSB
   * - C
     - periods +8 and -8
     - 0.47 and 0.51 LSB
   * - D
     - periods +12 and -12
     - 0.49 and 0.80 LSB
