Focusing coefficient generator
==============================

The focusing generator (``dwd_focus``) produces the delay of every (channel,
beam) pair at every output sample. Each cycle of a block it delivers ``L x U``
delays, one per pair of the block's channel group and beam pass. We evaluate
the exact geometry only at a few *anchors* per block in a pool of pipelined
square-root units, and addition-only steppers fill in the outputs between
anchors with a quintic Hermite polynomial in forward differences. A final
clamp keeps every delay non-decreasing with depth and advancing by at most one
sample per output.

This chapter defines every delay bit-exactly. All arithmetic is on integers.
``>>`` is an arithmetic shift (floor division by a power of two), ``//`` is
floor division of non-negative integers, and ``isqrt(x)`` is the largest
integer whose square does not exceed ``x``.

Geometry
--------

Lengths are measured in input sample lengths (a length in mm times ``S``, with
``S = fs/c`` in samples per mm). The output ``n`` of beam ``b`` lies at the
radial distance ``t = (n0 + n)/2`` from the beam origin ``O_b`` along the beam
direction ``d_b``.

.. code-block:: text

   P = S*O_b + t*d_b                   point of output n
   R = |P - S*E_e|                     receive distance from element e
   T = (P - S*A) . u                   plane and focused transmit
   T = |P - S*V| - |S*A - S*V|         diverging transmit
   delay = T + R + adjust/16 - offset  in input samples

``A`` is the transmit origin, ``u`` the transmit direction, ``V`` the virtual
source, ``adjust`` the delay adjust and ``offset`` the capture offset. The
focused transmit uses the projection on the transmit axis, like the plane
wave. The projection is continuous and its slope never exceeds one sample per
output, so the step clamp below never has to hold a focused delay back.
Directions are used as given (``|d_b|`` is not renormalized).

The exact reference is ``round(16*delay)`` computed in double precision on the
quantized inputs, with ties rounded up and the result clamped to
``0 .. 2^20-1``. It is what the study below compares against.

Inputs
~~~~~~

==================  ========================  ============================
quantity            source                    format
==================  ========================  ============================
``S``               header w4 ``[25:0]``      unsigned Q6.20, samples/mm
``u``               header w5                 sin ``[15:0]``, cos ``[31:16]``, Q1.15
``A``               header w6, w7 ``[19:0]``  mm, signed Q7.12
``V``               header w8, w9 ``[19:0]``  mm, signed Q7.12
``adjust``          header w10 ``[15:0]``     signed, 1/16 sample
``offset``          header w1 ``[15:0]``      unsigned, samples
``n0``, ``N``       header w2                 unsigned
hold                header w3 ``[31:16]``     unsigned, samples
``O_b``             beam w0, w1 ``[19:0]``    mm, signed Q7.12
``d_b``             beam w2                   sin ``[15:0]``, cos ``[31:16]``, Q1.15
``E_e``             element words 0, 1        mm, signed Q7.12
==================  ========================  ============================

Positions are sign-extended from bit 19. The element table holds its words
in two banks and the generator reads the bank named by the event.

Evaluation of one anchor
------------------------

An evaluation takes a position difference ``(Dx, Dz)`` in mm (Q7.12, the exact
difference of two positions, 21 bits), a depth index ``m = n0 + n``, the beam
direction ``(ds, dc)`` and a second direction ``(ks, kc)`` for the projection.
It produces the distance ``R``, the projection ``g`` and the first and second
derivatives of ``R`` with respect to ``t``.

.. code-block:: text

   sx = (Dx*S + 2^15) >> 16            16 fraction bits
   sz = (Dz*S + 2^15) >> 16
   vx = sx + m*ds                      16 fraction bits, exact
   vz = sz + m*dc
   q  = vx*vx + vz*vz                  32 fraction bits
   g  = vx*ks + vz*kc                  31 fraction bits
   R  = isqrt(q)                       16 fraction bits
   w  = ds*ds + dc*dc                  30 fraction bits
   R1 = sign(g) * min((|g| << 9) // R, 2^25 - 1)       24 fraction bits
   K  = max((w >> 6) - ((R1*R1) >> 24), 0)             24 fraction bits
   R2 = min((K << 16) // R, 2^27 - 1)                  24 fraction bits

When ``R`` is 0, ``R1`` and ``R2`` are 0. ``m*ds`` is ``t*d`` at 16 fraction
bits because ``t = m/2`` and ``ds`` has 15. ``R1`` is ``dR/dt`` truncated toward
zero and ``R2`` is ``d2R/dt2 = (|d|^2 - R1^2)/R``. The saturation of ``R2`` at
just below 8 only acts within a fraction of a sample from an element, where the
anchors are one output apart and the derivatives do not reach the delays.

For the study range, ``q`` stays below ``2^62``. In general ``|vx|, |vz| <
2^33`` and ``q`` needs 67 bits, so a C++ model should hold ``q`` in an unsigned
128-bit integer.

Transmit terms
~~~~~~~~~~~~~~

Every anchor of a beam has a beam term ``(VT, FT1, FT2)``, with ``VT`` at 27
fraction bits and the slopes at 24.

* Plane and focused: evaluate with ``(Dx, Dz) = O_b - A`` and ``(ks, kc) = u``.
  ``VT = g >> 4``, ``FT1 = (ds*us + dc*uc) >> 6``, ``FT2 = 0``.
* Diverging: evaluate with ``(Dx, Dz) = O_b - V`` and ``(ks, kc) = d_b``.
  ``VT = (R - Kdiv) << 11``, ``FT1 = R1``, ``FT2 = R2``. ``Kdiv`` is ``R`` of an
  evaluation with ``(Dx, Dz) = A - V`` and ``m = 0``, once per event.
* Focused with a virtual source (model 3): see "Transmit model 3" below.

Pair anchors
~~~~~~~~~~~~

The anchor data of pair (element ``e``, beam ``b``) at depth index ``m`` comes
from an evaluation with ``(Dx, Dz) = O_b - E_e`` and ``(ks, kc) = d_b``:

.. code-block:: text

   C  = (adjust << 23) - (offset << 27)      event constant, 27 fraction bits
   AV = (R << 11) + VT + C                   delay, 27 fraction bits
   A1 = R1 + FT1                             d(delay)/dt, 24 fraction bits
   A2 = R2 + FT2                             d2(delay)/dt2, 24 fraction bits

Anchor placement
----------------

Anchors sit at local output indices of a block (the output of the line is
``64*tile + index``, and an anchor at index 64 lies on the first output of the
next tile). A pair keeps the anchors ``0, 32, 64`` in every block where the
line stays 16 samples or more from its element. Where it comes closer, the
pair is *near* in that block and gets dense anchors around its closest
approach. The decision is made per pair and per tile, from the pair at the
first output of the block, ``ma = n0 + 64*tile``:

.. code-block:: text

   vx = sx + ma*ds                     as in the evaluation, 16 fraction bits
   vz = sz + ma*dc
   R  = isqrt(vx*vx + vz*vz)           distance, 16 fraction bits
   g  = vx*ds + vz*dc                  projection on the beam, 31 fraction bits
   X  = vx*dc - vz*ds                  cross term, 31 fraction bits
   a  = (-g) >> 30                     outputs ahead to the closest approach

``(Dx, Dz) = O_b - E_e`` and ``(ds, dc) = d_b``, so ``R`` and ``g`` are those of
the pair evaluation at ``m = ma``. The line comes closest to the element ``-g /
|d|^2`` outputs after ``ma``, and ``|X|`` is ``2^31`` times ``|d|`` times the
distance of the element from the line. With ``|d|^2`` taken as ``2^30``, ``a``
is that number of outputs rounded down. The pair's *centre* ``c`` in the block
and its nearness follow:

==============  ==========================================  ===============
case            near when                                   centre ``c``
==============  ==========================================  ===============
``g >= 0``      ``R < 2^20``                                0
``g < 0``       ``a < 96`` and ``|X| < 2^35``               ``min(a, 64)``
==============  ==========================================  ===============

In the first case the closest approach lies at or before the block's first
output, and the pair is near when it starts within 16 samples of its element.
In the second it lies ahead, and the pair is near when the line passes within
16 samples (``16/|d|``, to be exact) and the closest approach is no more than
32 outputs past the block's end. A near pair has the anchors

.. code-block:: text

   A(c) = { i in 0..64 : i mod s(|i - c|) = 0 }
   s(k) = 1 for k < 4, else 2^(floor(log2 k) - 1)

so the spacing is one output within three of the centre and at most half the
distance to the centre beyond. Every ``A(c)`` holds 0, 32 and 64, every span
between two of its anchors is a power of two long, and it has 13 anchors at
either end of the block and up to 21 in the middle:

=========  =====================================================================
``c``      ``A(c)``
=========  =====================================================================
0          0 1 2 3 4 6 8 12 16 24 32 48 64
5          0 2 3 4 5 6 7 8 10 12 16 20 24 32 48 64
37         0 8 16 24 28 30 32 34 35 36 37 38 39 40 42 44 48 52 56 64
64         0 16 32 40 48 52 56 58 60 61 62 63 64
=========  =====================================================================

The rule depends on the pair and the tile alone, not on the build or on the
other pairs of its block. Anchors are placed up to index 64 even when the
block has fewer outputs.

The dense anchors are needed because a point close to an element bends the
receive distance far more sharply than a quintic over 32 outputs can follow.
In the requirement's example (line from depth 0 at 10 MSPS, element 2 sample
lengths off the beam origin) anchors at 0 and 32 give ``R`` = 8.56 at output
16 where 8.25 is exact, about five steps off. The dense anchors give 8.250.
A line that passes an element closely in the middle of a block needs anchors
on both sides of the closest approach, which is why the centre moves with it.
This happens in ordinary scans: lines from a virtual apex behind a linear
array cross the elements after their first output, steered lines pass the
elements ahead of their origin, and an element table may lie in front of the
line origins. A pair that starts near its element, the common case of lines
from the skin, has ``c = 0`` on the first tile.

For example, in a linear array of 0.3 mm pitch at 60 MSPS and 1,540 m/s
(39 samples per mm), a line straight down from ``n0 = 0`` has near pairs only
for the elements within 0.41 mm of its origin, about three per beam, all on
the first tile with ``c = 0``. At 10 MSPS the distance is 2.5 mm, or about 17
elements per beam. With the array 31.5 samples in front of the origins
instead, the same line reaches the elements at output 63. Its near pairs get
``c = 63`` on the first tile and ``c = 0`` on the second.

Forward differences
-------------------

A span runs from anchor ``a`` to the next anchor ``b``, ``2^h`` outputs later.
With derivatives taken per output (``d/dn = (d/dt)/2``), the Taylor
coefficients of the quintic in ``s = (n - a)/2^h`` are, at 27 fraction bits:

.. code-block:: text

   a0 = AV(a)          a1 = A1(a) << (h+2)      a2 = A2(a) << 2h
                       b1 = A1(b) << (h+2)      b2 = A2(b) << 2h
   e0 = AV(b) - a0 - a1 - a2
   e1 = b1 - a1 - 2*a2
   e2 = b2 - a2
   a3 = 10*e0 - 4*e1 + e2
   a4 = -15*e0 + 7*e1 - 2*e2
   a5 = 6*e0 - 3*e1 + e2

The forward differences at unit output steps follow exactly at 52 fraction
bits, with ``c_k = a_k << (25 - k*h)``:

.. code-block:: text

   X1 = c1 + c2 + c3 + c4 + c5
   X2 = 2*c2 + 6*c3 + 14*c4 + 30*c5
   X3 = 6*c3 + 36*c4 + 150*c5
   X4 = 24*c4 + 240*c5
   X5 = 120*c5

The stepper registers hold 36 fraction bits:

==========  ======  =====================================================
register    width   load value at the first output of the span
==========  ======  =====================================================
``D0``      54      ``a0 << 9``
``D1..D5``  44      ``Xj >> 16``
==========  ======  =====================================================

Every register wraps modulo ``2^width`` as two's complement (load values
too). The bits that survive depend only on ``Xj`` modulo ``2^60``, so the
``Xj`` can be formed modulo ``2^64``. In valid geometries nothing wraps.

The value at the first output of a span is ``D0`` as loaded. Between outputs
every register steps at once from the old values:

.. code-block:: text

   D0 += D1    D1 += D2    D2 += D3    D3 += D4    D4 += D5

At the next anchor the registers are loaded from the next span, so errors do
not carry from one span to the next.

Rounding and the step clamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At each output the stepped value is rounded half up to 1/16 sample and
clamped to 20 bits:

.. code-block:: text

   r(n) = min(max((D0 + 2^31) >> 32, 0), 2^20 - 1)

The delay put out, ``y(n)``, never decreases and never advances by more than
16 sixteenths from one output to the next:

.. code-block:: text

   y(n) = y(n-1) + min(max(r(n) - y(n-1), 0), 16)

Every pair keeps its own sequence along the whole line. Because blocks are
walked tile, then pass, then group, ``y(n-1)`` of a block's first output comes
from a different block. A RAM with one row per (group, pass) holds the last
delay of every pair of the previous tile, and the first output of every block
except the first tile's is clamped against it. On the first tile of an event
the first output is ``y(0) = r(0)``.

Units of a pass that carry no beam (``beam_mask`` bit clear) put out delay 0,
and they are left out of the first-tile hold.

Example
~~~~~~~

Take 10 MSPS and 1540 m/s (``S = 6808935``), a plane wave straight down from
``A = 0`` (``u = (0, 32767)``), a beam straight down from ``O = (1.0, 0)`` mm
(``Dx = 4096``) and the element at the origin. With ``n0 = 0``, the anchor at
output 16 has ``m = 16``:

.. code-block:: text

   sx = (4096*6808935 + 2^15) >> 16 = 425558        6.4935 samples
   vx = 425558, vz = 16*32767 = 524272              7.9998 samples
   R  = isqrt(425558^2 + 524272^2) = 675248         10.3035 samples
   R1 = 13025667 (0.7764), R2 = 646694 (0.0385)
   VT = g >> 4 with g = 524272*32767, so VT = 7.9998 samples
   AV = 2456584193 (18.3030 samples)

The delay at output 16 is ``r = 293`` sixteenths, and the neighbouring outputs
14 to 17 are 265, 279, 293 and 307, equal to the reference.

Block walk and window-base support
----------------------------------

The planner walks an event's blocks in the engine's order (tile, then pass,
then group). For each block it sends a block header on ``fb_*`` and then
``count`` outputs on ``fc_*``.

==================  ======  =================================================
signal              width   meaning
==================  ======  =================================================
``fb_context``      34      block context, packed as in the microarchitecture
``fb_first_delay``  20 P    ``y`` of every pair at output 0 of the block
``fb_hold_sample``  16      first block of an event: the first-tile hold;
                            0 on other blocks
``fc_delay``        20 P    ``y`` of every pair, pair ``j*U + u`` lowest first
``fc_last``         1       last output of the block
``fc_tag``          2       event tag of the beat
==================  ======  =================================================

The steppers run ahead of the consumer into a delay buffer of two blocks, and
a block header is sent as soon as output 0 of its block has been stepped. In
steady state the header of a block is therefore out while the block two ahead
of it is still being consumed, which is what the window bank needs to
prefetch. Headers and outputs are in the same order, and ``fb_first_delay``
equals the first ``fc_delay`` of the block. The walk runs on across events.
The first block of the next event follows the last block of the previous one
in both streams, so a header of event N+1 can be out while outputs of event N
are still in the buffer.

First-tile hold
~~~~~~~~~~~~~~~

Before the first block of an event is released, the generator evaluates the pair
anchors of every pass and group at the first and the last output of tile 0
(``m = n0`` and ``m = n0 + min(N, 64) - 1``), for every lane of the event's
groups and every beam. The delay is convex in ``t`` (both the receive distance
and the transmit term are), so the largest delay of the first tile lies at one
of these ends. With ``Vmax`` the largest ``AV`` found:

.. code-block:: text

   need = max(Vmax >> 27, 0) + 6
   fb_hold_sample = min(max(need, hold), 65535)

The 6 covers the last tap (``floor(d) + 4``), the count versus index of one
sample, and one sample of rounding and interpolation margin.

The same evaluations at ``m = n0`` give the near pairs of the first tile and
their centres (see "Anchor placement"). A unit that carries no beam has no
near pairs.

Hardware organization
---------------------

========================  =====================================================
module                    job
========================  =====================================================
``dwd_focus``             element table, event intake, dropped tags, delay
                          buffer, headers
``dwd_block_planner``     block walk, beam and element loads, anchor rounds,
                          first-tile hold pass, store credits
``dwd_planner_issue``     transmit fields, beam and element terms, pool
                          issue, hold per tag
``dwd_planner_rows``      anchor rows and their row memory
``dwd_planner_virtual``   transmit model 3: scaled focus and zone, zone
                          tile search, branch of every unit
``dwd_sqrt_pool``         one evaluation pipeline per beam unit, beam terms,
                          hold maximum, anchor store, a converter per unit
``dwd_focus_eval``        one evaluation: scaling, squares, square root,
                          both divisions, side data in three RAM lines
``dwd_sqrt_unit``         restoring square root, one result bit per stage
``dwd_focus_divider``     SRT division for ``R1`` and ``R2``, normalized
                          divisor, carry-save remainder, two digits per cycle
``dwd_focus_mult``        signed multiplier, carry-save tree over the bit
                          products, 6 cycles (squares fold the array)
``dwd_focus_convert``     anchor pair to forward differences
``dwd_delay_stepper``     block control, last-delay RAM, ``P`` pair steppers
``dwd_delay_pair``        stepper of one pair: span queue, stepping, rounding,
                          step clamp
``dwd_span_scheduler``    window of two blocks, each pair's next span,
                          earliest-start pick per unit, round release
``dwd_span_queue``        span queue of one pair, four entries
``dwd_near_store``        extensions of the span queues of a unit's near
                          pairs
``dwd_tag_fifo``          header queue, whose entries a drop removes by tag
========================  =====================================================

The shared leaf ``dwd_sqrt_unit #(IN_W)`` has the ports ``clk``, ``radicand``
(``IN_W`` bits, even) and ``root`` (``IN_W/2`` bits, ``isqrt(radicand)``), with
a latency of ``IN_W/2 + 1`` cycles and one new radicand every cycle.

Pool unit ``u`` serves the pairs of beam unit ``u``. Every unit evaluates the
same lane in the same cycle, each at its own depth index. A beam term is the
unit's transmit term at the unit's current position, and the pool adds the
latest one to the lanes that follow. An evaluation takes 94 cycles. Its
anchor data go into a store of 32 rounds (two RAMs per unit, even and odd
rounds), which hides that latency, and the planner issues a round only while
the store has a free round. The store is sized for the lead the planner needs
at the end of an event, when it plans the next event's first tile while the
engine finishes the last blocks of the current one. With 16 rounds, rated
cases lost 29 to 255 cycles per event waiting for delays.

Every block starts with three rounds at 0, 32 and 64, one beam term and then
every lane. A block without near pairs ends there. After them come the
*dense rounds*, where round ``r`` evaluates each near pair at its anchor of
rank ``r - 2`` and takes only the lanes with a near pair of at least ``r - 1``
anchors. A near pair's anchor at 0 stays in round 0, and its later anchors
(32 and 64 among them) are evaluated again in the dense rounds, so that the
two rounds of every span lie in different RAMs. A block whose near pairs have
``n`` anchors at most has ``n + 2`` rounds, 15 when every near pair starts at
its closest approach. A unit whose pair in a lane takes no part keeps the
position of its beam term. When a unit's position moves from one lane to the
next, the planner issues a new beam term before that lane, which costs one
cycle. Near pairs of one beam with the same centre never need it.

The planner works out the positions of a lane one cycle before the lane
issues, so the issue register takes them, and the decision for a new beam
term, from registers. A lane is followed either by the next lane of its round
or by the first lane of the next round. The planner keeps the codes of both
lanes in registers, with the rank and lanes of the next round, and the pair
that issues picks one of the two lookups. A round lasts at least two cycles
(its beam term and a pair), so the round's registered terms are always up to
date when a pair issues. The exception is a block closed after a drop, whose
rounds take one cycle each, and the positions of those evaluations are never
used. The lookahead adds no cycle to the issue.

The anchor codes of a tile come from the pair evaluations at its first
output. The hold pass evaluates every pair at ``m = n0`` and so gives the
codes of tile 0, and the round at 64 of a block gives those of the same
(pass, group) on the next tile. From ``R``, ``g`` and a flag for ``|X| <
2^35``, which the evaluation works out beside the projection, each unit forms
the code of its pair (a centre, or *far*). The planner collects the codes of a
lane per cycle into a row of the (pass, group), with the number of rounds
per lane and for the whole block, and writes it to a ring
of 64 rows (32 small) when the last lane arrives. Every block waits for its
row and hands it to the steppers with the block. The row of the next tile is
written while the current tile is planned, so only an event with one block
per tile waits for it, about one evaluation latency per block.

Span conversion runs ahead of the steppers. The span scheduler holds a window
of two blocks, the one being stepped and the next, also across events. Every
pair walks its own spans through both blocks in order, with its rank and the
start of its next span, from store rounds that follow from the rank. A span
can be converted once its two rounds are in and the pair has room for it.
Each unit has a converter of its own, and in every cycle it takes the span
with the earliest start among its pairs, the older block first, and skips
pairs without room. The pick comes from keys registered a cycle before and is
checked again at the issue. It leaves out the pair being converted and the one
converted a cycle before, whose keys are out of date, so a converter turns to
another pair every cycle while one is eligible, and a single pair gets a
conversion every third cycle. A conversion carries the span's lane, tag and end through the
converter, and the result goes into the pair's span queue of four entries,
the oldest in a register of its own. A pair loads the head of its queue at
the output where its span starts, and the stepper waits only when a pair
whose span starts at the next output finds its queue empty. The rounds of
the oldest block are freed once every pair has converted its spans there,
and those of a block that leaves earlier when it leaves.

Near pairs need more. Around the closest approach their spans are one and
two outputs long, while a conversion takes about 14 cycles from the pop that
frees a queue entry to its result, so four entries would leave the stepper
waiting at every run of short spans. Each unit therefore has a near-span
store of four extensions of eight entries. A near pair whose own queue is
claimed in full borrows a free extension of its unit. Its spans then go to the
extension whenever the extension holds spans of the pair or the pair's queue
is full, and the extension refills the queue in order, one span per unit and
cycle. An extension goes back once it is empty and the pair's claims fit its
own queue with one entry to spare, so no span in flight can still need it. A
pair that finds every extension of its unit lent converts with its own four
entries and may wait.

The near-pair count of the focusing study sets the limit of this. Over all
geometries of ``focus_study.py`` a block has up to 16 near pairs in one beam
unit in the large build (every lane) and 8 in the small one, with up to 269
and 147 spans. One converter per unit cannot turn 269 spans in the 64 cycles
of a block, and the pool needs even longer for such a block's dense rounds,
so these blocks wait whatever the storage. Storage for every pair of such a
unit would be the 12-entry queue per pair that we ruled out for its area. The
extensions cover a unit with up to four near pairs in a block, which is 63 %
of the unit-blocks with near pairs in the study in either build. Most of them
have one to three.

A line's last tile can be short. Its block ends at its last output (at index
3 at the earliest), a pair converts no span that starts past the end, and a
block of 32 outputs or fewer without near pairs issues only its rounds at 0
and 32. None of this changes a delay, because the
outputs past the end are never put out and the tile has no successor that
would read its codes or last delays. A block still takes four cycles at
least, so that the last-delay write of a place lands before the next block of
that place reads it. A short block can leave while its unused rounds are
still in the pool, and the span scheduler then waits until the count of
finished rounds has caught up with the next block's first round.

Every evaluation carries its event tag through the pool, and the event
constant ``C`` and the diverging source term are kept per tag, so rounds of
two events can be in the pipelines together and can even alternate. The scale
``S`` is registered with each issue, because the evaluation takes it in the
cycle of its operands.

With ``k`` lanes holding near pairs that start at their closest approach
(centre 0), ``k_u`` of them in a given unit, the pool and that unit's
converter need these cycles:

=====================================  ===============  ===============
per block                              large            small
=====================================  ===============  ===============
pairs ``L x U``                        128              64
pool capacity, 64 cycles x units       512              256
normal block, 3 rounds x (L+1)         51               27
near-skin block, 3 x (L+1) +           63 + 12k         39 + 12k
12 x (k+1)
near-skin block in one unit's          32 + 10 k_u      16 + 10 k_u
converter, 2 (L - k_u) + 12 k_u
first-tile hold pass, per (pass,       34               18
group)
=====================================  ===============  ===============

In the large build a near-skin block takes longer than the engine's 64 cycles
from one near lane on, and stays within twice that up to ``k = 5``. In the
small build it fits in 64 cycles up to ``k = 2``. In the linear array example
of the previous section a beam has about three near elements, so a group that
holds the origins of a pass's beams gets a few near lanes, and a group away
from every origin has none and costs as much as a normal block. A block whose
near pairs have centres inside it has up to 23 rounds, and a new beam term
wherever a unit's position moves between its near lanes, so it costs more
still.
A converter with three near pairs in a block is busy for about 62 cycles of
it, which it can spread over the block before, because conversion runs a block
ahead. The generator works ahead
of the engine by the delay buffer and the anchor store, and what that does
not cover shows up as engine cycles waiting for delays (see
``known_issues.rst``).

Events
~~~~~~

The planner has two event contexts. The next event's context takes an event
as soon as the one before it has become current, loads its beams and elements
into registers of its own and runs the event's hold pass. The current event's
context plans blocks. It reads a block's elements while it reads the block's
row, so the elements are in place for the first pair of the first round and
a block costs its rounds, its beam loads when the pass changes, and about
three cycles for the row and the hand-off. The pool and the beam and element
ports go to the current event whenever it wants them, and the hold pass gets
the cycles it leaves free: its waits for the block queue and the anchor
store, its element reads, and the time after its last round. A hold round that the current
event cuts into issues its beam term again and goes on with the next lane,
because each pool unit holds one beam term. When the current event has issued
its last round and the hold pass is out, the next event becomes current and
starts on its first block, which waits only for the row of pass 0 and group 0.

The rows of the next event's tile 0 go into their own half of the row memory,
and each context assembles its rows in its own row registers, because a round
at 64 of the current event can arrive between two lanes of a hold round. The
halves swap when the next event becomes current, so rows of the hold pass
that are still in the pool at that moment land where the new current event
reads them.

The pool keeps the largest pair value of the hold pass per unit. The first
evaluation of the hold pass (its first beam or source term) restarts that
maximum, and its last evaluation carries a mark. When the marked result
leaves the pool, the pool reduces the units to one maximum and the planner
stores the hold of that tag. The next event can be taken before that, and
loads its beams and elements, but its own hold pass issues nothing until the
hold is stored, so one hold pass at most is in the pool. The hold is known
long before the first block's first output can be stepped and its header
sent.

For example, with 64 channels and 4 beams in the small build (8 groups, one
pass), the hold pass issues 8 x 18 = 144 evaluations. An event that finds the
planner idle has its hold pass out after 184 cycles (316 large), and a first block
near the skin then issues its 15 rounds, whose first output waits for the
first dense round, one evaluation latency after its issue. An event taken
behind a running one gets its hold pass through in that event's idle pool
cycles. In ``top_rate_back_to_back_large`` the hold pass of an event of 128
outputs behind one of 256 took 1,675 cycles from the take, 294 of them
issuing, and was out about 4,000 cycles before the event ahead issued its last
round.

A tag is taken again only when none of its earlier work is left in the unit.
``evt_ready`` stays low while the offered tag is held by either planner
context, has an evaluation in the pool, a block in the block queue or the
steppers, a header in the header queue or outputs in the delay buffer. The
pool counts its evaluations in flight per tag, from the issue register to the
result registers and the hold reduction. There is no generation bit beside
the tag. Old work of a tag has either left the unit or been discarded before
the tag comes back, so a new event can never pick it up, however many drops
come in a row.

Drops
~~~~~

``drop_valid`` marks its tag as dropped until the tag is taken again as a new
event. From the drop cycle on, every queue of the unit gives up the tag's
entries without waiting for the engine, and the pipelines discard the tag's
results as they come out, so the events before and after it go on untouched:

* The next-event context leaves its hold pass in the cycle after the drop.
  The current-event context hands out no further block. The block it is
  planning still gets its remaining rounds, because the span scheduler counts
  rounds, but each of them is closed by a single pair evaluation, one per
  cycle. Rows that a dropped event left in the row memory are never read,
  and its half is cleared when the next event is taken or becomes current.
  Blocks of the tag still in the block queue go to the span controller at
  one per cycle, which drops them at intake.
* The pool writes no anchor of the tag into the store, sends no code of it to
  the row memory and leaves the hold maximum alone. The rounds still count at
  the steppers, and a hold pass that had issued its last evaluation still
  reports its end, so the planner's wait for it ends.
* The steppers purge the tag's work a cycle after the drop. A block of that
  tag leaves the span scheduler's window at once, or is taken off the block
  queue unused, and hands back all its rounds. Pairs still converting it
  start over on the next block. Its spans in the span queues and the near-span
  store are marked dead and thrown away when they reach a head, and a running
  block of that tag stops. A conversion in flight comes back dead, because the
  tag counts as busy until it is back. The dead marks are kept, so a tag that
  is taken again cannot pick up old spans. The steppers report per tag
  whether they still hold work of it (``tag_busy``), and that falls within
  ``L + 16`` cycles of the drop.
* The header queue kills every header of the tag in the drop cycle and moves
  past them in the next one. The delay buffer does not write outputs of the
  tag that are still in the stepper pipeline, and its read pointer jumps over
  the tag's run of outputs as soon as it reaches it. The outputs of a tag
  always form one run in the buffer, because blocks leave the steppers in
  order and a tag comes back only after its run is gone.

A header or beat of the tag can therefore fall from the cycle after the drop.
A tag dropped in its hold pass is free again one pool latency later, a few
cycles under 100. A drop in the rounds of a block adds the closing rounds.
With the next event on the tag already offered, it was taken 97 to 117
cycles after such a drop in both builds. An event that the second context
holds still has to become current first, and the offered event waits for
that as it would without the drop (159 cycles after the drop in one large
case).

A drop of a tag that has no work in the unit changes nothing. After reset the
unit waits 160 cycles before it takes an event, which clears the pool
pipelines that have no reset.

Ports
~~~~~

Besides the block streams above, the unit has these ports.

====================  ===========  ====  =====================================
signal                width        dir   meaning
====================  ===========  ====  =====================================
``evt_valid``         1            in    event offered by the sequencer
``evt_ready``         1            out   taken (``evt_ready_focus``)
``evt_tag``           2            in    tag of the offered event
``hdr_tag``           2            out   tag whose header words are read
``hdr_words``         768          in    header words 0 to 23, word 0 lowest
``beam_req``          1            out   beam entry request
``beam_tag``          2            out   tag of the request
``beam_index``        B            out   beam of the request
``beam_words``        160          in    beam words 0 to 4, one cycle after
                                         the request
``tbl_ready``         1            out   ``tbl_ready_focus``
``tbl_rdata``         32           out   ``tbl_rdata_focus``
``drop_valid``        1            in    discard the work of ``drop_tag``
``drop_tag``          2            in    tag to discard
====================  ===========  ====  =====================================

Element table
~~~~~~~~~~~~~

The generator owns words 0 and 1 (x and z) of every element in both banks of
table code 0. Writes store bits ``[19:0]``. Reads return bits ``[19:0]`` with
bits ``[31:20]`` zero. An access is answered one cycle after it is taken.

Testbench
~~~~~~~~~

``make focus`` runs the study and the unit testbench on both builds, and
fails on any mismatch. The testbench (``dv/tb/focus``) runs the events of
``dv/tests/cases/focus_cases.json`` (linear plane wave, focused with lines off
the transmit axis, diverging, convex and phased geometries, lines from
``n0 = 0``, multi-tile lines with a short last tile, one group and one pass,
an element table in front of the origins, a virtual apex and lines steered to
45 degrees)
with random backpressure on both block streams, from a random start state.
Each event is offered as soon as the unit can take it, so consecutive events
overlap in the unit. The testbench holds an event back only while an earlier
event that is still streaming uses the same element table bank or tag. It
compares every header, delay and beat tag with the stream that
``gen_focus.py`` derives from the NumPy model, and
``dv/checkers/dwd_focus_checker.sv`` asserts the handshakes, the tags, the
step invariant within blocks and across tiles, and ``fb_first_delay``. It
also asserts that a block has dense rounds only with a near pair and that its
anchor positions include 0, 32 and 64. A second checker in the same file,
bound into the planner, asserts that the two event contexts never issue in
the same cycle, that no hold evaluation is issued while another hold pass is
still in the pool, that a hold pass takes every pool cycle the current event
leaves, and that neither half of the row memory holds more rows than it has.
A third checker counts the pool's evaluations per tag from its issue register
to the end of its pipelines and asserts that none of a tag is in flight when
an event of that tag is taken, and that no header or beat of a dropped tag
leaves the unit before the tag is taken again. It also checks that the header
queue and the delay buffer always have the room that was reserved.

The events cover blocks in which every lane, some lanes (down to two) or no
lane has a near pair, lanes that hold near and far pairs side by side, one
centre per block and up to 24 different centres, centres at 0, inside the
block, at 63 and at 64, near pairs on the second tile, and an event of one
block per tile, whose blocks wait for the row that the block before them
writes. A line from ``n0 = 40`` starts near the skin but has no near pair, so
its blocks are planned as normal blocks. Short last tiles of 2, 3, 8, 20, 32,
33 and 36 outputs cover the early block end, with and without near pairs,
and either side of the 32 outputs below which the round at 64 is skipped.

Two special cases are covered as well. One event has two lines whose direction
words are longer than 1 (gains 1.3 and 1.08 on the Q1.15 values), so their
delays would advance by more than 16 sixteenths per output and the upper clamp
engages. Other events are dropped, once after 570 outputs and once in the
first-tile hold pass. The second drop comes while the event before it still
streams, which must come out whole, and the event after each drop must come
out exact. A drop of a tag that no event in the unit holds is sent in the
middle of two events and must change nothing. The points are given per event
in the case file (``drop_after_outputs``, ``drop_after_cycles``,
``stray_drop_after_cycles``).

A second set of events, ``dv/tests/cases/focus_behind.json`` (``make
run-focus-behind-small run-focus-behind-large``), puts a short event from the
skin right behind a long one, with the consumer always ready for both. The
short event's first header must come no later than the last output of the
long one (``first_header_after``), and its 512 outputs may idle for 10 cycles
(``idle_cycles``, 2 %). An event can also set its own ``backpressure``. The
header bound holds on both builds. The idle bound does not: the short event
idles for 36 cycles in either build with span conversion ahead (136 and 120
with the span controller before it), and
``known_issues.rst`` lists the case. Its two near-skin blocks wait 16 to 18
cycles each for conversions, and the second one 2 cycles for rounds in the
large build. The first one's last round comes in 62 cycles before it starts
in the small build and 49 in the large one, and a unit with five near pairs
in it (small) has about 66 spans to convert, one per cycle, with four
extensions for five pairs.

A third set, ``dv/tests/cases/focus_purge.json`` (``make run-focus-purge-small
run-focus-purge-large``), drops an event while the consumer takes nothing, so
that the span queues, the delay buffer and the header queue hold its work,
then drops the event queued behind it in its first tile. The next events
take the two dropped tags again and must come out exact, and the stepper
checker asserts that a dropped tag's work leaves the steppers within
``L + 16`` cycles.

A fourth set, ``dv/tests/cases/focus_rtb.json`` (``make
run-focus-rtb-small run-focus-rtb-large``), runs transmit model 3 events
between a diverging event and model 1 events. The expected stream comes
from ``rtb_study.py``, which implements model 3 bit-exactly on top of the
focusing model. The events cover lines with near, zone and far tiles whose
zone edges fall inside a tile, a transmit steered 6 degrees with twelve
lines from ``n0 = 100``, a zone over the whole line (``Kin = 0``, ``Kfar``
held to the tile count), a line that ends before its zone (``Kin`` held to
the tile count), a line that starts beyond its zone (``Kin = Kfar = 0``),
one line inside its zone beside lines that cross into the far branch or
start near, a drop in the hold pass followed by a model 3 event, four
passes of model 3 and of model 1 into an idle unit, a four-pass model 3
event dropped in its hold pass 140 cycles after its take, a model 3 event
dropped after 300 outputs, each followed by another model 3 event, a phased sector around
a transmit steered 6 degrees, convex lines along the normals, a transmit
steered -7 degrees from an offset origin with lines at -3 degrees from
``n0 = 500``, and a focus of 100 mm at 60 MSPS with a line from
``n0 = 7600`` that starts inside its zone. Every header and delay
must equal the model's, and the checker asserts that each pass's offsets
are issued before its hold rounds, every pass's before the first block, that
``Kin <= Kfar <=`` tiles, and that a unit's branch holds while its tile and
pass do.

``dv/tb/focus_virtual`` (``make run-focus_virtual-small
run-focus_virtual-large``) drives ``dwd_planner_virtual`` alone with 400
random events, from field values at the ends of their ranges to scan
geometries, and four passes of probes each. The probes sit on either side of
a tile edge of the search, on it, past 511 tiles and past the tile count,
and ``du`` is also drawn outside the rated range. ``gen_vectors.py`` works
out ``zf``, the start offsets, ``Kin`` and ``Kfar`` as written above, and the
testbench checks them, the branch at tile 0 and, after the hand-off, the
branch of every unit at every tile and pass.

A further set of case files drives the hand-off and the drops the way the
sequencer does, one make target per file and build (``make
run-focus-drop-hold-large`` for ``focus_drop_hold.json``, and so on). An
event can name its tag, keep the element table that its bank already holds,
and wait until a given number of cycles after the drop of the event before
it. The next event on a dropped tag is then offered 1, 10, 40 or 93 cycles
after the drop, either side of the pool latency of 94 cycles, and is taken
whenever ``evt_ready`` allows. The consumer can also stop taking headers and
delays for a set time, from a number of cycles after an event is taken or
after a number of its outputs.

========================  ===================================================
case file                 stimulus
========================  ===================================================
``focus_drop_hold``       drop in the hold pass of an event that found the
                          unit idle, 70 to 180 cycles after its take (the
                          testbench fails the run if the drop comes after
                          the event's first header)
``focus_drop_rounds``     drop 3 to 40 cycles after the first header, while
                          the rounds of the first tile still run
``focus_drop_behind``     drop in the hold pass of the second event context,
                          behind a long event that must come out whole, and
                          a drop of the running event in its first tile's
                          rounds with an event in the second context
``focus_drop_stalled``    consumer stopped for 2,500 to 3,000 cycles in the
                          first tile, and the drop 600 to 2,000 cycles into
                          that stall (the next event must be taken before
                          the consumer takes again)
``focus_drop_twice``      two drops in a row on one tag, the second in the
                          hold pass of the event that took the tag again,
                          then a third event on it
``focus_hold_stalled``    consumer stopped for 4,000 cycles right after an
                          event of every group is taken behind a running one
``focus_near_most``       the study's densest near block behind a long event,
                          consumer always ready
========================  ===================================================

Every header and delay of an event that is not dropped must equal the
model's. Like the window bank, the testbench takes and discards a header or
beat of a dropped tag until the tag is taken again, and from then on every
header and beat of that tag must be the new event's. A run in which no header, delay, event or table access moves for
20,000 cycles, longer than any stall of the files, fails as a hang. In
``focus_hold_stalled`` the held-back event's first header must come no later
than the last output of the event ahead, as in ``focus_behind.json``. Its hold
pass has the whole stall to complete, so the bound holds once the consumer
takes again. ``focus_near_most`` runs the phased diverging geometry of the
study below (64 elements, lines from -45 to 45 degrees, 10 MSPS), whose first
tile has a block in which every lane of a beam unit is near, 16 pairs in the
large build and 8 in the small one. ``dv/scripts/focus_near_pairs.py``
counts the near pairs of every block and unit over the study's geometries,
and no geometry has more. ``gen_focus.py`` checks that the case reaches that
count, and the event may idle for 2 % of its outputs (20 of 1,024 large, 81
of 4,096 small).

Without the drop purge and the tag guard, ``focus_drop_hold`` and
``focus_drop_twice`` fail on both builds. An event offered 1, 10 or 40 cycles
after a drop in the hold pass of an event on the same tag is then taken at
once, and some of its delays differ from the model's, because work of the
dropped event still in the pool is counted as its own. With the purge, the
guard and span conversion ahead of the steppers, every file passes on both
builds except ``focus_near_most``. It idles for 1,028 cycles in the large
build and 1,111 in the small one (1,347 and 1,699 without conversion ahead),
almost all of them in the first-tile blocks whose beam units hold many near
pairs. In the large build the two blocks with 16 near pairs in a unit take
383 and 490 cycles more than their 64 outputs.

Accuracy study
--------------

``dv/scripts/focus_study.py`` implements this chapter in NumPy integer
arithmetic next to the exact reference of ``dv/scripts/dwd_geometry.py``, and
runs in about 25 seconds:

.. code-block:: text

   python3 dv/scripts/focus_study.py

It exits with 1 unless every geometry has at least 99.9 % of its counted
delays equal to the reference and none off by more than one step, and the
near-skin example lands within one step. We count the pairs with a non-zero
weight, that is inside the aperture and the acceptance angle (the study
follows the aperture rule of the apodization chapter in double precision).
These are the delays that reach the beam sum. A pair outside the acceptance
angle can see its exact delay fall with depth (a steered line passing an
element ahead of it, or a point behind an element), and there the clamp must
hold the delay above the reference by design. The all-pairs figure is
reported as well.

Each line has 8 beams and every element of its array. Lines are 4,096 or
16,384 outputs long, except the two short near-skin cases (256). The last
column counts the (pair, tile) blocks with dense anchors over the 8 beams.

==================================================  =========  =======  ======  ==========  =======  ======  =====
geometry                                            counted    equal    > 1     all pairs   equal    > 1     near
                                                               %        step                %        step    blocks
==================================================  =========  =======  ======  ==========  =======  ======  =====
linear plane 0, 10 MSPS, c 1540                     3896077    99.987   0       4194304     99.987   0       130
linear plane 20, beams 20, 60 MSPS, c 1350          4305906    99.987   0       16777216    99.914   0       21
linear plane -45, beams 0, 40 MSPS, c 1700          2629192    99.989   0       4194304     99.988   0       37
linear focused 30 mm, 8 lines off axis, 20 MSPS     3677042    99.989   0       4194304     99.988   0       64
phased focused 40, lines 36..44, 60 MSPS, c 1480    8080528    99.987   0       8388608     99.986   0       38
phased focused -45, lines -45..-39, 50 MSPS         1240558    99.985   0       2097152     99.985   0       40
phased diverging, source 8 mm, 10 MSPS, c 1700      2060560    99.972   0       2097152     99.969   0       238
linear diverging, source 20 mm, 30 MSPS             2806870    99.982   0       4194304     99.980   0       46
convex focused along normals, 60 MSPS, f# 4         6592086    99.989   0       16777216    99.988   0       14
convex diverging from centre, 10 MSPS               2523992    99.958   0       4194304     99.959   0       72
skin, origins 2 samples off elements, 10 MSPS       127464     99.991   0       262144      99.988   0       136
short lines n0 = 0, random origins, 60 MSPS         34992      99.969   0       131072      99.975   0       34
linear plane 45, beams 45 from the skin, 10 MSPS    328973     99.979   0       4194304     99.984   0       159
linear plane -45, beams -45 from the skin, 60 MSPS  1236015    99.986   0       4194304     99.986   0       26
virtual apex 10 mm behind, lines -30..30, 40 MSPS   2896804    99.973   0       4194304     99.972   0       50
array 31.5 samples in front of origins, 60 MSPS     2620995    99.992   0       4194304     99.991   0       42
array 1.5 mm in front, lines -20..20, 20 MSPS       3544000    99.994   0       4194304     99.987   165     108
all geometries (counted pairs)                      48602054   99.985   0
==================================================  =========  =======  ======  ==========  =======  ======  =====

The last five geometries are those where the line comes closest to some
elements after its first output. With near pairs decided at the first output
only, and on the first tile only, three of them fail: the virtual apex reaches
99.684 % with 8,284 delays off by more than one step (up to 77), the array
31.5 samples in front 72 delays off by up to 8 steps, and the array 1.5 mm in
front 1,089 off by up to 23. In the last geometry the 165 delays off by more
than one step among all pairs lie before the line crosses the array, outside
every element's acceptance angle.

The near-skin geometries (the skin and short-line cases, the two phased cases
at -45 degrees and with a diverging wave, the lines steered to 45 degrees and
the array in front of the origins) were also run with lines starting at
``n0`` from 1 to 130, 512 outputs long. The worst of them has 99.958 % of its
delays exact, and none is off by more than one step:

.. code-block:: text

   python3 dv/scripts/focus_study.py --sweep

With anchors 32 apart for every pair of the first tile, the near-skin cases
fall to 90.8 % to 98.6 % and are off by up to 107 steps. The near limit of 16
samples keeps a margin. With the shorter lines of ``--quick``, a limit of 12
samples still keeps every delay within one step, but 8 samples leave 27
delays two steps off (phased focused at 40 degrees, phased diverging, the
short lines and the lines steered to 45 degrees).

Transmit model 3
----------------

Transmit model 3 belongs to retrospective transmit focusing. Models 0 to 2
stay exactly as defined above, and the fields that model 3 adds to the
header are ignored by them. Model 3 treats a focused
transmit as a wave that converges on the focal point and diverges from it
again, as if from a virtual source there, so that the lines that several
events form at one image position add up coherently.

The focal point is ``F = A + z_f*u``. For an output point ``P`` we take its
axial offset from the focal plane, ``w = (P - F) . u``. An ideal virtual
source gives ``T = z_f + sign(w)*|P - F|``, which jumps by twice the line's
lateral offset where the line crosses the focal plane. The steppers cannot
follow a jump, and the step clamp would hold the delays of every off-axis
line back long after the focus. Model 3 therefore joins the two branches
through a focal zone around the focal plane:

.. code-block:: text

   T = z_f - |P - F| + e-     near branch, before the zone
   T = z_f + w                inside the zone
   T = z_f + |P - F| - e+     far branch, beyond the zone

Inside the zone ``T`` is the projection on the transmit axis, the same as
model 1. Each outer branch is moved toward the focal plane by its offset
``e``, one value per beam and side, so that it meets the zone value where the
beam leaves the zone. ``T`` is continuous, and its slope along a beam is
``d . u`` inside the zone and the slope of ``|P - F|`` outside it. Neither
exceeds one, so the step clamp never acts on a model 3 delay of a counted
pair (see the study below).

Zone edges
~~~~~~~~~~

The header gives the half-length ``Z`` of the zone. The beam does not change
branch exactly at ``w = -Z`` and ``w = +Z``, because ``T`` has a corner there
and a quintic span across a corner misses by up to three steps. Instead each
beam changes branch at the first output of a tile, with the zone widened to
the nearest tile edge on either side. A tile is on the near branch when the
next tile starts at ``w <= -Z``, on the far branch when it starts at
``w >= Z`` itself, and inside the zone otherwise. Every anchor of a block,
the one at index 64 included, is evaluated on its block's branch. Where the
next block is on another branch, its anchor at index 0 lies on the same
output with the same value but other derivatives, and every span follows one
smooth branch.

We also tried keeping the exact edges and giving every pair of the beam
extra anchors in the block that holds an edge, which puts a span of one
output across the corner (as the dense anchors of a near pair do). That meets
the target as well, but it needs 5 more anchors per pair (10 when both edges
fall in one block). A pool unit would evaluate 85 to 170 more in that block,
against about 7 spare per block, and in every group and pass of that tile.
Edges on tile edges cost no evaluation at all.

The offsets are taken from ``|P - F|`` at the first output of the first zone
tile and of the first far tile, ``e- = |P - F| + w`` and ``e+ = |P - F| - w``
there. This is ``sqrt(Z'^2 + h^2) - Z'`` for the widened zone edge ``Z'`` and
the lateral offset ``h`` when ``|u| = 1``. We avoid the square-root form
because ``u`` is used as given and is slightly short (``32767/32768`` on the
axis). With it ``T`` steps by about ``Z*(1/|u| - 1)`` at each edge, 0.013
samples for a zone of 427 samples, and some exact delays then advance by 17
sixteenths in one output.

Inputs
~~~~~~

=============  =====================  ======================================
quantity       source                 format
=============  =====================  ======================================
model          CONTROL ``[12:11]``    transmit model, value 3
``z_f``        header w15 ``[19:0]``  focal distance, mm, unsigned Q7.12
``Z``          header w16 ``[19:0]``  zone half-length, mm, unsigned Q7.12
=============  =====================  ======================================

``A``, ``u``, ``S`` and the beam words are used as for the other models.
The source position (w8, w9) is not used.

The sequencer marks a model 3 event INVALID unless all of these hold: ``M`` (w17 ``[21:16]``) is 1 to 32, ``z_f`` and
``Z`` are not zero, the transmit direction and every beam direction have
``sin^2 + cos^2 <= 2^30``, and every beam lies within 8 degrees of the
transmit axis, that is ``du >= 1063283884`` (``cos 8`` in Q30). The
generator relies on ``du > 0`` and on ``|u| <= 1``, which makes both offsets
lie between 0 and ``R``.

Arithmetic
~~~~~~~~~~

Once per event, with ``(us, uc) = u``:

.. code-block:: text

   zf   = (z_f*S + 2^15) >> 16              focal distance, 16 fraction bits
   Zs   = (Z*S + 2^15) >> 16                zone half-length
   fx   = (zf*us + 2^14) >> 15              F - A in samples
   fz   = (zf*uc + 2^14) >> 15

Once per beam and event, with ``(ds, dc) = d_b``:

.. code-block:: text

   sx   = (((Ox - Ax)*S + 2^15) >> 16) - fx     P - F at m = 0, 16 fraction bits
   sz   = (((Oz - Az)*S + 2^15) >> 16) - fz
   w0   = sx*us + sz*uc                         31 fraction bits
   du   = ds*us + dc*uc                         30 fraction bits, must be above 0
   w(m) = w0 + m*du                             w at depth index m, 31 fraction bits
   base = w(n0)
   tiles = ceil(N / 64)                         tiles of the line
   Kin  = min(max(0, floor((-(Zs << 15) - base) / (64*du))), tiles)
   Kfar = min(max(0, ceil(((Zs << 15) - base) / (64*du))), tiles)

``w(m)`` is exact, because ``vx*us + vz*uc`` of an evaluation expands to it.
Tile ``k`` of the line is on the near branch when ``k < Kin``, on the far
branch when ``k >= Kfar``, and inside the zone otherwise. ``Kin`` never
exceeds ``Kfar``. Only the comparisons of ``w`` at tile starts with
``-Z`` and ``Z`` define the edges, so any way of finding the two tiles gives
the same result, but both are needed before the event's first block.

Both tiles are held to the line's tile count, which keeps them in 9 bits and
the depth index of the offsets below ``2^17`` for any header. The hold changes
nothing on a line that reaches its zone and its far branch. A line that ends
before its zone (``Kin = tiles``) is on the near branch throughout and takes
``e-`` from the first output after its last tile, not from the zone edge, and
likewise a line that ends inside its zone takes ``e+`` there, where it is never
used. For example, a line of 250 outputs at 10 MSPS that ends at 19 mm in front
of a zone that begins at 35 mm has ``tiles = 4`` and ``Kin = Kfar = 4`` (7 and
10 without the hold).

Model 3 evaluates ``|P - F|`` as the diverging model evaluates ``|P - V|``,
with the evaluation of "Evaluation of one anchor" started from ``(sx, sz)``
instead of the two scaled differences (``vx = sx + m*ds``, ``vz = sz +
m*dc``) and with ``(ks, kc) = d_b``. Two such evaluations per beam, once per
event and before its first block, give the offsets (``R`` does not depend on
``k``, and with ``(ks, kc) = u`` the same evaluation gives ``g = w(me)``):

.. code-block:: text

   me   = n0 + 64*Kin   for e-,   n0 + 64*Kfar   for e+
   e    = R(me) - (|w(me)| >> 15)               16 fraction bits, kept in 36 bits

The beam term of an anchor at depth index ``m`` of a block comes from the
evaluation at ``m`` and the block's branch:

.. code-block:: text

   near:   VT = (zf - R + e-) << 11              FT1 = -R1           FT2 = -R2
   zone:   VT = ((zf << 15) + w(m)) >> 4         FT1 = du >> 6       FT2 = 0
   far:    VT = (zf + R - e+) << 11              FT1 = R1            FT2 = R2

Pair anchors, anchor placement, forward differences, rounding and the step
clamp are unchanged. The first-tile hold evaluates both ends of tile 0 on
tile 0's branch. The exact reference takes each output's branch from its
tile, with ``Kin``, ``Kfar`` and the offsets computed in double precision
from ``w`` and ``|P - F|`` at the tile edges, on the quantized inputs and
with ``Kin`` and ``Kfar`` held to the tile count as above.

For example, take 60 MSPS and 1,350 m/s (``S = 46603378``), ``z_f = 30`` mm,
``Z = 7.2`` mm, ``A = (1.35, 0)`` mm with ``u = (0, 32767)``, and a beam
straight down from ``(-0.9, 0)`` mm, 2.25 mm off the transmit axis. Then
``zf`` is 1,333.33 samples, ``Zs`` 320.00 samples, ``sx`` -100.00 samples and
``du = 1073676289``. The zone covers tiles 31 to 51 (``Kin = 31``,
``Kfar = 52``), and the offsets are ``e- = 14.358`` and ``e+ = 14.801``
samples. At output 1,984, the first of tile 31, the near-branch anchor at
index 64 of tile 30 has ``VT = 133146783744`` (992.021 samples) with slope
``FT1`` 0.960, and the zone anchor at index 0 of tile 31 has
``VT = 133146783018`` (the same to 6e-6 samples) with slope 1.000.

Generator
~~~~~~~~~

``dwd_planner_virtual`` takes the model 3 fields at intake. Two multipliers
of the pool's kind scale ``z_f`` and ``Z``, and two more form ``fx`` and
``fz`` from ``zf``. Their operands are the intake registers, so the fields
are ready 20 cycles after intake, and the first probes wait for them.
``zf << 11`` is then added to the event constant ``C`` of the tag, so that
the pool's beam terms carry ``VT - (zf << 11)``. The evaluation takes a
start offset in samples beside ``(Dx, Dz)``, ``vx = sx + start + m*ds``, and
model 3 passes ``-fx`` and ``-fz`` there with ``(Dx, Dz) = O_b - A``. Every
other evaluation passes 0, so models 0 to 2 evaluate exactly as before.

The zone tiles and the offsets come from the hold pass, which issues four
evaluations per pass on every unit, all with ``(ks, kc) = u``. It first
loads the beams of each pass in turn and issues the two probes. It then
goes back to pass 0, and every pass issues its two offset evaluations once
its search is done, followed by the hold rounds of its groups:

==========  ====================  ========================  ===================
step        start, ``(Dx, Dz)``   ``m``                     result used
==========  ====================  ========================  ===================
probe       ``-f``, ``O_b - A``   ``n0``                    ``g = w(n0)``
slope       0, 0                  1                         ``g = du``
``e-``      ``-f``, ``O_b - A``   ``n0 + 64*Kin``           ``R - (|g| >> 15)``
``e+``      ``-f``, ``O_b - A``   ``n0 + 64*Kfar``          ``R - (|g| >> 15)``
==========  ====================  ========================  ===================

The two probes go back to the planner with their pass, and the planner finds
``Kin`` and ``Kfar`` of every unit in 9 cycles without a divider. With ``D =
64*du`` it builds each quotient from bit 8 down as a restoring division. The
rest starts at ``-(Zs << 15) - base`` for ``Kin`` and at ``(Zs << 15) - base -
1`` for ``Kfar - 1``, and bit ``b`` is set, and ``D << b`` taken off the rest,
wherever the rest stays non-negative. A negative start takes no bit, which
gives 0 for ``Kin`` and for ``Kfar``. Both quotients saturate at 511 and are
then held to the tile count. The probes of consecutive passes issue at least
11 cycles apart, so that one search per unit and edge ends before the next
pass's results come back. The offset evaluations' results stay in the pool
unit, one pair of 36-bit registers per tag and pass. They issue before the
pass's hold rounds, and every pipeline has the same latency, so the offsets of
a pass are in place before the first of its beam terms leaves the pool, in the
hold pass and in every block. None of the four evaluations takes a store round
or counts as a round.

Each unit of a beam term carries a branch code beside the kind. The planner
takes it from the block's tile and the unit's ``Kin`` and ``Kfar``, or from
tile 0 in the hold pass, so it changes only where a unit's block moves to
another tile or pass. A zone term is the plane term with ``(ks, kc) = u``,
and a near or far term evaluates with ``(ks, kc) = d_b`` and takes the
unit's offset of that side. A model 3 block therefore issues as many
evaluations as a model 1 block.

What the offsets cost is mostly one wait of the hold pass for the probes of
pass 0, one pool latency and the search, and a second load of the beams of
pass 0 when the event has more than one pass. In ``focus_rtb.json`` a
320-output event of four passes taken into an idle unit has its first header
505 cycles after its take in the small build and 679 in the large one, against
376 and 555 for the same lines as a model 1 event. A one-pass event of 400
outputs has it after 410 and 451 cycles. With a pool latency per pass instead
(probes and offsets of each pass before its rounds) the four-pass event took
836 and 1,003 cycles. Behind a running event the hold pass takes the pool
cycles that event leaves free, as for the other models.

Zone half-length
~~~~~~~~~~~~~~~~

``Z`` is programmed per event. Continuity and the slope bound hold for any
``Z``, and the accuracy target is met from 0.5 mm up to ``z_f``, which is
the rated range. ``Z`` decides how far model 3 departs from an ideal virtual
source. Outside the zone a line is off by its offset ``e``, which grows with
its lateral offset ``h`` at the zone edge (about ``h^2/(2Z)`` for ``h``
below ``Z``, and about ``h - Z`` beyond). Inside the zone a line in the
transmit beam is off by up to ``|P - F| - |w|``, which grows with ``Z``. We
recommend ``Z = M*Delta/(2k)``, at most ``z_f``, with ``M``, ``k`` and the
line spacing ``Delta`` at the focal depth as the transmit weight uses them
(see the apodization chapter). The zone then ends where the transmit cone
``k*|w|`` reaches the outermost line of the event, and the two departures
are of the same size. In the example above (``M = 16``, ``Delta = 0.3`` mm,
``k = 1/3``) this gives 7.2 mm.

Model 3 is rated for lines within 8 degrees of the transmit axis, focal
distances of 10 to 60 mm and transmit aperture slopes ``k`` of 0.12 to 0.63,
on linear, phased and convex arrays. ``du`` must be positive, so a line at
90 degrees or more from the transmit axis cannot use model 3 at all.

Model 3 study
~~~~~~~~~~~~~

``dv/scripts/rtb_study.py`` (``make run-rtb-study``, about two minutes, not
part of the test suite) implements model 3 on top of ``focus_study.py`` and
compares it with the exact reference. Each geometry has 8 lines of an event
of 16 or 32, chosen out to the edge of the event (line offsets up to 15.5
line spacings from the transmit axis), and every element of its array. Lines
reach ``max(2*z_f, z_f + 20 mm)`` of depth, or 16,384 outputs. We count the pairs with a
non-zero receive weight (aperture and acceptance, as in the accuracy study
above) and a non-zero transmit weight. The clamp column counts outputs of
counted pairs where the step clamp changed the delay, the next column the
steps of the exact reference outside 0 to 16 sixteenths, and the slope is
the largest slope of the exact ``T`` along a line. The last columns are the
same pipeline with the exact zone edges, without and with the extra anchors
described above.

===============================================  =====  ========  =======  ====  =====  ====  ======  =========  ====  =========  ====
geometry                                         Z      counted   equal    > 1   clamp  ref   slope   exact      > 1   extra      > 1
                                                 (mm)             %        step                       edges %    step  anchors %  step
===============================================  =====  ========  =======  ====  =====  ====  ======  =========  ====  =========  ====
linear, focus 10, 32 lines, 60 MSPS, c 1350      9.60   565522    99.979   0     0      0     0.9999  99.580     507   99.994     0
linear, focus 30, 32 lines, 40 MSPS, c 1540      14.40  1246666   99.975   0     0      0     1.0000  99.418     1161  99.984     0
linear, focus 60, 32 lines, 10 MSPS, c 1700      19.20  881124    99.971   0     0      0     1.0000  98.864     515   99.990     0
linear, focus 30, 16 lines, 60 MSPS, c 1350      7.20   2477126   99.982   0     0      0     1.0000  99.905     0     99.983     0
linear 15 deg, focus 30, 16 lines, 20 MSPS       7.20   505037    99.991   0     0      0     1.0000  99.239     98    99.982     0
linear, focus 30, Z 0.5 mm, 60 MSPS, c 1350      0.50   2135351   99.983   0     0      0     1.0000  99.914     304   99.987     0
phased, focus 10, 32 lines, 10 MSPS, c 1350      2.23   141072    99.972   0     0      0     1.0000  98.734     255   99.979     0
phased 30 deg, focus 30, 32 lines, 60 MSPS       19.27  249112    99.989   0     0      0     1.0000  99.862     0     99.988     0
phased -20 deg, focus 60, 16 lines, 30 MSPS      33.51  700542    99.984   0     0      0     1.0000  99.973     0     99.989     0
phased, focus 30, Z = z_f, 40 MSPS, c 1350       30.00  885690    99.992   0     0      0     0.9999  99.992     0     99.992     0
convex, focus 10, 32 lines, 20 MSPS, c 1540      10.00  93364     99.980   0     0      0     0.9999  99.633     0     99.980     0
convex, focus 30, 32 lines, 60 MSPS, c 1350      21.00  994930    99.990   0     0      0     0.9999  99.876     0     99.988     0
convex 10 deg, focus 60, 16 lines, 40 MSPS       20.00  2318655   99.985   0     0      0     1.0000  99.869     19    99.985     0
convex, focus 30, Z 1 mm, 10 MSPS, c 1700        1.00   183448    99.962   0     0      0     0.9999  99.827     0     99.964     0
all geometries                                          13377639  99.983   0
===============================================  =====  ========  =======  ====  =====  ====  ======  =========  ====  =========  ====

With the zone edges on tile edges every geometry meets the delay target
(worst 99.962 %, none off by more than one step), and the clamp never acts
on a counted pair. With the exact edges and no extra anchors, 7 of the 14
geometries have delays off by more than one step, and the worst falls to
98.734 %. The last two column pairs differ only in the anchors of the blocks
that hold a zone edge. The study's script takes the exact reference's
zone edges without holding ``Kin`` and ``Kfar`` to the tile count. Every line
of the study reaches its far branch, where the hold changes nothing, and a run
with the hold came out the same. ``Z`` comes from the recommended rule except in the rows that name
it. The phased rows use lines 0.5 degrees apart and the convex rows lines
half an element apart, so their lines lie within 7.75 and 5.6 degrees of the
transmit axis.

The script also checks that the first-tile hold still finds the largest
delay of the first tile at one of its ends. The near branch is concave, not
convex, but over these geometries no pair's exact delay peaks inside the
first tile.

Departure from a virtual source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The study reports, per geometry, the largest offset ``e`` of a line that has
transmit weight on that branch, and the largest in-zone departure
``|T - T_ideal|`` at outputs with transmit weight. Both are given in samples
and in wavelengths at 5 MHz.

===============================================  ========  ======  ========  ======
geometry                                         e         e       in zone   in zone
                                                 samples   waves   samples   waves
===============================================  ========  ======  ========  ======
linear, focus 10, 32 lines, 60 MSPS, c 1350      45.06     3.76    48.79     4.07
linear, focus 30, 32 lines, 40 MSPS, c 1540      18.06     2.26    19.59     2.45
linear, focus 60, 32 lines, 10 MSPS, c 1700      2.92      1.46    3.37      1.69
linear, focus 30, 16 lines, 60 MSPS, c 1350      14.80     1.23    16.23     1.35
linear 15 deg, focus 30, 16 lines, 20 MSPS       3.90      0.97    5.16      1.29
linear, focus 30, Z 0.5 mm, 60 MSPS, c 1350      168.37    14.03   6.51      0.54
phased, focus 10, 32 lines, 10 MSPS, c 1350      3.66      1.83    2.53      1.26
phased 30 deg, focus 30, 32 lines, 60 MSPS       22.11     1.84    23.02     1.92
phased -20 deg, focus 60, 16 lines, 30 MSPS      5.84      0.97    15.22     2.54
phased, focus 30, Z = z_f, 40 MSPS, c 1350       0.00      0.00    17.94     2.24
convex, focus 10, 32 lines, 20 MSPS, c 1540      18.64     4.66    12.86     3.22
convex, focus 30, 32 lines, 60 MSPS, c 1350      78.67     6.56    46.38     3.86
convex 10 deg, focus 60, 16 lines, 40 MSPS       18.23     2.28    11.54     1.44
convex, focus 30, Z 1 mm, 10 MSPS, c 1700        9.99      4.99    1.26      0.63
===============================================  ========  ======  ========  ======

These are large. The outermost lines of an event depart from an ideal virtual
source by one to seven wavelengths with the recommended ``Z``, and by 14 with
a zone of 0.5 mm. The departure comes from the slope bound itself. Across
the zone an ideal source rises by ``2*sqrt(Z^2 + h^2)`` while a line
advances ``2*Z``, and no continuous ``T`` with a slope of at most one can
make up the difference. The lines near the transmit axis, which carry most of the
transmit weight, depart far less. In the 30 mm, 32-line linear geometry
(40 MSPS, 8.0 samples per wavelength) ``e`` is 0.03 samples for the line
0.15 mm off the axis, 0.95 samples at 1.05 mm and 18.1 samples at 4.65 mm.
The study does not measure what the departure does to a compounded image,
which needs phantoms of retrospective transmit focusing.

Pool budget
~~~~~~~~~~~

Model 3 costs the pool one evaluation per beam and anchor, as models 1 and 2
do, plus two probes and the two offset evaluations per beam and event. Both
reciprocals, receive and transmit, are computed in the apodization generator
(see its chapter), so the pool evaluates none. A 64-cycle block of the large
build needs 3 x 128 pair evaluations and 8 x 3 transmit terms, 408 of the
pool's 512, for every model. The four
evaluations per pass go out with the first-tile hold pass, which already
evaluates every pair of the first tile twice. They cost few pool cycles, but
the hold pass waits about 130 cycles for them (see "Generator" above).
