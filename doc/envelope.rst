Rated envelope
==============

An event is at a *rated point* when its parameters lie inside the ranges
below, it meets the cost rule, its output fits the bus and its channel memory
lag stays within bound. At a rated point the block loses no input sample with
bus latency up to 480 cycles. The sequencer checks only the cost rule. An
event that breaks one of the other two limits is not refused. It falls behind
and ends in an overrun (see ``interface.rst``), and the next event is clean.

.. list-table::
   :header-rows: 1

   * - parameter
     - large build
     - small build
   * - channels
     - 16 to 256 in groups of 16
     - 8 to 64 in groups of 8
   * - beams
     - 1 to 32
     - 1 to 16
   * - sample rate fs
     - 10 to 60 MSPS
     - 10 to 60 MSPS
   * - output samples per line
     - up to 16,384
     - up to 16,384
   * - steering, transmit and receive
     - up to 45 degrees
     - up to 45 degrees
   * - f-number
     - 0.5 to 4
     - 0.5 to 4
   * - sound speed
     - 1,350 to 1,700 m/s
     - 1,350 to 1,700 m/s

Cost rule
---------

Every output sample of every beam takes ``G x P`` engine cycles, with ``G``
channel groups and ``P = ceil(B / UNITS)`` beam passes. One output must be
produced per input sample period, so

.. code-block:: text

   G x P x fs <= 480 MHz,   checked as   G x P <= C

where ``C`` is the TIMING field (core cycles per input sample). A descriptor
that breaks it completes INVALID.

.. list-table::
   :header-rows: 1

   * - build
     - point
     - G
     - P
     - C
   * - large
     - 128 channels x 8 beams at 60 MSPS
     - 8
     - 1
     - 8
   * - large
     - 256 channels x 8 beams at 30 MSPS
     - 16
     - 1
     - 16
   * - large
     - 64 channels x 16 beams at 60 MSPS
     - 4
     - 2
     - 8
   * - small
     - 64 channels x 4 beams at 60 MSPS
     - 8
     - 1
     - 8

All four sit exactly at the cost limit.

Output bandwidth
----------------

Frame memory receives ``B x fs / D`` values per second, 4 bytes each in RF
(``D = 1``) and 8 bytes each in IQ. The 128-bit master carries at most 16
bytes per cycle at 480 MHz (7.68 GB/s), so

.. code-block:: text

   B x bytes / (D x C) <= 16

In accumulate mode the same amount is also read, on the separate read channel.
The examples above need 4, 2, 8 and 2 bytes per cycle in RF, and twice that in
IQ with ``D = 1``. A point such as 16 channels x 32 beams at 60 MSPS meets the
cost rule (``G x P = 4``) but needs 32 bytes per cycle in IQ with ``D = 1``.
No master of this width can carry it, so it is outside the rating. The
hardware does not check this limit.

Bursts
~~~~~~

Counting bytes is not enough when lines are short. Every segment of a line
goes out as one burst, and the DMA keeps at most eight writes outstanding.
A burst of ``S`` bytes holds its write slot for its ``S/16`` beats and then
for the bus latency ``L`` until its response, so eight slots carry at most
``8 x S / (L + S/16)`` bytes per cycle. This must cover what the event
produces:

.. code-block:: text

   8 x S / (L + S/16) >= B x bytes / (D x C)

Here ``S`` is the mean segment of a line, the line's bytes divided by its
number of segments. A line shorter than 2 KiB is one segment when it does not
cross a 2 KiB boundary, and every boundary it crosses adds a segment. Whole
segments carry 26.9 bytes per cycle at ``L = 480``, more than the master can
take, so the term only limits lines shorter than 2 KiB and lines whose
segments are cut short by their placement. The read channel also has eight
slots, and the same term applies to the reads of accumulating lines. The
hardware does not check the term either.

Take 32 channels x 32 beams at 60 MSPS in RF. It sits at the cost limit
(``G x P = 2 x 4 = 8``) and needs the full 16 bytes per cycle. Lines of 200
outputs are 800 bytes, one burst of 50 beats, and eight slots carry only
``8 x 800 / 530 = 12.1`` bytes per cycle. Every event issues 32 bursts, which
need ``32 x 530 / 8 = 2,120`` cycles of write slots in an event of 1,600
cycles, so the DMA falls 520 cycles further behind with every event. Once
staging is full, the beam units stall and the lag grows as under any output
stall.

Solved for the line length at 60 MSPS in RF (``C = 8``, ``D = 1``,
``S = 4 N``) with ``L = 480``, the rule gives the shortest line of one
segment:

.. code-block:: text

   N >= 480 x B / (64 - B/4)   outputs

.. list-table::
   :header-rows: 1

   * - lines ``B``
     - bytes per cycle
     - shortest line (outputs)
   * - 8
     - 4
     - 62
   * - 16
     - 8
     - 128
   * - 24
     - 12
     - 199
   * - 32
     - 16
     - 275

At 16 bytes per cycle a segment needs at least 1,097 bytes, which is 275 RF
outputs or 138 IQ outputs with ``D = 1``. The small build reaches at most 8
bytes per cycle in RF (16 lines at 60 MSPS), and its shortest line there is
128 outputs.

The DMA cases ``dma_backlog_*`` fire twelve events back to back at the cost
limit, at 480 cycles of latency with eight outstanding writes and eight
outstanding reads, and measure how much later each event completes than the
one before, counted from its fire. The plain cases write new lines every
event. In the compounding cases (``dma_backlog_sum_*``) the first event
writes and every later one sums onto its lines.

.. list-table::
   :header-rows: 1

   * - lines of outputs
     - build
     - slots carry (bytes per cycle)
     - predicted growth per event
     - measured, plain
     - measured, compounding
   * - 32 of 288
     - large
     - 16.7
     - none
     - none
     - none
   * - 32 of 200
     - large
     - 12.1
     - 520
     - 552
     - 552
   * - 16 of 144
     - small
     - 8.9
     - none
     - none
     - none
   * - 16 of 112
     - small
     - 7.1
     - 120
     - 136
     - 136

The measured growth is larger because each write slot was held about 8
cycles longer than ``L + S/16``, for the pipeline from a response to the next
address and from an address to its first beat. Lines just above the bound (275 to 278
outputs for 32 lines) can therefore still fall behind, by at most ``B``
cycles per event. At 288 outputs the write channel carries a beat in every
cycle and keeps up.

Compounding chains
------------------

When an event accumulates onto lines that the event before it wrote, as every
event of a retrospective frame does, its reads of those lines wait for the
earlier event's write responses, and its own writes follow its reads. Every
event of such a chain adds one read and one write round trip on the bus. With
a bus latency of ``L`` cycles and segments of ``b`` beats (at most 128), the
chain advances by about

.. code-block:: text

   T = 2 x (L + b)   cycles per event

which is 1,216 cycles at the rated ``L = 480`` with whole segments. The chain
is hidden when every event lasts at least ``T``. An event of ``N`` outputs
lasts ``N`` input sample periods, so the rule is

.. code-block:: text

   N x 480 MHz / fs >= 2 x (L + b)

At 60 MSPS and ``L = 480`` this asks for 152 outputs or more, and at 20 MSPS
for 51. Shorter events stay correct but may wait.

An accumulating event must also meet the burst term of the output rule, so
its shortest line is the larger of the two bounds, and a writing event is
held by the burst term alone. With 32 lines at 60 MSPS in RF the burst term
asks for 275 outputs and decides. With 16 lines both bounds come to 128
outputs when each line is one segment (``b = N/4``). With 8 lines the burst
term asks for only 62 outputs and the chain decides.

The compounding cases above agree with the burst term for 32 lines, where
the chain is shorter than the event, and for 16 lines, where the chain and the
write slots take the same time. Two more cases run 8
lines at 60 MSPS in RF on the large build (128 channels). Lines of 136
outputs (``T = 1,028`` cycles in an event of 1,088) kept a steady lag, and
lines of 112 outputs (``T = 1,016`` in 896) fell behind by 130 cycles per
event against the predicted 120. The DMA then falls further
behind with every event of the chain, staging fills, and the beam units stall
as under any output stall until a longer event or a pause between fires lets
it catch up. A writing event that follows an accumulating event on the same
lines waits in the same way, for the accumulated writes' responses.

In ``make run-dma_write_after_write_small`` (16 lines of 256 bytes, so
``b = 16``, at ``L = 480``) each of the three accumulating events completed
1,075 to 1,415 cycles after the event before it, against ``T = 992``. The
rest is the DMA's own pipeline and the testbench's unit drains, which stall
at random.

Channel memory lag
------------------

Each channel keeps its last 2,048 samples. The *lag* is the distance from the
newest arrived sample back to the oldest sample that the engine still needs.
It must stay within

.. code-block:: text

   lag <= 2048 - 64 = 1984 samples

The margin of 64 samples covers the partly packed word, the bank write queue
and refills in flight. The lag bound of an event is

.. code-block:: text

   lag = H + S + 64 + growth
   growth = (1 - s / r) x R     when r > s, else 0
   r = G x P / C

with these terms:

* ``H``, the start hold of the TIMING field in samples,
* ``S``, the largest delay spread in samples across the active channels of
  the event at one output,
* 64, one tile, because the oldest sample of a tile is kept until every group
  of the tile has used it,
* ``r``, the engine time per output in input sample periods (1 at the cost
  limit),
* ``s``, the slowest advance per output of the oldest needed sample (the
  smallest delay among the active pairs), anywhere in the event,
* ``R``, the samples captured after the event's first block starts, about
  ``s x N`` for a line that starts near the array.

The growth term is there because, while ``r`` exceeds ``s``, the engine moves
through the capture more slowly than samples arrive. It stops when the
capture ends. An output stall adds to the lag as well, since capture goes on
while the engine waits for a free accumulator.

Example
~~~~~~~

Take 128 channels x 8 beams at 60 MSPS (``r = 1``), a 45-degree plane wave and
straight receive lines, with a typical spread ``S = 700`` and ``H = 0``. An
output step of half a sample length adds ``cos 45 / 2`` to the transmit
distance and ``1/2`` to the receive distance of the channel under the line, so
``s = (1 + 0.7071) / 2 = 0.854``. Then

.. code-block:: text

   growth = (1 - 0.854) x 0.854 N = 0.125 N
   700 + 64 + 0.125 N <= 1984   gives   N <= 9,760

The event fits lines of about 9,700 outputs, not 16,384, where the growth
alone would be 2,048 samples. The same point with an unsteered transmit has
``s = 1`` and no growth, so it fits every line length. With fewer channels
(``G = 6``, ``r = 0.75``, below ``s``) the 45-degree plane wave also has no
growth.

Excluded points
---------------

These points of the ranges above are outside the rating:

* points that break the cost rule (refused as INVALID),
* points above 16 bytes per cycle of output, such as 16 channels x 32 beams
  at 60 MSPS in IQ with ``D = 1``,
* lines too short for the burst term, such as 32 lines of 200 outputs at 60
  MSPS in RF,
* events whose lag bound exceeds 1,984 samples, which are mainly steered
  plane and diverging waves near the cost limit on long lines,
* runs of accumulating events shorter than the compounding chain rule.

The last group is a conflict between the block's own figures. At the cost
limit, 2,048 samples per channel cannot hold lines of 16,384 outputs when the
delays advance more slowly than one sample per output. Every example of the
cost rule table is rated for focused and plane-wave imaging with an
unsteered transmit.

A further rule concerns beams that share a pass. For every channel, the delays
of the active beams of a pass must lie within 24 samples of each other (the
tap offset in ``arithmetic.rst``), or the contributions beyond it are removed
and flagged SPREAD. Parallel beams that are steered far apart should therefore
go into different passes or events.
