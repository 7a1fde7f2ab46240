==============================================
Harpswell-VDEC Design Review
==============================================

1. Findings
===========

The architecture was reviewed against the requirements before design work,
by working concrete cases through it. Each finding below held for the plan
as it was, and the plan was fixed. The last column names the test or run
that covers the case, or says that it has none yet.

=====  ================================================  ========  ==========================================  ==============================
ID     Failing case                                      Severity  Fix                                         Covered by
=====  ================================================  ========  ==========================================  ==============================
R1     CABAC P slice, row ends on a macroblock with      High      Save record holds the previous macroblock   cabad/save, cabad/case_qp0, mbsyn/switch_cabac, estage/switch_cabac, rstage/switch, dbf/switch
       mb_qp_delta -2, switch and resume: the next                 in decoding order and each stage's left
       mb_qp_delta used the wrong context                          state
R2     Resume re-parsed the first slice as a new         High      In-progress picture record written at       top/slot_wait
       picture and allocated another slot                          picture start, restored on resume
R3     Eight timed-out slices leaked every slice         High      Allocate after header acceptance, every     bsfe/stop_basic, bsfe/drain_basic, dbf/streams_cavlc (every entry freed), top/contain_* (damaged streams next to clean ones), formal sptab (a held entry is free within 5 cycles of its grant when its holder frees it within 4)
       parameter entry, so all contexts stalled                    slice exit sends REC_END, E frees an
                                                                   entry that tagged no record
R4     Halt with fills outstanding discarded them and    High      Halt and disable are drains with an         mem/drain, sched/halt_disable, rstage/drain, top/halt_reenable, top/disable_reenable
       R waited forever, re-enable with old records                in-flight count per context
       in D checked them against new windows
R5     Four references in four slots: no slot for the    High      SPS accepted only with slots at least the   picmgr/limits
       next picture, never scheduled                               DPB size plus one
R6     Bank XOR moved slot 1's start into slot 0 and     High      XOR on the offset, base and stride aligned  sched/config (refusal), mem/random (XOR per burst inside the window), formal mem (a burst is accepted only inside its own context's window)
       the last slot past the window                               to the pattern block, check on the final
                                                                   address
R7     Latency job after a job that ended in debt        Medium    Idle-to-backlogged latency context may      sched/latency_debt, sched/latency_pair, formal sched (bounded wait with the latency class and debt rules)
       waited a whole round                                        preempt once, latency contexts share by
                                                                   round robin
R8     Switching only at row ends put a weight-1         Medium    Switch points every SWITCH_N macroblocks    sched/fairness (E-stage model)
       context 14% off its share at 1080p                          inside a row
R9     Single-beat fills needed 93 read bursts per       Medium    Column-by-column units, merged misses,      dbf/nv12 (strip bursts), top/bursts_* (bursts per macroblock, intra, P and B)
       bi-predicted macroblock, NV12 row writes 32                 NV12 gathered over 4-macroblock strips
       write bursts
S1     Hostile stream marks every picture as a           High      After marking, oldest short-term            picmgr/overflow, picmgr/limits, top/dpb_no_window, top/sps_refs
       reference with no sliding window, fills every               references removed beyond
       slot, and the job hangs outside the watchdog                max_num_ref_frames and the DPB size, SPS
                                                                   with max_num_ref_frames above the DPB size
                                                                   rejected
S2     Bumping ran only at picture start in E, but a     High      Marking and bumping at picture end, so the  picmgr/poc0 (bumping at picture end), sched/slot_wait
       context without a free slot was never granted               free-slot check before the grant is sound
       E
S3     Latency contexts posting short jobs reset their   High      Debt carried through idle, one debt-free    sched/latency_stream
       deficit at every idle period and starved the                interval per idle period, a waiting normal
       normal class                                                context gets an interval between them
S4     A 4 MB filler NAL gave no switch point, so a      High      Switch points at NAL boundaries and every   bsfe/filler, bsfe/stop_filler, top/filler_latency
       latency job waited far past its bound                       4096 bytes of skipped data
S5     Concealing a lost middle slice at job end let     High      A gap before a slice is concealed in        mbsyn/gap_cavlc, mbsyn/gap_cabac
       D pair above-row state with the wrong rows                  raster order before that slice
S6     Completion ring had no full condition, so         Medium    COMP_CI register, a job starts only with    sched/comp_full
       unread output records were overwritten                      room for its job record and 17 outputs
=====  ================================================  ========  ==========================================  ==============================

2. Review of the Pipeline Changes
=================================

The changes of this version to the pipeline were read against the
interface specification and the architecture: the overlapped R stage and
the queued syntax decoder with the CAVLC chaining in full, the cache sweep
beside the lookup in full, and the row-wide slice parameter table, the
freeing of a held slice end and the budget stop of the scheduler in part.
No finding corrupts data or holds a job in silicon. The findings and their
state are listed in the following table.

=====  ================================================  ========  ==========================================  ==============================
ID     Failing case                                      Severity  Fix                                         Covered by
=====  ================================================  ========  ==========================================  ==============================
P1     A single-list block multiplied the unwritten      Low       The first list is taken only for a          mc/weighted, top/weighted
       list-0 hold word by a weight of zero, which is              bi-predicted block
       unknown in a four-state or gate-level run
P2     The reset sweep of the cache tags keeps the       Low       Not fixed, listed in the known issues       None
       unknown sequence numbers of invalid lines, and
       the victim choice reads them, so a way can
       count as held until it is first written
P3     The sweep adds the context and slot of the        Medium    Not fixed, ``make synth-hv_mc`` was not     None
       offered window to ``win_ready_o`` and a key                 run on this version
       compare to the compare-stage forward chain,
       neither timed
=====  ================================================  ========  ==========================================  ==============================

3. Review of the Switch and Decode-Rate Changes
===============================================

The later changes to the pipeline were read against the interface
specification and the architecture, case by case: the save and restore
of every E unit at the same time over the tagged save port, with the
restore order and the pacing of the image, in full; the picture
manager's image read at every grant and the bit reader's registered take
in full; the CABAD handover in full for its new modules and in part for
the syntax decoder; the new set index of the reference cache and its
sweep module in full and the tag compare and victim choice in part; and
the above-row read ahead of the R stage in full for its own diff. The
cases worked include a stop in the first restore cycle, a stop between
the image allocation and the syntax decoder's restore, a stop with a save
write request shown but not taken, two units asking for the write side at
the end of a burst, an mvd x that fails after its mvd y has started, and
a read ahead replaced while in flight. No fault was found. Two checks
were not finished: that the history register of the CABAD still holds
the coded_block_flag at the end of every residual category when it is
handed to the next block, and that the above-row write of a finished
macroblock is in flight by the cycle its record leaves the R-stage queue.

The full stress draw of the top-level bench later found two faults in
these changes, in parts the reading above did not cover in full. They are
listed in the following table.

=====  ================================================  ========  ==========================================  ==============================
ID     Failing case                                      Severity  Fix                                         Covered by
=====  ================================================  ========  ==========================================  ==============================
P4     A budget that runs out during a restore lets the  High      Image rows that arrive after a stop or      top/stress_full_1
       slice's end marker free the parameter entry in              drain are not written to the table
       D while the image is still written into it
P5     With the record queue full behind a long memory   High      A taken record keeps a skipped bit of its   top/stress_full_2_halt
       tail, the above-row read ahead issues a second              own, and ``a_ahead_no_read`` checks it
       read for a taken record, whose beats land in
       the next record of its slot, marked done
=====  ================================================  ========  ==========================================  ==============================


4. Faults Found at the Ports
============================

Top-level tests written from the interface specification, with checks at
the AXI port, the registers and the completion ring only, found the faults
in the following table in the landed design. Each fix was made by the
designer of the unit and checked against the test that found the fault and
a test of the unit's own bench. The port order checks of the DRAM model
(records after their data writes, reference reads after the writes of
their slot, no read over an unanswered write, no write over an unanswered
read, no write over an unanswered write of another AXI ID) now run in
every top-level test.

=====  ================================================  ========  ==========================================  ==============================
ID     Failing case                                      Severity  Fix                                         Covered by
=====  ================================================  ========  ==========================================  ==============================
T1     Four contexts at SWITCH_N 1 with write            High      A restore waits while a row-end write-out   dbf/pair_row_end, top/order_writeout
       responses 600 cycles late: a restore rewrote the            of the left half is live, and
       store under a waiting row-end write-out, so a               ``a_live_left_stable`` checks the half
       slot got another context's pixels
T2     Records of a job written while its macroblock     High      Records in the E-to-R FIFO and the record   top/e2r_order, top/order_records_sw1, top/order_records_sw4
       records waited in the E-to-R FIFO, so records               E offers count as R's work of their
       preceded pixels                                             context
T3     A drain or an error response just before the      High      The memory unit drops a taken write only    mem_smoke/drain_writes, mem_smoke/halt_writes, top/order_record_disable, top/order_record_halt, top/order_record_slverr
       record write dropped the record, COMP_PI still              when it is outside its window
       counted it and ERROR got bit 9
T4     A drain after E ended a job left macroblocks      High      A drain marks an ended job as cut while R   top/drain_after_end, top/drain_after_end_halt, top/order_late_disable, top/order_late_halt
       unwritten under a record of status 0 or 1                   or D still hold its records
T5     A disable ended halted, a job was granted to a    High      A load error halts only an active           sched/drain_race, top/drain_idle_reads, top/drain_idle_reads_halt, top/order_idle, top/order_between_disable and top/order_between_halt (still failing, section 2 of the known issues)
       draining context, and a drained context read                context, the grant is withdrawn from a
       idle with reads in flight                                   draining context, the drain lasts until
                                                                   the context is quiet and the read-aheads
                                                                   forget it
T6     A B picture took co-located motion left from      High      Entries tagged by context and dropped when  mvp/b_slot_reuse, top/b_slot_reuse, top/col_drain, top/colocated_slot, top/colocated_restart
       the picture its list-1 slot held before                     their bytes are written again, and a read
                                                                   of a slot with open co-located writes
                                                                   waits
T7     A budget stop withdrew or changed offers of the   High      Stop exits in every front-end state         top/budget_sweep, top/budget_three, top/front_stop_trio
       front end, another context's next job then                  without a withdrawn offer, a dropped
       failed, and a stop in a picture start overshot              slice start, and parameter-set operations
       its budget by about 800 cycles                              that keep their context
T8     A write of the block's own above-row state        High      A write waits until every earlier           mem_smoke/write_after_read, top/order_overtake, the write-over-read check of every top-level test
       overtook an earlier read of the same address                work-window read of its bytes has returned
T9     An undefined SPS or PPS was judged by the bytes   High      The ids stored since the enable are kept    top/undef_pps_fill, top/undef_sps, top/undef_sps_fill, top/sps_unsupported_ones, top/undefined_pps_ones
       of the work window                                          on chip for each context
T10    Small QUANTUM values left E idle at switch        Medium    E is never left idle at a switch point,     top/small_quantum_1, top/small_quantum_0_alone, top/arb_quantum_1, top/arb_quantum_2, top/arb_quantum_0, top/arb_quantum_0_alone, formal sched
       points, and short jobs lost their credit                    a holder that leaves with credit is owed,   (shares with jobs shorter than the credit still failing: top/shares, top/arb_shares)
                                                                   and dry passes double their credit
T11    Legal streams refused (mvd past 8191 quarter      Medium    The mvd range of the Recommendation, POC    mbsyn/mvd_wide_cavlc, mbsyn/mvd_wide_cabac, top/wide_mvd_cavlc, top/wide_mvd_cabac, bsfe/cycle_long, top/poc_cycle_255, top/poc1_cycle255, top/missing_tail, top/conceal_p_tail_dropped
       samples, POC cycles past 56 entries) and a                  cycle tables in their own work-window
       concealed picture tail not marked damaged                   area, the damaged flag from the picture's
                                                                   coverage
T12    After a job stopped before its first              Medium    Not fixed, listed in the known issues       top/front_stop_trio
       macroblock, the next job conceals that picture
       in its slot and reads the slot as reference
       while the concealment's writes are unanswered
T13    A timed-out job passed its budget by up to 712    High      Spare E-to-R entries take the last records  top/budget_bound_refs, top/budget_bound_slices, top/budget_bound_slices_three, top/budget_sweep, estage/stop_r_held, top/front_stop_trio
       charged cycles while R waited for slow reference            of a stopped job, the picture end is held
       reads or a slice waited for the syntax decoder              for the picture manager, and the next
                                                                   grant waits uncharged for the MVP's
                                                                   memory work
T14    A stop during a restore waited for the restore    High      The open restores are abandoned, their      estage/stop_restore, estage/stop_restore_held, top/restore_stop, top/budget_three
       reads, up to 3,073 charged cycles past the                  late beats dropped at the save port, and
       budget with slow memory                                     the job ends from counters and front-end
                                                                   state kept on chip
T15    A concealed gap lost its damaged mark when the    Medium    The error state of the open slice is part   mbsyn/gap_switch, mbsyn/gap_switch_cabac, top/gap_cavlc_sw1_s1, top/gap_cabac_sw2_s2
       context was switched out before the next slice              of the syntax decoder's save record
       ended
T16    A NAL unit cut inside its slice header gave       Low       An element that needs the stop bit or a     bsfe/cut_header, bsfe/cut_psets, top/hdr_cut_early_cavlc, top/hdr_cut_tail_cabac, top/hdr_cut_bytes_cavlc, top/pps_cut_cavlc
       HEADER alone or TRUNCATED alone                             bit after it is a truncation
T17    A macroblock written at its slice end was         High      The second write-out waits until every      dbf/slice_edge_rewrite, top/gap_cavlc_sw2_s3
       written again after its edge filter, and the                write of its context is answered
       unfiltered copy could land last
T18    A budget stop waited for unit steps that depend   High      Under a stop the MVP issues no read and     top/stop_colocated_cavlc, top/stop_colocated_cabac, top/stop_save_three, top/stop_slices_cabac_three, top/front_stop_trio, mvp/stop_col_spatial, estage/stop_save_held, estage/stop_cabad_init
       on the memory: direct macroblocks of a B picture            conceals a direct macroblock whose
       waiting for co-located reads 1,090 cycles late              co-located entry is missing (its picture
       (up to 3,622 charged cycles past the budget), a             is damaged), the save port takes every
       switch save waiting for its write response (304)            request of a unit at once after a quit,
       and a CABAC slice start (125)                               ``ST_SAVE`` exits at a stop, and the
                                                                   CABAD's context initialization stops
T19    The errors of a stopped job's picture end         Medium    The holder reports the errors of a          top/stop_marking_refs1, top/stop_marking_refs2, estage/stop_late_err
       reached neither its job record nor ERROR, so a              dropped picture-end answer on a late error
       marking that removed a reference left no ERROR              port, and the scheduler adds them to the
       bit 11                                                      pending record
T20    In pictures 1 to 3 macroblocks wide, two writes   High      The memory unit issues a write burst only   mem/write_after_write, top/waw_one_cavlc, top/waw_three_sw1, top/waw_three_cabac_sw2, the write-order check of every top-level test
       of one column's entropy above-row state were                when no unanswered burst shares a 16-byte
       unanswered at once under different AXI IDs. A               beat with it, whatever its ID
       memory that landed the older one last made a
       clean CABAC stream fail with SKIP_RUN after a
       switch
T21    Four contexts weighted 4:2:1:1 with 3x2 P jobs    High      A context starts its next job from a        top/jobs_shares_1m, top/shares, top/jobs_shares (80,074 cycles still failing, section 2 of the known issues)
       shorter than the credit got 21.3, 26.0, 24.5                descriptor read ahead while the record of
       and 28.1 percent of STAT_CYC, because a context             the job before is pending, and a holder
       ending a job with credit gave E away until its              that ends a job with credit keeps E for
       record was written                                          its next job
T22    With the next job started ahead, its direct       High      The MVP's frame-store reads of a context    the slot-order check of top/b_spatial, top/b_pyramid, top/b_explicit, top/b_edges, top/col_drain, top/stop_colocated_cavlc; top/stop_marking_refs2
       macroblocks read the co-located motion of the               wait for the fence of the job before, and
       slot that the job before was still writing, and             a late error goes to the job that E ran
       a stopped job's late error went into the record             last
       of the job before it
T23    A job-end marker that found both of its places    High      The scheduler starts no job of a context    sched/mark_wait, a_mark_first and a_start_quiet of hv_sched in every top-level test (no top-level test reaches the case, section 4 of the known issues)
       in the E-to-R buffer taken let its context's                while its marker waits outside the buffer,
       next job start, so that job's records passed the            and fence_wait_o covers that wait
       head hold, and a P picture read its reference
       before the IDR picture's pixel writes were
       answered
T24    A job end waited for a marker place, which frees  Medium    Waiting markers queue in job-end order,     a_mark_once and a_mark_room of hv_sched_fence in every top-level test (no test reaches the case)
       only behind another job's fence, so a stopped               one row per context
       job's result could wait for write responses
T25    A stop met direct macroblocks waiting for co-     High      A direct macroblock cut short by a stop is  top/stop_direct_cabac_spatial, top/stop_direct_cavlc_temporal, top/stop_colocated_2x2, top/stop_colocated_cavlc_temporal, mvp/stop_col_temporal_cut, mvp/stop_col_spatial_cut, mvp/stop_col_skip_cut
       located reads 1,195 cycles late. They took intra            concealed and marks its picture, and the
       co-located data, or the entry of another                    lookup keeps its own address
       macroblock, and the picture was output as not
       damaged with 663 samples wrong
T26    A job record was written about 1,500 cycles       High      E counts its open writes per context of     top/fence_colocated, estage/write_busy, the record-order check of every top-level test
       before the job's co-located motion writes were              the request, and a context's next job and
       answered, because E's busy went to the context              its record wait for them
       that held E
T27    A budget stop during a parameter-set store        High      The job ends at once and the store          top/ps_stop_5x3, estage/stop_ps_store
       waited for the memory unit to take the store's              finishes in the background, and a later
       beats, 386 charged cycles past the budget                   SPS or PPS waits for the table buffer
T28    A read and a write of one above-row column taken  High      The MVP compares the write taken in the     mem_smoke/read_write_same_cycle, mvp/above_meet
       in the same cycle were not ordered, in the MVP              read's cycle, and the memory unit holds a
       and in the memory unit                                      write behind a read of its bytes taken in
                                                                   the same cycle
T29    A CABAC slice cut inside a macroblock withdrew    Low       The request assertions allow the drop of a  top/conceal_p_trunc_res_cabac
       the syntax decoder's waiting CABAD request,                 failed macroblock
       which its assertions did not allow
=====  ================================================  ========  ==========================================  ==============================

Rows T23 to T29 come from a later report of faults in the job order and
stop paths, each given with its input and a trace of one run. T24 was found
while the mend of T23 was read. The mends of T23 to T27 change the
architecture (the job-end marker queue, E's write count per context and the
background store of a stopped job), and they did not get a separate review
by reviewers outside the work.
