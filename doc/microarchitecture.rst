Microarchitecture
=================

Hamadan-MIMO is one pipeline of units on one clock and one synchronous,
active-low reset. The front half works on groups. A group's channel
estimates are accumulated into a Gram matrix, factored, and turned into
weights in a W slot. The back half works on resource elements. Each element's
samples or symbols are multiplied by the weights of its group, demapped or
passed through, and packed into output beats. A job is a run of groups that
share one descriptor, and four job contexts with two configuration banks keep
the groups and elements of up to four jobs apart.

Units
-----

==============  ========================  =====================================
Unit            Submodules                Function
==============  ========================  =====================================
``hmd_regs``    ``hmd_axil``,             AXI4-Lite slave, staging registers,
                ``hmd_push_check``,       push checks, job queue, completion
                ``hmd_queue``             FIFO and interrupt
``hmd_seq``                               admission, banks, job contexts with
                                          tag, status and kill level, order
                                          queues
``hmd_stats``                             per-context counters, completion
                                          record
``hmd_ingest``  ``hmd_ingest_port`` (3),  input buffers, port rules, discard
                ``hmd_ingest_order``,     windows, admission order, estimate
                ``hmd_ce_gate``,          gate, group token, sample buffer
                ``hmd_sample_buf``
``hmd_gram``    ``hmd_gram_stage``,       estimate buffers, Gram accumulation,
                ``hmd_gram_array``,       block floating point, and the
                ``hmd_gram_acc``,         128-lane matrix array
                ``hmd_gram_bfp``,
                ``hmd_gram_round``
``hmd_recip``                             reciprocal and inverse square root
``hmd_chol``    ``hmd_chol_*``,           factorization, substitutions, weight
                ``hmd_precode``,          rows, downlink precoder, Jacobi
                ``hmd_precode_*``,        build, parameter requests, build
                ``hmd_jacobi_build``,     estimate
                ``hmd_jacobi_pivot``,
                ``hmd_jacobi_rows``
``hmd_wbuf``                              two W slots, queued apply work
``hmd_apply``   ``hmd_apply_*``,          slot take, sample issue, 256-lane
                ``hmd_jacobi``            apply array, Jacobi loop, slot
                                          release, output credits
``hmd_demap``   ``hmd_demap_param``,      parameter step, equalized symbols
                ``hmd_demap_llr``,        and LLRs four layers a cycle, TX
                ``hmd_demap_mul``         store, beat assembly
``hmd_egress``                            output beat buffer, port routing,
                                          end-of-job beats, port registers
==============  ========================  =====================================

The primitives ``hmd_skid``, ``hmd_fifo``, ``hmd_ram_sp``, ``hmd_ram_1r1w``,
``hmd_cmul``, ``hmd_add_tree`` and ``hmd_round_sat`` are shared. Each unit
has a bound checker of the same name with the suffix ``_chk`` in
``dv/checkers``.

The datapath units pass the following between them.

======================  ================  ===================================
From                    To                Content
======================  ================  ===================================
``hmd_ingest``          ``hmd_gram``      estimate beats with the group token
``hmd_ingest``          ``hmd_apply``     sample or symbol beats with context,
                                          group, symbol and block
``hmd_gram``            ``hmd_chol``      A, exponent f, token and
                                          estimate-buffer slot
``hmd_chol``            ``hmd_gram``      array ops, estimate reads, slot
                                          release
``hmd_chol``            ``hmd_recip``     pivots, precoder norms, Jacobi
                                          diagonals
``hmd_chol``            ``hmd_demap``     parameter requests, one layer each
``hmd_chol``,           ``hmd_wbuf``      slot claim, record, coefficients,
``hmd_demap``                             shifts, parameters, inverse
                                          diagonal
``hmd_wbuf``            ``hmd_apply``     the oldest ready slot and its record
``hmd_apply``           ``hmd_demap``     results and group table loads
``hmd_demap``           ``hmd_egress``    output beats with their sideband
``hmd_egress``          ``hmd_apply``     one credit per beat that leaves
======================  ================  ===================================

Group token
-----------

The estimate gate builds a 27-bit token for every group it passes to the Gram
stage. The token follows the group through ``hmd_gram`` into ``hmd_chol``,
whose take reads the group's settings from the bank that the token names.

=======  =========  ========================================================
Bits     Field      Meaning
=======  =========  ========================================================
[0]      BANK       configuration bank of the job
[2:1]    CTX        job context
[10:3]   TAG        job tag
[20:11]  GROUP      group index within the job
[21]     FIRST      first group of the job
[22]     LAST       last group of the job
[26:23]  SEQ        count of the groups the gate has passed or dropped
=======  =========  ========================================================

SEQ is carried but not decoded. ``hmd_chol`` copies CTX, TAG, GROUP, FIRST
and LAST into the 87-bit W slot record (``HMD_R_*`` in ``hmd_defs.vh``) and
adds the direction, mode, layer count, active blocks, modulation codes,
output selection, near-singular flag, group size and, for a Jacobi group, the
iteration count and weight. A group in a W slot no longer depends on its
bank. When you follow a group through a trace, its token and later its record
identify it.

Jobs, banks and contexts
------------------------

``hmd_seq`` admits the queue head of ``hmd_regs`` in a cycle in which
CTRL.ENABLE is set, a context is free, a bank is free or the head is dead,
the order queues have room and no ABORT write is accepted. It takes the
lowest free context and bank, and loads the bank with the descriptor and the
context with the tag, direction and bank. A dead job takes a context with its
kill level set and no bank. The input ports and the Gram stage read a job's
settings from its bank.

Five order queues of four entries, one per port, give every port its jobs in
admission order, dead ones included. An admitted job is pushed onto CE, onto
RX and LLR for the uplink, and onto SYM and TX for the downlink. An input
port pops its queue when the job finishes or ends there, and an output port
when the job's end-of-job beat is taken.

A bank is released once the job has finished or ended on every input port
it uses and no group of the job is in the Gram stage, in ``hmd_chol`` or in
the parameter step. Because the apply settings travel in the W slot record,
the next job's bank can be loaded while the current job is still applied. A
context is freed once its end-of-job beat has been taken, every input port
is done with the job, and neither the build side nor apply and egress report
work of the job.

Pipelines
---------

The stage counts that the RTL fixes are listed below.

===========================================  =================================
Pipeline                                     Cycles
===========================================  =================================
Push check (``hmd_push_check``)              6
Matrix array, operands to sums               8
Factorization partial sums, read to result   10
Reciprocal and inverse square root           9
Substitution, operand read to scaled row     15 (19 to the diagonal of A⁻¹)
L column scaling lane                        3
Substitution scaling lane                    4
Apply array, issue to sums                   7, and results 2 cycles later
Jacobi loop, issue to the same element's     13 (9 to the result and 4 in
next pass                                    the update)
Demapper lane                                11
Parameter step                               9 to the request FIFO and 10
                                             from the results to the W slot
===========================================  =================================

The matrix array in ``hmd_gram`` has eight slots of 16 complex multipliers
(18 by 24 bits), each with a 16-term adder tree. The apply array in
``hmd_apply`` has 16 rows of 16 complex multipliers (16 by 16 bits). An
uplink row sums one layer over an antenna block, and a downlink row at 16
layers forms one antenna. The Jacobi loop length of 13 is prime to every
element cost (J6 in the design review).

Memories
--------

Every RAM is an ``hmd_ram_sp`` (sp) or an ``hmd_ram_1r1w`` (1r1w). The other
stores are registers, because their ops read or write them by row as well as
by column. Sizes are at 64 antennas and 16 layers.

The read data of a RAM is valid only in the cycle after a read and is
undefined after a cycle without one, as on the fakeram macros that replace the
wrappers in layout. A unit that needs a word for longer reads its address
again or keeps it in a register. In simulation the wrappers change their read
data in every cycle without a read, so that a test fails on any such use.

====================  ====================  =================  ================
Store                 Unit                  Words x bits       Content
====================  ====================  =================  ================
Sample buffer         ``hmd_ingest``        672 x 1,068 (sp)   1,344 beats, two
                                                               to a word, with
                                                               their sideband
Estimate buffers (2)  ``hmd_gram``          64 x 512 (sp)      one group's
                                                               estimate beats
Gram accumulators     ``hmd_gram``          8 x 17 x 80        upper triangle
                                                               of G
L stores (2)          ``hmd_chol_store``    136 x 36           A, then L
Working stores (2)    ``hmd_chol_store``    16 x 80 x 48       Z, then W
Group records (2)     ``hmd_chol_group``    about 1.4 Kbit     settings,
                                                               pivots, dd and
                                                               estimate of
                                                               one group
K-best L stores (2)   ``hmd_chol_fact``     56 x 36            L by layer and
                                                               position
Jacobi copy of A      ``hmd_jacobi_build``  136 x 36           A
W slots (2)           ``hmd_wbuf``          5 x 16 x 512       weights and R
Jacobi ring           ``hmd_jacobi``        16 x 1,056 (1r1w)  T and T − s of
                                                               each pass
TX store              ``hmd_demap``         16 x 512 (1r1w)    downlink blocks
Output beat buffer    ``hmd_egress``        256 x 557 (1r1w)   output beats and
                                                               their sideband
K-best store          ``hmd_egress``        64 x 555 (1r1w)    K-best LLR beats
                                                               and their
                                                               sideband
Search entries (3)    ``hmd_kbest``         8 x 324 + 27       search
                                                               constants of
                                                               one group
====================  ====================  =================  ================

The Gram accumulators are eight rings of 17 complex 40-bit sums. A working
store has 16 identity and 64 antenna columns. A W slot has four antenna blocks
and the block of R, each word holding 16 antennas of 16 layers, with 64
six-bit shifts, 16 sets of demapper parameters, 16 inverse diagonals and the
record.

Weight build
------------

The weight build turns the Gram matrix of a group into the contents of a W
slot. ``hmd_gram`` accumulates the matrix and ``hmd_chol`` does the rest,
sharing the matrix array with the Gram stage and the reciprocal unit with the
parameter step. ``hmd_chol`` holds up to two groups. While the older group
waits for a W slot or runs its backward substitution, the newer group factors
its matrix and runs its forward substitution, and a group's build can begin
before the previous group has written its weights. At 64 antennas and 16
layers the build takes 413 cycles from a group's last estimate beat to its W
slot being ready on the uplink, 443 on the downlink and 283 in Jacobi mode
(``make test-chol``), against a budget of 560 cycles.

Gram stage and hand-over
~~~~~~~~~~~~~~~~~~~~~~~~

Each estimate beat is written into the group's estimate buffer and into the
fill register of the Gram stage. A full antenna block moves to the compute
register in one cycle, and the fill register takes the next block while the
array works. Slot s of the array pairs row s of the upper triangle with row
NUM_LAYERS − 1 − s, and the array takes L + 1 steps per block above eight
layers and L steps at eight or fewer, the two diagonal steps first. The
regularization enters the diagonal with the first block. The block floating
point stage takes the exponent from the OR of the diagonals, rounds A to
18-bit words and raises ``gh_valid``. The final sums that arrive before the
exponent is known wait in a queue of four, and two rounding lanes take the
oldest two of the queue and the arriving sum, so the queue empties within two
cycles and every later sum is rounded as it arrives.

The take copies A in one cycle and frees the accumulators for the next group,
while the estimate buffer stays owned by ``hmd_chol`` until its last read.
Each take advances a four-bit generation, and the two groups in the build
always have different generations.

Stages and stores
~~~~~~~~~~~~~~~~~

Every group passes through four stages, always in this order.

==========  ===============================================================
Stage       Work
==========  ===============================================================
Take        A into the group's L store, the settings into its group record
Front       factorization and forward substitution, or the Jacobi build
Wait        every forward op has issued, and the group waits to be the head
            and to hold a W slot
Back        backward substitution, the W rows or the downlink precoder into
            the W slot, and the parameter step of an uplink group
==========  ===============================================================

The front stage holds one group, and so does the back stage. The head is the
older group in the build, and the newest is the one taken last. Only the head
claims a W slot, enters the back stage and completes. Groups therefore leave
the build in the order in which they were taken, and one group at a time
writes a W slot. A group alone in the build is the head from its take and
runs with the timing of a build of one group at a time.

``hmd_chol`` has two stores, numbered 0 and 1. A group is given a free store
at its take and keeps it until it leaves. Each store has three parts.

============  ==============  ================================================
Part          Size at 64x16   Content
============  ==============  ================================================
L store       4,896 bits      A from the take, then L from the factorization
Working       61,440 bits     Z from the forward substitution, then W from the
store                         backward substitution
Group record  about 1.4 Kbit  settings, token, generation, f, estimate-buffer
                              slot, pivot inverses and exponents,
                              near-singular flag, dd values, build estimate
============  ==============  ================================================

The store contents are registers without reset, and a group writes every
entry that it reads. The group record is ``hmd_chol_group``, one per store.

==========================  ============  ====================================
User                        Store         Access
==========================  ============  ====================================
Take                        newest group  writes all of A
Factorization               newest group  reads L, writes L columns
Forward substitution        newest group  reads L and Z, writes Z
Backward substitution       head          reads L, Z and W, writes W
Last-term coefficient       either        reads L[m+1][m] for the head and
                                          L[l][l−1] for the newest group
Downlink precoder           head          reads W by antenna column
==========================  ============  ====================================

Every array op carries its store number and generation in a register beside
it, and the substitution pipeline carries the store number down to the write
of the result. Each stage takes all of its settings from one record. The
front stage (factorization, forward substitution, estimate reads, Jacobi
build and build estimate) reads the newest group's record, and the back stage
(backward substitution, W rows, precoder, parameter step and W slot record)
reads the head's. The newest and head pointers are registers, so a stage
does not mix the settings of two groups. The W slot number is kept in the claim
register of the head, because only the head holds a slot.

When a group leaves the front stage its pivot inverses and exponents are
copied into its record, and its backward ops scale with that copy. An uplink
group's dd values are copied as the forward substitution completes them, and
the parameter step reads the group's own values after the next group has
begun its forward substitution.

Factorization and forward substitution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The factorization works column by column. For column j it sends the pivot,
clamped to its threshold, to the reciprocal unit, reads the partial sums of
the next column from the array in two passes of eight rows, scales the column
by the inverse square root of the pivot in the L scaling lanes and writes it
back to the L store. The partial sums of the next column are in place eight
cycles after a pivot request, and the reciprocal unit must take at least that
long to answer, which the bound checker asserts. The pivot lane forms
L[j+1][j] and the next pivot straight from the result. The two reads follow
the pivot result by four and five cycles, and the factorization holds a
returned result in a register until both of those cycles are free of
backward ops. The request itself is held, with its value, until the
reciprocal port takes it.
The partial sums and ar values of the rows are held in ``hmd_chol_rows``,
which also rounds each row's term for the next column.

The forward substitution runs one step behind. Its columns are cut into chunks
of eight, one per array slot. The identity chunks come first (one at eight
layers or fewer, two above, none on the downlink), then two chunks per active
antenna block, whose right-hand side is read from the estimate buffer. An op
of row l sums the terms of rows 0 to l − 2 of its chunk in the array and adds
the term of row l − 1 in a forward lane of the substitution, one per slot
beside the backward last-term lane, which multiplies L[l][l−1] by that row.
The lane reads the row from a register that keeps the last Z row of each chunk
(3,840 bits at 64x16). An op of row l therefore waits for the pivot of row l
and issues at least ten cycles after the op of row l − 1 of its own chunk, so
that the row above has left the scaler by the lane's read, six stages after
the op's own read. A K-best group sums every term in the array, and its op of
row l waits until row l − 1 can be read from the working store, sixteen cycles
after that row's op. The scaled rows are written to the working store, and on
the uplink the identity columns also give dd, the diagonal of A⁻¹. The
estimate buffer is released after the last antenna chunk has been read.

Backward substitution and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the head claims a W slot, once a slot is free and its pivots are known,
and a Jacobi group claims at once. A group alone in the build therefore
claims as its last pivot is accepted, while it is still in the front stage.
The record and the near-singular flag go to the claimed slot first, then the
W rows. A group that is not the head never claims, which lets its front-stage
work run while the head still waits for a slot. Only the writes into the W
slot wait for one. A claim is held off while the head's context is killed and
while the abandon of a killed head's slot is still on its way to
``hmd_wbuf``, so a group that is being dropped does not claim a slot.
The claim, the record, the completion flags, the parameter requests and the
group-done events of the head are kept in ``hmd_chol_head``.

A group moves from the front stage to the wait stage in the cycle in which its
last forward op has issued and its backward wait has run out. The head moves
on to the back stage, and starts its backward substitution, once it holds a W
slot and no factorization read is due, either after a take or after a pivot
that has been accepted. The backward substitution runs from row L − 1 down to
row 0 with a fixed period of max(antenna chunks, 8) cycles a row, which lets
each chunk take the last term of the row below straight from the scaling lane.

The ops of the bottom row read the last Z rows. A head that is also the newest
group, and so alone in the build, adds them in the forward lanes from the
last-row registers instead of in the array, seven cycles after each op issues.
The backward wait lets each last Z row leave the scaler by then, ten cycles
after its forward op. A group taken later writes its first Z row there long
after the bottom row has been read. A head behind a newer group reads the last
Z rows from the working store, where they were written before that group's
take, which follows the head's last forward op by at least 24 cycles.

On the uplink ``hmd_chol_wout`` takes the rows of Wf, finds each row's
exponent from the OR of its magnitudes, rounds the row to 16-bit mantissas and
writes it block by block into the slot, with the row's apply shift. Once dd is
known and the slot is claimed, one parameter request per layer goes to the
parameter step in ``hmd_demap``, which writes 1/μ, the LLR multiplier and the
LLR shift of each layer into the slot.

On the downlink the rows of Wf go to ``hmd_precode`` instead. It sums the
squared magnitudes of each row and sends one inverse square root request per
layer as the row completes. In the cycle in which the last gain is
registered, it starts one pass of 16 cycles over the antenna lanes, lane j of
every antenna block in cycle j. It reads the columns of W of those antennas
from the head's working store, scales each by the layer gains, aligns it to
the antenna's own exponent and writes one granule and shift per block in one
write, block b in lane b of the write bus. ``hmd_wbuf`` takes the write into
the blocks of the slot's record and leaves the others. Every other writer
repeats its row and shift across the bus. The precoder reports the end of the
pass a cycle before its last write, so that ``bld_done`` comes with that write
and the slot is READY in the next cycle. A downlink group has no parameter
step.

Jacobi build
~~~~~~~~~~~~

An uplink group in Jacobi mode is factored as an exact group, and
``hmd_jacobi_build`` runs beside the factorization with its own copy of A. It
requests the reciprocal of every diagonal, one layer a cycle, forms the rows
of R one a cycle as their reciprocals arrive, copies the conjugated estimates
from the estimate buffer into the active blocks, and writes mr and the
matched filter shift of each layer. R goes to a fifth block of the slot and
its row shifts from shift entry 16. When the factorization has clamped no
pivot, dd comes from the reciprocals and the parameter step follows. When it
has clamped one, the forward substitution starts once the Jacobi writes are
finished, and the group completes as an exact group in the same slot with its
near-singular flag set. A Jacobi group therefore keeps its estimate buffer
until it knows that it needs no exact path.

A Jacobi group is taken only into an empty build, and no group is taken while
a Jacobi group is in the build. It runs alone, with the timing of a build of
one group at a time, in either store, also when it falls back to the exact
path.

Taking the next group
~~~~~~~~~~~~~~~~~~~~~

The head completes when its W rows are written, its last parameter request
has been accepted (uplink) and its estimate buffer has been released. The
parameter step can still be finishing, and ``hmd_wbuf`` counts such a slot in
the queued apply work.

``hmd_chol`` takes the next group from the Gram stage when all of the
following hold.

- A store is free and no group is in the front stage.
- The previous group's forward ops have left the substitution pipeline, 24
  cycles after its last forward op, which completes its dd values, its Z rows
  and the release of its estimate buffer. A kill of that group clears the
  wait at once.
- The two factorization reads that follow the take meet no backward op, and
  no backward substitution starts in the cycle of the take.
- The group's context is not killed, and no kill of the newest group falls
  in the same cycle, whose flush would clear the factorization that the take
  starts.
- No Jacobi group is in the build, and a Jacobi group finds the build empty.

The overlap removes the idle of the apply array at a job boundary where the
outgoing job's last group still waits for a W slot or is applied while the
incoming group factors. It cannot start the incoming factorization before the
outgoing group has left the front stage and its forward ops have drained. An
incoming build that outlasts the outgoing group's back stage and apply
together still leaves the array idle for the difference, which is the case
of a short group followed by a 64x16 job (R12 and O9 in the design review).

Shared array and reciprocal unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix array lives in ``hmd_gram`` and takes one op a cycle. The ops of
``hmd_chol`` go first, in this order of priority:

1. the backward substitution of the head,
2. the factorization reads of the newest group,
3. the forward substitution of the newest group.

A Gram step issues in a cycle that ``hmd_chol`` leaves free. The backward
substitution keeps its fixed row period and is never held. A pivot result and
a take therefore wait until the two factorization reads after them are free
of backward ops, and a backward substitution starts only when no
factorization read is due. In the cycle of a backward start neither a pivot
result nor a group is taken, so the start wins when all three fall in one
cycle, and the reads that follow never meet a backward op. The precoder, the
W rows and the parameter step do not use the array. Array results return in
op order after a fixed latency, each to the unit that issued the op and with
the op's store number. The Gram stage flushes its own ops from the array when
its group is killed.

``hmd_chol`` has one request port into the reciprocal unit. The precoder of
the head has it first, the factorization of the newest group second and the
Jacobi build third. A request tag is the 4-bit generation of its group and
the row, and each unit takes only the results of its own group's generation.
The generation advances at every take, so the two groups in the build always
differ, and a value comes back only after 16 takes, long after any response
of a killed group has returned. The Jacobi build's requests carry the
generation with its top bit inverted, which keeps their results from being
taken for pivots of the same group. ``hmd_recip`` gives ``hmd_chol`` every
cycle it asks for, and the parameter step waits for a cycle without it. The
parameter step has a reciprocal unit of its own for 1/ν², which takes its
request in the same cycle as the shared unit takes 1/μ, so both results of a
layer come back together.

Kill
~~~~

A kill of a context ends only that context's group in the build, whatever
its stage. The group's store is freed, its ops are dropped from the op
register, the array operands and the substitution pipeline by their store
number, its estimate buffer is released if it still holds it, and its W slot
is abandoned if it holds one. The other group and its store are left as they
were.

A kill of the newest group also clears the factorization, with its pivot
request and any held pivot result, the forward schedule with its backward
wait and drain timer, the Jacobi build and the fallback to the exact path.
The next take then does not wait for a forward op that cannot issue. A kill of
the head clears the backward schedule, the W row writer, the precoder and the
parameter step, and the next claim waits for the abandon of the old slot.

==============  =============================================================
Group killed    Result
==============  =============================================================
Newer group     Its front or wait stage is emptied. The head continues, and
                the next group can be taken.
Older group     Its stage is emptied. The newer group becomes the head,
                claims a W slot and moves on as soon as its own stage allows.
Both            Both stores are freed and the build is empty.
==============  =============================================================

A group gives exactly one group-done event as it leaves, and a group that
completes in the cycle of its kill gives only the kill's. When the head and
the other group leave in the same cycle, the head's event goes first and the
other follows one cycle later. The estimate buffer is released once per
group, by its last read or by the kill, whichever comes first.

Pivot clamp
~~~~~~~~~~~

A pivot below its threshold is clamped and sets the near-singular flag of the
factorization, which is cleared at every take and by a kill of the newest
group. While a group is in the front stage its flag is the factorization's.
As the group leaves the front stage the flag is copied into its record and
does not change again. The W slot record and any later raise of the slot's
flag use the head's flag alone, so a clamp never marks the other group. A
Jacobi group with a clamped pivot falls back to the exact path after its
Jacobi writes, and its flag is raised on its slot after the record.

W slots
-------

``hmd_wbuf`` holds two W slots. One group is applied from one slot while the
next group is built into the other. Each slot is in one of four states.

============  =============================  =================================
State         Entered                        Left
============  =============================  =================================
FREE          at reset, on release by apply  when a build claims it, the
              or on a kill                   lowest free slot first
BUILDING      on the claim                   for READY once the W rows are
                                             written and, on the uplink, the
                                             parameters too, or for FREE on
                                             a kill
READY         when every write is done       for IN_USE when apply takes it,
                                             or for FREE when the job is
                                             killed
IN_USE        when apply takes the slot      for FREE when apply releases it
============  =============================  =================================

The record is written in the cycle after the claim. A slot takes writes only
while it is BUILDING, and its near-singular flag can still be raised after the
record. The bound checker asserts that no write reaches a READY or IN_USE
slot.

Slots go to apply in build order. ``hmd_wbuf`` offers the oldest slot that
apply has not taken once it is READY, with the near-singular flag merged into
the record. Apply takes the offered slot when the first beat of its group is
at the head of the sample stream, no element of the slot's previous group is
still in the demapper or the output buffer, the output buffer has room for
the group's first element, the demapper is free, the mode and iteration count
allow the group to start, and no Jacobi pass owns the array in that cycle.
The take loads the slot's shifts into apply, and the record, the parameters
and the output layout into the demapper's table entry of that slot. Each slot
has its own entry in both, which lets the previous group's last elements
finish with their own values.

Apply releases an exact or downlink slot when the group's last element has
issued. A Jacobi slot is released once its last element has left the loop,
because every pass reads R, the row shifts and the inverse diagonal of its
slot. Two releases that fall in the same cycle go one after the other.

Estimate gate
-------------

The CE port holds the first beat of a group while the estimate gate in
``hmd_ce_gate`` is closed. It holds the beat outside its input buffer, by
TREADY. The front of the buffer tests the gate again only for a group whose
first beat the port took as a beat that continues a group, which happens
only when that beat ends the head with TAG or an abort of the head reaches
the port after the beat was taken. The gate is open when
no group is in the Gram stage or in the register in front of it, and the
predicted work ahead of the group is at most 780 cycles. The prediction is the
sum of two figures and the K-best search tail.

- ``queued_apply_cycles`` from ``hmd_wbuf`` counts every slot that is READY,
  or BUILDING with its W rows written, and whose context is not killed, at
  its group's apply cost, and adds ``app_remaining`` from ``hmd_apply`` for
  the group in apply. A group costs its cycles per element times 168, doubled
  for 24 and quadrupled for 48 subcarriers. A Jacobi slot whose group is
  near-singular is counted at its exact cost. ``app_remaining`` is an upper
  bound of the cycles until the array is free of the group in apply, as long
  as the group's samples are there when apply can take them. It starts at
  the group's cost and loses each element's cost at the element's last beat.
  A Jacobi group also starts with the returns then in the loop, (K + 1) × 12
  cycles, and 7 cycles for the wait of an exact or downlink element behind
  a final pass. The (K + 1) × 12 cycles cover the end of the loop, where
  the last element's K + 1 returns come 13 cycles apart and may be all that
  is left in the array. Its elements keep their K + 1 returns in the count
  at their last beat, and each return takes one cycle off. After the group's
  last beat, apply reports the drain of the loop, (K + 1) × 13 + 7 cycles
  counted down from that beat. The bound exceeds the true figure by up to
  (K + 1) × 12 cycles when the loop is full as the last element starts. The
  output backlog is added at one cycle a beat. It is the count of output
  buffer credits in use in ``hmd_apply_credit``, which covers the beats of
  every started exact, Jacobi or downlink element until they leave the port.
  A later group's output leaves behind these beats, and they stay in the
  buffer for as long as later elements bring a beat a cycle or the port
  holds them.
- ``build_pending_cycles`` from ``hmd_chol`` counts the groups in the weight
  build. At its take each group gets a build estimate B of 17 L plus
  max(antenna chunks, 8) L plus 50 cycles, with 46 more on the downlink, or
  of max(NUM_LAYERS (blocks + 1), 17 L) plus 30 cycles in Jacobi mode, an
  apply estimate P at the element costs above, with the K-best tail for a
  K-best group (see K-best path), and a countdown R of the build time left,
  all kept in its group record. The record also counts
  down F, the predicted end of the group's apply, from R + P, and stops it at
  P. A group that waits in the build for a W slot has started none of its
  apply, and the work ahead of it drains from ``queued_apply_cycles`` already.
  With one group the report is R + max(P, B), because the next group of the
  job needs about the same build and cannot start its apply before that build
  ends. With two groups it is max(F_head, R_newest) + max(P_newest, B_newest),
  because the newest group's apply starts when both the head's apply and its
  own build have ended. The report is all ones in the three cycles in which a
  new estimate is formed, which leaves the gate no gap between the Gram stage
  and the build.
- ``build_short_cycles`` from ``hmd_chol`` is the same report for a group of
  one or two estimate beats, which the CE port's hold inside a group judges
  (see below). Its build is at most 146 cycles (a downlink group of two
  layers at one antenna block), so the youngest group is counted at
  max(P, 146) instead of max(P, B). Every apply estimate is at least 168
  cycles, so that is its apply P. Builds of fewer layers take more chunks
  a row, and the bound is 162 cycles at 4 layers and 194 at 2, where the
  short report can be the higher one.

The search tail (``HMD_KB_TAIL_CYCLES``, see K-best path) is counted once.
``hmd_wbuf`` reports the part of ``queued_apply_cycles`` that is the tail in
``queued_tail_cycles``: the whole tail while a K-best group is queued or has
cycles left in apply, then one cycle less each cycle, so that the tail ahead
is counted until the last K-best element has left the search. The gate takes
that part out and counts the larger of the tail ahead and, if the next group
is a K-best group, the whole tail for its own search. The tail is counted less
the group's estimate beats (nb L), because the work ahead drains while they
arrive and the latency target runs from the last of them. The rest of the
prediction is counted in full. The CE port gives the gate the mode and the
beat count of its head from registers loaded with the head, and no head in
the cycle of a load, so that no path runs from the loading job's bank
through the comparisons. The gate registers its decision. The half cycle
that q and b leave holds their sum and one comparison, so the limits that t
sets are registered, and each comparison adds q, b and the limit's
complement in one carry chain. The register takes t one lower, which is
exact while the tail ahead drains by one a cycle and one short while it stays
at the whole tail, and a tail that rises counts a cycle late. Each of these
holds a group at most a cycle longer, and none lets one through sooner.

=================  ==========================================================
Next group         The gate is open when
=================  ==========================================================
exact, Jacobi or   q − t + b ≤ 780 and q + b − nb L ≤ 780
downlink
K-best             q − t + b ≤ 780 and q − t + b + T − nb L ≤ 780
=================  ==========================================================

Here q is ``queued_apply_cycles``, t is ``queued_tail_cycles``, b is
``build_pending_cycles`` and T is ``HMD_KB_TAIL_CYCLES``.

The gate admits a group at its first beat. The rest of the group follows at
the port's rate, except that the CE port holds a beat inside a group while
another job on the port is live and the strictest group would not pass (see
below).

Every beat in the CE port's input buffer carries a mark, which the port sets
when it takes the beat as one that can start a group. The next beat is marked
after reset, after a beat with TLAST, after a beat that is the last of the
head's current group by count, and while the port resynchronizes after an
early end. The count needs no counter of its own. At a take the buffer holds at
most one beat, so the beat taken is the second from the front when the front
beat stays and the first otherwise. The position registers of the front tell
whether one or two beats of its group are left, and the head's beat count
gives the case in which the front beat ends its group in the same cycle. A
flag records that a marked beat is in the buffer. In a cycle in which the next
beat is marked, the port sets its hold register for the next cycle unless all
of these hold:

- the gate's decision for the next cycle is open,
- the register in front of the Gram stage is empty and takes no beat in this
  cycle,
- the buffer will hold no marked beat at the end of this cycle, and while the
  port resynchronizes no beat at all.

In a cycle in which the next beat is not marked and another job that uses
the port is queued or admitted and not yet done on it, the port sets its
hold register unless the strictest group, a K-best group of no beats, would
pass the prediction without the group in the Gram stage and with the build's
short report, q − t + bs + T ≤ 780 (``gate_cut``, where bs is
``build_short_cycles``). With no such job, a beat with another tag cannot
start a group and is dropped, so the port does not hold it. Such a beat
continues the head's group, but it can end the head with TAG, or an abort of
the head can reach the port after it, and it then starts the next job's
group. The end abandons the head's group in the Gram stage, so that group
then waits at the front until the stage is empty, a few cycles after the
kill, and until both limits pass with the full report b.

A group of three or more estimate beats that starts this way waits at the
front before its last beat is taken, because its third beat stays outside
the buffer until the first is accepted, so the wait is outside its latency.
A group of one or two beats can wait there after its last beat, and the hold
protects its latency. Its own build is at most 146 cycles, so the hold judges
the beat with bs. With b, the rest of a 64x16 group's estimates would wait
while a downlink group of 16 layers is in the build, whose build estimate
(496 cycles at one antenna block) is far above its apply, and the 64x16
weight build would then outlast that apply. At the front b overstates the work ahead of such a group by
B − max(P, 146) of the youngest group (328 cycles behind a downlink group of
16 layers at one antenna block). The wait for b ends at the latest when the
youngest group leaves the build, and the group's Gram stage and build then
take about as long as that group's apply, so it meets the latency target.
Where the end also drops a group of the ended job from the build,
the report of the group ahead of it can rise, and the beat waits for that
too. That report overstates the work ahead by the same amount. The
prediction counts only work ahead of the head's group, which drains without
the CE port, so a hold inside a group always ends.

TREADY is low while the hold register is set. A marked beat is accepted at the
front without a second test of the prediction, and waits there only while the
Gram stage or the register in front of it is busy (``gate_free``). Estimate
beats enter the apply work only through this port, so the work ahead can only
drain while the beat waits. The group's wait therefore falls before the
handshake of its first beat, outside its latency. Because the buffer holds at
most one marked beat, a later group is never taken whole while an earlier one
waits at the front.

After an early end the port cannot tell a leftover beat of the ended job from
the next job's first beat, so it resynchronizes. The head ends early in the
cycle of its kill or port error. The kill of a job behind the head, which
includes a job aborted while queued, counts only in a cycle in which no head
goes on, until the port reaches the job. Holding the head's own beats at the
gate earlier would never end, because the head's group keeps the Gram stage
busy. While the port resynchronizes it marks every beat and takes each only
into an empty buffer, so leftover beats are dropped one at a time by the
window, and the next job's first beat is taken under the hold with nothing
behind it. The state ends when the head accepts a beat that leaves the buffer
empty, and the next mark follows that beat's TLAST. A window opens only with an
early end and closes at the latest with that acceptance, so the count never
meets a beat that the window drops. A beat taken up to the cycle of the end
stays unmarked, and the front tests both limits for it if it starts a group.
The hold above took it, so it waits there only for the Gram stage and for
the overstatement of b described above.

While the head goes on, the hold and the gate's registered decision judge the
next group by the head's mode and beat count. With no head, in the cycle of a
load and in the cycle in which the head ends, they judge it as the strictest
group and are open only when the Gram stage is empty and
q − t + b + T ≤ 780. A loading job's own settings therefore count one cycle
after its load, which delays its first group by one cycle at most. A marked
beat is taken only with the Gram stage and its register empty, and the head's
last group keeps them busy from its first beat until the head has finished,
so the head's settings never judge a later job's group. The one exception is
a beat behind an unmarked first beat of the head's last group.

The gate sees only the mode and the beat count of the next group, so it cannot
count the wait of a Jacobi group for an empty build. Behind two small exact
groups such a group also waits for the newest group's back stage, which the
report leaves out (O10 in the design review).

The first LLR beat of a Jacobi group of three or four iterations comes about
100 cycles after its apply starts, because the loop takes a burst of elements
through every iteration before the first one leaves. The gate leaves 120
cycles for that, so a small shortfall in the work ahead takes such a group
past 900 cycles. For that reason apply reports a bound of its work rather
than an estimate.

The gate exists for the latency target of 900 cycles from the handshake of a
group's last estimate beat to the first cycle in which its first LLR beat is
valid. Without it the CE port runs a group
ahead under load, and a group's estimates wait about 2,340 cycles behind two
groups of apply (R11 in the design review). The Gram-idle term and the build
estimate close the gap that C4 found, and the hold on TREADY keeps the wait
of a group of one or two estimate beats before its handshake. The two stream
tests send groups of one or two estimate beats with the LLR port ready in 95%
of cycles, and the three mix tests send random mixes of exact, Jacobi and
K-best uplink jobs at 16x2, 16x4 and 64x16 in the same way. They measure
these worst cases along with the loaded tests.

============================================  ================================
Test                                          Worst latency (cycles)
============================================  ================================
``make test-top_throughput``                  729
``make test-top_jacobi_throughput``           705 to 720 (K = 4 to 1)
``make test-top_latency_gate_streams``        736 exact, 765 Jacobi, 777 K-best
``make test-top_latency_gate_smallest``       820 exact, 782 Jacobi, 776 K-best
``make test-top_latency_gate_mix``            819 exact, 830 Jacobi, 777 K-best
``make test-top_latency_gate_mix_reduced``    827 exact, 830 Jacobi, 778 K-best
``make test-top_latency_gate_mix_full``       830 exact, 800 Jacobi, 775 K-best
============================================  ================================

Flow control
------------

Data moves between units on valid/ready pairs, except from apply through
the demapper into egress, where apply paces the results and reserves their
room in the output buffer ahead of time. The shared array and the reciprocal
units answer after a fixed latency and never hold a result.

Each input port takes its beats into an ``hmd_skid`` of two entries. TREADY
is the buffer's own ready register, high when the buffer held at most one
beat at the end of the previous cycle. On the CE port it is also low while
the hold register keeps a beat that can start a group out of the buffer (see
Estimate gate). Both are registers, so no port rule and no input reaches TREADY. The
rules judge the beat at the front of the buffer, and an accepted beat leaves
in the cycle it is judged.

Estimate beats pass the gate, which zeroes the lanes of disabled antennas and
attaches the token, into a second ``hmd_skid`` in front of ``hmd_gram``.
``hmd_gram`` is ready for a new group when its accumulators are idle and one
of its two estimate buffers is free, and for the rest of a group while no beat
is held. A beat that finds the fill register of the Gram stage still full
waits in a hold register and closes the port until the fill register has
moved on, which keeps the array's issue decision off ``s_ce_ready``. The
Gram stage issues only in cycles that ``hmd_chol`` leaves free on the array,
so while a build issues ops back to back the port can stay closed for about
ten cycles in the middle of a group.

Sample and symbol beats go to the sample buffer. Its one writer is the oldest
job that has not ended on its writing port (RX on the uplink, SYM on the
downlink), and the RX port zeroes the lanes of disabled antennas and the SYM
port the lanes at or above L. The buffer packs two beats to a word, and the
write of a full word and a read share the single RAM port, with the priority
alternating when both want it. The write ready comes from a register. The
reader stops at the published pointer of an open job, which trails the last
whole resource element, and an element is therefore presented only when all
of its beats are in. The buffer holds up to four jobs and closes a job's
entry when the job ends on its writing port. A job that ends with one beat of
a resource element's word waiting writes that half word before the entry
closes, and the write can lose the RAM port to the reader once, so the next
job's first beat can wait until the fifth or sixth cycle after the end. On the
CE port the gate opens for the next job one cycle after the Gram stage has
abandoned a partial group, which is the fourth cycle after a port error. Beats leave through a two-word
output register into an ``hmd_skid`` at the input of ``hmd_apply``.

Apply starts an element only when the output buffer in egress has room for
all of the element's beats. It counts 256 credits, one per beat of that
buffer, takes an element's beats at its start and gets one back for every
beat that leaves. The demapper has no ready. Apply spaces the last step of
each element by the demapper's passes, ceil(L/4) on the uplink and one on
the downlink, and the demapper writes into the buffer without a check. The two
output ports drain the one buffer in job order through a register each, so a
stalled consumer on one port also holds the later jobs of the other port.

Parameter requests go from ``hmd_chol`` to ``hmd_demap`` on a valid/ready
pair whose ready is formed from registers alone and reserves room in a
16-entry request FIFO.

Kill
----

A kill is a level per job context, ``kill[3:0]`` from ``hmd_seq``. It rises
when an ABORT write or a port error ends an admitted job, or at admission for
a dead job, and it stays high until the context is freed. Every stage tests
the level against the context of the work it holds. A kill therefore needs no
message and cannot be missed. A stage that holds work of a killed context
keeps reporting it busy until the work is gone, and a stage that you add must
do the same. The context, with its kill level, is freed only after that.

===============  ==============================================================
Stage            Effect of the kill
===============  ==============================================================
Input ports      The head job ends, opens a discard window with its tag, and
                 the port moves on. A killed job waiting behind the head ends
                 at once and opens its window when the port reaches it. A beat
                 whose head is killed in the cycle it is judged is judged
                 again against the next head.
Estimate gate    Beats of the context are dropped at the gate's output.
Sample buffer    The job's entry is marked dead. The reader finishes an
                 element it has begun and skips the rest of the job, and the
                 output drops the job's beats unless they continue an element
                 already presented.
Gram stage       Beats of the context are dropped. The group in the
                 accumulators is abandoned, its estimate buffer freed and its
                 ops flushed from the array.
Weight build     A killed group is never taken, and one in the build is
                 dropped alone (see Kill in Weight build above). The parameter
                 step drops the context's requests, and a group already in it
                 drains without writing the slot.
W slots          A READY slot is freed at once, also in the cycle of a take. A
                 BUILDING slot is freed by the abandon from ``hmd_chol``, or
                 at once when its W rows are written.
Apply            A killed slot is not taken. An uplink group in use stops at
                 once, and an element it has begun is cancelled and its
                 credits returned. A downlink element runs to its end, and
                 Jacobi elements in the loop finish. The context's sample
                 beats are dropped, and the slot is released once the loop
                 holds none of its elements.
Demapper         Elements already issued are demapped and written out.
Egress           Beats in the output buffer leave, and the output is a prefix
                 of whole elements. The end-of-job beat follows once apply
                 reports no work of the job left.
===============  ==============================================================

A kill that reaches ``hmd_seq`` after egress has formed the job's end-of-job
beat is ignored, so the beat and the completion record agree.

Reset
-----

Reset is synchronous and active low, and one cycle is enough. It clears every
control register: the queue, the banks' busy flags, the contexts and order
queues, the port heads and windows, the buffer pointers and valid bits, the
slot states, the pipeline valid bits and the counters. Data registers and RAM
contents are not reset, and their values are used only under a valid bit or a
state that reset clears.

The valid outputs, TREADY, the AXI4-Lite readies and ``irq`` are gated with
``rst_n`` and are low from the first cycle of reset. TREADY comes from a
register that leaves reset low and rises in the second cycle after reset.
The operand registers of ``hmd_chol_store`` are cleared by reset as well,
because the op request that loads them comes from a register that is still
set in the cycle of a one-cycle reset.

In ``hmd_chol`` reset empties both stores and every stage. It clears the
groups' busy, front, dd-ready and estimate-buffer release states, the head and
newest pointers and the generation counter, the op and result valid bits, the
factorization's pivot request, held pivot result and near-singular flag, the
forward and backward schedules with the backward wait and the drain timer,
the fallback to the exact path, the W slot claim, record, flag, done and
abandon states, the W row writer, the precoder, the Jacobi build, the
parameter step, the estimate load flags, the estimate countdowns, the Z row
counts of the forward schedule and the pending group-done event. The store
contents, the settings, the copies in the records and the loaded build and
apply estimates are loaded for each group before they are read.

K-best path
-----------

A K-best group is built and applied as an uplink exact group of L layers, and
its elements then leave apply for ``hmd_kbest`` instead of the demapper. The
weight build writes G in place of W and a K-best record in place of the
Jacobi matrix, so no store is added to the W slots.

Weight build
~~~~~~~~~~~~

In K-best mode ``hmd_chol`` factors with the sorted pivot rule of the
arithmetic chapter. Before each column it updates the diagonals of every
layer not yet chosen, compares them, and keeps the choice in a permutation
vector in the group record, so no data moves in the L store. The forward
substitution takes the conjugated estimates of layer ``p[l]`` as the right-
hand side of row l and has no identity columns. The back stage writes the
rows of Z into the W slot as the exact mode writes W, with the same shifts,
and writes the K-best record rows, so it has no backward substitution and no
parameter step. One reciprocal request per group forms ``1/max(s2, 1)`` when
f is known, and its result goes into the W slot record with s2 and the
LLR scale.

The pivot choice sits in ``hmd_chol_sort``. Each open layer's diagonal is
updated from its own column of L in a two-stage square and a subtract, and an
8-way compare tree with one level a stage picks the smallest, the lowest layer
on a tie. The columns of L are kept by layer and position in a K-best L store
of 8 by 7 words beside each L store (about 2 Kbit), so A stays in place. The
array read of a column needs the chosen layer and cannot be issued ahead, so
a K-best column takes 24 or 25 cycles against about 17 in the exact mode.
The noise request carries the tag of the group's generation with the low bits
all ones, which no pivot request uses, and a K-best head claims its W slot
only once that reciprocal has come back. Z reaches the W rows through the
backward lanes with no L terms, so ``hmd_chol_wout`` writes the rows and
shifts as in the exact mode, then the record rows, then raises ``bld_done``.

From the last estimate beat to W ready on an idle pipeline, a K-best build
takes 310 cycles at 64 antennas and 8 layers in a 64x16 build, 390 in a 64x8
build (where each antenna chunk is copied in 8 row steps), and 175 at 16x4
(``make test-chol``, ``make test-chol_64x8``, ``make test-chol_16x4``). The
build estimate of the estimate gate is 27 L plus the row cycles times L + 1
plus 30, which is at or above these at every size.

============  ===========================================================
Record part   Content
============  ===========================================================
W slot        KBEST, s2, the noise reciprocal (kr, mr) and LLRS, after the
record        fields of the other modes (``HMD_R_KB_*``)
Block R,      column l of L below the diagonal (18-bit I/Q, F=16), the
row l < L     clamped pivot d, its inverse square root (ms, k), the layer
              p[l] and its modulation code (``HMD_KB_ROW_*``)
============  ===========================================================

A K-best slot has no parameter step, so it is READY once its rows are
written, as a downlink slot is.

Search unit
~~~~~~~~~~~

``hmd_kbest`` keeps a search entry for each W slot. While the oldest READY
slot is offered to apply and is a K-best slot, the record loader
(``hmd_kbest_rec``) reads its rows in place from ``hmd_wbuf`` and forms the
search constants of the arithmetic chapter into a staging copy, in level
order, so that level stage v always reads row v of its entry. The load takes
72 cycles, with two 19 by 13 multipliers for Rs and one 33 by 25 multiplier
for the other constants. An offer that goes away before the take abandons
the load. ``rec_ready`` is a register that is high while the staging copy
holds this offer and no element of the slot's entry is in the search, and
``rec_ready_slot`` names the slot it answers. The entry takes the copy at
apply's take. Apply takes a K-best slot only while ``rec_ready`` is high and
``rec_ready_slot`` equals the slot of its own registered copy of the offer,
so the first element never waits for its constants and no offer input
reaches the take through the loader. Both sides answer the offer of the
cycle before, which the slot buffer holds until the take or the kill, so the
handshake costs no cycle. Loading at the take rather
than when the search count reaches zero matters, because apply releases a
slot when it issues the group's last element, and a rebuilt slot can be
offered while that element is still in apply's pipeline. No element
therefore reads the record of another group (KB1 in the design review). The
search reads no configuration bank.

=====================  =====================================================
Stage                  Work
=====================  =====================================================
``hmd_kbest_rec``      record copy and search constants, one entry per slot
``hmd_kbest_level``    one tree level: phases, targets, estimates, children,
                       PEDs and the selection (8 instances)
``hmd_kbest_sel``      the running selection of a level: batch sort and
                       merge into the kept list
``hmd_kbest_llr``      best candidate, bit minima, counter hypotheses, LLR
                       scaling and saturation, layer order, beat packing
=====================  =====================================================

Every level stage takes a new element every 4 cycles and works on it in
phases, one a cycle from the cycle after the element's arrival. Phase p starts
survivors 3p to 3p + 2 on three target lanes, so a list of 10 takes four
phases (survivors 0 to 2, 3 to 5, 6 to 8 and 9), level 1 with its 4 survivors
takes two, and level 0 takes its root on one lane in one phase. Each lane
forms its survivor's target, estimate, nearest levels and squared distances,
and 8 child units form the metrics: units 0 to 3 take the four children of
survivor 0 in the first phase, and in every phase each other lane, and lane 0
after the first phase, has two units for the two children of its survivor. The
products by the small odd levels are shift-and-add: the Rs of the element's
entry are registered with the element, their odd multiples are formed once for
all lanes, and every lane selects its own. The survivors' paths are held at
the element's arrival for the phases, and the PEDs, the paths, ỹ and the tag
wait in two small rings, each read once a phase. A bypass element runs through
the lanes with zero gains, so every child's PED is its parent's.

The selection takes the children of each phase as they arrive. A phase's
batch of up to 8 children is sorted by its own pairwise comparisons (28 of 40
bits) and a rank crossbar, and every batch after the first is merged into the
running list of the 10 best children so far. Because both are sorted and the
batch has the higher child numbers, the merge decides each place from 45
comparisons of a kept word with a batch word, and a kept word wins a tie. A
last or bypass level compares nothing and keeps the order of the first child
of each survivor. The list after the last phase is the stage's output.

The latency of a stage is one cycle to start, its adder tree, 10 cycles to
the PEDs, one cycle for each phase after the first and 3 cycles to sort and
merge (2 at level 0, which has no merge), and it is fixed for every layer
count and level kind:

=========  ==============  ======  =======
Stage      Adder stages    Phases  Latency
=========  ==============  ======  =======
0          0               1       13
1          2               2       17
2 and 3    3               4       20
4 to 7     4               4       21
=========  ==============  ======  =======

An element of L layers runs levels 0 to L - 1 on stages 0 to L - 1 and passes
the later stages unchanged, so elements leave the search in the order they
entered it. The search latency from the element's ỹ to its LLR beat is 186
cycles, one to put ỹ in level order, 154 for the levels and 31 for the LLR
stage, which is the budget ``HMD_KB_SEARCH_MAX``. The LLR stage works on two
levels a cycle over the 4-cycle interval.

Survivors carry their PED and their levels. The LLR stage forms the best
candidate's estimates again from its levels and ỹ, which gives the same b as
the level stages formed, instead of carrying ten estimates per level through
the pipeline.

Output order and credits
~~~~~~~~~~~~~~~~~~~~~~~~

``hmd_egress`` has two stores: the output beat buffer, written by the
demapper, and the K-best store, written by ``hmd_kbest``. Apply takes one
credit of the store that the element's path will write at its start, and
every beat that leaves returns one. An order record of one bit per element is
written as each element's last result leaves apply, which is the order of
issue for both paths, and egress takes the next element from the store that
the record names. An exact element behind a K-best element therefore waits in
the output buffer until the last K-best beat ahead of it has left (KB3).

The head beat of each store is the RAM's read data. While the head waits for
its port or for its turn in the order record, egress reads its address again
in every cycle, which costs no register for the 557-bit and 555-bit words. The
entry is not written meanwhile, because its credit returns only when it
leaves.

Both depths follow from the search tail T = 14 + S + 3 cycles, the apply
drain, the search budget S (``HMD_KB_SEARCH_MAX``) and egress. The last K-best
element's beat leaves about T cycles after its last cycle in apply. The K-best
store holds one beat per element at one element every 4 cycles, and the output
buffer must hold every beat that a job behind the K-best job starts in that
time at one beat a cycle, as a downlink job or an uplink job of up to four
layers at 8 or 16 antennas does. A credit is held from the element's start, so
the beats still in apply's pipeline count as well. Each depth is rounded up to
a power of two, because the stores map to whole register-file macros (see the
README, Memory macros).

==================  ==================================  ===============
Store               Depth (``hmd_defs.vh``)             Built, S = 186
==================  ==================================  ===============
K-best store        ``HMD_KB_STORE_DEPTH``,             64 (51)
                    ceil(T / 4) rounded up
Output beat buffer  ``HMD_OUT_DEPTH``, T + 8            256 (211)
                    rounded up
==================  ==================================  ===============

The figure in parentheses is the depth before rounding. The 557-bit output
buffer maps to nine ``fakeregfile_128x64`` macros at 128 words and to 18 in
two banks at 256, so the new depth doubles its macros and adds about
2,480 µm² of macro area. The 555-bit K-best store stays at nine
``fakeregfile_64x64`` macros.

A K-best element takes one credit of the K-best store and none of the output
buffer, and a K-best element cancelled by a kill returns its credit. Apply
also counts every element of both paths per context and per W slot until
egress reports it done, so ``out_busy_ctx`` covers the search, and a slot is
taken again only after the last element of its previous group has left
egress.

Apply spaces the last steps of K-best elements at least 4 cycles apart
(``HMD_KB_INTERVAL``), which is the rate at which the search takes them.
Pacing the last step rather than the first block matters when the antenna
count drops between jobs (64 to 8, for example), because an element's ỹ
leaves the array a fixed time after its last step whatever its block count.
The count is not reset by a group or job boundary or by a kill, because an
element whose last step has issued reaches the search even if its job is
killed. The interval is counted from one K-best element to the next, and the
demapper's pacing from one exact element to the next, because neither path
uses the other's unit. An exact element next to a K-best element therefore
waits for neither. Both paths still wait for the final pass of a Jacobi
element, which keeps the results in issue order on the xa bus. A K-best group
takes part in the mode-change rule as an exact group does, so it never
overlaps a Jacobi group on the array.

A K-best group costs the larger of nb and 4 cycles per element, in
``queued_apply_cycles``, in the remaining cycles that apply reports and in
the apply estimate P of the build. While any K-best group is counted, which
is while its slot is queued or while it is in apply with cycles remaining,
the report adds the tail of ``HMD_KB_TAIL_CYCLES`` once, because later groups
leave only after the search has drained (KB2). Once the last K-best group has
no cycles left in apply, the tail counts down by one a cycle, so it stays
counted until that group's last element has left the search. The build adds
the same tail to P of each K-best group it holds, so a K-best group still in
the build holds back the next group's estimates as one in a W slot does
(KB6). A K-best group that comes to the estimate gate behind exact work is
charged its own search tail, which the work ahead does not contain (see
Estimate gate). A K-best group therefore closes the gate from its take until
it is in apply with at most 780 − T + nb L cycles left, where nb L is the
next group's estimate beats, which is 635 at S = 192 for a 64x16 group. That
covers the 64 estimate beats and the build of a 64x16 group, so a K-best job
followed by a 64x16 exact job leaves the apply array idle for at most 2 cycles
(``make test-top_reconfig_kbest``).

In K-best streams of 8 layers at 64 to 8 antennas a group's first LLR beat
comes at most 777 cycles after its last estimate beat, and 778 in the mixed
stream of K-best and exact jobs (``make test-top_kbest_throughput`` and
``make test-top_kbest_mixed``). Before
the gate counted a K-best group's own tail, the first group of a K-best job
behind an exact job took 926 to 940 cycles. At 16 and 8 antennas and 4
layers the figures are 777 and 793 cycles
(``make test-top_kbest_throughput_reduced`` and
``make test-top_kbest_mixed_reduced``).

A kill acts on a K-best group as on an exact group in apply. Elements already
in the search finish and are sent before the end-of-job beat, which egress
forms only once apply's count of the job's elements, kept until each has left
egress, is zero.
