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
- The slice parameter entry image moves one table word a cycle, so a
  switch in mid-slice spends at least 256 cycles saving the image and 256
  restoring it. The cost of such a switch against the 600-cycle budget of
  the architecture is not measured.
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
- ``hv_mem`` needs every client to take its responses, and its response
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
