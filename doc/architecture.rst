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
                        -> dtau_out_framer -> link_tx_o[4]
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
   * - R + i
     - playback reads spy RAM row i of the crossing (i = 0 to 7), and row
       data is registered at R + 1 + i
   * - R + 2 + i
     - payload word i reaches the grid and is written into the buffer of the
       crossing's parity. The spy selects the replayed word in the same cycle
       or writes the released word into its RAM
   * - R + 8
     - playback reads the stored link validity of the crossing
   * - R + 10
     - frame class, tower validity and link state update. The spy stores or
       replaces the validity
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
     - every tower less the entry of its |ieta| bin, floored at 0
   * - R + 16 (GridPresent)
     - the grid shows every row of the crossing, gated, with nTT and the
       valid mask, until R + 25
   * - R + 16 to R + 20
     - ``dtau_veto`` finds every maximum of the grid, runs the six
       resolution passes two per cycle and picks the owners
   * - R + 21
     - the row pipeline loads the whole grid, the survivor map and the
       owner map into row shift registers
   * - R + 22 + i to R + 27 + i
     - row step i: maxima and neighbour choice, e/gamma neighbours and
       column sums, pre-sort ranks, e/gamma cluster sum, column sums, window
       sum, saturation
   * - R + 28 + i (RowOut)
     - the row pipeline gives core row i, up to four clusters
   * - R + 29 + i to R + 32 + i
     - four calibration lookups per row (LUT read latency 2), calibrated
       row into the sorter
   * - R + 29 + i to R + 32 + i
     - the e/gamma fields of row i wait in four register stages, so the
       e/gamma sorter takes the row together with the calibrated row
   * - R + 42
     - sorted tau and e/gamma lists of the crossing and the dropped-candidate
       counts
   * - R + 43 + k
     - isolation lookups for ranks k and k + 6, thresholds at R + 45 + k,
       and in the same cycles shower-shape and H/E lookups for e/gamma ranks
       k and k + 6
   * - R + 46 (OutputOffset)
     - word 0 of all four output frames (tau on links 0 and 1, e/gamma on
       links 2 and 3), words 1 to 9 on the next nine cycles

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
  (BX 0, BC0, orbit, bank after a pending commit, LUT ready). ``rel_o``
  shows the last released tag while the timeline is stopped.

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

Unit boundaries
---------------

Every module takes ``parameter dtau_cfg_t Cfg = dtau_pkg::CfgBuild``.

``dtau_timing``
  Inputs ``bc0_i``, the orbit length and release latency, a relock pulse, a
  commit request (valid and orbit), and the LUT init-done flag. Outputs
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
  block. Outputs the words and validity for the grid and the window
  response. Without the spy the top connects the lanes to the grid directly
  and the window answers with an error.

``dtau_grid``
  Inputs ``rel_i``, the words and validity from the spy, and
  ``ntt_thr_i[2]``. Each buffer holds the ET, H/E code and fine-grain bit of
  every tower. Outputs ``et_o``, ``hoe_o``, ``fg_o`` and ``valid_o``, each
  ``[GridRows][GridCols]`` and gated by validity, and ``xing_valid_o`` with
  ``xing_o`` (``dtau_xing_t``: tag, nTT, compressed nTT and link-valid mask)
  at R + 13.

``dtau_pileup``
  Three register stages between the grid and the row pipeline in every
  build, so all builds keep the same latency. Inputs the grid outputs, the
  active bank and the pile-up window request. Outputs the subtracted grid
  and ``xing_o`` with ``pu_sec`` and ``pu_ded`` at GridPresent, the window
  response, and the LUT init-done flag, event counts and capture, which
  ``dtau_cand_path`` merges into the LUT status. In builds with pile-up it
  contains ``dtau_pileup_lut``. In the min build the stages are plain
  registers and the window answers with an error. H/E code and fine grain
  (``hoe_i``, ``fg_i``) pass through the three stages unchanged in every
  build.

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

``dtau_cand_path``
  The tau branch (calibration, sort, isolation decision, output framer) and
  the e/gamma branch (sort, ``dtau_eg_decision``, output framer), with their
  four LUTs. Inputs the row pipeline outputs, the calibration, isolation,
  shower-shape and H/E window requests (``dtau_win_req_t``) and the pile-up
  LUT status. Outputs ``link_tx_o[4]``, the window responses,
  ``lut_status_o`` (``dtau_lut_status_t``), ``drop_o`` and ``eg_drop_o``
  (``dtau_drop_t``). The LUT status sums the events of all five LUTs, and its
  capture takes calibration first, then isolation, pile-up, shower shape and
  H/E. Both decisions set the LUT quality bit of every candidate of a
  crossing with ``pu_ded``, and both framers copy ``pu_sec`` and ``pu_ded``
  into their summary words.

  One ``dtau_sorter`` serves both kinds. Its candidate type is a parameter
  that must have the fields ``valid``, ``et``, ``phi`` and ``eta``, and it
  ranks by ``et``, then lower phi and lower eta. The tau instance sorts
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
  and isolation do. ``dtau_out_framer`` takes a parameter for the frame kind,
  which sets header bit 22 and leaves nTT and the unmerged count out of the
  e/gamma summaries. The shape and H/E events take the calibration and
  isolation places of the summary on link 3.

  ``dtau_lut_status`` merges the init flags, event counts and captures of
  the five LUTs into ``lut_status_o``, each LUT at its capture code.
  Several LUTs can report events in one cycle (up to 12 calibration, 6 for
  each of the other RAM LUTs and 20 pile-up). The counts of one cycle are
  summed in a register stage of their own and then added to a 16-bit backlog
  that leaves as one ``ev_sec`` or ``ev_ded`` pulse per cycle, so no event
  is lost below 65,535 waiting events, at the cost of a late count when many
  arrive together. The sum and the backlog update missed the clock in one
  cycle. The capture is delayed by the same stage, so ``cap_valid`` stays
  beside the ``ev_ded`` pulse of its event, two cycles after the LUT reports
  it.

``dtau_csr``
  The AXI4-Lite slave with ``axil_req_t`` and ``axil_rsp_t`` as type
  parameters, and ``win_req_t`` and ``win_rsp_t`` for the windows. It
  decodes the address, runs the write and read channels and the read
  multiplexer, and drives ``irq_o``. The thresholds leave per bank on
  ``seed_thr_o``, ``ntt_thr_o``, ``eg_thr_o`` and ``jet_thr_o``, and the
  link masks on ``link_mask_o``. It contains ``dtau_csr_regs``,
  ``dtau_csr_window``, ``dtau_csr_counters`` and one
  ``dtau_csr_link_count`` per link. Counter clears check the write strobes
  only, since the commit check applies to shadowed registers, so the
  commit pending input does not reach the link counters.

``dtau_csr_regs``
  The control registers, both banks of the shadowed configuration group
  (SEED_THR, NTT_THR, EG_THR, JET_THR and the link masks), the sticky
  errors and the interrupt flop. The register block passes it one write
  strobe per register and the bank that software writes.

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

RAMs and wrappers
-----------------

Each calibration, isolation, shower-shape and H/E LUT bank has one replica
per read port (calibration 4, the others 2), each a ``dtau_ram_1p`` that
holds SECDED codewords. The port of a replica
serves, in priority order, the init pass, lookups, a scrub write-back, window
accesses and scrub reads. Calibration and isolation tell the LUT one cycle
ahead which bank they will read, so a scrub pair never meets a lookup. A
testbench reaches a stored word at
``u_cal_lut.gen_bank[B].gen_replica[R].u_ram.mem[A]`` (and ``u_iso_lut``,
``u_eg_shape_lut`` and ``u_eg_hoe_lut``) below the candidate path, for bank
B, replica R and address A.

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

A testbench reaches the pile-up codeword of bank B, nTT bin b and |ieta|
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
bits takes one 256 x 32 macro (the H/E replicas of the full and min builds),
and any other array up to 39 bits wide one 2048 x 39 macro. A wider array is tiled from 256 x 256 macros, with the upper
address bits selecting a row of tiles and a registered copy of them choosing
the read data.
``dtau_rst_sync`` asserts reset asynchronously and releases it on the second
clock edge.

Spy RAM
-------

The spy sits on the released words, so it sees one payload word of every
link per cycle from R + 2 to R + 9 and the link validity at R + 10. A RAM
row is therefore one payload word index of one crossing across all links,
and one access per cycle serves capture and playback alike. Capture writes
the row of word i at R + 2 + i. Playback reads it at R + i and registers it,
so the replayed word leaves a flop in the cycle the released word would
pass, and the grid sees the same timing in every build. The validity of a
crossing is a second, narrow RAM with its own port.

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

Only one of capture, playback and the window uses the RAM in any crossing,
because window accesses are refused while SPY_CTRL.BUSY is set and a
crossing is either captured or played. The window reaches one 32-bit word of
a 1,152-bit row, and the macros have no write mask, so a window write reads
the row, merges the word into the playback register and writes the row back
two cycles later. The choice of mode is made at the release start of each
crossing and kept until R + 10, so a crossing is never split between modes.

In the full build the fifth column of tiles uses 128 of its 256 bits. Tiling
from 256 x 128 macros would save that half column, but one tile shape keeps
the wrapper simple, and the payload RAM is the only user.
