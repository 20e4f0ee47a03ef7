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

## Running

CI runs

```
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang on `dtau_top` in each build, fails on any warning not waived in `lint/` |
| `make test` | every unit test in `dv/unit/` and every top-level case in `dv/tests/cases/`, in parallel |
| `make elab` | synthesis reads the whole design in each build and refuses latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL and runs the test that must catch it |
| `make formal` | SymbiYosys proofs on the reduced build |
| `make synth` | synthesis and timing of the whole top at the slow corner, `BUILD=` selects the build |
| `make synth-units` | the same for each large unit on its own |

`make test` takes these options:

| Option | Default | Meaning |
|---|---|---|
| `TESTS` | all | space-separated names of unit tests and cases |
| `SEED` | 1 | seed of the cases, of the simulator and of the random start state |
| `BUILD` | full | `full` or `min` (`reduced` for unit tests only) |
| `SIM` | team simulator | `verilator` selects Verilator |
| `JOBS` | core count | builds and runs at a time |

Every run starts with assertions on and every flop of the design in a random
state. The top-level tests also run the proof properties as concurrent
assertions. The last line is `N passed, M failed`. A test listed in
`dv/tests/known_failures.txt` is reported as a known failure and is not
counted, and if it passes it counts as failed so that the list stays
current. Python 3.11 with NumPy is needed for the model. `.ci/run` installs
what a fresh machine lacks and then runs the line above.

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
| Top-level and unit tests, full build | 42 passed, 0 failed | | `make test` |
| Top-level and unit tests, min build | 42 passed, 0 failed | | `make test BUILD=min` |
| LUT single-bit upsets | every one corrected and rewritten, longest 1,024 crossings in the active calibration and isolation banks, 205 and 410 in their shadow banks, 29 in either pile-up bank | within one scrub pass (1,024, 2,048 or 144 crossings) | `make test TESTS="lut_upsets lut_pileup"` |
| LUT double-bit upsets | every one flagged in the summary word, ERR_STICKY, `irq_o`, LUT_ERR_CAPTURE and LUT_ERR_COUNT, and never written back | every one flagged | `make test TESTS="lut_upsets lut_commit_ded lut_pileup"` |
| Mutants | 24 of 33 killed, 9 open survivors, none waived | 30 caught, at most 2 waived | `make mutants` |
| Proofs | 6 of 6 pass, depths in the Verification notes, about 3 minutes on 6 cores | | `make formal` |
| Latches, loops, undriven and multiply driven nets | none in any build | none | `make elab` |
| Lint | clean in every build | clean | `make lint` |
| Timing at the ASAP7 slow corner, 2.5 ns clock, full build | met, worst slack +3 ps with ideal clocks and +2 ps by the layout estimate, 425,716 cells with the LUT RAMs as black boxes | no negative slack | `make synth` |

## Known issues

- Spy/playback is not built. In the full build SPY_CTRL and the spy window
  answer SLVERR, so the case `register_map` fails there (known failure). It
  passes in the min build.
- Nine of the 33 mutants survive (listed in `dv/mutants/open.txt`). Eight
  change the reset value of a register that, by our reading of the RTL, is
  written before it is read. The ninth (M33) changes a tie-off of the min
  build that is only read together with a constant 0. No equivalence proof
  or killing test exists yet, and the requirement allows at most two
  waivers. An equivalence run on M33 was stopped after ten minutes in its
  partition step.
- The `cand_path` unit test fails in the reduced build with seed 1 and with
  seed 6 (isolation bits of one candidate during the upset phase). Seed 6
  fails in the same way without the pile-up changes, and the reduced build
  of that test is not part of `make test`.
- Veto and merge follow the specification's six-pass rule, so a chain of more
  than six maxima can keep an extra seed. A maximum two rows outside the core
  can be merged by two neighbouring regions, a limit of the four-tower halo.
- The Verilator build of the `row_pipe` unit testbench in the full build did
  not finish within 38 minutes, because the veto logic is fully unrolled. The
  top-level testbench builds in Verilator in about 4 minutes. `make test
  SIM=verilator` therefore cannot complete the full unit suite yet.
- The concurrent copies of the proof properties (`formal/sva.f`) run only in
  the team simulator, because Verilator refuses one of their sequences.
- The reduced build has unit tests and proofs but no top-level cases, since
  the model generates cases for the full and min builds only.
- `cand_count` covers one crossing with the row pipeline replaced by its
  contract, and `lane_recovery` covers one lane alone with an orbit of 16.
- Line and branch coverage is not measured yet. Layout, equivalence checking
  of the netlist and gate-level simulation have not been run.
- The RAM wrapper maps the LUT arrays to the PDK's 2048 x 39 macro under
  `DTAU_RAM_MACROS`, but synthesis has only been run with the RAMs as black
  boxes.

## Tool flow

The tool behind each step, its version, the simulator options for a random
start state and the measured build and run times are described in the Tool
flow notes in `tools/`.
