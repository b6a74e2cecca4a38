# Hamadan-MIMO

Hamadan-MIMO is a massive-MIMO uplink detector and downlink precoder for a
64-antenna TDD base station. It takes frequency-domain channel estimates with
antenna samples or layer symbols on 512-bit AXI4-Stream ports, computes MMSE
weights (uplink) or regularized zero-forcing precoders (downlink) for every
group of resource elements with an exact Cholesky solve, or runs a weighted
Jacobi iteration per element on the uplink, and returns 8-bit max-log LLRs,
unbiased equalized symbols or precoded antenna samples. Software
queues jobs of both directions through an AXI4-Lite register file. Everything
runs on one 575 MHz clock.

The interface is specified in `doc/interface.rst`, the bit-exact arithmetic in
`doc/arithmetic.rst`, and the review of the microarchitecture with the test
that covers each finding in `doc/design_review.rst`. Software sees the block
through `sw/hmd_regs.h`.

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
                                          +-----------+     +-----v-----+
                               LLR <------| hmd_egress|<----| hmd_demap | (TX beats
                                TX <------|           |     +-----------+  pass by)
                                          +-----------+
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
- Uplink and downlink jobs in any mix in one queue. Equalized-symbol output
  as an alternative to LLRs.
- An eight-entry job queue, two shadow configuration banks and four job
  contexts, with abort by tag, tag, index and TLAST checks on every input
  port, discard windows, and end-of-job beats with status codes on the
  direction's own port.
- Push checks with nine refusal reasons, completion records with per-job
  statistics, and a level interrupt.
- Pivot clamping with a near-singular flag in TUSER, from a threshold
  relative to the column's own diagonal, and saturation instead of
  wrap-around in every arithmetic stage.

## Building and testing

The test command is:

```
make lint test elab mutants
```

`.ci/run` installs what the build needs and runs the same command. The four
goals run as steps of one test runner, in parallel on the cores present,
within a memory budget (`SUITE_JOBS` and `SUITE_MEM_GB`, 20 GB by default).
Each step prints one line with its result and wall time, and the run closes
with its total time and a line `N passed, N failed`.

- `make lint` runs Verilator with `-Wall` and slang on every module and on
  `hmd_top` at 64x16 and 16x4, and Verilator on the bound checkers.
- `make test` runs the unit and top-level tests. The top-level tests of one
  size share one Verilator build (`make top-build-full`), and the unit tests
  link one compiled Verilator run-time library (`make runtime`).
- `make elab` reads the design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv`, a
  table of one-line test bugs drawn by `dv/scripts/draw_mutants.py`, to a copy
  of the repository and runs it against the smallest build of its unit, which
  must fail.

`make test-formal_seq`, part of `make test`, proves the sequencer and its
shadow banks at 4 antennas and 2 layers with SymbiYosys: admission, bank
ownership, bank descriptors that hold while a bank is owned, order queues
that hand jobs out in admission order with none lost or duplicated, contexts
freed only after their end-of-job beat and every stage, and progress (an
admissible job is admitted and a releasable context freed within one cycle).
Every property is proven for all depths, the bank task by 3-step induction
and the order and release tasks by PDR, and each is also a concurrent
assertion in the sequencer's bound checker. `make eqy` proves mutants M04
and M11 equivalent with eqy, in about 12 and 9 minutes.

Longer runs have their own targets: `make top-bitexact-500`,
`make top-downlink-400`, `make top-jacobi-500`, `make top-accuracy-2000`,
`make top-jacobi-accuracy-2000`,
`make top-dl-accuracy-2000`, `make top-throughput-200` and
`make top-mix-200`. `make syn-unit UNIT=<module>` synthesizes one unit for
the ASAP7 slow corner and times it with OpenSTA at 575 MHz, and `make synth`
does the same for `hmd_top` at 64x16 with its hierarchy kept (see below).

## Measured results

Each figure names the make target that measured it. The top-level figures are
at 64 antennas and 16 layers through `hmd_top`, with random backpressure on
every port and the bound checkers on.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Uplink bit-exact against the reference model | every beat | 150 groups in 55 jobs, 66,415 output beats, 0 mismatches | `make test-top_bitexact` |
| Uplink bit-exact, 500 groups | every beat | 500 groups in 194 jobs, 224,306 output beats, 0 mismatches | `make top-bitexact-500` |
| Downlink bit-exact, and uplink and downlink jobs interleaved | every beat | 60 downlink and 30 mixed groups in 94 jobs, 147,237 output beats and 94 completion records, 0 mismatches | `make test-top_downlink` |
| Equalized-symbol error against NumPy double-precision MMSE, from the LLR port | at most -40 dB | -72.76 dB over 200 groups, -71.72 dB worst group, no group flagged | `make test-top_accuracy` |
| The same, 2,000 groups | at most -40 dB | -72.74 dB, -71.16 dB worst group, no group flagged | `make top-accuracy-2000` |
| Precoded-sample error against NumPy double-precision RZF, from the TX port | at most -40 dB | -69.27 dB over 300 groups, -62.62 dB worst group | `make test-top_dl_accuracy` |
| The same, 2,000 groups | at most -40 dB | -69.19 dB, -61.68 dB worst group, no group flagged | `make top-dl-accuracy-2000` |
| Delivered power of each layer, least squares over each group | within 0.1 dB | 0.0029 dB worst layer over 2,000 groups, 0.0017 dB at a 251 to 1 spread | `make top-dl-accuracy-2000`, `make test-top_downlink` |
| Uplink throughput, 64x16 256-QAM, LLR port ready 95% | at most 5.99 cycles per element | 4.000 cycles per element (143.8 M elements/s) | `make test-top_throughput` |
| Downlink throughput, 64x16, TX port ready 95% | at most 5.99 cycles per element | 4.210 cycles per element (136.6 M elements/s) | `make test-top_dl_throughput` |
| Latency, last estimate beat to first LLR beat | at most 900 cycles | 510 idle, 746 under load on every group | `make test-top_latency`, `make test-top_throughput` |
| Latency, last estimate beat to first TX beat | reported | 583 idle, 801 under load | `make test-top_dl_throughput` |
| Weight build at 64x16, last estimate beat to W ready | at most 560 cycles | 474 uplink, 553 downlink | `make test-chol` |
| Apply array idle at a job boundary, next job's inputs waiting | at most 64 cycles | 2 to 3 cycles for changes of direction, mask, layers, modulation and output select, except the two cases in the known issues | `make test-top_reconfig` |
| Random job sequences with aborts, port errors, window closes and refused pushes | every beat, one end-of-job beat per job, every record | 23 of 23 sequences pass, and one more fails on a testbench fault (known issue) | `make test-top_mix` |
| The same, 200 sequences | every sequence | 200 of 200 pass | `make top-mix-200` |
| Completion records: stray-beat counts, counter saturation, dead and error-ended jobs | every field exact, or within the bounds the specification states | every record of every top-level test read and checked | `make test-top_stats` and every top-level test |
| Copied and zero columns flagged near-singular at zero regularization | every one | 32,792 copies and 1,410 zero columns, all flagged, and none of 2,000 accuracy groups | `make test-model_residue` |
| Deliberate one-line RTL faults caught | every row, at most two waived | 36 rows: 31 killed, M04 and M11 proven equivalent by eqy, M29 and M35 waived, M17 surviving (known issue) | `make mutants`, `make eqy` |
| Jacobi mode bit-exact against the reference model | every beat | 120 random groups in 50 jobs over every iteration count and weight kind, every layer count, 8 to 64 antennas, and 86 groups of four-iteration streams, 0 mismatches | `make test-top_jacobi` |
| The same, 500 groups | every beat | 500 groups, 233,570 output beats, 0 mismatches | `make top-jacobi-500` |
| Jacobi equalized-symbol error against NumPy double-precision MMSE, weight 0.8, K = 1, 2, 3, 4 | reported | -13.92, -17.83, -21.25, -24.37 dB over 2,000 groups (-10.6 to -11.2 dB at weight 1.0, which diverges on some groups), the same against the exact mode | `make top-jacobi-accuracy-2000`; 24 groups in `make test-top_jacobi_accuracy` |
| Jacobi throughput at 64x16, K = 1 to 4 | 5 + K cycles per element | 5.998, 6.997, 7.995, 8.994 | `make test-top_jacobi_throughput` |
| Jacobi latency, last estimate beat to first LLR beat, K = 1 to 4 | at most 900 cycles | 367 to 406 idle, at most 778 to 814 under load | `make test-top_jacobi_throughput` |
| Jacobi weight build at 64x16, last estimate beat to W ready | reported | 281 cycles (the exact factorization runs first to check the pivots) | `make test-chol` |
| Apply array idle at a Jacobi job boundary | at most 64 cycles | 0 to 7 cycles at the boundary, plus up to 43 cycles of drain at the end of the outgoing Jacobi group, at most 48 in all | `make test-top_jacobi_b2b` |
| Random job sequences with Jacobi jobs, aborts and port errors | every sequence | 24 of 24 | `make test-top_mix_jacobi` |
| Reciprocal MSE | at most -78 dB | -93.30 dB | `make test-recip` |
| Inverse square root MSE | at most -82 dB | -103.75 dB | `make test-recip` |

Uncoded bit-error rates of the LLR port's hard decisions match NumPy's
double-precision MMSE decisions at 10 to 30 dB for QPSK to 256-QAM. Over the
2,000 groups, 256-QAM at 10 dB gives 4.438e-3 against 4.430e-3 for NumPy and
at 15 dB 9.8e-6 against 1.0e-5, and every other entry is zero for both
(`make top-accuracy-2000` prints the table).

## Synthesis

`make synth` reads `hmd_top` at 64 antennas and 16 layers with its hierarchy
kept and merges identical instances, so that each distinct leaf (an apply
lane, an adder tree, a demapper lane) is synthesized once. Yosys maps every
module with ABC against the ASAP7 slow-corner Liberty files, and OpenSTA times
the result at 575 MHz (1,739 ps) against `syn/hmd.sdc`. The SDC gives every
port an input or output delay, with its reason beside it: a port between two
units gets half the cycle on each side. OpenSTA needs about 3.3 kB a cell, so
a top above about 5 million cells is not timed whole, and every unit is then
timed on its own with the port budgets. Reset paths are not timed before
placement. `make synth SYNTH_TOP=<unit> SYNTH_PARAMS=""` runs the same flow on
one unit at its full-size defaults, and `make syn-unit UNIT=<module>` the
older flattened flow.

### Memory macros

The layout flow maps every RAM above 4,096 bits to the fakeram macros of the
ASAP7 platform, so synthesis does the same with the RAM wrappers. A wrapper
above 4,096 bits (`SYN_RAM_MAX_BITS`) is replaced by an array of macros before
mapping: `hmd_ram_sp` by the single-port fakeram macros, which have no write
mask, and `hmd_ram_1r1w` by the one-read one-write fakeregfile macros with the
write mask tied high. The macro type is the one that needs the fewest macros,
then the least area. Words are split across macros side by side, and a RAM
deeper than the macro is split into banks selected by the top address bits,
with the bank of the last read kept in a register. A macro input shared by
several macros is driven through a buffer per macro, as the layout flow's
buffering would do. The macros are black boxes timed from their Liberty
models, and their area is counted in the statistics. Smaller wrappers stay in
flip-flops. `syn/ram_macros.py` writes the replacement and
`ram_macros.txt` beside the results lists it. At full size every RAM wrapper
is above the limit:

| RAM | Wrapper | Words x bits | Macros |
|---|---|---|---|
| Sample buffer (`hmd_ingest`) | `hmd_ram_sp` | 672 x 1,068 | 15 `fakeram7_256x256`, 3 banks of 5 |
| Channel-estimate buffers `u_ceb_0` and `u_ceb_1` (`hmd_gram`) | `hmd_ram_sp` | 64 x 512 each | 2 `fakeram7_64x256` each |
| Output beat buffer (`hmd_egress`) | `hmd_ram_1r1w` | 32 x 557 | 9 `fakeregfile_64x64` |
| Precoded-sample store (`hmd_demap`) | `hmd_ram_1r1w` | 16 x 512 | 8 `fakeregfile_64x64` |

Note that the fakeram models have one typical corner, with a flat 218 ps from
clock to read data and 50 ps of setup, while the standard cells are timed at
the slow corner.

An input port decides TREADY in the cycle from the beat's TUSER, which leaves
it 20% of the period between the chip-level budgets. ABC sees no port
budgets, so the `hmd_ingest_port` modules are mapped against a 348 ps target
instead of the period.

### Results

Units timed alone with the port budgets and the memory macros. A path from
one port of a unit to another crosses two or three units at the top, where it
gets the sum of the slacks of its parts, because each side of a port between
units is given half the cycle. Each run writes the worst slack of every port
to `ports.rpt`, and the last column gives the in-context slack of the worst
port path formed that way, or the worst path inside the unit where no port
path fails.

| Unit | Cells | Worst setup slack | Worst internal path | Worst port path in context | Make target |
|---|---|---|---|---|---|
| `hmd_seq` | 3,944 | -237.6 ps | +371.5 ps | +793.0 ps | `make synth SYNTH_TOP=hmd_seq SYNTH_PARAMS=""` |
| `hmd_recip` | 14,724 | -69.4 ps | | +394.1 ps and the slack of `hmd_chol` | `make synth SYNTH_TOP=hmd_recip SYNTH_PARAMS=""` |
| `hmd_stats` | 3,702 | +559.5 ps | | | `make synth SYNTH_TOP=hmd_stats SYNTH_PARAMS=""` |
| `hmd_egress` | 13,739 | -132.9 ps | +84.4 ps | +364.6 ps | `make synth SYNTH_TOP=hmd_egress SYNTH_PARAMS=""` |
| `hmd_demap_param` | 51,824 | -172.4 ps | +216.8 ps | +1,157.2 ps | `make synth SYNTH_TOP=hmd_demap_param SYNTH_PARAMS=""` |
| `hmd_demap` | 340,829 | -172.3 ps | +156.9 ps | +1,157.3 ps | `make synth SYNTH_TOP=hmd_demap SYNTH_PARAMS=""` |
| `hmd_gram` | 1,638,514 | -151.9 ps | +253.8 ps | +1,151.7 ps | `make synth SYNTH_TOP=hmd_gram SYNTH_PARAMS=""` |
| `hmd_ingest` | 35,668 | -484.4 ps | +30.4 ps | -166.7 ps (TUSER to TREADY) | `make synth SYNTH_TOP=hmd_ingest SYNTH_PARAMS=""` |
| `hmd_regs` | 29,940 | +145.5 ps | | | `make synth SYNTH_TOP=hmd_regs SYNTH_PARAMS=""` |
| `hmd_wbuf` | 349,864 | -253.5 ps | +186.5 ps | kill to `app_valid`, not formed | `make synth SYNTH_TOP=hmd_wbuf SYNTH_PARAMS=""` |
| `hmd_apply` | 1,688,417 | -433.0 ps | -28.9 ps | not formed | `make synth SYNTH_TOP=hmd_apply SYNTH_PARAMS=""` |
| `hmd_jacobi` | 99,534 | -12.2 ps | +282.2 ps | +759.3 ps (from the result register of `hmd_round_sat`, +771.5 ps at its output) | `make syn-unit UNIT=hmd_jacobi` |
| `hmd_round_sat` (40-bit input, left shifts to -24) | 1,085 | +43.8 ps | | | `make syn-unit UNIT=hmd_round_sat SYN_PARAMS="-GIN_WIDTH=40 -GMAX_LEFT=24"` |

The `hmd_apply` run was made before the Jacobi result's return and output
flags got registers of their own (one copy per lane for the data
selection), and the port report did not finish in the time given to it.
Its paths are listed in the known issues.

Units synthesized with `make syn-unit UNIT=<module>` before the port budgets
were added to the SDC, so their slack counts registers only:

| Unit | Cells | Worst setup slack |
|---|---|---|
| `hmd_precode` | 195,977 | +19.2 ps |
| `hmd_apply` (16x4) | 358,216 | +228.8 ps |
| `hmd_ce_gate` | 4,983 | +1,255.3 ps |

The layout flow (`make pnr`) has not been run.

## Known issues

Every line below is a missing feature, a missed target, an open
disagreement or a check not yet run.

- `make synth` has not finished on the whole `hmd_top`, so there is no
  total cell count and no in-context timing. Of the two attempts with
  flip-flop RAMs, the first was stopped after ABC spent 20 minutes on the
  read multiplexer of the sample buffer, and the second was ended by the
  out-of-memory killer after 38 minutes at 4.9 GB on a machine shared with
  other runs. The third, with the memory macros and `SYNTH_JOBS=1`, was
  stopped after 75 minutes of mapping at the 71st of 79 distinct modules
  (Yosys at 4.9 GB), to free the machine, and is the best figure so far. `hmd_chol` and `hmd_precode` have not been run
  through it, and `make syn-unit UNIT=hmd_chol` did not finish in 80 minutes,
  so the pivot-threshold path is not timed.
- `hmd_apply` at full size misses 575 MHz alone (`make synth
  SYNTH_TOP=hmd_apply SYNTH_PARAMS=""`) from the sample group to
  `s_samp_ready` (-433.0 ps), which runs from port to port through the take
  decision, and from a coefficient input into the array's first multiplier
  stage (-235.4 ps), which `hmd_wbuf` drives from a register. The same run
  found the update stage flag of `hmd_jacobi` driving its fanout through a
  chain of 13 to 17 buffers, which cost -28.9 ps inside the unit (to
  `remaining_reg` through the take decision), -286.5 ps to the slot read
  address and -347.0 ps to `m_xa_data` and `m_xa_sat`. The return and output
  flags now have registers of their own, with a copy per lane for the data
  selection, but the unit has not been timed at full size since. Note that
  Yosys merges identical flip-flops, so the per-lane copies, like the
  per-row sample registers of the array, are one register each in the
  netlist. The earlier miss from the W slot record to the slot read address
  (-589.6 ps) is gone. The sample path is now registered inside the array,
  where the merged register drives all 16 rows, and it meets the clock: a
  sample reaches that register with +381.3 ps from the record input, and no
  path from it is among the three worst inside `hmd_apply` (all +49.4 ps or
  better), against -358.2 ps for the array alone before.
- A 16-antenna Jacobi job with more than 64 bytes of output per element runs
  above its stated cost, by up to 0.78 cycles per element (6.780 where 6
  are stated at L = 16 and K = 4, 3.771 where 3 are stated at L = 12 and
  K = 1), because the 32-beat output buffer holds too few elements
  for the loop latency (`make test-apply_out_cost`, listed in
  `dv/tests/known_failing.txt`). With the testbench's buffer deepened to 64
  beats, every point of the sweep over nb = 1, 2, 4, L = 4, 12, 16 and
  K = 1 to 4 meets its cost.
- The input ports miss the chip-level budgets from TUSER to TREADY by
  166.7 ps (RX), 123.1 ps (CE) and 108.8 ps (SYM), and from the sample
  buffer's read state to TREADY by 66.0 ps (RX) and 1.2 ps (SYM)
  (`make synth SYNTH_TOP=hmd_ingest SYNTH_PARAMS=""`). A port
  must judge the beat's tag, group and symbol in the cycle it is offered, so
  the path runs from the 30% input budget of TUSER to the 50% output budget
  of TREADY through 14 tag comparisons. Registering TREADY behind a skid
  buffer would change which beats a window close, an abort or an admission
  catches, so it needs a change of the specification. Mapping the port
  modules against their budget brought the RX port from -213.7 ps to
  -166.7 ps. The read-state path runs through the arbitration of the sample
  buffer's one RAM port, which decides whether the pending word is written
  in the cycle, so it needs that decision to be registered.
- Some paths fail in a unit timed alone only because they run from one port
  to another, where the SDC leaves them no time. Their slack in context,
  from the port slacks of the units on each side in the `ports.rpt` of
  `make synth SYNTH_TOP=<unit> SYNTH_PARAMS=""`, is positive, but the top
  level has not been timed to confirm it:

  | Path | Alone | In context | Sides |
  |---|---|---|---|
  | `hmd_seq` ABORT write to the queue pop | -231.7 ps | +793.0 ps | `hmd_regs` +381.0 ps at `abort_valid`, +643.7 ps at `queue_pop` |
  | `hmd_seq` ENABLE to the queue pop | -237.6 ps | +1,174.0 ps | `hmd_regs` +767.9 ps at `ctrl_enable` |
  | `hmd_egress` TX ready to the end-of-job context | -132.9 ps | +364.6 ps | the SDC's half cycle for TREADY, `hmd_seq` +497.5 ps at `eoj_ctx` |
  | `hmd_recip` CHOL valid to DEMAP ready | -69.4 ps | +394.1 ps and the slack of `hmd_chol` at `chol_req_valid` | `hmd_demap` +463.5 ps at `demap_req_ready`, `hmd_chol` drives the valid as the OR of two registers |
  | `hmd_gram` kill level to the CE ready | -151.9 ps | +1,151.7 ps | `hmd_seq` +765.0 ps at `kill`, `hmd_ingest` +538.6 ps at `m_ce_ready` |
  | `hmd_demap_param` kill level to the parameter write | -172.4 ps | +1,157.2 ps | `hmd_seq` +765.0 ps at `kill`, `hmd_wbuf` +564.6 ps at `prm_we` |
  | `hmd_ingest` context tag to TREADY | -484.4 ps | +282.0 ps | `hmd_seq` +766.4 ps at `ctx_tag`, the SDC's half cycle for TREADY |

  `hmd_wbuf` also fails alone from a kill level to `app_valid` (-253.5 ps).
  The kill comes from a register of `hmd_seq` (+765.0 ps), but the port
  report of `hmd_apply` has not finished, so that path is not formed.
  The seq, egress and recip paths were kept as they are because a register
  on any of them would change the cycle in which a job is admitted, its
  end-of-job beat is counted or the demapper's two reciprocals return.
- A downlink job of four 12-subcarrier groups at 8 antennas followed by a
  downlink 64x8 job leaves the apply array idle for 149 cycles, above the
  limit of 64 (`make test-top_reconfig`, listed in
  `dv/tests/known_failing.txt`).
- The design review's R12 case, one 12-subcarrier group at 8 antennas on an
  idle block followed by a 64x16 job, leaves the apply array idle for 276
  cycles (`make test-top_reconfig`). The architecture has no fix for it.
- One random job sequence of `make test-top_mix` (sequence 21 of seed 81,
  `top_mix_known` in `dv/tests/known_failing.txt`) fails on a testbench
  fault. A beat with a live tag that is presented on a port with no head
  closes the discard window, as the input port rules say, and waits with
  TREADY low, but the model learns of a beat only when it is taken, so it
  expects the window open at a WIN_STATUS read in between.
- The random job sequences draw downlink jobs only as pushes that must be
  refused, and inject no wrong tags on the SYM port. Downlink errors are
  covered by `make test-top_downlink` instead.
- Mutant M17 (the reset value of the apply array's valid pipeline) survives
  its test. It looks equivalent, with the reason in
  `dv/mutants/known_survivors.tsv`, but no proof has been written. The
  waiver of M29 rests on its line, a constant bit of a lint sink, because
  `make eqy-M29` has not finished. The waiver of M35, the default of the
  Jacobi build's first active block, rests on the push rule that refuses a
  job with fewer than eight antennas, which an eqy proof would need as an
  assumption. Row M27 left the table because the apply rewrite removed its
  line.
- The demapper's parameter step has a reciprocal unit of its own for 1/ν²,
  beside the shared one, which brings the step from about 63 to 47 cycles
  for 16 layers (61 with request gaps and Cholesky traffic), against a
  budget of about 35. It overlaps the backward substitution and does not
  lengthen the weight build. The demapper was about 840,000 cells and is
  now 340,829 with its precoded-sample store as macros, and it meets timing
  inside (`make synth SYNTH_TOP=hmd_demap SYNTH_PARAMS=""`).
- The estimate gate counts an uplink element at the larger of nb and
  ceil(L/4) cycles and a Jacobi element at the larger of nb + 1 + K and
  ceil(L/4), but the latency of groups with few antennas and many layers is
  not measured.
- The Jacobi mode is an approximation whose error is set by the weight and
  the iteration count, and at weight 1.0 the iteration diverges on some
  64x16 i.i.d. groups (one of 2,000 ends at +8.55 dB). No pass limit is set
  for its accuracy.
- `.ci/run` on a clean clone took 10 minutes 35 seconds of wall time on 8
  cores for 107 steps (12 minutes 14 seconds in the run before), against an
  aim of ten. The longest steps are the
  lint (226 seconds) and the full-size top-level build (218 seconds). A
  2-core machine has not been measured.
- The downlink accuracy preset is 64x16 only, so the per-layer power at
  64x2 (design review R6) is checked only by the groups of
  `make test-top_downlink`.
