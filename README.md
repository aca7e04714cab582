# Arua-PTV

Arua-PTV is an in-camera particle tracking velocimetry engine in SystemVerilog, version 1.0. It takes a 10-bit sensor stream at four pixels a clock, detects particles with a censored CFAR, fits them to 1/32 pixel and links up to 8,192 of them per 1280x1024 frame into four-frame minimum-acceleration tracks. Track records leave on a 64-bit AXI4-Stream, two frames behind the sensor. The block is programmed over AXI4-Lite and runs on one clock with one synchronous active-low reset. The ID register reads 0x41505610 (version 1.0). A release also needs the layout of every block to pass `make pnr`, and that is not finished (see `doc/known_issues.rst`). Every block is sized for a layout at full size, none at a reduced size, and the blocks are laid out one by one, with `apv_search` split into its two lanes.

```
sensor AXIS --> apv_ingest --> apv_detect --> apv_fit --> apv_pstore (ring of 4 frames)
 4 px/clock     line buffers   4 CFAR lanes   peak FIFO      |  ^   packed records and bin heads
                column sums    local maximum  log2, divider  |  |   5 registered read ports
                                                             v  |
                               apv_search (2 lanes) ---> apv_assign (claim table, 3 rounds)
                                     ^                         |
                                     |                         v
                               apv_tracks (track table, link sequencer, one-point tracks, output FIFO) --> record AXIS
apv_regs: AXI4-Lite, shadow registers, counters, linking time, interrupt
```

## Features

- Four pixels a clock with no blanking needed. `o_pix_tready` is high outside reset, and malformed lines and frames are counted and resynchronised on the next start of frame.
- Black-level subtraction, saturation flag and 3-row column sums from two line buffers. The last row of a frame is evaluated by a zero row that may overlap the next frame.
- Four-lane censored CFAR with leading and lagging half-windows, a prime block at each row start taken from the darkest of its first four beats, re-priming after 9 censored cells, edge select and a 3x3 local maximum with a raster tie rule. Results depend only on the pixels, never on stalls.
- Three-point Gaussian fit in x and y from a log2 table with interpolation, one shared radix-4 divider, and a flagged centroid fallback for saturated and border peaks. The 8,193rd and later peaks of a frame are dropped and counted.
- A ring of four frame stores with 16x16-pixel bin lists, two open bin rows, walks clipped to the geometry, and read ports that serve frames k+1 and k+2 in the same cycle. A read of a free RAM is answered three cycles after it arrives, and every bin head comes with the head of the next bin of its row.
- Every detected particle that no track takes starts a one-point track and leaves as NEW in the batch of its own frame, so TRK, NEW and END records of a frame share one batch and every frame's accounting closes in it.
- Two search lanes with eight jobs in flight each, which send the next read of a walk in the cycle its answer arrives. An established track ranks its candidates by the miss of its constant-acceleration prediction in frame k+2, a one-point track checks its eight nearest particles by their straight continuation. A claim table resolves three order-independent eviction rounds in which an established track always outranks a one-point track.
- A coast and end pass that ends just enough coasting tracks for every particle to find a track slot, a linking deadline with a late path that still reports every particle, a skip path for long host stalls with a flagged loss of counts, and a stop path that flushes every track.
- Storage in 73 SRAM macros of the PDK, every macro pin driven from a flop of its own column, and every output of a hardened block sent from a flop, which `make elab` checks. Simulation models of the macros, written to their Liberty pins, let every top-level case run on the macros too.
- Shadow registers committed at the start of frame, STAT counters, linking time registers and a level interrupt. The C register header is `sw/apv_regs.h`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, register map, record format and order, reset |
| `doc/processing.rst` | Detection, fit, store and linking rules, bit-exact |
| `doc/results.rst` | Target measurements and their conditions |
| `doc/coverage.rst` | Code coverage and cover points |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/known_issues.rst` | What is missing or fails, with reasons |
| `syn/README.rst` | Synthesis, storage and timing |
| `syn/pnr/README.rst` | Layout in the OpenROAD flow |
| `dv/gls/README.rst` | Gate-level simulation of the synthesized netlist and of laid-out blocks |
| `dv/scene/README.rst` | Scene generator and case files |

## Building and testing

The test command is:

```
make lint test elab mutants coverage formal
```

`.ci/run` installs what these targets need and runs them. `make help` lists every target. `make test` runs the model unit tests, the seven unit testbenches and every case in `dv/tests/cases` twice, once on the behavioural RAM models and once on the SRAM macro models. Each case is a scene generated at test time from a fixed seed, run through the NumPy reference model and through the Verilator testbench, which compares every record in order, checks exactly-once accounting and the STAT counters, and runs from random initial state with assertions on. `make cases CASES="name ..."` runs chosen cases. `make mutants` runs the planted faults of `dv/mutants/mutants.tsv` against their tests, `make coverage` the coverage build with its cover points and `make formal` the SymbiYosys proofs on `apv_assign`. Outside CI, `make synth` runs synthesis and timing, `make pnr BLOCK=<unit>` a layout, `make gls` a gate-level simulation, `make gls-routed BLOCK=<unit>` the unit's testbench on its laid-out netlist, `make soak` random scenes against the model, and the `measure-*` targets the target measurements.

`.ci/run` calls the test command as `make -k -j$(nproc)`, so the targets run side by side and a failure in one of them does not stop the others. Verilator builds compile through make, and the case and mutant runners take a make job slot for every simulation beyond their first, so the whole run keeps to one job per core. You can do the same with `make -j8 test`, and a make without `-j` still builds on `JOBS` jobs. The scenes and model records of the cases are written once into `build/case_inputs` and read by the behavioural, macro and coverage runs. A case folder there is used again only while its case file and the scene and model scripts are unchanged. Cases start longest first. A Verilator build deletes its objects and precompiled headers once its binary is linked (`KEEP_OBJECTS=1` keeps them), and each mutant run keeps only its logs. The unit testbenches are built with loops unrolled to 8 passes, and all but the search testbench without C++ optimization, because they run for seconds. That keeps a tracks testbench build near one minute of CPU time.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Fit precision | 99.9% within 1/32 pixel of the float64 estimator | 100.000% of 38,966 fits, worst 0.0229 pixel | `measure-fit-precision` |
| Fit accuracy | RMS under 0.05 pixel | 0.0131 pixel over 25,938 fits | `measure-fit-accuracy` |
| Fit against SciPy `curve_fit` | within 1/16 pixel | 25,764 of 25,764 fits, worst 0.0330 pixel | `measure-fit-scipy` |
| Link correctness, 10 pixels a frame | at least 99% | 99.631% of 132,762 links (99.348% against the ground truth file alone) | `measure-link` |
| Link correctness, 20 pixels a frame | for information | 96.680% of 127,934 links | `measure-link-20` |
| Linking time, 8,192 tracks, reset radii | at most 400,000 cycles, every linking | 272,684 cycles in the worst linking (the first of the run, 8,185 one-point tracks), 140,304 to 141,885 with 8,192 live tracks | `measure-linktime` |
| Linking time at the largest legal radii (r1 7.5, r2 7.5, rb 24 pixels) | at most 400,000 cycles, every linking | the first linking of the run took 339,759 to 359,701 cycles over 66 scenes (seven cases, and 60 seeds in three scene conditions, 8,040 to 8,192 one-point tracks), worst 359,701; 181,109 to 197,547 with 8,046 to 8,192 live tracks | `measure-linktime`, `measure-linktime-sweep` |
| SRAM | under 3,000,000 bits | 2,916,352 macro bits in 73 macros (2,801,729 array bits) | `synth` |
| Multipliers and dividers | at most 8 and 1 | 5 and 1 | `synth` |
| Timing at 480 MHz, slow corner | no negative slack | +22.4 ps worst slack with the PDK's macro libraries, before placement | `synth` |
| Layout | routed, no DRC, no negative slack | missed: `apv_regs`, `apv_ingest`, `apv_assign`, `apv_fit`, `apv_detect` and the search lane routed with 0 DRC and no negative slack at either corner (26525f8); `apv_pstore` routed with 0 DRC but -14.1 ps WC setup and -14.6 ps BC hold; `apv_search` stopped in global route (congestion); `apv_tracks` has no result; the top not run | `pnr` |

The block synthesizes to 218,237 standard cells and 38,917 flops (`make synth` on the current RTL), and the synthesis rows above are from that run. Every hardened block is at most 50,000 cells in the layout flow's synthesis, the architecture's limit, and `syn/README.rst` lists each. The synthesized netlist of 8e0b72f passes `vortex_small` and `reset_mid_frame` against the model and leaves reset from X with every control output known (`make gls`, outside CI, with the limits stated in `dv/gls/README.rst`). The routed netlists of `apv_regs` and `apv_fit` (e307865), `apv_detect` (dc92796) and `apv_assign` (32023d1) passed their unit testbenches (`make gls-routed`); the layouts of 26525f8, with the new power grid, have not been simulated at gate level. See `doc/known_issues.rst` for the layout that is not finished and for the other open items.

The Python scripts need NumPy and PyYAML, the fit check SciPy, and the tests pytest, all from PyPI.
