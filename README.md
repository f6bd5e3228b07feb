# Imatra-TPC 1.0

Imatra-TPC holds two blocks of a coherent transponder DSP: the FEC engine
imt_top, released as version 1.0, and the coherent receiver imt_crx_top that
produces the FEC's receive input, which is being built and is not released.
The receiver is described in its own section below.

The FEC is a 64 Gb/s soft-decision engine. It encodes, frames and decodes
16,384-bit blocks of an extended-Hamming (128,120) x (128,120) product code
with three max-log Chase-Pyndiah iterations, on a 160-bit bus at 400 MHz,
and releases every block at one constant latency. The RTL is hand-written Verilog-2005 and the testbenches
are SystemVerilog.

This is version 1.0. Every feature is built, the full design meets 400 MHz
in synthesis, every laid-out unit passes layout at both corners under port
budgets that add up for every connection, with its routed netlist proved
equal to the RTL, and the synthesized netlist passes the gate-level checks.
The working-block glue, the glue of the SISO, the buffers and the top lie in
no layout, and hold between units is not checked after layout. The known
issues below hold no hang. One of them is data corruption: a payload that
makes a wrong phase a valid block is framed there and reported clean, and no
framer rule can prevent it. Like any decoder of this
code, it can settle on a wrong codeword in noise and report it clean, and
erased positions make that more likely. The measured rates are under
"Measured results", and the low-confidence rules flag the erasure patterns
that raised them most.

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
  leaves a wrong phase after FAIL_LIMIT blocks in a row that are
  uncorrectable or decode their alignment field more than FAIL_DIST bits
  off, while another phase matches its marker in every one of them.
- Symmetric requantization, erasure flags per 20 lanes, per-block mean that
  sets the next block's clip bound and beta scale, and a low-confidence flag
  for weak blocks, blocks with more than ERASE_LIMIT (99) erased positions
  and blocks with 4 or more columns of 2 or more erased positions each.
- Eight 16-stage SISO lanes shared by two decoding contexts, six half
  iterations per block, early termination on a product codeword. A position
  that no test pattern reaches and that holds no reliability gets no beta, so
  raised pass tables cannot pull an erased line onto a wrong codeword.
- Constant release 316 cycles after a block's last input bit, 419 cycles at
  most from its first bit.
- Transmit path that encodes two rows per cycle and keeps the payload source
  in step with `tx_in_sob`.
- APB3 registers, shadow tables committed at block starts, saturating
  counters with atomic snapshot, sticky interrupt status, and three
  independent resets.

## Ports

| Group | Signals | Notes |
|---|---|---|
| Clock and resets | `clk`, `presetn`, `rx_rst_n`, `tx_rst_n` | One 400 MHz clock, three active-low resets, each synchronized inside |
| APB3 | `psel`, `penable`, `pwrite`, `paddr[11:0]`, `pwdata[31:0]`, `prdata[31:0]`, `pready`, `pslverr` | Register map in `sw/imt_regs.h` |
| Interrupt | `irq` | Level, sticky status and mask |
| Receive in | `rx_in_valid`, `rx_in_llr[799:0]`, `rx_in_erase[7:0]` | 160 five-bit LLRs per cycle, no backpressure |
| Receive out | `rx_out_valid`, `rx_out_data[159:0]`, `rx_out_sob`, `rx_out_eob`, `rx_out_status[31:0]`, `rx_lock` | 90 payload words per block, status with the last word |
| Transmit in | `tx_in_valid`, `tx_in_ready`, `tx_in_data[159:0]`, `tx_in_sob`, `tx_in_eob` | `tx_in_eob` marks the ready cycle that takes word 89 |
| Transmit out | `tx_out_valid`, `tx_out_data[159:0]` | Valid on every cycle once out of reset |

The ports, registers, timing and resets are specified in `doc/interface.rst`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, include files and `.f` file lists (`rtl/imt_top.f` is the whole FEC, `rtl/imt_crx_top.f` the whole receiver) |
| `dv/` | reference model, testbenches, bound checkers, Python checks, test lists, mutants, gate-level testbenches |
| `doc/` | specification and design notes in reStructuredText |
| `syn/` | constraints and layout settings |
| `sw/` | `imt_regs.h` and `imt_crx_regs.h`, the register headers for software |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools; see `tools/README.rst` |
| `scripts/` | regression runner, mutant table, coverage, layout report, code-table generator |

The specification is `doc/interface.rst` (ports, registers, timing) and
`doc/algorithm.rst` (bit-exact decoding). `doc/microarchitecture.rst`
describes the units, `doc/verification.rst` the test plan,
`doc/implementation.rst` synthesis, layout and the netlist checks, and
`doc/design_review.rst` the review findings with the test of each.

## Running

The test command is:

```
make ci
```

It runs `make lint` (Verilator, slang and the Verible format check),
`make test`, `make pycheck` (the galois checks, the quality-drop margin and
the erasure-burst table margin), `make elab`, `make formal`, `make equiv`,
`make mutants` (the mutant line check first) and `make coverage` (Verilator
line and branch coverage with the test plan's cover points), and `.ci/run`
installs what they need first. `make test` prints one line per test
and a closing `N passed, N failed` line. Tests listed in
`dv/known_failures.list` are reported as known and do not fail the run.

`make ci` runs two lanes side by side, lint, test, pycheck, elab and coverage
in one, formal, equiv and mutants in the other, so that either lane fills the
processors that the other leaves idle. Every parallel step takes `JOBS`
processors, which is what `nproc` gives, so it follows `taskset` and the
machine. `make equiv` runs all mutant proofs under one make whose job slots
the partitions of every proof share. `make coverage` verilates each
testbench on one slot and compiles it on the free slots, and it runs the
receiver runs named in `dv/coverage/crx_runs.list` in place of the
receiver's tests of the regression list. Its report gives, for each run, the
points that no other run hits. Each output line is marked with its step, each step ends with a
`ci-time:` line of its wall and processor seconds, and a table of all steps
and the total wall time closes the run.

These targets run outside CI: `make synth` (full design), `make pnr` (layout
of every unit with the routed-netlist proofs), `make gate` (gate-level
top-level test and start from X on the `make synth` netlist), `make accuracy`,
`make accuracy-rtl`, `make erasure-trial` (wrong clean blocks under
erasure bursts in noise, on the bit-exact model), `make long` (the throughput
test for 2,000 blocks at each of its five settings) and `make coverage-full`
(coverage from every run of the list but the throughput runs).

## Measured results

Each figure was measured with the make target named beside it, on the
release RTL unless the row says otherwise. Runs outside CI were
made on a shared 8-core machine, so their times are upper bounds.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Blocks out of 2,000 back-to-back blocks, clean channel | every block, no input cycle dropped | every framed block out once and in order, 2,014 to 2,024 blocks at each of five settings, 0 payload errors | `make long` (top_long, top_long_s1 to s4, then run by `make test`) |
| Latency, last input bit to first output word | constant | 316 cycles on every block of every top-level test | `make test` |
| Latency, first input bit to first output word | at most 480 | 418 or 419 cycles | `make test` (top_latency) |
| Clean blocks with one erasure burst of up to 256 bits | zero output errors | 24 of 24 payloads exact; the 9 blocks with at most 99 erased positions clean, the 15 with more low-confidence (interface specification, "Low confidence") | `make test` (top_erasure) |
| Clean blocks with one erasure burst of 100 to 256 bits and pass tables far above their reset values | zero output errors | 30 of 30 payloads exact at five table sets up to alpha 24 and beta 31 | `make test` (top_tables) |
| The same on the bit-exact model | no wrong codeword | 0 in 150 blocks at the reset tables and 0 in 40 blocks at each of 25 flat tables | `make pycheck` |
| Blocks with 4 columns of 2 or more erased positions, among them erasures over a weight-16 codeword | never clean (interface specification, "Low confidence") | every such block low-confidence, blocks with exactly 3 such columns and runs of 131 positions not flagged by the column rule, 32 blocks at 20 start lanes | `make test` (top_erase_cols) |
| The noisy block whose burst wiped two rows and that decoded to a weight-16 neighbour reported clean (design review R4-4) | never clean | low-confidence, design and model agree | `make test` (top_two_rows) |
| Wrong blocks reported clean in noise, bit-exact model, one erasure burst | none in the requirements (a property of the code and the flag rules, interface specification, "Low confidence") | without erasures 0 in 30,000 at 4.5 dB and 1 in 10,000 at 4.2 dB; one run of 20, 40, 60, 80 positions at 4.5 dB 0, 0, 1, 2 in 20,000 each; two wiped rows 147 in 20,000 at 4.5 dB under the earlier depth-4 rule and 0 now (all flagged); runs of 100 to 131 positions 7 in 30,000 at 4.5 dB, all flagged by the reset ERASE_LIMIT | `make erasure-trial` |
| Fixed-point gap to the floating-point max-log model at BER 1e-4, default settings with the quality drop on | at most 0.25 dB | 0.054 dB for the RTL (4.221 dB against 4.167 dB), 200 blocks per point, at each of 8 points 208 blocks framed and 208 released, one lock and no drop, on commit d7f2e08 | `make accuracy-rtl` |
| The same gap for the bit-exact Python model of the specification | at most 0.25 dB | 0.032 dB (4.199 dB) | `make accuracy` |
| All-zero payload from every one of the 128 start rows, one LLR magnitude and magnitudes drawn from 1 to 15 per position | true phase within three drops | every row, at most three drops (row 0 none, rows 1 to 120 three, 121 to 124 two, 125 to 127 one), then clean all-zero blocks | `make test` (top_zero_rows0 to 7, top_zero_vary0 to 7) |
| Copy of the alignment word at one place in every block, random data elsewhere | copies' phase left, sent payloads exact and clean | one drop in each of 10 draws from acquisition and 6 after a loss of lock, then the true phase with exact, clean payloads | `make test` (top_copy_acquire, top_copy_relock) |
| Noisy true phase, random payload, reset settings | no drop | no loss of lock over a run of 8 or more uncorrectable blocks at 3.5 dB | `make test` (top_noisy_hold) |
| Worst setup slack, full design, 400 MHz, ASAP7 slow corner | 0 ps or more | +229.9 ps, TNS 0, 2,851,956 cells, 654,418 flops, 432,218 um² (run 13, commit fde5594); layout estimate -127 ps on the register-to-output path of `rx_out_eob`, which has no logic and which the estimate counts from the clock at the port, as the implementation notes explain; run 12 on the same RTL gave +157.9 ps and an estimate of +20 ps | `make synth` |
| Layout, eleven units (SISO lane, working-block bank, row assembler, input buffer, output-buffer slot, framer, conditioner, iteration control, output unit, transmitter, registers) | all nets routed, no DRC, no negative setup or hold slack at WC and BC, with budgets that add up for every connection | all eleven pass under the 70% default port budget and the per-connection budgets of the constraints, worst WC setup +13.3 ps (row assembler), worst hold +3.5 ps (framer, BC); four calls on 3 threads (all ten units in 20 minutes on 90db8ef, which missed six under the uniform budget; six in 14 minutes on 242f40a; three in 9 minutes on dbf3109; framer and row assembler in 7 minutes on 9770a9e). The working blocks as one block did not place (known issues) | `make pnr` |
| Routed netlists equal to the RTL | every laid-out unit | all eleven proved | `make pnr` |
| Gate-level top_smoke and start from X, full synthesized netlist | pass, every control output known | both pass (31 s and 29 s, 4.1 GB), on the netlist of run 12 | `make gate` |
| Formal proofs | proved or bounded with depth | 4 proved (the framer's lock state among them), transmit FIFO bounded to 64 and 40 cycles | `make formal` |
| Mutants | each killed, proved equivalent or waived (at most two) | 30 rows: 23 killed, 6 proved equivalent, 1 waived (M30) | `make mutants` |
| Deliberate framer test bugs | each caught | 2 of 2 caught | `make mutants` |
| Line and branch coverage, test-plan cover points | 90% per unit and in total, every cover point | every unit 97.9% or more of lines and 100.0% of branch arms, 99.9% and 100.0% in all, all 73 required cover-point rows hit, 48 of 48 runs passed and merged, on the release RTL (commit 6c662ea); in CI, 40 runs without the repeated all-zero runs gave the same 869 of 870 lines and 628 of 628 branch arms, with every cover-point row hit (commit cb5061a); in the CI run of commit 30dbce2, with the rival rule and its tests, every FEC unit 97.9% or more of lines and 100.0% of branch arms, 99.6% of lines and 98.9% of branch arms over the FEC and the receiver, every required cover-point row hit | `make coverage-full`, then called `make coverage`, and `make coverage` in CI (1,522 s on 4 jobs of a shared machine; 803 s on 8 cores in the CI run of 3670707, with the same figures) |
| Simulation speed, full design | | 201 to 459 cycles/s with compile in the two 2-processor CI runs of this README (top_long: 206,249 cycles in 450 s and 497 s; top_long_s1 to s4: 42,411 to 43,435 cycles in 111 s to 211 s each) | `make test` (top_long, top_long_s1 to s4) |
| CI wall time, all CI targets | half an hour on 8 processors, 100 minutes on 2 | With the receiver's tests, its coverage runs and proofs and the CI cuts, `.ci/run` on a clean clone of commit 13d715f with an empty HOME took 5,041 s (84 minutes, 9,617 processor seconds, every step passed) on 2 processors (`taskset -c 0,1`, 2 jobs from `nproc`) while the other six processors ran other work. On 8 processors only the earlier commit 36af95e was measured on an idle machine, 1,698 s (28 minutes) in its landing CI; commit 52acdc2, which adds the last pilot change and documents to 13d715f, took 1,911 s (32 minutes, every step passed) on 6 processors (`taskset -c 2-7`) while processors 0 and 1 finished the run above. The CI run of commit 30dbce2 (the rival rule and its tests) took 2,270 s (38 minutes, every step passed) on 8 processors while layout and synthesis jobs shared the machine, and `.ci/run` on a clean clone of commit e3bdf40 (all RTL, tests and constraints of this landing) with an empty HOME took 1,165 s (19 minutes, 139 tests passed, every step passed) on 8 otherwise idle processors. The 2-processor time of this landing was not measured. | `make ci` |

These 2-processor CI runs printed the step times below, as wall and processor
seconds. The two lanes run side by side, so the total is less than the sum of
the steps. The FEC-only run is of commit cb5061a, the run with the
receiver's tests of commit 36af95e, and the run with the receiver's
coverage runs and proofs and the cuts of commit 13d715f. The fourth column
gives a step run alone after the cuts, with `JOBS=2` on processors 2 to 7
of the loaded machine. The run of 13d715f still ran seeds 2 and 3 of the
framer and SISO unit tests in its coverage step, which were left out after
it.

| Step | FEC only | With the receiver's tests | After the cuts, step alone | With the receiver's coverage and proofs, after the cuts |
|---|---|---|---|---|
| lint | 140, 70 | 92, 87 | | 96, 83 |
| test | 3,249, 2,467 | 2,948, 3,266 | | 2,461, 3,283 |
| pycheck | 210, 162 | 160, 164 | | 98, 173 |
| elab | 7, 3 | 10, 5 | | 5, 5 |
| coverage | 2,767, 3,735 | 2,135, 3,394 | 2,142, 3,838 (FEC runs) | 2,381, 4,361 |
| formal | 114, 80 | 76, 79 | | 120, 121 |
| equiv | 3,617, 2,282 | 3,049, 2,554 | 586, 978 (8 of 8 proofs) | 1,310, 1,196 |
| mutants | 258, 265 | 290, 386 | | 398, 395 |
| all of `.ci/run` | 6,377, 9,064 | 5,346, 9,935 | | 5,041, 9,617 |

The equivalence step fell because the proofs now run under one make and no
longer prove repeated names, nor in M29 two wide combinational terms, as
partitions of their own (M12 733 partitions, M16 416, M25 1,525, M29 1,397,
R03 187, against 2,163, 1,778, 4,028, 5,317 and 1,793 before). `make test`
was not rerun, and only the order of its list changed, so that its long
receiver runs start first. The coverage call after the cuts ran the FEC's
40 runs of the list before the framer and SISO seeds were left out, and its
figures were again 99.9% of lines and 100.0% of branch arms. It reported a
failure only because the branch took a merge of main while it ran. With the
split builds it kept its 2 slots busy 90% of its wall time, against 79% in
the run of 36af95e, but it used 13% more processor time on the loaded
processors, so its wall time did not fall.

## Known issues

| Item | Reason |
|---|---|
| Blocks with one erasure burst of more than 99 positions are never clean | On a clean channel their payload is exact (`top_erasure`), but they are reported low-confidence. In noise, a burst that wipes two rows led to wrong blocks reported clean in 147 of 20,000 blocks at 4.5 dB, and runs of 100 to 131 positions in 7 of 30,000, so the column rule flags every run of more than 131 positions and ERASE_LIMIT resets to 99. Raising ERASE_LIMIT to 131 keeps bursts of up to 6 erase flags clean, at the cost of those rates. |
| CI time on 2 processors not measured for this landing | The last 2-processor measurement is of commit 13d715f (84 minutes against the limit of 100). This landing adds eleven drop tests to `make test`, which took 41 s to 354 s each as single jobs on a shared machine. Its 8-processor run of commit e3bdf40 took 1,165 s of wall time and about 6,800 processor seconds over all steps, so the 2-processor limit is likely met but not shown. |
| Throughput runs shortened in CI | To keep CI within its time, `make test` runs top_long_s1 to top_long_s4 for 400 blocks each instead of 2,000. top_long still runs the 2,000 blocks at the reset settings, and the shorter runs check at each other setting that no input cycle is dropped and every framed block comes out once and in order. `make long` runs all five for 2,000 blocks. |
| Coverage leaves out repeated runs | To keep CI within its time, `make coverage` leaves out top_zero_rows1 to top_zero_rows7 and top_zero_mag4, which repeat the wrong-phase exits of top_zero_rows0 at other start rows and take no line or branch arm that the other runs miss. Their cover points are read from their runs in `make test`. It also leaves out seeds 2 and 3 of the framer and SISO unit tests, which in Verilator hit exactly the points of seed 1 and took 560 s of run time in the 2-processor CI run of 36af95e; counted again from that run's data without them, the figures (869 of 870 lines, 628 of 628 branch arms) and every cover-point row were the same. All of these still run in `make test`, and `make coverage-full` runs them all. |
| A payload can make a wrong phase a valid block | A copy of the alignment word at row 8, column 0 of an otherwise all-zero payload makes the phase of row 127 an exact codeword carrying the word. The framer can settle there, and every block is then clean with a wrong payload. No framer rule can tell two valid framings apart, so such payloads must be kept off the link, for example by a scrambler upstream (interface specification, "Frame quality drop"). |
| Periodic payloads can lose lock near the decoder's threshold | A payload whose period divides 120 bits (all zeros, all ones, 0x55 fill) has a rival at the true phase in every block, so FAIL_LIMIT uncorrectable blocks in a row drop the true phase. For the all-zero payload that gave 26 drops in 200 blocks at 4.0 dB and none at 4.2 dB (`make pycheck`). Random payloads give a rival in about 4.5e-6 of the blocks. |
| Transmit FIFO proof is bounded | abc pdr did not close the FIFO and credit proof, so it is bounded to 64 cycles (control) and 40 cycles (data). The framer's block spacing is checked in simulation only. |
| Mutant M30 waived | It is equivalent by reasoning (`dv/mutants/waivers.txt`). A proof on a cut-down lane did not finish. |
| Logic in no layout | The working-block glue (entry logic, context select, rotators), the SISO tag pipeline, the glue of the buffers and of `imt_top` and its reset synchronizers lie in no layout run. The working blocks were laid out as one block over 32 bank macros twice, and global placement did not converge either time, because the rotators must route in the channels between the banks. The read path from the slot counter through the working blocks into a SISO lane, timed from synthesized netlists with the bank's routed timing views and no wires, keeps +1,003 ps at WC (implementation notes, "What no unit run covers"). Only `make synth` times this logic whole. |
| Budgets checked on one side only | The unit runs assume that the SISO tag pipeline drives its outputs within 450 ps, that the reset synchronizers reach the registers within 1,200 ps and the transmitter within 400 ps, that the working-block read glue fits in 300 ps before a bank and 200 ps after it, and that the wire shares (150 ps for the transmit events, 400 ps for connections from bare registers, 1,050 ps by default) hold. No run of the assembled design measures these. |
| Hold between units not checked after layout | Hold composes between two units only while their reference registers are clocked within 20 ps of each other, and clock insertion differs between units by up to about 200 ps (81 to 96 ps in the registers, 264 to 297 ps in a SISO lane). It needs one clock latency target for every unit and a hold check of the assembled design. |
| Gate-level checks | The netlist runs at zero delay. The routed unit netlists are proved equal to the RTL but not simulated. The routed proof of `imt_tx` lets the netlist take any value where its RTL reference holds a constant x. |

## Coherent receiver (in development)

imt_crx_top is the coherent receiver of one 8.4 GBd dual-polarization 16QAM
subcarrier, 21 symbols per cycle per polarization at 400 MHz. Its LLR output
is the FEC's receive input, wired straight across. It is not released: its
features are built and tested against the reference model, and the targets
it does not meet yet are in its known issues.

```
 crx_in (2 x 42 samples) --> input --> 2x2 FIR --> NCO --> phase search --> pilots --> demapper --> crx_out (160 LLRs)
                              | samples     ^ taps    ^ freq       |               | feedback, events
                              v             |         |            v               v
                              +--------> adaptation <-+-------- decisions     acquisition
 APB3 --> registers, committed settings, counters, irq, tap access
```

### Features

- Input clipping and saturation count, per-word loss-of-signal power, and a
  tag on every word.
- 2x2 butterfly FIR of 9 complex taps at two samples per symbol, 21 outputs
  per polarization per cycle, adapted by CMA before lock and decision
  directed after it, with gradients from 4 symbol lanes per word, updates
  every U words applied D_A (48) words later, tap freeze, host tap load while
  frozen and Y-from-X re-initialization on a singularity.
- Carrier frequency loop: fourth-power detector with a serial CORDIC before
  lock and the phase-search slope after it, held on loss of signal and at
  low detector magnitude, at full gain for the first 64 updates made with
  the signal present, increment saturating at 1/8 cycle per symbol.
- Blind phase search of 32 test phases with a three-word window, unwrap and
  a metric outlier flag.
- Pilot unit: lane search and whole-symbol alignment per output
  polarization, self-synchronizing PRBS checkers under every rotation and
  polynomial, polarization swap and singularity, quadrant tracking with
  slip confirmation, weak pilots (a component below 1.5 L) taken as
  agreeing between agreeing valid pilots, and erasure of the 20-symbol
  regions between pilots that no pilot vouches for.
- Acquisition states CMA, LANE, SYNC and LOCKED with timeouts, loss limit
  and forced modes.
- Demapper with a noise estimate over 1,024 data symbols, a table
  reciprocal, max-log 16QAM LLRs saturated to +-15, pilot removal and erase
  flags in the FEC's format.
- Every loop defined in words, so the outputs depend on the word sequence
  and the commit words of register writes only, never on valid gaps. A
  register reset reaches the settings through a commit too.
- Constant latency: output word w leaves 31 cycles after input word w+5 is
  accepted, 36 cycles after word w with gap-free input.

### Ports

| Group | Signals | Notes |
|---|---|---|
| Clock and resets | `clk`, `presetn`, `crx_rst_n` | The FEC's 400 MHz clock, register and datapath resets, each synchronized inside |
| APB3 | `psel`, `penable`, `pwrite`, `paddr[11:0]`, `pwdata[31:0]`, `prdata[31:0]`, `pready`, `pslverr` | Register map in `sw/imt_crx_regs.h` |
| Interrupt | `irq` | Level, sticky status and mask |
| Sample in | `crx_in_valid`, `crx_in_x[671:0]`, `crx_in_y[671:0]` | 42 complex 8-bit samples per polarization, no backpressure, gaps allowed |
| LLR out | `crx_out_valid`, `crx_out_llr[799:0]`, `crx_out_erase[7:0]` | The FEC's `rx_in_valid`, `rx_in_llr` and `rx_in_erase` |
| Status | `crx_lock` | The word on `crx_out` was released in LOCKED; every word that leaves while it is low is erased whole |

The receiver's specification is `doc/crx_interface.rst` (ports, signal
format, latency, error cases, resets), `doc/crx_registers.rst` and the
bit-exact unit chapters (`doc/crx_fir.rst`, `crx_nco.rst`, `crx_bps.rst`,
`crx_pilot.rst`, `crx_acq.rst`, `crx_adapt.rst`, `crx_demap.rst`), with the
contract between the units in `doc/crx_microarchitecture.rst`, the test plan
in `doc/crx_verification.rst` and the accuracy runs in
`doc/crx_accuracy.rst`. Its RTL is `rtl/imt_crx_top.f`.

`make ci` lints, elaborates and tests the receiver beside the FEC: its unit,
model and top-level tests are in `dv/tests.list`, its Python checks (pilot
sequences, constant tables, LLR formulas, a short floating-point run and
the phase search's share of the penalty) in
`make pycheck`, its coverage runs (`dv/coverage/crx_runs.list`) and cover
points in `make coverage`, its proofs in `make formal`, and its 30 mutants
in `make mutants`. These receiver targets
run outside CI: `make synth-crx` (the whole receiver), `make crx-accuracy`
(the floating-point model's curves) and `make crx-accuracy-rtl` (the RTL's
BER curves on AWGN and the reference channel and the tracking point, about
25 minutes on 4 jobs).

### Measured results

Each figure was measured with the make target named beside it, on the
receiver RTL of this landing (commit 9e09a0b or later, whose RTL is the
same) unless the row names another commit, on a shared 8-core machine. The
targets are those of the receiver's plan.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Output words against the reference model | every word equal | every output word, erase flag and register read equal in every top-level test (1,240 to 58,544 words each), 75 of 75 receiver runs of the list passed | `make test` (crx_*) |
| Throughput | every input word out, once and in order, over 50,000 gap-free words at three or more settings | 58,544 words out in order at each of three settings (16 dB, 50 krad/s, DGD 30 ps, 200 kHz, 200 MHz: the reset registers; SLIP_CONFIRM 3; U = 4), 50,036 of them locked, no lock loss | `make test` (crx_top_long, crx_top_long_s1, crx_top_long_s2) |
| Latency | constant, at most 64 cycles from word w with gap-free input | 31 cycles after input word w+5 in every run, so 36 cycles from word w gap-free; the same with valid gaps | `make test` (bound checker of every crx_top test) |
| Valid gaps | outputs unchanged | the same input with and without random gaps gives identical output words, also across register resets | `make test` (crx_top_gaps, crx_top_preset) |
| Acquisition | locked within 40,000 words at 16 dB, any polarization, DGD up to 30 ps, +-500 MHz, 200 kHz | locked at input word 8,545 from reset at 230 MHz, +500 MHz and -500 MHz from random states (NCO within 0.2 MHz of the offset) and on the principal states at DGD 30 ps at four sampling phases, and at word 16,508 after 8,000 words of loss of signal at -500 MHz; held to the end of each run | `make test` (crx_top_acquire, crx_top_acquire_plus500, crx_top_acquire_minus500, crx_top_acquire_principal, crx_top_los_return) |
| Singularity (review finding RX11) | Y taps re-initialized from X, then lock on both polarizations | singular taps loaded while frozen: singularity at release 8,507, taps equal to the model, lock at word 17,053 on both polynomials | `make test` (crx_top_singular) |
| Register writes crossing a slip and a lock loss in one word | the model's outcome | 5 of 5 write kinds (setting, FREEZE, tap load, HOLD_CMA, RESTART) on the word of a forced slip and lock loss, snapshots, IRQ clear and mask around it, equal to the model | `make test` (crx_top_cross_writes) |
| Register reset in mid-interval (RX13) | every unit changes settings at one word, outputs independent of gaps | presetn at interval words 4, 22 and 44 and during a committed tap load: every word equal to the model and between the twins, taps as staged | `make test` (crx_top_preset) |
| Commit word around words 0 and 63 (RX15), SLOPE_GAIN 0 and 1 (RX14) | the registers chapter's rule | writes at a-1 to a+3 commit at the model's word; SLOPE_GAIN 0 and 1 read back 2 and lock holds | `make test` (crx_top_commit_edges, crx_top_slope_min) |
| Slips | every forced slip and quarter-turn step corrected, none unerased in a wrong quadrant, at most 180 lanes per slip | 0 failed regions, every step and forced slip confirmed and within the lane bound, also with a weak pilot among the confirming pilots; a step while one output waits for the other unlocks that output with no rotated symbol | `make test` (crx_top_slip, crx_top_step, crx_top_wait_step), `crx_pilot` at every symbol and delay-line position |
| Tracking in the regression | 50 krad/s without lock loss | no lock loss at 50 krad/s over 50,036 locked words at 16 dB | `make test` (crx_top_long, crx_top_adapt) |
| Pre-FEC BER near 1e-2 | within 0.5 dB of theory | 7.89e-3 at 14.5 dB on a static channel, where theory gives 6.60e-3 and theory 0.5 dB lower gives 9.88e-3 | `make test` (crx_top_ber) |
| Phase search's share of the penalty (review finding RX6) | total within 0.5 dB | 0.21 dB on the float model (penalty 0.43 dB with the phase search, 0.22 dB with the ideal phase), against the plan's estimate of 0.16 dB | `make pycheck` (crx-phase-share) |
| Implementation penalty at pre-FEC BER 1e-2, DP-16QAM on AWGN | within 0.5 dB of theory (13.90 dB) | 0.32 dB (14.22 dB, mean of 5 seeds), on commit 3be8360 | `make crx-accuracy-rtl` |
| The same on the reference channel (random polarization, DGD 30 ps, 200 kHz, 200 MHz), after acquisition | within 0.5 dB | 0.45 dB (14.35 dB); no lock loss in 55 runs, on commit 3be8360 | `make crx-accuracy-rtl` |
| Fixed point against the floating-point model of the same algorithms at BER 1e-2 | within 0.15 dB | AWGN +0.02 dB (seeds -0.03 to +0.12); reference channel -0.06 dB over the float model's seeds 1, 2 and 5 (seeds -0.18 to +0.04; its seeds 3 and 4 never reach 1e-2), on commit 3be8360 | `make crx-accuracy-rtl` |
| Polarization tracking, 50 krad/s, reference channel at 14.5 dB | no lock loss, within 0.2 dB of static | no lock loss in 5 seeds, +0.02 to +0.13 dB, on commit 3be8360 | `make crx-accuracy-rtl` |
| Floating-point model's own penalty with its default steps | | 0.37 dB on AWGN, 0.55 dB on the reference channel | `make crx-accuracy` |
| End to end through the FEC | 200 blocks at 15 dB on the reference channel, every payload exact and every block clean | 200 of 200 clean and exact at 15 dB with the FEC's registers at their reset values (seed 1 in the list; seeds 2 to 5 run by hand, each 200 of 200), 30 of 30 at 20 dB | `make test` (crx_system_long, crx_system) |
| Clock, whole receiver, 400 MHz, ASAP7 slow corner | 0 ps or more | +126.0 ps, TNS 0, 2,076,172 cells, 278,966 flops, 294,762 um², layout estimate -153 ps at the APB response (run 10, commit 69c6036); the nearest path is the phase search's window minimum | `make synth-crx` |
| Line and branch coverage, receiver cover points | 90% per unit and in total, every cover point | every unit 97.9% or more of lines and 92.9% or more of branch arms, 99.4% (995 of 1,001) and 97.9% (699 of 714) in all, every required point hit, 24 of 24 runs passed, on commit 13d715f with the receiver's list alone | `make coverage` |
| Formal proofs | proved, or bounded with its depth | 4 proved by k-induction at depth 2: input unit order, tags and data; acquisition rules and timeouts; pilot delay-line order; register responses, commits, commands, snapshot and interrupt (32 processor seconds) | `make formal` |
| Receiver mutants | each killed, proved equivalent or waived (at most two) | 30 rows: 26 killed, 2 proved equivalent (R03, R16), 2 waived (R05, R12) | `make mutants` |

### Known issues of the receiver

| Item | Reason |
|---|---|
| Not released | The receiver has not been laid out, and the rows below are open. |
| Weak pilot at the step pilot (review finding RX17) | A weak pilot among a slip's confirming pilots now confirms it, but a weak pilot at the step's first pilot or just before it still gives a disagreement and then the slip, which erases two regions (320 lanes) against the target of at most 180 lanes per slip. No symbol in a wrong quadrant leaves unerased. A weak pilot is never a slip, so the fix needs a new rule and its review. |
| Receiver timing margin | Run 10 meets 400 MHz by 126.0 ps. A probe of the same synthesis at a 2,250 ps period, which is no target, misses by up to 70 ps in four stages (the adaptation's tap accumulators, two stages of the frequency detector's cross products and the phase search's window minimum), so these sit nearest the limit of what synthesis builds. The frequency unit's multiply stage went from +76.1 ps to -85.8 ps with its own RTL unchanged before it was restructured, so a margin holds only for the RTL on which it was measured. See the implementation notes. |
| Lock losses near BER 1e-2 | In the sweep of commit 3be8360 no run lost lock. On earlier RTL one run on the reference channel at 13.75 dB and two AWGN runs at 13 and 13.5 dB did, and the last two were not rerun. |
| Detector gain before lock | At full gain the frequency detector also follows its own noise while CMA converges. In one draw the oscillator wandered to +516 MHz before lock, 34 MHz short of the point where a -500 MHz carrier would alias and hold the receiver until ACQ_TIMEOUT. A higher FD_THRESH reset value would help and has not been tried. |
| Floating-point model on the reference channel | Its seeds 3 and 4 stay at BER 1.7e-2 to 4.8e-2 and never reach 1e-2; the cause is not found, and the fixed-point gap on that channel rests on seeds 1, 2 and 5. |
| Singularity only from loaded taps | The top-level singularity test reaches it through a host tap load. No channel state is known that drives CMA from the initialized taps into a singularity, so the repeated-timeout case of RX11 is shown in the pilot unit testbench only. |
| Receiver cover points no run reaches | acq_rule.acq_timeout, acq_rule.sync_timeout and acq_transition.sync_lane (taken in the pilot unit testbench only), reg_cross.refused.slip.loss, pilot_lane.x.delay2, pilot_lane.y.delay2, pilot_lane.x.next_word, los.sync, pslverr.read_unmapped and pslverr.tap_index_range at the top level (the last two are taken in the registers testbench). The chapter "Receiver verification plan" names the test that should reach each. |
| Random receiver draws in Verilator | `crx_top_random` seeds 4, 8 and 11 stop at time 0 in Verilator because their crossing write does not randomize there; they are in no list. Points required of `crx_top_random` depend on Verilator's draws. |
| Pilot erase decisions not proved | The formal proofs cover the pilot unit's delay-line order only. Its erase decisions are checked in simulation (pilot checker, pilot unit testbench, top-level scoreboard). |
| Layout | `make pnr` lays out the FEC only. |
