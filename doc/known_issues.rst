Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found by reasoning. Each item names the make target or case
that shows it, where there is one.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - item
     - reason
   * - Lane utilization below 98 % at rated points (``make test-rate``)
     - Every rated case runs three events back to back, lines from the skin
       at f-number 0.5, with bus latency up to 480 cycles and back pressure.
       Per event, the large build reaches 90.1 to 91.3 % at 128 x 8 and
       64 x 16 at 60 MSPS and 77.2 to 80.2 % at 256 x 8 at 30 MSPS, and the
       small build 96.2 to 96.5 % at 64 x 4, 16 x 16 and 32 x 8 at 60 MSPS.
       Most idle cycles wait for delays (684 to 706 per 1,024-output event at
       60 MSPS, 1,915 to 2,342 at 256 x 8), then for prefetches (50 to 190).
       The first tile of a line near the skin needs 13 anchor rounds per
       (pass, group), which costs the pool and the span controller about 3.4
       times (small 1.9 times) the engine's 64 cycles per block, and working
       ahead while the first-tile hold waits does not cover eight such blocks.
       Dense anchors only for the pairs closer than about 32 samples at the
       first output would remove most of it, but change the delay arithmetic,
       so they were not built. Short back-to-back events
       (``top_rate_back_to_back``) reach 43.7 to 72.8 %. No rated event lost
       a sample. 16 x 32 and 32 x 24 at 60 MSPS lie below the cost limit, so
       their lanes can be busy at most 50 % and 75 % of the time. Their cases
       take 98 % of that share as the floor (49 % and 74 %) and pass.
   * - Apodization weights can hold the engine on the large build
       (``make run-apod_large``)
     - The pair walk takes 64 cycles per block whatever the block's output
       count, so a short last tile of four 8-output blocks leaves the engine
       168 cycles without weights, and the generator still needs about 60
       cycles between events. Full 64-output blocks never wait for weights.
       The fixes (four pair pipelines, or the next event's beam terms during
       the last pair walk) were not built.
   * - Small top misses 480 MHz by 4.3 ps
       (``make synth SYN_TOP=dwd_top SYN_BUILD=small``)
     - The apodization stepper's 36-bit bound accumulate is built as a
       ripple adder in the flat top. The unit alone meets by 41.5 ps. This
       figure is from the tree before the last sequencer, window bank and
       focusing changes and was not rerun.
   * - Large top timing (``make synth SYN_BUILD=large SYN_HIER=1``)
     - -129.8 ps, 3,500,406 cells. The worst path runs from the sequencer's
       header table through the top's header multiplexer into the lane
       coefficient table, whose bank select is needed in the same cycle as
       the tag that picks the header. Every header consumer (coefficient
       table, beam units, IQ demodulators, DMA) sends its tag out and takes
       the header back in one cycle. Merging the sequencer's header ports
       did not help (-123.8 ps before). The fix is to give each consumer the
       few per-event fields it needs as registered per-tag vectors, and was
       not built. The large top is not synthesized flat, because the small
       flat top already takes 18 minutes and 4.7 GB.
   * - Unit synthesis figures from an earlier tree (``make synth-units``)
     - Every unit met timing alone in both builds, but on the tree before
       the last sequencer, ingest, window bank and apodization changes.
       Only ``dwd_focus`` and the large hierarchical top were synthesized
       again on the final tree.
   * - ``dwd_window_bank`` misses by 7 ps inside the hierarchical tops
     - Seen in the hierarchical runs of both builds before the window bank's
       front stage tag became a register. The unit alone now meets by
       12.2 ps (small). Not rerun at the top.
   * - ``dwd_focus`` meets 480 MHz by a thin margin
       (``make synth SYN_TOP=dwd_focus``)
     - +3.3 ps (large) and +15.9 ps (small). Synthesis trades spare time for
       area, so the figure lands near zero and moves with unrelated changes.
       One run of the evaluation pipeline showed a 25 ps miss on
       ``dwd_focus_convert``'s 60-bit three-term sums. Splitting those sums
       over two stages would fix it but changes the converter latency.
   * - ``dwd_dma`` layout fails detailed route
       (``make pnr PNR_TOP=dwd_dma PNR_BUILD=small``)
     - Global route met setup by 0.7 ps, but detailed route ended with
       26,337 violations and unrouted nets around its 128 staging macros.
       One attempt.
   * - Units not laid out
     - ``dwd_apod_tables`` (108,000 cells), ``dwd_apod_stepper`` (65,000)
       and ``dwd_delay_stepper`` (105,000) have no submodules to split along
       and were not laid out. The glue logic of split units and the whole
       large build are synthesized and timed only. ``dwd_focus_eval``
       (49,800 cells) was laid out whole.
   * - Layout figures from several trees
     - The routed units were synthesized from the tree as it stood between
       the last two changes of several units. Each routed netlist was proved
       equal to the sources it was built from, but the layouts were not
       repeated on the final tree.
   * - Coverage measured on part of the suite (``make coverage``)
     - 42 of the 99 runs finished: the small build reached 99.7 % of lines
       and 99.1 % of branches, and the large build has only six runs. The
       runs were built with the AXI master checker and the cover points
       bound, not every checker. The coverage runs take well over half an
       hour, so coverage is not in CI.
   * - ``cover_arrays`` and ``cover_invalid`` (``make coverage``)
     - The element table does not name the array, so the array row cannot
       be measured. No case key writes transmit model 3, so the
       ``invalid_tx_model`` point is never reached.
   * - Tile accumulator drain proved to depth 10 only (``make formal``)
     - The drain harness's induction step fails on ``complete_has_room``,
       because its reference queue is not tied to the buffer states.
       Forwarding, the tracker answers and the landed count are proved by
       induction. The forwarding proof assumes ``beat_on_filling_buffer``,
       which is itself proved to depth 10 and checked in simulation. The
       tracker proofs drive lane 0 only.
   * - ``phantom_phased_diverging_10``: -35.2 dB against exact delays
       (``make phantom-top``)
     - Below the -36 dB target. Delay rounding alone with ideal
       interpolation gives -35.9 dB, so no FIR table can meet it. The
       rounding errors of neighbouring channels are uncorrelated (0.001), the
       echo is centred exactly at fs/4, and the linear plane-wave phantom
       with the same spectrum reaches -45.6 dB from rounding alone. The limit
       is the 1/16-sample delay step for this geometry, so two requirements
       conflict here.
   * - ``phantom_linear_plane_steered_60`` meets -36 dB by 0.3 dB
     - Delay rounding alone gives -36.4 dB for this case.
   * - Phantom delays scored on the model
     - The delays of a phantom run are not visible at the block's ports, so
       ``delay_accuracy.py`` scores the model's delays. The model's lines
       equal the RTL's bit for bit.
   * - Large-build top cases run without bound checkers, except four
     - Bound checkers make the simulator fall back to a far slower program.
       Every case runs with the checkers on the small build, and
       ``top_plane_rf``, ``top_abort``, ``top_reset_mid`` and ``top_overrun``
       run with them on the large build. The large rated cases bind the
       utilization monitor alone.
   * - Envelope draws stay away from the rating bounds
     - ``top_envelope_*`` rate every drawn event by the lag formula of
       ``envelope.rst`` and keep the output bandwidth at 80 % of what back
       pressure leaves of the bus. A draw near a bound is drawn again rather
       than tested.
   * - Held compounding reads shown by timing only
     - ``top_compound_inflight`` counts reads issued within 16 cycles of an
       overlapping write's response. The ports cannot show that a read
       waited, only that it came right behind the write.
   * - Stale tracker state at the top level
     - ``top_stale_tracker_invalid`` and ``top_stale_tracker_missed`` pass,
       and the channel-memory testbench drives a refill in the cycle of the
       fire. The ports do not show whether the first refill of the top-level
       cases came before the new capture began.
   * - ``dwd_seq.v`` has over 600 lines of logic
     - Slightly over the guide of about 600. Left as it is to keep mutant
       rows on their lines.
