Apodization
===========

The apodization generator gives every (channel, beam) pair of a block a 16-bit
weight and a zero flag at each output, and before the block it publishes an
activity mask of the pairs that may have a non-zero weight. A pair has a
weight when its element lies inside the beam's aperture, which grows with
depth at the programmed f-number, and when the element accepts the focal point
within the acceptance angle. The weight itself comes from the 256-entry window
table at the element's position across the aperture.

We evaluate the window only at three anchors of each block (outputs 0, 32 and
64) and step the weight linearly in between. The aperture and acceptance tests
are exact integer tests at every output, and both are stepped with additions.
Everything below is integer arithmetic. ``>>>`` is an arithmetic shift right,
which rounds toward minus infinity, and ``floor`` divisions are exact.

Inputs
------

=====================  ==========================  ==============================
name                   source                      format
=====================  ==========================  ==============================
``S``                  header w4 ``[25:0]``        samples per mm, unsigned Q6.20
``n0``                 header w2 ``[31:16]``       half-samples, unsigned
``N``                  header w2 ``[13:0]`` + 1    outputs per line
``slope``              header w11 ``[15:0]``       ``1/(2 f#)``, unsigned Q1.15
``cos_accept``         header w11 ``[31:16]``      unsigned Q1.15, 0 is off
``h_min``              header w12 ``[19:0]``       mm, unsigned Q7.12
``ox``, ``oz``         beam w0, w1 ``[19:0]``      mm, signed Q7.12
``ds``, ``dc``         beam w2 ``[15:0]``,         direction sine and cosine,
                       ``[31:16]``                 signed Q1.15
``cb``                 beam w3 ``[19:0]``          aperture centre, mm, signed Q7.12
``drift``              beam w4 ``[15:0]``          signed Q1.15
``x``, ``z``, ``a``    element words 0, 1, 2       mm, signed Q7.12 ``[19:0]``
``ns``, ``nc``         element word 3              normal sine ``[15:0]`` and
                                                   cosine ``[31:16]``, signed Q1.15
``win[k]``             window table, k = 0..255    unsigned 16 bits
=====================  ==========================  ==============================

The element table and the window table are read from the bank named in the
event's CONTROL word. Channel ``c = group*LANES + lane`` uses element ``c``,
and beam ``b = pass*UNITS + u`` runs on unit ``u``.

Sample units
------------

A length in mm becomes a length in samples by the scale ``S``. We keep 12
fraction bits:

.. code-block:: text

   conv(v) = (v * S) >>> 20          v in Q7.12 mm, result in Q.12 samples

The product needs 46 bits and the result fits 26 bits signed. ``h_min`` is
converted the same way as an unsigned value. Several quantities below are held
in 2^-16 sample units, which we write with a ``16`` suffix, or in half-samples
(the unit of ``R``).

Each output ``i`` of a block (``0 <= i < count``) of tile ``t`` has the radial
index ``R = n0 + 64*t + i``, so the output point lies at ``r = R/2`` samples
from the beam origin. ``R`` is below 2^17. ``R0 = n0 + 64*t`` is the index of
output 0 of the block.

Event constants
~~~~~~~~~~~~~~~

.. code-block:: text

   Hm16 = 16 * conv(h_min)
   c    = min(cos_accept, 32767)
   s    = isqrt(2^30 - c*c)               floor square root, 255 to 32768

Element terms
~~~~~~~~~~~~~

.. code-block:: text

   A12  = conv(a)                         aperture coordinate, Q.12 samples
   A16  = 16 * A12
   Ehx  = conv(x) >>> 11                  element position, half-samples
   Ehz  = conv(z) >>> 11
   w1x  = (s*ns - c*nc) >>> 15            w1z = (s*nc + c*ns) >>> 15
   w2x  = (s*ns + c*nc) >>> 15            w2z = (s*nc - c*ns) >>> 15

``w1`` and ``w2`` are the element normal turned by the acceptance angle toward
either side, scaled by ``s``. Every component fits 18 bits signed.

Beam terms
~~~~~~~~~~

.. code-block:: text

   C16(R) = 16*conv(cb) + drift*R         aperture centre
   H16(R) = max(Hm16, slope*R)            aperture half-width
   Phx    = (16*conv(ox) + R0*ds) >>> 15  output 0 of the block, half-samples
   Phz    = (16*conv(oz) + R0*dc) >>> 15

``C16`` fits 34 bits signed and ``H16`` 33 bits unsigned.

Aperture test
-------------

Pair (e, b) is inside the aperture at output ``i`` when

.. code-block:: text

   |A16 - C16(R)| <= H16(R)

Because ``A16`` is a multiple of 16 this is the same as
``lo <= A12 <= hi`` with ``lo = ceil((C16 - H16)/16)`` and
``hi = floor((C16 + H16)/16)``, which is how the hardware compares: ``lo`` and
``hi`` are stepped once per beam and every lane compares its own ``A12``.

Acceptance test
---------------

When ``cos_accept`` is 0 every pair is accepted. Otherwise, per pair of the
block,

.. code-block:: text

   Vx  = Phx - Ehx                        Vz = Phz - Ehz
   g1  = Vx*w1x + Vz*w1z                  g2 = Vx*w2x + Vz*w2z
   dd1 = (ds*w1x + dc*w1z) >>> 15         dd2 = (ds*w2x + dc*w2z) >>> 15

and the pair is accepted at output ``i`` when ``g1 + i*dd1 >= 0`` and
``g2 + i*dd2 >= 0``. ``g1`` and ``g2`` fit 38 bits signed, ``dd1`` and ``dd2``
19 bits signed.

This is the cone test ``(P - E) . n >= cos * |P - E|`` written without a
square root per pair. With ``along = v . n`` and ``across = v x n`` it reads
``s*along >= c*|across|``, and the two edges of the cone give the two linear
functions ``g1`` and ``g2``. Their sum is ``2*s*along`` up to rounding, so
points behind the element fail the test. The point is taken at output 0 of the block and
moved along the beam by ``dd`` per output, which keeps the test exact within
the block. The truncation of ``Ph`` to half-samples moves the cone edge by at
most one half-sample.

Anchor weights
--------------

For each anchor ``k`` in (0, 32, 64) we take ``Ra = R0 + k`` and compute the
window weight ``Wk`` from ``D = A16 - C16(Ra)`` and ``H = H16(Ra)``. The
position across the aperture is ``u = D/H``, clamped to [-1, 1], and the
window is read at ``p = (u + 1) * 127.5``. Note that the anchor weights ignore
both tests, and a pair outside the aperture gets the edge value of the window.
The per-output tests decide the zero flag.

Reciprocal
~~~~~~~~~~

``H`` is normalized to 18 bits and its reciprocal is an 18-bit quotient:

.. code-block:: text

   Hr = max(H, 1)
   e  = bit length of Hr                  1 to 33
   if e >= 18:  mh = Hr >> (e - 18),      Dn = D >>> (e - 18)
   else:        mh = Hr << (18 - e),      Dn = D << (18 - e)
   y  = floor((2^35 - 1) / mh)            2^17 to 2^18 - 1

The hardware computes ``y`` by restoring division in nine pipeline stages of
two quotient bits each, so the result is exact. There is one reciprocal per
beam and anchor, and every lane of the beam uses it.

Window position and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The position ``p`` is kept with 16 fraction bits:

.. code-block:: text

   if Dn >= 2^18:       p = 255 * 2^16
   elif Dn < -2^18:     p = 0
   else:                p = clamp(8355840 + ((255 * Dn * y) >>> 20), 0, 255 * 2^16)
   k = p >> 16          f = p & 0xFFFF
   if k == 255:         W = win[255]
   else:                W = win[k] + (((win[k+1] - win[k]) * f + 2^15) >>> 16)

The constant 8,355,840 is 127.5 * 2^16. ``W`` always lies between ``win[k]``
and ``win[k+1]``, so it fits 16 bits unsigned.

Weights and zero flags
----------------------

Between anchors the weight is stepped with five fraction bits and rounded:

.. code-block:: text

   i <= 32:   w(i) = (32*W0 + (W1 - W0)*i + 16) >> 5
   i >  32:   w(i) = (32*W1 + (W2 - W1)*(i - 32) + 16) >> 5

At ``i = 32`` both lines give ``W1``, so the hardware keeps one accumulator
and only switches the increment. The output of pair (e, b) at output ``i`` is

.. code-block:: text

   weight = w(i)   when the beam exists, the pair is inside the aperture
                   and the pair is accepted
   weight = 0      otherwise
   zero   = (weight == 0)

A beam exists when ``b`` is below the event's beam count. Pairs of a missing
beam have weight 0 and the zero flag set at every output.

Activity mask
-------------

``ab_active`` has one bit per pair and is defined exactly, because the window
bank takes its window base over the pairs with this bit set. With
``lo``/``hi`` of the aperture test evaluated at ``i = 0`` and ``i = 64``, the
bit of pair (e, b) is set when all of these hold:

* the beam exists,
* ``min(lo(0), lo(64)) <= A12 <= max(hi(0), hi(64))``,
* ``cos_accept`` is 0, or ``max(g1, g1 + 64*dd1) >= 0`` and
  ``max(g2, g2 + 64*dd2) >= 0``,
* ``W0``, ``W1`` and ``W2`` are not all zero.

Each condition is necessary for a non-zero weight at some output 0 to 64:
``hi`` is convex in ``i`` and ``lo`` concave, so their extremes lie at the
ends, the acceptance functions are linear, and ``w(i)`` lies between the
anchor weights of its segment. So the mask never misses a pair with a
non-zero weight. It is a superset only in three ways: the conditions may hold
at different outputs, output 64 and the outputs beyond ``count`` are included,
and ``W2`` counts even when ``count`` is 33 or less. In practice the extra
pairs are the one or two elements at each aperture edge that enter or leave
within the block.

Output order and flow
---------------------

The generator walks the blocks of an event in the same order as the focusing
generator: tiles, then passes, then groups, with group innermost. For each
block it sends one header on ``ab_*`` and then ``count`` beats on ``ac_*``,
one output index per beat, with weight and zero flag of pair ``j*U + u`` at
index ``j*U + u``. ``ac_last`` marks the last output of the block. The two
streams are independent valid/ready streams, and headers run ahead of the
weights by up to eight blocks.

=====================  ========  ===========================================
signal                 width     meaning
=====================  ========  ===========================================
``ab_valid``           1         block header
``ab_ready``           1         taken
``ab_context``         34        block context, packed as in the
                                 microarchitecture
``ab_active``          ``P``     activity mask
``ac_valid``           1         one output of the block
``ac_ready``           1         taken
``ac_weight``          ``16 P``  weight of pair ``j*U + u`` at
                                 ``[16(j*U+u) +: 16]``
``ac_zero``            ``P``     zero flag per pair
``ac_last``            1         last output of the block
``ac_tx_weight``       ``16 U``  transmit weight per beam unit (see
                                 "Transmit weight")
=====================  ========  ===========================================

When ``drop_valid`` names the tag of a block that is planned or running, the
generator discards it at once, including a header or beat that is being
offered. This is the one case where a valid falls without a transfer (see
Drops below).

Hardware outline
----------------

A block planner works out every pair of a block in ``P/4`` cycles, four pairs
per cycle. It walks the blocks by rows, a row being the groups of one tile and
pass, which share their beams. For each row it first steps through the unit
beams with their three anchors (``3U`` items, one per cycle), which gives
``C16``, ``H16``, the reciprocal and the beam's aperture bounds, into one of
two beam sets. The beam word of each item comes from a table read in the
sequencer, so the beam sets register the item and the word before the beam
pipeline and the transmit weight pipeline take them. Then, block by block, it
streams the pairs through four pair pipelines, four units of one lane per
cycle (units ``4k`` to ``4k+3``), and every block of the row reads the same
beam set. Each pair pipeline reads the element words, converts them, forms the
rotated normals and the acceptance terms, and evaluates the three anchors with
a window read and interpolation each. The results go into one of eight plan
slots, which are filled, offered and played in turn, and the header is offered
when the slot is complete. The window table is a flop register file rather
than a RAM, because all four pair pipelines read it every cycle (twelve
positions, two entries each). Its even and odd entries are held apart, so the
two neighbours of a position come from one read of each half.

The stepper copies a plan slot into its working registers at the start of a
block. Per pair and output it adds the weight increment and compares ``A12``
against the beam's ``lo`` and ``hi``. The acceptance test needs no stepping,
because each sum ``g + i*dd`` is linear in ``i`` and changes sign at most once
in a block. The pair pipeline saturates ``g`` to plus or minus 2^24, which
keeps the signs exact over 64 outputs since ``|dd|`` is at most 2^17. In the
stages that wait for the window read it then finds the first output at which
the sign changes, by a binary search that settles two bits of the index per
stage. The slot keeps that limit (0 to 64) and the direction of the change,
8 bits per sum, and the stepper compares the output index with the limit.
The aperture bounds are stepped per beam as four linear terms,
``C16 -/+ Hm16`` and ``C16 -/+ slope*R``, so that ``lo`` and ``hi`` are a
minimum and a maximum of two running sums. These sums are 36 bits wide and
their step is at most 18 bits, so each is held as two 18-bit halves. The
lower half runs one output ahead and keeps its carry in a register, and the
upper half moves by -1, 0 or +1 per output, picked by that carry and the sign
of the step. The slot holds the lower half and carry of the second output,
worked out in the two cycles after the beam terms are written. A plain 36-bit
accumulate is built as a ripple adder by synthesis and missed 480 MHz in the
flat small top. The anchor offsets ``A16 - C16`` in the pair pipelines are
also split at bit 18. The lower half, its borrow and both values of the upper
half are registered, and the next stage picks the upper half by the borrow
before it normalizes the offset. With the pick in the same cycle as the
halves, flat synthesis merged them back into one 36-bit ripple chain.

The pairs of a block take ``P/4`` cycles (32 large, 8 small). The beam items
of the next row (``3U`` cycles, 24 large and 12 small, and a pipeline of about
17) run alongside the pair walks of the current row, so in rows of two or more
groups a block is planned every 32 cycles in the large build and every 8 in
the small one. A row of one group waits for its beam walk as well. Full blocks
of 64 outputs therefore never wait for weights, and each leaves the planner
time to spare, which it spends filling the plan slots ahead. The acceptance
sine of an event is found bit by bit during the beam phase of its first row,
which it never delays. Without back pressure the generator delivers one output
per cycle from the first output on, which comes 58 cycles (small) or 94 cycles
(large) after the event is taken. The apodization testbench (``make
run-apod_large run-apod_small``) reports both figures for its events without
back pressure. It fails if such an event has a cycle without a weight after
its first one, and if an event taken at least 256 cycles before the last
weight of a full block does not deliver its first weight in the next cycle.

A block shorter than 64 outputs (the last tile of a line whose length is not
a multiple of 64) still costs the planner ``P/4`` cycles. When the last tile
follows full tiles, its first eight blocks are already planned, so a last tile
of up to eight blocks never waits for weights, whatever its length. The rated
points of 8 blocks a tile (128 x 8 and 64 x 16 at 60 MSPS large, 64 x 4
small) are of this kind. ``make run-apod_short_large run-apod_short_small`` runs
last tiles of 1 to 16 outputs in eight blocks, and four blocks of 8 outputs in
a row, and fails on any wait.

Longer runs of short blocks still wait. A last tile of more than eight blocks
(16 groups or two passes of 8 groups at 30 MSPS) waits once the slots are used
up, up to ``32 - count`` cycles per block in the large build and ``8 - count``
in the small one. Lines of one short tile back to back have no full blocks to
plan ahead behind, so each block costs the planner's pace. ``make
run-apod_runs_large run-apod_runs_small`` runs both cases and fails today:

================================  =====================  =====================
event                             idle cycles, large     idle cycles, small
================================  =====================  =====================
16 blocks of 2 outputs (tail_2)   241                    49
4 blocks of 8, one tile           72                     0
8 blocks of 1, one tile           217                    49
4 blocks of 2, one tile           90                     18
8 blocks of 4, one tile           196                    28
2 blocks of 11, one tile          21                     2
8 blocks of 16, one tile          112                    0
================================  =====================  =====================

The planner's cost per block does not shrink with the count, because the
activity mask needs all three anchor weights, the aperture bounds and both
acceptance sums of every pair whatever the count. A block therefore costs
``P/4`` cycles of the four pair pipelines. Keeping pace with blocks of
``c`` outputs would take ``P/c`` pairs per cycle, which is the whole block in
one cycle for the 1-output blocks above. Holding an event's first weight back
until its blocks are planned would remove these idle cycles from the event
but not from the run, so the generator does not do it.

Table reads of element words 2 and 3, of the window and of the transmit
window return the stored bits (``[19:0]``, ``[31:0]``, ``[15:0]`` and
``[15:0]``) with the other bits zero. Reads of
element words 0 and 1 are answered by the focusing generator, although the
apodization generator keeps its own copy of them.

Events
~~~~~~

The generator takes the next event while it is still planning the current one
and holds it, so the focusing generator, which takes events in the same
transfer, never waits for it. A held event that is dropped is discarded. The
held event starts as soon as every block of the current one has begun its pair
walk, so its header, acceptance sine and first beam walk run during the
current event's last pair walk. For this the pair side keeps its own copy of
the event fields it uses (table bank, scale, and the acceptance cosine, sine
and enable), taken when the pair walk of each block starts. The first block
of an event waits until the previous event's pairs have left the pair
pipelines, about 13 cycles, because it brings new fields. With full blocks and
no back pressure, the first weight of the next event follows the last weight
of the current one in the next cycle (``steady_next`` in the apodization
testbench).

Drops
~~~~~

A drop removes its event from the generator in the drop cycle. A held event
is discarded. If the event is being planned, the planner goes back to idle,
stops the beam walk and frees the beam sets that the event holds, so a held
event can start in the next cycle. The set whose pair walk still runs for the
previous event stays busy. A pair walk of the dropped event stops, and its
set is released. The stepper frees the event's plan slots, withdraws a
header or a beat on offer and stops a running block, all in the drop cycle.

Items already in the beam and pair pipelines carry their event tag and run
on to the end. For 24 cycles after a drop, items of the dropped tag are not
written into a beam set or a plan slot. The last item issued before a drop
leaves the beam pipeline within 19 cycles and the pair pipelines within 13,
so the window covers both. Other events are not held up, and the first block
of an event still waits until the pair pipelines are empty, as above.

A drop can hit either event while they overlap on the pair side, and each
is removed as described. The ``apod_overlap`` and ``apod_abandon`` tests run
the testbench's events with one more drop, eight cycles after the header of
``steady_next``, of the previous event and of ``steady_next`` itself.

The sequencer may give a dropped tag to a new event soon after the drop. The
generator takes an event only when nothing of its tag is left: no held or
planned event, no pair walk, no item in a pipeline, no plan slot, running
block or offered beat, and no discard window. This is part of
``evt_ready_apod``, which the top ANDs with the focusing generator's ready,
so a returning tag never meets its old work. The ready comes from a register
of the busy tags, one cycle behind, which is safe because work of a tag only
ever appears by taking an event of it. A returning tag therefore waits at
most 26 cycles after its drop.

``make run-apod_reuse_large run-apod_reuse_small`` drops events and offers
the next event on the same tag in the cycle after the drop: in the first beam
walk, with every plan slot filled, while weights stream, while the event is
held behind a long one, during the pair walk of the event before it, and
twice in a row on one tag. Every event after a drop matches the model and
is taken 26 cycles after the drop, or a cycle later when the testbench's
``evt_ready_focus`` happens to be low. The testbench fails if an offered
event waits more than 32 cycles.

Accuracy
--------

``dv/scripts/apod_study.py`` runs the definitions above against double
precision on fixed seeds (seed 1, large build, two groups, one pass, every
third block of a 512-output line) for linear, phased and convex arrays and four
windows. The same-algorithm error compares with double-precision anchors and
stepping, so it measures only the fixed-point formats. The per-output error
compares with the window evaluated exactly at every output, so it adds the
error of stepping between anchors. Errors are in weight LSBs, counted over
outputs where both versions are inside the aperture and accepted. The last
column is the fraction of outputs where the zero decision differs.

=======  ========  ========  ========  ============  ============  =========
array    window    max       rms       max, output   rms, output   decisions
=======  ========  ========  ========  ============  ============  =========
linear   Hann      1.56      0.46      344           35            0
linear   Tukey     2.47      0.40      9200          717           0.0001
linear   Hamming   1.53      0.47      1006          109           0
phased   Hann      1.73      0.54      672           107           0
phased   Tukey     2.49      0.59      6473          508           0
phased   Hamming   2.16      0.59      4988          853           0
convex   Hann      1.27      0.42      1705          192           0
convex   Tukey     2.17      0.41      1570          199           0
convex   Hamming   1.37      0.41      486           63            0
=======  ========  ========  ========  ============  ============  =========

A rectangular window has no weight error. Its decision column (up to 0.0005)
shows the aperture edge moving by the sample-unit floor. The fixed-point
formats cost at most 2.5 LSB. The larger per-output error comes from
stepping between anchors 32 outputs apart where the aperture grows quickly
relative to its width, at shallow depth and on steep window flanks.

Worked example
--------------

Take ``S = 26`` samples/mm (27,262,976), ``slope = 10923`` (f# 1.5),
``h_min = 1`` mm, ``cos_accept = 23170`` (45 degrees), the Hann window
``win[k] = round(65535 * (1 - cos(2 pi k/255))/2)``, and ``n0 = 0``. Beam 0
starts at the origin, points straight down (``ds = 0``, ``dc = 32767``) and
has ``cb = 0`` and ``drift = 0``. Element 0 sits at ``x = a = 0.5`` mm,
``z = 0``, with normal ``(0, 32767)``.

The event constants are ``Hm16 = 1,703,936``, ``c = 23170`` and
``s = 23170``. The element gives ``A12 = 53,248`` (13 samples), ``A16 =
851,968``, ``Eh = (26, 0)``, ``w1 = (-23170, 23169)`` and ``w2 = (23169,
23169)``.

In tile 4 ``R0 = 256``. The three anchors are:

======  =====  ==========  =========  ==  =======  =======  ==========  ===  =====  ======
anchor  Ra     C16         H16        e   mh       Dn       y           k    f      W
======  =====  ==========  =========  ==  =======  =======  ==========  ===  =====  ======
0       256    0           2,796,288  22  174,768  53,248   196,602     166  22706  51,635
32      288    0           3,145,824  22  196,614  53,248   174,757     162  1974   54,374
64      320    0           3,495,360  22  218,460  53,248   157,281     158  37818  56,387
======  =====  ==========  =========  ==  =======  =======  ==========  ===  =====  ======

At anchor 0, for instance, ``p = 8,355,840 + ((255 * 53,248 * 196,602) >>>
20) = 10,901,682``, so ``k = 166`` and ``f = 22,706``, and
``W0 = 51,864 + ((51,202 - 51,864) * 22,706 + 32,768) >>> 16 = 51,635``.

For acceptance, ``Ph = (0, 255)``, ``V = (-26, 255)``, ``g1 = 6,510,515``,
``g2 = 5,305,701`` and ``dd1 = dd2 = 23,168``, so the element accepts the
whole block. It is inside the aperture at every output (``|A16| = 851,968``
against ``H16 >= 2,796,288``), and its mask bit is set. The weights run
51,635, 51,721, 51,806, 51,892 and so on, reach ``W1 = 54,374`` at output
32 and 56,324 at output 63.

Transmit weight
---------------

The transmit weight belongs to retrospective transmit focusing and is used
with transmit model 3 of the focusing chapter. It weights every line of an
event by its place in the transmit beam, so that the events that overlap at
an image line add up with a sum of weights that stays close to one at every
depth. It is one 16-bit weight per beam and output, not per pair. In models
0 to 2 the generator gives a transmit weight of 0, the beam units bypass the
multiply and the output is bit-identical to release 1.0.

For beam ``b`` at an output, ``w`` is the axial offset of the point from the
focal plane and ``h`` its lateral offset from the transmit axis. The
transmit beam has the half-width ``hw = max(hw_min, k*|w|)``, and the line
spacing at the point's depth ``z_f + w`` is ``Delta = Delta0 + g*(z_f + w)``,
so that sector and convex scans, whose spacing grows with range, are covered.
With ``M`` lines per event:

.. code-block:: text

   width  = min(hw, M*Delta/2)
   u      = h / width
   weight = W_tx(|u|) * min(max(Delta/width, 2/M), 1)

``W_tx`` is a programmable window over ``|u|`` from 0 to 1 and is zero from
``|u| = 1`` on. The second factor is ``Delta / min(max(hw, Delta),
M*Delta/2)``, which keeps the sum over the overlapping events about
constant. Note that the window position uses the same capped width. With
``u = h/hw`` alone, the beam far from the focus is wider than the event's
``M`` lines, every line gets a window value close to one while the factor
stays at ``2/M``, and the sum of a Hann window rises to 2.0 (table below).
With the cap the window spans the event's lines there instead.

Inputs
~~~~~~

=============  ======================  ==============================================
name           source                  format
=============  ======================  ==============================================
``z_f``        header w15 ``[19:0]``   focal distance, mm, unsigned Q7.12
``k``          header w17 ``[15:0]``   transmit aperture slope, unsigned Q1.15
``M``          header w17 ``[21:16]``  lines per event, 1 to 32
``hw_min``     header w18 ``[19:0]``   focal half-width, mm, unsigned Q7.12
``Delta0``     header w19 ``[19:0]``   line spacing at depth 0, mm, unsigned Q7.12
``g``          header w20 ``[19:0]``   spacing growth per unit depth, unsigned, 2^-20
``win_tx[j]``  table 6, j = 0..255     unsigned 16 bits
=============  ======================  ==============================================

``win_tx[j]`` is ``W_tx`` at ``|u| = j/256``. Like the element and window
tables, table 6 is read from the bank named in the event's CONTROL word. The
transmit direction ``u``, origin ``A`` and the beam words are those of the
focusing chapter. The generator takes an ``M`` of 0 as 1 and one above 32 as
32. It reads the model 3 fields only in a model 3 event, so whatever the
header words 15 to 20 hold in another event changes nothing.

Arithmetic
~~~~~~~~~~

The generator takes ``w`` and ``h`` of beam ``b`` at the anchors of a block
(``Ra = R0 + a`` for ``a`` in 0, 32, 64) from the model 3 beam constants of
the focusing chapter, with ``c0 = sx*uc - sz*us`` and ``dv = ds*uc - dc*us``.
Both are exact at 31 fraction bits. The other quantities are in 2^-16 sample
units, and ``conv`` is the sample-unit conversion of this chapter. Here
``>>`` is an arithmetic shift like ``>>>``, which matters only in the
interpolation, where ``next - win_tx[j]`` can be negative.

.. code-block:: text

   w       = w0 + Ra*du
   h       = c0 + Ra*dv
   half    = max(16*conv(hw_min), (k * (|w| >> 15)) >> 15)
   depth   = max(((zf << 15) + w) >> 15, 0)
   spacing = 16*conv(Delta0) + ((g * depth) >> 20)
   width   = min(half, (M * spacing) >> 1)

``width`` is normalized to 18 bits into ``mw`` as ``H`` is in "Reciprocal"
(``max(width, 1)`` shifted to 18 significant bits), and ``|h| >> 15`` and
``spacing`` are shifted by the same amount into ``Hn`` and ``Sn``. One
reciprocal per beam and anchor serves both the position and the factor:

.. code-block:: text

   y       = floor((2^35 - 1) / mw)
   p       = (Hn * y) >> 11                    |u| with 24 fraction bits
   if p >= 2^24:  W = 0
   else:          j = p >> 16,  f = p & 0xFFFF,  next = win_tx[j+1] (0 for j = 255)
                  W = win_tx[j] + (((next - win_tx[j]) * f + 2^15) >> 16)
   F       = min(max((Sn * y) >> 19, floor(2^17 / M)), 2^16)
   weight  = (W * F + 2^15) >> 16

The weight is stepped between the three anchors exactly as the pair weights
are (see "Weights and zero flags"), so it is zero at every output of a block
whose three anchor weights are zero. Such a beam leaves the block's activity
mask: none of its pairs is active, its pair weights are 0 with the zero flag
set, it sets no window base and takes part in no spread check, its lanes
gate and its outputs are zero. A beam keeps its place when any anchor weight
is non-zero, so the mask never misses a pair whose pair weight and transmit
weight are both non-zero. A missing beam (``b`` at or above the beam count)
has a transmit weight of 0.

The weight is applied once per beam output, after channel summation, as the
finished tile drains toward the IQ demodulator. The 28-bit sum ``s`` becomes
``(s * weight + 2^15) >> 16``.

Hardware
~~~~~~~~

The transmit weight comes from a second pipeline beside the beam pipeline.
It takes the same (unit, anchor) items, one per cycle, and has its own
reciprocal, so the beam walk stays at ``3U`` items per row. There are two
reciprocals per beam and anchor, for the receive half-width and the transmit
width, both in this generator, and the focusing generator's pool evaluates
neither. Rather than hold ``w0``,
``du``, ``c0`` and ``dv`` per beam, the pipeline forms the point relative to
the focus, ``vx = sx + Ra*ds`` and ``vz = sz + Ra*dc``, and takes
``w = vx*us + vz*uc`` and ``h = vx*uc - vz*us``. These are the same integers
as the lines above. The event constants ``zf``, ``fx``, ``fz``, the two
converted lengths and ``floor(2^17/M)`` (a constant table, held at 2^16 for
``M`` of 1 and 2, which gives the same ``F``) are worked out from the header
fields in the cycles before the first item.

The wide products are split into 17-bit halves. A value ``x`` of ``Hn`` or
``Sn`` with ``x >= 2^e``, where ``e`` is the bit length of the width, would
normalize to 2^18 or more. The pipeline keeps a flag for it instead, which
gives ``W = 0`` or ``F = 2^16`` exactly as the products would. Table 6 is
held in two RAMs behind the project's RAM wrapper, one for the even and one
for the odd entries of both banks, so one read gives both neighbours of a
position. An APB read of table 6 waits while the pipeline reads it, as
element reads wait for the pair walk.

The pipeline is 33 stages, 18 more than the beam terms take to their
reciprocal. A model 3 set becomes ready with its last transmit weight, and
the first weight of a model 3 event comes 76 cycles (small) or 112 cycles
(large) after the event is taken, against 58 and 94 in the other models
(``make run-apod_rtb_small run-apod_rtb_large``).
In the tests below, every model 3 event without back pressure delivers one
weight per cycle after its first, in rows of one group as well. Sets of
models 0 to 2 never wait for the transmit pipeline, which takes no items of
theirs. Because the pipeline is longer than the discard window of a drop,
it removes items of a dropped tag at every stage.

Synthesis of ``dwd_apod`` alone at the slow corner against 2.083 ns gives
the figures below. The release column of the small build is the release RTL
through the same synthesis, and that of the large build is the figure of
``syn/README.rst``. Of the 14,086 registers that the small build gains,
8,192 are table 6, whose two RAMs of 4,096 bits stay in flops under the RAM
wrapper's rule, and 3,663 are the transmit pipeline. No layout has been run.

=======  ==============  ==============  ==================
build    release cells   cells           worst slack (ps)
=======  ==============  ==============  ==================
small    326,707         386,250         +8.7
large    567,902         637,310         +23.3
=======  ==============  ==============  ==================

The stepper holds the three anchor weights of every unit in the plan slot
and steps them like a pair weight. ``ac_tx_weight`` carries one 16-bit
weight per beam unit, for the beat that ``ac_weight`` carries:

=================  =============  ===========================================
signal             width          meaning
=================  =============  ===========================================
``ac_tx_weight``   ``16 U``       transmit weight of unit ``u``'s beam at
                                  ``[16u +: 16]``, 0 outside model 3
=================  =============  ===========================================

Tests
~~~~~

``make run-apod_rtb_large run-apod_rtb_small`` runs the events of
``apod_rtb.case`` through the apodization testbench. The model
``dv/scripts/apod_study.py`` implements the arithmetic above with Python
integers, and the testbench compares the transmit weights of every unit at
every output, besides the mask and the pair weights. The events put their
beams on the lines of one transmit beam over outputs around the focus, where
the outer lines have ``|u| >= 1`` and leave blocks (8 beam-blocks small and
48 large in the first event). They cover Hann and Tukey transmit windows in
the two banks, ``M`` of 1, 4, 16 and 32, a sector with ``g > 0``, widths
below two samples (normalized by a left shift) and of 0, random bits in
every model 3 field, drops during the beam walk and while the weights
stream, rows of one group, and a model 0 to 2 event with random bits in the
model 3 header words. The testbench reads every entry of table 6 back after
loading it, and one bank is loaded while a long line on the other still
plans. A count added to the testbench for one run found 67 (small) and 184
(large) cycles in which a table 6 read waited for the pipeline. Every other
apodization test also checks that ``ac_tx_weight`` is 0 at each output.

``make run-apod_runs_rtb_large run-apod_runs_rtb_small`` runs the events of
``apod_runs`` as model 3 events. Every event has exactly the idle cycles
that the table in "Output order and flow" gives for it, so in these runs the
transmit weight adds no wait to short blocks. Like ``apod_runs`` they fail
on those idle cycles.

Weight sum
~~~~~~~~~~

For the sum, a frame of events steps by one line with ``M`` lines per event,
so every interior image line gets one contribution from each of ``M``
events, at the same offsets from their transmit axes. The sum of the
weights at an interior line therefore depends on depth only. The study sums
the double-precision weights over depths from 3 mm to ``2*z_f + 20`` mm for
three scans: linear arrays with 0.3 mm spacing focused at 30 mm
(``k = 1/3``, ``hw_min = 0.46`` mm) and at 10 mm (``k = 1/2``, ``hw_min =
0.31`` mm), and a sector of 0.5 degree lines focused at 60 mm (``k = 0.16``,
``hw_min = 0.96`` mm). The figures below are the smallest and largest sums
over the three scans and over ``M`` = 8, 16 and 32, which differ by less
than 0.003.

=========  =============  =======  =======  =======
window     position       min      max      ripple
=========  =============  =======  =======  =======
Hann       ``h / hw``     0.982    2.000    2.037
Hann       capped width   0.982    1.049    1.069
Tukey 0.5  ``h / hw``     1.297    2.000    1.542
Tukey 0.5  capped width   1.297    1.935    1.492
=========  =============  =======  =======  =======

Copies of a Hann window shifted by its width divided by a whole number add
up to a constant, so with the capped width the sum stays nearly flat wherever
the beam covers two or more lines. Over focal half-widths of 1.25 to 3 line spacings at the
focal depth, ``k`` from 0.15 to 0.6, focal distances of 10 to 60 mm and
``M`` of 8, 16 and 32, on linear and sector scans, the Hann sum stays within
0.981 to 1.049, a ripple (largest over smallest) of 1.070. At a focal
half-width of one spacing it falls to 0.909 on a sector scan beyond the
focus, where the spacing grows past the half-width. The specification
therefore states a ripple of at most 1.1 for a Hann transmit window with
``hw_min`` at least 1.25 line spacings at the focal depth, and the study
fails above that. A flat-topped window such as Tukey does not have this
property and its ripple stays near 1.5, so software that wants one needs
its own normalization. The factor ``min(1, Delta/hw)`` without the cap at
``M*Delta/2`` drops the sum to 0.373 at a half-width of 12.5 mm in the 30 mm
linear scan with ``M = 16``, which the cap removes.

Against double precision at every output of the delay study's geometries,
the bit-exact weight differs by at most 3.3 LSB from double-precision anchor
weights stepped the same way, and no output has a non-zero weight in a block
where its beam is out of the mask. At every output the stepped weight
differs from the exact weight by up to 16,903 LSB, where a narrow beam
crosses a line quickly between anchors 32 outputs apart (convex, focus 10
mm, 20 MSPS), like the per-output error of the pair weights.

Spread of a pass
~~~~~~~~~~~~~~~~

Removing zero-weight beams from the mask keeps the outer lines of a pass out
of the window base near the focus, where the transmit beam is narrow. Far
from the focus the beam covers the whole pass and the mask removes nothing.
The study takes events of 16 or 32 lines at 0.3 mm (0.5 degrees on the
phased array), in passes of 8 beams (large build) or 4, and finds the
largest spread ``max floor(delay) - min floor(delay)`` over the beams of a
pass for any channel and output. A pair counts where its receive weight is
non-zero somewhere in the block and, in the masked columns, its beam is in
the mask. ``Z`` follows the rule of the focusing chapter unless a row names
it. The receive column is the spread of the receive distances alone, over
the same masked pairs.

=============================================================  ======  ========  =======  ========  =======
geometry                                                       zone    zone      outside  outside   receive
                                                               masked  unmasked  masked   unmasked  only
=============================================================  ======  ========  =======  ========  =======
linear, 16 lines, P 2, focus 30, 60 MSPS, c 1540, f# 1.5       25      25        34       34        25
same with Z = 3 mm                                             11      24        46       46        25
linear, 16 lines, P 2, focus 30, 60 MSPS, c 1350, f# 1.0       41      41        46       46        41
linear, 16 lines, P 2, focus 30, 30 MSPS, c 1540, f# 1.5       12      13        20       20        17
same with Z = 3 mm                                             7       13        24       24        17
linear, 32 lines, P 4, focus 30, 60 MSPS, c 1350, f# 2.0       21      21        33       33        26
linear, 16 lines, P 2, focus 10, 60 MSPS, c 1350, f# 1.5       25      25        36       36        28
linear, 16 lines, 4 a pass, focus 30, 60 MSPS, c 1540, f# 1.5  11      11        28       28        23
linear, 16 lines, 4 a pass, focus 10, 60 MSPS, c 1350, f# 1.0  18      18        28       28        26
phased, 16 lines, P 2, focus 30, 60 MSPS, c 1350, f# 1.5       19      21        26       26        17
=============================================================  ======  ========  =======  ========  =======

The mask does what it is meant to do near the focus. With a 3 mm zone it
brings the spread in the zone from 24 to 11 samples at 60 MSPS and from 13
to 7 at 30 MSPS. It does not keep a pass within the 24-sample window at 60
MSPS. Every 60 MSPS geometry exceeds 24 samples outside the zone (worst 46),
and the receive distances of 8 lines spread over 2.1 mm already reach 25
to 41 samples at receive f-numbers of 2.0 to 1.0. Such a pass flags SPREAD
and loses the contributions beyond the window. At 30 MSPS the pass of 8
lines fits (20 samples with the recommended ``Z``, 24 with a 3 mm zone). The
rated points of retrospective transmit focusing must therefore limit the
width of a pass at 60 MSPS (fewer or closer lines per pass, or a larger
receive f-number).

The study also takes every rated RTB frame of the testbench
(``top_rate_rtb_*`` and ``top_rtb_rate_short_*``) at its own channel count,
beams per pass and events, and fails if a masked pass of any of them spreads
over more than 24 samples. The widest is ``top_rate_rtb_64x16_60`` at 23
samples, and every small-build frame stays at or below 10. The design
review's example at 64 channels (16 lines at 0.3 mm, focus 30 mm) is printed
beside them without failing the study, because with the recommended zone it
reaches 28 samples outside the zone.

``make run-rtb-study`` produces every figure of this section and of
"Transmit model 3" in the focusing chapter.
