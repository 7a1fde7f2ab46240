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
Motion compensation at its budget           ``hv_mc`` looks up one window per prediction
                                            partition and list in at most two cycles, but
                                            interpolates one 4x4 block of a window a cycle
                                            instead of four luma rows, so a bi-predicted
                                            16x16 macroblock takes 32 interpolation cycles
pnr target                                  Not written
Proof that a cache hit never crosses        The proof of the previous tag store does not
contexts                                    apply to the tag RAM words and sweeps of this
                                            version and was removed. The property is
                                            checked by the Murphi model and by simulation
Whole-design synthesis                      ``make synth`` is hierarchical.
                                            ``make synth-hv_mc SYN_TIMEOUT=2400`` timed out
                                            again on the reworked cache, in the resource
                                            sharing pass, on a machine at a load average
                                            near 60, so the whole-design timing still holds
                                            a port-only stub for it. No cell, flip-flop or
                                            slack figure of the reworked cache exists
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
                                        cycles late. On this version contexts 8 and 9 pass their
                                        budgets by 490 and 2,540 charged cycles against the bound
                                        of 100 (section 3), and context 10 stays within its
                                        budget. The earlier traces put the overshoot in stops
                                        that wait for a restore to end (section 4). The causes
                                        were not traced again on this version
``perf/fair``, ``perf/fair_sw0``        Share errors of 4:2:1:1 over 1 million cycles (section 3)
``perf/hd_cabac``, ``perf/uhd_cavlc``   Not run on this version, because they take about 40
                                        minutes and 3 hours. Their last run matched on their I
                                        pictures only
``dbf/budget_nv12``                     193 cycles a macroblock with the NV12 copy at 150-cycle
                                        write responses, against the budget of 96, because the
                                        NV12 captures and emissions follow one another in the
                                        background write-out and an emission takes two cycles a
                                        beat
======================================  ===========================================================

The size-limit tests ``top/wide_cavlc``, ``top/wide_cabac``,
``top/tall_cavlc`` and ``top/tall_cabac`` are in the regress set and were
not run to their end on this version. Their streams decode bit-exact in
the ``estage`` and ``dbf`` benches from the model's dumps, and
``top/tall_cavlc`` matched the model in every record, prediction and sample
of its first 93 macroblocks before it was stopped.

3. Missed Budgets and Targets
=============================

The following targets of the requirements and unit budgets of the
architecture are not met. Each figure names the test or make target that
printed it.

=======================================  ==================  ===============================  ==========================
Target                                   Required            Measured                         Printed by
=======================================  ==================  ===============================  ==========================
Throughput, conforming set               at most 300         810 cycles per macroblock over   ``make perf``
                                                             16 P, B and intra streams
E-stage charged cycles per macroblock    at most 300         496 to 1,141 (64x64 streams)     ``top/*`` MEASURE ctx
through hv_top
MC read traffic, other P and B streams   at most 0.60        0.87 to 0.92 on the P streams    ``top/*`` MEASURE mc
through hv_top                                               (MEASURE mc line in samples),
                                                             0.338 on ``b_explicit``, 0.062
                                                             with ``mv_far_*``
``hv_mc`` busy cycles per inter          64 (bi-predicted    445.6 to 689.8 through hv_top,   ``top/*`` MEASURE mc
macroblock through hv_top                16x16)              where R takes the prediction
                                                             beats at its own pace
``hv_dbf`` cycles per macroblock         96                  193 with the NV12 copy at        ``dbf/budget_nv12``,
with the NV12 copy                                           150-cycle responses (85 to 91    ``dbf/budget_*``,
                                                             without it), 214 and 426 at      ``dbf/latency400_*``
                                                             400-cycle responses
Fairness 4:2:1:1 through hv_top          within 5 percent    5.5 percent at SWITCH_N 16 and   ``perf/fair``,
                                                             35.0 at SWITCH_N 0 over 1        ``perf/fair_sw0``
                                                             million cycles
Setup slack at 333 MHz, slow corner      at least 0          whole design -1,004 ps           ``make synth``
                                                             (32,343 failing endpoints),
                                                             ``hv_mc`` as a stub
Budget overshoot of a timed-out job      at most 100         up to 2,540 charged cycles       ``top/midrow_end``
                                         charged cycles      with slow write responses
=======================================  ==================  ===============================  ==========================

``make perf`` was run on this version for its scheduling runs and for the
16 P, B and intra-feature streams (``cavlc_p`` to ``b_pyramid_qcif``),
which all decoded bit-exact against ffmpeg at 729 to 1,030 cycles per
macroblock. It was not run for the intra set, ``qp0``, ``hd_cabac`` and
``uhd_cavlc``, whose runs take from 40 minutes to hours. Over the 16
streams E was busy for 619 cycles of every macroblock, 562 of them in
``hv_mbsyn``, R was blocked for 375 and D for 446. The E-stage testbench
prints where the syntax decoder spends each macroblock (MEASURE lines of
``estage/*``). On ``cabac_i`` the CABAD decodes 723 bins a macroblock at
1.90 bins per engine cycle, so the CABAC residual alone needs more than
300 cycles. On ``cavlc_i`` the CAVLC decoder spends 202 cycles a
macroblock on 101 coefficients. Through ``hv_top`` the CAVLC decoder
also waits about 131 cycles a macroblock for room in the coefficient
buffer while D is blocked on its writes, and each 16-macroblock picture
takes about 1,400 to 1,700 cycles from its grant to its first macroblock
out of E (``top/cabac_i`` prints the profile and these fixed costs).

Every unit synthesized on this version meets 333 MHz on its own, and
``hv_dbf`` finishes in 802 s at +446 ps (``make synth-hv_dbf``).
``hv_sched``, ``hv_bsfe`` and ``hv_picmgr`` were measured by their unit
targets after the changes below (+434, +19 and +231 ps), the ``hv_bsfe``
figure with the
four-byte filter path for headers, CAVLC slice data and skipped data.
``hv_mc`` did not finish (section 1). The whole-design run, with
``hv_mc`` as a port-only stub, fails on paths between units, which the unit runs time only against
600 ps port delays. Its 5,000 worst endpoints all start at ``hold_ctx_q``
of ``hv_sched`` and end in ``hv_cabad``, ``hv_bsfe`` and the coefficient
buffer (-1,004 to -854 ps), through the context mux of ``stop_o``.
``stop_o`` now leaves from a flop of its own, which took its arrival in
``make synth-hv_sched`` from 1,516 ps to 105 ps, but the whole design was
not synthesized again after that change, so its effect on those paths was
not measured. The path into the write mask of the slice parameter table's
register files, at -2,116 ps in the run before, now starts at the table's
own write register, and each mask gate drives one macro pin. No path that
ends in the table is among the 5,000 worst. The fairness pick of
``hv_sched_arb`` has +1,121 ps of slack from its own registers in ``make
synth-hv_sched``.

The fairness runs of ``make perf`` give each of four backlogged
contexts (two 1920x1080 streams of weight 4 and 2, two 64x64 streams of
weight 1) its share of the cycles in which it holds the entropy stage,
taken at the grant port of ``hv_estage``. A context that waits for its
job record or a free slot is now credited and owed its turn (Harpswell-VDEC
Interface Specification, section 5.1), which took the worst error at
SWITCH_N 16 from 10.5 to 5.5 percent. Over a window of 3 million cycles
the same runs give 1.8 percent at SWITCH_N 16 and 8.8 percent at SWITCH_N
0, so most of the 1-million-cycle error comes from the switch granularity.
At SWITCH_N 0 a 1920x1080 row takes about 65,000 cycles, a quarter of a
weight-2 share. The remaining loss of the 64x64 contexts at SWITCH_N 0 is
suspected to be the cap on their credit while they wait for a free slot.
The latency runs met their bound of 83,416 cycles with 10,873 at SWITCH_N
16 and 49,712 at SWITCH_N 0 (``perf/latency``, ``perf/latency_sw0``).

``hv_iqit`` meets its 48-cycle budget as a repeat interval: the
``iqit/*`` tests print 48 cycles between the first coefficient reads of
back-to-back macroblocks for every class, and 84 to 87 cycles from a
macroblock's first read to ``done``. ``hv_rstage`` offers the next job
only after ``done``, so the R stage does not gain the overlap. A version
of the R stage that transformed the next macroblock while the one before
was rebuilt, with two residual banks and an output copy of the pixel
store in ``hv_intra`` and four prediction buffers in ``hv_mc_out``, passed
the CI set, but ``make elab-hv_intra`` ran for over ten minutes against
six seconds before it (the banks and the copy are 15,360 bits of
flip-flops), so it is not in this version.

4. Weaknesses
=============

The following weaknesses were found by the tests, by ``make synth``,
``make model`` or by reading the design, and are not fixed.

Entropy stage and scheduling

- A latency-class job keeps the entropy stage at the NAL and
  skipped-data switch points in front of its first macroblock for up to
  3,000 charged cycles. In ``top/filler_latency`` the filler context
  skipped 4096 bytes in at most 1,597 cycles between two switch points,
  and the latency job started 3,016 cycles after its doorbell against a
  bound of 4,597. With the doorbell taken 9 cycles after a filler switch
  point the job started after 3,952 cycles, and with it taken 136 cycles
  before one after 2,590, both against a bound of 4,635
  (``top/filler_latency_after``, ``top/filler_latency_before``).
- The start-code search and the header byte of each NAL unit still pass
  the filter one byte a cycle, so zero bytes between units and streams of
  many short units are read below 16 bits a cycle (reasoned, not
  measured). A trailing zero run inside a unit delays more_rbsp_data by
  about one cycle for every four raw bytes.
- A coded CAVLC block costs three cycles beyond its codes, and a CABAD
  element about two beyond its bins for the request and the registered
  response. A version of the syntax decoder that queues the next residual
  block and intra mode behind the element in decode took ``estage/cabac_i``
  from 552.6 to 448.6 busy cycles a macroblock and ``estage/cavlc_i`` from
  242.4 to 224.0, and passed the cabad, cavlc, mbsyn and estage benches,
  but failed at the top level: ``top/corrupt``, ``top/contain_*`` and
  ``top/slice_damage_cabac_cut`` stop on the assertion ``a_res_clear_idle``
  of ``hv_mbsyn_res`` after an error or a stop, and in
  ``top/halt_reenable`` a clean CABAC job ended concealed with TRUNCATED.
  It is not in this version, and the cause was not traced.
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
- A switch between slices while ``hv_mbsyn`` holds a slice end now saves
  the slice parameter entry image and frees the entry, as a switch in
  mid-slice does, and the resume allocates it again. Between the slices
  of a multi-slice picture every such switch therefore spends the 256
  cycles of the image save and 256 of its restore, which were not
  measured. ``hv_estage`` keeps the flag that asks for the restore of the
  image in one flip-flop per context.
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
- The front end does not restore its NAL header and slice header
  registers on a resume, so its picture-end request carries those of the
  context it parsed last. ``hv_picmgr`` now takes everything it needs at
  picture end from its own saved state, but any other reader of those
  registers after a resume would see another context's values.
- The slice parameter entry image moves one table word a cycle, so a
  switch in mid-slice spends at least 256 cycles saving it and 256
  restoring it, which has not been measured against the 600-cycle switch
  budget of the architecture.
- ``hv_mvp`` stages the lists of two slices, each tagged by context and
  slice parameter entry (``mvp/early_*`` sends the next slice's lists
  before the first macroblock of the slice before it). A third pending
  slice would replace the older set that was not taken yet. This is
  reasoned not to happen from ``hv_mbsyn_seq`` and is not tested. The
  first co-located read of a B slice is issued when its lists arrive, and
  the co-located wait of ``mvp/b_pyramid_qcif`` fell from 9,120 to 3,898
  cycles over 225 macroblocks.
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
  with POC type 2 and stay out of the B lists with POC type 0, but get
  POC 0 with POC type 1, where the model derives their POC as clause
  8.2.5.2 of the H.264 Recommendation requires. No test has a gap before
  a B slice with POC type 1.
- The interface specification names no copy source for macroblocks in
  front of the first slice of a picture. The model uses the DPB's most
  recent reference there, and so does ``hv_mvp`` for every macroblock
  concealed before the first decoded one of its picture
  (``top/conceal_p_engine_cabac``). A restore clears this state, so
  records of such a picture concealed after a resume copy from
  RefPicList0[0] of their slice instead (reasoned, not tested).
- The model copies a concealed macroblock from RefPicList0[0] of the
  slice of the last decoded macroblock before it. ``hv_mvp`` takes the
  lists of a slice at its first record with a new tag. A gap in front of a
  later slice of the picture, or a later slice that fails at its first
  macroblock, is therefore copied from RefPicList0[0] of that slice when
  its tag differs from the tag of the slice before it (reasoned, not
  tested).
- A context that was passed over with credit can take the entropy stage
  several times in one round when its jobs are very short, and the bound
  of the assertion ``a_grant_bound`` does not count these grants.
- A budget that runs out while E restores a context stops the job only
  after the restore, because the front end needs its restored state to
  end the picture. A restore reads six save regions one after another, so
  such a job passes its budget by several memory round trips. This is the
  overshoot of contexts 8 and 9 in ``top/midrow_end``. In the trace of its
  run before this version, context 8 was switched out after 8,326 charged
  cycles and its restore took 2,580 cycles.
- ``estage/stop_phases`` gives each job result 41 to 57 cycles after its
  stop, with one context at a time. In a run by hand with the 13
  contexts taking turns at every switch point, the stops with a slice end
  held took 136 and 142 cycles, against 100, and the others 47 to 92.
  The picture end that follows the stop is suspected to wait for the
  picture manager to load the context's DPB state, which another context
  has replaced. That run also ran out of slice parameter entries, which
  switched-out contexts hold for their held slice ends (see above).
- A budget that runs out in the cycle in which E reports the switch
  (``E_SWITCHED``) does not stop the job, which then ends after its next
  restore (reasoned from ``hv_estage_seq``).
- ``hv_sched`` gives a job record status 2 when the budget ran out as E
  ended the job, and status 1 when it adds a memory error bit to a job
  that E ended with status 0. No test reaches either case.
- Each save write is answered to the unit that issued it as soon as its
  request is taken. ``hv_estage_port`` collects the error bits of the real
  responses into the job result, and ``hv_sched`` adds the memory errors
  of a context to its job record until the record is written. An error on
  a write answered after the job end, such as a write of an abandoned
  save, reaches the record only when the memory unit reports it before
  the completion writer reads the job summary. The report follows the
  response by a cycle, so the two can meet, and such a job keeps the
  status that E gave it. Neither case was tested (reasoned from
  ``hv_estage_port`` and ``hv_sched_ctx``).
  In ``top/save_slverr`` the entropy-stage save record write
  (work window offset 0x14000) of a context that yielded at a switch
  point inside a row is answered with SLVERR, and the job record has
  status 4 with ERROR bit 9 alone and the context halts. Only the first
  save write after one yield of one context was tested.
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
  path still crosses all banks. The timing of these paths was not
  measured. The
  two prediction buffers of ``hv_mc_out`` and the list-0 hold of
  ``hv_mc_weight`` (16 blocks) are flip-flops.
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
  MEASURE mc line prints as 1.000. The QCIF streams also read some lines
  twice in one picture, and the evictions behind it were not traced.
- The Murphi design cuts of the reference cache leave out drains
  together with pictures, two-line windows or a queue of two
  (``model/mc_run.sh``). A cut without the wait of an invalidation for the
  fills in flight ran past five minutes (3.6 million states, no error) and
  was taken out, so that point is checked only by ``mc/inv_behind``. Six
  fault cuts last ran before the check that one fill targets each way was
  added. The model runs were made cut by cut on a loaded machine, and
  ``make model`` was not run as one target on this version.
- Window numbers of 14 bits wrap after 16,384 windows. No unit test
  reaches a wrap, and ``top/b_pyramid_wide``, which does, was not run on
  this version. The assertion ``a_oldest_fits`` checks that the oldest
  window always finds its ways.
- A slot invalidation and a drained context are removed by a sweep of
  ``SETS`` + 1 cycles over all banks, and no record enters the cache while
  one is pending, so every picture start of an inter picture costs the
  sweep. MC busy cycles per inter macroblock through ``hv_top`` went from
  445.6 to 511.3 on ``top/mc_pair_b`` with the rework, and the unit bench
  averages reach 60.1 cycles between macroblocks (``mc/first_intra_free``).
  ``hv_mc`` needs at least 128 sets, because the tag leaves out the bits
  of the set index.
- Two MC traffic figures are printed through ``hv_top``. MEASURE mc
  traffic counts the uncached fetch in 16-byte beats of the tiled slot,
  from the model's partitions and vectors, against the RD_MC requests
  that ``hv_mem`` accepts, and is the figure of the requirements. The
  older MEASURE mc line counts samples from the design's own records.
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
- ``hv_regs`` holds the configuration of the 32 contexts (12,288 bits) in
  flip-flops and drives all of it to the units in parallel. It was not
  moved to RAM, because ``hv_sched`` reads the enable, weight, class, ring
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
  completion cycle itself only by chance (1 to 4 of 9 completions in
  the runs of this version). The check that no count is lost or doubled does not depend on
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
  ``hv_mbsyn_seq.sv`` (613 lines) and ``hv_mvp.sv`` (604) are just past
  the 600-line split guideline, and ``hv_top.sv``, ``hv_picmgr_seq.sv``,
  ``hv_estage.sv``, ``hv_bsfe_parse_sh.sv``, ``hv_bsfe_spw.sv`` and
  ``hv_bsfe_parse_ps.sv`` are between 587 and 599. The tables and
  packages are exempt.
- The E-stage testbench draws the ready patterns of its memory model, its
  output and its switch acknowledgement from one ``$urandom`` stream
  shared by several processes. Verilator evaluates those processes in an
  order that follows the design's structure, so a change of hierarchy
  alone moves the cycle counts of ``estage/*`` (its MEASURE lines and
  finish times) by up to about 1%. With a separate generator per call
  site, the split E stage gave the same cycle counts as before the split
  on 12 of the 19 ``estage/*`` tests (the two ``switch_ten`` tests and
  five others were not run that way).
- ``make synth`` was not run after ``hv_mbsyn`` and ``hv_estage`` were
  split into submodules (``hv_mbsyn_pos`` and ``hv_mbsyn_type`` are the
  latest), so the slack figures of those units in the README are from
  the version before the split. ``hv_picmgr`` was measured by ``make
  synth-hv_picmgr`` after the move of its scan engine (+231 ps, worst path
  from the context flop through the work-window base to ``wk_req_o``) and
  not after the later split of ``hv_picmgr_seq`` and the POC of
  non-existing frames in ``hv_picmgr_gap``.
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
- The ``estage`` bench is built without coverage (``dv/cover/plain.txt``),
  because 12 of its tests report records that name a free slice parameter
  entry when it is built with line and user coverage, and none without.
  The cause was not found.
- ``.ci/run`` took 23 minutes on a fresh clone with an empty HOME on an
  8-core machine that ran other work at the same time, with 140 minutes of
  user time, so a 2-core machine is expected to need a little over an
  hour. The test set took 15 minutes of it, the elaboration 4 (``hv_top``
  alone) and the mutants 6. ``make regress`` was not run in full on this
  version, and the size-limit tests were not run to their end.
