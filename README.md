# Arua-PTV

Arua-PTV is an in-camera particle tracking velocimetry engine in SystemVerilog. It takes a 10-bit sensor stream at four pixels a clock, detects particles with a censored CFAR, fits them to 1/32 pixel and links up to 8,192 of them per 1280x1024 frame into four-frame minimum-acceleration tracks. Track records leave on a 64-bit AXI4-Stream. The block is programmed over AXI4-Lite and runs on one clock with one synchronous active-low reset.

```
sensor AXIS --> apv_ingest --> apv_detect --> apv_fit --> apv_pstore (ring of 4 frames)
 4 px/clock     line buffers   4 CFAR lanes   peak FIFO      |  ^   bin lists per frame
                column sums    local maximum  log2, divider  |  |
                                                             v  |
                               apv_search (2 lanes) ---> apv_assign (claim table, 3 rounds)
                                     ^                         |
                                     |                         v
                               apv_tracks (track table, link sequencer, births, output FIFO) --> record AXIS
apv_regs: AXI4-Lite, shadow registers, counters, linking time, interrupt
```

## Features

- Four pixels a clock with no blanking needed. `o_pix_tready` is high outside reset, and malformed lines and frames are counted and resynchronised on the next start of frame.
- Black-level subtraction, saturation flag and 3-row column sums from two line buffers. The last row of a frame is evaluated by a zero row that may overlap the next frame.
- Four-lane censored CFAR with leading and lagging half-windows, a censored prime block at each row start, re-priming after 9 censored cells, edge select and a 3x3 local maximum with a raster tie rule. Results depend only on the pixels, never on stalls.
- Three-point Gaussian fit in x and y from a log2 table with interpolation, one shared radix-4 divider, and a flagged centroid fallback for saturated and border peaks. The 8,193rd and later peaks of a frame are dropped and counted.
- A ring of four frame stores with 16x16-pixel bin lists, two open bin rows and walks clipped to the geometry.
- Two search lanes with six jobs in flight each, a claim table with three order-independent eviction rounds, and births confirmed in the frame after next.
- TRK, NEW, END (lost, late, stop) and end-of-batch records under host back-pressure, with a linking deadline, a late path and a stop path that flushes every track.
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
| `dv/scene/README.rst` | Scene generator and case files |

## Building and testing

The test command is:

```
make lint test elab mutants coverage formal
```

`.ci/run` installs what these targets need and runs them. `make help` lists every target. `make test` runs the model unit tests, the six unit testbenches and every case in `dv/tests/cases`. Each case is a scene generated at test time from a fixed seed, run through the NumPy reference model and through the Verilator testbench, which compares every record in order, checks exactly-once accounting and the STAT counters, and runs from random initial state with assertions on. `make cases CASES="name ..."` runs chosen cases. `make mutants` runs the planted faults of `dv/mutants/mutants.tsv` against their tests, `make coverage` the coverage build with its cover points, `make formal` the SymbiYosys proof on `apv_assign` and `make synth` synthesis and timing. The `measure-*` targets run the target measurements outside CI.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Fit precision | 99.9% within 1/32 pixel of the float64 estimator | 100.000% of 38,677 fits, worst 0.0229 pixel | `measure-fit-precision` |
| Fit accuracy | RMS under 0.05 pixel | 0.0131 pixel over 25,877 fits | `measure-fit-accuracy` |
| Fit against SciPy `curve_fit` | within 1/16 pixel | 25,709 of 25,709 fits, worst 0.0330 pixel | `measure-fit-scipy` |
| Link correctness, 10 pixels a frame | at least 99% | 99.216% of 131,825 links (98.940% when particles centred just outside the frame count as unknown) | `measure-link` |
| Link correctness, 20 pixels a frame | for information | 95.310% of 126,523 links | `measure-link-20` |
| Linking time, 8,192 tracks | at most 400,000 cycles | 239,797 cycles with 8,170 tracks, worst steady linking 311,947 | `measure-linktime` |
| SRAM | under 3,000,000 bits | 2,736,032 bits | `synth` |
| Multipliers and dividers | at most 8 and 1 | 5 and 1 | `synth` |
| Timing at 480 MHz, slow corner | no negative slack | -241 ps with unbuffered macro pins (984 endpoints), +136 ps with macro pins as buffered loads | `synth` |

The start-up linking, in which every track is born, took 476,554 cycles and is not covered by the linking time target. See `doc/known_issues.rst` for the timing miss and the other open items.
