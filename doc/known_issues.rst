==============================================
Harpswell-VDEC Known Issues
==============================================

1. Features Not Built
=====================

The following features of the requirements are not in the design yet.

==========================================  ==================================================
Feature                                     State
==========================================  ==================================================
B slices in the E stage                     ``hv_mbsyn`` treats a B slice as a syntax error.
                                            Spatial and temporal direct, implicit weights and
                                            B-slice motion-vector prediction are not built.
                                            ``hv_cabad`` and ``hv_picmgr`` already handle B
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
``top/corrupt_alone``,              After a corrupted slice the rest of the slice is not
``top/errors_cavlc_alone``,         concealed (for example 6 decoded and 1 concealed of 16,
``top/errors_cabac_alone``          where the model conceals 10), so the records lack the
                                    MISSING_MB error bit and later pictures differ
``top/long_term_cavlc``,            The output record of the picture with
``top/long_term_cabac``             memory_management_control_operation 5 carries POC 0, as
                                    the model's output event does, but the testbench expects
                                    the POC before the operation (12). Every picture matches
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
``hv_mc``     64 cycles (bi-predicted    81 to 342                     ``mc/*``
              16x16)
============  =========================  ============================  =======================

The throughput target of at most 300 cycles per macroblock is missed: the
top-level intra decodes (``top/cavlc_i`` and the other ``top/*`` intra
tests print MEASURE lines) take about 860 to 1,250 cycles per macroblock
from doorbell to last record, with 520 to 780 charged E cycles, on 64x64
pictures. It is not yet measured over the conforming set with P and B
pictures. The MC traffic target of at most 60 percent of an uncached fetch
of every window is missed: the fill bytes are 1.03 times the uncached bytes
on the B-pyramid stream in ``mc/b_pyramid``, 0.88 to 1.25 times on the
other unit-bench streams, and 0.87 to 1.33 times on the P streams through
``hv_top`` (MEASURE mc lines of the ``top/*`` tests). No stream at least
1280 pixels wide is in the test set. The busy cycles of ``hv_mc`` per
predicted macroblock printed by the ``top/*`` tests (about 480 to 740)
follow the pace of R and E, not of ``hv_mc`` itself. The fairness
measurement of ``sched/fairness`` uses a model of the E stage (worst share
error 3.4 percent). The CABAD bin rate is met (section 4 of the README). No
unit has been synthesized, so no timing figure exists.

4. Weaknesses
=============

The following weaknesses were found by the unit tests or by reading the
design, and are not fixed.

- The front end's emulation-prevention filter passes one byte a cycle, so
  the bit reader sustains about 8 bits a cycle against the CABAD's 16.
- After a mid-slice restore the front end does not send the slice header
  again, and relies on the slice parameter entry staying allocated.
- A drain ends the current slice with the TIMEOUT error bit instead of none.
- SPW_CROP saturates crop offsets at 255 pixels.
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
- Verible formatting has not been applied. ``hv_mbsyn.sv``,
  ``hv_picmgr.sv``, ``hv_bsfe.sv`` and ``hv_bsfe_parse_ps.sv`` are past the
  600-line split guideline.
