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
MC read traffic, B-pyramid stream        at most 0.60        1.03 of an uncached fetch        ``mc/b_pyramid``
MC read traffic, P and B through hv_top  at most 0.60        0.54 to 1.41                     ``top/*`` MEASURE mc
``hv_mc`` cycles per macroblock          64 (bi-predicted    81 to 342                        ``mc/*``
                                         16x16)
``hv_dbf`` cycles per macroblock         96                  111 to 134 (226 at 400-cycle     ``dbf/streams_*``,
                                                             latency, 244 with NV12)          ``dbf/nv12``
Setup slack at 333 MHz, slow corner      at least 0          whole design -2,116 ps           ``make synth``
                                                             (34,581 failing endpoints),
                                                             ``hv_picmgr`` -661 ps and
                                                             ``hv_bsfe`` -6 ps on their own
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
  filter four bytes a cycle. Headers and CAVLC slice data pass one byte a
  cycle, which has not been measured against the CAVLC decoder's need.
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
- The interface specification lists the statistics counters as
  clear-on-read in its table but says in the text that a write clears
  them, so ``top/stats`` checks neither. It gives no figure for how far
  the charged cycles of a timed-out job may pass its budget (the bench
  allows 100), and no status for a job whose only error is
  DPB_OVERFLOW.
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
