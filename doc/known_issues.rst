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
                                            partition of up to 21x21, and interpolates one
                                            such window a cycle instead of 4 rows of a
                                            partition, so a bi-predicted 16x16 macroblock
                                            takes 32 windows. The tag compare is registered
                                            inside each bank and the sample gather is split
                                            from the bank read, but tags stay in
                                            flip-flops. The lookahead does not hide a
                                            150-cycle fill. The Murphi model of the cache
                                            pipeline describes the earlier one-stage lookup
Concealment from the most recent reference  ``hv_mvp`` names RefPicList0[0] as the copy
                                            source, or else the DPB's most recent reference
                                            from a list entry with ``recent`` set, but
                                            ``hv_picmgr`` does not send that entry yet. A
                                            concealed macroblock of a slice with an empty
                                            list 0 is therefore filled with 128
                                            (``top/conceal_i_after_refs``)
                                            this design, not the window lookup
coverage, formal and pnr targets            Not written. The only proof run is the eqy
                                            equivalence of the two-bin CABAD datapath
                                            (``formal/cabad``)
Whole-design synthesis                      ``make synth`` runs hierarchically, and
                                            ``hv_top`` is timed with the unit netlists
                                            linked. ``hv_dbf`` does not finish synthesis
                                            (section 4), and ``hv_mc`` did not finish
                                            within 1,500 s here, so both are timed as
                                            port-only stubs
Verible formatting                          Not applied, and ``make lint`` does not check it
==========================================  ==================================================

2. Failing Tests
================

Each test below fails and stays in the suite. ``dv/xfail.txt`` lists the
same tests so that CI reports them without failing.

======================================  ===========================================================
Test                                    Reason
======================================  ===========================================================
``bsfe/rate_dense_cavlc``               CAVLC slice data passes the emulation-prevention filter
                                        one byte at a time, at 2.67 bits a cycle against the 16
                                        of the target (section 3)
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
                                        at every switch point: every job ends JOB_OK, but pictures
                                        1 to 4 of context 1 and picture 3 of context 0 differ (194,
                                        75, 367, 65 and 855 samples), all near luma x 158 to 171.
                                        The first is picture 1, macroblock 65 (P 16x16, vector 0,
                                        -40, no residual there, strength 0 on its left edge), whose
                                        samples at x 160 to 163 of row 94 are the model's plus 1.
                                        They do not match the other context's reference either.
                                        Contexts 0 and 16 fail the same way. Both streams pass alone
``top/midrow_end``                      Three contexts whose jobs are cut by budgets of 10,000,
                                        11,500 and 13,000 charged cycles, with write responses 400
                                        cycles late, pass their budget by 11,573, 347 and 7,550
                                        cycles, against the interface's bound of 100. The record of
                                        each job follows all of its frame-store and NV12 writes,
                                        also for the two jobs that end after three macroblocks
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
``top/stats``                           The test was written for counters that a write clears. The
                                        stream runner reads STAT_JOBS when its stream ends, which
                                        now clears it, so the test's own check after
                                        ``top/dpb_no_window`` reads 0 against 6 records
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
MC read traffic, B-pyramid stream        at most 0.60        0.65 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, stream 1280 wide        at most 0.60        not measured, no unit vectors    none
E-stage charged cycles per macroblock    at most 300         496 to 1,141 (64x64 streams)    ``top/*`` MEASURE ctx
through hv_top
Front-end CAVLC slice data, random       at least 16 bits    2.67 bits a cycle                ``bsfe/rate_dense_cavlc``
data, memory latency 150 cycles          a cycle
MC read traffic, B-pyramid stream        at most 0.60        1.03 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, P and B through hv_top  at most 0.60        0.54 to 1.41                     ``top/*`` MEASURE mc
``hv_mc`` cycles per macroblock          64 (bi-predicted    67 to 329, drain tests excluded  ``mc/*``
MC read traffic, B-pyramid stream        at most 0.60        1.03 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, B pyramid 1280x128      at most 0.60        1.19 of an uncached fetch        ``top/b_pyramid_wide``
through hv_top
MC read traffic, P and B through hv_top  at most 0.60        0.45 to 1.22                     ``top/*`` MEASURE mc
                                                                                              traffic
``hv_mc`` cycles per macroblock          64 (bi-predicted    81 to 342                        ``mc/*``
                                         16x16)
MC read traffic, P and B through hv_top  at most 0.60        0.47 to 1.16                     ``top/*`` MEASURE mc
``hv_mc`` cycles per macroblock          64 (bi-predicted    67 to 337, drain and serial      ``mc/*``
                                         16x16)              tests excluded
``hv_dbf`` cycles per macroblock         96                  111 to 134 (226 at 400-cycle     ``dbf/streams_*``,
                                                             latency, 244 with NV12)          ``dbf/nv12``
Fairness 4:2:1:1 through hv_top          within 5 percent    not measured                     ``make perf``
Setup slack at 333 MHz, slow corner      at least 0          ``hv_picmgr`` -650 ps,           ``make synth``
                                                             ``hv_bsfe`` -95 ps,
                                                             ``hv_regs`` -28 ps
Fairness 4:2:1:1 through hv_top          within 5 percent    10.5 percent at SWITCH_N 16,     ``perf/fair``,
                                                             8.0 percent at SWITCH_N 0        ``perf/fair_sw0``
Setup slack at 333 MHz, slow corner      at least 0          whole design -2,116 ps           ``make synth``
                                                             (34,581 failing endpoints),
                                                             ``hv_picmgr`` -661 ps and
                                                             ``hv_bsfe`` -6 ps on their own
Fairness 4:2:1:1 through hv_top          within 5 percent    not measured                     ``make perf``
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

The E-stage testbench prints where the syntax decoder spends each
macroblock (MEASURE lines of ``estage/*``), and most of it goes to the
residual decoders. On ``cabac_i`` the CABAD decodes 723 bins a macroblock
at 1.90 bins per engine cycle, and each of the 49 elements costs about two
cycles more for its request and response. On ``cavlc_i`` the CAVLC
decoder spends 202 cycles a macroblock on 101 coefficients, with three
cycles per coded block beyond its codes. Through ``hv_top`` the E stage is
also held back by R and D. With ``dv/perf/run_perf.py --ci cavlc_i`` the
CAVLC decoder waited 131 cycles a macroblock for room in the coefficient
buffer while D was blocked on its writes for 389, and each 16-macroblock
picture took 1,358 cycles from the grant to its first macroblock out of
E. In the E-stage testbench the syntax decoder of ``cavlc_i`` waits 105
cycles a macroblock for its next slice while E holds the context.

The CAVLC writer, the run_before pairs, the intra mode timing and the above
record forwarding of this version changed the figures as listed in the
following table, with seed 1 on both trees.

======================================  ========  =======  ===============Figure, cycles per macroblock           Before    After    Printed by
======================================  ========  =======  ======================
Syntax decoder busy, ``cavlc_i``        333       262      ``estage/cavlc_i``
Syntax decoder busy, ``cabac_i``        567       552      ``estage/cabac_i``
Syntax decoder busy, ``cavlc_p``        91        67       ``estage/cavlc_p``
Syntax decoder busy, ``cabac_p``        143       136      ``estage/cabac_p``
E charged, ``top/cavlc_i``              573       550      ``top/cavlc_i``
E charged, ``top/cabac_i``              732       721      ``top/cabac_i``
E charged, ``top/cabac_p``              504       496      ``top/cabac_p``
E charged, ``top/b_pyramid``            550       542      ``top/b_pyramid``
E charged, ``top/qp0``                  1,170     1,141    ``top/qp0``
======================================  ========  =======  ======================

The CABAD reached 1.86 bins per cycle with an element open on the first
picture of qp0 through ``hv_top`` (``dv/perf/run_perf.py --ci qp0``) after
these changes, the same as in the last ``make perf`` run.

The failing paths of ``make synth`` are ``hv_picmgr`` from ``cmd_i`` to
the list registers of ``u_list`` (-650 ps), ``hv_bsfe`` from the state of
the parameter-set parser to its cycle count, parsed SPS, weight table,
command FIFO and slice output (-95 to -8 ps), and ``hv_regs`` from
``stat_ctx_i`` to the cycle statistics (-28 ps). Paths between units are
timed only against the 600 ps port delays of the unit runs.
No unit that ``make synth`` finished has a failing setup path at 333 MHz.
The closest are ``hv_bsfe`` (+67 ps, from the bit reader through the
element decoder into the slice header) and ``hv_cabad`` (+109 ps). Paths
between units are timed only against the 600 ps port delays of the unit
runs.
=======
The failing paths of the unit runs of ``make synth`` are ``hv_picmgr``
from ``cmd_i`` to the list registers of ``u_list`` (-661 ps) and
``hv_bsfe`` from ``br_view_o`` to the command FIFO of ``u_parse``
(-6 ps). The whole-design run fails on paths between units, which the
unit runs time only against their 600 ps port delays. Its worst path
(-2,116 ps) runs from ``ref_o`` of ``hv_picmgr`` through ``hv_bsfe`` to
the write mask of the slice parameter table's register files, where one
AND3 drives 128 macro pins (640 fF) unbuffered and takes 4,123 ps. Yosys
does not see the macro pin loads, so the net will be buffered only at
placement. The next paths run from ``hold_ctx_q`` of ``hv_sched`` into
``hv_cabad``, ``hv_bsfe``, ``hv_mbsyn`` and the coefficient buffer
(-902 to -732 ps), and were not analysed further.

``hv_iqit`` meets its 48-cycle budget as a repeat interval: the
``iqit/*`` tests print 48 cycles between the first coefficient reads of
back-to-back macroblocks for every class. A macroblock takes 70 to 91
cycles from its first read to ``done``, and ``hv_rstage`` offers the next
job only after ``done``, so the R stage does not gain the overlap yet.

4. Weaknesses
=============

The following weaknesses were found by the tests, by ``make synth`` or by
reading the design, and are not fixed.

- ``hv_dbf`` does not finish synthesis. The pixel store of
  ``hv_dbf_store`` is a set of unpacked arrays read and written at
  computed positions. After the coarse passes Yosys holds ``luma_q`` as one
  memory of 32 words of 256 bits with 47 read and 43 write ports, and
  ``cb_q`` and ``cr_q`` with 24 and 23. Mapping them to flip-flops builds
  an address decoder and word multiplexer for every port. Per-pixel
  registers with statically decoded enables, or banks of ``hv_ram_1r1w``
  read one word per bank in a filter step, would avoid this.
- ``hv_regs`` holds the configuration of the 32 contexts (``ctx_cfg_o``,
  12,288 bits) in flip-flops, above the 4,096-bit macro threshold, and
  drives all of it to the units in parallel.
- The E-to-R record FIFO of ``hv_top`` (1,420 bits, 4 deep) is over the
  macro threshold and takes 31 32x46 register files.
- The flip-flop array check of ``make synth`` groups flip-flops by
  register name in the netlist. Flip-flops that Yosys names after an
  output they drive (row 15 of the pixel store of ``hv_intra`` is named
  ``bottom_o``) are counted apart from their array, so an array just over
  the threshold can be missed.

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
  cycles after its doorbell against a bound of 15,300, but a doorbell just
  after one of the filler's switch points would wait the whole 12,300
  cycles before the job's own start of about 4,000 cycles, and would exceed
  the bound.
  filter four bytes a cycle. Headers and CAVLC slice data pass one byte
  at a time. CAVLC slice data needs an exact more_rbsp_data, which the
  bit reader can give in the four-byte mode only once the unit end or a
  later one bit is buffered. A zero run longer than its buffer, such as
  the 40 zero words after the CAVLC slice of ``bsfe/basic``, keeps both
  out.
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
- A CAVLC element or residual block that starts before the end of a cut
  NAL unit and runs past it is decoded from zero bits. If the macroblock
  completes, it is kept and the slice then fails with TRUNCATED, where
  the model conceals that macroblock too. A residual block that fails on
  those bits reports SYNTAX, because ``hv_cavlc`` does not see the bit
  reader's overrun flag.
- A CAVLC element that starts after the last one bit of a cut NAL unit is
  refused as truncated, while the model goes on reading the zero bits up
  to the last byte, so the two can stop one element apart.
- ``hv_mbsyn`` ignores the error response of the CABAC engine start, so a
  slice whose first nine bits give codIOffset 510 or 511 is decoded,
  while the model conceals it with SYNTAX.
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
- ``hv_dbf`` writes its held left macroblock and its open NV12 strips at
  every slice end, and the macroblock again once its right neighbour has
  filtered it, so a slice that ends in mid-row costs one macroblock of
  extra writes and a partial strip. A job that ends in mid-row has no NV12
  lines for that macroblock, because it is dropped unwritten when the next
  record belongs to another context or starts a picture.
- A context switched out between slices while ``hv_mbsyn`` holds the end
  marker of its last slice keeps that slice parameter entry until it
  resumes. A drain while it is switched out never resumes it, so the entry
  is not freed, and eight such drains would stall every slice header.
  No test reaches this case.
- ``hv_mbsyn`` keeps the open-picture state of a context whose job ended
  without a switch, so the next context's first slice is taken as part of
  that picture when its slot and POC are equal and first_mb_in_slice is
  not 0. No test reaches this case.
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
  so the figure is not the steady-state rate. The mean interval between
  predictions of one picture, which the bench also prints, is 35 to 152
  cycles (``mc/*``, drain tests and ``mc/busy_serial`` excluded).
- At a fixed fill latency of 150 cycles and no backpressure, the B-pyramid
  vectors take 152 cycles between predictions of one picture
  (``mc/b_pyramid_lat150``). The suspected cause is that the front takes
  one record at a time and reads its slice parameters before its first
  window, and that at most four windows with misses wait for the fill
  issuer, so lookup does not run 150 cycles ahead.
- Through ``hv_top`` the QCIF streams read more than an uncached fetch of
  every window (1.16 in ``top/cavlc_p_qcif`` and ``top/cabac_p_qcif``,
  1.13 in ``top/b_pyramid_qcif``), so some lines are read twice in one
  picture. The evictions behind it have not been traced.
- In the 64x64 unit vectors every reference line is first read once per
  picture, and with whole-sample vectors an uncached fetch of every window
  is no larger than the reference itself. ``mc/cavlc_p`` therefore reads
  1.00 of an uncached fetch with no line read twice, and the 0.60 target
  can only be judged on larger pictures.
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
- The fairness run of ``make perf`` takes the difference of two
  STAT_CYC reads of each context, which under clear-on-read gives the
  second read alone. A job that completes in the cycle of a clearing read
  is counted after the clear by design, but no test forces that cycle.
  ``sched/irq_stats`` checks only that reads taken while jobs complete
  lose no count.
- ``hv_picmgr`` orders the references of the DPB by a 16-bit age that
  saturates at 65,535 stored pictures. When the two newest references
  are both older than that, the lower entry index is sent as the
  concealment source.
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
  ``hv_estage.sv`` is still about 750 lines after its sequencer moved to
  ``hv_estage_seq.sv``. The rest is the wiring of its units, whose
  instances the perf bench probes by path.
- A coded CAVLC block costs three cycles beyond its codes: the request,
  the answer one cycle after the last code, and the total_zeros cycle. A
  CABAD element costs about two cycles beyond its bins for the request
  and the registered response.
- ``hv_mvp_mem`` keeps the last four above records (2,048 bits) in
  flip-flops beside its read ring. The ring reads only one record ahead of
  the current macroblock, which hides 150 cycles of DRAM latency only
  while a macroblock takes longer than the read.
- ``cavlc/*`` checks the coefficients of each block after the writer has
  drained, so the overlap of the writer with the next block is covered
  only by ``estage/*`` and ``top/*`` against the model.
  ``hv_dbf.sv`` (820), ``hv_picmgr.sv`` and ``hv_bsfe.sv`` are past the
  600-line split guideline. ``hv_picmgr.sv`` keeps about 1,070 lines that
  are neither blank nor comments after its table views, marking commands
  and picture limits moved out, most of them in its one sequencer, which
  writes the DPB table from every state. ``hv_bsfe.sv`` keeps about 840.
  ``hv_picmgr.sv``, ``hv_bsfe.sv`` and ``hv_bsfe_parse_ps.sv`` are past
  the 600-line split guideline.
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
