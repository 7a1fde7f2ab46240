# Harpswell-VDEC

Harpswell-VDEC is a multi-stream H.264/AVC High Profile decoder IP for 8-bit
4:2:0 progressive video, written in SystemVerilog. One engine is shared by up
to 32 contexts by weight, preempts at macroblock-row boundaries and keeps
every fault inside the context that caused it. The block reads bitstreams and
writes tiled reference frames through one AXI4 master, is configured through
an AXI4-Lite port and raises one level interrupt.

The design is not complete. The status of each unit is given below, and
[doc/known_issues.rst](doc/known_issues.rst) lists what is missing or fails.

## Block diagram

```
                 AXI4-Lite                                  AXI4 master 128-bit
                     |                                              ^
               +-----------+      +-----------+              +-----------+
    irq_o <----|  hv_regs  |----->|  hv_sched |<------------>|   hv_mem  |
               +-----------+      +-----------+              +-----------+
                                        | grant, switch points  ^  ^  ^
                                        v                       |  |  |
  +-----------------------------------------+          +---------------+   +-----------+
  | E: hv_bsfe  hv_picmgr  hv_mbsyn         |  records | R: hv_iqit    |   | D: hv_dbf |
  |    hv_cavlc hv_cabad   hv_mvp           |--------->|    hv_intra   |-->|  NV12 copy|
  |                                         |  coefs   |    hv_mc      |   |           |
  +-----------------------------------------+          +---------------+   +-----------+
          slice parameter table (hv_sptab), coefficient buffer (hv_coefbuf)
```

## Status

The units and their state are listed below. Every unit passes its own
testbench against the Python model of the H.264 Recommendation in
`dv/model` (which itself matches ffmpeg's decode of every test stream bit
for bit) or against a reference written from the specification.

| Unit | Works now |
|---|---|
| `hv_regs`, `hv_sched` | Register map with clear-on-read statistics, descriptor fetch, WDRR with the latency class and debt rules, watchdog, drains with the memory errors in the job record, completion records and ring room |
| `hv_mem` | Separate read and write queues and ID pools, window checks, bank-pattern XOR, 256-byte bursts, reference-fetch ordering and merging, drains; Murphi model of its messages (`make model`) |
| `hv_bsfe`, `hv_picmgr` | NAL parsing, emulation prevention four bytes a cycle in headers, slice data and skipped data, SPS, PPS and slice headers, parameter-set tables in the work window, switch points in long NAL data; POC, marking, P and B lists with the concealment source of each slice, bumping, frame slots and the slot-fit check |
| `hv_cabad` | Two bins a cycle by branch selection with a context-model cache, every CABAC element of I, P and B macroblocks, dirty-group save and restore |
| `hv_cavlc`, `hv_mbsyn` | Every I, P and B macroblock type and sub-macroblock type in both entropy modes, I_PCM, skip runs, errors, concealment of gaps, slice tails and picture tails, CAVLC coefficient writes overlapped with the next block |
| `hv_mvp` | P and B motion-vector prediction, spatial and temporal direct, implicit weights, boundary strengths with both lists, co-located motion read ahead from the lists of each slice, concealment source, reference lists staged per slice, above records read up to five macroblocks ahead |
| `hv_estage` | The six E units wired together, with save and restore of every unit and of the slice parameter entry at a switch, and a save abandoned when a stop or drain meets it |
| `hv_iqit`, `hv_intra`, `hv_rstage` | Dequantization and transforms at 48 cycles a macroblock back to back, every intra mode, reconstruction of intra, inter, I_PCM and concealed macroblocks |
| `hv_mc` | Reference cache of 128 sets whose line state (valid bit, context and slot tag, number of the last window) is in one tag RAM word per bank and set, lines held by window numbers, sweeps for slot invalidations and drains, 64 fills in flight, 6-tap and bilinear interpolation of one 4x4 block a cycle, default, explicit and implicit weights, copy concealment; Murphi model of the cache pipeline (`make model`) |
| `hv_dbf` | Deblocking of every edge with BS 1 to 4, tiled frame write-back in the background with up to 16 bursts in flight, above records read four macroblocks ahead, NV12 copy over 4-macroblock strips with any even crop |

`hv_top` instantiates every unit above. I, P and B streams decode through
`hv_top` bit-exact against ffmpeg's decode in display order, in CAVLC and
CABAC, with the 8x8 transform, custom scaling lists, QP 0 and 51,
constrained intra, several slices, I_PCM, a cropped size, QCIF, explicit
and implicit weights, spatial and temporal direct, a B pyramid (also 1280
pixels wide), long-term references, a frame_num gap and vectors far
outside the picture, both in the tiled frame slots and in the NV12 copies
(`top/*` tests). Four contexts decode at the same time with a switch at
every switch point, each bit-exact, also beside a context that decodes a
damaged stream or is halted or disabled at any step of a macroblock and
enabled again with new windows, and the DRAM model checks every burst
against the windows of the context that issued it. The rest of a damaged
slice is concealed as the model conceals it, pixel for pixel, from
RefPicList0[0] of a P or B slice or from the DPB's most recent reference
in an I slice, after a cut NAL unit, an out-of-range mb_type,
coded_block_pattern or mb_qp_delta, an mb_skip_run past the picture and a
ref_idx beyond the list (`top/conceal_*`). Two contexts with equal slot
numbers that decode different B streams with a switch at every switch
point are bit-exact as well (`top/mc_pair_b`, `top/mc_pair_qcif`).
Seeded runs of three to six contexts with random context numbers,
weights, classes, switch intervals, doorbell times and memory timing,
some with one context damaged, halted or disabled and enabled again,
check every picture, record and burst (`top/stress_*`).
Throughput is above its target, and the failing cases are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The following figures were printed by the named tests and make targets.

| Figure | Measured | Target | Printed by |
|---|---|---|---|
| Front-end CABAC slice data bits per cycle, random data, memory latency 150 cycles | 31.0 | at least 16 | `bsfe/rate_dense` |
| The same with emulation-prevention bytes at every beat offset | 26.9 | at least 16 | `bsfe/ep_align_rate` |
| Front-end CAVLC slice data bits per cycle, random data | 30.9 | at least 16 | `bsfe/rate_dense_cavlc` |
| The same with emulation-prevention bytes at every beat offset | 23.5 | at least 16 | `bsfe/ep_align_rate_cavlc` |
| Front-end skipped NAL data, raw bits per cycle, filler and trailing zero words | 30.9 | at least 16 | `bsfe/rate_skip` |
| CABAD bins per cycle, residual-heavy intra (qp0), unit bench | 1.83 | at least 1.5 | `cabad/rate_qp0` |
| CABAD bins per cycle, ffmpeg intra streams, unit bench | 1.53 to 1.54 | at least 1.5 | `cabad/rate_cabac_i`, `cabad/rate_cabac_i8x8` |
| CABAD bins per cycle with an element open, qp0 first picture through `hv_top` | 1.86 | at least 1.5 | `dv/perf/run_perf.py` (qp0) |
| Fairness, worst share error of 4:2:1:1 over 1 million cycles (E-stage model) | 0.35% | within 5% | `sched/fairness` |
| Fairness through `hv_top`, worst share error of 4:2:1:1 over 1 million cycles | 5.5% (SWITCH_N 16), 35.0% (SWITCH_N 0), and 1.8% and 8.8% over 3 million cycles | within 5% | `perf/fair`, `perf/fair_sw0` |
| Latency-class start, worst (E-stage model) | 18,403 cycles | one row plus 3,000 (39,000) | `sched/latency_bound` |
| Latency-class start through `hv_top`, 1920x1080 intra stream preempted | 10,873 cycles (SWITCH_N 16), 49,712 (SWITCH_N 0) | longest row plus 3,000 (83,416) | `perf/latency`, `perf/latency_sw0` |
| Latency-class start through `hv_top` behind a 4 MB filler NAL | 3,131 cycles | filler switch interval plus 3,000 (4,597) | `top/filler_latency` |
| The same, doorbell 9 cycles after a filler switch point | 3,816 cycles | filler switch interval plus 3,000 (4,635) | `top/filler_latency_after` |
| Cycles per macroblock through `hv_top`, each 64x64 stream decoded alone, picture starts included | 343 (`cavlc_p`) to 739 (`cabac_i`), 442 on `cavlc_i`, 404 on `cabac_p`, 462 on `b_pyramid` | at most 300 over the conforming set (`make perf`, not run on this version) | `top/*` (MEASURE ctx) |
| E charged cycles per macroblock through `hv_top`, 64x64 streams | 185 (`cavlc_p`) to 643 (`cabac_i`) | none | `top/*` (MEASURE ctx) |
| Syntax decoder busy cycles per macroblock, E-stage bench, 64x64 intra | 262 (CAVLC), 552 (CABAC) | none | `estage/cavlc_i`, `estage/cabac_i` |
| IQ/IT cycles per macroblock, back to back, every class | 48 | 48 (unit budget) | `iqit/*` |
| Deblocking cycles per macroblock, 150-cycle write responses, 16 writes in flight | 85 to 91, 193 with the NV12 copy | 96 (unit budget) | `dbf/budget_*` |
| The same with 400-cycle write responses | 214, 426 with the NV12 copy | none | `dbf/latency400_*` |
| MC cycles between macroblocks of one picture in the unit bench | 33.0 to 60.1 on average, 24 to 34 least (`busy_serial` and `busy_lone` excluded) | 64 for a bi-predicted 16x16 (unit budget) | `mc/*` |
| MC busy cycles per inter macroblock through `hv_top` | 175.6 (`mv_far_cavlc`) to 220.0 (`mc_traffic_b_pyramid`) | none | `top/*` (MEASURE mc traffic) |
| MC read bytes against an uncached fetch of every partition window, B pyramid 64x64 through `hv_top` | 0.460 | at most 0.60 | `top/mc_traffic_b_pyramid` |
| The same, B pyramid 1280x128 | 0.593 on the previous cache, not run on this version | at most 0.60 | `top/b_pyramid_wide` (regress) |
| The same, other P and B streams | 0.338 on `b_explicit`, 0.062 with `mv_far_*` | at most 0.60 | `top/*` (MEASURE mc traffic) |
| MC fill bytes against an uncached fetch, B pyramid 64x64, unit bench | 0.594 | at most 0.60 | `mc/b_pyramid` |
| Read and write bursts per macroblock with the NV12 copy, 64x64 intra | 3.4 to 3.5 read, 17.2 write | at most 48 and 24 | `top/bursts_cavlc_i`, `top/bursts_cabac_i8x8` |
| Read and write bursts per macroblock with the NV12 copy, `cavlc_p` | 6.0 read, 17.1 write | at most 48 and 24 | `top/bursts_cavlc_p` |
| Read and write bursts per macroblock with the NV12 copy, `b_pyramid` | 6.1 read, 17.1 write | at most 48 and 24 | `top/bursts_b_pyramid` |
| Read and write bursts per macroblock without the NV12 copy, `cavlc_p` | 5.3 read, 11.1 write | at most 48 and 24 | `top/bursts_cavlc_p_no_nv12` |
| Worst setup slack at 333 MHz, ASAP7 slow corner, each unit on its own | `hv_intra` +1,328 ps, `hv_iqit` +979 ps, `hv_sched` +434 ps, `hv_dbf` +446 ps, `hv_mem` +421 ps, `hv_mbsyn` +404 ps, `hv_cavlc` +341 ps, `hv_regs` +289 ps, `hv_picmgr` +231 ps, `hv_cabad` +182 ps, `hv_mvp` +172 ps, `hv_bsfe` +19 ps | at least 0 | `make synth` (`make synth-hv_dbf` and the like) |
| Worst setup slack of the whole design, twelve units linked, `hv_mc` as a stub | -1,004 ps, 32,343 failing endpoints | at least 0 | `make synth` |
| Cells and area of the whole design without `hv_mc` | 1,432,978 cells, 198,022 um2, with 31 128x64, five 64x64 and 55 32x46 register-file macros | none | `make synth` |
| Line and branch coverage of the CI tests, per unit | 93.8 to 100% of lines and 90.9 to 99.3% of branches in every unit but `hv_mvp` (70.6% and 64.0%), 93.9% and 90.9% over the block, every cover point of the test plan hit but two listed misses | at least 90% | `make coverage` |

`make perf` decodes the conforming set of the test plan (section 3)
through `hv_top` with the DRAM model at a mean latency of 150 cycles and
70 percent ready on every channel, and prints each stream's cycles and
bits per macroblock with a busy, starved and blocked profile of E, R and D
and of each unit inside them. It was not run on this version, so the
conforming-set average is not measured. The cycles per macroblock above
come from the CI runs of single 64x64 streams through `hv_top`, whose
16-macroblock pictures each carry a whole picture start. The fairness, the
latency-class start through `hv_top` and the CABAD rate through `hv_top`
are figures of `make perf` on the version before. In CI, `top/cabac_i`
prints the stage profile for a short stream. The synthesis figures were
printed by `syn/summary.py` on earlier versions, after the unit targets,
`synth-top` and `sta-top` had been run one at a time, the steps that
`make synth` runs. `make synth-hv_mc` timed out after 2,400 s on the
reworked cache as well, so the whole-design timing holds a port-only stub
for it. The unit figures predate the changes of this version to `hv_dbf`,
`hv_mem`, `hv_rstage`, `hv_iqit`, `hv_intra`, `hv_mvp` and `hv_picmgr`.

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | Ports, reset, registers, descriptors, records, memory layouts, ordering, errors |
| [doc/architecture.rst](doc/architecture.rst) | Units, records, buffers, scheduling, memory, budgets |
| [doc/design_review.rst](doc/design_review.rst) | Review findings, fixes and covering tests |
| [doc/known_issues.rst](doc/known_issues.rst) | Missing features, failing tests and missed targets |
| [sw/hv_regs.h](sw/hv_regs.h) | C register header |

## Build and test

The test command is:

```
make lint test elab coverage formal mutants
```

`make lint` checks the Verible format of every RTL file against
`rtl/lint/verible.flags` and runs Verilator -Wall and slang on every build
in `rtl/*.f`. `make elab` runs Yosys on each build and fails on latches,
combinational loops, undriven or multiply driven nets. `make test` builds
every testbench with Verilator line and user coverage and runs the CI set
of `dv/*/tests.txt`, and `make coverage` merges the coverage data of that
run and checks it per unit against 90% of lines and branches and against
the cover points of the test plan. `make formal` runs the SymbiYosys proofs
of `formal/` and the eqy equivalence of the CABAD datapath, and `make
mutants` runs every mutant of `dv/mutants/mutants.tsv` against its catching
test. The runner uses the cores that `nproc` gives, and `ccache`, when it is
installed, keeps the objects of the test builds for the mutant builds.

The CI set holds every test of the unit benches and the top-level tests
above the `[regress]` line of `dv/top/tests.txt`, at least one for each
feature and design review row of the test plan. `make regress` runs every
test, with the longer top-level runs, the further seeds, streams and
variants below that line and the size-limit streams. It was last run in
full before the changes of this version, and on this version only in part
(see [doc/known_issues.rst](doc/known_issues.rst)).

`make model` runs the Murphi models (Debian package rumur), outside CI.
`make synth`, also outside CI, synthesizes the design hierarchically with
Yosys to the ASAP7 cells of the slow corner and the platform's
register-file macros. Each unit is synthesized and timed on its own,
`hv_top` is synthesized with the units as black boxes, and OpenSTA times
the linked netlists together at 333 MHz ([syn/README.md](syn/README.md)).
It needs the OpenROAD flow scripts in `FLOW_HOME`.
`make perf`, outside CI, runs the conforming set and the scheduling runs
through `hv_top`. Verilator 5, slang, Verible and Yosys with read_slang
must be on the path. The test streams in
`dv/tests/cases` were made by `dv/gen/make_streams.py` with Debian's ffmpeg,
which is needed only to make them again. The hostile streams of the top-level
tests in `dv/tests/cases/top` are written by `dv/gen/make_top_streams.py`
with the model's bitstream writer, and the concealment streams in
`dv/tests/cases/conceal` are ffmpeg streams damaged at one slice data
element by `dv/gen/make_conceal_streams.py`. The multi-slice streams in
`dv/tests/cases/slice` are `slices` and `slices_cabac` with one slice
damaged on a fixed seed, or with the first slice dropped, written by
`dv/gen/make_slice_streams.py`.
