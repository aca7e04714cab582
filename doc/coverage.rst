Arua-PTV code coverage
======================

Code coverage of Arua-PTV is taken from the top-level testbench. Verilator counts every line and every branch arm of the RTL under ``rtl/`` while each top-level case runs, and SystemVerilog cover properties record the cover points of the test plan. The testbench itself is not counted. The target is 90% of lines and 90% of branches in total, every exclusion with a written reason, and every cover point hit.

Running it
----------

You run ``make coverage``, optionally with ``BUILD=<folder>`` and ``JOBS=<n>``. The target works in ``$(BUILD)/coverage`` and does the following:

#. It copies ``rtl/``, ``dv/tb/`` and ``dv/coverage/`` to ``src/`` and builds the testbench there with the usual simulation flags plus ``--coverage-line --coverage-user``. The copy keeps line numbers, annotation and exclusions on the text that was compiled while the RTL is being edited.
#. It runs every case of ``dv/tests/cases`` with ``dv/run_tests.py --build $(BUILD)/coverage``, which finds the coverage binary under ``sim/``. Each case writes ``coverage.dat`` in its own folder when the simulation reaches ``$finish``.
#. ``dv/coverage/apv_coverage.py`` merges the data with ``verilator_coverage``, writes ``merged.info`` and annotated sources, applies the exclusions, and prints the table per unit, the totals and the cover points.

The target fails when a case fails, when the line or the branch total is under 90%, when a cover point is missed or has no data, or when an exclusion does not name exactly one line. The missed lines and branches, each with its source text, are listed in ``misses.txt``. The annotated sources in ``annotated/`` mark every missed point with ``%000000``.

What is counted
---------------

=============  ===========================================================================
Figure         Meaning
=============  ===========================================================================
Lines          Source lines that carry a statement, as ``verilator_coverage`` reports them
               in ``merged.info``. A line is hit when any instance executes it.
Branches       Every arm of an ``if``, ``case`` and ``?:``, counted once per module
               parameterisation. An arm is hit when any instance of that
               parameterisation takes it.
Blocks         Verilator's statement blocks, printed for information only.
Unit           The folder under ``rtl/``, so ``common`` holds the FIFO and RAM wrappers of
               every unit.
=============  ===========================================================================

Only cases that pass contribute. A failing case stops at ``$fatal`` and leaves no data, and that includes the cases listed as known failures. The unit testbenches and the target measurements are not part of the figure.

Cover points
------------

The cover points sit in bind modules under ``dv/coverage/``, outside the RTL. Events that are visible at the top level are taken from the ports and the counter events of ``apv_top``. The others have no port, so their binds name signals inside ``apv_assign``, ``apv_tracks_seq``, ``apv_tracks_sweep``, ``apv_pstore_fill``, ``apv_detect_window`` and ``apv_detect_thresh``. A rename of one of those signals breaks the coverage build, which is intended.

============================  =============================================================
Cover point                   Event
============================  =============================================================
``c_evict_round1`` to         A claim evicts the holder of a particle in round 1, 2 and 3
``c_evict_round3``
``c_one_point_won``           A claim of a one-point track takes its particle
``c_one_point_lost``          A claim of a one-point track loses to the holder
``c_one_point_evicted``       A claim of an established track evicts a one-point holder
``c_victim_state_forward``    An evicted track's round state lies in the word built in the
                              cycle before, so its merge takes that word, not the RAM read
``c_first_frame_pass``        The update-only pass of a run's first frame finishes
``c_first_frame_after_stop``  That pass starts after the stop batch of an earlier run
``c_walk_cut``                A reopened frame-(k+1) slot cuts the update pass
``c_slot_rule_end``           The coast and end pass ends a coasting track so that every
                              unheld particle finds a free slot
``c_slot_rule_full_table``    The same while no slot is free before the pass
``c_one_point_end``           A one-point track that holds nothing ends with reason lost
``c_side_partial_flush``      The end of a frame writes a partly filled word of record side
                              bits
``c_head_partial_word``       A bin row whose width is not a multiple of four bins writes its
                              last, partly filled word of heads
``c_counts_lost``             A batch goes out whose frame counts have left the history
``c_fifo_drop``               A peak is dropped because the peak FIFO is full
``c_late_end``                An END record with reason late leaves the block
``c_late_batch``              An EOB record with the late flag leaves the block
``c_skipped_batch``           An EOB record with the skipped flag leaves the block
``c_stop_end``                An END record with reason stop leaves the block
``c_stop_batch``              An EOB record with the stop flag leaves the block
``c_reprime``                 A censoring window starts to re-prime after a run of censored
                              cells
``c_edge_lead``               Both halves are valid, an edge is found and the leading half is
                              taken
``c_edge_lag``                The same with the lagging half taken
``c_record_backpressure``     A record beat is held while the host is not ready
``c_zero_row_overlap``        A zero-row cell leaves ``apv_ingest`` after the next frame's
                              start of frame and one more of its beats have been accepted
============================  =============================================================

A particle refused for want of a track slot has no cover point. The coast and end pass leaves a free slot for every unheld particle because ``MAX_TRACKS`` equals ``MAX_PARTICLES``, so the refusal arm of ``apv_tracks_update`` is excluded and the case ``track_table_full`` shows the slot rule at work on a full table instead.

Results
-------

These figures were produced by ``make coverage`` in the CI run (``.ci/run``) on a clean clone of beeff4f, with 76 cases, side by side with the other CI targets.

=========  ======================  =====================
Unit       Lines                   Branches
=========  ======================  =====================
assign     213 of 213, 100.0%      60 of 60, 100.0%
common     75 of 75, 100.0%        258 of 258, 100.0%
detect     498 of 498, 100.0%      122 of 122, 100.0%
fit        384 of 390, 98.5%       101 of 102, 99.0%
ingest     230 of 230, 100.0%      74 of 74, 100.0%
pstore     283 of 283, 100.0%      68 of 68, 100.0%
regs       211 of 247, 85.4%       52 of 56, 92.9%
search     748 of 753, 99.3%       226 of 228, 99.1%
top        9 of 9, 100.0%          0 of 0
tracks     1,090 of 1,090, 100.0%  327 of 330, 99.1%
total      3,741 of 3,788, 98.8%   1,288 of 1,298, 99.2%
=========  ======================  =====================

Both totals meet the 90% target, and the statement blocks reach 96.0% (791 of 824). Every one of the 27 cover points is hit, so ``make coverage`` passes. The fewest hits are 9, for ``c_walk_cut``, 19, for ``c_first_frame_after_stop``, and 31, for ``c_stop_batch``. Note that ``apv_regs`` alone is under 90% of lines, for the tool reason given below.

Exclusions
----------

The exclusions are in ``dv/coverage/exclusions.txt``, one a line, as the file, the text of the excluded line and the reason. An exclusion removes that line and every branch arm that starts on it. The text must match exactly one line of the compiled copy, so a stale exclusion fails the target.

=================================  =====================================================
Excluded line                      Reason
=================================  =====================================================
fit, default of the back state     Defensive default. The case lists all four encodings
                                   of the state.
fit, cap drop count saturation     Unreachable. The count restarts every frame, and a
                                   frame holds at most 327,680 peaks because two peaks
                                   are never neighbours, far below the 20-bit limit.
fit, zero width or height when     Unreachable. The register block clamps the width to
the position limits are formed     at least 64 and the height to at least 16.
tracks, r1 and r2 squared          Unreachable. The register block limits their exponent
saturation                         to 2, so the square is at most 57,600.
tracks, rb squared saturation      Unreachable. The register block corrects rb above 24
                                   pixels, so the square is at most 589,824, under the
                                   20-bit limit.
tracks, particle refused for want  Unreachable, as explained under the cover points. The
of a slot (three lines)            ``if`` line and the two lines of its body are listed.
=================================  =====================================================

Misses
------

The 47 missed lines and 10 missed branches fall into three groups.

Not measurable with Verilator 5.052. A branch whose body returns from a function is never counted, and neither is a ``case`` item that returns. This was checked on a small module in which the same function written with a result variable counts correctly. It accounts for the correction functions and the read multiplexer of ``apv_regs``, the position clamp of ``apv_fit`` and the row width function of ``apv_search_step``. The cases ``illegal_register_values`` and ``register_map_access`` write illegal values and read registers back, and they pass, but the figure cannot show which arms they took. These lines are counted as misses rather than excluded.

Paths that no case reaches yet:

- A fallback peak or a stop entry that reaches the fitter while its job slot is busy (``apv_fit``, the ``else`` arms of ``job_free``).
- A search box that ends on its last bin row (``apv_search_step``, ``CTX_DRAIN``).

Saturation that only a very long run reaches: the 32-bit STAT counters, the 32-bit linking cycle counters and a track age of 4,095 frames. The age can be reached by a case of about 4,100 small frames. The counters would need a way to preload them, which the RTL does not have. ``make unit-regs`` reaches counter saturation by forcing the counter register of ``apv_regs``, outside the coverage build.
