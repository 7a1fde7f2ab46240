==============================================
Harpswell-VDEC Known Issues
==============================================

1. Features Not Built
=====================

The following features of the requirements are not in the design yet, or
are built only in part.

==========================================  ==================================================
Feature                                     State
==========================================  ==================================================
Motion compensation at its budget           ``hv_mc`` looks up and locks one 4x4 block per
                                            list instead of one window per partition, reads
                                            one window a cycle at most, and its tag compare
                                            and sample gather cross every bank in one cycle.
                                            The Murphi model of the cache pipeline describes
                                            this design, not the window lookup
Concealment from the most recent reference  ``hv_mvp`` names RefPicList0[0] as the copy
                                            source, or else the DPB's most recent reference
                                            from a list entry with ``recent`` set, but
                                            ``hv_picmgr`` does not send that entry yet. A
                                            concealed macroblock of a slice with an empty
                                            list 0 is therefore filled with 128
coverage, formal and pnr targets            Not written. The only proof run is the eqy
                                            equivalence of the two-bin CABAD datapath
                                            (``formal/cabad``)
Whole-design synthesis                      ``make synth`` synthesizes and times each unit on
                                            its own. ``hv_intra``, ``hv_mc`` and ``hv_dbf``
                                            did not finish in the run recorded here
Verible formatting                          Not applied, and ``make lint`` does not check it
==========================================  ==================================================

2. Failing Tests
================

Each test below fails and stays in the suite. ``dv/xfail.txt`` lists the
same tests so that CI reports them without failing.

======================================  ===========================================================
Test                                    Reason
======================================  ===========================================================
``top/contain_cavlc_flip_2``,           The damaged context (6) makes write requests outside its
``top/contain_cavlc_insert_2``,         output and frame-store windows, which ``hv_mem`` refuses,
``top/contain_cavlc_delete_2``,         so the context halts. The slice parameter table then sees a
``top/contain_cabac_flip_2``,           second free of an entry from the D side (``a_free_busy``).
``top/contain_cabac_insert_2``,         No burst leaves its issuer's windows. The path by which the
``top/contain_cabac_delete_2``          halted slice's end marker reaches D twice is not found yet
``top/halt_reenable``,                  After a halt, reconfiguration of every window and ENABLE =
``top/disable_reenable``,               0 then 1, the context's first new job writes four frame-
``top/halt_reenable_neighbours``,       store bursts at the old frame-store base, which ``hv_mem``
``top/disable_reenable_neighbours``     refuses, and the job halts with ERROR bit 8. The stale
                                        address does not come from the slice geometry of
                                        ``hv_dbf``, whose cache is now cleared by a drain. The
                                        source is not found yet
======================================  ===========================================================

3. Missed Budgets and Targets
=============================

The following targets of the requirements and unit budgets of the
architecture are not met. Each figure names the test or make target that
printed it.

=======================================  ==================  ===============================  ==========================
Target                                   Required            Measured                         Printed by
=======================================  ==================  ===============================  ==========================
Throughput, conforming set               at most 300         810 cycles per macroblock over   ``perf/*``
                                                             16 P, B and intra streams
Throughput, streams with B pictures      at most 300         818 to 1,115 cycles per          ``top/b_*``
                                                             macroblock
MC read traffic, B-pyramid stream        at most 0.60        1.03 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, P and B through hv_top  at most 0.60        0.54 to 1.41                     ``top/*`` MEASURE mc
``hv_mc`` cycles per macroblock          64 (bi-predicted    81 to 342                        ``mc/*``
                                         16x16)
``hv_dbf`` cycles per macroblock         96                  111 to 134 (226 at 400-cycle     ``dbf/streams_*``,
                                                             latency, 244 with NV12)          ``dbf/nv12``
Setup slack at 333 MHz, slow corner      at least 0          ``hv_picmgr`` -650 ps,           ``make synth``
                                                             ``hv_bsfe`` -95 ps,
                                                             ``hv_regs`` -28 ps
Fairness 4:2:1:1 through hv_top          within 5 percent    5.5 percent at SWITCH_N 16,      ``perf/fair``,
                                                             35.0 percent at SWITCH_N 0       ``perf/fair_sw0``
=======================================  ==================  ===============================  ==========================

On this version ``make perf`` was run for the 16 P, B and intra-feature
streams that were listed as failing (``cavlc_p`` to ``b_pyramid_qcif``)
and for its scheduling runs, not for the intra set, ``qp0``, ``hd_cabac``
and ``uhd_cavlc``. All 16 streams decoded bit-exact against ffmpeg, at 729
to 1,030 cycles per macroblock and 810 over the set. Over the set E was
busy for 619 cycles of every macroblock, 562 of them in ``hv_mbsyn``, R
was blocked for 375 and D for 446, so the E stage and the D writes are
what limit throughput. The earlier run of the intra set gave 688 cycles
per macroblock, with E busy for 683 on ``hd_cavlc_i`` and D blocked for
439. In that earlier run ``hd_cabac`` and ``uhd_cavlc`` took 687 cycles
per macroblock and matched on their I pictures only.

The scheduling runs of ``make perf`` were run again on this version. The
latency runs met their bound of 83,416 cycles, with 10,873 at SWITCH_N 16
(``perf/latency``) and 49,712 at SWITCH_N 0 (``perf/latency_sw0``). In
``perf/fair`` the worst share error was 5.5 percent, with ``hd_cabac``
(weight 2) over its share and ``cavlc_i8x8`` 5.2 percent short. The
16-macroblock jobs of the 64x64 contexts took 9,451 to 46,224 charged
cycles in these runs, so their switch interval of one row is 2 to 9
percent of a share of 125,000 cycles. The same bench over 3 million
cycles (``+window=3000000``) gave +0.3, +1.1, -1.6 and -1.8 percent for
the contexts of weight 4, 2, 1 and 1. In ``perf/fair_sw0`` a 1920x1080
context is switched only at row ends, and a row of ``hd_cavlc_i`` takes
65,452 cycles on average (``perf/latency_sw0``), about a quarter of the
share of weight 2. That run gave +35.0 percent for ``hd_cabac``, and over
3 million cycles +3.0, +1.6, -6.2 and -8.8 percent, so the 64x64 contexts
still lose share at SWITCH_N 0. The suspected cause is the cap. A 64x64
context that waits with credit for a free slot or for its job record is
credited as the scan passes it, but its credit stays at the cap while the
scan laps the contexts that are in debt after a 1920-wide row. The shares are taken at
the grant port of ``hv_estage``, because the statistics registers count
only completed jobs.

The failing paths of ``make synth`` are ``hv_picmgr`` from ``cmd_i`` to
the list registers of ``u_list`` (-650 ps), ``hv_bsfe`` from the state of
the parameter-set parser to its cycle count, parsed SPS, weight table,
command FIFO and slice output (-95 to -8 ps), and ``hv_regs`` from
``stat_ctx_i`` to the cycle statistics (-28 ps). Paths between units are
timed only against the 600 ps port delays of the unit runs.

``hv_iqit`` meets its 48-cycle budget as a repeat interval: the
``iqit/*`` tests print 48 cycles between the first coefficient reads of
back-to-back macroblocks for every class. A macroblock takes 70 to 91
cycles from its first read to ``done``, and ``hv_rstage`` offers the next
job only after ``done``, so the R stage does not gain the overlap yet.

4. Weaknesses
=============

The following weaknesses were found by the tests or by reading the
design, and are not fixed.

- Only CABAC slice data passes the front end's emulation-prevention
  filter four bytes a cycle. Headers, CAVLC slice data and skipped NAL
  data take three cycles a byte, which has not been measured against the
  CAVLC decoder's need. A context that skips a filler NAL therefore holds
  the entropy stage for 12,300 cycles between two switch points of 4096
  bytes, and the 605-byte SEI in front of the latency job's first slice
  in the same test takes 1,818 of the 3,000 cycles of its start allowance
  (``top/filler_latency``, the SEI time shown with ``+trace``). The filter
  could take the bulk path in skipped data if ``hv_bsfe`` set its eager
  input there.
- A latency-class job keeps the entropy stage at the NAL and skipped-data
  switch points in front of its first macroblock for up to 3,000 charged
  cycles, so such a job can hold the engine for that time plus one switch
  interval. In ``top/filler_latency`` the latency job started 12,471
  cycles after its doorbell against a bound of 15,300. The filler's save
  took 867 cycles and the job took 3,870 cycles from its grant to its
  first macroblock, so a doorbell just after one of the filler's switch
  points would wait about 17,000 cycles and exceed the bound.
- After a resume, the front end's picture-end request carries the header
  and SPS registers of the context it parsed last. ``hv_picmgr`` reads
  only its own saved state at picture end, so the request's fields are
  not used there, but they remain misleading.
- The slice parameter entry image moves one table word a cycle, so a
  switch in mid-slice spends at least 256 cycles saving it and 256
  restoring it. The cost of such a switch against the 600-cycle budget of
  the architecture is not measured.
- A slice that ends short of the picture end holds its end marker in
  ``hv_mbsyn`` until the next slice arrives or the job ends, so that the
  macroblocks after it are concealed under its own slice parameters. Its
  slice parameter entry stays allocated for that time.
- ``hv_mbsyn`` sets MISSING_MB only for macroblocks concealed up to the
  picture end. The Python model also sets it for a gap before a slice, so
  job error bits of such a stream differ from the model's. ``hv_mbsyn``
  accepts an mvd from -32768 to 32767, while the model refuses one
  outside -8192 to 8191.
- ``hv_mvp`` takes the reference lists staged by the picture manager at
  the first macroblock of a slice. Entries of the next slice that arrive
  before that macroblock would be taken for the current slice. No test
  sends them that early.
- ``hv_mvp`` reads the co-located motion of the next two macroblocks of a
  B slice ahead. The first direct macroblock of each slice waits for a
  whole read (``mvp/b_pyramid_qcif`` prints the wait), and its list-1
  neighbour table needs the syntax decoder at most three windows ahead
  (assertion ``a_l1_found``).
- ``hv_mc`` takes the slot to invalidate from the slice parameter entry of
  the first macroblock of a picture. When that macroblock is intra, D
  could free the entry before ``hv_mc`` has read it. No test reaches this
  case.
- ``hv_rstage`` checks a drain when a record's reconstruction starts, so a
  record already in progress still sends its pixels to D.
- ``hv_dbf`` writes its held left macroblock at every slice end and again
  once its right neighbour has filtered it, so a slice that ends in
  mid-row costs one macroblock of extra writes, and a job that ends in
  mid-row has no NV12 lines for that macroblock.
- The deblocking pixel store is built of flip-flops with wide read
  multiplexers, and three ``hv_fifo`` arrays over 4,096 bits sit in
  flip-flops rather than behind a RAM wrapper (the E-to-R buffer, the
  window queue of ``hv_mc`` and the pixel queue of ``hv_dbf``).
- The RAM wrappers assume that a macro returns the old word when one
  address is read and written in the same cycle, which the ASAP7 macros
  do not define.
- ``hv_mem`` needs every client to take its responses, and its response
  buffer RAM of 4,128 bits is just over the macro threshold.
- ``hv_picmgr`` inserts only the last 32 non-existing frames of a
  frame_num gap and gives them POC 0.
- A context passed over with credit takes the engine ahead of the next
  context of the round each time it becomes runnable. The grant bound of
  ``hv_sched_arb`` (assertion ``a_grant_bound``) does not count these
  grants, and a context with very short jobs can take several of them in
  one round.
- The interface specification now clears the statistics counters on a
  read, and ``top/stats`` was written for the earlier rule, in which a
  write cleared them. Neither ``hv_regs`` nor the test was checked
  against the new rule here.
- ``hv_sched`` gives a job record status 2 when the budget ran out as E
  ended the job, and status 1 when it adds a memory error bit to a job
  that E ended with status 0. No test reaches either case.
- The stage profile of ``make perf`` takes a unit as busy from its own
  busy port. ``hv_estage`` and ``hv_bsfe`` hold that port while a context
  holds E, and ``hv_iqit`` and ``hv_intra`` have no output handshake, so
  they are never counted as blocked. ``top/cabac_i`` prints the same
  profile in CI.
- ``hv_mbsyn.sv`` (about 670 lines of logic), ``hv_mvp.sv`` (780),
  ``hv_dbf.sv`` (820), ``hv_picmgr.sv``, ``hv_bsfe.sv`` and
  ``hv_bsfe_parse_ps.sv`` are past the 600-line split guideline.
- ``dv/perf/tb_perf.sv`` and ``tb_perf_pkg.sv`` repeat the harness of
  ``dv/top/tb_top.sv`` and ``tb_top_pkg.sv`` (the instance of ``hv_top``,
  the DRAM model and the stream runner) instead of sharing it. Only the
  stage profile is shared (``dv/common/hv_stage_profile.svh``). Also,
  ``dv/mvp/tb_mvp_direct.sv`` repeats dump-reading code of the mbsyn and
  estage benches.
- ``.ci/run`` took 40 minutes on a fresh clone on an 8-core machine,
  far above the ten-minute aim, mostly because every mutant rebuilds its
  testbench and the top and perf benches each built ``hv_top``. CI now
  builds ``hv_top`` once, for the top bench, and its time has not been
  measured again.
