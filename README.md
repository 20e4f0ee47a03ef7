# Desna-TAU

Desna-TAU is the tau stage of a level-1 calorimeter trigger. It takes one
calorimeter region as a 16 x 36 grid of trigger towers on 36 framed input
links, finds tau candidates in every bunch crossing and sends the 12 best on
two framed output links. The block runs on one 400 MHz clock, ten cycles per
bunch crossing, on a fixed schedule that never stalls. Only the AXI4-Lite
register port has backpressure.

```
 link_rx_i[36]                                             link_tx_o[2]
      |                                                         ^
      v                                                         |
 +-----------------+   +-----------+   +---------------+   +----------------+
 | dtau_link_lane  |-->| dtau_grid |-->| dtau_row_pipe |-->| dtau_cand_path |
 | x 36            |   | two       |   | maxima,       |   | calibration,   |
 | rx, CRC,        |   | buffers,  |   | clusters,     |   | sort, iso      |
 | elastic buffer, |   | nTT       |   | isolation,    |   | decision,      |
 | link FSM        |   |           |   | pre-sort      |   | output framer  |
 +-----------------+   +-----------+   +---------------+   +----------------+
          ^                  ^                 ^                   ^
          |     release timeline and tag       |                   |
 bc0_i -->+------------------ dtau_timing -----+-------------------+
                                                                   |
 axil_req_i/axil_rsp_o <--> dtau_csr (registers, counters, LUT windows) --> irq_o
```

One RTL serves three builds, chosen by the configuration struct in
`dtau_pkg` or by a define where a tool cannot pass a struct parameter.

| Build | Define | Links | Grid | Sent | Options |
|---|---|---|---|---|---|
| full | none | 36 | 16 x 36 | 12 | spy/playback, pile-up subtraction |
| min | `DTAU_BUILD_MIN` | 36 | 16 x 36 | 12 | none |
| reduced | `DTAU_BUILD_REDUCED` | 4 | 6 x 8 | 4 | both, for formal proofs |

The Interface specification and the Microarchitecture notes in `doc/` define
the block, and the specification decides any disagreement.

## Features

- 36 link lanes, each with framing, CRC-32 and link ID checks, a 32-entry
  elastic buffer written every cycle, a deskew window of 32 phases checked at
  every BX 0, and a DOWN, ALIGNING, UP state machine that re-aligns on a
  phase change and rejoins within one orbit plus 8 crossings.
- A validity flag on every tower from the link to the output. Towers of a
  bad frame, a lane not UP or a masked link read as ET 0 everywhere and set
  the quality bits of the candidates they touch.
- Double-buffered grid with the nTT pile-up count.
- Pile-up subtraction in the full and reduced builds. Every tower, halo
  included, loses the LUT entry of its |ieta| bin in the crossing's
  compressed-nTT bin, floored at 0. The 8 x 18 entries of each bank are
  separate SECDED words in flops, scrubbed, committed with the other LUTs,
  and an uncorrectable entry subtracts 0 and marks every candidate of its
  crossing.
- Row pipeline: asymmetric 3 x 3 local maxima, veto and merge of secondary
  maxima resolved in six parallel passes, 2 x 1 clusters, running 9-row
  isolation sums with sticky 13-bit saturation, and a row pre-sort.
- Calibration and isolation LUTs with SECDED on every word, two banks with a
  hitless commit at an orbit boundary, a hardware init pass and a scrubber.
- Sorter of up to 32 candidates to the 12 best, isolation decision, and two
  output links with a header, valid mask, candidates, summary words and
  CRC-32.
- Output word 0 leaves exactly 40 cycles after the last input word of the
  crossing (target at most 48), one crossing every ten cycles with no stall.
- AXI4-Lite register block with per-link status and counters, sticky errors
  with interrupt enables, LUT windows and the commit. `include/dtau_regs.h`
  gives the addresses and fields.
- Spy RAM of 64 crossings between the lane release and the grid (full and
  reduced builds). It captures the payload and link validity of 64
  consecutive crossings, or plays its contents to the grid in place of the
  released crossings, without moving the latency. Software reads and writes
  it through the SPY window while it is idle.

## Running

CI (`.ci/run`) installs what a fresh machine lacks, checks that the
simulators, synthesis and proof tools are on the path, and runs

```
make lint
make test
make test BUILD=min
make elab
make coverage
make formal
make mutants
```

so every unit test and top-level case runs in both simulators: `make test`
runs them in the team simulator and `make coverage` runs them again in
Verilator. CI stops at the first target that fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang on `dtau_top` in each build, fails on any warning not waived in `lint/` |
| `make test` | every unit test in `dv/unit/` and every top-level case in `dv/tests/cases/`, in parallel |
| `make elab` | synthesis reads the whole design in each build and refuses latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | the whole suite of the full build in Verilator with line, branch and cover point counts, report in `build/coverage/report.txt`, fails below 90% of lines or branches of `rtl/` or on a cover point never hit |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL and checks the outcome the table gives it: killed by its test, equivalent to the RTL from reset at a unit's ports, or waived |
| `make formal` | SymbiYosys proofs on the reduced build, fails on a proof that fails, is undecided or times out |
| `make synth` | synthesis and timing of the whole top at the slow corner, `BUILD=` selects the build |
| `make synth-units` | the same for each large unit on its own |

`make test` takes these options (`make coverage` takes `SEED` and `JOBS`):

| Option | Default | Meaning |
|---|---|---|
| `TESTS` | all | space-separated names of unit tests and cases |
| `SEED` | 1 | seed of the cases, of the simulator and of the random start state |
| `BUILD` | full | `full` or `min` (`reduced` for unit tests only) |
| `SIM` | team simulator | `verilator` selects Verilator |
| `JOBS` | core count | builds and runs at a time |

Every run starts with assertions on and every flop of the design in a random
state. In the team simulator the top-level tests also run the proof
properties as concurrent assertions. Each simulator model is built once per
bench and build, and every case runs on it. The last line is
`N passed, M failed`. A test listed in `dv/tests/known_failures.txt` is
reported as a known failure and is not counted, and if it passes it counts
as failed so that the list stays current. Python 3.11 with NumPy is needed
for the model.

The Interface specification (`doc/interface.rst`) defines the ports and
registers and decides any disagreement. The Microarchitecture notes, the
Verification notes and the Design review are in `doc/` too.

## Measured results

Full build, seed 1, on an 8-core machine.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency, last input word to output word 0 | 40 cycles in every crossing of every case | at most 48, identical in every test | `make test` |
| Throughput | one crossing per 10 cycles, every output word checked at its cycle | no stall | `make test` |
| Link recovery, 64-crossing orbit | valid again at the first good crossing + 72, the bound | one orbit plus 8 crossings | `make test TESTS=link_drop_restore`, `make formal` (orbit 16) |
| Top-level and unit tests, full build | 39 passed, 0 failed | | `make test` |
| Top-level and unit tests, min build | 39 passed, 0 failed | | `make test BUILD=min` |
| Unit tests in Verilator, full build, before the merge of the pile-up and spy units | 11 passed, 0 failed, with coverage counters, in three runs of the runner | | `make coverage` (unit part) |
| Line and branch coverage of `rtl/`, unit tests only, before that merge | lines 99.9% (1,613 of 1,615), branches 99.1% (438 of 442), 15 exclusions with reasons, 44 of 49 cover points hit | 90% of lines and of branches, every cover point | `make coverage` (unit part, see Known issues) |
| Mutants | 36 rows: 22 of the first 30 killed by their tests, 7 proved equivalent from reset, 1 waived (M10); the six rows of the pile-up and spy units not yet run in this form | 30 caught, at most 2 waived | `make mutants` |
| Proofs | 14 proof tasks, each passed in a run before the pile-up and spy merge except `lane_recovery` (time-out on a loaded machine), depths and times in the Verification notes | | `make formal` |
| Latches, loops, undriven and multiply driven nets | none in any build | none | `make elab` |
| Lint | clean in every build | clean | `make lint` |
| Timing at the ASAP7 slow corner, 2.5 ns clock, full build | met, worst slack +3 ps with ideal clocks and +2 ps by the layout estimate, 425,716 cells with the LUT RAMs as black boxes | no negative slack | `make synth` |

## Known issues

- Mutant M10 (reset value of the elastic buffer write pointer) is waived.
  It changes only `word_o` of a lane that has not aligned since reset, and
  the grid reads every tower of such a lane as invalid. An equivalence check
  at the ports of the reduced top, with the LUT RAMs as black boxes, gave no
  answer within 1500 s.
- The equivalence checks of the mutants in the grid and the row pipeline run
  in the reduced build only. The full grid gave no answer within 900 s.
- No top-level case injects pile-up LUT upsets yet. Entry errors, their
  counts, capture and quality bits are covered by the `pileup` and
  `cand_path` unit tests only.
- `make test` runs one build per call, so the reduced-build unit tests
  (`make test BUILD=reduced`) are not part of the default run.
- Veto and merge follow the specification's six-pass rule, so a chain of more
  than six maxima can keep an extra seed. A maximum two rows outside the core
  can be merged by two neighbouring regions, a limit of the four-tower halo.
- Coverage has not yet been measured over the top-level cases. On the
  shared machine, loaded to a load average of 40 to 110, the Verilator build
  of the top-level bench with counters did not finish in the time we had, so
  the figures above count the unit tests only and `make coverage` has not
  passed as a whole. `dtau_top` and `dtau_rst_sync`, which only the
  top-level bench reaches, are not in them, and neither are the pile-up and
  spy units, which were merged after that run.
- Five state and frame class cover points of the link state machine are not
  hit by the unit tests: ID, framing and BX frames on an ALIGNING lane, CRC
  and ID frames on a DOWN lane. The case `lane_state_errors` was written for
  them and passes in the team simulator, but its coverage was not counted.
- Four branches and two lines stay unhit in the unit tests.
  `dtau_csr_link_count` never sees an event, a clear without an event or an
  ID event in the cycle of a clear, and the drop count is never cleared. The
  top-level cases `sticky_irq` and `row_overflow` write both registers but
  were not counted.
- `make test SIM=verilator` and `make test SIM=verilator BUILD=min` were not
  run to the end on that machine, so the top-level cases have not run in
  Verilator after these changes. The Tool flow notes give the earlier run,
  in which both simulators passed and failed the same tests. Every unit
  bench of the full build built and passed in Verilator with counters, the
  `row_pipe` bench included.
- The CI time has not been measured end to end. A run of `.ci/run` on a
  clean clone with an empty HOME was stopped during lint because of the
  machine load. Each tool was run on its own with an empty HOME
  (`make test TESTS=good_crossing`, `make formal-secded`, `make
  elab-reduced`, `make lint-slang-reduced`) and passed.
- The concurrent copies of the proof properties (`formal/sva.f`) run only in
  the team simulator, because Verilator refuses one of their sequences.
- The reduced build has unit tests and proofs but no top-level cases, since
  the model generates cases for the full and min builds only.
- Seed conservation is proven in parts. The row pipeline's count is proven
  on the reduced top over two back-to-back crossings (`seed_count`), but
  the path from the row pipeline to the output frame (`cand_count`) only
  for one crossing with the row pipeline replaced by its contract, because
  a single proof from grid to frame did not finish within 10 minutes.
- The bank commit proof on the reduced top is bounded to 60 cycles (the
  calibration and isolation LUT parts are unbounded). The pile-up lookup
  is checked for its bank there, but the pile-up LUT's own read and
  write-back paths have no proof.
- `lane_recovery` covers one lane alone with an orbit of 16.
- `make formal` has not passed as a whole yet. On the shared machine, at a
  load average of 50 to 80, `lane_recovery` ran past its time-out of 15
  minutes (now 30), and a run of the merged tree had not finished. Its
  time on an idle machine is not measured.
- Line and branch coverage is not measured yet. Layout, equivalence checking
  of the netlist and gate-level simulation have not been run.
- The RAM wrapper maps the LUT arrays to the PDK's 2048 x 39 macro under
  `DTAU_RAM_MACROS`, but synthesis has only been run with the RAMs as black
  boxes.

## Tool flow

The tool behind each step, its version, the simulator options for a random
start state and the measured build and run times are described in the Tool
flow notes in `tools/`.
