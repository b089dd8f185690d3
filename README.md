# Tundra-CE

Tundra-CE is a MIMO-OFDM channel-estimation engine for a four-antenna access
point. It sits between the receive FFT and the MIMO detector, takes up to four
training symbols on four receive antennas, and returns a denoised frequency
response for each of the 16 transmit-receive links, with every link's tap
count and flags and a noise variance per antenna. The algorithm is the
iterative DFT-based estimator of "An Efficient Iterative DFT-Based Channel
Estimation for MIMO-OFDM Systems on Multipath Channels" (section III), in
fixed point, with null-tone interpolation, a single-scan tap count, a
precursor window and narrowband-interference excision. The RTL is
SystemVerilog for one 320 MHz clock on ASAP7.

```
 s_axis (192 b) --> tce_ingest --raw words--> tce_mem: raw planes, 2 banks
                        ^                         |
                        +------ LS port <---------+
                        |
  tce_refill <----------+  H_LS, known flags
    | feed, 8 samples per cycle
    v
  tce_xform --8 samples per cycle, block exponent--> tce_mem: slots / estimate
    |
    +--> tce_tapdet (noise region, three-tap scan, decision, noise variance)

  tce_seq: link jobs, 8 slots, iterations, bank moves
  tce_out: estimate --> m_axis (128 b) to the detector
  tce_csr: APB4 registers, shadow and active sets, counters, interrupt
```

## Features

- 64, 128, 256 or 512 tones per packet, prefix N/4 or N/8, 1 to 4 receive
  antennas, streams and training symbols, 1 to 4 iterations.
- Training quadrants and the plus-or-minus-one cover matrix come from
  software tables. Nsym = 3 with two or three streams uses the cover's
  least-squares inverse.
- 12-bit I/Q in at one beat (two tones on four antennas) per cycle, 16-bit
  I/Q out at one beat (one tone of four links) per cycle.
- Null, erased and excised tones are interpolated, never zero-filled. The tap
  count comes from one three-tap energy scan against the largest noise tap.
- A jammed-tone detector (`GAMMA` in `CFG3`) flags narrowband interferers
  from the received power before the first iteration, and the flagged tones
  are interpolated like erased ones. The header counts them per antenna.
- Low-confidence flags (NOISE_ONLY, LONG, EXCESS, NO_TONES), a precursor
  window for timing offsets, tests for channels that run past the prefix,
  for echoes beyond it, for early taps and for noise alone against a noise
  floor taken far from tap 0, saturation and
  erasure counts.
- Malformed training aborts with a cause code and no partial estimate, with
  no recovery time. A packet with both banks full is dropped with NO_BANK.
- Double-buffered estimate memory. Register writes are shadowed and take
  effect through an apply snapshot.
- Parameters `EXCISION_EN = 0` and `NUM_BANKS = 1` give the two reduced
  builds.

The ports, registers and the exact arithmetic are in the
[Tundra-CE interface specification](doc/interface.rst). The unit structure
and the notes for placing the block in a chip are in
[Tundra-CE design](doc/design.rst), the testbench, proofs and test plan
in [Verification](doc/verification.rst), and the review findings in
[Design review](doc/design_review.rst). Software sees the block through
the register header [sw/tce_regs.h](sw/tce_regs.h).

## Running the tests

```
make ci
```

This runs the formal proofs, `lint` and `elab` side by side, then the mutants
of the units listed in the Makefile, `test` and `coverage-report`. The test
total `N passed, N failed` is followed by the coverage figures of the same
runs. `.ci/run` installs what is missing and calls exactly this command.
Other targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the default, `EXCISION_EN=0` and `NUM_BANKS=1` builds, and the C register header compiled as C99 with warnings as errors |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | model self-test, `tb_xform`, `tb_tapdet` and every case of `dv/tests/cases` on its builds, built with coverage |
| `make model` | NMSE against SNR of the model (least squares, conventional, double, bit-accurate); `MODEL_ARGS=--detector` gives the jammed-tone detector's tables instead, `MODEL_ARGS=--weak-antenna` the flag rates of an antenna that carries almost nothing, `MODEL_ARGS=--long` the tap decision on channels longer than the prefix, on clean short channels with P = 0 and P = CP, on the profiles with every tap at its mean power and on noise alone, and `MODEL_ARGS=--offset` the antenna noise variance and the cost of a timing offset |
| `make accept` | acceptance runs on the RTL (long, outside CI), failing on a missed figure, a run that differs from the bit-accurate model or one that does not complete; `ACCEPT_ARGS=--model` runs the same points on the model alone, with no build, and `ACCEPT_ARGS=--edge` runs interferers at the band edge instead, outside the acceptance points |
| `make synth` | ASAP7 synthesis and timing at 320 MHz (`UNIT=tce_xform` for the engine alone) |
| `make pnr` | the OpenROAD flow to routing for one run of the layout plan (`UNIT=...`), then `syn/report.py` |
| `make mutants` | planted-fault runs from `dv/mutants.tsv` |
| `make equiv` | eqy proofs of the mutants that no test can kill, because they are equivalent |
| `make formal` | SymbiYosys proofs of the bank state machine and its progress with the unit figures, ingest progress and bank pulses, the jammed-tone detector's scan bound, output order, transport, conversion and drain progress, sequencer progress, its noise count and its noise credit, the refill, tapdet and engine contracts of the sequencer proof, the block exponents, and the register counters and status bits, and a bounded run of the whole engine |
| `make coverage` | `make test`, then `make coverage-report` |
| `make coverage-report` | line and branch coverage of the last `make test`, 90% target, exclusions in `dv/coverage_waivers.txt` |
| `make netlist` | release checks on the whole-block netlist (long, outside CI, see below) |
| `make boundary` | paths between units on the whole-block netlist of `make synth` at the slow corner (outside CI, see "Layout") |
| `make mutants-draw`, `make mutants-draw-lines`, `make mutants-draw-groups` | the three draws that added rows to `dv/mutants.tsv` |

### CI time

CI aims at half an hour and must end well within 120 minutes on two cores.
The last full run of `.ci/run`, in a fresh clone with an empty HOME, ran 58
formal runs (57 proofs and the bounded engine run), 64 mutant rows (60
killed, M23 and M52 proved equivalent, M32 and M36 waived) and 281 test runs
(281 passed, of which 3 KNOWN, 0 failed), with 99.7% of lines (3,020 of
3,029), 99.3% of branches and 71 of 71 cover points, in about 27 minutes at
`JOBS=2`. The three KNOWN runs pass every check and are left out of the
coverage figures. The machine was routing a layout on two of its eight
cores at the same time, and the step times were not recorded. The table gives the step times of an earlier run, which
had 30 mutant rows and 223 test runs and took 14 min 43 s beside two layout
runs:

| Step | Wall time | Make target |
| --- | --- | --- |
| ccache installed from the distribution | 5 s | `.ci/run` |
| Formal proofs, lint and elaboration, two at a time | 7 min 47 s | `make ci` (first step) |
| Catching tests of the mutant table on the unchanged tree | 48 s | `make mutants` |
| 30 mutant rows, two at a time, with the eqy proof of M23 | 3 min 14 s | `make mutants` |
| Every test, built with coverage | 2 min 47 s | `make test` |
| Coverage figures of that run | 3 s | `make coverage-report` |
| Whole run | 14 min 43 s | `.ci/run` |

Outside the proofs nearly all of it is spent in Verilator builds, because
the longest test run takes about 6 s. The testbenches are compiled at `-O1`,
which is much faster than Verilator's default `-Os` on this model, and the
longest case runs no slower. A mutant's copy is built with Verilator's
output cut into pieces of about 5,000 statements, each compiled on its own
(`--output-groups 0 --output-split 5000`), so ccache compiles again only the
two or three pieces that the changed line reaches. In the run above the
rows built in 3 to 48 s (9 s in the middle), the longest being M16 and M29,
whose faults reach most of the model, and the eqy proof of M23 took 33 s.
The rows run two at a time with one job each, since verilation and linking
use one core.

### Netlist checks

Before a release, `make netlist` checks the gate-level netlist of the whole
block, outside CI, because synthesis alone takes about an hour (`make
synth`, on a machine shared with layout runs). It runs
`basic_4x4_n64` through the top-level testbench in Verilator on the netlist,
every output beat compared exactly with the model, and it leaves reset from
X in Icarus with the ASAP7 cell models, where every control output must be
known and at its reset value in every cycle. Both checks run the default
build with zero delays, so they check function and not timing, and they
need a machine with 12 GB available. How the netlist is split to fit
Verilator, the memory figures and the step times are in the verification
document ("Netlist checks").

## Measured results

Every figure names the make target that measured it. Targets are the
figures of the requirements and of the design.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, 4x4, four symbols, three iterations, sink idle, N = 64 | 1,280 cycles | met: 957 cycles with BETA = 0 (871 in the `EXCISION_EN = 0` build, which has no detector); 1,125 to 1,158 over ten channels at reset registers; 1,043 to 1,149 in the worst cases with GAMMA = 0 (every link excising in both passes, a mixed pattern, noise only, both prefixes); 1,196 in the worst cases found with the detector on (GAMMA at reset, 86 cycles of scans) | `make test` (`latency_n64`, `latency_excision`, `latency_worst_n64`, `latency_worst_detect_n64`) |
| Same, N = 512 | 9,000 cycles | met: 6,907 cycles with BETA = 0 (6,373 in the `EXCISION_EN = 0` build); 7,280 to 7,343 at reset registers; 6,761 to 6,949 in the worst cases with GAMMA = 0; 7,495 in the worst cases found with the detector on (534 cycles of scans) | `make test` (`latency_n512`, `latency_excision`, `latency_worst_n512`, `latency_worst_detect_n512`) |
| Transform engine latency, first word in to first word out | 2 N/8 + 32 | 33, 53, 86 and 151 cycles at N = 64, 128, 256 and 512 | `make test` (`tb_xform`) |
| Accuracy, RTL NMSE against the double-precision model, 0 to 30 dB, 5/8/12 taps, N = 64 and 512, 208 channels per point | within 0.5 dB | met: largest difference +0.29 dB at all 42 points | `make accept` |
| Tap count against the double-precision model, 10 dB and above | 95% | met: 99.6% (6,213 of 6,240), misses printed | `make accept` |
| Interference, 20 dB interferer on 1 to 4 tones, excision and detector at reset | at most 1 dB worse | met at all 56 points, worst +0.85 dB (N = 64, 8 taps, 5 dB, four tones); every interferer tone flagged and no other tone | `make accept` |
| Output beats against the bit-accurate model | exact | every beat of every case and of all 98 acceptance runs | `make test`, `make accept` |
| Formal proofs: bank ownership and progress with the unit figures, ingest progress, the jammed-tone detector's scan bound, output order, samples and their conversion for every exponent and `OUT_SCALE`, saturation count, transport and drain progress, sequencer progress and its noise count (N = 64, 1x1 and 2x2), the sequencer's noise credit (every size and build), refill contracts at every N in the default and `EXCISION_EN = 0` builds (job acceptance on both channels, feed gap and block order, excision gap and order), tapdet contracts (decision latency, noise order and gap, antenna step, every size), engine contract (every size), block exponents, register counters and status bits | proved, unbounded | all 57 proofs and the bounded run pass in 11 min 18 s at `JOBS=2` on a machine shared with layout runs | `make formal` |
| Engine contract of the sequencer proof (whole blocks in order with their tags, latency 2 N/8 + 32), every N, each stage and the reorder buffer against its model and the engine with the models | proved, unbounded | first word exactly 33, 53, 86 and 151 cycles after the first input word at N = 64, 128, 256 and 512 | `make formal` (`tce_xform_stages`, `tce_xform_reorder`, `tce_xform_chain_n64` to `tce_xform_chain_n512`) |
| Whole engine with its real stages, N = 64 | bounded, 64 cycles from reset, not a proof | no counterexample | `make formal` (`tce_xform_bmc`) |
| Tapdet noise queue: at most 9 inverse blocks wait for their noise result, held by the sequencer's noise credit, every size and build | proved, unbounded | pass, 3 to 4 s in each of the three builds | `make formal` (`tce_seq_credit`) |
| Largest count of inverse blocks waiting for their noise result in simulation, limit 9 | at most 9 | 4 (4x4, N = 64), 1 at N = 512 | `make test` |
| tce_xform synthesis, ASAP7, 320 MHz, slow corner | no negative slack | 330,117 cells and 26 register-file macros, worst setup slack +1,267 ps before placement | `make synth UNIT=tce_xform` |
| Whole block synthesis, ASAP7, 320 MHz, slow corner | no negative slack | 846,631 cells, 51 macros, worst setup slack +1,001.7 ps before placement, from the PROCESS bank select to the near GAMMA product of the detector's neighbour test | `make synth` |
| Layout of every run of the plan, ASAP7, 320 MHz, setup at WC and hold at BC | no negative slack, no router DRC violation, every net routed | met: all 24 runs at the current flow settings, all clean, worst setup +155.0 ps (`tce_layout_near`) and worst hold +4.6 ps (`tce_layout_sdf`), table in the Layout section | `make pnr UNIT=...` |
| Paths between units on the whole-block netlist, slow corner, no wires | on every path one half within 625 ps (30% of the period less 10% for the wire) | met: 0 of 15,190 driver and loader pairs fail, 3,295 untimed (unused inputs and constant bits); closest `o_pkt_done` into `tce_csr`, 989.3 and 618.4 ps | `make boundary` |
| Tone input with the detector, ASAP7, 320 MHz, slow corner | no negative slack | 222,518 cells, of which the detector 144,281 (94,351 and its neighbour test 49,930), worst setup slack +201.6 ps before placement, from the PROCESS bank select to the near GAMMA product | `make synth UNIT=tce_ingest` |
| `basic_4x4_n64` on the whole-block gate netlist, output beats against the bit-accurate model | exact | 268 checks passed, 0 failed, on the netlist of the current RTL | `make netlist` (top-level case) |
| Control outputs of the netlist leaving reset from X in Icarus | known and at their reset values | 2,444 checks passed, 0 failed, on the netlist of the current RTL | `make netlist` (reset check) |
| Line and branch coverage of the RTL, with exclusions | 90% | 99.7% of lines and 99.3% of branches, 71 of 71 cover points | `make coverage` |
| Planted faults (mutants) | 30, at most two waived | 64 rows, the 30 of the first draw, 12 drawn later from the detector, DETECT state, noise credit and CFG3 lines, 8 drawn per file from the sequencer, neighbour test and power sum lines, 5 of the 6 from the tests beyond the prefix in tce_tapdet (M54 left with its line), 3 of the 6 from its noise and excess tests against the far region (M59, M61 and M62 left with their lines) and 6 from its floor tests: 60 killed, 2 proved equivalent with eqy (M23, M52), 2 survived and waived (M32, M36) | `make mutants`, `make equiv` |

The latency is counted from the input TLAST handshake to the first cycle in
which header beat 0 is valid, so it includes the output's start after the bank
becomes READY and bounds the time to the last estimate word written.

The acceptance runs of `make accept` use 4x4 with four training symbols and
three iterations, CP = N/4, the standard tone map and training drawn per
point. Every other register keeps its reset value: PRECURSOR 0, LMIN 1,
OUT_SCALE 0, BETA 6.0 (0x0600), GAMMA 12, LONG_RATIO 24, SIGMA2_FLOOR 0 and the
Hadamard COVER, so only N_LOG differs from reset. The runs with and without
the interferer use the same settings. The command prints the register words
of every run, checks that they agree, and lists the tones excised per link on
the channels without an interferer at each size and SNR. On those channels
the mean is at most 0.07 per link at N = 64 and 0.73 to 0.87 at N = 512 from
0 to 10 dB, falling to 0.03 at 25 dB and 0.002 at 30 dB.

The model alone (`make model`) shows the same accuracy and tap-count
results on one link with one symbol. The synthesis slack is the flow's
estimate before placement, with no wires and no clock tree.

## Layout

The whole block synthesizes to 846,631 cells (`make synth`), far more than
one layout run can hold on a 24 GB machine. Detailed routing on ASAP7 takes
most of a run's memory, from 1.2 GB for 546 cells to 14.9 GB for 38,889
in the runs below (0.3 to 0.6 GB per 1,000 cells in those of 13,000 cells
or more, and 21.4 GB in `tce_mem`, whose 25 macros make a large die), and
its time grows with the cell count.
`make pnr UNIT=...` therefore lays out one unit, one submodule or one
layout wrapper per run. A unit of up to about 40,000 cells is laid out whole.
A larger unit is laid out as its submodules. Where a unit or a submodule
repeats one lane (eight transform or tap lanes, four antennas), a wrapper in
`syn/` drives and observes one or two lanes and ties the others to zero, so
that synthesis removes them. Every
path that remains keeps its width and its pipeline depth, and only the
repetition is cut. A submodule run uses the module's default parameters,
which are those of its instance.

Every run uses the same `syn/config.mk` and `syn/constraint.sdc`. The clock
is 3,125 ps (320 MHz) and every input and output port has a maximum delay
of 30% and a minimum delay of 5% of the period. Setup is timed at the slow
corner (WC) and hold at the fast corner (BC). There are no timing
exceptions and no multicycle paths. A wrapper is flattened in synthesis, and
the other runs keep the hierarchy. The core is sized for 30% utilization,
except in `tce_xform_reorder`, which is sized for 25%. Its eight macros with
their halos take three quarters of a core sized for 30%, and there the macro
placer finds no legal placement (first attempt at revision c8108d4).

The port delays count from the clock source until the clock tree is built.
From then on the CTS stage counts them from the clock arrival at the unit's
own sinks, input delays from the sink that the clock reaches first and
output delays from the sink that it reaches last. In the block the
registers that drive and sample a unit's ports sit on the same tree, and
counting from the source would leave out its insertion delay, which is 590
to 1,050 ps at BC at the sinks of `tce_mem`. This way the hold checks on
both sides of a port cover the whole spread of the tree. The setup checks
on ports are optimistic by up to that spread (460 ps at BC and 490 ps at WC
in `tce_mem`). Counted from the source, input setup was optimistic and output
setup pessimistic by the whole insertion delay. Macros are
placed 16 um apart, and only the 2 um next to each macro is closed to
standard cells, so the channels between macros can hold the clock buffers
of the RAM clock pins.

| Unit | Cells (`make synth UNIT=...`) | Runs of `make pnr UNIT=...`, cells | Left out of the runs |
| --- | --- | --- | --- |
| tce_ingest | 222,518, of which `tce_ingest_detect` 94,351 and its `tce_ingest_detect_near` 49,930 | `tce_ingest_ls` 28,667, `tce_layout_ingest` 38,889, `tce_layout_detect` 25,834, `tce_layout_near` 28,708 | antennas 1 to 3 of the beat rotation, gathering, saturation checks and sample powers, lanes 0 to 6 of the detector's scan front end (squares, tone powers and censor products) and of its Ptone * Nkept products, and antennas 1 to 3 of the detector's neighbour windows |
| tce_mem | 25,782 and 25 macros | `tce_mem` | nothing |
| tce_refill | 107,514 | `tce_layout_interp` 17,862, `tce_refill_excise` 33,075, `tce_refill_front` 14,892, `tce_refill_threshold` 3,907, `tce_refill_forward` 1,938, `tce_refill_jobs` 1,059, `tce_refill_reader` 546, `tce_layout_refill` 24,141 | lanes 0 to 6 of the unit's own refill feed and engine input register, and output lanes 1 to 6 of the interpolating feed's neighbour selection and ramp arithmetic |
| tce_xform | 330,117 and 26 macros | `tce_layout_sdf` 14,695 and 4 macros, `tce_layout_rotate` 20,699, `tce_layout_cross` 9,800, `tce_xform_reorder` 13,217 and 8 macros, `tce_layout_xform` 15,171 | lanes 0 to 6 of the six delay-feedback stages and of both twiddle stages, and output lanes 0 to 6 of the cross-lane butterfly |
| tce_tapdet | 78,417 | `tce_tapdet_noise` 8,024, `tce_tapdet_antenna` 7,577, `tce_layout_tapdet` 47,516 | tap lanes 0 to 5 (their squares, pair sums, inner-region sums and maxima and three-tap energies) |
| tce_seq | 26,253 | `tce_seq` | nothing |
| tce_out | 19,406 | `tce_out` | nothing |
| tce_csr | 37,708 | `tce_csr` | nothing |

The wrappers are these:

- `tce_layout_sdf` keeps lane 7 of each of the six delay-feedback stages,
  with its delay line, its W8 or -j rotation and its tag line.
- `tce_layout_rotate` keeps lane 7 of the lane twiddle and of the cross-lane
  twiddle, with its table and its three register stages. Each twiddle stage
  is eight identical lanes of four multipliers, 73,000 and 77,000 cells.
- `tce_layout_cross` drives all eight input lanes of the cross-lane
  butterfly and observes output lane 7. Its cone holds the span-8
  differences of all four lane pairs, the W8 rotations of lanes 4 to 7 (both
  constant multiplies among them), the span-4 differences into lanes 6 and
  7, the -j turn of lane 7, the span-2 difference and the conjugate, at full
  width and with every register stage. The outputs of lanes 0 to 6 are
  copies of the same adders. The whole submodule is 41,213 cells.
- `tce_layout_xform` lays out the engine's own logic on all eight lanes
  (size register, input stage, tag queue and stage bypass) from its RTL,
  with layout stand-ins in place of its four stage modules. A stand-in has
  its stage's module name and ports, samples every input bit and drives
  every output bit from a register, and `syn/config.mk` swaps it into the
  run's file list. The stages themselves are laid out by the runs above.
- `tce_layout_tapdet` keeps tap lanes 6 and 7 of the tap detector. The pair
  and neighbour sums of those lanes remain real adders, and the block
  accumulators, threshold, decision and both noise submodules are whole.
- `tce_layout_refill` keeps lane 7 of the engine feeder's data path (LS
  port, slot reads and feed) and observes lane 7 of the feed alone. The job
  queue, block order, feed scheduling, read sequencers, known flags,
  excision state and threshold are whole, so this run holds the unit's own
  logic, about 3,800 cells, which no submodule run has.
- `tce_layout_ingest` keeps antenna 0 of the tone input, and its raw plane
  reads return a constant, 1 in lane 7 of every symbol and 0 elsewhere.
  Synthesis then removes the despreading datapath, which `tce_ingest_ls`
  lays out whole, and the detector's squares and per-lane products. Lane 7
  is tied to 1 rather than 0 so that the detector's censoring test still
  compares a tone power against Psum and Nsamp, which keeps the sample
  powers and power sums of antenna 0 in the run. The beat checks, packet
  state, tone-map and training lookups, erasure record, bank records,
  least-squares read control, the detector's scan sequencer, censoring
  limits, kept sums and their GAMMA products, and the start-of-packet check
  (`tce_ingest_cover`, which is combinational and has no run of its own) are
  whole.
- `tce_layout_detect` lays out the jammed-tone detector alone with the
  samples of lane 7 and the unknown flags of all eight lanes. Lane 7 keeps
  its squares, powers, censor product, window entries, mean and local
  products and compare, and the scan sequencer, censoring limits, kept
  sums, GAMMA products, flag file and per-antenna results are whole. The
  neighbour power sums are left out, because the eight neighbours of a
  middle tone lie on the other seven lanes. A run with the samples of lanes
  3 and 7, which are neighbours of each other on both sides, keeps only one
  adder of each near sum and is 42,639 cells.
- `tce_layout_near` lays out the detector's neighbour test
  (`tce_ingest_detect_near`) with every lane of the kept stage driven. The
  window entries, the four-tone sums on either side, Pnear and Nnear, the
  GAMMA * Pnear and Ptone * Nnear products and the neighbour compare of all
  eight middle tones are whole. The tag's antenna is tied to 0, so the
  windows of antennas 1 to 3 are never written and synthesis removes them
  with the antenna select in front of the four-tone sums, which
  `tce_layout_detect` keeps for the entries of lane 7. Nkept is tied to 1,
  which turns Ptone * Nkept into Ptone, removes the eight multipliers of the
  mean test and narrows its compare to the width of Ptone. Lane 7 of that
  product and compare is in `tce_layout_detect`. The raised bits leave the
  submodule from the compares without a register, so the worst path before
  placement runs from the GAMMA * Pkept input to a raised output (+335.6 ps,
  `make synth UNIT=tce_layout_near`). The whole submodule is 49,493 cells
  (`make synth UNIT=tce_ingest_detect_near`).
- `tce_layout_interp` keeps output lanes 0 and 7 of the interpolating feed.
  Every input lane is driven, because a lane's previous and next known
  tones are picked from all lanes of the window, so the window, carried and
  first known tones, look-ahead search and wrap are whole. Lane 7 has the
  longest search for its previous known tone and lane 0 for its next one.
  The whole submodule is 48,058 cells.

`syn/report.py` prints one row per run from the flow's reports. It fails on
a missing report or section, on negative setup or hold slack at either
corner, on a router DRC violation and on an unrouted net.

These are the routed runs, each row as `syn/report.py` prints it after
`make pnr UNIT=...`. Peak memory is that of the flow's largest step and wall
time is the sum of its steps, on a machine shared with other jobs. Every
run was routed with the current `syn/config.mk` and `syn/constraint.sdc`
(port delays counted from the clock tree and macros spaced for the clock
buffers since revision c8108d4), and each laid out the present RTL of its
modules, apart from one assertion of `tce_mem` and one comment added since,
which synthesis does not see.

| `make pnr UNIT=...` | Cells | Area (um2) | Utilization | Setup WNS / TNS at WC (ps) | Hold WNS / TNS at BC (ps) | DRC | Unrouted nets | Peak memory | Wall time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tce_refill_reader` | 546 | 90 | 35.0% | 1788.3 / 0.0 | 44.2 / 0.0 | 0 | 0 | 1.2 GB | 4 min |
| `tce_refill_jobs` | 1,059 | 193 | 35.6% | 1682.7 / 0.0 | 50.8 / 0.0 | 0 | 0 | 1.3 GB | 5 min |
| `tce_refill_threshold` | 3,907 | 520 | 31.3% | 975.4 / 0.0 | 50.4 / 0.0 | 0 | 0 | 2.0 GB | 11 min |
| `tce_refill_forward` | 1,938 | 469 | 35.6% | 1548.2 / 0.0 | 29.2 / 0.0 | 0 | 0 | 1.7 GB | 9 min |
| `tce_mem` | 25,856 and 25 macros | 63,150 | 31.4% | 1044.1 / 0.0 | 12.6 / 0.0 | 0 | 0 | 21.4 GB | 130 min |
| `tce_layout_cross` | 9,800 | 1,424 | 31.7% | 1190.5 / 0.0 | 27.2 / 0.0 | 0 | 0 | 3.7 GB | 38 min |
| `tce_layout_sdf` | 14,695 and 4 macros | 2,586 | 31.8% | 1084.0 / 0.0 | 4.6 / 0.0 | 0 | 0 | 5.9 GB | 61 min |
| `tce_tapdet_antenna` | 7,577 | 931 | 31.3% | 994.2 / 0.0 | 34.4 / 0.0 | 0 | 0 | 6.0 GB | 38 min |
| `tce_tapdet_noise` | 8,024 | 1,125 | 31.2% | 1244.0 / 0.0 | 42.3 / 0.0 | 0 | 0 | 3.3 GB | 35 min |
| `tce_xform_reorder` | 13,217 and 8 macros | 3,996 | 26.3% | 841.4 / 0.0 | 15.7 / 0.0 | 0 | 0 | 7.9 GB | 71 min |
| `tce_layout_tapdet` | 47,516 | 6,260 | 30.6% | 316.5 / 0.0 | 27.1 / 0.0 | 0 | 0 | 13.5 GB | 67 min |
| `tce_seq` | 26,253 | 3,610 | 32.2% | 434.7 / 0.0 | 48.3 / 0.0 | 0 | 0 | 9.5 GB | 71 min |
| `tce_layout_refill` | 24,141 | 3,475 | 31.1% | 762.0 / 0.0 | 26.9 / 0.0 | 0 | 0 | 8.0 GB | 55 min |
| `tce_layout_near` | 28,708 | 3,995 | 30.9% | 155.0 / 0.0 | 29.7 / 0.0 | 0 | 0 | 9.4 GB | 62 min |
| `tce_layout_ingest` | 38,889 | 5,266 | 32.1% | 356.2 / 0.0 | 29.7 / 0.0 | 0 | 0 | 14.9 GB | 79 min |
| `tce_layout_detect` | 25,834 | 3,424 | 30.7% | 822.6 / 0.0 | 23.0 / 0.0 | 0 | 0 | 9.1 GB | 49 min |
| `tce_ingest_ls` | 28,667 | 3,355 | 30.7% | 563.4 / 0.0 | 31.2 / 0.0 | 0 | 0 | 9.7 GB | 55 min |
| `tce_layout_interp` | 17,862 | 2,617 | 31.2% | 1392.6 / 0.0 | 29.2 / 0.0 | 0 | 0 | 6.5 GB | 31 min |
| `tce_refill_front` | 14,892 | 2,258 | 32.2% | 1859.7 / 0.0 | 33.9 / 0.0 | 0 | 0 | 6.2 GB | 34 min |
| `tce_layout_rotate` | 20,699 | 2,563 | 30.4% | 1231.2 / 0.0 | 29.7 / 0.0 | 0 | 0 | 7.3 GB | 30 min |
| `tce_layout_xform` | 15,171 | 4,040 | 32.6% | 1593.7 / 0.0 | 23.5 / 0.0 | 0 | 0 | 8.4 GB | 104 min |
| `tce_csr` | 37,575 | 5,700 | 32.4% | 878.3 / 0.0 | 44.5 / 0.0 | 0 | 0 | 13.4 GB | 94 min |
| `tce_out` | 19,406 | 2,691 | 33.8% | 1058.1 / 0.0 | 39.2 / 0.0 | 0 | 0 | 7.2 GB | 43 min |
| `tce_refill_excise` | 33,075 | 4,146 | 30.6% | 1224.0 / 0.0 | 43.0 / 0.0 | 0 | 0 | 10.0 GB | 45 min |

The `tce_mem` row is its second attempt, at eight threads in detailed
routing. That step was stopped once and taken up again from global
routing, and its wall time counts the last run. The first attempt, before
revision c8108d4, failed hold repair in clock tree synthesis (known
issues).

The port reference of revision c8108d4 moved the slack of every path that
starts or ends at a port, and cost `tce_layout_sdf` 9 ps of hold slack at
BC. The macro spacing of that revision changes the floorplans of `tce_layout_sdf`
and `tce_xform_reorder` and no other run. The later change of
`syn/config.mk` (the utilization of `tce_xform_reorder`) reaches that run
alone.

The hold repair margin of `syn/config.mk` (20 ps) came in after the first
run of `tce_layout_sdf`, which routed with no DRC violation and +1,098.8 ps
of setup slack but left one hold path from a delay line's write counter to
its register-file macro at -3.8 ps at BC. Every run in the table has the
margin.

What `make pnr` does not cover:

- The lanes that the wrappers tie off: lanes 0 to 6 of the engine's
  delay-feedback and twiddle stages, output lanes 0 to 6 of the cross-lane
  butterfly, antennas 1 to 3 of the tone input's beat path, lanes 0 to 6 of
  the detector's scan front end, tap lanes 0 to 5 of the tap detector, output lanes 1
  to 6 of the interpolating feed, and lanes 0 to 6 of the feeder's own
  refill feed and engine input register. Each is a copy of a lane that is
  laid out.
- Two parts of the jammed-tone detector's neighbour test. The windows of
  antennas 1 to 3 and the Ptone * Nkept products of lanes 0 to 6 are copies
  of what `tce_layout_near` and `tce_layout_detect` lay out. The path from
  the neighbour compare into the detector's rows is timed in two pieces.
  `tce_layout_near` times the compare up to its raised outputs against the
  port delays of `syn/constraint.sdc`, and `tce_layout_detect`, where Pnear
  is zero, times the rows from the raised bits on. The whole-block
  synthesis times the whole path for setup without wires.
- Paths that cross a stage port of `tce_xform` as one path. The engine's
  own logic is timed up to and from the stand-in registers at the stage
  ports, and each stage against the port delays of `syn/constraint.sdc`.
  The reorder buffer's block start and busy outputs are combinational in the
  RTL but registers in its stand-in, so the tag queue's pop and the engine's
  idle output are timed from a register.
- The wires between units and hold across a unit boundary. Every unit is
  laid out alone against the port delays of `syn/constraint.sdc`, and
  `make boundary` (below) shows that on every path between two units one
  half fits in the other unit's port budget. That check times the
  synthesized netlist for setup without wires, so the wire between two
  units is covered only by its allowance of a tenth of the period, and no
  run times hold from one unit's register into another's.
- The whole block as one floorplan, with its macro placement, power grid and
  clock tree.

`make boundary` checks the paths between units on the whole-block netlist
of `make synth`, outside CI. A unit run lets the logic on each side of a
port take 70% of the period, so the two halves of a path between units
could add up to 140%. The unit runs add up to a timed block when, on every
path between two units, one half fits in the other unit's port budget (30%)
with a tenth of the period left for the wire. A pair of a driving and a
loading unit therefore fails when both halves exceed 625 ps.

The check times the netlist at the slow corner with `syn/constraint.sdc`
and no wires. It splits the worst path through each net between two units
at the unit pins, rising and falling edges apart. The driving half runs
from the clock edge to the output pin of the driving unit, and the loading
half from the input pin of the loading unit to the capture point, setup
included. Where a net passes through the gates of `tce_top` itself (the
PROCESS bank select and the engine write enables), those gates count
against the wire allowance. A net with no timed path (a constant bit or an
input that the loading unit does not use) is listed as untimed. Every pair
is written to `build/boundary/tce_top.rpt`.
`make boundary UNIT=tce_refill` checks the submodules of a unit in the
same way.

| `make boundary` | Nets | Driver and loader pairs | Passed | Failed | Untimed | Run time, memory |
| --- | --- | --- | --- | --- | --- | --- |
| `tce_top` | 10,359 | 15,190 | 11,895 | 0 | 3,295 (3,284 unused inputs, 11 constant bits) | 2 min, 2.9 GB |

The closest pair is `o_pkt_done` of `tce_out` into `tce_csr`, with a
driving half of 989.3 ps that starts at the `i_m_axis_tready` input port
and a loading half of 618.4 ps.

## Known issues

Each item is a missed target, a failing test kept in the suite, a feature
or check not yet built, or a known weakness, with its reason.

- `tce_mem` peaks at 21.4 GB in detailed routing (`make pnr UNIT=tce_mem`),
  so it must run alone on a 24 GB machine. Its first attempt failed hold
  repair (Design review, P1), and the register tree of the second, wider
  than in the first, is left as it is (Tundra-CE design, "Clock tree at the
  macros").
- Setup on a unit's ports is optimistic by up to the spread of its clock
  tree (490 ps at WC in `tce_mem`, `make pnr UNIT=tce_mem`), because input
  delays count from the earliest sink and output delays from the latest. A
  neighbouring register late in the tree that drives an input, or early in
  it that samples an output, would see less setup slack than the run
  reports, and `make boundary` bounds such paths at synthesis only.
- The jammed-tone detector takes 144,281 of the 222,518 cells of
  `tce_ingest` (`make synth UNIT=tce_ingest`), about a sixth of the whole
  block's 846,631 (`make synth`), mostly in the 64 squares and
  the per-tone products of its scan front end, because the scans take one
  raw read of all four planes per cycle (Tundra-CE design, "Jammed-tone
  detector").
- Paths between units are not laid out end to end, because the whole block
  is never laid out as one. `make boundary` finds no pair of units whose
  halves both exceed their port budget, but it covers the wire only by its
  allowance and times no hold across a boundary.
- An interferer on the edge tones of the used band costs more than 1 dB
  even when every jammed tone is flagged (+6.93 dB at N = 64 and +1.46 dB
  at N = 512, both at 30 dB, `make accept ACCEPT_ARGS=--edge`), because
  flagged edge tones are estimated from one side. No acceptance point
  places an interferer there (Verification, "Band-edge interferers").
- `make accept ACCEPT_ARGS="--model --quick"` fails, with the interference
  figure missed at 3 of 56 points (worst +1.30 dB), because at 32 channels
  per point one draw of an interferer tone at the band edge outweighs the
  rest. The figure is met on the mean over 208 channels (Verification,
  "Results" of the acceptance runs).
- An antenna that carries almost nothing raises tones, and the shared flags
  take them from the other antennas (5.3% of such antennas at N = 64 and
  13.4% at N = 512, `make model MODEL_ARGS="--weak-antenna --channels
  2000"`), because its censored mean is tiny and the proposed floor on it
  was not tried. `detect_weak_antenna` and `detect_weak_antenna_one_bank`
  run such an antenna raising a tone at N = 64 and 512 (Verification,
  "Limits of the detector").
- The detector flags 2 to 8 tones of the main lobe of a clean channel of 12
  or more equal taps at N = 64, or 32 or more at N = 512, and loses its
  estimate (`make model MODEL_ARGS=--detector`), because the lobe is wider
  than the neighbour test allows. `GAMMA` = 0 avoids it (Verification,
  "Limits of the detector").
- A tone with no kept neighbour four to seven tones away is never flagged,
  because its neighbour mean is empty, so a map that uses every eighth tone
  turns the detector off and an erased neighbour can hide a jammed tone.
  Such tones are left to the excision pass (Design review, E6).
- On clean channels at N = 512 and 0 to 10 dB, 0.73 to 0.87 tones per link
  are excised at the reset `BETA` (`make accept`), because noise alone
  trips the threshold there, and each excision costs the link a restart.
- On the standard tone maps a Rayleigh link in a deep fade at low SNR still
  falls to NOISE_ONLY with L = Lmin: 13% to 37% of the links of the 5- to
  12-tap profiles at 0 dB, up to 10% at 5 dB and up to 1.2% at 10 dB, at
  every N and both prefixes with P = 0 or CP (`make model MODEL_ARGS="--long
  --channels 160"`). With every tap at its mean power, at most 3.8% of the
  links do at 0 dB and none at 5 dB. The first N/16 taps of such a link
  stand no higher above the last N/16 than those of noise alone, which the
  held values and ramps across a wide null band raise on both sides of tap 0
  (Design review, D17 and D23).
- `weak_channel_decision` and `weak_channel_decision_no_excision` fail on
  two links of their 12-tap packets at 0 dB, which fall to NOISE_ONLY with
  L = Lmin (link 6 of packet 5 at N = 64 with P = 16, and link 12 of packet
  11 at N = 512 with P = 128), because the noise test allows the first N/16
  taps twice the floor above the last N/16 and these weak links fall inside
  that allowance (Verification, "Test cases").
- `noise_alone_decision` fails on link 5 of packet 0 (N = 64, CP = 16, P = 0),
  which ends with L = 6 and no flag instead of NOISE_ONLY, because noise
  alone can exceed the noise test's allowance of twice the floor for the
  first N/16 taps, and the scan then decides (Verification, "Test cases").
- Noise alone does not fall to NOISE_ONLY on every link at N = 64. With CP =
  N/8 and P = 0, 2 of 400 links of noise at 200 LSB rms (and 3 of 400 at 64
  LSB rms) come out EXCESS with L = CP, because the held values of the guard
  band can put more power in the tail than twice the 8 taps inside. With CP
  = N/4 and P = CP the excess test clamps one link of 400 (`make model
  MODEL_ARGS="--long --channels 400"`). At N = 512 every link falls to
  NOISE_ONLY.
- Noise alone on a map that uses half of the band (tones 1 to N/4 - 1 and
  3N/4 to N - 1) often exceeds the noise test's allowance for the first
  N/16 taps and ends unflagged, on 26 of 160 links at N = 64 with P = 0 and
  63 of 160 at N = 512 with P = 3 (bit-accurate model, 200 LSB rms), and on
  20% to 38% in double precision at every N. On a comb map that uses every
  third tone, noise alone reaches NOISE_ONLY on at most a third of the links
  and clean channels are flagged LONG on up to every link, for a cause not
  yet worked out. The RTL is final for this release (Design review, D28).
- A channel that reaches into the late region leaves neither floor region to
  noise, so it is clamped with L = CP on part of its links and falls to
  NOISE_ONLY with L = Lmin on most of the rest. With P = 0, 48 equal taps at
  N = 64 and CP = 16 are clamped on 50% to 58% of the links and 56 equal
  taps fall to NOISE_ONLY on 99%, and at N = 512 on a band map 384 equal
  taps are clamped on 45% to 74% and 448 fall to NOISE_ONLY on every link,
  at 10 and 30 dB. A channel whose taps past the prefix hold a third of its
  power passes every rule on 1% to 2% of the links at 10 dB, and a late
  cluster as strong as the main tap falls to NOISE_ONLY on 68% to 78% of
  the links at 0 dB (`make model MODEL_ARGS="--long --channels 160"`,
  Design review, D15 and D22).
- A short cluster that crosses tap 11N/16 raises both floor regions, so
  the inner region counts as flat and a cluster tap sets Emax, and a link
  with more power past the prefix than inside falls to NOISE_ONLY or ends
  unflagged. With Rayleigh taps at 0 to 3 and 8 taps of the same total
  power at 40 to 47 (N = 64, CP = 16, P = 0, 30 dB), 100 of 160 links hold
  more power past the prefix than inside, and 79 of them are not clamped
  (69 NOISE_ONLY with L = 1), with a median NMSE of -0.4 dB against -3.3 dB
  on the clamped links. A cluster of N/8 taps from 5N/8 is left unclamped
  on 68 of 95, 45 of 87 and 36 of 96 such links at N = 128, 256 and 512
  (bit-accurate model, which no make target repeats). The RTL is final for
  this release (Design review, D26).
- A strong tap wrapped to the end of the response with P = 0 sets Emax above
  every E3, so the scan has no hit, and unless the tail holds more than half
  as much power above the floor as the taps inside, the link falls to
  NOISE_ONLY. With two Rayleigh taps of equal mean power at taps -1 and 0
  that is 9% to 25% of the links at N = 64 and 512, at 10 and 30 dB (`make
  model MODEL_ARGS="--long --channels 160"`). A precursor window covers such
  a tap, and with P = CP at N = 64 at most 9% of the links fall to
  NOISE_ONLY (Design review, D19 and D25).
- A single path at taps CP - 3 to CP - 1 makes the hit CP, so the link is
  flagged LONG with L = CP although the channel fits the prefix, and noise
  alone with very few known tones (one tone, or 16 contiguous tones at N =
  64) is not flagged (Design review, D20 and D21).
- At N = 64 with CP = N/8, clean 8- and 12-tap profiles are mostly flagged
  LONG at 20 and 30 dB (74% and 100% at 30 dB, `make model
  MODEL_ARGS="--long --channels 160"`), because their taps or the
  interpolation leakage run past 8 taps. The rules before the tests beyond
  the prefix did the same.
- Rule 7 flags clean channels shorter than the prefix LONG at high SNR,
  because the estimate's own leakage from the null tones makes the hit CP.
  The 5-tap profile at N = 64, CP = N/8 and P = 0 is flagged on 9 of 160
  links at 30 dB, 67 at 40 dB and 115 at 50 dB (bit-accurate model, which no
  make target repeats). The flagged links lose no accuracy, the
  requirements' SNR range ends at 30 dB, and the RTL is final for this
  release (Design review, D27).
- A channel that lies wholly in the precursor window (a timing offset of up
  to P taps early) is kept by the window, but the scan looks at taps 0 to
  CP - 1 only. With every tone used it falls to NOISE_ONLY with L = Lmin on
  nearly every link (`make model MODEL_ARGS="--offset --channels 160"`, d =
  -3), and on the standard map 3 taps at -8 to -6 with P = CP = 16 do on 31%
  of the links at 10 dB (`make model MODEL_ARGS="--long --channels 160"`).
- A channel a few taps early within the precursor window puts its first
  taps among the last N/16, so at low SNR the first N/16 taps no longer
  stand above them and rule 3 takes the link for noise. The 12-tap profile
  2 samples early with N = 64, CP = 16 and P = 4 falls to NOISE_ONLY with
  L = 1 on 33.4% of the links at 5 dB and 2.9% at 10 dB, against 2.2% at 5
  dB with no offset (model runs, which no make target repeats). The RTL is
  final for this release (Design review, D29).
- A channel that starts 5 taps late on the standard map at N = 64 and 30
  dB reaches only about -16 dB NMSE against -39 dB at d = 0 (`make model
  MODEL_ARGS="--offset --channels 160"`), because the interpolation across
  the null tones does not follow its phase. The double-precision model
  loses the same.
- The tap count of the RTL and of the double-precision model disagree on 5
  to 14 of about 100 links at 40 to 50 dB with P > 0 at N = 512, because
  the fixed-point floor of the taps sets Emax there (Design review, D8).
  The acceptance points stop at 30 dB with P = 0.
- The bit-accurate model loses 0.4 to 0.6 dB against double precision at N =
  128 and 256 with 5 taps at 30 dB and P = 0 (`make model MODEL_ARGS="--long
  --channels 160"`), and 0.8 dB at N = 512 with one symbol on a random map
  that uses 95% of the tones (a probe of the model, which no make target
  repeats). Both lie outside the acceptance points, which are met at N = 64
  and 512 on the standard map.
- The bank chain proof (`tce_bank_chain`, `make formal`) carries the unit
  figures for two banks and the sequencer proof's largest configuration
  only (N = 64, 2x2, two iterations, PROCESS within 9,040 cycles), because
  the sequencer proof covers no larger one. For larger configurations and
  the `NUM_BANKS = 1` build the chain is argued, not proved.
- The sequencer proofs cover N = 64, 1x1 and 2x2, one or two iterations and
  two banks, and the output proofs N = 64 and two banks (`make formal`),
  because they are run at small sizes. Larger N, more links, three or four
  iterations and the `NUM_BANKS = 1` build are covered by simulation alone,
  with the same properties as concurrent SVA.
- The window in which the sequencer harness must answer a request (513
  cycles at N = 512, 481 in the `EXCISION_EN = 0` build) is argued from the
  unit contracts and not proved with the real units, because the proof
  replaces them. `a_answer_window` checks it in every simulation case
  (Verification, "Sequencer").
- The real engine stages and the engine's own logic run together only in
  the bounded run (`tce_xform_bmc`, N = 64, 64 cycles, `make formal`),
  because the engine contract is proved with each stage replaced by the
  model that its own proof checks it against.
- The noise credit in `tce_seq` counts an inverse job from its offer,
  because an offered job cannot be withdrawn, so it holds jobs back in
  ordinary 4x4 packets at N = 64 (75 cycles in `noise_credit_n64`, `make
  test`), although tapdet never had more than 4 blocks waiting in any run.
  No held job that leaves the engine input idle was found, in
  `noise_credit_engine_idle` or in 728 single packets of a search, so what
  such a hold would cost in latency is unmeasured (Verification, "Unit
  contracts").
- Mutants M32 and M36 of the jammed-tone detector survive every test and
  are waived, the only two waivers the table allows, because their eqy
  proofs left one partition each undecided (`make mutants`). Both only add
  writes of GAMMA Pkept that the second scan never reads (Verification,
  "Planted faults").
- With one planted fault of the tapdet noise queue, `yosys-smtbmc` names
  the failed assertion and then crashes while writing the induction trace,
  with Yices and with Bitwuzla. The run ends as an error, so `make formal`
  still fails, but a fault of the tool leaves no trace to debug from.
- The exponents that the sequencer and refill only carry between units are
  checked by assertions in simulation only, because the block exponent
  proofs cover the units that form each exponent (Verification, "Block
  exponents").
- The 32-bit counters reach 2^32 - 1 only in the `tce_csr_counters` proof
  (`make formal`), because no simulation can make 2^32 events and the
  testbench cannot preload a counter.
- The case generator lets a finished packet leave the model only at the
  next `waitout` and bounds its real departure by the packet's own beat
  count, because the interface specification sets no other lower bound on
  the time from a packet's last input beat to its TLAST handshake. It
  therefore refuses some steps while the oldest packet may have left, and
  `release_claim_one_bank` passes only because the block processes its
  packet E for longer than the 38 edges that its register writes give the
  sink (Verification, "How the pieces fit").
- No case reaches the scoreboard's match of an optional packet that left
  whole before its reset, because the generator refuses such a reset, and
  no case triggers its failure for a required packet still missing at a
  reset.
- A start of packet held valid through a reset (`reset_held_start`) always
  starts a packet at the reset configuration, whose tone map is empty, so
  its samples show only in the header's saturated and erased counts. No
  case holds a beat through a reset that also meets an APB access, because
  the generator and the testbench refuse the combination (Verification,
  "Statements without a test").
- No case resets the block while the output presents a beat, because the
  generator refuses a reset while a packet may be leaving and no command
  holds the sink on a chosen beat. An output handshake on the first reset
  edge, and TLAST going low at a reset that meets a presented TLAST beat,
  are therefore untested (Verification, "Statements without a test").
- At an `IDLE_LIMIT` of 1 no clear can complete two edges before the abort
  (`idle_abort_edges`), because a write tied to the last beat's edge holds
  that beat back one cycle, which ends the packet early. Every other event
  of the event timing table is read on its own edge and the edges either
  side, and cleared there where it sets a counter or status bit
  (Verification, "Test cases").
- Some unit outputs follow the unit's own inputs through logic, so a path
  through them has logic in two units and no register at either boundary
  (`o_release` and `o_pkt_done` of `tce_out` from `i_m_axis_tready`, the
  claim, abort and cause outputs of `tce_ingest` from the bank states,
  the job ready outputs of `tce_refill`, `o_idle` of `tce_xform`). A
  register there would move event timing that the interface specification
  gives, so these paths are bounded by `make boundary` at synthesis only.
