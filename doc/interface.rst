==============================================
Harpswell-VDEC Interface Specification
==============================================

1. Overview
===========

Harpswell-VDEC decodes up to 32 independent H.264 High Profile streams
(8-bit 4:2:0, progressive frames) on one shared engine. Software owns a
*context* per stream. It registers the context's memory windows and frame
slots through the AXI4-Lite port, posts picture jobs to a descriptor ring in
DRAM, and reads job and output records from a completion ring. The block
reads bitstreams and writes tiled reference frames through one AXI4 master.
Every access of a context falls inside that context's own windows, and an
error in one stream never changes what another stream decodes.

This document gives everything that is seen at the ports and in DRAM. The
internal design is described in the Harpswell-VDEC Architecture.

2. Ports, Clock and Reset
=========================

2.1 Port list
-------------

The block has one clock, one reset, an AXI4 master, an AXI4-Lite slave and
an interrupt, as listed in the following table. All signals are sampled on
the rising edge of ``clk_i``.

================================  =====  ======  ===============================================
Port                              Dir    Width   Description
================================  =====  ======  ===============================================
``clk_i``                         in     1       Clock, 333 MHz nominal
``rst_ni``                        in     1       Asynchronous reset, active low
``m_axi_aw*``                     out    \-      Write address: id 6, addr 40, len 8, size 3,
                                                 burst 2, lock, cache 4, prot 3, qos 4
``m_axi_w*``                      out    \-      Write data: data 128, strb 16, last
``m_axi_b*``                      in     \-      Write response: id 6, resp 2
``m_axi_ar*``                     out    \-      Read address, fields as for write address
``m_axi_r*``                      in     \-      Read data: id 6, data 128, resp 2, last
``s_axil_aw*``, ``s_axil_w*``     in     \-      AXI4-Lite write: addr 16, prot 3, data 32,
                                                 strb 4
``s_axil_b*``                     out    \-      AXI4-Lite write response, resp 2
``s_axil_ar*``, ``s_axil_r*``     \-     \-      AXI4-Lite read: addr 16, data 32, resp 2
``irq_o``                         out    1       Level interrupt
================================  =====  ======  ===============================================

2.2 AXI4 master
---------------

The master issues INCR bursts of 16-byte beats (AxSIZE = 4, AxBURST = 1)
that never cross a 4 KB boundary. AxLOCK, AxCACHE, AxPROT and AxQOS are
driven to 0, 4'b0011, 3'b000 and 0. At most 32 read bursts and 16 write
bursts are outstanding. Read responses may return in any order across IDs
and must return in issue order within one ID. The master never
backpressures the R or B channel, because every read is issued only after
space for its whole response is reserved. Write data of a burst follows its
address in order. An SLVERR or DECERR response halts the context that
issued the transaction (section 9).

2.3 AXI4-Lite slave
-------------------

The slave decodes a 16-bit byte address with 32-bit registers. Byte strobes
are honoured only as a whole word: a write whose strobe is not 4'b1111 is
ignored. Every response is OKAY. A read of an unmapped address returns 0.
A read and a write in the same cycle are both served, the write first, so a
read of the written register returns the new value.

2.4 Reset
---------

The block has one clock domain, so a reset of the domain is a reset of the
whole block. While ``rst_ni`` is low, and for the two cycles of its
synchronizer after it rises, no AXI4-Lite channel is ready, no AXI4-Lite
response is valid, no AXI4 master channel is valid, ``m_axi_rready_o`` and
``m_axi_bready_o`` are low, and ``irq_o`` is low. Reset returns every
register to its reset value, disables every context and clears every
pending job, record and transaction inside the block. DRAM contents are not
touched. Because transactions in flight are forgotten, the interconnect and
memory behind the master port must be reset together with the block. The
first AXI4-Lite access may be presented in the first cycle after reset ends
and is accepted once the synchronizer releases.

3. Register Map
===============

3.1 Pages
---------

The register space is divided into a global page and one page for each
context, as the following table shows.

==================  =================  ===============================
Range               Page               Contents
==================  =================  ===============================
0x0000 to 0x03FF    Global             Identification, scheduling, DRAM
                                       map, interrupt, cycle counter
0x0400 to 0x23FF    Context *c*        At 0x0400 + 0x100 * *c*
==================  =================  ===============================

3.2 Global registers
--------------------

The global registers are listed in the following table. RW registers read
back what was written, masked to their fields.

=======  ===============  ====  ===========  ===================================================
Offset   Name             Acc   Reset        Fields
=======  ===============  ====  ===========  ===================================================
0x000    ID               RO    0x48560100   Block identification and version
0x004    CTRL             RW    0            [0] ENABLE: the scheduler grants the engine only
                                             while set
0x008    SWITCH_N         RW    16           [7:0] macroblocks between switch points inside a
                                             row, 0 for row ends only
0x00C    QUANTUM          RW    2048         [19:0] cycles added to a deficit per weight unit
0x010    DRAM_MAP         RW    0x0010020D   [4:0] bank_lo, lowest bank address bit;
                                             [9:8] bank bits minus one; [20:16] row_lo,
                                             lowest row address bit
0x014    IRQ_STATUS       W1C   0            [c] context *c* has new records or halted
0x018    IRQ_ENABLE       RW    0            [c] enables bit *c* of IRQ_STATUS onto ``irq_o``
0x01C    CTX_IDLE         RO    0xFFFFFFFF   [c] context *c* is idle (disabled and drained,
                                             or halted and drained)
0x020    CYCLES_LO        RO    0            Free-running cycle counter [31:0]
0x024    CYCLES_HI        RO    0            Cycle counter [63:32], latched when CYCLES_LO is
                                             read
=======  ===============  ====  ===========  ===================================================

DRAM_MAP is written only while every context is idle. A write at any other
time is ignored, and so is a write with a bank_lo below 8, because a
256-byte burst must not span two banks.

QUANTUM may take any value of its field. With QUANTUM 0 no context gains
credit and weights have no effect. The holder then keeps the engine at
every switch point until its job ends, unless a latency-class context
preempts it (section 5.2), and the engine then passes to the next context
that can run in round-robin order (section 5.1).

3.3 Context registers
---------------------

Each context page holds the registers in the following table, at the page
base plus the offset. Registers marked *cfg* are configuration registers
(section 3.4).

=======  ===============  ====  ======  ===========================================================
Offset   Name             Acc   Reset   Fields
=======  ===============  ====  ======  ===========================================================
0x00     CTRL             RW    0       [0] ENABLE: write 1 to enable, 0 to disable (a drain);
                                        [1] HALT: write 1 to halt (a drain), reads 0.
                                        ENABLE = 1 and HALT = 1 must not be written together
0x04     STATUS           RO    0       [1:0] state (0 idle, 1 active, 2 draining, 3 halted);
                                        [2] job running; [3] backlogged; [4] a frame slot is free
0x08     ERROR            W1C   0       Sticky error bits, table in section 9.2
0x0C     SCHED            cfg   0x10    [0] class, 0 normal, 1 latency; [7:4] weight 1 to 15
                                        (0 acts as 1)
0x10     DESC_PI          RW    0       [15:0] producer index of the descriptor ring, the doorbell
0x14     DESC_CI          RO    0       [15:0] consumer index: descriptors taken by the block
0x18     COMP_PI          RO    0       [15:0] producer index of the completion ring
0x1C     COMP_CI          RW    0       [15:0] consumer index of the completion ring, written by
                                        software after it has read records
0x20     RINGS            cfg   0       [3:0] log2 of descriptor ring entries; [11:8] log2 of
                                        completion ring entries (each 0 to 12)
0x24     SLOTS            cfg   0       [5:0] frame slot count, 0 to 32
0x28     SLOT_STRIDE      cfg   0       [27:0] slot stride in 4 KB pages
0x2C     SLOT_REL         WO    \-      [4:0] index of a slot that software releases
0x30     SLOT_HELD        RO    0       [c] slot held by software: output and not yet released
0x40+8w  WIN_BASE[w]      cfg   0       [27:0] base of window *w* in 4 KB pages
0x44+8w  WIN_SIZE[w]      cfg   0       [27:0] size of window *w* in 4 KB pages
0x80     STAT_JOBS        RC    0       Jobs completed
0x84     STAT_MBS         RC    0       Macroblocks decoded
0x88     STAT_CONCEAL     RC    0       Macroblocks concealed
0x8C     STAT_CYC_LO      RC    0       Charged cycles [31:0]
0x90     STAT_CYC_HI      RC    0       Charged cycles [63:32]
0x94     STAT_ERRORS      RC    0       Jobs whose record has a nonzero error field
=======  ===============  ====  ======  ===========================================================

An RC counter is cleared by a read, which returns the value before the
clear. A read of STAT_CYC_LO also copies bits 63:32 into a holding register,
which a read of STAT_CYC_HI returns, so the two words of one read pair
belong together. A job that completes in the cycle of the clearing read is
counted after the clear and is not lost. Writes to the counters are ignored. The windows *w* are numbered as in the following table.

===  ===============  ===============================================  ======
w    Window           Contents                                         Access
===  ===============  ===============================================  ======
0    Bitstream        Access units named by the descriptors            Read
1    Descriptor ring  Job descriptors                                  Read
2    Completion ring  Job and output records                           Write
3    Frame store      Frame slots: tiled pixels and co-located motion  R/W
4    Work             Parameter sets, DPB state, picture and save      R/W
                      records, above-row state of each stage
5    Output           NV12 copies                                      Write
===  ===============  ===============================================  ======

3.4 Configuration rules
-----------------------

Configuration registers are written only while the context is idle or
halted. A write at any other time is ignored and sets ERROR bit 10
(configuration). Enabling a context is refused, leaving it disabled and
setting ERROR bit 10, when the frame-store window base or SLOT_STRIDE is
not a multiple of the bank pattern block (section 6.3). A write of ENABLE = 1 to an enabled context,
or of ENABLE = 0 to a disabled one, does nothing.

4. Software Interface
=====================

4.1 Rings
---------

The descriptor ring starts at the base of the descriptor window and holds
2^RINGS[3:0] entries of 32 bytes. Entry *i* of the ring is at base + 32 *
(*i* mod entries). The completion ring is laid out the same way in the
completion window with 2^RINGS[11:8] entries. Indices are 16-bit and
free-running. A ring is empty when the producer and consumer indices are
equal, and full when they differ by the ring size. The windows must hold
their rings.

Software posts a job by writing its descriptor and then writing DESC_PI.
The block takes descriptors in ring order and moves DESC_CI when it starts
a job from one. A context runs one job at a time, and its next descriptor
is read while the job before it runs. The next job can start while the
records of the job before it are still pending, but not while those of two
jobs are. A job is started only when the completion ring has room for its
job record and for 17 output records (the most one job can produce), and
for as many again when the records of the job before it are pending,
measured against COMP_CI. A context whose completion ring lacks that room
stays backlogged and is not granted the engine, so records are never
overwritten before software has read them.

4.2 Job descriptor
------------------

A descriptor is 32 bytes of little-endian 32-bit words, as the following
table shows.

====  ========  ============================================================
Word  Bits      Field
====  ========  ============================================================
0     31:0      Bitstream address [31:0] of the access unit
1     7:0       Bitstream address [39:32]
2     31:0      Length of the access unit in bytes
3     31:0      Cycle budget of the job (charged cycles)
4     31:0      Tag, copied into the job record and the output records
5     0         End of stream: output every picture left in the DPB
5     1         NV12 copy enable
6     31:0      NV12 address [31:0]
7     7:0       NV12 address [39:32]
7     31:16     NV12 stride in bytes, a multiple of 64
====  ========  ============================================================

A job is one access unit. A job with parameter sets and no slice is legal
and decodes nothing. The bitstream range must lie inside the bitstream
window, or the job fails with ERROR bit 13 and no access outside the window
is made.

4.3 Job record
--------------

One job record is written for every job, after the job's output records,
as the following table shows.

====  ========  ============================================================
Word  Bits      Field
====  ========  ============================================================
0     7:0       Record type, 0x01
0     11:8      Status: 0 ok, 1 concealed, 2 timeout, 3 failed, 4 halted,
                5 aborted by disable
0     31:16     Error bits of the job (section 9.2, bits 15:0)
1     31:0      Tag of the job
2     31:0      Macroblocks decoded
3     31:0      Macroblocks concealed
4     31:0      Charged cycles [31:0]
5     15:0      Charged cycles [47:32]
6     15:0      Descriptor index of the job
7     31:0      0
====  ========  ============================================================

A job that completes without status 2 to 5 has status 1 when its error
field is nonzero or any of its macroblocks was concealed, and status 0
otherwise. A job whose only error is a dropped slice (bit 5) or a removed
reference (bit 11) therefore has status 1. A window or AXI error (bit 8 or
9) halts the context, and a job that would otherwise have status 0 or 1
then has status 4. This includes an error on a write that is answered
after the entropy stage has ended the job.

4.4 Output record
-----------------

An output record is written for each picture that the bumping process
outputs, in output order, as the following table shows.

====  ========  ============================================================
Word  Bits      Field
====  ========  ============================================================
0     7:0       Record type, 0x02
0     12:8      Frame slot of the picture
0     16        Damaged: a slice error of ERROR bits 0 to 5, a concealed
                macroblock, or a budget that ran out before the picture's
                last macroblock left the entropy stage
1     31:0      PicOrderCnt of the picture
2     15:0      Crop left edge x, pixels
2     31:16     Crop top edge y, pixels
3     15:0      Crop width, pixels
3     31:16     Crop height, pixels
4     31:0      Tag of the job that decoded the picture
5..7  31:0      0
====  ========  ============================================================

The slot of an output record stays held by software (SLOT_HELD) until its
index is written to SLOT_REL. The pixels of the slot are final when the
record is visible, and they are not changed while the slot is held.

4.5 Completion order and interrupt
----------------------------------

The records of a job are written only after every data write of the job
has received its write response. The next job of the context may already
be running and writing. Output records come first, then the job record,
and the records of a context's jobs are written in job order. COMP_PI
moves after the write response of the last record, and the context's
IRQ_STATUS bit is set after that.

A window or AXI error that arrives while the records of a job are pending
is reported in that job's record, also when the failing write belongs to
the next job. A halt or disable that meets a running job while the records
of the job before it are pending writes the records of both jobs in job
order. The running job has status 4 or 5, and the job before it keeps its
own status unless R or D still held some of its macroblocks, which the
drain drops, in which case it has status 4 or 5 as well. A record whose write is
answered with SLVERR or DECERR still counts in COMP_PI, and the context
halts with ERROR bit 9. ``irq_o`` is high while
any bit of IRQ_STATUS AND IRQ_ENABLE is set. IRQ_STATUS bit *c* is also set
when context *c* halts.

4.6 Frame slots
---------------

A context has SLOTS frame slots in its frame-store window, slot *s* at
window base + *s* * SLOT_STRIDE. When an SPS is activated, SLOTS must be
at least the DPB size plus one (the DPB size is max_dec_frame_buffering
when present, otherwise MaxDpbFrames of the level), max_num_ref_frames must
not exceed the DPB size, the picture must not exceed 4096x2304 and the
slots must fit the window. The slots fit when SLOTS * SLOT_STRIDE does not
exceed WIN_SIZE[3] and SLOT_STRIDE covers one slot of section 6.2 (512
bytes a macroblock). Otherwise the job fails (status 3, ERROR bit 6)
and the DPB is unchanged. Marking and bumping run when a picture is
complete, so the DPB holds at most the DPB size of pictures between jobs,
and a context with every output released always has a free slot. A context
whose next picture would find no free slot is not granted the engine until
software releases one.

5. Scheduling
=============

5.1 Weighted deficit round robin
--------------------------------

Only the entropy stage is arbitrated. A context's charged cycles are the
cycles during which it holds the entropy stage, including its save and
restore. A job that starts while the job before it in the same context
still has writes without their responses also holds the entropy stage
while it waits for them (section 8.1, rule O2), and those cycles are
charged to it. Each context has a weight (SCHED[7:4]) and a signed deficit. When
the round-robin pointer reaches a backlogged context its deficit grows by
weight * QUANTUM, capped at that amount, and the context keeps the engine
at switch points while its deficit is positive. Charged cycles are
subtracted as they are spent. Debt is kept while a context is idle.

A pass of the pointer in which no context that wants the engine reaches
a positive deficit stands for rounds in which every context repays debt.
The next pass therefore adds twice as much, up to 128 * weight * QUANTUM,
and the pass after one that found such a context adds weight * QUANTUM
again.

A holder whose job ends with credit left keeps the engine and starts its
next job, once that job's descriptor is read and it has a free slot and
completion-ring room (section 4.1). The engine first finishes the work of
the ended job. The holder is treated as a holder at a switch point, so a latency-class start
(section 5.2) still comes first. When its next job waits for anything else
for more than four cycles, or for more than 1,024 cycles in all, the
holder leaves the engine like any holder whose turn ends at a job end with
credit left.

A backlogged context that cannot run yet, because the engine still has
work of its previous job, the records of two jobs are pending or it has no
free slot, is credited when the pointer reaches it. It keeps that credit while it stays backlogged, as does a
context whose turn ends at a job end with credit left. Each later pass of
the pointer adds weight * QUANTUM to the credit of such a waiting context,
up to 4 * weight * QUANTUM, because the rounds that repay the debt of the
other contexts can pass within a few cycles while it waits. Once it can
run it takes the engine at the next switch point at which the holder has
no credit, ahead of the next context of the round.

E is never left idle at a switch point while a backlogged context can run,
for every QUANTUM value. When no context that is due the engine by the
rules above can run yet, a holder at a switch point keeps the engine, and
a free engine is granted to a context that can run, one with credit
first, in round-robin order. Its charged cycles are subtracted as usual,
so its debt is repaid by later rounds.

Switch points are: every row end, every job end, every SWITCH_N
macroblocks inside a row, every NAL unit boundary, and every 4096 bytes of
NAL data that is skipped or discarded. No input can therefore hold the
engine for longer than one macroblock row or 4096 bytes of parsing.

5.2 Latency class
-----------------

A latency-class context with a pending job preempts a normal-class holder
at the holder's next switch point when its deficit is positive. A
latency-class context that turns from idle to backlogged may preempt once
whatever its deficit, for one switch interval, and after that needs a
positive deficit to preempt again. Between two such debt-free grants a
waiting normal-class context is given at least one switch interval. Two
waiting latency-class contexts share the engine by round robin at switch
points. Every backlogged context therefore waits a bounded number of
grants.

A latency-class job also keeps the engine at the NAL and skipped-data
switch points in front of its first macroblock, until it has been charged
3,000 cycles, so that its parameter sets and SEI do not end a preemption
before any macroblock is decoded.

The start latency of a latency-class job is measured from its DESC_PI write
to its first macroblock leaving the entropy stage. It is at most one row of
the preempted stream plus 3,000 cycles. When the preempted context is
skipping NAL data, its row is the time it takes to skip 4096 bytes. Seen at
the ports, the job's first frame-slot write follows its DESC_PI write by at
most one row of the preempted stream plus 3,000 cycles more than the same
job takes with the engine free.

5.3 Budget
----------

The cycle budget of a job counts its charged cycles. When it runs out the
job stops at once, its macroblocks already inside the pipeline drain, the
picture is kept in the DPB as a damaged reference, and the job record has
status 2 and ERROR bit 7. The charged cycles of such a job pass its budget by
at most 100 cycles, the time the entropy stage takes to stop and save.

A job is judged by its final charged cycles. A job whose charged cycles
pass its budget has status 2 even when it ended by itself in the cycles
after the budget ran out, and a job with status 0 or 1 never passes its
budget. A budget that runs out in the cycle in which a switch completes
ends the job instead of the switch. A job stopped before its first slice
header is accepted has no picture and leaves the DPB unchanged.

6. Memory Layout
================

6.1 Work window
---------------

The work window holds the context's private state at the offsets in the
following table. It must be at least 192 KB. Its contents are written and
read only by the block, and software must not change them while the context
is enabled.

==========  ========  ==========================================================
Offset      Size      Contents
==========  ========  ==========================================================
0x00000     8 KB      Parsed SPS table, 32 entries of 256 bytes
0x02000     64 KB     Parsed PPS table, 256 entries of 256 bytes
0x12000     4 KB      DPB state
0x13000     4 KB      In-progress picture record
0x14000     8 KB      Entropy-stage save record
0x16000     4 KB      Reconstruction-stage save record (left state)
0x17000     4 KB      Deblocking-stage save record (left state)
0x18000     16 KB     Entropy above-row state, 64 bytes per macroblock column
0x1C000     16 KB     Reconstruction above-row state, 64 bytes per column
0x20000     32 KB     Deblocking above-row state, 128 bytes per column
0x28000     32 KB     POC cycle tables, 32 entries of 1 KB
==========  ========  ==========================================================

The layouts inside these areas are internal to the block. Software only
provides the space, zeroes nothing and reads nothing there.

6.2 Frame slot
--------------

A frame slot of a picture that is *W* macroblocks wide and *H* high holds
three areas, as the following table shows, with *N* = *W* * *H*.

==================  =========  ===============================================
Offset in slot      Size       Contents
==================  =========  ===============================================
0                   256 * N    Luma tiles, macroblocks in raster order
256 * N             128 * N    CbCr tiles, macroblocks in raster order
384 * N             128 * N    Co-located motion, macroblocks in raster order
==================  =========  ===============================================

A slot therefore needs 512 * *N* bytes, and SLOT_STRIDE must cover it.

Inside a macroblock's 256 luma bytes the pixels are stored as sixteen 8x2
units of 16 bytes. Unit *u* = 8 * *column* + *row* (column 0 or 1 of 8
pixels, row 0 to 7 of two lines) is at byte 16 * *u*, and holds the 8
pixels of its upper line followed by the 8 pixels of its lower line, left
to right. The units are therefore stored column by column, and the eight
units of one 8-pixel column form one 128-byte run.

Inside a macroblock's 128 CbCr bytes the pixels are stored as sixteen 4x1
units of 8 bytes. Unit *u* = 8 * *column* + *row* (column 0 or 1 of 4
chroma pixels, row 0 to 7) is at byte 8 * *u* and holds Cb0, Cr0, Cb1, Cr1,
Cb2, Cr2, Cb3, Cr3 of its row, left to right.

6.3 Bank pattern
----------------

DRAM_MAP names the bank address bits, bank_lo to bank_lo + bank bits - 1.
Slot *s* has the bank pattern *s* mod 2^(bank bits). Every frame-slot
address that the block issues has the pattern XORed into its bank bits.
The bank pattern block is 2^(bank_lo + bank bits) bytes. The frame-store
window base and SLOT_STRIDE must be multiples of it (section 3.4), so the
XOR never moves an address into another slot or out of the window. The
picture manager prefers a free slot whose pattern differs from that of the
last allocated reference slot.

6.4 Co-located motion
---------------------

The 128 co-located motion bytes of a macroblock hold, for each of the 16
4x4 luma blocks in the order of luma4x4BlkIdx, the motion vector used for
temporal direct prediction (the list 0 vector, or the list 1 vector where
list 0 is not used) as two signed 16-bit values, x then y, at byte 4 * *b*.
Bytes 64 to 95 hold an 8-byte entry for each 8x8 block: byte 0 flags
(bit 0 intra or no reference, bit 1 long-term reference, bit 2 the vector
is from list 1), byte 1 the frame slot of the reference picture, byte 2 the
reference index, byte 3 zero, bytes 4 to 7 the PicOrderCnt of the reference
picture. For a block with bit 0 set, bytes 1 to 7 of its entry are free.
Bytes 96 to 127 are zero. The area is written for every picture,
and read only for B pictures.

6.5 NV12 copy
-------------

When a descriptor enables it, the cropped picture is also written in NV12
form to the output window: the luma plane at the NV12 address with the
given stride, then the interleaved CbCr plane at the NV12 address + stride *
crop height. Each plane row starts at a multiple of 64 bytes. Bytes of a
plane row past the crop width, up to the next multiple of 64, may be
written with any value, and nothing beyond them is written. The copy is
written in 64-byte row bursts gathered over strips of four macroblocks, and
is complete when the job's output record for the picture is visible. The
NV12 copy is written in decoding order when the picture is decoded, so it
belongs to the job that decoded the picture.

7. Windows
==========

Every access of the block belongs to exactly one window of one context,
chosen by the kind of data and never by a bitstream value. The memory unit
checks the final address of every burst, after the bank-pattern XOR,
against that window. A read that would fall outside is never issued and
its data is taken as zeros. A write that would fall outside is dropped. In
both cases the context halts with ERROR bit 8. Other contexts are not
affected.

The windows of different contexts may overlap. The block does not check
this, and the order of accesses of two contexts to one address is free.
The windows of one context must not overlap each other.

8. Ordering and Concurrent Requests
===================================

8.1 Ordering rules
------------------

The block keeps the ordering rules in the following table.

====  ======================================================================
Rule  Statement
====  ======================================================================
O1    A read of data that the block wrote earlier is issued only after that
      write's response
O2    The first reference read of a job waits until every data write of the
      context's earlier jobs has its response
O3    Records follow every data write that they describe, and the interrupt
      status follows the record
O4    Every request completes to the unit that issued it, also while its
      context is halting or being disabled
O5    Within one AXI ID, responses are expected in issue order, and nothing
      more is assumed
O6    A write of bytes that an earlier write of the block covers is issued
      only after that write's response, whatever the AXI IDs of the two
O7    A write of work-window bytes is issued only after every read of those
      bytes that the block took before the write or in the same cycle has
      all its data, so such a read returns the bytes from before the write
====  ======================================================================

Within a context, a read and a write of the same bytes can meet only in the
work window, which the block reads and rewrites while it decodes. Every
other read of data that the block writes follows that write's response (O1
and O2). The block takes at most one write request a cycle, so of two writes
of the same bytes one is always the earlier, and O6 orders them.

8.2 Requests that meet
----------------------

Where two requests can meet on one register, address or resource, the
outcome is as follows.

- A doorbell (DESC_PI write) while a job of the context runs is taken. The
  new descriptors are started in ring order after the running job ends.
- A DESC_PI write that moves the producer more than the ring size ahead of
  DESC_CI is taken as written, and the descriptors are read as they stand.
- A SLOT_REL write in the cycle in which the picture manager allocates a
  slot takes effect for the next allocation. A release of a slot that is
  not held by software is ignored.
- A configuration write while the context is not idle or halted is
  ignored and sets ERROR bit 10.
- A disable (ENABLE = 0) in mid-job drains the context. It stops at its
  next macroblock in the entropy stage, its reads in flight complete to the
  block as zeros, its remaining macroblocks write nothing, its writes in
  flight complete, and the job ends with a job record of status 5. A job
  whose macroblocks were all written before the drain keeps its own status.
  Jobs not yet started are not started, and DESC_CI stays at the first of
  them. The context then reads as idle and its cache lines are invalid.
- A halt (HALT = 1), an out-of-window access or an AXI error response
  drains the context the same way, with status 4 and the state halted.
  The job record of a drained job carries the error bits of its slices
  so far, ERROR bit 8 or 9 when the drain came from the memory, and
  ERROR bit 7 only when the cycle budget had run out before. The slice
  error bits may include errors that the zeros of the failed read cause.
  IRQ_STATUS is set when the halt completes. A halted context takes
  configuration writes, and is enabled again by ENABLE = 0 then ENABLE = 1.
- A halt or disable while transactions are in flight waits for them: the
  context becomes idle or halted only when none of its transactions,
  records or fills remains in the block.
- A second HALT, or a disable, during a drain is taken and changes only the
  final state.
- Two contexts whose windows overlap (section 7) are not ordered against
  each other.
- A write to IRQ_STATUS that clears a bit in the cycle in which the block
  sets it leaves the bit set. A bit set for a record whose COMP_PI move
  comes after the clear has taken effect stays set, so software that clears
  the bit and then reads COMP_PI misses no record.

9. Errors
=========

9.1 Error actions
-----------------

Errors in a stream are contained in its own context. The following table
lists each error and its action. A concealed macroblock copies the
co-located macroblock of RefPicList0[0] of the slice of the last decoded
macroblock before it in its picture. Without such a macroblock, or when
that slice is an I slice or its RefPicList0[0] is a non-existing frame, it
copies the most recent reference picture in the DPB, and without one it is
filled with 128. Concealed macroblocks are not deblocked. No edge of a
concealed macroblock is filtered, also on the side of a decoded neighbour.
A PPS or SPS is undefined when its context has not stored one under its
id since the context was last enabled, whatever the work window holds.

=========================================================  =====================================
Error                                                      Action
=========================================================  =====================================
NAL unit truncated before the end of the slice             Conceal the rest of the slice
Syntax element out of range                                Conceal the rest of the slice
mb_skip_run past the end of the picture                    Conceal the rest of the slice
ref_idx at or above the active count, or naming a missing  Conceal the rest of the slice
or non-existing frame
Slice header error, or undefined PPS or SPS                Conceal the slice's macroblocks
NAL unit cut inside its slice header                       Conceal the slice's macroblocks,
                                                           ERROR bits 0 and 4
SPS or PPS NAL unit cut inside a field                     Dropped with ERROR bit 4. A slice
                                                           that names its id uses the set
                                                           stored before under it, or is
                                                           concealed as for an undefined set
SPS outside 8-bit 4:2:0 frame coding (chroma_format_idc    Dropped with ERROR bit 4. A slice
other than 1, a bit depth above 8,                         that names its id uses the SPS
qpprime_y_zero_transform_bypass_flag 1, or                 stored before under it, or is
frame_mbs_only_flag 0)                                     concealed as for an undefined SPS
Slice that starts at or before the last decoded            Drop the slice
macroblock
Slice that starts after a gap                              Conceal the gap, in raster order,
                                                           before the slice
SPS limits of section 4.6                                  Job fails, picture not decoded
More references than max_num_ref_frames or the DPB size    Oldest short-term references removed
after marking
Cycle budget exhausted                                     Job ends at once, status 2
Window violation, AXI error response                       Context halts, status 4
Macroblocks no slice covered                               Concealed when the job ends
=========================================================  =====================================

9.2 Error bits
--------------

The job record carries the error bits of the job, and the context's ERROR
register collects them until software clears them. The bits are listed in
the following table.

===  ==================  ==============================================
Bit  Name                Cause
===  ==================  ==============================================
0    TRUNCATED           NAL unit ended inside a slice
1    SYNTAX              Syntax element out of range
2    SKIP_RUN            mb_skip_run past the end of the picture
3    REF_IDX             Bad or missing reference
4    HEADER              Slice header error or undefined parameter set
5    SLICE_ORDER         Slice dropped for its first_mb_in_slice
6    SPS_LIMIT           SPS beyond the limits of section 4.6
7    TIMEOUT             Cycle budget exhausted
8    WINDOW              Access outside a window
9    AXI                 SLVERR or DECERR response
10   CONFIG              Configuration write refused
11   DPB_OVERFLOW        References removed beyond max_num_ref_frames
12   MISSING_MB          Macroblocks concealed because no slice decoded
                         them: a gap, the rest of a failed slice, a
                         picture tail
13   DESC                Descriptor names a range outside its window
===  ==================  ==============================================
