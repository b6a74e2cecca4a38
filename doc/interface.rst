Interface
=========

Hamadan-MIMO detects uplink layers and precodes downlink layers for a
64-antenna base station. You control it through a 32-bit AXI4-Lite slave and
one level interrupt, and you move data through five 512-bit AXI4-Stream ports.
Everything runs on one clock with one synchronous, active-low reset.

You describe each job, one slot's allocation in one direction, with a
descriptor and push it onto an eight-entry queue. The block then takes the
job's channel estimates and samples or layer symbols group by group, computes
weights for each group, and returns LLRs or equalized symbols on the uplink
and precoded antenna samples on the downlink. Every job ends with exactly one
end-of-job beat on its output port, whether it completed or not.

The uplink runs in exact (Cholesky) mode, in weighted Jacobi mode or in
K-best mode, the downlink in exact mode, and jobs of both directions and modes
can be queued in any mix.

Ports
-----

=====================  =====  ==========  =====================================
Port                   Dir    Width       Content
=====================  =====  ==========  =====================================
``clk``                in     1           575 MHz clock
``rst_n``              in     1           synchronous reset, active low
``s_axil_*``           slave  32 data     registers, 12-bit byte address
``irq``                out    1           level interrupt
``s_axis_ce_*``        in     512         channel estimates, both directions
``s_axis_rx_*``        in     512         uplink antenna samples
``s_axis_sym_*``       in     512         downlink layer symbols
``m_axis_tx_*``        out    512         downlink precoded antenna samples
``m_axis_llr_*``       out    512         uplink LLRs or equalized symbols
=====================  =====  ==========  =====================================

The AXI4-Lite slave has the signals ``awaddr[11:0]``, ``awprot[2:0]``,
``awvalid``, ``awready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``wvalid``,
``wready``, ``bresp[1:0]``, ``bvalid``, ``bready``, ``araddr[11:0]``,
``arprot[2:0]``, ``arvalid``, ``arready``, ``rdata[31:0]``, ``rresp[1:0]``,
``rvalid`` and ``rready``. ``awprot`` and ``arprot`` are ignored.

Every stream has ``tvalid``, ``tready``, ``tdata[511:0]``, ``tuser`` and
``tlast``. The input ports have a 24-bit ``tuser``, and the two output ports
have a 32-bit ``tuser`` and a 64-bit ``tkeep``. The input ports have no
``tkeep``, and every input beat is a full beat.

The top level takes the parameters ``NUM_ANT`` (64) and ``NUM_LAYERS`` (16).
The datapath builds at 16, 32 or 64 antennas and 2, 4, 8 or 16 layers.

Data formats
------------

Samples, estimates and symbols are 16-bit I and 16-bit Q two's complement.
Lane k of a beat occupies ``tdata[32k+31:32k]``, with I in the low half. A
beat holds 16 antennas, one antenna block. Antenna block b holds antennas
16b to 16b+15, and a block is active when at least one of its antennas is
enabled in the job's mask. Lanes of disabled antennas are ignored on input and
treated as zero.

TUSER
-----

===========  ========  ====================================================
Bits         Field     Meaning
===========  ========  ====================================================
[7:0]        TAG       job tag
[17:8]       GROUP     group index within the job, from 0
[21:18]      SYMBOL    OFDM symbol index within the group, 0 to 13
[22]         EOJ       end-of-job beat (outputs only)
[23]         NS        the group's near-singular flag (outputs only)
[27:24]      STATUS    end-of-job status code, zero on data beats
[31:28]      --        zero on outputs
===========  ========  ====================================================

Input ports use bits [21:0] of a 24-bit ``tuser``, and bits [23:22] are
ignored. The CE port ignores SYMBOL.

End-of-job status codes:

=====  ========  ===========================================================
Code   Name      Meaning
=====  ========  ===========================================================
0      OK        every group completed
1      ABORT     aborted by software
2      TAG       a beat with another tag ended the job
3      INDEX     a beat of the job carried an unexpected group or symbol
4      SHORT     TLAST came before the group's expected beat count
5      LONG      no TLAST at the group's expected beat count
=====  ========  ===========================================================

Beat order
----------

A group spans S subcarriers (12, 24 or 48) and 14 symbols, so it holds 14S
resource elements. Let nb be the number of active blocks and L the layer
count.

============  ==================================  ==========================
Port          Order within a group                Beats per group
============  ==================================  ==========================
CE            for each active block in ascending  nb * L
              order, one beat per layer in
              ascending order
RX            symbol, then subcarrier, then       14 * S * nb
              active block; a resource element
              is nb consecutive beats
SYM           symbol, then subcarrier; lane l     14 * S
              holds layer l
TX            one beat per active block per       14 * S * nb
              resource element
LLR           per resource element, in RX order   14 * S * beats per element
============  ==================================  ==========================

On the uplink the CE beat of block b and layer l holds column l of H for
antennas 16b to 16b+15. On the downlink it holds row l of H for the same
antennas, which by reciprocity is the same data. TLAST marks the last beat of
each group on every input port.

On the TX port each resource element of a downlink job gives one beat per
active antenna block, in ascending block order. Lane k of the beat of block b
holds antenna 16b+k as 16-bit I/Q at F=12, lanes of disabled antennas are
zero, and TKEEP is all ones. TUSER carries TAG, GROUP, the SYMBOL of the
element and NS, and TLAST marks the last beat of each group.

On the LLR port each resource element starts a new beat. In LLR mode the
element's LLRs are packed 64 per beat as described in the arithmetic chapter
(layer 0 first, bit 0 first within a symbol), and TKEEP marks the bytes used.
In equalized-symbol mode each element is one beat, lane l holds layer l as
16-bit I/Q at F=12, lanes at or above L are zero, and TKEEP covers 4L bytes.
The SYMBOL field of an output beat is the symbol of its element. TLAST marks
the last beat of each group.

The end-of-job beat follows the job's last data beat on the job's output
port. It has TLAST set, ``tdata`` zero, ``tkeep`` zero, TAG set, EOJ set,
GROUP, SYMBOL and NS zero, and the status code in STATUS.

Register map
------------

All registers are 32 bits wide at word-aligned byte addresses. Unlisted bits
read as zero and ignore writes.

======  ==============  ======  ===========================================
Offset  Name            Access  Content
======  ==============  ======  ===========================================
0x000   ID              RO      0x484D0101: [31:16] 0x484D ("HM"), [15:8]
                                major version (1), [7:0] minor version (1)
0x004   CONFIG          RO      [7:0] NUM_ANT, [15:8] NUM_LAYERS, [19:16]
                                queue depth (8), [24] uplink exact built
                                (1), [25] downlink built (1), [26] Jacobi
                                built (1), [27] K-best built (1)
0x008   CTRL            RW      [0] ENABLE: admit queued jobs (reset 0)
0x00C   STATUS          RO      [0] BUSY (a job is queued or a job context
                                is in use), [7:4] queue level, [9:8] one
                                bit per bank in use, [15:12] one bit per
                                job context in use
0x010   IRQ_STATUS      W1C     [0] DONE, [1] REFUSED, [2] JOB_ERROR,
                                [3] LOST
0x014   IRQ_ENABLE      RW      same bits as IRQ_STATUS (reset 0)
0x018   ERROR           W1C     [3:0] REASON (RO), [8] REFUSED, [9] LOST
0x020   PUSH            WO/RO   write: push the staged descriptor; read:
                                [3:0] reason of the last push (0 accepted),
                                [8] a push has happened since reset
0x024   QUEUE_LEVEL     RO      [3:0] jobs in the queue, dead ones included
0x028   ABORT           WO      [7:0] tag of the job to abort
0x02C   WIN_STATUS      RO      [7:0] CE window tag, [15:8] RX window tag,
                                [23:16] SYM window tag, [24] CE open,
                                [25] RX open, [26] SYM open
0x030   WIN_CLOSE       WO      [0] close CE window, [1] RX, [2] SYM
0x040   CMP_LEVEL       RO      [3:0] records in the completion FIFO
0x044   CMP_HEAD        RO      [7:0] tag, [11:8] status, [12] direction,
                                [31] valid
0x048   CMP_CYCLES      RO      cycles from admission to end-of-job beat
0x04C   CMP_SAT         RO      saturated outputs
0x050   CMP_GROUPS      RO      [15:0] near-singular groups, [31:16] groups
                                output
0x054   CMP_ERRORS      RO      [15:0] port errors, [31:16] stray beats
0x058   CMP_POP         WO      write: drop the head record
0x100   D_CONTROL       RW      descriptor word 0, see below
0x104   D_GROUPS        RW      [9:0] group count
0x108   D_MASK_LO       RW      antenna mask, antennas 31 to 0
0x10C   D_MASK_HI       RW      antenna mask, antennas 63 to 32
0x110   D_MOD           RW      [2l+1:2l] modulation of layer l
0x114   D_REG           RW      regularization σ² (uplink) or α (downlink)
0x118   D_JACOBI        RW      [15:0] Jacobi weight, unsigned F=15
0x11C   D_LLR_SCALE     RW      [15:0] LLR scale, unsigned F=8
0x120   D_POWER0..7     RW      two layers per word: [15:0] layer 2i,
        (to 0x13C)              [31:16] layer 2i+1, unsigned F=14
======  ==============  ======  ===========================================

Address bits [1:0] are ignored. A read from an address that is not listed
returns zero with SLVERR, and a write to one is ignored with SLVERR. Every listed address answers OKAY.
Writes to read-only registers are ignored, and write-only registers other
than PUSH read as zero. Byte strobes are honoured in read-write and
write-one-to-clear registers. A write to PUSH, ABORT, WIN_CLOSE or CMP_POP acts when
any byte strobe is set. A write to ABORT or WIN_CLOSE must set the strobe of
byte 0. The slave accepts the address and data of a write in
either order, takes one transfer per channel at a time, and holds each
response until you accept it.

``irq`` is high while any bit of IRQ_STATUS is set whose IRQ_ENABLE bit is
set. DONE is set when a completion record is written, REFUSED when a push is
refused, JOB_ERROR when the end-of-job beat of a job with a status other
than OK leaves, and LOST when a completion record is lost because the FIFO
is full. A lost record does not set DONE. ERROR.REFUSED and
ERROR.LOST are sticky until you write one to them. ERROR.REASON holds the
reason of the most recent refused push and clears with REFUSED.

Descriptor
----------

You write the descriptor into the staging registers and then write PUSH. The
staging registers keep their values, so you only rewrite what changes between
jobs. A write to a staging register affects only pushes that come after it.

D_CONTROL holds:

=======  ==========  =====================================================
Bits     Field       Meaning
=======  ==========  =====================================================
[7:0]    TAG         job tag, any value
[8]      DIR         0 uplink, 1 downlink
[9]      MODE        0 exact Cholesky, 1 weighted Jacobi
[11:10]  ITER        Jacobi iterations minus one (1 to 4)
[13:12]  GSIZE       0: 12, 1: 24, 2: 48 subcarriers per group
[14]     OUTSEL      0 LLRs, 1 equalized symbols (uplink)
[15]     KBEST       1 K-best mode (uplink, MODE 0)
[20:16]  LAYERS      layer count L, 1 to 16
=======  ==========  =====================================================

Modulation codes are 0 QPSK, 1 16-QAM, 2 64-QAM and 3 256-QAM. Only layers
below L are used. The group count is 1 to 1023. D_REG is unsigned, in units of
the squared estimate LSB. The Jacobi weight ω is 1 to 32768 (ω at most one),
the LLR scale is 1 to 65535 LLR LSBs per nat times 256, and a downlink layer
power is 1 to 65535.

An uplink job in Jacobi mode (MODE 1) runs ITER + 1 iterations with the
weight ω of D_JACOBI, and uses every other uplink field as the exact mode
does.

An uplink job in K-best mode (KBEST 1, MODE 0) has 1 to 8 layers and LLR
output. It uses TAG, GSIZE, LAYERS, the group count, the mask, MOD, D_REG
(σ², which both regularizes the factorization and scales the LLRs) and
D_LLR_SCALE as the exact mode does, and ignores ITER and D_JACOBI. Each
resource element gives one LLR beat of ``sum over l < L of Q[l]`` bytes, in
the layer order and packing of the exact mode, with the list LLRs of the
arithmetic chapter.

A downlink job uses TAG, DIR, GSIZE, LAYERS, the group count, the mask, D_REG
(the regularization α) and the layer powers. The layer power P_l is unsigned
at F=14 and sets the squared norm of layer l's precoder column, so 16384 sends
a unit-power symbol stream out at unit total power across the antennas. MODE
must be exact, and MOD, OUTSEL, D_JACOBI and D_LLR_SCALE are ignored, although
the range checks below still apply to them.

A push is refused when any of the following holds. The reason reported is the
first in the table that applies.

====  ============  ==========================================================
Code  Reason        Condition
====  ============  ==========================================================
1     QUEUE_FULL    eight jobs are queued
2     RANGE         GSIZE is 3, the group count is 0, L is 0 or above
                    NUM_LAYERS, a mask bit at or above NUM_ANT is set, the
                    LLR scale is 0, KBEST and MODE are both 1, or, for Jacobi
                    mode, the weight is 0 or above 32768, or, for the
                    downlink, the power of a layer below L is 0
3     DL_JACOBI     downlink with Jacobi mode
4     NOT_BUILT     K-best mode in a build without it (CONFIG[27] clear)
5     FEW_ANT       fewer than 8 antennas are enabled
6     LAYERS        L is above the number of enabled antennas
7     POWER         downlink, and the largest layer power is above 251 times
                    the smallest (a 24 dB spread)
8     TAG_USED      the tag equals that of a queued job or of a job whose
                    context is in use
9     TAG_WINDOW    the tag equals that of an open discard window on any port
10    KB_DL         downlink with K-best mode
11    KB_LAYERS     K-best mode with L above 8
12    KB_OUTSEL     K-best mode with equalized-symbol output
====  ============  ==========================================================

A refused push never becomes a job. It sets ERROR.REFUSED and its reason and
IRQ_STATUS.REFUSED. A push is decided before its write response, so every read
that the slave accepts after the response shows its outcome.

Jobs
----

The block admits the queue head when CTRL.ENABLE is set, one of the two
configuration banks is free and one of the four job contexts is free. Jobs are
admitted and processed in queue order, and retire in queue order on each output
port. An uplink and a downlink job can retire in either order, so their
completion records can too. A bank is released when the
job's last group has left ingest and the weight build, so the next job's bank
is loaded while the current job is still being applied. A context is freed
when the job's end-of-job beat has left, every port the job uses has reached
it, and no stage holds any more of the job's work. Its tag stays in use until
then, so a tag cannot be pushed again while one of its windows is still
waiting to open.

A job aborted while still queued is dead. It never becomes a port's head, and
its beats are dropped by its windows. It leaves the queue in its turn, takes a
context but no bank, ends at once with status ABORT on every port it uses,
opening its discard windows, and its end-of-job beat follows the previous
job's on its output port. Until then its tag stays in use for the push checks,
but it is not a live tag, so its beats never close another job's window.

A resource element takes the apply array for nb cycles on the downlink,
for the larger of nb and ceil(L/4) cycles on the uplink in exact mode (the
demapper takes four layers a cycle), and for the larger of nb + 1 + K and
ceil(L/4) cycles in Jacobi mode (the matched filter, the initial estimate and
K iterations), so a Jacobi job at 64 antennas runs at 5 + K cycles per
element. A near-singular group of a Jacobi job is built and applied in exact
mode (see the arithmetic chapter), so its elements cost what exact-mode
elements cost. Jacobi elements of one group, and of consecutive
groups with the same iteration count, overlap on the array. A group whose
mode or iteration count differs from the group before it starts when the
earlier group's last iteration has been issued.

A resource element of a K-best job takes the apply array for nb cycles, and
the search takes a new element every 4 cycles, so a K-best job runs at the
larger of nb and 4 cycles per element. Its LLRs follow about 190 cycles after
the element leaves the array. Output beats leave in the order of their
elements, whatever the mode, so the elements of a job behind a K-best job
wait for the search to drain.

Input port rules
----------------

The three input ports are independent flows. The CE port serves every job,
the RX port uplink jobs and the SYM port downlink jobs. Each port works
through the admitted jobs that use it in queue order. The job a port is
working on is its head. A job must be pushed before you send any of its beats.

Each input port takes beats into a two-beat input buffer. A beat is taken in
the cycle TVALID and TREADY are both high. TREADY comes from a register: it is
high in a cycle when rst_n is high and the buffer held at most one beat at the
end of the previous cycle, in which rst_n was also high. It is therefore low
throughout reset and in the first cycle after it.

The CE port can also hold TREADY low while the next beat it takes can start a
group. That is the case when it has taken no beat since reset, when the last
beat it took had TLAST set or was the last beat of the head's current group
by the head's beat count, and while the port resynchronizes after an early
end, as described below. The count takes the beats still ahead of that beat
in the buffer as the head's next beats. It applies only while the head goes
on, so not while the port has no head and not in the cycle in which the head
finishes or ends. The port takes such a beat only when the CE limits
described below would let a group through and the buffer holds no other such
beat, so that a group does not wait at the limits after its beats have been
taken. The wait therefore falls before the handshake of the group's first
beat, and the latency target, which runs from the handshake of the group's
last beat, does not include it. In the first cycle in which a job is the
head, the limits are applied as for a K-best group of no beats, the strictest
group, and the job's own settings count from the next cycle.

Any other beat continues a group by the rules above, but it can still turn
out to start the next job's group: a beat with another tag ends the head with
TAG, and an abort of the head can reach the port after the beat was taken.
While another job that uses the CE port is queued, or admitted and neither
finished on the port nor ended, the port therefore takes such a beat only
while the predicted time described below is at most 780 cycles for a K-best
group of no beats with the build of a group of one or two estimate beats,
with the head's group in progress not counted. Only such a short group can
wait at the front after its last beat is taken, because the later beats of
a longer group stay outside the buffer until its first beat is accepted. The
hold can last as long as that prediction takes to drain, about 200 cycles in
a stream of 64x16 groups. A group that such a beat starts meets the latency
target. In every other cycle TREADY follows the buffer alone.

A job on the port ends early when an abort or a port error on any port ends
it. After an early end the port cannot tell the next job's first beat from a
leftover beat of the ended job, so it resynchronizes. From the cycle after the
end it takes every beat as a beat that can start a group, and only into an
empty buffer, until the head accepts a beat that leaves the buffer empty. The
beats after that one can start a group by TLAST and the count again. The head
ends in the cycle in which its abort or port error reaches the port. A job
that ends while it waits behind the head counts as an end on the port in each
cycle without a head that goes on, from its end until the port reaches it:
the cycle in which a head finishes or ends, and every cycle without a head.
The port cannot hold a group's first beat for the limits while the head's
group is in progress, so it does not count such an end earlier. An abort of
the port's head reaches the port in the cycle in which the slave gives the
write response.

The rules below judge the beat at the front of the buffer. A beat reaches the
front in the cycle after it is taken or in the cycle after the beat ahead of
it leaves, whichever is later, and it is judged in that cycle. A beat leaves
the buffer in the cycle it is accepted or dropped. A beat that the rules hold
stays at the front and is judged again from step 1 in every cycle until it
leaves. Only two things hold a beat: a missing head (step 2), and, for a beat
that step 6 would accept, the CE limits described below or a data path behind
the port that is not ready (a full sample buffer, for one). Step 1 comes
before any hold, so an open window drains the buffer at one beat a cycle, and
steps 3 to 5 act on a beat at once. After a head ends with part of a group
accepted on the port, the data path behind the port closes that group out
before it takes the next job's beats. It can therefore hold the next head's
first beat that step 6 would accept up to the sixth cycle after the end on the
RX and SYM ports, and up to the fourth on the CE port, counting the first
cycle after the end as the first. The beat may be accepted in any of the
cycles from the third up to that one. Throughout this specification, what
happens to an input beat (a drop, an acceptance, a port error, a window close,
a count) happens in the cycle in which it is judged, not in the cycle in which
it is taken.

A beat is judged in this order:

1. If a discard window is open on the port and the beat's tag is the
   window's tag, or is not a live tag, the beat is dropped. A live tag is the
   tag of a queued job that is not dead, or of an admitted job that uses the port and has
   neither finished on it nor ended. A beat with a live tag closes the window,
   and the rules below judge it in the same cycle.
2. If the port has no head, the beat waits at the front of the buffer. A port
   has no head until a job that uses it is admitted, and in the two cycles
   after its head finishes or ends, while the sequencer hands it the next
   job, which becomes the head in the third cycle. A job in line that has
   already ended (by an abort or another port's error) takes two cycles of
   that handover as well and opens its discard window in the first cycle
   after them. The port goes on taking beats until the buffer is full.
3. If the beat's tag is not the head's tag, the head ends with status TAG and
   opens a discard window on this port, and the beat is judged again from
   step 1. This holds both before and after the head's first beat, so a job
   whose beats all carry a wrong tag ends instead of blocking later jobs.
4. If its group index is not the expected group, or on the RX and SYM ports
   its symbol index is not the symbol of the expected resource element, the
   head ends with status INDEX and the beat is dropped.
5. If TLAST is set before the group's beat count, the head ends with status
   SHORT. If TLAST is clear on the group's last beat, the head ends with
   status LONG. In both cases the beat is dropped.
6. Otherwise the beat is accepted. After the last beat of its last group the
   job has finished on this port and the next job becomes the head.

A job that ends early, by a port error or by an abort, opens a discard window
with its tag on every port that it uses and has not finished. The window opens
when the port reaches the job, which is at once if the job is the port's head
and otherwise when every earlier job has finished on that port, so that the
earlier jobs' own beats cannot close it too soon. A port holds at most one
window, and a new window replaces an older one. While a window is open the
port drops beats at the front of the buffer even with no head, so leftover
beats never block the port. WIN_STATUS shows the open windows, with a tag
field of zero while its window is closed. A write to WIN_CLOSE closes the
selected windows in one of the cycles from 3 to 8 after the slave accepts it,
which can also close a window that opens in those cycles. Because an open
window drains the buffer at one beat a cycle, every beat that the port took up
to the cycle in which the slave accepted the write is judged while the window
is still open. You can therefore write WIN_CLOSE as soon as the port has taken
the last leftover beat, and you must send no beat with the window's tag after
the write. A window that opens just after the write, as one does when another
port's error reaches the port, can close too, while beats of its job are still
on their way. A beat with the tag of a closed window is judged from step 2
like any other beat, so it can end the next head with status TAG and open that
head's windows. A beat that a window drops can count as a stray beat (see
Completion records and statistics).

Two limits hold back the input ports. The CE port holds a group's first beat
outside the buffer, by TREADY, while an earlier group is still accumulating
its Gram matrix, or while the predicted time until the apply stage is free for
that group is above 780 cycles. Once taken, such a beat waits at the front
only while an earlier group is accumulating, and not for the prediction. A
beat that step 6 would accept as the first beat of the head's next group but
that the port took as a beat that continues a group, as described above, is
held at the front of the buffer by both limits instead.
The prediction counts
the apply work queued in the W slots at the element costs above and the rest of
the weight build in progress. That build is counted with the larger of its
group's apply work and its build time, because the next group of a job needs
about the same build and cannot start its apply before that build ends. The
prediction also counts the K-best search once, about 203 cycles from an
element's start to its LLR beat with a search of 186 cycles, when the group is
a K-best group or an earlier K-best group is still in apply or in the search.
The search is counted less the group's own estimate beats, because the
latency target runs from the last of them. This keeps every group within the
latency target under load while still letting one group's weights be built
ahead. The RX and SYM ports hold a beat that step 6
would accept while the sample buffer is full. The sample buffer holds 1,344
beats, so you must offer a group's channel estimates before the RX port has
taken 1,344 beats of that group, or the RX port stalls waiting for estimates
that never come. In the same way, the samples of a group must not wait for the
CE port to take a later group's estimates, because the CE limits wait for the
apply work of the earlier groups. For the same reason you must take the
output beats while you offer the inputs: the apply work of a group drains
only as its output leaves, so a host that reads the outputs only after it
has sent every input of a job can stall the CE port for good.

Abort and kill
--------------

A write to ABORT with a tag marks a queued job with that tag dead, or kills an
admitted job with that tag whose end-of-job beat has not been presented. An
abort of a tag that matches neither is ignored. A kill, a port error or a dead
job all have the same effect on the outputs: the job's output is a prefix of
whole resource elements of its normal output, possibly empty and possibly
complete, followed by its end-of-job beat with the status. The data beats that
do appear are exactly those of the normal output. The first event that ends a
job sets its status, and ABORT wins over a port error in the same cycle.
Errors on two ports in the same cycle report the lower-numbered port (CE, then
RX, then SYM) when both beats are judged in the same cycle. An abort reaches
the job's ports up to 8 cycles after the slave accepts the ABORT write, and a
port error found on one port reaches the job's other ports up to 8 cycles
after the cycle in which the beat is judged. Until then those ports go on
judging the job's beats. Other jobs are never affected.

Completion records and statistics
---------------------------------

Every pushed job writes exactly one completion record, whether it completed,
was killed, was dead or ended with a port error. A refused push writes none.
The record is written to an eight-entry FIFO in the cycle the job's
end-of-job beat is accepted, and DONE is set. If the FIFO is full the record
is lost and LOST is set instead. The record, DONE, LOST and JOB_ERROR show in
the registers and on ``irq`` within 8 cycles of that beat, so a read that
returns its data in those 8 cycles may find them either way, and a write of
one to IRQ_STATUS in those 8 cycles may leave the bit set.

CMP_HEAD and the statistics registers show the oldest record and read as zero
while the FIFO is empty. A write to CMP_POP drops the oldest record, and every
read that the slave accepts after the write's response shows the next one.

==============  =================  ==========================================
Statistic       Field              Counted
==============  =================  ==========================================
cycles          CMP_CYCLES         the cycle the end-of-job beat is accepted
                                   minus the cycle the job was admitted
saturated       CMP_SAT            LLRs, equalized-symbol parts and precoded
                                   sample parts clamped by the output
                                   rounding, in the data beats the job
                                   outputs
near-singular   CMP_GROUPS[15:0]   groups whose last data beat was output
                                   with NS set
groups output   CMP_GROUPS[31:16]  groups whose last data beat was output
port errors     CMP_ERRORS[15:0]   port errors found against the job by rules
                                   3 to 5 of the input port rules
stray beats     CMP_ERRORS[31:16]  beats dropped by a discard window while
                                   the job was the port's head and had
                                   accepted no beat on that port
==============  =================  ==========================================

Port errors and stray beats are counted in the cycle their input beat is
judged, and the saturated and group counts in the cycle their output beat is
accepted. Every counter stops
with the end-of-job beat and saturates at its full-scale value (2^32 - 1 for
CMP_CYCLES and CMP_SAT, 65535 for the 16-bit fields).

The saturated and group counts cover only the data beats that leave the
block, so a killed or error-ended job counts the prefix of its output that
appeared, and a group cut short counts in neither group field. A clamp is
counted as the arithmetic chapter defines it: an LLR whose rounded value lay
outside ±127, a part (I or Q) of an equalized symbol of a layer below L that
sat16 clamped, or a part of a precoded sample of an enabled antenna that sat16
clamped. An LLR of a K-best job is counted in the same way. Clamps inside
the weight build, the K-best search and the Jacobi iterations are not
counted, so a Jacobi job counts its output stage exactly as an exact-mode job
does.

A port error ends its job, so a job that completes counts none and a job that
ends with a port error normally counts one. Because the end reaches the job's
other ports up to 8 cycles later (see Abort and kill), an error that another
port finds in that time is counted as well. A job therefore counts at most one
error per port it uses.

A job collects the stray beats of a port from the cycle after it has been
admitted and every earlier job that uses the port has finished or ended
there, which includes the two cycles of the handover before it becomes the
head (step 2). It collects them until the port accepts its first beat or
until it ends, and it stays the port's head until it finishes or ends
there. A beat dropped by rules 4 and
5 is not a stray beat, and a dead job counts none. The beat that ends a head
with status TAG is a stray beat of the next admitted job on the port, if there
is one, and of no job otherwise.

The cycle a job is admitted, and the cycle an abort, another port's error or a
WIN_CLOSE write reaches a port, are not shown at the ports. The testbench
therefore holds CMP_CYCLES, the port errors and the stray count to the bounds
below and checks every other field exactly.

- The job is admitted after the cycle of its push and no later than the first
  cycle in which the ports show it admitted. They show it by a beat of the job
  that left the input buffer before the job ended (shown by the port taking
  the second beat after it, or by TREADY rising after the buffer was full),
  because a beat of a job that has not ended is never dropped by a window, an
  output beat of the
  job, a QUEUE_LEVEL or STATUS read that counts it out of the queue, or a later
  push that fitted in the queue only because the job had left it.
- The error that ended the job surely counts. An error that another port
  finds within 8 cycles of the end may count, and so may an error found within
  8 cycles of an ABORT write, whichever status the job ends with.
- A dropped beat surely counts for the job if the job is known to be admitted
  and no earlier job on the port ended by an abort or another port's error in
  the 8 cycles before. It may count in every cycle in which the job may be the
  head, which includes the cycles before its admission is shown and the 8
  cycles after it ends by an abort or another port's error. A beat that a
  window closed by WIN_CLOSE in the 8 cycles before would have dropped may or
  may not have been dropped. The cycle in which a beat is judged follows from
  the handshakes, as the input port rules give it, except while a beat is
  held. A held beat is judged in every cycle until it leaves, so the bounds
  above hold for each of those cycles.
- The status is that of the first event that ends the job. A port error is
  ordered by the cycle in which its beat is judged. Where two events cannot
  be ordered from what the ports show, or an error falls within 8 cycles of
  an ABORT write, either status is allowed.

Reset
-----

A reset of one cycle is enough, and a longer one has the same effect.
While ``rst_n`` is low, every ready and valid output of the block is low,
``irq`` is low, and no transfer is accepted on any port. Reset clears the
queue, both banks, all job contexts, all discard windows, the completion
FIFO, the sticky errors, IRQ_STATUS, IRQ_ENABLE, CTRL and every staging
register, and discards every beat held inside the block. In the first cycle
after ``rst_n`` returns high, AWREADY, WREADY and ARREADY are high and a
register access is accepted. The stream inputs raise TREADY in the second
cycle after reset, so a beat offered in the first cycle waits one cycle, and
beats taken before a job that uses the port is admitted wait in the input
buffer.

Ordering of meeting requests
----------------------------

Where two requests meet on one resource in one cycle, the outcome is fixed
below, or both outcomes are allowed.

=======================================  =====================================
Requests                                 Outcome
=======================================  =====================================
Abort of a job in the cycle its last     Either outcome. If the end-of-job
data beat is taken, or later             beat has not yet been presented it
                                         carries ABORT after the complete
                                         output. Otherwise the abort is
                                         ignored and the status is OK.
Abort of a retired or unknown tag        Ignored. No status or interrupt.
Abort in the cycle the job is admitted   The job ends with ABORT and produces
                                         no data beats.
Push in the cycle a full queue pops      Refused with QUEUE_FULL. The level at
                                         the start of the cycle counts.
Push of a tag whose context is freed in  Refused with TAG_USED. The state at
the same cycle                           the start of the cycle counts.
Kill while the job's groups are only in  The job ends with its status and no
ingest                                   data beats, and its windows open.
Window close in the cycle a beat with    The beat is dropped and the window
the window's tag is judged               closes.
Staging writes around a push             Writes take effect in the order the
                                         slave accepts them. A push uses the
                                         staging values written before it.
CMP_POP accepted in the cycle a record   The pop counts first, and the record
meets a full FIFO                        is kept.
=======================================  =====================================
