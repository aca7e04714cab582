Design review
=============

The architecture was reviewed before design work by working concrete cases through it. Each finding below gives the failing case, its severity, the fix in the design and the test or run that covers it. A second review of the plan added cases R1 to R4, and a review of the revision that replaced births by one-point tracks and mapped the storage to the SRAM macros added findings 13 to 17. A review of the change that shortened the store's reads and chained the reads of a search walk, made to bring the first linking at the largest radii under its limit, added findings 18 and 19. A test named here is a case in ``dv/tests/cases`` run by ``make test`` unless stated otherwise. Every covering test named here exists and passes.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - A peak on pixel row 16 fitted 0.2 pixel up lands in bin row 0 after its heads were written, so about 3% of records are lost or placed 16 pixels off.
     - high
     - Records are binned by fitted position and two bin rows stay open. A row is closed only when no later record can reach it.
     - ``bin_edges``, with the exactly-once check
   * - 2
     - With a 256x200 geometry, or after a short frame, bin rows outside the frame hold random heads, and a walk reads phantom records or loops. A circle left of x = 0 wraps to the previous bin row.
     - high
     - Every bin row of the geometry is written at frame end, walks are clipped to the slot's geometry, and a next index at or above its own index ends a list.
     - ``small_geometry_random_ram``, ``short_frame``, ``corners``
   * - 3
     - After run = 0 only one more linking ran, so the orphans of the second-last frame and the whole last frame never left, and a restart could link across the stop.
     - high
     - The received frames are linked to the end with empty stand-ins, every track then ends with reason stop, and a restart is a new epoch.
     - ``run_stop_restart``, ``geometry_change``, ``repeated_stops``, with the exactly-once check, and ``stop_after_slot_reuse_geometry`` and ``stop_after_slot_reuse_gap``, whose stop linkings start after the next run has reused the slot of the last frame
   * - 4
     - Host back-pressure over several frames let frames k+4 and k+5 overwrite slots k and k+1 before linking k ran.
     - high
     - A linking whose frames were overwritten is skipped and its tracks end late. A reopened slot counts its unreported particles as late drops.
     - ``host_stall_late`` (a skipped linking) and ``host_stall_deadline``, with the exactly-once check
   * - 5
     - The LINK values that a linking used depended on when frame k+2 closed relative to the next start of frame.
     - medium
     - Each slot keeps the LINK copy of its own start of frame, and linking k uses frame k+2's copy.
     - ``midframe_register_writes``
   * - 6
     - Nearest-neighbour births were wrong when particles move further than their spacing (93.8% correct links at 8 pixels a frame).
     - high
     - First fixed by confirming a birth with its straight continuation. Births are now one-point tracks, and a one-point track claims only near particles whose straight continuation finds a frame-(k+2) particle within r2, ranked by that continuation's miss.
     - ``make measure-link`` (``doc/results.rst``)
   * - 7
     - A 26-bit claim entry could not hold the no-match key (up to 65536 + 57600) and a valid bit.
     - medium
     - First a 31-bit entry. Since finding 14 the entry is 36 bits: valid, holder 13 bits, key 22 bits.
     - ``unit-assign`` and ``max_r1``
   * - 8
     - The end-of-frame flush needed about 325 idle cycles, and a legal sensor leaves fewer. Peak FIFO entries had no frame tag.
     - medium
     - The zero row advances every cycle and may overlap row 0 of the next frame. FIFO entries are framed by in-band start and end markers, which tell one frame from the next.
     - ``back_to_back_zero_blanking``
   * - 9
     - Censoring locked both halves at the dark level next to a bright wall, so a glare band produced about 9,000 false peaks a frame.
     - high
     - A half that censors more than 8 cells in a row accepts the next REF cells uncensored.
     - ``glare_and_wall``
   * - 10
     - Frame close was raised at the last record write, before the last bin heads, so linking read a stale head in the last bin row.
     - medium
     - Close waits for the last head write.
     - ``bin_edges`` (last particle in the bottom bin row), ``small_geometry_random_ram``
   * - 11
     - Detection state advanced per cycle, so a one-cycle stall changed which lagged mean censored a cell.
     - medium
     - Detection advances by beats only and every lag is in beats.
     - ``stalls_a`` and ``stalls_b`` (same expected records), ``row_tail_pauses`` (pauses at chosen beats)
   * - 12
     - A 13-bit next field had no null value, and a wrapping 20-bit track ID could repeat among live tracks.
     - low
     - The end-of-list rule of finding 2, and an ID made of a generation count and the slot index.
     - every case, through the testbench's live-ID uniqueness check, and ``track_table_full`` for slot reuse
   * - R1
     - Row-start priming with a partial window inflates the deviation, so a particle in the first 34 or so columns of a row is missed where the same particle further right is found.
     - medium
     - Every cell up to the first complete lagged window takes its reference from the prime block of the first REF cells. The first design took the mean of the whole block, which a particle in it raised, so every early cell took a deviation that grew with the particle's amplitude and the particle was still missed. The prime block is now the first 16 cells at both window sizes, and its means come from its darkest beat, so a particle that leaves one beat of it free, as every particle narrower than nine cells does, raises neither the mean nor the deviations.
     - ``row_start_particle``, ``row_start_prime_ref8``, ``row_start_prime_ref16_pairs``, ``row_start_spots_ref8``, case ``row_start_prime`` of ``make unit-detect``, and ``make model-test`` (at the row start a cross-shaped particle passes wherever the same pattern 128 pixels along passes, lone at ref 8 and in pairs at ref 16 with guard 0 to 3, and so does a lone Gaussian spot at ref 8 with guard 1 to 3)
   * - R2
     - Frames arriving while a geometry change drains had no defined slot, and the stand-in frames had no LINK copy.
     - medium
     - The end of a run travels in order with the frames to the store and the sequencer. New frames are stored at once, and the last two linkings of the old run read every frame after its last frame L as empty and use frame L's LINK copy.
     - ``geometry_change``, ``repeated_stops``, ``stop_after_slot_reuse_geometry``, ``stop_after_slot_reuse_gap``
   * - R3
     - The last row of a frame was detected with the next frame's DETECT values when frames follow without blanking.
     - medium
     - Ingest keeps the committed set of each frame, selected by the frame bit that travels with the cells, until its last row has been evaluated.
     - ``last_row_detect_commit``
   * - R4
     - A NEW record carries frame k but leaves in the batch of frame k+1, three frames behind the sensor.
     - medium
     - Fixed. Births are replaced by one-point tracks, so an unheld particle of frame k+1 leaves as NEW in the batch of frame k+1, beside the TRK records of that frame.
     - ``single_frame_particle``, ``new_and_trk_same_batch``, and the accounting check of every case, which closes each frame in its own batch
   * - 13
     - The claim entry and the round state shared one word, although the claim table is indexed by particle and the round state by track. A claim by track 42 that evicts track 17 from particle 900 writes words 900, 42 and 17, and a claim on particle 17 in flight at the same time writes back track 17's old state, so the eviction is lost.
     - high
     - The claim table and the round state are separate arrays. The round state is packed 32 tracks to a word, and every read-modify-write of it, the victim's included, is forwarded from the last word built.
     - ``unit-assign``: case ``eviction_then_neighbour`` (track 42 evicts track 17 from particle 900, then claims on particle 17 follow at once) and a random stress against a reference; ``make formal`` (packed-word property)
   * - 14
     - A 16-bit distance field reaches 8 pixels, but one-point keys were planned to run to rb, so tracks 11 and 12 pixels from one particle truncated to 58,368 and 16,384 and the farther one won.
     - high
     - 20-bit distance, 22-bit key and a 36-bit claim entry. The one-point key was later changed to the continuation miss, which also fits.
     - ``unit-assign``: case ``one_point_distances`` (keys of tracks 11 and 12 pixels away and at rb = 24, in every claim order); ``onepoint_key_distance``
   * - 15
     - With every unheld particle needing a track slot, coasting tracks took slots from real particles, and at 8,192 particles a frame about 100 particles a frame became link drops.
     - high
     - The coast and end pass ends just enough coasting tracks, in slot order, that every unheld frame-(k+1) particle finds a slot.
     - ``crowded_frame_gaps`` (8,192 particles, tracks leaving the frame, gap 1 to 3, no link drop), ``track_table_full``
   * - 16
     - The start-of-run linking with 8,192 one-point tracks needed about 300,000 cycles at rb = 20 and over a frame at rb = 31, and a late linking that ended every track left the next linking with one-point tracks only, so it was late again and no TRK record was ever emitted.
     - high
     - rb is at most 24 pixels, a one-point track checks at most its 8 nearest particles, established tracks are searched first, and at the deadline only tracks without an outcome end late while every frame-(k+1) particle is still reported. Each search lane reads frames k+1 and k+2 through ports of their own.
     - ``make measure-linktime`` (every linking judged, the first included), ``late_start_recovery``
   * - 17
     - The plan said both that the first linking of a run has no tracks and that it has 8,192 one-point tracks, so the NEW tracks of the first frame would never have been linked.
     - medium
     - An update-only pass over the first frame f0 starts its one-point tracks, with a batch of its own, and linking f0 links them.
     - ``first_frame_of_run`` (after reset and after a stop), with the exactly-once check
   * - 18
     - With the rows of a collecting walk clipped in the row step, the ready of a search lane counted its free contexts from the next walk state, so the row clipping and the store answers lay in front of the ready flops. Synthesis of the lane alone gave -22.6 ps at 480 MHz.
     - high
     - A lane counts its free contexts from the new job, the taken result and the abort, the only events that free or fill a context. Assertion ``a_free_next`` checks the count against the next walk state in every cycle.
     - ``make synth``, ``make pnr BLOCK=apv_search`` (the lane), ``make unit-search``
   * - 19
     - The flag that lets waiting contexts go ahead of chained reads dropped when a waiting context lost its room for a record answer, so chained reads passed those contexts again (about 10,000 times a port in one run of the search testbench), against the rule that the waiting contexts go first until one of them has sent its read.
     - low
     - The flag holds while any context waits for the port. No starvation was seen either way (at most 42 cycles in the waiting states).
     - ``make unit-search`` with assertion ``a_waiting_go_first``
