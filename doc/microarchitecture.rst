Microarchitecture
=================

Dwight-DAS takes the AFE sample streams into a channel memory and runs one
delay-and-sum engine over it. The engine produces one output index per cycle
for ``L`` channels and ``U`` beams at once. A window bank keeps a short window
of every channel, the focusing and apodization generators supply a delay and a
weight for every (channel, beam) pair and output, and ``U`` beam units
interpolate, weight and sum. Each beam unit feeds its own IQ demodulator, and
one DMA writes the lines to frame memory. External behaviour is specified in
``interface.rst`` and the arithmetic in ``arithmetic.rst``. This chapter
describes the units and the signals between them as they are in the RTL.

Builds
------

One source serves both builds through the top-level parameters ``LANES`` and
``UNITS``. Only the two sets below elaborate. ``dwd_top`` instantiates a
module that does not exist for any other set, so elaboration stops there.

======================================  ===============  ===============
quantity                                large            small
======================================  ===============  ===============
``LANES`` (lanes per unit, ``L``)       16               8
``UNITS`` (beam units, ``U``)           8                4
pairs per cycle ``P = L*U``             128              32
channel groups, maximum                 16               8
channels, maximum                       256              64
beams, maximum (4 passes)               32               16
square-root units                       8                4
sample stream width                     256 bits         128 bits
channel memory bank, per lane           8,192 x 64       4,096 x 64
DMA staging slots (2 KiB)               64               32
DMA staging macros (256 x 256)          32               16
======================================  ===============  ===============

Build-derived sizes come from ``rtl/include/dwd_build.vh``, which is included
inside every module that takes ``LANES`` and ``UNITS``. Fixed widths,
descriptor fields, status flags and codes come from
``rtl/include/dwd_defs.vh``.

Conventions
-----------

There is one clock ``clk`` and one synchronous active-low reset ``rst_n``.
Every control register is reset, and RAM contents are not.

Streams between units use valid/ready. A transfer happens in a cycle where
both are high. Once valid is high, the payload holds and valid stays high until
the transfer. The one exception is a drop (below), after which the valid of a
stream carrying the dropped tag can fall without a transfer. A stream marked
*valid-only* has no ready, and the receiver must take every beat.

Work belongs to an event, named by its 2-bit *tag*, which is the index of its
entry in the sequencer's event table. Tags are handed out in ring order, so
events reach every unit in tag order modulo 4. Signals that carry a tag are
named ``*_tag``.

A *block* is one (tile, pass, group) step of up to 64 outputs. The blocks of
an event are walked tile, then pass, then group, with group innermost. The
context of a block travels with it as one 34-bit field (``fb_context``,
``ab_context``, ``ln_context``), packed as below. Within a block, outputs are
numbered ``index`` 0 to ``count-1``, and the output sample of the line is
``64*tile + index``.

=================  ======  =====================================================
field              bits    meaning
=================  ======  =====================================================
``tag``            1:0     event tag
``tile``           9:2     tile index, outputs ``64*tile`` to ``64*tile+63``
``pass``           11:10   beam pass, the beam of unit ``u`` is ``pass*U + u``
``group``          15:12   channel group (bit 15 is 0 in the small build)
``count``          22:16   outputs in this block, 1 to 64
``first_group``    23      group 0 of the pass, the accumulator writes
``last_group``     24      last group of the pass, the buffer is complete
``last_block``     25      last block of the event
``beam_mask``      33:26   unit ``u`` has a beam in this pass (bits 33:30 are 0
                           in the small build)
=================  ======  =====================================================

Widths below use ``L``, ``U`` and ``P`` as above, ``G`` for the group index
width (4 large, 3 small) and ``B`` for the beam index width (5 large, 4 small).
Per-lane and per-pair arrays are packed with lane ``j`` (or pair ``j*U + u``)
lowest. For example, the weight of lane 2 of unit 5 in the large build sits at
``ln_weight[16*(2*8+5) +: 16]``. Per-unit arrays at the top (flags, output
streams) are packed with unit ``u`` lowest.

Data path
---------

.. code-block:: text

                               tx_fire
                                  |
   s_apb --> regs <-----------> seq <------ descriptors, status ------> axi_master <--> m_axi
                                 |  |                                      ^
                           cap_* |  +----- evt_*, headers, beam entries    |
                                 |                |             |          |
                                 v                v             v          |
   s_axis ---------------------> ingest         focus          apod        |
                                 | wr_*           | fb_*, fc_*  | ab_*, ac_*
                                 v                v             v          |
                        chmem (banks,  <--rq_*--  window_bank <-+          |
                        tracker)       --rs_*-->     |                     |
                                                     | ln_*                |
                                   coef_table -->  beam_unit x U           |
                                                     | sm_*                |
                                 iq_fir_table -->  iq_demod x U            |
                                                     | ot_*                |
                                                     v                     |
                                                    dma <------------------+

The table bus from the register file to the table owners, the capture
reports and the flag and drop signals are left out of the drawing.

The sequencer fetches descriptors ahead into a four-entry event table and
binds each fire to the oldest fetched event that has not fired. One cycle after the fire
it sends the capture context to the ingest, which trims, mutes and packs four
samples of a channel into each 64-bit word and writes it to that lane's bank.
A fired event with a capture is offered to the focusing and apodization
generators, which take it in the same cycle and walk its blocks in the same
order. The window bank pairs their block headers, prefetches the windows of
the next two blocks from the channel memory while the current block runs, and
makes the single advance decision of the engine. Every beam unit takes every
beat, and each accumulates its pass over the groups and drains the finished
tile to its IQ demodulator. The DMA packs the samples into 2 KiB staging slots, writes
them out (reading frame memory back first when compounding) and reports the
event complete to the sequencer, which writes the status record.

Units
-----

Every module file in ``rtl/`` is listed here, grouped by unit. Each file holds
one module of the same name.

===========================  ===============  =================================================
module                       unit             job
===========================  ===============  =================================================
``dwd_top``                  top              build check, unit wiring
``dwd_event_fields``         top              registered per-tag copies of header fields
``dwd_regs``                 register file    APB4 slave, ring registers, counters, interrupt,
                                              table bus master
``dwd_seq``                  sequencer        event table, fire binding, engine hand-off,
                                              drops
``dwd_seq_fetch``            sequencer        descriptor fetch and field checks
``dwd_seq_flags``            sequencer        per-tag collection of unit flags and spread counts
``dwd_seq_status``           sequencer        status records, ring head, compounding state
``dwd_ingest``               ingest           capture windowing, framing, capture reports
``dwd_ingest_trim``          ingest           offset and gain trim, mute, saturation counters,
                                              trim and mute tables
``dwd_ingest_pack``          ingest           packing into 64-bit words, per-group word queues
``dwd_chmem``                channel memory   banks and tracker
``dwd_chmem_bank``           channel memory   one lane's single-port bank, write priority, reads
``dwd_arrival_tracker``      channel memory   word sequence per group, refill answers,
                                              ``landed_samples``
``dwd_focus``                focus            element table, event intake, delay buffer,
                                              header FIFO
``dwd_block_planner``        focus            next event's hold pass, block walk, anchor rounds
``dwd_planner_issue``        focus            transmit fields, beam and element terms, pool
                                              issue, hold per tag
``dwd_planner_virtual``      focus            transmit model 3 event fields, zone tiles per beam
``dwd_planner_rows``         focus            anchor rows, row memory, row registers of the block
``dwd_sqrt_pool``            focus            one evaluation pipeline per unit, anchor store,
                                              a converter per unit
``dwd_focus_eval``           focus            one anchor evaluation
``dwd_focus_mult``           focus            signed multiplier, carry-save tree, 6 cycles
``dwd_focus_divider``        focus            pipelined SRT divider, carry-save remainder
``dwd_focus_convert``        focus            anchors to forward differences
``dwd_focus_delay``          focus            side-data delay line
``dwd_tag_fifo``             focus            header queue, whose entries a drop removes by tag
``dwd_delay_stepper``        focus            block control, last-delay RAM, ``P`` pair
                                              steppers
``dwd_delay_pair``           focus            stepper of one pair: span queue, stepping,
                                              rounding, step clamp
``dwd_span_scheduler``       focus            window of two blocks, next span of every pair,
                                              earliest-start pick per converter
``dwd_span_queue``           focus            span queue of one pair, head already stepped
``dwd_near_store``           focus            extensions lent to a unit's near pairs
``dwd_add_select``           focus            carry-select adder of the steppers
``dwd_sqrt_unit``            focus            pipelined integer square root
``dwd_apod``                 apod             event intake, header fields, planner control
``dwd_apod_walk``            apod             row walk into the beam sets, pair walk per block
``dwd_apod_tables``          apod             element words, window table
``dwd_apod_beam``            apod             beam terms of one (unit, anchor) per cycle
``dwd_apod_beam_sets``       apod             two sets of beam terms (current and next row)
``dwd_apod_tx``              apod             transmit weight of one (unit, anchor) per cycle,
                                              transmit window table
``dwd_apod_bit_length``      apod             leading-one position for the normalized reciprocal
``dwd_apod_pair``            apod             plan of one (element, beam) pair per cycle
``dwd_apod_recip``           apod             normalized reciprocal
``dwd_apod_conv``            apod             millimetres to Q.12 sample units
``dwd_apod_stepper``         apod             plan slots, ``ab_*`` headers, weight stepping
``dwd_window_bank``          window bank      header pairing, front stages, advance decision,
                                              overrun flag
``dwd_window_header``        window bank      lane minima of a header, first window of each lane
``dwd_window_prep``          window bank      per lane: window base, step, tap offsets
``dwd_window_lane``          window bank      per lane: active and prefetch windows, refills
``dwd_coef_table``           beam units       FIR coefficients, two banks, shared by all lanes
``dwd_beam_unit``            beam units       ``L`` lanes, lane sum, tile accumulator, flags
``dwd_lane``                 beam units       tap select, polyphase FIR, weight multiply
``dwd_lane_sum``             beam units       4:2 compressor tree and final add
``dwd_compressor_4to2``      beam units       row of 4:2 compressors
``dwd_tile_acc``             beam units       double-buffered tile accumulator, drain
``dwd_drain_weight``         beam units       transmit weight multiply at the drain
``dwd_iq_demod``             IQ               RF scaling or NCO mix and decimating FIR, per unit
``dwd_iq_fir_table``         IQ               IQ FIR coefficients, two banks, shared
``dwd_sine_table``           IQ               cosine and sine ROM (generated)
``dwd_iq_saturate``          IQ               saturation to 24 bits
``dwd_dma``                  DMA              slot allocation, segments, ordering
``dwd_dma_events``           DMA              counts per event, completion, bus error flags
``dwd_dma_pack``             DMA              per-unit packing into 16-byte words
``dwd_dma_stage``            DMA              staging banks, residue registers, sender, compounding add
``dwd_dma_bank``             DMA              one staging bank, its queues and port arbitration
``dwd_dma_queue``            DMA              write queue of a bank with an address match
``dwd_dma_order``            DMA              read-back issue order against pending writes
``dwd_dma_send``             DMA              send queue per event, write-after-write hold,
                                              head choice
``dwd_dma_hazard``           DMA              ordering compares of a read or send head
``dwd_axi_master``           AXI master       two read and two write clients, AXI4 port
``dwd_ram_sp``               shared           single-port RAM wrapper
``dwd_ram_1r1w``             shared           one-read one-write RAM wrapper
``dwd_fifo``                 shared           flop FIFO
===========================  ===============  =================================================

``dwd_sine_table.v`` is generated by ``dv/scripts/gen_sine_table.py``.

Unit interfaces
---------------

The direction column is seen from the unit named first in each heading.

Register file and sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================  =====  ====  =================================================
signal                  width  dir   meaning
======================  =====  ====  =================================================
``ctrl_enable``         1      out   CONTROL.ENABLE
``ctrl_abort``          1      out   one-cycle pulse, abort every live event
``ring_clear``          1      out   one-cycle pulse on a RING_SIZE write, head to 0
``ring_base``           40     out   ring base address, 2 KiB aligned
``ring_size``           13     out   slots, 1 to 4,096
``ring_tail``           12     out   RING_TAIL
``ring_head``           12     in    RING_HEAD
``ring_running``        1      in    enabled and not halted
``ring_halted``         1      in    halted after a descriptor read error
``events_live``         3      in    live events, 0 to 4, a fetch in progress counts
``capturing``           1      in    a capture is running
``fire_debt``           16     in    owed fires, saturating
``bank_busy``           2      in    a live event uses table bank 0 or 1
``irq_set``             5      in    interrupt causes this cycle: event done (0),
                                     event error (1), missed fire (2), ring halt (3),
                                     ring empty (4)
``*_inc``               1      in    counter pulses: ``events_done``, ``missed_fire``,
                                     ``ignored_fire``, ``overrun``, ``range``,
                                     ``invalid``
``spread_add``          20     in    SPREAD_OVERFLOWS increment
======================  =====  ====  =================================================

The register file also counts ``framing_inc`` (the ingest's ``framing_beat``)
and the AXI master's ``bus_error_read`` and ``bus_error_write`` pulses. A
register access takes exactly one wait state.

Table bus (register file to table owners)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file forwards table accesses on one shared bus. It has already
checked them (address mapped, bank not busy, full-word write), so an owner
never refuses. ``tbl_valid`` is held until the owner raises its ready for one
cycle, with read data in the same cycle, and only one access is outstanding.
APB ``PREADY`` waits for that answer. Reads return the stored bits with the
upper bits zero.

=====================  ======  ====  ==========================================
signal                 width   dir   meaning
=====================  ======  ====  ==========================================
``tbl_valid``          1       out   access pending
``tbl_table``          3       out   table code
``tbl_bank``           1       out   bank
``tbl_addr``           11      out   word address within the bank
``tbl_write``          1       out   write (1) or read (0)
``tbl_wdata``          32      out   write data
``tbl_ready_<owner>``  1       in    access done
``tbl_rdata_<owner>``  32      in    read data
=====================  ======  ====  ==========================================

=========================  =============================================  =====================
owner                      tables (code)                                  answer after
=========================  =============================================  =====================
``ingest``                 trim (4), mute (5), saturation counters (7)    1 cycle or more
``focus``                  element words 0 and 1 (0, ``tbl_addr[1]=0``)   1 cycle
``apod``                   element words 2 and 3 (0, ``tbl_addr[1]=1``),  1 cycle or more
                           window (1), transmit window (6)
``coef``                   FIR coefficients (2)                           1 cycle
``iq``                     IQ FIR coefficients (3)                        1 cycle
=========================  =============================================  =====================

Element ``e`` word ``k`` is at ``tbl_addr = 4*e + k``. The apod generator also
stores writes of words 0 and 1 for its own copy but never answers them, and
its element reads wait while its planner streams pairs. Code 7 is not an APB
table. The register file maps the saturation counter of channel ``c`` to
``tbl_table = 7`` (``DWD_TABLE_SATURATION``), bank 0, ``tbl_addr = c``, and a
write clears the counter.

Capture control (sequencer to ingest, channel memory and window bank)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only. The sequencer sends one beat in the cycle after every counted fire
(bound or owed). Ignored fires send nothing.

=================  ======  ====  ================================================
signal             width   dir   meaning
=================  ======  ====  ================================================
``cap_valid``      1       out   a counted fire happened in the previous cycle
``cap_start``      1       out   start a capture with the fields below, else end
                                 the running capture only
``cap_drop``       1       out   the beat answers a drop, not a fire (see below)
``cap_tag``        2       out   event of the new capture
``cap_offset``     16      out   samples from fire to capture sample 0
``cap_length``     16      out   samples to capture, 1 to 65,535
``cap_groups``     5       out   active groups, 1 to 16 (1 to 8 small)
``cap_bank``       1       out   table bank for trims and mute
=================  ======  ====  ================================================

A counted fire always ends a running capture first. The ingest applies the
context from the beat in the cycle after the fire, and beats in the fire cycle
belong to no capture. The window bank uses ``cap_valid`` with ``cap_start`` to
clear the dropped and ended state of ``cap_tag``, and the arrival tracker uses
it to retire the previous capture of that tag (see the refill ports below). The
ingest also has a ``tx_fire`` input, which only its checker watches.

A drop also ends a capture. When the sequencer drops the event whose capture
is running (software abort or OVERRUN), it sends ``cap_valid`` with
``cap_start`` low, ``cap_drop`` high and that event's tag in the same cycle as
``drop_valid``. A fire in that cycle takes the bus instead, since it ends the
capture anyway. The ingest sets ``cap_end_early`` only for a capture that a
beat without ``cap_drop`` ended, so FIRE_EARLY always means a fire.

Ingest to channel memory
~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only. One beat writes one word into every lane's bank, for one group.

=================  ======  ====  ================================================
signal             width   dir   meaning
=================  ======  ====  ================================================
``wr_valid``       1       out   words for one group
``wr_group``       G       out   group
``wr_slot``        9       out   ring slot, the group's word sequence modulo 512
``wr_tag``         2       out   capture the words belong to
``wr_data``        64 L    out   word of lane ``j`` at ``[64j +: 64]``
=================  ======  ====  ================================================

A group's words are written in sequence without gaps, including a zero-padded
first and last word of every capture. The sequence counts every word the group
has written since reset, and the bank address is ``{wr_group, wr_slot}``.
``wr_tag`` lets the last words of one capture drain while the next capture of
another tag already writes.

Sample ``s`` of group ``g`` sits in event word ``(s + phase) >> 2`` at position
``(s + phase) & 3`` (position 0 in bits 15:0), with ``phase = (3 - g) mod 4``.
Group ``g`` therefore completes its words in sample times congruent to ``g``
modulo 4, which spreads the bank writes of the groups. For example, sample 0
of group 1 is at position 2 of word 0.

Capture reports (ingest to channel memory, sequencer and window bank)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only pulses.

=======================  =====  ====  ==============================================
signal                   width  dir   meaning (receivers)
=======================  =====  ====  ==============================================
``cap_begin``            1      out   capture of ``cap_report_tag`` starts, the next
                                      word of every group is its word 0 (chmem, seq)
``cap_end``              1      out   capture ended, its last word was issued on
                                      ``wr_*`` (chmem, seq, window bank)
``cap_report_tag``       2      out   event of ``cap_begin`` or ``cap_end`` (all)
``cap_report_groups``    5      out   active groups, with ``cap_begin`` (chmem)
``cap_end_samples``      16     out   samples captured, with ``cap_end`` (all)
``cap_end_early``        1      out   ended by a fire, with ``cap_end`` (seq)
``cap_framing``          1      out   the capture saw a framing error, with
                                      ``cap_end`` (seq)
``framing_beat``         1      out   one pulse per framing error (regs,
                                      ``framing_inc``)
=======================  =====  ====  ==============================================

Every ``cap_begin`` gets exactly one ``cap_end`` with the same tag. The two
never come in the same cycle. ``cap_end`` can follow the capture's last sample
time by up to about one cycle per active group, while the packing queues
drain. A capture ends after the beat of its last active group in its last
sample time.

Refill ports (window bank to channel memory)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One request port per lane, valid/ready, with a valid-only answer.

===================  ======  ====  ====================================================
signal               width   dir   meaning
===================  ======  ====  ====================================================
``rq_valid``         L       out   request per lane
``rq_ready``         L       in    accepted per lane
``rq_tag``           2 L     out   event
``rq_group``         G L     out   group
``rq_word``          16 L    out   event word index, signed (negative is before the
                                   capture)
``rs_valid``         L       in    answer per lane
``rs_data``          64 L    in    word, zero unless arrived
``rs_status``        2 L     in    ``DWD_RD_ARRIVED``, ``_OUTSIDE`` or
                                   ``_OVERWRITTEN``
``landed_samples``   16      in    every sample below this has landed in every
                                   active group of ``landed_tag``
``landed_tag``       2       in    capture that ``landed_samples`` refers to
===================  ======  ====  ====================================================

The tracker looks a request up in the cycle after it appears and accepts it
only when the answer is final (arrived, outside the capture, or overwritten),
so a word that has not arrived simply waits. At an acceptance it looks up the
next word of the same (tag, group) ahead, and accepts that word in the next
cycle if the lane asks for it. The window bank requests a word
of a tag only once ``landed_samples`` (or the capture end) covers it.

A tag is reused four events later. When the three events in between captured
nothing (INVALID or MISSED), no ``cap_begin`` of another tag comes in between,
and the old capture would still answer for the tag. The tracker therefore
retires a tag's old capture at the capture beat (``cap_valid`` with
``cap_start``) of its new one, not at ``cap_begin``. From the cycle after that
beat, ``landed_samples`` is zero while
``landed_tag`` names the tag, and a refill of the tag waits for the new
capture's word (or is answered outside for a negative word index). The window
bank zeroes its registered copy of ``landed_samples`` in that cycle as well, so
a block of the new event can ask as soon as the sequencer offers it.
``dwd_chmem`` also has a ``capture_open`` output (one bit per tag), which the
top leaves open.

With fewer than four active groups, some group's newest word may hold zero
padding, so ``landed_samples`` leaves each group's newest word out until the
capture ends. It then trails arrival by one word (four samples), and the
first-block hold waits that much longer.

Event hand-off (sequencer to focus, apod and DMA)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ====  ==========================================
signal                 width  dir   meaning
=====================  =====  ====  ==========================================
``evt_valid``          1      out   a fired event with a capture is offered
``evt_tag``            2      out   its tag
``evt_ready_focus``    1      in    focus can take it
``evt_ready_apod``     1      in    apod can take it
=====================  =====  ====  ==========================================

Events are offered in order. The transfer happens when ``evt_valid`` and both
readies are high, and both generators take the event in that cycle. The apod
generator sees ``evt_ready_focus``. It holds one taken event while it plans the
previous one, so ``evt_ready_apod`` is low while an event is held. It is also
low while the offered tag still has work in the apod generator, which after
a drop lasts at most 26 cycles (see ``apodization.rst``). The
focus generator has a single ``evt_ready``, so the top gives it ``evt_valid &&
evt_ready_apod`` as its valid. The DMA gets ``evt_accept`` (the three-way AND)
with ``evt_accept_tag``. After an abort ``evt_valid`` can fall without a
transfer.

Event table reads
~~~~~~~~~~~~~~~~~

The sequencer holds the descriptors of the four tags and serves three kinds of
read port.

A header is 24 words, 768 bits with word 0 lowest (``DWD_HDR_W``). The focus
port is combinational: focus drives a tag and gets the header of that tag.
The sequencer also brings out the whole table (``event_headers``, tag ``t`` at
``[768 t +: 768]``), for the other readers. The window bank reads no header.

===================  =====  ====  ============================================
signal (sequencer)   width  dir   meaning
===================  =====  ====  ============================================
``focus_hdr_tag``    2      in    tag to read
``focus_hdr``        768    out   header words 0 to 23
``event_headers``    3072   out   headers of tags 0 to 3
``<r>_beam_rd``      1      in    beam entry read (focus, apod)
``<r>_beam_tag``     2      in    tag
``<r>_beam_index``   B      in    beam
``<r>_beam_words``   160    out   beam words 0 to 4, one cycle after
                                  ``_beam_rd``, held until the next read
``dma_line_tag``     2      in    tag
``dma_line_beam``    B      in    beam
``dma_line_addr``    40     out   line address, combinational
``dma_line_accumulate``  1  out   the line accumulates, combinational like the
                                  address
===================  =====  ====  ============================================

At the readers the beam ports are ``beam_req``, ``beam_tag``, ``beam_index``,
``beam_words`` (focus) and ``beam_rd_en``, ``beam_rd_tag``, ``beam_rd_beam``,
``beam_rd_data`` (apod).

Event fields
~~~~~~~~~~~~

Most header readers need only a few fields, and they need them in the cycle
in which their own tag arrives. Selecting a 768-bit header from the table by
that tag put the table, a wide multiplexer and the reader's logic on one path,
which failed timing in the large build. So ``dwd_event_fields`` in the top
keeps a registered copy of every field that these readers use, for each tag,
and hands out short per-tag vectors (entry ``t`` at ``[W t +: W]``). Each
reader picks its own tag's entry locally.

The copies follow the table one cycle late. That is safe because of the order
in which the sequencer fills an entry. The fetch writes header beats only into
the entry of ``alloc_tag``, which is never live, and the commit that makes the
entry live comes at least two cycles after its last header beat (the beam
entries, a check cycle and the commit cycle follow). The entry then stays
unchanged until its status record has been written. Every reader names a tag
only between the hand-off (``evt_accept``) and the DMA's ``lines_done``, which
lies inside that live span. ``dwd_top_checker`` asserts each of these steps:
the engine holds only live tags, a live entry never changes, the copies equal
a live entry, a window beat carries a tag that the engine holds, and the
apodization and DMA headers equal the table where they are read.

=======================  =====  ===============================  ==========================
vector                   width  field                            readers
=======================  =====  ===============================  ==========================
``bank_by_tag``          4      CONTROL bank                     coef table, IQ
``iq_by_tag``            4      CONTROL IQ                       IQ
``decimation_by_tag``    12     CONTROL decimation               IQ
``count_by_tag``         56     OUTPUT count (last index)        beam units, IQ
``nco_by_tag``           128    NCO step                         IQ
``gain_by_tag``          64     GAIN, IQ half in IQ mode and     IQ
                                RF half otherwise
``virtual_by_tag``       4      transmit model is 3              beam units (drain)
=======================  =====  ===============================  ==========================

The apodization generator and the DMA keep their 768-bit header inputs, and
only the bits they read are driven, the others are zero. The apodization
header is selected from the copies by the generator's own tag, as before. The
DMA reads its header only in the cycle after the hand-off (it latches the
event's beams, mode and line length there), so its header is registered from
``evt_tag`` and is correct in exactly that cycle, whatever ``hdr_tag`` says in
others.

Block headers and per-output streams (focus and apod to window bank)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each generator sends a block header stream and a per-output stream, all four
valid/ready. For every block there is one header and then ``count`` output
beats, and the last beat carries ``*_last``. Focus and apod walk the same
blocks in the same order, so the window bank pairs their headers and their
beats one to one. Focus headers run up to two blocks ahead of the beats, and
apod headers up to eight.

=====================  ======  ====  =============================================
signal                 width   dir   meaning
=====================  ======  ====  =============================================
``fb_valid``           1       out   focus block header
``fb_ready``           1       in    taken
``fb_context``         34      out   block context
``fb_first_delay``     20 P    out   delay of every pair at output 0, equal to the
                                     block's first ``fc_delay``
``fb_hold_sample``     16      out   first block of an event: samples that must
                                     have landed before it starts, else 0
``fc_valid``           1       out   delays of one output
``fc_ready``           1       in    taken
``fc_delay``           20 P    out   delay per pair, unsigned 16.4, input samples
                                     from capture sample 0
``fc_last``            1       out   last output of the block
``fc_tag``             2       out   event tag of the beat
``ab_valid``           1       out   apod block header
``ab_ready``           1       in    taken
``ab_context``         34      out   block context
``ab_active``          P       out   pair has a non-zero weight at some output of
                                     the block
``ac_valid``           1       out   weights of one output
``ac_ready``           1       in    taken
``ac_weight``          16 P    out   weight per pair
``ac_zero``            P       out   zero flag per pair (exactly when the weight
                                     is 0)
``ac_last``            1       out   last output of the block
``ac_tag``             2       out   event tag of the beat
``ac_tx_weight``       16 U    out   transmit weight of the output, unit ``u`` at
                                     ``[16u +: 16]``, zero unless the event is
                                     model 3
=====================  ======  ====  =============================================

The window bank starts on a header when ``fb_valid`` and ``ab_valid`` are both
high, spends ``U/2`` cycles finding each lane's minimum first delay over its
active pairs (two units per cycle), and then raises ``fb_ready`` and
``ab_ready`` together, in a cycle where both valids are still high (the scan
starts over otherwise). Only the checker compares ``ab_context`` with
``fb_context`` and ``ac_last`` with ``fc_last``.

Window bank to beam units
~~~~~~~~~~~~~~~~~~~~~~~~~

Valid-only. ``ln_valid`` is high in exactly the cycles the engine advances,
and every beam unit gets the same beat.

=================  ========  ====  ==================================================
signal             width     dir   meaning
=================  ========  ====  ==================================================
``ln_valid``       1         out   one output of one block
``ln_context``     34        out   block context
``ln_index``       6         out   output index in the block
``ln_last``        1         out   last output of the block
``ln_window``      512 L     out   32 samples per lane from the window base, sample
                                   ``k`` of lane ``j`` at ``[16(32j+k) +: 16]``
``ln_late``        32 L      out   per sample, at or past the captured sample count
``ln_offset``      5 P       out   tap offset ``floor(delay) - 3 - base``, per pair
``ln_over``        P         out   offset above 24 (spread overflow), per pair
``ln_phase``       4 P       out   delay fraction, per pair
``ln_weight``      16 P      out   weight, per pair
``ln_zero``        P         out   zero weight or inactive pair, the lane is gated
``ln_tx_weight``   16 U      out   transmit weight of the output, per unit
``acc_free``       U         in    unit ``u`` has a free accumulator buffer
=================  ========  ====  ==================================================

Unit ``u`` uses the pairs ``j*U + u`` and ignores a beat whose ``beam_mask``
bit ``u`` is clear. A block with ``first_group`` set claims a buffer in every
unit of its ``beam_mask``, so the window bank starts it only when all of them
show ``acc_free``. ``acc_free`` is registered in the tile accumulator and
shows a claim from the cycle after its beat. The window bank registers it
once more, so after starting such a block it holds the next pass start off
for three decisions.

Two coefficient tables sit beside the engine, with no handshake.

===============  =====  ===================================================
signal           width  meaning
===============  =====  ===================================================
``coef_rows``    2048   FIR bank of the event on ``ln_context``, tap ``k``
                        of phase ``f`` at ``[16(8f+k) +: 16]``, to every
                        beam unit in the same cycle as the beat
``iq_coef``      512    both IQ FIR banks, tap ``k`` of bank ``b`` at
                        ``[16(16b+k) +: 16]``, to every IQ demodulator
===============  =====  ===================================================

Beam unit to IQ demodulator to DMA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both streams are valid/ready, one pair per unit. The tile accumulator drives
``m_sm_*`` and the IQ demodulator takes ``s_sm_*`` and drives ``m_ot_*``. At
the DMA the ``s_ot_*`` ports are packed with unit ``u`` lowest.

====================  ======  ====  =================================================
signal                width   dir   meaning
====================  ======  ====  =================================================
``sm_valid``          1       out   one accumulated output
``sm_ready``          1       in    taken
``sm_tag``            2       out   event
``sm_beam``           B       out   beam, ``pass*U + u``
``sm_sample``         14      out   output sample of the line
``sm_line_last``      1       out   last output of the line
``sm_data``           28      out   beam sum
``ot_valid``          1       out   one output value
``ot_ready``          1       in    taken
``ot_tag``            2       out   event
``ot_beam``           B       out   beam
``ot_sample``         14      out   output sample of the line after decimation
``ot_line_last``      1       out   last output of the line
``ot_data``           64      out   RF in 31:0, or I in 31:0 and Q in 63:32, each a
                                    24-bit value sign-extended to 32
====================  ======  ====  =================================================

AXI master clients
~~~~~~~~~~~~~~~~~~

The master serves read client 0 (sequencer, descriptors), read client 1 (DMA,
compounding reads), write client 0 (DMA, line writes) and write client 1
(sequencer, status writes). Client signals are packed by client index with
client 0 lowest, and answers come in order per client. At the sequencer they
are ``desc_*`` and ``stat_*``, and at the DMA ``m_rq_*``, ``m_rd_*``,
``m_wq_*``, ``m_wd_*`` and ``m_wb_*``.

=====================  =====  ====  ==================================================
signal (master)        width  dir   meaning
=====================  =====  ====  ==================================================
``rq_valid``           2      in    read request
``rq_ready``           2      out   accepted
``rq_addr``            80     in    byte address, 40 bits per client
``rq_len``             16     in    beats minus one, 8 bits per client
``rd_valid``           2      out   read beat for that client (valid-only)
``rd_data``            128    out   read data, shared
``rd_last``            1      out   last beat of the burst, shared
``rd_err``             1      out   error response on this beat, shared
``wq_valid``           2      in    write request
``wq_ready``           2      out   accepted
``wq_addr``            80     in    byte address
``wq_len``             16     in    beats minus one
``wd_valid``           2      in    write beat
``wd_ready``           2      out   taken
``wd_data``            256    in    write data, 128 bits per client
``wd_strb``            32     in    byte strobes, 16 per client
``wd_last``            2      in    last beat of the burst
``wb_valid``           2      out   write response for that client (valid-only)
``wb_err``             1      out   the response was an error, shared
``bus_error_read``     1      out   one pulse per read burst with an error
``bus_error_write``    1      out   one pulse per write response with an error
=====================  =====  ====  ==================================================

Flags, drops and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Units report per-event conditions to the sequencer with valid-only pulses of
``DWD_ST_FLAGS_W`` (11) bits in status flag positions. ``dwd_seq_flags`` sums
the spread counts per tag over two stages and delays every other report to
match, so a ``lines_done`` never overtakes an earlier flag.

===========================  =========  ==========================================
signal (into the sequencer)  width      meaning
===========================  =========  ==========================================
``flag_valid_window``        1          window bank, OVERRUN (a refill came back
                                        overwritten)
``flag_tag_window``          2          its tag
``flag_bits_window``         11         flags
``flag_valid_beam``          U          per unit, RANGE or SPREAD
``flag_tag_beam``            2 U        tags
``flag_bits_beam``           11 U       flags
``spread_count_beam``        16 U       lanes of the beat with ``ln_over`` and
                                        not ``ln_zero``
``flag_valid_dma``           1          DMA, BUS_ERROR on any error response
``flag_tag_dma``             2          its tag
``flag_bits_dma``            11         flags
``lines_done``               1          every line of the event is written and
                                        every write response received
``lines_done_tag``           2          its tag
``lines_done_err``           1          a line write or compounding read of
                                        the event had an error response
===========================  =========  ==========================================

FIRE_EARLY and FRAMING come from the capture reports, and the sequencer sets
the remaining flags itself.

When an event is aborted (software abort or OVERRUN), the sequencer sends
``drop_valid`` with ``drop_tag`` for one cycle, once per tag. An event whose
descriptor fetch was in flight at the abort gets no drop, because no unit has
seen its tag. Its fetch finishes and commits the entry already aborted. Focus, apod, the
window bank, every beam unit, every IQ demodulator and the DMA take it. Each
discards the remaining work of that tag, and from the next cycle the valid of
any stream beat of that tag can fall without a transfer. The window bank marks
the tag dropped until its next fire, sends no ``ln_*`` beat of it after the
drop cycle and consumes its remaining per-output beats without advancing.
Note that a beam unit clears its stages of the tag only in the drop cycle, so
a beat sent one cycle later would reach the tile accumulator after its buffer
was freed. The DMA still
reports ``lines_done`` once the writes it has issued have their responses,
and the sequencer then writes the status.

The status write is handed to the AXI master as soon as the head entry is
complete, but it can then wait behind line writes and a stalled AW channel.
The interface counts a status write as issued from its first
``m_axi_awvalid``, which comes in the cycle after the master's grant, so
``dwd_seq_status`` takes the record from the live entry in that cycle. An
abort that reaches the entry during the wait therefore still sets ABORTED in
the record and in the counters and interrupt bits that follow it. The master
takes write data only after the address handshake, so this never delays the
data beat. For example, with AW held for 400 cycles, an abort write that
completes two cycles before the first ``m_axi_awvalid`` gives ABORTED, and
one that completes a cycle later leaves the event DONE. The bound checker
asserts that the record written equals the head entry in that cycle.

The per-output beats carry their event's tag (``fc_tag``, ``ac_tag``), so the
window bank pairs beats with blocks by tag. After a drop, the generators flush
the dropped event and may withdraw an offered header or beat of it. The window
bank takes and discards any header or beat of a dropped tag, frees its slots,
and takes a header only in a cycle where both generators' valids are high.

In the window bank the dropped mark is registered, so its purge is complete
two cycles after ``drop_valid``. By then both prefetch windows have let go of
the tag's blocks and given their ids back, the active window is retired, and
the front stages hold none of its beats. The bound checker asserts this. A
refill request of the tag that the port has not yet accepted still holds its
register, since the refill port has no withdrawal, and its answer comes back
later. Each lane therefore marks the entries of its refill queue that carry
the dropped tag as dead in the drop cycle, and a dead answer is thrown away.
Without this mark the answer would be written into a new block that has the
same tag and, through the give-back, the same id. That can happen only when
the tag is fired again before the held request is accepted, which the
window testbench's ``window_reuse_*`` cases force by stalling the refill
ports for 12 cycles after each drop and firing the next event on the tag 4
cycles after it. Such a request is then answered from the new capture, and
the lane waits for that word. In the system the sequencer writes the
dropped event's status before it fires the tag again, and a held request of
a landed word is accepted long before, so this wait does not occur there.

Latencies
---------

These are the timings that one unit relies on in another.

=================================================  ==============================================
path                                               timing
=================================================  ==============================================
``tx_fire`` to ``cap_valid``                       1 cycle
word on ``wr_*`` in cycle ``t``                    written in ``t+1``, seen by a refill
                                                   accepted in ``t+1`` or later
refill accepted to ``rs_valid``                    exactly 3 cycles, in order per lane
refill acceptance per lane                         at most one every 2 cycles, never in a cycle
                                                   with ``wr_valid``, never in the cycle after a
                                                   write to the same group
``_beam_rd`` to ``_beam_words``                    1 cycle, held until the next read
focus header and line ports                        combinational
``event_headers`` to the per-tag field vectors     1 cycle
``evt_accept`` to the DMA's header                 1 cycle, valid in that cycle only
table bus access to ready                          1 cycle for focus, coef and iq
APB register access                                exactly one wait state
``ln_*`` beat to tile accumulator                  8 cycles (6 lane stages, 2 sum stages)
claim to ``acc_free``                              visible the cycle after the beat, window
                                                   bank holds off 3 decisions
``s_sm_*`` accepted to ``m_ot_*``                  about 10 cycles, 16-entry output FIFO
``drop_valid`` to withdrawn valids                 the next cycle
=================================================  ==============================================

Memories
--------

RAMs sit behind ``dwd_ram_sp`` and ``dwd_ram_1r1w``. With ``DWD_RAM_MACROS``
defined (synthesis and layout), a wrapper above 4,096 bits is tiled from
ASAP7 macros, and smaller ones stay flops. Sizes are width x depth.

==================  =========================================  ====================  ====================
unit                contents and storage                       large                 small
==================  =========================================  ====================  ====================
channel memory      one bank per lane, 512 words per group,    16 x (64 x 8,192)     8 x (64 x 4,096)
                    ``dwd_ram_sp``
arrival tracker     issued words per group, word-0 sequence    flops                 flops
                    and end per (tag, group)
sequencer           headers of 4 tags, flops                   4 x 512               4 x 512
sequencer           beam words 0 to 4, one copy each for       2 x (160 x 128)       2 x (160 x 64)
                    focus and apod, ``dwd_ram_1r1w``
sequencer           line addresses, flops                      36 x 128              36 x 64
top                 header field copies per tag, flops         4 x 180               4 x 180
ingest              trim words per (bank, lane),               32 x (32 x 16)        16 x (32 x 8)
                    ``dwd_ram_1r1w``
ingest              mute map, two banks, flops                 2 x 256               2 x 64
ingest              saturation counters, flops                 256 x 16              64 x 16
focus               element words 0 and 1 per lane,            16 x (20 x 64)        8 x (20 x 32)
                    ``dwd_ram_sp``
focus               delay buffer, two blocks, with last and    2,563 x 128           643 x 128
                    tag, ``dwd_ram_1r1w``
focus               header queue, ``dwd_tag_fifo``             4 entries             4 entries
focus               anchor store per pool unit, even and odd   8 x 2 x (104 x 256)   4 x 2 x (104 x 128)
                    rounds, ``dwd_ram_1r1w``
focus               anchor rows per block, planner ring, one   981 x 128             269 x 64
                    half per event context
focus               last delay per (group, pass),              2,560 x 64            640 x 32
                    ``dwd_ram_1r1w``
focus               span queue per pair, four spans of 284     128 x 4 x 284         64 x 4 x 284
                    bits, flops
focus               near-span store per unit, four             8 x 4 x 8 x 284       4 x 4 x 8 x 284
                    extensions of eight spans, flops
apod                element words 0 to 2 and 3 (own copy of    3 x (20 x 512),       3 x (20 x 128),
                    0 and 1), ``dwd_ram_1r1w``                 32 x 512              32 x 128
apod                window table, two banks, flops             2 x 256 x 16          2 x 256 x 16
apod                two beam-term sets, eight plan slots,      flops                 flops
                    flops
window bank         per lane an active and two prefetch        16 x 3 x 48           8 x 3 x 48
                    windows of 48 samples, flops               samples               samples
window bank         per lane an 8-entry refill queue           flops                 flops
coefficient table   FIR, two banks of 16 phases x 8 taps,      2 x 128 x 16          2 x 128 x 16
                    flops
IQ FIR table        two banks of 16 taps, flops                2 x 16 x 16           2 x 16 x 16
tile accumulator    two buffers of 64 sums per unit, flops     8 x (28 x 128)        4 x (28 x 128)
IQ demodulator      FIR history per pass for I and Q, output   per unit              per unit
                    FIFO of 16, flops
DMA                 staging, eight banks of new and read-back  8 x (256 x 1,024)     8 x (256 x 512)
                    words, ``dwd_ram_sp``
DMA                 residue per beam, flops                    32 x 128              16 x 128
DMA                 bank queues: 4 new words, 2 read-back      8 banks               8 banks
                    words, 2 reads, 2 returned words, flops
DMA                 slot table and slot FIFO, flops            64 slots              32 slots
==================  =========================================  ====================  ====================

A window holds 48 samples, the 32 samples the lanes see from the window base
plus a refill buffer of four words behind them.

Budgets
-------

Channel memory port
~~~~~~~~~~~~~~~~~~~

Each lane has one single-port bank, and writes take it first. A group writes
one word every four sample times and the stream brings at most one group beat
per cycle, so writes use at most 1/4 of the port. With 48-sample windows,
refills take about 29 words per lane for each 64-output block, about 0.45 of
the port, which includes the prefetch of the next block's window. The packing
phase keeps the groups from completing their words in the same sample time.

The port has room, but the acceptance of refills is the tighter limit. The
arrival tracker looks a request up in the cycle before it accepts it. At an
acceptance it also looks up the next word of the same window, so a lane that
goes on with that word is accepted in the next cycle, and any other request
takes two cycles. No refill is accepted in a write cycle, and a request
looked up in a write cycle to its group waits one more cycle. The window lane
serves the active window first, then the first and the second prefetch
window, and every switch between windows costs the extra cycle. At the cost
limit (``G x P = 8`` at 60 MSPS) the next block's prefetch of 8 or 9 words
therefore fills in late in the block, and its header must be taken soon after
the block before it starts.

Short blocks are where the prefetch matters most. A block of ``c`` outputs
moves its window base by at most ``c - 1`` samples, so each of its windows
covers the samples from the first base to 30 + ``c`` past it. A prefetch
window fetches only the words that hold them, up to its 48 samples, and the
active window goes on only as far as the outputs still to come can reach. For a block of 8
outputs that is 10 or 11 words, and with the lookup of the first word it
keeps a lane's port busy for 11 or 12 cycles, longer than the block itself.
A run of such blocks is therefore bound by the port. We keep it busy by
taking headers two blocks ahead. The window bank takes a header as soon as one
of its two prefetch windows is free, which can be the cycle that a block
starts and frees one, and the second prefetch window moves up into the first
at every block start. A block that is longer than its port time finds its
windows complete when its turn comes.

The window testbench's ``window_short_*`` cases run events of 1 to 16
outputs per block with delays and weights always ready and the memory timed
as the tracker without writes. An event fails if its idle cycles exceed what
its ports force. That is the sum over its blocks after the first of the
slowest lane's port cycles for the block, less the beats of all blocks but
the last (never below zero), plus 6 cycles for the last word's answer (3),
its register, the window level and the registered complete flag. The slowest
lane is taken block by block because a block starts only when every lane
holds its window.

Square-root pool
~~~~~~~~~~~~~~~~

The pool has one evaluation pipeline per beam unit, each taking one new
evaluation per cycle. Every block starts with three rounds at 0, 32 and 64,
each ``L + 1`` cycles (the beam term, then one per lane), 51 cycles large and
27 small, which fits in the 64 cycles of a block. A pair that passes within 16
samples of its element over a block is near and gets dense anchors around its
closest approach. These come in further rounds that evaluate only the lanes
holding a near pair, each unit at its own pair's position, with a new beam
term wherever a unit's position moves between lanes. On the first tile of a
line from the skin the near pairs start at their closest approach, so a block
with ``k`` such lanes costs 63 + 12k cycles (39 + 12k small). The anchor codes
of a tile come from the evaluations at its first output, the hold pass for
tile 0 and each block's round at 64 for the next tile, and the planner keeps
them in a ring of one row per block. An anchor store of 32 rounds per unit
hides the evaluation latency of 94 cycles and lets the planner get through
the next event's first tile while the current event drains.
A converter per unit turns the two anchors of a span into its forward
differences, for a pair of its own unit in every cycle, ahead of the steppers
(below). The planner holds two events. The next
one runs its hold pass in the pool cycles that the current one leaves idle,
and becomes current as soon as the current one has issued its last round.
Every evaluation carries its event tag, so the pool runs on across events.

No result of the pool ever waits for room, because its room is taken before
the evaluation is issued. A round of the current event takes a round of the
anchor store. The codes of a tile go to the half of the row memory that holds
one tile ahead, and the planner never walks further ahead than that. The hold
pass writes only its units' hold maximum, and one hold pass at a time is in
the pool. The hold pass therefore needs no room downstream and takes every
pool cycle that the current event leaves, also while the store and the
steppers are full because the engine is stalled. In
``top_rate_256x8_30_back_to_back`` (short events back to back at 256 x 8 and
30 MSPS) every event's hold pass was out before the event ahead of it had
issued its last round.

The pool discards the results of a dropped tag at the end of its pipelines
and counts the evaluations in flight per tag. Focus takes an event only when
its tag has no evaluation in flight and no entry in the planner's two
contexts, the block queue, the steppers, the header queue or the delay buffer.
This guard is what makes a tag safe to hand out again after a drop, and no
generation bit goes with the tag. A drop empties the planner, the steppers,
the header queue and the delay buffer of the tag at once, so none of this
waits for the engine. The block being planned gets its remaining rounds
closed at one per cycle, because the span scheduler counts rounds. A tag
dropped in its hold pass or its rounds is free again about 100 to 120 cycles
after the drop, one pool latency plus the closing rounds. ``focusing.rst``
gives the details.

Span conversion
~~~~~~~~~~~~~~~

The steppers put out one output per cycle and load a new span at every anchor
of a pair. A normal pair has two spans per block, so a block of 64 outputs
takes ``2L`` conversions per unit (32 large, 16 small). A near pair has up to
20, most of them one to four outputs long around its closest approach.
Conversion therefore runs ahead of the steppers on one converter per unit,
and the results wait in a queue per pair. ``focusing.rst`` gives the order of
conversion, the extensions for near pairs and the drop rule.

The queue depth follows from the conversion loop. From the pop that frees a
queue entry to the result that fills it again takes about 14 cycles (the
claim, the registered key, the pick, the issue, the store read and the
converter), so a pair with spans of one output needs about 14 entries to keep
up, and a normal pair two. On the ``focus-behind`` cases, with an earlier
version of the scheduler and the near store in place, queues of two entries
left 123 idle cycles in the short event (large) and 122 (small), three left 78
and 60, and four 72 and 40. We kept four per pair and lend eight more to each
of up to four near pairs per unit.

We estimated the flops before building it, at about two cells per bit (the
flop and its input multiplexer):

=====================================  ==========  ==========  ===========  ===========
storage                                bits large  bits small  cells large  cells small
=====================================  ==========  ==========  ===========  ===========
two shadows per pair (before)          70,144      35,072
span queues, 4 x 284 bits per pair     145,408     72,704      +290 k       +145 k
near-span store, 4 x 8 x 284 per unit  72,704      36,352      +145 k       +73 k
=====================================  ==========  ==========  ===========  ===========

An entry holds the 274 bits of a span's differences, which must keep every bit
that ``arithmetic.rst`` defines, and its end, tag and dead mark, 284 bits in
all. One RAM per unit cannot serve the queues, since every pair may load a
span in the same cycle, so all of this is flops.

A short block costs its converters as much as a long one: every pair of the
block needs its first span, so a block takes ``L`` conversions per unit even
when it has two outputs. A run of such blocks is paced at about ``L`` cycles a
block (16 large, 8 small) once the conversion lead is used up.

Synthesized alone (``make synth SYN_TOP=dwd_delay_stepper SYN_BUILD=...``),
the steppers with their scheduler, queues and stores come out as follows. The
flops grew by about as much as estimated, the cells by more in the large
build, where the adders that step a span into its queue's head and the
scheduler's picks add to the flops and their multiplexers.

=======  ===========  =======  ======  ===========  =======  =======
build    before       flops    slack   now          flops    slack
=======  ===========  =======  ======  ===========  =======  =======
large    521,072      116,280  +38.3   1,197,100    271,387  +57.2
small    131,492      29,535   +21.1   368,030      86,447   +29.4
=======  ===========  =======  ======  ===========  =======  =======

Cells and flops are counts, slack is in ps at 480 MHz. The steppers' own
recurrence, a 44-bit addition per difference and cycle, set the slack in
both builds, so its adders are split into carry-select halves
(``dwd_add_select``), and a span enters its queue's head already stepped
once (``dwd_span_step``), so no adder sits behind the span start's fan-out.
The new modules alone:

========================  ===========  =======  ===========  =======
module                    large cells  slack    small cells  slack
========================  ===========  =======  ===========  =======
``dwd_span_scheduler``    41,451       +37.3    11,981       +2.5
``dwd_near_store``        32,707       +2.7     33,625       +0.1
``dwd_span_queue``        5,214        +16.5    5,214        +16.5
``dwd_span_step``         1,231        +3.1     1,231        +3.1
``dwd_add_select``        208          +7.3     208          +7.3
========================  ===========  =======  ===========  =======

The per-pair logic (span queue, stepping, rounding and step clamp) sits in
its own module, ``dwd_delay_pair``, so the layout takes the stepper as its
span scheduler, near-span stores and pair steppers, one by one
(``syn/README.rst``). We have not laid them out yet.

Measured lane utilization
~~~~~~~~~~~~~~~~~~~~~~~~~

Every rated case binds three monitors, and ``dv/README.rst`` gives their
rules. The one in the window bank charges every idle engine cycle between an
event's first and last beat to exactly one cause, and to the block of the beat
that ends it. The ones in the block planner and the delay stepper account for
every cycle of each block. The figures below are from ``make test-rate`` on
this tree, whose last table (``dv/scripts/utilization.py blocks``) gives the
idle cycles of every event by class of block and the median block of each
class. One case runs alone as ``make run-<case>_<build>``.

At 98 % an event of 1,032 outputs at 128 x 8 (8,256 beats) may idle for 168
cycles, and one of 128 outputs (1,024 beats) for 20. These are the events of
three tests that miss the target, all from ``make test-rate``. The
random-length cases, which miss it too, come up in the notes below.

======================================  ======  =======  ======  ======  ========  ======  =====================
test                                    events  outputs  util %  delays  prefetch  refill  idle cycles by class
======================================  ======  =======  ======  ======  ========  ======  =====================
``top_rate_128x8_60_tail_large``        0, 1    1,032    95.45   246     142       6       first tile 2,
                                                                                           middle 50, last 342
``top_rate_128x8_60_tail_large``        2       1,032    95.45   282     108       4       first tile 2,
                                                                                           middle 40, last 352
``top_rate_64x4_60_small_tail_small``   0, 1    1,032    95.48   253     133       5       middle 31, last 360
``top_rate_64x4_60_small_tail_small``   2       1,032    95.51   275     110       3       middle 29, last 359
``top_rate_back_to_back_large``         0       128      98.37   2       15        0       first tile 2, last 15
``top_rate_back_to_back_large``         1, 3    256      98.79   2       23        0       first tile 2,
                                                                                           middle 18, last 5
``top_rate_back_to_back_large``         2, 4    128      87.37   104     44        0       first tile 5, near
                                                                                           skin 127, last 16
``top_rate_back_to_back_large``         5       256      99.13   2       16        0       first tile 2,
                                                                                           middle 13, last 3
======================================  ======  =======  ======  ======  ========  ======  =====================

No event of these tests waited for weights, the accumulators or the
first-tile hold. The median blocks of each class, from the same runs, show
where the focusing generator spends its time (the near-skin blocks are in the
first tile). Planner cycles are beam and
element loads, anchor rounds and the hand-off to the steppers. Stepper cycles
are outputs put out, steps past the block's last output, and waits for a span
conversion under way.

===========================  ===============  ====================  ===============  ====================================
block                        engine idle      planner               stepper          test
===========================  ===============  ====================  ===============  ====================================
normal, 64 outputs           0                4 loads, 51 rounds,   64 outputs       ``top_rate_128x8_60_tail_large``
                                              1 hand-off, then 8
                                              waiting
normal, 64 outputs           0                4, 27, 1, then 32     64 outputs       ``top_rate_64x4_60_small_tail_small``
                                              waiting
last tile, 8 outputs         40 delays,       as normal             8 outputs,       ``top_rate_128x8_60_tail_large``
                             14 prefetch                            56 past the end
last tile, 8 outputs         41 delays,       as normal             8 outputs,       ``top_rate_64x4_60_small_tail_small``
                             15 prefetch                            56 past the end
near skin, groups 3 and 4    53 and 46        4 loads, 51 rounds,   64 outputs,      ``top_rate_back_to_back_large``,
                             delays,          30 near-lane rounds,  60 conversion    events 2 and 4
                             14 prefetch      1 hand-off            waits
near skin, groups 3 and 4    0                4, 27 and 30, 1       64 outputs,      ``top_rate_random_small_small``
                                                                    52 conversion
                                                                    waits
===========================  ===============  ====================  ===============  ====================================

The hold pass of every event issues 16 rounds of 17 evaluations in the large
build and 16 of 9 in the small one. On the tree these tables come from, it ran
only once the previous event's last round was issued, for 316 cycles (184
small) before the event's first block. The planner now runs it in a second
event context, in the pool cycles that the current event leaves idle (see
``focusing.rst``).

We read these figures as follows.

* The stepper sets the pace. It takes exactly 64 cycles for a block of 64
  outputs, while the planner is busy for 56 (32 small) and then waits for the
  steppers. In long lines the focusing header reaches the window bank a median
  55 to 69 cycles before the block's first beat (60 to 64 small).
* A last tile of ``c`` outputs still takes the stepper 64 steps, so it costs up
  to ``64 - c`` engine cycles per (pass, group) once the lead is used up. This
  is 342 to 352 of the 394 idle cycles of each large ``_tail`` event and 359 to
  360 of 388 to 391 in the small one. It is also most of the loss in the
  random-length cases, for example 404 of 418 idle cycles in event 3 of
  ``top_rate_random_short_small_small`` (194 outputs, a last tile of 2).
* Each block of 8 outputs also waits 14 or 15 cycles for its window. Its
  focusing header is offered only 24 to 28 cycles before the block's first
  beat, the scan takes 5 (3 small), and the window's 10 or 11 words then take
  about 22 cycles to arrive. Over a last tile that is 98 cycles (107 small),
  against the 168 that a 1,032-output event may lose in all. The window bank takes headers two
  blocks ahead, so once the focusing generator offers the headers of short
  blocks earlier, these waits shrink to what the port forces, as they do in
  ``window_short_*``. The planner's three rounds per block (51 cycles, 27
  small) would come next for a run of short blocks.
* A first-tile block near the skin needs 12 spans. The pool delivered its
  rounds in time (no anchor waits), but with the span controller of that tree
  the stepper waited 60 cycles per block (52 small) for span conversions. The
  waits fell on the span starts between outputs 2 and 32, where spans of 1 to
  8 outputs came faster than the controller converted them through its two
  shadows. The engine sees these waits
  when the focusing lead is short, which happens when an event starts as soon as
  the previous one ends. The planner took an event, and started its 316-cycle
  hold pass, only once the previous event's last round had been issued. In
  ``top_rate_back_to_back_large`` the first-tile headers reached the window
  bank a median 15 cycles before the block's first beat (71 in the ``_tail``
  case), and the near-skin blocks of events 2 and 4 only 29. This cost 123 of
  the 146 idle cycles of those events, and 123 of 370 in event 1 of
  ``top_rate_random_large_large`` (158 outputs).
* With the hold pass in the second event context, the first-tile headers of
  events 2 and 4 of ``top_rate_back_to_back_large`` lead by 45 cycles, and
  those events reach 92.0 % (89.2 % before). What is left is 52 cycles of span
  conversion in each of the two near-skin blocks. The steppers put out one
  output per cycle, as fast as the engine takes them, so they win back a lead
  only while the engine waits, and the event ahead leaves them about 45
  cycles. In ``top_rate_random_large_large`` the short events after
  long ones reach 95.2, 98.9, 96.5 and 96.7 % (89.3, 91.5, 92.7 and 95.1 %
  before). These figures are from ``make run-top_rate_back_to_back_large
  run-top_rate_random_large_large``.
* With span conversion ahead of the steppers (above), the near-skin blocks no
  longer hold the steppers up at these points. ``make
  run-top_rate_back_to_back_large run-top_rate_random_large_large
  run-top_rate_32x32_60_large`` on this tree gives 100.00 % for every event of
  the first, at least 99.88 % for every event of the second, and 99.21 % for
  every event of the third (31 cycles waiting for delays and 32 for prefetch
  per event). ``make run-top_rate_random_short_small_small`` still
  misses the target in event 3 (194 outputs, a last tile of 2-output blocks),
  at 96.76 % with 6 cycles waiting for delays and 46 for prefetch. The tables
  above are from the older tree and were not run again.
* A block queue of eight entries instead of four, tried once on
  ``top_rate_128x8_60_tail_large``, let the planner and the steppers run
  through the last tile ahead of the engine (the header queue filled) and
  left every idle cycle of that case as it was. The delays waits of its last
  tile therefore do not come from the focusing generator's lead, and the
  queue stays at four.
* With the lead restored, as in ``top_rate_back_to_back_long`` (whose events
  are spaced by their captures), an event of 128 outputs idles for 17 cycles:
  2 for delays in the block right after the near-skin blocks, and 15 for one
  prefetch in the second tile. That is within its budget of 20.

Line length
^^^^^^^^^^^

The rated cases run lines of 1,024 outputs (512 at 256 x 8 and 30 MSPS).
``make test-rate-sweep`` runs each named rated point again with lines of 64,
96, 128, 192, 256, 384, 512 and 768 outputs and everything else as in its
case. Each line gets the start hold that its case's rule gives for that length
(the start lag of the line plus one tile, rounded up to 8), so short lines hold
less. The sweep reports, for each point, the shortest length from which every
longer one meets 98 % in all three events. The figures of this tree are in the
measured results of ``README.md``.

DMA staging
~~~~~~~~~~~

Staging holds 64 slots (32 small) of 2 KiB. A slot holds one segment of a
line, ending on a 2 KiB address boundary, and goes out as one burst once
complete. In accumulate mode the slot first reads its bytes back from frame
memory, and the sender adds the old words to the new ones as it writes. A
read-back waits until every earlier event has delivered its last output to
staging and no staged or outstanding write of an earlier event touches the
same 2 KiB block.

The memory is eight banks of 256-bit words. Each bank is a ``dwd_ram_sp`` of
1,024 words (512 small), which the wrapper builds from four (two) 256 x 256
one-port macros. A slot has 64 new words and 64 read-back words. Word ``w`` of
slot ``s`` lies in bank ``(w + r) mod 8`` at address ``{0, s, w[5:3]}``, and
its read-back word in bank ``(w + r + 4) mod 8`` at ``{1, s, w[5:3]}``, where
``r`` is the low three bits of the slot's beam. The rotation spreads beam
units that drain in step over different banks, and the offset of four puts a
word's two halves of a compounding add in different banks, so the sender can
ask for both in one cycle.

The macros have no write mask, so we write whole words only. A 16-byte word
that falls in the lower half of a 256-bit word waits in its beam's residue
register and is written together with the upper half when the same beam's
next word comes. A lower half that ends its line is written at once, with
zeros above it. A segment that starts in an upper half writes whatever the
residue holds below it, which is harmless because its burst starts above.
After a drop the residue is simply left behind. Lines at 16 mod 32 bytes
start in an upper half, and IQ tiles with decimation 3, 5, 6 or 7 end in a
lower half. For example, with ``D = 3`` the first tile of a line has 22 IQ
outputs (176 bytes, five and a half words), and its last half waits while the
other passes drain. Read-back beats are paired the same way in one register,
because read bursts arrive one after another.

Each bank has a queue of four new words, two read-back words and two send
reads. Read-back words take the port first, because the read data channel
cannot be stalled, then send reads, then new words. A send read waits while a
queued write holds its address, so it never overtakes the word it reads.
A whole new word is registered on its way to its bank, and stage B goes on
only while every bank's new-word queue has room for two words (the registered
one and its own). That is coarser than looking at the word's own bank, but it
keeps the bank select off stage B's ready path, and at the full rate no word
waits either way.

The sender turns a burst into word requests, one per cycle, which is twice
the bus rate. It may have two words outstanding in each bank, counted until
it takes them from the bank's return queue, and a ticket FIFO of 16 keeps the
request order, so words come back in order even though the banks answer at
different times. A taken word is summed with its read-back word with 32-bit
saturation in accumulate mode, and the whole 256-bit result is registered
before it is split into one or two beats and queued for the AXI master. This
keeps the half select away from the adders, and the add ends at a register
instead of in the beat FIFO. The first beat of a burst leaves seven cycles
after the burst starts. The next burst may start in the cycle that the last
word of the current one is requested, so the bus stays busy across short
segments. A slot is freed when the sender takes its last word, which is after
every read of that slot has been served.

At the full bus rate in accumulate mode the DMA moves 16 bytes per cycle each
way, which takes these shares of the bank ports:

===================================  ====================  ==================
access                               words per cycle       share of one
                                     (all banks)           bank's port
===================================  ====================  ==================
new words written                    1/2                   1/16
read-back words written              1/2                   1/16
new words read by the sender         1/2                   1/16
read-back words read by the sender   1/2                   1/16
total                                2                     1/4
===================================  ====================  ==================

Without compounding the share is 1/8. Bursts of work on one bank are absorbed
by the queues. In ``make run-dma_full_rate_large run-dma_full_rate_small``
(two accumulate events of 32 or 16 beams, lines of 2,048 outputs, the units
offering a word every cycle, 480 cycles of bus latency) no new word waits for
a bank queue and the sender is never idle while a burst is ready.

Words reach staging through two stages. Stage A holds the picked word and
drives ``line_tag`` and ``line_beam`` from its register. The sequencer's line
address comes back in the same cycle and is registered as it is, so the
lookup ends at a flop. Stage B adds the word offset, finds the beam's open
slot and writes the word. To keep the 36-bit sum off stage B's ready path,
the slot's block is compared with the sum before its carries are resolved.
A sum equals a block exactly when every bit agrees with the carry that the
block implies. The last word of a block is found where the offset's low
seven bits are the complement of the line's.

Stage B does not queue a slot that its word completes. The slot, its tag,
block and word range go into push registers (``send_push_reg`` and the
``send_*_reg`` beside it), and the slot enters its event's send queue in the
next cycle, which keeps the beam's slot lookup and the hazard compare against
every slot out of the same cycle. The wait changes nothing at the ports but
the time a burst may start. Only a queued slot is sent or discarded, and a
complete slot is never freed by a drop, so a slot in the push registers stays
allocated and its event stays open. A drop in the cycle that completes the
slot, or in the next, lets the slot into the queue, where it is discarded.

The read queue's head is copied into a register together with its block, tag
and word range, and the hazard scan of that block against every slot, the
send register and the outstanding writes is registered too. The read request
(``m_rq_*``) therefore leaves from registers. A read can go out at the
earliest in the second cycle that its slot spends in the head register, two
cycles later than a read taken straight from the queue would. The
registered hazard is one cycle old, which is safe because a hazard never
appears for a head that is already waiting. An earlier event adds a slot only
before it has delivered, and that event's open delivery already holds the
read. A write moves from its slot to the send register and on to the table
of outstanding writes, and in every cycle at least one of them shows it.

Retrospective transmit focusing
-------------------------------

Transmit model 3, the transmit weight, per-beam compounding and compounding
sets add logic to five units and leave the engine's schedule alone. This
section says where each piece sits.

Sequencer and register file (retrospective transmit focusing)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dwd_seq_fetch`` feeds TX_DIRECTION (header beat 1) and each beam direction
(first beat of its entry) into a two-stage check. Stage one registers four
16 x 16 products (``sin^2``, ``cos^2`` and the two with the transmit
direction), stage two adds and compares them, and a sticky flag cleared while
the fetch is idle collects earlier beams. The commit still comes two cycles
after the last beat. Each beam's write or accumulate is settled at the fetch
and kept beside its line address, so ``dma_line_accumulate`` is a table read
like ``dma_line_addr``. ``dwd_seq_status`` keeps four broken bits and updates
only the bit of the completing event's set. The register file forwards table 6
(0x28000 to 0x2BFFC) like the other tables, and the saturation counters moved
from table bus code 6 to code 7 (the ingest row of the owner table changes).

Transmit model 3 in the focusing generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Model 3 lives in ``dwd_planner_virtual`` (under ``dwd_planner_issue``) and in
the pool's beam-term registers. At intake four pipelined multipliers scale
``z_f`` and ``Z`` and form ``fx`` and ``fz``, ready 20 cycles later, and
``zf << 11`` is folded into the tag's event constant. Each context keeps
``-fx`` and ``-fz``, which the evaluation adds beside the scaled position as a
start offset (0 for every other evaluation).

The hold pass first loads each pass's beams and issues two probes per unit
(``w(n0)`` and ``du``, as ``g`` with ``k = u``), 11 cycles at least from pass
to pass. A probe pair that is back starts a restoring search per unit and
edge, 9 cycles, saturating at 511 and held to the tile count. ``Kin`` and
``Kfar`` go into 9-bit registers per (pass, unit), 32 places per context,
copied at the hand-off. The hold pass then returns to pass 0, and each pass
issues its two offset evaluations per unit once its search is done, then its
hold rounds. The pool unit keeps ``e-`` and ``e+`` in 36-bit registers per
(tag, pass), and in-order pipelines of one latency put them in place before
any beam term of that pass leaves.

Beam terms carry a 2-bit branch code per unit and the pass. The code comes
from ``tile_reg`` against ``Kin`` and ``Kfar``, or from tile 0 in the hold
pass. Zone terms are plane terms with ``k = u``, near and far terms evaluate
``|P - F|`` with ``k = d_b``. Probes and offsets are hold evaluations and take
no store round. A model 3 block costs what a model 1 block costs, and the hold
pass waits about 130 cycles more (505 against 376 cycles to the first header
for four passes small, 679 against 555 large).

Transmit weight (apodization generator)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In transmit model 3 every beam gets a transmit weight at the three anchors
of a block. ``dwd_apod_tx`` sits beside the beam pipeline in
``dwd_apod_beam_sets`` and takes the same (unit, anchor) items, one per
cycle, only for model 3 events. It forms the point relative to the focus,
takes ``w`` and ``h`` as its projections on the transmit direction and its
normal, and works out the capped width and one reciprocal of its own, which
gives the window position and the spacing factor. One read of table 6 (two
256 x 16 RAMs, even and odd entries) gives both neighbours of a position.
The pipeline is 33 stages, 18 more than the beam terms, and clears items of
a dropped tag at every stage because it outlasts the discard window. Both
pipelines take their items from registers at the input of the beam sets,
which also hold the beam's table word, so the sequencer's table read ends at
a flop.

A model 3 beam set becomes ready with its last transmit weight, so the first
weight of a model 3 event comes 18 cycles later (76 small, 112 large, from
``make run-apod_rtb_small run-apod_rtb_large``). Sets of models 0 to 2 never
wait for it. A beam whose three anchor weights are zero reads as absent from
the set, so its pairs are inactive. The stepper steps the three weights per
unit like a pair weight onto ``ac_tx_weight``.
The focusing pool evaluates no transmit reciprocal (W5). ``dwd_apod`` alone
synthesizes to 386,250 cells at +8.7 ps (small, release RTL 326,707) and
637,310 cells at +23.3 ps (large). Table 6 stays in flops (8,192 of the
14,086 new registers of the small build).

Transmit weight in the beam units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The apodization generator sends one transmit weight per beam unit with each
per-output beat (``ac_tx_weight``, unit ``u`` at ``[16u +: 16]``). The window
bank registers it with the lane weights at the offset stage and at the
advance, so ``ln_tx_weight`` reaches the beam units with its ``ln_*`` beat.
Each unit carries its 16 bits (``tx_weight``) through the eight lane and sum
stages in data registers beside the control word. The tile accumulator keeps
a weight store of 128 x 16 flops beside the sums, written only by the first
group of a pass, and drains the weight with the sum (``m_sm_tx_weight``).

``dwd_drain_weight`` sits between the drain register and the IQ
demodulator. Its first stage forms the partial products of the upper and
lower 14 bits of the sum, and its second adds them with 2^15, shifts by 16
and picks the weighted or the plain sum by ``virtual_by_tag``. Every event
passes both stages, so ``sm_*`` is two cycles later than in release 1.0 and
the drain keeps one output per cycle. A skid register at the input takes a
beat while the stages are held, so the accumulator's ready comes from a flop
and not from the IQ demodulator, at the cost of one idle cycle after a stall.
A drop clears the skid and both stages in its cycle. Per unit this adds
2,048 flops of store, 128 of weight pipeline and about 230 in the drain
stages, and the window bank adds 32U.

Line modes and write ordering in the DMA
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer answers each line lookup with ``line_accumulate`` beside
``line_addr``. Stage B registers it with the address, and a slot takes its
read-back from it when allocated, so beams of one event can write and
accumulate side by side. The event bookkeeping no longer reads the
compounding index.

Complete slots wait in ``dwd_dma_send``, in one queue per tag.
``dwd_dma_hazard`` holds the compares that used to sit in the read-back issue:
an earlier event that has not delivered, or an earlier event's slot, send
register or outstanding burst in the same 2 KiB block and word range. A slot's
range runs from its first word to its line's end in the block, and a read
gives the whole block, so reads wait exactly as before. The read head uses one
copy, the four send heads use four, each registered, and a fifth takes the
hazard of a slot as it leaves the push registers, against the slot table of
that cycle. The slot is already complete then, and a hazard never appears for
a complete slot (see "DMA staging"), so the result is kept with the queue
entry. An entry queued clear may start as soon as it heads its queue, two
cycles after stage B wrote its last word, and any other head starts at the
earliest in its second cycle at the head. The oldest head that may start is
taken, and a dropped event's head is discarded first. An event waits only for
earlier events and never sits behind a later one, so the oldest open event
always drains, provided its outputs still find free slots (as for the
compounding read). An event's bursts now count from their start rather than
from their address acceptance, so an event no longer completes with its last
burst still in the send register.

Shared leaf modules
-------------------

``dwd_ram_sp #(WIDTH, DEPTH, ADDR_W)`` has ports ``clk``, ``en``, ``we``,
``addr``, ``wdata`` and ``rdata``. A read (``en`` high, ``we`` low) returns
data in the next cycle, and ``rdata`` holds until the next read. The contents
are not reset. For synthesis and layout an array above 4,096 bits is tiled
from the platform's one-port macros: 256-bit words from 256 x 256 macros,
others from 2,048 x 39 or 256 x 32 macros.

``dwd_ram_1r1w #(WIDTH, DEPTH, ADDR_W)`` has ports ``clk``, ``rd_en``,
``rd_addr``, ``rd_data``, ``wr_en``, ``wr_addr`` and ``wr_data``, with a read
latency of one cycle. A read and a write of the same address in one cycle
return undefined data, so callers must forward around it.

``dwd_fifo #(WIDTH, DEPTH, LEVEL_W)`` has ports ``clk``, ``rst_n``,
``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data`` and
``level``. It is built from flops, the first word falls through, and
``s_ready`` is low only when full.

``dwd_compressor_4to2 #(WIDTH)`` has inputs ``in_a`` to ``in_d`` and outputs
``out_sum`` and ``out_carry``. It is combinational, and ``out_sum +
out_carry`` equals the sum of the four inputs modulo ``2^WIDTH``.

``dwd_sqrt_unit #(IN_W)`` has ports ``clk``, ``radicand`` (``IN_W`` bits) and
``root`` (``IN_W/2`` bits, the floor of the square root), with a latency of
``IN_W/2 + 1`` cycles and a new radicand every cycle.
