# Desna-TAU

Desna-TAU is the tau stage of a level-1 calorimeter trigger. It takes one
calorimeter region as a 16 x 36 grid of trigger towers on 36 framed input
links, finds tau candidates in every bunch crossing and sends the 12 best on
two framed output links. From the same seeds it builds e/gamma candidates
and sends the 12 best of those on two more links, from seeds of its own it
finds 9 x 9 jets and sends up to 12 on a third pair of links, and a seventh
link carries the regional ET, missing ET, HT and missing HT sums. The eighth
link carries the best di-tau pair found with the taus of the two
neighbouring regions in phi, which arrive on four exchange inputs. The block
runs on one 400 MHz clock, ten cycles per bunch crossing, on a fixed
schedule that never stalls. Only the AXI4-Lite
register port has backpressure. On every level-1 accept the readout sends
what the eight output links carried for the accepted crossing as a fragment
on a DAQ port with valid/ready backpressure, and raises `busy_o` to throttle
the timing system before anything is lost. Every input lane, exchange lane
and output link can carry a PRBS-31 test pattern instead of frames, so a
link can be commissioned and its bit error rate measured while the trigger
runs on the others.

Release 1.4.1 keeps the spy RAM contents across a reset that asserts at any
point of a cycle, times the release of the reset in every unit layout, and
brings the cycle rules of the Interface specification into line with the
design. The spy's RAM controls now come only from its own flops, which a
reset retimed to the clock clears, and every unit layout checks recovery
and removal at both corners with `rst_ni` budgeted from the reset
synchronizer.

Release 1.4 adds the PRBS link test: a checker on every input and exchange
lane, a generator in one output stage per output link, and the test
registers. A lane under test is taken out of the trigger like a dropped
link, and the readout keeps recording the frames the framers formed, with
the links under test marked in every fragment. Release 1.3.1 fixed the
misses of release 1.3. `busy_o` now follows the occupancies whatever
software writes to READOUT_CTRL, the readout is signed off by the layouts
of its three parts, the latency buffer meets with the default repair
settings, and the cases plant upsets in every derandomizer row.

Release 1.3 closes the readout on level-1 accept. Its order, its busy
rule, the DAQ port under backpressure and the window of recorded crossings
are proved on the reduced build and checked by concurrent copies in every
top-level test. Cover points reach every fragment flag, both occupancies at
their depths and thresholds, the L1A_LAT edges and a DAQ stall at every
word. The readout is synthesized in all three builds, laid out unit by unit
and in the whole reduced top, and runs at gate level with every DAQ word
checked. Release 1.2.1 fixed the sign-off misses of release 1.2.

Release 1.2 completed the requirements' later work with the di-tau
candidate exchange across phi. Release 1.1 (commit 1c98719) added
e/gamma identification, the 9 x 9 jet finder and the regional energy sums
to release 1.0 of the tau block (commit f9d253e). The measured results name
the revision they were taken on.

```
 link_rx_i[36]                                                             link_tx_o[0..3]
      |                                                                               ^
      v                                                                               |
 +----------------+  +----------+  +---------+  +----------+  +-----------+  +----------------+
 | dtau_link_lane |->| dtau_spy |->|dtau_grid|->|dtau_     |->|dtau_row_  |->| dtau_cand_path |
 | x 36           |  | capture, |  | two     |  |pileup    |  |pipe       |  | tau: calib,    |
 | rx, CRC,       |  | playback |  | buffers,|  | LUT,     |  | maxima,   |  | sort, iso LUT  |
 | elastic buffer,|  | (option) |  | nTT,    |  | subtract |  | clusters, |  | e/gamma: sort, |
 | link FSM       |  |          |  | H/E, FG |  | (option) |  | isolation |  | shape, H/E LUT |
 |                |  |          |  |         |  |          |  | e/gamma   |  | four framers   |
 +----------------+  +----------+  +---------+  +----------+  +-----------+  +----------------+
                                                      |       +-----------+  +----------------+
                                                      +------>|dtau_jet_  |->| dtau_jet_path  |--> link_tx_o[4..5]
                                                      |       |finder     |  | sort, jet LUT, |
                                                      |       |9 x 9 seeds|  | two framers    |
                                                      |       +-----------+  +----------------+
                                                      |                         | jets
                                                      |                         v
                                                      |       +--------------------------------+
                                                      +------>| dtau_energy_sums: tower sums,  |--> link_tx_o[6]
                                                              | jet sums, sums framer          |
                                                              +--------------------------------+

 exch_rx_i[4] (tau links 0, 1 of the regions below and above)
      |
      v
 +-----------------------------------------------------------------+
 | dtau_exchange: four exchange lanes (window, CRC, header checks, |
 | lane state), pair finder over the own taus of dtau_cand_path    |--> link_tx_o[7]
 | and the neighbour taus, di-tau framer                           |
 +-----------------------------------------------------------------+

 framer next words of links 0..7
      |
      v
 +-----------------------------------------------------------------+
 | dtau_out_stage x 8: output register, PRBS-31 generator and its  |--> link_tx_o[0..7]
 | select (OUT_TEST), tap register of the framer word              |
 +-----------------------------------------------------------------+
      | taps: the framer words in their pin cycles
      v
 +-----------------------------------------------------------------+
 | dtau_readout: l1a_i, ecr_i sampling and event number (dtau_l1a),|--> daq_tx_o
 | latency buffer of 512 crossings (dtau_latency_buffer),          |<-- daq_ready_i
 | derandomizer and fragment sender (dtau_derand,                  |--> busy_o
 | dtau_frag_sender)                                               |
 +-----------------------------------------------------------------+

 bc0_i --> dtau_timing (release timeline and crossing tag to every unit)

 axil_req_i/axil_rsp_o <--> dtau_csr (registers, counters, LUT and spy windows) --> irq_o
```

One RTL serves three builds, chosen by the configuration struct in
`dtau_pkg` or by a define where a tool cannot pass a struct parameter.

| Build | Define | Links | Grid | Sent per kind | Options |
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
- Double-buffered grid with the nTT pile-up count. It keeps each tower's
  ET, H/E code, fine-grain bit and validity.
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
- E/gamma identification on the tau seeds, in every build. Each kept seed
  gives an e/gamma cluster of the seed and its eight neighbours above the
  EG_THR threshold, plus the ET of the maxima the seed merged, saturated at
  12 bits, with an 8-bit shape. The e/gamma candidates are sorted by the
  same sorter module, looked up in a shower-shape LUT (2,048 words of 32
  decisions) and an H/E LUT (256 words of 16), both protected, scrubbed and
  committed like the tau LUTs, and sent on output links 2 and 3 in the same
  cycle as the tau frames.
- A 9 x 9 jet finder in every build (3 x 3 in the reduced build). A jet
  seed is a core tower above JET_THR that is the maximum of its window under
  a row-major asymmetric mask, tested on tower ET before pile-up
  subtraction so that neighbouring regions agree on it. The raw jet ET is
  the exact 16-bit sum of the 81 subtracted towers. At most one seed falls
  in each group of five core columns of a row, so six slots a row and 12
  jets a crossing hold every jet with no pre-sort. The jets are sorted by
  raw ET, calibrated from a protected jet LUT of 512 factors (two a word),
  and sent on output links 4 and 5 with their window and LUT quality bits.
- Regional energy sums in every build, on output link 6. The tower sums
  take the core towers above SUM_THR after pile-up subtraction: ET exactly,
  and Ex and Ey from one {cos, sin} coefficient pair per core row (signed
  16-bit registers with 14 fraction bits, set by the integrator for the
  region's phi). The jet sums take the sent jets above HT_THR: HT, MHTx and
  MHTy with the coefficients of each jet's row. The products are summed
  exactly and rounded once to 0.5 GeV, ties away from zero. The summary
  gives the jet count, the HT count, the invalid-link count and the pile-up
  and jet LUT error flags of the crossing, so partial or uncorrected sums
  are marked.
- Di-tau candidate exchange across phi in every build, on output link 7.
  Tau links 0 and 1 of the regions below and above arrive on
  `exch_rx_i[0..3]` and pass through four exchange lanes. Each checks the
  arrival window (word 0 up to two cycles late), framing, the CRC, the
  header (kind, link index, expected region ID, BX and BC0) and the
  playback and bank bits, and runs the input lanes' DOWN, ALIGNING, UP
  state machine. The pair finder tests every pair whose leading leg is one
  of our own taus (own taus against each other and against the taus of
  the used lanes, 59 pair tests a cycle) against DITAU_THR, two working
  points, the merge reach (wider for two merged legs of two regions) and
  the DR2 limits, and sends the best pair by sub-leading then leading key,
  the exact count of qualifying pairs and a status byte per lane. Words of
  a frame that failed a check never reach the result. Every output header
  carries the region ID and the playback bit of the crossing.
- Output word 0 leaves exactly 40 cycles after the last input word of the
  crossing on links 0 to 5, 45 cycles after it on link 6, because the jet
  sums need the last calibrated jets, and 48 cycles after it on link 7,
  because the pair result needs the neighbours' frames (target at most
  48), one crossing every ten cycles with no stall.
- AXI4-Lite register block with per-link status and counters, sticky errors
  with interrupt enables, LUT windows and the commit. `include/dtau_regs.h`
  gives the addresses and fields.
- Readout on level-1 accept in every build. The latency buffer keeps words
  0 to 8 of the eight output frames of the last 512 crossings (16 in the
  reduced build) as sent, with SECDED on every pair of words, in a one-port
  RAM with five fixed write and five fixed read cycles per crossing. An
  L1A in phase 0 accepts the crossing L1A_LAT crossings earlier. The
  derandomizer queues up to 16 fragments with data and 32 in all (4 and 8
  reduced), and the sender puts out 77-word fragments (header, event
  number, orbit, the 72 stored words, word count with the error flags,
  CRC-32), one word per cycle with no gap, 24 cycles after the L1A when
  nothing is queued. `busy_o` rises on either occupancy early enough for
  the 8 L1As (2 reduced) that the timing system may still send. Truncated
  and lost L1As, L1As skipped while disabled and uncorrectable pairs are
  flagged in the fragments and counted, and a gap flag marks the first
  fragment after any missing event.
- PRBS-31 link test in every build. Each of the 36 input lanes and four
  exchange lanes has a checker on its input register, which skips words
  whose 31 state bits are zero, locks after eight predicted words, then
  runs its own generator so that one flipped bit counts exactly one error,
  and loses the lock only after 16 errored words in a row. It counts bit
  errors (32 bits), words compared while locked (48 bits, read through a
  holding register) and lock losses (8 bits), all saturating, in a
  compare, popcount and add pipeline whose count enable is fixed at the
  compare. A lane under test is held DOWN with its towers invalid, counts
  no link error and raises no link interrupt, and rejoins by the normal
  rule when the test ends. Each output link can send the pattern instead
  of its frames (OUT_TEST), with one flipped bit per OUT_TEST_INJECT write,
  and returns to its frames only at a frame start. The readout records the
  framer words from a tap register beside each output register, and every
  fragment's trailer says which links sent the pattern for its crossing.
- Spy RAM of 64 crossings between the lane release and the grid (full and
  reduced builds). It captures the payload and link validity of 64
  consecutive crossings, or plays its contents to the grid in place of the
  released crossings, without moving the latency. Software reads and writes
  it through the SPY window while it is idle.

## Registers

The Interface specification gives every field, reset value and access
rule, and `include/dtau_regs.h` the addresses.

| Addresses | Registers |
|---|---|
| 0x00000 to 0x00028 | ID, CAPS, CTRL (relock), STATUS, ORBIT_LEN, RELEASE_LAT, SEED_THR, NTT_THR, LINK_MASK0/1, ORBIT_COUNT |
| 0x00030 to 0x00048 | ERR_STICKY (bits 0 to 18), IRQ_ENABLE, LUT_STATUS, LUT_COMMIT, LUT_ERR_COUNT, LUT_ERR_CAPTURE, DROP_COUNT |
| 0x0004C to 0x0007C | SPY_CTRL, EG_THR, EG_DROP_COUNT, JET_THR, JET_DROP_COUNT, SUM_THR, HT_THR, REGION_ID, EXCH_ID, EXCH_MASK, DITAU_THR, DITAU_WP, DITAU_DR2 |
| 0x00080 to 0x0009C | SUM_COEF of each core row |
| 0x000A0 to 0x000B8 | READOUT_CTRL (enable, L1A_LAT, BUSY_ON, BUSY_OFF), READOUT_STATUS (occupancies, high-water marks, busy), READOUT_EVENT, READOUT_L1A_COUNT, READOUT_LOSS_COUNT, READOUT_SKIP_COUNT, READOUT_ECC_COUNT |
| 0x000C0 to 0x000D0 | LINK_TEST0/1, EXCH_TEST, OUT_TEST, OUT_TEST_INJECT (write only) |
| 0x00100, 0x00200 | LINK_STATUS per link, EXCH_STATUS and EXCH_COUNT per exchange lane |
| 0x00400, 0x00800 | PRBS_STATUS of each input lane and EXCH_PRBS_STATUS of each exchange lane, four words each (state and lock losses, bit errors, words low and high) |
| 0x01000 to 0x11FFF | LUT windows, shadow and active banks |
| 0x20000 | spy window |

## Running

CI (`.ci/run`) installs what a fresh machine lacks, checks that the
simulators, synthesis and proof tools are on the path, and runs

```
make formal & make mutants              (beside all that follows)
make lint & make elab & make test BUILD=reduced
make coverage
make test & make test BUILD=min
```

so every unit test and top-level case runs in both simulators: `make test`
runs them in the team simulator and `make coverage` runs them again in
Verilator. Targets on one line run side by side, and their logs are
printed when they are done. CI stops if lint, elaboration or the reduced
unit tests fail. After that every target runs to its end, and CI fails if
any of them failed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang on `dtau_top` in each build, fails on any warning not waived in `lint/` |
| `make test` | every unit test in `dv/unit/` and every top-level case in `dv/tests/cases/`, in parallel |
| `make elab` | synthesis reads the whole design in each build and refuses latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | the whole suite of the full build in Verilator with line, branch and cover point counts, report in `build/coverage/report.txt`, fails below 90% of lines or branches of `rtl/` or on a cover point never hit |
| `make mutants` | applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL and checks the outcome the table gives it: killed by its test, equivalent to the RTL from reset at a unit's ports, or waived |
| `make formal` | SymbiYosys proofs on the reduced build, fails on a proof that fails, is undecided or times out |
| `make formal-eg_seed_count` | proof outside CI: the e/gamma seed count from the loaded grid to link 2 on the reduced top, about 8 to 15 minutes |
| `make formal-ditau_boundary_finders` | proof outside CI: two whole adjacent pair finders fed each other's taus report every boundary pair once, about 4 minutes |
| `make synth` | synthesis and timing of the whole top at the slow corner, `BUILD=` selects the build |
| `make synth-units` | the same for each large unit on its own |
| `make pnr` | release run outside CI: synthesis and layout of the reduced top at the WC and BC corners, report check, equivalence of the routed netlist with its RTL, then `make synth gate` |
| `make pnr-unit-<unit>` | the same layout, check and equivalence for one unit in `BUILD` |
| `make paths-unit-<unit>`, `make paths-top-<build>` | the worst endpoints and paths of a finished layout at each corner |
| `make gate` | the synthesized netlist of `make synth` runs a top-level case (`GATE_CASE`, default `good_crossing`) and a reset test from an unknown state |

`make test` takes these options (`make coverage` takes `SEED` and `JOBS`):

| Option | Default | Meaning |
|---|---|---|
| `TESTS` | all | space-separated names of unit tests and cases |
| `SEED` | 1 | seed of the cases, of the simulator and of the random start state |
| `BUILD` | full | `full`, `min`, or `reduced`, which runs the unit tests only, since the model makes no reduced top-level case |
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

Seed 1, on an 8-core machine, from one run of `.ci/run` on a clean clone of
main at revision 5244400 with an empty HOME, unless the row says otherwise.
Main differs from that revision in this README only.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Latency, last input word to output word 0 | 40 cycles on links 0 to 5, 45 cycles on link 6 and 48 cycles on link 7, in every crossing of every top-level case, error and exchange fault runs included, measured on each of the eight output links | at most 48, identical in every test | `make test` |
| Throughput | one crossing per 10 cycles, every output word checked at its cycle | no stall | `make test` |
| Link recovery, 64-crossing orbit | valid again at the first good crossing + 72, the bound | one orbit plus 8 crossings | `make test TESTS=link_drop_restore`, `make formal` (orbit 16) |
| LUT single-bit upsets | every one corrected and rewritten; longest wait 1,024 crossings in the active calibration and isolation banks, 205 and 410 in their shadow banks, 26 in the active and 29 in the shadow pile-up bank; shower shape 1,024 active and 410 shadow, H/E 128 active and 52 shadow, jet 128 active and 52 shadow | within one scrub pass (the Interface specification, Protected LUTs) | `make test TESTS="lut_upsets lut_pileup eg_lut_upsets jet_lut_upsets"` |
| LUT double-bit upsets | every one flagged in the summary word, ERR_STICKY, `irq_o`, LUT_ERR_CAPTURE (LUT, bank, replica and address checked exactly) and LUT_ERR_COUNT, and never written back; pile-up and jet LUT flags in the sums summary | every one flagged | `make test TESTS="lut_upsets lut_commit_ded lut_capture lut_pileup eg_lut_upsets eg_lut_capture jet_lut_upsets jet_lut_capture jet_pileup_ded sums_lut_ded"` |
| Energy sums | ET, Ex, Ey, HT, MHTx, MHTy, both counts and the flags of link 6 equal to the model in every crossing of every case; ties of both signs, coefficients +1.0, -1.0, 0 and -2.0 (0x8000), threshold edges, all-511 grids, links down and commits under traffic in the `sums_*` cases and the unit testbenches | | `make test` |
| Di-tau pair | leg words, count, DR2 and the status byte of every lane on link 7 equal to the model in every crossing of every case, with flights of 0 to 2 cycles, every exchange frame class, masked lanes, playback, a relocked neighbour, pair-rule commits under traffic and a ring of three regions; the unit testbenches check 708 exchange lane crossings and 430 pair finder crossings (count up to 354) | | `make test` |
| Readout latency, L1A to fragment word 0, nothing queued and DAQ ready | 24 cycles for every fragment of `readout_sustained` (48 fragments); every DAQ word of every top-level case checked against the model at its cycle | fixed, as the Interface specification states | `make test TESTS=readout_sustained` |
| Sustained L1A rate with the DAQ always ready | one L1A every eight crossings: 48 L1As, `busy_o` low, 3,696 words in 3,837 cycles, both high-water marks 2, nothing truncated or lost | one every eight crossings | `make test TESTS=readout_sustained` |
| Truncated and lost L1As | none with a timing system inside the reaction rule, from the payload (`readout_busy_rule`, ready low until busy, then 8 more L1As), from the descriptor count (`readout_busy_descriptors`) and with ENABLE cleared and set again while the derandomizer is full and `busy_o` high (`readout_enable_busy`); with the rule broken, 33 L1As in a row give 16 fragments with data, 16 truncated and 1 lost, the gap flag on the next fragment queued only (`readout_rule_broken`), in the full and min builds | none inside the rule | `make test TESTS="readout_busy_rule readout_busy_descriptors readout_enable_busy readout_rule_broken"` |
| LUT error counts | every LUT_ERR_COUNT read of the top-level cases checked exactly, both fields, against the scrub schedule of the Interface specification, per AR handshake cycle where the value moves; `lut_count_delay` fails with the event delay one cycle off either way | | `make test` |
| Readout upsets | single- and double-bit upsets planted at the derandomizer's RAM write port in each of rows 0 to 4: 13 pairs corrected and 7 uncorrectable, each checked at the trailer flags, the sent pair, READOUT_ECC_COUNT, sticky bit 18 and `irq_o` | every one corrected or flagged | `make test TESTS="readout_derand_write_upsets readout_buffer_upsets"` |
| PRBS link test at the top | every status word, count and state of the eight `prbs_*` cases equal to the model at its read cycle: lock before and after the timing lock, single, burst and random flips on input and exchange lanes (exactly one error per flipped bit), lock loss and relock, constant and empty-frame inputs never locking, clears and LINK_TEST writes around a flip, OUT_TEST and OUT_TEST_INJECT on every output link with the testbench's far-end checkers locked and counting exactly the injected errors, frames back at a frame start, fragments with the output test bits of exactly the crossings replaced, an exchange link measured across two regions of the ring, and a lane leaving test valid again within OL + 8 crossings; the latency of every link not under test unchanged | | `make test TESTS="prbs_lane_lock prbs_flips prbs_constant prbs_clear_timing prbs_out_test prbs_readout_links prbs_exchange_ring prbs_lane_recovery"` |
| Unit tests and top-level cases, team simulator | 141 passed, 0 failed in the full build and 141 passed, 0 failed in the min build (19 readout cases and 8 link test cases among them, and every older case with random L1As and a random-ready DAQ sink, all with the concurrent copies of the proofs), 24 unit tests passed, 0 failed in the reduced build | | `make test`, `make test BUILD=min`, `make test BUILD=reduced` |
| Unit tests and top-level cases, Verilator | full build 141 passed, 0 failed | | `make coverage` |
| Line and branch coverage of `rtl/` | lines 99.7% (3,618 of 3,629), branches 98.9% (1,114 of 1,126), exclusions with reasons in `dv/coverage/exclusions.txt`, 274 of 274 cover points hit, among them 105 on the readout and 33 on the link test (every checker state and transition, the saturation of each count, a clear meeting an add, the holding register of the word count, each OUT_TEST edge, lanes entering and leaving test) | 90% of lines and of branches, every cover point | `make coverage` |
| Mutants | 82 rows: 74 killed by their tests and 8 proved equivalent from reset at a unit's ports, none waived; the 16 rows drawn on the link test units (M67 to M82) all killed, and the three rows on the spy (M34 to M36) kept on their rewritten lines and killed | 30 caught, at most 2 waived | `make mutants` |
| Proofs | 43 proof tasks pass on the reduced build. The link test: `prbs_count` (a locked checker behind a channel that flips any bits counts exactly the flips, test bit and clear free; unbounded by induction), `prbs_constant` (a constant input never locks; unbounded), `lane_test_hold` (an input lane and an exchange lane under test stay DOWN, unused and quiet; unbounded), `out_frames` (an output stage not under test sends exactly its framer words, and the pattern and injection are right; unbounded) and `top_pins` (on the reduced top with the register port free, a link not under test carries its tap word; unbounded). The readout: `readout_order` (38 cycles), `readout_busy` (no truncation or loss with ENABLE, BUSY_ON and BUSY_OFF written at any time; unbounded with the sender cut, 56 cycles with it), `readout_hold` (unbounded; no gap, 46 cycles) and `readout_window` (both edges of the recorded window at a formal-only latency buffer of two crossings, 95 cycles). `top_latency` checks word 0 of the framer words of all eight links with every input free, the test bits included (150 cycles), and the older proofs are unchanged; depths in the Verification notes | | `make formal` |
| E/gamma seed count from grid to link 2 | passes at depth 60, one crossing, 691 s on the shared machine with the shared frame counter | | `make formal-eg_seed_count` |
| Latches, loops, undriven and multiply driven nets | none in any build | none | `make elab` |
| Lint | clean in every build | clean | `make lint` |
| Timing at the ASAP7 slow corner, 2.5 ns clock, RAMs as PDK macros | full build +13 ps by the layout estimate of synthesis and +89 ps with ideal clocks (724,864 cells, 166,686 flops, 67 RAM macros; revision 5ad5ab4), with recovery at +2,044 ps and removal at +163,806 ps, which are no check because synthesis leaves the reset net unbuffered; min build +75 ps and +79 ps (639,010 cells, 145,000 flops, 57 macros) and reduced build +7 ps and +122 ps (219,801 cells, 56,964 flops, 16 macros), both on revision 4e18259 | no negative slack | `make synth`, `make synth BUILD=min`, `make synth BUILD=reduced` |
| Timing of units alone, full build | jet finder +715 ps by the estimate and +723 ps with ideal clocks (revision c853103), tower sums +400 ps and +416 ps, energy sums +360 ps and +356 ps | no negative slack | `make synth-unit-jet_finder`, `make synth-unit-tower_sums`, `make synth-unit-energy_sums` |
| Layout of units alone, full build, WC and BC | every net routed, no router DRC violation and every routed netlist equal to its RTL from any state. The 17 sign-off units of revision b9a2128 meet setup, hold, recovery and removal at both corners, with `rst_ni` budgeted from the reset synchronizer (1,530 ps including a 1,400 ps reset tree allowance): worst setup +70 ps (grid, WC), worst hold +3.3 ps (latency buffer, WC), worst recovery +205 ps (pile-up stage, WC), worst removal +10 ps (exchange, BC). The readout is signed off by its three parts (L1A unit, latency buffer, derandomizer with the sender). The spy unit (revision 8e5bc10) meets setup (+55 ps at WC) and hold (+13 ps at BC) and has no clear or set pin left, its `rst_ni` reaching only the retimed reset as data | all nets routed, no DRC, no negative slack | `make pnr-unit-<unit>` |
| Layout of the reduced top at WC and BC, revision e047fe2 | 265,186 cells and 16 macros, every net routed, no router DRC violation, setup +84 ps (WC) and +673 ps (BC), hold +37 ps (WC) and +7.6 ps (BC), recovery +1,298 ps (WC) and +1,870 ps (BC), removal +192 ps (WC) and +80 ps (BC) at 11,057 clear and set pins, routed netlist equal to its RTL from any state in 91 s | all nets routed, no DRC, no negative slack | `make pnr-top-reduced` |
| Gate level, synthesized netlists | full build, revision 5ad5ab4 (the retimed spy): the reset test, `good_crossing` and `spy_reset` (resets in mid-capture and mid-playback, asserted at the falling clock edge) pass; full build, revision 5dd5b77: `prbs_out_test` passes (OUT_TEST and OUT_TEST_INJECT on every output link, 21,276 expected words checked at their cycles, among them 2,518 DAQ words, latency 40, 45 and 48 cycles on the links not under test); full build, revision 4e18259: `good_crossing` passes (4,491 link words and 84 DAQ words); reduced build, revision 4e18259: the reset test passes; min build: `good_crossing` last ran on revision 1971d2a; every reset test from an unknown state leaves every control output known, `daq_tx_o` valid low and `busy_o` high | pass | `make gate`, `make gate GATE_CASE=spy_reset`, `make gate GATE_CASE=prbs_out_test`, `make gate BUILD=reduced`, `make gate BUILD=min` |
| CI, `.ci/run` on a clean clone with an empty HOME | passed in 31 min 50 s on an 8-core machine: lint, elab and the reduced unit tests 88 s, coverage done at 993 s, both test builds side by side done at 1,910 s, proofs (43 tasks) and mutants (82 rows: 74 killed, 8 proved equivalent, none waived) done beside them | about 30 minutes | `.ci/run` |

Synthesis, layout, equivalence and gate-level figures were measured once on
a loaded machine and are described with the unit layouts in the Synthesis
and layout notes (`syn/README.rst`).

## Design review of the readout, the link test and the reset

The readout and link test plans were reviewed before their RTL was
written, and the proofs found one more case in the readout. AH and AI were
found later, by reading the constraints and the reset paths. The Design
review in `doc/` gives each failing case, its severity and the fix. Every
finding is covered as below.

| Finding | Fault in the plan | Covered by |
|---|---|---|
| R | payload error flags in the header, before the pairs are decoded | `readout_buffer_upsets`, `readout_derand_upsets`, `readout_derand_write_upsets` (every row), derandomizer unit testbench |
| S | rows of three phases written in one cycle of a one-port RAM | `readout_back_to_back`, latency buffer unit testbench, the latency buffer assertion, `make formal` (`readout_window`) |
| T | truncation while the timing system obeys busy | `readout_busy_rule`, `make formal` (`readout_busy`) |
| U | no-data fragments fill the descriptors with busy low | `readout_busy_descriptors`, `make formal` (`readout_busy`) |
| V | word count and CRC in one trailer word | every fragment of every top-level case, derandomizer unit testbench |
| W | gaps inside a fragment sent link by link | `readout_back_to_back`, `readout_sustained`, the DAQ sink, `make formal` (`readout_hold`) |
| X | lost L1A flagged on the wrong fragment | `readout_rule_broken`, `make formal` (`readout_order`) |
| Y | event numbers short after a relock, or after reset | `readout_relock`, `readout_reset_ecr` |
| Z | skipped L1As leave no gap flag | `readout_enable`, `make formal` (`readout_order`) |
| AA | last stored word placed at R(n) + 57 | `readout_l1a_lat_edges` |
| AB | ENABLE set with fragments queued raises busy twice | `readout_enable_busy`, derandomizer unit testbench, `make formal` (`readout_busy`, with ENABLE, BUSY_ON and BUSY_OFF free) |
| AC | a lane whose far end sends no frames never enters test | `prbs_lane_lock`, link lane and exchange lane unit testbenches, `make formal` (`lane_test_hold`) |
| AD | a checker locks on an all-zero stream | `prbs_constant`, checker unit testbench, `make formal` (`prbs_constant`) |
| AE | the readout tap moves the latency buffer's write slots | `prbs_readout_links`, output stage unit testbench, the latency buffer assertion that no read meets a write |
| AF | fragments do not show that a link sent the pattern | `prbs_readout_links`, `prbs_out_test`, latency buffer and derandomizer unit testbenches |
| AG | a clear or a test bit write drops part of a multi-bit error count | `prbs_clear_timing`, checker unit testbench, `make formal` (`prbs_count`, test bit and clear free) |
| AH | the reset release is timed in no unit layout of the full build | `make pnr-unit-<unit>` for every unit, whose report check fails on a missing or negative recovery or removal figure |
| AI | a reset that falls just before a clock edge writes a spy RAM row of another crossing | the RAM wrapper's check that a retained RAM's controls move only with the clock (`spy_reset` fails it on the old spy), `spy_reset_slots`, spy unit testbench |

## Known issues

- The readout is signed off by the layouts of its three parts (L1A unit,
  latency buffer, derandomizer with the sender). The wrapper holds no logic
  of its own, and the fragment sender's handshake paths with the
  derandomizer meet inside the derandomizer's layout, so neither is laid
  out for sign-off. The router warned during an earlier layout of the
  wrapper that a buffered net ahead of the clear pin of
  `u_latency_buffer.last_pair_q` may be disturbed by its neighbours. The
  flow checks no crosstalk after routing.
- The skipped, lost, no-data and truncated events of the L1A unit reach the
  counters of the register block with half the cycle budgeted at each end.
  Registering them would move those counts one edge later, so they stay
  as they are (the Synthesis and layout notes, Readout boundaries).
- The readout proofs are partly bounded (depths in the Verification notes).
  `readout_order` (every L1A once, in order, with consecutive event
  numbers and the gap flag) covers 38 cycles, which hold a full queue, lost
  L1As and two whole fragments. `readout_busy` proves no truncation or loss
  without a bound only with the sender cut and its fragment ends assumed,
  and checks those assumptions with the sender to 56 cycles. The no-gap
  part of `readout_hold` covers 46 cycles. `readout_window` reaches both
  edges of the recorded window only at a formal-only latency buffer of two
  crossings, to 95 cycles, which covers release latencies up to 8 cycles.
  At the real depths it neither closed by induction nor reached the oldest
  edge in 15 minutes. The rest is checked by the concurrent copies in every
  top-level test.
- The carry of a PRBS word count into its high word needs 2^32 words, so no
  top-level case reaches it. `prbs_clear_timing` reads WORDS_LO and then
  WORDS_HI of a running count, and the `csr` unit testbench drives counts
  past the carry into the register block.
- `prbs_readout_links` reruns the stimulus of `readout_back_to_back` with
  OUT_TEST on links 0, 6 and 7 in turn, and `prbs_out_test` adds random
  L1As with every output link under test in turn. The other readout cases
  are not rerun with OUT_TEST set.
- `prbs_lane_recovery` puts leaving test, the link mask, a relock and a reset
  in mid-test (with an access in the first cycle after it) in one run
  rather than one case each.
- The model masks the state bits of a PRBS status read in the one cycle
  after a test bit changes, and refuses a LINK_TEST write that may land
  while a crossing's counters move (R to R + 24), so the cases place those
  writes elsewhere. The Interface specification gives both exactly, so
  these are limits of the checks, not of the design.
- The PRBS clears of the register block are decoded from its write state,
  so they keep half the cycle at each end in the unit layouts.
- The readout error counts and sticky bit 18 are checked as settled by the
  trailer handshake, and sticky bits 16 and 17 within a few cycles, not
  cycle by cycle.
- The DAQ sink of the testbench checks `busy_o` only around reset. A late
  `busy_o` at other times is caught by the testbench's comparison with the
  model (planted faults in the Verification notes).
- The reduced build runs only the reset test at gate level, because the
  model makes no top-level case for it.
- Two of the index guards are caught only at the top: a scrub read of the
  wrong entry in the last |ieta| bin of the pile-up LUT fails
  `lut_pileup` but not the `pileup` unit testbench, and a wrong
  LINK_STATUS read of link 35 fails `all_links_down` but not the `csr`
  testbench or `register_map`.

- The pair finder claim (the best pair qualifies, none beats it, the count
  is exact) is proved in parts on the reduced build, for one crossing from
  reset: `ditau_best` proves every pair test against the rule (depth 11),
  and the fold of the cut pair results into the partials and into the
  result (depth 16). The finder against the whole reference as one proof,
  or its fold as one task, stays undecided. Later crossings rest on the
  concurrent copies that run in every top-level test.
- The tie rule of the pair finder (lower part, own first, then lower word)
  is proved for one crossing from reset, in the `ditau_best` fold tasks at
  depth 16. No top-level case produces a tie, so its simulator copies never
  meet one.
- `exch_unused` (a lane that is not used adds nothing to the pair or the
  count) covers one crossing at depth 16. The two-finder proofs across a
  boundary have no simulator copy, since each needs two finders.
- Exactly once across a boundary is proved on the ownership rule for any
  two taus and any rule (`ditau_boundary`, unbounded). The proof of two
  whole adjacent finders (`make formal-ditau_boundary_finders`, depth 11,
  219 s alone) runs outside `make formal`, and the lane wiring between
  regions is checked only by the ring testbench.
- The `ditau` task of the bank commit proof is bounded at 80 cycles, which
  covers the pair rule reads of the first three crossings after reset.
- The cover point of the largest pair count (354) is hit only by the pair
  finder's unit testbench, and no top-level case reaches it.
- The status word of link 7 is formed from the CRC check of a lane whose
  frame came two cycles late in the same cycle. In the whole full top the
  path from the exchange input register into the framer's output register
  has +1,307 ps with ideal clocks (`build/synth/full/exchange_status.txt`
  of `make synth`).
- The model refuses a REGION_ID or EXCH_MASK write whose handshake it can
  place only somewhere from R(n) - 2 to R(n) - 1, which happens when the
  write is queued behind a command whose response time is left open, so
  the cases issue these writes on an idle queue.
- The tie rule for two equal neighbour keys (lower lane, then lower word)
  cannot be seen at the outputs, since the two words and their source are
  then equal, so no test checks it.
- The ring testbench (three full tops) is the longest Verilator build. It
  took 13 minutes with one thread on a quiet machine, and it sets the
  length of `make coverage`.
- The link 7 part of `top_latency` has not been seen to fail: a copy of the
  proof with the offset one cycle off ran out of its 900 s limit without a
  counterexample, as for link 6.

- The tau and e/gamma maxima are found on tower ET after pile-up
  subtraction, as released. A halo tower is subtracted with our nTT and the
  same tower in its own region with that region's nTT, so next to a region
  edge two regions can disagree on a maximum within one tower. For example
  a maximum of 60 in our core row 10 and a tower of 62 in halo row 12: if
  our nTT subtracts 4 at the column of the 62 and the neighbour's subtracts
  0, both regions keep their maximum. The jet seeds are tested on ET before
  subtraction and do not share this limit.
- The jet and sums proofs on the reduced build are partly bounded. The
  seed proof (`jet_seeds`) is unbounded, but jet conservation
  (`jet_conserved`), the jet count (`jet_count`) and the tower ET of the
  sums frame (`sums_et`) cover one crossing, because a second costs about
  40 s a step. Ex, Ey, HT, MHTx and MHTy are not proved. They are checked
  against the model in simulation and by the unit testbenches of the
  tower and jet sums, and the assertions of both units run in every test.
- `top_latency` checks word 0 of link 6 at R + 51, but a copy of the proof
  with that offset one cycle off ran out of its 1,800 s limit without
  finding the failure, so that part of the proof has not been seen to fail.
  The simulator copy of the property and the assertion at the top check
  the same cycle in every top-level test.
- The mutant rows drawn on the jets and sums fell on the jet finder's
  delay line reset (M41), the pre-sort field of the jet path's drop output
  (M42), a tower sums adder (M43) and the invalid-link bit of the output
  header (M44). None of them is in the jet sorter key, the jet decision or
  the frame kind field itself, which only the unit and top-level tests
  check. The sixteen rows drawn on the readout fell on the
  derandomizer, the sender and the readout registers (M51 to M60), and on
  the L1A unit and the latency buffer (M61 to M66). M63 is killed only by an
  assertion of the latency buffer, since the flag it changes feeds nothing
  else.
- The existing cases leave SUM_THR, HT_THR and every coefficient at 0, so
  they check Ex, Ey, MHTx and MHTy only as 0. The vector sums are checked by
  the ten `sums_*` cases and the unit testbenches.
- The jet path testbench plants no LUT upset and swaps no bank under
  traffic. The jet LUT SEC and DED bits and factor 256 on an uncorrectable
  word are checked by the top-level jet cases only.
- The jet finder's threshold of a crossing is read in its last seed stage in
  the cycle that loads the next crossing's threshold, with no margin. An
  assertion guards it, and a stage added for timing must move the load.
- Jet sort overflow cannot occur in the full and min builds, and the
  reduced build has no top-level cases, so JET_DROP_COUNT is checked at the
  top only as 0 and cleared. The register block testbench checks its sum,
  saturation and clear.
- The review case of raw jet ET 41,391 cannot occur: the towers ahead of a
  seed in its window must be lower, so the largest raw ET is 41,351, which
  `jet_saturation` checks, together with an all-511 grid that has no jet.
- The link lane testbench never drives a frame start on a word with bit 31
  set, so a lane that lost such a start would pass it. The exchange lane
  testbench, whose headers set that bit, catches the same fault in the
  shared frame helpers.
- `dtau_row_pipe` is at about 600 lines of logic.
- The refactor that moved the pair schedule of both LUT decisions into
  `dtau_pair_lookup` and the LUT status merge into `dtau_lut_status` was
  checked by the tests, the proofs and a mutant, not by an equivalence
  check of the candidate path, which cannot synthesize its LUT RAMs.
- M38 (reset value of the sorter's list) is killed by the sorter's unit
  test only. As we read the decisions it cannot reach the outputs of the
  candidate path, but that is not proved.
- The e/gamma saturation cover points see a kept cluster at 4,095 and a
  clamped sum apart, not as one event, and the merged-cluster point counts
  only clusters with no neighbour included, where the merged ET shows at the
  row pipeline output.
- The `cand_count` proof starts its rows in cycle 1 with the pile-up init
  done, a state the real top reaches only later, and covers one crossing.

- Veto and merge follow the specification's six-pass rule, so a chain of more
  than six maxima can keep an extra seed. A maximum two rows outside the core
  can be merged by two neighbouring regions, a limit of the four-tower halo.
- The spy's RAM gate reads the first stage of its reset retimer, which can
  be metastable after an edge close to the fall of the reset. It has most
  of a cycle to settle before a RAM samples it. Zero-delay simulation
  cannot show the gate at work, so the RAM wrapper's check proves only that
  the controls move with the clock, and the argument that nothing sampled
  while the reset asserts reaches a RAM (the Microarchitecture notes, Spy
  RAM) is checked by reading, not by a test.
- `spy_reset_slots` resets in a payload cycle, a release cycle and the
  validity cycle of a capture, and reads back five of the 290 words of every
  slot. It places no reset while a spy window write is in flight, because
  the testbench cannot abandon a write that gets no response. The spy unit
  testbench resets in mid-write.
- No case cancels a capture and starts playback in the next crossing, where
  the validity write of the last captured crossing and the playback's
  validity read fall in one crossing at different steps.
- No case writes LUT words, resets and then checks that lookups and window
  reads return the defaults until the init pass ends. The LUT testbench
  resets only at the start.
- The testbench issues one AXI command at a time, so no top-level case
  queues a LUT window access behind another. The model's queueing rule is
  checked by its self-tests only, and the model applies it within one bank.
  `lut_window_pair` and `relock_unlocked` are the only cases that tell the
  corrected window and relock rules from the old ones.
- `make synth-units` reads the top constraints, so `rst_ni` is a false path
  in those syntheses. The unit layouts read the unit constraints, which
  time it.
- The equivalence checks of the mutants in the grid and the row pipeline run
  in the reduced build only. The full grid gave no answer within 900 s.
- The full top has not been laid out whole. Its units are laid out one by
  one, with the ports that a neighbour's flop drives or captures budgeted
  from that flop and the others at half a cycle (the Synthesis and layout
  notes, Constraints). The 300 ps wire allowance of those budgets has not
  been checked against a layout of the whole top, and neither has the
  1,400 ps allowance for the top's reset tree in the budget of `rst_ni`,
  which is scaled from two layouts of the reduced top whose trees differ by
  300 ps. A path straight from
  an input port to an output port of a unit pays the clock insertion delay
  on the input side only (the candidate path's `pu_init_done_i` to
  `lut_status_o` has +106 ps at WC).
- The pile-up stage laid out alone has a die sized for its 21,660 ports at
  4% utilization.
- The RAM macro Liberty files have a typical corner only, so the RAM paths
  are not derated at the slow corner. Routed netlists were not simulated,
  and there is no DRC beyond the router's own check and no LVS.
- Seed conservation is proven in parts in `make formal`. The row
  pipeline's count and the contract that `cand_count` assumes are proven on
  the reduced top over two back-to-back crossings (`seed_count`), and the
  path from the row pipeline to the summary words of all four links
  (`cand_count`) for one crossing under that contract. The single proof
  from the grid to the e/gamma summary word (`make formal-eg_seed_count`)
  covers one crossing, released in cycles 3 to 5 after reset, and takes 8
  to 13 minutes, so CI does not run it. No such proof has finished for the
  tau links. Every top-level test checks the whole chain of both kinds as concurrent
  assertions.
- The bank commit proof on the reduced top is bounded to 60 cycles (80 in
  its `ditau` task), also in its tasks on the jet and sums reads (the parts
  on the calibration, isolation, shower-shape, H/E and jet LUTs alone are
  unbounded). The pile-up LUT's own read and write-back paths are covered
  by its unit testbench only.
- `lane_recovery` proves the recovery bound for one lane alone with an orbit
  of 16.
- The concurrent copies of the proof properties (`formal/sva.f`) run only in
  the team simulator, because Verilator refuses one of their sequences.
- The reduced build has no top-level cases, since the model generates cases
  for the full and min builds only. CI runs its unit tests.
- LUT errors reach LUT_ERR_COUNT through a backlog that passes one event per
  cycle. Dense errors make the register lag, and events are lost once 65,535
  are waiting (the Interface specification, Error counting).
- The bound on refused spy accesses is checked only through the timing of
  the commands that follow them.
- CI took 31 min 50 s on an 8-core machine, just over the half hour it
  aims at. Coverage, whose Verilator builds hold the critical path, ends at
  about 1,000 s, and the two test builds and the proofs end together at
  about 1,900 s, of the 2,100 s limit that CI gives `make formal`. On a
  machine with 2 cores the run would be much longer.

## Tool flow

The tool behind each step, its version, the simulator options for a random
start state and the measured build and run times are described in the Tool
flow notes in `tools/`.
