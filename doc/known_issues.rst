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
                                            least 24, the prediction beats of ``hv_mc_out``.
                                            Through ``hv_top`` the interpolation is not the
                                            limit (section 3)
Layout of every unit                        ``make pnr`` lists a layout entry for every unit
                                            of ``make synth``, whole, at four contexts or by
                                            clocked parts (Synthesis and Timing, section 5.4),
                                            but it was not run over all entries and does not
                                            pass. On this version only ``hv_iqit_dc``,
                                            ``hv_iqit_tx8``, ``hv_mvp_ahead``, ``hv_mvp_bs``
                                            and ``hv_mc_cache_sweep`` have passed every check
                                            (``hv_cavlc`` on an earlier version). ``hv_cabad``
                                            (147,711 cells in the flow) and ``hv_mvp`` (about
                                            209,000) are past 40,000 cells as a whole, and so
                                            are ``hv_mc_interp``, ``hv_mc_weight``,
                                            ``hv_mc_cache_tags`` and ``hv_mc_cache_read`` by a
                                            count outside the flow, so these entries fail at
                                            the count check. The other modules of ``hv_mvp``
                                            pass buses of up to 8,481 bits through their
                                            ports, more than the pin slots of a part under the
                                            limit. The logic of ``hv_top`` outside the units
                                            and the selects of ``hv_dbf.sv``,
                                            ``hv_picmgr.sv``, ``hv_mc.sv`` and
                                            ``hv_mc_cache.sv`` have no layout entry. The other
                                            entries were not laid out to their end (section
                                            5.7 of Synthesis and Timing). ``hv_bsfe_psbuf``
                                            has no output but its read data, so its reset test
                                            has nothing to check and fails. This version
                                            changes the sources of ``hv_sched``,
                                            ``hv_mem_rd``, ``hv_mem_wr``, ``hv_bsfe_ctl``,
                                            ``hv_bsfe_psmem``, ``hv_mvp`` and the top-level
                                            logic, and the assertions of ``hv_mbsyn``. Of
                                            these only ``hv_bsfe_ctl`` was laid out again, and
                                            it stopped twice at pin placement (PPL-0024): its
                                            4,549 pins need a die edge of 436.7 um, and its
                                            8,081 cells give 213.4 um at the flow's
                                            utilization of 35 percent and 428.8 um at a trial
                                            setting of 8 percent, which was not kept. The
                                            parts that passed are parts whose sources this
                                            version does not change, and no ECO was run
Gate-level top-level test                   Not run. The top-level bench runs only under
                                            Verilator, which does not take the ASAP7 cell
                                            models, and an Icarus run of about 1.8 million
                                            cells is too slow for the build machines. The
                                            reset test from X passes on unit netlists only
                                            (``make gate-UNIT``)
Proof that a cache hit never crosses        ``formal/mc`` is bounded to depth 10. The bound
contexts                                    covers the sweep after reset and the first
                                            windows with their forwards, but no invalidation
                                            or drain sweep followed by a hit, which the
                                            Murphi model and ``mc/sweep_beside`` check
Whole-design synthesis                      The steps of ``make synth`` run to their end on
                                            this version and fail only on the timing of the
                                            linked design: -410.3 ps at 199 endpoints in 15
                                            start and end pairs, every one on a path between
                                            units (-353.5 ps at 99 endpoints on the version
                                            before). The worst start at the record context of
                                            ``hv_picmgr`` and end in the window table of
                                            ``hv_regs`` (-410.3 ps) or the completion state of
                                            ``hv_sched`` (-131.3 ps), others run from the
                                            context state of ``hv_sched`` into the CABAD
                                            (-123.4 ps) and from the bit reader of ``hv_bsfe``
                                            through the top level back into its header view
                                            (-57.2 ps). Which change of this version
                                            lengthened the worst path was not traced. Each
                                            unit meets 333 MHz on its own, and no array over
                                            4,096 bits is left outside the macros (section 3)
==========================================  ==================================================

2. Failing Tests
================

Each test below fails and stays in the suite. ``dv/xfail.txt`` lists the
same tests so that CI reports them without failing.

======================================  ===========================================================
Test                                    Reason
======================================  ===========================================================
``top/switch_stop``                     Eight attempts, each moving the release of the held save
                                        writes by one charged cycle, tried to place a budget
                                        run-out in the cycle of ``E_SWITCHED``, and all met the
                                        flush instead. The held writes are answered in random
                                        order, so a one-cycle step does not converge. Every job
                                        ended 2 charged cycles after its stop. The ``E_SWITCHED``
                                        case is reached only by ``estage/stop_phases``
``top/switch_cost``                     The save of a mid-slice context takes 522 cycles and the
                                        restore of an open slice 1,033, 1,555 together against
                                        the budget of 600 (section 3). On this version the grant
                                        order no longer puts the two in one switch, so the test
                                        times the two halves apart and checks their sum
``top/order_between_disable``           A disable written 330 cycles after the first of three job
                                        records gives the second job a record although no read of
                                        its access unit is issued before the disable. E takes the
                                        job's grant in the cycles between the register write and
                                        the disable reaching the scheduler. It passed in this
                                        version's runs of the CI set, with the descriptor read
                                        ahead moving the grant; the race stays
``top/order_between_halt``              A halt written 3 to 8 cycles before the second job's first
                                        bitstream read gives that job a record, for the same reason
``top/cabac_zero_words``,               MC read traffic of 1.000, 0.755, 1.000, 0.934 and 0.668
``top/gap_b_poc1``,                     of an uncached fetch against 0.60, the last three in the
``top/mc_traffic_cavlc_p``,             regress set. Each equals the bound of a cache that never
``top/mc_traffic_cabac_p``,             evicts (``dv/mc/mc_traffic.py --bound``, 0.656 for
``top/mc_traffic_b_spatial``            ``b_spatial``), because the windows of these 64x64 P
                                        pictures at integer motion overlap little or not at all.
                                        Every picture is bit-exact
``top/arb_shares``                      Four contexts weighted 4:2:1:1 with ``streams/arb_3x2``
                                        jobs over 600,000 cycles get 35.7, 29.8, 17.0 and 17.6
                                        percent, against 50, 25, 12.5 and 12.5 within 5 percent
                                        (section 4). The stream has a DPB of one picture and the
                                        test gives each context two frame slots, so a job finds
                                        its slot free only once software has read the record of
                                        the job before and released the slot the job before
                                        referenced, about 1,840 cycles after E ends that job.
                                        The weight-4 context can then be charged at most about
                                        1,254 of every 3,093 cycles (40.5 percent) whatever the
                                        turn rules, unless E were left idle for it, from a trace
                                        run outside the bench. ``top/jobs_shares_1m`` runs the same
                                        kind of jobs with two slots beyond the DPB and meets the
                                        weights
``top/jobs_shares``                     Four backlogged contexts weighted 4:2:1:1 with 3x2 P jobs,
                                        CAVLC on two and CABAC on two, four descriptors posted,
                                        get 53.1, 25.4, 11.0 and 10.5 percent of the STAT_CYC
                                        counts over 80,074 cycles, 91.9 percent of them charged.
                                        The window holds four and a half WDRR rounds of 16,384
                                        charged cycles, the part round at its end goes first to
                                        the weight-4 context, and STAT_CYC counts a job only at
                                        its record, about 1.2 points of a weight-1 share a job
                                        against a tolerance of 0.6. Over the 1 million cycles of
                                        the requirement (``top/jobs_shares_1m``) the same input
                                        meets the weights. After the synthesis and layout changes
                                        of this version the run gave 56.5, 23.8, 11.1 and 8.6
                                        percent with 86.3 percent of the window charged, so its
                                        ``charged`` check (at least 90 percent) fails too. The
                                        cause was not traced
``top/jobs_latency_slow``,              With every write answered 1,200 cycles late, a
``top/jobs_latency_sweep``              latency-class job's first frame-slot write follows its
                                        doorbell by 21,336 to 22,667 cycles against 12,563 to
                                        12,656 (alone 4,374 cycles, one row of the preempted 4x3
                                        stream about 5,200 charged cycles, plus 3,000), and by
                                        19,614 to 21,751 against 12,542 to 12,659 over the ten
                                        passes of the sweep in the regress set. The
                                        version before the two job entries per context misses as
                                        well, by 15,772 to 16,378 against about 9,240
``top/reset_late``                      In the regress set, the reset that should meet the second
                                        picture 6,000 cycles after the bench takes the first job
                                        record meets no decode, which the test reports as
                                        ``reset_place``. The second job now starts while the
                                        record of the first is pending, so its record follows the
                                        first by 4,934 cycles. The reset after the decode and the
                                        clean decode after it pass, and
                                        ``top/reset_mid_decode`` (400 cycles, in CI) still resets
                                        in mid-decode
``top/budget_sweep``                    Job 29 of ``streams/budget_2x1``, with a budget of 130
                                        percent of the 635 charged cycles of the first P job,
                                        stops at 829 charged cycles with both macroblocks
                                        decoded, and the test expects every job above 120
                                        percent to end. The jobs are posted back to back, and
                                        each starts while the job before is still in R and D.
                                        Job 29 was granted 1,122 cycles after the end of job 28
                                        (1,235 on the version before) and took 775 cycles to its
                                        first macroblock (730 before), so its picture came 68
                                        cycles sooner after job 28, but 45 more of its cycles
                                        were charged. Where those cycles went inside E was not
                                        traced. The charged wait behind the job before, as in
                                        ``top/budget_bound_slices``, is the likely cause. The
                                        same job took 786 charged cycles before, and job 31
                                        takes 774 now against 812
``top/budget_bound_slices``             No stop of the sweep lands at the start of slice 1 (two
                                        macroblocks of the 4x3 picture), which the test checks
                                        as ``stop_place``. The victim's jobs are posted back to
                                        back, so each starts while R and D still finish the job
                                        before, and E waits for that job's fence once its share
                                        of the E-to-R buffer is full, charged (section 4). The
                                        picture under test takes 7,020 charged cycles against
                                        3,699 on the version before the two job entries per
                                        context, and the stops of the sweep from 20 to 95 percent
                                        of it fall from the fourth decoded macroblock on. Every
                                        stop ends within 11 cycles of its budget
``dbf/budget_nv12``                     180 cycles a macroblock with the NV12 copy at 150-cycle
                                        write responses, against the budget of 96, because the
                                        NV12 captures, emissions and write-outs follow one another
                                        in the background write-out and each strip line pays about
                                        4 to 6 cycles of setup
``top/front_stop_trio``                 After a job of context 9 or 15 is stopped before its first
                                        macroblock, its next job conceals that picture in slot 0
                                        and issues reference reads of slot 0 while the
                                        concealment's co-located writes (offset 0x1800 onwards) have
                                        no response, which the DRAM model's slot order check
                                        reports. The bytes read and written differ, so no read
                                        returned stale data, but nothing holds R's reference reads
                                        behind D's concealment writes of the same job (reasoned,
                                        not traced further). Every stop ends within its budget
                                        bound, the stop in a CABAC slice start of context 9 at 886
                                        charged cycles for 880, and the clean context stays
                                        bit-exact. It passed in this version's runs of the CI
                                        set, where the MVP's frame-store reads of the next job
                                        wait for the fence of the job before; whether that or a
                                        change of timing removed the report was not traced
======================================  ===========================================================

The size-limit tests ``top/wide_cabac`` and ``top/tall_cavlc`` are in the
CI set, ``top/wide_cavlc`` and ``top/tall_cabac`` in the regress set, and
all four pass. All
their pictures are bit-exact, at 191 to 268 cycles a macroblock, with MC
read traffic of 0.294 to 0.482. ``top/midrow_end``, ``top/late_save_error``
and ``top/drain_sweep_p`` pass on this version (section 4).

3. Missed Budgets and Targets
=============================

The following targets of the requirements and unit budgets of the
architecture are not met. Each figure names the test or make target that
printed it.

=======================================  ==================  ===============================  ==========================
Target                                   Required            Measured                         Printed by
=======================================  ==================  ===============================  ==========================
MC read traffic of whole P and B         at most 0.60        0.668 to 1.000 on five 64x64     ``top/*`` MEASURE mc
streams through hv_top                                       streams, each at the bound of    traffic,
                                                             any cache, 0.919 replayed on     ``dv/mc/mc_traffic.py``
                                                             ``hd_cabac`` (bound 0.616)
``hv_mc`` busy cycles per inter          64 (bi-predicted    132.4 to 375.9 through hv_top,   ``top/*`` PROFILE mc
macroblock through hv_top                16x16)              about 40 in the unit bench       busy, ``mc/*``
``hv_dbf`` cycles per macroblock         96                  180 with the NV12 copy at        ``dbf/budget_nv12``,
with the NV12 copy                                           150-cycle responses (85 to 91    ``dbf/budget_*``,
                                                             without it), 214 and 425 at      ``dbf/latency400_*``
                                                             400-cycle responses
Context switch in mid-slice              600 (architecture)  1,555 through hv_top (save 522,  ``top/switch_cost``,
                                                             restore 1,033), 3,347 in         ``top/stress_9``,
                                                             ``top/stress_9`` and 3,760 in    ``top/midrow_end``
                                                             ``top/midrow_end`` with slow
                                                             write responses
Setup slack at 333 MHz, slow corner      at least 0          -410.3 ps (199 endpoints) in the   ``make synth``
                                                             linked design, all between
                                                             units; every unit alone meets
                                                             (+72.3 ps in ``hv_mbsyn`` to
                                                             +1,243.3 ps in ``hv_intra``)
Fairness, 4:2:1:1 with jobs shorter      within 5% of each   35.7, 29.8, 17.0 and 17.6% with  ``top/arb_shares``
than the credit and a job's slot free    weight's share      ``streams/arb_3x2`` jobs
only after the record of the job before
=======================================  ==================  ===============================  ==========================

``make perf`` decoded the whole conforming set on the version before the
switch, CABAD, cache, bit reader and R-stage changes of this one: 30
streams, 230,698 macroblocks, every picture bit-exact, at 235.9 cycles a
macroblock on average against 300 (E busy 235, R 113, D 146 a
macroblock), with ``uhd_cavlc`` at 260.8, ``hd_cabac`` at 232.4 and
``max_cabac`` at 208.3. It was not run over the whole set on this
version. On this version ``hd_cabac`` decoded at 231.9 on the CABAD change alone, with the syntax
decoder busy for 231 and the CABAD for 30 cycles a macroblock, so the
large CABAC streams are held by the syntax decoder's own sequence of each
macroblock and by the MVP (busy 181), not by the CABAD. The 64x64 streams
through ``hv_top`` take 337 (``cavlc_p``) to 586 (``cabac_i``) cycles a
macroblock, because each 16-macroblock picture carries a whole picture
start of about 790 cycles (``top/picstart_alone``). The CABAD starts a
queued residual block, intra mode or mvd y component with the bins that
end the element before it, and the syntax decoder is busy for 419 cycles
a macroblock on ``estage/cabac_i`` (447 before) while the CABAD decodes
2.20 bins for each cycle it waits (2.05 before). Its unit-bench rates are
1.83 (``qp0``), 1.54 and 1.53 one element at a time and 1.63 with the
elements sent ahead (``cabad/ahead_rate_cabac_i``).

The steps of ``make synth`` on this version ran every unit, the top level
and the linked timing. Every unit meets 333 MHz on its own, and the summary lists
no array over 4,096 bits outside the macros, because the windows of the
context configuration moved into register files (``hv_regs`` from 92,928
to 35,338 cells), the write buffers of ``hv_mem`` moved into register
files, and the table of m and n values of ``hv_cabad`` is split into 32
tables. The failing paths of the last run before were fixed in the RTL:
``hv_mc`` registers the read response and writes each bank row from its
own registers (-503.4 ps and the linked -2,853.7 ps at 30,319 endpoints
before), ``hv_cabad`` shares one shifter between its two Exp-Golomb
phases and steers the engine from a one-hot copy of its select (-408.7
ps), and the header parser of ``hv_bsfe`` reads a registered copy of the
bit reader's view (-74.9 ps). The linked design still fails, at -410.3
ps on this version, on the 15 start and end pairs between units of the
Features table,
and these paths were not mended, because each needs a register between
two units and a new pass of the top-level tests.

The fairness runs of ``make perf`` give each of four backlogged contexts
(two 1920x1080 streams of weight 4 and 2, two 64x64 streams of weight 1)
its share of the cycles in which it holds the entropy stage. Every
context is kept backlogged (a display slot beyond the DPB and a full
descriptor ring). The worst share error is 2.2 percent at SWITCH_N 16 and
3.0 percent at SWITCH_N 0, both within 5. The latency runs were not run
on this version. On the version before they started the latency-class
job after 4,351 and 15,488 cycles against 26,026 and 26,276 (``make
perf``).

4. Weaknesses
=============

The following weaknesses were found by the tests, by ``make synth``,
``make model`` or by reading the design, and are not fixed.

Entropy stage and scheduling

- A job-end marker that waits for a place in the E-to-R buffer while its
  context could start its next job is shown only in the scheduler bench
  (``sched/mark_wait``). A top-level run of three contexts with 1x1
  pictures and pixel writes answered 3,000 and 8,000 cycles late did not
  reach it, because the P job of the context with late writes keeps E
  busy for that context until those writes are answered, so no other
  context is granted while its records wait. The assertions
  ``a_mark_first``, ``a_mark_once`` and ``a_start_quiet`` run in every
  top-level test.
- The queue of waiting job-end markers in ``hv_sched_fence`` (one row per
  context) was added after reading the code. Without it a job end waited
  for a marker place, which frees only behind the fence of another job. No
  test reached a job end that waited there, before or after the change.
- A parameter-set store left running by a stopped job holds the table
  buffer, so an SPS or PPS of a later job, of any context, waits in its NAL
  header until the store has read its last beat, and the later job's own
  load or store waits for the store's last write response. These cycles
  are charged to the later job. ``estage/stop_ps_store`` measured 352 and
  388 cycles with write requests held 400 cycles. An SPS with a POC cycle
  table of five chunks reads each chunk after the write response of the
  one before, so at write responses of 1,500 cycles the wait can reach
  about 6,000 cycles (reasoned from the code, not run). No test stops an
  SPS store whose POC cycle table has more than one chunk.
- The context queues of the write count in ``hv_estage`` hold 20 entries
  per client, sized for the memory unit's limit of 18 writes per client
  (16 in its completion ring and 2 in its window check). A change of that
  limit needs deeper queues, which ``a_wr_queue_room`` checks.
- The job-end marker queue, the write count of E per context and the
  background store of a stopped job change the architecture and did not
  get a separate design review (Harpswell-VDEC Design Review, section 4).
- After a stopped job gives its result, the next grant waits until R has
  taken the records in the spare entries of the E-to-R buffer and the
  MVP's memory work of the stopped job has ended, the reads it dropped
  included. These cycles are charged to no context, so a context whose
  jobs time out can hold E idle for that time after each stop. With
  co-located reads answered 1,090 cycles late the wait is about 1,000 to
  1,070 cycles in ``mvp/stop_col_spatial`` and ``mvp/stop_col_temporal``.
  It was not measured through ``hv_top``.
- A drain reaches the syntax decoder but not the stop input of the MVP,
  so a B macroblock of a drained context still waits for its co-located
  read before the drain ends (reasoned from the code, not run).
- The parked picture ends of ``hv_estage_front`` (one entry per context)
  add about 700 flip-flops, and the save port now keeps copies of the
  requests that it answers after a stop. Neither was synthesized.
- ``top/stop_save_three`` sweeps budgets across the first switch save of
  its context, but nothing checks that a stop met the save. Before the
  save path could be left at a stop, 2 of its 8 budgets met one, so a
  change of timing could leave the case untested.
- The E-to-R buffer holds 14 records, 8 for a running job and 6 spare
  ones for the last records of a stopped job, and the per-context tables
  of the job counters and of the front end's job-end state are new RAMs.
  None of them was synthesized on this version.
- The read-drop path of the save port (beats of an abandoned restore) is
  checked only by simulation assertions. The ``formal/estage_port``
  harness ties the new drop inputs off.
- In ``top/budget_bound_refs`` a few stops late in a picture decoded no
  macroblock (a budget of 1,395 charged cycles where a budget of 1,335 on
  the same picture had decoded 10). The memory timing differs between the
  two jobs, and the case was not traced.
- An SPS with frame_mbs_only_flag 0 is dropped with ERROR bit 4, so a
  progressive stream coded under such an SPS is not decoded (field and
  MBAFF coding are later work). The frame_mbs_only handling left in
  ``hv_bsfe_parse_sh`` and ``hv_picmgr_limits`` is no longer reached.
- The parser's parameter-set buffer grew to 14 scaling-list beats and 64
  cycle-table beats, about 10 Kbit in flip-flops, because each of its 16
  byte-lane arrays is under the 4,096-bit macro threshold. It was not
  synthesized on this version.
- The co-located slot marks of ``hv_mvp_wr`` clear together, so a
  co-located read can also wait for open writes of another slot or of
  another context's slot of the same number. The cost was not measured
  through ``make perf``.
- In an early run of ``top/arb_quantum_1`` on the version before this
  one, context 7 read STAT_JOBS 0 after its 12 jobs. The final test does
  not read it, and the case was not followed up.
- A drain that finds D waiting only for the write responses of a job that
  E has ended gives the job status 5 (4 for a halt), although all its
  macroblocks were issued to memory and will be written. D reports its
  write responses in the same busy bit as its records, so the scheduler
  cannot tell the two apart (reasoned, not run).
- D counts its open NV12 strips as work of a context only while the
  context drains. That the write-out of a job's last slice always closes
  them before the job record was not traced (reasoned, not run).
- With every write answered 1,200 cycles late, the latency-class start
  bound of the Interface Specification, section 5.2, is missed. A
  latency-class job of 3x2 P pictures posted while a context of 4x3 P
  jobs runs wrote its first frame-slot data 15,772 to 16,378 cycles after
  its doorbell, against about 9,240. The scheduler was that of this
  version, without the stop and write-order changes, and the test is not
  in this version's bench. Three waits add up. Each parameter-set NAL
  unit holds its switch point until its store is answered (about 1,400
  cycles), so the job passes the 3,000 charged cycles in front of its
  first macroblock and is switched out at a NAL switch point. Each save
  waits in ``E_FLUSH`` for its write responses before any grant (1,367
  to 2,417 cycles). The job's writes queue behind the preempted
  context's writes at the 16 write IDs of the port. A trial that raised
  the 3,000-cycle keep and dropped the response wait still gave 9,593 to
  10,851 cycles against about 9,230, so the bound as written does not
  hold at this write latency even with the engine free of those waits.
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
- The CABAD starts a queued residual block, intra mode or mvd y component
  with the bins that end the element before it, when the syntax decoder
  has sent it by then, and otherwise in that element's answer cycle.
  Other CABAC elements still cost at least two cycles after their last
  bin, and an mvd that is not queued or an mb_qp_delta three, because
  the next mvd x, mb_qp_delta after coded_block_pattern, end_of_slice,
  mb_skip and mb_type are not prepared ahead. The syntax decoder is busy
  for 419 cycles a macroblock on ``estage/cabac_i`` and 214 on
  ``estage/cavlc_i``.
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
  and the resume allocates it again. The units of E now save and restore
  at the same time over a save port that routes each read beat to its
  unit by tag, and the short records are read ahead of the image, whose
  reads are paced to one burst while other restores are open. A
  mid-slice save takes 522 cycles and an open-slice restore 1,033 in
  ``top/switch_cost`` on this version. The read
  beats of the save port return in request order through a response
  buffer of 32 beats with a round trip of about 190 cycles, which bounds
  a restore of about 145 beats to roughly 850 cycles (reasoned, not
  measured), and the CABAD restore waits for the syntax decoder's header
  and then reads its engine beat and its groups. ``hv_estage`` keeps the
  flag that asks for the restore of the image in one flip-flop per
  context.
- Neither ``hv_mbsyn`` nor the model checks the vertical motion vector
  range of the level (MaxVmvR). The model conceals the rest of a slice at
  a vector outside -8192 to 8191 quarter samples horizontally or -2048 to
  2047 vertically, while ``hv_mvp`` decodes it (reasoned, not tested).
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
- E restores the syntax decoder and the MVP at the same time, and
  ``hv_mvp_mem`` holds the above reads of the syntax decoder's stream
  until the whole restore has ended, because the kept above-left record
  must be in place first. The MVP writes its save record once its motion
  writes are issued, and the switch waits in ``E_FLUSH`` for their
  responses.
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
- A context's next job starts while R and D still finish the job before.
  Its records wait at the head of the E-to-R buffer, and its MVP
  frame-store reads in ``hv_top``, until that job's fence, and the wait at
  the head holds R for every context. E goes on with the next job until its
  share of the buffer is full or a co-located read is held, and then waits
  charged, so a job's charged cycles and budget pay for the last writes of
  the job before. ``top/b_pyramid`` takes 251.7 charged cycles a macroblock
  against 201.1 on the version before the two job entries per context
  (318.7 against 367.5 cycles a macroblock of wall time), and the picture
  under test of ``top/budget_bound_slices`` 7,020 charged cycles against
  3,699. A switch away from a context whose next job waits there finds
  no room in the buffer for its switch marker until that fence, which
  added about 8,000 cycles to the latency-class start of
  ``top/jobs_latency_slow`` (writes answered 1,200 cycles late) in a trace
  of the version before the MVP's reads were held. The effect on
  ``make perf`` was not measured.
- The stress tests accept the drain's status in the record before the
  last drained record of a stopped context, as section 4.5 of the
  Interface Specification allows when R or D still held some of that
  job's macroblocks. The bench does not see whether they did.
- A late error of E is given to the newest job of its context, on the
  reasoning that the next job starts only once E has none of the job
  before left. No assertion checks that the error's job is the newest.
- The shares at QUANTUM values of a few cycles were not measured. The
  doubling of the credit of a dry pass keeps the debts bounded, and
  ``top/small_quantum_1`` checks only that every job ends and that E
  answers every switch point at once.
- A budget that runs out while E restores a context abandons the
  restore, and the job result follows the stop by 5 cycles in
  ``estage/stop_restore``, also with the save reads held for 2,000 cycles
  (``estage/stop_restore_held``, 5 cycles also at a fixed memory latency
  of 300, a run outside the test list).
- ``estage/stop_phases`` gives each job result 3 to 27 cycles after its
  stop, with one context at a time, in 16 phases that include a stop in
  ``E_SWITCHED`` and stops during the save of the front end and of the
  image with a slice end held. The slice table asserts that no entry is
  freed twice, that records name a live entry and that no entry is left to
  a context at its switch or job end.
- The picture end of a stopped job is answered after the job result. The
  picture manager finishes that picture end before it reads the image of
  the next granted context, and the wait is charged to that context.
- A dropped slice start lets a frame_num gap that the picture manager has
  begun to insert run to its end. The inserted frames and the output
  records of their bumping stay, although the job has no picture
  (reasoned from the code, not tested).
- The damaged flag takes the syntax decoder's position when a stop ends a
  slice before its end is reported. After a resume in mid-slice that
  position is trusted only once the syntax decoder has read a bit of the
  slice, so a picture whose last macroblocks are sent from a skip run
  read before the switch, and whose slice is then stopped before its end,
  is marked as damaged (reasoned from the code, not tested).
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

- A write burst waits at the head of the write path while an earlier
  burst of any of its beats has no response (Harpswell-VDEC Architecture,
  section 5), and every write behind it waits too. Beats are compared
  whole, so writes to different bytes of one 16-byte beat also wait for
  each other. The cost of such holds on throughput was not measured
  through ``make perf``, and the rule is checked by simulation assertions
  and the port check of the top-level bench, not by a proof.
- The port check of the top-level bench (``[write_order]``) flags
  overlapping writes of different AXI IDs only. The clash check of
  ``mem/random`` let one client issue a 1-beat and a 6-beat write of the
  same beat, and why it missed them was not traced.
- The MVP in ``tb_mvp`` (the mbsyn bench built with the MVP) has its hold
  input tied low, so its stream can start before the MVP's restore ends,
  which E never allows. Its switch tests do not exercise the kept
  above-left record in E's order, which ``mvp/resume_*`` do.
- The memory unit holds a write behind the work-window reads of its bytes
  taken before it or in the same cycle, but a client that reads bytes
  before its own earlier write of them is answered is not held (rule O1 is
  kept by the clients). The throughput cost of a held write at the head of
  the write queue was not measured through ``make perf``.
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
  RAM, and reads the above row of the next macroblock position before its
  record arrives. The R stage takes 105 to 155 cycles a macroblock at the
  D side in the ``rstage/*`` tests. With the read ahead a context five
  macroblocks wide waits 0 cycles for its above row at 300 cycles a
  macroblock and 150-cycle responses, against 2,004 without it
  (``rstage/above_ahead``). In a picture two macroblocks wide the next
  record reads the bottom row of the one before it, so it still waits
  (549 cycles over 24 macroblocks), and an inter macroblock still waits
  for its own above read although only the corner it passes on needs it.
  The combinational path from ``pix_ready_i`` of D to the read address of
  the output copy was not timed.
- MC busy cycles per inter macroblock through ``hv_top`` (132.4 to 375.9,
  PROFILE mc busy) count the fill latency and the finished predictions
  held in ``hv_mc_out`` until R reads their 24 beats, because the streams
  of the top-level tests are bound by E at about 200 charged cycles a
  macroblock and each record reaches MC only once E has finished it. By
  a reading of the code, that figure cannot reach the budget of 64 with a
  fill miss in every macroblock unless motion is sent to MC ahead of the
  whole record. Interpolation (32 cycles for a bi-predicted 16x16) is not
  the limit there.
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
  the design's own records. The set index mixes line column bits with
  line row bits and the slot and context, so the rows of a wide or tall
  picture no longer meet in one set (0.476 on ``wide_cavlc`` and 0.482
  on ``tall_cavlc``, 0.608 and 0.686 before). A replay of the model's
  dumps through ``dv/mc/mc_traffic.py`` gives the same bytes as
  ``hv_top`` on every stream tried. ``hd_cabac`` replays at 0.919 against
  0.616 for a cache that never evicts, because its B picture reads again
  two references that are each about eight times the cache, and was not
  run through ``hv_top`` with the new index.
- The pixel store of ``hv_dbf`` (``hv_dbf_luma``, ``hv_dbf_chroma`` and
  the parked copy in ``hv_dbf_park``) is 10,752 bits of flip-flops and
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
  cycle of a job record. The window table holds a copy of the window
  bases and sizes and the slot stride for each of its five read ports, in
  ten 128x64 register files (81,920 bits for 10,752 bits of
  configuration), because a wrapper has one read port and the readers
  sit in four units that each read in their own cycles. The table of m
  and n values of ``hv_cabad`` (65,536 bits, in 32 tables of 128 words of
  16 bits) is a ROM that becomes logic. The E-to-R
  record FIFO (1,420 bits, 4 deep) takes 31 32x46 register files.
- The RAM wrappers assume that a macro returns the old word when one
  address is read and written in the same cycle, which the ASAP7 macros
  do not define. ``hv_mem`` needs every client to take its read
  responses without waiting for a write response, because a write also
  waits for the work-window reads of its bytes taken before it or in the
  same cycle. Its
  response buffer RAM of 4,128 bits is just over the macro threshold.
- The flip-flop array check of ``make synth`` groups flip-flops by
  register name, so an array whose flip-flops Yosys names after an output
  they drive can be missed.

Synthesis and layout

- The changes for timing and layout add cycles: two for a fill beat of
  ``hv_mc`` to reach its bank, three a macroblock for the boundary
  strengths of ``hv_mvp``, and two after each grant while E loads the
  frame window of its context. ``make perf`` was not run on this version,
  so the throughput effect was not measured. Through ``hv_top``,
  ``b_pyramid`` went from 316.5 to 320.8 cycles a macroblock with the
  ``hv_mc`` change alone.
- The window table of ``hv_regs`` (register-file copies for five read
  ports, and a copy of the frame window in E loaded at each grant) changes
  the architecture, and it was not given a separate design review.
- The split units pass long port lists through their top files, found by
  a scan for repeated code. They were not reworked.
- The hold repair of every layout buffers each input path by about the
  clock insertion delay, 8,596 hold buffers (11.8 percent of the area) in
  ``hv_sched``. The port delays refer to the clock at its port, while the
  neighbouring units receive it through the same tree, so the buffers
  stand for a margin that the assembled design would not need.

Testbenches and flow

- The NV12 check of the deblocking bench fails on the second and later
  pictures of a run, with or without the changes of this version, so
  NV12 runs of that bench use one picture. Its pair mode with
  ``b_pyramid_qcif`` at 400-cycle latency reaches its 5 million cycle
  watchdog on seeds 2 and 3. Neither was traced.
- The port order checks of the DRAM model take the context of a burst
  from the registered windows, so they cannot tell apart contexts that
  share a window. A reference read is checked against writes of the same
  slot that are outstanding at the port, and a write that has not yet
  been issued is found only when it lands between the picture's job
  record and its output record, or after the output record.
- The DRAM model takes the data of a read at its address handshake, so a
  write that overtakes a read never changes the data returned and shows
  only in the order checks.
- ``top/order_records_sw1`` and ``top/order_records_sw4`` pass on this
  version. The case they aim at, records of a context written while its
  macroblocks wait between E and R, was not produced with reference reads
  answered 4,000 or 12,000 cycles late.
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
  ``hv_picmgr_seq.sv`` (659 lines), ``hv_mvp.sv`` (645),
  ``hv_mbsyn_seq.sv`` (630) and ``hv_top.sv`` (602) are past the 600-line
  split guideline, and ``hv_bsfe_parse_sh.sv``, ``hv_mbsyn_mb.sv``,
  ``hv_bsfe_spw.sv``, ``hv_cabad.sv`` and ``hv_bsfe_parse_ps.sv`` are
  between 587 and 594. The tables and packages are exempt.
  ``hv_estage``, ``hv_rstage``, ``hv_intra``, ``hv_iqit``, ``hv_cabad``,
  ``hv_mbsyn_mb`` and ``hv_mc_cache_tags`` were split on this version.
- The E-stage testbench draws the ready patterns of its memory model, its
  output and its switch acknowledgement from one ``$urandom`` stream
  shared by several processes. Verilator evaluates those processes in an
  order that follows the design's structure, so a change of hierarchy
  alone moves the cycle counts of ``estage/*`` (its MEASURE lines and
  finish times) by up to about 1%. With a separate generator per call
  site, the split E stage gave the same cycle counts as before the split
  on 12 of the 19 ``estage/*`` tests (the two ``switch_ten`` tests and
  five others were not run that way).
- The synthesis figures of this version (section 3) come from ``make
  synth-UNIT`` runs on branches of the picture manager, bit reader and
  staged-list changes, on a machine at a load of 25 to 30. ``hv_mc`` was
  synthesized before its new set index, and ``hv_dbf``, ``hv_iqit``,
  ``hv_cabad``, ``hv_sched`` and ``hv_regs`` were not synthesized after
  the changes of this version. The MVP stages 16 entries per list, the
  most a frame slice can make active, so a non-conforming slice with more
  finds the entries past 16 invalid.
- The picture manager reads a context's DPB image of 400 bytes at every
  grant, a resume included, unless the table holds that context already
  or the context was enabled since its last store, and builds each
  reference list by one 16-cycle scan of the table per entry (about 80
  cycles for a three-reference P slice). A picture start takes 786 cycles
  on average without a switch and 838 after one (``top/picstart_alone``,
  ``top/picstart_switch``), most of it in the front end's dependent reads
  of the access unit, the PPS and the SPS.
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
- The full stress draw of ``top/stress_full_*`` found two faults, both
  fixed. With a budget that ran out during a restore, the end marker of
  the slice could free the slice parameter entry in D while the entry
  image was still being written into it (``a_write_busy`` of ``hv_sptab``
  in ``top/stress_full_1``), and image rows that arrive after a stop or
  drain are now dropped. The read ahead of the R stage could issue a
  second read for a record it had already taken when a long memory tail
  filled the record queue, and the beats of that read landed in the
  buffer of the next record of its slot, marked done (``a_ahead_owner``
  of ``hv_rstage_above`` in ``top/stress_full_2`` with a halt), and a
  taken record now keeps a skipped bit of its own. The draw also fired
  ``a_coef_wr_hold`` of ``hv_cabad_coef`` two cycles after a halt. A stop
  may withdraw a waiting coefficient write there, because the syntax
  decoder drops the open macroblock in the coefficient buffer in the same
  cycle, so the assertion now allows it, and no coefficient is lost. The
  halt of ``b_pyramid`` that stayed draining in the first run of
  ``top/stress_full_1`` drains on this version, with the drawn stop
  settings and with those of the first run, and its first cause was not
  found. The first runs took a context's stop settings from another
  context, because Verilator 5.052 shares a struct or string declared in
  a loop or task between concurrent forked copies, and that is fixed in
  the bench.
- The cover point ``cp_dbf_flush_other`` is not hit by the CI tests (0
  hits), which ``make coverage`` lists as a known miss without failing on
  it. The 28 cover properties in the RTL were all hit in this version's
  CI run.
- ``.ci/run`` on a fresh clone with an empty HOME on 8 cores passed in
  1,153 s on this version, with a layout and a synthesis running beside it
  at low priority. It was not timed on fewer cores.
  ``top/budget_bound_refs``, which passes again, takes 706 s of it. The longer top-level variants run in ``make regress``.
