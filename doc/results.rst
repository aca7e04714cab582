Arua-PTV measured results
=========================

The four targets of the requirements are measured on the RTL with full-size scenes of 1280 x 1024 pixels. Each scene runs through the top-level testbench, which compares every record with the reference model and keeps the records that the RTL sent. A script then judges those records, or the LINK registers, against the target. Every figure on this page names the make target that produced it. The figures were measured on the RTL of commit 782a5e8, with the four-beat prime block of detection and the run-end geometry of ``apv_tracks``, by the make targets run side by side in one build folder, apart from ``measure-fit-accuracy`` and ``measure-fit-scipy``, which share their case and ran one after the other. The frame distance register of ``apv_tracks`` was changed for timing after these runs. It holds the same value in every cycle as before, which its assertion ``a_distance`` checks in every simulation, so the measurements were not run again. The linking times were measured again on the RTL of commit a73881a, whose store answers reads sooner and whose search lanes chain their reads (Linking time). These changes set only when reads are made, and every case matches the model on that RTL, so the fit and link correctness figures stand without a new run.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 20 10

   * - Target
     - Required
     - Measured
     - Make target
     - Outcome
   * - Fit precision
     - 99.9% of fits within 1/32 pixel of the float64 estimator
     - 100.000% of 38,966 fits, worst error 0.0229 pixel
     - ``measure-fit-precision``
     - met
   * - Fit accuracy
     - RMS error under 0.05 pixel
     - 0.0131 pixel over 25,938 fits
     - ``measure-fit-accuracy``
     - met
   * - Fit against ``curve_fit``
     - every fit within 1/16 pixel per axis
     - 25,764 of 25,764 fits, worst difference 0.0330 pixel
     - ``measure-fit-scipy``
     - passed
   * - Link correctness, 10 pixels a frame
     - at least 99% of links correct
     - 99.631% of 132,762 links (99.348% against ``truth.npz`` alone)
     - ``measure-link``
     - met
   * - Link correctness, 20 pixels a frame
     - for information
     - 96.680% of 127,934 links
     - ``measure-link-20``
     - measured
   * - Linking time, reset radii (r1 6, r2 2.5, rb 20 pixels)
     - at most 400,000 cycles a frame
     - 272,684 cycles in the longest linking (the first of the run, 8,185 one-point tracks), 140,304 to 141,885 with 8,192 live tracks
     - ``measure-linktime``
     - met
   * - Linking time, largest radii (r1 7.5, r2 7.5, rb 24 pixels)
     - at most 400,000 cycles a frame
     - 359,701 cycles in the worst first linking of 66 scenes (8,173 one-point tracks), 339,759 to 359,701 over the scenes, and 181,109 to 197,547 with 8,046 to 8,192 live tracks
     - ``measure-linktime``, ``measure-linktime-sweep``
     - met

In every run the records of the RTL matched the reference model bit for bit, the STAT counters matched the model's counts, and the exactly-once accounting of the testbench held on every frame that it could close. The model has no late path, so no linking reached its deadline at the sensor timing given below.

Running a measurement
---------------------

You run a measurement with its make target::

    make measure-link BUILD=build

The target builds the testbench in ``$(BUILD)/sim`` when it is out of date, writes the scene into ``$(BUILD)/measure/<case>``, runs the reference model and then runs the testbench with ``+dump_records``. The script reports progress while the simulation runs and then prints its figure against the target. It exits non-zero when the figure misses the target or when the measurement cannot run. A simulation that fails is never a pass, so the script then prints the figure of the records received so far as partial and fails. ``make measure`` runs all six targets one after another.

Note that the targets share the testbench binary of their build folder, so build it first (``make sim``) before you start several of them at once.

=========================  ====================================  ========
Make target                Case                                  Run time
=========================  ====================================  ========
``measure-fit-precision``  ``fit_precision``                     2.5 min
``measure-fit-accuracy``   ``fit_accuracy``                      2 min
``measure-fit-scipy``      ``fit_accuracy``                      3 min
``measure-link``           ``link_correct_vortex_10``            8 min
``measure-link-20``        ``link_correct_vortex_20``            8 min
``measure-linktime``       ``link_time_rotating``                26 min
                           ``link_time_rotating_max_radii``
                           ``link_time_rotating_max_radii_b``
                           to ``_e`` and ``_dense``
=========================  ====================================  ========

The run times are wall-clock times on an eight-core machine that was running two layouts at the same time, without the testbench build, which adds one to two minutes. ``measure-linktime`` runs its seven cases three at a time, and its run time was taken on a machine loaded with a layout, a synthesis and other simulations. Do not run ``measure-fit-accuracy`` and ``measure-fit-scipy`` at once on one build folder, because both write the folder of ``fit_accuracy``.

Conditions
----------

The cases are in ``dv/tests/cases/measure``, where the test runner does not pick them up. Every scene is streamed as a sensor at about 1,000 frame/s would send it. A frame is 327,680 beats. Each line but the last is followed by 120 idle cycles and the last line by 29,440, because the testbench idles the frame gap in place of the last line's gap, so a frame takes 479,880 cycles, 120 fewer than the 480,000 of 1,000 frame/s at 480 MHz. The host takes every record at once. The registers hold their reset values apart from the geometry (1280 x 1024, black level 64). The cases ``link_time_rotating_max_radii``, ``link_time_rotating_max_radii_b`` to ``_e`` and ``link_time_rotating_max_radii_dense`` also set r1 and r2 to 7.5 pixels and rb to 24 pixels, the largest values that ``LINK0`` accepts (Arua-PTV interface, Registers). ``link_time_rotating_max_radii_dense`` idles 29,560 cycles after its last line, so that its frame takes 480,000 cycles, and its background is 84 codes where the other scenes have 68.

======================================  ======  ==========================  =======  ========  ==========  =====
Case                                    Frames  Flow (pixels a frame)       Density  Diameter  Amplitude   Noise
======================================  ======  ==========================  =======  ========  ==========  =====
``fit_precision``                       6       uniform, (0.61, 0.37)       0.006    2 to 5    40 to 950   yes
``fit_accuracy``                        6       uniform, (0.43, 0.29)       0.004    2.5 to 4  50 to 900   none
``link_correct_vortex_10``              22      Lamb-Oseen, 10 at the peak  0.005    2.5 to 4  150 to 800  yes
``link_correct_vortex_20``              22      Lamb-Oseen, 20 at the peak  0.005    2.5 to 4  150 to 800  yes
``link_time_rotating``                  8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii``        8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_b``      8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_c``      8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_d``      8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_e``      8       rotation, 0 to 20           0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_dense``  5       rotation, 0 to 20           8,192    2.5 to 4  150 to 800  yes
======================================  ======  ==========================  =======  ========  ==========  =====

Density is in particles per pixel, or a count of particles a frame, and diameter in pixels. Noise means shot and read noise. The rotation is solid-body rotation about the frame centre, and the cases ``link_time_rotating_max_radii`` and ``_b`` to ``_e`` differ only in their scene seed. The vortex of ``link_correct_vortex_10`` and ``link_correct_vortex_20`` is centred on the frame and has a core radius of 128 pixels, and the link correctness figure depends on both.

Fit precision
-------------

The fit scenes move slowly and uniformly. Every stored particle leaves as a TRK or NEW record in the batch of its own frame. Each TRK and NEW record is placed on the detected peak of its frame in the model's peak list, which is the one peak pixel within half a pixel of the record on both axes. The record is then compared with the float64 three-point Gaussian estimate on the same five black-subtracted pixels. A fit meets the target when both of its coordinates are within 1/32 pixel of the estimate. Saturated and border peaks are left out, and a record that cannot be placed on exactly one peak fails the measurement.

The RTL sent 39,348 TRK and NEW records for frames 0 to 4, one for every peak of those frames. 382 of them lie on a saturated or border peak and the other 38,966 were measured.

=================================  =================
Figure                             Value
=================================  =================
Fits within 1/32 pixel             38,966 (100.000%)
Fits outside                       0
Worst error on one axis            0.0229 pixel
Records not placed on a peak       0
=================================  =================

Fit accuracy
------------

Each TRK and NEW record without the fallback flag is matched with the nearest ground-truth particle of its frame within 1.5 pixels. The figure is the root mean square of the distance between record and particle, over both axes together. A record with no particle within 1.5 pixels fails the measurement.

The RTL sent 26,200 TRK and NEW records. 262 of them carry the fallback flag, and each of the other 25,938 lies within 1.5 pixels of a particle.

=================================  =================
Figure                             Value
=================================  =================
RMS error, both axes together      0.0131 pixel
RMS error in x                     0.0092 pixel
RMS error in y                     0.0092 pixel
Worst error                        0.0359 pixel
=================================  =================

Fit against curve_fit
---------------------

This check does not use the reference model. For each TRK and NEW record of the accuracy scene without the fallback flag, SciPy's ``curve_fit`` fits a pixel-integrated 2D Gaussian (amplitude, centre, width and background) to the 7 x 7 black-subtracted pixels around the record. The check passes when every record lies within 1/16 pixel of the fitted centre on each axis.

The tolerance is set by the errors that both methods are expected to have. On noise-free spots of this size the three-point estimator is within 0.02 pixel of the true centre, because the pixel codes are integers, and the record adds up to 1/64 pixel of rounding and the error of the log table. A least-squares fit over 49 pixels is within about 0.01 pixel. A record more than 1/16 pixel from ``curve_fit`` therefore points to a fault in the fitter, such as a wrong pixel, axis, sign or quotient. Finer errors are left to the precision measurement.

Of the 25,938 unflagged records, the 25,764 whose 7 x 7 window lies inside the frame were fitted, and every fit converged.

=================================  =================
Figure                             Value
=================================  =================
Records within 1/16 pixel          25,764 of 25,764
Worst difference on one axis       0.0330 pixel
RMS difference per axis            0.0092 pixel
=================================  =================

Link correctness
----------------

Every link that the records make is counted from the first frame on. A link is the step from a track's NEW or TRK point to its next TRK point. Each point is named after the nearest particle of its frame within 1.5 pixels, and a link is correct when both of its points name the same particle. A link with a point that names no particle counts as wrong. Every wrong link is printed with its frame, its track ID and the expected and found particles.

The particles are rebuilt from the case file, checked against ``truth.npz`` and kept up to 4 pixels outside the frame. This is needed because ``truth.npz`` lists only the particles centred inside the frame, whereas a spot centred just outside still lights the border rows and is detected. Against ``truth.npz`` alone, the links of such points name no particle and count as wrong. The first run of ``measure-link`` was judged that way, and the script still prints that figure beside the judged one.

================================================  =================  =================
Figure                                            10 pixels a frame  20 pixels a frame
================================================  =================  =================
Links                                             132,762            127,934
Correct                                           132,272 (99.631%)  123,687 (96.680%)
Wrong                                             490                4,247
Wrong, with a point that names no particle        304                302
Links across a coasting gap                       47                 466
Correct links across a coasting gap               45                 46
Correct against ``truth.npz`` alone               99.348%            96.416%
================================================  =================  =================

At both speeds every point that names no particle lies within 1.5 pixels of the frame edge, where the fit of a spot that the edge cuts is far from its centre. At 10 pixels a frame the wrong links are spread over the run, from 8 to 36 a frame. A one-point track links only to a particle whose straight continuation is confirmed in the frame after, so the first links of a track are about as reliable as the later ones.

Linking time
------------

With ``+read_link_stats`` the testbench reads ``LINK_CYCLES``, ``LINK_SEARCH``, ``LINK_COAST``, ``LINK_UPDATE`` and ``LINK_TRACKS`` after every EOB record and prints them on a ``LINKSTAT`` line. Every linking is judged, the update pass of the run's first frame and linking 0 included. The script also checks that the three phases add up to no more than ``LINK_CYCLES``, that ``LINK_TRACKS`` equals the model's live tracks at the start of the linking, and that ``LINK_CYCLES`` is no longer than the window seen at the ports. That window runs from the last beat of frame k+2, or from the previous EOB if that is later, to the EOB of linking k at the host.

``make measure-linktime`` runs ``link_time_rotating`` with r1, r2 and rb at their reset values (6, 2.5 and 20 pixels), and the same condition with all three at their largest legal values (7.5, 7.5 and 24 pixels) on five scene seeds: ``link_time_rotating_max_radii`` on the seed of the first case, and ``link_time_rotating_max_radii_b`` to ``_e`` on seeds ``link_time_turntable_b`` to ``link_time_turntable_e``. Each of these scenes is a full frame of 8,192 particles at 0.00625 particles per pixel in a rotating flow. A seventh case, ``link_time_rotating_max_radii_dense``, runs the largest radii on a denser and noisier scene (below). The script runs three cases at a time, prints one line per linking and a verdict for each case, and closes with the worst first linking over the six cases at the largest radii. It fails when any linking of any case is over the limit, and when a case cannot run or its figures cannot be read. For each linking over the limit it also prints whether the batch was late, its late END records and link drops, and the cycles of the next linking.

At the reset radii the case meets the limit.

==========  =======  =======  =========  =======  ===========  ===========  ===========
Linking     Cycles   Claim    Coast and  Update   Live tracks  Port window  NEW records
                     rounds   end                 at start
==========  =======  =======  =========  =======  ===========  ===========  ===========
first pass  19,127   0        0          19,125   0            19,523       8,185
0           272,684  236,743  16,709     19,229   8,185        273,088      326
1           141,885  106,015  16,652     19,215   8,192        142,267      239
2           140,996  104,983  16,633     19,377   8,192        141,378      229
3           141,354  105,479  16,609     19,263   8,192        141,736      205
4           140,304  104,514  16,599     19,188   8,192        140,686      195
5           140,423  104,579  16,599     19,242   8,192        140,805      195
==========  =======  =======  =========  =======  ===========  ===========  ===========

The longest linking is linking 0, the first of the run, with 272,684 cycles. All of its 8,185 tracks are one-point tracks, whose search reads about 64 records against about 18 for an established track. Later linkings, with nearly every track established, take about 141,000 cycles. Each search lane holds eight jobs in flight. A walk of a bin list is a chain of dependent store reads, so a lane is limited by the time from one read to the next of the same walk. The lane sends the next read of a walk in the cycle its answer arrives, the store answers a read of a free RAM three cycles after taking it, and the head of the next bin of a row comes with the head before it (Arua-PTV processing, Particle store and Linking). Without these three, on the RTL of commit 4899bf3, the same linking took 331,930 cycles. The coast and end pass includes the counting pass of the slot rule, which runs because the table is nearly full.

At the largest radii the first linking of the run is the longest in every case, and it meets the limit in each.

=======================================  ============  ==========  =========================  ===========================
Case (scene seed)                        First         One-point   Later linkings             Live tracks at their start
                                         linking       tracks
=======================================  ============  ==========  =========================  ===========================
``link_time_rotating_max_radii``         343,553       8,185       181,982 to 184,086         8,192
``link_time_rotating_max_radii_b``       348,221       8,192       184,475 to 185,575         8,192
``link_time_rotating_max_radii_c``       346,574       8,192       184,220 to 186,214         8,183 to 8,192
``link_time_rotating_max_radii_d``       346,599       8,192       185,997 to 187,734         8,192
``link_time_rotating_max_radii_e``       343,147       8,192       183,579 to 185,588         8,192
``link_time_rotating_max_radii_dense``   356,040       8,192       195,791 to 196,656         8,192
=======================================  ============  ==========  =========================  ===========================

On the first seed the linking splits as below.

==========  =======  =======  =========  =======  ===========  ===========  ===========
Linking     Cycles   Claim    Coast and  Update   Live tracks  Port window  NEW records
                     rounds   end                 at start
==========  =======  =======  =========  =======  ===========  ===========  ===========
first pass  19,127   0        0          19,125   0            19,523       8,185
0           343,553  307,363  16,968     19,219   8,185        343,949      585
1           183,423  147,219  17,001     19,200   8,192        183,805      588
==========  =======  =======  =========  =======  ===========  ===========  ===========

The increase over the reset radii is in the claim rounds (307,363 cycles against 236,743 on the same scene). Every track of the first linking is a one-point track. Its search circle of 24 pixels covers 44% more area than one of 20 pixels, and it confirms each of its up to eight near particles by a walk of frame k+2 within r2, and that walk covers a box of 15 pixels at 7.5 pixels against 5 pixels at 2.5, so it reads more bins and records. On the RTL of commit 4899bf3 these first linkings took 437,808 to 452,832 cycles and missed the limit in every case. The scenes of the five seeds hold 8,192 particles a frame as a density, so a frame can hold a few more detected peaks than the store takes. On seeds ``_b`` to ``_e`` frame 0 has 72, 16, 7 and 60 peaks past the cap of 8,192, which are dropped and counted, so those linkings run with exactly 8,192 one-point tracks.

``link_time_rotating_max_radii_dense`` places 8,192 particles a frame at least 4 pixels apart (as a count, not a density), on a background 20 codes above black with read noise of 2 codes and shot noise at 0.5 codes an electron, with 120 idle cycles after every line and 29,440 after the frame, so that a frame takes 480,000 cycles. It is the scene of condition C of the sweep below, and its first linking, 356,040 cycles, is the longest of the seven cases.

Because the first linking depends on the scene, ``make measure-linktime-sweep`` measures it on many scene seeds at r1 7.5, r2 7.5 and rb 24 pixels (``LINK0`` set to 0x00241717). For each of three conditions it writes ``SWEEP_SEEDS`` case files (30 by default) into ``$(BUILD)/measure/sweep_cases``. Each is a copy of the template ``link_time_sweep_a``, ``link_time_sweep_b`` or ``link_time_sweep_c`` in ``dv/tests/cases/measure`` with only the scene seed replaced, and each case is named after its seed (``link_time_sweep_a_01`` and on). A case has four frames, which hold the first frame's update pass, linking 0 with its deadline at the close of frame 3, and linking 1. The script runs three simulations at a time and prints the LINKSTAT figures and verdict of every seed as ``measure-linktime`` does. It closes with linking 0 of every seed and the spread of each condition. It fails when linking 0 of any seed exceeds 400,000 cycles or has no LINKSTAT line, when another check of ``measure-linktime`` fails, when a simulation fails or a record differs from the model, and when a seed cannot run. For a seed whose records differ it prints the first differing record. ``make measure`` leaves the sweep out because of its length, which was 71 minutes for 60 simulations on a machine that was also running a layout::

    make measure-linktime-sweep SWEEP_SEEDS=20 BUILD=build

Every condition seeds 8,192 particles in the frame, 2.5 to 4 pixels across with amplitudes of 150 to 800 codes, in solid-body rotation about the frame centre at up to 20 pixels a frame. The registers are at reset apart from ``LINK0`` and run, every line is followed by 120 idle cycles, and the host is always ready.

=========  =================================================  ===================================
Condition  Scene                                              Frame time
=========  =================================================  ===================================
A          The scene of ``link_time_rotating_max_radii``,      479,880 cycles (``vblank`` 29,440)
           0.00625 particles per pixel at least 5 pixels
           apart, background 68 codes, read noise of 1.5
           codes and shot noise at 0.5 codes an electron
B          A count of 8,192 particles a frame at least 4      480,000 cycles (``vblank`` 29,560)
           pixels apart, background 68 codes, read noise
           of 2 codes and no shot noise
C          The scene of ``link_time_rotating_max_radii_``     480,000 cycles (``vblank`` 29,560)
           ``dense``, as B on a background of 84 codes
           (20 above black) with shot noise at 0.5 codes
           an electron
=========  =================================================  ===================================

The testbench idles ``vblank`` cycles in place of the last line's ``hblank``, so conditions B and C set ``vblank`` to 29,560 to give 120 idle cycles after every line and 29,440 after the frame. The sweep below was run on the RTL of commit a73881a with ``SWEEP_SEEDS=20``.

=========  =====  ==================================  =======  =========  =======  =======  ================
Condition  Seeds  Worst first linking (seed)          Mean     Standard   Least    Over     One-point tracks
                                                               deviation           400,000
=========  =====  ==================================  =======  =========  =======  =======  ================
A          20     348,227 (``link_time_sweep_a_13``)  344,040  2,701      339,759  0        8,119 to 8,192
B          20     356,842 (``link_time_sweep_b_19``)  351,272  2,742      344,709  0        8,040 to 8,192
C          20     359,701 (``link_time_sweep_c_10``)  354,396  2,529      349,770  0        8,146 to 8,192
All        60     359,701 (``link_time_sweep_c_10``)  349,903  5,095      339,759  0        8,040 to 8,192
=========  =====  ==================================  =======  =========  =======  =======  ================

Linking 0 met the limit on all 60 seeds, and every record matched the model. The standard deviation is that of the sample (n - 1). Linking 1, with established tracks, took 181,109 to 197,547 cycles.

With the seven cases of ``make measure-linktime``, the first linking at the largest radii has been measured on 66 scenes, and it took 339,759 to 359,701 cycles. The worst is 40,299 cycles (10.1%) below the specification's limit, and that margin is more than 15 standard deviations of condition C, the slowest. These figures show the spread over the scenes that were run. They are not a proof that every scene of these conditions stays under the limit. On the RTL of commit 4899bf3, before the store and lane change, one seed of each condition took 436,414 (A), 445,138 (B) and 454,432 cycles (C).

False peaks at a wall and a glare band
--------------------------------------

``make measure-false-peaks`` runs the ``glare_and_wall`` scene and its clean copy ``glare_and_wall_clean`` (the same particles with no wall or glare band) through the front-end model. A detected peak is false when no particle of ``truth.npz`` lies within 1.5 pixels of its fitted position, and a particle is missed when no peak lies that close to it. The wall is a step of 350 codes from column 92, and the glare band is 250 codes high and 10 pixels wide at row 40. A false peak counts as near the wall within 4 pixels of column 92 and as near the band within 10 pixels of row 40. False peaks within 1.5 pixels of the frame edge are also counted apart, because ``truth.npz`` leaves out the particles centred just outside the frame whose spots are still detected. The script reports these counts and has no target, but it fails when a step cannot run.

=====  =========  ============  ===========  =======  ==========  =========  =======  ==========  =========
Frame  Particles  Clean missed  Clean false  at edge  Lit missed  Lit false  at edge  near glare  near wall
=====  =========  ============  ===========  =======  ==========  =========  =======  ==========  =========
    0         32             0            4        4          12          0        0           0          0
    1         32             0            3        3          12          0        0           0          0
    2         32             0            5        5          11          2        2           0          0
    3         35             0            3        3          14          2        2           0          0
    4         35             0            2        2          13          1        1           0          0
    5         35             0            3        3          14          2        2           0          0
Total        201             0           20       20          76          7        7           0          0
=====  =========  ============  ===========  =======  ==========  =========  =======  ==========  =========

Every false peak of both scenes lies at the frame edge, and none is found near the wall or the glare band. Note that the lit scene misses far more particles, 76 against none in the clean scene. Most of them lie right of the wall, where its shot noise raises the deviation and with it the threshold.
