Design review
=============

The plan was reviewed before design work by reviewers who had the
requirements and the plan only. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added the cases
marked with a letter, the review of the jets and energy sums added I to
M, the review of the di-tau exchange added N to Q, and the review of the
readout on level-1 accept added R to AA, and the review of the PRBS link
test added AC to AG. AH and AI were found after the link test had been
laid out, by reading the constraints and the reset paths, not by a review. The table
keeps each case, the fix now in the design, and the test or run that covers
it. "Planned" means the test is in the test plan but the part it covers is
not yet in RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - An UP lane loses ``valid`` after word 3. A write pointer that stops
       with ``valid`` lets the read pointer run on into words of an older
       frame, which are released as a good frame of stale towers.
     - high
     - The write pointer advances every cycle. Entries carry valid, start
       of frame and a trailer mark with the class, and a frame is good only
       with a good trailer mark at its tenth entry.
     - lane testbench (gap and stop mid-frame)
   * - 2
     - An ET bit flips (3 becomes 259) and the CRC fails. Validity applied
       only at the trailer lets the seed finder read 259 and build a fake
       candidate.
     - high
     - The grid read port gates ET with validity, so every reader sees an
       invalid tower as 0.
     - grid unit test, top case ``crc_large_tower``
   * - 3
     - A commit swaps banks and software writes the shadow at once, while
       the last crossing of the old bank has not made its isolation lookup.
     - high
     - The commit stays pending until the last crossing of the retiring
       bank has made its last configuration read. Shadow writes get SLVERR
       until then.
     - formal proof ``timing`` (bank changes only at a BX 0 release, pending
       until 64 cycles after the swap), register block unit test (shadow
       writes refused while pending)
   * - 4
     - A seed on core row 4 has a greater maximum on row 2, which is not
       evaluated, so two regions both claim the deposit.
     - high
     - Maxima are evaluated wherever the 3 x 3 fits (rows 1 to 14, columns
       1 to 34). The reduced build clips at its edge.
     - seed finder unit test (maxima on rows 1 and 14)
   * - 5
     - A U-shaped equal-ET plateau gives two maxima two columns apart, so
       "one seed per plateau" is false for wide plateaus.
     - medium
     - The property is restated as no two 8-adjacent maxima, so a plateau
       within 2 x 2 gives one maximum. Wide plateaus are documented.
     - seed finder unit test (2 x 2 at the core-halo edge, U shape), top
       case ``plateau_edge``
   * - 6
     - Three maxima where one is merged twice, one is lost, or a chain
       loses its first member.
     - high
     - Merging is a partition. Each suppressed maximum goes to exactly one
       owner.
     - row pipeline unit test (directed chains and owners, dense random
       grids), top cases ``merge_chain`` and ``dense_random``, model
       self-test
   * - 7
     - Priming the 9-row sums one row per cycle needs 16 row steps in a
       10-cycle crossing.
     - high
     - The priming stage reads rows 0 to 9 in parallel with an adder tree.
       The grid overwrite schedule is per row pair and checked by an
       assertion.
     - row pipeline test (back-to-back crossings), grid assertion
   * - 8
     - A scrub read of a shadow word, then a register write to it, then the
       scrub write-back of the old word loses the register write.
     - high
     - A scrub read and its write-back form one atomic pair, and window
       accesses to that replica wait.
     - LUT unit test (window write racing a scrub pair in the shadow bank)
   * - 9
     - Raw ET 40 with a small factor calibrates to 0, and the candidate word
       becomes all zero like an empty slot.
     - medium
     - The candidate word has a valid bit.
     - top case ``cal_factor_zero``
   * - 10
     - The recovery bound has no slack: with a 64-crossing orbit and the
       last bad frame on BX 0, the first valid crossing is 72 crossings
       later.
     - note
     - The specification counts it exactly, and the state update adds no
       crossing.
     - lane testbench, top case ``link_drop_restore``
   * - A
     - Spy-window access during playback, or with a capture armed before
       lock, waits for an idle RAM that never comes, and hangs the bus.
     - high
     - Spy-window accesses get SLVERR at once while capture is armed or
       running or playback is active.
     - spy unit test (window refused while armed with no release, during
       capture and playback and in the playback stop, cancel of a capture
       armed before lock)
   * - B
     - Maxima of 200, 180 and 160 in one column on rows 4, 6 and 8. The 180
       is merged into the 200, yet it still vetoes the 160, which is then in
       no candidate.
     - high
     - Only surviving maxima suppress others, resolved in six parallel
       passes. The 160 stays a seed. A chain longer than six can keep an
       extra seed and never loses energy, because exact one-at-a-time
       resolution has no bound on its passes (a snake of maxima across the
       grid).
     - row pipeline unit test (the 200/180/160 chain), top case
       ``merge_chain``, model self-test
   * - C
     - An isolation word with a double-bit error returns thresholds of 0,
       and a candidate with an isolation sum of 0 is then tight and loose.
       The same happens before the LUT init pass has finished.
     - medium
     - Both isolation bits are forced to 0 when the lookup was
       uncorrectable or made before init finished.
     - top case ``lut_not_ready``, candidate path unit test (double-bit
       upsets in isolation words)
   * - D
     - A link slips by exactly ten cycles. Its frame of BX 20 is released in
       the slot of BX 21 with good framing, CRC and ID, and enters the grid
       as valid.
     - high
     - A BX mismatch is a bad frame in every state. It invalidates its own
       crossing and takes the lane DOWN.
     - lane testbench, top case ``bx_slip``
   * - E
     - A link loses BX 61 and returns one cycle later from BX 62. The read
       pointer keeps the old phase, the lane goes DOWN only after the BC0
       frame has passed, and recovery takes 75 crossings against 72.
     - high
     - At every BX 0 the lane re-aligns when its read pointer does not
       point at an in-window anchor.
     - lane testbench, top case ``phase_change_bc0``
   * - F
     - A commit waits 100 orbits with the shadow scrubber held, so an upset
       in the shadow bank outlives several scrub passes.
     - medium
     - The shadow scrubber keeps running while a commit is pending and
       pauses only around the swap.
     - LUT unit test (shadow-bank upsets rewritten by the scrubber, which
       has no hold on a pending commit)
   * - G
     - Maxima of 120 at (6, 10) and 90 at (8, 10) with 5 at (7, 10). The 90
       is suppressed and owned by the 120, and the tau cluster merges it.
       A plain 3 x 3 e/gamma cluster of the 120 stops at row 7 and the 90 is
       no e/gamma seed, so 45 GeV leaves no trace on the e/gamma links.
     - medium
     - The e/gamma cluster ET adds the tower ET of every maximum its seed
       owns, and the e/gamma word carries the merged bit.
     - top case ``eg_merged_max`` (cluster ET 215 plus the included
       neighbours, merged bit set), top case ``eg_dense_random`` (random
       crossings with merge chains against the model), model self-test
   * - H
     - A double-bit upset in shower-shape bank 1 replica 1 word 0x5A3, and
       one in the H/E LUT. The 2-bit LUT field of LUT_ERR_CAPTURE has only
       code 3 left, so one of the two LUTs cannot be named.
     - medium
     - The LUT code is 3 bits, 3 for shower shape and 4 for H/E, and its
       high bit takes reserved bit 25, so bank, replica and address keep
       their positions. Capture priority is calibration, isolation, pile-up,
       shower shape, H/E.
     - top case ``eg_lut_capture`` (double-bit upsets in each e/gamma LUT,
       capture read back with LUT code, bank, replica and address), top case
       ``eg_lut_upsets`` (uncorrectable lookups in both LUTs)
   * - I
     - Reduced build, 3 x 3 jet window, ET 5 on reduced core columns 0, 2
       and 4 of one row and 0 elsewhere. All three towers are jet seeds, but
       two slots over groups of three columns put columns 0 and 2 in one
       group, and the one-hot select ORs their two keys into a false jet.
     - high (reduced build)
     - Groups are half width + 1 columns wide, and the slot count
       ceil(core columns / (half width + 1)) is derived in the package: six
       in the full build, three in the reduced build. At most 12 and 6 jets
       fit a crossing.
     - jet finder testbench in the reduced build (this row), assertion of
       one-hot slot selects in the jet finder
   * - J
     - Jet seed S = 60 on our core row 10 and H = 62 on halo row 12, which
       is core row 4 of the neighbour. Our nTT subtracts 4 at the column of
       H and the neighbour's subtracts 0, so we see 60 > 58 and the
       neighbour sees 62 > 60, and both regions send a jet.
     - high
     - The jet threshold and the maximum test use the tower ET before
       pile-up subtraction, which every region sees alike. The jet ET still
       sums subtracted towers. The tau and e/gamma maxima keep the released
       rule and share the hazard within one tower, which the README lists
       among the known issues.
     - top cases ``jet_region_pair_ours`` and ``jet_region_pair_theirs``
       (the two region grids with their own nTT, no jet in ours and exactly
       one in the neighbour's), ``pileup_dense`` (96 dense crossings with a
       random pile-up table, links 4 and 5 against the model)
   * - K
     - The sums frame leaves a few cycles after the other links, because
       ranks 5 and 11 are calibrated only for word 7 of the jet links. The
       MHT coefficient of rank 11 is then read after the pending window,
       which ended at the isolation decision, has closed, and a shadow
       write retried after SLVERR lands in the gap, so one crossing mixes
       banks.
     - high
     - SUM_THR, HT_THR and the coefficients are in the commit group. The
       last configuration read of crossing n is HT_THR for its last jet
       pair at R(n) + 52, so when crossing m is the first of the new bank
       the retiring bank is read for the last time at R(m) + 42, and the
       commit stays pending until R(m) + 64. The window did not need to
       grow.
     - top case ``sums_commit_traffic`` (coefficient and HT_THR shadow
       writes polled right after commit done with jets in flight, every
       crossing against the model), bank commit proof over the new
       registers, assertion of the last HT_THR read in the jet sums
   * - L
     - A double-bit error in a pile-up entry returns 0, so every tower of
       the crossing stays unsubtracted. Tau and e/gamma candidates get the
       LUT bit, but the jets carry no flag.
     - medium
     - The pile-up rule sets the LUT bit of every jet of the crossing, and
       the summary word of link 5 carries the pile-up SEC and DED flags. The
       same flags in the energy sums frame come with that frame.
     - top cases ``jet_pileup_ded`` (LUT bit on every jet of the crossing,
       pile-up DED on link 5) and ``sums_lut_ded`` (pile-up and jet LUT DED
       flags in the sums summary, LUT bits on the jets)
   * - M
     - The window is primed with rows 0 to 9 at once. A separable maximum
       that takes the row maxima first needs the 9-column maxima of rows 0
       to 8 in that cycle, 252 nine-wide maxima against 28 in every later
       cycle, or eight more cycles of latency.
     - medium
     - The jet finder takes the maximum of every grid column over the nine
       window rows first (36 a cycle), then the 9-column maximum for the 28
       core columns.
     - synthesis of the jet finder at 400 MHz (``make synth-unit-jet_finder``),
       latency measured on every output link in every top case
   * - N
     - Min build, eta column 10. S = 40 sits on our phi 7, M = 30 and X =
       50 on phi 1 and 3 of the region above (our grid rows 13 and 15, and
       no maximum is evaluated on row 15). We merge M into S (70) and the
       region above merges M into X (80). With threshold 60 and DR2 in [1,
       100] the region above reports (X, S) at dphi 4, although inside one
       region M goes only to X and there is no pair. The pile-up limit gives
       the same at dphi 4 and deta 2.
     - medium (false di-tau trigger)
     - When both legs come from two regions and both carry the merged bit,
       the pair also needs deta > 2 or dphi > 4.
     - top case ``ditau_finding_n`` (both crossings, our region above, the
       region below as a second model whose tau links feed lanes 0 and 1,
       no pair in either region), ``ditau_dense_random``
   * - O
     - The region above plays back with live header fields and a good CRC,
       so our live tau (300, eta 10, phi 6) pairs with its replayed tau
       (200, eta 12, relative phi 9) at DR2 13. With playback read live, a
       PLAYBACK = 0 write at R(m) + 3 also makes six crossings pair replayed
       local taus with live neighbour taus.
     - medium
     - The playback decision of each crossing goes into the tag and header
       bit 31. The pair finder uses a lane only when the tag bit is clear,
       and a neighbour frame with the bit set is unusable, in a class of its
       own that is not a bad frame.
     - top case ``ditau_finding_o`` (the region above replaying 16
       crossings, our PLAYBACK switched on and off twice with the handshake
       in R(n) + 2 to R(n) + 5, lane state, class and use checked on every
       crossing, playback counts and sticky bit 15 read)
   * - P
     - Region B relocks at our orbit 400, and both get LUT_COMMIT = 1000
       with new isolation tables and a tight sub-leading working point. We
       swap at our orbit 1000 and B at our 1401, so for 401 orbits our new
       rule is applied to tight bits from the old table of B.
     - medium (crossings mix configurations)
     - An exchange lane compares the bank bit of the neighbour header with
       the bank of the crossing and leaves the lane unused on a mismatch,
       in class bank, which is not a bad frame. The specification states
       that commit orbits are local counts.
     - top case ``ditau_finding_p`` (the region above relocked two orbits
       behind us, one commit orbit for both, bank class and no mixed pair
       until both have swapped)
   * - Q
     - REGION_ID is written to take effect at R(n) + 47. Links 0 to 5 of
       crossing n then carry the old ID and links 6 and 7 the new one. A
       lane mask read in different cycles by the status word and the final
       combine has the same hazard.
     - note
     - The region ID and the exchange mask are sampled once per crossing
       into the tag.
     - top case ``ditau_finding_q`` (REGION_ID and EXCH_MASK written with
       the handshake on both sides of the sampling cycle, eight equal
       headers and status bits that match the pair result in every
       crossing)
   * - R
     - One L1A with the derandomizer empty and the DAQ ready. The header
       leaves marked clean, and the last pair of link 7 is decoded 73 cycles
       later with a double-bit error, so corrupt data would leave under a
       clean header.
     - high (unflagged corruption)
     - The payload error flags go in the trailer, which leaves after the
       last pair is decoded, and the playback bit stays in the stored
       headers.
     - top cases ``readout_buffer_upsets`` and ``readout_derand_upsets`` (a double-bit upset in the last pair sent, single-bit upsets corrected, trailer flags, READOUT_ECC_COUNT and sticky bit 18), derandomizer unit testbench
   * - S
     - Links 0 to 5, 6 and 7 complete their word pairs at different phases,
       so 15 row pieces of different crossings would need 9 write cycles of
       10, three at once in one cycle, in a RAM with no write mask.
     - high (the buffer cannot be built as planned)
     - Skew registers delay links 0 to 5 by eight cycles and link 6 by
       three, so row p holds pair p of every link and is written whole at R
       + 55, 57, 59, 61 and 62. The other five cycles of each crossing read.
     - top case ``readout_back_to_back`` (L1As in consecutive crossings for a whole derandomizer depth, every fragment word against the model), the latency buffer unit testbench (every write and read cycle of the RAM port), the assertion of the latency buffer that no read meets a write, proof ``readout_window`` (no read meets a write, and the row read for an accepted crossing is that crossing's own write, at a formal-only latency buffer of two crossings to 95 cycles, which reaches both edges of the recorded window)
   * - T
     - Ready low, BUSY_ON 4 and a payload of 8. The timing system still
       sends L1As while it reacts to busy, and with BUSY_ON 1 busy is high
       at one L1A per eight crossings, because a fragment holds its slot 87
       cycles.
     - high (truncation while the timing system obeys busy)
     - The reaction rule (K = 8 L1As after busy rises, 2 in the reduced
       build) is in the specification. The payload holds 16 fragments (4),
       the descriptor FIFO 32 (8), and BUSY_ON is at most the payload depth
       minus K, a larger write being refused.
     - top case ``readout_busy_rule`` (ready low until busy, then K more L1As, no truncation and no loss), proof ``readout_busy`` (no truncation or loss with legal thresholds and a timing system that keeps the rule, unbounded with the sender cut, 56 cycles with it)
   * - U
     - L1A_LAT 500, BUSY_ON 4, ready low after lock. No-data fragments take
       descriptors but no payload, so with 3 data fragments the FIFO fills
       at a payload of 3 and the 17th L1A is lost with busy low.
     - high (lost L1A while the timing system obeys busy)
     - Busy is also raised by the descriptor occupancy, at the descriptor
       depth minus K.
     - top case ``readout_busy_descriptors`` (no-data L1As after lock with ready low, busy from the descriptor count, no loss), proof ``readout_busy`` task ``levels`` (unbounded)
   * - V
     - A word count and a CRC-32 in one 32-bit trailer word.
     - low
     - Two trailer words, 77 words a fragment.
     - every fragment of every top case, word count and CRC checked by the model with ``zlib.crc32``, derandomizer unit testbench
   * - W
     - Rows hold pair p of every link, so sending link by link needs 40 row
       reads a fragment and leaves gaps inside it.
     - low (gaps inside a fragment)
     - The payload is sent in row order, without the spare slots.
     - top cases ``readout_back_to_back`` and ``readout_sustained`` with ready high, the DAQ sink assertion that valid stays high inside a fragment, proof ``readout_hold`` (data held under backpressure, unbounded, and no gap inside a fragment, bounded at 46 cycles)
   * - X
     - Events 100 to 115 are queued with ready low and event 116 is lost.
       Event 100 leaves next and would carry the lost flag.
     - low
     - A pending gap bit goes into the next descriptor queued, and survives
       ECR.
     - top case ``readout_rule_broken`` (a timing system that breaks the rule: truncated fragments, a lost L1A and the gap flag on the next fragment queued only), proof ``readout_order`` (every L1A once, in order, with consecutive event numbers and the gap flag, bounded at 38 cycles)
   * - Y
     - After a relock an L1A before the next ``bc0_i`` has no phase and is
       dropped, so every later event number is one short with no flag.
       After reset, numbering restarts at 0 as after an ECR.
     - low
     - Before lock every strobe is an L1A with no data. A not-synchronised
       flag is set by reset and cleared by the first ECR.
     - top cases ``readout_relock`` (an L1A between a relock and the next ``bc0_i``) and ``readout_reset_ecr`` (fragments after reset before and after the first ECR)
   * - Z
     - The enable is cleared for three L1As and set again. Event numbers
       jump by three with no flag.
     - low
     - Skipped L1As are counted, and the first fragment queued after them
       carries the gap flag.
     - top case ``readout_enable`` (the enable cleared for three L1As and set again: skipped count and gap flag), proof ``readout_order``
   * - AA
     - The plan put the last stored word near R(n) + 57, but word 0 of link
       7 leaves at R(n) + 54, so word 8 leaves at R(n) + 62.
     - low
     - The figures are corrected, and the legal L1A_LAT range derives from
       R(n) + 62.
     - top case ``readout_l1a_lat_edges`` (L1A_LAT at both ends of its legal range and one step outside each)
   * - AB
     - Fragments are queued and ``busy_o`` is high. Software clears ENABLE,
       so ``busy_o`` falls, and sets it again before the queue drains.
       ``busy_o`` rises a second time over the same fragments, and the
       timing system may send K more L1As on top of those it sent after the
       first rise. Found by the busy proof, not by the review.
     - medium (lost L1A while the timing system obeys busy)
     - ``busy_o`` no longer depends on ENABLE. It is high when the timing
       unit is unlocked or H is set, so with ENABLE clear and fragments
       queued it keeps following the occupancies and cannot fall and rise
       again over the same fragments. Software may write ENABLE at any time.
     - proof ``readout_busy`` in ``make formal`` (no truncation or loss with ENABLE, BUSY_ON and BUSY_OFF free in every cycle within their legal ranges), top case ``readout_enable_busy`` (ENABLE cleared and set again with fragments queued), derandomizer unit testbench (ENABLE toggled with fragments queued, ``busy_o`` kept high)
   * - AC
     - The far end already sends PRBS (``valid`` high, no start of frame)
       and LINK_TEST is set. A test bit that waits for a frame boundary
       never takes effect, so the checker stays off and the lane keeps
       counting framing errors and raising interrupts.
     - high (the feature fails at its main use)
     - The checker and the suppression of counts and sticky bits start in
       the cycle after the write. Only the lane state and the tower validity
       wait for the next crossing boundary of the release timeline, which
       needs no frame on the link.
     - top case ``prbs_lane_lock`` (PRBS before and after lock, LINK_TEST
       set before and after the pattern starts), link lane testbench
   * - AD
     - A dead fibre with ``valid`` high and zero data, or frames of zero
       payload words: the checker loads the all-zero lock-up state of
       PRBS-31, predicts zeros and reports a lock with no errors.
     - high (false pass of a link)
     - SEARCH never loads a word whose 31 state bits are zero, and a lock
       needs eight predicted words in a row, which no constant input gives.
     - top case ``prbs_constant`` (all-zero, all-one and empty frames),
       checker testbench
   * - AE
     - The readout tap is taken at the input of the output register, so the
       latency buffer sees link 7 word 1 at R + 54 and four of its writes
       fall on read cycles of the one-port RAM.
     - medium (corrupt fragments)
     - The tap is a second register beside each output register, loaded
       from the framer word, so the buffer sees each word in its pin cycle.
     - top case ``prbs_readout_links`` (readout with OUT_TEST on links 0, 6
       and 7 in turn), the latency buffer assertion that no read meets a
       write, output stage testbench
   * - AF
     - OUT_TEST stays set on link 0 while the run takes data. Every fragment
       carries six taus that the downstream trigger never received, with
       nothing to say so.
     - medium (mislabelled DAQ data)
     - The output test bits of each crossing are stored with its frames and
       sent in the fragment trailer.
     - top case ``prbs_readout_links`` (OUT_TEST set and cleared around
       L1As), latency buffer and derandomizer testbenches
   * - AG
     - A word with three bit errors meets a clear and the count reads 1.
       LINK_TEST cleared in the cycle after a flipped word is compared
       counts the word but drops its error.
     - medium (the measurement depends on write timing)
     - The fate of each word is decided at the compare and travels with it
       as a count enable. A clear drops the words still in the pipeline,
       and an add on the edge of a clear stays whole.
     - top case ``prbs_clear_timing`` (clears and LINK_TEST writes at each
       cycle around a flip), checker testbench
   * - AH
     - The unit constraints read the top constraints, whose false path from
       ``rst_ni`` then covers every unit's reset port. The full build is
       signed off by unit layouts only, so no layout checks recovery or
       removal on any of its clear pins. A release that misses recovery at
       400 MHz lets the bits of one register leave reset in different
       cycles.
     - medium (reset values not guaranteed)
     - The unit constraints no longer read the false path. A unit's
       ``rst_ni`` is budgeted from the clock at a unit flop, with the
       synchronizer flop's clock to output and an allowance for the top's
       reset tree, and every unit layout reports and checks recovery and
       removal at both corners.
     - ``make pnr-unit-<unit>`` for every unit of the full build, the
       report check failing on a missing or negative recovery or removal
       figure
   * - AI
     - ``rst_ni`` falls a few hundred picoseconds before a clock edge while
       the spy captures crossing 9. The spy's mode, crossing and step flops
       and the lanes' word strobes clear through the reset tree, each at its
       own time, and the payload RAM sees its write enable still high while
       the address has moved to crossing 0. Row 0 of crossing 0, kept from
       an earlier capture, is overwritten.
     - high (spy contents lost on a reset, which the specification keeps)
     - Every request, write enable, address and write data pin of both spy
       RAMs comes from flops of the spy that change on clock edges only. The
       spy's control flops take a reset retimed to the clock by
       ``dtau_rst_edge``, capture and playback follow the spy's own step
       count, a window access runs from a copy of its request, and a gate
       that closes one edge ahead of the retimed reset keeps any value
       sampled while the reset asserts from reaching a RAM.
     - simulation check in the RAM wrapper that the controls of a retained
       RAM move only with a rising clock edge (``spy_reset`` fails it on
       the old spy), top case ``spy_reset_slots``, spy unit testbench
