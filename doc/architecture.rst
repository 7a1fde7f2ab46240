==============================================
Harpswell-VDEC Architecture
==============================================

1. Pipeline
===========

The engine is a three-stage macroblock pipeline. The entropy stage (E)
parses the bitstream and produces one macroblock record and its
coefficients per macroblock. The reconstruction stage (R) turns a record
into predicted, dequantized and transformed pixels. The deblocking stage
(D) filters edges and writes the final pixels to the frame slot. Each stage
starts on a macroblock as soon as its inputs are ready, and every record
carries its context ID, so the three stages can work on three different
contexts at the same time. The pipeline ideas (asynchronous stage start,
branch-selection CABAD with a context-model cache, the tag-shared MC cache
and bank-aware fetch ordering) follow the reference paper on the
multi-standard decoder chip, sections on the system architecture, the
CABAD and the cache-based MC.

Only E is arbitrated between contexts. R and D follow the order that E
produced. The block runs on one clock at 333 MHz (3.0 ns).

2. Units
========

The units and their stages are listed in the following table.

================  =======  ====================================================
Module            Stage    Function
================  =======  ====================================================
``hv_regs``       Control  AXI4-Lite slave, register pages, statistics, interrupt
``hv_sched``      Control  Context table, descriptor fetch, records, WDRR
                           arbitration of E, latency class, watchdog, drains,
                           with the context states, job starts and job
                           summaries in ``hv_sched_ctx``, and the job
                           markers and per-job write fence in
                           ``hv_sched_fence``
``hv_mem``        Shared   AXI4 master, read and write queues, window checks,
                           bank ordering, burst merging, response routing
``hv_bsfe``       E        Bitstream prefetch, start codes, emulation
                           prevention, bit reader, parameter sets, slice header,
                           with the parameter-set tables and the record of the
                           stored ids in ``hv_bsfe_psmem``
``hv_picmgr``     E        POC, marking, reference lists, bumping, frame
                           slots, with the sequencer and the table write
                           requests in ``hv_picmgr_seq``, the state image load
                           and store in ``hv_picmgr_image``, the scan engine in
                           ``hv_picmgr_scan`` and the DPB table and its one
                           write path in ``hv_picmgr_table``
``hv_cabad``      E        Two-bin CABAC decoder with context-model cache,
                           with the request decode in ``hv_cabad_req`` and
                           the queued element in ``hv_cabad_next``
``hv_cavlc``      E        CAVLC residual decoding
``hv_mbsyn``      E        Macroblock layer for both entropy modes, skip runs,
                           errors and concealment records, with the slice and
                           macroblock sequencer in ``hv_mbsyn_seq``, the
                           macroblock position and picture coverage in
                           ``hv_mbsyn_pos``, the mb_type decode in
                           ``hv_mbsyn_type`` and the layer's own elements
                           (mb_type, coded_block_pattern,
                           transform_size_8x8_flag, mb_qp_delta) in
                           ``hv_mbsyn_own``
``hv_mvp``        E        Motion-vector prediction, boundary strengths,
                           co-located motion store
``hv_estage``     E        E-stage wrapper, with the front end, the picture
                           manager and the release of slice parameter
                           entries in ``hv_estage_front``, the grant, switch
                           point and save sequencer in ``hv_estage_seq``,
                           the save record port in ``hv_estage_port``, both
                           with the entry image and the job counter beat
                           under ``hv_estage_ctl``, the syntax decoder, CAVLC
                           and CABAD on one bit reader in ``hv_estage_syn``,
                           and the one-burst save transfer of the syntax
                           decoder and the MVP in ``hv_estage_save``
``hv_iqit``       R        Dequantization and inverse transforms, with the
                           transform pass and the completion order in
                           ``hv_iqit_pass``
``hv_intra``      R        Intra prediction, with the output copy in
                           ``hv_intra_out``
``hv_mc``         R        Reference cache and interpolation
``hv_rstage``     R        R-stage wrapper and reconstruction, with the queue
                           head and the output to D in ``hv_rstage_head``
                           and the above-row reads in ``hv_rstage_above``
``hv_dbf``        D        Deblocking filter, frame writer, NV12 copy
================  =======  ====================================================

Shared records, enums and widths are in ``hv_pkg``. FIFOs, RAM wrappers
(``hv_ram_1p``, ``hv_ram_1r1w``), the reset synchronizer, the clock-gate
wrapper, the round-robin arbiter, the slice parameter table (``hv_sptab``)
and the coefficient buffer (``hv_coefbuf``) are common modules.

3. Records and Buffers
======================

3.1 Macroblock record
---------------------

E emits one ``mb_rec_t`` per macroblock into the E-to-R buffer. Its header
(``rec_hdr_t``) holds the record kind, context ID, slice parameter tag,
macroblock position and first, last and row-end flags. The body holds the
macroblock class and partition shape, prediction flags, reference indices
and frame slots per 8x8 block and list, motion vectors per 4x4 block and
list, intra modes, transform size, the QP of luma and both chroma planes,
coded-block flags, intra neighbour availability, the deblocking controls
with the BS of every edge, and the concealment fill flag.

Two marker kinds travel in the same stream. ``REC_END`` closes a slice's
record stream, and D frees the slice parameter entry when it leaves.
``REC_SWITCH`` tells each stage that the context is switched out, so each
stage writes its left state to its save record.

3.2 Buffers
-----------

The buffers between stages are listed in the following table.

========================  ==========  ==========================================
Buffer                    Depth       Contents
========================  ==========  ==========================================
E to R                    14 records  Macroblock records and markers
Coefficient buffer        8 slots     384 coefficients of 16 bits per slot
R to D                    2 records   ``rd_hdr_t`` and 24 pixel beats per record
Slice parameter table     8 entries   128 rows of four 32-bit words per entry
========================  ==========  ==========================================

The coefficient buffer is written one coefficient a cycle by the CABAD or
CAVLC at raster positions, and read eight coefficients a cycle by R.
Coefficients not written in a macroblock read as zero, so E writes only
nonzero levels. A slot is committed with the macroblock record and released
by R. Eight slots let E run a few macroblocks ahead of R and D, so that E
does not wait on their ordinary variation.

A running job fills at most 8 entries of the E-to-R buffer. The other 6
are kept for a job whose budget has run out. Such a job can still hold two
records in the MVP and one in the syntax decoder's output register, and it
sends up to three end markers after the stop (two from the syntax decoder
and one from the sequencer), so its records leave E without waiting for R.
E takes no grant while the buffer holds more than 8 records, which gives
every job all 6 spare entries.

The slice parameter table holds what R and D need per slice and is too
large to carry per macroblock: picture geometry, crop, weights, scaling
matrices, reference POCs, NV12 and frame-store addresses. It is indexed by
tag, never by context, because R and D may still work on a context's
previous slice when E starts the next. E allocates an entry only after a
slice header is accepted and stalls when none is free. Every way out of a
slice sends ``REC_END``, and an entry that tagged no record is freed by E
directly, so every entry is freed within a bounded time.

The table is built as four word banks, each of four byte lanes, so that
one access can cover a row of four words. R and D read one word, and only
its bank is enabled. The read port of E returns the whole row, and E can
write a whole row, which is how the entry image moves at a switch. A write
reaches the table's RAMs one cycle after its port, from a register inside
``hv_sptab``, to keep the writers' paths off the macro write pins. A read
granted in that cycle takes the bytes of a write to the same row from the
register.

3.3 Reconstruction
------------------

R keeps up to eight records in its own queue and walks it with three
pointers in record order. The transform pointer offers each macroblock to
``hv_iqit`` once one of the two banks of the residual store in
``hv_intra`` is free, so a transform starts every 48 cycles while the
macroblock before it is still being transformed or reconstructed. A no-op
transform of a draining context takes no bank. The reconstruction pointer
restores the left state of a context that was switched out, waits for the
macroblock's residuals and above-row read, and runs intra prediction or
adds the inter prediction in ``hv_intra``. The head sends a rebuilt
macroblock to D from the output copy of ``hv_intra`` and starts the write
of its bottom row, while the next macroblock is rebuilt.

The pointers observe the following dependencies:

- Intra 4x4 and 8x8 blocks are predicted from samples rebuilt earlier in
  the same macroblock and from the left state, so macroblocks are rebuilt
  one at a time in record order.
- A rebuilt macroblock leaves the pixel store only when the output copy is
  free, so reconstruction runs at most one macroblock ahead of the head.
- The reconstruction pointer stops at a switch marker until the head has
  taken it, because the save must hold the left state of the marker's
  position.
- An above-row read waits for older records of another row that write one
  of the columns it reads, and for their writes in flight.
- A dropped record still takes its 24 prediction beats from ``hv_mc`` at
  the reconstruction pointer, which keeps the beats of later records in
  step.

The above-row read of a record is issued from the queue, and one more read
is issued ahead of the records. Every macroblock record predicts the next
position of its context in raster order, wrapping to the first column of
the next row at its row end, and the above row of that position is read
before its record arrives. This read waits for every queued record of
another row that writes one of its two columns, because all of them are
older, and for their writes in flight. The next macroblock record takes
the read when it lands on the predicted position, also while the read is
in flight, and any other macroblock record drops it. A dropped read still
returns its beats, and the next read ahead is issued only after them.

A record that needs a prediction is offered to ``hv_mc`` when it enters the
queue. ``hv_mc_out`` collects the prediction in four macroblock buffers, so
``hv_mc`` predicts up to three macroblocks ahead of the one being rebuilt.

The stores of R are listed in the following table.

============================  =================================  ===============
Store                         Size                               Built from
============================  =================================  ===============
Record queue                  8 records                          Flip-flops
Above-row neighbours          8 x 320 bits                       Flip-flops
Read-ahead neighbours         320 bits                           Flip-flops
Residual store                2 RAMs of 16 x 512 bits            ``hv_ram_1r1w``
Residual staging              2 x 512 bits                       Flip-flops
Pixel store                   3,072 bits                         Flip-flops
Output copy                   1 RAM of 16 x 512 bits             ``hv_ram_1r1w``
Prediction buffers            4 RAMs of 16 x 192 bits            ``hv_ram_1r1w``
List-0 hold of the weights    1 RAM of 16 x 254 bits             ``hv_ram_1r1w``
============================  =================================  ===============

A residual word holds the left and right 4x4 blocks of one half of a block
row (8 x 4 samples), and the word address is the bank, the plane group
(luma or chroma) and the block row, so 12 of the 16 words are used. The left half of an even block row and
the right half of an odd one are placed in the first RAM, and the others in
the second. A row of the macroblock, the two chroma rows of a line and an
8x8 block then read one word of each RAM. Residual columns gather in a
staging word per RAM, which is written with the last column of its right
block, so a word is never written in part. The band of the next row, or
the block to be gathered, is read a cycle ahead of its use.

The pixel store stays in flip-flops because intra prediction reads
neighbours from any row and column of it. Each output copy word holds four
rows of a luma band or of a chroma band (Cb and Cr side by side), and the
RAM holds two macroblocks. A row loop writes a band as its fourth row is
built. After an intra 4x4 or 8x8 block completes a luma band, the band is
copied from the pixel store in a cycle without a row write, which is always
before the chroma rows start. The buffer turns when a macroblock finishes,
and D reads the buffer of the last finished macroblock, one beat in the
cycle after its read. The bottom rows of the last finished macroblock are
kept in flip-flops for the above-row write.

Each prediction RAM holds one column of 4x4 luma blocks with their 2x2 Cb
and Cr blocks, so a block is written in one cycle and a pixel beat reads
the same address in all four RAMs. The weight stage reads the list-0 block
of a bi-predicted block from its hold RAM in the cycle after the list-1
block arrives, so the list-1 block waits one cycle in a register. The
prediction RAMs (3,072 bits) and the hold RAM (4,064 bits) are below the
4,096-bit limit of the wrappers, so a technology build makes them from
flip-flops, while the residual and output copy RAMs (8,192 bits each) are
register-file macros.

4. Scheduling and Preemption
============================

The scheduler grants E to one context at a time and changes the grant only
at switch points (every row end, job end, every SWITCH_N macroblocks inside
a row, every NAL boundary and every 4096 bytes of skipped data). The
arbitration is weighted deficit round robin on charged cycles, with the
latency class and the rules of the Harpswell-VDEC Interface Specification,
section 5.

The arbiter (``hv_sched_arb``) keeps a signed deficit for each context.
A scan credits one backlogged context every three cycles in round-robin
order behind the current turn and stops at the first context with credit
that wants E, which becomes the next context of the round. A pass of the
scan that finds no such context doubles the credit that the next pass
adds, up to 128 times weight * QUANTUM, and the pass after one that found
a context adds weight * QUANTUM again. Such a pass stands for the rounds
in which every context repays debt, so the debt of a switch is repaid in
a few passes even at a QUANTUM of a few cycles. A context that
leaves E with credit, at a job end or preempted by a latency-class
context, is marked as owed, so later passes add to its credit instead of
setting it to one quantum. When no context that is due E can run yet,
the holder keeps E at its switch point, and a free E goes to a context
that can run, those with credit first, in a round-robin order of its own.

A holder that ends its job with credit keeps E for its next job. For up to
1,024 cycles after the job end the scheduler shows the arbiter the holder
as if it stood at a switch point, and grants it again once its next job is
ready. A latency-class contender still takes E first. The keep ends early
when the next job waits four cycles for anything other than E's work of
the ended job (``estage_busy``), and the holder is then owed like any
holder that left E with credit.

Each context has two job entries in ``hv_sched_ctx``, picked by the low bit
of the descriptor index. One holds the job that runs or ran last, the other
the job before it while that job's records are pending. The descriptor
store of ``hv_sched_fetch`` and the summary RAM of ``hv_sched_comp`` have
the same two entries per context. The summary keeps the job's tag, so the
next descriptor is read ahead into the other entry while the job runs, also
when that entry's job still has its record pending. Only a failed
descriptor, whose record reads its tag from the store, keeps its entry
until that record is written. A new job may start with one record pending
once E is not busy for its context, and the room that it needs in the
completion ring counts the records of both jobs. The output records of a
context queue in a ring of 17 entries, and the count of those that belong
to the pending job is taken when the next job starts. Window and AXI errors
go to the oldest job without a record. A late E error goes to the job that
E ran last, which is the newest job of the context, because the next job
starts only once E has none of that job's work left.

The record of a job waits for its R and D writes through a job marker.
``hv_sched_fence`` puts a ``REC_JOB`` record of the context into the
E-to-R buffer after each job end, in two entries of the buffer that E does
not count. R passes it to D like the other markers. D takes it only once
its write-back, write-out and NV12 units are idle, so every D write before
it is offered. Each write client answers in request order, so the fence
takes the count of R and D writes that are open or offered when the marker
passes and waits for that many answers of each. The record of the job is
then written once the next job of the context has started, or once the
context is busy nowhere.

E's busy of a context covers every write of E's memory clients (WR_BSFE,
WR_PICMGR, WR_ESAVE and WR_MVP) from the cycle after its request is taken
until its response, whichever context holds E meanwhile. ``hv_estage``
queues the context of each write per client at the request, takes the
queue head at the response, since each client is answered in request
order, and counts the open writes of each context. The next job starts
only when that count and the rest of E's busy are zero for its context,
so the record of a job also follows every E write of the job, the
co-located motion, above-row state, parameter sets, DPB state and save
records included (rule O3).

Records of the next job of the same context wait at the head of the E-to-R
buffer until that fence, because their reference reads may name the slot
that the job before is still writing (Harpswell-VDEC Interface
Specification, section 8.1, rule O2). The wait begins when the job's marker
leaves the head, so the marker must enter the buffer ahead of every record
of the next job. A marker that finds both of its entries taken waits
outside the buffer, and the scheduler starts no job of its context until it
is in (``mark_wait_o`` of ``hv_sched_fence``). Waiting markers queue in
job-end order, one row per context. A context has at most one marker
waiting, so the queue never runs full and a job result never waits for a
marker entry, which would tie a stopped job's result to another job's
fence. E's records of other
contexts still go ahead of a waiting marker, so the last records of a
stopped job never wait for a marker entry. ``hv_top`` holds the MVP's
frame-store reads of the context until the same fence, because the
co-located motion of a direct macroblock may lie in that slot, and
``fence_wait_o`` of the scheduler gives the contexts whose job before the
running one is not yet fenced or whose marker waits outside the buffer. The
wait at the head holds R for every context, and it lasts as long as D takes
to finish the job before and its writes take to be answered. E goes on with
the next job meanwhile, until its share of the buffer is full or the MVP
waits for a read, and those cycles are charged to the next job like any
other wait of E.

At picture start, after slot allocation, the picture manager writes the
in-progress picture record to the work window, so picture-start actions
run once per picture however often the picture is switched out. Marking
and bumping run at picture end.

A switch saves everything that the outgoing context's next macroblock
depends on and that is not in DRAM already. Above-row state is in DRAM.
Each stage writes its own left state when ``REC_SWITCH`` reaches it and
reads it back when the context's next macroblock arrives. The E save
record holds:

- the bit position of the next unread bit with the emulation-prevention
  state, and the end of the current NAL unit;
- codIRange, codIOffset, the needs-initialization flag (set right after an
  I_PCM macroblock) and the dirty context groups with their mask;
- the previous macroblock in decoding order (QP prediction, nonzero
  mb_qp_delta, skip and I_PCM flags), the remaining mb_skip_run and the next
  macroblock address;
- the error bits of the open slice, with those of a gap concealed in front
  of it, which the slice end reports for the damaged flag of the picture;
- the E left-neighbour state and the slice parameter entry image;
- the motion record above-left of the next macroblock, because by the
  switch its DRAM column already holds the left neighbour's record.

The job counters (macroblocks decoded and concealed, and the error bits
of the syntax decoder) are not part of the record. ``hv_estage_cnt`` keeps
them on chip in one entry per context, written and read in a cycle. The
front end also keeps on chip, for each context, the part of its record
that the job end needs: its error bits, the failed flag and the open,
damaged and full flags of the picture. That copy is written with every
front-end save, and only an abandoned restore reads it.

The units write their parts of the save record at the same time, without
waiting for write responses. The syntax decoder parks first. The MVP and
the CABAD save once it has, and the job counters are written after the
MVP has sent its last record. The MVP writes its record once its motion
writes are issued, while their responses are still open, and E reports
the context saved only after those responses are back too, because a
restored MVP takes every column before its saved address as written.
``hv_estage_port`` takes one burst at a
time, lowest unit first, and keeps the write side for that unit until the
burst's last beat. It answers each save write to its unit as soon as the
request is taken and counts the real responses. The
context is saved, and E is released to the scheduler, only when that count
is zero, so a later restore of the context always reads a complete record.
E takes no grant while the count is above zero, and the error bit of every
real response goes into the job's record.

The scheduler keeps the stop up while E saves a job whose budget has run
out, and a drain of the held context acts the same way. E then abandons
the save at whatever step it has reached before it reports the switch.
No unit starts its save after the stop, and no unit waits for the memory
in a save it has begun. ``hv_estage_port`` takes every save write
request and beat of a unit at once and drops it. A request that the
memory port has already been shown is offered from the port's own copy
until it is taken, and so is a beat. The beats still owed to the
requests that the memory has taken are sent by the port with every byte
strobe clear, because the record of an abandoned save is never read.
The syntax decoder leaves ``ST_SAVE`` at once and keeps a held slice
end, the entry image unit ends its open burst at once, and the CABAD
ends its save at the next context group. The front end keeps its saved state until the switch is reported,
so it still takes the job end as it would in a running job, and the
picture is marked in the DPB as a damaged reference. The picture manager
reads the image of the granted context at a resume as well as at a new
job, so this picture end finds the image in its table and does not wait
for a DRAM read after the stop. E sends ``REC_END``
for the entry of a slice open at the switch, or for a slice end that the
syntax decoder had already saved, and then offers the job end. A slice end
that the syntax decoder still holds, because the stop came before its
save, is concealed and ended by that decoder at the job end, so E does
not free it as well. ``hv_estage`` asserts that every entry it allocates
is released once, by an end marker or a direct free, and that none is
left to a context that is switched out or whose job has ended. The
requests, beats and write responses still owed at the save port are
counted down after the job end, so they are not charged to the job, and
the next grant waits for them. At a job end
E does not wait for the reads and motion writes that the MVP has in
flight either. The next grant waits for them as well, and the record
follows the writes through the scheduler's wait for the context's writes.
After the stop the MVP sends its last records without their above and
co-located writes, because a full write queue waits for write responses.
It issues no further read. A direct macroblock whose co-located entry is
not loaded is cut short and leaves as a concealed macroblock, because the
read can return far later than the stop bound allows. The entry lookup
keeps the macroblock's own address under the stop, so the loaded entry of
another macroblock is never taken for it. No row below is decoded in the
stopped picture, and the missing co-located motion belongs to a picture
that is kept only as a damaged reference. The reads in flight at the stop are taken and dropped
when they return. A co-located entry in flight is marked stale and ends
without data, and a slot of the above-row ring in flight is emptied and
does not take its beats. Under a stop every record leaves the MVP within
64 cycles of the stop or of its arrival, whichever is later, not counting
the cycles in which R holds a record back. The job result therefore waits
only for the records of the units to leave E, which the spare entries of
the E-to-R buffer let them do at once.

A stop also reaches E in ``E_SWITCHED``, the cycle in which a complete
save is reported. E then withholds the switch and goes to the job end,
because its entries were already freed on the way there. The stop flop is
set in the cycle in which the charged cycles reach the budget, so a job is
never switched out with its charged cycles past its budget. An error on a write answered
after the job end keeps the context busy in the memory unit until it is
reported, so it joins the job record, and the context halts.

A stop in the front end ends the job from the step it has reached,
without waiting for the picture manager's memory reads and writes or for
a parameter-set store. Every request of the front end stays offered until
it is taken, so the exits are placed where no request is open:

- A slice start is offered to the picture manager only in a cycle in
  which that unit is idle and has no store response open (``pm_idle``),
  so it is taken in the cycle it is offered. A stop before then ends the
  job. A stop after it and before the answer drops the request
  (``pm_drop``). A stop during the slice parameter write of the entry
  ends the write at once, and the front end frees the entry. The picture
  manager finishes the step it is in (an image
  read, a scan, a list modification, the limits or the POC read) and then
  stops. For the first slice of a picture it gives back entry 16, the open
  picture and the last reference slot and writes the image, so the DPB is
  left as it was. The frames of a frame_num gap that were inserted before
  the drop stay, with the output records that their bumping wrote.
- A job whose first slice was not answered has no picture, and its
  end-of-stream flush is not sent either.
- The picture end is offered from the second cycle of ``T_END``, with the
  damaged flag latched in the first. The picture manager takes a request
  whose context is in its table while the write response of its last
  store is still open, and the store of that request waits for the
  response. Picture ends and flushes reach the picture manager through a
  one-entry holder in ``hv_estage_front``, which takes the request at
  once. After a stop the front end ends the job in that cycle, or in the
  cycle the stop reaches it in ``T_END_WAIT``, and the holder drops the
  answer. A stopped job's picture end that finds the holder still busy
  with the request of another context is parked in a one-entry store of
  its context and enters the holder ahead of any new request, so that
  job also ends at once. Marking, bumping and the image store run after
  the job result. The holder keeps the context busy until the
  answer arrives and the picture manager keeps it busy through the
  bumping, so the scheduler takes the output records of the bumping
  before it writes the job record, and the context's next job starts
  only after that work. A context granted in the meantime has its image read
  after that picture end, and the wait is charged to that context. The
  error bits of the dropped answer (ERROR bit 11 of marking, for
  example) leave E on ``late_err_valid_o``, ``late_err_ctx_o`` and
  ``late_err_code_o``. The scheduler adds them to the record of the
  context's pending job and to the ERROR register with that record, as
  for an error of a running job. ``hv_estage`` asserts that they name a
  context that it still reports busy. Slice starts are offered only
  while the holder is empty, owes no answer and has nothing parked, so
  every answer is matched to its request.
- A slice offered to the syntax decoder stays offered. The syntax decoder
  takes it under a stop and ends it at once, and its end marker frees the
  entry. A stop also ends the CABAD's context initialization of a slice
  start, and the CABAD sends no answer for it. The end marker of the slice before, and the records that the MVP
  still holds, leave through the spare entries of the E-to-R buffer, so
  the syntax decoder is idle to take the slice a few cycles after the
  stop.
- A parameter-set store or load that is under way when the job ends
  finishes in the background, with the context, address and PPS number it
  started with, and ``busy_o`` names that context until the store's last
  write response, after which the set is defined. A stop ends the job in
  ``T_STORE`` at once. The store reads its scaling lists and POC cycle
  table from the table buffer that the parser fills, so an SPS or PPS of
  a later job waits in its NAL header until the store has read its last
  beat. That wait and the wait of the later job's own load or store for
  an idle ``hv_bsfe_psmem`` are charged to the later job. A load that a
  new job meets is not kept as loaded.

The damaged flag of the picture end is set by an error of ERROR bits 0 to
5 in the job, by a slice that the syntax decoder ended with an error or
after a concealed gap, and by a picture whose last macroblock the syntax
decoder had not sent by the job end. The last case covers a tail that is
concealed at the job end and a budget that ran out before the last
macroblock. The front end takes the position from each slice end, and
from the syntax decoder's next position when a stop ends the slice before
its end is reported. A removed reference (ERROR bit 11) alone does not
mark the picture.

A direct macroblock that a stop cuts short marks the picture as well. The
MVP raises ``col_wait_o`` while a direct macroblock in the syntax
decoder's output register or in the MVP has not taken its co-located
motion, and ``col_cut_o`` from a cut until the stop falls. The front end
latches the damaged flag in ``T_END`` only once ``col_wait_o`` is low, and
a cut then marks the picture. Under a stop the wait ends within the MVP's
stop bound, and the job result waits for those records anyway. A drain
does not stop the MVP, so it ends the wait at once, and a macroblock
still waiting then marks the picture. A picture end offered without the
flag therefore follows the last co-located wait of its picture, and a
later stop can no longer change any of its macroblocks.

At a switch in mid-slice E reads the outgoing context's slice parameter
entry back from the table into the save record and then sends ``REC_END``
for it, so the entry is freed by D like that of an ended slice and a
context that is switched out holds no entry. The same is done at a
switch between slices while the syntax decoder holds the end of a slice
that stopped short of the picture end, because the macroblocks after it
may still have to be concealed under that slice's parameters.
``hv_estage`` keeps one bit per context that tells whether the save
record holds an image, and the restore allocates the entry from that bit
because the front end is restored at the same time.
That front end can parse its next slice header while the image is
loaded, and its table allocation and writes go ahead of those of the
image.

The image holds only the words that an entry uses (words 0 to 279, 70
rows) and moves one row, a 128-bit beat, a cycle. The save writes it in
five bursts. The restore writes each beat into the new entry as it
arrives. Read beats of the save port return in request order, so a record
asked for behind the image would wait for up to 70 beats. While any other
unit still has its restore to finish, the image therefore keeps one 16-beat
burst in flight, and it issues its remaining bursts at once after that. The entry is allocated before the
syntax decoder's record is read. When the context is drained during the
restore, that record reads as zeros, the decoder takes up no slice and no
end marker names the entry, so E frees it directly after the job result.

Resume reads the save record and the in-progress picture record, allocates
a new slice parameter entry from the saved image, initializes all 1,024
CABAC contexts from the slice QP and cabac_init_idc, overwrites the saved
dirty groups and restores the engine and bit position. Nothing is
re-parsed. The units issue their reads at the same time, and each read
carries its unit in the request tag, so ``hv_estage_port`` routes every
beat to its unit. When several units ask in the same cycle, the port takes
them in the order front end, syntax decoder, MVP, CABAD and entry image,
so the short records go ahead of the image. Two orderings remain. The syntax decoder and the MVP
start once the image unit has allocated the new entry, because they take
its tag, and the CABAD starts once the syntax decoder is restored, because
it initializes its contexts from that decoder's slice header. The CABAD
issues the reads of all its saved groups back to back after the engine
beat. The scheduler names the next context ahead of the switch point,
so its descriptor and first bitstream bytes are fetched while the holder
runs on.

A stop during a restore abandons it, because the record reads can take
as long as the memory makes them. Only the job counters are still
restored after the stop, from their on-chip entry. In the next cycle E
withdraws the request of every other open restore, and each unit leaves
its restore at once in the following state:

- The front end takes its job-end state from its on-chip copy and goes
  to the picture and job end as it would in a running job.
- The syntax decoder and the MVP return to idle with the state they held
  before the restore, so the syntax decoder holds no slice.
- The CABAD returns to idle and ends its context initialization. The
  context store is left part written, which no slice reads, because
  every slice start and every restore initializes all 1,024 contexts
  before the first bin.
- The entry image unit stops loading. An entry that it has allocated is
  freed directly after the job result, as after a drain.

``hv_estage_port`` keeps a read request that it has shown to the memory
port and offers it from its own copy until it is taken, because the unit
has withdrawn it. Every beat that returns for an abandoned restore is
taken by the port and dropped, found by the unit in its tag, and no unit
sees it. Beats that return after the job result are not charged to the
job. The next grant waits in ``E_IDLE`` until no save-port read or write is
open, so no beat of the abandoned restore can reach a unit of that grant.
A unit whose restore is complete at the stop keeps its restored state and
ends the job from it.

The front end's NAL and slice header registers and its active parameter
sets are not part of the save record, so after a resume they hold the
last context parsed. They are read only after the job has parsed a slice
header of its own, and the picture-end and flush requests to the picture
manager carry no slice header.

The syntax decoder takes the above window of the next macroblock ahead
of that macroblock's switch point, so ``hv_mvp_mem`` keeps the above-left
motion record of the last window it handed out and saves that one when the
MVP's next macroblock is the window's. On a resume ``hv_mvp_mem`` starts
the stream's above reads only once the restore has ended, because the
kept record must be in place before the ring reads that column from DRAM.

An above record write blocks the ring's reads of its column from the
cycle in which ``hv_mvp_wr`` takes it until its write response, and a read
of a column is not issued in the cycle in which a write of that column is
taken. In the other order, an above record is not issued to the memory
while a ring read of its column is out, so the read returns the record it
was issued for. A co-located read waits while its frame slot has a
co-located write to answer, also in the cycle in which that write is
taken.

5. Memory
=========

All DRAM traffic goes through ``hv_mem``. A request carries its context,
window, address, burst length, an optional frame slot for the bank-pattern
XOR and a client tag. Reads and writes have separate queues, arbiters and
AXI ID pools (32 and 16). A read is issued only after its response space is
reserved in the client's response buffer, so the R channel is never
backpressured and a full write queue can block only writers. Reference
reads are grouped by DRAM bank before issue and contiguous misses of one
plane are merged into one burst. Bursts are split at 256-byte boundaries,
so a burst is 1 to 16 beats and never crosses 4 KB. The window check runs on
the final address.

Each write client has a completion ring with one entry per request, and
its write responses are returned in request order. The ring has 16
entries, as many as the AXI write ID pool, so one client can keep every
write ID busy. A request is taken only while its client's ring has a free
entry. A burst is issued only when all its data beats are held, so a
client that holds back data stalls the write queue behind it, and never
a read.
Each write client's beats wait in a buffer of 16 beats, one full burst,
held in register-file macros.

A write is dropped only when it falls outside its windows, and it is then
answered with an error. A write that the unit has taken is issued even when
its context is drained or halted before it reaches the AXI port, so the
writes in flight of a drained job and its records reach memory
(Harpswell-VDEC Interface Specification, section 8.2).

The AXI port does not order a read against a later write of the same
bytes, so ``hv_mem_rd`` keeps the work-window reads that it has taken in a
table of 16 entries, each with its context, its beat range and the count of
its bursts still to be answered. A write is compared with the table once,
when it enters the write queue, and it is issued only after every
overlapping read taken before it or in the same cycle has its data back or
has been answered without a burst because its context stopped
(Harpswell-VDEC Interface Specification, section 8.1, rule O7). The read
and write check pipelines are both two cycles long, so a read taken in the
cycle of the write enters the table in the cycle of the compare, and the
compare takes in that read as well. This serves every unit that
reads and rewrites its state in the work window. A work-window read waits
at the client port while the table has no room for it and for the two
requests in the check pipeline. Other reads, reference fetches included,
never wait for the table. A held write holds the write queue behind it,
which relies on every client taking its read responses without waiting
for a write response.

Write bursts of different AXI IDs may land in memory in either order, so a
write burst is issued only when no earlier write burst of any of its bytes
is still without its response, whatever its ID, client or window.
``hv_mem_wr`` keeps the span of every unanswered burst at the port (its
256-byte block and its beats in the block) in flip-flops per write ID. The
burst that comes next to the head of the issue stage is compared with them
a cycle ahead and the result is registered, and the burst issued in that
cycle is compared with it directly, so bursts that overlap nothing still
issue one a cycle. The compare is per 16-byte beat, so writes of different
bytes of one beat also wait for each other. A held burst holds the write
path behind it. The burst it waits for is already past the issue stage with
all its data, so its response needs nothing from the block. This serves
every unit that writes the same bytes twice, such as the above-row states
of E, R and D and the save records of a context.

Reference frames are tiled column by column inside each macroblock, so the
eight luma units of an 8-pixel column are one 128-byte run and a window's
misses in one column merge into two bursts, one per plane. Different frame
slots carry different bank patterns, so the list-0 and list-1 references of
a B picture tend to fall in different DRAM banks.

6. Reference Cache
==================

6.1 Organization
----------------

The MC cache has 64 banks of 2 ways, and the number of sets per bank is
the parameter ``SETS`` of ``hv_mc`` (128 by default, and never fewer). A
line holds an 8x2 luma unit and its 4x1 Cb and Cr pixels under one tag.
The bank index is the low three bits of the line column and line row, so
a bank covers a tile of 64x16 luma pixels.

The set index is formed from the bits above those of the bank and from a
key, which is the frame slot XORed with the context ID. Its top bit is
line row bit 3, so the two macroblock rows that a window spans never
share a set. Each lower bit is the XOR of one line column bit, one line
row bit and one key bit, as given in the following table for 128 sets.

=======  ===========  ========  ========
Set bit  Line column  Line row  Key
=======  ===========  ========  ========
6                     3
5        8            4
4        7            5         0
3        6            6         1
2        5            7         2
1        4            8         3
0        3            9         4
=======  ===========  ========  ========

The line row bits enter in reverse order. A picture up to 4,096 pixels
wide therefore keeps the two macroblock rows of a reference that the
current row reads in distinct sets, and a picture of 1,024x128 pixels
maps each of its tiles to a set of its own. A narrow picture spreads its
rows over every set, and the two references of a B macroblock never map
one line to the same set. A tag holds the context ID, the frame slot and
line row bits 10 to 4, so a hit never crosses contexts. The column bits
and row bit 3 follow from the set index and the tag, so the mapping is
one-to-one. The invalidation of a reused frame slot travels with the
first macroblock record of the new picture and takes effect after every
earlier fill has returned.

6.2 Windows
-----------

The front forms one window per prediction partition and list. It compares
the motion of the sixteen 4x4 blocks of a record in both lists at once
(vector, frame slot, reference index and implicit weight) and merges equal
blocks into a 16x16, 16x8 or 8x16 region, or else per 8x8 quadrant into an
8x8, 8x4, 4x8 or 4x4 region. The partitions of the Recommendation are
found this way without reading ``part`` and ``sub_part``, and direct-mode
blocks merge as far as their vectors allow. A concealed macroblock is one
16x16 window of list 0 at zero motion.

The front copies a record while R still offers it and reads the four
header words of its slice parameter entry (geometry, slot base, slot
stride and weighting mode) before it takes the record. An intra record
passes on to D as soon as it is taken, and D may then free the entry, so
the slot that the first macroblock of a picture invalidates is read while
the entry is certainly held. The header is kept for the next macroblock
of the same context and entry when that record is not the first of its
slice or picture. Explicit weights are read after the record is taken and
kept while every predicted partition has the reference index of the last
read. The table hands out its lowest free entry, so consecutive slices
often carry the same tag, and the tag alone does not show that the entry
still holds the same slice.

A window covers the luma samples of its region with the 6-tap margin only
at a fractional position, and the chroma samples, with one more column or
row only at a fractional chroma position. A 16x16 partition therefore
spans at most 4 line columns and 11 line rows (21x21 luma samples), and
holds at most two lines of one bank. Line coordinates are clamped at the
picture edge before lookup, so a vector far outside any picture corner
reads only clamped edge lines.

6.3 Lookup and Interpolation
----------------------------

A window is looked up in one or two beats. The early beat takes the first
8 line rows of the window and the late beat the other 3, so a beat holds
at most one line in any bank. A beat passes three stages of one cycle
each:

1. Read. Every bank that the beat touches reads the word of its set from
   its own tag RAM.
2. Compare. The bank compares the two tags of the word with the beat's
   line, gated by their valid bits, and the result is registered.
3. Select. Each bank picks its own victim and writes the word back with
   the beat's tag in the chosen way and the window's sequence number.

The word of a set holds, for each way, the valid bit, the tag and the
sequence number of the last window that touched the line. Every window
takes the next sequence number when it enters the window queue. A line
is held, and is never a victim, while its number lies between the head
of the window queue and the last queued window. The late beat of a
window also keeps the way that its early beat took in the same set, from
a register and not from the number, because after a wrap an old line can
carry the number of the window in the select. A held line is never lost
this way, and an old line that a wrap makes look held only costs a stall
until the queue drains. Among free ways the select takes an invalid one
first and then the one with the older number.

The tag RAM returns a set as it was before the write of the read cycle.
The compare therefore takes the word from a register of the last cycle's
tag write, or from the write of the select in the same cycle, when the
set matches. A beat that waits in the compare keeps its corrected word in
a register, because the RAM output is current only in the cycle after
the read. Every compare path stays inside its bank. Beats follow each
other every cycle, so a window that meets no stall of section 6.4 is
looked up in at most two cycles.

Up to 64 looked-up windows wait in the window queue. The misses of a
beat leave as one burst per line column, macroblock row and plane, one
burst a cycle, with up to 64 bursts in flight. The fill table is a ring
in request order. Bursts return in any order and leave the ring in
order, and the fill issuer counts the miss beats whose bursts have all
returned. A window records the count of miss beats pushed up to its own
last beat, and interpolation reads it once the issuer's count has reached
that mark. This covers its own misses and every line that it hit while
the line's fill was still in flight, and a line with a fill in flight is
therefore always held by a queued window.

Interpolation reads one 4x4 block of the head window a cycle, which is 2
line columns by 5 line rows holding 9x9 luma and 3x3 chroma samples. The
lines are registered after the bank read and the samples are picked a
cycle later, so no path crosses the bank multiplexers and the sample
multiplexers together. The weight stage holds the list-0 prediction of
every block of a partition until its list-1 block arrives, and the
prediction of a macroblock is collected in one of four buffers while
another sends its beats to R (section 3.3).

A slot invalidation and the lines of a drained context are removed by a
sweep through the sets, while the windows of other slots and contexts go
on. The sweep reads one set of all 64 banks in a cycle in which the read
and compare stages hold no beat, and writes it back in the next cycle
with the valid bit of every matching line cleared. A beat in the select
waits in the cycle of a sweep write. The word of the sweep takes the
select write of its read cycle from the register of section 6.3, because
the RAM read missed it. Only one sweep runs at a time.

An invalidation notes its sweep when it reaches the select and leaves
at once. Its sweep reads the first set once every miss beat pushed before
it has returned. The clear of a drained context is noted when it rises,
and the sweep of every noted context starts when no other sweep runs. A
window of the swept slot, or of a drained context, does not enter the
lookup until the sweep has ended, and no window enters behind an
invalidation that has not reached the select.

A beat of another slot can still hold a word that was read before the
sweep wrote its set. The compare therefore clears the swept lines of its
word while a sweep runs and in the first cycle of a word read while it
ran, and a select that waits during a sweep clears them in its register,
so that no beat writes a swept line back. The tag RAM has no reset. A
sweep of every line runs after reset, for ``SETS`` + 1 cycles, and no
record enters before it ends.

6.4 Lookup and Hold Rules
-------------------------

The Murphi model (``make model``) checks the lookup of section 6.3 cycle
by cycle, with the two lines of one bank as the two beats of a window and
sequence numbers that wrap at the smallest count that tells the queued
windows apart. To stay within five minutes a cut, the design cut with
drains has one line address and one-line windows, and the design cut
with two line addresses and two-line windows has no drains. Both have a
window queue of two, slot invalidations and the sweep beside the
lookup. Each rule that is cleared in a fault
cut of the model gives the counterexample named in the following table.

===========================================  ================================================
Rule                                         Counterexample without it
===========================================  ================================================
The word write of the way select is          Two back-to-back windows that share a missing
forwarded to the registered compare of       line both miss, and the line is allocated in
every beat behind it, up to the select       both ways
The word write of the read cycle is taken    A beat reads its set in the cycle in which the
from a register into the compare             beat ahead allocates its line, misses, and the
                                             line is allocated in both ways
No window of the swept slot or drained       A beat of the new picture hits a line of the
context enters before the sweep ends, and    old picture
none enters behind an invalidation outside
the select
The sweep word takes the select write of     The sweep writes back a word without the line
its read cycle from the register             that the select allocated, and a later miss
                                             takes the way of a fill still in flight
The compare and the waiting select drop      A beat of another slot writes back a word read
the swept lines of their words               before the sweep, and a line of the old
                                             picture can be hit again
A victim is a way that is not held, valid    A slot invalidation clears a line that a queued
or not                                       window still needs, and another context's miss
                                             takes the way
A line is held while a queued window         A later miss evicts a line that a queued window
touched it last                              has still to read
The late beat holds its early beat's way     An old line whose number has wrapped onto the
through a register                           select's looks held, and the late beat finds no
                                             victim with the queue empty (deadlock)
A window of a draining context waits for     The window leaves the queue with a fill in
its fills                                    flight, and another context takes the way
                                             before the fill writes it
The tag holds the context ID                 Two contexts with equal slot and line hit each
                                             other's lines at once
===========================================  ================================================

The way select stalls in four cases only: no victim is free, the window
queue is full at the last beat of a window, a sweep writes in the same
cycle, or a slot invalidation waits for the end of an earlier sweep. The
early beat's way stays held while the late beat stalls. This cannot deadlock, because a window never needs more than
two lines of one set, so with no window queued and no fill in flight the
window in the select always finds a way. A hit on a line that waits for
its fill keeps the line held and waits, so the line is fetched once. A
beat of a draining context touches no line.

The sweep of a slot invalidation waits for every miss beat pushed before
it. The sweep clears pending lines as well, and a late fill then writes
only the data of an invalid line, so the wait is kept as an ordering
rule. The model found no error without it in the states that it reached
within five minutes, which does not prove the wait unneeded. A drained context
clears only its own lines, because the tag holds the context ID.

6.5 Size
--------

The default of 128 sets holds 16,384 lines. ``SETS`` must not be lower,
because the tag leaves out the line column bits, and a larger value only
adds set bits that the tag repeats.

The data of a bank sits behind two ``hv_ram_1r1w`` wrappers, one for luma
(128 bits) and one for chroma (64 bits). At 128 sets the luma array is
256x128 and maps to four ``fakeregfile_128x64`` macros, and the chroma
array is 256x64 and maps to two, so the data takes 384 macros. The tag
RAM of a bank is one more ``hv_ram_1r1w`` of 128 words of 64 bits, laid
out as in the following table.

==============  ======  ================================================
Field           Bits    Content
==============  ======  ================================================
Valid           1       Line may be hit
Sequence        14      Number of the last window that touched the line
Context         5       Context ID
Slot            5       Frame slot
Line row        7       Line row bits 10 to 4
==============  ======  ================================================

Each way takes 32 bits and the word holds both ways. The tag RAM of a
bank maps to one ``fakeregfile_128x64``, so the cache uses 448 macros
and 3,670,016 bits of RAM (3,145,728 of data and 524,288 of tags). The
window queue adds 64 entries of 587 bits in ten ``fakeregfile_64x64``
macros. No state of a line is kept in flip-flops. The flip-flops of the
cache are sized by the work in flight, as given in the following table.

======================================  ============  ==============
Flip-flops                              One bank      Whole cache
======================================  ============  ==============
Compare, select and write-back words    192           12,288
Sets, hits and early beat               19            1,216
Fill table, 64 entries of 53 bits                     3,392
Sequence numbers, marks and sweep                     201
======================================  ============  ==============

6.6 Read Traffic
----------------

The read traffic is the figure of MEASURE mc traffic: the RD_MC bytes
that ``hv_mem`` accepts, against an uncached fetch of every partition
window in 16-byte beats of the tiled slot (one 8x2 luma unit, or the
4x1 CbCr units of two line rows). The limit is 0.60 on every whole P or
B stream that is not damaged. The following table gives the figures of
the set index of section 6.1. The replay column was printed by
``dv/mc/mc_traffic.py``, which replays the model dumps of the whole
stream through a model of the cache without lookahead. The bound column
replays the same windows through a cache that never evicts, so it is the
traffic of reading once every line that the windows touch.

====================  =========  ========  =====  ======
Stream                Size       Pictures  Bound  Replay
====================  =========  ========  =====  ======
``tall_cavlc``        48x2304    3         0.460  0.482
``tall_cabac``        48x2304    3         0.446  0.482
``wide_cavlc``        4096x48    3         0.406  0.476
``b_pyramid_wide``    1280x128   4         0.488  0.584
``b_pyramid_qcif``    176x144    7         0.384  0.394
``b_pyramid``         64x64      4         0.460  0.460
``b_temporal``        64x64      5         0.376  0.376
``b_spatial``         64x64      3         0.668  0.668
``gap_b_poc1``        64x64      4         0.755  0.755
``cabac_p``           64x64      2         0.934  0.934
``cavlc_p``           64x64      2         1.000  1.000
``cabac_zero_words``  64x64      2         1.000  1.000
``hd_cabac``          1920x1080  3         0.616  0.919
====================  =========  ========  =====  ======

Through ``hv_top``, MEASURE mc traffic printed the replay's own read
bytes on every stream that was run: 0.482 on ``top/tall_cavlc`` (260,448
bytes) and ``top/tall_cabac`` (361,792), 0.476 on ``top/wide_cavlc``
(608,944), 0.394 on ``top/b_pyramid_qcif``, 0.551 on the first three
pictures of ``b_pyramid_wide`` in ``top/b_pyramid_wide_3`` (482,416),
0.460 on ``top/mc_traffic_b_pyramid``, and the bound on the five 64x64
streams at or above 0.668. The unit bench test ``mc/tall_cavlc`` decodes
the same windows through ``hv_mc`` alone and reads 260,576 bytes. The earlier set index took the line column and line row bits in
turn and repeated every 1,024 pixels across and every 128 pixels down.
The lines that the second P picture shares with the first were evicted
in between, and the first three streams read 0.686, 0.659 and 0.608.

A P picture reads every line of its reference at least once. On the
64x64 streams whose first P picture has windows at integer motion that
do not overlap (16 windows of 16 lines and 256 distinct lines in the P
picture of ``cavlc_p``), the bound therefore lies above the limit, and
no mapping or replacement can meet it. ``hd_cabac`` (1920x1080, one I,
one P and one B picture) reuses lines mainly between pictures, because
its B picture reads the two references that the earlier pictures read.
Each reference is eight times the size of the cache, so a least recently
used cache of 256 lines in each bank replays it at 0.919, the same as the
set index of section 6.1, against a bound of 0.616. The replay of
``hd_cabac`` used model dumps that are not committed.

7. Errors and Drains
====================

An error in a stream ends or conceals its slice, sets an error bit and lets
the job complete (Harpswell-VDEC Interface Specification, section 9). A
window violation or AXI error halts the context. Halt and disable are
drains: the context stops at its next macroblock in E, its reads in flight
complete as zeros with an error flag, R and D turn its remaining records
into no-ops that write nothing, and its writes complete. R and D check the
drain at every step of a record, so a record under way stops before its
next write or output, and D drops the held left macroblock and the open
NV12 strips of a draining context. The context reads as idle only when the
memory unit and every stage report none of its work left.

The front end reads parameter sets and slice headers through one element
reader. The view of the bit reader carries the number of bits in front of
the stop bit of the NAL unit, so an element that needs the stop bit or a
bit after it is refused as truncated in the cycle in which it is decoded.
A slice header cut this way sets ERROR bits 0 and 4, and its macroblocks
are concealed. A cut parameter set is dropped with bit 4 alone, because
bit 0 stands for a unit that ended inside a slice.

The drain has two phases in ``hv_sched_ctx``. In ``CS_DRAIN`` the context
waits until none of its work is left, and the memory unit answers its
reads with zeros. A job that was cut then has its records written in
``CS_FINISH``, and the context turns idle or halted once the records are
written and nothing of it is busy again. The stages see ``drain_o``
through both phases, so none of them starts work for the context, and
the D-stage read ahead drops its window base. The memory unit sees
``mem_drain_o``, which is high in ``CS_DRAIN`` only, because the record
writes must reach memory. A descriptor read answered by the drain is not
taken as a load error, and a grant that E has not taken is withdrawn when
its context leaves the active state, so no job starts after a disable or
halt.

A job is cut when the drain meets it running, or when E has already ended
it and the E-to-R buffer, R or D still hold work of the context. Its job
record then has status 5, or 4 for a halt, because R and D turn the
remaining records into no-ops. A job whose only work left is in E's
writes or in the memory unit keeps its own status. D's busy also covers its write responses, so a job whose
macroblocks were all issued to memory is cut too when the drain finds D
waiting for their responses.

In a drain the job records wait until the context is busy nowhere, and so
does the record of a job whose context has no later job started. Besides
the busy outputs of the units, ``hv_top`` counts the records of each
context in the E-to-R buffer and the record that E offers to it, and adds
them to R's busy, with the markers and fences of ``hv_sched_fence``.

D holds the left macroblock until its right neighbour has filtered it. A
slice end writes it and the open NV12 strips out, and until then it counts
as work of its context, so the record of a job that ends in mid-row still
follows every write of the job (Harpswell-VDEC Interface Specification,
section 8.1, rule O3). When a right neighbour follows in a new slice, the
macroblock is written a second time, and that write-out waits until every
write of its context has its response. The memory unit gives each burst
its own AXI ID, and bursts with different IDs may land in any order
(rule O5), so the first copy could otherwise overwrite the filtered one.
Assertion ``a_rewrite_answered`` of ``hv_dbf_wb`` checks it.

8. Budgets
==========

Throughput must average at most 300 cycles per macroblock over the
conforming set of the Harpswell-VDEC Test Plan, section 3, with the DRAM
model at a latency of 150 cycles. The average is the set's total decode
cycles, each stream decoded alone from its doorbell to its last output
record, divided by its total macroblocks. The design budget of each unit
is given in the following table.

=====================  ================================================
Unit                   Budget per macroblock
=====================  ================================================
Front end              16 bits a cycle of CABAC slice data
CABAD                  2 bins a cycle peak, 1.5 on residual-heavy intra
CAVLC                  1 coefficient a cycle
MB syntax and MVP      64 cycles for 16 partitions and both lists
IQ/IT                  48 cycles
Intra                  96 cycles for Intra 4x4 with reconstruction
MC                     64 cycles for a bi-predicted 16x16
Deblocking             96 cycles with every edge filtered
=====================  ================================================

The front end takes up to four raw bytes a cycle from one 16-byte beat of
its bitstream buffer. The emulation-prevention filter passes them on
together, dropping prevention bytes and stopping before a byte that ends
the NAL unit. In CABAC slice data every byte goes to the bit reader at
once. In headers, CAVLC slice data and skipped data the filter holds back
the last nonzero byte and counts the zero run after it instead of
buffering it. Both are released when a later nonzero byte arrives, up to
four bytes a cycle, and the run is dropped at the unit end. Every byte in
the bit reader is therefore followed by more data or by the end mark, so
more_rbsp_data is exact, and a trailing zero run of any length delays it
by about one cycle for every four raw bytes. The start-code search and
the first byte of each unit still pass one byte a cycle. The 1 KB buffer
holds eight 128-byte bursts, so at 16 bits a cycle about 450 cycles of
data are requested ahead of the reader, well beyond 150 cycles of DRAM
latency.

At 150 cycles of DRAM latency, 32 outstanding reads and 16 writes allow 64
read and 32 write bursts per 300-cycle macroblock. The design keeps within
48 read and 24 write bursts per macroblock on average. A switch between two
contexts that are both mid-slice costs at most 600 cycles of E time, and a
latency-class switch fits in 3,000 cycles.

Inside E the residual decoders overlap with the syntax decoder. The CAVLC
decoder parses a block into its levels and runs, answers the syntax
decoder, and hands the block to a coefficient writer that writes one
coefficient a cycle while the next block is parsed. It decodes two
run_before codes a cycle and stops reading runs once no zeros are left. An
intra prediction mode is set in the cycle its last element completes.
Entropy above-row records pass through DRAM, and the last four records
written also fill the read ring of ``hv_mvp`` directly, because in a
narrow picture the record above-right is written just before it is needed.

The syntax decoder requests the next residual block, and in CABAC slices
the next intra 4x4 or 8x8 prediction mode and the y component of an mvd,
while the element before it is still decoded. The context of an mvd y
component does not depend on the x component, so it is requested as soon
as the CABAD has taken the x component. The CABAD and the CAVLC decoder
each hold one such request. The CABAD starts a queued element with the
bins that end the element before it, so its first bin is decoded in the
cycle after the last bin of that element (a handover). Each of the four
outcomes of a cycle's two bins forms its own start, because a block takes
the coded_block_flag of a marked neighbour from the outcome that ends the
block before it. A request that arrives in the cycle of those last bins is
passed on directly. A request that arrives later, up to the answer cycle
of the element before, or one behind an element that failed, starts in
that answer cycle. The CAVLC decoder starts the held block's coeff_token
in the cycle after the last code of the block before, and the block before
answers and goes to the coefficient writer in that cycle from its
registers. This needs the writer to be free then, unless the block before
has no coefficients, and otherwise the block before answers in a cycle of
its own. A block whose left or upper neighbour is the block before it
marks that neighbour in its request, and the decoder puts in the
neighbour's coded_block_flag (CABAD) or total_coeff (CAVLC) itself, so a
request does not change while it waits. A macroblock layer that fails
drops the request that the CABAD still holds, and the CAVLC decoder drops
its own after a block that fails. The residual sequencer then drops its
count of open blocks with them. A CAVLC block that took bits past the end
of a cut unit is found in the cycle after its last code, so a block that
started in that cycle is dropped with it. The CABAD decodes
prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode (or their 8x8
forms) as one element, which answers 8 for a set flag as the CAVLC code
does.

The CABAD answers an element in the cycle after its last bin, except mvd
and mb_qp_delta, whose values pass through the response register first
because the syntax decoder adds to them. After a handover the answer is
formed from the end state that the sequencer kept for that outcome, while
the next element decodes. A residual block answers once the coefficient
FIFO of the CABAD holds none of its coefficients, and its last coefficient
may still be written in the cycle of the answer. An element that has taken
over does not fire until the answer before it has left, so answers stay in
request order. Each coefficient write carries the element and buffer base
of its own bins, because the last sign of a block is written in the first
cycle of the next one. A macroblock is committed only when the CAVLC
writer and the CABAD coefficient output are both idle.

The macroblock layer starts its mb_type request in the first cycle that
the macroblock sequencer spends on the layer. After coded_block_pattern
it goes straight to mb_qp_delta or the residual when
transform_size_8x8_flag is absent, and it reports the
macroblock done for one cycle, the cycle that the residual sequencer has
its last answer in its registers, so the record can leave in the next
cycle.

The cycles that a syntax element costs beyond its bins or codes are listed
in the following table.

============================================  ==============
Element                                       Extra cycles
============================================  ==============
Queued CAVLC block, writer free               0
Queued CABAC element, handed over             0
Queued CABAC element, started at the answer   1
Residual block or intra mode not queued       2
Other CABAC element                           2
CABAC mvd or mb_qp_delta, not queued          3
============================================  ==============

A queued CABAC element is a residual block, an intra prediction mode or
the y component of an mvd. It is handed over only when the syntax decoder
has sent it by the cycle of the last bins of the element before. The
syntax decoder keeps at most two elements open and sends the next one in
the cycle after an answer, so an element whose bins take a single cycle
is followed by one that starts at its answer.

The E-stage bench prints the cycles that the syntax decoder is busy per
macroblock and the bins that the CABAD decodes per cycle in which the
syntax decoder waits on it. The figures of the following table were
printed by ``estage/*`` on the version with the handover and the direct
step after coded_block_pattern, and on the version before them.

==================  ===========  ===========  ==============  ==============
Test                Busy before  Busy after   Bins a cycle,   Bins a cycle,
                                              before          after
==================  ===========  ===========  ==============  ==============
``cabac_i``         446.8        419.2        2.05            2.20
``cabac_i8x8``      393.2        366.3        2.00            2.15
``cabac_p``         112.8        105.2        1.60            1.78
``slices_cabac``    220.2        206.4        1.57            1.74
``constrained``     133.4        125.0        1.76            1.91
``weighted``        124.2        113.6        1.38            1.61
``cavlc_i``         215.4        214.1        n/a             n/a
``cavlc_p``         60.1         59.8         n/a             n/a
==================  ===========  ===========  ==============  ==============

The CABAD unit bench (``cabad/rate_*``) sends one element at a time, so
its rates (1.54 bins a cycle on ``rate_cabac_i``) do not change with the
handover.

D reads the above-row record of a macroblock (the bottom lines of the
macroblock above and its QPs, eight beats) from the work window. The
records of the next four positions in raster order are read ahead into
four slots, and the last eight records that D wrote are kept in a ring,
from which a slot is filled in eight cycles without a memory read. In a
picture up to eight macroblocks wide the record is therefore taken on
chip, because its own write may still wait for its response. A slot is
filled only when no write of its column is pending, and it is read from
memory only after the write response of the column (Harpswell-VDEC
Interface Specification, section 8.1, rule O1). A write
of a column marks a slot of that column as old, also while it fills.

At the shift the left macroblock and the late lines above are parked,
and a background write-out writes them while the next macroblock is
loaded and filtered. With the NV12 copy enabled it also captures their
NV12 lines from the parked copy and emits the strips that are due. An
emission and a write-out share the write client, so each waits for the
other. A slice end, a switch or a new slice waits until a write-out with
NV12 steps has finished, because the strips and their settings must not
change under it.
The macroblock at a row end is not parked. Its write-out and NV12
capture read it from the left half of the store, so the restore of a saved
left macroblock, the only load into that half, waits until that write-out
has ended (assertion ``a_live_left_stable`` of ``hv_dbf_luma`` and
``hv_dbf_chroma``).

The unit bench prints the cycles a macroblock up to the last record
taken, with every response held to 150 cycles and 16 writes in flight.
``dbf/budget_qcif``, ``dbf/budget_b`` and ``dbf/budget_cavlc`` printed
89, 85 and 91 cycles against the budget of 96. At 400 cycles
``dbf/latency400_qcif`` printed 214, because 16 writes in flight then
carry only nine bursts in about 225 cycles. An emission reads the next
beat of a strip line in the cycle in which a beat is taken, so a line
leaves one beat a cycle. With the NV12 copy the captures, emissions and
write-outs of a macroblock still follow one another, and
``dbf/budget_nv12`` printed 180 cycles, which fails the budget (425 at
400 cycles in ``dbf/latency400_nv12``).

The on-chip memories are listed in the following table.

=========================  ==========================================
Memory                     Size
=========================  ==========================================
CABAC context store        1,024 x 7 bits
Coefficient buffer         4 x 384 x 16 bits, 8 lanes
Slice parameter table      4 banks x 1,024 x 32 bits, 4 byte lanes
Reference cache data       64 x 128 sets x 2 ways x 192 bits
Reference cache tags       64 x 128 sets x 48 bits
Reference cache state      253,952 bits, flip-flops
Bitstream buffer           1 KB
Deblocking pixel store     10,752 bits, flip-flops at fixed positions
Deblocking above-row ring  64 x 128 bits
Deblocking read-ahead      4 x 1,024 bits, flip-flops
Deblocking NV12 strips     120 x 128 bits
=========================  ==========================================

9. Motion-Vector Prediction
===========================

``hv_mvp`` takes each macroblock record from the syntax decoder, predicts
the motion of every partition, derives direct prediction and the boundary
strengths, and writes the above-row record and the co-located motion of
the macroblock. Above-row records pass through the work window and
co-located motion through the frame slot of the picture, and
``hv_mvp_mem`` reads both back ahead of the macroblock that needs them.

9.1 Above Records
-----------------

The read ring holds eight above records of 512 bits, placed by
macroblock address modulo 8. While the syntax decoder works on one
macroblock the ring reads up to the above-right record of the macroblock
five places later, so at 300 cycles a macroblock each read is issued
more than 1,200 cycles before it is needed. The DRAM model answers in 75
to 225 cycles after the memory unit's queues. A read of a column whose
last record write has no response yet waits for that response (rule O1 of
the Harpswell-VDEC Interface Specification, section 8.1). A record not yet
written is not read, and the last four records written fill the ring
without a read.

9.2 Co-located Motion
---------------------

Co-located motion is kept in four entries of one macroblock each, placed
by macroblock address modulo 4. When a macroblock of a B slice is taken,
the motion of the next two macroblocks is read. The first macroblock of a
B slice is read as soon as the picture manager has sent the slice's
lists, which is before the front end writes the slice parameters and the
syntax decoder starts the slice. An entry in flight is never replaced, so
its data stays its own.

An entry is tagged with its context, macroblock address and co-located
area address, and it holds the motion of the picture that wrote the area
before the read. Every picture writes its co-located area through the
MVP, and each co-located write drops a loaded entry of the same address
and marks a read of that address in flight as stale. A stale read ends
without data, and the macroblock reads the area again. The writer marks
every frame slot with a co-located write not yet answered, and a read of
a marked slot waits until no co-located write is left (rule O1 of the
Harpswell-VDEC Interface Specification, section 8.1). All marks clear
together when no co-located write is left, so a read can also wait for
writes to another slot, or for writes of another context to the same slot
number.

9.3 Reference Lists
-------------------

The picture manager sends the lists of a slice while the front end holds
its header, and the front end can parse the next slice header before the
first macroblock of the current slice reaches the MVP. The entries of each
slice are therefore staged in a set of their own, named by the context
and the slice parameter entry that the front end allocated for the slice.
The first macroblock of a slice, or the first with a new entry, takes the
staged set of its entry into the active lists. A take that finds no set
keeps the active lists, which is the case for the first decoded
macroblock of a picture that started concealed.

Two sets are staged. A third slice cannot be staged while the first
macroblock of the oldest is still to come, because the front end parses a
slice header only after the syntax decoder has finished the slice before
it, and the syntax decoder holds that slice's first record until the MVP
takes it. A new set replaces a taken set first, and otherwise the older
set, which then belongs to a slice that never reached the MVP (a stopped
job). The assertion ``a_no_lost_set`` of ``hv_mvp_lists`` records every
set replaced before it was taken and fails when a record later takes the
context and slice parameter entry of such a set, so every bench that
contains ``hv_mvp`` checks the argument.

A staged set holds 16 entries per list, which is the most a frame slice
can make active (H.264 Recommendation, clause 7.4.3), so the two sets
take 2,496 bits of flip-flops and stay below the macro threshold. An
entry with a higher index is not staged. The active lists keep 32 entries
per list, and a non-conforming slice with more than 16 active entries
finds the later ones invalid.

9.4 Concealment Source
----------------------

A concealed macroblock copies RefPicList0[0] of the slice of the last
decoded macroblock before it in its picture, as the model does. The
active lists are those of the concealed record's own tag, which differs
from the earlier slice when a gap is concealed in front of a later slice
or a slice fails at its first macroblock, so ``hv_mvp_lists`` keeps the
copy source apart. Each decoded macroblock sets it to list-0 entry 0 of
its lists. A macroblock concealed before the first decoded macroblock of
its picture copies the DPB's most recent reference, which the picture
manager sends with each slice's lists. The copy source and the flag that
no macroblock of the picture was decoded yet are part of the MVP save
record, so a switch changes neither.

The state of ``hv_mvp`` is listed in the following table.

=========================  ==========================================
State                      Size
=========================  ==========================================
Above read ring            8 x 512 bits, flip-flops
Recent above records       4 x 512 bits, flip-flops
Co-located entries         4 macroblocks, flip-flops
Slots with writes pending  32 bits, flip-flops
Staged list sets           2 x 32 entries of 39 bits, flip-flops
Active lists               64 entries of 39 bits, flip-flops
Concealment source         7 bits, flip-flops
=========================  ==========================================

10. Picture Manager
===================

``hv_picmgr`` keeps the DPB of the context that E works on in a table of
16 stored frames and the current picture, and each context's table,
decoding state and marking commands in an image in its work window. The
image is written at every picture start and end. The first slice of a
picture is answered after its lists are sent and before its picture
record is written, so the front end sets up the slice during the store.
The picture end is answered before its store in the same way, so E ends
the job while the image is written. The next request waits for the store.
A request whose context is in the table is taken while the write response
is still open, and its own store waits for that response, because two
writes of one image may land in either order. A request that needs a read
of the image waits for the response as well.

When E takes a new job of a context whose image is not in the table, the
picture manager reads that image at once, while the front end fetches the
bitstream and reads the parameter sets and the slice header. The read
does not wait for the write response of the store before it, whose
context is kept apart for ``busy_o``. A request that arrives first loads
the image itself.

A non-existing frame of a frame_num gap takes the POC of a reference
frame with zero deltas (H.264 Recommendation, clause 8.2.5.2). With POC
type 2 the POC follows from the frame's absolute frame number. With POC
type 1 the POC unit runs once for each inserted frame, which costs a
read of the SPS's cycle table per frame when the cycle has more than one
entry. With POC type 0 the frame gets no POC and stays out of
the B lists.

The concealment source of a slice is the newest reference frame still
marked. Every stored frame carries an age, its rank among the stored
frames. When a frame is stored, an age is incremented only if it and
every smaller age are taken, so the first free age takes up the shift.
Ages therefore stay distinct and below 16, and the order of two frames is
kept however many pictures a context decodes.

10.1 Picture Start
------------------

A picture start runs from the grant of a new job to its first macroblock
out of E. The front end reads the access unit, then the PPS and then the
SPS record from the work window, because the PPS names the SPS, and parses
the slice header before it asks the picture manager. In the E-stage bench
with a fixed memory latency of 150 cycles these three reads take about
500 of the 750 cycles of a ``cavlc_p`` picture start. The picture manager
then spends about 80 cycles on the limits, the POC, a scan for the
concealment source and one 16-cycle scan of the table for each list
entry, and about 80 more pass before the syntax decoder gets the slice.

A start after another context used to wait for the image read as well,
about 175 cycles in the E-stage bench. The read now overlaps the front
end's reads, so a start after a switch costs little more than one
without. The
bound of ``top/picstart_*`` is a quarter of a 16-macroblock picture at
the throughput target of 300 cycles a macroblock, 1,200 cycles, and the
first job of a context, which also parses the parameter sets, is printed
but not checked. The figures before and after the image read at the
grant and the early answer at picture end are listed in the following
table. The E-stage figures come from a trace of ``estage/switch_ten``
with a 150-cycle memory, taken by hand and not part of a test.

========================================  =======================  =====================
Picture start, grant to first macroblock  Before                   After
========================================  =======================  =====================
``top/picstart_alone``, same context      mean 711, worst 794      mean 713, worst 758
``top/picstart_switch``, after a switch   mean 1,051, worst 1,269  mean 824, worst 1,093
``top/picstart_switch``, same context     mean 911, worst 940      mean 949, worst 1,002
E-stage bench by hand, ten contexts       mean 957                 mean 809
========================================  =======================  =====================

10.2 Parameter Sets
-------------------

A parsed SPS or PPS is stored as a 256-byte record in its table in the
work window, the fields in two beats and the scaling lists in fourteen.
The running sums of offset_for_ref_frame of a POC type 1 cycle longer
than one entry go to the SPS's own 1 KB cycle table, one 32-bit word per
entry, so the POC unit reads one beat per picture. The parser buffers the
lists and the sums (78 beats) until the NAL unit has parsed without
error, then ``hv_bsfe_psmem`` writes the record and the table in bursts
of up to 16 beats. A set with an error is not written, and the set stored
before under its id stays in use.

Whether an id is defined is decided on chip. ``hv_bsfe_psmem`` holds a
row per context in a 32x288 RAM, one bit per SPS id and per PPS id, set
by the write response of the record. A row is marked stale at reset and
at the rising edge of the context's enable, and reads as empty until its
next write, so the clear takes no pass over the RAM. A load of a PPS or
SPS whose bit is clear ends at once with the load error, without a read
of the work window, and the slice is concealed with ERROR bit 4.

11. Synthesis
=============

The block is synthesized unit by unit to the ASAP7 cells of the slow
corner, and the unit netlists are linked with ``hv_top`` and timed together
at 333 MHz, as described in Synthesis and Timing, sections 1 to 4. Arrays
above 4,096 bits sit behind ``hv_ram_1p`` or ``hv_ram_1r1w`` and map to the
platform's register-file macros. One store of that size is left outside
them, the table of m and n values of ``hv_cabad`` (65,536 bits), a ROM
that becomes logic. It is written as 32 tables of 128 words of 16 bits,
one for each model and lane, because the layout flow stops on any single
array over 4,096 bits, ROMs included. The macros of the synthesized
netlists are listed in the following table.

=================  ===================================  ==========
Part               Macros                               Bits
=================  ===================================  ==========
``hv_mc``          448 fakeregfile_128x64,              3,702,784
                   8 fakeregfile_64x64
``hv_sched``       10 fakeregfile_128x64                81,920
``hv_dbf``         2 fakeregfile_128x64,                36,864
                   5 fakeregfile_64x64
``hv_iqit``        3 fakeregfile_128x64                 24,576
``hv_mem``         24 fakeregfile_32x46                 35,328
``hv_bsfe``        2 fakeregfile_64x64                  8,192
``hv_regs``        10 fakeregfile_128x64,               89,280
                   5 fakeregfile_32x46
Top level          24 fakeregfile_128x64,               242,240
                   31 fakeregfile_32x46
=================  ===================================  ==========

The bits are the capacity of the macros placed. ``hv_mc`` holds the
reference cache of section 6.5 in 448 macros (384 of data and 64 of tags)
and its window queue in eight. The window queue wrapper places ten
columns of 64 bits, and synthesis removes the two whose read data is never
used.

``hv_regs`` keeps the statistics counters of the 32 contexts in one
``hv_ram_1r1w`` of 32 words of 224 bits. A job record reads the word of
its context in the cycle it arrives and writes the sums back in the next,
and a clearing read does the same with the cleared field. The two never
share a cycle, because the slave does not take a read in the cycle of a job
record. A write is forwarded to a read of the same word in the next cycle,
which the macro would not yet return. The words are zeroed in the 32
cycles after reset, before the slave takes its first access.

The configuration of the contexts is split by the way it is read. The
fields that are read for every context in every cycle stay in flip-flops,
and so does a copy of the work window base, which the R and D stages read
for several contexts in one cycle. The window bases and sizes and the
slot stride are held in the window table. The fields and their storage
are listed in the following table.

===================  ====  ===========================  =============================
Field                Bits  Readers                      Storage and read
===================  ====  ===========================  =============================
Enable               1     ``hv_sched``,                Flip-flops, every context,
                           ``hv_picmgr``,               every cycle
                           ``hv_picmgr_slot``
Class and weight     5     ``hv_sched``                 Flip-flops, every context,
                                                        every cycle
Ring sizes           8     ``hv_sched``                 Flip-flops, every context,
                                                        every cycle
Slot count           6     ``hv_picmgr_slot``,          Flip-flops, every context,
                           ``hv_bsfe``                  every cycle
Work window base     28    ``hv_dbf``, ``hv_rstage``,   Flip-flops (a copy), ten
                           ``hv_estage``, ``hv_bsfe``,  reads of any context a cycle
                           ``hv_picmgr``
Windows              336   ``hv_mem_chk``,              Window table, one context
                           ``hv_sched``,                and window a read
                           ``hv_estage``,
                           ``hv_regs``
Slot stride          28    ``hv_estage``, ``hv_regs``   Window table
===================  ====  ===========================  =============================

The window table has one word of base and size for each context and
window, and the slot stride in the base of a seventh word. It is held in
a base RAM and a size RAM of 256 words of 28 bits each, two
``hv_ram_1r1w`` that map to one 128x64 register file each. Every reader
has its own pair of RAMs. A configuration write reaches the pairs of the
register port and the scheduler in the cycle after the slave takes it,
those of the two memory checks a cycle later and that of the E stage two
cycles later. Each group is written from a register of its own, because
one write register would drive the write-mask pins of every pair through
one gate, which synthesis does not buffer. No reader sees the write
before its pair has it, because a configuration register is written only
while its context is idle or halted and no reader then works for the
context. The RAMs are not
cleared by the reset. A written bit for each word, cleared by the reset,
makes a word that was not written since the reset read as 0. The read
ports are listed in the following table. The data of a read comes in the
cycle after its enable.

===============  ============================================  ==================================
Port             Read                                          Data used
===============  ============================================  ==================================
``hv_regs``      Window or stride register, as the read is     In the decode cycle, with the
                 taken                                         writes of that and the last cycle
                                                               forwarded
``hv_sched``     Descriptor ring base at a fetch issue,        When the fetch pick, the range
                 bitstream window with beat 0 of a             check and the writer hold the
                 descriptor, completion ring base at the       context
                 start of a record write
``hv_mem`` rd    Window of a read request as the check         In stage 2 of the check
                 takes it
``hv_mem`` wr    Window of a write request as the check        In stage 2 of the check
                 takes it
``hv_estage``    Frame window at a grant, slot stride in the   Held for the whole grant
                 cycle after
===============  ============================================  ==================================

Beat 0 of a descriptor owns the scheduler's port, because its range check
cannot wait. A descriptor fetch waits a cycle when it meets beat 0, and
the start of a record write waits for both. ``hv_estage`` passes its copy
of the frame window base and size and of the slot stride to ``hv_bsfe``,
``hv_picmgr`` and ``hv_mvp``. The copy is loaded two cycles after the
grant, long before the first frame-store access of the job, which an
assertion checks.

11.1 Timing Changes
-------------------

The bit reader of ``hv_bsfe`` registers the count of every take and
applies it in the next cycle, so ``br_count_o`` of ``hv_cabad`` and
``hv_cavlc`` ends at a flop of ``hv_bsfe_br``. The view, the end flags,
the head byte and the end offset are computed from the buffer and the
pending count, so a consumer sees the same bits as with a take applied at
once. The view is taken from a window of nine bytes, because a pending
take of up to 32 bits and a bit offset of up to 7 bits come before the 32
bits of the view. The bit position after the pending take is registered
with it, so the view is shifted without an adder in front. The outputs of the reader were compared with those of
the previous reader, run side by side on the same inputs, over the 45
tests of ``dv/bsfe`` without a difference.

``hv_picmgr_table`` registers the set of ages taken in the DPB table,
computed from the next table, and derives the runs of taken ages from
that flop. With the ages, the runs and the entries in one cone, some
nodes are equal only because 16 distinct ages need 16 valid entries, and
the SAT sweep of ABC (``&fraig -x``) did not finish on them, also on the
table synthesized alone. With the flop, ABC maps the whole of
``hv_picmgr`` in under two minutes of CPU time. The assertion
``a_age_run`` checks the runs against those of the current table in every
cycle.
