Arithmetic
==========

Every datapath step outside focusing and apodization is exact integer
arithmetic on two's complement values. The reference model must reproduce it
bit for bit, so each step below is given as a formula with its operand and
result widths. Delays come from ``focusing.rst`` and weights from
``apodization.rst``.

We use these conventions throughout:

* ``>>>`` is an arithmetic right shift, which rounds toward minus infinity,
* ``(v + 2^(k-1)) >>> k`` therefore rounds to nearest with ties toward plus
  infinity,
* ``sat_n(v)`` clamps ``v`` to ``[-2^(n-1), 2^(n-1) - 1]``,
* intermediate results are kept at full width, so nothing wraps unless a step
  says so.

Ingest
------

Each sample ``x`` of channel ``c`` (14-bit signed) is trimmed with the offset
``o`` (16-bit signed) and gain ``g`` (16-bit unsigned Q4.12) of channel ``c``
from the trim table bank of the event:

.. code-block:: text

   v = ((x - o) * g + 2^11) >>> 12        x - o: 17 bits, product: 33 bits
   y = sat16(v)

When ``v`` lies outside the 16-bit range, the saturation counter of channel
``c`` counts one (16 bits, saturating at 65,535). A channel whose bit is set in
the mute map of the event's bank stores ``y = 0`` and counts nothing. The
stored sample ``y`` is 16-bit signed.

For example, ``x = -8000``, ``o = 100`` and ``g = 0x1800`` (1.5) give
``v = (-8100 * 6144 + 2048) >>> 12 = -12150``. With ``x = 8191``,
``o = -8192`` and ``g = 0x2400`` (2.25), ``v = 36862``, so ``y = 32767`` and
the counter counts one.

Packing
~~~~~~~

The channel memory holds four consecutive samples of one channel per 64-bit
word. Capture sample ``s`` of group ``g`` sits in event word
``(s + p) >> 2`` at position ``(s + p) & 3``, position 0 being bits 15:0 and
``p = (3 - g) mod 4``. This phase makes group ``g`` complete its words in
sample times with ``s`` congruent to ``g`` modulo 4, which spreads the bank
writes of different groups. The unused positions of the first and last word
are zero. Packing does not change any value.

Captured samples
~~~~~~~~~~~~~~~~

The lanes read the stored samples of channel ``c`` as ``S_c[j]``, where ``j``
is the capture sample index. With ``K`` the captured sample count of the
event, ``S_c[j] = 0`` for ``j < 0`` and for ``j >= K``.

Beam lanes
----------

Taps and phase
~~~~~~~~~~~~~~

The delay ``d`` of channel ``c`` and beam ``b`` at output ``n`` is a 20-bit
unsigned value with 4 fraction bits, counted in input samples from capture
sample 0. Its integer part is ``i = d[19:4]`` and its phase is
``ph = d[3:0]``. The eight taps are

.. code-block:: text

   x[k] = S_c[i - 3 + k]        k = 0..7, 16-bit signed

so tap 3 is sample ``i`` and tap 4 is sample ``i + 1``.

Contributing pairs and window base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pair (channel, beam) *contributes* at output ``n`` when its weight ``w`` at
that output is not zero. The zero flag of the apodization generator is set
exactly when ``w`` is zero. A pair is *active* in a block when its bit of the
block's activity mask is set. The mask is defined bit-exactly in
``apodization.rst``: it holds every pair that contributes at one or more
outputs of the block, and may hold a few more.

At output ``n`` of a pass, each channel has a window base ``base``, the
smallest ``i - 3`` over the beams of the pass whose pair with that channel is
active in the block of ``n``. Each active pair then has a tap offset

.. code-block:: text

   off = (i - 3) - base          0 or more

When ``off`` is above 24, the taps fall outside the 32-sample window. The
contribution of that pair to that output is removed (``p = 0``), and when the
pair contributes, the event is flagged SPREAD and the overflow is counted once.
When ``off`` is 24 or less and the pair contributes, any tap index
``i - 3 + k`` at or beyond ``K`` flags the event RANGE (the tap reads as zero).
Tap indices below 0 read as zero without a flag.

Note that the base uses the activity of the whole block, so a pair that is
active but has zero weight at this output still sets the base. It cannot flag
SPREAD or RANGE at this output.

FIR and apodization
~~~~~~~~~~~~~~~~~~~

With ``c[ph][k]`` the FIR coefficient table (16-bit signed Q1.15) of the
event's bank and ``w`` the 16-bit unsigned weight (Q0.16):

.. code-block:: text

   s = sum_{k=0}^{7} c[ph][k] * x[k]      products 32 bits, sum 35 bits
   f = sat20((s + 2^12) >>> 13)           20 bits
   p = (f * w + 2^15) >>> 16              36-bit product, p 20 bits

``p`` is 0 when the pair does not contribute or its offset is above 24. The
product step cannot overflow 20 bits because ``w`` is below 1, and the sum of
256 products stays inside 28 bits.

For example, with the coefficient row ``(-1000, 3000, -7000, 21000, 21000,
-7000, 3000, -1000)`` and taps ``(0, 100, 400, 1200, 1600, 900, 200, -100)``,
``s = 50,700,000`` and ``f = (50,700,000 + 4,096) >>> 13 = 6189``. A weight of
``w = 49152`` (0.75) gives ``p = (6189 * 49152 + 32768) >>> 16 = 4642``.

Beam summation
--------------

The beam sum of beam ``b`` at output ``n`` is the exact sum of ``p`` over
every lane and every group ``0..G-1`` of the event:

.. code-block:: text

   a[b][n] = sum_{c=0}^{LANES*G-1} p(c, b, n)      28-bit signed

With at most 256 channels and ``|p| < 2^19``, the sum stays within
``2^27``, so 28 bits cannot overflow. Muted channels take part with zero
samples. The order of summation does not matter because the sum is exact.

Transmit weight
---------------

An event with transmit model 3 weights each beam sum once, after channel
summation, with the transmit weight ``wt`` of its beam and output (16-bit
unsigned Q0.16, defined in ``apodization.rst``):

.. code-block:: text

   a' = (a * wt + 2^15) >>> 16          44-bit product, a' 28 bits

``a'`` fits 28 bits because ``wt`` is below one, and the RF and IQ steps
below take it in place of ``a``. Events with transmit models 0 to 2 skip the
step and keep ``a`` as it is. Note that ``wt = 65535`` is not a bypass, since
it scales by 65535/65536.

For example, ``a = 1,000,000`` and ``wt = 49152`` (0.75) give ``a' =
750,000``. ``a = -3`` with ``wt = 32768`` (0.5) gives ``(-98,304 + 32,768)
>>> 16 = -1``, a tie rounded toward plus infinity. The most negative sum,
``a = -2^27``, with ``wt = 65535`` gives ``-134,215,680``.

The step is placed in each beam unit between the tile accumulator and the IQ
demodulator. The tile accumulator drains the sum together with the weight it
stored for that output, which the first group of the pass brought. Two
pipeline stages follow. The first multiplies the upper 14 bits of ``a``
(signed) and the lower 14 bits (unsigned) by ``wt`` separately, and the
second adds the two partial products with the rounding constant and picks
``a'`` or ``a``. Every event passes both stages, so the drain keeps its
order and its rate of one output per cycle, and only the weighted events
change value.

RF output
---------

With ``a`` the 28-bit beam sum and ``gr`` the 16-bit RF gain (unsigned Q8.8):

.. code-block:: text

   rf = sat24((a * gr + 2^7) >>> 8)       44-bit product, 24-bit result

For example, ``a = 1,000,000`` and ``gr = 0x0180`` (1.5) give
``rf = 1,500,000``. ``a = -9,000,000`` with ``gr = 0x0100`` saturates to
``-8,388,608``.

IQ output
---------

NCO and sine table
~~~~~~~~~~~~~~~~~~

The NCO restarts at every line. For output sample ``n`` of the line (from 0,
independent of ``n0``) and the 32-bit increment ``inc``:

.. code-block:: text

   phase[n] = (n * inc) mod 2^32          32 bits
   k        = phase[n][31:22]             10 bits

The table is a generated constant of 1,024 entries:

.. code-block:: text

   cos_t[k] = round(32767 * cos(2 pi k / 1024))     16-bit signed
   sin_t[k] = round(32767 * sin(2 pi k / 1024))     16-bit signed

``round`` is to nearest. No entry falls on a tie, so the direction of ties does
not matter.

Mixing
~~~~~~

.. code-block:: text

   i[n] = (a[n] * cos_t[k] + 2^14) >>> 15       43-bit product, 28 bits
   q[n] = (-(a[n] * sin_t[k]) + 2^14) >>> 15    43-bit product, 28 bits

Note the minus sign on ``q``, which mixes with ``exp(-j 2 pi phase)``. For
example, ``inc = 0x4000_0000`` (a quarter cycle per output) gives ``k = 0,
256, 512, 768`` for ``n = 0..3``. With ``a = 1000`` at ``n = 1``,
``q[1] = (-32,767,000 + 16,384) >>> 15 = -1000`` and ``i[1] = 0``.

Decimating FIR
~~~~~~~~~~~~~~

With ``h[k]`` the 16 IQ FIR coefficients (16-bit signed Q1.15) of the event's
bank and ``D`` the decimation, output ``m`` of the line is formed from mixed
sample ``mD``:

.. code-block:: text

   yi[m] = sum_{k=0}^{15} h[k] * i[mD - k]      44-bit products, 48-bit sum
   yq[m] = sum_{k=0}^{15} h[k] * q[mD - k]
   ti    = (yi[m] + 2^14) >>> 15                33 bits
   I[m]  = sat24((ti * gq + 2^7) >>> 8)         gq: IQ gain, unsigned Q8.8

and the same for ``Q[m]``. Mixed samples before the line start (``mD - k <
0``) are zero. A line has ``ceil(N / D)`` outputs, for ``m = 0`` to
``ceil(N/D) - 1``. For example, ``N = 5`` and ``D = 2`` give three outputs
from mixed samples 0, 2 and 4.

Frame memory words
------------------

Each 24-bit result (RF, I or Q) is sign-extended to a 32-bit word. When a
line accumulates, the word already in memory is read as a signed 32-bit
``old`` and replaced by

.. code-block:: text

   new = sat32(old + value)                     33-bit sum, 32-bit result

for every word separately, I and Q included. For example, ``old =
0x7FFF_FFF0`` and ``value = 100`` give ``0x7FFF_FFFF``, and ``old = -5`` with
``value = -8,388,608`` gives ``0xFF7F_FFFB``.

A line accumulates when its event's compounding index is above 0. With
per-beam compounding (CONTROL bit 19) the MODE word of its beam decides
instead (see ``interface.rst``).

Widths
------

.. list-table::
   :header-rows: 1

   * - value
     - width
     - format
   * - AFE sample ``x``
     - 14
     - signed
   * - stored sample ``y``
     - 16
     - signed
   * - delay ``d``
     - 20
     - unsigned, 4 fraction bits
   * - FIR coefficient, IQ coefficient
     - 16
     - signed Q1.15
   * - weight ``w``
     - 16
     - unsigned Q0.16
   * - FIR output ``f``, product ``p``
     - 20
     - signed
   * - transmit weight ``wt``
     - 16
     - unsigned Q0.16
   * - beam sum ``a``, weighted sum ``a'``, mixed ``i`` and ``q``
     - 28
     - signed
   * - RF, I and Q outputs
     - 24
     - signed, stored as 32
   * - compounded word
     - 32
     - signed
