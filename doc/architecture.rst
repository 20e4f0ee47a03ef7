Microarchitecture
=================

The block is a straight pipeline on one clock. Every unit works on a fixed
schedule keyed to the release of a crossing, so nothing in the datapath
stalls. Only the AXI4-Lite slave has backpressure.

.. code-block:: text

   link_rx_i[36] -> dtau_link_lane x 36 -> dtau_spy -> dtau_grid -> dtau_pileup -> dtau_row_pipe
                    (rx, CRC, elastic      (capture,   (double     (LUT and      (maxima, clusters,
                     buffer, link FSM)      playback)   buffer)     subtraction)  isolation, pre-sort)
     -> dtau_cand_path: dtau_calib -> dtau_sorter -> dtau_iso_decision
                        -> dtau_out_framer -> dtau_out_stage -> link_tx_o[0:3]
   dtau_pileup -> dtau_jet_finder -> dtau_jet_path: dtau_sorter -> jet LUT -> dtau_out_framer
                                                    -> dtau_out_stage -> link_tx_o[4:5]
   dtau_pileup, dtau_jet_path -> dtau_energy_sums: dtau_tower_sums, dtau_jet_sums
                                 -> dtau_sums_framer -> dtau_out_stage -> link_tx_o[6]
   exch_rx_i[4], dtau_cand_path -> dtau_exchange -> dtau_out_stage -> link_tx_o[7]
   dtau_timing (bc0_i, BX and orbit, release timeline, tag, commit)
   dtau_csr (AXI4-Lite, registers, counters, sticky errors, irq_o)

Schedule
--------

Cycle numbers are counted from R, the cycle in which the headers of a
crossing leave the elastic buffers (``rel_i.start``). The constants live in
``dtau_pkg``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - R - 3
     - earliest header arrival on the pins (window edge, A = 3): input
       register, CRC and class stage, buffer write
   * - R + p
     - entry p of the frame is read from every elastic buffer (combinational
       read at the pointer)
   * - R + 1 + i
     - playback reads spy RAM row i of the crossing (i = 0 to 7), and the
       RAM holds the row until its next read
   * - R + 2 + i
     - payload word i reaches the grid and is written into the buffer of the
       crossing's parity. The spy passes the replayed row from its RAM in the
       same cycle or writes the released word into its RAM
   * - R + 8
     - playback reads the stored link validity of the crossing
   * - R + 10
     - frame class, tower validity and link state update. The spy replaces
       the validity or, in a capture, registers it
   * - R + 11
     - the spy writes the captured validity into its RAM
   * - R + 11 to R + 13
     - nTT column groups, total and compressed value
   * - R + 12
     - the read side selects the buffer, gated towers into the read
       register
   * - R + 13
     - the grid shows every row of the crossing with its summary, and
       ``dtau_pileup`` reads the 18 entries of the crossing's nTT bin from
       the bank of its tag
   * - R + 14
     - the 18 entries are decoded and corrected, pile-up SEC and DED flags
   * - R + 15
     - every tower less the entry of its \|ieta\| bin, floored at 0
   * - R + 16 (GridPresent)
     - the grid shows every row of the crossing, gated, with nTT and the
       valid mask, until R + 25
   * - R + 16 to R + 20
     - ``dtau_veto`` finds every maximum of the grid, runs the six
       resolution passes two per cycle and picks the owners
   * - R + 16
     - ``dtau_jet_finder`` takes the crossing summary and the JET_THR of
       its bank
   * - R + 17
     - the jet window is loaded with grid rows 0 to 8 (0 to 2 in the
       reduced build)
   * - R + 18 + i to R + 20 + i
     - jet step i: window of core row i, column stage, seed stage and slot
       select. The window takes its next grid row in the step cycle, the
       last one at R + 24
   * - R + 21
     - the row pipeline loads the whole grid, the survivor map and the
       owner map into row shift registers
   * - R + 22 + i to R + 27 + i
     - row step i: maxima and neighbour choice, e/gamma neighbours and
       column sums, pre-sort ranks, e/gamma cluster sum, column sums, window
       sum, saturation
   * - R + 28 + i (RowOut)
     - the row pipeline gives core row i, up to four clusters
   * - R + 32 + i (JetRowOut)
     - the jet finder gives core row i, one slot per group of core columns
   * - R + 29 + i to R + 32 + i
     - four calibration lookups per row (LUT read latency 2), calibrated
       row into the sorter
   * - R + 29 + i to R + 32 + i
     - the e/gamma fields of row i wait in four register stages, so the
       e/gamma sorter takes the row together with the calibrated row
   * - R + 32 + i
     - the jet sorter takes jet row i, and the jet count of the crossing
       adds the jets of the row
   * - R + 42
     - sorted tau, e/gamma and jet lists of the crossing and the
       dropped-candidate counts
   * - R + 42 + k
     - jet ranks k and k + 6 are picked, with their compressed jet ET and LUT
       addresses
   * - R + 43 + k
     - isolation lookups for ranks k and k + 6, thresholds at R + 45 + k,
       and in the same cycles shower-shape, H/E and jet lookups for e/gamma
       and jet ranks k and k + 6
   * - R + 45 + k
     - jet words of ranks k and k + 6: factor select and the 16 x 10
       multiply into a register
   * - R + 46 + k
     - jet ET of ranks k and k + 6 shifted and saturated at 8191, complete
       jet words into the framer
   * - R + 46 (OutputOffset)
     - word 0 of six output frames (tau on links 0 and 1, e/gamma on
       links 2 and 3, jets on links 4 and 5), words 1 to 9 on the next nine
       cycles
   * - R + 45 (TowerSumsOut)
     - ET, Ex and Ey of the crossing shown to the sums framer for ten
       cycles
   * - R + 46 + k to R + 48 + k
     - jet sums of ranks k and k + 6: coefficient pair of the jet's row,
       products and HT_THR compare, accumulation. HT_THR of the last pair
       is read at R + 52 (LastConfigRead)
   * - R + 55 (JetSumsOut)
     - HT, MHTx, MHTy and the HT count shown to the sums framer for ten
       cycles
   * - R + 51 (SumsOffset)
     - word 0 of the sums frame on link 6, five cycles after the others,
       because the last jet pair is calibrated only at R + 51

The next crossing of the same parity overwrites row pair k of a grid buffer
from R + 23 + k, after the read side has moved to the other buffer at
R + 22, and an assertion in the grid checks that margin.

Release distribution
--------------------

The lanes are split into groups of six (``LaneGroupLinks``), six groups in
the full and min builds and one in the reduced build. Each group gets its
own registered copy of the release fields that lanes read (active, start,
phase, BX, BC0 flag and bank) and of the drop pulse, and each copy drives
only the six lanes of its group. The copies load the same next value as
``rel_q``, so they show the timeline in the same cycle and the schedule
above holds for every lane. The spy and the grid read ``rel_o`` itself. The
copies carry the ``keep`` attribute, because synthesis would otherwise join
the equal registers into one driver for all 36 lanes. Assertions in
``dtau_timing`` check that every copy agrees with ``rel_o`` while the
timeline runs, and the top checks that the lanes stay in lockstep.

With a release latency of 0 or 1 the first crossing is released in the cycle
after ``bc0_i``, so the input reaches the timeline within one cycle. To keep
that path short, ``bc0_i`` only decides the lock flag, the wait for the
first release, the orbit count, the active and start flags of the timeline
and its copies, and the commit swap. The other registers that a lock or a
first release loads are loaded with the same values in every cycle in which
the unit is unlocked or the timeline is stopped:

- the sampled orbit length, the lead to the first release, BX and phase of
  local time,
- the tag register of the timeline, which holds the tag of a first release
  (BX 0, BC0, orbit, bank after a pending commit, LUT ready, region ID and
  exchange mask). ``rel_o`` shows the last released tag while the timeline
  is stopped.

The orbit number of the next BX 0 release counts up in the cycle after such
a release starts, because nothing reads it before the next crossing
boundary.

Two pieces of lane logic were shaped by the same path:

- the alignment check at a BX 0 release reads the ``bc0`` flag of the tag
  instead of comparing the BX number with 0, because the check selects the
  elastic buffer read address and the compare sat in front of it,
- the CRC seed of a new frame is the CRC register ORed with the start of
  frame, which works because the seed is all ones. The start of frame is
  registered from the pins in four kept copies of eight loads each, in step
  with the input register.

Crossing tag
------------

The tag (``dtau_tag_t``) is loaded in two places. The timing unit loads
every field but the playback bit into ``rel_q`` on the edge that ends cycle
R - 1, from register outputs alone, so a crossing boundary samples REGION_ID
and EXCH_MASK in the same cycle as the LUT init flag. The grid copies the tag
from ``rel_o`` in cycle R and replaces the playback bit with ``playback_o``
of the spy, which is the spy's playback decision for the crossing in that
cycle. Every later stage takes the tag from the grid through ``dtau_xing_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Loaded by
     - Source
   * - ``bx``, ``bc0``, ``orbit``
     - ``dtau_timing``
     - release timeline
   * - ``bank``
     - ``dtau_timing``
     - active bank, or the new bank at a swapping BX 0 release
   * - ``lut_ready``
     - ``dtau_timing``
     - LUT init-done flag in cycle R - 1
   * - ``region_id``, ``exch_mask``
     - ``dtau_timing``
     - REGION_ID and EXCH_MASK in cycle R - 1
   * - ``playback``
     - ``dtau_grid``
     - ``playback_o`` of the spy in cycle R, 0 without the spy

The timing unit never sets the playback bit, and an assertion there checks
it. We left the decision in the spy because the spy already makes it in
cycle R from its own PLAYBACK state, and the grid samples the tag in that
cycle anyway, so the spy timing stays as it was.

``out_header`` in ``dtau_cand_pkg`` builds word 0 of every output frame
from the tag. It writes the kind in [24:22], the region ID in [30:25] and
the playback bit in [31], so the eight links of a crossing show the same
tag. The link validity and invalid flag it writes come from
``dtau_frame_words``, which every framer instantiates:

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``link_valid_i``
     - link validity of the crossing, sampled with ``frame_start_i``
   * - ``link_valid_o``
     - ``link_valid_i`` with the links past the build's NumLinks cleared,
       for the header and word 1
   * - ``link_invalid_o``
     - a link of the build is not valid (header bit 21)
   * - ``invalid_count_o``
     - NumLinks minus the valid links of the build, for the invalid-link
       count of the summary (6 bits)

The flag is the compare of the masked validity with the link mask and does
not wait for the count, which only the summary register takes. An
assertion checks that the flag is set exactly when the count is not zero at
every frame start.

In ``dtau_out_framer`` the CRC input selects its data word through four kept
copies of the word select, one per link and half word, each feeding 16
bits. A copy rotates on every formed word, as the one-hot select does, and
an assertion checks that each copy equals ``select_o``. The select alone
drove 34 loads in front of the XOR tree, and the jet framer missed by 0.5 ps
with ideal clocks (``make synth``, revision 98319fd). The select of the
framer itself still drives the ``sof`` and the CRC word.

Unit boundaries
---------------

Every module takes ``parameter dtau_cfg_t Cfg = dtau_pkg::CfgBuild``.

``dtau_timing``
  Inputs ``bc0_i``, the orbit length and release latency, a relock pulse, a
  commit request (valid and orbit), the LUT init-done flag, and the region
  ID and exchange mask (``region_id_i``, ``exch_mask_i``). Outputs
  ``rel_o`` (``dtau_rel_t``, one cycle per release cycle, with ``start`` at
  phase 0 and the tag of the crossing), ``lane_rel_o`` (the same timeline,
  one copy per group of lanes), ``drop_lanes_o`` (one cycle, every lane to
  DOWN, one copy per group) and ``status_o`` (``dtau_timing_status_t``). The
  commit logic lives here because the bank is a bit of the tag.

``dtau_link_lane``
  One lane: ``dtau_link_rx``, ``dtau_crc32``, ``dtau_deskew`` and
  ``dtau_link_fsm``. Parameter ``LaneIndex``. Inputs the link, ``rel_i``,
  ``drop_i`` and ``mask_i[1:0]`` (its mask bit in bank 0 and bank 1).
  Outputs the released payload word (``word_o``, ``word_valid_o``,
  ``word_index_o``), the tower validity of the crossing
  (``col_valid_o`` with ``col_valid_strobe_o``) and ``status_o``
  (``dtau_lane_status_t``).

``dtau_spy``
  Built where ``Cfg.HasSpy`` is set. Inputs ``rel_i``, the lanes' words and
  validity with their strobes, and the spy window request from the register
  block. Outputs the words and validity for the grid, ``playback_o`` and the
  window response. ``playback_o`` is high in the release cycle of a crossing
  that is played back. The control flops take the reset retimed by
  ``dtau_rst_edge``. Without the spy the top connects the lanes to the
  grid directly, ties the playback input of the grid to 0 and answers the
  window with an error.

``dtau_grid``
  Inputs ``rel_i``, the words and validity from the spy, ``playback_i``, and
  ``ntt_thr_i[2]``. Each buffer holds the ET, H/E code and fine-grain bit of
  every tower. Outputs ``et_o``, ``hoe_o``, ``fg_o`` and ``valid_o``, each
  ``[GridRows][GridCols]`` and gated by validity, and ``xing_valid_o`` with
  ``xing_o`` (``dtau_xing_t``: tag, nTT, compressed nTT and link-valid mask)
  at R + 13.

``dtau_pileup``
  Three register stages between the grid and the row pipeline in every
  build, so all builds keep the same latency. Inputs the grid outputs, the
  active bank and the pile-up window request. Outputs the subtracted grid,
  ``raw_et_o`` (the gated towers before subtraction, for the jet seeds)
  and ``xing_o`` with ``pu_sec`` and ``pu_ded`` at GridPresent, the window
  response, and the LUT init-done flag, event counts and capture, which
  ``dtau_cand_path`` merges into the LUT status. In builds with pile-up it
  contains ``dtau_pileup_lut``. In the min build the stages are plain
  registers and the window answers with an error. H/E code and fine grain
  (``hoe_i``, ``fg_i``) pass through the three stages unchanged in every
  build. ``raw_et_o`` takes a last register of its own beside ``et_o``,
  except in the min build, where it is ``et_o`` itself.

  The \|ieta\| bin of a grid column (abs(ieta) - 1) is ``ieta_bin(Cfg, col)``
  in ``dtau_pkg``. The pile-up stage, ``dtau_clusterer`` and the jet finder
  all call it, so their LUT addresses number the bins the same way. The
  clusterer keeps the low four bits, which hold every core bin.

``dtau_row_pipe``
  Contains ``dtau_veto`` (maxima, resolution passes and owners over the
  whole grid), ``dtau_seed_finder``, ``dtau_clusterer``, ``dtau_eg_cluster``
  and ``dtau_isolation``. Inputs the pile-up stage outputs, ``seed_thr_i[2]``
  and ``eg_thr_i[2]``. Outputs ``row_valid_o``, ``row_index_o``,
  ``clus_o[RowKeep]`` (``dtau_cluster_t``, pre-sorted, with the tau and
  e/gamma fields of each kept seed) and ``xing_o``, which is valid in every
  row cycle and has its seed, pre-sort overflow and unmerged counts final in
  the last row cycle.

  ``dtau_eg_cluster`` builds the e/gamma cluster of every core column in the
  same two stages as the tau core. The first compares each tower of the
  three rows once with the e/gamma threshold and registers the sum of the
  included towers of every column, with the seed always counted in its own
  column. The second adds the three column sums to the merged ET that
  ``dtau_clusterer`` already holds for the tau cluster and saturates at
  4095. H/E code and fine grain of the core rows are loaded with the grid and
  shifted with the survivor map, so only the seed's own are kept.

``dtau_jet_finder``
  Jet seeds, window sums and slot select, one core row per cycle (see Jet
  finder). Inputs the pile-up stage outputs before and after subtraction,
  the crossing strobe and summary at GridPresent and ``jet_thr_i[2]``.
  Outputs the rows of jet slots and ``xing_o`` from R + JetRowOut.

``dtau_cand_path``
  The tau branch (calibration, sort, isolation decision, output framer) and
  the e/gamma branch (sort, ``dtau_eg_decision``, output framer), with their
  four LUTs. Inputs the row pipeline outputs, the calibration, isolation,
  shower-shape and H/E window requests (``dtau_win_req_t``), the pile-up
  LUT status and the jet LUT report (``jet_lut_i``). Outputs
  ``link_tx_o[4]`` (links 0 to 3 of the top), the window responses,
  ``lut_status_o`` (``dtau_lut_status_t``), ``drop_o`` and ``eg_drop_o``
  (``dtau_drop_t``), and the tau frame for the exchange (see below). The
  LUT status sums the events of all six LUTs, and its
  capture takes calibration first, then isolation, pile-up, shower shape,
  H/E and jet. Both decisions set the LUT quality bit of every candidate of a
  crossing with ``pu_ded``, and both framers copy ``pu_sec`` and ``pu_ded``
  into their summary words.

  One ``dtau_sorter`` serves all three kinds. Its candidate type is a
  parameter that must have the fields ``valid``, ``et``, ``phi`` and
  ``eta``, and it ranks by ``et``, then lower phi and lower eta, with a key
  as wide as ``et``. ``RowSlots`` sets the candidates per row, ``RowKeep``
  for tau and e/gamma and ``jet_slots(Cfg)`` for jets (see Jet path). The
  schedule does not depend on it, so every instance gives its list ten
  cycles after row 0. The tau instance sorts
  ``dtau_cand_t`` by calibrated ET and the e/gamma instance sorts
  ``dtau_eg_cand_t`` by cluster ET. The e/gamma fields of the kept seeds are
  delayed by the four cycles of calibration, so both sorters see the same
  rows in the same cycles, carry the same crossing summary and give their lists
  in the same cycle.

  Both decisions are built on ``dtau_pair_lookup``, which holds what they
  share: the pair counter that picks ranks k and k + NumOut/2, the lookup
  stage, the two cycles of wait for the LUT read, the rule for an
  uncorrectable word or a crossing released before init, the position fields
  of the candidate word, the SEC and DED flags of each LUT over the crossing
  and the output stage. Its candidate, address and LUT word types are
  parameters. Each decision keeps only its addresses and its decision bits.
  ``dtau_iso_decision`` compares the isolation sum with the two thresholds,
  and ``dtau_eg_decision`` selects the shape and H/E bits from the words of
  its two LUTs.

  ``dtau_eg_decision`` reads ranks k and k + 6 in the cycle the isolation
  decision reads its pair, one port per rank in each e/gamma LUT, so the
  last configuration read of a crossing stays at R + 48 and inside the
  commit hold. It tells both LUTs the bank one cycle ahead, as calibration
  and isolation do. ``dtau_out_framer`` takes the frame kind as a parameter
  (``Kind``, a ``dtau_out_kind_e``). The kind goes into header bits [24:22].
  Only the tau kind carries nTT and the unmerged count in its summaries, and
  the jet kind leaves the pre-sort count out of header bit 18 and summary
  bits [13:7]. The shape and H/E events take the calibration and isolation
  places of the summary on link 3.

  ``dtau_out_frames`` holds the frame start and the framers of both paths.
  It delays the first sorted list of a crossing by three cycles into the
  frame start (R + 45) and drives one ``dtau_out_framer`` per link pair,
  with ``Framers`` and the kind of each framer as parameters. The candidate
  path instantiates it with the tau and e/gamma framers and starts both
  from the tau list, which the e/gamma list matches cycle for cycle. The
  jet path instantiates it with the jet framer alone.

  The tau frame leaves the candidate path for the exchange as the tau
  framer sees it:

  .. list-table::
     :header-rows: 1

     * - Port
       - Cycle
       - Content
     * - ``frame_start_o``
       - R + 45
       - the tau framer forms word 0
     * - ``frame_xing_o``
       - R + 45
       - crossing info that the framer samples, with the tag
     * - ``sort_overflow_o``
       - R + 45
       - tau sort overflow
     * - ``tau_valid_o``, ``tau_index_o``, ``tau_word_o[2]``
       - R + 46 + k
       - own tau pair k (ranks k and k + NumOut/2) from the isolation
         decision, the words that leave as words 2 + k of links 0 and 1

  ``dtau_lut_status`` merges the init flags, event counts and captures of
  the six LUTs into ``lut_status_o``, each LUT at its capture code.
  Several LUTs can report events in one cycle (up to 12 calibration, 6 for
  each of the other RAM LUTs and 20 pile-up). The counts of one cycle are
  summed in a register stage of their own and then added to a 16-bit backlog
  that leaves as one ``ev_sec`` or ``ev_ded`` pulse per cycle, so no event
  is lost below 65,535 waiting events, at the cost of a late count when many
  arrive together. The sum and the backlog update missed the clock in one
  cycle. The capture is delayed by the same stage, so ``cap_valid`` stays
  beside the ``ev_ded`` pulse of its event, two cycles after the LUT reports
  it.

``dtau_jet_path``
  Jet sort, jet LUT, calibration and the framer of links 4 and 5 (see Jet
  path). Inputs the jet finder rows and crossing summary, the active bank
  and the jet window request. Outputs ``link_tx_o[2]``, the window
  response, ``lut_report_o`` (``dtau_lut_report_t``: init flag, event
  counts and capture of the jet LUT, for the status merge in
  ``dtau_cand_path``) and ``drop_o`` (``dtau_drop_t`` with the jet sort
  overflow and a pre-sort of 0, valid at R + 42 like ``eg_drop_o``).

``dtau_csr``
  The AXI4-Lite slave with ``axil_req_t`` and ``axil_rsp_t`` as type
  parameters, and ``win_req_t`` and ``win_rsp_t`` for the windows. It
  decodes the address, runs the write and read channels and the read
  multiplexer, and drives ``irq_o``. The thresholds leave per bank on
  ``seed_thr_o``, ``ntt_thr_o``, ``eg_thr_o`` and ``jet_thr_o``, and the
  link masks on ``link_mask_o``. It contains two ``dtau_csr_decode``
  (one for each channel), ``dtau_csr_regs``, ``dtau_csr_exch``,
  ``dtau_csr_readout``, ``dtau_csr_window``, ``dtau_csr_counters`` and one
  ``dtau_csr_link_count`` per link. Counter clears check the write strobes
  only, since the commit check applies to shadowed registers, so the commit
  pending input does not reach the link counters. The SUM_COEF write
  enable is formed from a kept flop that holds the SUM_COEF select, loaded
  with the decode, and the AXI valids join it last. The decode types
  (``sel_e``, ``win_e`` and ``decode_t``) and ``next_count``, the
  saturating count used by every register module with its width as an
  argument, are kept in ``dtau_csr_pkg``.

``dtau_csr_decode``
  The address map. It turns an AXI address into the register select, the
  register index and the window word, and refuses any address that is not
  word aligned.

``dtau_csr_regs``
  The control registers, both banks of the shadowed configuration group
  (SEED_THR, NTT_THR, EG_THR, JET_THR, SUM_THR, HT_THR, SUM_COEF, the link
  masks and the di-tau pair rule), the sticky errors and the interrupt
  flop. The register block passes it one write strobe per register and the
  bank that software writes. The sticky bits of the exchange (9 to 15) are
  set here from the events of the exchange lanes whose ``masked`` bit is
  clear, as the input lanes set bits 1 to 6. Bits 16 to 18 are set from
  the lost, strobe and uncorrectable events of the readout status.

``dtau_csr_exch``
  REGION_ID, EXCH_ID and EXCH_MASK, and the counts of EXCH_STATUS and
  EXCH_COUNT for each exchange lane. The counts are 8 bits, saturating,
  and an event in the cycle of a clear leaves the count at 1. A write
  clears only the counts of the register it names. The lane state is
  passed straight through, as in LINK_STATUS, but the class of the last
  frame is registered. The lane drives the class and the events of crossing
  n together in R + 59, so the class and the counts both change on the edge
  that ends that cycle, and a read with its AR handshake in R + 60 or later
  sees both.

``dtau_csr_readout``
  READOUT_CTRL, READOUT_STATUS, READOUT_EVENT and the four readout count
  registers. The seven addresses decode to one select, and the sub-block
  takes byte address bits [4:2] as the register index. It refuses a write
  to READOUT_EVENT and a READOUT_CTRL value outside the limits of the build
  (L1A_LAT from 6 to D + 107, BUSY_ON from 1 to Fp - K, BUSY_OFF from 1 to
  the BUSY_ON written with it). A write to READOUT_STATUS raises
  ``readout_marks_clear_o`` from a flop in the cycle after its handshake
  only, and the derandomizer sets the marks on the edge that ends that
  cycle. No path runs from the AXI request to the port. The counts are 16
  bits, saturating, and an event in the cycle of a clear leaves the count
  at 1. Occupancies, marks, busy, the flags and the event number are read
  straight from ``readout_status_i``.

``dtau_csr_window``
  Forwards one window access at a time to the unit that owns the window, in
  handshake order, and holds the request until that unit answers ``done``.
  The request carries the word address and all 32 data bits. A LUT unit
  drops the bits above its word width on a write and reads them as 0, so the
  register block needs no width per window.

``dtau_csr_counters``
  LUT_ERR_COUNT, LUT_ERR_CAPTURE, DROP_COUNT, EG_DROP_COUNT and
  JET_DROP_COUNT. The e/gamma path shares the tau seeds and pre-sort, so
  only the e/gamma sort overflow (``eg_drop_i.sort``) is summed, and the
  pre-sort count of ``eg_drop_i`` is ignored. Jets have no pre-sort, and
  only ``jet_drop_i.sort`` is summed.

The exchange adds these ports to ``dtau_csr``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Content
   * - ``region_id_o``
     - ``logic [RegionIdBits-1:0]``
     - REGION_ID [5:0], sampled into the tag by the timing unit
   * - ``exch_id_o``
     - ``logic [1:0][RegionIdBits-1:0]``
     - [0] EXCH_ID [5:0] (region below), [1] EXCH_ID [13:8] (region above)
   * - ``exch_mask_o``
     - ``logic [NumExchLanes-1:0]``
     - EXCH_MASK [3:0], sampled into the tag by the timing unit
   * - ``ditau_rule_o``
     - ``dtau_pair_rule_t [1:0]``
     - DITAU_THR, DITAU_WP and DITAU_DR2 of bank 0 and bank 1
   * - ``exch_status_i``
     - ``dtau_exch_status_t [NumExchLanes-1:0]``
     - state, last class, mask bit and event pulses of each exchange lane

REGION_ID, EXCH_ID and EXCH_MASK are not shadowed, so software can write
them during a pending commit. The pair rule follows the other shadowed
registers. Both banks reset with DR2 max at 1,023.

The readout adds these ports to ``dtau_csr``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Content
   * - ``readout_ctrl_o``
     - ``dtau_readout_ctrl_t``
     - READOUT_CTRL fields, used by the L1A unit and the derandomizer
   * - ``readout_marks_clear_o``
     - ``logic``
     - one-cycle pulse of a READOUT_STATUS write, in the cycle after its
       handshake, from a flop
   * - ``readout_status_i``
     - ``dtau_readout_status_t``
     - occupancies, marks, busy, flags, event number and event pulses of
       the readout

The register block decodes every window to one of seven ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Windows
     - Word address
   * - ``cal_win_req_o``
     - CAL_SHADOW, CAL_ACTIVE
     - byte address [11:2]
   * - ``iso_win_req_o``
     - ISO_SHADOW, ISO_ACTIVE
     - byte address [12:2]
   * - ``pu_win_req_o``
     - PU_SHADOW, PU_ACTIVE
     - byte address [11:2], 32b + i
   * - ``spy_win_req_o``
     - SPY, SPY_CTRL
     - byte address [16:2], 0x8000 for SPY_CTRL
   * - ``eg_shape_win_req_o``
     - EG_SHAPE_SHADOW, EG_SHAPE_ACTIVE
     - byte address [12:2]
   * - ``eg_hoe_win_req_o``
     - EG_HOE_SHADOW, EG_HOE_ACTIVE
     - byte address [11:2]
   * - ``jet_win_req_o``
     - JET_SHADOW, JET_ACTIVE
     - byte address [11:2]

The active-bank windows set ``active`` in the request. Addresses past the
build's LUT size answer SLVERR without a request.

The top connects the exchange to the rest of the block as below. The
exchange lanes take the drop of lane group 0, so they go DOWN in the same
cycle as the input lanes.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
   * - ``exch_rx_i[4]``
     - top port
     - ``dtau_exchange``
   * - ``drop_lanes_o[0]``
     - ``dtau_timing``
     - ``dtau_exchange`` (``drop_i``)
   * - tau frame exports
     - ``dtau_cand_path``
     - ``dtau_exchange``
   * - ``exch_id_o``, ``ditau_rule_o``
     - ``dtau_csr``
     - ``dtau_exchange``
   * - ``region_id_o``, ``exch_mask_o``
     - ``dtau_csr``
     - ``dtau_timing``
   * - ``status_o``
     - ``dtau_exchange``
     - ``dtau_csr`` (``exch_status_i``)
   * - ``link_tx_o``
     - ``dtau_exchange``
     - ``link_tx_o[7]``

Assertions in the top check that link 7 has ``valid`` and ``sof`` exactly
DitauOffset - OutputOffset (8) cycles after link 0 has them, and never
without link 0 having them 8 cycles before.

Jet finder
----------

``dtau_jet_finder`` reads the grid only while the pile-up stage shows it
(R + 16 to R + 25) and keeps no copy of the whole grid. It holds a window of
2h + 1 grid rows, h being the jet half width, and steps it down one core
row per cycle. Every stage works on the 36 grid columns that a window of the
core can reach (8 in the reduced build).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``raw_et_i``
     - in
     - ``[GridRows][GridCols][EtBits]``
     - tower ET after validity gating, before subtraction (U)
   * - ``et_i``
     - in
     - ``[GridRows][GridCols][EtBits]``
     - tower ET after subtraction (E)
   * - ``valid_i``
     - in
     - ``[GridRows][GridCols]``
     - tower validity
   * - ``xing_valid_i``, ``xing_i``
     - in
     - logic, ``dtau_xing_t``
     - crossing strobe and summary, at GridPresent
   * - ``jet_thr_i``
     - in
     - ``[2][ThrBits]``
     - JET_THR of both banks, the tag bank selects
   * - ``row_valid_o``, ``row_index_o``
     - out
     - logic, ``[3]``
     - core row i at R + JetRowOut + i
   * - ``jets_o``
     - out
     - ``dtau_jet_t [jet_slots(Cfg)]``
     - slot g holds the seed of core columns g(h + 1) to g(h + 1) + h,
       with its raw and compressed raw ET, or all zero
   * - ``xing_o``
     - out
     - ``dtau_xing_t``
     - the crossing summary as it came in, from row 0 to the last row

The seed test is a maximum over the window on a key of raw ET above the
inverted row offset in the window. Within a column the key alone decides,
and between columns a tie goes to the earlier column, which completes the
row-major order of the specification. The key of every tower of a window is
then different, and a tower is a seed when the greatest key of its window
is its own and its raw ET is above the threshold. We take the maximum
column first, so the window needs no priming burst:

- Window (R + 17, then one step per cycle). The window is loaded whole one
  cycle after the crossing strobe, from a registered copy of it, so the
  strobe port does not enable the window flops with half a cycle left.
  Each step shifts the rows up and loads the next grid row at the bottom.
- Column stage. For every grid column, the greatest key of the window rows,
  taken in groups of three rows with three compares made in parallel, the
  column sum of E and an invalid flag.
- Seed stage. Triples of neighbouring columns are compared in the same way.
  Each triple serves three core columns, and every core column takes the
  greatest of its three triples (one in the reduced build). The seed bit
  needs the winner at the centre and the winner's raw ET above the
  threshold. The winner index takes three values in two bits, and the
  fourth selects the third triple, so the select is defined for every
  index. The window sum of E adds the three triple sums, 16 bits exact,
  and the window flag ORs their invalid flags.
- Slot select. A seed's window spans h + 1 core columns of its row, so
  every group of h + 1 core columns holds one seed at most. The seed bits of
  a group are the one-hot select of its slot, with no encoder and no
  sort.
- Delay line. The slot rows wait 12 stages, the last of which drives the
  outputs, so row i leaves at R + 32 + i with the tau rows of the
  calibration. This is the narrowest place in the unit for the wait.
  Between the first two stages every slot takes its compressed raw ET
  (``comp``, the count of JetCompTable entries at or below the raw ET),
  which the jet path needs for the LUT address. A slot without a jet
  compresses ET 0 to 0, so empty slots stay zero.

The crossing summary and threshold are taken with the strobe. The next
crossing arrives at R + 26, before row 0 leaves, so the summary moves to a
second register at R + 25 and into ``xing_o`` with row 0.

Assertions at the end of the module check that:

- every slot select is one-hot or zero,
- the compressed ET of every output slot is that of its raw ET,
- no two seeds of a crossing lie inside one window, against the seeds of
  the last h rows and those of the same row,
- the seeds of every row equal its valid slots, so the seed count of a
  crossing equals its valid slot entries,
- no seed stage runs in the cycle after a crossing strobe, because the
  strobe loads the threshold of the next crossing in the cycle of the last
  seed stage,
- row 0 leaves JetRowOut - GridPresent cycles after the strobe, the rows
  follow one another and stop after the last core row, and every valid slot
  belongs to its row and its column group with empty slots all zero.

The row stream checks (row 0 cycle, no load while the rows stream,
consecutive rows, no row after the last, empty slots zero and no valid slot
outside a row) are in ``dtau_row_stream_sva``, which the jet finder and
``dtau_row_pipe`` instantiate at their end with their own row delay, slot
count and slot type. The slot type must have a ``valid`` field.

Synthesis of the unit alone in the full build (``make synth-unit-jet_finder``,
revision c853103) gave these figures at the slow corner with a 2.5 ns clock:

.. list-table::
   :header-rows: 1

   * - Cells
     - Registers
     - Slack, estimate (ps)
     - Slack, ideal (ps)
   * - 43,469
     - 9,969
     - +715
     - +723

The window holds about 6,200 of the registers and the delay line about
2,200.

Jet path
--------

``dtau_jet_path`` takes the jet rows at R + 32 + i, in the cycles in which
the tau sorter takes the calibrated rows, and follows the e/gamma branch
from there. Word 0 of links 4 and 5 therefore leaves at R + 46 with the
other four links.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``row_valid_i``, ``row_index_i``
     - in
     - logic, ``[3]``
     - core row i at R + 32 + i
   * - ``jets_i``
     - in
     - ``dtau_jet_t [jet_slots(Cfg)]``
     - slots of the row, raw jet ET
   * - ``xing_i``
     - in
     - ``dtau_xing_t``
     - crossing summary, read with the last row
   * - ``win_req_i``, ``win_rsp_o``
     - in, out
     - ``win_req_t``, ``win_rsp_t``
     - JET_SHADOW and JET_ACTIVE windows
   * - ``link_tx_o``
     - out
     - ``dtau_link_t [2]``
     - links 4 and 5 of the top
   * - ``lut_report_o``
     - out
     - ``dtau_lut_report_t``
     - jet LUT init flag, events and capture, to ``dtau_cand_path``
   * - ``drop_o``
     - out
     - ``dtau_drop_t``
     - jet sort overflow at R + 42
   * - ``jet_valid_o``, ``jet_index_o``, ``jet_word_o``
     - out
     - logic, ``[PairBits]``, ``[2][32]``
     - pair k of calibrated jet words at R + 46 + k, the words the framer
       takes, to the energy sums
   * - ``frame_start_o``, ``frame_xing_o``, ``sort_overflow_o``
     - out
     - logic, ``dtau_xing_t``, ``[5]``
     - frame start of links 4 and 5 at R + 45, with the crossing summary and
       jet sort overflow the framer samples
   * - ``jet_events_o``
     - out
     - ``dtau_lut_events_t``
     - jet LUT SEC and DED of the crossing in the calibration places, as the
       framer samples them with the summary word at R + 53

The jet count is the number of valid slots of the crossing, summed row by
row. The sorter checks seed conservation against the seed count of the
summary it is given, so the jet path gives it the jet count in that field
and a pre-sort of 0. The sorted summary then carries the jet count to the
framer, and the sorter's own assertion becomes jet conservation. The jet
path checks it a second time on its own list, together with a jet count at
most ``jet_max(Cfg)``.

The jet sorter is ``dtau_sorter`` with ``RowSlots`` = ``jet_slots(Cfg)`` (6
in the full and min builds, 3 in the reduced build), so it holds 48 slots
(12 reduced) and ranks on the 16-bit raw ET. Only 12 jets (6 reduced) can
occur in a crossing, but any one row can hold a jet in every slot. The sort
overflow output stays 5 bits wide, which is enough for those counts.

The lookups reuse ``dtau_pair_lookup``, with the jet word positions as
parameters and ``WordEt`` clear, so it writes valid, eta, phi, the window
flag and the LUT flag, and leaves bits [30:18] to the calibration. Ranks k
and k + 6 (k + 2 reduced) read replicas 0 and 1 of ``u_jet_lut`` at
R + 43 + k, in the slots of the isolation lookups, and the bank goes to the
LUT one cycle ahead, so the jet LUT scrubs in the cycles of the e/gamma
LUTs. The address is {\|ieta\| bin, c[4:1]} for compressed jet ET c, which
the jet finder forms in its delay line and which travels beside the raw ET
through the sorter. The pick cycle therefore only selects the pair and
registers its address, with no compare behind the pair select. An assertion
checks c against the raw ET of every valid jet that enters the jet path.
c[0] and the LUT ready bit of the crossing follow the pair through three
register stages to the cycle its word arrives.

The multiply is split over the two cycles before the framer. With the LUT
word, the factor select and a whole 16 x 10 product in one cycle, the full
top missed the clock with ideal clocks, by 14 ps with the select in front of
one multiplier and by 234 ps with both factors multiplied and the product
selected after:

- R + 45 + k. The factor is bits [19:10] of the word for odd c and [9:0] for
  even c. An uncorrectable word arrives from the LUT as its default, both
  factors 256, so it needs no select of its own. The raw ET times the low
  five and the high five factor bits are registered, 21 bits each, with the
  raw ET itself.
- R + 46 + k. The two halves are added, the high one shifted by five.
  Bits [25:8] of the sum, or the raw ET for a crossing released before
  init (factor 256), are saturated at 8191 and placed in [30:18] of the word
  from the pair schedule, and the framer registers the word.

The LUT flag (word bit 9) is set by the pair schedule for an uncorrectable
word, a crossing released before init or ``pu_ded``, and only the first two
replace the factor. Jet LUT SEC and DED over the crossing take the
calibration places of the summary on link 5, and ``pu_sec`` and ``pu_ded``
their own places.

An assertion at the top checks that links 4 and 5 start every frame in the
cycle of link 0, and the latency proof checks word 0 of links 0 to 5 at
R + 46 and of link 6 at R + 51.

Synthesis of the unit alone, with the LUT RAMs as black boxes, meets every
register-to-register path at the slow corner with ideal clocks. The worst
is the product register, by 240 ps in the full build and 342 ps in the
reduced build. These figures are of the whole multiply in one stage,
before it was split. The jet rows miss the half-cycle input budget of a
unit run by up to 154 ps (57 ps reduced) at the sorter compare. In the top
they come from the output flops of the jet finder, so that path has the
whole cycle. The synthesis of the whole top with the jets is given in the
Synthesis and layout notes.

Energy sums
-----------

``dtau_energy_sums`` (``u_energy_sums`` in the top) contains the tower part
``u_tower_sums``, the jet part ``u_jet_sums`` and the framer of link 6,
``u_sums_framer``. The tower part reads the subtracted grid while the
pile-up stage shows it and keeps only the running sums. The framer builds
the sums frame on the schedule of the other framers, five cycles later.

Tower sums
~~~~~~~~~~

``dtau_tower_sums`` takes one core row per cycle and works on it in six
register stages, so the row sum, the multiply and the accumulation each
have cycles of their own.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``et_i``
     - in
     - ``[GridRows][GridCols][EtBits]``
     - tower ET after validity gating and subtraction (E), R + 16 to R + 25
   * - ``xing_valid_i``, ``xing_i``
     - in
     - logic, ``dtau_xing_t``
     - crossing strobe and summary at GridPresent, only the bank is read
   * - ``sum_thr_i``
     - in
     - ``[2][ThrBits]``
     - SUM_THR of both banks
   * - ``coef_i``
     - in
     - ``dtau_coef_t [2][MaxCoreRows]``
     - SUM_COEF of both banks, one pair per core row
   * - ``sums_valid_o``
     - out
     - logic
     - one-cycle strobe at R + TowerSumsOut (R + 45)
   * - ``sums_o``
     - out
     - ``dtau_tower_sums_t``
     - ET, Ex and Ey, rounded, held from the strobe for ten cycles

Row i is 0 to 7 (0 to 3 in the reduced build). Every step is timed by a
delay line of the crossing strobe, whose taps are one-hot in a crossing
period and serve as the row selects.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - R + 16
     - SUM_THR of the crossing's bank and the bank bit are registered
   * - R + 17 + i
     - core row i is read from ``et_i``, every tower at or below SUM_THR
       (9-bit compare) is cleared, and the row is registered
   * - R + 18 + i
     - four partial sums of seven towers (one in the reduced build)
   * - R + 19 + i
     - row sum T(i), 14 bits, and the coefficient pair of row i from the
       bank that travelled with the row
   * - R + 20 + i
     - each coefficient split into its low byte, taken unsigned, and its
       signed high byte, and T(i) multiplied by each half
   * - R + 21
     - the accumulators are cleared
   * - R + 21 + i
     - the halves added into T(i) x C(i) and T(i) x S(i), 31-bit signed
       products
   * - R + 22 + i
     - the products and T(i) are added to the accumulators
   * - R + 30
     - Ex and Ey rounded, ET copied, into the result register
   * - R + 35
     - result into the held register
   * - R + 44
     - held result into ``sums_o``, shown with ``sums_valid_o`` at R + 45
       and held until R + 54

The accumulators are 33 bits for Ex and Ey and 17 bits for ET. Every
product is at most 14,308 x 2^15 in magnitude, so the sum of eight fits
in 33 bits with no saturation. Rounding adds 2^13 to a positive sum and
2^13 - 1 to a negative one and keeps bits [32:14], which is the
specification's rule with ties away from zero. The sign bit picks the
addend, so the round stage is one 33-bit add.

The row read is zero in every cycle that reads no row, and so is every
product behind it, so the accumulators add in every cycle and need no
enable. They are final at R + 30 (R + 26 in the reduced build) and the next
crossing clears them at R + 31, so the rounding reads them at R + 30 in
every build. The next crossing's result is rounded at R + 40, before this
one leaves at R + 45, which is why the result waits in a held register. We
keep three result registers of 55 bits instead of delaying the row stream,
since the results are the narrowest point of the pipeline.

With the whole 15 x 16 multiply in one stage, and the accumulators loaded
by row 0 through a select in front of the add, the unit missed the clock
by 31 ps with ideal clocks, at the product register. The multiply is
therefore split into two halves added in the next stage, as in the jet
calibration, and the accumulators are cleared a cycle ahead instead.

.. list-table::
   :header-rows: 1

   * - Storage, full build
     - Bits
   * - strobe delay line
     - 29
   * - SUM_THR and bank, bank of two stages
     - 12
   * - gated row
     - 252
   * - partial sums
     - 48
   * - row sum and coefficient pair
     - 46
   * - product halves and row sum
     - 104
   * - products and row sum
     - 76
   * - accumulators
     - 83
   * - result, held and output registers
     - 165

The bank bit travels with the row to the coefficient read. The next
crossing's strobe reloads the bank register at the end of the cycle that
reads the coefficients of row 7, which would leave that read no margin.

Synthesis of the unit alone in the full build
(``make synth-unit-tower_sums``, revision eb75459) gave these figures at
the slow corner with a 2.5 ns clock. The worst path is the 33-bit
accumulator add.

.. list-table::
   :header-rows: 1

   * - Cells
     - Registers
     - Slack, estimate (ps)
     - Slack, ideal (ps)
   * - 4,643
     - 813
     - +400
     - +416

Assertions at the end of the module check that:

- crossings are at least one crossing period apart, which keeps the taps
  one-hot,
- ``sums_valid_o`` follows ``xing_valid_i`` by exactly
  TowerSumsOut - GridPresent cycles, and ``sums_o`` is known at the strobe
  and stable for the nine cycles after it,
- ET equals the sum of the row sums of the crossing, which are kept beside
  the datapath and follow the result to the output.

Sums framer
~~~~~~~~~~~

``dtau_sums_framer`` has the ports of ``dtau_out_framer`` for one link,
without the candidate inputs, and adds ``tower_i`` and ``jet_i``. The frame
start comes at R + SumsFrameStart (R + 50), and word w is formed at
R + 50 + w and leaves at R + 51 + w.

.. list-table::
   :header-rows: 1

   * - Word
     - Formed at
     - Read
   * - 0
     - R + 50
     - crossing summary, jet sort overflow and start events
   * - 1
     - R + 51
     - mask, registered at frame start
   * - 2 to 4
     - R + 52 to R + 54
     - ``tower_i``: ET, Ex, Ey
   * - 5 to 7
     - R + 55 to R + 57
     - ``jet_i``: HT, MHTx, MHTy
   * - 8
     - R + 58
     - ``jet_i.ht_count`` and ``late_events_i``
   * - 9
     - R + 59
     - CRC

Word 5 is the first that needs the jet sums. They are shown from R + 55,
because the last jet pair reaches the framers only at R + 51 and must
still be multiplied, accumulated and rounded. Word 0 is therefore formed
five cycles after that of the other six links,
which puts link 6 at a latency of 45 cycles. The tower sums are ready long
before and are held until word 4 has been formed.

Both framers take their word index, word select, header link validity and
the invalid-link count of the summary from ``dtau_frame_words``. The index
returns to 0 after the CRC word, and the select is one-hot in flops loaded
from the next index, so the CRC input is an AND-OR of the ten words with no
decode in front of it. The CRC register
returns to its seed after each frame. The header comes from
``out_header`` in ``dtau_cand_pkg``, which both framers call, with kind 3
and the jet sort overflow in bit 18. The summary keeps the jet LUT and
pile-up events in bits [1:0] and [5:4] and clears the isolation places
[3:2], so bits [12:0] equal those of link 5.

Assertions check that no frame starts inside a frame, that the word select
matches the index, that the CRC is at its seed between frames, that every
frame has ten words, and that the crossing summary, the sums and the late
events are known in the cycles that read them.

Jet sums
~~~~~~~~

``dtau_jet_sums`` reads only the valid bit, the calibrated ET [30:18] and the
phi index [12:10] of each jet word.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``jet_valid_i``, ``jet_index_i``
     - in
     - logic, ``[PairBits]``
     - pair k at R + 46 + k
   * - ``jet_word_i``
     - in
     - ``[2][32]``
     - jet words of ranks k and k + 6 (k + 2 reduced)
   * - ``bank_i``
     - in
     - logic
     - bank of the crossing, sampled with every pair
   * - ``ht_thr_i``
     - in
     - ``[2][HtThrBits]``
     - HT_THR of both banks
   * - ``coef_i``
     - in
     - ``dtau_coef_t [2][MaxCoreRows]``
     - SUM_COEF rows of both banks
   * - ``sums_valid_o``
     - out
     - logic
     - strobe at R + 55 (JetSumsOut) in every build
   * - ``sums_o``
     - out
     - ``dtau_jet_sums_t``
     - HT, MHTx, MHTy and HT count, held from the strobe for ten cycles

Each stage holds one multiply or one add:

- R + 46 + k. The two jet words are registered with the coefficient pair of
  each jet's phi row. The ET field leaves the saturating add of the jet path
  in this cycle, so it enters the registers with no logic in front. The phi
  field comes from a register of the pair schedule and drives the row
  select.
- R + 47 + k. Each ET is compared with HT_THR of the bank. This is the last
  configuration read of the crossing, at R + 52 for the last pair (R + 48
  in the reduced build). Each coefficient is multiplied in two bytes, the
  low byte unsigned and the high byte signed, so every jet gives four byte
  products of 21 bits, exact.
- R + 48 + k. The byte products of the jets that are valid and above HT_THR
  are added to their own sums, a low and a high sum of 25 bits for each
  vector sum, with 17 bits for HT and 7 for the HT count. Pair 0 loads the
  sums instead of adding, so nothing is cleared between crossings.
- R + 54. Each vector sum is joined and rounded, and the output register is
  loaded. The high sum plus the low sum shifted right by 8, plus 2^5, is the
  sum plus one half, divided by 2^8 and truncated. Its bits from 6 up are
  therefore the sum rounded half up. A negative sum exactly half way takes a
  second adder with 2^5 subtracted instead, which gives a result one lower,
  as ties away from zero require.

The reduced build finishes its sums at R + 49 and waits for the same load,
so the framer sees one schedule in every build.

The byte split and the register copies come from synthesis of the full top,
where the area-saving adders of synthesis left these paths short with ideal
clocks:

- A whole 13 x 16 product in one stage missed by 224 ps.
- With the products of a jet below HT_THR cleared at the product register,
  synthesis moved the clear to the multiplier inputs, behind the compare,
  and the byte products missed by 210 ps. The clear is now made in the
  accumulator stage. Each byte product has its own kept copy of the enter
  bit there, because one enter register with a fan-out of 72 in front of the
  three-input add missed by 90 ps in the unit alone.
- With one ET register feeding the four byte multipliers of a jet, the byte
  products missed by 177 ps. Each multiplier now has its own kept copy of
  the ET register.

Assertions at the end of ``dtau_jet_sums`` check that:

- the pairs of a crossing arrive in order from pair 0, with known words and
  bank,
- the strobe comes exactly JetSumsOut - JetWordOut cycles after pair 0, and
  never without it,
- HT_THR is read for the last time at R + 46 + NumOut / 2, and an
  elaboration check keeps that at or before LastConfigRead,
- the HT count is at most the number of jets sent, and HT at most the sum
  of their ETs.

Synthesis at the slow corner with a 2.5 ns clock, in the full build at
revision e07d00c, gave these figures for ``dtau_energy_sums`` alone (``make
synth-unit-energy_sums``) and for the whole top with the sums (``make
synth``):

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Slack, estimate (ps)
     - Slack, ideal (ps)
     - Jet sums, ideal (ps)
   * - unit
     - 10,170
     - 1,628
     - +360
     - +356
     - +356
   * - whole top
     - 628,364
     - 146,232
     - +95
     - +73
     - above +208

The worst path of the unit is the CRC of the sums framer by the estimate
and a high byte sum of the jet sums with ideal clocks. In the whole top the
worst paths are in the jet finder (estimate) and a lane CRC (ideal), and no
path of the energy sums is among the 200 worst endpoints, the last of which
has +208 ps with ideal clocks.

Energy sums unit
~~~~~~~~~~~~~~~~

``dtau_energy_sums`` connects the three parts and drives link 6.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``et_i``
     - in
     - ``[GridRows][GridCols][EtBits]``
     - tower ET after validity gating and subtraction, R + 16 to R + 25
   * - ``xing_valid_i``, ``xing_i``
     - in
     - logic, ``dtau_xing_t``
     - crossing strobe and summary of the pile-up stage, at GridPresent
   * - ``sum_thr_i``, ``ht_thr_i``
     - in
     - ``[2][ThrBits]``, ``[2][HtThrBits]``
     - SUM_THR and HT_THR of both banks
   * - ``coef_i``
     - in
     - ``dtau_coef_t [2][MaxCoreRows]``
     - SUM_COEF rows of both banks
   * - ``jet_valid_i``, ``jet_index_i``, ``jet_word_i``
     - in
     - logic, ``[PairBits]``, ``[2][32]``
     - calibrated jet words of pair k at R + 46 + k (JetWordOut)
   * - ``jet_start_i``, ``jet_xing_i``, ``jet_overflow_i``
     - in
     - logic, ``dtau_xing_t``, ``[5]``
     - jet frame start at R + 45 with its crossing summary and jet sort
       overflow
   * - ``jet_events_i``
     - in
     - ``dtau_lut_events_t``
     - jet LUT SEC and DED of the crossing, final at R + 53
   * - ``link_tx_o``
     - out
     - ``dtau_link_t``
     - link 6 of the top

The crossing info of the jet frame reaches the sums frame this way:

- The summary and overflow of the jet frame are loaded into one register at
  R + 45 and held until the sums frame starts at R + 50 (SumsFrameStart).
  The next jet frame starts at R + 55, so no second copy is needed. The bank
  of this register also selects HT_THR and the coefficients of the jet
  sums.
- The jet LUT events pass a delay line of five stages, from the jet summary
  word at R + 53 to the sums summary word at R + 58, because the jet path
  starts the next crossing's events at R + 56.
- The pile-up SEC and DED bits come from the held summary.

``dtau_energy_sums`` checks that jet frames come at least one crossing
apart, that pair 0 follows the jet frame start, and that the tower sums
and the jet sums are shown 5 cycles before and 5 cycles after the sums frame
start. The top checks that word 0 of link 6 leaves exactly
SumsOffset - OutputOffset cycles after word 0 of link 0, and the latency
proof checks it at R + 51.

Exchange lanes
--------------

Each exchange input has its own ``dtau_exch_lane``, which checks the
neighbour's tau frame of every released crossing and keeps the lane state.
The state rules live in ``dtau_lane_state``, which the input lanes use too
(inside ``dtau_link_fsm``), so both kinds of lane follow one copy of the
rules.

Lane state
~~~~~~~~~~

``dtau_lane_state`` holds the state, the good-frame count and the bad-frame
count. The caller names the step and the class of the frame:

.. list-table::
   :header-rows: 1

   * - Input
     - Input lanes
     - Exchange lanes
   * - ``align_i``
     - BX 0 release (phase 0)
     - BX 0 crossing judged (R + 58)
   * - ``align_found_i``
     - anchor in window
     - class is not window
   * - ``align_moved_i``
     - read pointer not at the anchor
     - 0
   * - ``align_lost_i``
     - no anchor in window
     - 0
   * - ``update_i``
     - last word released (phase 9)
     - crossing judged (R + 58)
   * - ``good_i``, ``bad_i``
     - good, any other class
     - good, window to BX
   * - ``fatal_i``
     - BX frame
     - BX frame

The update acts on the state and good count after the alignment step, so
the exchange lanes can take both steps of one crossing in one cycle. A frame
with neither ``good_i`` nor ``bad_i`` (playback and bank) leaves the state
and both counts alone. ``drop_i`` wins over both steps and never gives a
down event. ``aligned_o`` is the state after step 1 and ``counted_o`` marks
an update of a lane that is ALIGNING or UP after it. In the input lanes the
two steps are nine cycles apart, so they behave exactly as before the split.
Before the old state machine was removed, a miter of the old and new
``dtau_link_fsm`` proved them equivalent for every release whose start is at
phase 0.

Exchange lane
~~~~~~~~~~~~~

The pins go through an input register and two more delay stages. In R + 49
the three taps hold the pin cycles R + 48, R + 47 and R + 46, so the header
is read there for any flight and the rest of the frame is read from the
same tap on the next nine cycles. The latest cycle with ``valid`` and
``sof`` wins. Without one the frame is of class window and nothing after it
matters.

The tap is chosen in R + 48 from the pins and the first two taps, as they
will stand in R + 49, and held in a one-hot register until the trailer. The
select of the word read then comes from a flop and not from the priority
logic, which kept it off the front of the CRC tree. The pins reach this
register through the start priority alone, a few gates.

The CRC input reads the taps through four more copies of that register
(``gen_crc_pick``), each selecting eight bits of the word, as the link lanes
copy their start of frame. ``pick_q`` drove 36 loads unbuffered, the word
bits of the CRC among them, and the CRC register behind it missed the clock
by 48 ps with ideal clocks in the full top (``make synth``, revision
ab6fa9e). ``pick_q`` still selects the
word for the header checks, the tau capture and the trailer compare. The
copies carry the ``keep`` attribute so that synthesis does not join them,
and an assertion checks that each equals ``pick_q`` in every cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - R + 45
     - ``xing_start_i``, schedule started
   * - R + 48
     - tap chosen
   * - R + 49
     - header read, kind, link index, region ID (``expect_id_i``), BX,
       BC0, playback and bank compared, CRC seeded with the header
   * - R + 49 + w
     - word w read (w = 1 to 9), ``valid`` high and ``sof`` low checked, CRC
       over words 1 to 8
   * - R + 51 + k
     - word 2 + k loaded into ``tau_o[k]``, shown from R + 52 + k to
       R + 61 + k
   * - R + 58
     - word 9 against the CRC, class, alignment and update,
       ``result_valid_o`` with ``result_o``
   * - R + 59
     - ``status_o``: state, last class, mask bit and one event pulse for a
       counted frame

The next crossing's header is chosen in R + 59, one cycle after the trailer,
so one set of check registers serves every crossing. The lane keeps no copy
of the tag. It reads ``tag_i``, which the wrapper holds for it, at the
header and again at the trailer:

.. list-table::
   :header-rows: 1

   * - Input
     - Held
     - Read
   * - ``xing_start_i``
     - R + 45, one cycle
     - R + 45
   * - ``tag_i.bx``, ``tag_i.bank``
     - R + 49 to R + 58
     - R + 49, against the header
   * - ``tag_i.bc0``
     - R + 49 to R + 58
     - R + 49 against the header, R + 58 for the alignment step
   * - ``tag_i.playback``, ``tag_i.exch_mask[LaneIndex]``
     - R + 49 to R + 58
     - R + 58, for ``used`` and ``status_o.masked``
   * - ``expect_id_i``
     - R + 49
     - R + 49

The other tag fields are not read. An assertion checks that ``tag_i`` does
not change from the header to the trailer.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``tau_o[k]``
     - word 2 + k as received, whatever the class
   * - ``result_o.state``
     - state after step 1
   * - ``result_o.cls``
     - class code of the frame
   * - ``result_o.used``
     - UP after step 1, class good, mask bit and playback bit of the tag
       clear
   * - ``status_o.ev_*``
     - one pulse per counted frame of a bad, playback or bank class, and
       ``ev_down`` when the lane leaves UP for DOWN
   * - ``status_o.masked``
     - mask bit of the crossing of the last events

``result_o.used`` is the only gate on the words. ``tau_o`` carries what
arrived, and the pair finder must combine its pairs with ``used`` before
anything reaches an output.

``result_o`` is combinational in R + 58. The longest path of the lane runs
from the tap select through the 32-bit CRC compare and the class priority to
``used`` and the state registers. The di-tau framer reads ``result_o`` in
the same cycle, so any logic it adds after the status word must stay short.

Lanes under test
~~~~~~~~~~~~~~~~

Both kinds of lane read their test bit straight from its register and act
on it in two ways. The events stop at once. Every event pulse a lane sends
to the register block is gated with the test bit of the cycle in which the
lane finds it, so no counter and no sticky bit moves from the first cycle
of the bit to the cycle of the write that clears it. The state waits for a
crossing boundary instead and follows X(n). ``dtau_lane_state`` takes a
``hold_i`` for that, which skips the alignment step and puts the state
after step 1 at DOWN with both counts at zero and no down event. The
update that follows then counts nothing, and the crossing's towers, or the
exchange lane's taus, are not used.

.. list-table::
   :header-rows: 1

   * -
     - Input lanes
     - Exchange lanes
   * - X(n)
     - the bit registered once, read at the release start R(n)
     - the bit registered once, taken at ``xing_start_i`` (R + 45) and
       moved to ``hold_q`` at the header (R + 49)
   * - ``hold_i``
     - release start of a crossing with X(n) = 1
     - trailer of a crossing with X(n) = 1 (R + 58)
   * - events gated by the bit of
     - the release start (window check) and phase 9 (frame class, down)
     - R + 58
   * - held as well
     - the out-of-window flag, since the window check is skipped
     - the last class, written only when the events are on and X(n) is 0

The exchange lane needs two registers for X(n), because the next
crossing's bit is sampled at R + 55, before the trailer at R + 58 has read
the current one. A crossing with X(n) = 0 runs the normal steps even when
the bit has risen inside it, so a BX frame can still take an UP lane DOWN
there, only without its events. The gates put one AND with the test bit in
front of each status flop, and the hold adds one flop-driven term to the
load select of the elastic buffer read.

The checker takes the test bit and the status window clear and nothing
else. Relock and the lane state never reach it.

PRBS checker
------------

``dtau_prbs_check`` is one checker of the link test. Each input lane and
each exchange lane has one, which reads the word held in the lane's input
register, so the checker adds no load at the pins.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``test_i``
     - test bit of the lane, as held in its register
   * - ``word_i``
     - the lane's input register (``sof`` is not read)
   * - ``clear_i``
     - handshake cycle of a write to the checker's status window
   * - ``status_o``
     - state, lock losses N, bit errors E and words W (``dtau_prbs_status_t``)

A word is examined in cycle u when ``test_i`` and ``valid`` are both 1.
Everything that decides its fate happens in that cycle: the XOR with the
expected word, the OR-reduce to an errored flag, the state, run and
expected word updates, and the count enable, which is 1 for a word
examined in LOCKED. The enable then travels with the word, so a word once
examined in LOCKED is counted whatever the test bit does later.

.. list-table::
   :header-rows: 1

   * - Edge that ends
     - Step
   * - u
     - state, run and expected word; lock loss added to N; difference word
       and enable registered
   * - u + 1
     - popcount of the difference registered, with its enable
   * - u + 2
     - popcount added to E and one to W, both saturating

One 32-bit register holds the expected word. In SEARCH it is the word
predicted from the loaded state and in LOCKED the checker's own next
pattern word. We form both successors beside the compare, one from the
register and one from the received word, and the compare only picks one,
so the generator step stays off the path through the OR-reduce. A loaded
flag marks SEARCH with a state. A word whose bits 31 to 1 are zero leaves
the flag clear, so the lock-up state never predicts anything. One 4-bit
run counter counts the matches in SEARCH and the errored words in LOCKED.

A clear drops the enables of both later stages on its edge, which removes
the words examined in the clear cycle and the one before. On the same edge
E and W load the add of that edge alone (all its error bits), and N loads
the lock loss of the clear cycle, so an add that was already due is kept.
The error add is 32 bits wide with a 6-bit operand, and the word count is
a 48-bit incrementer, so each fits one cycle without a carry split.

State, loaded flag, run, both enables and the three counts are reset. The
expected word, the difference and the popcount are data and have no reset,
because they are read only under an enable, in LOCKED or with the flag set.
Assertions check the legal states, OFF without a run or a state, LOCKED
entered only from the eighth match, a lock loss back to SEARCH with no
state, enables only for words examined in LOCKED, counts that never fall
except on a clear, at most one add after a clear, and saturation.

Di-tau pair finder
------------------

``dtau_exchange`` holds the four exchange lanes, the pair finder
``dtau_ditau`` and the di-tau framer. It takes the tau frame start of
``dtau_cand_path`` (R + 45) with its crossing info, and the own tau pairs as
the isolation decision sends them to the tau framer. Lanes 0 and 1 check the
region ID against ``exch_id_i[0]`` and lanes 2 and 3 against
``exch_id_i[1]``. The result of each lane is registered at
``result_valid_o``, so the finder sees the used bits in R + 59, while the
framer reads ``result_o`` itself for the status word in R + 58.

The crossing info is captured once, in the wrapper, and passed down. The
lanes read the tag from R + 49 to R + 58 and the finder reads the bank from
R + 52 to R + 57, but the next tau frame start loads the capture register
again at R + 55. A second stage therefore takes the tag at R + 48 and holds
it for exactly the ten cycles of those reads, with no margin at either end:

.. list-table::
   :header-rows: 1

   * - Register
     - Loaded
     - Held
     - Read by
   * - ``xing_q``
     - R + 45, from ``frame_xing_i``
     - R + 46 to R + 55
     - di-tau framer, word 0 and 1 at R + 53
   * - ``held_tag_q``
     - R + 48, from ``xing_q.tag``
     - R + 49 to R + 58
     - the four lanes (``tag_i``), the finder (``bank_i``)

A read moved outside R + 49 to R + 58 sees the next crossing. An assertion
in the wrapper checks that ``held_tag_q`` equals the tag of the tau frame
start from R + 49 to R + 58.

The finder tests every pair before the lanes have judged their frames and
applies the used bits only to the last step. A word of a lane that is not
used can therefore sit in a partial result, but it never reaches an output
or the count.

Pair testers
~~~~~~~~~~~~

There are 59 pair testers (19 in the reduced build), each a combinational
test followed by a register of its pass bit and its DR2:

- 48 neighbour testers (16 reduced), one for each lane and own rank. Word k
  of every lane is shown from R + 52 + k, and in that cycle it meets all
  own taus.
- 11 own testers (3 reduced). The 66 own pairs (6 reduced) are spread over
  the same NumOut / 2 cycles, NumOut - 1 in each. Cycle c takes match c of
  every round of a round-robin over the ranks, where round r pairs rank
  NumOut - 1 with r, and r + m with r - m modulo NumOut - 1. The testers of
  one cycle are ordered by sub-leading rank, then leading rank, and each
  also registers the two ranks it tested.

A tester takes the relative phi of both legs, deta and dphi, and DR2 =
deta^2 + dphi^2 in 11 bits. It checks both valid bits, the threshold, the
working points, the merge reach, the reach of two merged legs for a
neighbour leg, and the DR2 range. A neighbour tester also checks that the
own key is the greater. The key is the calibrated ET above the relative phi
(6 bits, signed, sign bit kept and the others inverted) and the inverted eta
index, so an unsigned compare orders it. Own pairs need no key compare,
because own taus arrive in key order and the leading leg is always the
lower rank.

The own taus of the next crossing start to arrive at R + 56, before the last
tests. The pairs are therefore collected in one register and copied whole,
with the last pair, into the register the testers read. That register holds
the crossing from R + 52 (R + 48 reduced) to R + 61. The finder keeps no
bank of its own. ``bank_i`` comes from the wrapper's held tag and selects
the pair rule directly:

.. list-table::
   :header-rows: 1

   * - Input
     - Held
     - Read
   * - ``xing_start_i``
     - R + 45, one cycle
     - R + 45
   * - ``bank_i``
     - R + 49 to R + 58
     - R + 52 to R + 52 + NumOut / 2 - 1
   * - ``rule_i[bank_i]``
     - from the crossing start to its last configuration read (the
       Interface specification, Protected LUTs)
     - R + 52 to R + 52 + NumOut / 2 - 1

Partial results
~~~~~~~~~~~~~~~

Each tested word is folded into a partial result one cycle after its test.
A partial holds a pass flag, the sub-leading key, the leading rank, both
leg words, the DR2 and a count, so the result needs no tau register of its
own.

- Lane partial. Among the 12 pass bits of a word, the lowest rank is the
  best leading leg. The pair {sub-leading key, inverted leading rank}
  replaces the partial only when it is strictly greater, so of two words
  with equal keys the lower word is kept. The count adds the pass bits.
- Own partial. The lowest passing tester holds the best own pair of its
  cycle, and it replaces the partial when its {sub-leading rank, leading
  rank} is lower. Under key order this equals a key compare. The two leg
  words are read from the own taus by the ranks of that tester. A rank is
  4 bits for 12 taus in the full and min builds, and ranks 12 to 15 can
  stand in a tester register only before its first load, so such a rank
  reads a zero word instead of x. The data is zeroed rather than the rank
  clamped, which keeps the compare off the select lines of the read.

The first fold of a crossing loads the partials instead of comparing. The
partials are final at R + 59 (R + 55 reduced) and are held until the next
crossing's first fold at R + 63.

Result
~~~~~~

In R + 59 the own partial and the four lane partials are combined. A lane
takes part only when its used bit is set. The ten pairwise orders are
taken from the partial registers, and a part wins when it is ahead of every
other part that takes part. A tie goes to the own part first and then to
the lower lane. Between own and neighbour taus a tie can only occur in the
reduced build with a phi field beyond the core rows. The leg words, with
their source in bits [1:0], and the DR2 are an AND-OR of the winner. The
count is the own count plus the counts of the used lanes, and it is zero
exactly when no part wins. The outputs are combinational in R + 59, with
``pair_valid_o`` from a flop.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - R + 45
     - ``xing_start_i``
   * - R + 46 + k
     - own pair k collected, all of them copied to the test register with
       the last pair (R + 51, reduced R + 47)
   * - R + 52 + k
     - word k of every lane and NumOut - 1 own pairs tested, pair rule of
       the bank read
   * - R + 53 + k
     - pass bits folded into the partials
   * - R + 57 (R + 53 reduced)
     - last tests, last read of the pair rule
   * - R + 59
     - used bits applied, best pair, DR2 and count out with
       ``pair_valid_o``

The pair rule is read in every test cycle, the last time at
R + 52 + NumOut / 2 - 1, which is LastConfigRead (R + 57) in the full and
min builds and R + 53 in the reduced build. An elaboration check refuses a
schedule that would read it later.

Di-tau framer
~~~~~~~~~~~~~

``dtau_ditau_framer`` takes the word sequencer and header of the other
framers. Its frame start is the tau frame start delayed by eight cycles in
the wrapper (R + 53), and the crossing info is held in a register loaded at
R + 45, which lasts until the next tau frame start at R + 55.

.. list-table::
   :header-rows: 1

   * - Word
     - Formed
     - Source
   * - 0
     - R + 53
     - header of the held crossing info, kind 4, bit 18 from the pre-sort
       and tau sort overflows
   * - 1
     - R + 54
     - tower-valid mask
   * - 5
     - R + 58
     - lane status from ``result_o`` of the four lanes
   * - 6
     - R + 59
     - ``lead_o``
   * - 7 and 8
     - R + 60 and R + 61
     - sub-leading leg, and count and DR2, registered with word 6
   * - 9
     - R + 62
     - CRC

The lead word comes from the used-lane choice in the cycle it is formed.
With the CRC tree behind that choice (revision f4c813c) this was the worst
path of the unit, with 79 ps to spare with ideal clocks and 7 ps by the
estimate. The CRC therefore runs one word behind, on the word in the output
register, and the CRC word is the inverted CRC of that register and word 8.

Assertions
~~~~~~~~~~

Assertions in ``dtau_ditau`` check that:

- the best pair qualifies, with the rule written out again over integers on
  the leg words and the rule of the last test cycle, and that its DR2 is
  right,
- the count is at most 354 (38 in the reduced build), and it is zero exactly
  when both leg words and the DR2 are zero,
- a lane wins only when it is used, and a neighbour leg only with a winning
  lane,
- the valid own taus have strictly decreasing keys, and own pair k comes
  in R + 46 + k,
- both ranks of a passing own pair name an own tau when it is folded,
- crossings are at least one crossing period apart, and ``bank_i`` is
  known and does not change over the test cycles.

The framer checks the CRC seed between frames, ten-word frames, known
crossing info, and that the lane results and the best pair are shown when
words 5 and 6 are formed. The wrapper checks that word 0 is formed exactly
eight cycles after the tau frame start and leaves in the next cycle, that
the held tag is that of the tau frame start from R + 49 to R + 58, and
that the four lanes judge a crossing in the same cycle.

Synthesis of ``dtau_exchange`` alone (the synthesis script run on
``dtau_exchange``, revision a11907a) gave these figures at the slow corner
with a 2.5 ns clock:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Slack, estimate (ps)
     - Slack, ideal (ps)
   * - full
     - 20,372
     - 3,698
     - +57
     - +33
   * - reduced
     - 11,011
     - 2,123
     - +42
     - +155

In the full build the worst path with ideal clocks is an own pair test, and
by the estimate it is a lane CRC. In the reduced build both are lane CRCs.
Synthesis reports that a build for speed would leave about 800 ps, so the
small slack is area that it traded for the spare time.

RAMs and wrappers
-----------------

Each calibration, isolation, shower-shape, H/E and jet LUT bank has one
replica per read port (calibration 4, the others 2), each a ``dtau_ram_1p`` that
holds SECDED codewords. The port of a replica
serves, in priority order, the init pass, lookups, a scrub write-back, window
accesses and scrub reads. Calibration and isolation tell the LUT one cycle
ahead which bank they will read, so a scrub pair never meets a lookup. A
testbench reaches a stored word at
``u_cal_lut.gen_bank[B].gen_replica[R].u_ram.mem[A]`` (and ``u_iso_lut``,
``u_eg_shape_lut`` and ``u_eg_hoe_lut``) below the candidate path, for bank
B, replica R and address A. The jet LUT is ``u_jet_path.u_jet_lut`` below
the top.

.. list-table::
   :header-rows: 1

   * - LUT
     - Words per bank
     - Code bits
     - Replicas
     - Storage
   * - calibration
     - 1,024 (256 reduced)
     - 15
     - 4
     - ``dtau_ram_1p``
   * - isolation
     - 2,048 (512 reduced)
     - 24
     - 2
     - ``dtau_ram_1p``
   * - shower shape
     - 2,048 (512 reduced)
     - 39
     - 2
     - ``dtau_ram_1p``
   * - H/E
     - 256 (64 reduced)
     - 22
     - 2
     - ``dtau_ram_1p``
   * - jet
     - 256 (64 reduced)
     - 26
     - 2
     - ``dtau_ram_1p``
   * - pile-up
     - 8 x 18 (8 x 4 reduced)
     - 13
     - 1
     - flops in ``dtau_pileup_lut``

The pile-up LUT is read a whole nTT bin (234 code bits in the full build)
at a time, so its 8 x 234 bits per bank are held in flops and not in a RAM.
A lookup, a scrub read and a window read each have their own multiplexer,
so they never wait for one another. The init pass writes one bin of both
banks per cycle and ends 8 cycles after reset. The scrubber runs a pair in
each bank every other cycle, a registered read of one entry and then the
write-back of the corrected word, so a pass over one bank takes
2 x 8 x 18 = 288 cycles (64 in the reduced build). A window access waits
while a pair is open in its bank and a pair never starts beside a window
access, so the wait is at most one cycle after init.

The entry counter of the scrubber and the entry field of the window index
are 5 bits for 18 entries. Reset and the window's address check keep both
within the table, but the scrub read and the window read give the codeword
of pile-up 0 for an index past it, so that neither read gives x in any
state. A scrub pair on such an index finds no error and writes nothing
back. An assertion checks that the scrub counter stays within the table
after reset.

A testbench reaches the pile-up codeword of bank B, nTT bin b and \|ieta\|
bin i at ``u_pileup.gen_lut.u_lut.code_q[B][b][i]`` below the top. The
array is written only by the init pass, scrub write-backs and window
writes, so bits can be flipped into it between clock edges.

Both LUT units take their register window from ``dtau_lut_window``. It holds
one access at a time, checks the address, encodes the write data and issues
the access in the first cycle in which the parent reports the bank free. The
parent keeps the storage. It applies an issued write and returns the
corrected word and uncorrectable flag of each bank in the cycle after a read
is issued, and it starts no scrub pair in a bank in the cycle of an issue to
that bank. The calibration and isolation LUTs report a bank busy during a
lookup or a scrub write-back, and the pile-up LUT only during a write-back,
because its lookups have their own multiplexer. The window address is a
group number above an index field, and an index at or beyond the words of a
group is refused like an address beyond the last group.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Calibration and isolation
     - Pile-up
   * - ``Width``
     - word bits (10, 18)
     - 8
   * - ``Words``
     - LUT words
     - entries of a bin (18, 4 reduced)
   * - ``Groups``
     - 1
     - 8 nTT bins
   * - ``IndexBits``
     - LUT address bits
     - 5
   * - ``WaitMax``
     - 15
     - 4

``WaitMax`` bounds the cycles from a request to its response once init is
done, and is checked by an assertion. The pile-up LUT reads the word from its
bank when the read is issued, so it passes the same word for both banks.

``dtau_ram_1p`` is the one-port RAM wrapper. It has a behavioural model for
simulation and, with ``DTAU_RAM_MACROS`` defined, maps arrays over 4,096
bits to the PDK's one-port macros. An array of up to 256 words of up to 32
bits takes one 256 x 32 macro (the H/E and jet replicas of the full and min builds),
and any other array up to 39 bits wide one 2048 x 39 macro. A wider array is tiled from 256 x 256 macros, with the upper
address bits selecting a row of tiles and a registered copy of them choosing
the read data. When the number of tile rows is not a power of two (ten in
the latency buffer of the full build), a code of that register beyond the
last row reads row 0, so the select is defined in every state.
``dtau_rst_sync`` asserts reset asynchronously and releases it on the second
clock edge. ``dtau_rst_edge`` retimes a reset to the clock for the spy
(see Spy RAM). Two flops with no reset sample it, the second stage is a
reset that asserts and releases on clock edges, and an open output, high
while both stages are high, falls one edge before it and rises with it.

Spy RAM
-------

The spy sits on the released words, so it sees one payload word of every
link per cycle from R + 2 to R + 9 and the link validity at R + 10. A RAM
row is therefore one payload word index of one crossing across all links,
and one access per cycle serves capture and playback alike. The spy counts
the steps of every crossing from its release start and drives both RAMs from
that count, not from the lanes' strobes, which assertions check against the
count in both directions. Capture writes the row of word i at R + 2 + i.
Playback reads it at R + 1 + i and passes the RAM's read data to the grid,
which takes it at R + 2 + i as it takes a released word, so the grid sees
the same timing in every build. The validity of a crossing is a second,
narrow RAM with its own port.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits, full build
     - Reduced build
     - With ``DTAU_RAM_MACROS``
   * - payload, row 8x + w
     - 512 x 1,152
     - 512 x 128
     - 256 x 256 macros, 2 rows of 5 (of 1 in the reduced build)
   * - validity, row x
     - 64 x 36
     - 64 x 4
     - flops

A captured crossing's validity is registered at R + 10 with the crossing
number and written at R + 11. That cycle is step 1 of the next crossing, in
which playback reads no validity.

Only one of capture, playback and the window uses the RAM in any crossing,
because window accesses are refused while SPY_CTRL.BUSY is set and a
crossing is either captured or played. The choice of mode is made at the
release start of each crossing and kept until R + 10, so a crossing is never
split between modes.

The window response leaves a flop of the spy unit. The register block
passes it through its target select and handshake logic, so a response
formed in the request cycle had only half a cycle. SPY_CTRL and the refusal
are decided in the cycle the request arrives, and a SPY_CTRL access or a
refused access is answered in the next cycle. A RAM access copies the
address, the write flag and the data into registers in its arrival cycle and
reads the RAM from that copy in a fetch cycle after it. A read is answered
one cycle after the fetch. The window reaches one 32-bit word of a 1,152-bit
row, and the macros have no write mask, so a write merges its word into the
fetched row, is answered in that merge cycle and writes the row back in the
next. A RAM read or write is therefore answered three cycles after its
request arrives, and the write lands on the edge that ends that cycle. The
fetch cycle also keeps a window access that arrives at R + 11 off the
validity write of a capture.

The RAMs keep their contents across a reset (the Interface specification,
Spy and playback). Their request, write enable, address and write data
therefore come from flops of the spy alone, and the captured word from the
lane's word register, none of which has an asynchronous reset. The control
flops of the spy take the synchronous reset of ``dtau_rst_edge`` instead of
the block reset, and the open output gates the request and write enable of
both RAMs. A reset that falls just before an edge E can be sampled in flight
by the spy at E, from the release flags, the lanes and the register block
clearing through the reset tree. Nothing sampled at E can cause a write
before E + 2, because a false crossing start reaches its first word step two
edges later and a window write first needs its fetch and merge cycles. The
first stage is low after E + 1 at the latest, so the gate is closed by then,
and the synchronous reset lands at E + 2 or E + 3. A write at E + 1 comes
from an operation that was under way before E, and it is either written as
intended or dropped by the gate. Only the crossing being captured can be
left partly written. Its rows after the reset keep their old contents, and
the row or validity written at E + 1 can hold data sampled at E.

The spy leaves reset two edges after the rest of the block and serves a
window request from the third edge after the block reset releases. The
register block's earliest request after reset, two cycles after its first
AXI handshake, arrives one cycle later, so the first access is served
with its usual timing.

In the full build the fifth column of tiles uses 128 of its 256 bits. Tiling
from 256 x 128 macros would save that half column, but one tile shape keeps
the wrapper simple. The two readout RAMs are tiled the same way, three
columns of tiles for their 576-bit rows.

Reads by index
--------------

A read of an array by a register or signal whose type allows more values
than the array has entries would give x for the values past the end, which
synthesis may fill as it likes and which equivalence cannot compare. Every
such read in ``rtl/`` is therefore defined for every index:

.. list-table::
   :header-rows: 1

   * - Unit
     - Array and index
     - Past the end
   * - ``dtau_ditau``
     - own taus (12) by the ranks of the own partial (4 bits)
     - zero word
   * - ``dtau_pileup_lut``
     - entries of a bin (18) by the scrub counter and by the window index
       (5 bits)
     - codeword of pile-up 0
   * - ``dtau_csr``
     - LINK_STATUS values (36) by the decoded index (6 bits)
     - read data 0
   * - ``dtau_jet_finder``
     - the three triples of a seed window by the winner index (2 bits)
     - third triple

The other reads by index are of arrays whose size is a power of two with an
index of exactly that width (the elastic buffers, the banks, the LUT and
spy RAMs, the e/gamma decision bits and the coefficient and exchange
registers). The writes by index past the end (the collected own pairs of
the pair finder, the candidate words of the output framer and the sorter
slots in the reduced build) are ignored, as the language defines.

Synthesis warns of a read that can pass the end of its array when it reads
the design (``make elab``). Before these fixes it named every read in the
table except the pile-up window read, and it names none in any build now.
The warning does not see a clamp of the index in a separate signal, so each
read is written with its guard around the array read itself.

Output stage
------------

Every output link leaves through its own ``dtau_out_stage``. The framers
form the next word of their links and keep no output register, and the
units hand those words out on ``tx_next_o``. The stage holds the output
register of the link, a PRBS-31 generator, the select in front of the
register and a second register, the tap. The trigger path is still framer
logic, select, output register, so no link gains a cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``frame_i``
     - in
     - next word of the framer
   * - ``test_i``
     - in
     - OUT_TEST bit of the link, as held in the register
   * - ``inject_i``
     - in
     - high in the cycle after an OUT_TEST_INJECT write that selects the
       link
   * - ``link_o``
     - out
     - output register, to ``link_tx_o``
   * - ``tap_o``
     - out
     - tap register, loaded from ``frame_i`` in every cycle
   * - ``replaced_o``
     - out
     - ``link_o`` holds a pattern word, or valid low in place of a valid
       framer word

In normal operation ``test_i`` is low and the output register takes the
framer word, so ``link_o`` equals ``tap_o``. Under test the register takes
the generator's word with valid high and sof low. The generator flop holds
the next pattern word, so the select reads a flop and the XOR of the next
state stays off the output path. It is reset to 0x7FFFFFFF and advances
only in a cycle that loads a pattern word. An inject flips bit 0 of the
loaded word and leaves the generator alone.

A clear does not return to the frames at once. A waiting flag is set in
every cycle under test and stays set while the framer word is not word 0,
and while it is set the output register loads valid low. The first word 0
clears it and passes, so a receiver never sees the tail of a frame. A set
during the wait simply takes over. Reset loads valid low, puts the
generator at its seed and clears the flag, and the register block clears
OUT_TEST at the same time.

The readout takes ``tap_o`` and ``replaced_o`` of every link, never
``link_o``. The tap is a second register rather than the input of the
output register because the latency buffer must see each framer word in
the cycle in which it would be on the pins. It finds its write slots from
the words of link 7, and its five writes and five reads fill the ten phases
of a crossing with none spare, so words seen one cycle early would move
every write onto a read phase of the one-port RAM. A tap behind the select
would instead put pattern words into fragments and let a link under test
stop the writes. The tap costs 34 flops a link.

The latency buffer delays the replaced flags with the same skew as the
words. From the link 7 frame start it ORs each link's flags over words 0
to 7, and word 8 joins them in the cycle that writes row 4, so the eight
bits pass one OR gate before the encoder of link 0. They are stored in
[39:32] of the pair of word 8 of link 0. The fragment sender takes them
from that pair as it is decoded and sends them in trailer bits [31:24],
which stay zero in a fragment without data.

The di-tau framer ran its CRC on the word in its output register. It now
keeps a copy of that data (32 flops) for the CRC, so the lead word still
reaches the output register without the CRC tree behind it, through the
select only.

Assertions in the stage check that a pattern word never has sof, that
``link_o`` equals ``tap_o`` when the link is neither under test nor
waiting, that the frames resume only on a word 0, that the waiting link
is quiet, that ``replaced_o`` is low only on a framer word, and that the
generator never reaches the all-zero state. The latency buffer checks the
stored bits against the flags of the last nine cycles of the row 4 write.

Readout
-------

The readout takes the framer words from the tap registers of the output
stages, in the cycles they leave the pins, and has no path back into the trigger
units, so it cannot move an output frame. It is one wrapper,
``dtau_readout``, with four units. Every cycle figure below counts from the
cycle c of the L1A strobe or from the release R of a crossing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``dtau_l1a``
     - strobe sampling, event number, ECR, accepted crossing and its BX and
       orbit flywheel, the recorded test, the decision of each L1A, pending
       gap bit
   * - ``dtau_latency_buffer``
     - skew registers, SECDED encoders, the one-port RAM, write and read
       slots, the rows of an accepted crossing to the derandomizer
   * - ``dtau_derand``
     - payload RAM, descriptor FIFO, occupancies and their marks, busy
   * - ``dtau_frag_sender``
     - fragment words, SECDED decode, CRC-32, the DAQ handshake

Interfaces inside the wrapper:

- ``dtau_l1a`` takes STATUS.locked and the phase 0 strobe of the timing unit
  (``bx_start``) and samples ORBIT_LEN, RELEASE_LAT and L1A_LAT in every
  unlocked cycle, as the timing unit does. In cycle c + 1 of an L1A it gives
  one pulse of the queued fragment (its descriptor and whether it carries
  data), of a lost or skipped L1A, and, for a fragment with data, a read
  request with the buffer slot n mod D. It decides with the occupancies P
  and Q that ``dtau_derand`` holds in registers.
- ``dtau_latency_buffer`` counts the releases of the current lock and keeps
  the slot of each released crossing until its link 7 frame starts, at most
  six crossings later. It writes row p when link 7 completes pair p. A read
  request in cycle c + 1 starts a read group in the first cycle g at or
  after c + 2 that is nine cycles after a link 7 frame start (release phase
  3), and reads rows 0 to 4 in g, g + 1, g + 3, g + 5 and g + 7. The group
  start is counted down from cycle c + 1, so a new lock during the group
  cannot move it. It hands each row on, in order, by cycle c + 20.
- ``dtau_derand`` increments P and Q on the edge that ends cycle c + 1 and
  writes the rows of a data fragment to its payload slot. The descriptor
  reaches the sender so that word 0 can leave in cycle c + 24. Rows arrive
  in fixed release phases, so the sender reads the payload RAM in the other
  phases and never meets a row write.
- ``dtau_frag_sender`` holds the row being sent and the next one, so the
  next fragment's row 0 is read while the last row of a fragment is sent and
  fragments follow each other with no idle cycle.

A testbench reaches a stored row at ``u_readout.u_latency_buffer.u_ram.mem[A]``
and ``u_readout.u_derand.u_ram.mem[A]`` below the top, with the addresses
of the Interface specification, Readout.

Derandomizer
~~~~~~~~~~~~

``dtau_derand`` holds the payload RAM, the descriptor queue, the occupancies
P and Q with their high-water marks, the busy flag, and the sender.

A queued pulse in cycle c + 1 writes the descriptor and its data bit into a
queue of Fd entries in flops, and moves P and Q on the edge that ends the
cycle. The entry leaves the queue when the sender forms its word 0, into
the port or the skid register, but P and Q drop only at the handshake of
its last word, so the queue never holds more than Q entries. A high-water mark takes the new occupancy when
that is higher, and the marks clear pulse of a READOUT_STATUS write sets it
to the new occupancy. The next occupancies and marks are formed for both
outcomes of the port handshake, and ``daq_ready_i`` picks one just ahead of
the registers, since the input has half the cycle in the readout laid out
alone.

An age line of flops carries the queued pulse and its data bit. Two taps
release the fragment to the sender:

- in cycle c + 19 its rows may be read,
- in cycle c + 23 its word 0 may be loaded, so it is on the port in c + 24
  when the port is free.

The read tap relies on the latency buffer handing rows over one per cycle,
in order, all by c + 20. Row p has then been written by c + 17 + p, and the
sender cannot read it before c + 19 + p.

Rows are written at address p x Fp + s. The slot s of the writes advances
after every row 4, not at every queued data fragment, because the rows of
one L1A may still arrive after the next L1A has been queued. The slot of
the reads advances after the sender has read row 4. Both start at 0 after
reset and follow the data fragments in order, so they give the slots of the
Interface specification.

The RAM has one port. An arriving row is held one cycle and written in the
next, so the write cycles are known from a flop and the sender reads only
in the cycles without a write. While locked, the read groups of the
latency buffer start in one release phase and are at least a crossing
apart, so rows are written in five fixed phases of every crossing and never
in more than two cycles in a row. A read therefore waits at most two
cycles.

The busy flag follows the Interface specification, Busy. The hold flag H
is computed from the registered P and Q with BUSY_ON, BUSY_OFF and
Fd - K, and ``busy_o`` is a flop that is high in reset, high while
unlocked and H otherwise. ENABLE does not reach it, so clearing and setting
ENABLE with fragments queued cannot let ``busy_o`` fall and rise again over
the same fragments. A set and a clear in one cycle, which the register
ranges rule out, give a set.

Cycles, for an L1A in cycle c with nothing queued and ``daq_ready_i`` high:

.. list-table::
   :header-rows: 1

   * - Output or step
     - Cycle
   * - ``queue_i``, descriptor written
     - c + 1
   * - ``payload_occ_o``, ``desc_occ_o``, marks up
     - c + 2
   * - ``busy_o`` up, when the L1A sets H
     - c + 3
   * - row written, for ``row_valid_i`` in cycle t
     - t + 1
   * - rows 0 and 1 read
     - from c + 19, in cycles without a row write
   * - word 0 on ``daq_tx_o``
     - c + 24, or the cycle after the last handshake of the fragment
       before
   * - word w on ``daq_tx_o``
     - c + 24 + w
   * - ``ev_sec_o``, ``ev_ded_o``
     - the first cycle the pair's last word is on the port
   * - ``ev_sent_o``, the cycle after the last word handshake
     - c + 101 (c + 29 without data)
   * - ``payload_occ_o``, ``desc_occ_o`` down
     - c + 101 (c + 29 without data)

The assertions at the end of both files check the handshake hold, that the
port has no gap inside a fragment, that the queue never overflows or
underflows, P <= Fp, P <= Q <= Fd, and that no read meets a row write.

Fragment sender
~~~~~~~~~~~~~~~

``dtau_frag_sender`` sits inside ``dtau_derand`` and has four stages, each
with its own valid bit, so a stage fills whenever the one after it has room.
The word sequence advances whenever the skid register is empty, so the DAQ
handshake stalls only the port and skid registers.

- Two row registers are used in turn. A row read from the payload RAM lands
  one cycle after the read in the register that is free. A read starts only
  when a register is free for it, counting a read still in flight. Rows
  are read in order, rows 0 to 4 of each data fragment that the
  derandomizer has released for reading.
- The pair register holds one decoded pair ahead of the port. Pair k of the
  head row register is decoded into it while the pair before is being sent,
  and the row register is freed when pair 7 is taken. A pair of rows 0 to 3
  feeds two words and a pair of row 4 one word.
- The skid register takes the word formed in a cycle in which the port
  register cannot load it, and the sequence then waits until the port has
  taken it.
- The port register is ``daq_tx_o``. It loads a new word, from the skid
  register when that is full and from the sequence otherwise, when it is
  empty or its word is taken in that cycle.

The word sequence is header, event number, orbit, the data words (fragments
with data only), trailer and CRC. Word 0 is loaded from the head of the
descriptor queue when the derandomizer marks it as ready to start, and the
event number and orbit are kept for words 1 and 2. The CRC register takes
every word at its handshake except the CRC word itself, with the all-ones
seed ORed in on the header. The CRC word is formed while the trailer is on
the port, from the CRC of the trailer, so it needs no extra cycle. The seed
OR reads four kept copies of the port ``sof`` flop (``gen_crc_sof``), each
feeding eight bits, and an assertion checks that each copy equals
``daq_tx_o.sof``.

The error flags of a pair are kept with the decoded pair and reach the
trailer only when the pair's last word is formed. The pair register may
already hold pair 0 of the next fragment while the trailer of the current
one is pending, so flags taken at decode time could land in the wrong
trailer. Each pair is decoded once, so it counts once. The ``ev_sec`` and
``ev_ded`` pulses travel with the word through the skid register and come
in the first cycle the pair's last word is on the port. The port register
keeps the data bit of the fragment of its word for the sent event, because
the sequence may form word 0 of the next fragment while the CRC word of the
current one still waits on the port.

Row 0 of the next fragment is read as soon as a row register frees up in
row 3 or 4 of the current fragment, and its first pair is decoded before
the current trailer leaves. Fragments therefore follow one another with no
idle cycle. With ``daq_ready_i`` high, the words of a fragment whose word 0
is on the port in cycle s are on the port in cycles s to s + 76 (s + 4
without data).

Things that are easy to miss:

- ``sent_o`` is combinational from ``daq_ready_i``, because the
  occupancies move on the edge that ends the handshake of the last word.
  The derandomizer registers it as ``ev_sent_o``, so the sent event comes
  in the cycle after the handshake, the fragments-sent count moves one edge
  later than the occupancies, and ``daq_ready_i`` has no path straight
  through the derandomizer or the readout.
- ``daq_ready_i`` reaches only the port register, the skid flag, the CRC
  register enable, the event flops and ``sent_o``. The sequence, the pair
  stage and the head count of the derandomizer advance on the registered
  skid flag. When the advance was formed from ``daq_ready_i``, the input
  drove nets of up to 70 loads and missed by up to 213 ps with ideal
  clocks (``make synth BUILD=min``, revision 98319fd).
- With the derandomizer empty and ``daq_ready_i`` high the skid register
  stays empty, so word 0 is still on the port in c + 24 and the fragment
  has no gap. The skid register can only fill while the port holds a word
  that is not taken, and the port then loads from it at the handshake, so
  the port words and their cycles are those of a sender without it.
- ``daq_tx_o.data`` is zero while ``valid`` is low, so no unwritten queue
  entry reaches the pins after reset.
- A stall of the pair stage inside a fragment would put a gap on the port.
  It cannot happen with the derandomizer's read timing, and the assertions
  ``a_no_gap`` and ``a_pair_ahead`` check it.

L1A unit
~~~~~~~~

``dtau_l1a`` registers the strobes in the cycle c in which they arrive and
decides in c + 1. While locked a strobe counts only with
``timing_i.bx_start`` high. In any other cycle it only raises
``ev_strobe_o`` in c + 1. While unlocked, the lock cycle included, every
strobe counts and an L1A has no data.

ORBIT_LEN, RELEASE_LAT and L1A_LAT are sampled in every unlocked cycle, as
in the timing unit, so the values in use are those of the lock cycle. Two
register stages then form q = floor((L + 1) / 10) as ((L + 1) x 205) >> 11,
which is exact for L + 1 up to 1,024, and the recorded range
6 + q <= A <= D + 5 + q. The range flag has settled three cycles after the
lock, and the first strobe that can count comes at t0 + 10. An assertion
compares the flag with a true divide at every phase 0.

We track the accepted crossing with a flywheel instead of computing m - A.
Its registers describe the crossing n of the next phase 0 strobe, which is
m = 1 while unlocked. A lead counter is loaded with A - 1 and counts down
at each strobe until n reaches 0. From then on BX, orbit and slot (n mod D)
start at zero and advance at each strobe, the BX wrapping after OL - 1 and
the orbit counting the wraps. Neither m nor n is stored, and there is no
subtraction or divide on them.

The decision takes ENABLE, P, Q and REGION_ID as they are in c + 1 and
follows the order of the Interface specification, Readout. The outputs of
c + 1 are therefore combinational from those inputs and the strobe
registers. The event number, the not-synchronised flag and the pending gap
bit move on the edge that ends c + 1, together with the counts, so
back-to-back L1As while unlocked get consecutive numbers.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - every unlocked cycle
     - lock values sampled, flywheel loaded for m = 1
   * - t0 + 2, t0 + 3
     - q, then the recorded range flag, settled
   * - c
     - strobe taken, recorded flag, BX, orbit and slot of the accepted
       crossing registered
   * - c + 1
     - ``queue_o``, ``desc_o``, ``data_o``, ``read_slot_o`` and the L1A
       event pulses, ``ev_strobe_o`` for a strobe of c that did not count
   * - c + 2
     - ``next_event_o``, ``not_sync_o`` and ``gap_pending_o`` show the
       effect of the L1A or ECR of c

``desc_o`` and ``read_slot_o`` are meaningful only with ``queue_o`` and with
``queue_o`` and ``data_o``. ``desc_o.flags.no_data`` is set for a crossing
that is not recorded and ``desc_o.flags.truncated`` for a recorded one with
the payload full, so a truncated fragment has the no-data bit clear.

READOUT_CTRL refuses A below 6, but the flywheel is also loaded correctly
for A of 0 and 1, so that no value leaves it in an undefined state.

In a unit synthesis run the paths from ``payload_occ_i``, ``desc_occ_i``,
``ctrl_i.enable`` and ``region_id_i`` to the outputs of c + 1 go through
the unit without a register. Each port is given half the cycle, so such
paths fail that run by construction. In the wrapper they start at the
derandomizer and register block flops and pass a few gates.

Latency buffer
~~~~~~~~~~~~~~

``dtau_latency_buffer`` reads the tap registers of the output stages, which
hold the framer words in their pin cycles. Skew registers delay
links 0 to 5 by 8 cycles and link 6 by 3, so word w of every link lines up
with word w of link 7 in R + 54 + w. The pair of a link is
{word 2p + 1, word 2p}, with word 2p taken from a register of the previous
aligned word and word 2p + 1 from the aligned word of the cycle. Row 4
holds {0, word 8}, except that bits [39:32] of link 0 hold the output test
bits of the crossing. A row is written whole, with no write mask, in the cycle
in which link 7 shows word 2p + 1 (word 8 for row 4), so the pair of link 7
is encoded from its tap register.

The SECDED code is linear, so we encode each half of a pair on its own and
join the two codes by XOR. A link has three encoders: the word of the cycle
as the high half, the previous word as the low half, and the word of the
cycle as the low half for row 4. The row 4 select comes from a flop and
acts after the encoders, and a pin passes only an encoder of 32 data bits
before the RAM. With one 64-bit encoder behind the select, the select
spread to all 256 data bits in front of the XOR trees and was the longest
path of the unit.

The write slot of a crossing is its release count since lock, modulo D. We
push it into an eight-entry queue at the release start and pop it at the
start of the link 7 frame, 54 cycles later, so at most six slots wait. The
write schedule is keyed on that frame start alone, not on the release
timeline. The queue is never flushed, because the crossings released before
a relock still send their frames and are written with their own slots. The
last of them is written at R + 62, before the first write of a new lock at
R(0) + 55, which is at least 66 cycles after the last old release.

A phase counter follows ``rel_i.start`` and keeps counting when the timeline
stops. In cycle c + 1 of a read request it gives the distance to the next
release phase 3, nine cycles after a link 7 frame start, and a countdown
register takes over from there. A relock or a new release start during the
wait therefore cannot move the group. The reads fall on release phases 3,
4, 6, 8 and 0 and the writes on phases 5, 7, 9, 1 and 2, so they never
meet. Request, write enable, address and row of the RAM are decided one
cycle ahead and leave flops.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - R(n)
     - slot n mod D pushed
   * - R(n) + 54
     - link 7 word 0 on the pins, slot popped
   * - R(n) + 55, 57, 59, 61
     - rows 0 to 3 of crossing n written
   * - R(n) + 62
     - row 4 written
   * - c + 1
     - ``read_i`` and ``read_slot_i``, group start g = c + 2 + ((L + 1)
       mod 10) counted from here, which is R(k) + 53
   * - g, g + 1, g + 3, g + 5, g + 7
     - rows 0 to 4 read
   * - g + 2, g + 3, g + 5, g + 7, g + 9
     - ``row_valid_o`` with ``row_index_o`` 0 to 4 and ``row_o``
       (R(k) + 55, 56, 58, 60 and 62, release phases 5, 6, 8, 0 and 2)

The read row is registered after the RAM, so the last row is out by
g + 9, at most c + 20. ``row_o`` holds until the next row.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits, full and min builds
     - Reduced build
     - With ``DTAU_RAM_MACROS``
   * - latency buffer, row p x D + slot
     - 2,560 x 576
     - 80 x 576
     - 256 x 256 macros, 10 rows of 3 (1 row of 3 in the reduced build)

The skew registers, the previous-word register and the output row are data
and have no reset. Only control state is reset. A link 7 frame start with
an empty slot queue, a read that meets a write, an address out of range, a
second request while a group waits, overlapping groups, rows out of order
and links 0 to 6 whose frames do not start with the skew in front of link
7 are caught by assertions.
