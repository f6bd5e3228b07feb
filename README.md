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

It runs `make lint`, `make test`, `make elab` and `make mutants`, and
`.ci/run` installs what they need first. `make test` prints one line per test
and a closing `N passed, N failed` line. The other targets are `make synth`,
`make accuracy`, `make coverage` and `make formal`.

## Measured results

| Figure | Value | Make target |
|---|---|---|
| Latency, last input bit to first output word | 316 cycles on every block | `make test` (top_latency) |
| Latency, first input bit to first output word | 418 to 419 cycles (limit 480) | `make test` (top_latency) |

## Known issues

| Item | Reason |
|---|---|
