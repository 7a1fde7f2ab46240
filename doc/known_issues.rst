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
                                            list with a 9x9 window instead of one window per
                                            partition, and interpolates one such window a
                                            cycle, so a bi-predicted 16x16 macroblock takes
                                            32 windows. The tag compare is registered inside
                                            each bank and the sample gather is split from
                                            the bank read, but tags stay in flip-flops. The
                                            Murphi model of the cache pipeline describes the
                                            earlier one-stage lookup
                                            list instead of one window per partition, reads
                                            one window a cycle at most, and its tag compare
                                            and sample gather cross every bank in one cycle.
                                            The Murphi model of the cache pipeline describes
                                            the planned window lookup, not this design
Concealment from the most recent reference  ``hv_mvp`` names RefPicList0[0] as the copy
                                            source, or else the DPB's most recent reference
                                            from a list entry with ``recent`` set, but
                                            ``hv_picmgr`` does not send that entry yet. A
                                            concealed macroblock of a slice with an empty
                                            list 0 is therefore filled with 128
                                            (``top/conceal_i_after_refs``)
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
``top/filler_latency``                  A latency-class job posted while another context skips a 4
                                        MB filler NAL issues its first R or D request 27,433 cycles
                                        after its doorbell, against the bench's bound of 4,200, and
                                        does not end within 400,000 cycles
``top/conceal_p_truncated``             Job 3 of ``conceal/p_truncated`` (context 20) ends its P
                                        slice inside macroblock 7, where the NAL unit is cut. The
                                        decoded and concealed counts (7 and 9) and every pixel
                                        match the model, but the job's error bits read 1002
                                        (SYNTAX) against 1001 (TRUNCATED). The CAVLC path seems
                                        to decode the bits past the end of the NAL unit before it
                                        checks for the end
``top/conceal_b_truncated_cabac``       Job 2 of ``conceal/b_truncated_cabac`` (context 20) has its
                                        CABAC B slice cut after macroblock 8. The model decodes 9
                                        macroblocks and conceals 7 with error bits 1001. The
                                        design decodes all 16 with error bits 0004 (SKIP_RUN), so
                                        1,347 samples of the picture differ from macroblock 9 on.
                                        The arithmetic decoder appears to be fed past the end of
                                        the NAL unit without a truncation check
``top/conceal_i_after_refs``            The tail of the non-IDR I picture 6 (job 6, macroblocks 6
                                        to 15) is filled with 128 instead of copied from picture
                                        5, the DPB's most recent reference (section 1). Pictures 7
                                        and 8, which predict from it, differ too
``top/stats``                           A write to a statistics counter clears it and a read does
                                        not, while the interface specification clears the counters
                                        on a read and ignores writes. After the six jobs of
                                        ``conceal/p_ref_idx`` in context 7 and a write to each
                                        counter, STAT_JOBS reads 0 instead of 6. The counting
                                        itself matches the job records
``top/stats_slice_order``               The slice parameter table sees a second free of an entry
                                        from the D side (``a_free_busy``) at cycle 168,576, in job
                                        2 of ``errors_cabac`` (a cut CABAC slice) in context 9
                                        beside ``cavlc_p`` in context 8, with the counters read
                                        continuously. The same stream beside the same neighbour in
                                        ``top/conceal_errors_cabac`` passes. The test also meets
                                        the failure of ``top/stats``
``top/mc_pair_qcif``                    ``cabac_p_qcif`` in context 0 next to the first five
                                        pictures of ``b_pyramid_qcif`` in context 1, with a switch
                                        at every switch point: every job ends JOB_OK and context
                                        1 matches, but pictures 2 and 3 of context 0 differ (215
                                        and 862 samples) in the last macroblock column, first at
                                        (160, 62) in macroblock 43. The MVP now keeps the
                                        above-left record over a switch, which fixed context 1.
                                        A case where no ring copy is saved (the next window
                                        already taken, or the ring not holding the record) is
                                        suspected and not traced yet
``mvp/stop_cabac``                      The stop at macroblock 150 of ``cabac_p`` trips the
                                        handshake assertion ``a_se_req_hold`` of ``hv_mbsyn`` at
                                        8,849,000 ps (the syntax element request drops its valid
                                        before the transfer). It fails the same way without the
                                        MVP save record change and is not looked at yet
``top/errors_cabac_alone``              Job 3's only error is a dropped slice (SLICE_ORDER, 16
                                        decoded, none concealed). The design reports status 0 and
                                        the model status 1. The interface specification does not
                                        say which status such a job takes
======================================  ===========================================================

3. Missed Budgets and Targets
=============================

The following targets of the requirements and unit budgets of the
architecture are not met. Each figure names the test or make target that
printed it.

=======================================  ==================  ===============================  ==========================
Target                                   Required            Measured                         Printed by
=======================================  ==================  ===============================  ==========================
Throughput, conforming set               at most 300         688 cycles per macroblock        ``make perf``
Throughput, streams with B pictures      at most 300         818 to 1,115 cycles per          ``top/b_*``
                                                             macroblock
MC read traffic, B-pyramid stream        at most 0.60        0.71 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, stream 1280 wide        at most 0.60        not measured, no unit vectors    none
MC read traffic, P and B through hv_top  at most 0.60        0.54 to 1.41                     ``top/*`` MEASURE mc
``hv_mc`` cycles per macroblock          64 (bi-predicted    67 to 329, drain tests excluded  ``mc/*``
MC read traffic, B-pyramid stream        at most 0.60        1.03 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, B pyramid 1280x128      at most 0.60        1.19 of an uncached fetch        ``top/b_pyramid_wide``
through hv_top
MC read traffic, P and B through hv_top  at most 0.60        0.45 to 1.22                     ``top/*`` MEASURE mc
                                                                                              traffic
``hv_mc`` cycles per macroblock          64 (bi-predicted    81 to 342                        ``mc/*``
                                         16x16)
``hv_dbf`` cycles per macroblock         96                  111 to 134 (226 at 400-cycle     ``dbf/streams_*``,
                                                             latency, 244 with NV12)          ``dbf/nv12``
Setup slack at 333 MHz, slow corner      at least 0          ``hv_picmgr`` -650 ps,           ``make synth``
                                                             ``hv_bsfe`` -95 ps,
                                                             ``hv_regs`` -28 ps
Fairness 4:2:1:1 through hv_top          within 5 percent    not measured                     ``make perf``
=======================================  ==================  ===============================  ==========================

The ``make perf`` figures were printed before the multi-context, weight,
B-slice and picture-manager fixes of the same landing were merged, and the
target was not run again after them, because it takes hours. Its
conforming set therefore holds only intra streams (the four 64x64 intra
streams, the first picture of qp0 and the 1920x1080 stream
``hd_cavlc_i``). In that run the E stage was busy for 683 cycles of every
macroblock of ``hd_cavlc_i``, all of them in ``hv_mbsyn``, and D was
blocked on its writes for 439. The 1920x1080 and 4096x2160 streams
with P and B pictures (``hd_cabac``, ``uhd_cavlc``) took 687 cycles per
macroblock, and their I pictures matched. Its fairness runs and its latency run at
SWITCH_N 16 stopped on the multi-context fault that this landing fixes,
and are listed in ``dv/xfail.txt`` under ``perf/`` until ``make perf`` is
run again. Its latency run at SWITCH_N 0 met its bound (47,295 cycles
against 83,385).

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
  bytes, and an SEI of a few hundred bytes in front of a latency-class
  job's first slice takes most of the 3,000 cycles of its start allowance
  (``top/filler_latency`` prints both). The filter could take the bulk
  path in skipped data if ``hv_bsfe`` set its eager input there.
- A latency-class job keeps the entropy stage at the NAL and skipped-data
  switch points in front of its first macroblock for up to 3,000 charged
  cycles, so such a job can hold the engine for that time plus one switch
  interval. In ``top/filler_latency`` the latency job started 12,471
  cycles after its doorbell against a bound of 15,300, but a doorbell just
  after one of the filler's switch points would wait the whole 12,300
  cycles before the job's own start of about 4,000 cycles, and would exceed
  the bound.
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
- The lookup model of the reference cache (``make model``) holds one frame
  slot, so the slot part of the tag is not checked there. A two-slot cut
  passed once on two threads and runs past five minutes on one. The model
  needs the way select to forward its tag write to the registered compare
  behind it (Harpswell-VDEC Architecture, section 6.1). Without that
  forward a window hits a way that another context has just taken.
- Two MC traffic figures are printed through ``hv_top``. MEASURE mc traffic
  counts the uncached fetch in 16-byte beats of the tiled slot, from the
  model's partitions and vectors, against the RD_MC requests that
  ``hv_mem`` accepts. The older MEASURE mc line of the bound MC monitor
  counts samples from the design's own records against the fill
  responses. Only the first is a figure of the requirements. Bursts that
  ``hv_mem`` merges are counted once per request, not once per burst.
- MEASURE mc traffic on the error streams (1.55 on ``errors_cabac``, 2.36
  on ``errors_cavlc``) is above the uncached fetch, which counts a copy-
  concealed macroblock as one 16x16 window at vector 0. What ``hv_mc``
  reads for a concealed macroblock was not examined.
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
- At its default of 16 sets the ``hv_mc`` cache keeps 393,216 data bits in
  flip-flops, because each bank's luma and chroma RAMs are at or below
  the 4,096-bit macro threshold, and its 69,632 bits of tag, lock and
  pending state are flip-flops too. At 64 sets the data maps to
  ``fakeregfile_128x64`` macros, but tags would then need RAMs of their
  own, and a slot invalidation could no longer clear every matching line
  in one cycle. The two prediction buffers of ``hv_mc_out`` are
  flip-flops (6,144 bits).
- A window of ``hv_mc`` waits one cycle in the compare stage behind every
  window that allocates a line, because the registered compare result
  would otherwise be stale.
- The unit bench measures ``hv_mc`` cycles per macroblock over whole
  64x64 runs, including the fill latency of every new picture and the
  bench's own wait for a picture to finish before its slot is rewritten,
  so the figure is not the steady-state rate.
- The RAM wrappers assume that a macro returns the old word when one
  address is read and written in the same cycle, which the ASAP7 macros
  do not define.
- ``hv_mem`` needs every client to take its responses, and its response
  buffer RAM of 4,128 bits is just over the macro threshold.
- ``hv_picmgr`` inserts only the last 32 non-existing frames of a
  frame_num gap and gives them POC 0.
- The interface specification now says that the statistics counters
  clear on read, while ``hv_regs`` still clears them on a write, so
  ``top/stats`` checks neither.
- ``top/stats`` finds a read in the cycle of a job completion by aiming
  reads at a fixed distance after the last write response to the
  completion ring, which it measures on the first job (4 to 7 cycles in
  the last run). Its check needs one read presented in the cycle of a
  completion, and it also passes when the design holds that read off.
- ``top/regs_busy`` places a configuration write inside a drain only when
  the drain lasts long enough for a STATUS read and a write, and fails
  otherwise.
- The stage profile of ``make perf`` takes a unit as busy from its own
  busy port. ``hv_estage`` and ``hv_bsfe`` hold that port while a context
  holds E, and ``hv_iqit`` and ``hv_intra`` have no output handshake, so
  they are never counted as blocked. ``perf/cabac_i`` builds ``hv_top`` a
  second time in CI.
- ``hv_mbsyn.sv`` (about 670 lines of logic), ``hv_mvp.sv`` (780),
  ``hv_dbf.sv`` (820), ``hv_picmgr.sv``, ``hv_bsfe.sv`` and
  ``hv_bsfe_parse_ps.sv`` are past the 600-line split guideline.
- ``dv/perf/tb_perf.sv`` and ``tb_perf_pkg.sv`` repeat the harness of
  ``dv/top/tb_top.sv`` and ``tb_top_pkg.sv`` (the instance of ``hv_top``,
  the DRAM model and the stream runner) instead of sharing it, and
  ``dv/mvp/tb_mvp_direct.sv`` repeats dump-reading code of the mbsyn and
  estage benches.
- ``.ci/run`` took 40 minutes on a fresh clone on an 8-core machine,
  far above the ten-minute aim, mostly because every mutant rebuilds its
  testbench and the top and perf benches each build ``hv_top``.
