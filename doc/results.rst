Arua-PTV measured results
=========================

The four targets of the requirements are measured on the RTL with full-size scenes of 1280 x 1024 pixels. Each scene runs through the top-level testbench, which compares every record with the reference model and keeps the records that the RTL sent. A script then judges those records, or the LINK registers, against the target. Every figure on this page names the make target that produced it. The figures were measured on the RTL of commit 782a5e8, with the four-beat prime block of detection and the run-end geometry of ``apv_tracks``, by the make targets run side by side in one build folder, apart from ``measure-fit-accuracy`` and ``measure-fit-scipy``, which share their case and ran one after the other. The frame distance register of ``apv_tracks`` was changed for timing after these runs. It holds the same value in every cycle as before, which its assertion ``a_distance`` checks in every simulation, so the measurements were not run again. The linking times were measured again on the RTL of commit c380208, which keeps eight search jobs in flight per lane instead of seven, and ``make measure-linktime`` gave the same figures, linking for linking, on commit 2e87568, which also registers the radii at the edge of each search lane. The number of jobs in flight changes no record (every case matches the model on both), so the fit and link correctness figures stand.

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
   * - Linking time, r1 6 and rb 20 pixels
     - at most 400,000 cycles a frame
     - 331,930 cycles in the longest linking (the first of the run, 8,185 one-point tracks), 155,773 to 157,780 with 8,192 live tracks
     - ``measure-linktime``
     - met
   * - Linking time, r1 7.5 and rb 24 pixels
     - at most 400,000 cycles a frame
     - 377,934 cycles in the worst first linking of 65 scenes (8,192 one-point tracks), 365,642 to 377,934 over the scenes, and 171,271 to 175,828 with 8,183 to 8,192 live tracks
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
``measure-linktime``       ``link_time_rotating``                7.5 min
                           ``link_time_rotating_max_radii``
                           ``link_time_rotating_max_radii_b``
                           to ``_e``
=========================  ====================================  ========

The run times are wall-clock times on an eight-core machine that was running two layouts at the same time, without the testbench build, which adds one to two minutes. ``measure-linktime`` runs its six cases three at a time. Do not run ``measure-fit-accuracy`` and ``measure-fit-scipy`` at once on one build folder, because both write the folder of ``fit_accuracy``.

Conditions
----------

The cases are in ``dv/tests/cases/measure``, where the test runner does not pick them up. Every scene is streamed as a sensor at about 1,000 frame/s would send it. A frame is 327,680 beats. Each line but the last is followed by 120 idle cycles and the last line by 29,440, because the testbench idles the frame gap in place of the last line's gap, so a frame takes 479,880 cycles, 120 fewer than the 480,000 of 1,000 frame/s at 480 MHz. The host takes every record at once. The registers hold their reset values apart from the geometry (1280 x 1024, black level 64). The cases ``link_time_rotating_max_radii`` and ``link_time_rotating_max_radii_b`` to ``_e`` also set r1 to 7.5 pixels and rb to 24 pixels, the largest values that ``LINK0`` accepts (Arua-PTV interface, Registers).

====================================  ======  ===========================  =======  ========  ==========  =====
Case                                  Frames  Flow (pixels a frame)        Density  Diameter  Amplitude   Noise
====================================  ======  ===========================  =======  ========  ==========  =====
``fit_precision``                     6       uniform, (0.61, 0.37)        0.006    2 to 5    40 to 950   yes
``fit_accuracy``                      6       uniform, (0.43, 0.29)        0.004    2.5 to 4  50 to 900   none
``link_correct_vortex_10``            22      Lamb-Oseen, 10 at the peak   0.005    2.5 to 4  150 to 800  yes
``link_correct_vortex_20``            22      Lamb-Oseen, 20 at the peak   0.005    2.5 to 4  150 to 800  yes
``link_time_rotating``                8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii``      8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_b``    8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_c``    8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_d``    8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
``link_time_rotating_max_radii_e``    8       rotation, 0 to 20            0.00625  2.5 to 4  150 to 800  yes
====================================  ======  ===========================  =======  ========  ==========  =====

Density is in particles per pixel and diameter in pixels. Noise means shot and read noise. The rotation is solid-body rotation about the frame centre, and the five ``link_time_rotating_max_radii`` cases differ only in their scene seed. The vortex of ``link_correct_vortex_10`` and ``link_correct_vortex_20`` is centred on the frame and has a core radius of 128 pixels, and the link correctness figure depends on both.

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

``make measure-linktime`` runs ``link_time_rotating`` with r1 and rb at their reset values (6 and 20 pixels), and the same condition with both at their largest legal values (7.5 and 24 pixels) on five scene seeds: ``link_time_rotating_max_radii`` on the seed of the first case, and ``link_time_rotating_max_radii_b`` to ``_e`` on seeds ``link_time_turntable_b`` to ``link_time_turntable_e``. Every scene is a full frame of 8,192 particles at 0.00625 particles per pixel in a rotating flow, and r2 stays at 2.5 pixels. The script runs three cases at a time, prints one line per linking and a verdict for each case, and closes with the worst first linking over the five seeds at the largest radii. It fails when any linking of any case is over the limit, and when a case cannot run or its figures cannot be read. For each linking over the limit it also prints whether the batch was late, its late END records and link drops, and the cycles of the next linking.

At r1 6 and rb 20 pixels the case meets the limit.

==========  =======  =======  =========  =======  ===========  ===========  ===========
Linking     Cycles   Claim    Coast and  Update   Live tracks  Port window  NEW records
                     rounds   end                 at start
==========  =======  =======  =========  =======  ===========  ===========  ===========
first pass  21,604   0        0          21,602   0            22,000       8,185
0           331,930  293,515  16,709     21,703   8,185        332,327      326
1           157,780  119,469  16,652     21,656   8,192        158,162      239
2           156,597  118,095  16,633     21,866   8,192        156,979      229
3           157,429  119,103  16,609     21,714   8,192        157,811      205
4           155,773  117,543  16,599     21,628   8,192        156,155      195
5           155,805  117,505  16,599     21,698   8,192        156,187      195
==========  =======  =======  =========  =======  ===========  ===========  ===========

The longest linking is linking 0, the first of the run, with 331,930 cycles. All of its 8,185 tracks are one-point tracks, whose search reads about 64 records against about 18 for an established track. Later linkings, with nearly every track established, take about 157,000 cycles. Each search lane holds eight jobs in flight, and the lane maps to 47,894 cells in the flow's synthesis with its area script, under the architecture's limit of 50,000 (Synthesis, Hardened blocks). With seven jobs per lane the same linking took 363,710 cycles. The coast and end pass includes the counting pass of the slot rule, which runs because the table is nearly full.

At r1 7.5 and rb 24 pixels the first linking of the run is the longest on every seed, and it meets the limit on each.

==================================  ============  ==========  =========================  ===========================
Case (scene seed)                   First         One-point   Later linkings             Live tracks at their start
                                    linking       tracks
==================================  ============  ==========  =========================  ===========================
``link_time_rotating_max_radii``    372,374       8,185       171,271 to 173,653         8,192
``link_time_rotating_max_radii_b``  375,679       8,192       172,541 to 175,530         8,192
``link_time_rotating_max_radii_c``  375,032       8,192       171,955 to 175,164         8,183 to 8,192
``link_time_rotating_max_radii_d``  373,424       8,192       171,282 to 174,606         8,192
``link_time_rotating_max_radii_e``  375,488       8,192       172,744 to 175,828         8,192
==================================  ============  ==========  =========================  ===========================

On the first seed the linking splits as below.

==========  =======  =======  =========  =======  ===========  ===========  ===========
Linking     Cycles   Claim    Coast and  Update   Live tracks  Port window  NEW records
                     rounds   end                 at start
==========  =======  =======  =========  =======  ===========  ===========  ===========
first pass  21,604   0        0          21,602   0            22,000       8,185
0           372,374  333,963  16,708     21,700   8,185        372,770      325
1           173,653  135,343  16,647     21,660   8,192        174,035      234
==========  =======  =======  =========  =======  ===========  ===========  ===========

The whole increase over the reset radii is in the claim rounds (333,963 cycles against 293,515 on the same scene), because every track of the first linking is a one-point track and its search circle of 24 pixels covers 44% more area than one of 20 pixels. With nearly every track established, the wider r1 of 7.5 pixels adds about 10% to a linking. The scenes hold 8,192 particles a frame as a density, so a frame can hold a few more detected peaks than the store takes. On seeds ``_b`` to ``_e`` frame 0 has 72, 16, 7 and 60 peaks past the cap of 8,192, which are dropped and counted, so those four linkings run with exactly 8,192 one-point tracks.

Because the first linking depends on the scene, ``make measure-linktime-sweep`` measures it on many scene seeds at r1 7.5, r2 2.5 and rb 24 pixels (``LINK0`` set to 0x00240A17). For each of two conditions it writes ``SWEEP_SEEDS`` case files (30 by default) into ``$(BUILD)/measure/sweep_cases``. Each is a copy of the template ``link_time_sweep_a`` or ``link_time_sweep_b`` in ``dv/tests/cases/measure`` with only the scene seed replaced, and each case is named after its seed (``link_time_sweep_a_01`` to ``link_time_sweep_a_30``). A case has four frames, which hold the first frame's update pass, linking 0 with its deadline at the close of frame 3, and linking 1. The script runs three simulations at a time and prints the LINKSTAT figures and verdict of every seed as ``measure-linktime`` does. It closes with linking 0 of every seed and the spread of each condition. It fails when linking 0 of any seed exceeds 400,000 cycles or has no LINKSTAT line, when another check of ``measure-linktime`` fails, when a simulation fails or a record differs from the model, and when a seed cannot run. For a seed whose records differ it prints the first differing record. ``make measure`` leaves the sweep out because of its length, which was 41 minutes for 60 simulations::

    make measure-linktime-sweep SWEEP_SEEDS=30 BUILD=build

Both conditions seed a mean of 8,192 particles in the frame (0.00625 particles per pixel), 2.5 to 4 pixels across with amplitudes of 150 to 800 codes, in solid-body rotation about the frame centre at up to 20 pixels a frame. The registers are at reset apart from ``LINK0`` and run, the background is 68 codes against a black level of 64, every line is followed by 120 idle cycles, and the host is always ready.

=========  =================================================  ===================================
Condition  Scene                                              Frame time
=========  =================================================  ===================================
A          The scene of ``link_time_rotating_max_radii``,      479,880 cycles (``vblank`` 29,440)
           particles at least 5 pixels apart, read noise
           of 1.5 codes and shot noise at 0.5 codes an
           electron
B          Particles given as a count of 8,192 a frame, at    480,000 cycles (``vblank`` 29,560)
           least 4 pixels apart, read noise of 2 codes and
           no shot noise
=========  =================================================  ===================================

The testbench idles ``vblank`` cycles in place of the last line's ``hblank``, so condition B sets ``vblank`` to 29,560 to give 120 idle cycles after every line and 29,440 after the frame. The sweep below was run on the RTL of commit 306d931, which keeps eight search jobs in flight per lane.

=========  =====  ==================================  =======  =========  =======  =======  ================
Condition  Seeds  Worst first linking (seed)          Mean     Standard   Least    Over     One-point tracks
                                                               deviation           400,000
=========  =====  ==================================  =======  =========  =======  =======  ================
A          30     377,435 (``link_time_sweep_a_20``)  373,259  2,418      367,533  0        8,111 to 8,192
B          30     377,934 (``link_time_sweep_b_28``)  373,612  2,875      365,642  0        8,040 to 8,192
Both       60     377,934 (``link_time_sweep_b_28``)  373,435  2,640      365,642  0        8,040 to 8,192
=========  =====  ==================================  =======  =========  =======  =======  ================

Linking 0 met the limit on all 60 seeds, and every record matched the model. The standard deviation is that of the sample (n - 1). The figure follows the number of one-point tracks, which the store caps at 8,192, and the 28 seeds at the cap gave 373,319 to 377,934 cycles. Linking 1, with established tracks, took 172,618 to 182,274 cycles.

With the five seeds of ``make measure-linktime``, the first linking at the largest radii has been measured on 65 scenes, and it took 365,642 to 377,934 cycles. The worst is 22,066 cycles (5.5%) below the specification's limit, and that margin is more than eight standard deviations of the sweep. These figures show the spread over the scenes that were run. They are not a proof that every scene of these conditions stays under the limit.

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
