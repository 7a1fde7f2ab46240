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
| `hv_regs`, `hv_sched` | Register map with clear-on-read statistics held in RAM, descriptor fetch, WDRR with the latency class and debt rules and the owed credit of a backlogged context that waits or leaves E with credit, E never left idle at a switch point at any QUANTUM, watchdog that stops a job in the cycle its budget runs out, drains that start no job, end idle or halted only when no transaction of the context remains and give an ended job status 5 (4) when its records were still in R or D, records and data waiting between E and R counted as work of their context, drains with the memory errors in the job record, completion records and ring room, two job entries per context with the next descriptor read ahead, so that a context's next job starts while the records of the one before are pending, its R records and MVP frame-store reads held until every R and D write of the job before is answered (a fence per job), no next job of a context while the job-end marker of its job before waits outside the E-to-R buffer, job-end markers queued so that a job result never waits for a marker place, E's writes counted per context until their responses so that a record follows every E write of its job, and a holder that ends its job with credit keeping E for its next job |
| `hv_mem` | Separate read and write queues and ID pools, a write held until every work-window read of its bytes taken before it or in the same cycle has returned, a write burst held while an earlier burst of any of its beats has no response, every taken write issued also while its context drains, a context kept busy while its memory error waits for the job record, window checks, bank-pattern XOR, 256-byte bursts, reference-fetch ordering and merging, drains; Murphi model of its messages (`make model`) |
| `hv_bsfe`, `hv_picmgr` | NAL parsing, emulation prevention four bytes a cycle in headers, slice data and skipped data, SPS, PPS and slice headers, parameter-set tables in the work window with the SPS and PPS ids stored since the enable kept on chip, POC type 1 cycles of up to 255 entries, stops in every front-end state with no offer withdrawn, a parameter-set store of a stopped job finished in the background, the damaged flag from the picture's coverage, switch points in long NAL data; POC (also of non-existing frames with POC type 1), marking, P and B lists with the concealment source of each slice, bumping, frame slots and the slot-fit check, the DPB image of a context read at every grant beside the restore, the picture end answered before the image store and that of a stopped job handed over without waiting for its answer |
| `hv_cabad` | Two bins a cycle by branch selection with a context-model cache, every CABAC element of I, P and B macroblocks, a queued residual block, intra mode or mvd y started with the bins that end the element before it, dirty-group save and restore |
| `hv_cavlc`, `hv_mbsyn` | Every I, P and B macroblock type and sub-macroblock type in both entropy modes, I_PCM, skip runs, errors, concealment of gaps, slice tails and picture tails, the next residual block and intra mode queued behind the element in decode, a queued CAVLC block started in the cycle after the block before, CAVLC coefficient writes overlapped with the next block |
| `hv_mvp` | P and B motion-vector prediction, co-located entries tagged by context and dropped when their bytes are written again, mvd components over the full range of the Recommendation, spatial and temporal direct, implicit weights, a direct macroblock cut short by a stop before its co-located motion arrives concealed and its picture marked as damaged, above-row reads and writes of one column taken in one cycle ordered, boundary strengths with both lists, co-located motion read ahead from the lists of each slice, concealment from RefPicList0[0] of the slice of the last decoded macroblock kept over a switch, reference lists staged per slice, above records read up to five macroblocks ahead |
| `hv_estage` | The six E units wired together, with save and restore of every unit at the same time over a save port that routes reads by tag, and of the slice parameter entry (a row of four words a cycle) at a switch, a save abandoned when a stop or drain meets it, a restore abandoned when a stop meets it with its late read beats dropped at the save port, spare entries of the E-to-R buffer that take the last records of a stopped job, and a held slice end freed in one way with assertions that no entry is freed twice or left behind |
| `hv_iqit`, `hv_intra`, `hv_rstage` | Dequantization and transforms at 48 cycles a macroblock back to back, the next macroblock transformed while the one before is rebuilt with the residual banks and output copy in RAM, the above row of the next macroblock position read ahead of its record, every intra mode, reconstruction of intra, inter, I_PCM and concealed macroblocks |
| `hv_mc` | Reference cache of 128 sets, indexed by line column bits mixed with line row bits, slot and context, whose line state (valid bit, context and slot tag, number of the last window) is in one tag RAM word per bank and set, lines held by window numbers, sweeps for slot invalidations and drains beside the lookup of other slots and contexts, a sweep of every line after reset, 64 fills in flight, 6-tap and bilinear interpolation of one 4x4 block a cycle, default, explicit and implicit weights as one weighted sum per sample, copy concealment; Murphi model of the cache pipeline (`make model`) and a bounded proof that a hit stays in its context (`make formal`) |
| `hv_dbf` | Deblocking of every edge with BS 1 to 4, a restore held while a row-end write-out of the left half waits, tiled frame write-back in the background with up to 16 bursts in flight, above records read four macroblocks ahead, NV12 copy over 4-macroblock strips with any even crop, one beat a cycle |

`hv_top` instantiates every unit above. I, P and B streams decode through
`hv_top` bit-exact against ffmpeg's decode in display order, in CAVLC and
CABAC, with the 8x8 transform, custom scaling lists, QP 0 and 51,
constrained intra, several slices, I_PCM, a cropped size, QCIF, explicit
and implicit weights, spatial and temporal direct, a B pyramid (also 1280
pixels wide), long-term references, frame_num gaps (also before a B
picture with POC type 1), vectors far outside the picture and the size
limits (4096x48 and 48x2304 with P and B pictures in both entropy modes), both in the tiled frame slots and in the NV12 copies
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
check every picture, record and burst (`top/stress_*`), and a fuller draw
of up to eight contexts with short budgets, several stops, slots released
at random and long memory tails runs in the regress set
(`top/stress_full_*`).
The 1920x1080 `hd_cabac` stream decodes bit-exact through `hv_top`. On
the version before this one `make perf` decoded every stream of the
conforming set bit-exact, the 4096x2160 and 4096x2304 streams included,
at 235.9 cycles a macroblock on average. The MC read traffic misses its
target on five 64x64 streams whose windows barely overlap, a context
switch misses its budget, and the failing cases are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The following figures were printed by the named tests and make targets.
The share error of a context is its share of the charged cycles less its
weight's share, divided by its weight's share.

| Figure | Measured | Target | Printed by |
|---|---|---|---|
| Front-end CABAC slice data bits per cycle, random data, memory latency 150 cycles | 31.0 | at least 16 | `bsfe/rate_dense` |
| The same with emulation-prevention bytes at every beat offset | 26.9 | at least 16 | `bsfe/ep_align_rate` |
| Front-end CAVLC slice data bits per cycle, random data | 30.9 | at least 16 | `bsfe/rate_dense_cavlc` |
| The same with emulation-prevention bytes at every beat offset | 23.5 | at least 16 | `bsfe/ep_align_rate_cavlc` |
| Front-end skipped NAL data, raw bits per cycle, filler and trailing zero words | 30.9 | at least 16 | `bsfe/rate_skip` |
| CABAD bins per cycle, residual-heavy intra (qp0), unit bench | 1.83 | at least 1.5 | `cabad/rate_qp0` |
| CABAD bins per cycle, ffmpeg intra streams, unit bench | 1.53 to 1.54 one element at a time, 1.63 with the elements sent ahead as the syntax decoder sends them | at least 1.5 | `cabad/rate_cabac_i`, `cabad/rate_cabac_i8x8`, `cabad/ahead_rate_cabac_i` |
| CABAD bins per cycle with an element open, qp0 first picture through `hv_top` | 1.93, on the version before this one | at least 1.5 | `make perf` (qp0) |
| Fairness, worst share error of 4:2:1:1 over 1 million cycles (E-stage model) | 0.35% | within 5% | `sched/fairness` |
| Fairness through `hv_top`, worst share error of 4:2:1:1 over 1 million cycles, every context backlogged | 1.7% (SWITCH_N 16), 3.4% (SWITCH_N 0) | within 5% | `make perf` (`fair`, `fair_sw0`) |
| Fairness through `hv_top`, 4:2:1:1 with jobs shorter than the credit at QUANTUM 2048, every context backlogged | 49.9, 25.4, 12.6 and 12.1% of the charged cycles with 64x64 P jobs, worst share error 3.6%; 50.3, 25.0, 12.6 and 12.2% with 3x2 P jobs and two slots beyond the DPB over 1 million cycles, 92.9% of them charged, worst share error 2.8%; 35.7, 29.8, 17.0 and 17.6% with a job's slot free only after the record of the job before (`top/arb_shares`, listed) | within 5% | `top/shares`, `top/jobs_shares_1m`, `top/arb_shares` |
| Jobs through `hv_top` at QUANTUM 1 (two contexts) and 0 (one alone) | 4 jobs each in 68,708 and 69,360 cycles, and 4 in 21,851 alone; E answers every switch point of a context that can run within 1 cycle | every job ends, E never idle at a switch point | `top/small_quantum_1`, `top/small_quantum_0_alone` |
| Latency-class start through `hv_top`, 1920x1080 intra stream preempted | 3,841 cycles (SWITCH_N 16), 15,204 (SWITCH_N 0) | longest row plus 3,000 (26,159 and 26,202) | `make perf` (`latency`, `latency_sw0`) |
| Latency-class start through `hv_top` behind a 4 MB filler NAL | 2,514 cycles | filler switch interval plus 3,000 (4,573) | `top/filler_latency` |
| The same, doorbell 9 cycles after a filler switch point | 3,709 cycles | filler switch interval plus 3,000 (4,573) | `top/filler_latency_after` |
| Picture start through `hv_top`, grant to first macroblock out of E | 786 mean, 849 worst in the same context | at most 1,200 (a quarter of a 16-macroblock picture at 300 cycles a macroblock) | `top/picstart_alone` |
| The same after a switch from another context | 892 mean, 1,133 worst | at most 1,200 | `top/picstart_switch` |
| E cycles of a switch between mid-slice contexts | 1,555 (a mid-slice save of 522 and an open-slice restore of 1,033), 3,347 most in `top/stress_9` with slow write responses | at most 600 (architecture) | `top/switch_cost`, `top/stress_9` |
| Charged cycles from a budget run-out to the job result | 3 to 27 cycles after the stop in `estage/stop_phases`, 5 during each unit's restore also with the save reads held 2,000 cycles, 4 in `top/restore_stop` (save reads 3,000 cycles late), at most 9 past the budget in `top/budget_bound_refs` (slow reference reads), 11 in `top/budget_bound_slices` and `top/budget_bound_slices_three`, 7 at CABAC slice starts in `top/stop_slices_cabac_three`, 62 with co-located reads 1,090 cycles late in `top/stop_colocated_*`, 18 in `top/stop_direct_*` (co-located reads 1,195 cycles late, every cut picture output as damaged), 5 in `top/ps_stop_5x3` (write responses at 600 to 1,500 cycles), 4 cycles after a stop in a parameter-set store in `estage/stop_ps_store` (write requests held 400 cycles), 22 at switch saves with write responses 300 cycles late in `top/stop_save_three`, 6 in `top/front_stop_trio`, 5 to 49 cycles after the stop in `estage/stop_save_held` (save writes taken 400 cycles late) | at most 100 | `estage/stop_phases`, `estage/stop_restore_held`, `estage/stop_save_held`, `estage/stop_ps_store`, `top/ps_stop_5x3`, `top/restore_stop`, `top/budget_bound_*`, `top/stop_*`, `top/front_stop_trio` |
| Cycles per macroblock through `hv_top`, the whole conforming set of 30 streams, each decoded alone | 235.9 (193 to 1,121 per stream, 230,698 macroblocks, every picture bit-exact), E busy 235, R 113 and D 146 a macroblock, on the version before this one | at most 300 | `make perf` |
| Cycles per macroblock through `hv_top`, 4096x2304 I and P and 4096x2160 I, P and B streams decoded alone | 208.3 (`max_cabac`, 27.4 bits a macroblock) and 260.8 (`uhd_cavlc`, 24.3 bits a macroblock), every picture bit-exact, on an earlier version | at most 300 over the conforming set | `make perf` |
| The same, 1920x1080 CABAC I, P and B | 231.9 on the CABAD change of this version, every picture bit-exact, the syntax decoder busy 231 and the CABAD 30 cycles a macroblock | at most 300 over the conforming set | `dv/perf/run_perf.py --only hd_cabac` |
| Cycles per macroblock through `hv_top`, size-limit streams decoded alone | 190.8 (`wide_cabac`), 193.6 (`wide_cavlc`), 234.7 (`tall_cavlc`), 267.9 (`tall_cabac`) | none | `top/wide_*`, `top/tall_*` (PROFILE ctx) |
| Cycles per macroblock through `hv_top`, 64x64 streams decoded alone, picture starts included | 337 (`cavlc_p`) to 586 (`cabac_i`), 423 on `cavlc_i`, 366 on `cabac_p`, 372 on `b_pyramid` | none | `top/*` (PROFILE ctx) |
| Syntax decoder busy cycles per macroblock, E-stage bench, 64x64 intra | 214 (CAVLC), 419 (CABAC) | none | `estage/cavlc_i`, `estage/cabac_i` |
| IQ/IT cycles per macroblock, back to back, every class | 48 | 48 (unit budget) | `iqit/*` |
| R-stage cycles per macroblock at the D side, unit bench | 105 to 155 | none | `rstage/*` |
| Deblocking cycles per macroblock, 150-cycle write responses, 16 writes in flight | 85 to 91, 180 with the NV12 copy | 96 (unit budget) | `dbf/budget_*` |
| The same with 400-cycle write responses | 214, 425 with the NV12 copy | none | `dbf/latency400_*` |
| MC cycles between macroblocks of one picture in the unit bench | 25.2 to 58.1 on average, 24 to 34 least (`busy_serial` and `busy_lone` excluded) | 64 for a bi-predicted 16x16 (unit budget) | `mc/*` |
| MC busy cycles per inter macroblock through `hv_top` | 132.4 (`mv_far_cavlc`) to 375.9 (`errors_cavlc`), fill latency and held predictions included | none | `top/*` (PROFILE mc busy) |
| MC read bytes against an uncached fetch of every partition window, B pyramid 64x64 through `hv_top` | 0.460 | at most 0.60 | `top/mc_traffic_b_pyramid` |
| The same, B pyramid 1280x128 | 0.584 over four pictures, 0.551 over three | at most 0.60 | `top/b_pyramid_wide` (regress), `top/b_pyramid_wide_3` |
| The same, size-limit streams | 0.294 (`wide_cabac`), 0.476 (`wide_cavlc`), 0.482 (`tall_cavlc`, `tall_cabac`) | at most 0.60 | `top/wide_*`, `top/tall_*` |
| The same, other whole P and B streams | 0.755 on `gap_b_poc1` and 1.000 on `cabac_zero_words`, each at the bound of a cache that never evicts, 0.338 on `b_explicit` | at most 0.60 | `top/*` (MEASURE mc traffic), `dv/mc/mc_traffic.py --bound` |
| MC fill bytes against an uncached fetch, B pyramid 64x64, unit bench | 0.594 | at most 0.60 | `mc/b_pyramid` |
| Read and write bursts per macroblock with the NV12 copy, `b_pyramid` | 6.1 read, 17.1 write | at most 48 and 24 | `top/bursts_b_pyramid` |
| Read and write bursts per macroblock without the NV12 copy, `cavlc_p` | 5.3 read, 11.1 write | at most 48 and 24 | `top/bursts_cavlc_p_no_nv12` |
| Worst setup slack at 333 MHz, ASAP7 slow corner, each unit on its own | `hv_intra` +1,243.3 ps, `hv_iqit` +949.8, `hv_regs` +765.8, `hv_mc` +528.5, `hv_bsfe` +377.8, `hv_dbf` +357.6, `hv_mem` +321.0, `hv_cavlc` +263.2, `hv_picmgr` +261.7, `hv_mvp` +251.4, `hv_sched` +232.1, `hv_cabad` +109.1, `hv_mbsyn` +72.3 | at least 0 | `make synth` |
| Worst setup slack of the whole design | -410.3 ps, 199 endpoints in 15 start and end pairs, every one on a path between units (`hv_picmgr` record context into `hv_regs` and `hv_sched`, scheduler state into the CABAD, the bit reader of `hv_bsfe` through the top level) | at least 0 | `make synth` (`make sta-top`) |
| Cells, flip-flops and RAM of the whole design | 1,795,912 cells, 235,067 flip-flops, 377,916 um2, 650 register-file macros with 4,354,368 bits, no array over 4,096 bits outside them | none | `make synth` (`syn/summary.py`) |
| Layouts at 333 MHz, ASAP7 WC and BC, that passed every check | `hv_iqit_dc` (29,720 cells, setup +828.0 / +1,670.5 ps, hold +84.6 / +37.3 ps), `hv_iqit_tx8` (25,520 cells, setup +1,167.8 / +1,933.6 ps, hold +81.0 / +36.9 ps), `hv_mvp_bs` (21,463), `hv_mvp_ahead` (4,344), `hv_mc_cache_sweep` (941), and `hv_cavlc` (7,856) on an earlier version; every other layout entry not run to its end; the sources of the parts that passed are unchanged in this version, and of the parts that this version changes only `hv_bsfe_ctl` was laid out again, stopping at pin placement (see the known issues) | no negative slack, 0 unrouted, 0 DRC | `make pnr-<name>` |
| Outputs known after reset from X, gate level, every bit in each of 32 cycles but the data buses of `dv/gate/data_outputs.txt` | synthesized `hv_regs` (18 outputs), `hv_sched` (28), `hv_iqit` (9), `hv_intra` (4), `hv_cavlc` (8), `hv_mbsyn` (44), `hv_mvp` (23), `hv_bsfe` (35), on the RTL of the version before this one | every output bit known | `make gate-UNIT` (`GATE_NETLIST` of `make synth-UNIT`) |
| `hv_mc` reference cache and window queue | 456 macros (448 128x64, eight 64x64), 3,702,784 bits | none | `make synth-hv_mc` |
| Line and branch coverage of the CI tests, per unit | 94.5 to 100% of lines and 92.7 to 100% of branches in every unit but `hv_mvp` (81.2% and 76.2%), 96.3% and 94.6% over the block, every cover point of the test plan hit but one listed miss | at least 90% | `make coverage` |

`make perf` decodes the conforming set of the test plan (section 3)
through `hv_top` with the DRAM model at a mean latency of 150 cycles and
70 percent ready on every channel, and prints each stream's cycles and
bits per macroblock with a busy, starved and blocked profile of E, R and D
and of each unit inside them, and their average, which it checks against
300. `make perf` last decoded all 30 streams of the set bit-exact at
235.9 cycles a macroblock three versions before this one, failing only on
the fairness run at SWITCH_N 0. On the version before this one only the
four scheduling runs were made (`run_perf.py --only --runs fair fair_sw0
latency latency_sw0`), and they passed. `make perf` was not run on this
version, whose changes add cycles in the MC fill (two), the MVP boundary
strengths (three a macroblock) and the E stage's load of the frame window
at each grant (two).
`.ci/run` on a fresh clone of this version with an empty HOME passed in 1,153 s on 8 cores. The
synthesis figures come from the steps of `make synth` run on this version's
RTL: each unit with `make synth-UNIT` on a commit whose sources of that
unit are those of this version, then `make synth-top`, `make sta-top` and `syn/summary.py`, about 40
minutes in all on an idle machine. The
per-unit table of cells, flip-flops and macro bits is printed by
`syn/summary.py`, which `make synth` runs last.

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
feature and each row of the design review table. Some rows of the test
plan name only tests of the regress set, which are the longer variants
(size limits, sweeps, further seeds, quanta and entropy modes). `make regress` runs every
test, with the longer top-level runs, the further seeds, streams and
variants below that line. It ran in full on the version before this one
(778 tests, about 80 minutes at four jobs): 758 passed, the 19 listed
failures failed only on their named checks, and `top/stop_colocated_2x2`
failed on `stop_pixels` for the stopped direct macroblocks that this
version conceals. It was not run in full on this version.
`top/stop_colocated_2x2`, `top/stop_colocated_cavlc_temporal` and
`top/stop_colocated_cabac_spatial` were run on this version and pass.
`top/jobs_shares_1m`, the ten regress concealment and header-cut runs and
the seven `top/waw_*` runs passed on the separate changes of this version
before they were merged, and were not run again after. The failures are
listed in
[doc/known_issues.rst](doc/known_issues.rst).

`make model` runs the Murphi models (Debian package rumur), outside CI.
`make synth`, also outside CI, synthesizes the design hierarchically with
Yosys to the ASAP7 cells of the slow corner and the platform's
register-file macros. Each unit is synthesized and timed on its own,
`hv_top` is synthesized with the units as black boxes, and OpenSTA times
the linked netlists together at 333 MHz ([syn/README.md](syn/README.md)).
It needs the OpenROAD flow scripts in `FLOW_HOME`.
`make pnr`, also outside CI, lays out each unit with the OpenROAD flow
from one configuration and constraint file (`syn/pnr`), unit by unit, at
reduced sizes or by clocked parts past 40,000 cells, checks routing, router DRC and the
slack at the slow and fast corners, and runs a reset test of the routed
netlist from X in Icarus ([syn/README.md](syn/README.md), section 5).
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
