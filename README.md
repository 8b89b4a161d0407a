# Murray-MFB

Murray-MFB is a streaming matched-filter bank for real-time fast-transient search. It sits after the dedisperser in a
survey telescope's search chip, takes blocks of dedispersed samples for every beam and DM trial, and returns a sorted
candidate list per beam and block period to a memory ring, with the brightest candidates repeated as voltage-capture
triggers on a stream.

```
 s_axis ─> ingest ─> dec ─> norm ─> fir ─> sel ─> peak ─> time ─> clus ─> topk ─> out ─> m_axi_ring
             │               ▲       ▲              ▲       ▲                      ├──> m_axis_trig
             └─ header ─> ctx ┴───────┴──────────────┴───────┘                      └──> irq
                           │        (per-series state banks)          regs <── s_axil
                      m_axi_ctx
```

Each series block is decimated into octave levels by pairwise sums, every level is renormalized by its own robust
baseline and sigma (median and MAD from a 32-input odd-even merge sorter), and a bank of Gaussian and scattered
templates runs over every level sample. Local maxima of the best template output above threshold become candidates,
time-stamped from the block headers to a sixteenth of a raw sample, clustered friends-of-friends across trial, time
and level, and sorted by a bitonic top-K. The per-series state (filter history, statistics, peak look-back, expected
index) lives in external memory and is fetched and written back around every series block.

## Builds

| size | large | small |
| --- | --- | --- |
| beams, trials per beam | 8, 1,024 | 2, 16 |
| block length | 1,024 | 256 |
| levels | 6 | 4 |
| templates, taps | 8, 32 | 4, 16 |
| kept clusters per list | 16 | 4 |

The build is chosen by the file list: `rtl/mfb_large.f` or `rtl/mfb_small.f`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, include files, file lists |
| `dv/` | reference model, testbenches, bound checkers, formal jobs, Murphi models, mutants |
| `doc/` | interface specification, design notes, design review, verification plan |
| `sw/` | register header |
| `syn/` | constraints |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools (see `tools/README.rst`) |

## Build and test

The test command is `make ci`, which runs `make lint test elab mutants` and ends with a line `N passed, N failed`.
`.ci/run` installs the packages the checks use and then runs it. The simulator, synthesis, layout and equivalence
tools, their versions and the step each one runs are described in `tools/README.rst`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make test` | unit and top-level cocotb tests on the simulator, top-level tests also under Verilator |
| `make elab` | synthesis lint of both builds for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table's faults for the units whose own tests pass |
| `make formal` | SymbiYosys proofs (outside CI) |
| `make model` | Murphi models of the context ordering (outside CI) |
| `make coverage` | line and branch coverage of the RTL from the Verilator runs (outside CI) |
| `make synth`, `make synth-<unit>` | synthesis of the block or of one unit with the block's constraints (outside CI) |

## Measured results

Figures come from the tests named beside them and are printed by those tests. The targets are the requirements'
figures.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| clocks per 1,024-sample series-block, large build, 8 consecutive series, 100-cycle read latency | at most 2,100 | 2,012.6 | `make test-top_large` |
| ToA within a quarter level sample, unscattered Gaussian pulses at S/N 12 to 50 | at least 95% | 41 of 43 (95.3%) | `make test-top_measure` |
| reported S/N within 2% of the float reference | every candidate | 43 of 43 | `make test-top_measure` |
| chosen tau equal to the injected one, scattered pulses at S/N 15 or more | at least 90% | 20 of 39 (51%), missed | `make test-top_measure` |
| trigger latency from the block set's close | at most 4,096 clocks | 627 clocks worst case | `make test-top_measure` |
| line and branch coverage of the RTL | 90% each | 94.7% of lines and 96.7% of branches from the unit tests and `review_datapath` only | `make coverage-rtl` after `make test VERILATOR_COVERAGE=1` |
| formal proofs | all pass | 10 of 10 (one bounded at depth 30) | `make formal` |
| mutants killed | every one, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |

Every candidate's time of arrival, every list record, every trigger and every counter is compared bit for bit with the
reference model in the top-level tests. The time and S/N figures rest on about 40 pulses each.

## What has not been run

Synthesis of the whole block (`make synth`), place and route, the equivalence check of a routed netlist and the
gate-level test have not been run, so the README gives no area or timing figure. Single units were synthesized on a
trial basis at the slow corner and met the clock, with little margin in the clustering table and the register file.
Those figures are estimates before layout and are not recorded here.

## Known issues

Each line is one issue and its reason. The failing tests among them are listed in `dv/known_failures.txt`, where they
run and are reported without failing CI.

- The chosen-tau target is missed (20 of 39 against 90%, `top_measure.test_tau_choice`). The model gives the same
  result, so the template bank and the choice of the best member across levels miss it, not the RTL. A scattered
  pulse is often matched best by an unscattered template one level deeper.
- A carried cluster links through its whole box, so an unrelated pulse inside the box joins it where
  friends-of-friends keeps two clusters (design review R2-5, `review_cluster.test_review_box_absorbs_unrelated_pulse`).
  Per-trial extents for carried members would fix it.
- CI takes far longer than its aim of half an hour. A partial run on eight cores had finished only the lint and the
  top-level tests after about 25 minutes, so a whole run is expected to take about an hour. Most of it is the
  top-level tests under both simulators and the Verilator model builds.
- The coverage figure above comes from part of the tests. The whole figure is printed by `coverage-rtl` in every CI
  run, and `mfb_regs.v` (73.7% of lines) and `mfb_clus.v` (81.2% of lines) were below 90% in that partial data.
- The large build's clustering unit and filter bank are far past the 40,000 cells that the layout flow takes whole,
  so layout will have to run them at reduced sizes or unit by unit. The clustering's merge tree keeps one union per
  stage in flops, which is most of its area.
- `mfb_norm.v` and `mfb_regs.v` hold more than the house limit of about 600 lines of logic and have not been split.
- The context and ring write-error paths are only tested in the unit testbenches. The top-level tests inject read
  errors and corrupt records but no write error response.
- The reference model's flush ends the discarding of an out-of-range block, while the RTL keeps discarding its data
  beats until the next header. The two differ only if such beats arrive after a flush.
- `s_axis_tready` depends combinationally on `s_axis_tuser[0]`, because a header beat must be refused while the block
  is disabled in mid-block. The path is short and inside the port budget of `syn/mfb.sdc`, but it is a port-to-port
  path.
- The bank swap relies on the ingest sampling the next bank one clock before it signals a new block set to the
  registers. A change of that timing in either unit would break the swap bookkeeping.
- The normalizer retires a bank about 200 clocks after the last slot in the large build (one quotient bit a clock for
  up to seven reciprocals), so a single active series stalls longer at every block boundary than the plan's estimate.
- The context read-after-write proof is bounded at depth 30 on four-beat records. Unbounded runs did not finish.
- The context-bank load, writeback and retire logic is written out again in `mfb_fir` and `mfb_peak` (about 45 lines)
  instead of living in one shared module.
