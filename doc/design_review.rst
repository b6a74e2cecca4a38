Design review
=============

The microarchitecture was reviewed before design work by working concrete
cases through it. The table keeps each fault that the review could show, the
fix that is part of the design, and the test or run that covers it. A test
in the last column runs as ``make test-<name>``, and each measured figure in a
row comes from a test of that row. C4 was found failing by its test and the
estimate gate was fixed. K1 to K4 came from a code review of the uplink as
built, and J1 to J7 from a review of the Jacobi mode's arithmetic and apply
loop before it was built. I1 to I6 came from a review of the input buffer,
which registers TREADY and judges a beat at the front of a two-beat buffer,
made from the specification alone before the change was built. O1 to O11 came
from a review of the overlapped weight build, made from the specification and
the description of the change before its tests were run. KB1 to KB5 came
from a review of the K-best path, made from the requirements and the plan of
the path before it was built, by working cases through it and recomputing its
products and its latency. KB6 was found failing by its test at 16 antennas
and 4 layers. For C2, the
demapper's parameter step was found to hold a group after the
Cholesky had let go of it, so it holds the context too.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At 30 dB, or with zero regularization, a variance formed as μ(1−μ)
       from the diagonal of WH comes out zero or negative, because the
       reciprocal error exceeds 1−μ. LLR signs flip with no flag.
     - high
     - The forward substitution carries identity columns, giving
       d = diag(A⁻¹). η = σ²d, μ = 1−η and ν² = μη are never negative, ν²
       is clamped to one LSB, and a zero reciprocal input returns full scale
       with a flag.
     - ``top_review`` (LLR signs at 30 dB and with zero regularization
       against NumPy hard decisions) and ``top_corner`` (rank-deficient
       channel)
   * - R2
     - Jacobi mode with four iterations frees the W slot when the last element
       issues its matched filter, although that element still reads R for
       about 45 cycles. The next build overwrites R under it.
     - high
     - A slot is freed only after the last read of the group's last element.
       A checker asserts that no build writes a slot with reads outstanding.
     - ``top_jacobi`` (four-iteration streams with back-to-back groups and
       jobs, bit-exact), ``top_jacobi_b2b``, and the bound assertions that a
       slot is released only with no element in flight and that no build
       write reaches a ready or in-use slot
   * - R3
     - An abort with one group in apply and the next group's W ready leaves
       both slots owned for ever, and a separate demap-parameter FIFO would
       fall out of step.
     - high
     - The kill is a level per job context. A ready slot is freed at once and
       an in-use slot after the apply pipeline drains. Demap parameters live in
       the slot record.
     - ``top_errors`` (abort timed against the next group's weight build),
       ``top_downlink`` (abort of a downlink job with its next group's W half
       built, followed by a job checked bit-exact) and ``apply_out`` (kill
       with the next W ready and half built)
   * - R4
     - An uplink job has a tag error on RX after the CE port has moved to a
       downlink job. RX stays on the old job and the ordered sample buffer
       waits for it, so the downlink symbols are never accepted.
     - high
     - A job is closed in the sample buffer the moment it ends on its writing
       port, and a discard window never holds up the buffer.
     - ``top_downlink`` (tag error on RX while a downlink job waits on SYM,
       and the reverse) and the ``ingest`` unit test
   * - R5
     - A job ends on a short group and its window stays open. Software reuses
       its tag, the new job's beats are all dropped as the old job's, and
       everything behind it hangs.
     - high
     - A push whose tag has an open window is refused with TAG_WINDOW.
       Windows are visible in WIN_STATUS and can be closed with WIN_CLOSE.
     - ``top_errors`` (push meets the open window, then close and push)
   * - R6
     - Downlink at 64x2 with one exponent per layer sums coefficients of
       different exponents along the layer axis and loses 6 dB on one layer in
       half the groups.
     - high
     - Coefficients summed into one output share one exponent, and the
       per-layer power spread is limited to 24 dB.
     - ``top_downlink`` and ``top_dl_accuracy`` (delivered power of every
       layer by least squares, at power spreads up to 24 dB)
   * - R7
     - With 24-subcarrier groups a third group's estimates are accepted into a
       free CE slot while the second group's A still waits in the only Gram
       accumulator, and the two are summed.
     - medium
     - A is copied into the Cholesky store when that unit is free, and the
       Gram array accepts a new group only when its accumulators are free.
     - ``top_review`` (24- and 48-subcarrier groups with estimates
       offered early, bit-exact) and ``gram``
   * - R8
     - 48-subcarrier groups whose samples come before their estimates fill
       the sample buffer, and a single-threaded host can never send the
       estimates.
     - medium
     - A group's estimates must be offered within 1,344 sample beats of its
       start. The harness has a single-threaded host mode that follows it.
     - ``top_review`` (single-threaded host with 48-subcarrier groups)
   * - R9
     - With banks freed only at end of job, alternating single-group jobs
       leave 66 to 130 idle cycles per boundary.
     - high
     - A bank is released once the job's last group has left ingest and the
       weight build. Apply settings travel with each W slot, and four job
       contexts carry tags, status and statistics.
     - ``top_reconfig`` (apply idle cycles at every job boundary, measured
       on the array, with alternating single-group jobs in opposite
       directions) and ``top_dl_throughput``
   * - R10
     - A weight build of 650 to 690 cycles with a realistic reciprocal
       latency leaves no margin against a 672-cycle apply.
     - medium
     - The forward substitution runs one step behind the factorization, and
       the build is budgeted at 560 cycles.
     - ``chol`` (weight-build cycle count at 64x16, fails above 560)
   * - R11
     - Under load the CE port runs a group ahead, and estimates wait behind two
       groups of apply, about 2,340 cycles from last estimate to first LLR.
     - medium
     - The CE port admits a group's first beat only while the predicted apply
       work ahead of it is within 780 cycles.
     - ``top_latency`` and ``top_throughput`` (latency of every group
       under load)
   * - R12
     - One 12-subcarrier group at 8 antennas followed by a 64x16 job leaves
       the apply array idle for about 350 to 470 cycles.
     - high
     - None in the architecture. The next job's first weights need its own
       estimates, and its Cholesky alone outlasts the outgoing apply. The idle
       per boundary is reported and this case is listed as a known issue.
     - ``top_reconfig_r12`` and ``top_reconfig_sweep_short``, which fail
       while the idle is above 64 and are listed as known issues, and
       ``top_reconfig_sweep`` for the boundaries that meet the limit.
   * - C1
     - Uplink jobs 5 and 6 are admitted and every RX beat of job 5 carries tag
       9. The RX port waits for job 5's first beat and drops everything else
       as stray, including job 6's beats, so job 5 never ends.
     - high
     - A beat with another tag ends the waiting head with TAG, before as well
       as after its first beat, unless it falls in an open discard window.
       The next job starts with its own first beat.
     - ``top_errors`` (every sample of a job with a wrong tag, then a
       good job) and ``ingest``
   * - C2
     - An abort lets the end-of-job beat leave while the next group is still
       in backward substitution. The context is freed and the kill level
       drops, so the build later marks a slot ready under a context number
       that may belong to a new job.
     - high
     - A context, and its kill level, is held until its end-of-job beat has
       left and ingest, the weight build, the W slots and apply have all
       returned its work.
     - ``top_errors`` (abort timed against the second group's weight
       build) and the top-level checker, which holds the kill level and
       the context while any stage is busy
   * - C3
     - An uplink job gets a corrupted RX tag mid-group and the next job is a
       downlink job. The RX port has no head and drops TREADY, so the rest of
       the uplink samples block a single-threaded host for ever.
     - high
     - An open window drains the port's input buffer, even with no head,
       until a beat with a live tag arrives or software closes it. A job
       must be pushed before its data is sent.
     - ``top_errors`` (corrupted sample tag with no further uplink job)
       and ``ingest``
   * - C4
     - The estimate gate counts only the apply work queued in W slots. With
       the first group still in its 520-cycle build, the second group is
       admitted at once and its first LLR comes about 1,019 cycles after its
       last estimate.
     - medium
     - The gate admits a group's first beat only while no earlier group is
       in the Gram stage, and while the apply work queued in the W slots plus
       the build in progress and its apply work are within 780 cycles.
     - ``top_latency``, ``top_review`` and ``top_throughput`` (latency
       under load)
   * - K1
     - The demapper has one slice per layer, each with two gain multipliers
       and two multipliers behind each of its 8 LLR lanes, so 288
       multipliers are busy a quarter of the time at 64 antennas and could
       produce twice what the LLR port carries.
     - medium
     - The demapper takes 4 layers a cycle, time-shared over the layers of an
       element, and apply waits for it when elements come faster. The
       constellation levels sit on one spacing, so each level difference is
       a small multiple of it and each LLR lane has one multiplier.
     - ``apply_out``, ``top_throughput`` (4 cycles per element at 64x16)
       and ``make syn-unit UNIT=hmd_demap``
   * - K2
     - Two layers that are exact copies, at zero regularization, leave a
       rounding residue in the pivot above the fixed threshold of 2^-16 of
       full scale. The group is not flagged and its weights are noise.
     - high
     - The threshold is 2^-10 of the column's own diagonal with a floor of
       2^-11 of full scale, from a measurement of the residue of copied
       columns.
     - ``model_residue`` (32,792 copies and 1,410 zero columns, all flagged,
       and no accuracy group flagged), ``top_corner`` (exact, scaled and
       phase-rotated copies and zero columns on both directions, flag raised
       and dependent layers saturated) and ``chol``
   * - K3
     - The accuracy figures were measured on the reference model alone, not
       through the block.
     - medium
     - The accuracy runs drive the NumPy groups through ``hmd_top`` and take
       the error from the output port's beats, which are also checked
       against the model.
     - ``top_accuracy`` and ``make top-accuracy-2000``
   * - K4
     - The full design had never been synthesized. The Gram unit did not
       finish flat, and the apply and demap units were timed at reduced
       sizes.
     - medium
     - ``make synth`` synthesizes ``hmd_top`` at 64x16 with the hierarchy
       kept, so that each repeated leaf is mapped once, and times it at
       575 MHz.
     - ``make synth``
   * - J1
     - A rank-deficient channel in Jacobi mode (64x4, three copies of one
       layer, zero regularization) has regular diagonals, so a check on the
       diagonal alone never flags it, and the iteration diverges to
       saturated LLRs of arbitrary sign.
     - high
     - Every Jacobi group is factored as in exact mode. A group with a
       clamped pivot is flagged and built and applied as an exact group.
     - ``chol`` (copied layers on the exact path), ``top_jacobi``, and
       ``model_arith``
   * - J2
     - A Jacobi element's last result and the next exact element's result
       reach the demapper one cycle apart at a Jacobi-to-exact boundary,
       because the demapper spacing was armed at the matched filter.
     - high
     - The first exact or downlink element after a Jacobi group waits for
       the last Jacobi result and the demapper's time, and a bound assertion
       checks that two results never meet on the demapper's input.
     - ``top_jacobi_b2b``, ``apply_out``
   * - J3
     - The drain at a change of mode or iteration count adds up to about 50
       idle cycles of the apply array at K = 4, against the 64-cycle target.
     - medium
     - None beyond the drain. The idle at every boundary and the drain of
       the outgoing group are measured and reported.
     - ``top_jacobi_b2b`` (idle per boundary and drain)
   * - J4
     - The estimate gate admits a group at a predicted 780 cycles to a free
       apply stage, but a Jacobi element takes about (2 + K) loop delays
       before its first result, which could push a group past 900 cycles.
     - medium
     - The gate counts Jacobi elements at their own cost and a slot's work
       from the end of its weight writes.
     - ``top_jacobi_throughput`` (latency under load for K = 1 to 4)
   * - J5
     - A Jacobi slot freed at the last pass issue is still read by the last
       element's rounding shift, weight and parameters.
     - high
     - A slot's count of elements in flight drops when the final result
       leaves the update, and the apply stage reads its own copies of the
       shifts, inverse diagonal and weight until then.
     - ``top_jacobi`` and the bound release assertion
   * - J6
     - With a loop delay D that shares a factor with ceil(L/4), a held
       matched-filter beat can land on a reserved return, so an element
       costs more than max(nb + 1 + K, ceil(L/4)) cycles.
     - low
     - The update multiplier takes two stages, so that D = 13.
     - ``apply_out`` (cycles per element over nb, L and K)
   * - J7
     - An abort in the cycle in which the next group's only matched-filter
       beat issues could free that group's slot while the element still
       reads it.
     - low
     - A killed group's slot is freed only through the per-slot count of
       elements in flight, decided at the point that increments it.
     - ``apply_out`` (abort in the issue cycle)
   * - I1
     - A WIN_CLOSE write overtakes a leftover beat that waits in the input
       buffer. The leftover is judged with no window open and ends the next
       job with TAG.
     - high
     - WIN_CLOSE acts 3 to 8 cycles after the write, and an open window
       drains the buffer at one beat a cycle, so every beat taken up to the
       write is judged with the window open.
     - ``top_inbuf`` (WIN_CLOSE in the cycle of the last leftover and one
       and two cycles after it, on each port)
   * - I2
     - A tag is pushed again while a leftover beat of the old job with that
       tag waits in an input buffer, and the new job takes it as its own
       first beat.
     - high
     - Covered by the I1 rule. A leftover taken before the WIN_CLOSE write is
       dropped by the window, and no beat with the window's tag may follow
       the write.
     - ``top_inbuf`` (the tag pushed again as soon as the window shows
       closed)
   * - I3
     - The cycle in which a buffered beat is judged had no upper bound, so
       WIN_STATUS, the refusal of a window's tag and the statistics bounds
       could not be decided.
     - medium
     - A beat is judged in the cycle after it is taken or after the beat
       ahead of it leaves, and a held beat again in every cycle until it
       leaves.
     - ``top_inbuf`` (WIN_STATUS three cycles after a live beat) and the
       statistics bounds of every top-level test
   * - I4
     - The CE limits or a full sample buffer could hold a leftover beat past
       a WIN_CLOSE, so that it ends the next job.
     - medium
     - Step 1 comes before any hold. Only a beat that step 6 would accept is
       held by the CE limits or the sample buffer.
     - ``top_inbuf`` (leftovers while the CE limit holds, and an abort of an
       RX job stalled on a full sample buffer)
   * - I5
     - The status of a job with errors on two ports, or an error and an
       abort, could not be predicted from the ports.
     - medium
     - A port error is ordered by the cycle in which its beat is judged.
       Where the ports do not order two events, either status is allowed.
     - ``top_inbuf`` (errors on two ports at offsets of -3 to +3 cycles)
       and ``top_mix``
   * - I6
     - A registered TREADY could still be high in the first cycle of reset,
       and its value in the first cycle after reset was not defined.
     - low
     - TREADY is low throughout reset and in the first cycle after it, and
       high from the second cycle while the buffer has room.
     - ``top_reset`` and ``top_inbuf`` (reset with one and two beats in the
       buffer)
   * - O1
     - Settings split by field mix two jobs. A 64x16 head in its back stage
       forms its apply shifts and s2 with f of an 8-antenna, 4-layer newer
       group, and the newer group's forward substitution runs 16 rows over 4
       blocks and reads L entries it never wrote.
     - high
     - Each stage reads every setting from one whole group record, the
       front stage the newest group's and the back stage the head's, so no
       stage mixes two groups.
     - ``chol`` (groups taken while an older group is in the build),
       ``top_mix`` and ``top_reconfig``
   * - O2
     - The head's W slot grant and the newer group's pivot accept fall in the
       same cycle. Each passes its check against the other's scheduled ops,
       and a backward op later meets a factorization read. A take against a
       backward start fails the same way.
     - high
     - A backward start wins. It waits for no due factorization read, and in
       the cycle of a start no pivot result is accepted and no group is
       taken.
     - ``chol``, the bound assertion that backward ops and factorization
       reads never issue in the same cycle, and ``top_overlap``
   * - O3
     - A generation that only has to differ between the two groups in the
       build is reused by the take after a kill. A late inverse square root
       of the killed downlink group is taken as the new group's first pivot.
     - high
     - The generation is four bits and advances at every take, so a value
       returns only after 16 takes.
     - ``chol`` (kills at fixed points with the overlap) and
       ``top_overlap``
   * - O4
     - The factorization and the Jacobi build of one group request the same
       row with the same generation, and the Jacobi build takes the
       factorization's result.
     - high
     - The Jacobi build's tags carry the generation with its top bit
       inverted, so its results never match the factorization's.
     - ``top_jacobi``, ``top_mix_jacobi`` and ``chol``
   * - O5
     - Nothing clears the record's near-singular flag at a take, so a regular
       group that claims in the front stage carries the flag of an earlier
       group in its store. Taking the live flag instead marks the head's slot
       with the newer group's clamp.
     - high
     - The flag is cleared at every take, is the factorization's own while
       the group is in the front stage and is then a frozen copy in its
       record. The slot record and a later raise use the head's flag alone.
     - ``chol`` and ``top_corner`` (rank-deficient channels)
   * - O6
     - A kill in the cycle of the head's claim leaves a BUILDING slot with no
       writer. An estimate-buffer release and a kill in one cycle release
       the buffer twice or never. A group that completes in its kill cycle
       gives two group-done events.
     - high
     - A claim is held off by the head's own kill and by a pending abandon.
       Each group releases its estimate buffer once, by its last read or by
       the kill. A group that completes in its kill cycle gives only the
       kill's event.
     - ``chol``, the bound assertions of one writer per W slot and of no op
       or write into a killed store, and ``top_overlap``
   * - O7
     - The kill list leaves out the held pivot result and request and the
       head's W row, precoder and parameter-step state. A take that waits 24
       cycles after a forward op that the kill prevented never comes.
     - high
     - A kill empties the killed group's own stage. For the newest group it
       clears the factorization with its held pivot request and result, the
       forward schedule and the drain timer, and for the head the backward
       schedule, the W rows, the precoder and the parameter step.
     - ``chol`` (kills at fixed points with the overlap), ``top_errors``
       and ``top_overlap``
   * - O8
     - The array priority places only backward, factorization and forward
       ops. A precoder op on the array would meet a factorization read that
       was checked against backward ops alone.
     - medium
     - The precoder and the W rows do not use the array, and the parameter
       step takes the reciprocal unit only in cycles that ``hmd_chol`` leaves
       free, so the three listed users are the only ones.
     - ``chol`` and ``top_downlink``
   * - O9
     - A 64x16 job after a job of short 8-antenna groups still leaves the
       apply array idle above 64 cycles, because its factorization cannot
       start before the outgoing group has left the front stage.
     - medium
     - None. This is a limit, described in the Microarchitecture chapter
       under Taking the next group. The idle at 8 and 16 antennas with 12
       subcarriers is 226 cycles on the uplink and 219 on the downlink. It
       is the known issue of R12.
     - ``top_reconfig_sweep_short`` and ``top_reconfig_r12``, which stay
       listed as known failures, and ``top_reconfig``
   * - O10
     - The estimate gate does not count the wait of a Jacobi group for an
       empty build. Behind two small exact groups a Jacobi group that falls
       back could pass the 900-cycle target.
     - medium
     - None. This is a limit, because ``hmd_ce_gate`` cannot see the next
       group's descriptor. The latency tests stay within 900 cycles, with a
       worst case of 872 in ``top_latency_few`` and 817 under load in
       ``top_jacobi_throughput``.
     - ``top_latency_few`` and ``top_jacobi_throughput``
   * - O11
     - The reset list leaves out the generation counter, the held pivot
       request, the drain timer, the backward schedule, the claim and flag
       states and the all-ones window of the build report, and a run started
       from X hangs.
     - low
     - Reset clears all of it. The copies in the group records are data,
       written by each group before they are read.
     - ``chol_short_reset`` (one-cycle resets, four with both stores full)
       and ``top_reset``
   * - KB1
     - Back-to-back 64x8 K-best groups. The W slot of group g is freed about
       14 cycles after its last element issues, the build of group g+2
       overwrites G and the K-best record, and the last elements of g, still
       in the search for up to about 150 cycles, read the record of g+2, or
       the next job's settings at a job boundary.
     - high
     - ``hmd_kbest`` keeps the search constants of each W slot in an entry of
       its own. The loader fills a staging copy from the offered slot, and
       the entry takes it at apply's take, which waits until no element of
       the slot's previous group is left before egress. The bound checker
       asserts that an entry is never loaded while an element that uses it
       is in the search.
     - ``kbest`` (takes with the other entry still draining, offers
       withdrawn before their take), ``top_kbest`` (back-to-back groups and
       jobs with every checker bound) and ``top_kbest_errors`` (aborts and
       tag errors while elements are in the search)
   * - KB2
     - An 8-antenna, 8-layer K-best stream. The estimate gate admits a
       group's estimates with 780 cycles of apply ahead, and its first LLR
       beat comes about 940 cycles after its last estimate beat. An exact
       group queued behind a K-best group has the same tail.
     - high
     - The search latency is fixed at 186 cycles, and the queued apply work
       adds the tail ``HMD_KB_TAIL_CYCLES`` of 203 cycles (apply drain, search
       and egress) while any K-best group is queued or in apply, and after
       that until its last element has left the search.
     - ``top_kbest_throughput`` (latency on every group at 8 to 64
       antennas) and ``top_kbest_mixed`` (mixed K-best and exact streams)
   * - KB3
     - A K-best job followed by an exact job at 8 antennas, 8 layers and
       256-QAM. The exact beats wait behind the K-best elements in the search,
       the output buffer fills, and the apply array idles about 110 cycles.
     - medium
     - Egress has a K-best store of 64 beats beside the output beat buffer,
       which grows to 256 beats, and an order record of one bit per element
       picks the store of the next element. Apply keeps separate credits for
       the two stores. Both depths follow from the search latency (KS3).
     - ``top_reconfig_kbest`` (every boundary into and out of a K-best job,
       the K-best to exact boundary at 8 antennas included)
   * - KB4
     - Job A, K-best with σ² = 0.1 and one 48-subcarrier group, then job B,
       then job C, K-best with σ² = 0.01, loaded into A's freed bank while A
       is still in the search. A's later LLRs come out 10 times too large,
       and the descriptor's σ² is not in the group's block floating point
       scale.
     - medium
     - One reciprocal request per K-best build forms 1/max(s2, 1) in the
       group's own scale, and the W slot record carries s2, the reciprocal
       and LLRS. ``hmd_kbest`` reads no bank.
     - ``top_kbest_neighbors`` (consecutive K-best jobs with another σ² and
       channel power 6 dB apart) and ``model_kbest``
   * - KB5
     - One layer of 256-QAM. The list holds at most 4 candidates in one 2x2
       cell, so 6 of the 8 LLRs are at full scale at every SNR, and at 8
       layers most bits of the layer searched last saturate. A target on the
       bit error rate alone passes an output of full-scale LLRs only, and the
       σ²‖s‖² term of the extended channel biases the amplitude bits.
     - high
     - The expansion for 1 and 2 layers is stated. A bit value missing from
       the list takes the best candidate's metric with that layer's
       increment replaced by the one of the nearest level with the bit
       flipped, from the best candidate's estimate. PED increments subtract
       σ²|s|². LLR signs are held to exhaustive max-log ML at 4 layers, with
       the LLR error printed.
     - ``top_kbest_accuracy`` (4 layers against exhaustive max-log ML with
       QPSK and 16-QAM), ``model_kbest`` (one layer against an exact
       per-axis max-log demapper) and ``kbest_ref``
   * - KB6
     - A 16-antenna, 4-layer K-best stream, and mixed K-best and exact
       streams at 16 and 8 antennas. The build counts a K-best group at its
       demapper passes, one cycle per element instead of 4, and without the
       search tail, so the estimate gate admits the next group while the
       K-best group is still in the build. The first LLR beat comes 1,075 to
       1,849 cycles after the group's last estimate beat.
     - high
     - ``hmd_chol_estimate`` counts a K-best group at the larger of nb and 4
       cycles per element and adds the tail of ``HMD_KB_TAIL_CYCLES``. The
       bound checker of ``hmd_chol`` asserts that a K-best group alone or
       newest in the build reports at least 849 cycles.
     - ``top_kbest_throughput`` and ``top_kbest_mixed`` at 16x4
       (``make test-top_kbest_throughput_reduced`` and
       ``make test-top_kbest_mixed_reduced``) and ``chol_16x4``

Shared search stages
--------------------

KS1 to KS4 came from a review of the search stages that K-best elements
share and of the job boundaries around them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - KS1
     - Back-to-back K-best jobs whose antenna count drops, such as 64x8
       followed by 8x8. If apply paced elements at their first block, the
       small job's first element would reach the search 1 to 3 cycles after
       the last element of the large job, and a level stage shared over the
       interval would mix the two elements in one selection.
     - high
     - The interval of 4 cycles is counted between the elements' last apply
       steps, across jobs and kills. The bound checker of ``hmd_kbest``
       asserts it at the search input.
     - ``top_kbest_spacing`` (drops from 64 to 8, 64 to 32 and 48 to 16
       antennas with the next weights ready as the last element issues, and
       an abort and a tag error followed by a K-best job that is ready at
       once, every beat against the model with random backpressure on every
       port)
   * - KS2
     - A stream of mixed K-best and exact jobs. The first group of a job
       behind a job of the other mode takes 926 to 940 cycles from its last
       estimate beat to its first LLR beat, because the estimate gate leaves
       the search tail out at a job or mode boundary.
     - high
     - The failing group is the first group of a K-best job behind exact
       work, whose own search tail no group ahead carries. The gate charges a
       K-best group at its port its own tail, less its estimate beats, and
       the tail of a K-best group ahead counts down only once its last
       element has left apply, so it stays counted until that element has
       left the search.
     - ``top_kbest_mixed`` (latency on every group of the mixed stream)
   * - KS3
     - A K-best job followed by an exact job at 8 or 16 antennas, 8 layers
       and 256-QAM, with a search latency S of 192 cycles once apply's
       pipeline is counted. The exact path needs about S − 49 beats of the
       output buffer, not S − 64, and the entries of the K-best path grow
       with S.
     - medium
     - Both depths are computed in ``hmd_defs.vh`` from the tail
       T = 14 + S + 3: the K-best store holds T / 4 beats and the output beat
       buffer T + 8 beats, each rounded up to a power of two (64 and 256 at
       S = 186). Apply takes an exact element's credit at its start, so beats
       still in apply's pipeline hold credits too, and S − 49 beats would not
       be enough.
     - ``top_reconfig_kbest`` (K-best to exact boundaries at 8 to 64
       antennas) and ``top_kbest_throughput`` (K-best throughput at 4.0
       cycles per element)
   * - KS4
     - A K-best job followed by an exact 64x16 job. The estimate gate admits
       the exact group's first estimate beat with about 571 cycles of apply
       ahead, which leaves the array idle 12 to 52 cycles before the slot
       hand-over.
     - medium
     - The own tail of a K-best group and the tail ahead are judged less the
       group's estimate beats, which is the work left at its last estimate
       beat. The rest of the work ahead is counted in full.
     - ``top_reconfig_kbest`` (K-best jobs at 8 and 16 antennas and 8
       layers into an exact 64x16 job, from an idle block and behind an
       exact 64x16 job), which measures no idle cycle at these boundaries
       while the exact job's inputs wait at the ports

CE port hold inside a group
---------------------------

H1 to H5 came from a review of the CE port's hold on a beat that continues a
group and of the strictest limits in the first cycle of a head, made from the
specification and the microarchitecture by working cases through the terms of
the prediction. The hold takes such a beat only while q − t + b + T ≤ 780,
which leaves 577 cycles for q − t + b at T = 203.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - One downlink group of 16 layers at 32 antennas and 12 subcarriers, or
       at 16 antennas and 24, followed by a 64x16 job. In the build the
       outgoing group reports R plus its build estimate of 496 cycles, which
       is above its apply of 336, so the prediction stays above 577 until
       about the time its W slot is ready. The first estimate beat of the
       64x16 group still passes at 780, but the other 63 are now held until
       then. The incoming build therefore starts with the outgoing apply and
       outlasts it, and the apply array idles about 170 cycles into a
       downlink job and 140 into an uplink job. Before the change these
       estimates arrived during the outgoing build and the idle was within
       the limit. One such group at 16 antennas and 12 subcarriers, already
       above the limit, rises from about 180 idle cycles to 340.
     - high
     - The port holds a beat inside a group only while another job that
       uses the port is live. A wait at the front reaches the latency only of
       a group of one or two estimate beats, because a longer group's later
       beats stay outside the buffer until its first beat is accepted, and
       such a group has a build of at most 146 cycles. The hold therefore
       judges a continuing beat with ``build_short_cycles``, which counts the
       youngest group in the build at the larger of its apply and that short
       build instead of its own build estimate, so the 64x16 estimates are
       taken during the outgoing build again.
     - ``make test-top_reconfig_hold`` (every case at 32 antennas, or at 24
       subcarriers, within 64 idle cycles, and at 16 antennas and 12
       subcarriers within 306), ``make test-top_latency_cut``. The pairs of
       ``top_reconfig_sweep`` have four layers, whose build estimate is
       below their apply.
   * - H2
     - A 64x16 exact stream at 12 or 48 subcarriers. A group's first
       estimate beat passes when the prediction falls to 780 cycles, and the
       port then holds the next 63 beats for about 203 cycles, until the
       prediction is at most 577. The stream keeps 4 cycles per element,
       because the next weights are still ready about 75 cycles before the
       apply ends. The microarchitecture still says that the gate acts only
       on a group's first beat and that the rest of the group follows at the
       port's rate. It gives the hold register only for a beat that can start
       a group, and it judges the loading job's mode and beat count in the
       cycle of a load. The interface still says that the port cannot hold
       the head's own beats at the limits while the head's group is in
       progress.
     - medium
     - The Estimate gate section describes the hold on a continuing beat,
       its condition and the strictest group in the cycle of a load, and the
       interface gives the hold's length in a stream and the busy Gram stage
       as the reason why an end behind the head counts only in a cycle
       without a head that goes on.
     - ``make test-top_throughput`` (4.000 cycles per element)
   * - H3
     - Job Z is one downlink group at 16 antennas, 16 layers and 12
       subcarriers, job A an exact uplink job at 8 antennas and 2 layers, and
       job B a K-best job at 8 antennas and one layer. Z's group heads the
       build with R between 82 and 241 and A's first group is the newest, so
       the report is R + 336 and the port takes B's beat inside A's second
       group. The beat ends A with TAG, the kill drops A's group from the
       build, and Z's report alone becomes R + 496. B's only estimate beat
       then waits at the front for its own search tail until R is 82, up to
       159 cycles after its handshake. The interface says that it waits only
       until the Gram stage has abandoned A's group, and the microarchitecture
       that the work ahead can only drain while a beat waits.
     - low
     - The interface now says only that such a group meets the latency
       target, and the microarchitecture gives the wait for a report that
       rises when the end drops a group from the build, which overcounts by
       as much, so B's latency stays within the target.
     - ``make test-top_latency_cut`` (the TAG and raced abort cases)
   * - H4
     - A host that offers each group's estimates and then its samples, and
       takes output beats only after it has offered all of a job's inputs.
       An uplink exact job of five groups at 16 antennas, 4 layers and 12
       subcarriers gives one LLR beat per element and fills the 256-beat
       output buffer during group 1. With 80 elements of group 1 waiting for
       credits, group 2 READY and group 3 waiting for a W slot, the
       prediction is 80 + 168 + 256 + 168 = 672 cycles. Group 4's first
       beat passes, and its second is held for ever, because the backlog
       drains only when the host reads. Before the change this job ran to
       its end, and the same host hung only at a sixth group, whose first
       beat met a prediction of 840.
     - low
     - The interface says that you must take the output beats while you
       offer the inputs, because the apply work counted by the CE limits
       drains only as its output leaves. The hold inside a group makes the
       rule bind one group earlier than the gate alone.
     - None, a rule for the host
   * - H5
     - A testbench that checks every take and TREADY cycle of the CE port
       against the input port rules in a loaded stream. The rules give the
       hold on a continuing beat only in words. They leave out its condition
       in the terms of the gate's table, which cycle's figures decide it,
       whether it applies in the cycle in which the head ends, and how long
       it can last. That is about T cycles after a group's first beat in a
       stream, and longer when the report rises (H3) or the outputs wait
       (H4), so neither a TREADY check nor a timeout on the CE port can be
       set from the rules.
     - low
     - The interface gives the condition in the terms of the prediction and
       the length of the hold in a stream. The prediction is not seen at the
       ports, so the microarchitecture gives the cycle-exact condition, and
       the ingest unit test checks every CE TREADY cycle against it.
     - ``make test-ingest``, ``make test-ingest_32``
