Arua-PTV processing
===================

This page gives the rules that decide every record bit. A model that follows them exactly reproduces the records of the RTL. All arithmetic is on integers, ``>>`` is a floor shift and ``floor`` rounds towards minus infinity. W and H are the width and height committed at the frame's start of frame.

Pixels and column sums
----------------------

For a raw code ``raw(x, y)`` the pixel value is ``p(x, y) = max(raw - black, 0)``, and the pixel is saturated when ``raw`` is 1023. Pixels outside the frame (x < 0, x >= W, y < 0, y >= H) are 0 and never saturated. A broken frame keeps its programmed H for border flags and clamps, although its last evaluated row is the last kept row. The row below that row holds the beats received before the break, with zeros after them (Arua-PTV interface, Sensor stream).

The column sum of cell (x, y) is ``c(x, y) = p(x, y-1) + p(x, y) + p(x, y+1)``, 12 bits.

Scaling by a float factor
-------------------------

For a factor with mantissa m and exponent e, ``scale(v, f) = floor((8 + m) * v * 2^e / 8)``, computed exactly and saturated at 2^24 - 1. For e >= 3 this is ``((8 + m) * v) << (e - 3)``, and for e < 3 it is ``((8 + m) * v) >> (3 - e)``.

Censored running windows
------------------------

Detection works row by row, and each row y is treated alone. Let R be the reference window (8 or 16), r = log2(R), G the guard, and ``c[j] = c(j, y)`` for j = 0 to W-1. One pass over j in increasing order gives every cell an accepted value ``a[j]`` and an accepted deviation ``d[j]``. The leading and the lagging half of a test cell are two windows of this same sequence, so one pass serves both.

Prime block
  The first 16 cells of the row form four groups of four, one for each beat, and group g has the mean ``mg = (c[4g] + c[4g+1] + c[4g+2] + c[4g+3]) >> 2``. The block is 16 cells for both window sizes. The prime mean ``m0`` is the smallest of these means. With h the lowest g whose mean is ``m0``, the prime deviation is ``dm0 = (|c[4h] - m0| + |c[4h+1] - m0| + |c[4h+2] - m0| + |c[4h+3] - m0|) >> 2``.

Window sums
  ``S(j) = a[j-R+1] + ... + a[j]`` and ``D(j) = d[j-R+1] + ... + d[j]``, defined for j >= R-1.

Reference mean
  Cell j lies in beat ``b = j >> 2``. Its reference end is ``e = 4 (b - L) + 3`` with the lag L = 4 beats. If ``e < R - 1`` the reference is ``(m, dm) = (m0, dm0)``, otherwise it is ``m = S(e) >> r`` and ``dm = D(e) >> r``. Note that the lag is counted in beats of the row, not in clock cycles.

Censoring
  The pass keeps a run count of consecutive censored cells and a re-prime count, both 0 at the start of each row. For each j in order:

  #. If the re-prime count is above 0, the cell is accepted (``a = c[j]``, ``d = |c[j] - m|``), the re-prime count drops by one and the run count becomes 0.
  #. Otherwise, if ``c[j] > scale(m, censor)``, the cell is censored (``a = m``, ``d = dm``) and the run count rises by one. When the run count then exceeds 8, the re-prime count becomes R and the run count 0.
  #. Otherwise the cell is accepted (``a = c[j]``, ``d = |c[j] - m|``) and the run count becomes 0.

A half that meets a wall or glare band therefore censors at most 9 cells in a row and then takes the next R cells as they are, so its mean moves to the new level.

The prime means are taken from the darkest beat of the block because every cell up to the first complete lagged window takes its deviation from them. A mean over the whole block would carry a particle in the first cells into the deviation of each of those cells, and k times that deviation can exceed the particle's own excess. A particle that leaves one beat of the prime block free therefore raises neither the reference mean nor the deviations of the cells after it, and a lone particle narrower than nine cells always does. Near the row start only the leading half is valid. A bright cell in that half, such as a second particle or, with guard 0, the particle's own flank, therefore raises the threshold more than it does further along the row, where it is averaged with the lagging half.

Threshold
---------

For test cell x of row y:

- The leading half is valid when ``x + G + R <= W - 1`` and gives ``SL = S(x + G + R)``, ``DL = D(x + G + R)``.
- The lagging half is valid when ``x - G - R >= 0`` and gives ``SG = S(x - G - 1)``, ``DG = D(x - G - 1)``.
- Half means are ``mL = SL >> r`` and ``mG = SG >> r``.

With both halves valid, when ``mL > scale(mG, edge)`` or ``mG > scale(mL, edge)`` the cell takes the half whose mean is nearer to ``c(x, y)``: the leading half when ``|c - mL| < |c - mG|``, otherwise the lagging half. That half gives ``bg = m`` and ``mad = D >> r``. Without an edge the halves are averaged: ``bg = (SL + SG) >> (r + 1)`` and ``mad = (DL + DG) >> (r + 1)``. With one half valid, that half alone gives bg and mad. The width is at least 64, so every cell has a valid half.

The cell passes when ``c(x, y) > bg + scale(mad, k)`` and ``p(x, y) >= min_amp``.

Local maximum
-------------

A cell that passes is a peak when ``p(x, y)`` is greater than each of its neighbours that come earlier in raster order, (x-1, y-1), (x, y-1), (x+1, y-1) and (x-1, y), and at least equal to each of those that come later, (x+1, y), (x-1, y+1), (x, y+1) and (x+1, y+1). Neighbours outside the frame are 0. So exactly one pixel of a plateau wins, and two local maxima are never neighbours. A beat of four cells therefore holds at most two local maxima, and the design takes the threshold of those cells only. The peaks are the same as when every cell is tested first.

A peak carries x, y, the cross of five pixel values (centre, left, right, up, down), its saturation flag (the centre pixel is saturated) and its border flag (x = 0, x = W-1, y = 0 or y = H-1). Peaks leave in raster order.

Peak FIFO and cap
-----------------

Peaks enter a FIFO of 640 entries in raster order. A peak that finds 640 or more entries already in the FIFO is dropped and counted as a FIFO drop. The start and the end of each frame, and the end of a run, pass through the same FIFO as one entry each. They always enter, in 40 entries kept above the 640, and a start of frame that finds more than 648 entries in the FIFO is ignored at the sensor port with its frame, as an input error (Arua-PTV interface, Sensor stream). That keeps room for the entries of the frames already received. Only these two outcomes depend on timing, and a test that compares records exactly must see neither. The first 8,192 peaks of a frame (``MAX_PARTICLES``) that leave the FIFO are fitted and stored, and the later ones are dropped and counted as cap drops.

Fit
---

Logarithm
  For a pixel value v, take ``u = max(v, 1)``, ``n = floor(log2 u)`` (0 to 9), ``t = (u << (9 - n)) - 512`` (0 to 511), ``i = t >> 4`` and ``f = t & 15``. With the table ``T[i] = floor(256 log2(1 + i/32) + 0.5)`` for i = 0 to 32, ``L(v) = 256 n + T[i] + (((T[i+1] - T[i]) * f + 8) >> 4)``.

Quotient
  For a numerator N and a denominator Q, ``qdiv(N, Q)`` is 0 when Q is 0. Otherwise ``q = floor(|N| * 128 / |Q|)``, ``d = (q + 2) >> 2``, d takes the sign of N/Q, and d is clamped to -16 to 16. The result is in 1/32 pixel.

Gaussian fit
  For the x axis with a, b, c the logarithms of left, centre and right: ``dx = qdiv(a - c, 2 (a - 2b + c))``. The y axis uses up, centre and down the same way.

Fallback
  A peak that is saturated or on the border uses a three-point centroid on both axes instead, with a, b, c the pixel values themselves: ``dx = qdiv(c - a, a + b + c)``, and likewise for y. Its fallback flag is set.

Position
  ``X = 32 x + dx`` clamped to 0 to 32 (W - 1), and ``Y = 32 y + dy`` clamped to 0 to 32 (H - 1). The amplitude is the centre pixel value.

Particle store
--------------

The particles of frame f are indexed 0, 1, 2 and on in the order they are stored. A particle at (X, Y) lies in bin ``(X >> 9, Y >> 9)``, at offsets ``X & 511`` and ``Y & 511``. The frame has ``ceil(W/16)`` bins across and ``ceil(H/16)`` bins down.

The walk order of a frame is bin rows from top to bottom, bins from left to right, and inside a bin from the highest particle index to the lowest.

The store has one read port for each search lane and frame and one for ``apv_tracks``, and each port takes one read of a bin head or a record a cycle. The ready of a port comes from a register. It is low from the first edge of reset to the end of the first cycle after reset, and it drops while the port has one read waiting for its RAM and a second read accepted behind it. The answers of a port come in the order of its reads, each flagged for one cycle. A read goes to its RAM (the head array of its slot, or one of the four record banks chosen by the two low index bits) in the cycle it is accepted when no earlier read of its port waits and no other port takes that RAM, and it is then answered ``PS_READ_LATENCY`` (3) cycles after it is accepted. Ports that meet on a RAM take turns, and a read waits at most four cycles for its turn. Its answer therefore comes at most four cycles after the later of two cycles, ``PS_READ_LATENCY`` cycles after its acceptance and the cycle after the answer of the read before it on its port. A port never has more than ``PS_READS_IN_FLIGHT`` (5) reads unanswered. A read of a slot that is filling when it is accepted or when it reaches its RAM is answered with zeros, and so is a head read outside the slot's geometry.

Bin heads are stored four to a word, bins 4i to 4i + 3 of one bin row. The answer to a head read of bin (bx, by) also carries the pair, the head of bin (bx + 1, by), when bx is not the last bin of its word. The pair is zero for the last bin of a word, for a record read and for a read answered with zeros. A word can hold bins beyond the last bin of the geometry, and their pair heads are not meaningful.

Radii
-----

A radius factor with mantissa m and exponent e gives the squared radius ``rsq = floor((8 + m)^2 * 2^(2e + 4))`` in units of (1/32 pixel)^2. Squared distances use the same unit, ``dist2(P, Q) = (Px - Qx)^2 + (Py - Qy)^2``, and a point is within radius r when ``dist2 <= rsq``.

Linking
-------

Linking k uses frames k+1 and k+2 and the LINK values of frame k+2. Each live track has a position p (11.5), a velocity v (signed, 1/32 pixel, saturated to -1023 to 1023 per axis), a one-point flag, an age (saturating at 4095), a gap count and an ID. A one-point track was started from a single particle in the linking before. It has no velocity yet (v = 0), and its age is 0. Every other live track is established. The tracks of linking k are the live tracks at its start, and their latest point or prediction is in frame k.

Established search
  For an established track t, ``q1 = p + v``, not clamped. Its candidates are the frame-(k+1) particles c with ``dist2(c, q1) <= r1sq``, of which the ``max_cand`` smallest by (dist2, index) are kept. For each kept candidate, ``q2 = 3c - 2p - v``. If some frame-(k+2) particle lies within r2 of q2, the key is the smallest such dist2. Otherwise the key is ``2^20 + dist2(c, q1)``.

One-point search
  For a one-point track t at p, the near particles are the frame-(k+1) particles c with ``dist2(c, p) <= rbsq``, of which at most the 8 smallest by (dist2, index) are taken, in that order. A near particle c is confirmed when some frame-(k+2) particle lies within r2 of its straight continuation ``q2 = 2c - p``, not clamped. The candidates are the first ``max_cand`` confirmed near particles in that order, and the key of each is ``2^21`` plus the smallest dist2 of a frame-(k+2) particle from q2, the same miss distance that ranks the candidates of an established track. An unconfirmed near particle is never a candidate.

  The key is the continuation miss, not the distance from p, because a one-point track that takes its nearest confirmed particle links wrongly where particles move further than their spacing: on the 10-pixel vortex of the link correctness measurement the reference model gave 97.8% correct links with the distance key and 99.6% with the miss key.

Keys and ranks
  A key is 22 bits: bit 21 is set for a one-point track, bit 20 is set for an established candidate with no frame-(k+2) match, and bits 19:0 hold a squared distance (the miss distance, or for a no-match key the distance from q1). The ranked list of a track orders its candidates by (key, index), and rank 0 is the first. Every key of an established track is below every key of a one-point track, so a one-point track never takes a particle from an established track.

Claim rounds
  Round 1 runs a search for every live track and claims its rank-0 candidate. Round 2 runs a search for every track marked for round 2 and claims the candidate after the one it last claimed, and round 3 does the same for round 3. A claim by track t with key c on particle P succeeds when P is free or when its holder u has ``(key_u, u) > (c, t)``, where tracks compare by their slot. Then t holds P, and u holds nothing and, in rounds 1 and 2, is marked for the next round. A claim that fails marks t for the next round, in rounds 1 and 2. A track whose list has no candidate at the wanted rank claims nothing and holds nothing. The outcome of a round does not depend on the order of its claims. Inside each round every established track is searched before any one-point track, which matters only when the linking is cut at its deadline.

Search lanes
  Two search lanes run the searches of a round side by side. Each lane holds up to ``SEARCH_CONTEXTS`` (8) jobs in flight, one per context, and a build can set fewer with the ``CONTEXTS`` parameter of ``apv_search``. A job takes the lowest free context of a lane, and a new job goes to the other lane than the last one unless that lane has no free context. A context keeps its walk state and a list of up to 8 near particles sorted by (dist2, index). An established track uses the first ``max_cand`` places of the list and a one-point track all 8. Each entry holds the squared distance, the particle index and the particle's offset from the walk centre, and a context keeps a matched flag for each entry. Once the list is complete, the first 4 places are reused for the result. The best continuation miss of a candidate replaces its distance, and a one-point track moves each near particle that it confirms to the next of these places. Contexts and lists are held in flops. A lane sends the next read of a walk in the cycle in which the answer before it arrives, ahead of the contexts that wait for the port. Once that has held back a waiting context, the waiting contexts go first until one of them has sent its read. When a walk moves to the next bin of a row and the head read before it came with a pair, the lane takes that bin's head from the pair instead of reading it, and moves past the bin when it is empty. The number of contexts and the order and timing of reads set only how fast the searches run, never a claim, so the records do not depend on them.

Coast and end
  The pass visits the live tracks in slot order. A track that holds nothing after round 3 ends with END reason lost when it is a one-point track or when its gap count has reached the gap register, and otherwise it coasts: ``p = p + v`` clamped to 0 to 32 (W - 1) and 0 to 32 (H - 1) of frame k+1's programmed geometry, gap + 1, age + 1. An END record gives frame k+1 and the position and age before the pass, and the track's slot is freed.

  Every frame-(k+1) particle that no track holds will need a free slot in the update pass, and a measured particle outranks a prediction. Let U be the number of frame-(k+1) particles held by no track after round 3, F the number of free slots before the pass (``MAX_TRACKS`` minus the live tracks), and E the number of tracks that end by the rule above. When ``U > F + E``, the first ``U - F - E`` tracks in slot order that would coast end instead, with END reason lost, as above.

Update
  In the walk order of frame k+1, a particle held by track t updates it: ``v = c - p`` (saturated), ``p = c``, gap 0, age + 1, one-point flag clear, and it emits TRK with the updated position and age, the age after the increment. A particle that no track holds starts a one-point track in a free slot, with ``p = c``, ``v = 0``, age 0 and gap 0, and it emits NEW with frame k+1 and age 0. If no slot is free the particle is a link drop of frame k+1, counted as a table drop. The coast and end pass leaves enough free slots whenever ``MAX_TRACKS`` is at least ``MAX_PARTICLES``.

First frame of a run
  The first frame f0 of a run has no linking before it. As soon as f0 closes, an update pass over frame f0 runs alone: every particle of f0 starts a one-point track and emits NEW with frame f0, in walk order, and the batch closes with an EOB record for frame f0. Linking f0 starts after that pass, once frame f0+2 has closed, and its tracks are these one-point tracks. If frame f0 has been overwritten in the store when its pass would start, the pass is skipped like a linking: every particle stored for f0 is a late link drop, and its EOB has the late and skipped bits set.

Track slots and IDs
  A freed slot is pushed on a free list. A new track takes the most recently freed slot, or else the lowest slot never used since reset. A slot taken from the free list gets its old generation plus one, modulo 256, and a slot used for the first time gets generation 0. The ID is ``generation * 8192 + slot``.

Frame schedule
--------------

Frame f is stored in slot f mod 4. It closes when its last record and its last bin head are written. Linking k starts when frame k+2 has closed and linking k-1 has finished, or for k = f0 the update pass of the first frame. Linking k must finish before frame k+3 closes.

If frame k+3 closes first, linking k issues no further search. Claims already applied stand. A track that holds a particle keeps it, and a track that had already been given its final outcome (no candidate left, or three rounds done) is handled by the coast and end pass as usual. Every other track ends in the coast and end pass with END reason late, in slot order among the lost END records, and the EOB has the late bit set. Tracks that end late count in E of the slot rule, because they free their slots too. The update pass then runs to the end, so every frame-(k+1) particle is still reported as TRK or NEW. Which tracks end late depends on cycle timing.

A linking whose frame k+1 or k+2 has been overwritten in the store when it starts is skipped. It reads nothing from the store, every live track ends with END reason late in slot order, the particles stored for frame k+1 are counted as late link drops of frame k+1, and its EOB has the late and skipped bits set. If the slot of frame k+1 is reopened for writing while the update pass still walks it, which needs a host stall of several frames, the walk stops there and the particles it has not reported are late link drops of frame k+1. Where the walk stops depends on cycle timing, but it reports a particle only when the particle's record was read from the store before the reopen. Every track that holds one of those particles then ends with END reason late, in slot order, after the TRK and NEW records of the walk. If the slot is reopened before the update pass starts, the linking is given up like a skipped one: every live track ends late and every particle of frame k+1 is a late drop, but the EOB has only the late bit. A track that already coasted in the coast and end pass of that linking ends with its coasted position and age.

Records wait for the host in an output FIFO of 32 records, held in two register files behind a head of four records in flops. The stream carries one beat a cycle while records are waiting and the host takes them. Every pass that writes records, and the EOB of a batch, goes on only while at most 24 records wait, so host back-pressure stalls phases 2 and 3, and a long stall can make a later linking late or skipped. The claim rounds never wait for the host.

The late bit of an EOB is set when the deadline stopped phase 1, when the linking started after frame k+3 had closed, or when a reopened slot cut or gave up the linking. A deadline that falls in phase 2 or 3 does not set it. Phase 1 includes the cycle in which round 3 finishes, so a deadline in that cycle sets the late bit although every search has finished, and the batch then has no late END record.

The counts that a skipped linking reports (stored particles and detection drops of frame k+1) are kept in a history of the last 32 closed frames. If linking falls so far behind that a frame's counts have left the history before its batch, that batch reports 0 stored particles, 0 detection drops and 0 link drops, its EOB has the counts-lost bit set, ``STAT_ACCT_LOST`` rises by one and the accounting-lost interrupt is raised. The accounting rule then does not hold for that frame, and the host is told so.

The end of a run is kept with the counts of its last frame, so it is found while that frame is in the history. The first four run ends that wait for their stop linkings are also kept by frame number and are found however far linking falls behind. A run end that arrives while four others wait, and whose last frame leaves the history before linking reaches it, is lost. That run then has no stop batch and no END stop records, and the first frame of the next run gets no first-frame pass but is reported by a skipped linking, like the frames before it.

Stop, geometry change and restart
---------------------------------

A run ends at a start-of-frame beat where ``CTRL.run`` is 0, or where the committed width or height differs from that of the previous numbered frame, while the run has at least one numbered frame. A start of frame that is ignored because the previous frame's last row is still being evaluated also ends the run, because its registers are committed and its width differs. A start of frame ignored because the peak FIFO is congested commits its registers too, so it ends the run when ``CTRL.run`` is 0 or the width or height has changed, and otherwise the run goes on without that frame. The end of a run travels in order with the frames, after the close of the run's last frame L and before the start of the next run's first frame, which is frame L+1. The frames already received are linked to the end: linkings L-1 and L read every frame after L as an empty frame, which has the geometry and the LINK copy of frame L. Frames of the new run are stored at once, in their own slots, with the usual deadlines. Linking L skips its claim rounds and its update pass, every live track takes the coast and end pass as holding nothing, and then every track still live ends with END reason stop, in slot order, before that batch's EOB, which has the stop bit set. So every stored particle of the old run has left. A run of one frame f0 = L has its first-frame pass and then linking L alone, in which every one-point track ends lost before the stop records. The first frame of the new run is frame L+1, and its update pass starts only after linking L has finished. Track slots, the free list and generations carry on across a stop.
