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

The units and their state are listed below. Every unit listed as working
passes its own testbench against the Python model of the H.264
Recommendation in `dv/model` (which itself matches ffmpeg's decode of every
test stream bit for bit) or against a reference written from the
specification.

| Unit | Works now |
|---|---|
| `hv_regs`, `hv_sched` | Register map, descriptor fetch, WDRR with the latency class and debt rules, watchdog, drains, completion records and ring room |
| `hv_mem` | Separate read and write queues and ID pools, window checks, bank-pattern XOR, 256-byte bursts, reference-fetch ordering and merging, drains; Murphi model of its messages (`make model`) |
| `hv_bsfe`, `hv_picmgr` | NAL parsing, emulation prevention, SPS, PPS and slice headers, parameter-set tables in the work window, switch points in long NAL data; POC, marking, lists, bumping and frame slots |
| `hv_cabad` | Two bins a cycle by branch selection with a context-model cache, every CABAC element of I, P and B macroblocks, dirty-group save and restore |
| `hv_cavlc`, `hv_mbsyn`, `hv_mvp` | I and P macroblock layer in both entropy modes with I_PCM, skip runs, errors and gap concealment; motion-vector prediction, boundary strengths, co-located motion |
| `hv_estage` | The six E units wired together with save and restore; CAVLC, CABAC and I_PCM streams give the model's records, also with a switch at every switch point |
| `hv_iqit`, `hv_intra`, `hv_rstage` | Dequantization and transforms, every intra mode, reconstruction of intra, I_PCM and fill-concealed macroblocks |
| `hv_dbf` | Deblocking of every edge with BS 1 to 4, tiled frame write-back with delayed bottom lines, NV12 copy over 4-macroblock strips |
| `hv_mc` | Reference cache with context and slot tags, 6-tap and bilinear interpolation, default, explicit and implicit weights; passes its own bench but is not wired into `hv_rstage` yet; Murphi model of the cache pipeline (`make model`) |

`hv_top` instantiates every unit above except `hv_mc`. Intra streams
decode through `hv_top` bit-exact against ffmpeg's decode in display order,
in CAVLC and CABAC, with the 8x8 transform, custom scaling lists, QP 0 and
51, constrained intra, several slices, I_PCM and a cropped size, both in
the tiled frame slots and in the NV12 copies (`top/*` tests), also for
several contexts run one after another and after a reset in mid-decode.
Contexts decoding at the same time, P and B pictures and several error
cases still fail. What is missing is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

The following figures were printed by the named tests.

| Figure | Measured | Target | Test |
|---|---|---|---|
| Front-end CABAC slice data bits per cycle, random data, memory latency 150 cycles | 31.0 | at least 16 | `bsfe/rate_dense` |
| The same with emulation-prevention bytes at every beat offset | 26.9 | at least 16 | `bsfe/ep_align_rate` |
| CABAD bins per cycle, residual-heavy intra (qp0) | 1.83 | at least 1.5 | `cabad/rate_qp0` |
| CABAD bins per cycle, ffmpeg intra streams | 1.53 to 1.54 | at least 1.5 | `cabad/rate_cabac_i`, `cabad/rate_cabac_i8x8` |
| Fairness, worst share error of 4:2:1:1 over 1 million cycles (E-stage model) | 3.4% | within 5% | `sched/fairness` |
| Latency-class start, worst (E-stage model) | 18,403 cycles | one row plus 3,000 (39,000) | `sched/latency_bound` |
| Deblocking cycles per macroblock | 141 to 169 | 96 (unit budget) | `dbf/streams_*` |
| MC fill bytes against an uncached fetch of every window, 64x64 P and B streams | 0.08 to 0.55 | at most 0.60 (on the B-pyramid stream) | `mc/*` (`mc/b_pyramid`: 0.29) |
| Worst setup slack at 333 MHz, ASAP7 slow corner, per unit | `hv_sched` +506 ps, `hv_mem` +469 ps, `hv_mvp` +365 ps, `hv_iqit` +341 ps, `hv_cavlc` +244 ps, `hv_cabad` +109 ps, `hv_regs` -28 ps, `hv_bsfe` -95 ps, `hv_picmgr` -650 ps | at least 0 | `make synth` |
| Cells and area of the same nine units | 858,124 cells, 113,184 um2, with ten 128x64, two 64x64 and 24 32x46 register-file macros | none | `make synth` |

The top-level intra decodes print about 860 to 1,250 cycles per
macroblock from doorbell to last record (520 to 780 charged E cycles) on
64x64 pictures, far from the 300-cycle throughput target; this is listed
as a missed target. `make synth` times each unit on its own. Nine units
were run to the end, and the failing paths are listed in the known issues.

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
make lint test elab mutants
```

`make lint` runs Verilator -Wall and slang on every build in `rtl/*.f`,
`make elab` runs Yosys on each and fails on latches, combinational loops,
undriven or multiply driven nets, `make test` builds and runs every testbench
listed in `dv/*/tests.txt` with Verilator, and `make mutants` runs the mutants
of the units whose share is enabled in `dv/mutants/units.txt`. `make model`
runs the Murphi models (Debian package rumur), outside CI. `make synth`,
also outside CI, synthesizes each unit with Yosys to the ASAP7 cells of the
slow corner and the platform's register-file macros and times it with
OpenSTA at 333 MHz. It needs the OpenROAD flow scripts in `FLOW_HOME`. Verilator 5, slang
and Yosys with read_slang must be on the path. The test streams in
`dv/tests/cases` were made by `dv/gen/make_streams.py` with Debian's ffmpeg,
which is needed only to make them again.
