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
``bsfe/basic``,                     The default Cb weight of an explicit weight table is
``bsfe/basic_switch``,              written as 0 instead of 8: words 0x61, 0x63 and 0x65 of
``bsfe/stop_basic``                 slice 0 read 0x00001000, expected 0x00001008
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

- Only CABAC slice data passes the front end's emulation-prevention filter
  several bytes a cycle. Headers and CAVLC slice data pass at most one byte a
  cycle (8 bits), which has not been measured against the CAVLC
  decoder's need.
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
  ``hv_picmgr.sv``, ``hv_bsfe.sv`` and ``hv_bsfe_parse_ps.sv`` are past the
  600-line split guideline.
