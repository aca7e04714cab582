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

The cover points sit in bind modules under ``dv/coverage/``, outside the RTL. Events that are visible at the top level are taken from the ports and the counter events of ``apv_top``. Evictions, re-priming and the edge decision have no port, so their binds name signals inside ``apv_assign``, ``apv_detect_window`` and ``apv_detect_thresh``. A rename of one of those signals breaks the coverage build, which is intended.

=========================  ================================================================
Cover point                Event
=========================  ================================================================
``c_evict_round1`` to      A claim evicts the holder of a particle in round 1, 2 and 3
``c_evict_round3``
``c_birth_refused``        A birth is refused because the track table is full
``c_fifo_drop``            A peak is dropped because the peak FIFO is full
``c_late_end``             An END record with reason late leaves the block
``c_late_batch``           An EOB record with the late flag leaves the block
``c_skipped_batch``        An EOB record with the skipped flag leaves the block
``c_stop_end``             An END record with reason stop leaves the block
``c_stop_batch``           An EOB record with the stop flag leaves the block
``c_reprime``              A censoring window starts to re-prime after a run of censored
                           cells
``c_edge_lead``            Both halves are valid, an edge is found and the leading half is
                           taken
``c_edge_lag``             The same with the lagging half taken
``c_record_backpressure``  A record beat is held while the host is not ready
``c_zero_row_overlap``     A zero-row cell leaves ``apv_ingest`` after the next frame's start
                           of frame and one more of its beats have been accepted
=========================  ================================================================

Results
-------

These figures were produced by ``make coverage`` with 8 jobs. The coverage build took 55 s, and the 43 cases with the report took 104 s, of which 81 s are the ``over_cap`` case alone, so the whole target took 2 minutes 40 seconds. On the same machine under load from other builds, the target took up to 7 minutes 36 seconds.

=========  ====================  =====================
Unit       Lines                 Branches
=========  ====================  =====================
assign     154 of 154, 100.0%    54 of 54, 100.0%
common     25 of 25, 100.0%      120 of 120, 100.0%
detect     428 of 428, 100.0%    116 of 116, 100.0%
fit        381 of 387, 98.4%     102 of 104, 98.1%
ingest     187 of 187, 100.0%    64 of 64, 100.0%
pstore     234 of 234, 100.0%    60 of 60, 100.0%
regs       185 of 218, 84.9%     45 of 48, 93.8%
search     685 of 691, 99.1%     199 of 202, 98.5%
tracks     866 of 870, 99.5%     247 of 250, 98.8%
total      3145 of 3194, 98.5%   1007 of 1018, 98.9%
=========  ====================  =====================

Both totals meet the 90% target, and the statement blocks reach 95.1%. Every one of the 15 cover points is hit, so ``make coverage`` passes. The fewest hits are 7, for ``c_evict_round3`` and for ``c_stop_batch``. Note that ``apv_regs`` alone is under 90% of lines, for the tool reason given below.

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
ingest, zero-row black level and   Unreachable. A start-of-frame beat that also ends its
frame bit taken from a new frame   frame needs a frame of one beat.
tracks, r1 and r2 squared          Unreachable. The register block limits their exponent
saturation                         to 2, so the square is at most 57,600.
tracks, rb squared saturation      Unreachable. The exponent is limited to 4, so the
                                   square is at most 921,600, under the 20-bit limit.
tracks, EOB link drop saturation   Unreachable. The unlinked count is at most the 8,192
                                   particles of one frame.
=================================  =====================================================

Misses
------

The 49 missed lines and 11 missed branches fall into three groups.

Not measurable with Verilator 5.052. A branch whose body returns from a function is never counted, and neither is a ``case`` item that returns. This was checked on a small module in which the same function written with a result variable counts correctly. It accounts for 38 of the 49 missed lines: the correction functions and the read multiplexer of ``apv_regs`` and the position clamp of ``apv_fit``. The cases ``illegal_register_values`` and ``register_map_access`` write illegal values and read registers back, and they pass, but the figure cannot show which arms they took. These lines are counted as misses rather than excluded, and they will count once the functions assign a result variable and return it at the end.

Paths that no case reaches yet:

- A stop that arrives while a linking is in its late pass (``apv_tracks_seq``, ``SEQ_LATE`` going to ``SEQ_STOP``). A case would stop the run while the host holds the record stream long enough for the last linking to reach its deadline.
- A fallback peak or a stop entry that reaches the fitter while its job slot is busy (``apv_fit``, the ``else`` arms of ``job_free``). A case would need saturated or border peaks close together in raster order.
- The birth skid buffer of ``apv_search``, which holds a birth result while the track unit is not ready.

Saturation that only a very long run reaches: the 32-bit STAT counters, the 32-bit linking cycle counters and a track age of 4,095 frames. The age can be reached by a case of about 4,100 small frames. The counters would need a way to preload them, which the RTL does not have.
