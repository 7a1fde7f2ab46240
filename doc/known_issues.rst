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
Motion compensation at its budget           ``hv_mc`` interpolates one 4x4 block of a window
                                            a cycle instead of four luma rows, so a
                                            bi-predicted 16x16 macroblock takes 32
                                            interpolation cycles. In its unit bench it
                                            averages about 40 cycles between macroblocks at
                                            150-cycle fills (``mc/b_pyramid_lat150``), at
                                            least 24, the prediction beats of ``hv_mc_out``
pnr target                                  Not written
Proof that a cache hit never crosses        ``formal/mc`` is bounded to depth 10. The bound
contexts                                    covers the sweep after reset and the first
                                            windows with their forwards, but no invalidation
                                            or drain sweep followed by a hit, which the
                                            Murphi model and ``mc/sweep_beside`` check
Whole-design synthesis                      ``make synth-hv_picmgr`` did not finish. Two
                                            runs were stopped in ABC, one by the 3,600 s
                                            timeout on a machine at a load near 30, so the
                                            whole-design timing holds a port-only stub for
                                            ``hv_picmgr``. ``hv_mc`` was synthesized and is
                                            linked
==========================================  ==================================================

2. Failing Tests
================

Each test below fails and stays in the suite. ``dv/xfail.txt`` lists the
same tests so that CI reports them without failing.

======================================  ===========================================================
Test                                    Reason
======================================  ===========================================================
``top/midrow_end``                      Three contexts whose jobs are cut by budgets of 10,000,
                                        11,500 and 13,000 charged cycles, with write responses 400
                                        cycles late. Context 9 passes its budget by 276 charged
                                        cycles against the bound of 100 (section 3), contexts 8
                                        and 10 stay within theirs. A stop during a restore waits
                                        for the restore (section 4)
``top/late_save_error``                 The job record of a job whose save writes are held is
                                        right (status 2, error bits 7 and 9), but the job ends
                                        240 charged cycles past its budget of 4,000
``top/switch_stop``                     Eight attempts to place a budget run-out in the cycle of
                                        ``E_SWITCHED`` all met the flush instead, and each job
                                        passed its budget of 9,000 by 147 to 262 charged cycles.
                                        The test does not yet move its release by a cycle after
                                        each miss, so the ``E_SWITCHED`` case is reached only by
                                        ``estage/stop_phases``
``top/switch_cost``                     A switch between mid-slice contexts takes 3,418 cycles
                                        against the budget of 600 (section 3)
``top/tall_cavlc``,                     MC read traffic of 0.686, 0.659, 0.608, 1.000 and 0.755
``top/tall_cabac``,                     of an uncached fetch against 0.60 (section 3). Every
``top/wide_cavlc``,                     picture of these streams is bit-exact
``top/cabac_zero_words``,
``top/gap_b_poc1``
``top/mc_traffic_cavlc_p``,             MC read traffic of 1.000, 0.934 and 0.668 over the first
``top/mc_traffic_cabac_p``,             two or three pictures (regress set)
``top/mc_traffic_b_spatial``
``top/drain_sweep_p``                   Regress set. In pass 13 the victim context 14 (``cavlc_p``)
                                        ends its jobs 0 and 1 and is never granted again in
                                        600,000 cycles, while its neighbour decodes all six jobs,
                                        and pass 14 does the same. The disable never comes,
                                        because the test waits for a late request of the victim.
                                        All six descriptors are posted at once. The scheduler
                                        trace shows no grant of the context after its second job
                                        end. Whether it waits for a free slot or for another
                                        condition of the scheduler was not traced. The version
                                        before the merges fails the same way in pass 14
``perf/fair_sw0``                       Worst share error 7.0 percent at SWITCH_N 0 against 5,
                                        where one row of ``hd_cabac`` is 10.6 percent of its share
``perf/uhd_cavlc``                      Not run to its end on this version (about 3 hours). On the
                                        version before the merges of this one, its I and P jobs
                                        ended with status 0 at 203 and 230 cycles a macroblock
``dbf/budget_nv12``                     180 cycles a macroblock with the NV12 copy at 150-cycle
                                        write responses, against the budget of 96, because the
                                        NV12 captures, emissions and write-outs follow one another
                                        in the background write-out and each strip line pays about
                                        4 to 6 cycles of setup
======================================  ===========================================================

The size-limit tests ``top/wide_cavlc``, ``top/wide_cabac``,
``top/tall_cavlc`` and ``top/tall_cabac`` are in the CI set. All their
pictures are bit-exact, at 192 to 315 cycles a macroblock. They found
that the output record gave a crop width of 0 for a picture 4,096 wide,
which is fixed.

3. Missed Budgets and Targets
=============================

The following targets of the requirements and unit budgets of the
architecture are not met. Each figure names the test or make target that
printed it.

=======================================  ==================  ===============================  ==========================
Target                                   Required            Measured                         Printed by
=======================================  ==================  ===============================  ==========================
Throughput, conforming set               at most 300         Not measured over the whole      ``make perf``
                                                             set on this version, 244 over
                                                             its 26 streams below 1920x1080
                                                             (below)
MC read traffic of whole P and B         at most 0.60        0.608 to 0.686 on the            ``top/*`` MEASURE mc
streams through hv_top                                       size-limit streams, 0.755 on     traffic
                                                             ``gap_b_poc1``, 1.000 with one
                                                             P picture, 0.927 on
                                                             ``hd_cabac`` (version before)
``hv_mc`` busy cycles per inter          64 (bi-predicted    142.6 to 215.9 through hv_top,   ``top/*`` PROFILE mc
macroblock through hv_top                16x16)              about 40 in the unit bench       busy, ``mc/*``
``hv_dbf`` cycles per macroblock         96                  180 with the NV12 copy at        ``dbf/budget_nv12``,
with the NV12 copy                                           150-cycle responses (85 to 91    ``dbf/budget_*``,
                                                             without it), 214 and 425 at      ``dbf/latency400_*``
                                                             400-cycle responses
Context switch in mid-slice              600 (architecture)  3,418 through hv_top, up to      ``top/switch_cost``
                                                             6,113 in ``top/stress_9``
Setup slack at 333 MHz, slow corner      at least 0          whole design -4,605 ps (28,443   ``make synth``
                                                             failing endpoints),
                                                             ``hv_picmgr`` as a stub
Budget overshoot of a timed-out job      at most 100         up to 276 charged cycles with    ``top/midrow_end``,
                                         charged cycles      slow write responses, 147 to     ``top/switch_stop``,
                                                             262 after a stop outside a       ``top/late_save_error``
                                                             restore
=======================================  ==================  ===============================  ==========================

``make perf`` was not run over the whole conforming set on this version.
``make perf PERF_ARGS=--short`` decoded the 26 streams of the set below
1920x1080 bit-exact at 244 cycles a macroblock on average (193 to 1,121
per stream, 255 on the version before), with E busy 222, R 113 and D 138
cycles a macroblock, and the CABAD decoded 1.93 bins a cycle with an
element open on ``qp0``. ``hd_cabac`` decoded bit-exact at 232.4 cycles a
macroblock, with the syntax decoder busy for 231 of them
(``dv/perf/run_perf.py --only hd_cabac``). On the version before the merges of this one it decoded the 1920x1080
``hd_cabac`` at 235.9 cycles a macroblock (24,480 macroblocks, every
picture bit-exact) and the 4096x2304 ``max_cabac`` at 211.1 (73,728
macroblocks, both pictures bit-exact, 27.4 bits a macroblock), and
``uhd_cavlc`` ran its I and P pictures at 203 and 230 cycles a macroblock.
These large streams hold most macroblocks of the set. The 64x64 streams
through ``hv_top`` take 334 (``cavlc_p``) to 643 (``cabac_i``) cycles a
macroblock on this version, because each 16-macroblock picture carries a
whole picture start of about 770 cycles (``top/picstart_alone``). On
``cabac_i`` the CABAD decodes 723 bins a macroblock in 375 engine cycles,
while the syntax decoder is busy for 447 (``estage/cabac_i``), because
every CABAC element still costs at least one cycle after its last bin.
Its unit-bench rates are 1.83, 1.54 and 1.53 bins a cycle.

The synthesis figures come from ``make synth-UNIT`` for every unit,
``make synth-top`` and ``make sta-top`` run one at a time on the version
before the merges of the R stage, the syntax decoder and the cache sweep.
Every unit synthesized but ``hv_mc`` met 333 MHz on its own (``hv_bsfe`` +80.5 ps
the least). All failing endpoints of the whole design with the worst
slack end at data-macro pins of the reference cache in ``hv_mc``, whose
read-address nets each drive about 48 macro pins from one gate, and
whose fill data comes from the reorder buffer of ``hv_mem`` (-2,853 ps).
The flip-flop endpoints of ``hv_mc`` meet with +615.9 ps. Among the
flip-flop endpoints of the whole design the worst are ``br_count_o`` of
``hv_cabad`` into the bit reader of ``hv_bsfe`` (-698 ps), a combinational
path across the two units that a register would lengthen by a cycle a
decode, and the context flop of ``hv_bsfe`` into ``hv_sched`` (-309 ps).
The context of the switch points and job ends of ``hv_bsfe`` now leaves
from a flop of its own, which took that path from -599 ps. ``hv_mc``
synthesized in 5,369 s of wall time (645 s of CPU) after its weighting
was written as one weighted sum per sample, which took Yosys's resource
sharing pass from over 40 minutes to under one.

The fairness runs give each of four backlogged contexts (two 1920x1080
streams of weight 4 and 2, two 64x64 streams of weight 1) its share of
the cycles in which it holds the entropy stage. Every context is kept
backlogged (a display slot beyond the DPB and a full descriptor ring),
and a context that waits backlogged with credit now gains its quantum at
each pass of the arbiter up to four quanta. The worst share error is 4.0
percent at SWITCH_N 16, within 5, and 7.0 percent at SWITCH_N 0, where
one row of ``hd_cabac`` is 10.6 percent of its share, so ``perf/fair_sw0``
fails. On the scheduler change alone, before the other merges, the two
figures were 2.5 and 2.5 percent. The latency runs start the
latency-class job after 4,351 and 15,488 cycles against 26,026 and
26,276 (``make perf``).

4. Weaknesses
=============

The following weaknesses were found by the tests, by ``make synth``,
``make model`` or by reading the design, and are not fixed.

Entropy stage and scheduling

- A latency-class job keeps the entropy stage at the NAL and
  skipped-data switch points in front of its first macroblock for up to
  3,000 charged cycles. In ``top/filler_latency`` the filler context
  skipped 4096 bytes in at most 1,576 cycles between two switch points,
  and the latency job started 2,683 cycles after its doorbell against a
  bound of 4,576. With the doorbell taken 9 cycles after a filler switch
  point the job started after 4,069 cycles against a bound of 4,644
  (``top/filler_latency_after``).
- The start-code search and the header byte of each NAL unit still pass
  the filter one byte a cycle, so zero bytes between units and streams of
  many short units are read below 16 bits a cycle (reasoned, not
  measured). A trailing zero run inside a unit delays more_rbsp_data by
  about one cycle for every four raw bytes.
- The syntax decoder queues the next residual block and intra mode behind
  the element in decode, and the CAVLC decoder starts the coeff_token of a
  queued block in the cycle after the last code of the block before. A
  CABAC element still costs at least one cycle after its last bin, and an
  mvd or mb_qp_delta three, because the first bin of the next element is
  not prepared during the element before. The syntax decoder is busy for
  215 cycles a macroblock on ``estage/cavlc_i`` and 447 on
  ``estage/cabac_i`` (243 and 552 before the queue). ``hv_mbsyn_mb``
  raises ``done_o`` in two cycles in a row at the end of a residual, which
  its one reader ignores.
- A CAVLC element or residual block that runs past the end of a cut NAL
  unit is now answered as TRUNCATED and its macroblock is concealed, as
  the model does (``cavlc/cut``, ``top/conceal_p_truncated_res``). A code
  that starts before the end and fails on the zero bits after it is still
  reported as SYNTAX, where the model reports TRUNCATED, because the bit
  reader view tells only whether the position is past the last one bit
  and whether a take ran past the last byte. A CAVLC element that starts
  after the last one bit of a cut NAL unit is refused as truncated, while
  the model reads the zero bits up to the last byte, so the two can stop
  one element apart.
- A switch in mid-slice, or between slices while ``hv_mbsyn`` holds a
  slice end, saves the slice parameter entry image and frees the entry,
  and the resume allocates it again. The image moves the 70 rows of four
  words that an entry uses, a row a cycle, and its restore issues its five
  burst reads at once. The units of E still restore one after another, each
  after a memory round trip, so a switch between mid-slice contexts takes
  3,418 cycles in ``top/switch_cost`` (restore 2,974) and up to 6,113 in
  ``top/stress_9``, against the 600 of the architecture. The image takes
  about 130 to 730 cycles to save and 510 to 1,070 to restore, more than
  the memory latency and 70 beats give, and that was not traced.
  ``hv_estage`` keeps the flag that asks for the restore of the image in
  one flip-flop per context.
- ``hv_mbsyn`` sets MISSING_MB for every macroblock it conceals because no
  slice decoded it: a gap before a slice, the rest of a slice after an
  error including the failing macroblock, and a picture tail. The model
  does the same, while the error table of the interface specification
  (section 9.2) names the bit for macroblocks concealed at job end only.
- ``hv_mbsyn`` and the model refuse an mvd component outside -8192 to 8191
  quarter samples. Neither checks the vertical motion vector range of the
  level (MaxVmvR).
- A gap concealed in front of a slice of the same picture is reported
  again at the end of that slice, which marks the picture as damaged in
  its output record. A picture tail concealed at the job end or at the
  next picture reaches the front end's damaged flag only through the
  errors of its slices, so a tail behind clean slices is expected to give
  an output record without the damaged flag (reasoned, not tested at the
  top level).
- ``hv_mvp`` stages the lists of two slices, each tagged by context and
  slice parameter entry. The assertion ``a_no_lost_set`` of
  ``hv_mvp_lists`` fails when a record takes the lists of a set that was
  replaced before it was taken, and it did not fire in ``mvp/*``,
  ``estage/*`` or the top-level CI set. The first co-located read of a B
  slice is issued when its lists arrive, and the co-located wait of
  ``mvp/b_pyramid_qcif`` fell from 9,120 to 3,898 cycles over 225
  macroblocks.
- The read ring of ``hv_mvp_mem`` holds eight above records (4,096 bits
  of flip-flops) and reads up to five macroblocks ahead. Its effect at 300
  cycles a macroblock was not measured through ``hv_top``.
- On a resume ``hv_mvp_mem`` starts the above reads of the syntax
  decoder's stream only once its own save record has been read, because
  the kept above-left record must be in place first. The reads no longer
  overlap the restore of the syntax decoder. In ``top/mc_pair_qcif``,
  with a switch before nearly every macroblock, context 0 was charged
  2,514 cycles a macroblock against 2,318 in its run before this hold
  was added. The ``mvp/switch_*`` tests restore the syntax decoder and
  the MVP at the same time with the hold tied off, so only
  ``mvp/resume_*``, ``estage/*`` and ``top/*`` restore them in the order
  that E uses.
- ``hv_picmgr`` inserts only the last 32 non-existing frames of a
  frame_num gap. The frames in front of them would leave the DPB through
  the sliding window and the bumping before the current picture, because
  max_num_ref_frames and the DPB size are at most 16, so the DPB and the
  output records are those of the whole gap (reasoned, not run against a
  full insertion). Non-existing frames take the POC of a reference frame
  with POC types 1 and 2 (``picmgr/gap_b1``, ``top/gap_b_poc1``) and stay
  out of the B lists with POC type 0. With POC type 1 the POC unit runs
  once for each inserted frame.
- A context that was passed over with credit can take the entropy stage
  several times in one round when its jobs are very short, and the bound
  of the assertion ``a_grant_bound`` does not count these grants.
- A budget that runs out while E restores a context stops the job only
  after the restore, because the front end needs its restored state to
  end the picture. A restore reads six save regions one after another, so
  such a job passes its budget by several memory round trips. This is the
  overshoot of context 9 in ``top/midrow_end`` (276 charged cycles). Ending
  the job from on-chip state would need the front end's job-end state and
  the job counters of every context kept in E. After a stop outside a
  restore with write responses 400 cycles late the job result still comes
  147 to 262 charged cycles after the stop (``top/switch_stop``,
  ``top/late_save_error``), and the cause was not traced.
- ``estage/stop_phases`` gives each job result 11 to 28 cycles after its
  stop, with one context at a time, in 16 phases that include a stop in
  ``E_SWITCHED`` and stops during the save of the front end and of the
  image with a slice end held. The slice table asserts that no entry is
  freed twice, that records name a live entry and that no entry is left to
  a context at its switch or job end.
- Each save write is answered to the unit that issued it as soon as its
  request is taken. ``hv_estage_port`` collects the error bits of the real
  responses into the job result, and ``hv_mem`` keeps a context busy while
  an error of it waits to be reported, so the job record is written only
  after the error reaches it (``sched/late_error``,
  ``top/late_save_error``). In ``top/save_slverr`` the entropy-stage save
  record write of a context that yielded at a switch point inside a row is
  answered with SLVERR, and the job record has status 4 with ERROR bit 9
  alone and the context halts.
- A context that is enabled starts with an empty DPB even when its work
  window still holds a valid image, because software may rewrite that
  window while the context is disabled (Harpswell-VDEC Interface
  Specification, section 6.1). Pictures of a stream that is continued
  after a disable are therefore decoded without their references.

Reconstruction, deblocking and memory

- The interpolation read of ``hv_mc`` derives the lines of a block from
  the head of the window queue in the cycle that drives the bank
  addresses. The way select decides its stall from the victim flags of
  every bank that the beat touches, and the stall gates the lock counts
  and the forwarded tag write of every bank in the same cycle, so that
  path still crosses all banks. With the sweep beside the lookup,
  ``win_ready_o`` depends on the context and slot of the offered window,
  and the compare-stage forward chain also cleans the words of a sweep.
  These paths were reasoned about but not timed, because ``make
  synth-hv_mc`` ran on the version before the sweep change. The four
  prediction RAMs of ``hv_mc_out`` (3,072 bits each) and the list-0 hold
  RAM of ``hv_mc_weight`` (4,064 bits) are below the 4,096-bit macro
  threshold of ``hv_ram_1r1w``, so a technology build makes them from
  flip-flops. ``hv_mc_weight`` forms every mode as one multiply-add per
  sample, 48 multipliers behind one register.
- ``hv_rstage`` transforms the next macroblock while the one before is
  rebuilt, with the residual banks and the output copy of ``hv_intra`` in
  RAM. The R stage takes 106 to 176 cycles a macroblock at the D side in
  the ``rstage/*`` tests (393 on the I_PCM streams), against 152 to 219
  before. Through ``hv_top`` the 64x64 streams are bound by E and the
  picture starts, and MC is busy 142.6 to 215.9 cycles per inter
  macroblock, mostly, by reasoning from the code, while R waits for the
  above-row read before it rebuilds. The combinational path from
  ``pix_ready_i`` of D to the read address of the output copy was not
  timed.
- The ``hv_mc`` front keeps the slice parameter header only for the next
  macroblock in raster order of the same context and entry, because the
  table gives a new slice its lowest free entry and hv_mc sees no slice
  end. A P or B picture with intra macroblocks between its inter ones
  reads the header again after every gap. Copy-concealed records of a gap
  before a slice take the header of the record before them when they carry
  the same tag, which is harmless because a copy uses only the picture
  fields. This was reasoned from the code and not tested through
  ``hv_top``.
- The MEASURE mc traffic figure of the top-level bench leaves out every
  concealed macroblock. It takes field 20 of the model's MB line as the
  fill flag, but that field is the concealment flag and is 1 for every
  concealed macroblock, and the model's file does not say whether a
  concealed macroblock was copied or filled. The error streams therefore
  print more than an uncached fetch, 2.091 on ``top/errors_cavlc``
  (26,496 read bytes against 12,672) and 1.359 on
  ``top/errors_cabac_alone`` (20,352 against 14,976). A trace of the
  records, windows and RD_MC requests of both streams decoded alone
  shows that ``hv_mc``
  reads one 16x16 window at zero motion from RefPicList0[0] for each
  copy-concealed macroblock (36 and 14 windows of 384 bytes), so the read
  bytes equal an uncached fetch of every window, which the older
  PROFILE mc line prints as 1.000. Damaged streams print their figure on a
  PROFILE line without a limit. The QCIF streams also read some lines
  twice in one picture, and the evictions behind it were not traced.
- The Murphi design cuts of the reference cache leave out two-line
  windows or a queue of two, and the drains cut uses one line address
  (``model/mc_run.sh``). In ``make model`` at a load average near 28 both
  design cuts stopped at five minutes. Run on their own they passed with
  no error (3.86 and 2.43 million states in 244 s and 158 s). All ten
  fault cuts find their counterexample. With the word clean or the sweep
  forward taken out of the RTL, ``mc/sweep_beside`` fails only on its
  count of that case, not on a prediction.
- Window numbers of 14 bits wrap after 16,384 windows. No unit test
  reaches a wrap. ``top/b_pyramid_wide``, which does, passed on the cache
  change of this version before the other merges (MC traffic 0.593). The assertion ``a_oldest_fits`` checks that the oldest
  window always finds its ways.
- A slot invalidation or a drained context is removed by a sweep that
  runs beside the lookup of other slots and contexts. A window of the
  swept slot or context waits at the entry until the sweep ends. Each
  sweep read takes a cycle in which the read and compare stages are empty,
  and each sweep write holds the select for one cycle, so the unit
  bench's gaps inside a picture grew on ``mc/cavlc_p`` (37.6 to 55.3
  cycles) while the cycles per macroblock fell on most tests. The tag RAM
  has no reset, so a sweep of ``SETS`` + 1 cycles clears every valid bit
  after reset. It keeps the sequence numbers of the lines, which are
  unknown after reset, and the victim choice reads them for invalid lines
  too, so a line can count as held by a queued window until it is first
  written (a short stall in silicon, and a stall that does not end in a
  four-state simulation). ``hv_mc`` needs at least 128 sets, because the
  tag leaves out the bits of the set index.
- Two MC traffic figures are printed through ``hv_top``. MEASURE mc
  traffic counts the uncached fetch in 16-byte beats of the tiled slot,
  from the model's partitions and vectors, against the RD_MC requests
  that ``hv_mem`` accepts, is the figure of the requirements and is
  checked against 0.60 on every whole P or B stream that the model
  decodes without an error. The older PROFILE mc line counts samples from
  the design's own records. The traffic rises with the picture width
  (0.559 at 1280 over three pictures, 0.927 at 1920 on ``hd_cabac``),
  which by a reading of the set index, not a measurement, repeats every
  1,024 pixels across, so a wider picture evicts a row's lines before the
  next row reads them.
- The pixel store of ``hv_dbf_store`` is 10,752 bits of flip-flops and
  not RAM. Every pixel has its own register and every access is a choice
  among fixed positions, in eight arrays of at most 2,560 bits (left,
  current, parked and late luma and chroma), so the array check of
  ``make synth`` passes although the store as a whole is over 4,096 bits.
  A RAM store was not built, because the filter reads and writes 4x4
  blocks across vertical and horizontal edges, the shift and the parking
  copy whole macroblocks in one cycle, and the writer and the NV12 capture
  read it without a cycle of latency.
- ``hv_dbf`` writes its held left macroblock and its open NV12 strips at
  every slice end, and the macroblock again once its right neighbour has
  filtered it, so a slice that ends in mid-row costs one macroblock of
  extra writes and a partial strip. A job that ends in mid-row has no
  NV12 lines for that macroblock.
- ``hv_regs`` keeps the statistics counters of the 32 contexts in a RAM
  of 32 words of 224 bits, and its AXI4-Lite slave takes no read in the
  cycle of a job record. It holds the configuration of the 32 contexts
  (12,288 bits) in flip-flops and drives all of it to the units in
  parallel, which fails the array check of ``make synth``, as the staged
  lists of ``hv_mvp`` (``set_lists_q``, 4,992 bits) do. The table of m and
  n values of ``hv_cabad`` (512 words of 128 bits) is a ROM that becomes
  logic. The configuration was not moved to RAM, because ``hv_sched`` reads the enable, weight, class, ring
  sizes and the descriptor, completion and bitstream windows of all
  contexts in every cycle, ``hv_picmgr_slot`` reads every context's slot
  count, and the other readers index the windows without a cycle of
  latency, ``hv_dbf`` by three contexts in one cycle. The E-to-R
  record FIFO (1,420 bits, 4 deep) takes 31 32x46 register files.
- The RAM wrappers assume that a macro returns the old word when one
  address is read and written in the same cycle, which the ASAP7 macros
  do not define. ``hv_mem`` needs every client to take its responses, and
  its response buffer RAM of 4,128 bits is just over the macro threshold.
- The flip-flop array check of ``make synth`` groups flip-flops by
  register name, so an array whose flip-flops Yosys names after an output
  they drive can be missed.

Testbenches and flow

- The stage profile takes a unit as busy from its own busy port.
  ``hv_estage`` and ``hv_bsfe`` hold that port while a context holds E,
  and ``hv_iqit`` and ``hv_intra`` have no output handshake, so they are
  never counted as blocked.
- ``top/stress_*`` decodes the first jobs of each stream, and a job is
  one access unit, so its job splits are the stream prefix and the
  number of descriptors written before each doorbell. A stopped context
  is stopped inside the job chosen by the seed, after its first R or D
  request, so no seed stops a context between two jobs.
  ``top/stop_between_jobs`` stops one context there, beside one neighbour.
- ``top/stress_9`` passes on this version, but its damaged
  ``slices_cabac`` job 0 of context 16 ended concealed after 44,821
  charged cycles, within its budget of 48,000, so the test no longer
  stops a job. A stop during a save is covered by ``estage/stop_phases``
  and ``sched/watchdog_save``.
- ``top/stats`` checks STAT_CYC_HI's holding register only with a high
  word of 0, because a nonzero word needs 2^32 charged cycles. Its
  counter reads run back to back across each completion, but the
  AXI4-Lite slave accepts one read in three cycles, so a read meets the
  completion cycle itself only by chance. Since the statistics counters
  moved to RAM the slave takes no read in the cycle of a job record, so
  none of the 9 completions of this version met a read. The check that no count is lost or doubled does not depend on
  it. ``top/regs_busy`` places a configuration write inside a drain only
  when the drain lasts long enough for a STATUS read and a write.
- The concealment streams damage pictures of one slice. A damaged slice
  followed by a clean slice of the same picture is tested only in the P
  pictures of the 64x64 streams ``slices`` and ``slices_cabac``
  (``top/slice_damage_*``).
- ``cavlc/*`` checks the coefficients of each block after the writer has
  drained, so the overlap of the writer with the next block is covered
  only by ``estage/*`` and ``top/*``.
- Counted without blank and comment lines but with their port lists,
  ``hv_estage.sv`` (673 lines), ``hv_rstage.sv`` (662),
  ``hv_picmgr_seq.sv`` (659), ``hv_mc_cache_tags.sv`` (647),
  ``hv_mvp.sv`` (643), ``hv_intra.sv`` (638), ``hv_cabad.sv`` (633),
  ``hv_mbsyn_seq.sv`` (630), ``hv_mbsyn_mb.sv`` (606) and ``hv_top.sv``
  (602) are past the 600-line split guideline, and ``hv_bsfe_parse_sh.sv``,
  ``hv_bsfe_spw.sv`` and ``hv_bsfe_parse_ps.sv`` are between 587 and 594.
  The tables and packages are exempt.
- The E-stage testbench draws the ready patterns of its memory model, its
  output and its switch acknowledgement from one ``$urandom`` stream
  shared by several processes. Verilator evaluates those processes in an
  order that follows the design's structure, so a change of hierarchy
  alone moves the cycle counts of ``estage/*`` (its MEASURE lines and
  finish times) by up to about 1%. With a separate generator per call
  site, the split E stage gave the same cycle counts as before the split
  on 12 of the 19 ``estage/*`` tests (the two ``switch_ten`` tests and
  five others were not run that way).
- The synthesis figures of the README come from the version before the
  merges of the overlapped R stage, the queued syntax decoder, the cache
  sweep beside the lookup, the row-wide slice parameter table and the
  picture manager's image read at the grant. ``make synth`` was not run on
  this version. ``hv_picmgr`` did not finish synthesis on either version.
- The picture manager reads a context's DPB image of 400 bytes at every
  new-job grant when the table holds another context, also for a job that
  stops before its first request, and builds each reference list by one
  16-cycle scan of the table per entry (about 80 cycles for a
  three-reference P slice). A picture start takes 766 cycles on average
  without a switch (``top/picstart_alone``), most of it in the front end's
  dependent reads of the access unit, the PPS and the SPS.
- The picture manager testbench has the same shared ``$urandom`` stream
  (the output ready of ``tb_picmgr`` and the ready patterns and latencies
  of its memory model). Moving the write requests of the DPB table into
  ``hv_picmgr_seq`` and the scan engine into ``hv_picmgr_scan`` changed
  the cycles of the port activity of ``picmgr/*`` while the logs, which
  print only the checks and the finish time in microseconds, stayed the
  same. With a separate generator per call site, the port activity of all
  15 ``picmgr/*`` tests of that version was the same cycle for cycle
  before and after that move, and again before and after the split of
  ``hv_picmgr_seq`` into ``hv_picmgr_image``, ``hv_picmgr_build``,
  ``hv_picmgr_gap`` and ``hv_picmgr_mmco``.
- ``dv/perf/tb_perf.sv`` and ``tb_perf_pkg.sv`` repeat the harness of
  ``dv/top/tb_top.sv`` and ``tb_top_pkg.sv`` instead of sharing it, and
  only the stage profile is shared (``dv/common/hv_stage_profile.svh``).
  A shared harness was written but not merged, because the top bench
  could not be built and compared before and after in time.
  ``tb_estage`` and ``tb_mvp_direct`` read the model's dumps through
  ``dv/common/hv_dump_pkg.sv``, and ``tb_mbsyn`` still has its own reader.
- ``tb_mvp_direct`` (a slot stride of 16 pages) and ``tb_mc`` (64
  macroblocks) hold only small pictures, so the size-limit streams give
  false failures there (291 on ``wide_cavlc`` in ``tb_mvp_direct``, where
  the slots overlap).
- The cover property ``c_write_error`` of ``hv_rstage_wr`` (an error
  response to a write of the R stage) is never hit by the CI tests, which
  ``make coverage`` prints without failing on it.
- ``.ci/run`` took 26 minutes (1,566 s) on a fresh clone with an empty
  HOME on an 8-core machine, beside a build of the performance bench at a
  low priority. The size-limit tests, now in the CI set, add about 40
  minutes of user time, so a 2-core machine is expected to need about an
  hour and a half. ``make regress`` was run on this version: 556 of its
  571 tests passed, 13 failed as listed in section 2, and
  ``top/drain_sweep_p`` and ``top/reset_late`` failed. The stream of
  ``top/reset_late`` now ends before the reset of 9,000 cycles, on the
  version before the merges as well, so the test resets after 6,000.
