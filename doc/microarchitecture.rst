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

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Submodules
     - Function
   * - ``hmd_regs``
     - ``hmd_axil``, ``hmd_push_check``, ``hmd_queue``, ``hmd_fifo``
     - AXI4-Lite slave, staging registers, push checks, the eight-entry job
       queue, the completion FIFO and the interrupt
   * - ``hmd_seq``
     - ``hmd_fifo``
     - Admission, the two banks, the four job contexts with their tag,
       status and kill level, and the order queues of the ports
   * - ``hmd_stats``
     -
     - Per-context counters and the completion record
   * - ``hmd_ingest``
     - ``hmd_ingest_port`` (three), ``hmd_ce_gate``, ``hmd_sample_buf``
     - Input buffers, port rules and discard windows, the estimate gate and
       group token, and the sample buffer
   * - ``hmd_gram``
     - ``hmd_gram_stage``, ``hmd_gram_array``, ``hmd_gram_acc``,
       ``hmd_gram_bfp``, ``hmd_gram_round``
     - Channel-estimate buffers, Gram accumulation, block floating point,
       and the 128-lane matrix array that the weight build shares
   * - ``hmd_recip``
     -
     - Reciprocal and inverse square root shared by the weight build and the
       parameter step
   * - ``hmd_chol``
     - ``hmd_chol_ctrl``, ``hmd_chol_sched``, ``hmd_chol_store``,
       ``hmd_chol_fact``, ``hmd_chol_subst``, ``hmd_chol_wout``, the lanes
       ``hmd_chol_lscale``, ``hmd_chol_wscale``, ``hmd_chol_cmul`` and
       ``hmd_chol_sat``, ``hmd_precode`` (with ``hmd_precode_norm`` and
       ``hmd_precode_gain``), ``hmd_jacobi_build`` (with
       ``hmd_jacobi_pivot`` and ``hmd_jacobi_rows``)
     - Factorization, forward and backward substitution, uplink weight rows,
       the downlink precoder, the Jacobi build, parameter requests and the
       build estimate
   * - ``hmd_wbuf``
     -
     - Two W slots with their records, coefficients, shifts, demapper
       parameters and Jacobi inverse diagonal, and the queued apply work
   * - ``hmd_apply``
     - ``hmd_apply_record``, ``hmd_apply_issue``, ``hmd_apply_array``,
       ``hmd_apply_reserve``, ``hmd_apply_release``, ``hmd_jacobi``
     - Slot take, sample issue, the 256-lane apply array, the Jacobi loop,
       slot release and output credits
   * - ``hmd_demap``
     - ``hmd_demap_param``, ``hmd_demap_llr``, ``hmd_demap_mul``
     - Parameter step, equalized symbols and LLRs four layers a cycle, the
       TX store and beat assembly
   * - ``hmd_egress``
     -
     - Output beat buffer, routing to the two output ports, end-of-job beats
       and the port registers

The primitives ``hmd_skid``, ``hmd_fifo``, ``hmd_ram_sp``, ``hmd_ram_1r1w``,
``hmd_cmul``, ``hmd_add_tree`` and ``hmd_round_sat`` are shared. Each unit
has a bound checker of the same name with the suffix ``_chk`` in
``dv/checkers``.

The control units sit beside the datapath. ``hmd_regs`` hands the queue head
to ``hmd_seq``, which admits it into a free context and bank and pushes the
context number onto the order queues of the ports that the job uses.
``hmd_ingest`` takes its port heads from those queues and reads the job's
settings from the bank. The datapath passes the following between units.

==============================  ==================  ==========================================
From                            To                  Content
==============================  ==================  ==========================================
``hmd_ingest``                  ``hmd_gram``        estimate beats with the group token
``hmd_ingest``                  ``hmd_apply``       sample or symbol beats with context, group,
                                                    symbol and block
``hmd_gram``                    ``hmd_chol``        A (18-bit words), exponent f, token and
                                                    estimate-buffer slot
``hmd_chol``                    ``hmd_gram``        array ops, estimate reads, slot release
``hmd_chol``                    ``hmd_recip``       pivots, precoder norms, Jacobi diagonals
``hmd_chol``                    ``hmd_demap``       parameter requests, one layer each
``hmd_chol`` and ``hmd_demap``  ``hmd_wbuf``        slot claim, record, coefficients, shifts,
                                                    parameters and inverse diagonal
``hmd_wbuf``                    ``hmd_apply``       the oldest ready slot and its record
``hmd_apply``                   ``hmd_demap``       results, and group table loads
``hmd_demap``                   ``hmd_egress``      output beats with their sideband
``hmd_egress``                  ``hmd_apply``       one credit per beat that leaves
==============================  ==================  ==========================================

Group token
-----------

The estimate gate builds a 27-bit token for every group it passes to the Gram
stage. The token follows the group through ``hmd_gram`` and into
``hmd_chol``, where the bank bit selects the descriptor that the group is
built with.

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

SEQ is carried but not decoded by the datapath. When you follow a group
through a trace, the token and later its W slot record identify it.
``hmd_chol`` copies CTX,
TAG, GROUP, FIRST and LAST into the 87-bit W slot record and adds the
settings that apply needs. A group in a W slot therefore no longer depends
on its bank.

=======  =========  ========================================================
Bits     Field      Meaning
=======  =========  ========================================================
[1:0]    CTX        job context
[9:2]    TAG        job tag
[19:10]  GROUP      group index
[20]     FIRST      first group of the job
[21]     LAST       last group of the job
[22]     DIR        direction
[23]     MODE       0 exact, 1 Jacobi
[28:24]  LAYERS     layer count L
[32:29]  BLOCKS     active antenna blocks
[64:33]  MOD        modulation codes
[65]     OUTSEL     equalized-symbol output
[66]     NS         near-singular flag
[68:67]  GSIZE      group size code
[70:69]  ITER       Jacobi iterations minus one (zero for exact groups)
[86:71]  WEIGHT     Jacobi weight (zero for exact groups)
=======  =========  ========================================================

Jobs, banks and contexts
------------------------

``hmd_seq`` admits the queue head in the cycle in which CTRL.ENABLE is set,
a context is free, a bank is free or the head is dead, every order queue has
room, and no ABORT write is being accepted. The lowest free context and bank
are taken. The bank is loaded with the descriptor, and the context with the
tag, direction and bank. A dead job takes a context with its kill level
already set and no bank.

There are five order queues of four entries, one for each input port and one
for each output port. An admitted job is pushed onto the CE queue, onto RX and
LLR for the uplink, and onto SYM and TX for the downlink. An input port pops
its queue when the job finishes or ends there, and an output port when the
job's end-of-job beat is taken. The queues give every port its jobs in
admission order, dead ones included.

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
(18 by 24 bits), each followed by a 16-term adder tree, and returns eight
complex sums per op. The apply array in ``hmd_apply`` has 16 rows of 16
complex multipliers (16 by 16 bits). An uplink row sums its 16 lanes into one
layer and accumulates over the active blocks. A downlink row at 16 layers
holds one antenna, so one SYM beat gives one antenna block of outputs per
cycle. The Jacobi loop length of 13 is prime to every element cost, which
keeps a returning pass from landing on a reserved cycle (see J6 in the design
review).

Memories
--------

Every RAM is an ``hmd_ram_sp`` or ``hmd_ram_1r1w``. The stores of the weight
build and the W slots are registers, because their ops read or write them by
row as well as by column. Sizes are at 64 antennas and 16 layers.

.. list-table::
   :header-rows: 1
   :widths: 22 16 18 44

   * - Store
     - Unit
     - Kind, words x bits
     - Content
   * - Sample buffer
     - ``hmd_ingest``
     - ``hmd_ram_sp``, 672 x 1,068
     - 1,344 sample or symbol beats, two to a word, each with its context,
       group, symbol, block and element flags
   * - Estimate buffers ``u_ceb_0``, ``u_ceb_1``
     - ``hmd_gram``
     - ``hmd_ram_sp``, 64 x 512 each
     - one group's estimate beats each, addressed by block and layer
   * - Gram accumulators
     - ``hmd_gram``
     - registers, 8 rings of 17 complex 40-bit sums
     - the upper triangle of G for one group
   * - L store
     - ``hmd_chol``
     - registers, 136 x 36
     - A after the hand-over, then L column by column
   * - Working store
     - ``hmd_chol``
     - registers, 16 x 80 x 48
     - Z and Wf, 16 identity columns and 64 antenna columns
   * - Jacobi copy of A
     - ``hmd_jacobi_build``
     - registers, 136 x 36
     - A of a Jacobi group, for the rows of R
   * - W slots
     - ``hmd_wbuf``
     - registers, 2 x 5 x 16 x 512
     - four antenna blocks of weights and the block of R, each block word
       holding 16 antennas of 16 layers, with 64 six-bit shifts, 16 sets of
       demapper parameters, 16 inverse diagonals and the record per slot
   * - Jacobi ring
     - ``hmd_jacobi``
     - ``hmd_ram_1r1w``, 16 x 1,056
     - T and the gap T − s of each pass in flight, read back with its result
   * - TX store
     - ``hmd_demap``
     - ``hmd_ram_1r1w``, 16 x 512
     - downlink antenna blocks waiting for their turn in the demapper
   * - Output beat buffer
     - ``hmd_egress``
     - ``hmd_ram_1r1w``, 64 x 557
     - output beats with their port, context, TKEEP length, TUSER fields and
       saturation count

Weight build
------------

The weight build turns the Gram matrix of a group into the contents of a W
slot. ``hmd_gram`` accumulates the matrix and ``hmd_chol`` does the rest,
sharing the matrix array with the Gram stage and the reciprocal unit with the
parameter step. At 64 antennas and 16 layers the build takes 474 cycles from
a group's last estimate beat to its W slot being ready on the uplink, 553 on
the downlink and 281 in Jacobi mode (``make test-chol``).

Gram stage and hand-over
~~~~~~~~~~~~~~~~~~~~~~~~

Each estimate beat is written into the group's estimate buffer and into the
fill register of the Gram stage. When the L beats of an antenna block are in,
the block is copied into the compute register in one cycle, and the fill
register takes the next block while the array works on this one. Slot s of
the array pairs row s of the upper triangle with row NUM_LAYERS − 1 − s. Step
0 and step 1 are the two diagonal entries, which lets the exponent be found
early, and the array takes L + 1 steps per block at more than eight layers and L
steps at eight or fewer. The accumulators add the steps of every block in
rings of 40-bit sums, and the regularization enters the diagonal with the
first block. The block floating point stage finds the exponent from the OR of
the diagonals, holds the last block's sums until it is known, rounds A to
18-bit words and raises ``gh_valid``.

``hmd_chol`` takes the group when it is idle and the group's context is not
killed. The take copies A into the L store in one cycle, which frees the
accumulators for the next group, while the estimate buffer stays owned by
``hmd_chol`` until its last read. Each take advances a four-bit generation
that tags every array op and reciprocal request, which keeps the results of an
abandoned group from being taken for the next one.

Factorization and forward substitution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The factorization works column by column. For column j it sends the pivot,
clamped to its threshold, to the reciprocal unit, reads the partial sums of
the next column from the array in two passes of eight rows, scales the column
by the inverse square root of the pivot in the L scaling lanes and writes it
back to the L store. The partial sums of the next column are in place eight
cycles after a pivot request, and the reciprocal unit must take at least that
long to answer, which the bound checker asserts. The pivot lane forms
L[j+1][j] and the next pivot straight from the result, and the next pivot
does not wait for the whole column.

The forward substitution runs one step behind. Its columns are cut into
chunks of eight, one per array slot. The identity chunks come first (one at
eight layers or fewer, two above, none on the downlink), then two chunks per
active antenna block, whose right-hand side is read from the estimate buffer.
An op of row l waits for the pivot of row l and for row l − 1 of its own
chunk, and it yields to the factorization, whose ops are fixed in time. The
scaled rows are written to the working store. On the uplink the identity
columns also give dd, the diagonal of A⁻¹. The estimate buffer is released after the last antenna chunk
has been read.

Backward substitution and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The backward substitution needs a W slot. An exact group claims one once all
of its pivots are known, and the backward substitution starts when the
forward substitution has issued its last op, the slot is claimed and the
last forward row has had time to reach the working store. It runs from row
L − 1 down to row 0 with a fixed period of max(antenna chunks, 8) cycles a
row, which lets each chunk take the last term of the row below straight from
the scaling lane.

On the uplink ``hmd_chol_wout`` takes the rows of Wf, finds each row's
exponent from the OR of its magnitudes, rounds the row to 16-bit mantissas and
writes it block by block into the slot, with the row's apply shift. Once dd is
known and the slot is claimed, ``hmd_chol_ctrl`` sends one parameter request
per layer to the parameter step in ``hmd_demap``, which writes 1/μ, the LLR
multiplier and the LLR shift of each layer into the slot.

Downlink precoder
~~~~~~~~~~~~~~~~~

On the downlink the rows of Wf go to ``hmd_precode`` instead. It sums the
squared magnitudes of each row, and sends one inverse square root request per
layer as the row completes. When every layer has its gain, it runs one pass
over the antennas of the active blocks, one antenna a cycle, reading that
antenna's column from the working store, scaling it by the layer gains,
aligning it to the antenna's exponent and writing one granule of the slot
with the antenna's shift. A downlink group has no parameter step.

Jacobi build
~~~~~~~~~~~~

An uplink group in Jacobi mode is factored as an exact group, and
``hmd_jacobi_build`` runs beside the factorization with its own copy of A. It
claims a W slot as soon as one is free, without waiting for the pivots,
requests the reciprocal of every diagonal, one layer a cycle, forms the rows of R one a cycle as their reciprocals arrive, copies
the conjugated estimates from the estimate buffer into the active blocks, and
writes mr and the matched filter shift of each layer. R goes to a fifth block
of the slot and its row shifts from shift entry 16. When the factorization
has clamped no pivot, dd comes from the reciprocals and the parameter step
follows. When it has clamped one, the forward substitution starts once the
Jacobi writes are finished and the group completes as an exact group in the
same slot, with its near-singular flag set. A Jacobi group therefore keeps its
estimate buffer until it knows that it needs no exact path.

Completion
~~~~~~~~~~

A group completes when its W rows are written, its last parameter request
has been accepted (uplink) and its estimate buffer has been released.
``hmd_chol`` builds one group at a time and takes the next group only
then. The parameter step can still be finishing, and ``hmd_wbuf`` counts such
a slot in the queued apply work.

Shared array and reciprocal unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matrix array lives in ``hmd_gram``. An op of ``hmd_chol`` always issues,
and a Gram step issues in a cycle without one. The Gram stage flushes its own
ops from the array when its group is killed.

Within ``hmd_chol`` the factorization has the reciprocal port first and the
precoder second. The two never meet within one group, because the precoder
starts with the backward substitution. The Jacobi build waits for a cycle with
neither, and its requests carry the generation with the top bit inverted so
that their results cannot be mistaken for pivots. ``hmd_recip`` then gives
``hmd_chol`` every cycle it asks for, and the parameter step waits for a cycle
without it. The parameter step has a reciprocal unit of its own for 1/ν²,
which takes its request in the same cycle as the shared unit takes 1/μ, so
both results of a layer come back together.

W slots
-------

``hmd_wbuf`` holds two W slots. One group is applied from one slot while the
next group is built into the other. Each slot is in one of four states.

============  =============================  ===================================
State         Entered                        Left
============  =============================  ===================================
FREE          at reset, on release by apply  when a build claims it, the lowest
              or on a kill                   free slot first
BUILDING      on the claim                   for READY once the W rows are
                                             written and, on the uplink, the
                                             parameters too, or for FREE on a
                                             kill
READY         when every write is done       for IN_USE when apply takes it, or
                                             for FREE when the job is killed
IN_USE        when apply takes the slot      for FREE when apply releases it
============  =============================  ===================================

The build writes the record in the cycle after the claim. A slot takes
coefficient, shift, parameter and inverse-diagonal writes only while it is
BUILDING, and its near-singular flag can still be raised after the record is
written. The bound checker asserts that no write reaches a READY or IN_USE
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
``hmd_ce_gate`` is closed. The gate is open when no group is in the Gram
stage or in the register in front of it, and the predicted apply work ahead
of the group is at most 780 cycles. The prediction is the sum of two figures.

- ``queued_apply_cycles`` from ``hmd_wbuf`` counts every slot that is READY,
  or BUILDING with its W rows written, and whose context is not killed, at
  its group's apply cost, and adds the larger of the remaining cycles of the
  group in apply and the drain of the Jacobi loop. A group costs its cycles
  per element times 168, doubled for 24 and quadrupled for 48 subcarriers. A
  Jacobi slot whose group is near-singular is counted at its exact cost.
- ``build_pending_cycles`` from ``hmd_chol_ctrl`` counts the group in the
  weight build. At the take it estimates the build as 17 L plus
  max(antenna chunks, 8) L plus 50 cycles, with 30 more plus 16 per active
  block on the downlink, or as max(NUM_LAYERS (blocks + 1), 17 L) plus 30
  cycles for a Jacobi group, and counts that down. It adds the larger of the group's
  apply work and its build estimate, because the next group of the job needs
  about the same build and cannot start its apply before that build ends. In
  the cycle the estimate is formed it reports full scale, which leaves the
  gate no gap between the Gram stage and the build.

The gate closes only on a group's first beat. Once that beat has passed, the
rest of the group follows at the port's rate.

The gate exists for the latency target of 900 cycles from a group's last
estimate beat to its first output beat. Without it the CE port runs a group
ahead under load, and a group's estimates wait behind two groups of apply,
about 2,340 cycles (R11 in the design review). Counting only the queued W
slots let the second group of a burst in behind the first group's build
(C4), which the Gram-idle term and the build estimate close. Under load the
measured latency is 749 cycles on the uplink (``make test-top_throughput``),
841 on the downlink (``make test-top_dl_throughput``) and 781 to 817 in Jacobi
mode (``make test-top_jacobi_throughput``).

Flow control
------------

Data moves between units on valid/ready pairs, except from apply through
the demapper into egress, where apply paces the results and reserves their
room in the output buffer ahead of time. Results of the shared array and of
the reciprocal units return after a fixed latency and are never held.

Each input port takes its beats into an ``hmd_skid`` of two entries. TREADY
is the buffer's own ready register, high when the buffer held at most one
beat at the end of the previous cycle. No port rule reaches it. The rules
judge the beat at the front of the buffer, and an accepted beat leaves in the
cycle it is judged.

Estimate beats pass the gate, which zeroes the lanes of disabled antennas and
attaches the token, into a second ``hmd_skid`` in front of ``hmd_gram``.
``hmd_gram`` is ready for a new group when its accumulators are idle and one
of its two estimate buffers is free, and for the rest of a group while no beat
is held. A beat that finds the fill register of the Gram stage still full
waits in a hold register and closes the port for one cycle, which keeps the
array's issue decision off ``s_ce_ready``.

Sample and symbol beats go to the sample buffer, which has one writer at a
time. The writer is the oldest job that has not ended on its writing port (RX
on the uplink, SYM on the downlink), and only that port's head may write. The
RX port zeroes the lanes of disabled antennas and the SYM port the lanes at
or above L. The buffer packs two beats to a word of its single-port RAM, and
the write of a full word and the read of the next word share the port, with
the priority alternating when both want it. The write ready comes from a
register that holds the room for the next word. The reader stops at the
published pointer of an open job, which trails the last whole resource
element. An element is therefore presented only when all of its beats are in
the buffer. The buffer holds up to four jobs, one entry each, and closes a job's
entry when the job ends on its writing port. Beats leave through a two-word
output register into an ``hmd_skid`` at the input of ``hmd_apply``.

Apply starts an element only when the output buffer in egress has room for
all of the element's beats. It counts 64 credits, one per beat of that
buffer, takes an element's beats at its start and gets one back for every
beat that leaves. The demapper has no ready. Apply spaces the last step of
each element by the demapper's passes, ceil(L/4) on the uplink and one on
the downlink, and the demapper writes into the buffer without a check. The two output ports drain
the one buffer in job order through a register each, so a stalled consumer on
one port also holds the later jobs of the other port.

On the build side ``hmd_gram`` offers a finished A with ``gh_valid`` and
``hmd_chol`` takes it with ``gh_take``. ``hmd_chol`` claims a W slot when
``bld_slot_free`` is high. Parameter requests go to ``hmd_demap`` with a
valid/ready pair, whose ready is formed from registers alone and reserves room
in a 16-entry request FIFO. The reciprocal unit always accepts ``hmd_chol``
and accepts the parameter step in a cycle without a ``hmd_chol`` request.

Kill
----

A kill is a level per job context, ``kill[3:0]`` from ``hmd_seq``. It rises
when an ABORT write or a port error ends an admitted job, or at admission for
a dead job, and it stays high until the context is freed. Every stage tests
the level against the context of the work it holds. A kill therefore needs no
message and cannot be missed. A stage that holds work of a killed context
keeps reporting it busy until the work is gone, and a stage that you add must
do the same. The context, with its kill level, is freed only after that.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Effect of the kill
   * - Input ports
     - The head job ends, a discard window opens with its tag, and the port
       moves to its next job. A killed job that waits behind the head ends at
       once and opens its window when the port reaches it. A beat whose head
       is killed in the cycle it is judged waits and is judged against the
       next head.
   * - Estimate gate
     - Beats of a killed context are dropped at the gate's output register,
       and a group cut short at the port is reported as dropped.
   * - Sample buffer
     - The job's entry is marked dead. The reader finishes an element that
       it has begun and skips the rest of the job at the next element
       boundary, and the output drops beats of the job unless they continue
       an element already presented.
   * - Gram stage
     - Beats of a killed context are taken and dropped. The group in the
       accumulators is abandoned, its estimate buffer freed and its Gram ops
       flushed from the array.
   * - Weight build
     - ``hmd_chol`` never takes a killed group. A group in progress is
       flushed, its estimate buffer released and a claimed W slot abandoned.
       Parameter requests of a killed context are taken and dropped, and a
       group already in the parameter step drains without writing the slot.
   * - W slots
     - A READY slot is freed at once, also in the cycle of a take. A BUILDING
       slot is freed by the abandon from ``hmd_chol`` or, once its W rows are
       written, at once.
   * - Apply
     - A slot of a killed context is not taken. An uplink group in use stops
       at once and an element it has begun is cancelled, with its credits
       returned. A downlink element runs to its end first, and Jacobi
       elements in the loop finish. Sample beats of the context are taken and
       dropped. The slot is released once the loop holds none of its elements.
   * - Demapper
     - Elements already issued are demapped and written to the output buffer.
   * - Egress
     - Beats already in the output buffer leave, and the job's output is a
       prefix of whole elements. The end-of-job beat goes out once apply
       reports no work of the job left.

A kill that reaches ``hmd_seq`` after egress has formed the job's end-of-job
beat is ignored, so the status in the beat and in the completion record
always agree.

Reset
-----

Reset is synchronous and active low, and one cycle is enough. It clears every
control register: the queue, the banks' busy flags, the contexts and order
queues, the port heads and windows, the buffer pointers and valid bits, the
slot states, the pipeline valid bits and the counters. Data registers and RAM
contents are not reset, and their values are used only under a valid bit or a
state that reset clears.

The valid outputs of the block, TREADY of the input ports, the AXI4-Lite
readies and ``irq`` are gated with ``rst_n``. They are low from the first
cycle of reset, before the registers behind them are cleared. The input
buffers keep TREADY in a register of its own that comes out of reset low, so
TREADY stays low in the first cycle after reset and rises in the second.
The operand registers of ``hmd_chol_store`` are cleared by reset as well,
because the op request that loads them comes from a register that is still
set in the cycle of a one-cycle reset.
