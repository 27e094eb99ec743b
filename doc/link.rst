Feedback link
=============

The feedback link carries local results from a full chip to another chip,
usually a drive-only chip, which uses them as remote results. ``krk_link_tx``
packs results into packets and exists only in the full build. ``krk_link_rx``
checks packets and releases their results onto the router's remote slots, and
it exists in both builds. Both use ``krk_crc16``, and ``krk_link_regs`` holds
the register window of both. The packet format and every rule seen at the
ports are those of the interface specification (Feedback link format).

Transmitter
-----------

``krk_link_tx`` takes the registered local results that the router exports on
``local_o``. Each channel has a two-entry queue (``head_q``, ``tail_q`` and a
fill count) of 32-bit link entries. In a cycle in which the port is idle or
carries a trailer, the candidate mask is the OR of the waiting channels and the
channels whose result arrives in that cycle. When it is not zero, the header
with the number of channels taken and the format version (2, from
``FORMAT_VERSION``) is registered for the port, the chosen
entry of every candidate channel is copied into ``send_q``, and the mask of the
channels taken is kept as ``remaining_q``. An arriving result therefore enters
a header in its own cycle and needs no queue entry when its channel has none
waiting.

With up to 16 channels every candidate is taken. With more, a packet takes
the 16 lowest candidates (``LINK_MAX_RESULTS``) and the others stay in their
queues for the next packet. A channel below 16 always fits, because fewer
than 16 channels lie below it. A channel *c* at or above 16 fits when the
candidates below it number fewer than 16. That count is one population count
of channels 0 to 15, shared by every channel, plus the at most seven
candidates from 16 to *c* - 1, so the fit of a channel is a 16-input count,
a 5-bit add and a compare, with no chain through the channels. The header
count is the candidate count limited to 16.

Each result word takes the two lowest channels left in ``remaining_q``. Both
are isolated with a two's-complement AND, so the word is two one-hot
multiplexers over ``N_CHANNELS`` entries and no search. When ``remaining_q``
is empty the trailer follows. The CRC is updated from the registered port
word, so the trailer is formed from ``crc_q`` and the last result word in the
cycle that word is on the port.

.. list-table:: Transmit timing for a result that leaves its discriminator in *r*
   :header-rows: 1

   * - Event
     - Cycle
   * - result at ``local_i``
     - *r* + 1
   * - header at the port (port free in *r* + 1)
     - *r* + 2
   * - result word *w* (from 1)
     - *r* + 2 + *w*
   * - trailer of a packet of *k* results
     - *r* + 3 + ceil(*k*/2)
   * - next header, when results wait
     - *r* + 4 + ceil(*k*/2)

A queue drops the arriving result when it already holds two and no packet
takes the channel in that cycle. The error record carries the mask of the
channels that dropped in the cycle and is registered, and the error collector
raises the ``LINK`` interrupt cause from it as from the receive errors.

``unsent_drops_q`` counts the drops that no header has carried, saturating at
255. With up to 16 channels a new header takes that count plus the registered
drops of the cycle before (``drop_q``), and the count restarts at zero. A
cycle that starts a packet takes every waiting channel and so never drops,
which the assertion ``no_drop_at_start`` checks. A drop in the cycle in which
a header is on the port therefore reaches the count after that header was
formed and goes in the next one. Disable and the software reset leave the
count alone.

With more than 16 channels a channel that the packet passes over can hold two
results and drop a third in the cycle in which the packet starts. That drop
came before the header's port cycle, so the header must carry it. The count
then adds the drops of the current cycle (``drop_d``) instead of ``drop_q``.
At this size only, the longest path runs from the result inputs through the
fit, the drop mask and its count to the drop field of the header register.
The assertion ``no_drop_when_taken`` checks that a channel taken by a packet
never drops.

Disable gates the intake and the start of packets and empties the queues, and
a packet already on the port finishes. The software reset also returns the
port to idle at once. Neither touches the sequence counter.

Receiver
--------

``krk_link_rx`` is a pipeline of four registered stages:

#. the port register, which drops ``valid`` while the receiver is disabled or
   in reset and keeps the low 40 bits of the timestamp of the port cycle,
#. the framing stage, with the packet state, the header's sequence number,
   drop field and version, a running CRC, a mask of the channels seen and one
   entry slot per present channel,
#. the release stage, which holds the entries of a good packet and the
   timestamp of its trailer cycle,
#. the output stage, which drives ``remote_o`` and ``link_gap_o``.

The framing stage has three states. ``RxIdle`` waits for a header,
``RxPacket`` counts the result words down to the trailer, and ``RxDiscard``
ignores words without ``sop`` after a framing error until a cycle without
``valid``. Each result word sets the bits of its two channels in the seen
mask, which has one bit for each of the 32 channels of the format, and a bit
that is already set marks the packet as a duplicate. An entry is written into a
slot only when its channel is present, so an entry of channel 17 never
overwrites the slot of channel 1. In the trailer cycle the stage decides the
packet in this order:

#. The trailer differs from ``crc_q``, which at that point covers the header
   and every result word. The packet is a CRC error.
#. The header version is not 2. The packet is a version error (cause 0x54)
   and sets no expectation.
#. The packet is a duplicate. It is a framing error.
#. Otherwise the packet is good. The present part of the seen mask is copied
   into the release stage, and the packet is a gap when its number differs
   from the expectation or its drop field is not zero. Both together raise one
   gap pulse and one record.

A good packet with entries of absent channels, at or above ``N_CHANNELS``,
also raises a record on ``channel_error_o`` (source unit 6, instance 1, cause
0x55). Its count and lowest channel are kept word by word, as each result
word adds at most two absent entries, which avoids a population count of the
seen mask in the trailer cycle. The record is registered beside ``error_o``,
so both records of a packet carry the same timestamp. A
packet whose entries are all absent is still good. It is counted, sets the
expectation and raises ``link_gap_o`` when it is a gap, but releases no
result. The next packet can start in the cycle after the trailer, because its
first result word reaches the slots two cycles later.

The release stage rebuilds every opening time in parallel. The age in cycles
is the 15-bit difference between the low bits of the trailer timestamp and the
entry, and the opening time is the 40-bit timestamp minus that age. A 15-bit
subtract and a 40-bit subtract fit in one cycle. The epoch is added after the
output register from the timebase, so the result carries the epoch of the cycle
in which it enters the router.

.. list-table:: Receive timing for a trailer at the port in *t*
   :header-rows: 1

   * - Event
     - Cycle
   * - trailer in the framing stage, CRC verdict
     - *t* + 1
   * - error record at the collector, counter pulse
     - *t* + 2
   * - entries in the release stage, opening times rebuilt
     - *t* + 2
   * - results on ``remote_o``, ``link_gap_o`` for a gap
     - *t* + 3
   * - slot status of a wait unit shows the result
     - *t* + 5

Every error is decided in the framing stage and at most one is raised per
cycle on ``error_o``. A ``sop`` that ends a packet and carries a bad count raises only the
error of the packet it ended.

Registers
---------

``krk_link_regs`` answers every access in the cycle after the request. The
counters saturate and a write clears them ahead of a same-cycle increment.
With ``TX_PRESENT`` clear (the drive-only build) the transmit control bits and
counters are held at zero, so reads return zero and writes are ignored.
``TX_EXPORT_MASK`` keeps only the bits of present channels, so the others read
as zero.

The receiver has no counter pulses for the two causes of format version 2.
``RX_VERSION_ERROR_COUNT`` counts the records on ``error_o`` with cause 0x54,
and ``RX_CHANNEL_DROP_COUNT`` adds the count in detail bits 36:32 of each
record on ``channel_error_o``. Both records are registered in the same cycle
as the other counter pulses.

Timing
------

``make synth-unit`` was run on both units alone at sixteen qubits, with the
header drop field and the format of 4-bit channels. At the slow corner and
3.0 ns the receiver maps to 7,496 cells with 2.09 ns of flop-to-flop slack, and the
transmitter to 8,593 cells with 2.08 ns. Neither unit has been synthesized at
format version 2, whose receiver adds the 32-bit seen mask, the version
compare and the count of absent entries, nor at 24 qubits.

CRC
---

``krk_crc16`` is combinational. Its function unrolls the bit-serial update over
the 64 data bits, most significant first, and synthesis flattens the loop into
one XOR tree per CRC bit.

Verification
------------

``make test-link`` runs ``dv/unit/link/tb_krk_link.sv`` at sixteen qubits,
``make test-link_reduced`` at four and ``make test-link_q24`` at 24. The
testbench has its own transmitter and receiver models written from the
specification and a byte-table CRC, and it checks every port and output in
every cycle. It runs:

* CRC vectors computed with Python's ``binascii.crc_hqx`` and 2,000 random
  chains against the byte-table CRC,
* a lone result, sixteen results in one cycle with second results of two
  channels during the long packet, the export mask, disable and a software
  reset in mid-packet with a result in the first cycle after it,
* 120 rounds of ``WINDOW_MIN`` + 2 cycles at the peak rate (every channel two
  results one or two cycles apart, at most two in ``WINDOW_MIN`` - 1 cycles)
  through the receiver, with no drop, and the oldest result of a channel
  taken by a packet within 10 cycles of becoming the oldest, or within 30 at
  24 qubits,
* a flood of one result per cycle on four channels, which drops and counts,
* drops of two channels during a sixteen-result packet, which the next header
  carries and whose release raises ``link_gap_o`` once, and a drop in the
  cycle of a header, which the header after it carries,
* receive cases: bad CRC, gap, ``sop`` inside a packet with a good and with a
  bad count, a cycle without ``valid`` and the rest of the packet, counts of 0
  and 17, a truncated packet, two runs of stray words, two entries of one
  channel, an odd count, back-to-back packets, a software reset in mid-packet
  and in each cycle from the trailer to the release, a disabled receiver, a
  drop field with the expected number, a drop field with a skipped number
  (one gap) and a drop field in the first packet without an expectation,
* packets of versions 0, 1 and 255 with and without an expectation, a version
  error ahead of a duplicate and a CRC error ahead of a version error,
* entries of absent channels mixed with present ones, a packet of absent
  channels only, absent entries in a gap packet, two entries of one absent
  channel and an absent channel whose low bits name a present one,
* 4,000 random packets with corruption, truncation, bad counts, missing
  headers, duplicate channels, entries of any of the 32 channels, other
  versions, sequence skips, drop fields, resets and disables,
* 30,000 random cycles from the transmitter into the receiver with random
  masks, disables and software resets,
* the register window of both builds, with the two new counters.

The burst and drop cases time their inputs against a packet of sixteen
results, so the runs at four and 24 qubits leave them out and say so in their
logs. At 24 qubits the testbench adds packets that hold more than the limit:

* 24 results in one cycle, sent as a packet of the 16 lowest channels and a
  packet of eight whose header follows the trailer directly,
* 20 channels with a result and a gap among them, of which the 16 lowest go
  first and the four highest follow,
* a channel that the packet passes over and that holds two results, whose
  third result arrives in the start cycle. The header of that packet carries
  the drop, and the next packet takes the passed-over channels.

The two-chip test ``top_link_tx_drop`` fills the transmitter's channel queues
from the top level. Channels 0, 5 and 10 each run a window on context A, six
refused acquires held behind it and a window on context B whose last sample
comes seven cycles after that of the first. The second window is then due when
the first result leaves, so the refused results follow it one per cycle and
eight results of each channel reach the transmitter in consecutive cycles,
while the packets of the other two channels keep the port busy. The test
checks that the model predicts each burst to the cycle, the packets and their
consecutive sequence numbers, the drop count in each header,
``TX_DROP_COUNT``, each drop record in the ring (cause 0x53, channel mask and
timestamp) and the ``LINK`` cause. On the drive-only chip every dropped result
must end its wait by timeout with the link_gap flag, every header with drops
must count as one gap with its gap record on the ring, and every other result
must arrive.
