Interface
=========

Dwight-DAS takes channel samples from an AFE stream, forms up to 32 receive
beams (16 in the small build) per transmit event, and writes RF or IQ lines to
frame memory. Software describes each event in a descriptor, places it in a
ring in memory and advances a tail register. The block fetches descriptors
ahead, pairs each one with a transmit fire, captures the samples that follow
the fire, beamforms them and writes the lines. When the last line is written
it writes a status record back into the descriptor slot and advances the head
register.

The arithmetic of every datapath step is given in ``arithmetic.rst``, the delay
geometry in ``focusing.rst``, the weights in ``apodization.rst`` and the rated
operating range in ``envelope.rst``.

Builds
------

``dwd_top`` takes two parameters. Only the two sets below are legal.

.. list-table::
   :header-rows: 1

   * - name
     - large
     - small
     - meaning
   * - ``LANES``
     - 16
     - 8
     - channels per group, samples per stream beat
   * - ``UNITS``
     - 8
     - 4
     - beam units, beams per pass
   * - ``GROUPS_MAX``
     - 16
     - 8
     - channel groups
   * - ``CHANNELS_MAX``
     - 256
     - 64
     - channels
   * - ``BEAMS_MAX``
     - 32
     - 16
     - beams per event (four passes)
   * - ``GW``
     - 4
     - 3
     - group index width

Channel ``c`` is lane ``c mod LANES`` of group ``c / LANES``. Element ``e`` of
the element table is channel ``e``.

Ports
-----

All ports belong to the clock ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 60

   * - port
     - dir
     - width (large/small)
     - description
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tdata``
     - in
     - 256/128
     - sample ``i`` in bits ``16i+13:16i``, 14-bit two's complement. Bits
       ``16i+15:16i+14`` are ignored.
   * - ``s_axis_tuser``
     - in
     - 4/3
     - group index of the beat
   * - ``s_axis_tvalid``
     - in
     - 1
     - beat valid. There is no TREADY, the block takes every beat.
   * - ``tx_fire``
     - in
     - 1
     - transmit fire, a pulse of one cycle per fire
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - write access
   * - ``s_apb_paddr``
     - in
     - 18
     - byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, zero on an error and in a write
   * - ``s_apb_pready``
     - out
     - 1
     - access complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - access failed, valid while ``s_apb_pready`` is high
   * - ``m_axi_awid``
     - out
     - 4
     - always 0
   * - ``m_axi_awaddr``
     - out
     - 40
     - burst address, 16-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one, at most 127
   * - ``m_axi_awsize``
     - out
     - 3
     - always 4 (16 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR (``2'b01``)
   * - ``m_axi_awcache``
     - out
     - 4
     - always ``4'b0011``
   * - ``m_axi_awprot``
     - out
     - 3
     - always 0
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_wdata``
     - out
     - 128
     - write data
   * - ``m_axi_wstrb``
     - out
     - 16
     - byte strobes, high only on bytes of a line or status record
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_bid``
     - in
     - 4
     - ignored
   * - ``m_axi_bresp``
     - in
     - 2
     - write response. SLVERR and DECERR are errors, EXOKAY counts as OKAY.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_arid``
     - out
     - 4
     - always 0
   * - ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``,
       ``m_axi_arburst``, ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 40, 8, 3, 2, 4, 3
     - as for the write address channel
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_rid``
     - in
     - 4
     - ignored
   * - ``m_axi_rdata``
     - in
     - 128
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response, errors as for ``m_axi_bresp``
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

The AXI master uses the single ID 0, so the slave returns responses in order.
It keeps at most 8 read bursts (address accepted, last beat not yet received)
and 8 write bursts (address accepted, response not yet received) outstanding.
It never raises ``m_axi_wvalid`` for a burst before it has raised
``m_axi_awvalid`` for that burst, and write data follow the order of the
addresses.

Reset
-----

``rst_n`` resets the whole block, which has a single clock domain. While
``rst_n`` is low, no port accepts a transfer:

* ``s_apb_pready`` is low,
* stream beats are dropped,
* ``tx_fire`` is ignored,
* the AXI master drives every VALID and READY low.

The AXI slave must be reset together with the block, because a response to a
request issued before the reset cannot be matched. An APB access in progress
when ``rst_n`` falls is dropped, and the requester must start a new access
after the reset.

Reset clears every register and counter to the value given in the register
map, stops the ring, empties the event table, clears the fire debt and the
saturation counters. The tables are RAMs that are not reset, and they hold
undefined values until written.

Every port works in the first cycle after ``rst_n`` rises. An APB access whose
setup phase is in that cycle completes normally. A stream beat in that cycle is
dropped because no capture can run, and a fire is ignored (and counted in
``IGNORED_FIRES``) because the ring is disabled.

Sample stream
-------------

A *sample time* delivers one beat per active channel group, groups 0 to
``G-1`` in order, where ``G`` is the group count of the capturing event. A beat
with ``s_axis_tuser`` equal to 0 starts a sample time. The beat of group ``g``
carries channels ``g*LANES`` to ``g*LANES + LANES-1``, sample ``i`` being
channel ``g*LANES + i``. Beats may come in any cycles, with gaps or back to
back, as long as one sample time ends before the next group-0 beat.

For example, an event with 64 channels in the large build (``G = 4``) at
60 MSPS might see the beats of groups 0, 1, 2 and 3 in four consecutive cycles
and then four idle cycles, which repeats every 8 cycles.

Beats are used only while a capture runs. Outside a capture every beat is
dropped without a count. Inside a capture:

* a beat that arrives after the fire and before the first group-0 beat after
  it is dropped without a count,
* a beat of group ``G`` or higher is dropped without a count,
* a beat whose group is the next one expected is stored, or in the wait for
  sample time ``O`` only checked and dropped,
* a beat of any other group below ``G`` (out of order, repeated or after a
  missing group) is dropped, counted as one framing error, and flags the
  capturing event FRAMING,
* a group-0 beat that arrives while the previous sample time still misses
  groups counts one framing error and flags FRAMING, and then starts the next
  sample time as usual.

After a group-0 beat the next expected group is 1, and after the beat of group
``g`` it is ``g+1``. Samples of every group that had no stored beat in a
stored sample time are stored as zero. Framing errors go to the
``FRAMING_ERRORS`` counter.

Transmit fire and capture
-------------------------

A fire is counted when the ring is running (enabled and not halted). A fire
while the ring is disabled is ignored and counted in ``IGNORED_FIRES``. While
the ring is halted, a fire binds to a fetched event if one is waiting and is
otherwise ignored and counted in the same way. Every counted fire gets the
next *fire sequence number*. The first counted fire after a ring start has
number 1.

A counted fire binds to the oldest fetched event that has not fired yet. If
there is none, the fire is owed to the next descriptor (see fire debt below).
Either way, a counted fire ends any capture that is still running.

The block checks a descriptor and enters it in its event table in the two
cycles after its last beat, so an event can take a fire from the third cycle
after that beat. The last beat is the read data beat (``m_axi_rvalid`` and
``m_axi_rready`` high) that completes the descriptor, which is the last beam
entry, or the last header beat when the beam entries are not read. A fire that
comes earlier finds no event waiting and goes into debt, which this
descriptor then pays. Its event completes MISSED with that fire's number and
captures nothing, and the next fire binds to the descriptor after it. For
example, if the last beat of a descriptor is taken in cycle 200, a fire in
cycle 203 or later binds to its event, while a fire in cycle 202 leaves the
event MISSED.

Sample time ``k`` after a fire is the ``k``-th group-0 beat that arrives in a
cycle strictly after the fire cycle, counting from ``k = 0``, together with the
beats of the other groups that follow it. An event with capture offset ``O``
and capture length ``L`` stores sample times ``O`` to ``O+L-1`` as its capture
samples 0 to ``L-1``. The capture *runs* from the fire until it ends, so the
wait for sample time ``O`` counts as part of it. A capture ends in one of
three ways:

* after the beat of group ``G-1`` of sample time ``O+L-1`` (or, if that beat
  never comes, at the next group-0 beat, which counts one framing error and
  flags FRAMING),
* at the next counted fire, which flags the event FIRE_EARLY,
* at an abort, or when the event overruns.

A capture that a fire ends holds only the beats that arrived in cycles before
the fire cycle. Groups of a sample time that the fire cut short are stored as
zero without a framing error. The number of sample times that the capture
started is the *captured sample count*, reported in the status record. Taps
at or beyond it read as zero (see ``arithmetic.rst``).

Example
~~~~~~~

Take ``G = 2`` at 60 MSPS, with group-0 beats in cycles 96, 104, 112 and so
on, each followed by its group-1 beat in the next cycle. The descriptor has
offset ``O = 2`` and length ``L = 3``.

.. list-table::
   :header-rows: 1

   * - cycle
     - input
     - result
   * - 104
     - ``tx_fire`` and a group-0 beat
     - the beat is in the fire cycle, so it is not sample time 0
   * - 112, 113
     - group 0, group 1
     - sample time 0, not stored
   * - 120, 121
     - group 0, group 1
     - sample time 1, not stored
   * - 128, 129
     - group 0, group 1
     - sample time 2, stored as capture sample 0
   * - 136, 137
     - group 0, group 1
     - capture sample 1
   * - 144, 145
     - group 0, group 1
     - capture sample 2, the capture ends after cycle 145

The status record later reports 3 captured samples. Had a second counted fire
arrived in cycle 140, the capture would have ended with 2 captured samples and
FIRE_EARLY set.

Descriptor ring
---------------

The ring is ``RING_SIZE`` slots of 2 KiB in frame memory from ``RING_BASE``
(2 KiB aligned). Slot ``i`` lies at ``RING_BASE + 2048*i``. Software owns
``RING_TAIL``, the index one past the last valid descriptor. The block owns
``RING_HEAD``, the index of the next descriptor whose status has not been
written. The ring is empty when head equals tail, so it holds at most
``RING_SIZE-1`` valid descriptors. Indices wrap from ``RING_SIZE-1`` to 0.

Setting ``CTRL.ENABLE`` starts the ring. At the start the fetch pointer is set
to the head, the fire debt is cleared and the fire sequence numbering restarts.
While the ring runs, the sequencer fetches the next descriptor whenever its
event table (four entries) has a free entry and the fetch pointer differs from
the tail. An event is *live* from the start of its fetch until its status
write has its response. Its header request first shows ``m_axi_arvalid`` at
most 3 cycles after that start, plus one cycle for every cycle in between in
which the read address channel is stalled (``m_axi_arvalid`` high and
``m_axi_arready`` low) or 8 read bursts are outstanding. It is *fetched* once
every beat of its descriptor has arrived.

The sequencer reads a descriptor in two bursts: the 128-byte header (8 beats,
the status words included and ignored) and then the beam entries (``2*B``
beats for ``B`` beams). Beam entries are not read when the beam count is
outside 1 to ``BEAMS_MAX``. They may also be skipped for a descriptor that pays
a fire debt.

Fire debt
~~~~~~~~~

A counted fire that finds no fetched event waiting is owed. The debt
(``FIRE_DEBT``) grows by one, the ``MISSED_FIRES`` counter counts it and the
MISSED_FIRE interrupt status bit is set. Every descriptor fetched while the
debt is not zero pays one unit of it. It completes with status MISSED,
captures nothing and reports the sequence number of the oldest owed fire.
Such a descriptor is not validated, so its record never carries INVALID.
The debt is cleared at every ring start. This keeps descriptor ``j`` paired with
fire ``j`` even when the fetch falls behind.

Stop, abort and halt
~~~~~~~~~~~~~~~~~~~~

Clearing ``CTRL.ENABLE`` stops the ring. Fires are then ignored and no
descriptor is fetched. Events that have fired run to completion and write
their status. Fetched events that have not fired are dropped without a
status, and the head stops at the first of them, so they are fetched again at
the next start. A fetch in flight at the stop finishes the burst already
requested and is then dropped in the same way.

Writing 1 to ``CTRL.ABORT`` aborts every live event whose status write has
not been issued, and clears ``CTRL.ENABLE``. A running capture ends at once.
The remaining work of each aborted event is dropped, the line writes already
issued complete, and each event then writes its status with ABORTED set, in
ring order. A write that sets ENABLE and ABORT together aborts and leaves
ENABLE clear. Events that had not fired report fire number 0 and 0 captured
samples. After the abort the head points past every aborted event.

A status write is issued from the first cycle in which ``m_axi_awvalid``
presents it. The abort write takes effect at the end of the cycle in which it
completes (``s_apb_penable`` and ``s_apb_pready`` high), so a status write
first presented in the next cycle or earlier was issued before the abort. Its
event is already complete as far as the abort goes. It keeps the status it is
writing, without ABORTED and with no second status write, and its head advance,
counters and interrupt status bits are those of a normal completion. It still
counts in ``STATUS.LIVE`` until the write has its response. For example, with
the abort write completing in cycle 100, an event whose status write first
shows ``m_axi_awvalid`` in cycle 101 completes without ABORTED, and one whose
status write would first have shown it in cycle 102 is aborted. The abort
never holds back the write of cycle 101, which still shows ``m_axi_awvalid``
in that cycle. The record it carries is the one of that cycle, however
long the write was queued behind line writes before.

An aborted event whose line writes all had their responses before the abort
took effect writes the record that it would have written without the abort,
with ABORTED set, and its lines are complete.

An event whose descriptor is still being fetched when the abort takes effect
is live, so it is aborted as well. Its fetch runs to the end, and the event
then completes like a fetched event that had not fired, with its status write,
head advance, counters and interrupt status bits. Its status record holds DONE
and ABORTED, MISSED if it pays a fire debt, and INVALID if the descriptor
fails validation and pays no fire debt. The spread count and the captured
sample count are 0, and the fire number is 0, or the owed fire's number for a
MISSED event. The abort starts no fetch, so the head stops at the first slot
whose fetch had not begun. If the fetch ends with an error response, the slot
gets no status, the ring halts as below and the next start fetches the slot
again.

An error response on a descriptor read halts the ring. ``STATUS.HALTED`` and
the RING_HALT interrupt status bit are set, the failed descriptor is not
consumed and nothing more is fetched. Events already fetched still bind to
fires and complete. Clearing ``CTRL.ENABLE`` (or an abort) clears the halt,
and the next start fetches the failed slot again.

``CTRL.ENABLE`` can be set again only once ``STATUS.LIVE`` is zero. A write
that tries it earlier fails with PSLVERR.

Descriptor
----------

Every word of a slot is a 32-bit little-endian word. Bits not listed are
ignored. Word names match ``rtl/include/dwd_defs.vh`` and
``include/dwd_regs.h``.

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 8 16 10 60

   * - word
     - byte
     - name
     - bits
     - field
   * - 0
     - 0x00
     - CONTROL
     - 5:0
     - beam count ``B``, 1 to ``BEAMS_MAX``
   * -
     -
     -
     - 10:6
     - channel group count ``G``, 1 to ``GROUPS_MAX``
   * -
     -
     -
     - 12:11
     - transmit model: 0 plane, 1 focused, 2 diverging, 3 focused with a
       virtual source (retrospective transmit focusing)
   * -
     -
     -
     - 13
     - IQ mode (1) or RF mode (0)
   * -
     -
     -
     - 14
     - table bank for every table the event reads
   * -
     -
     -
     - 15
     - set EVENT_DONE at completion
   * -
     -
     -
     - 18:16
     - IQ decimation ``D`` minus one. Ignored in RF mode, where ``D = 1``.
   * -
     -
     -
     - 19
     - per-beam compounding. 1 takes write or accumulate from each beam's
       MODE word, 0 from the compounding index.
   * -
     -
     -
     - 21:20
     - compounding set identifier
   * -
     -
     -
     - 31:24
     - compounding index. 0 writes the lines, any other value accumulates.
   * - 1
     - 0x04
     - CAPTURE
     - 15:0
     - capture offset ``O`` in sample times after the fire
   * -
     -
     -
     - 31:16
     - capture length ``L`` in samples, at least 1
   * - 2
     - 0x08
     - OUTPUT
     - 13:0
     - output samples per line ``N`` minus one
   * -
     -
     -
     - 31:16
     - start output ``n0``. Output sample ``n`` lies at radial distance
       ``(n0+n)/2`` sample lengths from the beam origin.
   * - 3
     - 0x0C
     - TIMING
     - 5:0
     - core cycles per input sample ``C`` (480 MHz divided by fs), 8 to 48
   * -
     -
     -
     - 31:16
     - start hold ``H`` in samples (below)
   * - 4
     - 0x10
     - SCALE
     - 25:0
     - fs/c in samples per mm, unsigned Q6.20, not zero
   * - 5
     - 0x14
     - TX_DIRECTION
     - 15:0, 31:16
     - sine and cosine, signed Q1.15. For a plane wave the direction of the
       wave, for a focused transmit the unit vector from the transmit origin
       toward the focus.
   * - 6, 7
     - 0x18
     - TX_ORIGIN_X, TX_ORIGIN_Z
     - 19:0
     - point that the transmit wave passes at fire time zero, mm, signed Q7.12
   * - 8, 9
     - 0x20
     - TX_SOURCE_X, TX_SOURCE_Z
     - 19:0
     - virtual source of a diverging wave, mm, signed Q7.12
   * - 10
     - 0x28
     - DELAY_ADJUST
     - 15:0
     - signed delay added to every delay, 1/16 sample (lens and pulse centre)
   * - 11
     - 0x2C
     - APERTURE
     - 15:0
     - aperture slope ``1/(2 f#)``, unsigned Q1.15, not zero
   * -
     -
     -
     - 31:16
     - cosine of the acceptance angle, unsigned Q1.15. 0 turns the acceptance
       test off.
   * - 12
     - 0x30
     - APERTURE_MIN
     - 19:0
     - minimum aperture half-width, mm, unsigned Q7.12
   * - 13
     - 0x34
     - NCO
     - 31:0
     - NCO phase increment per output sample, fraction of a cycle
   * - 14
     - 0x38
     - GAIN
     - 15:0
     - RF gain, unsigned Q8.8
   * -
     -
     -
     - 31:16
     - IQ gain, unsigned Q8.8
   * - 15
     - 0x3C
     - FOCUS
     - 19:0
     - focal distance ``z_f`` of transmit model 3, mm, unsigned Q7.12
   * - 16
     - 0x40
     - ZONE
     - 19:0
     - focal zone half-length ``Z`` of transmit model 3, mm, unsigned Q7.12
   * - 17
     - 0x44
     - TX_APERTURE
     - 15:0
     - transmit aperture slope ``k``, unsigned Q1.15
   * -
     -
     -
     - 21:16
     - lines per event ``M``, 1 to 32
   * - 18
     - 0x48
     - FOCAL_WIDTH
     - 19:0
     - focal half-width ``hw_min``, mm, unsigned Q7.12
   * - 19
     - 0x4C
     - LINE_SPACING
     - 19:0
     - line spacing ``Delta0`` at depth 0, mm, unsigned Q7.12
   * - 20
     - 0x50
     - SPACING_GROWTH
     - 19:0
     - growth ``g`` of the line spacing per unit depth, unsigned, in units of
       2^-20
   * - 21 to 27
     - 0x54
     - reserved
     -
     - ignored
   * - 28 to 31
     - 0x70
     - status record
     -
     - written by the block, software may leave anything there

The geometry fields (SCALE to APERTURE_MIN and the beam entries) are used as
``focusing.rst`` and ``apodization.rst`` define them.

The start hold lets software keep the event's first block waiting until the
capture has stored ``H`` samples (or has ended). The hardware already waits
until the samples that the whole first tile needs have arrived. ``H`` adds the
line's start lag, which is the largest lead of the needed sample index over the
output index along the line. Without it the engine would catch up with arrival
and wait at every word, losing throughput. ``H = 0`` leaves only the hardware
wait. ``envelope.rst`` shows how the hold enters the channel memory bound.

Beam entries
~~~~~~~~~~~~

Beam ``b`` (0 to ``B-1``) has 8 words at slot offset ``0x80 + 32*b``. Beam
``b`` runs in pass ``b / UNITS`` on beam unit ``b mod UNITS``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 62

   * - word
     - name
     - bits
     - field
   * - 0, 1
     - ORIGIN_X, ORIGIN_Z
     - 19:0
     - beam origin, mm, signed Q7.12
   * - 2
     - DIRECTION
     - 15:0, 31:16
     - sine and cosine of the beam direction, signed Q1.15
   * - 3
     - AP_CENTRE
     - 19:0
     - aperture centre along the element aperture coordinate, mm, signed Q7.12
   * - 4
     - AP_DRIFT
     - 15:0
     - shift of the aperture centre per unit depth, signed Q1.15
   * - 5
     - LINE_LO
     - 31:0
     - line address bits 31:0, 16-byte aligned
   * - 6
     - LINE_HI
     - 7:0
     - line address bits 39:32
   * - 7
     - MODE
     - 0
     - 1 accumulates the beam's line and 0 writes it, when CONTROL bit 19 is
       set. Ignored otherwise.

Validation
~~~~~~~~~~

A fetched descriptor is INVALID when any of these checks fails:

* ``B`` is 1 to ``BEAMS_MAX``,
* ``G`` is 1 to ``GROUPS_MAX``,
* ``L`` is at least 1,
* ``C`` is 8 to 48,
* the cost rule ``G * ceil(B/UNITS) <= C`` holds,
* SCALE is not zero,
* the aperture slope is not zero,
* every line address of beams 0 to ``B-1`` has bits 3:0 zero,
* ``|sin|`` of TX_DIRECTION is at most 23170 (45 degrees),
* ``|sin|`` of the direction of every beam 0 to ``B-1`` is at most 23170.

An event of transmit model 3 must also pass these checks, where ``(us, uc)``
is TX_DIRECTION, ``(ds, dc)`` the direction of a beam, and the products are
exact products of the signed Q1.15 fields:

* ``M`` (TX_APERTURE bits 21:16) is 1 to 32,
* ``z_f`` (FOCUS bits 19:0) is not zero,
* ``Z`` (ZONE bits 19:0) is not zero,
* ``us*us + uc*uc`` is at most ``2^30``,
* ``ds*ds + dc*dc`` is at most ``2^30`` for every beam 0 to ``B-1``,
* ``ds*us + dc*uc`` is at least 1,063,283,884 for every beam 0 to ``B-1``.

The last two keep every beam no longer than one and within 8 degrees of the
transmit axis (the bound is cos 8 degrees in Q30, rounded down a little). For example, with
``u = (2, 32767)`` a beam of direction ``(-2633, 32450)`` gives exactly
1,063,283,884 and passes. Note that ``(0, -32768)`` has length one exactly.
Models 0 to 2 do not read FOCUS, ZONE, TX_APERTURE or the cosines for
validation, so these words may hold anything for them.

``N`` (1 to 16,384) and ``D`` (1 to 8) cannot be out of range. An INVALID
event binds to a fire like any other, captures nothing, writes no line and
completes with INVALID set. Its fire still ends a running capture.

Status record and completion
----------------------------

An event completes once the DMA has every write response of its lines (at
once for an event without lines). The sequencer then writes the 16-byte
status record to slot offset 0x70 as one single-beat burst, in ring order.
When that write has its response, ``RING_HEAD`` advances past the slot, the
table entry is freed, ``EVENTS_DONE`` counts the event and the interrupt
status bits of the event are set (see Interrupts).

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - word
     - bits
     - content
   * - 0
     - 10:0
     - flags, table below
   * -
     - 31:16
     - ring index of the slot, bits 15:0
   * - 1
     - 31:0
     - spread overflows of the event, saturating at ``0xFFFFFFFF``
   * - 2
     - 31:0
     - captured sample count
   * - 3
     - 31:0
     - fire sequence number (0 when the event never bound a fire)

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - bit
     - flag
     - set when
   * - 0
     - DONE
     - always
   * - 1
     - INVALID
     - the descriptor failed validation
   * - 2
     - MISSED
     - the descriptor paid a fire debt
   * - 3
     - OVERRUN
     - a needed sample had been overwritten in channel memory
   * - 4
     - BUS_ERROR
     - a line write or compounding read of the event had an error response
   * - 5
     - ABORTED
     - the event was live at a software abort
   * - 6
     - FIRE_EARLY
     - a counted fire ended the capture
   * - 7
     - RANGE
     - a contributing tap needed a sample at or beyond the captured count
   * - 8
     - SPREAD
     - a contribution was removed for a tap offset above 24
   * - 9
     - COMPOUND_BROKEN
     - an earlier event of the compounding set failed
   * - 10
     - FRAMING
     - a framing error happened during the capture

An OVERRUN or ABORTED event stops at a point that depends on timing, so its
captured sample count and spread count are exact only for the work it did.

Compounding sets
~~~~~~~~~~~~~~~~

Every event belongs to the compounding set named by CONTROL bits 21:20, so up
to four sets can be interleaved in the ring, for example the frames of two
transmit sequences. A set starts with an index-0 event of that identifier and
continues with the later events of the same identifier and an index above 0,
in ring order. Events of other identifiers in between do not end it.

An event *fails* when it completes with INVALID, MISSED, OVERRUN, BUS_ERROR or
ABORTED. The block keeps one broken bit per identifier, which it updates when
an event's status write has its response:

* a failed event sets the bit of its own set,
* an index-0 event that does not fail clears the bit of its own set,
* other events leave every bit as it is.

An event of index above 0 is flagged COMPOUND_BROKEN when the bit of its own
set is set at its completion, and it is still processed. The lines of a
failed event are undefined. The bits carry over a ring stop and restart, and
reset clears all four. Whether an event writes or accumulates its lines does
not change any of this, so CONTROL bit 19 and the MODE words play no part.

For example, take five events in ring order with set 1 called R and set 0
called P, and the compounding index in parentheses: R0 (0), R1 (1), P0 (0),
P1 (1), R2 (1). If R0 is INVALID, R1 and R2 are flagged COMPOUND_BROKEN and
P1 is not, because P0 clears only the bit of set 0. If instead R1 fails, only
R2 is flagged. With every event in set 0 the behaviour is that of release
1.0.

Output lines
------------

Every output value is written as a 32-bit little-endian word, the 24-bit
result sign-extended. A line starts at its line address and is contiguous.

.. list-table::
   :header-rows: 1

   * - mode
     - values per line
     - value ``m`` at
     - line bytes
   * - RF
     - ``N``
     - ``line + 4m``
     - ``4N``
   * - IQ
     - ``ceil(N/D)`` pairs
     - I at ``line + 8m``, Q at ``line + 8m + 4``
     - ``8*ceil(N/D)``

A line is either written or accumulated. A written line replaces memory. For
an accumulated line the block reads the old word and writes
``sat32(old + value)``, as ``arithmetic.rst`` defines it. With CONTROL bit 19
clear, every line of an event with compounding index 0 is written and every
line of an event with any other index accumulates. With bit 19 set, each
beam's MODE word decides for its own line, so the beams of one event can
differ. For example, an event of index 0 whose beams 4 to 7 have MODE 1
writes lines 0 to 3 and accumulates lines 4 to 7.

The DMA cuts each line into segments that end on 2 KiB address boundaries and
at the line end. Each segment is written as one INCR burst of at most 128
beats, so no burst crosses 4 KiB. Strobes are high only on bytes of the line.
Each segment of an accumulated line is first read with one burst of the
same address and length. For example, an RF line of ``N = 999`` at address
``0x1_0000_0700`` has 3,996 bytes and becomes three bursts: 16 beats from
``0x1_0000_0700``, 128 beats from ``0x1_0000_0800`` and 106 beats from
``0x1_0000_1000``. The last beat carries 12 bytes of the line, so its strobes
are ``0x0FFF``.

Eight bursts of 2 KiB in flight cover 480 cycles of bus latency at the full
16 bytes per cycle. Shorter bursts would not (eight 1 KiB bursts carry only
about 15 bytes per cycle at that latency).

Ordering
~~~~~~~~

Descriptor reads and compounding reads share the read channel, and line
writes and status writes share the write channel. Between these clients the
order is free, with three guarantees:

* the status write of an event follows every write response of its lines,
* the write bursts of one beam's line are issued in address order,
* a compounding read or a write burst of a segment is issued only after every
  earlier event has delivered its last output to the DMA, and while no write
  of an earlier event to the same bytes (for a read, to the same 2 KiB block)
  is waiting in the DMA or outstanding on the bus.

The last rule holds for reads and writes alike, for every mode and beam
index. Wherever lines of two events overlap, the later event's read sees the
earlier event's result and its write lands after the earlier event's write
has its response. So memory always ends as if the events had run one after
another. For example, when the last accumulating event of a frame and the
first writing event of the next frame share a line, the new write waits for
the response of the accumulated write and then replaces it. A read compares
whole 2 KiB blocks, so it also waits for an earlier write that shares its
block but not its bytes, which costs time but never changes the result. A
burst compares the 16-byte words of its segment with the words that an
earlier event's segment in the same block covers or may still cover, up to
the end of that line in the block. Bursts of one event leave in the order
their segments are complete, and bursts of different events may leave in
any order that the rule allows.

Events without outputs count as delivered and never hold a later event. An
INVALID or MISSED event, or one aborted before its hand-off, never reaches
the DMA. An event that is aborted or overruns after its hand-off counts as
delivered from the cycle after its drop, and its staged segments are
discarded. Its bursts already on the bus still complete, and a later read
or write of the same block waits for them.

Lines of beams of the same event must not overlap. If they do, the bytes they
share are undefined.

Register map
------------

Registers are 32 bits. Reserved bits read as zero and ignore writes. On a
register, a byte whose strobe is low keeps its value.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - offset
     - name
     - access
     - reset
     - content
   * - 0x000
     - ID
     - RO
     - 0x44570101
     - ``[7:0]`` MINOR version (1), ``[15:8]`` MAJOR version (1),
       ``[31:16]`` block code 0x4457
   * - 0x004
     - BUILD
     - RO
     - 0x20100810 large, 0x10080408 small
     - ``[7:0]`` LANES, ``[15:8]`` UNITS, ``[23:16]`` GROUPS_MAX,
       ``[31:24]`` BEAMS_MAX
   * - 0x008
     - CTRL
     - RW
     - 0
     - ``[0]`` ENABLE, ``[1]`` ABORT (write 1, reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - ``[0]`` RUNNING (enabled and not halted), ``[1]`` HALTED, ``[4:2]``
       LIVE (live events, 0 to 4), ``[5]`` CAPTURING
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt status, bits below
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - ``[4:0]``, one enable per status bit
   * - 0x018
     - RING_BASE_LO
     - RW
     - 0
     - ``[31:11]`` ring base bits 31:11, bits 10:0 read 0
   * - 0x01C
     - RING_BASE_HI
     - RW
     - 0
     - ``[7:0]`` ring base bits 39:32
   * - 0x020
     - RING_SIZE
     - RW
     - 1
     - ``[12:0]`` slots, 1 to 4096
   * - 0x024
     - RING_HEAD
     - RO
     - 0
     - ``[11:0]`` next slot whose status is not written
   * - 0x028
     - RING_TAIL
     - RW
     - 0
     - ``[11:0]`` one past the last valid descriptor
   * - 0x02C
     - FIRE_DEBT
     - RO
     - 0
     - ``[15:0]`` owed fires, saturating at 65,535
   * - 0x040
     - EVENTS_DONE
     - RC
     - 0
     - status records written
   * - 0x044
     - MISSED_FIRES
     - RC
     - 0
     - fires that went into debt
   * - 0x048
     - IGNORED_FIRES
     - RC
     - 0
     - fires ignored while the ring was disabled or halted
   * - 0x04C
     - OVERRUNS
     - RC
     - 0
     - events flagged OVERRUN
   * - 0x050
     - SPREAD_OVERFLOWS
     - RC
     - 0
     - contributions removed for spread
   * - 0x054
     - RANGE_EVENTS
     - RC
     - 0
     - events flagged RANGE
   * - 0x058
     - FRAMING_ERRORS
     - RC
     - 0
     - framing errors
   * - 0x05C
     - BUS_ERRORS
     - RC
     - 0
     - write responses and read bursts with an error
   * - 0x060
     - INVALID_EVENTS
     - RC
     - 0
     - events flagged INVALID
   * - 0x064
     - BANK_BUSY
     - RO
     - 0
     - ``[1:0]``, bit ``b`` set while bank ``b`` is busy
   * - 0x0C000
     - SAT_COUNT[c]
     - RC
     - 0
     - ``[15:0]`` saturations of channel ``c`` at ``0x0C000 + 4c``,
       saturating at 65,535
   * - 0x10000
     - tables
     - RW
     - undefined
     - table windows, below

RC registers are read-only counters that any write clears, whatever its data
and strobes. The counters at 0x040 to 0x060 are 32 bits wide and saturate at
``0xFFFFFFFF``. A counter counts an event within 6 cycles after it happens, so
a read whose access phase starts 6 or more cycles after the event returns it.
The cycle of a counted event is that of its fire, its stream beat or its
error response (the last beat for a read burst), and for EVENTS_DONE,
OVERRUNS, RANGE_EVENTS and INVALID_EVENTS that of the status write's
response. SPREAD_OVERFLOWS holds the spread count of a status record from the
cycle after that write first shows ``m_axi_awvalid``. An event close to a
clearing write may be counted before or after the clear, but never lost or
counted twice.

A write to RING_SIZE sets RING_HEAD and RING_TAIL to 0. RING_BASE_LO,
RING_BASE_HI and RING_SIZE can only be written while the ring is idle
(``CTRL.ENABLE`` clear and ``STATUS.LIVE`` zero).

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - bit
     - name
     - set when
   * - 0
     - EVENT_DONE
     - an event with CONTROL bit 15 completes
   * - 1
     - EVENT_ERROR
     - an event completes with any flag other than DONE, or a status write
       has an error response
   * - 2
     - MISSED_FIRE
     - a counted fire goes into debt
   * - 3
     - RING_HALT
     - a descriptor read has an error response
   * - 4
     - RING_EMPTY
     - a status write brings the head to the tail while ``CTRL.ENABLE`` is set

Writing 1 clears a status bit. When a bit is set and cleared in the same
cycle, it stays set. ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle
later.

Tables
------

Each table has two banks. Bank ``b`` of table ``t`` starts at
``0x10000 + 0x4000*t + 0x2000*b`` and word ``w`` sits at 4 bytes per word
from there. The transmit window (table 6) is the last, at ``0x28000 +
0x2000*b + 4*w``, and nothing is mapped from 0x2C000. The descriptor names
the bank that its event uses for every table. Tables are written and read
only as whole words. Bits outside the fields below are not stored and read as
zero.

.. list-table::
   :header-rows: 1
   :widths: 6 16 22 56

   * - code
     - table
     - words per bank
     - word ``w``
   * - 0
     - element
     - ``4*CHANNELS_MAX``
     - element ``e = w/4``. Word ``4e``: x, ``4e+1``: z, ``4e+2``: aperture
       coordinate, each mm in signed Q7.12 ``[19:0]``. Word ``4e+3``: sine
       ``[15:0]`` and cosine ``[31:16]`` of the element normal, signed Q1.15.
   * - 1
     - apodization window
     - 256
     - ``[15:0]`` unsigned window value, see ``apodization.rst``
   * - 2
     - FIR coefficients
     - 128
     - ``c[phase][tap]`` at ``w = 8*phase + tap``, ``[15:0]`` signed Q1.15
   * - 3
     - IQ FIR
     - 16
     - ``h[w]``, ``[15:0]`` signed Q1.15
   * - 4
     - trims
     - ``CHANNELS_MAX``
     - channel ``w``: offset ``[15:0]`` signed, gain ``[31:16]`` unsigned Q4.12
   * - 5
     - mute map
     - ``CHANNELS_MAX/32``
     - bit ``c mod 32`` of word ``c/32`` set mutes channel ``c``
   * - 6
     - transmit window
     - 256
     - ``[15:0]`` unsigned window value ``win_tx[w]``, see ``apodization.rst``

A bank is *busy* from the fetch of an event that names it until that event's
status write has its response. An APB read or write of a busy bank fails with
PSLVERR and has no effect. Software changes tables for the next events by
writing the bank that no live event uses, and then naming it in the
descriptors that follow. Note that a bank becomes busy only when a descriptor
naming it is fetched, so software must finish writing a bank before it
advances the tail over a descriptor that names it. A write that completes
before the fetch is used by that event.

The saturation counters are not banked and can be read and cleared at any
time. They count only samples stored as capture samples 0 to ``L-1``.

APB accesses
------------

An access may be held with ``s_apb_pready`` low for wait states, and every
access completes within 32 cycles. A register write takes effect at the end of
the cycle in which the access completes. A failed access (``s_apb_pslverr``
high) has no effect and returns zero read data. An access fails in these
cases:

* the address is not mapped (0x030 to 0x03C, 0x068 to 0x0BFFC, a saturation
  counter of channel ``CHANNELS_MAX`` or above up to 0x0FFFC, a table word
  beyond the table size, 0x2C000 and above),
* a write to ID, BUILD, STATUS, RING_HEAD, FIRE_DEBT or BANK_BUSY,
* a table read or write of a busy bank,
* a table write with any strobe low,
* a write to RING_BASE_LO, RING_BASE_HI or RING_SIZE while the ring is not
  idle,
* a write to RING_SIZE of 0 or above 4096,
* a write to RING_TAIL of ``RING_SIZE`` or more,
* a write that sets ``CTRL.ENABLE`` while it is clear and ``STATUS.LIVE`` is
  not zero.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - outcome
   * - refill of a word already overwritten in channel memory
     - The event is aborted and flagged OVERRUN. Its capture ends if it still
       runs, its remaining work is dropped, the line writes already issued
       complete and its status is written. The next event starts clean.
       ``OVERRUNS`` counts it.
   * - tap at or past the captured sample count
     - The sample reads as zero. RANGE is flagged if the pair contributes
       (``arithmetic.rst``), and ``RANGE_EVENTS`` counts the event once.
       Taps before sample 0 read as zero silently.
   * - tap offset above 24 in a pass
     - That pair's contribution to that output is removed. SPREAD is flagged
       and both the status count and ``SPREAD_OVERFLOWS`` count it.
   * - fire with no fetched event while the ring runs
     - Fire debt, MISSED_FIRE interrupt, the next descriptor completes MISSED.
   * - fire while a capture runs
     - The capture ends at once with FIRE_EARLY, and later taps of it read as
       zero and flag RANGE. The fire starts the next event.
   * - fire while the ring is disabled, or halted with no fetched event
     - Ignored, counted in ``IGNORED_FIRES``.
   * - failed event in a compounding set
     - Later events of index above 0 with the same set identifier flagged
       COMPOUND_BROKEN, up to that set's next index-0 event. Lines of the
       failed event undefined.
   * - invalid descriptor
     - Consumes its fire, captures nothing, status INVALID,
       ``INVALID_EVENTS`` counts it.
   * - error response on a descriptor read
     - Ring halts, RING_HALT interrupt, the slot is fetched again after a
       restart. ``BUS_ERRORS`` counts it.
   * - error response on a line write or compounding read
     - The event is flagged BUS_ERROR and completes. The affected segment is
       undefined. ``BUS_ERRORS`` counts it.
   * - error response on a status write
     - The head advances as usual, EVENT_ERROR is set and ``BUS_ERRORS``
       counts it. The record in memory is undefined.
   * - framing error on the stream
     - The beat is dropped, missing samples are stored as zero, the event is
       flagged FRAMING and ``FRAMING_ERRORS`` counts it.
   * - failed APB access
     - PSLVERR, no effect.
   * - software abort
     - Every live event without an issued status write completes with
       ABORTED, and the ring stops.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - requests
     - outcome
   * - APB access to a table bank in use by an event
     - PSLVERR, no effect. The event keeps its table.
   * - APB write to a bank just before a descriptor naming it is fetched
     - The write takes effect and the event uses the new value.
   * - compounding read of bytes that an earlier event writes
     - The read waits until the write has its response, so it returns the
       earlier event's result.
   * - line writes of two events to the same bytes, in any mode and for any
       beam indexes
     - The later event's burst waits until the earlier event's burst has
       its response, so the later event's data land last.
   * - compounding read or line write of an event that follows an INVALID,
       MISSED, aborted or overrun event
     - The earlier event counts as delivered, so the read or write waits
       only for that event's bursts already on the bus and for its staged
       segments until they are discarded.
   * - status write of slot ``i`` and a later fetch of slot ``i`` after the
       ring wraps
     - Software may write a new descriptor into a slot only after the head
       has passed it, and the head moves only after the status write has its
       response. The fetch therefore always follows the status write.
   * - fire in the cycle of an APB write that sets ``CTRL.ENABLE``
     - The fire sees the ring before the write, so it is ignored and counted
       in ``IGNORED_FIRES``.
   * - fire in the cycle of an APB write that aborts or clears ``CTRL.ENABLE``
     - The fire sees the ring before the write and is counted. With an abort,
       the event it binds to then completes ABORTED.
   * - abort while a descriptor fetch is in flight, or in the cycle after
       its last beat
     - The event is live. It completes ABORTED once its fetch ends, with the
       record given in Stop, abort and halt, and the head passes it.
   * - write to ``RING_TAIL`` during a fetch
     - The new tail is used from the next cycle. The order against a fetch in
       flight is free.
