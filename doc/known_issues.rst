Known issues
============

This list holds every test that fails, every target that is missed, every check that was not run and every weakness found so far, each with its reason. No top-level case is listed as failing in ``dv/tests/known_failures.txt`` at present.

Missed targets and checks not run
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and best figure
   * - Timing at 480 MHz
     - ``make synth`` meets 480 MHz at the slow corner on the current RTL, with a worst slack of +22.4 ps before placement and wires, on the path from the frame register of the ``apv_tracks`` sequencer to its linking figure counters. The same logic gave +115.8 ps, +73.0 ps, +116.9 ps, +5.7 ps and +168.3 ps in earlier runs, as ABC mapped it differently, so this path has little margin in synthesis. It had no negative slack in the layout of ``apv_tracks``. Timing after placement, clock tree and routing has been seen only for the units that were laid out (below), so the block as a whole is not signed off.
   * - Layout (``make pnr``)
     - ``make pnr`` does not pass. One run of it on 26525f8 (``make pnr BUILD=<folder> PNR_CORES=4 PNR_ROUTE_CORES=6 PNR_JOBS=8``, every block synthesized and laid out from scratch, with ``apv_pstore`` and ``apv_tracks`` taken on by hand with ``PNR_ROUTE_CORES=8`` after their global route) gave:

       - ``apv_regs``, ``apv_ingest``, ``apv_assign``, ``apv_fit``, ``apv_detect`` and the search lane: routed, 0 DRC, no negative slack at either corner (Layout, Results).
       - ``apv_pstore``: routed with 0 DRC, but WC setup -14.1 ps (-212.9 ps in all) and BC hold -14.6 ps (-1,210.8 ps in all). After global route it had +4.8 ps of setup, on paths from ``i_req`` through the RAM arbiters to the pin flops of the head RAMs of slot 3, and +8.6 ps of hold against the 10 ps margin asked. Not mended.
       - ``apv_search``: its flow synthesis now passes (a separate trial on a floorplan-stage abstract of the lane had +253.7 ps at the floorplan), but global route stopped with congestion (GRT-0116, 93,994 overflow on M2 and 49,066 on M3). Not investigated.
       - ``apv_tracks``: after global route +36.3 ps setup and +22.6 ps hold; its detailed route ran, but the run ended before its corner report, so it has no result.
       - ``apv_top``: not run, because ``apv_search``, ``apv_pstore`` and ``apv_tracks`` have no passing abstract. Its synthesis and floorplan were tried on floorplan-stage abstracts of every block (passed, +790.8 ps at the floorplan, die 733 um square); that is not a layout.

       Detailed routes need 3 to 21 GB each and only one large one fits in 24 GB at a time, so a full ``make pnr`` takes longer than one session; the large routes ran one after another.
   * - CI run time
     - ``.ci/run`` took 18.1 minutes (1,083 s, its make step 1,070 s) on a clean clone of 355e37f, whose RTL is that of main, with an empty environment, against a budget of 40 minutes, on an 8-core machine that ran nothing else. It passed 76 cases on each of the behavioural, macro and coverage builds. Its ``make mutants`` ran 56 rows (52 killed, 3 proved equivalent, 1 waived), and ``make coverage`` gave 98.8% of lines and 99.3% of branches with all 27 cover points. CI runs the targets side by side as ``make -k -j$(nproc)``, so its run time grows quickly on a loaded machine: an earlier run on beeff4f beside the detailed route of the search lane on 7 threads took 34.9 minutes. The formal proof of ``apv_assign`` has a wall-clock limit of 30 minutes for that reason, and a proof that reaches it fails.
   * - Register rules at the top level
     - The top-level testbench does not reach counter saturation or the ``LINK`` figures at 0xFFFFFFFF and cannot see the cycle of an event. ``make unit-regs`` checks these rules at the ports of ``apv_regs``: saturation, an event or a finished linking in the cycle of ``STAT_CLEAR``, an event in the cycle of the clearing write of its status bit and a counter read in the cycle of its event. It brings the counters near 0xFFFFFFFF by forcing the counter register of ``apv_regs``, because 2^32 events do not fit in a test. It maps the event port to the counters by the names of its fields, which the specification does not describe, and accepts ``STAT_TRACKS`` with the live count of the read's cycle or of the cycle before. At the top, ``o_irq`` is checked against ``IRQ_STATUS`` at every read of it, against ``IRQ_ENABLE`` every cycle and against the causes that the records prove (batch done, drop, late, accounting lost). The input-error cause has no record and is checked there only through reads of ``IRQ_STATUS`` and the comparison at the end of a case.
   * - Linking time at the largest radii
     - ``make measure-linktime`` and ``make measure-linktime-sweep`` meet the specification's limit of 400,000 cycles at r1, r2 and rb at their largest legal values (7.5, 7.5 and 24 pixels), where the first linking of a run is the longest (Arua-PTV measured results, Linking time). Over 66 scenes, the seven cases of ``make measure-linktime`` and 60 seeds in three scene conditions, it took 339,759 to 359,701 cycles, the worst 40,299 cycles below the limit. That figure is the worst of the scenes that were run and no proof for every scene. The same scenes missed the limit by up to 54,432 cycles on the RTL before the store answered reads sooner and the search lanes chained their reads.

Behaviour to be aware of
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Counts lost after a very long host stall
     - The stored counts and detection drops that a skipped linking reports are kept for the last 32 closed frames. If the host holds the record stream until linking falls further behind, the batches of the frames whose counts were lost report zeros with the counts-lost bit set, ``STAT_ACCT_LOST`` counts them and the accounting-lost interrupt is raised. The accounting rule does not hold for those frames.
   * - Run ends behind a stalled linking
     - A run end is lost only when more than four runs end behind one stalled linking and the last frame of the fifth has also left the 32-frame count history. That run closes without its stop batch, in the same regime as lost counts (Arua-PTV processing, Frame schedule). The cases ``run_ends_queue_full`` (four run ends) and ``run_ends_queue_overflow`` (five) check that every stop batch arrives while the history holds the frames.
   * - Claim rate
     - ``apv_assign`` accepts one claim every second cycle, and an eviction takes one more slot, because every claim needs a read and a write on each one-port macro (claim table and round state), which have no write mask. The linking time figures include this.
   * - Linkings of an ended run
     - A linking of the old run has its deadline at the close of the new run's frame with the same number, as any linking does. With few idle cycles around a stop, the last linkings of a short run can therefore end late, even with few tracks. In a probe with 40 idle cycles before each start of frame, linking 0 of a run of three 64 x 34 frames with eight one-point tracks ended one track late. The cases ``stop_after_slot_reuse_geometry`` and ``stop_after_slot_reuse_gap`` leave 1,500 idle cycles before the next run for that reason.
   * - One-point key
     - The architecture ranks the candidates of a one-point track by their distance from its position. The design ranks them by the miss of their straight continuation in frame k+2, because the distance key gave 97.8% correct links in the reference model on the 10-pixel vortex, below the 99% target, and the miss key gives 99.6% (Arua-PTV processing, Linking).

Timing-dependent outcomes
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Peak FIFO drops
     - The reference model assumes no FIFO drop, so a case that drops peaks at the FIFO (``peak_fifo_full``) is checked by its accounting only.
   * - Late, skipped and cut linkings
     - The reference model has no late path. The cases ``host_stall_deadline``, ``host_stall_late``, ``host_stall_cut_walk``, ``host_stall_counts_lost``, ``late_start_recovery`` and ``reset_mid_linking`` are checked by accounting, order and flags, not record by record. Their stalls are tuned in cycles, so a much faster or slower linking could make a case miss its purpose. Each of them lists the records it must produce (a late batch, a late END record, counts lost), so such a drift fails the case. ``reset_mid_output_backpressure`` is compared record by record, and the testbench checks at its reset that a record beat is waiting, that the host is inside the batch of frame 1 and that ``LINK_TRACKS`` shows the linking of that batch unfinished.
   * - Ignored starts of frame
     - A narrower frame that follows with too little blanking is ignored by the RTL. The model does not predict it, so ``narrow_frame_ignored`` is checked by accounting and a batch count worked out by hand. A start of frame is also ignored while the peak FIFO is congested, which needs broken frames in quick succession. ``malformed_marker_flood`` is checked by accounting, with its EOB count taken from ``STAT_FRAMES`` once it settles (the frames the model numbers less ``STAT_FRAMES`` were ignored) and ``STAT_INPUT_ERR`` only bounded, between the ignored starts of frame and those plus the errors the model counts, because the malformed beats inside an ignored frame are not counted and which frames are ignored depends on timing.
   * - Cut walk and given-up linking
     - When a reopened frame-(k+1) slot cuts the update pass before it reports any particle, the records can look the same as those of a linking given up before its update pass, so the top-level testbench accepts either. The tracks unit testbench tells them apart. Its give-up runs (``make unit-tracks``, mode giveup) hold back a search, the claim table clear or a round-state look-up until the slot is reopened, so that linkings are given up both before and after their coast pass, and every record and flag of those batches is compared with the testbench's reference.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Link correctness method
     - The measurement first judged links against the scene's ground truth alone, which leaves out particles centred just outside the frame that still light its border rows. The scorer was then changed to rebuild those particles from the case file. Both figures are reported in ``doc/results.rst``, and the change was made after the first result was seen.
   * - Coverage of function returns
     - Verilator 5.052 does not count lines that end in ``return`` inside a function, so some correction functions of ``apv_regs`` and the position clamp of ``apv_fit`` show as missed lines (84.1% of the lines of ``apv_regs``).
   * - Mutant table order
     - The first mutant table was drawn and frozen before any run but committed after the first runs. It was committed unchanged.
   * - Gate-level simulation
     - ``make gls`` runs ``vortex_small`` and ``reset_mid_frame`` on the synthesized netlist in Verilator. Both pass against the model on the netlist of 8e0b72f (208,071 cells), before the block outputs were registered, which also leaves reset from X in Icarus with every control output known. It has not been run on the current RTL. Verilator can only take the netlist after Yosys has flattened every cell into gates, and the PDK's flop model, a UDP with timing checks, is replaced there by a plain rising-edge flop. That run is two-state and without delays, and its C++ is compiled at ``-O0``. The reset from X is checked in Icarus with the PDK's own cell models, but with every input idle. ``make gls-routed`` runs the unit testbench of one laid-out block on its netlist in the same way. The routed ``apv_assign`` from 32023d1 and the routed ``apv_regs`` and ``apv_fit`` from e307865 pass three runs each, the routed ``apv_detect`` from dc92796 passes 28, and ``apv_pstore`` of 2e2470d, before the store read change, passes on its netlist after global route. No routed netlist of ``apv_tracks``, ``apv_ingest`` (no unit testbench) or ``apv_search`` has been simulated, ``gls-routed`` does not link the lane macro of ``apv_search``, and the tracks modes added in this release (the late search idle, and the clear and read at the EOB push) have not run at gate level. The routed runs are two-state and without delays, so the clock tree and hold buffers reduce to wires. They run at full size only, which leaves out the small-table runs and the full, gap, lost and stoplost modes of the tracks testbench, and the signals that a testbench reads inside a block come from an RTL copy of the block, not from the netlist.
   * - Registered search ready
     - ``apv_search`` registers its job ready from the lane readies and a spare flag of each lane, which is set while a lane will still have a free context after taking a job. A copy of the design without the spare flag passed ``make unit-search`` and took about the same number of cycles in its scenarios (for example 300,637 against 300,698), so no test depends on that path, and its linking time benefit was not shown. Two of the new assertions are true by construction and check little: ``a_ready_one_late`` of ``apv_search`` leaves the spare flag out, and ``a_perf_only_after_eob`` of ``apv_tracks_batch`` repeats the register it checks.
   * - Register file collisions
     - A read and a write of the same word of an ``apv_ram_1r1w`` in one cycle is illegal and caught by an assertion, because the register-file macros do not state what such a read returns. The wrapper has no bypass.
   * - Count history flops
     - ``apv_tracks`` keeps a 32-entry history of frame counts in flops for skipped linkings and run ends (32 x 59 bits: the counts, a valid bit, a run-end bit, and the width, height and gap of a run's last frame for its stop linking), and a queue of four run ends (4 x 48 bits). Neither is in the architecture's register list. Keeping the geometry and gap with the run ends added 864 flops and about 4,600 cells to the block, which maps to 47,284 cells in the flow's synthesis, under the architecture's limit of 50,000.
   * - Record FIFO depth
     - The record FIFO of ``apv_tracks`` holds 32 records but sits in a RAM of 64, two ``fakeregfile_64x64`` macros, because ``apv_ram_1r1w`` keeps an array of 4,096 bits or less in flops even when a macro shape is forced. Half of its 8,192 macro bits are unused. A forced shape that maps small arrays would give three ``fakeregfile_32x46`` macros and 4,416 bits. The top-level case ``single_frame_particle`` found the RAM's read and write of one word during reset, which the tracks unit testbench did not, and the RAM ports are gated by reset since.
   * - Row tail drain in detection
     - A row's tail drains behind the first beats of the next row when the sensor pauses just after that row begins. The top-level case ``row_tail_pauses`` reaches that path, as does ``row_start_gaps`` of ``make unit-detect``. Its sensor pauses for 1, 2, 5 or 40 cycles after the first one to four beats of every row, in rows that end in particles, with 16-cell and 8-cell windows, and its records are compared with the model. Both tests also pass on the detection before the fix (bcf2f05), which gives the same entries and only sends some of them later. Replayed through a copy of the detect unit testbench that logs the cycle of every entry, the pixels and pauses of ``row_tail_pauses`` make 27 of 334 entries leave up to 36 cycles later on that detection, against none for the same pixels sent without pauses or with random stalls, and ``row_start_gaps`` makes 2 of 217 entries leave 2 cycles later. A fault on this path that only delays entries is therefore found by no test.
   * - Soak scenes that go late
     - The scene generator's default blanking is meant to keep linking within its deadline. With about 130 noise peaks in a 64 x 24 frame and the default birth radius of 20 pixels, the first linking of a probe scene still went late. Such a scene is then compared by accounting only, so a soak run of this kind checks less than its profile suggests. The case ``row_tail_pauses``, with a particle at the end of nearly every row of a 96 x 48 frame, went late in the same way at the default blanking (its first linking took 7,148 cycles for 59 one-point tracks), so it sets a vertical blanking of 16,000 cycles.
   * - Detection near the row start
     - Near the row start only the leading half of a test cell is valid (Arua-PTV processing, Threshold), so a bright cell in that half raises the threshold by about twice as much as further along the row, where it is averaged with the lagging half. The prime block no longer adds to this, but two cases remain in which the reference model misses a particle at the row start while it finds the same pattern 128 pixels along. At ref 8 with guard 0, a noise-free Gaussian spot of diameter 3 or 4 centred on a half pixel from x = 1.5 to 7.5 is missed, because its own flank lies in the leading half (14 spots of the sweep that ``make model-test`` runs at guards 1 to 3 only). At either reference size, a pair of spots loses its left spot where the right one lies in the left spot's leading half. For example, with ref 8 (``DETECT0`` ref 0), guard 2 and min_amp 24, ``DETECT1`` at its reset value, black level 64, a flat background 100 codes above black with no noise and two Gaussian spots of amplitude 260 codes and sigma 0.7 pixel centred at (5, 6) and (12, 6), the spot at x = 5 is missed: only its leading half is valid, and it holds the other spot, so the threshold is its mean and deviation alone (bg 396, mad 96, threshold 972 against a column sum of 707 with the spots rendered as pixel integrals). The same pair 100 pixels along is found, with the halves averaged to a threshold of 636. Its prime block is clean (m0 303, dm0 4). In a sweep of such pairs 6 pixels apart, amplitude 250, with the left centre from 1 to 23.5 pixels in half-pixel steps at diameters 2.5, 3 and 4 (138 pairs per guard), the left spot is missed at the row start and found 128 pixels along in 16, 27 and 30 pairs at ref 8 with guards 1, 2 and 3 (none at guard 0, where the copy further along loses it too) and in 58 to 76 pairs per guard at ref 16. That sweep was run on the model only and is not a committed test. Lone spots at ref 16 are found at every guard.
   * - Tracks testbench stalls
     - Mode ``lost`` of ``make unit-tracks`` now holds the host until 38 frames have closed with no EOB entering the output FIFO, so each of its seeds reaches the count loss it tests. Modes ``stoplost`` and ``storewait`` still count their stall in frames from its start, so they reach a count loss only on some seeds. Their listed seeds pass (``stoplost`` 92, 39 frames behind, and ``storewait`` 62 and 64, 37 and 38 behind), but seeds 61, 63, 65 and 67 of ``storewait`` fall only 16 behind and seeds 91 and 94 of ``stoplost`` 19 and 18, and fail with "the host stall lost no counts". With the stall of mode ``lost`` all of them passed in a probe. Those modes were not changed.
   * - Register flow control
     - The AXI4-Lite slave takes one write and one read at a time, and its readies follow the state of each channel (Arua-PTV interface, Ports). The specification did not state this until this release. ``make unit-regs`` checks it at the ports of ``apv_regs`` every cycle, as the earlier testbench of the block's designer did.
   * - Search context range checks
     - Each search lane has eight contexts, which use every value of the 3-bit context tag, so ``a_context_range`` of ``apv_search_lane``, ``a_busy_context`` of ``apv_search_dist`` and ``a_pointer_range`` of the arbiters inside a lane hold by construction at the default size. They still check a build that sets fewer contexts with the ``CONTEXTS`` parameter of ``apv_search``, which no test runs.
   * - Search walk reads
     - A search lane sends the next read of a walk in the cycle its answer arrives, except where a walk of frame k+1 moves to its next bin row. That row is first clipped to the search circle by an arithmetic step, so the head read of its first bin follows the answer before it by four cycles instead of one (``make unit-search``, scenario ``walk_timing``, which reports these reads apart). The first linking of a run at the largest radii is limited by such chains of dependent reads, so this is where further time could be won.
