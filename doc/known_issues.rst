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
   * - Lane utilization below 98 % for short events and short last tiles
       (``make test-rate``)
     - Every rated case runs three events back to back, lines from the skin
       at f-number 0.5, with bus latency up to 480 cycles and back pressure.
       Every named rated point meets the target: 128 x 8, 64 x 16 and
       256 x 8 (large) at 99.0 to 99.4 %, 64 x 4, 32 x 8 and 16 x 16 (small)
       at 98.0 to 99.6 % per event. Short events back to back do not: 87.5 to
       98.8 % in ``top_rate_back_to_back`` (128 and 256 outputs) and 98.0 to
       98.3 % in ``top_rate_back_to_back_long`` (24 events of 128 outputs,
       some events just below 98 %), because
       per event the hold pass and the first tile's anchor rounds take the
       pool longer than the engine takes for the whole event. Lines of 1,032
       outputs (``_tail`` cases) reach 95.4 to 95.5 %, because a last tile of 8
       outputs costs the focusing generator a normal block of three anchor
       rounds per (pass, group) against 8 engine cycles. This was the second
       design attempt at the target, and these are its best figures. 16 x 16
       (small) passes by 0.002 %. No rated event lost a sample. 16 x 32 and
       32 x 24 at 60 MSPS lie below the cost limit, so their lanes can be
       busy at most 50 % and 75 % of the time. Their cases take 98 % of that
       share as the floor (49 % and 74 %) and pass.
   * - Short blocks can hold the engine on weights
       (``make run-apod_large run-apod_small``)
     - The apodization generator plans a block every 32 cycles (large) or 12
       (small) whatever its output count, and two blocks ahead, so four
       8-output blocks leave the engine 55 (large) or 7 (small) cycles without
       weights in the unit testbench. At the top level the focusing generator
       is slower on the same blocks, so no wait counts against the weights.
   * - Near-skin anchors assume the first output is the nearest point
     - A pair gets the dense anchors when it is within 16 samples of its
       element at the line's first output. A line that passes that close to
       an element only later (an element table in front of the beam origins)
       gets anchors 32 apart there and can be off by hundreds of steps (a
       probe with the array 31.5 samples below the origins: 94.85 % exact,
       343 steps at n0 = 0). The geometries of the requirements have every
       element at or behind the origins' depth.
   * - Large top timing (``make synth SYN_BUILD=large SYN_HIER=1``)
     - -27.4 ps, on ``dwd_ingest``'s table read data port. Header readers
       now take registered per-tag fields, and the DMA registers the
       sequencer's line address before adding to it (that path went from
       -42.4 to +53.1 ps). What remains below zero are register-to-port
       paths against the shares that the hierarchical build gives each kept
       unit at its ports, by up to 27 ps (``dwd_ingest``,
       ``dwd_window_bank``, ``dwd_beam_unit``, ``dwd_apod``, ``dwd_focus``,
       ``dwd_seq``, ``dwd_coef_table``). The run read the tree just before the
       tracker change and the DMA's last compare rewrite. The large top is
       not synthesized flat.
   * - ``dwd_focus`` meets 480 MHz by a thin margin
       (``make synth SYN_TOP=dwd_focus``)
     - +0.8 ps (large) and +7.9 ps (small), worst path in
       ``dwd_focus_convert``'s 60-bit sums. Splitting the three-term sums over
       two stages moved the worst path to a two-term add and was not kept.
   * - ``dwd_dma`` layout fails detailed route
       (``make pnr PNR_TOP=dwd_dma PNR_BUILD=small``)
     - With the staging macros in back-to-back column pairs and a 40 ps
       clock skew limit, global route meets setup by 222.8 ps, but detailed
       route ends with 18,525 violations, mostly M4 spacing between wires on
       the macro pins and the macros' own blockage. Two attempts.
   * - Units not laid out
     - ``dwd_apod_stepper`` (80,700 cells) and ``dwd_delay_stepper`` (105,000)
       have no submodules to split along and were not laid out. The glue
       logic of split units and the whole large build are synthesized and
       timed only.
   * - Layout figures from several trees
     - Only ``dwd_apod_tables`` was laid out on this tree. The other routed
       units come from earlier trees. Each routed netlist was proved equal to
       the sources it was built from, but the layouts were not repeated.
   * - Unit synthesis figures from several trees (``make synth-units``)
     - Each unit was synthesized from the tree of its own time during the
       last changes (``syn/README.rst`` says which).
   * - Coverage is not in CI (``make coverage``)
     - 99.8 % of lines and 99.3 % of branches over both builds (large 99.8 %
       and 99.3 %, small 99.8 % and 99.4 %), every cover point on both
       builds, measured on the tree before the last focusing, tracker and DMA
       changes. The runs of ``top_abort_after_completion`` fail against the
       model and count no data. The coverage build and its 108 runs take an
       estimated 13 to 15 minutes on 8 quiet cores (the large build's
       compile alone over 25 minutes of processor time), so with the other
       checks CI would pass 35 minutes, and coverage stays outside it.
   * - DMA weaknesses found by reasoning
     - A queued compounding read slot that a drop frees can be allocated
       again while its old read queue entry remains, which either reads the
       slot twice or marks the new read done, so the new event's sum could
       miss its old data. The hazard term for the send register is reached
       by no test (a copy without it passes every DMA test). Neither was
       fixed.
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