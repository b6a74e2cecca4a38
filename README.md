# Hamadan-MIMO

Hamadan-MIMO is a massive-MIMO uplink detector and downlink precoder for a
64-antenna TDD base station. It takes frequency-domain channel estimates with
antenna samples or layer symbols on 512-bit AXI4-Stream ports, computes MMSE
weights (uplink) or regularized zero-forcing precoders (downlink) for every
group of resource elements with an exact Cholesky solve, or runs a weighted
Jacobi iteration per element on the uplink, or a sorted-QR K-best tree search
for up to 8 uplink layers, and returns 8-bit max-log LLRs, unbiased equalized
symbols or precoded antenna samples. Software
queues jobs of both directions through an AXI4-Lite register file. Everything
runs on one 575 MHz clock.

This is release 1.0 of the block with the K-best mode added. The ID register
reads 0x484D0101, the name "HM" with major version 1 and minor version 1, and
CONFIG[27] reads one. The K-best path has not yet been synthesized with the
whole top or laid out, so this version is not a release (see Known issues).

The interface is specified in `doc/interface.rst`, the bit-exact arithmetic in
`doc/arithmetic.rst`, the units, pipelines, stores and flow control in
`doc/microarchitecture.rst`, and the review of the microarchitecture with the
test that covers each finding in `doc/design_review.rst`. Software sees the
block through `sw/hmd_regs.h`.

## Block diagram

```
               AXI4-Lite                                        irq
                   |                                             ^
             +-----v------+      +---------+      +-----------+  |
             |  hmd_regs  |----->| hmd_seq |----->| hmd_stats |--+
             | queue, CMP |<-----| banks,  |      +-----------+
             +------------+      | contexts|
                                 +----+----+
                  bank settings, heads | kill[3:0]
       +------------------------------+-------------------------------+
       |                              |                               |
 CE -->+            +----------+  +---v---------+  +----------+       |
 RX -->+ hmd_ingest +--> CE -->| hmd_gram |<->| hmd_chol    |->| hmd_wbuf | (2 W slots)
SYM -->+ ports,     |         | 128 lanes|  | hmd_precode |  +----+-----+
       | sample buf |         +----------+  +----+--------+       |
       +-----+------+              hmd_recip <---+--- hmd_demap (parameters)
             |                    hmd_jacobi_build (in hmd_chol)  |
             +------------- samples or symbols -----------> +-----v-----+
                                                            | hmd_apply | 256 lanes,
                                                            | hmd_jacobi| both directions,
                                                            +-----+-----+ Jacobi loop
                                                                  |
                                                      +-----------+-------------+
                                                      |                         |
                                                +-----v-----+             +-----v-----+
                                                | hmd_demap |             | hmd_kbest | 8 levels,
                                                +-----+-----+             +-----+-----+ list LLRs
                                                      |                         |
                                        +-------------v-------------------------v-----+
                               LLR <----| hmd_egress: output beat buffer, K-best      |
                                TX <----| store and the order record of elements      |
                                        +---------------------------------------------+
```

## Features

- Uplink exact mode at full size (64 antennas, 16 layers) through `hmd_top`:
  Gram accumulation with exact 40-bit sums and block floating point, a
  table-plus-Taylor reciprocal and inverse square root, a 16x16 complex
  Cholesky with forward and backward substitution on the shared 128-lane
  array, weights in a double-buffered W store, a 256-lane apply array, and
  max-log demapping of QPSK to 256-QAM with per-layer modulation, 4 layers a
  cycle.
- Downlink precoding at full size: the Gram matrix H Hᴴ + αI on the same
  array, the same Cholesky and substitutions with the channel as right-hand
  side, per-layer power normalization with one inverse square root per layer,
  per-antenna-row exponents, and the apply array run as 64 by 16, one output
  antenna block a cycle.
- Uplink weighted Jacobi mode with 1 to 4 iterations and a programmable
  weight: the weight build writes the conjugated channel, the iteration
  matrix R = P⁻¹Q with one exponent per row and the inverse diagonal into the
  W slot, and the apply array runs the matched filter, the initial estimate
  and every iteration, with the element-wise updates in a fixed-latency loop
  that keeps elements of one group and of consecutive groups in flight. A
  Jacobi group whose factorization clamps a pivot is built and applied in
  exact mode, so dependent layers raise the flag in both modes.
- An overlapped weight build. `hmd_chol` holds two groups, each with its own
  L store, working store and group record, so the next group's factorization
  and forward substitution run while the older group waits for a W slot or
  runs its backward substitution. Only the older group claims and writes a W
  slot, so groups leave the build in order and each slot has one writer.
- Uplink K-best mode for 1 to 8 layers, following the Cholesky sorted QR
  decomposition and the improved K-best detector of "Massive MIMO Detection
  Algorithm and VLSI Architecture" (sections 4.2.4 and 4.2.5, K = 10). The
  weight build factors the regularized Gram matrix with the smallest remaining
  diagonal first, writes G = L⁻¹PᵀHᴴ in place of the weights and a record of
  R, the pivots and the permutation in place of the Jacobi matrix, and the
  apply array forms ỹ = Gy. `hmd_kbest` then runs eight level stages of 13
  to 21 cycles at one element every 4 cycles (4 children for the best
  survivor and 2 for the others, the 10 smallest of 22 kept, PED increments
  with the σ²|s|² term of the extended channel taken out). Each stage is
  shared over the 4-cycle interval: three target lanes take three survivors
  a cycle, and each cycle's children are sorted and merged into a running
  list of ten. The unit then forms list LLRs with a counter hypothesis from
  the best candidate where the list lacks a bit value.
  Its LLRs leave in the layer order and packing of the exact mode, 186 cycles
  after the element leaves the array. Egress keeps a K-best store beside the
  output beat buffer and sends every element in issue order.
- Uplink and downlink jobs in any mix in one queue. Equalized-symbol output
  as an alternative to LLRs.
- An eight-entry job queue, two shadow configuration banks and four job
  contexts, with abort by tag, tag, index and TLAST checks on every input
  port, discard windows, and end-of-job beats with status codes on the
  direction's own port. Every input port takes its beats into a two-beat
  buffer with a registered TREADY and judges them at the buffer's front.
- Push checks with twelve refusal reasons, completion records with per-job
  statistics, and a level interrupt.
- Pivot clamping with a near-singular flag in TUSER, from a threshold
  relative to the column's own diagonal, and saturation instead of
  wrap-around in every arithmetic stage.

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the compiler and Python packages, checks that Verilator,
slang, Yosys, SymbiYosys and Yices are on the path, and runs the same
command. The goals run as steps of one test runner, in parallel on the cores present, within a
memory budget (`SUITE_JOBS` and `SUITE_MEM_GB`, 20 GB by default). Each step
prints one line with its result and wall time, each goal its total, and the
run closes with a line `N passed, N failed`. A test listed in
`dv/tests/known_failing.txt` still runs. Its entry names the one failure it
may end on and that failure's largest figure (such as `idle<=268`), and the
runner reports it as a known issue only when it failed on that alone and
within the figure. Any other failure of a listed test, such as a mismatch, a
checker that fires, the watchdog, a crash or a time-out, fails the run. `VERBOSE=1` shows the output of each
test as it runs, and `make clean` removes the build folder.

- `make lint` runs Verilator with `-Wall` and slang on every module and on
  `hmd_top` at 64x16 and 16x4, and Verilator on the bound checkers.
- `make test` runs the unit and top-level tests. The top-level tests of one
  size share one Verilator build (`make top-build-full` or
  `make top-build-reduced`), and the unit tests
  link one compiled Verilator run-time library (`make runtime`).
- `make elab` reads the design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make coverage` builds the tests with Verilator's line, branch and user
  coverage, merges the results and fails below 90% of lines or branches, on a
  missing or unreadable coverage file, or on a cover point that no test hits.
  With `test` among the goals the tests run once, on the instrumented builds.
  `doc/coverage.rst` lists the cover points with the test that hits each, and
  `dv/coverage/exclusions.txt` every exclusion with its reason.
  `make coverage-report` writes the report again from the coverage files in
  place.
- `make formal` proves the sequencer and its shadow banks at 4 antennas and
  2 layers with SymbiYosys: admission, bank ownership, bank descriptors that
  hold while a bank is owned, order queues that hand jobs out in admission
  order with none lost or duplicated, contexts freed only after their
  end-of-job beat and every stage, and progress (an admissible job is
  admitted and a releasable context freed within one cycle). Every property
  is proven for all depths, the bank task by 3-step induction and the order
  and release tasks by PDR, and each is also a concurrent assertion in the
  sequencer's bound checker.
- `make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv`, a
  table of one-line test bugs drawn by `dv/scripts/draw_mutants.py`, to a copy
  of the repository and runs it against the smallest build of its unit, which
  must fail. `make mutant-<id>` runs one row. `make eqy` proves the
  surviving mutants equivalent with eqy, and `make eqy-<id>` proves one
  (M04, M29 and M35, 4 to 9 minutes each, every proof on the RTL of
  release 1.0).

Longer runs have their own targets: `make top-bitexact-500`,
`make top-downlink-400`, `make top-jacobi-500`, `make top-accuracy-2000`,
`make top-jacobi-accuracy-2000`, `make top-dl-accuracy-2000`,
`make top-dl-accuracy-64x2-2000`, `make top-throughput-200`,
`make top-mix-200`, `make top-kbest-bitexact-500`,
`make top-kbest-accuracy-2000` and `make model-kbest-accuracy-2000` (the
reference model's K-best LLRs of the same 2,000 groups, held to the same
limits). `make synth` synthesizes and times the full-size
`hmd_top` (see Synthesis), `make pnr` runs the layout flow unit by unit (see
Layout), and `make gate-netlist`, `make gate-smoke`, `make gate-reset` and
`make gate-unit` run the gate-level checks. None of these run in CI. The synthesis, layout and
gate-level targets read the ASAP7 platform of the OpenROAD flow scripts in
`FLOW_HOME`.

`.ci/run` on a clean clone of the current tree (before M70 was listed as a
known survivor and before the last README edits) took 32 minutes 3 seconds
on 8 cores with nothing else running: 250 passed and 2 failed, the
surviving mutant M70 and the mutant summary behind it, and the five tests of
`dv/tests/known_failing.txt` reported as known issues. M70 is now in
`dv/mutants/known_survivors.tsv`, and the run has not been repeated. It
has not been run held to two cores on this RTL. With the shared K-best level
stages and before the tests of the 16x2 size were added, it took 60 minutes
36 seconds held to two cores (`taskset -c 0,1 .ci/run`).

`.ci/run` on a clean clone of release 1.0 took 34 minutes 4 seconds on 8
cores with `SUITE_MEM_GB=9` (115 passed, 0 failed, with two known issues),
while three layout flows ran on the same machine. Held to two cores
(`taskset -c 0,1 .ci/run`) on the same RTL, before the handover test and the
statistics checker were added, it took 79 minutes 10 seconds (114 passed,
0 failed). The machine was running layouts and simulations at a load average
of about 20 on its eight cores at the time, and they shared the two cores, so
a quiet 2-core machine will take less.

## Measured results

Each figure names the make target that measured it. The top-level figures are
at 64 antennas and 16 layers through `hmd_top`, with random backpressure on
every port and the bound checkers on. Latency runs from the handshake of a
group's last estimate beat to the first cycle in which its first LLR beat
(first TX beat on the downlink) is valid. Every long run below of the exact,
Jacobi and downlink modes ran on the RTL of release 1.0. The K-best long
runs (`make top-kbest-bitexact-500` and `make top-kbest-accuracy-2000`) and
`make top-mix-200`, which draws K-best jobs, ran on the RTL with the shared
level stages, the registered record ready and the estimate gate's own
K-best tail. The K-best rows are at 64
antennas and 16 layers too, with K-best jobs of up to 8 layers.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Uplink bit-exact against the reference model | every beat | 150 groups in 60 jobs, 64,236 output beats, 0 mismatches | `make test-top_bitexact` |
| Uplink bit-exact, 500 groups | every beat | 500 groups in 200 jobs, 224,480 output beats, 0 mismatches | `make top-bitexact-500` |
| Downlink bit-exact, and uplink and downlink jobs interleaved | every beat | 60 downlink and 30 mixed groups in 95 jobs, 143,771 output beats and 95 completion records, 0 mismatches | `make test-top_downlink` |
| The same, 400 downlink groups | every beat | 400 downlink and 200 mixed groups in 316 jobs, 811,801 output beats and 316 completion records, 0 mismatches, layer power within 0.0032 dB | `make top-downlink-400` |
| Equalized-symbol error against NumPy double-precision MMSE, from the LLR port | at most -40 dB | -72.76 dB over 200 groups, no group flagged, and 2,673,761 LLR signs held to NumPy hard decisions with none wrong | `make test-top_accuracy` |
| The same, 2,000 groups | at most -40 dB | -72.74 dB, -71.16 dB worst group, no group flagged | `make top-accuracy-2000` |
| Precoded-sample error against NumPy double-precision RZF, from the TX port | at most -40 dB | -69.27 dB over 300 groups | `make test-top_dl_accuracy` |
| The same, 2,000 groups | at most -40 dB | -69.19 dB, -61.68 dB worst group, delivered power within 0.0029 dB | `make top-dl-accuracy-2000` |
| The same at 64x2 with the two layer powers 24 dB apart | at most -40 dB | -65.13 dB over 240 groups | `make test-top_dl_accuracy_64x2` |
| The same, 2,000 groups | at most -40 dB | -65.23 dB, delivered power within 0.0106 dB | `make top-dl-accuracy-64x2-2000` |
| Delivered power of each layer, least squares over each group | within 0.1 dB | 0.0023 dB worst layer over 300 groups, 0.0096 dB at 64x2 with a 24 dB spread, 0.0011 dB in the downlink test | `make test-top_dl_accuracy`, `make test-top_dl_accuracy_64x2`, `make test-top_downlink` |
| Uplink throughput, 64x16 256-QAM, LLR port ready 95% | at most 5.99 cycles per element | 4.000 cycles per element (143.8 M elements/s) | `make test-top_throughput` |
| The same, 200 groups | at most 5.99 cycles per element | 4.000 cycles per element, latency at most 749 cycles | `make top-throughput-200` |
| Downlink throughput, 64x16, TX port ready 95% | at most 5.99 cycles per element | 4.220 cycles per element (136.3 M elements/s) | `make test-top_dl_throughput` |
| Latency, last estimate beat to first LLR beat | at most 900 cycles | 452 idle, 729 under load on every group | `make test-top_latency`, `make test-top_throughput` |
| Latency behind a Jacobi or exact job whose group waits for a W slot, and behind output beats waiting in the output buffer (K-best search, or the LLR port ready 95%) | at most 900 cycles | 805 and 708 behind the waiting group, 774 and 802 behind the buffered beats | `make test-top_latency_gate` |
| Latency of 256-QAM streams of groups with one to four estimate beats, LLR port ready 95%, exact, Jacobi (K = 4) and K-best | at most 900 cycles | 736, 765 and 777 at 64x16 on one antenna block; 753, 776 and 778 at 16x4; 820, 782 and 776 at 16x2 | `make test-top_latency_gate_streams`, `make test-top_latency_gate_reduced`, `make test-top_latency_gate_smallest` |
| Latency of random uplink mixes of exact, Jacobi and K-best jobs (12 to 48 subcarriers, every antenna block and layer count the build allows), LLR port ready 95% | at most 900 cycles | 830, 800 and 775 at 64x16; 827, 830 and 778 at 16x4; 819, 830 and 777 at 16x2 (exact, Jacobi, K-best) | `make test-top_latency_gate_mix_full`, `make test-top_latency_gate_mix_reduced`, `make test-top_latency_gate_mix` |
| Latency, last estimate beat to first TX beat | reported | 476 idle, 771 under load | `make test-top_dl_throughput` |
| Latency at 8x8 and 16x16 in every mode, 12 to 48 subcarriers, idle and under load | at most 900 cycles | 822 at the most over 36 cases | `make test-top_latency_few` |
| Latency of the groups of a job behind one that ended early on the CE port (an abort after 8 of 16 estimate beats, or LONG at the 16th), with one- and two-beat groups in every uplink mode | at most 900 cycles | 795 at 64x16 over 12 cases (945 to 2,105 before the port held the beat after an early end), 777 at 16x4, 789 at 16x2; 795 with the aborted job's leftover beats sent | `make test-top_latency_early_end`, `make test-top_latency_early_end_reduced`, `make test-top_latency_early_end_smallest`, `make test-top_latency_early_end_leftover` |
| Latency of the groups of a job whose first estimate beat ends the job ahead inside its group, by TAG or by an abort raced with that beat, with one- and two-beat K-best groups, exact and Jacobi jobs | at most 900 cycles | 795 at 64x16 over 16 cases (952 and 953 before the port held a beat inside a group), 786 at 16x4 (988 before), 789 at 16x2 (991 before) | `make test-top_latency_cut`, `make test-top_latency_cut_reduced`, `make test-top_latency_cut_smallest` |
| Weight build at 64x16, last estimate beat to W ready | at most 560 cycles | 413 uplink, 443 downlink | `make test-chol` |
| Apply array idle at a job boundary, next job's inputs waiting | at most 64 cycles | 0 to 3 cycles at every boundary of the 54 pairs of the passing sweep (one-group jobs at 8 to 64 antennas and 12 to 48 subcarriers, and jobs of 2, 4 and 8 groups at 8 and 16 antennas and 12 and 24 subcarriers, into a 64x16 job and back, in each direction and mode), at most 3 cycles over the 49 boundaries of direction, mask, layer, mode and modulation changes, and at most 63 cycles at the 12 boundaries from one downlink group of 16 layers at 32 antennas or at 24 subcarriers, alone or with a job queued behind; the 18 pairs of the short list are in the known issues | `make test-top_reconfig_sweep`, `make test-top_reconfig`, `make test-top_reconfig_hold` |
| LLR and TX stalls of 60 to 300 cycles with a beat at the head of the output buffer and of the K-best store, with RAM models whose read data is undefined after a cycle without a read | every beat | more than 100 waits of 32 cycles or more on each port, over 100 of them on K-best beats, 0 mismatches | `make test-top_stall_head` |
| Resets of one and two cycles from random state, with the bound checkers on from the first cycle after reset, each followed by an access in that cycle and exact, downlink and K-best jobs | no checker firing, every beat | 6 runs at 64x16, 16x4 and 16x2, each with resets of one and two cycles in K-best searches, every beat and record as the model gives | `make test-top_reset_short_121` to `make test-top_reset_short_smallest_126` |
| Input buffer review cases I1 to I6 on every port, and a beat after a held last beat | every case | 54 cases, every outcome as the specification states | `make test-top_inbuf` |
| A WIN_CLOSE write meeting a burst of beats that the open window drops, on every input port | every case | 54 cases with the last beat judged 2 to 9 cycles after the write and windows opened 1 and 2 cycles after it; every take and TREADY cycle as the input port rules give for the close cycles that the records allow (the fourth cycle after the write in every TAG-ended case), every count and status exact | `make test-top_winclose` |
| Head handover of each input port after a finished head, a port error and an ended job in line | every take and TREADY cycle | 51 cases, all as the input port rules give. In the 27 cases of a port error after an accepted beat, the next job's first beat is accepted in the third cycle after the end on CE and the fifth on RX and SYM, within the hold that the rules allow. After a SHORT error on CE the port holds TREADY low before the next group's first beat up to the fourth cycle after the end and accepts the beat in the cycle after its take | `make test-top_handover` |
| Random job sequences of uplink exact, uplink Jacobi and downlink jobs, with aborts, port errors on every port, window closes and refused pushes | every beat, one end-of-job beat per job, every record | 24 of 24 sequences, and 24 of 24 with more Jacobi jobs; the 200 sequences of `make top-mix-200` all pass | `make test-top_mix`, `make test-top_mix_jacobi`, `make top-mix-200` |
| Aborts, port errors and output stalls swept across the overlapped weight build | every beat and record against the model, no hang, no bound checker firing | 207 abort offsets of an 8x8 job behind a 64x16 job, 217 offsets of a downlink abort across a W slot claim, 25 offsets of an abort against a port error (with the next 64x16 job at 3.996 to 3.997 cycles per element) and 5 sweeps of LLR pauses of 1 to 40 cycles, 1,142 records, every case passes | `make test-top_overlap` |
| Completion records: stray-beat counts, counter saturation, dead and error-ended jobs | every field exact, or within the bounds the specification states | every record of every top-level test read and checked; one allowed status in 1,262 of 1,263 end-of-job beats and an exact stray count in 923 of 1,263 record reads of the 200 sequences, where the input port rules leave the others open | `make test-top_stats`, `make top-mix-200` and every top-level test |
| Copied and zero columns flagged near-singular at zero regularization | every one | 32,792 copies and 1,410 zero columns, all flagged, and none of 2,000 accuracy groups | `make test-model_residue` |
| Deliberate one-line RTL faults caught | every row, at most two waived | 128 rows: 114 killed, M04, M29 and M35 proven equivalent by eqy, M38 and M44 waived (level 0 reads neither line's value), M39, M41, M50, M55, M56, M70, M85, M90 and M91 survivors listed in the known issues | `make mutants`, `make eqy` |
| Jacobi mode bit-exact against the reference model | every beat | 120 random groups in 46 jobs over every iteration count and weight kind, every layer count, 8 to 64 antennas, and 86 groups of four-iteration streams, 0 mismatches | `make test-top_jacobi` |
| The same, 500 groups | every beat | 500 groups in 205 jobs and 86 groups of four-iteration streams, 230,883 output beats, 0 mismatches | `make top-jacobi-500` |
| Jacobi equalized-symbol error against NumPy double-precision MMSE, K = 1, 2, 3, 4 | reported | -13.92, -17.83, -21.25, -24.37 dB at weight 0.8 over 2,000 groups, the same against the exact mode, none flagged; -10.63, -11.18, -11.15, -10.74 dB at weight 1.0, which diverges on some groups | `make top-jacobi-accuracy-2000` |
| Jacobi throughput at 64x16, K = 1 to 4 | 5 + K cycles per element | 5.998, 6.997, 7.995, 8.994 | `make test-top_jacobi_throughput` |
| Jacobi element cost at 16, 32 and 64 antennas, 4 to 16 layers, K = 1 to 4 | the stated cost | every point of the sweep within its cost | `make test-apply_out_cost` |
| Jacobi latency, last estimate beat to first LLR beat, K = 1 to 4 | at most 900 cycles | 367 to 406 idle, at most 720 under load | `make test-top_jacobi_throughput` |
| Jacobi weight build at 64x16, last estimate beat to W ready | reported | 283 cycles (the exact factorization runs first to check the pivots) | `make test-chol` |
| Apply array idle at a Jacobi job boundary | at most 64 cycles | 35 boundaries, none over 64 cycles with the drain at the end of the outgoing Jacobi group counted | `make test-top_jacobi_b2b` |
| K-best mode bit-exact against the reference model | every beat | 72 groups in 64 jobs at 1 to 8 layers, 8 to 64 antennas and 12 to 48 subcarriers, every modulation and 8 groups of mixed modulation, 8 groups with copied or zero layers at zero regularization flagged near-singular, 13,440 saturated LLRs in 4 saturating jobs, 26,440 output beats, 0 mismatches | `make test-top_kbest` |
| K-best bit-exact, 500 groups | every beat | 500 groups in 276 jobs at 1 to 8 layers and 8 to 64 antennas, 197,508 output beats, 0 mismatches | `make top-kbest-bitexact-500` |
| K-best aborts and tag errors while elements are in the search and while the next group's weights are built | every beat and record, no hang | 32 faults, each followed by a clean K-best job, 10,420 output beats and 64 records, 0 mismatches | `make test-top_kbest_errors` |
| K-best jobs next to exact, Jacobi and downlink jobs in both orders, and consecutive K-best jobs with another σ² and a channel 6 dB apart | every beat | 12 pairs and 8 such jobs, 44 jobs and 30,620 output beats, 0 mismatches | `make test-top_kbest_neighbors` |
| K-best jobs back to back whose antenna count drops (64 to 8, 64 to 32 and 48 to 16 antennas) with the next weights ready as the last element issues, and an abort and an RX tag error followed by a K-best job that is ready at once, random backpressure on every port | elements at least 4 cycles apart at the search input, counted between their last apply steps, and every beat | 29 cases: 14 with the next job's first issue 1 to 4 cycles after the last issue of the job ahead, and 8 kills in apply with the next job ready, 14,468 output beats, 0 mismatches, no bound checker firing | `make test-top_kbest_spacing` |
| Refused K-best pushes | every reason as the interface chapter gives it | 16 pushes with the mode built, 0 wrong reasons | `make test-top_kbest_refusals` |
| K-best jobs in the random job sequences | every beat, one end-of-job beat per job, every record | 24 of 24 sequences, which draw K-best jobs when CONFIG[27] is set | `make test-top_mix` |
| Apply array idle at every boundary into and out of a K-best job, the K-best to exact boundary at 8 antennas and K-best jobs of 8 layers at 8 and 16 antennas into an exact 64x16 job included | at most 64 cycles | 185 boundaries, worst 32 cycles; 0 cycles at each of the 16 boundaries into 64x16 (design review KS4) | `make test-top_reconfig_kbest` |
| K-best LLR-sign bit error rate at 8 antennas and 8 layers, 2,000 i.i.d. Rayleigh groups at 10 to 30 dB, from the LLR port | at most 1.1 times the double-precision K-best's and below MMSE's wherever the reference is above 1e-4 | every such point met, worst ratio 1.098 (64-QAM at 25 dB), for example 1.296e-1 against 1.409e-1 for MMSE at 64-QAM and 10 dB; the reference model gives the same figures (`make model-kbest-accuracy-2000`) | `make top-kbest-accuracy-2000` |
| K-best LLR signs against exhaustive max-log ML at 4 layers, QPSK and 16-QAM, the same groups | at least 99% of the bits whose ML LLR exceeds 2 nats | 100.000% of 1,342,397 bits, LLR mean squared error at most 12.78 nats² (16-QAM at 10 dB, both clipped to the 8-bit range) | `make top-kbest-accuracy-2000` |
| The same through `hmd_top`, 300 groups | at least 99% of those bits | 100.000% of 201,567 bits, with the BER table printed | `make test-top_kbest_accuracy` |
| K-best throughput at 8 layers, 256-QAM, LLR port ready 95%, at 64, 32, 16 and 8 antennas | at most 5.99 cycles per element | 4.000, 3.999, 3.998 and 3.998 cycles per element | `make test-top_kbest_throughput` |
| K-best latency, last estimate beat to first LLR beat, on every group of those streams | at most 900 cycles | 779 cycles at the most | `make test-top_kbest_throughput` |
| K-best latency on every group of a stream of mixed K-best and exact jobs behind those streams | at most 900 cycles | 777 cycles at the most over 16 groups | `make test-top_kbest_mixed` |
| K-best search unit against the model, with offers withdrawn before their take and takes while the other entry drains | every beat | 128,862 checks on 1,805 elements at 1 to 8 layers, 0 errors | `make test-kbest` |
| K-best search latency, element ỹ to LLR beat | at most 192 cycles | 186 cycles for every element, one element every 4 cycles sustained | `make test-kbest` |
| K-best level stages against the model, every level kind and layer count | every field | 673,849 checks, 0 errors, with groups at the PED bound (largest PED 534,743,388,160 against 2^39 - 1) | `make test-kbest_level` |
| K-best weight build at 64 antennas and 8 layers, last estimate beat to W ready | well under 560 cycles | 310 cycles in the 64x16 build, 390 in a 64x8 build | `make test-chol`, `make test-chol_64x8` |
| Reciprocal MSE | at most -78 dB | -93.30 dB | `make test-recip` |
| Inverse square root MSE | at most -82 dB | -103.75 dB | `make test-recip` |
| Line and branch coverage of `rtl/` over every test | at least 90% each | 100.0% of line points (1,081 of 1,081) and 99.7% of branch points (1,889 of 1,894), every unit above 90% | `make coverage` |
| Cover points of `doc/coverage.rst` | every point hit | 89 of 89 | `make coverage` |

Uncoded bit-error rates of the LLR port's hard decisions match NumPy's
double-precision MMSE decisions at 10 to 30 dB for QPSK to 256-QAM. Over the
2,000 groups, 256-QAM at 10 dB gives 4.438e-3 against 4.430e-3 for NumPy and
at 15 dB 9.8e-6 against 1.0e-5, 64-QAM at 10 dB 2.5e-6 for both, and every
other entry is zero for both (`make top-accuracy-2000` prints the table).

## Synthesis

`make synth` reads `hmd_top` at 64 antennas and 16 layers with its hierarchy
kept and merges identical instances, so that each distinct leaf (an apply
lane, an adder tree, a demapper lane) is synthesized once. Every distinct
module is mapped by a Yosys run of its own, with its submodules as black
boxes, and the runs go side by side within `SYNTH_JOBS` (4) and
`SYNTH_MEM_GB` (9). The netlists are then linked. A module's netlist is kept
in `SYNTH_CACHE` under a hash of its RTLIL and the synthesis scripts, so a
later run maps only the modules that changed. ABC maps against the ASAP7
slow-corner Liberty files. Booth recoding is on for every multiplier except
the chunked demapper multipliers, where it loses timing (see below).

OpenSTA times the result at 575 MHz (1,739 ps) against `syn/hmd.sdc`. The SDC
gives every port separate minimum and maximum input and output delays, each
with its reason. The whole top would need about 17 GB in OpenSTA, so the top
is timed with Liberty timing models (`write_timing_model`) of its smaller
leaves. Each modelled leaf is timed alone for the paths inside it, and every
path between units is timed in context in the top run, where `hmd_chol`,
`hmd_wbuf`, `hmd_gram` and `hmd_apply` are timed flat (1.41 million cells in
about 5 GB). Reset paths are not timed for setup before placement.
`make synth SYNTH_TOP=<unit> SYNTH_PARAMS=""` runs the same flow on one unit
at its full-size defaults, and `make syn-unit UNIT=<unit>` maps one unit flat
in a single Yosys run and times it alone. With `SYNTH_ONLY` set to merged
module names of the unit's `tree.txt` (`SYNTH_TOP=hmd_kbest
SYNTH_ONLY="hmd_kbest_rec hmd_kbest_level_v3"`), `make synth` maps only those
modules and their parts, from the module cache where it can, and times each
alone with the port budgets instead of the top.

### Memory macros

The layout flow maps every RAM above 4,096 bits to the fakeram macros of the
ASAP7 platform, so synthesis does the same with the RAM wrappers. A wrapper
above 4,096 bits (`SYN_RAM_MAX_BITS`) is replaced by an array of macros before
mapping: `hmd_ram_sp` by the single-port fakeram macros, which have no write
mask, and `hmd_ram_1r1w` by the one-read one-write fakeregfile macros with the
write mask tied high. The macro type is the one that needs the fewest macros,
then the least area. Words are split across macros side by side, and a RAM
deeper than the macro is split into banks selected by the top address bits,
with the bank of the last read kept in a register. The macros are black boxes
timed from their Liberty models, and their area is counted in the statistics.
`syn/ram_macros.py` writes the replacement. At full size every RAM wrapper is
above the limit:

| RAM | Wrapper | Words x bits | Macros |
|---|---|---|---|
| Sample buffer (`hmd_ingest`) | `hmd_ram_sp` | 672 x 1,068 | 15 `fakeram7_256x256`, 3 banks of 5 |
| Channel-estimate buffers `u_ceb_0` and `u_ceb_1` (`hmd_gram`) | `hmd_ram_sp` | 64 x 512 each | 2 `fakeram7_64x256` each |
| Output beat buffer (`hmd_egress`) | `hmd_ram_1r1w` | 256 x 557 | 18 `fakeregfile_128x64`, 2 banks of 9 |
| K-best store (`hmd_egress`) | `hmd_ram_1r1w` | 64 x 555 | 9 `fakeregfile_64x64` |
| Precoded-sample store (`hmd_demap`) | `hmd_ram_1r1w` | 16 x 512 | 8 `fakeregfile_64x64` |
| Jacobi result ring (`hmd_jacobi` in `hmd_apply`) | `hmd_ram_1r1w` | 16 x 1,056 | 17 `fakeregfile_64x64` |

Note that the fakeram models have one typical corner, with a flat 218 ps from
clock to read data and 50 ps of setup, while the standard cells are timed at
the slow corner.

### Results

`make synth` on the full-size `hmd_top` of release 1.0, ASAP7 slow corner,
575 MHz. With an empty module cache the flow mapped every module in 38
minutes 51 seconds on a machine loaded by layouts and simulations (load
average about 20 on 8 cores), and its final timing of the top was stopped
there to free memory. The figures below come from the run that followed on
the same RTL and SDC, which took every netlist from that cache and timed the
top (7 minutes 23 seconds, 6.4 GB at the most). Setup is met in every unit
and at the top. Hold with ideal clocks is +11.2 ps.

| Unit | Cells | Area (µm², macros included) | Macros | Worst setup slack |
|---|---:|---:|---:|---:|
| `hmd_regs` | 30,086 | 4,361.7 | 0 | +787.2 ps |
| `hmd_seq` | 3,947 | 647.0 | 0 | +314.3 ps |
| `hmd_stats` | 3,721 | 526.4 | 0 | +490.1 ps |
| `hmd_ingest` | 45,688 | 47,544.0 | 15 | +312.4 ps |
| `hmd_gram` | 1,631,144 | 213,140.5 | 4 | +188.8 ps |
| `hmd_chol` | 1,516,657 | 209,430.3 | 0 | +32.3 ps |
| `hmd_recip` | 14,879 | 1,982.2 | 0 | +221.5 ps |
| `hmd_wbuf` | 430,446 | 64,427.9 | 0 | +385.0 ps |
| `hmd_apply` | 1,694,076 | 221,914.5 | 17 | +255.7 ps |
| `hmd_demap` | 351,138 | 45,930.7 | 8 | +98.0 ps |
| `hmd_egress` | 13,780 | 3,934.7 | 9 | +431.7 ps |
| `hmd_top` logic and output ports | | | | +621.0 ps |
| `hmd_top` total | 5,735,568 | 813,840.3 | 53 | +32.3 ps |

The worst path runs inside `hmd_chol`, from the factorization's held pivot
result into the pivot scaling lane. The second L store, working store and
group record of the overlapped weight build add about 404,000 cells and
55,500 µm² to `hmd_chol` (1,113,102 cells and 153,885.3 µm² with one store),
and `hmd_ingest` is about 4,000 cells smaller without the estimate gate's
two-entry buffer (`make synth` on each version).

`hmd_ingest` timed alone on the current RTL with the port budgets of the SDC
meets setup and hold at the size of its layout, 16 antennas and 2 layers
(45,476 cells, +127.4 ps, `make synth SYNTH_TOP=hmd_ingest
SYNTH_PARAMS="-GNUM_ANT=16 -GNUM_LAYERS=2"`), and at full size (46,422 cells,
+53.6 ps, `make synth SYNTH_TOP=hmd_ingest SYNTH_PARAMS=""`). Hold with ideal
clocks is +1.7 ps in both, from `queued_tail_cycles` into the estimate gate's
registered limits. A unit or top run fails on a negative, missing or untimed
setup or hold slack.

`hmd_wbuf` has 430,446 cells against 349,864 before the Jacobi mode. The
difference is the Jacobi matrix R and the inverse diagonal of each W slot,
which add 17,558 flip-flops with their write-enable multiplexers and widen
each read multiplexer from 8 to 10 words, at about 4.5 cells and 0.68 µm² a
bit as in the rest of the buffer. The timing changes of the apply stage made
the unit 122 cells smaller (`make synth SYNTH_TOP=hmd_wbuf SYNTH_PARAMS=""`
on each version).

The K-best search unit meets 575 MHz whole (`make synth SYNTH_TOP=hmd_kbest
SYNTH_PARAMS=""`, timed flat in one OpenSTA run, worst hold +11.2 ps with
ideal clocks). Each of its eight level stages is shared over the 4-cycle
element interval, which brings the stages together to 41.7% of the cells
they had when each stage finished an element in one cycle and waited three.

| Part of `hmd_kbest` | Cells | Area (µm², macros included) | Macros | Worst setup slack |
|---|---:|---:|---:|---:|
| Record loader `hmd_kbest_rec` | 37,784 | 5,185.2 | 0 | +255.7 ps |
| Level stages 0 to 7 | 1,085,405 | 152,269.5 | 30 | +35.6 ps |
| LLR stage `hmd_kbest_llr` | 424,646 | 53,703.8 | 0 | +22.9 ps |
| `hmd_kbest` total | 1,550,749 | 211,514.8 | 30 | +22.9 ps |
| `hmd_kbest` total with one-cycle level stages | 3,068,697 | 413,294.6 | 78 | -215.6 ps |

The last row is the same run on the RTL before the stages were shared and
before the loader's ready was registered, whose port path from
`rec_offer_valid` to `rec_ready` it fails. Its level stages were 2,603,316
cells and 354,043.9 µm². The level stages are 38,168 cells at level 0 and
105,361 to 172,419 at levels 1 to 7.

`make synth-booth` compares Booth recoding on and off on one leaf of each
multiplier kind, each timed alone with half a cycle on its inputs:

| Leaf | Booth on: cells, slack | Booth off: cells, slack |
|---|---|---|
| apply array multiplier `hmd_cmul` | 5,413, -379.4 ps | 7,851, -597.6 ps |
| Gram array multiplier `hmd_cmul` | 9,423, -580.1 ps | did not finish mapping in 71 minutes |
| Cholesky multiplier `hmd_chol_cmul` | 9,326, -370.4 ps | 12,137, -413.0 ps |
| demapper multiplier `hmd_demap_mul` | 4,814, -381.5 ps | 5,133, -213.1 ps |

## Layout

`make pnr PNR_UNIT=<unit> [PNR_PARAMS=...]` runs the stock OpenROAD flow on
ASAP7 for one unit from `syn/pnr/config.mk` and `syn/hmd.sdc`, at 575 MHz with
the WC and BC corners, and `syn/pnr/check_pnr.py` then fails the run on a
negative setup or hold slack at either corner, an unrouted net, a router DRC
violation, or a missing or unreadable report. `make pnr` runs every unit
that `hmd_top` instantiates, from the list in `syn/pnr.mk`, and fails at once
if a unit of `rtl/hmd_top.v` is missing from that list. The units above
about 40,000 cells are laid out at the smallest size their RTL supports (16
antennas and 2 layers, 2 layers for `hmd_demap` and `hmd_kbest`), and
`hmd_demap` also unit by unit on blocks (see below). `make pnr` goes on to
the next unit after a failure and lists every failed unit at the end.
`PNR_GOAL` stops a run after a stage and `PNR_FROM` resumes one, and every
stage writes the worst slack of each corner to
`reports/asap7/<unit>/base/<stage>_corners.rpt`.

The flow reads the RTL with the slang front end as Verilog-2005
(`SYNTH_SLANG_ARGS`), as lint, elaboration and `make synth` do.

In a layout the SDC counts every port delay from the clock pin of one
register of the unit (`-reference_pin`), so the register at the far end of a
port is modelled at the unit's own clock insertion delay. The minimum input
delay is then 10 ps after that pin's clock. With a fixed 150 ps minimum
input delay from the ideal edge, the clock trees of `hmd_egress`, `hmd_wbuf`
and `hmd_ingest` were deeper than the budget, and hold repair of the
port-fed registers ran out of buffers (6,402 in `hmd_wbuf`, which now needs
166).

### Hierarchical layout

A unit listed in `PNR_BLOCKS_<unit>` of `syn/pnr.mk` is laid out with the
flow's `BLOCKS`. `make pnr` first runs the flow's `build_macros` target,
which lays out each block in the unit's folder, under `<unit>_<block>`, from
`syn/pnr/<block>/config.mk`. That file names the block and its parent and
reads `syn/pnr/config.mk`, so that a block has the settings, the flow
variables and the SDC of every unit. The flow then writes the block's
abstract LEF and a Liberty timing model for each corner, `<block>_WC.lib`
and `<block>_BC.lib` (the names that `CORNERS = WC BC` gives), and each
corner of the unit reads the model of its own corner. The unit's synthesis
reads the WC model only to take the block as a black box, because the flow
would otherwise look for a `<block>_typ.lib` that it does not write when
there are corners. A block is routed up to M5 with the platform's power
grid for a block, and the unit meets that grid on M6 and routes over the
block on M6 and M7. The unit's grid (`syn/pnr/blocks_pdn.tcl`) is the
platform's grid for a parent of blocks with an M4 to M5 grid added for the
unit's own memory macros, whose supply pins are on M4. At the floorplan of
`hmd_demap` on its blocks it connects the eight register-file macros of the
tx store and the three blocks
(`make pnr PNR_UNIT=hmd_demap PNR_KEEP_BLOCKS=1 PNR_GOAL=floorplan`).
`check_pnr.py` then checks each block and the unit, each on every check.
`make pnr-blocks PNR_UNIT=<unit>` lays out and checks the blocks alone, and
`make pnr PNR_UNIT=<unit> PNR_KEEP_BLOCKS=1` lays out the unit on the blocks
already in its folder.

| Unit | Size | Blocks | Block cells |
|---|---|---|---|
| `hmd_demap` | 2 layers | `hmd_demap_param`, the group parameter step, once; `hmd_demap_llr`, the lane, one layout for both lanes | 36,760 and 44,988 (`make syn-unit`) |

Every port of `hmd_demap_param` is a port of `hmd_demap`, so the block
keeps the unit's own budgets. The lane registers its inputs (release 1.0
registered them in `hmd_demap` and fed its gain and scale multipliers
straight from its ports), because the half cycle that the SDC leaves to an
input does not hold those partial products: `make syn-unit
UNIT=hmd_demap_llr` was -431.0 ps before the change, with its ten worst
paths all from the lane's input ports. The register is the same one moved across the boundary, so the
cycle timing of the demapper is unchanged (`make test-apply_out_16x4` and
`make test-apply_out` pass). `hmd_demap` then keeps its tx store, its group
table and the packing of the lane outputs.

Detailed routing needs the most memory of any stage, about 0.3 to 0.5 MB
for each placed instance, and more on a sparse die. In the runs below it
peaked at 1.9 GB for `hmd_stats`, 4.5 GB for `hmd_seq`, 5.0 GB for
`hmd_recip`, 11.4 GB for `hmd_regs` and 14.7 GB for `hmd_egress`. It needs
about as much memory with two threads as with three. On `hmd_regs` the first
pass held 3.5 GB and 6.6 GB 10% and 20% of the way through with
`PNR_CORES=2`, against 3.7 GB and 6.8 GB with `PNR_CORES=3`. So on a 24 GB
machine one route of about 50,000 instances runs at a time, and it is
quickest to take a large unit to global routing with two threads
(`PNR_GOAL=grt`) and to resume its detailed routing with six
(`PNR_FROM=route PNR_CORES=6`).

The SDC leaves the reset's setup path untimed until it is buffered, and the
layout lifts that exception before clock-tree synthesis
(`syn/pnr/reset_setup.tcl`), so every later stage and the sign-off time it.
`check_pnr.py` reads the reset's worst setup slack of each corner from the
final report and fails a layout where it is missing, untimed or negative.
The chip-level outputs keep their old value for 35 ps after the clock, as
the ports between units do.

The layouts of `hmd_seq`, `hmd_stats`, `hmd_recip`, `hmd_regs` and
`hmd_egress` below ran from a clean build folder on the current RTL, SDC and
flow settings, side by side with other flows, so their wall times are those
of a loaded machine. `hmd_regs` and `hmd_egress` ran to global routing with
two threads and were resumed from there with six. `hmd_egress` writes each
beat into its stores from registers placed by its 27 register-file macros,
one cycle after the beat arrives, so that the macro write pins meet hold.
The two blocks of `hmd_demap` and the layouts of `hmd_ingest` and
`hmd_wbuf` ran to global routing, and `hmd_chol` to placement, on the
current RTL and flow settings. The other rows ran on earlier RTL and were
not run again after the last change: `hmd_apply`, `hmd_gram` and the flat
`hmd_demap` on the RTL of release 1.0, and `hmd_demap` on its blocks before its blocks' repair margins
and its power grid for a parent of blocks. A figure marked with a stage is
the worst slack at the end of that stage, where the run stopped.

| Unit | Size | Blocks | Cells after synthesis, placed | WC setup, hold | BC setup, hold | Routed, DRC | Make target |
|---|---|---|---|---|---|---|---|
| `hmd_seq` | full, 84 µm die | none | 4,033, 5,608 | +88.0 ps, +51.8 ps; reset +746.2 ps | +273.9 ps, +15.2 ps; reset +999.0 ps | yes, 0 | `make pnr PNR_UNIT=hmd_seq PNR_CORES=2` (47 minutes, 4.5 GB at the most) |
| `hmd_stats` | full | none | 4,024, 4,053 | +81.7 ps, +20.9 ps; reset +765.6 ps | +252.8 ps, +14.6 ps; reset +991.5 ps | yes, 0 | `make pnr PNR_UNIT=hmd_stats PNR_CORES=2` (15 minutes, 1.9 GB at the most) |
| `hmd_recip` | full | none | 17,156, 16,669 | +105.6 ps, +18.8 ps; reset +1,101.5 ps | +728.4 ps, +5.6 ps; reset +1,163.2 ps | yes, 0 | `make pnr PNR_UNIT=hmd_recip PNR_CORES=2` (74 minutes, 5.0 GB at the most) |
| `hmd_regs` | full | none | 33,835, 33,057 | +20.0 ps, +27.9 ps; reset +20.0 ps | +137.7 ps, +15.3 ps; reset +137.7 ps | yes, 0 | `make pnr PNR_UNIT=hmd_regs PNR_CORES=2 PNR_GOAL=grt`, then `PNR_CORES=6 PNR_FROM=route` (51 and 56 minutes, 11.4 GB at the most) |
| `hmd_egress` | full, 170 µm die, placement density 0.45 | none | 21,582, 28,570 | +11.3 ps, +36.2 ps; reset +24.2 ps | +180.5 ps, +7.0 ps; reset +180.5 ps | yes, 0 | `make pnr PNR_UNIT=hmd_egress PNR_CORES=2 PNR_GOAL=grt`, then `PNR_CORES=6 PNR_FROM=route` (56 and 53 minutes, 14.7 GB at the most) |
| `hmd_wbuf` | 16 antennas, 2 layers, 183 µm die | none | 30,500 at the floorplan, 34,996 after global routing | -5.2 ps (23 endpoints), +23.9 ps after global routing | +375.6 ps, +11.8 ps after global routing | not routed | `make pnr PNR_UNIT=hmd_wbuf PNR_CORES=2 PNR_GOAL=grt` (31 minutes, 1.4 GB) |
| `hmd_ingest` | 16 antennas, 2 layers, 300 µm die, macros placed by `syn/pnr/ingest_macros.tcl` | none | 43,937, 74,442 after global routing (about 11,000 of them hold buffers) | -108.5 ps (2 endpoints), +40.8 ps after global routing | +153.5 ps, -6.4 ps (1 endpoint) after global routing | not routed | `make pnr PNR_UNIT=hmd_ingest PNR_CORES=2 PNR_GOAL=grt` (73 minutes, 2.3 GB) |
| `hmd_demap` | 2 layers, 233 µm die | none (flat, lanes without their input registers) | 152,307, 157,172 | -66.8 ps, +9.5 ps after clock-tree synthesis | +274.2 ps, 0.0 ps after clock-tree synthesis | stopped in global routing | `make pnr PNR_UNIT=hmd_demap`, now `make pnr PNR_UNIT=hmd_demap PNR_BLOCKS=` |
| `hmd_demap`, block `hmd_demap_param` | full (the step has no size parameter) | block of `hmd_demap` | 39,596, 40,538 | +14.6 ps, +24.8 ps after global routing | +330.6 ps, +13.1 ps after global routing | not yet: detailed routing needs about 16 GB | `make pnr-blocks PNR_UNIT=hmd_demap PNR_CORES=2` to global routing (27 minutes, 1.2 GB) |
| `hmd_demap`, block `hmd_demap_llr` | full (the lane has no size parameter) | block of `hmd_demap`, one layout for both lanes | 53,704, 53,969 | +20.8 ps, +19.9 ps after global routing | +545.5 ps, +12.3 ps after global routing | not yet: detailed routing needs about 18 GB | `make pnr-blocks PNR_UNIT=hmd_demap PNR_CORES=2` to global routing (17 minutes, 1.5 GB) |
| `hmd_demap` on its blocks | 2 layers, 60% utilization, 295 µm die | `hmd_demap_param` once and `hmd_demap_llr` twice, kept | 8,399 of its own and 3 blocks | +48.1 ps, +39.0 ps after detailed routing (reset +743.2 ps) | +60.8 ps, +6.4 ps after detailed routing (reset +977.2 ps) | yes, 0; stopped in the final report because the platform's power grid for a parent of blocks left the 8 register-file macros of the tx store without VDD, which `syn/pnr/blocks_pdn.tcl` now connects | `make pnr PNR_UNIT=hmd_demap PNR_KEEP_BLOCKS=1 PNR_CORES=2` (from clock-tree synthesis 1 hour 16 minutes, 15.7 GB); the routed figures come from a timing run on the flow's final netlist and parasitics, not from `check_pnr.py` |
| `hmd_apply` | 16 antennas, 2 layers, 322 µm die | none | 310,841, 311,105 | -547.4 ps, +17.6 ps after placement | -134.2 ps, +13.4 ps after placement | stopped in clock-tree synthesis | `make pnr PNR_UNIT=hmd_apply` |
| `hmd_chol` | 16 antennas, 2 layers, 710 µm die | none | 207,816, 244,190 | -2,528.8 ps, +25.1 ps after placement | -1,541.4 ps, +16.6 ps after placement | stopped after placement | `make pnr PNR_UNIT=hmd_chol PNR_CORES=2 PNR_GOAL=place` (45 minutes, 3.1 GB) |
| `hmd_gram` | 16 antennas, 2 layers, 694 µm die | none | 212,726, 201,747 at the floorplan | -17,706.6 ps, +11.2 ps at the floorplan, before any repair | -17,501.7 ps, +8.2 ps at the floorplan | stopped in placement | `make pnr PNR_UNIT=hmd_gram` |
| `hmd_kbest` | 2 layers (its eight level stages and its LLR stage are full size at any layer count) | none | about 1.55 million, because only its record loader shrinks with the layer count (33,796 cells at 2 layers against 37,784, `make synth SYNTH_TOP=hmd_kbest SYNTH_PARAMS="-G NUM_LAYERS=2" SYNTH_ONLY=hmd_kbest_rec`) | not laid out | not laid out | no | `make pnr PNR_UNIT=hmd_kbest` (the flow's synthesis was stopped after 2 hours 35 minutes at 7.7 GB) |

The four large units get lower-effort settings in `syn/pnr.mk` (no timing-
or routability-driven global placement, and the synthesis buffers removed at
the floorplan), and their floorplan figures are before any buffering. Their
synthesis in the flow takes 30 to 100 minutes on a loaded machine, global
placement of the two pin-bound dies about an hour, and clock-tree synthesis
of `hmd_demap` another hour. Detailed routing took 5 to 8.5 GB for the small
units and more than 17 GB for `hmd_wbuf`. The blocks of a hierarchical unit keep the
flow's full placement and repair (`syn/pnr/config.mk`). See the known
issues.

## Gate-level checks

`make gate-netlist` synthesizes `hmd_top` module by module at the size
`GATE_SIZE` names, `smallest` (16 antennas, 2 layers, the smallest top the
datapath supports, the default) or `reduced` (16 antennas, 4 layers).
`make gate-smoke` runs the smoke test on that netlist in Verilator, and
`make gate-reset` starts it from unknown values in Icarus Verilog with the
ASAP7 cell models and checks that every TVALID and TREADY, AWREADY, WREADY,
BVALID, ARREADY, RVALID and `irq` is known when reset ends. The memory
macros are simulated by `dv/gate/hmd_gate_macros.v`, whose read data is
unknown after a cycle without a read, as in the platform's own models.

`make gate-smoke` splits the netlist into one file for each large or
repeated module (83 at the smallest size). Verilator builds each of these
blocks from its own file as a library (`--lib-create`), and the blocks and
the top above it link it in. No Verilator run reads more than the 52,714
cells of `hmd_gram`, so no process of the build passes about 1 GB, and with
the default `GATE_SIM_JOBS=3` the build stays below 2.5 GB. A block is built
again only when its part of the netlist changes. Every process is held
below its share of `GATE_SIM_GB` (9 GB), and `make gate-reset` below
`GATE_RESET_GB` (9 GB), so a build that outgrows its figure fails instead of
taking the machine's memory.

`make gate-unit UNIT=hmd_egress` checks one unit at gate level. It
synthesizes the unit with `make syn-unit`, which builds every RAM wrapper
above the size limit from the fakeram and fakeregfile macros as the layout
does, checks that the netlist holds as many macros as the mapping names, and
runs the unit's own testbench on the netlist in Verilator with the cell
functions and the macro models above, without the bound checkers. Verilator
has no unknown value, so the unknown read data of a macro becomes a random
word drawn from `GATE_UNIT_SEED`, and a unit that uses read data in a later
cycle than its read sends a wrong beat or stalls. With the output unit's
head read only when the head is empty or popped, the check fails (the
egress testbench stops with its outputs not drained). `UNIT=hmd_gram` runs
the Gram unit's testbench at 16 antennas and 2 layers with its estimate
buffers built from macros, as at the full size.

| Check | Size | Result | Make target |
|---|---|---|---|
| Netlist | smallest | 2,593,677 cells and 80 memory macros, setup +6.2 ps (the worst module timed alone, in `hmd_chol_subst`; +57.8 ps in context, in the K-best LLR unit), hold +0.4 ps with ideal clocks on the path from `rst_n` to `m_axis_tx_tvalid` against the 35 ps output hold figure, 55 minutes from an empty synthesis cache at 1.7 GB on a loaded machine | `make gate-netlist` |
| Smoke test on the netlist | smallest | one 16x2 QPSK group, 169 output beats checked against the model, 791 cycles; the build from nothing took 33 minutes at 1.3 GB at the most with `GATE_SIM_JOBS=2` on a loaded machine | `make gate-smoke` |
| Reset from unknown values | smallest | not run: Icarus Verilog needs about 10 kB a cell to compile the netlist, about 25 GB, and stopped at its 9 GB limit | `make gate-reset` |
| Output unit on its netlist | full | 18,405 cells and 27 memory macros, the egress testbench passes (76,884 checks), 46 seconds at 0.43 GB | `make gate-unit UNIT=hmd_egress` |
| Gram unit on its netlist | 16 antennas, 2 layers, estimate buffers as macros | 164,527 cells and 4 memory macros, the gram testbench passes (23,630 checks), 90 minutes, 4.0 GB | `make gate-unit UNIT=hmd_gram` |

Both rows ran on the current RTL. Synthesis maps a few K-best modules
differently from run to run with the same inputs, which moved the
in-context setup figure from +84.0 ps to +57.8 ps with no change to their
RTL. The Gram unit's check ran on the RTL before the Gram sums were rounded in two lanes (`hmd_gram_bfp`). It was not run on the current RTL, whose run had not finished mapping the unit when this release was made.

## Known issues

Release 1.0 has every feature of the specification, and no test shows a
data corruption or a hang. Every line below is a target that release 1.0 or
the K-best mode misses, with its best figure, or a check that was not run or
is weaker than it should be. The K-best items come first.

- `make synth` does not finish on the whole top with the K-best mode, so the
  K-best mode does not yet meet the requirement that the full-size design is
  synthesized and timed at 575 MHz. The Yosys run that maps `hmd_chol_store`
  (the L and working stores of both build groups, which the K-best mode
  extended with its record rows) is killed for memory. In the last attempt
  it ran alone on the 24 GB machine, with every other module of the top
  taken from the module cache, and was killed after 17 minutes at 23.2 GB
  (`make synth`, on the current RTL). The store needs its banks or its
  K-best rows split into modules of their own, so that each is mapped in a
  run of its own, before the top can be timed.
  `hmd_kbest` meets 575 MHz whole (see Synthesis). The path from the
  K-best flag to `bld_done` through `hmd_chol_wout` is -53.4 ps when that
  leaf is timed alone with the port budgets, and +1,132.3 ps inside
  `hmd_chol` with `hmd_chol_store` as a black box, from the head pointer
  through the flag's select to the done register, so it needs no register
  stage. That figure and the worst register-to-register path of
  `hmd_chol` in the same run (+20.2 ps, in the pivot scaling lane) come
  from a timing run outside the make targets, because the store could not
  be mapped.
- `hmd_kbest` has not been laid out (see the layout item below).
- The mutants M39 and M41 of the K-best record loader survive
  `make test-kbest`. Both change the default operand of the loader's scalar
  multiplier, which is taken only in the steps that form Rs, whose scalar
  product is not written, so they look equivalent. `make eqy-M39` proves
  every partition but the two that hold the product pipeline, which PDR had
  not closed after 17 and 21 minutes, so the proof is undecided. `make eqy-M41` has
  not been run.
- The mutant M50 of the same loader survives `make test-kbest`. It changes the
  layer taken for an unused level, which reaches the stage registers only
  through a select that writes zero for an unused level, so it looks
  equivalent. An eqy proof of the loader was not completed.
- The mutant M55 of the K-best selection survives `make test-kbest_level`. It
  sets sorted_first_reg in reset, so the first cycle after a reset loads the
  sorted words instead of the merged ones. The valid bits are zero either way,
  so it looks equivalent. No eqy proof has been run.
- The mutant M56 of the W output step survives `make test-chol_16x4`. It sets
  kb_done_reg in reset and flush, which gives a done pulse in the cycle after
  a back-end flush while the head group is a K-best group. No killing test
  has been written.

- The mutant M85 of the CE port clears the flag of a marked beat in the
  input buffer when any beat leaves, not only a marked one. It differs only
  when an unmarked beat leaves the front outside a resynchronization with a
  marked beat behind it while the gate's decision is open, which the ingest
  unit tests never reach. No killing test or eqy proof exists yet.
- The mutant M70 of the CE port survives `make test-ingest_32`. It ends the
  port's resynchronization on a take alone, not a take into a buffer that
  stays ready, which differs only when the head takes a beat during a
  resynchronization while the input buffer cannot take the next one. The
  ingest testbench killed it before its stimulus gained the build's short
  report, and its current random sequence no longer reaches that cycle. No
  killing test has been written yet.
- The mutants M90 and M91 of the substitution lanes (the coefficient row
  and the rounding bias of a split backward op, which is always on the
  bottom row) survive `make test-chol`. By reading, neither changes an
  output there: the backward coefficient is zero on the bottom row, and the
  OR of the two lanes already has the bias bit set. No eqy proof has been
  run.
- The apply array still idles above the 64-cycle limit at a job boundary
  where a short outgoing job meets a 64x16 weight build. The 64x16 group's
  estimates follow the short job's, and its build (417 cycles on the uplink
  and 447 on the downlink from its last estimate beat to its first issue)
  outlasts the outgoing work that is left when they arrive, which a
  12-subcarrier group at 8 antennas keeps to about 160 to 320 cycles. The
  worst case over every short outgoing job of one 12-subcarrier group at 8
  or 16 antennas with 1 to 8 layers, in each direction and mode, is a
  downlink job of one layer, which idles 270 cycles
  (`make test-top_reconfig_short_jobs` and
  `make test-top_reconfig_short_more`; 268 at the TX port in
  `make test-top_reconfig_ports`). Uplink exact jobs of one layer idle 255.
  Downlink jobs of 1 to 8 layers idle 156 to 270 cycles and uplink exact
  jobs of 1 to 4 layers 226 to 255, jobs of 5 to 8 layers 0 to 43, while
  Jacobi and K-best jobs stay within 1 cycle. At 24 subcarriers the worst
  is 102, and jobs of two groups idle up to 140. The design review's R12
  case (one 12-subcarrier group at 8 antennas and 4 layers, then a 64x16
  job) idles 226 cycles (`make test-top_reconfig_r12`), and the 18 pairs of
  `make test-top_reconfig_sweep_short` idle up to 226 on the uplink and 219
  on the downlink. The five tests are listed in `dv/tests/known_failing.txt`
  with these figures. This is the best figure after three attempts at the
  target (the start of the Cholesky's work ahead of its W slot, the
  overlapped weight build, then a forward term of the row above through a
  lane of its own with the precoder's antenna pass over every block at
  once), and the design review finds no architectural fix for R12. One
  downlink group of 16 layers at 16 antennas and 12 subcarriers (168 apply
  cycles) into a 64x16 job idles 147 cycles into an uplink job and 177 into
  a downlink job, with or without a job queued behind
  (`make test-top_reconfig_hold`, which holds these boundaries to 306
  cycles and the same group at 32 antennas or at 24 subcarriers to the
  limit of 64, with 63 at the most).
- The estimate gate does not count a Jacobi group that waits behind two
  exact groups, because the build takes a Jacobi group only into an empty
  build and the gate cannot see the next group's descriptor. The latency
  tests stay within 900 cycles (822 at the most in
  `make test-top_latency_few`), but a Jacobi group whose pivots fall back to
  the exact path behind two 8-antenna groups has a margin of about 36 cycles
  by the design review's count (O10).
- `make pnr` fails. It meets every check for `hmd_seq`, `hmd_stats`,
  `hmd_recip`, `hmd_regs` and `hmd_egress` only, each laid out again on the
  current RTL (see Layout), and the seven other units miss. The binding
  limit is memory: detailed routing of about 50,000 instances takes 11 to
  18 GB here, so one route runs at a time on the 24 GB machine, and the
  large units are far above that size even at their smallest.
  - `hmd_ingest` misses WC setup by 108.5 ps on 2 endpoints after global
    routing on the current RTL, and BC hold by 6.4 ps on one write-data pin
    of a sample-buffer macro. The setup paths run from the port
    `build_pending_cycles` through the estimate gate's work comparison (a
    three-operand add and its carry, about 20 cell levels, 921 ps against
    the half cycle of an input) into the CE port's hold register and the
    gate register, whose clock also comes about 40 ps late. A tighter
    synthesis target did not change the netlist, so the comparison needs an
    RTL change that keeps its cycle behaviour. The same run on the RTL
    before the hold judged a beat inside a group with `build_short_cycles`
    missed WC setup by 128.8 ps on 3 endpoints and met BC hold by 1.6 ps.
    The hold repair at clock-tree synthesis adds about 11,000 buffers at
    the port input registers, whose clock skew the placement parasitics
    overstate (about 50 ps with routing parasitics against up to 250 ps
    before), which brings the unit to 74,442 instances and its detailed
    routing to about 23 GB. It has not been routed.
  - `hmd_wbuf` misses WC setup by 5.2 ps on 23 coefficient store
    endpoints after global routing (setup +1.1 ps and BC hold 0.0 ps after
    clock-tree synthesis). Before the current RTL it missed by 152.9 ps on
    16 endpoints, on the paths from the ports `out_backlog` and
    `app_remaining` into `queued_apply_cycles_reg`, whose sum the K-best
    tail had lengthened by one term. Synthesis took those ports at time
    zero and built the sum as a ripple chain, and a tighter synthesis
    target (`ABC_CLOCK_PERIOD_IN_PS=870`) gave the same netlist, so the
    ports are now added in a kept submodule (`hmd_wbuf_sum`), in one
    carry-save step ahead of a single carry chain. The repair margins from
    clock-tree synthesis have not been tried. The unit has not been routed.
    Its detailed routing memory follows its die, which its 4,357 port bits
    size at 183 µm (a core 2.8 times that of `hmd_regs` at 15%
    utilization), and about 16 GB is expected.
  - `hmd_demap` is laid out on its two blocks. On the current RTL both
    blocks meet setup and hold at both corners after global routing, with
    their setup repairs aimed 30 ps above zero, because global routing took
    about 50 ps from the partial-product registers of their multipliers.
    Their detailed routing needs about 16 GB (the group parameter step) and
    18 GB (the lane), and neither ran in this attempt, so the unit on its
    blocks was not placed or routed again. Its last routed run, on the
    blocks before these margins, had 0 DRC and met setup and hold (BC hold
    +6.4 ps), and stopped in the final report for the power grid that
    `syn/pnr/blocks_pdn.tcl` now supplies. The hold repairs of the unit and
    its blocks aim 10 ps above zero.
  - `hmd_kbest` is in the unit list at 2 layers but has never been laid
    out. Its eight level stages and its LLR stage do not shrink with the
    layer count, so it is about 1.55 million cells at 2 layers, and the
    flow's own synthesis of it was stopped after 2 hours 35 minutes at
    7.7 GB. It has to be laid out on blocks, and the flow names a block by
    its module, so the parts of each level, which take parameters that
    differ from level to level, need a module of their own for each level
    before they can be blocks. The child metric module is the only part
    that can be a block as it stands (4,161 cells, 60 instances), and its
    inputs go straight into adders (-279.0 ps alone with the port budgets,
    `make synth SYNTH_TOP=hmd_kbest SYNTH_PARAMS="-G NUM_LAYERS=2"
    SYNTH_ONLY=hmd_kbest_child`).
  - `hmd_apply`, `hmd_chol` and `hmd_gram` are laid out flat, as in
    release 1.0. Only `hmd_chol` was run again on the current RTL, to
    placement. Flat, `hmd_apply` is at -547.4 ps
    after placement (-243.1 ps during the setup repair of clock-tree
    synthesis, at the output `out_busy_ctx`, which follows `s_samp_valid`
    with no register between them), `hmd_chol` at -2,528.8 ps after
    placement, and `hmd_gram` stopped in global placement. Each has to be
    laid out on blocks of at most about 50,000 cells. A block's inputs and
    outputs each have half a cycle in the SDC, so every block needs its
    input registers inside it, moved across the boundary without a new
    pipeline stage, as the demapper lane's were. In `hmd_apply` the natural
    block is a group of array lanes with their operand registers, in
    `hmd_gram` one array multiplier term with its operand registers
    (`hmd_cmul` at Gram size is -580.1 ps alone with half a cycle on its
    inputs), and in `hmd_chol` the factorization, the substitution, the
    precoder and the Jacobi build, whose inputs `rsp_isqrt`, `arr_res_sum`
    and `rsp_tag` come straight from ports of `hmd_chol` into multipliers
    and adders, so that the response registers of `hmd_recip` and of the
    array have to move into `hmd_chol`. The dies of `hmd_chol` (710 µm) and
    `hmd_gram` (694 µm) are sized by their 13,984 and 13,656 port bits,
    which keep the width of eight array slots at any size, and their
    parents would need more memory to route than this machine has.
- No test holds the CE port to raising TREADY in the second cycle after
  reset, as the Reset section of the interface chapter states for every
  stream input. The testbench lets the CE port hold TREADY low before its
  first take after reset, because that beat starts a group and the port
  holds such a beat until the estimate limits let the group through, which
  they do on an idle block. The RX port is checked in that cycle.
- `make gate-reset` has not been run on the RTL with the K-best mode, whose
  smallest netlist has 2,577,324 cells against 1,004,107 in release 1.0.
  Icarus Verilog needs about 10 kB a cell to compile it, about 25 GB, and
  about 10 GB more to run it, which the 24 GB machine cannot give. It can
  run on a machine with about 28 GB free (`GATE_RESET_GB=28`).
- The gate-level checks of the whole top run at the smallest size (16
  antennas, 2 layers), not at the reduced size.
- Some parts of `hmd_apply` fail alone on paths from one part to another,
  which the SDC leaves half a cycle on each side, and pass in context in
  `make synth`: `hmd_apply_issue` (-275.2 ps), `hmd_apply_reserve`
  (-132.1 ps) and `hmd_apply_array` (-60.9 ps). The layout of the whole
  unit times them inside it, but it stopped before clock-tree synthesis
  ended (see above).
- `make synth` times hold with ideal clocks only. Hold with propagated
  clocks is met at both corners in every layout that finished. With ideal
  clocks the smallest netlist of `make gate-netlist` meets hold by only
  0.4 ps, on the path from `rst_n` through the reset gating of
  `m_axis_tx_tvalid`, against the 35 ps that the chip-level outputs hold.
  `make synth-booth` does not finish, because the Gram array multiplier
  without Booth recoding does not finish mapping.
- The downlink precoder runs its antenna pass over one antenna of every
  block in a cycle, 16 cycles at 64 antennas, which shortens the downlink
  weight build by 50 cycles. Its four lanes bring `hmd_precode` from 196,250
  to 601,069 cells (74,572 µm², `make syn-unit UNIT=hmd_precode`), and each
  layer's gain register drives the multipliers of all four lanes. Timed
  alone, the worst register-to-register path is -7.9 ps on that net, where
  synthesis built a chain of 12 buffers. Per-lane copies of the gain
  registers have not been merged.
- During the CE port's resynchronization after an early end, the port
  takes at most one beat every two cycles, each only when the estimate
  limits would let a group through, so the leftover beats of an aborted job
  drain at half rate or slower under load (`make test-top_inbuf`, case I4:
  320 leftover beats in 640 cycles).
- The demapper's parameter step has a reciprocal unit of its own for 1/ν²,
  beside the shared one, which brings the step from about 63 to 47 cycles
  for 16 layers (61 with request gaps and Cholesky traffic), against a
  budget of about 35. It overlaps the backward substitution and does not
  lengthen the weight build.
- The Jacobi mode is an approximation whose error is set by the weight and
  the iteration count, and at weight 1.0 the iteration diverges on some
  64x16 i.i.d. groups. No pass limit is set for its accuracy.
- The bound checker of `hmd_stats` checks the port-error and stray-beat
  counts of a completion record within a window of two cycles at the job's
  end-of-job beat, because the specification does not say whether an event
  in that cycle is counted. The unit test `control` does not bind it,
  because that test's stand-ins for the other units raise output events in
  and after the end-of-job cycle, which the specification rules out.
- No test reaches the sixth cycle of the hold that the input port rules
  allow after a head ends with part of a group accepted. The RX and SYM
  ports accept the next head's first beat in the fifth cycle in every case
  of `make test-top_handover`.
