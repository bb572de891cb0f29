Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan and the requirements added S1 to S5. A review
of the staging change added D1 to D4, a reading of the RTL and of the
interface added C1 to C9, the rated-throughput measurements and the sign-off
runs added T1 to T3 and X1 to X5, and a review of span conversion ahead of
the steppers and of tag reuse after a drop added E1 to E4. A review of the
misses left at release added X6, X7 and C10. Each row
gives the failing case, its severity, the fix now in the design (or the reason
for none) and the test or run that covers it. The ``top_rate_*`` cases run in
``make test-rate``, outside CI because of their run time, and their results
are in ``known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - 128 channels x 8 beams at 60 MSPS (the cost limit), a 45-degree plane
       wave on straight lines and 16,384 outputs. Delays advance 0.854 samples
       per output while the engine spends one sample period per output, so the
       lag reaches about 2,050 samples and the event overruns without any
       output stall.
     - high
     - None is possible within 2,048 samples per channel at the cost limit.
       ``envelope.rst`` states the channel memory lag bound as part of the
       rating and names the conflict between the block's own figures.
     - ``window_overrun_*`` (overrun reported, the event's blocks dropped),
       ``top_iq_cost_limit_overrun`` (an overrun, then the next event
       bit-exact), ``top_rate_steered_lag`` (a steered event inside the
       bound and one beyond it).
   * - R2
     - 256 channels x 8 beams at 30 MSPS. All 16 groups complete their words
       in the same sample time, so a bank takes 16 writes in a row and the
       window has no read-ahead left. Lanes reach 87 to 89 % busy and the event
       overruns.
     - high
     - Group ``g`` completes its words in sample times congruent to ``g``
       modulo 4 (a per-group packing phase), and each lane has a refill buffer
       of a few words behind its window.
     - ``chmem_*`` (write order and landing), ``window_refill_*``
       (utilization against the channel memory's port timing, at least 98 %),
       ``top_rate_256x8_30``.
   * - R3
     - Back-to-back events. The third event is fetched into the entry that the
       first still needs for its IQ settings, line addresses and status slot.
     - high
     - An event table of four entries indexed by the event tag, each freed
       only after its status write.
     - ``seq_*`` (ring with fetch-ahead and wrap), ``top_back_to_back``,
       ``top_bank_swap_midtile`` (events that end mid-tile, back to back on
       banks whose tables all differ), ``top_rate_back_to_back``.
   * - R4
     - Focused transmit at 30 mm with a beam 1.05 mm off axis. The
       virtual-source model jumps 82 samples at the focal depth, and a new
       tile's anchor can step back or jump past a clamped stepper.
     - high
     - A continuous focused model (see S1), a per-(group, pass) RAM that
       carries each pair's last delay across tiles, and a clamp of every step
       to 0 to 16 sixteenths, the first step of a block included.
     - ``focus-study`` (focused lines off axis), ``focus-large``,
       ``focus-small``; the delay invariant in ``dwd_focus_checker``.
   * - R5
     - Small build, 16 channels x 16 beams at 60 MSPS in RF. Each beam unit
       must drain 1/2 sample per cycle, twice the figure the plan gave, so an
       IQ unit sized from it holds every pass.
     - medium
     - Demand stated per build. RF runs at one sample per cycle and IQ at
       twice the build's own demand (4 taps per cycle large, 8 small).
     - ``top_rate_16x16_60_small_rf``, ``top_rate_16x16_60_small_iq``.
   * - R6
     - Compounding events k and k+1 on the same lines with 128 outputs. Event
       k+1 reads its segments while k's writes are still in the engine or in
       staging, so it adds onto the old sum and angle k is lost with clean
       status.
     - high
     - A compounding read is issued only after every earlier event has
       delivered its last output to staging, and is held while a staged or
       outstanding write of an earlier event touches the same 2 KiB block.
     - ``dma_large``, ``dma_small``, ``dma_large_slow`` (accumulate events on
       the lines of the events just before them, bus latency up to 480),
       ``top_compound_inflight`` (sets of three 128-output events at a
       constant latency of 480, reads seen waiting on write responses).
   * - R7
     - A fire arrives while no event is fetched. It is dropped, and from then
       on every descriptor is applied to the next transmit with clean status.
     - high
     - Each fire binds to the oldest fetched event. A fire that finds none is
       owed to the next descriptor, which is consumed with status MISSED.
     - ``seq_*`` (two fires on an empty ring, then three descriptors).
   * - R8
     - The index-0 event of a compounding set is INVALID or aborts, so later
       accumulate events add onto last frame's data and report clean.
     - high
     - Later events of the set are flagged COMPOUND_BROKEN up to the next
       index 0. A failed event's lines are undefined.
     - ``seq_*`` (INVALID inside a compounding set),
       ``top_compound_broken`` (INVALID index-0 event, COMPOUND_BROKEN on
       the rest of the set, next set bit-exact),
       ``top_rate_compound_overrun`` (OVERRUN inside a set, next set
       bit-exact).
   * - R9
     - A fire arrives 42 samples into a capture whose first tile needs sample
       100. The first-tile hold never releases, the packed samples 40 and 41
       never land, and the engine hangs.
     - high
     - The hold also releases when the capture ends. At the end the partly
       packed word is written with zero padding, and the tracker knows the
       exact end, so taps past it read as zero and flag RANGE.
     - ``chmem_*`` (early fires, odd lengths, no wait after a capture ends),
       ``window_random_*``, ``top_early_fire`` (RANGE and FIRE_EARLY
       checked).
   * - R10
     - A 32-beam event followed by an 8-beam event. Staging divided per event
       is repartitioned while the first event's segments wait for the bus.
     - high
     - Staging is a pool of slots tagged by event and beam, each freed when
       its burst's data has gone out.
     - ``dma_*`` (full-width event then an 8-beam event, latency up to 480).
   * - R11
     - Three anchors per 64-output block with quadratic stepping: 0.19 % to
       0.65 % of delays wrong, worst 15 steps.
     - high
     - Anchors return the distance with two derivatives and steppers follow a
       quintic Hermite polynomial in forward differences. The numerical study
       fixed order, spacing and widths.
     - ``focus-study`` (table in ``focusing.rst``).
   * - R12
     - 64 channels x 16 beams at 60 MSPS in RF needs 8 bytes per cycle. Small
       bursts at 480 cycles of latency and line addresses just past 4 KiB
       boundaries fall below it.
     - high
     - Segments end on 2 KiB boundaries (see S3), with 64 KiB of staging
       in the large build.
     - ``dma_*`` (unaligned lines, burst size and 4 KiB checks),
       ``top_rate_64x16_60`` (constant latency 480).
   * - R13
     - 32 channels x 24 beams at 60 MSPS in RF meets the cost rule and needs
       12 bytes per cycle, which the plan's 8-byte rule excluded.
     - high
     - The DMA is built for the whole bus. Only points above 16 bytes per
       cycle are outside the rating.
     - ``top_rate_32x24_60``.
   * - S1
     - Any join of the two virtual-source branches has a mean slope above one
       sample per output on a beam that misses the focus, so the clamp leaves
       the delay up to 42 steps short and never recovers it.
     - high
     - The focused transmit distance is the projection of the point on the
       transmit axis, continuous with slope at most 1, in the hardware and in
       the double-precision reference alike.
     - ``focus-study`` (focused lines off axis, none off by more than a step).
   * - S2
     - Fires after an abort (or a descriptor read error, or before the first
       ring start) become fire debt, so after a restart every transmit is
       beamformed with the descriptor of a later event.
     - high
     - Fires count only while the ring is enabled. Others are ignored and
       counted, and the debt is cleared at every ring start.
     - ``seq_*`` (fires while stopped, restart, IGNORED_FIRES and FIRE_DEBT
       checked).
   * - S3
     - Eight 1 KiB bursts at 480 cycles of latency carry 15.1 bytes per cycle,
       below the 16 that 16 channels x 32 beams at 60 MSPS in RF need.
     - high
     - Segments end on 2 KiB boundaries (bursts of up to 128 beats), which
       carry 26.9 bytes per cycle at that latency.
     - ``dma_*`` (bursts up to 128 beats, none crossing 4 KiB),
       ``top_rate_16x32_60``.
   * - S4
     - 128 channels x 8 beams at 60 MSPS, f-number 0.5, lines from the skin.
       While the aperture grows, each tile needs data further ahead than the
       first-tile hold covered, so lanes wait in every tile and are busy only
       93.5 % of the time.
     - high
     - The descriptor's hold field lets software hold the first block for the
       whole line's start lag, on top of the hardware's own first-tile need.
     - ``window_random_*`` (hold released by landing or by capture end),
       ``top_rate_128x8_60`` (the same point, three events back to back,
       below 98 %, see the known issues).
   * - S5
     - Anchors 32 outputs apart near the skin: a line from depth 0 at 10 MSPS
       with an element 2 sample lengths off the beam origin is 5 steps off at
       output 16, and the pool has no room for more anchors.
     - high
     - A pair that comes within 16 samples of its element over a tile,
       decided per pair and tile from its closest approach, gets dense
       anchors around that point (see C5).
     - ``focus-study`` (near-skin rows and the ``--sweep`` of n0),
       ``model_selftest`` and the ``top_near_skin_*`` cases.

   * - D1
     - 32 channels x 32 beams at 60 MSPS in RF (16 bytes per cycle) with
       480 cycles of latency. A burst holds an outstanding slot for the
       latency plus its own beats, so 1 KiB bursts carry 15 bytes per cycle
       and the engine is throttled.
     - high
     - Segments end on 2 KiB boundaries (128-beat bursts, 27 bytes per
       cycle).
     - ``dma_*``, ``top_rate_16x32_60``, ``top_rate_32x32_60`` (lines
       bit-exact, no sample lost, lanes below the 98 % floor, see the known
       issues).
   * - D2
     - The same point with lines on 1 KiB-aligned addresses. All 32 beams
       close a segment within about one tile, and 51 slots are needed
       against 40.
     - high
     - Twice as many slots as beams (64 large, 32 small), each with its
       read-back area.
     - ``dma_segments_in_step_*`` (every beam closes a segment in one tile,
       no wait for a slot), ``top_rate_32x32_60`` (2 KiB-aligned lines).
   * - D3
     - The same point in accumulate mode with 256-bit single-port macros.
       Send reads, read-back writes and new-word writes need 2 accesses per
       cycle on average and 2.5 at peak on two banks.
     - high
     - Every slot's words, new and read-back, are spread over eight banks by
       word index with a rotation per beam, with a short queue per bank.
     - ``dma_full_rate_*`` (fails if the sender idles while a burst is
       ready), ``top_rate_32x32_60_accumulate``.
   * - D4
     - Line address 16 mod 32, or IQ with decimation 3, 5, 6 or 7. A tile
       ends in the middle of a 256-bit word, and with no write mask the
       second half wipes the first.
     - high
     - A residue register per beam holds a half word until the same beam
       fills it, the line ends or the event is dropped, so only whole words
       are written.
     - ``dma_half_words_*``, ``top_line_offset16_rf``,
       ``top_line_offset16_iq``, ``top_line_boundary``.
   * - C1
     - A software abort while a descriptor fetch is in flight cancelled the
       fetch and left the head at that slot, which later ran with a clean
       status.
     - high
     - The fetch runs to its end and the entry is committed aborted, so the
       slot completes ABORTED with fire number 0 and the head passes it.
     - ``seq_*`` (abort in a held fetch, a sweep of the abort cycle, the last
       descriptor before the tail), ``top_abort_fetch_*``,
       ``top_abort_after_completion``.
   * - C2
     - A compounding read slot freed by a drop while its read was queued
       could be allocated again under its old read-queue entry, so the new
       event's sum missed its partial data. A read out on the bus at the drop
       kept its slot forever and the event never completed.
     - high
     - A dropped slot stays allocated until its queue entry is skipped or its
       read lands.
     - ``dma_drop_reuse_*``, ``dma_drop_in_flight_*``,
       ``top_compound_overrun_follow``, ``top_compound_abort_follow``,
       mutant ``M033``.
   * - C3
     - The hazard term for a write in the send register was reached by no
       test, so removing it passed every test.
     - medium
     - The term was right. A test now needs it.
     - ``dma_send_hazard_*``, mutant ``M034``.
   * - C4
     - The testbench's frame memory applied a write at its last data beat,
       so a compounding read issued before the write response could still
       see the new bytes, and ``top_compound_inflight`` counted timing only.
     - medium
     - Frame memory takes a read's data at its address handshake and
       commits a write when its response is taken, so a read that does not
       wait fails on data.
     - ``top_compound_inflight``, mutant ``M035`` (the hold removed).
   * - C5
     - Dense anchors went only to pairs within 16 samples of their element
       at the line's first output. A virtual-apex scan on a linear array, or
       an element table in front of the beam origins, was off by hundreds of
       steps where a line passes an element later.
     - high
     - The dense anchors are decided per pair and tile from the pair's
       closest approach to its element, and sit around that point.
     - ``focus-study`` (17 geometries, among them a virtual apex, arrays in
       front of the origins and lines steered to 45 degrees from the skin),
       ``model_selftest`` (every delay of seven study geometries),
       ``top_virtual_apex``, ``top_steered_45``.
   * - C6
     - The forwarding proof assumed a property proved only to depth 10, the
       drain was proved to depth 10, and the tracker proofs drove lane 0
       only.
     - medium
     - Both accumulator properties are proved by induction with the
       reference queue tied to the buffer states, and the tracker on a lane
       chosen freely at reset. An undecided proof fails.
     - ``make formal`` (``dv/formal/README.rst``).
   * - C7
     - A refill request of a dropped tag that the channel memory port had
       not yet taken kept its register, and its answer could be written into
       a new block of the same tag and slot.
     - high
     - Each lane marks its refill-queue entries of the dropped tag dead in the
       drop cycle and throws their answers away.
     - ``window_reuse_*``.
   * - C8
     - A fire two cycles after the last beat of an event's descriptor
       completed the event MISSED, where the model bound it. The interface
       gave no latency from the descriptor to its fire.
     - low
     - The interface gives the latency (a fire binds from the third cycle
       after the last beat, an earlier one goes into debt) and the model
       follows it.
     - ``top_fire_after_descriptor_2``, ``_3``, ``_4``,
       ``top_fire_after_header_3``.
   * - C9
     - An abort while an event's status write was on the bus left the event
       DONE, where the interface, which kept the event live until the write's
       response, asked for ABORTED and so for a second status write.
     - low
     - The interface changes: an issued status write (from its first AWVALID)
       completes the event as far as the abort goes, and the event stays in
       ``STATUS.LIVE`` until the response. The block fixed the record two
       or more cycles before AWVALID, which C10 closes.
     - ``top_edge_abort_status_write``, ``_issue``, ``_ahead``.
   * - T1
     - 128 x 8 at 60 MSPS with lines of 1,032 outputs. A last tile of 8
       outputs took the focusing generator a whole block of rounds and 64
       stepper cycles per (pass, group), and lanes were busy 95.4 %.
     - medium
     - A short last tile ends at its last output and skips the spans past it,
       a block of 32 outputs or fewer skips its round at 64, apodization
       holds eight planned blocks, and each lane has two prefetch windows.
     - ``top_rate_128x8_60_tail`` (small meets 98 %, large 97.4 %, see the
       known issues), ``top_rate_random_*``, ``apod_short_*``,
       ``window_short_*``.
   * - T2
     - Short events back to back. The planner took an event, and began its
       hold pass, only after the previous event's last round, so the first
       tile waited, and lanes were busy 87.5 % in events of 128 outputs.
     - medium
     - A second event context runs the next event's hold pass in pool cycles
       the current event leaves idle, and span conversion runs ahead of the
       steppers (E4), so these events now meet the target.
     - ``top_rate_back_to_back``, ``top_rate_back_to_back_long``,
       ``top_rate_random_large``, ``focus-behind-*`` (still above its bound,
       see the known issues).
   * - T3
     - Runs of more than eight short blocks, or single-tile lines back to
       back, outrun the apodization planner, which takes 32 cycles (large)
       per block.
     - medium
     - None. The activity mask needs every pair's anchors whatever the
       block's length, so the planner's cost per block cannot shrink with
       it, and more plan slots or pair pipelines would cost about 100,000
       cells each in the large build without helping single-tile lines. The
       eight plan slots cover a last tile of up to eight short blocks behind
       full tiles.
     - ``apod_runs_*`` (fails, see the known issues).
   * - X1
     - The flat small top missed 480 MHz by 109.0 ps, because flat synthesis
       merged the carry-select halves of the apodization anchor offsets into
       one 36-bit ripple chain.
     - high
     - The lower half's borrow is registered and the upper half picked in
       the next stage.
     - ``make synth SYN_TOP=dwd_top SYN_BUILD=small`` (+38.7 ps).
   * - X2
     - DMA staging in 256 register-file macros of 1 KiB (128 small) did not
       route, with 18,525 violations on the macro pins.
     - high
     - Staging moved to 256-bit single-port macros, 32 large and 16 small,
       in the eight banks of D3.
     - ``make pnr PNR_TOP=dwd_dma PNR_BUILD=small`` (see ``syn/README.rst``).
   * - X3
     - Coverage ran outside CI, because a second instrumented build of the
       suite took CI past half an hour.
     - medium
     - The small build's top-level tests in ``make test`` run on its
       coverage build, and its figure comes from those runs. ``make
       coverage`` runs both builds on their coverage builds, outside CI,
       because the large coverage build runs about fifteen times as slow as
       the simulator's own build.
     - ``make test`` (small build) in CI, ``make coverage`` (both builds).
   * - X4
     - The large top, synthesized flat, misses 480 MHz by 3.8 ps on a 60-bit
       add in a focusing converter, which meets alone by +3.8 ps.
     - medium
     - The converter keeps every sum in carry-save form and splits its final
       add over two stages with the carry registered (alone +92.2 ps large).
       The flat top then missed by 31.9 ps in the DMA's compounding add,
       which now adds both halves of a word before the half select, and then
       by 99.2 ps in a control cone of the focusing planner, which now looks
       up the next lane's positions a cycle ahead. On the release tree it
       misses by 57.7 ps in the DMA's add again, because flat synthesis
       shares the adders between the two halves, which X6 closes.
     - ``make synth SYN_BUILD=large``, ``focus_convert``, the converter
       tasks of ``make formal`` (see the known issues).
   * - X5
     - The delay stepper laid out at one unit had 92,294 cells (small build),
       past the 40,000 of the split rule, and its pair arithmetic sat in its
       own body, so a split along its submodules would have left that
       unlaid.
     - medium
     - The pair logic moved into ``dwd_delay_pair`` with no change in logic,
       and the stepper is laid out as its span scheduler, one near-span
       store and one pair stepper.
     - ``make pnr-units PNR_BUILD=small`` (all three clean).
   * - E1
     - 128 x 8 at 60 MSPS. An event is dropped on an overrun while every
       stepper queue holds its spans for the rest of the tile, with the next
       event's first tile behind them. The steppers moved only on the
       engine's advance, so nothing popped and the next event never started.
       With a one-bit generation beside the tag, two aborts in a row let a
       reissued tag match old queued spans. Before this change a hold or
       near result still in the pool could also be counted as a row of a
       new event that took the dropped tag within the pool latency.
     - high
     - A drop purges the event's entries from every queue of the focusing
       and apodization generators and the window bank at once, fixed-latency
       pipelines discard by tag, and a tag is taken again only when no queue
       holds it and the pool's count of its evaluations in flight is zero.
       There is no generation bit.
     - ``focus-purge-*``, ``focus-drop-hold-*``, ``focus-drop-rounds-*``,
       ``focus-drop-behind-*``, ``focus-drop-stalled-*``,
       ``focus-drop-twice-*``, ``apod_reuse_*``, ``window_reuse_*``,
       ``top_abort_hold_pass*``, ``top_overrun_hold_pass``. Where each drop
       of the top-level cases lands is checked by the drop monitor
       (``drop_landing``, cover row ``hold_pass_drop``).
   * - E2
     - 256 x 8 at 30 MSPS. The next event's hold needs the first anchor of
       every pair in all 16 first-tile blocks. With full span queues the
       pool stops delivering, the hold never completes, the engine waits on
       the hold and the queues never drain.
     - high
     - Every pool result has its room before the evaluation is issued, and
       the hold pass needs none, so it takes every pool cycle the current
       event leaves.
     - ``focus-hold-stalled-*``, ``top_rate_back_to_back_256x8_30``,
       ``top_rate_256x8_30_back_to_back``, the planner checker's
       ``a_hold_pass_issues``.
   * - E3
     - A 12-deep span queue per pair costs 154 to 246 kbit of flops in the
       large build, and one RAM cannot serve 128 queues that each pop once
       per cycle.
     - medium
     - A span queue of four entries per pair and a near-span store per beam
       unit (four extensions of eight entries), in flops. The entries keep
       every bit of the stepper's arithmetic (284 bits), so the delay
       steppers grew from 0.52 M to 1.20 M cells in the large build.
     - ``make synth SYN_TOP=dwd_delay_stepper`` in both builds (figures in
       ``microarchitecture.rst``).
   * - E4
     - A near-skin block where many pairs need 12 spans asks for about 24
       conversions per cycle against eight, so an in-order converter one
       block ahead still leaves the steppers waiting.
     - medium
     - One converter per beam unit, earliest span start first, skipping full
       queues, over a window of two blocks that runs across events. The
       near-span store covers up to four near pairs per unit and block. The
       focusing study's densest blocks have every lane near (16 pairs large,
       8 small, up to 269 spans), which no converter per unit can turn in a
       block, so those still wait (see the known issues).
     - ``top_rate_back_to_back``, ``top_rate_random_large``,
       ``top_rate_sector_*``, ``top_rate_apex_*``, ``focus-behind-*`` and
       ``focus-near-most-*`` (both fail, see the known issues).

   * - X6
     - The large top synthesized flat on the release tree missed 480 MHz by
       57.7 ps from ``u_dma.u_stage.word_lower_reg`` through a 32-bit
       compounding add into the write decoding of the beat FIFO. Flat
       synthesis shared the eight adders of a word between its two halves
       and put the half select in front of them, which it had not done with
       the DMA alone.
     - high
     - The whole summed word is registered in the stage (``split_data_reg``)
       before its halves are picked, so the add ends at a register and the
       FIFO write starts from one. The step is a plain valid and ready stage
       on the FIFO's own room, so throughput is unchanged and the first beat
       of a burst leaves one cycle later. The flat large top then met by
       +0.2 ps (the whole-top path, now into ``split_data_reg``, by
       +95.8 ps). Retrospective transmit focusing later added a path from
       stage B into the DMA's send queues, so a complete slot is queued from
       registers of its own a cycle after stage B (see
       ``microarchitecture.rst``).
     - ``make synth SYN_BUILD=large``, ``dma_*`` (with four new checker
       assertions on the stage), the ``top_compound_*``, ``top_iq_compound``
       and ``top_edge_compound_long`` cases, ``top_rate_32x32_60_accumulate``
       (99.2 % as before).
   * - X7
     - ``dwd_chmem`` laid out alone missed setup at WC by 47.8 ps on the path
       from its input ``rq_group``. Port delays counted from the ideal clock,
       so the clock tree's insertion delay (about 370 ps) showed up as a hold
       violation at every input, and the router filled it with about 300 ps
       of buffers that the setup path then paid for. In the block the port is
       driven by a window-bank register on the same tree.
     - medium
     - A unit laid out alone counts the delays of its internal ports from
       the clock pin of one of its own flops (``-reference_pin``), so after
       the clock tree they hold the insertion delay, as the driving register
       in the block would. Ports wired to the block's pins and the whole top
       keep the ideal clock. Every unit was laid out again.
     - ``make pnr-units PNR_BUILD=small`` (every unit), ``make pnr
       PNR_TOP=dwd_chmem``.
   * - C10
     - An abort while an event's status write waited for the bus left the
       event DONE without ABORTED. The status writer fixed the record when it
       handed the write to the AXI master, and the write then waited behind
       line writes and AW back pressure, about 300 cycles in the sweep cases.
     - medium
     - The address is still handed over early, but the record, its flags,
       the counters and the interrupt bits are taken from the live event
       entry in the cycle the write first shows AWVALID (the cycle after the
       master's grant). The interface says that an abort never holds back
       that write.
     - ``top_edge_abort_status_sweep_*`` (aborts 1, 2, 3, 10 and 100 cycles
       before the first AWVALID and in its cycle, both builds, the distance
       checked by the testbench), ``top_edge_abort_status_ahead``,
       ``seq_*`` (an abort at every cycle of a 40-cycle wait), the sequencer
       checker's ``status_record_at_issue``, mutants M049 and M050.
   * - X8
     - Under write-address back pressure a short burst freed its staging
       slot before its address was accepted, so the DMA counted the event's
       lines as done with that burst still waiting, and the event's status
       write could reach the bus ahead of its last line write. Found while
       the send queues of the write-after-write hold were built, and present
       in release 1.0.
     - high
     - An event's bursts count from their start, so an event completes only
       once every burst has left the send register.
     - A DMA checker assertion that an event completes with no burst of it
       waiting, which failed in ``dma_send_hazard_*`` before the fix, and
       every DMA testbench run since, and every top-level run that binds every
       checker (the small build's runs of ``make test``).

Retrospective transmit focusing
-------------------------------

This review covers the plan for retrospective transmit focusing as its
numerical study changed it ("Transmit model 3" in ``focusing.rst`` and
"Transmit weight" in ``apodization.rst``), read against the requirements and
the RTL of the focusing and apodization generators, the beam units, the DMA
and the sequencer, before the feature was built. The last column names the
case or run that now covers each row. Rows V1 to V7 are the review of the
plan itself, and rows W1 to W5 the faults that the numerical study and a
second reading found in it. ``make run-rtb-study`` was run again and
reproduces every figure of both sections. The other figures come from the
study's own functions run on the geometries that each row names, and for W4
from a cycle count of the DMA's bus rules (eight reads and eight writes
outstanding, one beat per cycle each way, 480 cycles of latency), which is
not part of the repository. These parts held: the zone edges on tile edges,
the branch offsets taken from one evaluation at each edge (the worked example
was recomputed), the two offset evaluations per beam and event (at most 8 per
pool unit, back within about 170 cycles when issued at the start of the
316-cycle hold pass, so the first block never waits for them), the weight sum
with the bit-exact stepped weights (ripple at most 1.062 over the study's
three scans at 20 and 60 MSPS with 16 and 32 lines), the weight multiply
ahead of the decimating filter at one output per cycle, which one-group
passes need, the staging ports (a quarter of each bank with every line
accumulating), the broken bit per set, which the sequencer updates in ring
order at status time, and the line chain of events of up to 16 lines (hidden
from 144 outputs at 60 MSPS, within the plan's 150).

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - Linear array, 60 MSPS, a focal zone of 3 mm, a line 0.45 mm off the
       focus. An ideal virtual source rises by ``2 sqrt(Z^2 + h^2)`` across
       the zone while the line advances ``2Z``, so a continuous blend
       exceeds one sample per output, the clamp holds the delay, and it stays
       1.3 samples short after the zone.
     - high
     - Model 3 is the projection ``z_f + w`` inside the zone, and each
       virtual-source branch outside it is moved toward the focal plane by
       its beam's offset, so ``T`` is continuous with a slope of at most one.
       Zone edges sit on tile edges. The focusing study reports the
       departure from an ideal virtual source.
     - ``make run-rtb-study`` (14 geometries, worst 99.962 %, none off by
       more than one step, no clamp on a counted pair), ``focus-rtb-*``
       against the study's bit-exact model 3, ``top_rtb_offaxis_zone`` with
       ``rtb_clamp_free`` (the model counts every clamp on a pair with
       receive and transmit weight and the case fails on any).
   * - V2
     - Large build, 16 lines 0.3 mm apart in two passes, focus 30 mm. At the
       zone entry the outer line of a pass (weight zero) has the smallest
       delay and sets the window base, the heaviest line's taps fall outside
       the 24-sample spread, and SPREAD is flagged on an ordinary event.
     - high
     - A beam whose transmit weight is zero at all three anchors of a block
       leaves the block's activity mask, so it sets no window base, takes
       part in no spread check and its lanes gate. The apodization chapter
       gives the spread of an RTB pass.
     - ``top_rtb_two_pass_30`` (no SPREAD, beams out of the mask over whole
       tiles, ``min_masked_out``), ``apod_rtb_*`` (removal exactly when the
       three anchor weights are zero, checked by the apodization checker).
   * - V3
     - An RTB frame with a MISSED or an overrun event in the middle. The next
       event's accumulating reads wait for every earlier event to deliver,
       which an event without outputs never does, and the block would hang.
     - high
     - Events without outputs (INVALID, MISSED, dropped) count as delivered
       in event order. The interface says so.
     - ``top_rtb_frame_missed``, ``top_rtb_frame_overrun`` (every event
       completes, COMPOUND_BROKEN where due, the next frame bit-exact),
       ``dma_drop_chain_*``.
   * - V4
     - RTB events interleaved with a plane-wave set, ``R0(0) R1(1) P0(0)
       P1(1) R2(1)``. R1 overruns, P0's index 0 ends the broken run, and R2
       accumulates onto lines that R1 skipped with a clean status, while a
       plane-wave failure flags RTB events.
     - high
     - A two-bit set identifier in CONTROL and one broken bit per set.
     - ``top_rtb_sets_interleaved``, ``top_rtb_sets_four``, ``seq_*``
       (interleaved sets with a failure in each, two rounds).
   * - V5
     - RF lines of 64 outputs at 60 MSPS, one segment each, accumulating.
       A line's last accumulating write can be 10,000 cycles late, and the
       next frame's plain write of that line, which needs no read, is sent
       first and is overwritten by the stale sum.
     - high
     - A write waits while an earlier event's write to overlapping bytes is
       staged or outstanding, with the read comparators.
     - ``top_rtb_short_accumulate`` (480 cycles of latency, bit-exact),
       ``dma_write_after_write_*``, ``dma_partial_overlap_*``, the DMA
       checker's write hold assertion.
   * - V6
     - With 16 lines per event the count of overlapping events stops growing
       at a half-width of ``8 Delta`` while ``min(1, Delta/hw)`` keeps
       falling, so the sum of the weights drops to 0.37 at 12.5 mm, and on a
       sector scan a constant ``Delta`` makes it fall as ``1/r``.
     - medium
     - The factor caps the width at ``M Delta / 2`` and the spacing grows
       with depth. The window position uses the same capped width. The
       apodization chapter states a ripple of at most 1.1 for a Hann window
       with a focal half-width of at least 1.25 spacings.
     - The model self-test (0.984 to 1.007 over a 16-event frame), the
       NumPy check of the weight sums over the RTB phantoms
       (``make phantom-rtb-weights``), ``make run-rtb-study``.
   * - V7
     - The transmit reciprocal is not the receive one, so the pool needs
       456 of 512 evaluations per block, not 432.
     - low
     - Both reciprocals are computed in the apodization generator (W5), so
       the pool evaluates 408 of 512 per block plus the probes and offsets
       of each event.
     - The rated RTB frames of ``make test-rate`` (``top_rate_rtb_*``) and
       their short versions in ``make test`` (``top_rtb_rate_short_*``).
   * - W1
     - 64 channels x 16 beams at 60 MSPS, a rated example with ``G = 4``
       and ``P = 2``, on a 64-element linear array of 0.3 mm pitch. The event
       has 16 lines 0.3 mm apart, focus 30 mm, 1,540 m/s, receive f-number
       1.5 and the recommended ``Z`` of 7.2 mm. 19.2 % of the line's outputs,
       nearly all between 5 and 22.8 mm of depth, have a pass spread above
       24 samples (worst 28), while the receive distances alone stay at 23 or
       below. The near-branch offset delays the outer line of a pass (2.25 mm
       off the axis, ``e`` of about 13 samples) at every channel, up to 10
       samples more than the inner line. At 1,350 m/s the receive distances
       alone reach 27, and 36.5 % of the outputs exceed 24. The study's
       spread table shows 34 because it uses 128 elements, twice the cost
       limit at this rate. The small build at 16 x 16 exceeds only within
       5 mm of the skin (0.2 % of the outputs).
     - high
     - The rating of model 3 states the pass rule with the transmit term
       included. Where the recommended ``Z`` breaks it, ``Z = z_f`` removes
       the near-branch offset and the same event stays at 23 samples, at the
       cost of a larger departure inside the zone. No zone helps where the
       receive distances alone exceed 24, so the rated points of this
       feature at 60 MSPS name a line spacing, beams per pass and f-number
       that fit. The study gives the spread of this example at 64 x 16
       (large) and 16 x 16 (small), and one row for each rated RTB frame
       (``top_rate_rtb_*`` and ``top_rtb_rate_short_*``) on each build that
       runs it. A frame row takes the geometry that the harness builds from
       the case file, at the frame's channel count and beams per pass, and
       the worst pass over all of the frame's events. The study fails when
       the masked spread of a frame row exceeds 24 samples in or outside the
       zone, or when a case cannot be modelled. The example rows are
       reported and do not fail.
     - ``make run-rtb-study``. With the recommended ``Z`` the example
       reaches 28 samples at 1,540 m/s and 32 at 1,350 m/s on the large
       build, and 28 outside the zone on the small one. With ``Z = z_f`` the
       large build stays at 23. None of the 12 rated frame rows (11 cases,
       ``top_rtb_rate_short_16x160`` on both builds) exceeds 24, and the
       worst is 23 in ``top_rate_rtb_64x16_60``. ``top_rtb_spread_64x16``
       (``Z = z_f``, no SPREAD, bit-exact) and ``top_rtb_spread_flagged``
       (recommended ``Z``, SPREAD count as the model gives).
   * - W2
     - Sine and cosine rounded to nearest give ``sin^2 + cos^2`` above
       ``2^30`` at 2,260 of the 4,501 steering angles from 0 to 45 degrees in
       steps of 0.01 degree, for example (8,917, 31,532) at 15.79 degrees, a
       length of 1 + 1.8e-5. Take a model 3 line along that axis from element
       64 of the study's 128-element linear array, 60 MSPS, 1,540 m/s, focus
       30 mm and ``Z = z_f``. Its transmit distance advances by ``d . u`` =
       1.000035 per unit of radius and the element's receive distance by
       ``|d|`` = 1.000018, so the exact delay takes steps of 17 sixteenths.
       The clamp acts at 4,291 of this counted pair's 4,675 outputs, and
       from output 2,734 (35 mm) the delay is 2 steps short. A line of
       16,384 outputs ends 6 steps short. A plane wave of this release at the
       same angle, with the same line, is 2 steps short from output 3,524
       and 7 at 16,384 outputs.
     - high
     - Validation makes an event INVALID when ``sin^2 + cos^2`` of
       TX_DIRECTION or of any beam's direction exceeds ``2^30``, and the
       interface asks software to round the larger component down. Every
       slope then stays at or below one, as model 3 and the clamp assume.
       This applies to models 0 and 1 of this release as well.
     - A sweep of steering angles from 0 to 45 degrees in steps of 0.01
       degree in both studies, directions rounded as the interface asks, no
       clamp action on a counted pair. A ``seq_*`` case with a direction
       longer than one (INVALID).
   * - W3
     - Model 3 divides by ``64*du`` to find the zone tiles, and the
       transmit weight divides by ``M``. Validation passes a transmit
       direction of (23,170, 23,170) with a beam of (-23,170, 23,170), both
       within 45 degrees, and then ``du = 0``. It passes ``M = 0`` as well,
       for which ``floor(2^17/M)`` has no value. Nothing says what the
       hardware does, so the reference model and the RTL can differ. A small
       ``du`` overflows the fields instead. With ``du`` of 0.1 and
       ``z_f = Z`` = 60 mm at 60 MSPS and 1,350 m/s, ``Kfar`` is 1,667
       tiles, past the 8-bit tile field, and ``n0 + 64*Kfar`` passes the 17
       bits of a depth index once ``n0`` reaches 24,384.
     - medium
     - Validation of a model 3 event also requires ``M`` from 1 to 32 and a
       ``du`` of at least the cosine of the rated 8 degrees for every beam,
       and ``Kin`` and ``Kfar`` are clamped to the line's tile count.
     - ``seq_*`` cases with ``du = 0`` and with ``M = 0`` (INVALID), and a
       focusing testbench case at the smallest allowed ``du`` with ``z_f``
       and ``Z`` at their largest, edges and offsets checked against the
       model.
   * - W4
     - 32 channels x 32 beams at 60 MSPS in RF (the cost limit, 16 bytes per
       cycle) with lines of 200 outputs (800 bytes, one burst of 50 beats).
       Every event issues 32 writes, and each holds one of the eight
       outstanding writes for 480 + 50 cycles, so an event of 1,600 cycles
       needs 32 x 530 / 8 = 2,120 cycles of write slots. The DMA falls 520
       cycles further behind with every event, whether its lines accumulate
       or not, until staging is full and the lag grows as under an output
       stall. The plan's shortest accumulating event of about 150 outputs
       holds up to 16 lines (the count gives 128 to 144). At the cost limit
       in RF the shortest line is ``480*B / (64 - B/4)`` outputs, 199 for 24
       lines and 275 for 32. The envelope's output rule counts bytes per
       cycle only and rates these points.
     - medium
     - The envelope's output rule gains the burst term. Segments of ``S``
       bytes carry ``8*S / (480 + S/16)`` bytes per cycle, which must cover
       ``B x bytes / (D x C)``. The specification states the shortest event
       as this bound for a writing event, and as the larger of this bound and
       the line chain for a compounding one.
     - ``dma_backlog_32x288_large`` and ``dma_backlog_16x144_small``
       (inside the rule, a steady lag over 12 events under a bound from the
       rule), ``dma_backlog_32x200_large`` and ``dma_backlog_16x112_small``
       (outside it, growth per event within 10 % or 16 cycles of the
       prediction), the same four with compounding and two chain cases of 8
       lines (``dma_backlog_sum_8x136_large`` and
       ``dma_backlog_sum_8x112_large``), every word checked.
       ``top_rtb_rate_short_16x160`` (16 lines of 160 outputs at latency
       480, no growing backlog). No top-level case runs near the bound (see
       the known issues).
   * - W5
     - The pool budget of ``focusing.rst`` (456 of 512 evaluations per
       block) counts 24 transmit reciprocals per block as pool work, while
       ``apodization.rst`` computes the same reciprocal in the apodization
       generator. Its beam pipeline has one reciprocal and takes one (unit,
       anchor) item per cycle. Read one way, the pool evaluates reciprocals
       that no unit reads. Read the other, the beam walk grows from 24 to 48
       items per row (12 to 24 small), which a row of one group waits for
       and which adds to the short-block waits of T3.
     - low
     - A second reciprocal beside the first in the beam pipeline (nine
       restoring stages of 18 bits), so the walk stays at one item per
       cycle. The pool budget counts what the pool evaluates, 408 of 512 per
       block (51 per unit, as the RTL issues its rounds), plus the offsets.
     - Synthesis of ``dwd_apod`` with the second reciprocal in both builds,
       and ``apod_runs_*`` with weighting on, with no more idle cycles than
       without.
