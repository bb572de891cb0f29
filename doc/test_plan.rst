Test plan
=========

Dwight-DAS is verified at three levels. Unit testbenches drive one unit
through its interfaces from ``microarchitecture.rst`` with bound checkers on.
The top-level testbench drives ``dwd_top`` through its ports and compares
every status record, line word and register answer with the C++ reference
model (``dv/README.rst``). NumPy scripts then measure the accuracy targets
against double-precision geometry and delay-and-sum on phantom data. The model
shares no code with the RTL or with the NumPy scripts, and expected values
never come from the design.

Every test runs on fixed seeds, on both builds where the unit has a build
parameter, from a random register state and with assertions on. A test that
cannot run (missing tool, file or dump, a parse error, a time-out) fails.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test (make target)
     - what it checks
   * - ``seq_*``
     - Ring fetch, fire binding and debt, stop, abort, halt, status order,
       compounding sets, against a behavioural sequencer model.
   * - ``chmem_*``
     - Packing phase, bank write order, arrival tracker answers (arrived,
       outside capture, overwritten), early capture end, odd lengths, and
       framing counts and flags. A directed phase places framing faults in
       the wait for sample time ``O`` (beats out of order, a missing group,
       a repeated group-0 beat, a fire or drop that ends the wait), at
       ``O = 0`` and in the last sample time.
   * - ``focus-study``, ``focus-*``
     - The focusing arithmetic against exact geometry, and the RTL delays
       bit-exact against the study's integer model. ``focus-behind-*`` runs
       a short event from the skin right behind a long one and bounds the
       short event's first header and idle outputs. ``focus-purge-*`` drops
       events while every queue holds their work and takes the tags again.
       ``focus-header-room-*`` runs lines whose last tile holds one-output
       blocks under heavy back pressure, so headers run far ahead of their
       beats.
       ``focus-drop-*`` offers
       the next event on a dropped tag 1 to 93 cycles after drops in the
       hold pass, the first tile's rounds, the second context and a
       consumer stall, and after two drops in a row. ``focus-hold-stalled-*``
       stalls the consumer while a hold pass is pending, and
       ``focus-near-most-*`` bounds the idle outputs of the study's densest
       near block. Every run fails on a hang.
   * - ``focus_convert``
     - The span converter alone, bit-exact against the study's forward
       differences on random, extreme and nearly equal anchor pairs, with
       its latency of nine cycles. ``formal`` compares it stage by stage with
       the converter before retiming, which holds only if five carry-save
       sums that the proof leaves undecided are right (``dv/formal/README.rst``).
   * - ``apod_*``
     - Weights, zero flags and activity masks bit-exact against the
       apodization study's integer model. ``apod_overlap_*`` and
       ``apod_abandon_*`` drop an event while the next one is planned
       behind it. ``apod_reuse_*`` offers the next event on a dropped tag
       in the cycle after the drop and bounds its wait. ``apod_sweep_*``
       drops an event 0 to 28 cycles after the last beam read of its first
       or last row, in models 0 to 2 and in model 3, and the next event
       either takes the tag at once with other beams or is already held
       behind the drop. ``apod_reset_walk_*`` resets the unit for one cycle
       during and after a beam walk. ``apod_short_*`` and
       ``apod_runs_*`` stream runs of short blocks with the consumer always
       ready and fail on any cycle without a weight.
   * - ``window_random_*``, ``window_utilization_*``, ``window_overrun_*``,
       ``window_withdraw_*``, ``window_refill_*``
     - Window base, refills, prefetch and swap, the engine advance, lane
       utilization at the cost limit (also against the channel memory's port
       timing), overrun with drop, and headers and beats withdrawn after a
       drop. ``window_short_*`` runs tiles of 1 to 16 outputs and bounds the
       idle cycles by the channel memory's port timing,
       ``window_dropstart_*`` drops a block in the cycle it starts, and
       ``window_reuse_*`` fires the next event on a dropped tag while
       refill requests of the old one are still held.
   * - ``tile_acc_*``, ``formal`` (tile accumulator)
     - Read-modify-write with forwarding and buffer handover, simulated and
       proved.
   * - ``dma_*``
     - Segments, 2 KiB boundaries, staging, accumulate ordering against
       in-flight writes, event completion. ``dma_drop_reuse_*`` and
       ``dma_drop_in_flight_*`` drop an accumulate event with reads queued or
       on the bus, ``dma_send_hazard_*`` meets a read with its block's write
       in the send register, ``dma_segments_in_step_*`` closes every beam's
       segment in one tile, ``dma_full_rate_*`` fails if the sender idles
       while a burst is ready, and ``dma_half_words_*`` writes lines at 16
       mod 32 and IQ tiles with decimation 3, 5, 6 and 7.
       ``dma_prompt_release_*`` fails if a read leaves more than two cycles,
       or a burst's address more than three, after the write response it
       waited for, or if a later plain event's bursts on other blocks wait
       behind an earlier event's stalled reads. ``dma_backlog_*`` fire
       events back to back on either side of the output rule's burst term
       (W4 below). The testbench also checks its bursts and reads at the
       ports against the ordering rules of ``interface.rst``.
       ``dma_drop_sweep_*`` drops an event 0 to 6 cycles after its last
       output is taken and reuses its tag at once, ``dma_drop_together_*``
       does the same with every unit's last output taken in one cycle,
       ``dma_hold_sweep_*`` completes a later event's segment while the
       earlier burst of the same words is about to start, waits for its
       address or is outstanding, and ``dma_one_word_segments_*`` writes and
       accumulates segments of one word.
   * - ``formal`` (DMA send queues)
     - The write-after-write hold of the send queues, proved by induction at
       two slots under the rules that the rest of the DMA keeps, and a burst
       held and then started behind an earlier event's write, reached as a
       cover (``dv/formal/README.rst``).
   * - ``top_*_small`` (``make test``, on the small build's coverage build),
       ``top_*_large`` (``make test``, on the simulator's builds)
     - The whole block against the model, one case file per scenario, with
       random bus latency and back pressure. Every line word, status record,
       register and counter is compared. ``make coverage`` also runs the
       large build's cases on its coverage build, and ``make
       test-top-checked-large`` runs them on the simulator with every
       checker (outside CI).
   * - ``model_selftest``
     - The model's own arithmetic examples from ``arithmetic.rst``, and
       the framing rules of the sample stream on faulty sample times.
   * - ``phantom-top``, then ``das_reference.py`` (outside CI)
     - RF lines of the phantom cases against double-precision delay-and-sum,
       and point targets, with ``dv/scripts/das_reference.py``.
   * - ``delay_accuracy.py`` on the phantom runs (outside CI)
     - The delays of the phantom cases against exact geometry, and the step
       rule on every delay, with ``dv/scripts/delay_accuracy.py``.
   * - ``coverage_runs``, ``coverage_line``, ``coverage_branch``,
       ``cover_*`` (``make test``, ``make coverage``)
     - Line and branch coverage of the top-level tests under Verilator, 90 %
       on each build measured and on the builds together, and the cover
       points below. ``make test`` measures the small build and ``make
       coverage`` both.
   * - ``top_rate_*`` (``make test-rate``, outside CI)
     - Rated points and design-review points, with the utilization monitor
       (``dwd_perf_monitor``) failing an event below 98 % and giving every
       idle cycle one cause per block. The cases of ``RATE_CI_TESTS`` in
       ``dv/harness/test.mk`` also run in ``make test``:
       ``top_rate_128x8_60``, ``top_rate_short_64x4_60_small``,
       ``top_rate_random_short_small``, the short dense-anchor scans
       (``top_rate_sector_short_*``, ``top_rate_apex_short_*``) and the
       short RTB frames (``top_rtb_rate_short_*``): the linear frames at
       60 MSPS (``top_rtb_rate_short_64x16_60``,
       ``top_rtb_rate_short_32x8_60_small``), the phased frames at 60 MSPS
       (``top_rtb_rate_short_phased_64x16_60``,
       ``top_rtb_rate_short_phased_32x8_60_small``), two events of the large
       linear frame at 30 MSPS (``top_rtb_rate_short_128x16_30``), two events
       of the small phased frame at 30 MSPS
       (``top_rtb_rate_short_phased_64x8_30_small``) and the frame of 16
       short lines on both builds (``top_rtb_rate_short_16x160``).

Accuracy targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - target
     - value
     - measured by
   * - delays equal to exact geometry rounded to 1/16 sample, over pairs
       with a non-zero weight
     - at least 99.9 %
     - ``delay_accuracy.py``, ``focus-study``
   * - largest delay error
     - one step
     - ``delay_accuracy.py``, ``focus-study``
   * - delay step from one output to the next, every pair
     - 0 to 16 sixteenths
     - ``delay_accuracy.py``, the model, ``dwd_focus_checker``
   * - RF against delay-and-sum with the same quantized delays, weights and
       FIR coefficients (reference a)
     - -70 dB RMS
     - ``das_reference.py``
   * - RF against exact delays and ideal band-limited interpolation
       (reference b), echoes centred at or below fs/4
     - -36 dB RMS
     - ``das_reference.py``
   * - point target envelope peak on its own line
     - within one output of its depth
     - ``das_reference.py``

The RMS errors are taken over the outputs of every line at which at least 32
channels have a non-zero weight, relative to the reference's RMS over the
same outputs. Reference (a) differs from the design only by the rounding of
``f`` and ``p`` in ``arithmetic.rst``, about 2 to 3 LSB RMS of the beam sum
for 64 to 128 channels. Its figure in dB therefore depends on the signal
level, and the phantoms set the speckle to -20 dBFS RMS at every channel, as
a front end with time gain control would. Reference (b) includes every pair
with a non-zero weight, so it also shows contributions removed for spread.

A point target passes when the envelope peak of its line lies within one
output of the target's output index and is no more than 1 dB below the
strongest line at that depth. The second condition is loose on purpose,
because lines closer than the lateral resolution see nearly the same peak.
The same check runs on reference (b) to validate the phantom itself.

Phantoms
--------

``dv/scripts/phantom.py`` turns a case file ``dv/tests/cases/phantom_*.case``
into a folder of channel data, tables and descriptors. Each scatterer sends a
Gaussian-modulated pulse that arrives after the transmit plus receive path of
``focusing.rst``, evaluated in double precision by ``dwd_geometry.py`` on the
quantized inputs. The pulse peaks ``DELAY_ADJUST/16`` samples after the fire,
so a scatterer on an output point is in focus at that output. Point targets
sit on the lines and speckle fills the region the lines cover, with speckle
cleared within 2 mm of each point. A focused transmit weights every scatterer
by a simple beam profile around its axis. The FIR table is a least-squares
fractional-delay design from 0 to the echo's -20 dB upper edge, held between
0.2 and 0.35 fs (0.35 fs for the phantoms centred at fs/4).

.. code-block:: sh

   python3 dv/scripts/phantom.py dv/tests/cases/phantom_*.case --out build/phantom
   python3 dv/scripts/delay_accuracy.py build/phantom/phantom_*
   python3 dv/scripts/das_reference.py build/phantom/phantom_*

A phantom folder holds these files. The testbench reads the first four and
writes the last two.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - file
     - content
   * - ``setup.txt``
     - ``key = value`` lines: build, lanes, units, array, transmit, fs in
       MSPS, centre frequency in MHz, events, channels, clipped samples
   * - ``tables.txt``
     - one table word per line: table code, bank, word, value in hex
   * - ``descriptors.txt``
     - one descriptor word per line: event, slot word (header 0 to 31, beam
       ``b`` word ``w`` at ``32 + 8b + w``), value in hex. Lines lie at
       ``0x2_0000_0000 + 0x10_0000 * event + 0x1_0000 * beam``.
   * - ``afe.txt``
     - a header ``channels C samples T fires t0 t1 ...`` and then one line
       per global sample time with ``C`` 14-bit samples. Event ``e`` must be
       fired so that sample time ``t_e`` is its sample time 0.
   * - ``targets.txt``
     - one point target per line: event, beam, output index (fractional)
   * - ``lines.txt``
     - memory dump of every line word: address and 32-bit value in hex
   * - ``delays.txt``
     - the model's delay dump (``dump = 1`` in ``dv/README.rst``)

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - case
     - build
     - geometry
   * - ``phantom_linear_plane_10``
     - large
     - 64 channels, plane wave, 8 lines from output 0, 10 MSPS, 2.5 MHz
   * - ``phantom_linear_plane_steered_60``
     - large
     - 128 channels, plane wave and lines at 15 degrees, 60 MSPS, 12 MHz
   * - ``phantom_linear_focused_20``
     - large
     - 128 channels, three focused transmits, 8 lines each, ``n0 = 40``,
       capture offset 20, 20 MSPS
   * - ``phantom_linear_diverging_10``
     - large
     - 64 channels, diverging wave, 32 lines on four passes, 10 MSPS
   * - ``phantom_phased_focused_60``
     - small
     - 64 channels, focused transmit steered 20 degrees, 60 MSPS, 10 MHz
   * - ``phantom_phased_diverging_10``
     - large
     - 64 channels, diverging wave, 16 sector lines over 40 degrees, 10 MSPS,
       2.5 MHz
   * - ``phantom_convex_focused_30``
     - large
     - 128 channels, radius 50 mm, two focused transmits along the normals,
       ``n0 = 100``, capture offset 50, 30 MSPS
   * - ``phantom_convex_diverging_60``
     - small
     - 64 channels, radius 40 mm, diverging from the centre of curvature,
       60 MSPS, 7.5 MHz

Phantom figures
---------------

``make phantom-top`` runs each phantom folder through the testbench (the large
build without checkers, the small build with every checker), so these figures
score the RTL's lines, which are bit-exact with the model in every case.
Columns (a) and (b) give the RMS error against references (a) and (b) of the
accuracy targets above. Every case has a largest delay error of one step and
no step outside 0 to 16, and 99.980 % of the 11,249,914 counted delays equal
the reference.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - delays equal (%)
     - (a) dB
     - (b) dB
     - points
   * - ``phantom_linear_plane_10``
     - large
     - 99.993
     - -93.2
     - -41.2
     - 6/6
   * - ``phantom_linear_plane_steered_60``
     - large
     - 99.983
     - -81.5
     - -36.3
     - 6/6
   * - ``phantom_linear_focused_20``
     - large
     - 99.985
     - -89.4
     - -40.8
     - 12/12
   * - ``phantom_linear_diverging_10``
     - large
     - 99.976
     - -93.0
     - -44.7
     - 8/8
   * - ``phantom_phased_focused_60``
     - small
     - 99.985
     - -86.0
     - -44.8
     - 4/4
   * - ``phantom_phased_diverging_10``
     - large
     - 99.976
     - -84.8
     - -35.2
     - 8/8
   * - ``phantom_convex_focused_30``
     - large
     - 99.983
     - -83.9
     - -42.5
     - 8/8
   * - ``phantom_convex_diverging_60``
     - small
     - 99.970
     - -83.5
     - -41.7
     - 4/4

``phantom_phased_diverging_10`` misses -36 dB against reference (b). With
``--split`` the script shows that the rounding of delays to 1/16 sample alone
gives -35.9 dB there and the FIR -43.3 dB (see the known issues).

Cover points
------------

The top-level testbench must reach every cover point below on both builds
unless the row names one. ``make coverage`` checks them on both builds, and
``make test`` on the small build only.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - cover point
     - reached by
   * - large and small build
     - every ``top_*`` case without a ``builds`` key
   * - RF and IQ lines, IQ decimation above 1
     - ``top_plane_rf``, ``top_iq_compound``, ``top_random_*``
   * - plane, focused and diverging transmits
     - ``top_plane_rf``, ``top_focused_offaxis``, ``top_random_*``
   * - linear, phased and convex arrays
     - ``top_linear_transmits``, ``top_phased_transmits``,
       ``top_convex_transmits``, ``top_envelope_*``
   * - one to four beam passes
     - ``top_focused_offaxis``, ``top_wide_narrow``, ``top_random_*``
   * - invalid descriptor of every kind
     - ``top_invalid``, ``top_invalid_tx_model`` (transmit model 3)
   * - beam counts of BEAMS_MAX + 1 and 63 in the first descriptors after
       power-up, with the DMA's line lookup never used before
     - ``top_invalid_beams_first``
   * - early fire, RANGE and FIRE_EARLY
     - ``top_early_fire``
   * - capture length not a multiple of 4
     - ``top_early_fire``
   * - missed fire and fire debt
     - ``top_fire_no_event``, ``top_missed_extra``
   * - fire two, three and four cycles after the last beat of a descriptor,
       and three after the last header beat of one without beam entries
     - ``top_fire_after_descriptor_*``, ``top_fire_after_header_3``
   * - fires ignored before enable and while stopped
     - ``top_fires_stopped``
   * - ring stop and restart
     - ``top_fires_stopped``, ``top_abort``
   * - ring wrap
     - ``top_ring_wrap``
   * - software abort
     - ``top_abort``, ``top_abort_after_completion`` (abort next to a
       descriptor fetch), ``seq_*`` (abort inside a held fetch, a sweep of
       aborts from before the commit to the next fetch, abort during the
       last fetch before the tail, and in a fetch that pays a debt or fails,
       and a sweep of aborts from before a status write's hand-off to past
       its first AWVALID with AW held for 40 and 400 cycles)
   * - abort while a descriptor fetch is in flight, between its header and
       beam entries, in the cycle of its last beat and in the cycle after,
       and on the last descriptor before the tail
     - ``top_abort_fetch_held``, ``top_abort_fetch_beams``,
       ``top_abort_fetch_same_cycle``, ``top_abort_fetch_next_cycle``,
       ``top_abort_fetch_tail``
   * - abort next to the status write of an event that has written every
       line, taking effect one cycle before its first AWVALID, in that cycle,
       and after it
     - ``top_edge_abort_status_ahead``, ``top_edge_abort_status_issue``,
       ``top_edge_abort_status_write``
   * - abort while a status write is queued on AW behind a line write of the
       next event, taking effect 100, 10, 3, 2 and 1 cycles before its first
       AWVALID and in that cycle
     - ``top_edge_abort_status_sweep_*``
   * - abort in the first-tile hold pass of an event, with its tag taken
       again by the first event after a fast restart, about 100 cycles after
       the drop, and two such aborts in a row on one tag
     - ``top_abort_hold_pass`` (a few cycles before the pass ends),
       ``top_abort_hold_pass_mid``, ``top_abort_hold_pass_twice``
   * - abort in a hold pass while the event ahead is in the engine, with the
       restart going straight on, or through an invalid or missed event to
       the cut tag
     - ``top_abort_hold_pass_engine``, ``top_abort_hold_pass_invalid``,
       ``top_abort_hold_pass_missed``
   * - drop of a tag in its own hold pass with its evaluations in the pool,
       and with anchor rows, and a drop during another event's hold pass of
       the planner's current event and of an event with work past the planner
     - ``top_abort_hold_pass`` (rows), ``top_abort_hold_pass_mid``,
       ``top_abort_hold_pass_engine`` (work past the planner),
       ``top_overrun_hold_pass`` (current event)
   * - reset in mid-traffic, APB access in the first cycle after reset
     - ``top_reset_mid``
   * - resets of one cycle at power-up and in mid-traffic, with every checker
     - ``top_reset_mid_one_cycle``
   * - overrun and a clean next event
     - ``top_overrun``, ``top_overrun_hold_pass`` (the drop in the next
       event's hold pass, the dropped tag back after two invalid events)
   * - descriptor read, line write and status write errors
     - ``top_bus_errors``
   * - framing error, repeated and missing beat, and one in the wait for
       sample time O
     - ``top_framing``, ``top_framing_wait_swap``
   * - trims, saturation counters and mute
     - ``top_trims_mute``
   * - APB errors, partial strobes and busy banks
     - ``top_apb``
   * - compounding against in-flight writes
     - ``top_compound_inflight``
   * - failed event inside a compounding set
     - ``top_compound_broken`` (INVALID index-0 event), ``seq_*``,
       ``top_rate_compound_overrun`` (OVERRUN inside a set, outside CI),
       ``top_compound_overrun_follow``, ``top_compound_abort_follow``
   * - line addresses at 16 modulo 32 bytes, IQ decimation 3, 5, 6 and 7
     - ``top_line_offset16_rf``, ``top_line_offset16_iq``,
       ``top_line_offset16_boundary``
   * - zero-apodization tile
     - ``top_zero_apod``, ``top_zero_apod_tile``
   * - spread overflow
     - ``top_spread``, ``phantom_linear_plane_steered_60``
   * - short last tile (count not a multiple of 64)
     - ``top_early_fire``, ``top_iq_compound``, ``top_random_*``
   * - back-to-back events at bus latency 480
     - ``top_back_to_back``
   * - wide event followed by a narrow one
     - ``top_wide_narrow``
   * - transmit model 3 event
     - every ``top_rtb_*`` case
   * - model 3 blocks on the near, zone and far branch
     - ``top_rtb_offaxis_zone``, ``top_rtb_zone_in_block``,
       ``top_rtb_two_pass_30``, ``top_rtb_frame_overrun`` (near branch),
       every ``top_rtb_*`` case (zone and far branch)
   * - a model 3 beam without transmit weight over a whole block beside a
       weighted one
     - ``top_rtb_two_pass_30``, ``top_rtb_spread_64x16``, ``top_rtb_smoke``
       and most other ``top_rtb_*`` cases
   * - write and accumulate lines in one event
     - ``top_rtb_short_accumulate``, ``top_rtb_mixed_release``,
       ``top_rtb_smoke`` and most other ``top_rtb_*`` cases
   * - a line write taken right after the response to an earlier write of
       its 2 KiB block
     - ``top_rtb_write_after_write`` (the write of an earlier event), and on
       the small build 23 other cases with writes of one event's own lines
   * - the broken bit of every set identifier in a status record
     - ``top_rtb_sets_four`` (all four), ``top_rtb_sets_interleaved`` (sets
       0 and 1), the ``top_compound_*`` failure cases (set 0)

Rated envelope
--------------

The top-level cases cover the envelope of ``envelope.rst`` at its edges and by
random draws over the whole of it. Each runs in ``make test`` on the builds
named, bit-exact against the model. They set ``rated = 1``, so the testbench
rates every valid event from the model's delays before the run and refuses a
case whose events have left the rating (``dv/README.rst``). They also set
``min_active``, so a case whose lines come out all zero fails.

.. list-table::
   :header-rows: 1
   :widths: 50 38 12

   * - edge of the envelope
     - test
     - builds
   * - phased array steered to -45 and +45 degrees, lines up to 45 degrees
     - ``top_phased_transmits``
     - both
   * - convex array with lines along the element normals
     - ``top_convex_transmits``
     - both
   * - focused, plane and diverging transmits on each array type
     - ``top_linear_transmits``, ``top_phased_transmits``,
       ``top_convex_transmits``
     - both
   * - f-number 0.5 with a 30-degree acceptance angle, f-number 4 with 45
     - ``top_fnumber_edges``
     - both
   * - 60 MSPS at 1,350 m/s, the largest scale (44.4 samples per mm)
     - ``top_fs60_c1350``
     - both
   * - 10 MSPS at 1,700 m/s, the smallest scale (5.9 samples per mm)
     - ``top_fs10_c1700``
     - both
   * - every channel: 256 x 8 beams (large), 64 x 8 beams in two passes
       (small), both at the cost limit at 30 MSPS
     - ``top_channels_max``
     - both
   * - every beam in four passes: 32 (large), 16 (small)
     - ``top_beams_max``
     - both
   * - one line of 16,384 outputs
     - ``top_line_16384``
     - both
   * - IQ decimation 5 to 8, four NCO frequencies
     - ``top_iq_decimation``
     - both
   * - random rated points over the whole envelope
     - ``top_envelope_1`` to ``top_envelope_4``
     - both
   * - random rated points on long lines (2,500 to 4,000 outputs)
     - ``top_envelope_long``
     - both

The random cases draw every parameter the envelope names (``dv/README.rst``),
about one event in twelve as an INVALID cost-rule break. Each case fixes the
AFE rate and the two arrays of its banks.

.. list-table::
   :header-rows: 1

   * - case
     - AFE rate
     - bank 0, bank 1
     - events
     - bus
   * - ``top_envelope_1``
     - 60 MSPS
     - linear, phased
     - 5
     - latency up to 480, 20 % back pressure
   * - ``top_envelope_2``
     - 30 MSPS
     - convex, linear
     - 6 in compounding pairs
     - latency up to 300, 30 %
   * - ``top_envelope_3``
     - 10 MSPS
     - phased, convex
     - 4
     - latency up to 480, 10 %
   * - ``top_envelope_4``
     - 40 MSPS
     - convex, phased
     - 5
     - latency up to 200, 40 %
   * - ``top_envelope_long``
     - 60 MSPS
     - linear, convex
     - 2
     - latency up to 480, 20 %

The 16,384-output line uses one group and one beam at 60 MSPS and a capture
only 56 samples longer than the line, because its run time is set by the
capture. It is still the longest top-level case, at about 150,000 to
160,000 cycles.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - corner case
     - test
   * - a pass whose delay spread exceeds the window is flagged, and its
       outputs carry exactly the contributions the specification keeps
     - ``top_spread`` (SPREAD required, lines bit-exact)
   * - an event ends mid-tile with a table bank swap behind it, and the next
       event uses the new bank from its first output
     - ``top_bank_swap_midtile`` (every table of bank 1 differs)
   * - a compounding read targets a line whose write is still in flight
     - ``top_compound_inflight`` (at least four line reads must follow the
       response of a write to the same bytes within 16 cycles, and frame
       memory takes a write only at its response, so a read that went
       ahead of it would fail the line check)
   * - a short accumulating event whose lines are complete waits for the
       responses to the previous event's writes of the same lines, written
       or accumulated, each in a 2 KiB block of its own
     - ``top_compound_inflight_held`` (the same count of at least four held
       reads, reached on both builds)
   * - an accumulate event overruns, or is aborted, while its read-backs
       wait on a slow bus, and an accumulate event on the same lines follows
       at once
     - ``top_compound_overrun_follow``, ``top_compound_abort_follow``
       (COMPOUND_BROKEN required, every word the follower wrote equal to
       its read-back plus the model's value, the next set exact)
   * - a whole tile has zero apodization
     - ``top_zero_apod_tile`` (zero tiles before and after active ones in
       one line), ``top_zero_apod`` (every tile of an event)
   * - an element enters the aperture from the left inside a block, so at
       the anchor before its entry it lies just beyond the left edge (``Dn``
       a little below -2^18) and the weight must ramp up from ``win[0]``
     - ``top_apod_window_ramp`` (a ramp window, ``win[0] = 0`` and
       ``win[255] = 65535``, one or two such anchors in each of six events)
   * - the same anchors with a window whose ``win[0]`` is neither zero nor
       ``win[255]``
     - ``top_apod_window_random`` (the lines of ``top_apod_window_ramp``
       with a random window)
   * - linear lines steered to plus and minus 45 degrees, where elements
       enter and leave at the right edge of the aperture as well as the left,
       with plane and diverging transmits
     - ``top_apod_window_steered`` (a ramp in bank 0, a falling ramp in
       bank 1, f-numbers 0.5 to 4)
   * - phased and convex sectors with asymmetric windows, the acceptance
       angle cutting elements inside a wide aperture
     - ``top_apod_window_sector`` (a random window and a falling ramp,
       f-numbers 0.5 and 4, acceptance of 20 to 45 degrees)
   * - no minimum aperture from the skin (half-width 0, ``Dn`` shifted up
       by 17 bits), a minimum aperture that holds the edge, and a line at
       ``n0`` = 16,400 whose half-width has 30 bits
     - ``top_apod_window_depth`` (ramps in both directions, the deep edge
       moved across the elements by its drift)
   * - transmit model 3 with an asymmetric transmit window whose outer lines
       reach ``|u| = 1``, banks swapped between events
     - ``top_apod_window_rtb`` (a ramp transmit window in bank 0 and a
       random one in bank 1, linear and phased arrays)
   * - channel memory overruns under output stall, and the next event is
       exact
     - ``top_overrun`` (OVERRUN required)
   * - three INVALID or MISSED events in a row, then an event whose first
       refill comes as early as the design allows
     - ``top_stale_tracker_invalid``, ``top_stale_tracker_missed`` (the
       event that reuses the first tag fires 4,000 cycles after it could,
       with a line from the skin, no capture offset and one group)
   * - the index-0 event of a compounding set is INVALID
     - ``top_compound_broken`` (COMPOUND_BROKEN required on the rest of the
       set, the next set exact)
   * - groups 1 and 2 swapped in sample time 5 of the wait for a capture
       offset of 20 (``G`` = 4, 8 cycles per sample)
     - ``top_framing_wait_swap`` (FRAMING required, ``FRAMING_ERRORS`` 3,
       lines exact, the events around it without FRAMING)
   * - group 2 missing in sample time 5 of the same wait
     - ``top_framing_wait_missing`` (FRAMING required, ``FRAMING_ERRORS`` 2,
       lines exact, the events around it without FRAMING)
   * - a repeated group-0 beat in the wait, which opens the window one
       period earlier, and a missing group-0 beat in the next event
     - ``top_framing_wait_group0`` (FRAMING required on both,
       ``FRAMING_ERRORS`` 4, lines exact)
   * - the first sample time after the fire without its group-0 beat, and
       with groups 1 and 0 swapped
     - ``top_framing_wait_first`` (no FRAMING on the first, FRAMING and
       ``FRAMING_ERRORS`` 3 on the second, lines exact)
   * - group 1 missing, groups 2 and 3 swapped and group 2 repeated in
       sample time ``O-1``, on a bus of 120 to 200 cycles latency
     - ``top_framing_wait_last`` (FRAMING required on all three,
       ``FRAMING_ERRORS`` 6, lines exact)
   * - faults in the single sample time of the wait for ``O`` = 1
     - ``top_framing_wait_offset_one`` (no FRAMING without group 0,
       ``FRAMING_ERRORS`` 4 over the others, lines exact)
   * - faults in the first sample time after the fire with ``O`` = 0, which
       is stored
     - ``top_framing_wait_offset_zero`` (groups the fault left out stored
       as zero, ``FRAMING_ERRORS`` 4, lines exact)
   * - a missing, a swapped and a repeated group-0 beat in the wait of
       events with one group while the AFE sends four
     - ``top_framing_wait_one_group`` (no FRAMING, ``FRAMING_ERRORS`` 0,
       lines exact)
   * - faults on the last groups in the wait at the build's largest group
       count
     - ``top_framing_wait_groups_max`` (FRAMING required,
       ``FRAMING_ERRORS`` 4, lines exact)
   * - the last group of the last stored sample time missing, and the next
       fire before the next group-0 beat
     - ``top_framing_last_sample_fire`` (FIRE_EARLY required, no FRAMING,
       ``FRAMING_ERRORS`` 0)
   * - every fire in the cycle of a group-0 beat, with faults in the next
       sample time
     - ``top_framing_wait_fire_group0`` (FRAMING on the faulty events only,
       ``FRAMING_ERRORS`` 5, lines exact)
   * - a new fire in the wait after a fault in it, once well after the
       fault and once right after it
     - ``top_framing_wait_refire`` (FRAMING and FIRE_EARLY required,
       ``FRAMING_ERRORS`` 4)
   * - an abort in the wait after a missing group, then a restart
     - ``top_framing_wait_abort`` (``FRAMING_ERRORS`` 4 with the 2 before
       the abort, the later events exact)

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - id
     - test
   * - R1
     - ``window_overrun_*``, ``top_overrun``, ``top_rate_steered_lag`` (a
       steered plane wave at the cost limit that completes, one that
       overruns, then a bit-exact event)
   * - R2
     - ``chmem_*``, ``window_utilization_*``, ``top_rate_256x8_30``
   * - R3
     - ``top_back_to_back``, ``top_bank_swap_midtile``, ``seq_*``
   * - R4
     - ``focus-study``, ``focus-*``, ``delay_accuracy.py`` step rule on
       ``phantom_linear_focused_20`` (lines off the transmit axis),
       ``dwd_focus_checker``
   * - R5
     - ``top_rate_16x16_60_small_rf``, ``top_rate_16x16_60_small_iq``
   * - R6
     - ``dma_*``, ``top_compound_inflight``, ``top_iq_compound``
   * - R7
     - ``top_fire_no_event``, ``seq_*``
   * - R8
     - ``seq_*``, ``top_compound_broken``, ``top_rate_compound_overrun``
       (outside CI)
   * - R9
     - ``top_early_fire``, ``chmem_*``, ``window_random_*``
   * - R10
     - ``dma_*``, ``top_wide_narrow``
   * - R11
     - ``delay_accuracy.py`` on every phantom case, ``focus-study``
   * - R12
     - ``dma_*``. Planned: 64 x 16 at 60 MSPS with constant latency 480.
   * - R13
     - Planned: 32 x 24 at 60 MSPS with latency up to 480.
   * - S1
     - ``focus-study``, ``delay_accuracy.py`` on the focused phantoms
   * - S2
     - ``top_fires_stopped``, ``top_abort``, ``seq_*``
   * - S3
     - ``dma_*``, ``top_rate_16x32_60``, ``top_rate_32x32_60`` and
       ``top_rate_32x32_60_accumulate`` (16 bytes per cycle on 2 KiB-aligned
       lines, outside CI), ``top_line_offset16_*``
   * - S4
     - ``window_random_*``, ``top_rate_128x8_60``, ``top_rate_128x8_60_tail``,
       ``top_rate_back_to_back``, ``top_rate_back_to_back_long``
   * - S5
     - ``focus-study`` (with ``--sweep``), ``model_selftest``,
       ``top_near_skin_*`` (pairs either side of the near limit, several
       passes, n0 of 63 and 64), ``delay_accuracy.py`` on the lines from output 0

Retrospective transmit focusing
-------------------------------

Retrospective transmit focusing is verified the way release 1.0 is. The
top-level testbench compares every line word, status record and register
answer with the reference model, which now covers transmit model 3, the
transmit weight and its multiply at the tile drain, transmit window table 6,
per-beam write or accumulate, one broken bit per set identifier and the
validation of model 3 descriptors. Expected values still come only from the
model, written from ``focusing.rst`` "Transmit model 3" and
``apodization.rst`` "Transmit weight".

The case keys of the feature (``focus``, ``zone``, ``tx_slope``,
``lines_per_event``, ``focal_width``, ``line_spacing``, ``line_angle``,
``spacing_growth``, ``per_beam``, ``beam_modes``, ``set``, ``index``,
``tx_window``, ``tx_window1`` and the frame keys ``rtb_frame``,
``rtb_lines``, ``rtb_step``, ``rtb_frames``) are listed in
``dv/README.rst``. A frame steps its events across a set of image lines by
``rtb_step`` lines. Each event's beams are the ``M`` lines of its transmit
beam, with its transmit axis through the middle of them, and a line shared
by several events sits at one address. The first event of the frame that
forms a line writes it and the later ones accumulate, through the MODE word
with CONTROL bit 19 set, and the first event of every frame has compounding
index 0. Directions of model 3 events are rounded so that ``sin^2 + cos^2``
stays at or below ``2^30``.

A case that gives none of these keys gets the stimulus of release 1.0, with
the junk of that release in header words 15 to 27 and in beam word 7. On the
small build ``top_random_1``, ``top_compound_broken`` and
``top_iq_decimation`` print the same log with the model of this feature as
with the model of release 1.0.

``make release-compare`` checks this at the block's ports. It runs every
top-level case of ``make test`` that gives none of these keys, on each build
the case names, on this tree's RTL and on the RTL of release 1.0 with its
maintenance fixes (``RELEASE_REF``), and compares the ``--ports`` records of
the two runs (``dv/README.rst``). It fails on any difference that
``dv/scripts/release_compare.py`` does not list with its reason, sets aside
what the model leaves open for ABORTED and OVERRUN events, and compares two
runs only up to the first fire that the testbench, timing it against the
block's progress, placed on different samples. The cases of
``RELCMP_MENDED`` (``top_apod_window_*`` and ``top_framing_wait_*``) test two
faults of the release that this tree mends, the window position beyond the
left aperture edge and framing in the wait for sample time O. Their runs may
differ only where the release run fails its model check and this tree's run
passes. Of the 246 pairs of runs (129 cases, 120 on the large build and 126
on the small one), 163 differed only in the ID register's minor version, 3
also in open records, and 54 were compared only up to such a fire
(``top_apb`` on both builds up to its first fire). The other 26 are the runs
of the mended cases that differ, each failing on the release.
``top_framing_wait_abort`` is compared only up to its second fire, and its
release runs also fail on the framing count of the mended fault. Every
release run of the other cases failed its model check only on the ID
register and, in ``top_apb``, on the transmit window table.

Checks
~~~~~~

Three keys keep an RTB case from passing on something it was not written
for. The testbench prints, for every model 3 event, how many outputs of
pairs with receive and transmit weight the model's step clamp changed, and
how many (beam, tile) pairs had a transmit weight of zero at all three
anchors.

=====================  =====================================================
key                    the case fails when
=====================  =====================================================
``rtb_clamp_free``     the step clamp changed any such output
``eN.expect_not``      event ``N`` completes with one of the flags named
``min_masked_out``     fewer (beam, tile) pairs than this left the mask
=====================  =====================================================

Model self-test
~~~~~~~~~~~~~~~

``make run-model_selftest`` checks the model of the feature against values
worked out from the specification, not from the model itself.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - check
     - result
   * - model 3 example of ``focusing.rst`` (60 MSPS, 1,350 m/s, focus 30 mm,
       ``Z`` = 7.2 mm, beam 2.25 mm off the axis)
     - ``zf``, ``Zs``, ``sx``, ``du``, ``Kin = 31``, ``Kfar = 52``,
       ``e-``, ``e+`` and both ``VT`` values equal the chapter
   * - transmit weight on the same geometry (16 lines 0.3 mm apart,
       ``k = 1/3``, ``hw_min`` = 0.46 mm, Hann over ``|u|``), worked out by
       hand from the chapter's formulas
     - anchor weights 7,880, 7,880 and 8,131 in tile 31, stepped values
       equal. The beam 2.25 mm off the axis has weight 79 at the skin and
       none in tile 41 (mask)
   * - drain multiply of ``s = -1,000,001`` by 40,000
     - -610,352
   * - model 3 delays of three lines (2.25, 0.45 and 1.05 mm off the axis)
       on 64 channels over 4,096 outputs against the exact reference of
       ``focusing.rst``
     - 786,339 of 786,432 equal (99.988 %), none off by more than one step
   * - sum of the transmit weights of the 16 events that reach one interior
       line of a frame, from 3 mm to ``2 z_f + 20`` mm
     - 0.984 to 1.007
   * - validation: ``M`` of 0 and 33, ``z_f`` or ``Z`` of 0, a direction
       longer than one (8,917, 31,532), ``du`` one step below the
       8-degree limit
     - INVALID, and the same event at the limit is valid
   * - two sets interleaved, set 1 starting with an INVALID event, and an
       index-0 event whose first beam accumulates by its MODE word
     - COMPOUND_BROKEN only on the next event of set 1, and the
       accumulated line equals its initial words plus its twin's values

Cases
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 58 36

   * - id
     - what it checks
     - case
   * - V1
     - Lines off the transmit axis cross the focal zone (linear array,
       60 MSPS, ``Z`` = 3 mm, a line 0.45 mm off the focus). Bit-exact
       lines, and the model's step clamp never acts on a pair with receive
       and transmit weight (``rtb_clamp_free``). Every rated RTB frame sets
       the same key.
     - ``top_rtb_offaxis_zone``, ``top_rate_rtb_*``,
       ``top_rtb_rate_short_*``
   * - V2
     - Sixteen lines 0.3 mm apart in two passes, focus 30 mm at 30 MSPS.
       No SPREAD, and beams without transmit weight over whole tiles leave
       the mask (``min_masked_out``).
     - ``top_rtb_two_pass_30``
   * - V3
     - RTB frames with a MISSED event and with an OVERRUN event in the
       middle. Every event completes, COMPOUND_BROKEN follows on the rest
       of that frame only, and the next frame is exact.
     - ``top_rtb_frame_missed``, ``top_rtb_frame_overrun``
   * - V4
     - RTB events in set 1 interleaved with plane-wave events in set 0, with
       a failure in each set. COMPOUND_BROKEN follows each event's own set.
     - ``top_rtb_sets_interleaved``
   * - V5
     - A frame of short accumulating RF lines (64 outputs at 60 MSPS) and
       then a write-mode frame into the same lines at 480 cycles of
       latency. Every compounding read and write lands in event order.
     - ``top_rtb_short_accumulate``
   * - V6
     - The sum of the transmit weights against depth over the RTB phantoms
       stays within the ripple that ``apodization.rst`` states.
     - ``dv/scripts/rtb_weights.py`` (``make phantom-rtb-weights``)
   * - V7
     - The rated RTB frames meet 98 % lane utilization with no sample lost,
       so the pool and apodization budgets hold.
     - ``top_rate_rtb_*`` (``make test-rate``), ``top_rtb_rate_short_*``
   * -
     - The transmit window bank is swapped between frames, and an APB
       access to the bank in use fails with PSLVERR.
     - ``top_rtb_window_swap``
   * -
     - RTB events back to back with events of release 1.0 (plane, focused
       and diverging, per-beam modes on a plane wave). The release events
       stay exact.
     - ``top_rtb_mixed_release``
   * -
     - RTB in IQ mode with decimation, a zone edge inside a block, an abort
       in the middle of a frame, a phased sector.
     - ``top_rtb_iq``, ``top_rtb_zone_in_block``, ``top_rtb_abort_frame``,
       ``top_rtb_phased``
   * - W1
     - A pass at 60 MSPS with ``Z = z_f`` and without SPREAD, and the same
       event with the recommended ``Z`` and the SPREAD count the model
       gives.
     - ``top_rtb_spread_64x16``, ``top_rtb_spread_flagged``
   * - W4
     - Short lines at the cost limit with 480 cycles of latency, no growing
       backlog.
     - ``top_rtb_rate_short_16x160``
   * -
     - Events fired back to back at the cost limit under 480 cycles of
       latency: 32 lines of 288 and 200 outputs (large) and 16 lines of 144
       and 112 outputs (small), plain and compounding, and 8 compounding
       lines of 136 and 112 outputs (large) where the line chain decides. A
       case fails when the lag grows per event by more than 10 % or 16
       cycles, whichever is more, away from the predicted growth, which is
       none inside the rule. Inside the rule it also fails when the lag
       passes a bound from the rule or an output waits longer than one tile
       pass. Every word is checked.
     - ``dma_backlog_*``
   * -
     - Rated frames, linear and sector, for ``make test-rate``.
     - ``top_rate_rtb_*``, ``top_rtb_rate_short_*``
   * -
     - A short frame of three events on the small build, written to try the
       harness keys before the RTL of the feature existed.
     - ``top_rtb_smoke``

Status
~~~~~~

The model self-test passes, and every RTB case of ``make test`` runs against
the RTL of the feature on both builds. Failing cases are listed in
``known_issues.rst``.
