# Arua-PTV

Arua-PTV is an in-camera particle tracking velocimetry engine in SystemVerilog. It takes a 10-bit sensor stream at four pixels a clock, detects particles with a censored CFAR, fits them to 1/32 pixel and links them into four-frame minimum-acceleration tracks, which leave as records on a 64-bit AXI4-Stream. It is programmed over AXI4-Lite and runs on one clock.

```
sensor AXIS --> apv_ingest --> apv_detect --> apv_fit --> apv_pstore (ring of 4 frames)
                                                              |  ^
                                  apv_search (2 lanes) <------+  |
                                        |                         |
                                  apv_assign (claim table)        |
                                        |                         |
                                  apv_tracks (track table, sequencer, births, output) --> record AXIS
apv_regs: AXI4-Lite, shadow registers, counters, interrupt
```

## Features

- Four pixels a clock, no blanking needed, `o_pix_tready` high outside reset.
- Black-level subtraction, saturation flag, 3-row column sums.
- Four-lane censored CFAR with leading and lagging half-windows, edge select and re-priming at walls, 3x3 local maximum with a raster tie rule.
- Three-point Gaussian fit in x and y from a log2 table, one shared radix-4 divider, centroid fallback for saturated and border peaks.
- Ring of four frame stores with 16x16-pixel bin lists.
- Two search lanes, claim table with three order-independent eviction rounds, births confirmed in the frame after next.
- Track records TRK, NEW, END and end-of-batch under back-pressure.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, register map, record format and order, reset |
| `doc/processing.rst` | Detection, fit, store and linking rules, bit-exact |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/known_issues.rst` | What is missing or fails, with reasons |

## Building and testing

The test command is:

```
make lint test elab
```

`.ci/run` installs what these targets need and runs them. `make help` lists every target.

## Measured results

No target has been measured yet. Each figure will name the make target that measured it.
