# Murray-MFB

Murray-MFB is a streaming matched-filter bank for real-time fast-transient search. It sits after the dedisperser in a
survey telescope's search chip, takes blocks of dedispersed samples for every beam and DM trial, and returns a sorted
candidate list per beam and block period to a memory ring, with the brightest candidates repeated as voltage-capture
triggers on a stream. Beside the bank, this repository holds two companion blocks. The FDMT front end (`mfb_fdmt`)
dedisperses each beam's filterbank spectra and sends the bank's input stream, so its output port connects straight to
the bank's input. The voltage ring-buffer controller (`mfb_vrb`) keeps the last frames of every beam's channelized
voltages in external memory and dumps the stretch around a dispersed pulse when the bank's trigger arrives. The three
blocks share the clock, the reset, the RAM wrappers, the builds and the house style, and each has its own top, file
lists and interface specification.

## Matched-filter bank

```
 s_axis ─> ingest ─> dec ─> norm ─> fir ─> sel ─> peak ─> time ─> clus ─> topk ─> coin ─> out ─> m_axi_ring
             │               ▲       ▲              ▲       ▲                               ├──> m_axis_trig
             └─ header ─> ctx ┴───────┴──────────────┴───────┘                               └──> irq
                           │        (per-series state banks)                   regs <── s_axil
                      m_axi_ctx
```

Each series block is decimated into octave levels by pairwise sums, every level is renormalized by its own robust
baseline and sigma (median and MAD from a 32-input odd-even merge sorter), and a bank of Gaussian and scattered
templates runs over every level sample. Local maxima of the best template output above threshold become candidates,
time-stamped from the block headers to a sixteenth of a raw sample. The scattering estimate of a candidate comes from
the vertex values of every template around the peak, and each cluster keeps the best-bounded tau estimate of its
members. Candidates are clustered friends-of-friends across trial, time and level, with clusters near a block end
carried into the next block set through per-trial records of their members, and sorted by a bitonic top-K. A
cross-beam coincidence stage then compares each beam's kept list with the lists of the other active beams and flags,
or removes, the records seen in too many beams at the same time and DM trials, which is how terrestrial interference
shows. Its mode is off after reset, and the bank then behaves exactly as it did without it. The
per-series state (filter history, statistics, peak look-back, expected index) lives in external memory and is
fetched and written back around every series block.

### Features

- 64-bit AXI4-Stream input with a header beat per series block, backpressure from a flop, and checks of beam, trial,
  block length and sample-index continuity (gaps are counted, flagged and clear the series' history).
- Per-series context (filter history, statistics, peak look-back, expected index) in external memory over a 128-bit
  AXI4 master, double-buffered, with read-after-write order kept when a series returns before its writeback lands,
  and a CRC check word that turns a torn or partly lost record into a seed block.
- Octave decimation by pairwise sums with a slot scheduler that interleaves the levels, one level sample a clock.
- Robust renormalization of every level by median and MAD from a 32-input odd-even merge sorter, with exponential
  smoothing, k-sigma clipping and seeding on a series' first block.
- A bank of Gaussian and scattered templates (8 of 32 taps, or 4 of 16 in the small build) loaded at run time, with two
  coefficient and threshold banks that swap only at a block-set boundary.
- Argmax over templates, local maxima above threshold, parabolic interpolation of S/N and time to a sixteenth of a
  raw sample, and a tau estimate refined to an eighth of an octave.
- A saturation flag in every candidate record and trigger whose peak's filter windows held a normalized sample at the
  normalizer's 128-sigma rail, which first happens at a reported S/N of about 125.
- Exact time of arrival from the block headers, never from counting clocks.
- Friends-of-friends clustering across trial, time and level, with clusters near a block end carried into the next
  block set, and a bitonic top-K per beam and block set that counts the rest.
- Cross-beam coincidence on the kept lists, which flags or removes the records seen in too many beams at once and can
  veto their triggers (off after reset, when the bank behaves as without it).
- Candidate lists to a memory ring with head and tail pointers and an interrupt, triggers on a 64-bit AXI4-Stream,
  and a full ring or stalled stream that drops and counts, never hangs.
- AXI4-Lite registers with counters, shadow banks, a register header (`sw/mfb_regs.h`), and a drain and flush on
  disable.

### Builds

| size | large | small |
| --- | --- | --- |
| beams, trials per beam | 8, 1,024 | 2, 16 |
| block length | 1,024 | 256 |
| levels | 6 | 4 |
| templates, taps | 8, 32 | 4, 16 |
| kept clusters per list | 16 | 4 |

The build is chosen by the file list: `rtl/mfb_large.f` or `rtl/mfb_small.f`.

## FDMT front end

```
 s_axis_spec ─> in ─ channels ─> tree ─ rows ─> turn ─> m_axi aw/w/b
                 │     (init, K merge levels)    │
                 └─ new spectra ─┐      written-through, restarts, lost tiles
                                 ▼               ▼
                                sum <─────────────── m_axi ar/r
                                 │
                                 └─ samples ─> out ─> m_axis (to the bank's s_axis)

 s_axil <──> regs ── configuration, plan and mask windows, counters ──> irq
```

Spectra of 8-bit channels arrive on a 64-bit stream that never stalls, one spectrum per beam and sample index. The
input unit frames them, keeps each beam's index continuity, replaces masked channels by a fill value and holds whole
spectra in a FIFO. Stage 1 runs the initialization and the first K merge levels of the fast dispersion measure
transform as the spectra arrive, one row a clock per level, and the corner turn writes the resulting sub-band rows in
tiles of eight spectra to rings in external memory. Once every write that a block needs has had its response, stage 2
reads one row window per sub-band into its caches and sums the sub-bands for every trial, one output sample a clock,
which leaves in the bank's input format with the bank's first-block flag after a restart. The plan that maps trials
to rows follows from the band edges. Software computes it (`sw/mfb_fdmt_plan.c`) and loads it through a register
window. The specification is the FDMT section of `doc/interface.rst`, and the design notes are `doc/fdmt_design.rst`.

### Features

- 64-bit spectrum stream that never stalls, with the bank's framing rules, per-beam continuity and restarts (gap,
  restart flag, enable, input overflow), and a FIFO that absorbs one index's spectra of every beam back to back.
- Two channel-mask banks with a fill value, swapped at the next block boundary, where the straddling block is
  dropped and counted.
- Stage 1 on chip with exact 16-bit rows, one row a clock per merge level, with plan errors counted and read as
  zero.
- Row rings of 4T samples per beam in external memory over one AXI4 master, written in beats of eight spectra with
  partial strobes after a restart, a written-through index per beam, and reads that never pass it.
- Stage 2 with a double-buffered window cache per sub-band, block sets oldest first, a ring guard that drops an
  overtaken block set instead of sending overwritten data, and output scaling with saturation.
- AXI4-Lite registers with idle-only configuration, a plan window with range checks, an enable refused for a plan that
  does not fit, counters for every drop cause, an interrupt and a register header (`sw/mfb_fdmt_regs.h`).

### Builds

| size | large | small |
| --- | --- | --- |
| beams, channels | 8, 1,024 | 2, 64 |
| trials, block length | 1,024, 1,024 | 16, 256 |
| merge levels on chip, sub-bands | 4, 64 of 16 channels | 3, 8 of 8 channels |
| samples per row ring | 4,096 | 1,024 |
| window cache per sub-band | 144 beats | 40 beats |

The build is chosen by the file list: `rtl/mfb_fdmt_large.f` or `rtl/mfb_fdmt_small.f`. The supported bands run from
a bottom at half the top frequency to one at 0.99 of it.

## Voltage ring-buffer controller

```
 s_axis_volt ─> in ─> wr ─────────────> m_axi aw/w/b
                 │     │
                 └─────┴─ frame state (newest, start, restarts, landed) ─┐
                                                                        ▼
 s_axis_trig ─> trig ── windows ──────> rd <─> m_axi ar/r
                 ▲                      │
          delay table                   └── items ─> dump ─> m_axis_dump
                 │
 s_axil <──> regs ── configuration, status, counters ──> irq
```

Voltage packets of one channel of one beam arrive on a 128-bit stream, pass a store-and-forward FIFO and are written
to a ring of 2^F frames per beam, each packet's data burst followed by a tag burst once the data has landed. Each
trigger of the bank (the same two-beat words it sends) becomes one dump: the window arithmetic turns its time of
arrival, level and DM trial into one frame range per channel, one channel a clock, with a dispersion delay table
written by software, and the reader reads every packet of every window and reports it valid, expired, missing, not
written or a read error. The read rules, model-checked in Murphi (`doc/vrb_model.rst`), make a valid packet hold
exactly the voltages of its frame in its generation, even when the writer reuses the slot during the read or the
source restarts its count. The specification is `doc/vrb_interface.rst` and the design notes `doc/vrb_design.rst`.

### Features

- 128-bit voltage stream that never stalls, with framing checks (short, long, misaligned, beam or channel outside the
  build), per-beam frame tracking with two open frames, late packets, gaps and restarts, and whole-packet drops when
  the FIFO lacks room.
- Ring of 2^F frames per beam in external memory over an AXI4 master, a tag per packet with the epoch and the beam's
  restart count, and enough writes in flight for full input rate at 100 cycles of write latency.
- Trigger queue that holds the bank's stream back when full, and window arithmetic from registered partial products
  (reference sample, per-channel dispersion delay, pulse width at the trigger's level, PRE and POST, a cut at the
  build's most packets per channel).
- Dump reader with reads for several packets in flight, room reserved for every read so that the R channel is never
  stalled, a wait for frames not yet landed with a per-dump limit, and a recheck at the last data beat.
- 128-bit dump stream with header, packet, data and trailer beats, the count of packets in each state and a sequence
  number.
- AXI4-Lite registers with writes refused while a dump or the drain could see them change, saturating counters, an
  interrupt and a register header (`sw/mfb_vrb_regs.h`).

### Builds

| size | large | small |
| --- | --- | --- |
| beams, channels | 8, 1,024 | 2, 16 |
| voltage samples per packet, data beats per packet | 64, 16 | 16, 4 |
| trigger queue | 16 | 4 |
| most packets per channel in one dump | 32 | 8 |
| packets read ahead | 8 | 4 |

The build is chosen by the file list: `rtl/mfb_vrb_large.f` or `rtl/mfb_vrb_small.f`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, include files, file lists, simulation models of the RAM macros (`rtl/macros`) |
| `dv/` | reference model, testbenches, bound checkers, cover points, formal jobs, Murphi models, mutants |
| `doc/` | interface specification, design notes, design review, verification plan, coverage, synthesis and layout |
| `sw/` | register headers, and the FDMT front end's plan generator (`sw/mfb_fdmt_plan.c`) |
| `syn/` | constraints, and the layout settings and report checks (`syn/layout`) |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools (see `tools/README.rst`) |

## Build and test

The test command is `make ci`. For all three blocks it runs lint, every unit and top-level test on the simulator and
the cases chosen for Verilator, the elaboration check, the 58 mutants (30 in the bank, 8 in its coincidence stage, 10
in the FDMT front end and 10 in the controller), the 34
formal jobs, and line, branch and cover-point coverage. It ends with a table of each entry's wall time, the mutant
counts over the whole table and for each block, and a line `N passed, N failed`. Each Verilator model is built beside
the other entries and its cases run as soon as it is ready. `.ci/run` installs the packages the checks use and then
runs it, and its last complete run is described under Checks run on this tree. The simulator, synthesis, layout and equivalence tools, their versions and the step each one runs are
described in `tools/README.rst`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds of the bank, the FDMT front end and the ring-buffer controller, Verible format check |
| `make test` | unit and top-level cocotb tests, one entry per case, on the simulator and on Verilator where listed |
| `make elab` | synthesis lint of both builds of the bank, the front end and the controller for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table's faults, each against its test |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and test-plan cover-point coverage from the Verilator runs |
| `make coverage-choice` | every top-level case of both blocks on the coverage models, then the Verilator case list chosen from their data, outside CI (about an hour with `-j3`) |
| `make measure` | the long measurement of every target of the bank, with the tau tables of both builds, outside CI |
| `make measure-fdmt` | the FDMT front end's input, memory port, stage-2 pace, latency and sensitivity on both builds at full input rate, with the model's sensitivity checks, outside CI (about 45 minutes with `-j2`, most of it the large build's block set) |
| `make tau-study` | the reference model's study of the tau estimators and of a fit to the bank's outputs, both builds, outside CI (about 9 minutes) |
| `make model` | Murphi models of the bank's context ordering and of the controller's read rules, outside CI (needs the `rumur` package) |
| `make synth`, `make synth SYNTH_BUILD=large` | synthesis of the whole bank at the slow corner, outside CI |
| `make synth SYNTH_TOP=mfb_vrb`, the same with `SYNTH_BUILD=large` | synthesis of the whole controller at the slow corner, outside CI |
| `make synth SYNTH_TOP=mfb_fdmt`, the same with `SYNTH_BUILD=large` | synthesis of the whole FDMT front end at the slow corner, outside CI |
| `make pnr`, `make pnr PNR_BUILD=large` | layout of every unit of the bank, the controller and the FDMT front end alone at both corners and the equivalence check of each routed netlist, outside CI; `PNR_UNITS` picks units and `-j` lays them out side by side |
| `make gls`, `make gls-vrb`, `make gls-fdmt` | gate-level tests of the small build's synthesized netlist of the bank (from `make synth`), of the controller (from `make synth SYNTH_TOP=mfb_vrb`) and of the FDMT front end (from `make synth SYNTH_TOP=mfb_fdmt`), outside CI |

## Measured results

The targets are the requirements' figures and the budgets of the companion blocks' specifications. Each figure was
printed by the make target beside it, on the tree as submitted, except where a row names release 1.2 or an earlier
RTL. The rows of `make measure`, `make measure-fdmt`, `make gls-vrb` and the controller's `make synth SYNTH_TOP=mfb_vrb`
runs ran on commit a53c639, the RTL before the port registers of the bank and the front end. The front end's port
registers add one clock to its latency path, so its latency rows name that RTL.

### Matched-filter bank

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| clocks per 1,024-sample series-block, large build, header beats of series i and i + 8 of one beam, source never pausing, 100-cycle context latency | at most 2,100 (floor 2,016) | 2,016.0 | `make test-top_large` |
| the same with one active series, every fetch waiting for the previous block's writeback response | none given (floor 2,016) | 2,432.0, each fetch 3 clocks after the writeback response | `make test-top_large` |
| ToA within a quarter of a sample of the level at which the pulse's width matches a template (the level it was injected at), unscattered Gaussian pulses at S/N 12 to 49 in the five periods after a series seeds, small build, reference model | at least 95% | 2,804 of 3,000 (93.5%, 95% interval 92.5 to 94.3%), missed | `make test-model` (`test_arrival[small]`) |
| the same, small build, RTL at the top level, lists equal to the model's | at least 95% | 38 of 40 (95.0%, 95% interval 83.1 to 99.4%) | `make test-top_toa` |
| the same, large build, reference model | at least 95% | 2,723 of 3,000 (90.8%, 95% interval 89.7 to 91.8%), missed | `make test-model` (`test_arrival[large]`) |
| the same, large build, RTL at the top level, lists equal to the model's | at least 95% | 36 of 40 (90.0%, 95% interval 76.3 to 97.2%), missed | `make test-top_toa_large` |
| the same yardstick, large build, eight trials in noise of sigma 24, pulses at every level, each matched to the nearest cluster | at least 95% | 238 of 245 (97.1%) | `make measure` |
| | | 41 of 43 (95.3%) | `make test-top_measure` |
| reported S/N within 2% of the float reference | every candidate | 245 of 245 | `make measure` |
| chosen tau equal to the injected one, scattered pulses on the tau grid, large build, per S/N band below the saturation edge | at least 90% in every band from S/N 15 | reference model, 1,200 pulses a band: 88.4% (S/N 15 to 20), 89.8% (20 to 30), 94.2% (30 to 50), 92.4% (50 to 128), missed in the two lowest bands; the RTL's lists equal the model's for its 40 pulses (`test_tau_lists`) | `make test-top_measure` (`test_tau_choice`) |
| the same, reference model, three rounds a band | at least 90% in every band | 86.1%, 91.0%, 94.0% and 91.0%, missed at S/N 15 to 20 | `make test-model` (`test_tau_study`) |
| the same, RTL at the top level, 60 pulses a band | at least 90% in every band | 223 of 240 (92.9%): 93.3%, 96.7%, 93.3% and 88.3% (53 of 60 at S/N 50 to 128, 0.4 standard errors below the line), missed; 15 of 120 unscattered pulses reported unscattered | `make measure` |
| the same, small build, RTL at the top level | at least 90% in every band | 163 of 240 (67.9%), 60.0 to 75.0% a band, missed | `make measure` |
| | | 166 of 240 (69.2%), 66.7 to 71.7% a band, missed | `make test-top_tau` |
| the ideal float filter on the same pulses, told the arrival within one level sample | none (the limit of any estimator) | 97.2% or more in every band of both builds | `make test-model` (`test_tau_bounds`) |
| candidates of a bright pulse flagged as saturated, small build | every candidate whose filter windows held a sample at the rail | every cluster flagged, lists equal to the model; an ordinary pulse leaves every flag clear | `make test-top_tau` |
| unscattered pulses reported with tau state 0 | none stated | 86 of 245 | `make measure` |
| trigger latency from the block set's close, ordinary traffic | at most 4,096 clocks | 662 clocks worst of 196 | `make measure` |
| trigger latency, every beam closing its set back to back, full lists, a trigger on every record | at most 4,096 clocks | 794 clocks worst of 866, 937 sent, none dropped | `make measure` |
| candidates per series-block in the dense top-level storm, small build | at most 240 (the specification's bound) | 228.5, nothing lost or duplicated | `make test-top_storm` |
| bank swaps with the stream flowing, first header of a set within three clocks of the swap response | bank by the clock rule, lists equal to the model | 5 of 5 swaps, lists, triggers and counters equal to the model | `make test-top_swap` |
| bank swaps around a header that ends a block short, and one held while disabled | bank of the block's start, lists equal to the model | both sets on the new bank, lists, triggers and counters equal to the model | `make test-top_swap` |
| cross-beam coincidence, small build: interference in both beams, one beam alone, rule edges, a carried partner, a stopped beam, a disable with waiting lists, each mode, the veto, an old key, a new run, refused writes, a reset, a full ring | lists, triggers and counters equal to the model | 19 of 19 cases equal to the model | `make test-top_coin` |
| trigger latency with coincidence in the flag and drop modes, small build, with the ring's write channel stalled for 5,000 clocks in one case | at most 4,096 clocks | 625 clocks worst, 612 in the stalled case | `make test-top_coin` |
| list latency with coincidence, from the close of the set that completes the judgement to the list's last ring write, small build | within one block period (6,291,456 clocks) | 803 clocks worst for lists judged by their rule, 4,406 for a list judged at the drain | `make test-top_coin` |
| cross-beam coincidence, large build, eight beams, interference in several, `COIN_BEAMS` 3, flag with the veto, drop, and a stopped beam | lists, triggers and counters equal to the model | 3 of 3 cases equal to the model; trigger latency 645 clocks worst, list latency 786 clocks worst (one block period is 25,165,824) | `make test-top_coin_large` |
| synthesis, small build, slow corner, 2,604 ps | no negative slack | 389,368 cells, 62,878 um², 92,724 flops, 21 RAM macros; met with 12 ps in the layout estimate (`u_out.w_sent[1]` to `m_axi_ring_wdata[80]`) and 70 ps at the timer (`mfb_clus`, the fold's rename into the trace); the first run under the current constraints, before the trigger data register and the fold pick in halves, missed by 1 ps in the estimate and 17 ps at the timer | `make synth` |
| synthesis, large build, slow corner, 2,604 ps | no negative slack | 612,583 cells, 144,074 um², 134,550 flops, 109 RAM macros; met with 50 ps in the layout estimate (`u_out.w_sent[0]` to `m_axi_ring_wdata[78]`) and 61 ps at the timer (`mfb_topk`, the merge's valid pipeline into its work register) | `make synth SYNTH_BUILD=large` |
| layout estimate of the units changed in release 1.3 (`mfb_fir`, `mfb_sel`, `mfb_peak`, `mfb_time`, `mfb_clus`) and of `mfb_topk`, both builds, in release 1.3's runs under the earlier port delays | at least 100 ps (release 1.3's target) | `mfb_clus` 55 ps (small) and 67 ps (large), missed; the others at least as much in the block. Alone, 13 ps in the large `mfb_topk` and 98 ps in the large `mfb_fir` between registers, missed, 7 ps in the large `mfb_peak` from an input port that a flop of `mfb_sel` drives in the block, and 122 ps or more in every other case | `make synth`, `make synth SYNTH_BUILD=large`, `make synth-mfb_fir` and the like for each unit alone |
| `mfb_clus` and `mfb_topk` cells, small and large build, in release 1.3's runs | what their rates need | `mfb_clus` 166,302 and 176,021 (172,534 and 225,600 in release 1.2, before the owner forest and the saturation flag), `mfb_topk` 9,762 and 12,898 (9,814 and 12,932 in release 1.2) | `make synth`, `make synth SYNTH_BUILD=large` |
| `mfb_coin` in the whole block, small and large build | no negative slack | 30,697 and 44,432 cells, 5,090 and 19,453 um², 6 and 56 RAM macros; worst path at the timer 257 ps (pass window subtract) and 58 ps (record store read address), in release 1.2 | `make synth`, `make synth SYNTH_BUILD=large` (release 1.2) |
| layout of every unit alone under the current port and reset constraints, both corners, full size, routed netlist equal to the RTL | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | small: 15 of 15 pass (worst setup 150.05 ps in `mfb_regs`, hold 13.24 ps in `mfb_coin`, removal 30.44 ps); large: 15 of 15 pass (worst setup 90.48 ps in `mfb_regs`, hold 7.39 ps in `mfb_coin`, removal 46.07 ps); every unit's figures and RTL commit in `doc/synthesis.rst` (Unit layouts) | `make pnr`, `make pnr PNR_BUILD=large` |
| gate level, small build netlist started from unknowns | every control output known after reset | 16 of 16 control outputs unknown before reset and known on every one of the 200 clocks after it, on the netlist of `make synth` on 8adaa74 (the bank's final RTL) | `make gls` (`gls_reset`) |
| gate level, small build netlist, one top-level test | passes | `test_single_series` passes on the same netlist in four states: 7 lists and 5 triggers equal to the model, in 31 minutes | `make gls` (`gls_traffic`) |
| gate level, small build netlist, six scattered pulses on the tau grid | every pulse reported, lists, triggers and tau fields equal to the model | passes on a compiled two-state model of the same netlist (registers from random values, not unknowns): 6 of 6 pulses with the model's tau fields, 8 lists and 6 triggers equal to the model | `make gls` (`gls_tau`) |
| Murphi models of the context ordering | no error, no deadlock | 2 of 2 | `make model` |

### FDMT front end

| quantity | budget or target | measured | make target |
| --- | --- | --- | --- |
| every output sample equal to the model's integer FDMT with the loaded plan, small build | every sample | every block of every top-level case equal to the model, 128 blocks in each pulse case | `make test-fdmt_traffic` and the other `fdmt_*` tests |
| input at full rate, small build: each index's spectra back to back at one beat a clock, sets `ACTIVE.beams * (PLAN_ROWS[0] + 64)` clocks apart, 100-cycle memory latency | `tready` never low, nothing dropped | 792 indices of 2 beams, sets 286 clocks apart, 14,256 beats, `tready` low on none, no overflow | `make test-fdmt_traffic` (`test_full_rate`) |
| memory port share in that run | under 15% in the large build | 3.8% (4,554 write and 4,602 read beats in 238,314 clocks) | `make test-fdmt_traffic` (`test_full_rate`) |
| latency from the completion of a block's closing spectrum to its first output header, bank ready | the specification's bound, 6,074 clocks in that run, plus the sending time of the block sets ahead | 705 clocks for the 3 sets with none ahead; 5,182 clocks for the 3 sets behind one other beam's set, 1,087 after taking off the 4,095 clocks it was still being sent (a set takes 4,096 clocks, A (T + 4) = 4,160) | `make test-fdmt_traffic` (`test_full_rate`) |
| latency behind a short spectrum, small build at F = 419: beam 1's spectrum before block 0's closing index ended short by the closing set's first header at the absorbed interval, so that it and both closing spectra fill the input FIFO, the set alone ready, 100-cycle memory latency | the specification's bound, 6,080 clocks | 852 clocks, nothing lost, the set equal to the model | `make test-fdmt_input` (`test_latency_behind_a_short_spectrum`) |
| latency from the header that ends a short closing spectrum, small build at F = 419: beam 1's closing spectrum of block 0 stops after 3 data beats and beam 0's next header ends it 6,081 clocks later, the set alone ready, 100-cycle memory latency | the specification's bound, 6,080 clocks from that header | 708 clocks (6,789 from the last data beat), nothing lost, the set, counters, status and interrupt equal to the model | `make test-fdmt_input` (`test_latency_from_the_ending_header`) |
| stage 1, large build, 8 beams at the widest band (F = 2,048) and at the most rows (F = 2,264) | each beam spectrum within its 3,072-clock share | 2,049 and 2,051 clocks a spectrum (the specification's bound `PLAN_ROWS[0] + 64` is 2,113 and 2,115) | `make test-unit_fdmt_tree_large` |
| large build, short run at F = 2,264 with 4 trials, spectra one every 1,088 clocks | nothing dropped, output equal to the model | 1,036 spectra, `tready` low on none, no overflow, 4 blocks equal to the model | `make test-fdmt_large` |
| input at full rate, large build: 8 beams of 1,024 channels with every trial at the band of the most rows (F = 2,264), one index set every 24,576 clocks (64 us), 24 indices, 100-cycle memory latency | `tready` never low, nothing dropped, rows in memory equal to the model | 24,768 beats, `tready` low on none, 192 of 192 spectra admitted, no overflow, 123,880 level-4 row samples in memory equal to the model (183 s) | `make measure-fdmt` (`fdmt_measure_large.test_full_rate_input`) |
| memory port share of that run in steady state, writes only (no block completes in 24 indices) | under 15% | 4.44% (17,456 write beats over two whole tiles of 393,216 clocks, 1,091.0 an index as the plan gives) | `make measure-fdmt` (`fdmt_measure_large.test_full_rate_input`) |
| input at the specification's absorbed interval, large build: the same 8 beams and plan, one index set every 8 * (`PLAN_ROWS[0]` + 64) = 16,920 clocks, 24 indices | `tready` never low, nothing dropped, rows in memory equal to the model | 24,768 beats, `tready` low on none, 192 of 192 spectra admitted, no overflow, 123,880 row samples equal to the model, 1,091.0 write beats an index (6.45% of the port at this rate); 167 s | `make measure-fdmt` (`fdmt_measure_large.test_absorbed_interval_input`) |
| input at full rate, small build: the specification's absorbed interval at the band of the most rows (F = 419), 288 clocks a set, 1,040 indices, 100-cycle memory latency | `tready` never low, nothing dropped, output and rows equal to the model | 18,720 beats, `tready` low on none, 2,080 of 2,080 spectra admitted, no overflow, 128 blocks and 49,152 level-3 row samples equal to the model (49 s) | `make measure-fdmt` (`fdmt_measure.test_full_rate_input`) |
| memory port share of that run over three block periods | under 15% in the large build | 4.25% (4,608 write and 4,788 read beats in 221,184 clocks) | `make measure-fdmt` (`fdmt_measure.test_full_rate_input`) |
| stage 2 clocks per output trial, small build, 8 block sets of 16 trials | T + 4 = 260 (a set takes about A (T + 4) clocks) | 256.0, every step from header to header 256 clocks | `make measure-fdmt` (both `fdmt_measure` cases) |
| latency from the closing spectrum's last beat to the first header and the first output sample, small build, bank ready | the specification's bound, 6,080 clocks at F = 419, plus the sending time of any set ahead | header 709 to 5,186 clocks, first sample 712 to 5,189, least margin 4,989 clocks (beam 1's set, 5,186 clocks with 4,095 for beam 0's set ahead); on the RTL before the front end's port registers | `make measure-fdmt` (both `fdmt_measure` cases) |
| first output sample after a block's last band-top spectrum, small build, the spectra after it counted at one index every 24,576 clocks (64 us) and the measured clocks added | within 2 block periods | 0.063 block periods at most | `make measure-fdmt` (both `fdmt_measure` cases) |
| sensitivity of the RTL's output, small build, 48 pulses at F = 419 (6 in each of 8 block sets) | every pulse within one trial and at least 90% of the float dedispersion's S/N | 48 of 48, the worst at 90.5% (median 99.8%), output equal to the model | `make measure-fdmt` (`fdmt_measure.test_pulse_sensitivity`) |
| one block set of the large build: one beam of 1,024 channels with every trial, F = 2,264, one spectrum every 2,115 clocks (the absorbed interval of one beam), 2,048 indices with 40 pulses on a flat baseline, 100-cycle memory latency | `tready` never low, nothing dropped, every block equal to the model | 1,024 blocks equal to the model, `tready` low on none, no overflow (5,399,881 clocks in 2,196 s) | `make measure-fdmt` (`fdmt_measure_large.test_pulse_block_sets`) |
| stage 2 clocks per output trial, large build, 1,024 trials | T + 4 = 1,028 | 1,024.0, every step from header to header 1,024 clocks | `make measure-fdmt` (`fdmt_measure_large.test_pulse_block_sets`) |
| latency from the closing spectrum's last beat to the first header and the first output sample, large build, bank ready | the specification's bound, 52,182 clocks at F = 2,264 | header 16,771 clocks, first sample 16,774; with the 1,024 spectra from the block's last band-top spectrum to the closing one at 64 us, 1.001 block periods against the plan's 2; on the RTL before the front end's port registers | `make measure-fdmt` (`fdmt_measure_large.test_pulse_block_sets`) |
| memory port share in steady state, large build, 8 beams at one index every 24,576 clocks | under 15% | 9.32%, from one beam's measured 153,632 read beats a block set (the plan's windows hold 143,474) and 136.4 write beats a spectrum, scaled to eight beams | `make measure-fdmt` (`fdmt_measure_large.test_pulse_block_sets`) |
| sensitivity of the RTL's output, large build, 40 pulses in the block set | every pulse within one trial and at least 90% of the float dedispersion's S/N | 38 of 40, the worst at 88.5% (median 95.6%), missed | `make measure-fdmt` (`fdmt_measure_large.test_pulse_sensitivity`) |
| sensitivity in the model, large build, 200 pulses (40 in one block at each of five bands from F = 2,048 to 102,400) | every pulse within one trial and at least 90% of the float dedispersion's S/N | 192 of 200, the worst at 88.7% (median 96.9%), missed | `make test-fdmt_model`, `make measure-fdmt` |
| dispersed pulses at four trials, widest (F = 128) and narrowest (F = 6,400) band, small build | peak at the injected trial or a neighbour | 16 of 16 (4 of 8 at the widest band peak one trial off) | `make test-fdmt_traffic` |
| sensitivity in the model, small build, 288 pulses across trials, widths and bands | every pulse within one trial and at least 90% of the float dedispersion's S/N | 283 of 288, the worst at 88.6% (median 98.8%), missed | `make test-fdmt_model` |
| the bank's ring overtaken while the bank holds its input | overtaken block sets dropped and counted, none corrupted | 6 block sets, 5 whole and equal to the model, 1 cut and counted | `make test-fdmt_memory` (`test_ring_overtaken`) |
| two restarts of a beam before its kept sets start, the bank holding its input | every open set dropped and counted, the set being sent cut after its begun block | set 0 cut after 1 block, sets 1 to 5 dropped, `CNT_DROP_RESTART` 6, block 6 sent whole and equal to the model | `make test-fdmt_restart` (`test_two_restarts_before_the_drain`) |
| cut point of a lower restart and of a disable, bank stopped one beat either side of a block's third-last beat | the set ends after its last begun block | 7 trials sent with the third-last beat of block 5 taken, 4 trials with that of block 3 not taken, each cut counted once | `make test-fdmt_restart` (`test_lower_restart_cut_point`), `make test-fdmt_disable` (`test_set_count_and_disable_cut_point`) |
| `CNT_SETS` against a set's last beats | counted once the last sample is in the output buffer | 0 before the third-last beat is taken, 1 while the last two beats wait | `make test-fdmt_disable` (`test_set_count_and_disable_cut_point`) |
| a second restart while a lower restart's drops of seven open sets are counted | every open set counted | set 0 cut after 1 block, `CNT_DROP_RESTART` 8, sets 1 and 2 of the new run sent whole and equal to the model | `make test-fdmt_restart` (`test_second_restart_while_drops_are_counted`) |
| three lower restarts at one index, two of them on consecutive spectra, after seven open sets | every open set counted | set 0 cut after 1 block, `CNT_DROP_RESTART` 9, sets 0 to 2 of the last run sent whole and equal to the model | `make test-fdmt_restart` (`test_three_lower_restarts_at_one_index`) |
| a restart flag on the spectrum after a restart that finds leftovers | nothing more dropped | `CNT_DROP_RESTART` 6, block 6 sent whole and equal to the model | `make test-fdmt_restart` (`test_restart_flag_after_a_restart_that_finds_leftovers`) |
| a third restart while the drops of a restart that found leftovers are counted | only open sets counted | set 0 cut after 1 block, `CNT_DROP_RESTART` 6, block 8 sent whole and equal to the model | `make test-fdmt_restart` (`test_third_restart_during_the_drain`) |
| stage 2 held on the written-through index by 3,000-clock write responses | no read before its write's response | 6 block sets equal to the model, first header 3,542 to 7,957 clocks after the closing spectrum, no early read flagged by the memory model | `make test-fdmt_memory` (`test_long_write_latency`) |
| synthesis of the small front end, slow corner, 2,604 ps | no negative slack | 146,582 cells, 32,886 um², 38,868 flops, 32 RAM macros; the layout estimate meets the clock with 14 ps, the timer misses it by 3.21 ps on one path, the second stage's scheduler from the event beam into a beam's count of drops owed (`u_sum.u_sched.ev_beam_s2` to `g_beam[1].owed[55]`), missed after two attempts; the run before the tree's buffer-address cut (20bcb2c) met it with 56 ps on the same path | `make synth SYNTH_TOP=mfb_fdmt` |
| layout of every unit alone (the front end is past 40,000 cells) under the current port and reset constraints, both corners, full size, routed netlist equal to the RTL | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | small: 6 of 6 pass (worst setup 200.24 ps in `mfb_fdmt_in`, hold 11.40 ps in `mfb_fdmt_sum`, removal 28.11 ps); large: 4 of 6 pass (worst setup 13.70 ps in `mfb_fdmt_turn`), `mfb_fdmt_tree` misses setup by 222.99 ps and `mfb_fdmt_sum` by 263.79 ps on outputs that leave a flop, behind 610 to 760 ps of clock tree, missed after two attempts (`doc/synthesis.rst`, Unit layouts) | `make pnr`, `make pnr PNR_BUILD=large` (units named in `PNR_UNITS`) |
| gate level, small build netlist started from unknowns | every control output known after reset | 13 of 13 control outputs unknown before reset and known on every one of the 200 clocks after it, on the netlist of `make synth SYNTH_TOP=mfb_fdmt` on 20bcb2c, before the tree's buffer-address cut | `make gls-fdmt` (`gls_fdmt_reset`) |
| gate level, small build netlist, one top-level test | passes | `fdmt_traffic.test_single_pulse` passes on a compiled two-state model of the same netlist (registers from random values, not unknowns): one block set of 16 trials and every counter equal to the model, the trial-8 pulse peaking at trial 9 as on the RTL, in 145 s | `make gls-fdmt` (`gls_fdmt_traffic`) |
| synthesis of the large front end, slow corner, 2,604 ps | no negative slack | 342,442 cells, 721,519 um², 83,396 flops, 697 RAM macros; the layout estimate meets the clock with 4 ps and every path into a register meets it at the timer (worst 4 ps, `u_regs.base[12]` to `u_turn.m_axi_awaddr[62]`), but the timer puts `s_axis_spec_tready` at -49,971 ps, because that port is the synchronized reset net (13,780 loads), which synthesis does not buffer, so the make target fails, missed | `make synth SYNTH_TOP=mfb_fdmt SYNTH_BUILD=large` |

### Voltage ring-buffer controller

| quantity | budget or target | measured | make target |
| --- | --- | --- | --- |
| input rate, one beat a clock with 100 cycles of write-response latency, small build | no drop | 3,840 beats in 3,840 clocks, none dropped | `make test-vrb_rate` |
| the same, large build | no drop | 17,425 beats in 17,425 clocks, none dropped | `make test-vrb_large` |
| least free room of the packet FIFO at full input rate, with the writer's registered address, small build | none given (the input rate asks for no drop) | 1 of 2 packets (4 of 8 data beats) at every header's decision, the place freed at the edge that accepts the header | `make test-vrb_rate` |
| the same, large build | none given | 1 of 2 packets (16 of 32 data beats) at every header's decision, the place freed at the edge that accepts the header | `make test-vrb_large` |
| dump rate with 100 cycles of read latency and a free dump stream, large build | at least 0.90 R beats a clock | 0.957 at the ports | `make test-vrb_large` |
| | | 0.972 for the reader alone | `make test-unit_vrb_rd_large` |
| window arithmetic, large build | one channel a clock | 3,075 channels in 3,075 clocks | `make test-unit_vrb_trig_large` |
| every trigger of the small bank gives one dump with the model's windows | every trigger | 4 triggers give 4 dumps of 106 packets equal to the model, and the bank's 8 lists equal its own model | `make test-vrb_system` |
| Murphi model of the read rules | no error, no deadlock, a valid packet and an expiry at the recheck reached | passes, 12,014,032 states | `make model` |
| synthesis, small build, slow corner, 2,604 ps | no negative slack | 50,658 cells, 8,665 um², 13,326 flops, 4 RAM macros; met with 156 ps at the timer (`mfb_vrb_trig`, the reference unit's partial product) and 17 ps in the layout estimate (`u_wr.w_order_rd[0]` to `m_axi_wdata`) | `make synth SYNTH_TOP=mfb_vrb` |
| synthesis, large build, slow corner, 2,604 ps | no negative slack | 82,450 cells, 14,784 um², 21,012 flops, 8 RAM macros; met with 79 ps at the timer (`mfb_vrb_wr`, `u_wr.retire_borrow_r2` into `g_beam[5].landed[56]`) and 6 ps in the layout estimate (`u_wr.w_order_rd[0]` to `m_axi_wdata`) | `make synth SYNTH_TOP=mfb_vrb SYNTH_BUILD=large` |
| layout of every unit alone (the controller is past 40,000 cells) under the current port and reset constraints, both corners, full size, routed netlist equal to the RTL | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack | 6 of 6 small-build units and 6 of 6 large-build units pass (worst setup 34.04 ps, in the large `mfb_vrb_trig`) | `make pnr`, `make pnr PNR_BUILD=large` |
| gate level, small build netlist started from unknowns | every control output known after reset | 14 of 14 control outputs unknown before reset and known on every one of the 200 clocks after it | `make gls-vrb` (`gls_vrb_reset`) |
| gate level, small build netlist, one top-level test | passes | `vrb_dump.test_single_dump` passes, one dump of 16 packets, 192 memory writes and 32 reads equal to the model | `make gls-vrb` (`gls_vrb_dump`) |

### All blocks

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| line and branch coverage of the RTL | 90% each | 98.9% of lines (2,463 of 2,490) and 98.3% of branches (4,998 of 5,084) over the three blocks; per-file figures in the run's coverage report (`mfb_fdmt_tree_skid.v` has 11 of 16 branches) | `.ci/run` (`coverage-rtl`) |
| test-plan cover points hit | every one | 68 of 68 (29 of the bank, 7 of its coincidence stage, 13 of the FDMT front end and 19 of the controller) | `.ci/run` (`coverage-covers`) |
| formal proofs and cover jobs | all pass | 34 of 34, the selector's winning-index rule (`mfb_sel_index`) among them; the front end's four read-after-write jobs with set starts bounded at 27 clocks and read bursts at 32, the first read at step 24, a kept set's read at step 24 and a read after a run-ending restart at step 30, and its ring guard at 18, the context read-after-write proof at depth 30, the coincidence stage's list order and judgement at 36 steps (24 with the mode off) on a build with one kept cluster a list, the controller's reader items at 22 steps and slot reuse at 20 on reduced sizes, and the writer's tag order bounded at 19 clocks with 64 packets in flight and proved by induction with 4 | `.ci/run` (`make formal`) |
| mutants | every one killed or proved equivalent, at most two waived in each block | 58 rows: 51 killed, 6 proved (m19 and m22 by equivalence scripts, m31 and m54 by miters, m49 and m53 by k-induction), 1 waived (m55 of the front end, whose compare the six-bit marker count cannot reach), 0 known survivors; in the final `.ci/run` m17 was recorded as failed to build and was killed by `make mutant-m17` after the results checker's change | `.ci/run` (`make mutants`), `make mutant-m17` |
| whole CI run on eight cores | at most 30 minutes | 1,837 passed and 1 failed (mutant m17, taken for a build error, see Checks run on this tree) in 69 minutes, with 11 known failures and waived mutants counted in neither, missed | `.ci/run` |
| FDMT front end chained into the bank, small build, 44 dispersed pulses at F = 453 | front end: peak within one trial and at least 90% of the float S/N; bank: a candidate at the injected trial or a neighbour | front end 44 of 44; the bank's lists equal its model fed with the front end's model output, and it reports 3 of 4 single pulses within one trial, one two trials off, missed | `make test-fdmt_system` |

Every candidate's time of arrival, every list record, every trigger, every context record written and every counter
of the bank, every output sample and counter of the front end, and every dump beat, memory write and counter of the
controller, is compared bit for bit with the
reference models or an independent implementation in the top-level tests. Synthesis and layout figures, with the unit
tables, are in `doc/synthesis.rst`. Gate-level runs use the small builds, because one short top-level test on the
bank's netlist already takes about half an hour, and the large netlists are nearly twice their size.

## Release 1.5

Release 1.5 repairs faults of the three blocks, their testbenches and their constraints, and adds no feature.

- A disable no longer hangs the bank when the open block set already holds a closed cluster. Top-K now counts as
  idle while it holds only clusters of the open set, which only the flush can send on, and the flush waits for the
  coincidence stage's drain point, so the flush lists are judged after their own passes.
- A series whose seed block is short seeds again on its next block. The record written after a short seed block
  sets the reseed bit (beat 1 bit 65), and a block whose record has it gets the seed verdict, so no block is scaled by
  statistics that were never measured.
- The front end's input FIFO holds one spectrum more than the beams. A spectrum ended by the next set's header keeps
  its place until stage 1 has read it, so a short spectrum no longer costs the next set a spectrum.
- The front end's bound read-after-write checker follows the specification's rule for a block set kept across a
  restart, whose last read beat may hold spectra of the new run.
- Every testbench raises the reset synchronizer (or a unit's reset) before its first falling reset. The front end's
  and the controller's bound checkers, and those of nine unit testbenches, had stayed off in some runs because they
  arm on that edge.
- A known-failure entry names one case, and that case checks only the figure the entry gives. A checker assertion,
  a crash, a time-out or a model comparison is never covered by an entry, and every listed figure has a case of its
  own.
- All port delays of `syn/mfb.sdc` come from one model of the neighbour, so what an output guarantees is what the next
  input assumes, with a driving cell and an output load. The reset is timed in every unit's layout, with recovery and
  removal reported at both corners, and the only reset exception left is at the synchronizer's own pins.
- The time-of-arrival target is measured on both builds, in the model over 3,000 pulses each and at the ports with
  the lists compared with the model. It is missed (known issues).
- The specification gives the controller's clock for a landing completed by a header (t - 6), and the controller's
  model follows it, and it closes seven gaps of the bank's and the controller's text.
- Every port that a unit layout missed now leaves a flop. The clustering unit's idle flag and FIFO free count, the
  output unit's trigger data, and every output of the front end's stage-1 tree, corner turn and second stage are
  flops loaded from the unit's next state, so each behaves as before, clock for clock. The second stage registers each
  read beat before its cache, and a disable reaches its output one clock later (FDMT section, Drops). The clustering
  table's fold pick is taken from two halves, so the bank meets the clock at the timer again.
- The front end's latency bound allows for the input FIFO's extra place and counts from the clock at which the
  spectrum that closes the tile is complete (6,080 clocks in the small build at F = 419, 52,182 in the large one at
  F = 2,264). Its tests count from that clock and add the sending time of the sets ahead, as the specification does.
- The second stage's read-after-write rule is proved on real reads, in two bounded jobs with two reach jobs that fail
  if the bound stops covering a read.

| item | outcome | make target |
| --- | --- | --- |
| disable with a closed cluster in the open set, coincidence off and in the flag mode, two beams at the coincidence drain | 4 cases, each failing on the earlier RTL, idle raised and lists, triggers and counters equal to the model | `make test-top_drain` |
| short seed block by `tlast` and by a header, the first-block flag on a short block, write errors on its writeback, two short seed blocks in a row | 12 cases, each failing on the earlier RTL, no candidate from white noise, every context writeback equal to the model | `make test-top_reseed` |
| short seed blocks interleaved over two beams, DECERR on their writeback, read errors on the next fetch, short blocks at a gap and on a continuous series, and two beams on the large build | 14 cases, each failing with a model that never sets the reseed bit or one that sets it after every short block, verdicts and reseed bits as specified, no candidate from white noise, every list, trigger, context writeback and counter equal to the model | `make test-top_reseed_beams`, `make test-top_reseed_large` |
| short spectra ended by the next set's header, sets 2 (P + 64) + 300 clocks apart, and at the shortest absorbed interval | 159 short spectra, no overflow, every sample and counter equal to the model | `make test-fdmt_input` |
| a kept block set whose last read beat holds spectra of the new run | no checker assertion, block 6 sent and equal to the model | `make test-fdmt_restart` |
| a short spectrum of another beam ahead of the closing one, and a closing spectrum ended by a header after the bound | first header 852 and 708 clocks after the closing spectrum is complete, against 6,080; every sample, counter, STATUS and IRQ equal to the model | `make test-fdmt_input` |
| the second stage's read-after-write rule on reads | set starts proved to 27 clocks and read bursts to 32, with the first read reached at step 24 and a read after a restart at step 30; a planted early read and a set made ready early are both found | `make formal` (`mfb_fdmt_sum_raw`, `mfb_fdmt_sum_raw_reads`, `mfb_fdmt_sum_raw_kept`, `mfb_fdmt_sum_raw_restart`) |
| time of arrival, both builds | missed: 93.5% (small) and 90.8% (large) of 3,000 model pulses, lists at the ports equal to the model | `make test-model`, `make test-top_toa`, `make test-top_toa_large` |
| layout of every unit of the three blocks alone under the current constraints, both builds | 52 of 54 pass; the large `mfb_fdmt_tree` and `mfb_fdmt_sum` miss setup by 222.99 ps and 263.79 ps on outputs that leave a flop behind 610 to 760 ps of clock tree, missed after two attempts | `make pnr`, `make pnr PNR_BUILD=large` |
| whole-block synthesis under the current constraints | bank met in both builds (timer 70 ps small, 61 ps large), controller met in both builds (156 ps and 79 ps); front end: small missed by 3.21 ps at the timer after two attempts, large met on every path into a register but failed on the reset net at `s_axis_spec_tready` | `make synth` and the like |
| gate level on the small netlists | bank (8adaa74): reset from unknowns, `test_single_series` in four states and the six scattered pulses pass; front end (20bcb2c, before the tree's buffer-address cut): reset and one dispersed pulse pass; controller (a53c639): reset and one dump pass | `make gls`, `make gls-fdmt`, `make gls-vrb` |

## Release 1.4

Release 1.4 adds the FDMT front end as the third block, and release 1.3 (below) closes the bank after the scattering
estimate's third design. Both land on this one tree.

The front end's second stage is pipelined for the clock (its scheduler's long carries, the fetch, trial and plan
walkers), its corner turn registers its rows and slot RAM requests, every merge level of stage 1 has a register slice
in front of it, and the register file decodes writes apart from the enable rule's strobe check
(`doc/synthesis.rst`, FDMT front end). The scheduler's count of restart markers has six bits, sized for the 35
markers that the queues before the corner turn can hold, and each beam keeps a count of the drops it owes, which
every restart adds to, so every dropped set is counted once for any sequence of restarts. The specification states
the hardware's rules for restarts with their reasons: a restart that finds the kept sets of the beam's previous
restart not yet started drops them and every set of the run in between, each counted, a disable or restart cuts a set
after its last begun block, and `CNT_SETS` counts when a set's last sample enters the output's two-beat buffer. The
model and the top-level cases follow them. The front end's results are in its table of measured results.

## Release 1.3

Release 1.3 closes the bank after the third design of the scattering estimate, which studied four estimators and kept
the tau holder. A fifth round of timing cuts gives `mfb_topk`'s launch a flop of its own and the clustering table's
most loaded registers kept copies (`doc/synthesis.rst`, Timing cuts). Every surviving mutant of the bank is killed or
proved by a tool, and none is waived: m19 and m22 by scripts of the equivalence passes, m49 and m53 of the
coincidence stage by k-induction with the stage's invariants in the miter, and m31 by its miter
(`dv/mutants/README.rst`). Every top-level test of the bank sets its reset synchronizer before its first reset.

The tau tables of both builds give the share of scattered pulses on the tau grid whose chosen tau is the injected one
(the target is 90% in every band from S/N 15):

| S/N | large, model, 1,200 a band | large, RTL, 60 a band | large, RTL, 10 a band | small, RTL, 60 a band |
| --- | --- | --- | --- | --- |
| 15 to 20 | 88.4% | 93.3% | 80.0% | 71.7% |
| 20 to 30 | 89.8% | 96.7% | 80.0% | 70.0% |
| 30 to 50 | 94.2% | 93.3% | 100% | 68.3% |
| 50 to 128 | 92.4% | 88.3% | 90.0% | 66.7% |

The first column is printed by `make test-top_measure` (`test_tau_choice`), the large build's 10 pulses a band by
its `test_tau_lists`, where the RTL's lists equal the model's, and the small build's column by `make test-top_tau`
(`test_tau_lists`, and by `test_tau_choice` from the model on the same pulses),
all three in CI. The large build's 60 pulses a band are from `make measure` on commit a53c639. The target is missed
in both builds, and the known issues give the reasons.

## Checks run on this tree

`.ci/run` ran once on the tree of the merge of the final RTL (c280d80), in a fresh clone with an empty HOME on eight
cores: 1,837 passed and 1 failed in 69 minutes, with 11 known failures and waived mutants counted in neither total. It
runs lint and elaboration of the three blocks in both builds, every unit and top-level test on the simulator and the
chosen cases on Verilator, the 58 mutants, the 34 formal jobs, and line, branch and cover-point coverage. Line and
branch coverage reached 98.9% and 98.3%, and every formal job passed. The one failure was mutant m17, whose test
stopped at the checker's first failed assertion before cocotb wrote its results, which the results checker took for a
build error (`mutants: 58 rows, 50 killed, 6 proved, 1 waived, 0 known survivors, 1 failed`). After the run the
results checker records such a stop as ended at a failed assertion, and `make mutants` on that tree gave
`mutants: 58 rows, 51 killed, 6 proved, 1 waived, 0 known survivors, 0 failed`. CI was not run again on the tree with that change, which touches only `dv/check_results.py` and the
documents. The run missed the half hour that CI aims at, with other runs sharing the machine for its last minutes.

These ran outside CI, on this tree's RTL unless a commit is named:

- `make pnr` and `make pnr PNR_BUILD=large` of every unit of the three blocks under the current constraints. Each
  unit ran on the commit that `doc/synthesis.rst` (Unit layouts) gives for it, whose RTL is that of this tree but for
  comments, except the large `mfb_fdmt_tree`, which ran before the tree's buffer-address cut.
- `make synth` and `make synth SYNTH_BUILD=large` of the bank (8adaa74), `make synth SYNTH_TOP=mfb_fdmt` in both
  builds (f9c9a1b) and `make synth SYNTH_TOP=mfb_vrb` in both builds (a53c639), each on RTL equal to this tree's
  for its block, under the current constraints.
- `make gls` on the bank's small netlist (8adaa74), `make gls-fdmt` on the front end's small netlist of 20bcb2c,
  before the tree's buffer-address cut, and `make gls-vrb`.
- `make measure`, `make measure-fdmt`, `make tau-study` and `make model` on a53c639, before the port registers of
  the bank and the front end.
- `make test-fdmt_system` and `make test-unit_fdmt_sum_large` on 20bcb2c, and the front end's and the bank's
  affected top-level and unit cases on each branch before its merge.
- Unit synthesis of `mfb_time`, `mfb_topk`, `mfb_regs_ctrl` and `mfb_fdmt_in` in both builds after their mends.
- `make arrival-study` in parts (its figures are in the known issues).
- The front end's read-after-write proofs, their reach jobs and the ring guard (`make formal-fdmt`), before and after
  the registers on the second stage's ports. `doc/verification.rst` (Formal proofs, FDMT front end) gives their times.

These were not run:

- The large `mfb_fdmt_tree` layout and `make gls-fdmt` on the RTL after the tree's buffer-address cut, and
  `make measure` and `make measure-fdmt` on the RTL with the port registers.
- `.ci/run` on the tree with the results checker's change.
- Unbounded proofs of the bounded formal jobs (their depths are in the table of all blocks above).

## Known issues

Each line is one issue and its reason. The failing tests among them are listed in `dv/known_failures.txt`, where they
run and are reported without failing CI.

Matched-filter bank:

- The time-of-arrival target is missed in both builds for pulses in the first five periods after a series seeds.
  The reference model stamps 93.5% of 3,000 pulses within a quarter of a sample of their own level in the small build
  and 90.8% in the large one (`model.test_arrival[small]` and `model.test_arrival[large]`). Most misses are reported by a member one or two levels coarser,
  and in the large build also by the widest scattered template two levels finer. The normalizer's statistics are still
  young in those periods, and ten periods later the same order stamps 98.8% of 1,500 pulses in the small build and
  95.8% of 1,440 in the large one (interval 94.6 to 96.7%). Charging a coarser member 2 S/N a level brings the small
  build to 97.2% but leaves the large one at 91.7%, and no order studied passes 92.4% there (`make arrival-study`), so
  the order stays as specified. At the ports of the large build, with lists equal to the model's, 36 of 40 pulses (90.0%) are
  stamped within a quarter of a sample (`top_toa_large.test_arrival_target`).
- The tau target is missed. The tau holder chooses the injected tau at S/N 15 to 20 for 86.1% of scattered pulses in
  the large build's reference model (372 of 432, `model.test_tau_study[large]`), and it sits at the line at S/N 20
  to 30 (89.8% of 1,200 model pulses, `top_measure.test_tau_choice`), so no sample that CI can run decides that band.
  The small build, with one scattered state, reaches 65.6 to 76.0% a band in the model (`model.test_tau_study[small]`)
  and 69.2% at the top level (`top_tau.test_tau_choice`). The ideal float filter reaches 97.2% or more in every band of both builds.
- A third estimator was studied and not built. Two attempts that fit the hardware (a raw-tau ladder with gains, and a
  fit of each member's three samples of every template) miss at S/N 15 to 20 in both builds (`make tau-study`, design
  notes, Tau estimate and its limits), so the holder stays as specified. A fit of seven samples a template on each
  level, told the arrival to within one level sample, meets the target from S/N 20 up in the large build and in every
  band of the small one (83.3% at S/N 15 to 20 in the large build), but it needs a longer look-back of both template
  groups and an arrival search that the peak unit does not keep.
- The holder's class-first order lets a scattered member replace an unscattered best member at any S/N and level
  distance, so most unscattered pulses are reported with a tau (10 to 14% are reported unscattered in the large
  build's model, 29 to 33% in the small one), and a record can give an unscattered template beside a scattered tau.
  Changing the order changes the RTL and its tests, and it is not done.
- The saturation flag is complete only while every template's sum of squared coefficients is at most 2^30 / taps
  (eight times a unit-energy template in the large build), because the RTL does not flag a clamped filter output. The
  S/N edge where a sample first reaches the rail is given per template and level in the specification, in injected and
  reported S/N. Noise in the normalizer's sigma moves it by about 12%, so a few clusters just below S/N 128 are
  flagged, and the tau study leaves flagged clusters out of its target count.
- The complete CI run took 69 minutes on eight cores against the half hour that CI aims at. Its longest entries are
  the top-level simulations of the large builds and the chained front end and bank, and no check was dropped or
  shortened to save time.
- With one active series the large build takes 2,432.0 clocks per series-block (`make test-top_large`), because every
  fetch waits for the previous block's writeback response. The specification gives no figure for this case, and the
  2,100 of the requirements is for eight series.
- The specification does not say in which clock the block of a header that ended a block short starts, and the RTL
  holds `s_axis_tready` low while it pads a short block. The swap cases around such a header keep a margin of eight
  clocks from that start.
- After a failed context writeback, a record whose middle beats were partly lost is taken as good only when the mixed
  beats give the same CRC as the new ones, which happens about once in 2^32 for random contents.
- The context read-after-write proof is bounded at depth 30 on four-beat records. Unbounded runs did not finish. On a
  heavily loaded machine it takes three to seven minutes, so each proof has fifteen minutes before it fails.
- m31 is proved equivalent by a SymbiYosys miter from reset, not by eqy or mcy. eqy matches the two designs register
  by register and cannot prove a changed reset value.
- m19 and m22 are proved by scripts of Yosys's equivalence passes (the engine under eqy), which share every register
  between the two copies. That proof holds for two copies that start from the same state, and m19's holds only under
  the selector's rule that its winning index names a template, which the formal job `mfb_sel_index` proves on the
  selector.
- The filter's split multiply costs about 30% more cells in `mfb_fir` (51,765 small, 210,476 large, in release 1.3's runs).
- `mfb_clus` and `mfb_norm` hold far more logic than their rates need (figures in `doc/synthesis.rst`). The
  clustering's best member's 68-bit time could become an offset.
- The member log's owners are a forest in RAM resolved at the close of a set, so the copy at the close of a set that
  carried anything takes two clocks a log word instead of one (up to 2,048 clocks in the large build), and that set's
  list and triggers wait for it.
- The clustering unit keeps times as offsets from the set's index and trusts the time unit to keep every candidate
  within the bound that the time-of-arrival rule gives. Only its checker catches a violation, in simulation.
- The folded top-K networks' proofs assume that a new set enters no earlier than the clock the previous one leaves.
  The unit's state machine keeps that rule and the checker asserts it in simulation, but no proof covers it. Ties in
  S/N are rare in the top-level traffic, and only `top_storm` and `top_corner.test_equal_snr_closing_order` rank them.
- The dense storm (`top_storm`) reaches 228.5 of the 240 candidates per series-block only with the detection
  threshold at its lowest value, and it writes few lists (6, of 10 or 16 records), so its record comparison is short.
- Which cases run on Verilator was chosen from one run of every top-level case on seed 1 (`make coverage-choice`,
  `doc/verification.rst`), and a case that adds a point only on another seed may have been left out. The wall times
  behind the choice were taken on a heavily loaded machine. The front end's cases were not
  part of that choice, and its Verilator cases were picked by hand for its cover points.
- The normalizer retires a bank 76 clocks after the last slot in the large build and up to 91 in the small build, as
  read from a probe outside the repository.
- Units laid out alone meet their neighbours only through the one neighbour model of `syn/mfb.sdc`, which takes the
  same clock tree insertion (80 ps) at both corners, and no layout of a whole block checks the joins. A path straight
  from an input to an output of a unit laid out alone is not timed for setup there, and only the whole block's
  synthesis times it, from flop to flop.
- The bank's layout estimate keeps 12 ps (small) and 50 ps (large) on the ring's write data, which a 128-bit
  multiplexer picks from the held record by the beat count after the last flop (`u_out.w_sent` into
  `m_axi_ring_wdata`). A row of the mutant table names that line, so it was not registered. The unit's own layouts
  keep 242.82 ps there. The context writeback's data and last flag are read by a pointer in `mfb_ctx` in the same way
  and keep 378 ps or more at the timer.
- The reseed cases run with coincidence off and the default banks. A read error is given on beat 1 of the record
  only, and the large build has one reseed case. The cases of `top_reseed_beams` and `top_reseed_large` run on the
  simulator alone, because their coverage has not been looked at.
- The front end's read-after-write checker keeps one restart index per beam, which is exact only while one restart
  marker of a beam is in flight, and its formal environment assumes the same.
- The bank's trial-distance figure of the system test (`fdmt_system.test_single_pulses_at_their_trial`) runs the whole
  chained simulation again in a case of its own, which adds about five minutes to CI.
- The mutant draw splits lines into control and datapath by their form, and some lines filed as datapath (m21, m26,
  m32, m33, m43, m44, m45) set handshake or control flops, so control lines are more than half of the table.
- The clustering unit testbench keeps a small clustering model of its own (`dv/unit/clus/clus_reference.py`) beside
  the block's reference model, and some unit testbenches read internal signals of their unit.
- In release 1.3's runs `mfb_clus` kept 55 ps (small) and 67 ps (large) in the layout estimate, against the 100 ps that
  release asked of every unit it changed, on the fold's path from the pick through the entry multiplexer and the
  union's best-member compare into a table entry. Register copies and log-depth trees were tried (`doc/synthesis.rst`,
  Timing cuts), and a real cut needs the picked entry a clock earlier or a shorter best key, which changes the fold.
  Synthesized alone, the large `mfb_topk` kept 13 ps in the estimate (its launch flop into the sorter's input) and the
  large `mfb_fir` 98 ps, although inside the block both kept at least 67 ps in the estimate and 125 ps or more at the
  timer. The current runs name only their four latest paths, all on the ring's write data, so the clustering unit's
  own estimate margin is known only to be at least 12 ps (small) and 50 ps (large).
- The bank's timer margins are 70 ps (small, `mfb_clus`) and 61 ps (large, `mfb_topk`, a unit that did not change),
  and synthesis moves worst paths by up to about 100 ps from run to run, so any change of the bank can take the timer
  below zero again. The fold's next pick, now taken from two halves of the table, keeps 349 ps in the small run.
- The large build's coincidence record and mask stores are built 512 slots deep for 272 records, so that no read can
  pass their end, and 15 of the unit's 56 register file macros are never written. Their read address drives 40
  macros and is the unit's worst path at the timer (58 ps) until placement buffers it.
- No coincidence case has run on a netlist. The gate-level runs cover reset and one traffic test with the coincidence
  mode off. The cases of `top_coin` simulate 55 to 224 us (72 to 85 us for the flag and drop cases), against 18 us for
  `test_single_series`, which takes 30 to 45 minutes on the small netlist, so one of them would take two hours or
  more there.
- The coincidence stage works on the lists that top-K keeps (K per beam and set), so an interference storm that fills
  a beam's list hides that beam's weaker clusters from the comparison, as the specification says.
- The coincidence stage holds one arriving list at a time. With the record store full of judged lists and the ring's
  write channel stalled for longer than the interval between two lists, the next list waits in top-K and its triggers
  leave late, as the specification says. With the mode off, a stalled ring write channel delays triggers as it always
  has.
- The coincidence proofs are bounded (36 steps, 24 with the mode off) and use a build with one kept cluster a list,
  64 set indices and the compare pipeline's results left free, so masks, lists of several records and a forced
  judgement (reached at step 116 by a cover job) are checked only in simulation.
- The large build's coincidence tests use one to three trials a beam and `COIN_BEAMS` 3 only, and no test drops a
  trigger for a full trigger FIFO with coincidence on, or resets the block in the middle of a compare pass or of a list
  going out. The three `top_coin` cases that run on Verilator were picked for their run time, and at the top level
  they hit only the flag mode, a drain with waiting lists and a key expiry of the unit's seven cover points
  (`unit_coin` hits all seven).
- With the mode off, the coincidence unit passes lists through its two-entry output queue, which adds a clock or two
  to each list and trigger.

FDMT front end:

- Synthesis of the small front end misses the clock at the timer by 3.21 ps on the second stage's scheduler, from
  the event beam into a beam's count of drops owed (`make synth SYNTH_TOP=mfb_fdmt`). The same path met it with
  56 ps in the run before the tree's buffer-address cut, which changed no other unit, and missed by 3 ps in release
  1.4, so it sits within the run-to-run spread of synthesis. The cut it needs (a registered visit for the drop
  payment) was not made after two attempts. The large build meets the clock on every path into a register, but its
  worst is 4 ps (the corner turn's address adder), and the layout estimate keeps 4 ps on `mfb_fdmt_out`'s FIFO read
  onto `m_axis_tuser`.
- The front end's `s_axis_spec_tready` is the synchronized reset net itself, as the specification's "high at every
  clock outside reset and the two clocks after it" allows. Whole-block synthesis does not buffer that net (13,780
  loads in the large build), so its timer puts the port at -49,971 ps and `make synth SYNTH_TOP=mfb_fdmt
  SYNTH_BUILD=large` fails. The small build's net has 4,116 loads and misses in the same way, but its table does not
  show it, because the path report times only the endpoint that the synthesis timer ranks worst. The unit layouts of
  `mfb_fdmt_in` buffer the net and pass. A flop of its own would close it, but it moves `tready` a clock later after
  reset, which changes the specification.
- The latency bound is about seven times the latencies measured at the ports (852 and 708 clocks in the short
  spectrum cases against 6,080), so its checks catch only a gross slowdown. The derivation takes PLAN_ROWS[0] + 64
  clocks as a spectrum's whole stage-1 cost, which the specification does not state as a latency. The measure cases
  count from a spectrum's last data beat, which is the specification's point only because they send whole spectra.
- A disable cuts at the edge after the one at which it takes effect, since the second stage's output is registered.
  The disable cases passed with the cut at either edge, so no test tells the two apart.
- A mutant of the set-start copy of `subband <= {SW{1'b0}};` in the second stage's fetch engine, a line that is not a
  row of the table, survived `fdmt_mutants` in a trial, which points to a weak test of that reset.
- Two large unit layouts miss setup at the slow corner on outputs that leave a flop, after two attempts each
  (`doc/synthesis.rst`, Unit layouts): `mfb_fdmt_tree` by 222.99 ps (`tree_idle`, and every other output with a
  path by 1 ps or more) and `mfb_fdmt_sum` by 263.79 ps (`sum_index`, and seven more output groups). Their RAM macros
  make the clock tree 610 to 760 ps deep at the port flops, which leaves no time for the clock-to-output and the route
  to a pin that must settle by 868 ps, so no register in the RTL closes them. They need the unit's floorplan (pins
  beside their flops, or a shorter clock branch for the port flops), which was not tried. The large tree also misses
  at 27 pins on paths from inputs, where hold chains of up to 67 buffers take the input budget. Neither was checked
  for equivalence, because their report checks failed. The large corner turn passes with 13.70 ps, on the input
  `regs_base[12]`, and layouts move by up to about 100 ps between runs.
- The front end's gate-level traffic test runs on a two-state model of the netlist, so it checks no unknown values
  after reset. Only the reset check runs in four states.
- Some pulses of either build do not meet the sensitivity figure in the model (`fdmt_model.test_sensitivity_small`,
  283 of 288 peak within one trial at 90% or more of the float dedispersion's S/N, the worst at 88.6%, and
  `fdmt_model.test_sensitivity_large`, 192 of 200, the worst at 88.7%). Parts of some trials' paths sit a sample off
  the exact f^-2 curve. The RTL's pulse cases give the model's output, and 48 of 48 pulses meet the figure in the
  small build and 38 of 40 in the large one (`fdmt_measure_large.test_pulse_sensitivity`, the worst at 88.5%).
- The second stage's read-after-write rule is proved in its two parts: a set starts only with its span written
  through in its own run (`mfb_fdmt_sum_raw`, bounded at 27 clocks), and every read burst ends at or below the beat of
  the span's last spectrum (`mfb_fdmt_sum_raw_reads`, bounded at 32 clocks). That a set which met the first part at
  its start still meets it at each of its bursts is checked only by the assertion in simulation, because the proof of
  the rule at every burst did not get past the first read (step 24) in five minutes with any of four solvers. The
  proofs use one plan, indices below 4,096, and neither the disable, the mask swap nor the lost ranges.
- In the system test the bank reports one of the four single pulses (trial 14 at F = 453) at trial 12, two trials
  from the injected one (`fdmt_system.test_single_pulses_at_their_trial`). The bank's own model does the same when fed with the front end's model
  output, and the front end's own S/N peaks at trial 14, so this is the bank's trial choice. The system test uses one
  band only.
- The ring guard's proof is bounded at 18 clocks. It also runs as an assertion in every simulation.
- Where the RTL does more than the specification says: a merge operand beyond a level's buffer or ring capacity, or a
  split past the ring's length, reads as zero and counts a plan error; row counts that the plan port would refuse,
  which an unwritten table can hold after power-up, are clamped without a count; and level-K rows beyond the memory's
  row capacity reach the corner turn, which does not write them. No plan from the generator does any of these.
- A restart that finds the sets kept by the beam's previous restart not yet started drops them, with every set of the
  run in between, each counted in `CNT_DROP_RESTART`, and cuts the set being sent. The specification states this limit
  (Restarts and block sets). It happens only while the second stage is behind, normally because the bank holds its
  input.
- On-chip RAM comes to 9.4 Mbit in the large build against the plan's estimate of about 8, most of it the delay
  rings (5.5 Mbit). Synthesis maps it to 697 RAM macros holding 16.0 Mbit, because the platform's macros round the
  depth up and the corner turn's slots use 16 of each 2048x39 macro's 39 bits, and the second stage's caches take 512
  macros (64 sub-bands, two buffers each). No macro of the platform's list holds a cache buffer in fewer than four.
- Mutant m55 is waived as equivalent, the front end's only waived row. The restart-marker count has six bits, so
  the mutant's compare with all ones is never reached, but the bound of 35 markers in flight is counted from the queue
  sizes and is neither proved nor asserted.
- Drops that a beam still owes when the enable rises again are cleared with the rest of the scheduler's state, as the
  old drop phase was, so a restart's drops can go uncounted if software disables and enables the block before the
  second stage has paid them off. No test covers it.
- The AXI4-Lite front of `mfb_fdmt_regs` repeats that of the controller's register file, line for line in places.
- In CI the large build runs one short top-level case (`fdmt_large`) and its unit tests. The short case takes about
  12 minutes on a quiet machine, and it ran past its 20-minute limit after 10.8 CPU minutes on a machine with a load
  of about 35. The full-size figures come from `make measure-fdmt`, which runs 8 beams with every trial for 24 indices
  and one beam's block set with every trial. No run has eight beams' block sets at full size. That takes about
  43 million clocks (2,048 indices at the absorbed interval, then eight sets of 1,024 trials), 13 to 17 hours at
  the 700 to 950 clocks a second that the large build ran at here, so the memory port's steady-state share is one
  beam's measured beats scaled to eight beams.
- Stage 2 read 153,632 beats for the large build's block set, 7.1% above the plan's window sum of 143,474, and 798
  against 792 for a small set. The specification lets a fetch cover more than its window, up to the beat of the
  block's furthest sample, but the memory model does not check that upper limit, so no test shows the extra reads
  stay within it. The port share with them is 9.32%.
- The pulse cases share a block's dedispersion among many pulses, which the model's small-build check does not. The
  pulses are spaced so that none reaches another's S/N window, but a pulse can still cross another's path in a few
  channels at trials far from its own.

Voltage ring-buffer controller:

- The system test (`vrb_system`) is left out of the Verilator list, because its wrapper holds second instances of
  both blocks whose points would be counted apart from those of the blocks' own tops. It passed on Verilator in
  `make coverage-choice` before the controller's timing cuts.
- No test places the ring base so that a slot address carries into the upper base bits, so `rtl/mfb_vrb_wr_addr.v`
  has 8 of its 10 branch points in both builds together.
- The writer's "no tag before its data's OKAY" is proved by induction only with 4 packets in flight, and bounded at
  19 clocks from reset with the small build's 64. The reader's proof that no packet is reported valid across a
  write to its slot is bounded at 20 steps on reduced sizes (2 channels, 2 data beats, 2 reads ahead, F = 2), so it
  covers the first reads of a dump only. The same properties run as assertions in
  every simulation. The reader's proof lets a write reach a slot only once the frame state shows its header, which
  is stronger than the specification's promise.
- The specification gives the clock of a wait's tests only for the first packet of a dump that starts from idle.
  For any other packet that was not read (expired or not written), the reference model accepts every state that a
  decision in the possible range gives, and the tests keep such waits away from their limit. The clock at which
  drained rises is not tested at its boundary. A wait at its limit, a write as idle rises and a drop for room are
  tested at their exact clocks (`vrb_corner`). Those clocks are the present RTL's pipeline depths, written into the
  specification, so a change of the controller's pipeline for timing must change the specification, the model's
  constants and `vrb_corner` with it.
- The landed frame can lag the specification's definition by up to a packet's lifetime when packets of older frames
  are still in flight, and further after a data write error, which the specification allows.
- The writer registers a packet's data address for two clocks before its burst, to meet the clock, and those two
  clocks come out of the packet FIFO's margin at full input rate. The rate tests leave no clock of that margin: at
  full rate the place that a header takes is freed at the very edge that accepts the header, in both builds, so one
  more clock between the FIFO and W would drop packets.
- At full input rate the W channel must run at one beat a clock with about two clocks of slack. A memory that loses
  a clock per burst drops packets, which the input-rate budget's assumption of one W beat a clock rules out.
- A packet cut off by a source that stops keeps the block from becoming drained until the next beat or header, as the
  specification says.
- The large build runs only the rate tests and the reset values at the top level. The windows, the packet states and
  the restart cases run on the small build.
- A second packet of the same beam, channel and frame in one generation, and more than 255 restarts of a beam within
  one enable, are limits of the source in the specification and are not tested. No test has a window longer than
  the ring.
- "Every accepted trigger gives exactly one dump" is proved for the trigger unit (one start item and one run of
  channel items per queued trigger, in order) and for the dump unit (one header pair and one trailer per start item).
  The reader's part, one header and then one trailer item for every start item, is proved only to 22 steps from reset
  on reduced sizes (2 channels, 2 data beats, 2 reads ahead, F = 2, frames below 16, wait limits below 8). The bound
  reaches a valid packet's data item (step 20) and a second dump's header after a first trailer (step 18), but not
  long runs of dumps. The same properties run as assertions in every simulation.
- Under the current port and reset constraints the controller meets the clock with 156 ps (small, the reference
  unit's 8 x 16 partial product) and 79 ps (large, the writer's landed frame) at the timer, and with only 17 ps and
  6 ps in the layout estimate, both on the path from the W order to `m_axi_wdata`. Synthesis builds each operator as
  small as its own estimate allows, and during the cuts a unit's worst path at the timer moved by tens of picoseconds
  in runs that did not change that unit (the writer's landed frame went from 143 to 96 ps in the large build when
  only the reference unit changed), so a later change can take a margin below zero. The
  `mfb_vrb_trig` layouts have 34.04 ps (large) and 74.91 ps (small) of setup slack at the slow corner, the least of
  the controller's units.
- The controller's timing cuts were made after its unit designs were finished and were checked by every unit and
  top-level test of the controller, its proofs, its synthesis and layouts and the equivalence checks, not by a
  separate review.
