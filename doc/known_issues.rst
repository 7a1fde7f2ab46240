==============================================
Harpswell-VDEC Known Issues
==============================================

1. Features Not Built
=====================

The following features of the requirements are not in the design yet.

==========================================  ==================================================
Feature                                     State
==========================================  ==================================================
Concealment copy from a reference picture   Needs motion compensation. ``hv_mvp`` names
                                            RefPicList0[0] as the copy source, or else the
                                            DPB's most recent reference picture from a
                                            reference entry with ``recent`` set, but
                                            ``hv_picmgr`` does not send that entry yet, so a
                                            concealed macroblock of a slice with an empty
                                            list 0 is filled with 128. ``hv_bsfe`` must skip
                                            such an entry when it writes reference POCs
Concealment of the slice tail               Macroblocks that no slice covers after an error
                                            are concealed only by a following slice's gap
Concealment copy from a reference picture   Needs motion compensation. Concealed macroblocks
                                            are filled with 128 when list 0 is empty, and the
                                            most recent DPB reference is not used as fallback
Concealment fallback reference              A concealed macroblock is copied through ``hv_mc``
                                            from list 0 index 0 at zero motion, but it is
                                            filled with 128 when list 0 is empty, and the most
                                            recent DPB reference is not used as fallback
Concealment of the slice tail               Macroblocks that no slice covers after an error
                                            are concealed only by a following slice's gap
E save of the slice parameter entry image   The entry stays allocated while a context is
                                            switched out in mid-slice, so more than seven such
                                            contexts exhaust the table and stall E
SP_JOB_END switch point                     Never raised. A job end reaches the scheduler
                                            through ``job_done`` only
Concealment of the slice tail               Macroblocks that no slice covers after an error
                                            are concealed only by a following slice's gap
coverage, formal, synth and pnr targets     Not written. The only proof run is the eqy
coverage, formal and pnr targets            Not written. The only proof run is the eqy
                                            equivalence of the two-bin CABAD datapath
                                            (``formal/cabad``)
Synthesis of ``hv_top`` as a whole          ``make synth`` synthesizes and times each unit
                                            on its own, because a flattened ``hv_top`` did
                                            not finish Yosys' coarse synthesis in the time
                                            available. Paths between units, such as the
                                            bit reader's view through the two-bin CABAD
                                            back to its take, are timed only against the
                                            input and output delays of 600 ps
==========================================  ==================================================

2. Failing Tests
================

Each test below fails and stays in the suite. ``dv/xfail.txt`` lists the
same tests so that CI reports them without failing.

==================================  ===========================================================
Test                                Reason
==================================  ===========================================================
``estage/switch_slices``            After a resume at a NAL switch point the front end skips
                                    the next slice (picture 1, first_mb 4), whose macroblocks
                                    then come out as a concealed gap
``top/cavlc_p``,                    Motion compensation is not wired into R, so the first P
``top/errors_sps``                  picture stops the R stage
``bsfe/basic``,                     The default Cb weight of an explicit weight table is
``bsfe/basic_switch``,              written as 0 instead of 8: words 0x61, 0x63 and 0x65 of
``bsfe/stop_basic``                 slice 0 read 0x00001000, expected 0x00001008
``top/cavlc_p``, ``top/errors_sps``  Motion compensation is not wired into R, so the first P
                                    picture stops the R stage
``top/multi_cavlc``,                Two or more contexts decoding at the same time: the slice
``top/multi_cabac``,                parameter table sees a free of an entry that is not
``top/mc_alias_sw1``                allocated (``a_free_busy``), or no job record arrives
``top/multi_cavlc_sw16``,           within 1.2 million cycles. The same streams pass when the
``top/errors_cavlc``                contexts run one after another (``top/multi_serial``).
                                    In ``top/mc_alias_sw1`` the six pictures of context 31
                                    match before the fault, and its first job record has a
                                    stray error bit (0004)
``top/corrupt``                     A context decodes one row and then holds E until its
                                    budget expires, followed by the slice entry fault above
``top/window_halt``                 A job halted by an out-of-window write has status 4 but no
                                    ERR_WINDOW bit in its record, and a neighbour context's
                                    record gets a stray SKIP_RUN bit
``top/frame_small``                 Slots that do not fit the frame-store window are not
                                    refused when the SPS is activated (section 4.6 of the
                                    interface specification), and the next job then stops the
                                    front end on an assertion
``top/corrupt_alone``               After a corrupted slice the rest of the slice is not
                                    concealed (2 decoded and 1 concealed of 16)
``bsfe/basic``,                     Weight words 61, 63 and 65 of slice 0 read 00001000 and
``bsfe/basic_switch``,              000bf200 against 00001008 and 000bf209. The three tests
``bsfe/stop_basic``                 fail the same way on the tree before the 16-bit crop
                                    words. With them, ``basic_switch`` also loses a slice of
                                    job 1 and ``stop_basic`` stops on ``a_pm_stable`` (the
                                    picture request's damaged flag follows a stop while the
                                    request waits)
``top/corrupt_alone``,              After a corrupted slice the rest of the slice is not
``top/errors_cavlc_alone``,         concealed (for example 6 decoded and 1 concealed of 16,
``top/errors_cabac_alone``          where the model conceals 10), so the records lack the
                                    MISSING_MB error bit and later pictures differ
``top/long_term_cavlc``,            The output record of the picture with
``top/long_term_cabac``             memory_management_control_operation 5 carries POC 0, as
                                    the model's output event does, but the testbench expects
                                    the POC before the operation (12). Every picture matches
``top/contain_*``,                  Several contexts decoding at the same time fail as in
``top/multi4_*``,                   ``top/multi_cavlc``, also with no damaged stream
``top/*_neighbour``,                (``top/contain_none_cavlc``: pixels of a clean context
``top/*_neighbours``                differ, two of four contexts end no job within 1.5
                                    million cycles). No burst left its issuer's windows in
                                    any of these runs. With SWITCH_N 1 and QUANTUM 32 four
                                    contexts end no job within 2 million cycles, and with
                                    QUANTUM 1 none within 4 million (``top/multi4_intra``).
                                    A damaged CAVLC job also leaves
                                    the rest of its slice unconcealed (2 to 5 decoded and 1
                                    concealed of 16), as in ``top/corrupt_alone``, or
                                    holds E after a syntax error until its budget runs out
                                    (200,007 charged cycles of 200,000, errors 0082), as in
                                    ``top/corrupt``
``top/regs_all``                    An unmapped global offset (0x200) reads the ID register
                                    instead of 0, so the global page decodes too few address
                                    bits
``top/filler_latency``              A latency job posted 30,000 cycles into a 4 MB filler NAL
                                    of another context makes its first R or D request 27,795
                                    cycles after its doorbell against a bound of 4,200 (one
                                    row of 4 macroblocks at 300 cycles plus 3,000), and its
                                    job does not end within 400,000 cycles
``top/halt_reenable``,              After a halt or disable in mid-job, reconfiguration with
``top/disable_reenable``            every window moved and ENABLE 1, the first job of the
                                    context writes slot 0 at the old frame-store base (4
                                    requests), halts after one macroblock with status 4 and
                                    errors 0080 (no ERR_WINDOW), and the next job never ends
``top/stats``                       The statistics match the job records, but the job with a
                                    cut I_PCM slice reports 7 decoded and 1 concealed of 16
                                    macroblocks, as in ``top/corrupt_alone``
``top/bursts_cavlc_p``,             P pictures decode with wrong samples (1,024 to 3,139 per
``top/multi4_p``                    picture of ``cavlc_p`` from its second picture on)
``picmgr/manyslots``                With 16 slots and a DPB size of 10, the picture manager
                                    reports no free slot after the release at job 7 and fails
                                    job 8. The cause is not found yet. The picture manager's
                                    mutant share stays out of CI until this test passes
``top/errors_cavlc``,               The output records of pictures with errors or concealed
``top/errors_cavlc_alone``,         macroblocks carry damaged flag 0 (errors_cavlc, output
``top/errors_cabac_alone``          pictures 1 to 4). ``hv_bsfe`` gives the picture manager
                                    only its stop flag as the damaged flag, so the syntax
                                    decoder's slice errors and the concealment at job end
                                    never reach the picture's entry. Job records and pixels
                                    match the model
``top/errors_cabac_alone``          Job 3, whose only error is a dropped slice (SLICE_ORDER,
                                    16 decoded, none concealed), ends with status 0 where the
                                    model gives 1. The interface specification does not say
                                    which status such a job has
``perf/cavlc_p``,                   Every P picture decoded through ``hv_top`` has its whole
``perf/cabac_p``,                   Cb plane written as 0, while luma and Cr match (cavlc_p,
``perf/cavlc_p_qcif``,              context 0, output picture 1, macroblock 0: Cb (0,0)
``perf/cabac_p_qcif``,              expected 136, decoded 0, all 1,024 Cb samples differ).
``perf/qp51``, ``perf/cqm_jvt``,    The intra first picture of each stream matches. The
``perf/cqm_custom``,                suspected cause is the Cb half of the inter prediction
``perf/slices``,                    path in R, which was wired last
``perf/slices_cabac``,
``perf/constrained``,
``perf/cropped``
``perf/weighted``                   Output picture 2 (job 2, the second explicitly weighted P
                                    picture) differs from macroblock 0: Y (0,0) expected 38,
                                    decoded 255, 6,106 of 6,144 samples differ. Picture 1
                                    matches
``perf/b_spatial``,                 B slices are taken as a syntax error (B slices are not
``perf/b_temporal``,                built in the E stage): each B job ends with status 1,
``perf/b_pyramid``,                 ERROR bit 1, 0 decoded and 1 concealed of 16 macroblocks,
``perf/b_pyramid_qcif``             and the rest of the picture is not written (b_spatial,
                                    output picture 1, job 2, macroblock 0: Y (0,0) expected
                                    83, decoded 0)
``perf/hd_cabac``                   Output picture 0 (I) matches. Picture 1 (B, job 2) is the
                                    B-slice case above (macroblock 0: Y (0,0) expected 73,
                                    decoded 0) and picture 2 (P, job 1) the Cb case above
                                    (518,397 of 518,400 Cb samples differ)
``perf/uhd_cavlc``                  Holds the same picture types as hd_cabac. Its I picture
                                    ends with status 0 and 34,560 decoded macroblocks, but
                                    the run was stopped during the P picture, so no picture
                                    was compared (section 3)
``perf/latency``                    With SWITCH_N 16, the latency-class job's first record
                                    leaves E 8,862 cycles after its doorbell (bound 83,385),
                                    but then neither context gives a macroblock record or a
                                    job record for 1 million cycles. With SWITCH_N 0
                                    (``perf/latency_sw0``) the same run passes
``perf/fair``                       Four contexts weighted 4:2:1:1 with SWITCH_N 16: context 1
                                    (hd_cavlc_i) and then context 6 (hd_cabac) each give 16
                                    macroblock records, after which no context gives a record
                                    for 1 million cycles and none is charged a cycle in the
                                    measuring window, so no share can be measured (expected
                                    within 5 percent of 0.5, 0.25, 0.125, 0.125)
``perf/fair_sw0``                   The same run with SWITCH_N 0: contexts 1 and 6 each give
                                    one row of 120 records and context 17 one row of 4, then
                                    no context gives a record for 1 million cycles and context
                                    30 never gives one
``top/cavlc_p``                     P pictures 2 to 5 differ from ffmpeg's decode in 310 to
                                    2,539 samples, on a single context, so the cause is in the
                                    inter reconstruction path. Not diagnosed
``top/multi_cavlc_sw16``            With SWITCH_N 16 every job record arrives, but picture 0
                                    of the several-slice stream (context 31) differs in 3,448
                                    samples. The same contexts pass with SWITCH_N 1 and one
                                    after another. Not diagnosed
``top/corrupt``,                    After a corrupted slice the rest of the slice is not
``top/corrupt_alone``               concealed (2 decoded and 1 concealed of 16). The clean
                                    neighbour of ``top/corrupt`` decodes exactly
``top/errors_cavlc``                The clean neighbour decodes exactly, but the error stream
                                    misses the concealment of each slice tail, so its counts,
                                    its MISSING_MB bit and its pixels differ from the model
==================================  ===========================================================

3. Missed Budgets and Targets
=============================

The following unit budgets of the architecture are not met. Each figure is
printed by the named test.

============  =========================  ============================  =======================
Unit          Budget per macroblock      Measured                      Test
============  =========================  ============================  =======================
``hv_dbf``    96 cycles                  111 to 134 without switches   ``dbf/streams_*``
``hv_iqit``   48 cycles                  55 (I_PCM) to 79 (I16x16)     ``iqit/random_lists``
``hv_dbf``    96 cycles                  141 to 169 without switches   ``dbf/streams_*``
``hv_mc``     64 cycles (bi-predicted    81 to 342                     ``mc/*``
              16x16)
============  =========================  ============================  =======================

The ``hv_dbf`` figure is the bench's run time over its macroblocks, with
read and write latencies of up to 160 cycles and 70 percent ready, on 64x64
pictures (``dbf/streams_cqm``, with 400 cycles and 30 percent, prints 226).
The filter takes 48 cycles with every edge filtered, and the left
macroblock and the lines above are written while the next macroblock is
loaded and filtered. Most of the rest is the wait for the lines above: the
prefetch looks one record ahead, and in a picture four macroblocks wide the
above-row entry it reads is written three macroblocks earlier, so its write
response must return before the read can start. With the NV12 copy enabled
the writes are not overlapped (``dbf/nv12`` prints 244).

``hv_iqit`` meets its budget: the ``iqit/*`` tests print 48 cycles between
the first coefficient reads of back-to-back macroblocks for every class.
A macroblock takes 70 to 91 cycles from its first read to ``done``, and
``hv_rstage`` offers the next job only after ``done``, so the R stage does
not gain the overlap until it offers the next job while the coefficient
pass of the previous one ends.

The throughput target of at most 300 cycles per macroblock is missed: the
top-level intra decodes (``top/cavlc_i`` and the other ``top/*`` intra
tests print MEASURE lines) take about 860 to 1,250 cycles per macroblock
from doorbell to last record, with 520 to 780 charged E cycles, on 64x64
pictures. Over the conforming set (``make perf``: the four 64x64 intra
streams, the first picture of qp0 and the 1920x1080 intra stream
``hd_cavlc_i``) the average is 688 cycles per macroblock, and 684 on
``hd_cavlc_i``, where E is busy 683 cycles of every macroblock (all of
them in ``hv_mbsyn``) and D is blocked on its writes for 439. The
4096x2160 stream ``uhd_cavlc`` was not run to its end. Its I picture was
charged 687 cycles per macroblock, and the I picture of ``hd_cabac`` 683.
No P or B stream is in the set yet. Through ``hv_top`` the fairness
target cannot be measured and the latency-class run at SWITCH_N 16 stops
(section 2). With SWITCH_N 0 the latency-class start is 47,295 cycles
against a bound of 83,385. The MC traffic target is met only in the
``hv_mc`` unit bench on 64x64 streams. The fairness measurement of ``sched/fairness`` uses a model
of the E stage (worst share error 3.4 percent). The CABAD bin rate is met
(section 4 of the README), also through ``hv_top`` with 1.86 bins a cycle
on qp0 (``make perf``). No unit has been synthesized, so no timing
figure exists.
pictures. It is not yet measured over the conforming set with P and B
pictures. The MC traffic target of at most 60 percent of an uncached fetch
of every window is missed: the fill bytes are 1.03 times the uncached bytes
on the B-pyramid stream in ``mc/b_pyramid``, 0.88 to 1.25 times on the
other unit-bench streams, and 0.87 to 1.33 times on the P streams through
``hv_top`` (MEASURE mc lines of the ``top/*`` tests), and 0.54 to 1.41
times on the streams with B pictures (``top/b_*``). Those streams take 818
to 1,115 cycles per macroblock through ``hv_top``, with 504 to 781 charged
E cycles. No stream at least
1280 pixels wide is in the test set. The busy cycles of ``hv_mc`` per
predicted macroblock printed by the ``top/*`` tests (about 480 to 740)
follow the pace of R and E, not of ``hv_mc`` itself. The fairness
measurement of ``sched/fairness`` uses a model of the E stage (worst share
error 3.4 percent). The CABAD bin rate is met (section 4 of the README). No
unit has been synthesized, so no timing figure exists.
(section 4 of the README).

3.1 Timing at 333 MHz
---------------------

``make synth`` was run to the end on ``hv_bsfe``, ``hv_cabad``,
``hv_cavlc``, ``hv_iqit``, ``hv_mem``, ``hv_mvp``, ``hv_picmgr``,
``hv_regs`` and ``hv_sched``. ``hv_cabad``, ``hv_cavlc``, ``hv_iqit``,
``hv_mem``, ``hv_mvp`` and ``hv_sched`` meet 3.0 ns at the slow corner. The failing paths of the others are listed in the following
table, one row for each pair of start and end registers at the slack of
its worst bit.

=============  ==============================  ==============================  ========
Unit           Startpoint                      Endpoint                        Slack ps
=============  ==============================  ==============================  ========
``hv_picmgr``  cmd_i                           u_list.list_q                     -649.8
``hv_picmgr``  cmd_i                           u_list.valid_q                    -642.8
``hv_bsfe``    u_parse.u_ps.state_q            u_parse.u_ps.cycle_sum_q           -94.5
``hv_bsfe``    u_parse.u_ps.state_q            parsed_sps                         -94.3
``hv_bsfe``    u_parse.u_ps.state_q            u_parse.u_sh.wt_q                  -29.3
``hv_regs``    stat_ctx_i                      stat_cyc_q                         -28.2
``hv_bsfe``    u_parse.u_ps.state_q            u_parse.u_cmd_fifo.mem_q           -21.9
``hv_bsfe``    u_parse.u_ps.state_q            slice_o                             -7.5
=============  ==============================  ==============================  ========

The ``hv_bsfe`` paths run from the parameter-set parser's state through the
Exp-Golomb decode into 32-bit running sums. The ``hv_picmgr`` and
``hv_regs`` paths start at a unit input, so 600 ps of their delay is the
input delay given to every port. The synthesis of ``hv_intra``,
``hv_mc`` and ``hv_dbf`` was started but not finished in the time
available, so these units have no timing figure.

4. Weaknesses
=============

The following weaknesses were found by the unit tests or by reading the
design, and are not fixed.

- The front end's emulation-prevention filter passes one byte a cycle, so
  the bit reader sustains about 8 bits a cycle against the CABAD's 16.
- The slice parameter entry image moves one table word a cycle, so a
  switch in mid-slice spends at least 256 cycles saving the image and 256
  restoring it. The cost of such a switch against the 600-cycle budget of
  the architecture is not measured.
- Only CABAC slice data passes the front end's emulation-prevention filter
  several bytes a cycle. Headers and CAVLC slice data pass at most one byte a
  cycle (8 bits), which has not been measured against the CAVLC
  decoder's need.
- After a mid-slice restore the front end does not send the slice header
  again, and relies on the slice parameter entry staying allocated.
- A drain ends the current slice with the TIMEOUT error bit instead of none.
- After a resume at a switch point, the picture-end request of ``hv_bsfe``
  carries the slice header and SPS registers of the context parsed last.
  ``hv_picmgr`` takes the picture's frame_num, POC type, frame_num range and
  reference limit from its own state at the picture end. No other header
  field of that request is used there.
- ``sp_weight_a_t`` holds weights in 8 signed bits, so the default luma
  weight 128 of a log2 denominator of 7 does not fit.
- SPW_CROP saturates crop offsets at 255 pixels.
- ``hv_picmgr`` inserts only the last 32 non-existing frames of a
  frame_num gap, gives them POC 0, and keeps the in-progress picture record
  with the DPB state at WK_DPB.
- ``hv_dbf`` writes its held left macroblock at every slice end, because
  nothing tells D that a job has ended, and writes it again once its right
  neighbour has filtered it. A slice that ends in mid-row costs one
  macroblock of extra writes, and a job that ends in mid-row has no NV12
  lines for that macroblock (``dbf/end_mid_row`` checks the frame slot
  only).
- ``hv_dbf.sv`` has about 820 lines of logic, past the 600-line split
  guideline, after the filter sequencer, input queues, prefetch, slice
  geometry and background writer were moved to modules of their own.
- The deblocking pixel store is built of flip-flops with wide read
  multiplexers for the filter, writer and NV12 paths, and its timing at
  333 MHz has not been checked.
- The NV12 copy with a crop offset past 255 pixels is tested only through
  the slice parameter words (``bsfe/crop``), because the deblocking bench
  has no picture wider or taller than 176 pixels.
- ``hv_rstage`` checks a drain when a record's reconstruction starts, so a
  record already in progress still sends its pixels to D.
- ``hv_mem`` needs every client to take its responses, and its response
  buffer RAM of 4,128 bits is just over the macro threshold.
- ``hv_mvp`` switches to the reference lists staged by the picture manager
  when the first macroblock of a slice arrives. Entries of the next slice
  that arrive before that macroblock would be taken for the current slice.
  No test sends them that early.
- ``hv_mvp`` reads the co-located motion of the next two macroblocks of a B
  slice ahead, with the current slice's RefPicList1[0]. The first direct
  macroblock of each slice waits for a whole read, and a read ahead across
  a slice boundary is wasted and read again. ``mvp/b_pyramid_qcif`` prints
  the wait (MEASURE line).
- List 1 of the above neighbours is taken from a four-entry table that
  ``hv_mvp_mem`` fills when the syntax decoder takes a window, so the syntax
  decoder must not run more than three windows ahead of ``hv_mvp``
  (assertion ``a_l1_found``).
- The direct, implicit-weight and DistScaleFactor paths of ``hv_mvp`` have
  not been timed, and its cycles per B macroblock have not been measured
  against the 64-cycle budget.
- Mutant 30 (the interpolation stage's busy flag of ``hv_mc``) survives
  ``mc/drain_mid``, because no test checks that a context stays busy while
  its samples are in the interpolation pipeline. The mc share of the
  mutants stays out of CI until such a check exists.
- ``hv_mc`` locks and looks up one 4x4 block per list rather than a whole
  partition window, met the 60 percent traffic target only on 64x64
  streams, takes 200 to 340 cycles a macroblock in its bench against the
  64-cycle budget, and has single-cycle tag compare and sample gather paths
  that have not been timed.
- Mutant 26 (the P_Skip zero-predictor condition of ``hv_mvp``) survives
  every mvp test, because no test stream puts a skipped macroblock beside an
  intra or non-zero-reference neighbour with zero motion. The mvp share of
  the mutants stays out of CI until such a test exists.
- ``hv_mc`` locks and looks up one 4x4 block per list rather than a whole
  partition window, reads one window a cycle at most, and has single-cycle
  tag compare and sample gather paths across all banks that have not been
  timed.
- ``hv_mc`` takes the slot to invalidate from the slice parameter entry of
  the first macroblock of a picture. When that macroblock is intra, R can
  finish it, and D can free the entry, before ``hv_mc`` has read the entry.
  No test reaches this case.
- No test offers a macroblock to ``hv_iqit`` within 16 cycles of a reset,
  so a wrong reset value of its 8x8 bank flags goes unseen (mutant 7,
  waived in ``dv/mutants/waivers.txt``).
- ``.ci/run`` took about 25 minutes on an 8-core machine, above the
  ten-minute aim, mostly because every mutant rebuilds its testbench.
- The stage profile of ``make perf`` takes a unit as busy from its own
  busy or idle port. ``hv_estage`` and ``hv_bsfe`` keep that port set
  while a context holds E, so their busy cycles include waiting on memory
  and on the units behind them. ``hv_iqit`` and ``hv_intra`` have no output
  handshake, so they are never counted as blocked.
- ``perf/cabac_i`` builds ``hv_top`` a second time in CI, for the perf
  bench, which adds several minutes to ``make test``.
- Three FIFOs of ``hv_fifo`` hold more than 4,096 bits in flip-flops
  rather than behind a RAM wrapper: the E-to-R buffer (1,420 x 4 bits),
  the window queue of ``hv_mc`` (371 x 32) and the pixel queue of
  ``hv_dbf`` (129 x 48). They were found in a Yosys memory listing of
  ``hv_top``. ``make synth`` fails on such an array in a unit it
  synthesizes.
- The RAM wrappers assume that a register-file macro returns the old word
  when one address is read and written in the same cycle, as the
  behavioural model does. The ASAP7 macros are abstract and do not define
  this case.
- Verible formatting has not been applied. ``hv_mbsyn.sv``,
  ``hv_picmgr.sv``, ``hv_bsfe.sv``, ``hv_bsfe_parse_ps.sv`` and ``hv_mvp.sv``
  (780 lines that are neither blank nor comments) are past the 600-line split
  guideline.
- Verible formatting has not been applied. ``hv_picmgr.sv``,
  ``hv_bsfe.sv`` and ``hv_bsfe_parse_ps.sv`` are past the 600-line split
  guideline, and ``hv_mbsyn.sv`` holds about 670 lines of logic besides its
  port list, 125 of them port connections of its submodules.
- A slice that ends short of the picture end holds its end marker in
  ``hv_mbsyn`` until the next slice arrives or the job ends, so that the
  macroblocks after it are concealed under its own slice parameters. Its
  slice parameter entry stays allocated for that time.
- ``hv_mbsyn`` sets MISSING_MB only for macroblocks concealed up to the
  picture end (at the job end or at the next picture), as the interface
  specification defines the bit. The Python model also sets it for a gap
  before a slice, so job error bits of such a stream differ from the
  model's.
- ``hv_mbsyn`` accepts an mvd from -32768 to 32767, while the model refuses
  one outside -8192 to 8191.
- The above record of the E stage (``edge_t``) has 355 of its 512 bits in
  use after the B-slice context fields were added to the syntax edge, which
  leaves 157 bits for the list-1 motion of the MVP edge.
