# Mangawhai-FEC

Mangawhai-FEC is a product-code FEC decoder for a coherent optical DSP. It
decodes a 256 x 256 array of extended BCH(256,239) codewords (rate 0.87) with
a soft-aided bit-marking decoder with scaled reliabilities (SABM-SR), one to
four iterations on 16 component-decoder lanes, at one frame every 128 cycles
of a 533 MHz clock. A hard-decision build runs iterative bounded-distance
decoding on the same lanes. The RTL is Verilog-2005.

```
 s_axis_llr ──► mgw_ingress ──► mgw_fbuf: 4 frame sets x 16 skewed banks ──► mgw_egress ──► m_axis_info
 (512 LLRs/beat)  scale, stage,      │  stripe read     ▲ write-back           row checks,
                  framing, drops     ▼                  │                      status word
                                mgw_engine: 16 x mgw_lane (mgw_sabm + mgw_bdd)
                                     ▲
                                mgw_sched: 16-cycle slots, two frames, early stop, launch
 APB ◄──► mgw_regs (configuration, commit, interrupt) ◄── mgw_mon (48-bit counters)
```

## Features

- SABM-SR as in "30% Reach Increase via Low-complexity Hybrid HD/SD FEC and
  Nonlinearity-tolerant 4D Modulation" (section II): marking by threshold,
  miscorrection veto inside a window of iterations, a retry with the least
  reliable bit flipped, and scaled reliabilities `w_k * mu + L`.
- Closed-form double-error location over GF(2^8) with the extended-parity
  rule, both attempts in parallel, ten-cycle lane pipeline.
- Ingress scaling by shifts and adds (at most three one bits in the scale and
  weights), four-bit stored LLRs, framing checks with an idle allowance of 16
  cycles, drop-and-count when no frame set is free.
- Two frames decoded in alternating 16-cycle slots, fixed latency of 440
  cycles from start of frame to the first information row, early stop that
  changes neither output nor latency.
- Egress with backpressure, start-of-frame flag and a status word that checks
  every row of the output.
- APB register file with shadow configuration committed at a frame boundary,
  16 saturating 48-bit counters with snapshot, and a level interrupt.
- Soft build (512 six-bit LLRs a beat) and hard build (512 bits a beat) from
  one parameter, `HARD`.

The specification is [doc/interface.rst](doc/interface.rst). The review of the
architecture is in [doc/design_review.rst](doc/design_review.rst), the test
plan and known issues in [doc/verification.rst](doc/verification.rst), and
the choice of default weights and thresholds in [doc/ber.rst](doc/ber.rst).
Software uses [include/mgw_regs.h](include/mgw_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design sources, `soft.f` and `hard.f` file lists, `mgw_defs.vh` shared definitions |
| `dv/model/` | C reference model (DPI-C), channel generators and the BER program |
| `dv/tb/`, `dv/tests/` | Top-level testbench and test list |
| `dv/unit/` | Unit testbenches for the decoder, lane, frame store, scheduler, ingress, egress and registers |
| `dv/checkers/` | Bound SystemVerilog assertion checkers |
| `dv/formal/` | SymbiYosys proofs of the bank skew and the allocator (`make formal`) |
| `syn/` | Timing constraints |
| `dv/mutants/` | Planted-fault table |
| `tools/` | Tool-specific make include and the tools used for each step |

## Running

```
make lint test elab formal mutants
```

This is the test command that continuous integration runs. `make test` runs
every unit test and every top-level test in `dv/tests/tests.txt` side by side
and ends with a line `N passed, N failed`. Single runs are `make unit-lane`
or `make top TEST=smoke SEED=1` (add `VARIANT=hard` for the hard build).
`make ber` measures the decoder against floating-point SABM-SR. The tools
behind each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, start of frame to first information row | constant, at most 448 cycles | 440 cycles for every frame | `make top TEST=target_latency` |
| `s_axis_llr_tready` over 64 back-to-back frames, four iterations | never low, no drop | never low, no drop, 128 cycles a frame | `make top TEST=target_throughput` |
| Loss of the bit-exact decoder against floating-point SABM-SR at post-FEC BER 1e-4, BI-AWGN, 500 frames a point | at most 0.2 dB | 0.027 dB (4.430 against 4.403 dB Eb/N0) | `make ber` |

| Slack at 533 MHz, slow corner, synthesis estimate of the layout | at least 0 | +0.9 ps soft, +7.2 ps hard | `make synth`, `make synth-hard` |

Synthesis results and the paths closest to failing are in
[doc/synthesis.rst](doc/synthesis.rst). Layout, hold timing and equivalence
checking have not been run, and the netlist as written still misses the clock
on unbuffered RAM-macro enables. The encoder is not built yet. See the known
issues in [doc/verification.rst](doc/verification.rst).
