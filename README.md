# Hamadan-MIMO

Hamadan-MIMO is a massive-MIMO uplink detector and downlink precoder for a
64-antenna TDD base station. It takes frequency-domain channel estimates and
antenna samples on 512-bit AXI4-Stream ports, computes MMSE weights for every
group of resource elements with an exact Cholesky solve, and returns 8-bit
max-log LLRs or unbiased equalized symbols. Software queues jobs through an
AXI4-Lite register file. Everything runs on one 575 MHz clock.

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
 CE -->+            +----------+  +---v-----+  +----------+  +--------v-+
 RX -->+ hmd_ingest +--> CE -->| hmd_gram |<->| hmd_chol |->| hmd_wbuf | (2 W slots)
SYM -->+ ports,     |         | 128 lanes|  +----+-----+  +----+-----+
       | sample buf |         +----------+       |             |
       +-----+------+              hmd_recip <---+--- hmd_demap (parameters)
             |                                                 |
             +------------------ samples ----------------> +---v------+
                                                           | hmd_apply| 256 lanes
                                                           +---+------+
                                                               |
                                          +-----------+    +---v------+
                               LLR <------| hmd_egress|<---| hmd_demap|
                                TX <------|           |    +----------+
                                          +-----------+
```

## Features

- Uplink exact mode at full size (64 antennas, 16 layers) through `hmd_top`:
  Gram accumulation with exact 40-bit sums and block floating point, a
  table-plus-Taylor reciprocal and inverse square root, a 16x16 complex
  Cholesky with forward and backward substitution on the shared 128-lane
  array, weights in a double-buffered W store, a 256-lane apply array, and
  max-log demapping of QPSK to 256-QAM with per-layer modulation.
- Equalized-symbol output as an alternative to LLRs.
- An eight-entry job queue, two shadow configuration banks and four job
  contexts, with abort by tag, tag, index and TLAST checks on every input
  port, discard windows, and end-of-job beats with status codes.
- Push checks with ten refusal reasons, completion records with per-job
  statistics, and a level interrupt.
- Pivot clamping with a near-singular flag in TUSER, and saturation instead
  of wrap-around in every arithmetic stage.

## Building and testing

The test command is:

```
make lint test elab mutants
```

`.ci/run` installs what the build needs and runs the same command. `make
lint` runs Verilator with `-Wall` and slang on every module and on `hmd_top`
at 64x16 and 16x4. `make test` runs the unit and top-level tests and closes
with a line `N passed, N failed`. `make elab` reads the design into Yosys and
fails on a latch, a combinational loop, or an undriven or multiply driven net.
`make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv`, a
table of thirty one-line test bugs drawn by `dv/scripts/draw_mutants.py`, to a
copy of the repository and runs its test, which must fail. `make
syn-unit UNIT=<module>` synthesizes one unit for the ASAP7 slow corner and
times it with OpenSTA at 575 MHz.

Longer runs have their own targets: `make top-bitexact-500`, `make
top-accuracy-2000` and `make top-throughput-200`. `make test-formal_seq`,
part of `make test`, proves the sequencer and its shadow banks at 4 antennas
and 2 layers with SymbiYosys.

## Measured results

Each figure names the make target that measured it. The top-level figures are
at 64 antennas and 16 layers through `hmd_top`, with random backpressure and
the bound checkers on.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Bit-exact against the reference model, CI size | every beat | 150 groups, 0 mismatches | `make test-top_bitexact` |
| Bit-exact against the reference model | 500 groups | 500 groups in 206 jobs, 220,958 output beats, 0 mismatches | `make top-bitexact-500` |
| Equalized-symbol error against NumPy double-precision MMSE | at most -40 dB | -72.74 dB over 400 groups, -71.57 dB worst group | `make test-top_accuracy` |
| Equalized-symbol error of the model, 2,000 groups | at most -40 dB | -72.74 dB, -71.16 dB worst group | `make top-accuracy-2000` |
| Throughput, 64x16 256-QAM, LLR port ready 95% | at most 5.99 cycles per element | 4.000 cycles per element (143.8 M elements/s) | `make test-top_throughput` |
| Latency, last estimate beat to first LLR beat, idle | at most 900 cycles | 515 cycles | `make test-top_latency` |
| Latency under load, every group | at most 900 cycles | 741 cycles | `make test-top_latency`, `make test-top_throughput` |
| Output gap at a job boundary (changing mask, layers, modulation) | at most 64 cycles | 4 to 5 cycles | `make test-top_throughput` |
| Weight build at 64x16, last estimate beat to W ready | at most 560 cycles | 484 cycles | `make test-chol` |
| Deliberate one-line RTL faults caught | 30, at most two waived | 27 killed, 2 waived as equivalent, 1 survivor listed below | `make mutants` |
| Reciprocal MSE | at most -78 dB | -93.30 dB | `make test-recip` |
| Inverse square root MSE | at most -82 dB | -103.75 dB | `make test-recip` |

Uncoded bit-error rates of the LLR hard decisions match NumPy's double-precision
MMSE decisions at 10 to 30 dB for QPSK to 256-QAM (`make test-top_accuracy`
prints the table). At 10 dB 256-QAM both give a BER of about 4.1e-3.

Unit synthesis with Yosys and timing with OpenSTA at the ASAP7 slow corner at
575 MHz (1,739 ps), `make syn-unit UNIT=<module>`:

| Unit | Cells | Worst setup slack |
|---|---|---|
| `hmd_recip` | 14,307 | +116 ps |
| `hmd_chol` (64x16) | 709,277 | +35.8 ps |
| `hmd_wbuf` (64x16) | 346,377 | +935 ps |
| `hmd_egress` | 91,000 | +1,098 ps |
| `hmd_demap_param` | 34,000 | +31 ps |
| `hmd_demap_llr` (one layer) | 52,000 | +167 ps |
| `hmd_apply` (16x2) | 167,000 | +251 ps |
| `hmd_gram_stage` (64x16) | 153,082 | +925 ps |
| `hmd_gram_acc` (64x16) | 54,742 | +137 ps |
| `hmd_gram_bfp` (64x16) | 42,998 | +572 ps |

The `hmd_chol` figure is from the last full-size run, at 709,277 cells and
+35.8 ps. The whole of `hmd_gram`, `hmd_apply` and `hmd_demap` at full size
and the top level have not been synthesized. The layout flow (`make pnr`) has not been
run.

## Known issues

Every line below is a missing feature, a missed target or a check not yet
run.

- The downlink precoder (`hmd_precode`) and the weighted Jacobi mode
  (`hmd_jacobi`) are not built. Their pushes are refused with reason
  NOT_BUILT, the SYM port keeps TREADY low and the TX port stays idle.
- `make lint test elab` takes about 20 minutes on this machine, against an
  aim of ten, mostly in Verilator builds of the full-size units and the top
  level.
- Full-size synthesis of `hmd_gram` did not finish in Yosys within 18
  minutes, so only its sub-blocks are timed. The estimate is about 1.5
  million cells, mostly the 128 complex 18x24 multipliers.
- The demapper is large: about 52,000 cells per layer, so about 840,000 at 16
  layers, mostly the two multipliers behind each LLR lane.
- The demapper's parameter step takes about 63 cycles for 16 layers against a
  budget of about 35. It overlaps the backward substitution and does not
  lengthen the 484-cycle weight build.
- A rank-deficient channel whose layers are exact copies of each other with
  zero regularization leaves a rounding residue above the pivot threshold, so
  the near-singular flag is raised only for zero columns. The LLRs still
  saturate with the correct sign.
- The reconfiguration case of the design review (R12), a single 8-antenna
  group followed by a 64x16 job whose estimates arrive only after the first
  job's, is not measured. The architecture expects about 350 idle cycles
  there.
- Mutant M04 of `dv/mutants/mutants.tsv` (the reset value of the
  sequencer's per-context bank bit) survives its test. It looks equivalent,
  because the bit is loaded on every admission before it is read, but no
  eqy proof has been run, and the two allowed waivers are taken by M11 and
  M29.
- `make lint test elab mutants` takes about 35 minutes on this machine, of
  which the mutants take about 13.
