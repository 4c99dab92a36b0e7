# Mangawhai-FEC

Mangawhai-FEC is a product-code FEC decoder for a coherent optical DSP. It
decodes a 256 x 256 array of extended BCH(256,239) codewords (rate 0.87) with
a soft-aided bit-marking decoder with scaled reliabilities (SABM-SR), one to
four iterations on 16 component-decoder lanes, at one frame every 128 cycles
of a 533 MHz clock, or up to six iterations at two thirds of that rate. A hard-decision build runs iterative bounded-distance
decoding on the same lanes. A streaming product encoder turns 239-bit
information rows into coded frames at the same rate. The RTL is
Verilog-2005.

```
 s_axis_llr ──► mgw_ingress ──► mgw_fbuf: 4 frame sets x 16 skewed banks ──► mgw_egress ──► m_axis_info
 (512 LLRs/beat)  scale, stage,      │  stripe read     ▲ write-back           row checks,
                  framing, drops     ▼                  │                      status word
                                mgw_engine: 16 x mgw_lane (mgw_sabm + mgw_bdd)
                                     ▲
                                mgw_sched: 16-cycle slots, two frames, early stop, launch

 s_axis_enc ──► mgw_enc: row parity, 256 column states, zero and parity rows ──► m_axis_enc
 (2 x 239 bits)                                                                 (2 x 256 bits)

 APB ◄──► mgw_regs (configuration, commit, interrupt) ◄── mgw_mon (24 counters of 48 bits)
```

## Release 1.0

This is release 1.0 of the block. It contains both builds of the decoder (soft
SABM-SR and hard iBDD), the streaming encoder, the monitor and the APB
register file, all at the top level `mgw_top`, with the register header, the
specification and the user guides in `doc/`. The frame store is built as 16
bank columns, each holding one bank of all four frame sets with its RAM
controls and its own copies of every request, and 16 lane ends beside the
lanes, which rotate each lane's words into codeword order. The two meet only
through registered crossings. The block is verified by the C reference model
and the top-level testbench, the unit testbenches, a cross-check of the model
against galois, cover points, formal proofs and planted faults. The full-size
design is synthesized in both builds, and the blocks of
[doc/layout.rst](doc/layout.rst) are laid out at both corners, each with its
routed netlist checked against its RTL. The soft frame store as a whole and
the full top level are not laid out. The figures of all these runs are in the
table of measured results below, and what is not met or not run is listed in
the known issues of [doc/verification.rst](doc/verification.rst).

## 4D demapper

The demapper `mgw_demap` turns received 4D symbols into the decoder's LLR
stream: 128 symbols of four 8-bit components a beat in, 512 six-bit LLRs (or,
in the hard build, 512 hard bits) a beat out, three frames to a group of 256
beats. Any 64-point format whose dimensions use at most eight magnitudes each
loads as a table through its own APB window, with a commit that lands at a
group start. Its 96 symbol units compute max-log LLRs by shifts and adds,
on products cut by five bits and energies cut by six. The system top `mgw_rx` joins it to `mgw_top` on one APB space, and a
system commit changes the table and the decoder's configuration at frame 0
of the same group.

```
 s_axis_sym ──► mgw_dm_in ──► 24 x mgw_dm_slice: table copy + 4 x mgw_dm_sym ──► mgw_dm_out ──► mgw_top
 (128 symbols/beat) groups,      96 symbols a cycle, cut metrics, shared minima     576 to 512     (s_axis_llr)
                    3:4 cut                                                          frames
 APB (0x1000) ◄──► mgw_dm_regs: shadow and applied table, energies, commit, counters, interrupt
```

The demapper is the first feature after release 1.0. It is built and tested
in both builds, and its closure figures and misses are in the table of
measured results and the known issues.

## Six-iteration mode

A mode bit in CTRL selects up to six iterations (N 1 to 6, window 0 to 6) on
the same lanes, frame store and slots, with the weights and thresholds of
iterations 5 and 6 in the register ITER56. A frame of the mode holds its
channel for 24 slots, so the block takes one frame every 192 cycles, two
thirds of the four-iteration rate, with an idle allowance of 96 cycles inside
a frame and a constant latency of 649 cycles. The decoder runs one mode at a
time: a start of frame of the other mode is dropped and counted while the
decoder still holds a frame, and the first one that finds it empty changes
the mode. The hard build has the mode too. The four-iteration mode stays the
reset mode, with every figure it had. The latency of 649 cycles cannot meet
the requirements' bound of 448, because a fill of 128 beats and twelve
half-iterations of 32 cycles alone take 512 cycles, and it is listed as a
miss of the mode.

## Staircase-code mode

CTRL bit 3 selects a staircase code built from the same component code, on
the same lanes, frame store and engine. The stream is a chain of blocks of
128 x 128 bits, 32 beats of four rows each, and row `r` of
`[B_{j-1}^T | B_j]` is an extended BCH(256,239) codeword, so a block carries
14,208 information bits at rate 111/128. The decoder slides a window of seven
blocks along the chain: each block's arrival starts a step of four 8-cycle
slots, and every pair of blocks is decoded four times over six steps. A
block leaves a fixed 348 cycles after its start of frame, after an egress
copy that also checks every row codeword of its pair, so a miscorrection in
its last decode is flagged. A chain breaks at an abort or when no block
starts within 40 cycles of the last one, and the decoder then flushes the
window, dropping and counting starts of frame until the flush ends. The
encoder has the mode too (ENC_CTRL bit 0), with a block store of eight RAM
macros and the same 3-cycle latency, and in `mgw_rx` the demapper cuts each
group into 12 blocks when DM_CTRL bit 4 is set. Both builds have the mode.

- SABM-SR as in "30% Reach Increase via Low-complexity Hybrid HD/SD FEC and
  Nonlinearity-tolerant 4D Modulation" (section II): marking by threshold,
  miscorrection veto inside a window of iterations, a retry with the least
  reliable bit flipped, and scaled reliabilities `w_k * mu + L`.
- Closed-form double-error location over GF(2^8) with the extended-parity
  rule, both attempts in parallel, ten-cycle lane pipeline.
- Ingress scaling by shifts and adds (at most three one bits in the scale and
  weights), four-bit stored LLRs, framing checks with an idle allowance of 16
  cycles, drop-and-count when no frame set is free.
- Two frames decoded in alternating 16-cycle slots, fixed latency of 441
  cycles from start of frame to the first information row, early stop that
  changes neither output nor latency.
- Egress with backpressure, start-of-frame flag and a status word that checks
  every row of the output.
- Streaming encoder: two information rows a beat in, two coded rows a beat
  out, row parity by constant XOR matrices, column parity in 256 states of
  17 bits, one frame every 128 cycles, a fixed latency of 3 cycles, and
  cut frames completed with zero rows so that every output frame is a
  codeword.
- APB register file with shadow configuration committed at a frame boundary,
  24 saturating 48-bit counters with snapshot (encoder frames and framing
  errors among them), and a level interrupt.
- Soft build (512 six-bit LLRs a beat) and hard build (512 bits a beat) from
  one parameter, `HARD`. The frame store is held in 384 (soft) or 128 (hard)
  RAM macros of the platform.

The specification is [doc/interface.rst](doc/interface.rst). The review of the
architecture is in [doc/design_review.rst](doc/design_review.rst), the test
plan, proofs, coverage and known issues in
[doc/verification.rst](doc/verification.rst), synthesis in
[doc/synthesis.rst](doc/synthesis.rst), layout in
[doc/layout.rst](doc/layout.rst), and the choice of default weights and
thresholds in [doc/ber.rst](doc/ber.rst).
Software uses [include/mgw_regs.h](include/mgw_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design sources, `soft.f` and `hard.f` file lists, `mgw_defs.vh` shared definitions |
| `dv/model/` | C reference model (DPI-C), channel generators and the BER program |
| `dv/tb/`, `dv/tests/` | Top-level testbench and test list |
| `dv/tb_dm/` | Testbench of the demapper and the system top (`dm_*` and `rx_*` tests) |
| `dv/unit/` | Unit testbenches for the decoder, lane, frame store, scheduler, ingress, egress, encoder, registers and the demapper's symbol unit |
| `dv/checkers/` | Bound SystemVerilog assertion checkers and cover properties |
| `dv/formal/` | SymbiYosys proofs of the bank skew, allocator, egress queue, scheduler, encoder and the demapper's gearboxes (`make formal`) |
| `dv/coverage/` | Coverage exclusions, each with its reason |
| `dv/models/`, `dv/gate/` | Simulation model of the RAM macro, gate-level reset test |
| `syn/` | Synthesis constraints, and the layout's `config.mk` and SDC in `syn/pnr/` |
| `dv/mutants/` | Planted-fault table (deliberate test bugs) |
| `tools/` | Tool-specific make include and the tools used for each step |

## Running

```
make lint test elab coverage formal mutants
```

This is the test command that continuous integration runs. `.ci/run` starts
these steps side by side, the longest first, and counts every test and every
other step once, ending with a line `N passed, N failed`. The planted faults
start once both lint builds are done, because each lint build takes about
4 GB. The other steps draw from one shared job slot a core (the folder that
`JOB_SLOTS` names), so that no more simulations, builds and proofs run at once
than the machine has cores, and the planted faults run outside the slots on
half the cores. Every job also waits until the machine has 3 GB of free
memory for each slot it takes (`JOB_SLOT_GB`), less the memory that the
frame-store bench's coverage build has reserved for its translation and its
compile, because a job started short of memory slows every other job by
paging (`scripts/memory_room.py`). Each step leaves its log in `build/ci/`.
On a clean clone with eight cores, `.ci/run` took 68 minutes at commit
37d95d3 (309 passed, 0 failed), against the aim of 30, and the coverage
step set that time. The frame-store bench's coverage build, listed as a
known failure, passed in that run. `make test` runs
every unit test and every top-level test in `dv/tests/tests.txt` side by side
and ends with a line `N passed, N failed`. Single runs are `make unit-lane`
or `make top TEST=smoke SEED=1` (add `VARIANT=hard` for the hard build).
`make coverage` runs the whole suite again in Verilator for line, branch and
cover-point coverage. `make ber` measures the decoder against floating-point
SABM-SR, and `make ber-dm` the demapper and decoder against floating-point
max-log demapping and SABM-SR on a 4D channel.

Outside continuous integration, `make synth` synthesizes the full-size
decoder and the whole demapper in both builds, one after the other
(`make synth-soft`, `make synth-hard`, `make synth-demap` and
`make synth-demap-hard` run one each, and `SYNTH_PERIOD` sets the period).
`make pnr` synthesizes and lays out every block of
[doc/layout.rst](doc/layout.rst), proves each routed netlist equal to its
RTL, and fails on any block that misses timing, routing, DRC or the proof.
`make gate`, `make gate-hard`, `make gate-demap` and `make gate-demap-hard`
run the synthesized netlists. The tools behind each step are listed in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, start of frame to first information row | constant, at most 448 cycles | 441 cycles for every frame | `make top TEST=target_latency SEED=202` |
| `s_axis_llr_tready` over 64 back-to-back frames, four iterations | never low, no drop | never low, no drop, 128 cycles a frame | `make top TEST=target_throughput SEED=201` |
| Loss of the bit-exact decoder against floating-point SABM-SR at post-FEC BER 1e-4, BI-AWGN, 500 frames a point | at most 0.2 dB | 0.027 dB (4.430 against 4.403 dB Eb/N0) | `make ber` |
| Six-iteration mode: latency, start of frame to first information row | constant (the bound of 448 cannot hold) | 649 cycles for every frame, a miss of the bound | `make top TEST=mode6_latency SEED=1202` |
| Six-iteration mode: `s_axis_llr_tready` over 64 frames 192 cycles apart, beats back to back and spread | never low, no drop | never low, no drop, every frame exact | `make top TEST=mode6_throughput SEED=1101` |
| Six-iteration mode: loss against floating-point SABM-SR with six iterations at post-FEC BER 1e-4, BI-AWGN, 500 frames a point | at most 0.2 dB | 0.031 dB (4.361 against 4.330 dB); six iterations gain 0.070 dB over four | `make ber BER_ARGS="--mode 6"` |
| Six-iteration mode through `mgw_rx` at two thirds of the symbol line rate (49 beats in 120 cycles) | no drop | 54 frames, no drop, every frame exact | `make top TEST=rx_mode6_rate SEED=985` |
| Staircase mode: latency, start of frame to first information row | constant, at most 448 cycles | 348 cycles for every block | `make top TEST=sc_targets SEED=2003` |
| Staircase mode: `s_axis_llr_tready` over 256 back-to-back blocks and 256 blocks at the line rate with gaps | never low, no drop | never low, no drop, every block exact | `make top TEST=sc_targets SEED=2003` (`SEED=2004 VARIANT=hard`) |
| Staircase mode: loss against floating-point SABM-SR on the same schedule at post-FEC BER 1e-4, BI-AWGN, 2,000 blocks a point | at most 0.2 dB | 0.014 dB (4.412 against 4.398 dB); the product code crosses at 4.430 dB, staircase iBDD at 5.029 dB | `make ber BER_ARGS="--staircase"` |
| Staircase encoder, back-to-back blocks, output ready | `s_axis_enc_tready` never low | never low after the mode's first block, 3 cycles for every beat | `make top TEST=enc_sc_throughput SEED=2101` |
| Encoder, 64 back-to-back frames, output ready | one frame every 128 cycles | 8,192 cycles, input not ready 8 cycles a frame, latency 3 cycles for every beat | `make top TEST=enc_throughput SEED=503` |
| Layout at 533 MHz, slow and fast corners, each laid-out block | no negative setup or hold slack, every net routed, no DRC violation | met in all 29 blocks of [doc/layout.rst](doc/layout.rst) by plain `make synth` and then plain `make pnr` on a clean clone (commit ad435bb, and with the same figures at d23a794), among them the hard build's whole frame store (WC setup +204.8 ps, BC hold +12.0 ps); closest figures +93.7 ps of setup at the slow corner (`mgw_sched`) and +1.4 ps of hold at the fast corner (`mgw_fbuf_lane_hard`) | `make pnr` (`make pnr-<block>`) |
| Routed netlists | equal to their RTL | all 29 proved equivalent in the same run (commit ad435bb) | `make pnr` (`make equiv-routed-<block>`) |
| Full-size synthesis at 533 MHz (1876 ps) | no failing endpoint | soft +33.7 ps netlist, +1.6 ps estimate; hard +83.0 ps, +11.8 ps (commit ad435bb) | `make synth` (`make synth-soft`, `make synth-hard`) |
| Full-size synthesis at 95% of the period (1782 ps) | no failing endpoint | soft +29.0 ps netlist, +2.3 ps estimate; hard +72.6 ps, +1.8 ps (commit d23a794) | `make synth-soft SYNTH_PERIOD=1782`, `make synth-hard SYNTH_PERIOD=1782` |
| Full-size netlists in simulation, from x, smoke, six-iteration smoke and staircase smoke | control outputs known, latency 441, 649 and 348 | met in both builds (commit d23a794) | `make gate`, `make gate-hard` |
| Whole demapper at 1876 ps | no failing endpoint | soft +89.3 ps, hard +61.9 ps (commit ad435bb); the netlists of d23a794 pass `make gate-demap` and `make gate-demap-hard` | `make synth` (`make synth-demap`, `make synth-demap-hard`) |
| Tests and proofs | every run passes, every proof closes | 302 of 302 runs pass: 292 top-level runs (173 tests with their seeds) in `dv/tests/tests.txt`, 9 unit testbenches and the model cross-check; the proof jobs of `make formal` close (commit 37d95d3, `.ci/run`) | `make test`, `make formal` |
| Line and branch coverage of `rtl/`, both builds merged | at least 90% each | 96.3% lines, 99.7% branches, 282 of 282 cover points, with the frame-store unit bench, whose coverage build is listed as a known failure because it can run out of memory (commit 37d95d3) | `make coverage` |
| Planted faults (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 215 rows: 205 killed, 114 of them by top-level tests alone, 8 proved equivalent, 2 waived, none survived (commit 37d95d3) | `make mutants` |
| Demapper frame latency, from the input beat that completes a frame's first LLR beat | constant per frame position, at most 16 cycles | 15 cycles soft, 13 hard, with `s_axis_sym_tready` never low (commit 2f2659e) | `make top TEST=dm_line_rate SEED=937` (`SEED=938 VARIANT=hard`) |
| Loss of the bit-exact demapper and decoder against floating-point max-log and SABM-SR at post-FEC BER 1e-4, 4D AWGN, 500 frames a point | at most 0.2 dB | 0.093 dB PM-8QAM, 0.074 dB ring-switched format, with the specified cut of products and energies | `make ber-dm` |
| Cells of one demapper symbol unit | at most 30,000 | 27,018 soft, 23,463 hard at most (commit d23a794) | `make synth-demap`, `make synth-demap-hard` |

Synthesis is described in [doc/synthesis.rst](doc/synthesis.rst) and layout
in [doc/layout.rst](doc/layout.rst), with every laid-out block, its size,
slacks and area. Layout takes each block from one `syn/pnr/config.mk` and SDC,
at the requirements' clock, corners and budgets. The full-size design is too
large to lay out whole, so every unit is laid out on its own, at a reduced
size where it has one, or as the sub-units that it repeats:

- The 16-lane engine as a 4-lane engine, and as one lane and each of its
  halves (`mgw_sabm`, `mgw_bdd`), in each build.
- The frame store as one bank column and one lane end of each build, whose
  16 copies meet only through registered crossings, the allocator, and one
  channel bank and one state bank of the RAM wrapper. The hard build's store
  is also laid out whole, with its 128 macros and the wires between columns
  and lane ends.
- The ingress and egress whole (the ingress in each build), and the
  scheduler, register file, monitor and encoder whole.
- The demapper as its input stage, register file and output stage (in each
  build) whole, and one slice of four symbol units in each build, one of its
  24 slices.

The soft frame store as a whole and the full-size tops (`mgw_top`, `mgw_rx`)
are not laid out. What is not met or not run is listed in the known issues of
[doc/verification.rst](doc/verification.rst).
