==============================================
Harpswell-VDEC Known Issues
==============================================

1. Features Not Built
=====================

The following features of the requirements are not in the design yet.

==========================================  ==================================================
Feature                                     State
==========================================  ==================================================
Motion compensation in the pipeline         ``hv_mc`` is built and passes its own bench, but
                                            is not instantiated in ``hv_rstage``, which needs
                                            an RD_MC client and a second slice-table read
                                            port for it. R holds an inter record until then,
                                            so P and B pictures do not decode through the
                                            top level
B slices in the E stage                     ``hv_mbsyn`` treats a B slice as a syntax error.
                                            Spatial and temporal direct, implicit weights and
                                            B-slice motion-vector prediction are not built.
                                            ``hv_cabad`` and ``hv_picmgr`` already handle B
Concealment copy from a reference picture   Needs motion compensation. Concealed macroblocks
                                            are filled with 128 when list 0 is empty, and the
                                            most recent DPB reference is not used as fallback
Concealment of the slice tail               Macroblocks that no slice covers after an error
                                            are concealed only by a following slice's gap
E save of the slice parameter entry image   The entry stays allocated while a context is
                                            switched out in mid-slice, so more than seven such
                                            contexts exhaust the table and stall E
SP_JOB_END switch point                     Never raised. A job end reaches the scheduler
                                            through ``job_done`` only
coverage, formal, synth and pnr targets     Not written. The only proof run is the eqy
                                            equivalence of the two-bin CABAD datapath
                                            (``formal/cabad``)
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
``top/cavlc_p``, ``top/errors_sps``  Motion compensation is not wired into R, so the first P
                                    picture stops the R stage
``top/multi_cavlc``,                Two or more contexts decoding at the same time: the slice
``top/multi_cabac``                 parameter table sees a free of an entry that is not
                                    allocated (``a_free_busy``), or no job record arrives
``top/multi_cavlc_sw16``,           within 1.2 million cycles. The same streams pass when the
``top/errors_cavlc``                contexts run one after another (``top/multi_serial``)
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
==================================  ===========================================================

3. Missed Budgets and Targets
=============================

The following unit budgets of the architecture are not met. Each figure is
printed by the named test.

============  =========================  ============================  =======================
Unit          Budget per macroblock      Measured                      Test
============  =========================  ============================  =======================
``hv_iqit``   48 cycles                  55 (I_PCM) to 79 (I16x16)     ``iqit/random_lists``
``hv_dbf``    96 cycles                  141 to 169 without switches   ``dbf/streams_*``
============  =========================  ============================  =======================

The throughput target of at most 300 cycles per macroblock is missed: the
top-level intra decodes (``top/cavlc_i`` and the other ``top/*`` intra
tests print MEASURE lines) take about 860 to 1,250 cycles per macroblock
from doorbell to last record, with 520 to 780 charged E cycles, on 64x64
pictures. It is not yet measured over the conforming set with P and B
pictures. The MC traffic target is met only in the ``hv_mc`` unit bench on
64x64 streams. The fairness measurement of ``sched/fairness`` uses a model
of the E stage (worst share error 3.4 percent). The CABAD bin rate is met
(section 4 of the README). No unit has been synthesized, so no timing
figure exists.

4. Weaknesses
=============

The following weaknesses were found by the unit tests or by reading the
design, and are not fixed.

- The front end's emulation-prevention filter passes one byte a cycle, so
  the bit reader sustains about 8 bits a cycle against the CABAD's 16.
- After a mid-slice restore the front end does not send the slice header
  again, and relies on the slice parameter entry staying allocated.
- A drain ends the current slice with the TIMEOUT error bit instead of none.
- ``sp_weight_a_t`` holds weights in 8 signed bits, so the default luma
  weight 128 of a log2 denominator of 7 does not fit. SPW_CROP saturates
  crop offsets at 255 pixels.
- ``hv_picmgr`` inserts only the last 32 non-existing frames of a
  frame_num gap, gives them POC 0, and keeps the in-progress picture record
  with the DPB state at WK_DPB.
- ``hv_dbf`` does not count its held left macroblock as busy, so a job that
  ends in mid-row can have its record written before that macroblock's
  pixels. The NV12 copy needs a left crop offset that is a multiple of 16.
- ``hv_rstage`` checks a drain when a record's reconstruction starts, so a
  record already in progress still sends its pixels to D.
- ``hv_mem`` needs every client to take its responses, needs bank_lo of at
  least 8 (an assertion checks it, the register does not), and its response
  buffer RAM of 4,128 bits is just over the macro threshold.
- Mutant 26 (the P_Skip zero-predictor condition of ``hv_mvp``) survives
  every mvp test, because no test stream puts a skipped macroblock beside an
  intra or non-zero-reference neighbour with zero motion. The mvp share of
  the mutants stays out of CI until such a test exists.
- Mutant 30 (the interpolation stage's busy flag of ``hv_mc``) survives
  ``mc/drain_mid``, because no test checks that a context stays busy while
  its samples are in the interpolation pipeline. The mc share of the
  mutants stays out of CI until such a check exists.
- ``hv_mc`` locks and looks up one 4x4 block per list rather than a whole
  partition window, met the 60 percent traffic target only on 64x64
  streams, takes 200 to 340 cycles a macroblock in its bench against the
  64-cycle budget, and has single-cycle tag compare and sample gather paths
  that have not been timed.
- No test offers a macroblock to ``hv_iqit`` within 16 cycles of a reset,
  so a wrong reset value of its 8x8 bank flags goes unseen (mutant 7,
  waived in ``dv/mutants/waivers.txt``).
- ``.ci/run`` took about 25 minutes on an 8-core machine, above the
  ten-minute aim, mostly because every mutant rebuilds its testbench.
- Verible formatting has not been applied. ``hv_mbsyn.sv``,
  ``hv_picmgr.sv``, ``hv_bsfe.sv`` and ``hv_bsfe_parse_ps.sv`` are past the
  600-line split guideline.
