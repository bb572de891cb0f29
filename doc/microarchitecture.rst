Microarchitecture
=================

This chapter fixes the units of Dwight-DAS and the signals between them. The
external behaviour is specified in ``interface.rst`` and every arithmetic step
in ``arithmetic.rst``. Unit internals are left to the unit, but a unit must not
change a signal listed here without changing this page.

Builds
------

One source serves both builds through the top-level parameters ``LANES`` and
``UNITS``. Only the two sets below are legal. Elaboration stops on any other,
because the top instantiates a module that does not exist for an illegal set.

=========================================  ===========  ===========
parameter                                  large        small
=========================================  ===========  ===========
``LANES`` (lanes per unit, channels per    16           8
group)
``UNITS`` (beam units)                     8            4
channel groups, maximum                    16           8
channels, maximum                          256          64
beam passes, maximum                       4            4
beams, maximum                             32           16
square-root units                          8            4
sample stream width                        256 bits     128 bits
channel memory bank                        8,192 x 64   4,096 x 64
DMA staging (2 KiB slots)                  64 slots     32 slots
=========================================  ===========  ===========

Derived sizes come from ``rtl/include/dwd_build.vh``, which is included inside
every module that takes ``LANES`` and ``UNITS``. Fixed widths, descriptor
fields, status flags and codes come from ``rtl/include/dwd_defs.vh``.

Conventions
-----------

There is one clock ``clk`` and one synchronous active-low reset ``rst_n``.
Every control register is reset. RAM contents are not.

Streams between units use valid/ready. A transfer happens in a cycle where
both are high. Once valid is high, the payload holds and valid stays high until
the transfer. A stream marked *valid-only* has no ready and the receiver must
take every beat.

Work belongs to an event, named by its 2-bit *tag*, which is the index of its
entry in the sequencer's event table. Tags are handed out in ring order, so
events reach every unit in tag order modulo 4. Signals that carry a tag are
named ``*_tag``.

A *block* is one (tile, pass, group) step of up to 64 outputs. Blocks of an
event are walked tile, then pass, then group. The context of a block travels
with it as the fields below, packed in this order from bit 0.

=================  =======  ===============================================
field              width    meaning
=================  =======  ===============================================
``tag``            2        event tag
``tile``           8        tile index, outputs ``64*tile`` to ``64*tile+63``
``pass``           2        beam pass, beams ``pass*UNITS + u``
``group``          4        channel group (3 bits used in the small build)
``count``          7        outputs in this block, 1 to 64
``first_group``    1        first group of the pass, the accumulator writes
``last_group``     1        last group of the pass, the buffer is complete
``last_block``     1        last block of the event
``beam_mask``      8        beam units with a beam in this pass (4 used small)
=================  =======  ===============================================

Within a block, outputs are numbered ``index`` 0 to ``count-1``. The output
sample of the line is ``64*tile + index``.

Data path overview
------------------

.. code-block:: text

   s_axis --> ingest --> chmem (banks + arrival tracker) <--refill-- window_bank
                                                                    |  ^   ^
   tx_fire --> seq --(capture)--> ingest                      windows  |   |
                |                                                   v  focus apod
                +--(event)--> focus, apod                     beam_unit x UNITS
                |                                      (lanes, lane_sum, tile_acc)
                |                                                   |
                |                                              iq_demod x UNITS
                |                                                   |
                +<--(descriptors, status)--> axi_master <------- dma
   s_apb --> regs (registers, counters, table bus to every table owner)

Unit list
---------

=========================  =========================================================
module                     job
=========================  =========================================================
``dwd_top``                parameter check, unit wiring
``dwd_seq``                descriptor ring, event table, fire binding, status, events
``dwd_regs``               APB4 slave, registers, counters, interrupt, table bus
``dwd_ingest``             trims, mute, saturation counts, packing, capture window
``dwd_chmem``              banks, write path, refill ports, arrival tracker
``dwd_arrival_tracker``    landed counts, read answers, capture bounds
``dwd_focus``              block walk, anchors, square-root pool, delay steppers
``dwd_apod``               aperture and acceptance tests, window, weights, mask
``dwd_window_bank``        shared windows, prefetch, refills, engine advance
``dwd_beam_unit``          L lanes, lane sum and tile accumulator of one beam unit
``dwd_lane``               tap select, polyphase FIR, apodization multiply
``dwd_lane_sum``           4:2 compressor tree and final add
``dwd_tile_acc``           double-buffered tile accumulator with forwarding
``dwd_coef_table``         FIR coefficient table, two banks, read by every lane
``dwd_iq_demod``           RF scaling or NCO mixing and decimating FIR, per unit
``dwd_dma``                staging slots, segments, compounding, event completion
``dwd_axi_master``         AXI4 master, read and write arbitration, ordering
=========================  =========================================================

Shared leaf modules are ``dwd_ram_sp`` (single-port RAM wrapper),
``dwd_ram_1r1w`` (one read and one write port), ``dwd_fifo``,
``dwd_compressor_4to2`` and ``dwd_sqrt_unit``.

Unit interfaces
---------------

Widths use ``L`` for ``LANES``, ``U`` for ``UNITS``, ``P`` for ``L*U`` (pairs
per cycle), ``G`` for the group index width (4 large, 3 small) and ``B`` for
the beam index width (5 large, 4 small). Arrays of per-lane or per-pair values
are packed with lane ``j`` (or pair ``j*U + u``) at the lowest index first.

Table bus (regs to table owners)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file forwards APB accesses to the tables on one shared bus. It
has checked the access already (bank not in use, address mapped), so an owner
never refuses. An owner answers with ``tbl_ready_*`` high for one cycle, with
read data on its ``tbl_rdata_*`` in the same cycle. Only one access is
outstanding at a time. Owners that decode several tables share one ready.

=====================  ======  ====  ==========================================
signal                 width   dir   meaning
=====================  ======  ====  ==========================================
``tbl_valid``          1       out   access pending, held until ready
``tbl_table``          3       out   table code, ``DWD_TABLE_*``
``tbl_bank``           1       out   bank
``tbl_addr``           11      out   word address within the bank
``tbl_write``          1       out   write (1) or read (0)
``tbl_wdata``          32      out   write data
``tbl_ready_<owner>``  1       in    access done
``tbl_rdata_<owner>``  32      in    read data
=====================  ======  ====  ==========================================

Owners: ``ingest`` (trim, mute and the saturation counters, code 6),
``focus`` (element words 0 and 1), ``apod`` (element words 2 and 3, window),
``coef`` (FIR coefficients), ``iq`` (IQ FIR coefficients).

Sequencer to ingest (capture control)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tx_fire`` goes to both units. The sequencer answers every fire that it
counts with a one-cycle ``cap_valid`` in the next cycle. The ingest delays the
stream by two cycles, so it can apply the context to the group-0 beat that
arrives in the cycle after the fire.

=================  ======  =====================================================
signal             width   meaning
=================  ======  =====================================================
``cap_valid``      1       a counted fire happened in the previous cycle
``cap_start``      1       start a capture with the fields below, else end only
``cap_tag``        2       event of the new capture
``cap_offset``     16      samples from fire to capture sample 0
``cap_length``     16      samples to capture, 1 to 65,535
``cap_groups``     5       active groups, 1 to ``GROUPS_MAX``
``cap_bank``       1       table bank for trims and mute
=================  ======  =====================================================

A counted fire always ends a running capture first. The ingest reports each
capture end to the sequencer and the tracker (below). Fires that the sequencer
ignores (ring stopped) produce no ``cap_valid``.

Ingest to channel memory
~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only. One beat writes one word into every bank, for one group.

=================  ===========  ===============================================
signal             width        meaning
=================  ===========  ===============================================
``wr_valid``       1            words for one group
``wr_group``       G            group
``wr_slot``        9            ring slot, word sequence modulo 512
``wr_data``        64 L         word of lane ``j`` at ``[64j +: 64]``
=================  ===========  ===============================================

Words of one group are written in sequence order without gaps, and every word
of a capture is written, including a zero-padded first and last word. The
sequence number of a group's word counts every word that group has written
since reset.

Capture reports (ingest to tracker and sequencer), valid-only:

===================  =====  =================================================
signal               width  meaning
===================  =====  =================================================
``cap_begin``        1      capture of ``cap_report_tag`` starts, the next word
                            of every group is its word 0
``cap_end``          1      capture of ``cap_report_tag`` ended, after its last
                            word was issued on ``wr_*``
``cap_report_tag``   2      event
``cap_end_samples``  16     samples captured (less than the length after an
                            early fire)
``cap_end_early``    1      ended by a fire
``cap_framing``      1      a beat arrived out of group order during the capture
===================  =====  =================================================

Sample ``s`` of group ``g`` of a capture sits in event word ``(s + phase) >> 2``
at position ``(s + phase) & 3`` (position 0 in bits 15:0), where
``phase = (3 - g) mod 4``. This phase makes group ``g`` complete its words in
sample times congruent to ``g`` modulo 4.

Refill ports (window bank to channel memory)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One request port per lane, valid/ready. The channel memory accepts a request
only when the tracker can answer it (the word has landed, lies outside the
capture, or is overwritten), so a *not yet* word simply waits. The answer comes
valid-only a fixed number of cycles later, in request order per lane.

=================  ======  ====================================================
signal             width   meaning
=================  ======  ====================================================
``rq_valid``       L       request per lane
``rq_ready``       L       accepted per lane
``rq_tag``         2 L     event
``rq_group``       G L     group
``rq_word``        16 L    event word index, signed (negative is before the
                           capture)
``rs_valid``       L       answer per lane
``rs_data``        64 L    word, zero unless arrived
``rs_status``      2 L     ``DWD_RD_ARRIVED``, ``_OUTSIDE`` or ``_OVERWRITTEN``
=================  ======  ====================================================

The tracker also exports, for the first-block hold, ``landed_samples`` (16
bits, samples of the current capture landed in every active group) with
``landed_tag``, and ``capture_open`` (4 bits, one per tag, the capture of that
tag has begun and not ended).

Event to the engine (sequencer to focus and apod)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``evt_valid``, ``evt_ready_focus``, ``evt_ready_apod``, ``evt_tag``. The
sequencer offers each fired event with a capture, in order, and both units take
it in the same cycle (``evt_valid`` falls when both readies are high). Event
parameters are read from the sequencer's event table:

* ``hdr_*``: the header words of the tag on ``*_hdr_tag``, combinational, one
  port per reader (focus, apod, window bank, iq, dma), each ``16 x 32`` bits
  packed with word 0 lowest.
* ``beam_*``: beam entry words 0 to 4 of (``tag``, ``beam``), one cycle after
  the request, one port each for focus and apod.
* ``line_*``: the line address of (``tag``, ``beam``), combinational, for the
  DMA.

Block headers and coefficients (focus and apod to window bank)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each generator sends a block header stream and a per-output stream, both
valid/ready. Focus and apod walk the same blocks in the same order, so the
window bank pairs them one to one.

Focus block header ``fb_*``: block context, ``fb_first_delay`` (``20 P``, the
delay of every pair at output 0 of the block) and ``fb_hold_sample`` (16 bits,
meaningful on the first block of an event: the engine must not start that
block until the capture has landed this many samples or has ended).

Apod block header ``ab_*``: block context and ``ab_active`` (``P`` bits, pair
has a non-zero weight at some output of the block).

Focus per output ``fc_*``: ``fc_delay`` (``20 P``, unsigned, 16 integer and 4
fraction bits, in input samples from capture sample 0), ``fc_last`` (last
output of the block).

Apod per output ``ac_*``: ``ac_weight`` (``16 P``), ``ac_zero`` (``P``),
``ac_last``.

Window bank to beam units
~~~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only, one beat per engine advance, the same beat to every beam unit.

=================  ========  ===================================================
signal             width     meaning
=================  ========  ===================================================
``ln_valid``       1         one output of one block
``ln_context``     --        block context
``ln_index``       6         output index in the block
``ln_last``        1         last output of the block
``ln_window``      512 L     32 samples per lane from the window base, sample
                             ``k`` of lane ``j`` at ``[16(32j+k) +: 16]``
``ln_late``        32 L      per sample, at or past the capture end
``ln_offset``      5 P       tap offset, ``floor(delay) - 3 - base``, per pair
``ln_over``        P         offset above 24 (spread overflow)
``ln_phase``       4 P       delay fraction, per pair
``ln_weight``      16 P      weight, per pair
``ln_zero``        P         zero weight or inactive pair, the lane is gated
=================  ========  ===================================================

The accumulators tell the window bank when a pass may start:
``acc_free`` (``U`` bits, unit ``u`` has a free buffer). A block with
``first_group`` set is not started until every unit in its ``beam_mask`` has a
free buffer.

Beam unit to IQ demodulator, IQ demodulator to DMA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both valid/ready, per unit.

``sm_*`` (tile accumulator drain): ``tag``, ``beam`` (B bits), ``sample``
(14 bits, output sample of the line), ``line_last``, ``data`` (28 bits).

``ot_*`` (to DMA): ``tag``, ``beam``, ``sample`` (14 bits, output sample of
the line after decimation), ``line_last``, ``data`` (64 bits, RF in 31:0; IQ
with I in 31:0 and Q in 63:32), each value a 24-bit result sign-extended to 32.

AXI master clients
~~~~~~~~~~~~~~~~~~

Two read clients (0 descriptors, 1 compounding reads) and two write clients
(0 line writes, 1 status writes). All are valid/ready and answered in order per
client.

Read client: ``rq_valid``, ``rq_ready``, ``rq_addr`` (40), ``rq_len`` (8,
beats minus one), then ``rd_valid``, ``rd_data`` (128), ``rd_last``, ``rd_err``
(valid-only, the client always accepts).

Write client: ``wq_valid``, ``wq_ready``, ``wq_addr``, ``wq_len``, then
``wd_valid``, ``wd_ready``, ``wd_data``, ``wd_strb`` (16), ``wd_last``, and the
answer ``wb_valid``, ``wb_err`` (valid-only).

Event flags and drops
~~~~~~~~~~~~~~~~~~~~~

Units report per-event conditions to the sequencer with valid-only pulses
``flag_valid_<unit>``, ``flag_tag_<unit>`` and ``flag_bits_<unit>``
(``DWD_ST_FLAGS_W`` bits, status flag positions), plus ``spread_count`` pulses
from the beam units. When an event is aborted (overrun or software abort), the
sequencer broadcasts ``drop_valid`` with ``drop_tag`` for one cycle. Every
engine unit then discards the remaining work of that tag. The DMA still
reports ``lines_done`` for it once its issued writes have their responses, and
the sequencer then writes its status.

``lines_done`` (valid-only, with ``lines_done_tag`` and ``lines_done_err``)
tells the sequencer that every line of the event has been written and every
write response received.

Shared leaf modules
-------------------

``dwd_ram_sp #(WIDTH, DEPTH, ADDR_W)``: ports ``clk``, ``en``, ``we``,
``addr``, ``wdata``, ``rdata``. A read (``en`` high, ``we`` low) returns data
in the next cycle and ``rdata`` holds until the next read. A write returns
nothing. The contents are not reset.

``dwd_ram_1r1w #(WIDTH, DEPTH, ADDR_W)``: ports ``clk``, ``rd_en``,
``rd_addr``, ``rd_data``, ``wr_en``, ``wr_addr``, ``wr_data``. Read latency is
one cycle. A read and a write of the same address in one cycle return
undefined data, so callers must forward around it.

``dwd_fifo #(WIDTH, DEPTH, LEVEL_W)``: ports ``clk``, ``rst_n``, ``s_valid``,
``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``, ``level``.
Flop storage, first word falls through, ``s_ready`` low only when full.

``dwd_compressor_4to2 #(WIDTH)``: ports ``in_a``, ``in_b``, ``in_c``, ``in_d``,
``out_sum``, ``out_carry``, combinational, with ``out_sum + out_carry`` equal
to the sum of the four inputs modulo ``2^WIDTH``.

``dwd_sqrt_unit``: owned by the focusing generator, see ``focusing.rst``.
