==============================================
Harpswell-VDEC Test Plan
==============================================

1. Approach
===========

Expected values come from models written from the specifications, never
from the design: the Python model of the H.264 Recommendation in
``dv/model``, ffmpeg's decode of the ffmpeg-made streams, and the
transaction-level model of contexts, scheduling, windows and records in
``dv/common``. Unit testbenches cover the hardest units. Top-level tests
decode streams through ``hv_top`` against the AXI4 DRAM model, which has
random latency, backpressure on every channel, out-of-order responses
across IDs and a window checker. In the top-level bench the checker learns
the issuing context of every burst from a monitor on the client request
ports of ``hv_mem``, whose requests carry the context and the window, and
each beat must match a request that lies inside the window it names and
allows its direction. A burst of one context inside another context's
window therefore fails. Every testbench runs from a random initial state
with assertions on and fixed seeds, and fails on its own cycle watchdog.

The hostile streams of the top-level tests (``dv/tests/cases/top``) are
written by ``dv/gen/make_top_streams.py`` with the model's bitstream writer.
Their expected values come from the model with two rules of the
Harpswell-VDEC Interface Specification added, the SPS limit on
max_num_ref_frames (section 4.6) and the removal of the oldest short-term
references beyond it after marking (section 9.1), and ffmpeg's decode
matches the model's pictures wherever the rules change no picture.

The streams of the stream-handling, budget and arbitration tests
(``dv/tests/cases/streams``) are written by ``dv/gen/make_stream_cases.py``
with the same writer and model. Two rules are added there for the expected
values. An SPS with qpprime_y_zero_transform_bypass_flag 1 is dropped with
ERROR bit 4 (section 9.1), which the model does not do, and the model's mvd
check is widened from -8192..8191 to -16384..16383 quarter samples, the
range that two legal horizontal vectors give (H.264 Recommendation, Table
A-1), because the model refuses the larger mvd as the design does.

The streams of the budget stop tests (``dv/tests/cases/stop``) are written
by ``dv/gen/make_stop_streams.py`` with the same writer, and their expected
values come from the model with the two rules of the hostile streams.

The concealment streams (``dv/tests/cases/conceal``) are ffmpeg streams
damaged at one slice data element by ``dv/gen/make_conceal_streams.py``.
Their expected values come from the model, and the generator checks each
concealed macroblock of the model's decode against the co-located
macroblock of ffmpeg's decode of the clean stream, in the reference
picture that the concealment rule of the interface specification names.

The slice streams (``dv/tests/cases/slice``) are written by
``dv/gen/make_slice_streams.py`` from the multi-slice ffmpeg streams
``slices`` and ``slices_cabac``. One slice of a picture has bits flipped or
is cut short at a position drawn from a fixed seed, or the first slice of
the first picture is dropped. Their expected values come from the model.
The generator accepts a damaged stream only when the model conceals part of
the damaged slice, decodes every later slice of the picture and reports an
error in the job, and a cut-down stream only when its first picture starts
after a gap.

The top-level checks have two limits. The issuer check tells contexts
apart by address, so the tests give every context its own windows. The
filler test stops once the latency job has ended, because parsing the
whole 4 MB filler NAL takes several million cycles. Its bound takes the
row of the preempted stream as the longest time the filler context held
the entropy stage between two switch points before the doorbell, which is
the time the design takes to skip 4096 bytes.

MC read traffic is measured in the top-level bench against a decoder
without a cache. Every partition, or sub-macroblock partition, and list of
every inter macroblock in the model's macroblock file is fetched as one
window: the partition grown by 2 luma samples left and above and 3 right
and below on each axis where the vector has a fractional part, and by one
chroma sample right and below where the chroma vector has one, clamped to
the picture. Direct blocks count at the size the model gives them. A
window is counted in 16-byte beats of the tiled frame slot, which are 8x2
luma units and, in chroma, the two 4x1 CbCr units of rows 2k and 2k+1 of
one column. A copy-concealed macroblock counts as one 16x16 window at
vector 0. The ratio is the bytes of every RD_MC request that ``hv_mem``
accepts over that sum, and the MC cycles per macroblock are the cycles in
which ``hv_mc`` reports the context busy over the model's inter
macroblocks. The figure is printed only when the macroblock file covers
every decoded picture, so the ``top/mc_traffic_*`` tests decode only the
pictures that their stream's file holds.

Every top-level test checks the MC read traffic of each context that
decodes a whole P or B stream against the limit of 0.60 and fails above
it. The ``top/mc_traffic_*`` and ``top/b_pyramid_wide*`` tests give
``+traffic_check``, so the first pictures that they decode are checked as
well, and they fail when no figure could be taken. A context that decodes
only the first pictures of a stream in another test, or whose jobs the
model ends with an error or a concealed macroblock, prints its figure as a
PROFILE line without a limit. The first P picture after an I picture reads
nearly all of its reference once, so a figure over a few pictures is not
the stream's figure. The cycles per macroblock of each context, the bursts
per macroblock outside ``top/bursts_*`` and the MC busy cycles per inter
macroblock are printed as PROFILE lines without a target, because these
tests are not the measure of their targets. Throughput is measured over
the conforming set (section 3), the bursts by ``top/bursts_*`` and the MC
budget by the ``mc`` unit bench.

A stress run prints its draw in STRESS lines. The seed alone
replays it (``+stress_seed``), and ``+keep`` takes a mask of the drawn
contexts to run, so that a failure can be reduced without changing the
rest of the draw.

The full stress draw (``+full``) takes three to eight contexts, and a
quarter of them decode a damaged stream (the concealment, slice and error
streams). A context may also get a budget of 40 to 400 charged cycles a
macroblock, a halt, a disable or a halt followed by a disable in mid-job, or
software that holds its output slots and releases them in random order at
random times, with releases of slot numbers beyond SLOTS in between. Up to
4 percent of the memory bursts wait up to 6,000 cycles longer than the
drawn latency. Progress is checked in grants. While a context has a posted
job and software holds none of its slots, the grants to other contexts are
counted, less one grant per context for each pointer pass that the debt of
its last hold needs, with that debt taken as twice the hold. The count
must stay within 4N\ :sup:`2` + 8N for N contexts, the bound proved for the
arbiter (section 5). The runs also end on the cycle watchdog.

The column *Bench* names the test as ``bench/test`` in ``dv/*/tests.txt``.
A case whose bench does not exist yet is marked *planned*.

2. Cases
========

2.1 Memory and control
----------------------

The memory, scheduling and register cases are listed in the following table.

=================================================================  =======================
Case                                                               Bench
=================================================================  =======================
Every request completes once to its client with correct data       mem/random
Windows enforced on the final address, reads as zeros, writes      mem/window
dropped, the context reported
4 KB splitting, outstanding limits                                 mem/random
Drain of a halting context with reads and writes in flight         mem/drain
Reset in mid-traffic, a request in the first cycle after reset     mem/reset
Writes taken before a drain, or before a window error halts the    mem_smoke/drain_writes,
context, land without an error response, the completion writer's   mem_smoke/halt_writes
included
A work-window read is answered with the data from before a write   mem_smoke/write_after_read
of the same bytes taken after it, for six client pairs
A work-window read and a write of the same bytes taken in one      mem_smoke/read_write_same_cycle
cycle with the read answered 300 cycles late, for six client
pairs. The write reaches the port after the read's last beat,
and the read returns the data from before the write
Two overlapping writes of different IDs with the first response    mem/write_after_write
held, from one client, from two clients meeting through the bank
XOR and over one burst of four: the second is issued only after
the first is answered, and 13 one-beat writes of one block issue
on back-to-back cycles
Fairness of four contexts weighted 4:2:1:1 over 1 million cycles   sched/fairness
The same with 8-macroblock jobs, each waiting up to 3,000 cycles    sched/fairness_short
for its job record
The same with two 120-macroblock rows against two streams of       sched/fairness_mixed,
16-macroblock jobs, and with SWITCH_N 0, where each share may      sched/fairness_mixed_sw0
also be off by one row of its own
The same through ``hv_top`` with 64x64 P jobs shorter than the     top/shares
credit, over the cycles in which every context is backlogged
Every job ends and E answers every switch point of a context       top/small_quantum_1,
that can run within 8 cycles, two contexts at QUANTUM 1, one       top/small_quantum_0_alone,
alone and four at QUANTUM 0                                        top/small_quantum_0_four
Latency-class start within one row plus 3,000 cycles               sched/latency_bound
The same with three NAL switch points in front of every first      sched/latency_headers
macroblock
Latency doorbell after a job that ended in debt                    sched/latency_debt
Two latency contexts posting together                              sched/latency_pair
Latency contexts posting short jobs back to back against a         sched/latency_stream
backlogged normal context (second review S3)
Halt and disable with traffic in flight, reconfigure, re-enable    sched/halt_disable
Disable or halt as the second job's descriptor read is issued,     sched/drain_race
or while its grant waits for E: idle after a disable, DESC_CI
at the first job not started, no job started after the drain
Budgets that run out while E saves the job after a yield, each     sched/watchdog_save
job ended within 100 charged cycles of its budget
Budgets swept over the last cycles of a job, status 2 exactly      sched/watchdog_end
when the record's charged cycles pass the budget
Memory error after a clean job end while its writes are open:      sched/late_error
status 4 with the error bit, the context halts
Misaligned frame-store base or slot stride refused (R6)            sched/config
Configuration write while not idle ignored with ERR_CONFIG         sched/config
Completion ring full: no job starts until COMP_CI makes room (S6)  sched/comp_full
Records only after data writes have their responses                sched/irq_stats
Statistics cleared by a read and not by a write, STAT_CYC_HI       sched/irq_stats
from its holding register, no count lost to reads while jobs
complete
Register access in the first cycle after reset                     sched/config
=================================================================  =======================

2.2 Entropy stage
-----------------

The entropy-stage cases are listed in the following table.

=================================================================  =======================
Case                                                               Bench
=================================================================  =======================
Parameter sets and slice headers of every stream                   bsfe/real_*
Emulation prevention across a prefetch boundary                    bsfe/streams
Emulation-prevention bytes at every offset of a beat, in CABAC     bsfe/ep_align,
and CAVLC slices, also with switches                               bsfe/ep_align_switch
Slice data of at least 16 bits a cycle with a fixed memory         bsfe/rate_dense,
latency of 150 cycles, CABAC and CAVLC, also with dense            bsfe/ep_align_rate,
prevention bytes                                                   bsfe/rate_dense_cavlc,
                                                                   bsfe/ep_align_rate_cavlc
Skipped NAL data of at least 16 raw bits a cycle with a memory     bsfe/rate_skip
latency of 150 cycles
Exp-Golomb of 31 and 32 leading zeros                              bsfe/expg
Slice headers cut inside a ue(v), se(v), u(n) and flag element     bsfe/cut_header
and in their last bit, in CAVLC and CABAC slices, each with
ERROR bits 0 and 4 alone
Parameter sets cut inside an element, dropped with ERROR bit 4     bsfe/cut_psets
alone
SPSs with POC type 1 cycles of 255 entries beside sequence         bsfe/cycle_long
scaling lists and without them, of 57 and of 130 entries, every
record field and running sum in the work window
Filler NAL of many KB gives SP_BYTES switch points (S4)            bsfe/filler
POC types 0, 1 and 2, frame_num gap, MMCO with long-term refs      picmgr/poc*, gap, longterm
Non-existing frames in B lists: left out with POC type 0, placed   picmgr/gap_b0, gap_b2,
by their own POC with types 1 and 2, after gaps longer than the    gap_b1
DPB and across the frame_num wrap
References filling every slot end within budget (S1)               picmgr/overflow
Bumping at picture end with no free slot before the grant (S2)     picmgr/poc0, sched/slot_wait
Concealment source with the lists of every slice: the newest       picmgr/*
reference frame still marked, or none
The newer of two long-term frames stays the concealment source     picmgr/age_wrap
after 65,600 non-reference pictures are stored behind them
CAVLC tables, level escapes, total_zeros, run_before, chroma DC    cavlc/tables
Blocks cut short by the end of their NAL unit, answered as a       cavlc/cut
truncation when they run past it
Syntax elements of every CABAC stream against the model            cabad/case_*
Save and restore after every macroblock, after I_PCM, after a      cabad/save
nonzero mb_qp_delta (R1)
CABAC slices ending in cabac_zero_words                            cabad/zero_words
Bins per cycle on a residual-heavy intra stream                    cabad/rate_qp0
Macroblock records of every stream against the model               mbsyn/*
Every B mb_type and sub_mb_type, ref_idx of both lists in te()     mbsyn/b_syntax,
and ue(), in CAVLC and CABAC                                       b_syntax_cabac
CABAC context increments of B elements from both lists'            mbsyn/b_syntax_cabac,
neighbours, B_Skip and B_Direct_16x16 neighbours as absent         b_spatial, b_pyramid
B records with a switch at every switch point                      mbsyn/switch_b_*
Rest of a slice concealed after an error, picture completed        mbsyn/errors_cavlc,
                                                                   top/corrupt_alone
Picture tail concealed at the next picture or the job end,         mbsyn/tail_*
with MISSING_MB
Horizontal mvd of 16383 and -16383 quarter samples in CAVLC and    mbsyn/mvd_wide_cavlc,
CABAC, with the CABAC context increments of the zero mvd below     mvd_wide_cabac
them
Motion vectors, reference slots and BS against the model           mvp/*
B prediction of both lists with the 16x8 and 8x16 rules, direct    mvp/b_spatial
modes, implicit weights and B boundary strengths against the
model's records (also mvp/b_explicit, b_pyramid, b_pyramid_qcif)
Temporal direct with an intra co-located block                     mvp/b_temporal
Temporal direct from a slot whose earlier picture an earlier B     mvp/b_slot_reuse
picture read as its co-located picture, now holding an intra
picture
Vectors far outside opposite picture corners reached by mvd past   mvp/mvd_wide_cavlc,
8191 quarter samples                                               mvd_wide_cabac
Spatial direct colZeroFlag with a long-term and a short-term       mvp/b_long_term
RefPicList1[0]
Temporal direct with a long-term list 0 picture, implicit          mvp/b_edges
weights falling back to 32 for long-term pictures and for a
DistScaleFactor out of range
P_Skip beside an intra neighbour and beside one with reference     mvp/pskip_nb
index 1 and zero motion
Copy source of concealed macroblocks: RefPicList0[0], the DPB's    mvp/conceal_l0
most recent reference or a fill (also mvp/conceal_dpb)
Copy source of the model's concealed macroblocks: RefPicList0[0]   mvp/conceal_slices,
of the slice before a later slice that fails at its first          resume_conceal_slices
macroblock, the DPB's most recent reference for a picture that
starts concealed, also with a save and restore every second
macroblock
Lists of the next slice sent before the first macroblock of the    mvp/early_b_pyramid,
slice before it, each slice predicted from its own lists, also     early_conceal
with concealed macroblocks
Neighbour records of the window after a save and resume before     mvp/resume_cabac_p,
every macroblock (every third in resume_mv_far), with the window   resume_b_pyramid,
of the resumed macroblock taken before the switch and the stream   resume_mv_far
restarted before the MVP's restore, against the model's records
The same in B pictures with a switch every 1 to 10 macroblocks,    mvp/resume_qcif_*,
hold and restore request kept up through the MVP's restore_done    resume_pyramid_*,
cycle as E keeps them, and with half of the switches made before   resume_explicit_2,
the window of the resumed macroblock is taken                      resume_edges_5,
                                                                   resume_syntax_5,
                                                                   resume_untaken_*
A stop while a B macroblock waits for a co-located read or an      mvp/stop_col_spatial,
above read 1,000 cycles late: every held record leaves without     stop_col_temporal,
the read, within 64 cycles, and the pictures decoded after it      stop_above_spatial,
match the model. Under the stop each record up to the first        stop_above_temporal,
macroblock cut short is the model's, the cut one is concealed      stop_col_*_cut
with ``col_cut_o`` raised, and no direct macroblock takes the
co-located entry of another one. The cut tests stop 20 cycles
into the wait of a temporal direct, a spatial direct and a B_Skip
macroblock whose co-located motion is not intra
A slice that starts inside a row while the MVP holds the last      mvp/above_meet
macroblock of the slice before: R releases that macroblock in the
cycle in which the above row could read the above-left record of
the new slice, in the column the MVP then writes. No read of a
column fires in the cycle its write is taken, no above read is
issued before the response of a write of its bytes, and no above
write is issued while a read of its bytes is out
Records with a switch at every switch point equal the unswitched   estage/switch_cabac
records (R1, R2)
Ten contexts switched out in mid-slice, more than the table has    estage/switch_ten
entries, each entry image equal to the saved one after a resume
Gap before a slice concealed in raster order and reported with     mbsyn/gap_cavlc,
MISSING_MB (S5)                                                    gap_cabac
Gap reported at the end of the slice after it with a save and      mbsyn/gap_switch,
restore after every macroblock in between, for a gap concealed     gap_switch_first,
from a held slice end and at a picture start                       gap_switch_cabac
First slice of a new job not at macroblock 0, on the frame slot    mbsyn/job_alias,
and POC of the picture that the last job completed                 job_alias_cabac
Context switched out while the syntax decoder holds a slice end,   estage/abandon_held,
never resumed: every slice parameter entry is free afterwards      abandon_held_cavlc
A stop at each step of a switch (before and at the yield, the      estage/stop_phases
marker, each unit's save, the wait for write responses and the
end marker), also with a slice end held, with write responses 400
cycles late: a timeout within 100 cycles, every entry freed, no
grant while a save write is in flight, and the same access unit
decoded again as a new job equal to the model
A stop while each unit restores, with write responses 400 cycles   estage/stop_restore
late: a timeout within 100 cycles with the job's counts, every
entry freed, and the access unit decoded again as a new job
The same with the save-port read beats held for 2,000 cycles from  estage/stop_restore_held
the stop, so that the job ends without its record reads
A stop while the E-to-R buffer holds 8 records and the MVP offers   estage/stop_r_held
one more, with R taking no record until 2,000 cycles after the
stop: a timeout within 100 cycles with the job's counts
A stop while the save write of each unit (front end, entry image,  estage/stop_save_held
syntax decoder in ``ST_SAVE``, MVP, CABAD) waits at the memory
port, which takes each save write request 400 cycles after it is
shown: a timeout within 100 cycles, no grant while a save write
is in flight, and every write answered
A stop while the CABAD initializes its contexts in a restore and   estage/stop_cabad_init
in a slice start: a timeout within 100 cycles, and no
initialization running at the job result
Two contexts taking turns, with the picture manager's stores       estage/stop_end_held
taken 600 cycles after they are shown: a stop while the picture
manager stores a picture start, then a stop of the other context
in its resume while the holder still has the first picture end,
each a timeout within 100 cycles with its late error reported
Two contexts, with the front end's parameter-set store requests    estage/stop_ps_store
taken 400 cycles after they are shown: a stop in ``T_STORE`` of
each, the second after its SPS waited for the beats of the first
store, each a timeout within 100 cycles with its context busy,
and the access unit decoded again
A stop at each step of a switch, with the picture manager's        estage/stop_late_err
answer to every dropped picture end carrying ERROR bit 11 (set by
the bench): one late error report with bit 11 for each dropped
answer, each for a context that E reports busy and whose job was
stopped
Cycle split of the syntax decoder per macroblock, CABAD bins per   estage/* (MEASURE lines)
cycle and E hold time, printed with every E-stage test
=================================================================  =======================

2.3 Reconstruction and deblocking
---------------------------------

The reconstruction and deblocking cases are listed in the following table.

=================================================================  =======================
Case                                                               Bench
=================================================================  =======================
FIFO over the macro threshold against a queue model, cycle for      fifo/*
cycle, with random rates, full and empty phases and flushes
Dequantization and inverse transforms against the model            iqit/stream_*
IQ/IT jobs offered within two cycles of a reset of the unit         iqit/reset_early
Intra prediction of every mode against the model                   intra/stream_*
Reconstructed pixels with a switch after every macroblock          rstage/switch
Deblocked picture of every I stream against the model, random      dbf/streams
latency and backpressure
Deblocked picture with a switch after every macroblock             dbf/switch
Two contexts with a switch after every macroblock and writes       dbf/pair_row_end
answered 400 cycles late two at a time: a restore never changes
the macroblock of a row-end write-out
A macroblock written at a slice end in mid-row is written again    dbf/slice_edge_rewrite
only after its first write-out is answered, write bursts landing
in memory in any order
NV12 copy of a cropped picture                                     dbf/nv12
NV12 copy with a left crop of 22 pixels                            dbf/nv12_crop
Job cut in mid-row with 400-cycle write responses: every write     dbf/end_mid_row
answered and the held macroblock written once D reads as idle
Cycles a macroblock against the budget of 96 with 150-cycle        dbf/budget_*
responses and 16 writes in flight, with and without the NV12 copy
The same with 400-cycle responses, printed without a target        dbf/latency400_*
Motion compensation against the model, motion vectors far          mc/mv_far
outside all four corners
Reference-cache aliasing across a context switch                   mc/two_ctx_alias
A context reads busy while a record of it is inside hv_mc          mc/busy_hold
The same with one record inside at a time and fills of up to 400    mc/busy_serial
cycles, so that windows reach interpolation one by one and every
stage alone must hold its context busy
A record whose last window is one 4x4 block with a fill of its     mc/busy_lone
own, one record inside at a time and fills returned in request
order 40 cycles apart, so that the block is alone in the first
interpolation stage (the bench fails when that never happens)
An intra record that starts a picture in a reused slot, with the   mc/first_intra_free
slot in its slice parameter entry moved once the record is taken,
as a new slice in a freed entry would, and the next picture
predicted from that slot
B-pyramid vectors at a fixed fill latency of 150 cycles, with the   mc/b_pyramid_lat150
cycles between predictions printed
A slot reused while fills of 300 to 500 cycles are in flight and   mc/inv_behind
a second context decodes alongside (the bench fails unless
an invalidation waited for fills and its sweep cleared a held
line)
A context drained while its windows wait for fills of 300 to 500    mc/drain_long
cycles, the other context going on
A slot reused while fills of 300 to 500 cycles are in flight and   mc/sweep_beside
a second context decodes alongside (the bench fails unless beats
passed the select during a sweep, a sweep word took the select
write of its read cycle and a compare word lost a swept line)
Motion compensation of a 48x2304 picture over three pictures and   mc/tall_cavlc,
of a 4096x48 picture over two, which reach line row bit 10 and     mc/wide_cavlc
line column bit 8 of the set index and tag
=================================================================  =======================

2.4 Top level
-------------

The top-level cases are listed in the following table.

=================================================================  =======================
Case                                                               Bench
=================================================================  =======================
Reset in mid-decode, a register access in the first cycle after    top/reset_mid_decode
reset, then a clean decode
Reset, identification, configuration read-back, misaligned         top/reg_smoke
enable refused
I and P streams decoded bit-exact in display order                 top/cavlc_i and others
Every P stream of the test set through motion compensation,        top/cavlc_p and others
bit-exact in display order
Every stream of the test set with B pictures, bit-exact in         top/b_spatial and
display order                                                      others
Copy concealment through motion compensation (the top-level case   mc/conceal_copy,
fails on the damaged flag of the output records)                   top/errors_cavlc_alone
Three P contexts with equal slots and line coordinates, a switch   top/mc_alias_sw1
at every switch point
Two contexts with equal slots and line coordinates decoding        top/mc_pair_b,
different B streams, a switch at every switch point                top/mc_pair_qcif
B pyramid 1280 pixels wide (1280x128, CABAC), bit-exact against    top/b_pyramid_wide
ffmpeg's decode
MC read bytes against an uncached fetch of every partition         top/mc_traffic_*,
window, with partitions and vectors from the model, printed as     top/b_pyramid_wide
MEASURE mc traffic and checked against 0.60 in every test
Several contexts at once with a switch at every switch point       top/multi_cavlc
A context whose window is too small halts, the others stay         top/window_halt
bit-exact
Repeated watchdog expiries, halts and dropped slices, then a       top/corrupt
clean stream in another context (R3)
Issuer of every burst inside its own windows, in every top test    top/*
One context decodes a stream with bit flips, a cut, inserted or    top/contain_*
deleted bytes on fixed seeds next to three clean contexts, in
CAVLC and CABAC. Its jobs end within their budget without a halt
or a request outside its windows, the others stay bit-exact
Every picture a reference with MMCO end only (S1)                  top/dpb_no_window
SPS with max_num_ref_frames above the DPB size fails its job, the  top/sps_refs
next job decodes on the unchanged DPB (S1)
P and B pictures of four slices, one slice of each naming a PPS    top/undef_pps_fill,
that the stream never defines, over a work window filled with      top/undef_pps_fill_5a,
0xFF bytes, with 0x5A bytes and as left by the DRAM model: the     top/undef_pps
slice is concealed with ERROR bit 4 and the job completes with
status 1
A fresh context whose first SPS is 4:2:2, so its IDR slice names   top/undef_sps_fill,
an undefined SPS, then SPSs of 10-bit luma, of transform bypass    top/undef_sps
and of field coding dropped while their slices decode on the SPS
stored before, and a slice cut inside its header (ERROR bits 0
and 4), also over a work window of 0xFF bytes
POC type 1 with 255 cycle entries, without and with sequence       top/poc1_cycle255,
scaling lists (the second over a work window of 0xFF bytes),       top/poc1_cycle255_lists
frame_num gaps to cycle entries 199 and 253 and a wrap into the
second cycle
Latency job posted during a 4 MB filler NAL starts within one row  top/filler_latency
plus 3,000 cycles (S4)
Four contexts weighted 1, 3, 7 and 15 with SWITCH_N 1 and a        top/multi4_intra,
quantum of 32 cycles, so the holder changes at every switch        top/multi4_p,
point, and with a quantum of 2048                                  top/multi4_intra_q2048
Slot released while a picture waits for it, with a switch at       top/slot_wait
every macroblock (R2)
Halt or disable with traffic in flight, then reconfiguration and   top/halt_reenable,
re-enable at once, the neighbours bit-exact (R4)                   top/disable_reenable
Disable of a fresh context at 15 points spaced 63 cycles (I        top/drain_sweep_i,
stream) or 97 cycles (P stream, second picture) after its first R  top/drain_sweep_p
or D request, with a neighbour bit-exact and a clean decode after
Jobs cut in mid-row by their budget with write responses delayed   top/midrow_end
400 cycles, every frame-store and NV12 write answered before the
job's last completion write (O3)
Last row of a picture held in the E-to-R buffer for 4,000 cycles   top/e2r_order
after E ends the job, every frame-store and NV12 write answered
before the job record (O3)
Disable or halt 20 cycles after E ends a job while R and D still   top/drain_after_end,
work on it: status 5 (4 for a halt), then idle (halted)            top/drain_after_end_halt
Disable or halt when D takes the first macroblock of the third     top/drain_idle_reads,
row, reads answered 200 to 600 cycles late: STATUS read back to    top/drain_idle_reads_halt
back shows idle (halted) only with no transaction of the context
open, and no read of it is issued after the drain began its
record wait
Budget that runs out in the cycle of ``E_SWITCHED``, placed by     top/switch_stop
holding the save write responses until the measured lag before
the budget, with write responses delayed 400 cycles
Two contexts whose jobs after the first run out of budget in       top/front_stop_trio
their parameter-set loads, picture starts and first macroblocks,
with write responses delayed 400 cycles, beside a clean context
that stays bit-exact. Every timed-out job ends within its budget
plus 100 charged cycles, and at least 6 of the 10 time out
Save write answered with SLVERR after a job end cut by the         top/late_save_error
budget: status 2 with bits 7 and 9, the context halts, the
neighbour ends its jobs
Budget that runs out in ``E_RESTORE`` while the reads of the       top/restore_stop
context's E save record come 3,000 cycles late: status 2 within
the budget plus 100 charged cycles, the neighbour ends its jobs
Reset value and access type of every register of every page,       top/regs_all
configuration refused while enabled (ERR_CONFIG) and taken while
halted, DRAM_MAP ignored while a context is enabled, the halt
interrupt
Reset in mid-traffic on both ports, a read and a write presented   top/reset_traffic
in the first cycle after reset
Statistics against the sums of the job records, ignoring writes,   top/stats
cleared by a read, and read back to back, one counter a burst,
across every completion of a second stream, the values read
adding up to the records. The reads that land in a completion
cycle are counted and printed. STAT_CYC_HI is checked with a high
word of 0 only, because a nonzero word needs 2^32 charged cycles
Status 1 for every job whose error field is nonzero, with a job     top/stats_slice_order
whose only error is a dropped slice
Configuration write refused with ERR_CONFIG while a job runs and    top/regs_busy
while the context drains, taken once it is halted, DRAM_MAP
ignored while a job runs
Rest of a P or B slice concealed from RefPicList0[0] of the slice   top/conceal_p_*,
after a cut NAL unit, an out-of-range mb_type, coded block          top/conceal_b_*
pattern or mb_qp_delta, an mb_skip_run past the picture or a
ref_idx beyond the list, next to a clean context, also with a
switch at every switch point (``_sw1``). Every pixel, the job
records, ERROR and the statistics against the model
Rest of a non-IDR I slice concealed from the DPB's most recent      top/conceal_i_after_refs
reference
Slice concealed with SYNTAX for an mvd of 32768, for codIOffset    top/conceal_p_mvd,
511 at the CABAC engine start, and with TRUNCATED for a residual   conceal_p_engine_cabac,
block that runs past a cut NAL unit, in CABAC while the request    conceal_p_truncated_res,
of the next block waits for the CABAD                              conceal_p_trunc_res_cabac
Dropped second slice of a picture concealed with MISSING_MB,       top/conceal_p_slice_dropped
and the picture marked as damaged
Dropped last slice of a P picture: the tail concealed at the job    top/conceal_p_tail_dropped
end with MISSING_MB, and the picture marked as damaged in its
output record
Gap in front of a later slice, a later slice that fails at its     top/conceal_slices,
first macroblock and a picture whose first slice fails at once,    conceal_slices_sw1
each copied as the model does across a list modification, also
with a switch at every switch point
Damaged flag of every output record of 2x3 and 4x3 P pictures of   top/gap_cavlc_sw1_s1,
four slices, where one or two slices are not sent, so one to five  top/gap_cabac_sw2_s2,
macroblocks are concealed ahead of the next slice, which mostly    top/gap_*_sw*_s*
holds two or more macroblocks. The damaged context has weight 1
and decodes beside two backlogged P contexts with SWITCH_N 1 or
2, and the seed draws QUANTUM (64 to 512), their weights (1 to 3)
and the memory timing. Bit 16 is checked against the model and
against the job record of its picture, and the damaged context
must yield inside a picture with a gap
Slice header of the second, third or fourth slice of a P picture   top/hdr_cut_*
cut inside and in the last bit of each field from
first_mb_in_slice to slice_beta_offset_div2, or cut to whole
bytes, in CAVLC and CABAC. The slice is concealed with ERROR
0x1011, and every pixel, the job records, ERROR and the
statistics are checked against the model
PPS cut inside pic_init_qp_minus26 or                              top/pps_cut_cavlc,
num_ref_idx_l0_default_active_minus1 and a later slice naming      top/pps_cut_cabac
it: the set is not stored, so the slice is concealed with ERROR
0x1010 until the set is sent whole
Picture start from the grant of a new job to its first             top/picstart_alone,
macroblock out of E, with and without a switch, printed and        picstart_switch
checked against a quarter of a 16-macroblock picture at 300
cycles a macroblock (1,200 cycles)
Read and write bursts per macroblock with the NV12 copy, printed   top/bursts_*
and checked against 48 and 24, intra, P and B streams (R9)
The same without the NV12 copy, P and B streams                    top/bursts_*_no_nv12
Stage profile (busy, starved and blocked cycles per macroblock of  top/cabac_i
E, R, D and their units) and fixed picture costs of a short
stream, printed
Three to six contexts drawn from a seed, each decoding the first   top/stress_*
jobs of an ffmpeg stream (I, P and B, CAVLC and CABAC, 64x64 and
QCIF), with random context numbers, weights, classes, SWITCH_N,
quantum, doorbell times and batches, DRAM latency and
backpressure, and in some seeds one context damaged, or halted or
disabled and enabled again at once. Every picture of the clean
and the re-enabled contexts bit-exact, every job record, the
counters and ERROR of the clean contexts, every burst inside its
issuer's windows
``b_pyramid`` in two contexts with equal slots and line            top/pyramid_pair_sw1,
coordinates beside an intra stream, SWITCH_N 1 and 4               top/pyramid_pair_sw4
A P stream halted or disabled with traffic in flight, then         top/drain4_halt,
reconfigured and enabled again at once while three others decode   top/drain4_disable
A context drained with every DPB slot in use and enabled again     top/stress_4_same_windows
with the same windows decodes its stream from the start
A slice with flipped bits or cut short on a fixed seed, followed   top/slice_damage_*
by a clean slice of the same picture, in CAVLC and CABAC, beside
three clean contexts. Every pixel, the job records, ERROR and the
statistics against the model, the damaged job within its budget
Latency doorbell taken at once after a switch point of the 4 MB    top/filler_latency_after,
filler, and aimed just before the next one. The start latency and  top/filler_latency_before
the doorbell's distance to both switch points are printed
SLVERR on a picture or save record write of a context that         top/save_slverr
yielded at a switch point inside a row. The job record has status
4 and ERROR bit 9 alone, the context halts, the neighbours stay
bit-exact
Context disabled and drained after one job record and before the   top/stop_between_jobs
next doorbell, no record written by the drain, then enabled with
the same windows and two new jobs decoded bit-exact
Job that ends without a switch, followed at once by another        top/open_picture
context's picture with equal slot and POC whose first slice
starts at macroblock 4. The gap is concealed as the model
conceals it and the held picture of the first context stays
unchanged
I, P and B pictures 4096 pixels wide and three macroblock rows     top/wide_cavlc,
tall, and 2304 lines tall and three macroblock columns wide, in    top/wide_cabac,
CAVLC and CABAC, bit-exact against ffmpeg's decode                 top/tall_cavlc,
                                                                   top/tall_cabac
Preemption on a row that starts mid-slice right after an I_PCM     top/pcm_row_preempt
macroblock. Every row of the first picture of ``pcm_cabac`` and
``pcm_cavlc`` ends on an I_PCM macroblock, and three contexts
switch at row ends only
Temporal direct with an intra co-located block: pictures 2 and 3   top/b_temporal
of ``b_temporal`` are B_Skip pictures whose RefPicList1[0] is an
intra picture
Three to eight contexts of the full stress draw (section 1), with  top/stress_full_*
damaged streams, short budgets, halts, disables and halts
followed by a disable in mid-job, slots released in random order,
SWITCH_N 0 to 16 and memory responses with long tails. Every
picture and record of the other contexts as the model gives it,
the records of a short-budget context up to its first timeout,
every timeout within 100 charged cycles of its budget, ERROR, the
counters, every slot released, every burst inside its issuer's
windows and the grants to others while a context waits
SLVERR on a write of the R stage to its above-row state or to its  top/rstage_error_above,
save record after the first job: status 4 with ERROR bit 9 alone,  top/rstage_error_save
the earlier jobs as the model, the context halted and decoded
again from the start on new windows, the neighbours bit-exact
B pictures whose vectors in both lists point far past each         top/b_far_cavlc,
corner, by B_Bi_16x16 and by temporal and spatial direct, against  top/b_far_cabac
ffmpeg
P pictures of a level 4.0 stream whose vectors alternate between   top/mvd_wide_cavlc,
two opposite picture corners, so the horizontal mvd reaches 16383  top/mvd_wide_cabac
quarter samples, against the model
B pictures of 2x1 macroblocks, one reference frame and three       top/b_slot_reuse
slots, whose RefPicList1[0] takes the slot of a co-located
picture read before, against the model
A context disabled after a B picture that read slot 1 and enabled  top/col_drain
again on the same windows with a new stream of the same size,
whose first B picture reads slot 1 after its P picture wrote it,
against the model
Long-term references in B pictures of two slices whose lists       top/b_lt_slices_cavlc,
differ (a modification moves the long-term picture to the front    top/b_lt_slices_cabac
of list 0), temporal and spatial direct on 4x4 blocks
(direct_8x8_inference_flag 0) from a co-located picture with
I_PCM blocks and long-term references, implicit weights, and a
long-term RefPicList1[0] after list 1 swaps, against ffmpeg
Four contexts of 2x1 and 3x2 P pictures at SWITCH_N 1, every       top/order_writeout
write response 600 cycles late, no NV12 copy. Every picture
bit-exact and every burst inside the windows of its issuer
Three 2x2 P pictures whose reference reads are answered 4,000      top/order_records_sw1,
cycles late, and three 1x1 P pictures of another context passing   top/order_records_sw4
E behind them. Pixels compared as each output record is read, no
write into a picture's slot between its job record and its output
record, and the port order checks of the DRAM model (below)
ENABLE = 0 or HALT = 1 with its handshake 24 to 0 cycles before    top/order_record_disable,
the first job record's write, one pass a cycle, and an SLVERR on   top/order_record_halt,
the last NV12 row of a job. Every record that COMP_PI counts       top/order_record_slverr
written and answered before, status 0 or 5 (4), ERROR bit 9 only
after an error response, DESC_CI at the first job not started
ENABLE = 0 or HALT = 1 900 to 20 cycles before the job record of   top/order_late_disable,
a 4x3 P picture. A job record of status 0 or 1 needs every         top/order_late_halt
macroblock of its slot and NV12 copy bit-exact
ENABLE = 0 150 to 360 cycles after the first of three job records  top/order_between_disable,
at 150-cycle memory, and HALT = 1 0 to 30 cycles before the        top/order_between_halt
second job's first bitstream read. The state idle (halted), no
access-unit read or record of a job not started, DESC_CI unmoved
A disable at a random time while four jobs run at 200 to 600       top/order_idle
cycles of memory latency, STATUS read back to back. When it reads
idle, no transaction of the context is open at the port or issued
later
P streams of several slices a picture with concealment, 4          top/order_overtake,
macroblocks wide (``conceal_slices`` and ``order/p4x3_errors``),   top/order_overtake_p4x3
with the read address channel ready 10 percent of cycles.
Pictures against the model and the port order checks
Temporal direct on a slot reused by the anchors: 2x1 pictures,     top/colocated_slot
one reference frame, three slots, an intra anchor in a slot whose
co-located motion a B picture read before, bit-exact
A B stream of 3x2 pictures disabled in mid-job and enabled again   top/colocated_restart
with a new B stream in the same frame-store window, bit-exact
One context alone, IDR and P pictures of 2x1, 3x2 and 4x3          top/budget_sweep
macroblocks, P budgets of 0 to 130 percent of the P charge. A
stopped job has status 2, ERROR bit 7 and at most 100 charged
cycles past its budget, its picture is output as damaged, a stop
at budget 0 leaves no picture, every other picture bit-exact
Two contexts with P budgets of 200 to 2,500 cycles beside a clean  top/budget_three
context: the same checks, the clean context bit-exact, status 0
One context alone, 4x3 P pictures whose macroblocks all read       top/budget_bound_refs
two reference frames, memory latency drawn per burst with long
tails and 500 cycles more on the frame-store reads. Budgets of
45 to 100 percent of the picture's charge in 60-cycle steps, so
most stops come in slice data while R waits for reference
reads. The checks of ``top/budget_sweep``, and a stopped job that
decoded a macroblock keeps its picture, output as damaged
The same with P pictures of six 2-macroblock slices, starting      top/budget_bound_slices
inside rows, at normal memory speed. Budgets of 20 to 95 percent
of the picture's charge in 180-cycle steps, and up to four more
halfway between the stops around a slice start that none hit,
must give a stop at each slice start (a whole number of slices
decoded)
The same sweep at weight 15 beside two clean contexts of 3x2 P     top/budget_bound_slices_three
pictures, SWITCH_N drawn from 1 to 4, so that some stops meet a
switch. The clean contexts bit-exact
Every budget within 5 cycles of the largest overshoot of a         top/budget_bound_window_*
120-cycle sweep of the pictures of ``top/budget_bound_refs``, and
every budget within 3 cycles of the stops at two slice starts
drawn at random from a 200-cycle sweep of the pictures in
2-macroblock slices, each on seeds 1 and 2, with the same checks
One context alone, groups of an IDR picture, a P picture and two   top/stop_colocated_cavlc,
non-reference B pictures of 4x2 macroblocks (CAVLC, spatial        top/stop_colocated_cabac
direct) and 4x3 macroblocks (CABAC, temporal direct), DPB of 3
frames, 2 reference frames. Memory at 140 to 160 cycles, and the
reads of the co-located motion area of every frame slot 1,090
cycles later. Budgets on the second B picture of each group from
35 percent of its charge, so that stops meet direct macroblocks
waiting for their co-located reads. The checks of
``top/budget_bound_refs``, each job that ends on its own has the
model's status, error bits and counts, and a stopped picture
output as clean matches the model
The same with 4x2 CABAC and spatial direct, 4x3 CAVLC with the     top/stop_colocated_cabac_spatial,
co-located reads 400 cycles late, 2x2 at 1,200 cycles from         top/stop_colocated_cavlc_temporal,
60 percent of the charge, and every budget within 5 cycles of      top/stop_colocated_2x2,
two largest overshoots of the 4x2 CAVLC sweep                      top/stop_colocated_window
Budgets on the first B picture of 2x2 CABAC groups with spatial    top/stop_direct_cabac_spatial,
direct, from 36 to 46 percent of its charge in 40-cycle steps,     top/stop_direct_cavlc_temporal
and on the second of 2x3 CAVLC groups with temporal direct, from
62 to 95 percent in 240-cycle steps, with the co-located reads
1,195 cycles late. Most stops meet direct macroblocks that the
syntax decoder has counted and that wait for their co-located
entries. A picture stopped after its last macroblock may be
output as damaged, and as clean only when it matches the model
5x3 pictures with the SPS, its scaling lists and the PPS in every  top/ps_stop_5x3
access unit, reads at 140 to 160 cycles and write responses at
600 to 1,500. An IDR picture job and a job of parameter sets
alone, posted together, each pair in a newly enabled context.
The budget of the parameter-set job sweeps 680 to 800 charged
cycles in 20-cycle steps, so that stops meet the store of the
sets while the picture's writes fill the write path. Every
stopped job ends within 100 charged cycles of its budget, every
other job stays within it, pictures bit-exact
3x2 P pictures beside two clean contexts of 2x1 P pictures,        top/stop_save_three,
QUANTUM 64, SWITCH_N drawn from 1 to 4, write responses 300        top/stop_save_three_sweep,
cycles late, budgets of 33 to 45 percent of the picture's charge   top/stop_save_three_slow
(25 to 60 in the regress set), where the first switch save of the
job falls. The same checks. Whether a stop met a save is not
checked. In the regress set also 4x3 P pictures beside 3x2 ones
with write responses 700 cycles late
The sweep of ``top/budget_bound_slices_three`` over CABAC P        top/stop_slices_cabac_three,
pictures in 2-macroblock slices, with every budget within 3        top/stop_slices_cabac_three_2
cycles of the stops at two (four) slice starts
3x2 P pictures with one reference frame and 4x3 P pictures with    top/stop_marking_refs1,
two, the last P picture of each group with adaptive marking and    top/stop_marking_refs2,
only the end command, so that its marking removes the oldest       top/stop_marking_refs1_2
reference (ERROR bit 11). Budgets on that picture from 66 percent
of its charge, where its slice data lies. A stopped job that
decoded a macroblock carries bits 7 and 11 and status 2, and
ERROR, read 3,000 cycles after the last record of each group and
then cleared, holds the bits that the group's records must carry
A slice naming an undefined PPS in ten 4-slice P and B pictures,   top/undefined_pps_ones,
and an SPS outside 8-bit 4:2:0 frame coding as the first SPS of a  top/undefined_pps_random,
fresh context, over SPS and PPS tables of 0xFF or random bytes.    top/sps_unsupported_ones,
Status 1 and ERROR bit 4 as the model gives them, bit-exact        top/sps_unsupported_random
Horizontal mvd of about 16,300 quarter samples between legal       top/wide_mvd_cavlc,
vectors at opposite picture edges, level 4.0, bit-exact, status 0  top/wide_mvd_cabac
POC type 1 with 255 cycle entries, with and without sequence       top/poc_cycle_255,
scaling lists, 70 reference pictures, bit-exact in output order    top/poc_cycle_255_lists
P picture whose last slice is not sent: status 1, ERROR 0x1000     top/missing_tail
and the damaged flag in its output record
Four backlogged contexts weighted 4:2:1:1, 3x2 P pictures,         top/arb_shares
QUANTUM 2048, SWITCH_N 16, memory at 140 to 160 cycles: each
share of the charged cycles within 5 percent of its weight's
share over 600,000 cycles. The requirement's window is 1 million
cycles. At 600,000 one job (about 1,300 charged cycles) is under
2 percent of the smallest share, so the window still decides
Two backlogged contexts of 2x2 P pictures (one with ``_alone``)    top/arb_quantum_*
at QUANTUM 0, 1 and 2: every record within 4 times (2 times
alone) the longest job time of a lone context at QUANTUM 2048
P pictures 1 to 3 macroblocks wide and 3 to 5 rows, CAVLC and      top/waw_one_cavlc,
CABAC, with skips, I_PCM and 16x16 vectors on two reference        top/waw_one_cabac,
frames, in one context or in three contexts at SWITCH_N 1 or 2     top/waw_three_sw1,
and QUANTUM 64. Reads are answered in 40 to 200 cycles, and        top/waw_three_cabac_sw2,
write responses come 10 to 1,500 cycles after the last data        top/waw_one_p*,
beat, drawn log-uniformly, with IDs answered in any order. Every   top/waw_three_sw2*,
picture and record against the model, every burst inside the
windows of its issuer, the port order checks (below), and no       top/waw_three_sw1_s2
read that returns bytes of a write that a later issued write of
them has replaced (check ``stale_read``)
Four backlogged contexts weighted 4:2:1:1 as in                    top/jobs_shares,
``top/arb_shares``, CAVLC on two and CABAC on two, with exactly    top/jobs_shares_1m
four descriptors posted and two frame slots beyond the DPB on
every context. Each share of the STAT_CYC counts within 5
percent of its weight's share over 80,000 cycles, and over 1
million cycles, with more than 90 percent of the window charged
One context decoding 3x2 P pictures back to back, its descriptor   top/jobs_order,
ring full. Every output record lies between the job record before  top/jobs_order_neighbour,
the model's outputting job and that job's own record, each record  top/jobs_order_ring,
reaches the DRAM model only when the slot and NV12 copy it         top/jobs_order_slow
describes hold the model's pixels, and every NV12 copy is intact
at the end. Also with writes answered 1,200 cycles late, beside a
weight-1 neighbour with the copy enabled in every other
descriptor only (no byte may land in the area of a job without
it), and with a 32-entry completion ring read every 20,000 cycles
and 20 frame slots, where each job must start with room for 18
records beyond those of the jobs before it
A halt or a disable 0 to 1,500 cycles after the first bitstream    top/jobs_drain_halt,
read of a job of 4x3 P pictures, with two frame slots beyond the   top/jobs_drain_disable,
DPB and every write answered 1,200 cycles late so that the job     top/jobs_drain_slverr,
before still waits for its records. Every job whose access unit    top/jobs_drain_*_sweep
was read has a record, the last status 4 or 5 or its own, the one
before it its own status unless its picture is short in memory,
earlier jobs the model's status, and DESC_CI stays at the first
job without a record. Also SLVERR on a write of the running job's
NV12 copy, after which it and every later job has status 4 and
ERROR bit 9, the job before it the model's status or status 4 and
bit 9 (its records may be pending), and earlier jobs the model's
status and error bits. Three passes, ten or twelve in the regress
set
The last of six 4x3 P jobs with a budget of 400 charged cycles     top/jobs_budget,
(900 in the regress set), writes answered 1,200 cycles late:       top/jobs_budget_900
status 2 and ERROR bit 7 within 100 cycles past the budget, and
the jobs before it with the model's status, pixels and record
order
A latency-class 3x2 job posted 0 to 1,500 cycles after a           top/jobs_latency,
normal-class context of 4x3 P jobs reads an access unit, also      top/jobs_latency_slow,
with writes answered 1,200 cycles late. Its                        top/jobs_latency_sweep
first frame-slot write follows the doorbell by at most one row of
the 4x3 stream plus 3,000 cycles more than alone
2x1 P pictures whose co-located motion writes are answered 4,000   top/fence_colocated
cycles late, a free slot for every job, beside a context of 1x1
pictures at QUANTUM 512, so that the other context takes E
between two jobs. Every picture against the model, and the port
order checks, among them ``record_job``
=================================================================  =======================

The DRAM model checks the order of the bursts at the AXI4 master port
(Interface Specification, sections 4.4, 4.5 and 8.1). Every top-level
test fails when any of the following is seen:

- a read issued while a write of overlapping bytes has no response
- a write issued while a write of another AXI ID that shares a byte with
  it has no response (check ``write_order``), because the memory may land
  the two in either order. Bytes are shared where both strobes are set
- a write into a completion window while a write of the same context into
  its frame-store, work or output window has no response
- a read of a frame slot while a write of the same context into that slot
  has no response, because a job never reads the slot it decodes
- a write of a frame slot's picture issued after the context read that
  slot from its first job start after the picture's first write (check
  ``reference_order``). Such a read comes from a later job, which must
  find every write of the picture answered (rule O2). The picture ends
  with the output record that names the slot, or when the context is
  enabled again
- a write into a completion window while a data write of the same context
  issued before its last job start has no response (check
  ``record_job``). The job after the next one starts only once the
  records of a job are written, so such a write belongs to the job of
  the record or an earlier one (rule O3)
- a write into a frame slot that an output record has named and that
  software has not yet released through SLOT_REL

Job starts are the grants of a new job to the entropy stage, which the
testbench passes to the DRAM model. They are the only internal signal
that these checks use. The DRAM model holds the data of a write burst
until its response is given, and only then does the data land. The
context of a burst is the one whose registered window holds it. The
plusarg ``+no_order_check`` switches the last five checks off. A write issued while an earlier read of
overlapping bytes has not returned all its data fails every top-level
test.

3. Conforming Set
=================

The throughput target is measured on the conforming set, which is every
stream of ``dv/tests/cases`` that ffmpeg encoded and that is neither damaged
nor hostile. The streams are written by ``dv/gen/make_streams.py``, apart
from ``b_pyramid_wide``, which is written by ``dv/gen/make_wide_stream.py``.
The streams written by the model's bitstream writer, the concealment and
slice streams and the top-level hostile streams are left out. Every stream
is decoded alone through ``hv_top`` with the DRAM model at a mean latency of
150 cycles, from its doorbell to its last output record, and every picture
must match ffmpeg's decode in display order. The average is the total of
those cycles over the set divided by its total macroblocks.

The streams of the set are listed in the following table.

====================================================  ===========  ========  =======================
Streams                                               Size         Pictures  Content
====================================================  ===========  ========  =======================
``cavlc_i``, ``cabac_i``, ``cavlc_i8x8``,             64x64        2         Intra, both entropy
``cabac_i8x8``                                                               modes, 4x4 and 8x8
``cavlc_p``, ``cabac_p``                              64x64        6         P, three references
``cavlc_p_qcif``, ``cabac_p_qcif``                    176x144      4         P, four references
``cqm_jvt``, ``cqm_custom``                           64x64        3         Scaling lists
``qp0``, ``qp51``                                     64x64        3         Extreme QP
``weighted``                                          64x64        6         Explicit weights
``slices``, ``slices_cabac``                          64x64        3         Several slices
``constrained``                                       64x64        5         Constrained intra
``cropped``                                           70x46        3         Cropping
``b_spatial``, ``b_temporal``, ``b_pyramid``          64x64        8 to 9    B, direct modes
``b_pyramid_qcif``                                    176x144      7         B pyramid
``b_pyramid_wide``                                    1280x128     4         B pyramid
``wide_cavlc``, ``wide_cabac``                        4096x48      3         I, P and B at the
                                                                             width limit
``tall_cavlc``, ``tall_cabac``                        48x2304      3         I, P and B at the
                                                                             height limit
``hd_cavlc_i``                                        1920x1080    2         Intra
``hd_cabac``                                          1920x1080    3         I, P and B
``uhd_cavlc``                                         4096x2160    3         I, P and B
``max_cabac``                                         4096x2304    2         I and P at both limits
====================================================  ===========  ========  =======================

``make perf`` decodes the whole set, and ``dv/perf/run_perf.py --short``
leaves out the streams of 1920x1080 and larger. The run prints the cycles
and bits per macroblock of every stream, the average and the stage profile,
and it fails when a stream is not bit-exact or the average is above 300
cycles per macroblock. An average taken without the long streams is printed
as such and also fails. A stream that is not bit-exact is listed with every
output picture that differs, and with the plane, sample and macroblock of
the first differing sample against ffmpeg's decode. A stream whose plan or
reference cannot be read is reported as an error of that stream. The
expected output of the streams of 1920x1080 and larger is ffmpeg's
per-frame MD5. The four streams at the size limits keep ffmpeg's decode as
well and are also decoded through ``hv_top`` as ``top/wide_*`` and
``top/tall_*``, one of each entropy mode in the CI set.

A long stream that is not bit-exact is traced in the top-level bench. The
stream is copied to ``PREFIX.h264``, and the model decodes it with
``dv/model/decode.py --dump PREFIX --pictures N --yuv PREFIX.yuv``, which
writes the slice file, the macroblock and sample dumps and the pictures.
The model's pictures must first match ffmpeg's MD5s. ``+test=mc_stream``
then decodes the stream from that prefix (``+stream`` takes a path
relative to ``dv/tests/cases``) with ``+mbdump=FILE``, and
``dv/top/mb_diff.py`` names the first E record, MC prediction or R sample
that differs. The dump can be compared while the run is still going.

4. Coverage
===========

4.1 Measurement
---------------

``make test`` builds every testbench with Verilator line and user coverage
(``--coverage-line --coverage-user``), and each test writes its own data file
``TEST.cov.dat`` into its bench folder. Testbench code is left out of the
line data by ``dv/cover/coverage.vlt``. ``make coverage`` merges the data
files of the last test run with ``verilator_coverage --write`` and prints
the figures per unit and for the whole block, so the tests are never run a
second time. It runs ``make test`` first only when no bench folder holds
coverage data. A data file older than the binary of its bench is left out.
The tests that run a Python script (``dv/model_check`` and the tests of
``dv/mvp`` that build ``tb_mvp_direct``) are not instrumented.

Each RTL file is counted in the smallest unit build of ``rtl/hv_*.f`` that
lists it. The files of ``rtl/common.f`` form the group *common*, counted
over every instance in every bench, and ``hv_estage``, ``hv_rstage`` and
``hv_top`` count only their own files. A point hit in any instance by any
test is hit.

The two figures are defined as follows:

- *Lines* are the source lines that Verilator's line points list. A line
  point is a block of statements, such as the body of an always block or
  one arm of an if or a case, and a line is hit when a point that lists it
  was hit.
- *Branches* are the outcomes of every decision: each arm of an if with an
  else (also the else-if arms), each case item including the default, and
  the taken and not-taken outcome of an if without an else and of every
  ``?:`` operator.

The target is 90 percent of the lines and of the branches of every unit and
of the whole block. ``make coverage`` fails on a figure below the target, on
a cover point of section 4.2 that was never hit, on a test that ran without
leaving data and on a bench built without coverage. A miss listed in
``dv/cover/misses.txt`` with its figure and reason is reported and does not
fail, unless the measured figure falls below the listed one. Points that
cannot be hit are excluded in ``dv/cover/exclusions.txt``, each by its file
and the text of its first line, with the reason, and an exclusion that
matches no point fails the target.

4.2 Cover points
----------------

The cover points of the cases that are conditions inside the design are
cover properties in one bind module a unit in ``dv/cover``, which the unit
benches and the top-level bench compile through ``dv/cover/cover.f``. They
are listed in the following table.

=================================  ==========================================  ========================
Cover point                        Condition                                   Bench
=================================  ==========================================  ========================
cp_regs_config_refused             Configuration write refused while the       sched/config,
                                   context is not idle                         top/regs_all
cp_regs_enable_refused             Enable refused for a misaligned base or a   sched/config,
                                   context that is not idle                    top/reg_smoke
cp_sched_budget_in_save            Stop from a budget that runs out while E    sched/watchdog_save
                                   saves the holder
cp_sched_ring_full                 Job waiting with no completion ring room    sched/comp_full
cp_mem_write_queue_full            Write request waiting at a full write       mem/random
                                   queue
cp_mem_drain_reads                 Drain of a context with reads in flight     mem/drain
cp_mem_drain_writes                Drain of a context with writes in flight    mem/drain
cp_bsfe_zero_words                 Prevention byte removed while the rest of   bsfe/real_cabac_zero_words
                                   a slice NAL unit is skipped, as in
                                   cabac_zero_words
cp_bsfe_byte_switch_point          Switch point inside skipped NAL data        bsfe/filler
cp_picmgr_gap_wrap                 frame_num gap across the frame_num wrap     picmgr/gap_b0, gap_b2
cp_picmgr_gap_beyond_dpb           frame_num gap longer than the DPB           picmgr/gap_b0, gap_b2
cp_mbsyn_pcm_row_switch            Row ending in I_PCM, a yield, and the next  planned
                                   row of the same slice resumed
cp_cavlc_level_escape              level_prefix of 16 or more                  cavlc/escapes
cp_cavlc_truncated                 Block answered as a truncation              cavlc/cut
cp_mvp_temporal_intra_col          Temporal direct with an intra co-located    mvp/b_temporal
                                   block
cp_estage_stop_in_save             Stop while a unit saves                     estage/stop_phases
cp_estage_save_held_end            Save while the syntax decoder holds a       estage/abandon_held
                                   slice end
cp_iqit_job_after_reset            Job taken within two cycles of reset        iqit/reset_early
cp_mc_corner_above_left            Window wholly above and left of the         mc/mv_far
                                   picture
cp_mc_corner_above_right           Window wholly above and right of the        mc/mv_far
                                   picture
cp_mc_corner_below_left            Window wholly below and left of the         mc/mv_far
                                   picture
cp_mc_corner_below_right           Window wholly below and right of the        mc/mv_far
                                   picture
cp_mc_alias_hit                    Cache hit in a set whose other way holds    mc/two_ctx_alias
                                   the same line of another context with the
                                   same invalidation key
cp_mc_drain_fills                  Drain of a context with cache fills in      top/drain_sweep_p
                                   flight
cp_dbf_flush_other                 Held macroblock of one context written      dbf/switch
                                   before the head of another
=================================  ==========================================  ========================

5. Formal proofs
================

``make formal`` runs the SymbiYosys proofs in ``formal/`` in parallel,
together with the eqy equivalence of the two-bin CABAD datapath
(``formal/cabad``). A proof that fails, ends undecided or runs past 290 s
fails the target, and each proof prints one line with its engine and
whether it is unbounded or bounded to a stated depth. Each proof drives its
unit from a harness (``formal/*/hv_*_formal.sv``) that holds reset in the
first cycle, keeps the inputs to the unit's contract and holds the
auxiliary state of the property. Package constants are reduced in copies
of ``hv_pkg``, ``hv_sched_pkg`` and ``hv_mc_pkg`` that ``formal/common/shrink_pkg.py``
writes to ``build/formal``, and a module parameter is set directly where
the unit has one.

Each property is also written as concurrent SVA in a bind module
(``formal/*/hv_*_sva.sv``). The fifo, coefbuf, sched and mem benches
compile their twins through ``build.f`` and pass every test with them. The
twins of the R-to-D buffer and the slice parameter table elaborate in
Verilator but are not yet bound into the top bench, because it has not
been run with them.

The proofs are listed in the following table.

==========================================  ====================  ========================  =============  =============  ====================
Property                                    Module                Size                      Engine         Depth          SVA twin (bench)
==========================================  ====================  ========================  =============  =============  ====================
Ready exactly while not full, valid         ``hv_fifo``,          2 entries of 8 bits       abc pdr        unbounded      ``hv_fifo_sva``
exactly while not empty, every word         flop build                                                                    (fifo)
leaves once and in order
The same                                    ``hv_fifo``,          4 entries of 1,025 bits   abc pdr        unbounded      ``hv_fifo_sva``
                                            RAM build                                                                     (fifo)
Room exactly while a slot is free, data     ``hv_coefbuf``        2 slots of 16             abc pdr        unbounded      ``hv_coefbuf_sva``
exactly while a slot is committed, a                              coefficients                                            (coefbuf)
coefficient reads back from its own slot
at the head as written, or as zero
Header queue ready and valid exactly by     ``hv_dbf_inq``        2 records, 4 pixel        abc pdr        unbounded      ``hv_dbf_inq_sva``
occupancy, head and next record in order,   (R-to-D buffer)       beats, 2 contexts                                       not bound
pixel queue ready and valid by occupancy,
a context reported queued exactly while
it has a record inside
A grant names a free entry, the busy        ``hv_sptab``          2 entries, 2 free         abc pdr        unbounded      ``hv_sptab_sva``
flags follow the holders, a request is                            ports, holders that                                     not bound
granted while an entry is free, and every                         free within 4 cycles
entry is free within 5 cycles of its
grant
A context that waits runnable with credit   ``hv_sched_arb``      2 contexts, quantum       abc pdr        unbounded      ``hv_sched_arb_sva``
sees at most 4N\ :sup:`2` + 8N grants to                          1 to 3, 8-bit deficits                                  (sched)
others (32 at N = 2), and only a runnable
context is granted
Requests leave the check once, in order,    ``hv_mem_chk``        2 clients, 2 contexts,    abc pdr        unbounded      ``hv_mem_chk_sva``
with their client and context, an                                 16-bit addresses                                        (mem)
accepted burst lies inside the window of
its own context, an unswizzled burst
inside it is never refused, one request
is taken a cycle and one is taken while
the check is empty
Once every save write and beat has left     ``hv_estage_port``    one unit, bursts of 1     smtbmc yices   12             none
the unit, the memory port holds exactly                           or 2 beats, at most two
the beats of the requests it took, also                           bursts open, a quit at
across a quit                                                     any cycle
Two-bin datapath equals two single-bin      ``hv_cabad_dual``     every legal input         eqy            combinational  none
steps
Every line of a queued window was last      ``hv_mc_cache_tags``  2 sets, 2 contexts, 2     abc bmc3       10             none
taken by a miss of the window's own                               slots, windows of 2
context, slot, position and picture, and                          columns and rows 0, 1
no miss takes a way that a queued window                          and 8, a queue of 2
reads
==========================================  ====================  ========================  =============  =============  ====================

The reduced sizes are enough for the following reasons. The queues never
look at their data, so the low bits of a word stand for every bit lane, and
two entries, two slots and two contexts are the smallest sizes at which a
push meets the pop of the last entry and two contexts share a queue. The
RAM build of ``hv_fifo`` needs at least 4,097 bits of storage, so it is
proved at 4 entries, which also puts two words in the RAM behind the
two-entry output stage. The coefficient buffer is proved with 16
coefficients a slot, which still gives two read groups a slot. The arbiter
is proved with 8-bit deficits and quanta of 1 to 3 cycles, so that a
deficit reaches its cap, goes negative and saturates within the reach of
the engine. The bound counts grants and depends only on the sign of each
deficit and on the cap. The window check is proved at 16-bit addresses,
which keeps 4 KB pages, the 16-byte beats and pattern blocks of up to
64 KB, and its compare works on whole addresses at any width.

Each harness constrains only what the unit's users guarantee: the writer
and reader contracts of the coefficient buffer (a commit only with room or
a release, a release and a read only with a committed slot), a pop of the
R-to-D header queue only when a record is there, frees of held slice
parameter entries only, and aligned requests with the bank pattern above
the burst for the window check. The arbiter harness models the E stage and
the context sets as ``hv_sched`` forms them.

Each unbounded proof took between 1 and 61 s on its own and the CABAD
equivalence 125 s. On a shared machine at a load average above 40 the whole
target took 9 minutes of wall time and several runs passed the 290 s limit,
so the five-minute figure holds only on an idle machine.

That a cache hit never crosses contexts is proved only to a depth of 10
cycles. The tag RAM of ``hv_mc_cache_tags`` is swept by
``hv_mc_cache_sweep`` for 3 cycles after reset at 2 sets, and a window
takes 4 cycles to the window queue, so the
bound covers the reset sweep and the first windows with their forwards,
but no slot invalidation or drain whose sweep is followed by a hit.
``make formal-mc`` passed in 204 s (95 s of process time) at a load
average near 14 and ran past the 290 s limit at a load average near 27,
because the unit with its 64 banks takes most of that time to prepare.
At depth 11 the engine alone took 107 s. The sweeps beside
the lookup are checked by the Murphi model of the cache pipeline
(``mc_no_sweep_forward``, ``mc_no_sweep_clean`` and ``mc_no_ctx_tag``
find their faults) and by ``mc/sweep_beside``, ``mc/two_ctx_alias`` and
``top/mc_alias_sw1``. Two more properties are not proved here. The AXI side
of ``hv_mem`` (the read and write ID pools and the response routing) is
covered only by the simulation checks of ``mem/random`` and the DRAM model of the top-level
bench. The bound on the life of a slice parameter entry is proved for the
table alone, given holders that free their entries within 4 cycles. That
every slice exit frees its entry is covered by simulation (design review
finding R3).

The save port proof assumes what the E units do: a burst's beats are
offered from the cycle after its request is first shown. It failed at step
4 on the port as it was, which passed a beat after a quit only once the
request of its burst had been taken, so a beat offered in the cycle the
request was taken was dropped. The E units offer their beats one cycle
after the request handshake, so the case was not reachable in the block,
and the port now counts the beats owed instead of relying on that order.

The proof of ``hv_coefbuf`` found that a discard while every slot was
committed cleared the written flags of the head slot, because the write
slot is then the head slot. In the trace, the E stage commits a macroblock
with a coefficient at index 11 into slot 0, commits and discards an empty
macroblock into slot 1, and then discards once more with both slots full
(as ``hv_mbsyn`` does on a stop while it waits for room). The head
macroblock then read as zeros. The buffer now ignores a discard while it is
full.
