# Imatra-TPC

Imatra-TPC is a 64 Gb/s soft-decision FEC engine for a coherent transponder
DSP. It encodes, frames and decodes 16,384-bit blocks of an extended-Hamming
(128,120) x (128,120) product code with three max-log Chase-Pyndiah
iterations, on a 160-bit bus at 400 MHz, and releases every block at one
constant latency. The RTL is hand-written Verilog-2005 and the testbenches
are SystemVerilog.

```
 rx_in (160 LLRs) --> framer --> conditioner --> input buffer (SRAM)
                        ^                             | load
                        | quality drop                v
                        |                  working blocks 0 and 1 (registers)
                        |                      8 lines |  ^            | 2 rows
                        |                              v  |            v
                        |                         8 SISO lanes      output unit --> rx_out
                        |                              ^              |   ^
                        |                     iteration control       v   |
                        +--------------------------------------  output buffer (SRAM)

 tx_in (payload) --> row and column encoders --> row FIFO --> tx_out
 APB3 --> registers, shadow tables, counters, irq
```

## Features

- Extended-Hamming (128,120) component code, the cyclic (127,120) code with
  g(x) = x^7 + x^3 + 1 plus an overall parity bit.
- Framer that searches 160 bit offsets for a 64-bit alignment word, with
  programmable threshold, lock and unlock counts, and a quality drop that
  leaves a wrong phase after a run of failed blocks.
- Symmetric requantization, erasure flags per 20 lanes, per-block mean that
  sets the next block's clip bound and beta scale.
- Eight 16-stage SISO lanes shared by two decoding contexts, six half
  iterations per block, early termination on a product codeword.
- Constant release 316 cycles after a block's last input bit, 419 cycles at
  most from its first bit.
- Transmit path that encodes two rows per cycle and keeps the payload source
  in step with `tx_in_sob`.
- APB3 registers, saturating counters with atomic snapshot, sticky interrupt
  status, and three independent resets.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, include files and `.f` file lists (`rtl/imt_top.f` is the whole design) |
| `dv/` | reference model, testbenches, bound checkers, Python checks, test lists, mutants |
| `doc/` | specification and design notes in reStructuredText |
| `syn/` | constraints and layout settings |
| `sw/` | `imt_regs.h`, the register header for software |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools; see `tools/README.rst` |
| `scripts/` | regression runner, mutant table, code-table generator |

The specification is `doc/interface.rst` (ports, registers, timing) and
`doc/algorithm.rst` (bit-exact decoding). `doc/microarchitecture.rst`
describes the units.

## Running

The test command is:

```
make ci
```

It runs `make lint`, `make test`, `make pycheck` (the galois checks),
`make elab`, `make formal` and `make mutants` (with `make equiv` first), and
`.ci/run` installs what they need first. `make test` prints one line per test
and a closing `N passed, N failed` line. `make synth`, `make accuracy`,
`make accuracy-rtl` and `make coverage` run outside CI.

## Measured results

Each figure was measured on main with the make target named beside it. The
simulation speed and times come from one run of `.ci/run` on a clean clone, on
an 8-core machine with nothing else running.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Blocks out of 2,000 back-to-back blocks, clean channel | every block, no input cycle dropped | every framed block out once and in order, 2,006 to 2,010 blocks at each of five settings, 0 payload errors | `make test` (top_long, top_long_s1 to s4) |
| Latency, last input bit to first output word | constant | 316 cycles on every block of every top-level test | `make test` |
| Latency, first input bit to first output word | at most 480 | 418 or 419 cycles | `make test` (top_latency) |
| Clean blocks with one erasure burst of up to 256 bits | zero output errors | 22 of 22 blocks clean, payload exact | `make test` (top_erasure) |
| Fixed-point gap to the floating-point max-log model at BER 1e-4 | at most 0.25 dB | 0.054 dB for the RTL (4.221 dB against 4.167 dB), 200 blocks per point | `make accuracy-rtl` |
| The same gap for the bit-exact Python model of the specification | at most 0.25 dB | 0.034 dB (4.202 dB) | `make accuracy` |
| Worst setup slack, full design, 400 MHz, ASAP7 slow corner | 0 ps or more | -103.2 ps, 2,808,848 cells, 644,589 flops, 426,232 um² | `make synth` |
| Worst setup slack, one SISO lane alone | 0 ps or more | +381.4 ps | `tools/synth_top.sh imt_siso_lane rtl/imt_siso_lane.f` |
| Formal proofs | proved or bounded with depth | 3 proved, transmit FIFO bounded to 64 and 40 cycles | `make formal` |
| Mutants | each killed, proved equivalent or waived (at most two) | 30 rows: 23 killed, 4 proved equivalent, 3 waived | `make mutants` |
| Line and branch coverage | 90% | provisional: every unit 97.9% or more of lines and 96.7% or more of branches, see known issues | `make coverage` |
| Simulation speed, full design | | about 840 cycles/s (206,249 cycles in 246 s) | `make test` (top_long) |
| Regression wall time, 37 runs on 8 jobs | | about 7 minutes | `make test` |
| CI wall time, all CI targets | ten minutes aimed, half an hour with the sign-off targets | 21 minutes | `make ci` |

## Known issues

| Item | Reason |
|---|---|
| Full design misses 400 MHz by 103.2 ps | After two attempts the failing endpoints are all in `imt_rx_framer`, from the tracked grid offset through the 160-lane match search to the block-start lane of the delay line (the unit alone misses by 4.7 ps). The fix left is to register the one-hot search result and lengthen the framer delay by one cycle. See `doc/implementation.rst`. |
| Layout not signed off | Only `imt_regs` (earlier version) was laid out and passed. `imt_blk_ibuf` has 2,150 hold violations at its macro data pins, and the other units have not been laid out. There is no `make pnr` target yet. |
| Equivalence of netlists | Only the synthesized netlists of `imt_regs` and `imt_out` are proved equal to the RTL. Routed netlists are not checked. The gate-level top-level test and the start from X of the netlist have not been run. |
| Accuracy test without the quality drop | `top_ber` sets FAIL_LIMIT to 0, because relocking after failed blocks near the crossing loses blocks that the float model never loses. `make accuracy-rtl` runs outside CI. |
| Coverage not in CI | In Verilator the `blk_buf` and `iter_ctl` unit testbenches and `top_resets` fail while they pass in the simulator, and the measured run mixed source versions, so `make coverage` fails and its figures are provisional. |
| Transmit FIFO proof is bounded | abc pdr did not close the FIFO and credit proof, so it is bounded to 64 cycles (control) and 40 cycles (data). The framer's block spacing is checked in simulation only. |
| Three mutants waived, one over the limit of two | M29 (a narrower zero constant) and M30 (an inflated metric that never wins) are waived without a proof. The eqy proof of M25 (a reset value of the erased count) passed on the earlier conditioner and fails at one partition since its rework, so it is waived too. Reasons in `dv/mutants/waivers.txt`. |
| Framer corner after a quality drop | With LOCK_COUNT 1, a drop that relocks at once leaves a block unframed when its start falls in the word just before the relock. Two hand-made framer faults in this area were not caught by the unit test. |
| All-zero payload at the top level | `top_review2` starts the all-zero stream at every ninth row. The framer unit test covers all 128 rows. |
