Interface specification
=======================

Desna-TAU is the tau stage of a level-1 calorimeter trigger. It receives one
calorimeter region as a 16 x 36 grid of trigger towers on 36 framed input
links, finds tau and e/gamma candidates and 9 x 9 jets in every bunch
crossing, and sends the 12 best of each kind on two framed output links per
kind. A seventh link carries the regional energy sums, and an eighth the
best di-tau pair found with the taus of the two neighbouring regions in
phi. Everything runs
on one clock at 400 MHz, ten cycles per bunch crossing (BX), on a fixed
schedule with no stall. This document defines what is seen at the ports and
registers, and is the reference for the transaction-level model and the
tests.

Builds
------

One RTL serves three builds, selected by the configuration struct of the
package (``dtau_pkg::dtau_cfg_t``). Tools that cannot pass a struct parameter
pick the build with a define (``DTAU_BUILD_MIN`` or ``DTAU_BUILD_REDUCED``).

.. list-table::
   :header-rows: 1

   * - Build
     - Links
     - Grid rows x columns (phi x eta)
     - Halo
     - ET bits
     - Isolation window
     - Kept per row
     - Sent
     - Options
   * - full
     - 36
     - 16 x 36
     - 4
     - 9
     - 9 x 5
     - 4
     - 12
     - spy/playback, pile-up subtraction
   * - min
     - 36
     - 16 x 36
     - 4
     - 9
     - 9 x 5
     - 4
     - 12
     - none
   * - reduced
     - 4
     - 6 x 8
     - 1
     - 4
     - 3 x 3
     - 2
     - 4
     - both

The reduced build exists for formal proofs. Its \|ieta\| bin is 2 bits, so its
calibration LUT has 256 words, its isolation and shower-shape LUTs 512 and
its H/E LUT 64, and compressed nTT uses a shift of 2 instead of 5. All three
builds have the same latency.

E/gamma identification is built in every build. It uses the seeds of the tau
path and sends as many e/gamma candidates as tau candidates (12, or 4 in the
reduced build).

The jet finder is built in every build too. It has seeds of its own, found
in a 9 x 9 window (3 x 3 in the reduced build), and sends up to 12 jets (4
in the reduced build). Its window half width is 4 (1 in the reduced build),
equal to the halo, so every window lies inside the grid.

The energy sums are built in every build, with the same output widths in
all three.

The di-tau exchange is built in every build. It has four exchange lanes in
all three, and a neighbour frame carries as many taus as our own tau links
(six per link, two in the reduced build).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - core clock, 400 MHz
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset
   * - ``bc0_i``
     - in
     - logic
     - one-cycle strobe from the timing system, once per orbit
   * - ``link_rx_i[NumLinks]``
     - in
     - ``dtau_link_t``
     - deserializer output per link: ``data`` (32), ``valid``, ``sof``
   * - ``exch_rx_i[4]``
     - in
     - ``dtau_link_t``
     - tau links 0 and 1 of the region below (lanes 0 and 1) and of the
       region above (lanes 2 and 3), same fields as ``link_rx_i``
   * - ``link_tx_o[8]``
     - out
     - ``dtau_link_t``
     - output links, same fields: links 0 and 1 tau, links 2 and 3 e/gamma,
       links 4 and 5 jets, link 6 energy sums, link 7 di-tau pair
   * - ``axil_req_i``
     - in
     - ``axil_req_t``
     - AXI4-Lite requests, type parameter, default ``dtau_axil_req_t``
   * - ``axil_rsp_o``
     - out
     - ``axil_rsp_t``
     - AXI4-Lite responses, type parameter, default ``dtau_axil_rsp_t``
   * - ``irq_o``
     - out
     - logic
     - level interrupt, OR of enabled sticky errors
   * - ``l1a_i``
     - in
     - logic
     - level-1 accept strobe from the timing system
   * - ``ecr_i``
     - in
     - logic
     - event counter reset strobe from the timing system
   * - ``daq_tx_o``
     - out
     - ``dtau_daq_t``
     - readout fragments: ``data`` (32), ``valid``, ``sof``, ``eof``
   * - ``daq_ready_i``
     - in
     - logic
     - ready of the DAQ link
   * - ``busy_o``
     - out
     - logic
     - throttle to the timing system, see Readout

All inputs are sampled on the rising edge of ``clk_i``. All outputs come
straight from flops.

Reset
-----

``rst_ni`` asserts asynchronously and is released synchronously inside the
block, on the second rising edge of ``clk_i`` after it rises. There is one
clock domain and one reset, so a reset always resets the whole block.

While reset is asserted, and until it has been released inside, the block
drives ``link_tx_o`` valid low, ``daq_tx_o`` valid low, ``busy_o`` high,
``irq_o`` low and every AXI ready and valid low, so no port accepts a
transfer while the logic behind it is in reset. Input links, exchange inputs,
``l1a_i``, ``ecr_i`` and ``daq_ready_i`` are ignored. After reset:

- the timing unit is unlocked and nothing is released,
- every lane and every exchange lane is DOWN with zero counters,
- every register holds its reset value,
- the LUT init pass starts (see Protected LUTs).
- the readout is empty, with event number 0 and the not-synchronised flag
  set (see Readout).
- no lane and no output link is under test, and every PRBS checker is OFF
  with its counts at zero (see Link test).

RAM contents are not reset. The first AXI access after reset is served
normally, whatever cycle it arrives in, once ready rises.

Input frames
------------

A frame is ten 32-bit words sent on ten consecutive cycles with ``valid``
high, and ``sof`` high on word 0 only. Frames may follow one another back to
back or with idle cycles (``valid`` low) between them.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [11:0]
     - BX number
   * - 0
     - [12]
     - BC0, set on the frame of BX 0
   * - 0
     - [18:13]
     - link ID, equal to the link index
   * - 0
     - [31:19]
     - reserved, sent as zero, ignored
   * - 1 to 8
     - [15:0], [31:16]
     - tower slots 2(w-1) and 2(w-1)+1
   * - 9
     - [31:0]
     - CRC-32 of words 0 to 8

A tower slot holds ET in [8:0] (0.5 GeV units), an H/E code in [11:9], a
fine-grain bit in [12], and reserved bits [15:13], which are ignored. In the
reduced build ET is the low 4 bits of the slot and bits [8:4] are ignored,
and the H/E code and fine-grain bit sit in [11:9] and [12] as in the other
builds.

The CRC is the IEEE 802.3 CRC-32 (reflected, polynomial 0x04C11DB7, initial
value and final XOR all ones) over the 36 bytes of words 0 to 8, each word
sent least significant byte first. Word 9 holds the CRC as a 32-bit number, so
it equals ``zlib.crc32`` of those bytes.

Tower mapping
~~~~~~~~~~~~~

With T = GridRows x GridCols / NumLinks towers per link, slot s of link k is
grid tower t = k x T + s, at column t / GridRows and row t % GridRows. In the
full and min builds T = 16, so link k is eta column k and slot s is phi row s.
In the reduced build T = 12, so link k carries columns 2k and 2k+1, and slots
12 to 15 (words 7 and 8) are ignored.

Rows are phi and columns are eta. The core is rows HaloRows to
GridRows - HaloRows - 1 and columns HaloCols to GridCols - HaloCols - 1, that
is rows 4 to 11 and columns 4 to 31 in the full build. A core tower has phi
index row - HaloRows (0 to 7) and eta index column - HaloCols (0 to 27).

\|ieta\| of column c is c - GridCols/2 for c < GridCols/2 and
c - GridCols/2 + 1 otherwise, so the full grid spans -18 to -1 and 1 to 18,
and the core -14 to -1 and 1 to 14. The \|ieta\| bin of a tower is
abs(ieta) - 1.

Local timing
------------

The timing unit runs a flywheel on ``bc0_i``.

- Lock. While unlocked, the first cycle with ``bc0_i`` high locks the unit.
  That cycle is local BX 0, phase 0. The orbit-length register (OL) and the
  release-latency register (L) are sampled in that cycle and held until the
  next lock. The local orbit counter restarts at 0.
- Counting. The phase counts 0 to 9 and then advances the BX number. BX wraps
  from OL - 1 to 0, and the orbit counter increments at the wrap.
- Checking. ``bc0_i`` is expected exactly in each cycle of BX 0, phase 0. A
  ``bc0_i`` in any other cycle after the lock (misplaced), or a BX 0 phase 0
  without it from the second orbit on (missing), sets the BC0 sticky error. It is
  otherwise ignored, so the schedule never moves.
- Relock. A write of 1 to CTRL.RELOCK acts on the clock edge after the one
  that ends its handshake. The lock drops on that edge or, while the release
  timeline is running, at the first crossing boundary from that edge on, so
  a write handshaken in R(n) - 2 or earlier stops crossing n and one
  handshaken in R(n) - 1 lets crossing n be released. The crossing being
  released completes and travels through the block as usual. LINK_STATUS
  and EXCH_STATUS show every lane and exchange lane DOWN from the cycle
  after the first cycle in which STATUS.locked reads 0. The next ``bc0_i``
  locks again, with fresh OL and L.

The release timeline runs L cycles behind local time. Crossing n after lock
(n = 0, 1, ...) is released at cycle R(n) = t0 + L + 10n, where t0 is the lock
cycle. Its BX number is n mod OL and its orbit number counts wraps of that BX
number since lock. From its release on, a crossing carries a tag {BX, BC0,
orbit, configuration bank, LUT ready, playback, region ID, exchange mask}
through every stage, and every stage selects its configuration by the tag.
The region ID and the exchange mask of crossing n are the values of
REGION_ID and EXCH_MASK held in cycle R(n) - 1, so a write whose handshake
is in cycle R(n) - 2 or earlier applies to crossing n and every later one.
The LUT ready bit of crossing n is LUT_STATUS.INIT_DONE as held in cycle
R(n) - 1, so a crossing released in the first cycle of INIT_DONE still has
it at 0.
The playback bit is set when the crossing is played back from the spy RAM
(see Spy and playback), and is 0 in builds without the spy. All eight output
frames of a crossing and its di-tau result use these one values.

Link lanes
----------

Receiver
~~~~~~~~

The receiver follows the frame structure on its link.

- A cycle with ``valid`` and ``sof`` high starts a frame at word 0. A frame
  still in progress is abandoned.
- While a frame is in progress, a cycle with ``valid`` high and ``sof`` low
  is the next word. A cycle with ``valid`` low abandons the frame.
- Words with ``valid`` high outside a frame are ignored.
- The tenth word completes the frame. The receiver checks the CRC and the
  link ID and marks the trailer with the result: good, CRC error, or ID error
  (CRC error takes priority).

Every cycle, valid or not, one entry is written to a 32-entry elastic buffer:
the data word, ``valid``, ``sof``, a trailer mark and the trailer's class.
Because the write address advances every cycle, a gap in ``valid`` can never
shift a link against its read pointer. A BC0 header (a word with ``valid``,
``sof`` and data bit 12 high) becomes the lane's anchor.

Deskew window
~~~~~~~~~~~~~

At the release of every BX 0, each lane checks the age of its anchor: A =
R - h, where R is the release cycle and h is the cycle in which the most
recent BC0 header was on the pins. The anchor is in the window when

    3 <= A <= 34

so a link can lead the release by 32 different phases. A = 2 and A = 35 are
the first ages out of the window on each side. A lane with no BC0 header in
that range (a later one, or none at all) is out of window.

Release and frame classes
~~~~~~~~~~~~~~~~~~~~~~~~~

All lanes release in lockstep. Each lane reads one entry per cycle from its
read pointer, so crossing n's frame is the ten entries read from R(n) to
R(n) + 9. The released frame has exactly one class, the first that applies:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - framing
     - the tenth entry is not a trailer mark
   * - CRC
     - the trailer's class is CRC error
   * - ID
     - the trailer's class is ID error
   * - BX
     - header BX [11:0] differs from the released crossing's BX number
   * - good
     - none of the above

A trailer mark can only sit at the tenth entry if the ten entries are one
complete frame, so a link that stops or pauses mid-frame never releases stale
words as data. The BX check looks only at frames without framing, CRC or ID
error, since a corrupt header says nothing about alignment. A frame of any
class other than good is a bad frame.

The read pointer moves one entry every cycle in every lane state, also while
the block is unlocked, and only an alignment loads it (with the anchor).
Reset puts it at the write pointer, and a relock leaves it where it is. So a
DOWN lane that has aligned before releases the entries at the pointer it
loaded then, and a lane that has not aligned since reset releases the entry
written 32 cycles earlier. That entry holds what the pins carried 34 cycles
before it is read, as for an anchor age of 34, and the data word is stored
also in cycles with ``valid`` low. In the first 32 cycles after a reset the
entry at the read pointer was written before the reset, so its words are
unknown. Its words reach the grid as invalid towers, and
the spy stores them as released.

Link state machine
~~~~~~~~~~~~~~~~~~

Each lane is DOWN, ALIGNING or UP. For every released crossing, in order:

1. Alignment, at BX 0 only.

   - No anchor in window: the out-of-window flag is set and the lane goes
     DOWN.
   - Anchor in window: the flag is cleared. If the lane is DOWN, or its read
     pointer does not point at the anchor (the link has moved its phase), the
     read pointer is loaded from the anchor, the lane goes ALIGNING and its
     good-frame count restarts at 0. Otherwise nothing changes.

2. The frame is released and classified as above.

3. Tower validity. The lane's towers are valid in this crossing only if the
   lane is UP after step 1, the frame is good and the link is not masked in
   the crossing's configuration bank.

4. Update.

   - DOWN stays DOWN.
   - ALIGNING: a bad frame returns to DOWN. A good frame counts, and the
     ninth good frame in a row (the BC0 frame and eight more) makes the lane
     UP with its bad-frame count at 0.
   - UP: a BX frame takes the lane DOWN at once. Any other bad frame counts,
     and the fourth in a row takes the lane DOWN. A good frame clears the
     count.

A lane that aligns on the BC0 frame of BX 0 is therefore UP for BX 9. The
recovery bound follows: once a link's frames are good from crossing g on, its
towers are valid no later than crossing g + OL + 8 (72 crossings with a
64-crossing orbit, worst case when the last bad frame is the BC0 frame).
Reset and relock put every lane DOWN with its good-frame and bad-frame
counts at zero. A relock keeps the error counts of LINK_STATUS, EXCH_STATUS
and EXCH_COUNT.

Counters and errors of a lane count released frames by class while the lane is
ALIGNING or UP at step 3. Frames released to a DOWN lane are not counted. The
window check runs at every BX 0 in every state. Any word with ``valid``,
``sof`` and data bit 12 high is an anchor, even if its frame later fails the
CRC.

A LINK_STATUS or ERR_STICKY read sees these results of crossing n when its
AR handshake is in the cycle given or later:

.. list-table::
   :header-rows: 1

   * - Result of crossing n
     - AR handshake
   * - state and out-of-window flag after the alignment step
     - R(n) + 1
   * - sticky bits 5 and 6 set by the window check
     - R(n) + 2
   * - state after the update
     - R(n) + 10
   * - class counts, and sticky bits 1 to 4 and 6 set by the frame
     - R(n) + 11

Tower validity and the grid
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The grid stores for every tower its ET, H/E code, fine-grain bit and
validity. A tower of an invalid lane enters the grid with ET 0, H/E code 0,
fine grain 0 and its validity bit clear. Every reader (nTT, maxima, clusters,
isolation, e/gamma clusters) sees it that way. In the full and min builds
validity is per column, in the reduced build per pair of columns.

Algorithm
---------

The algorithm sees, per crossing, the grid E(r, c) of tower ET after validity
gating (and after pile-up subtraction in builds that have it), the validity
V(r, c), and the H/E code H(r, c) and fine-grain bit G(r, c) after validity
gating. The jet seeds alone use U(r, c), the tower ET after validity gating
and before pile-up subtraction. In the min build U = E.

nTT
~~~

nTT is the number of valid core towers whose ET (before pile-up subtraction)
is greater than the nTT threshold of the crossing's bank. Compressed nTT is
min(nTT >> 5, 7) (shift 2 in the reduced build).

Pile-up subtraction
~~~~~~~~~~~~~~~~~~~

In builds that have it, every tower of the grid, halo included, becomes
max(E - P, 0), where P is the pile-up LUT entry for the tower's \|ieta\| and
the crossing's compressed nTT. H/E code and fine grain are left as they
are. The LUT holds 8 bins of 18 entries (4 in the reduced build) of 8 bits
each, all 0 after init. In the min build the grid is used as it is.

Each crossing reads the 18 entries of its nTT bin from the bank of its tag.
Every entry is its own SECDED word (see Protected LUTs), so one uncorrectable
entry gives P = 0 for the towers of its \|ieta\| bin only, and the other
entries are used as stored. An uncorrectable entry also sets the LUT quality
bit of every candidate of that crossing. We do not track which towers a
window used, so the flag is conservative. A crossing whose LUT ready bit is
0 (see Local timing) uses P = 0 everywhere and reads no entry, so it
counts no pile-up event and leaves the pile-up SEC and DED bits of its
summary words at 0.

Local maxima
~~~~~~~~~~~~

A tower (r, c) is a maximum when 1 <= r <= GridRows - 2,
1 <= c <= GridCols - 2, E(r, c) > 0, and, for each of its eight neighbors
(r + dr, c + dc):

- E(r, c) > E(r + dr, c + dc) if the neighbor comes earlier, that is dr = -1,
  or dr = 0 and dc = -1,
- E(r, c) >= E(r + dr, c + dc) if it comes later, that is dr = +1, or dr = 0
  and dc = +1.

No two 8-adjacent towers are both maxima, so a plateau that fits in 2 x 2
gives exactly one maximum, at its first tower in row-major order. A wider
plateau can give more than one (a U shape gives two, two columns apart).

Maxima are totally ordered: M1 ranks above M2 when E1 > E2, or E1 = E2 and
M1 has the lower row, or the same row and the lower column.

Veto and merge
~~~~~~~~~~~~~~

The merge window of a maximum at (r, c) holds the positions (r +- 2, c - 1),
(r +- 2, c) and (r +- 2, c + 1). Closer maxima cannot exist.

Maxima are resolved in six parallel passes. Every maximum starts undecided.
In each pass, using the states at the start of the pass, an undecided maximum
becomes suppressed when a maximum of higher rank in its window has survived,
and becomes a survivor when every maximum of higher rank in its window is
suppressed (or there is none). A maximum still undecided after the sixth pass
survives. A suppressed maximum's owner is the highest-ranked survivor in its
window after the sixth pass. Only survivors suppress, so a maximum suppressed by a suppressed
maximum is not lost.

This equals resolving the maxima one at a time from the highest rank down
whenever no chain of maxima, each of higher rank and in the window of the
next, is longer than six. A longer chain can only keep an extra seed, and no
energy is lost or counted twice.

A seed is a surviving maximum in the core with E greater than the seed
threshold of the crossing's bank. Each seed merges every suppressed maximum
that it owns: it adds that maximum's tower ET (one tower) to its cluster and
sets its merged flag. A suppressed core maximum above the seed threshold whose
owner is not a seed is counted as unmerged. Merging is a partition, so no
tower is counted twice.

A maximum two rows outside the core (row 2 or 13 in the full build) may have
its owner on row 0 or 15, where no maximum is evaluated, so two neighboring
regions can both merge it. This is a limit of the four-tower halo. The reduced
build clips the window at its grid edge in the same way.

Clusters
~~~~~~~~

The core of a seed is the seed tower plus the greatest of its four edge
neighbors, taken in the order (r - 1, c), (r + 1, c), (r, c - 1), (r, c + 1);
on equal ET the first in that order wins. The shape is two bits: bit 1 is the
merged flag, bit 0 is 1 when the neighbor is in the same row (eta
orientation) and 0 when it is in the same column.

The raw cluster ET is the seed ET plus the neighbor ET plus the ET of every
merged maximum. It fits 12 bits without saturation.

Isolation sum
~~~~~~~~~~~~~

The window of a seed is rows r - 4 to r + 4 and columns c - 2 to c + 2 (rows
r - 1 to r + 1, columns c - 1 to c + 1 in the reduced build). Let W be the
exact sum of E over the window. The isolation sum is 8191 if W > 8191, and
W minus the two core towers otherwise. It is 13 bits. Merged maxima stay in
the sum.

Quality flags: the core flag is set when the seed or any of its four edge
neighbors is invalid, and the window flag when any tower of the window (core
included) is invalid.

Row pre-sort
~~~~~~~~~~~~

Core rows are processed one at a time. Of the seeds of one row, the 4 with
the greatest seed-tower ET (2 in the reduced build) are kept, ties to the
lower column. The rest add to the pre-sort overflow count of the crossing.

Compressed ET
~~~~~~~~~~~~~

Compressed ET (4 bits) of a 12-bit value x is the number of entries of this
table that are at most x:

    8, 16, 24, 30, 36, 44, 52, 64, 80, 100, 130, 180, 260, 360, 520

It serves both the raw cluster ET (calibration) and the calibrated ET
(isolation).

Calibration
~~~~~~~~~~~

The calibration LUT word at address {\|ieta\| bin, compressed raw ET, shape}
(bin in the high bits, shape in the low bits) holds a 10-bit factor f with 8
fraction bits. The calibrated ET is min((raw ET x f) >> 8, 4095). A factor of
0 gives a valid candidate with ET 0.

Sort
~~~~

All kept seeds of the crossing (up to 32) are ordered by calibrated ET,
greater first, then by the lower phi index, then by the lower eta index. This
order has no ties. The first 12 (4 in the reduced build) are sent, the rest
add to the sort overflow count. Seed conservation holds in every crossing:
seeds = sent + pre-sort overflow + sort overflow. The same holds for the
e/gamma candidates with the e/gamma sort overflow (see E/gamma sort).

Isolation decision
~~~~~~~~~~~~~~~~~~

The isolation LUT word at address {\|ieta\| bin, compressed calibrated ET,
compressed nTT} (bin in the high bits) holds a tight threshold in [17:9] and a
loose threshold in [8:0]. A candidate is tight when its isolation sum is at
most the tight threshold, and loose when it is at most the loose threshold.
Both bits are 0 when the lookup was uncorrectable or the LUT ready bit of the
crossing is 0, whatever the sum.

E/gamma cluster
~~~~~~~~~~~~~~~

Every kept seed of the row pre-sort is also an e/gamma seed, so each kept
seed gives one tau candidate and one e/gamma candidate. A suppressed maximum
is never an e/gamma seed. The cluster of a seed at (r, c) is built from its
3 x 3 window, with these neighbour numbers:

.. list-table::
   :header-rows: 1

   * - 
     - c - 1
     - c
     - c + 1
   * - r - 1
     - 0
     - 1
     - 2
   * - r
     - 3
     - seed
     - 4
   * - r + 1
     - 5
     - 6
     - 7

Neighbour i is included when its E is strictly greater than the e/gamma
tower threshold (EG_THR) of the crossing's bank. Halo towers are read like
core towers, and an invalid tower reads E = 0, so it is never included.

- Cluster ET is the seed E, plus the E of every included neighbour, plus the
  tower ET of every suppressed maximum that the seed owns (the towers the
  tau cluster merges, whatever their ET against EG_THR), saturated at 4095.
  A merged maximum is never 8-adjacent to its owner, so no tower counts
  twice. The result is 12 bits.
- Shape (8 bits) has bit i set when neighbour i is included.
- The H/E code and fine-grain bit are those of the seed tower.
- The merged flag is the tau merged flag of the seed.
- The cluster flag is set when any of the nine towers of the 3 x 3 window is
  invalid, included or not. Merged maxima outside the window do not set it.

The threshold is compared at 9 bits, so in the reduced build an EG_THR of 15
or more includes no neighbour. There the cluster ET cannot exceed 225 and
never saturates.

E/gamma sort
~~~~~~~~~~~~

All kept seeds of the crossing are ordered by cluster ET, greater first, then
by the lower phi index, then by the lower eta index, which leaves no ties. The
first 12 (4 in the reduced build) are sent, the rest add to the e/gamma sort
overflow count. Both kinds sort the same kept seeds and send the same number,
so the e/gamma sort overflow equals the sort overflow of the tau path in
every crossing, although the two lists may hold different seeds. Seed
conservation for e/gamma: seeds = e/gamma sent + pre-sort overflow + e/gamma
sort overflow.

E/gamma identification
~~~~~~~~~~~~~~~~~~~~~~

Every sent e/gamma candidate makes one lookup in each of two LUTs of the
crossing's bank. Let b be the \|ieta\| bin of the seed column and k the
compressed cluster ET (the compressed-ET table applied to the 12-bit cluster
ET).

- Shower shape. The word at address {b, k, shape[7:5]} (b in the high bits)
  holds 32 decisions, and the shape pass bit is bit shape[4:0] of it.
- H/E. The word at address {b, k} (b in the high bits) holds 16 decisions,
  and the H/E pass bit is bit {H/E code, fine grain} of it, that is bit
  2 x H/E code + fine grain.

A LUT bit of 1 passes. Both pass bits are 0, and the candidate's LUT quality
bit is set, when either lookup of the candidate was uncorrectable or the
LUT ready bit of the crossing is 0. An uncorrectable pile-up entry in the
crossing also sets the LUT quality bit of every e/gamma candidate of that
crossing, and leaves the pass bits as looked up. Errors in
the calibration and isolation lookups do not touch the e/gamma candidates,
and errors in the e/gamma lookups do not touch the tau candidates.

Jet seeds
~~~~~~~~~

Let h be the jet half width (4, or 1 in the reduced build). The window of a
tower (r, c) holds rows r - h to r + h and columns c - h to c + h, halo
included. A core tower (r, c) is a jet seed when U(r, c) is greater than the
jet threshold (JET_THR of the crossing's bank, compared at 9 bits) and, for
every other tower (r', c') of its window:

- U(r, c) > U(r', c') if (r', c') comes earlier in row-major order, that is
  r' < r, or r' = r and c' < c,
- U(r, c) >= U(r', c') if it comes later.

The seed is therefore the maximum of its window under the order on
{U, then the earlier position}. Jet seeds share nothing with the tau maxima,
veto or merge. Some consequences, which the tests may rely on:

- two jet seeds of one crossing are never inside each other's window, so
  they are at least h + 1 apart in rows or in columns,
- a plateau of equal towers inside one window gives one seed, at its first
  tower in row-major order,
- a tower in the halo can suppress a core tower, exactly as the neighbouring
  region sees it, because U does not depend on the region's nTT,
- in one core row, at most one seed lies in each group of h + 1 core
  columns (0 to 4, 5 to 9, ..., 25 to 27 in the full build, and 0 to 1, 2 to
  3, 4 to 5 in the reduced build),
- a crossing has at most 12 jet seeds in the full and min builds and 6 in
  the reduced build.

The jet count of a crossing is its number of jet seeds.

Jet ET and quality
~~~~~~~~~~~~~~~~~~

The raw ET of a jet is the exact sum of E over the (2h + 1) x (2h + 1)
window of its seed, after pile-up subtraction. It is 16 bits and never
saturates (81 x 511 = 41,391). An invalid tower adds 0. Because the towers
ahead of the seed in its window must be lower than the seed, the largest
raw ET a jet can have is 41,351, and a grid of equal towers has no jet.

A jet has two quality flags:

- window: a tower of the window is invalid, that is one of its columns (a
  pair of columns in the reduced build) was invalid in the crossing,
- LUT: the jet's calibration lookup was uncorrectable, or the LUT ready bit
  of the crossing is 0, or a pile-up entry of the crossing was
  uncorrectable.

Jet sort
~~~~~~~~

The jets of a crossing are ordered by raw ET, greater first, then by the
lower phi index, then by the lower eta index, which leaves no ties. The
first 12 (4 in the reduced build) are sent, the rest add to the jet sort
overflow count. Jet conservation holds in every crossing: jet count = jets
sent + jet sort overflow. The full and min builds can hold at most 12 jets,
so their jet sort overflow is always 0.

Jet calibration
~~~~~~~~~~~~~~~

Compressed jet ET (5 bits) of a raw ET x is the number of entries of this
table that are at most x:

    10, 20, 30, 40, 50, 60, 70, 80, 100, 120, 140, 160, 180, 200, 240, 280,
    320, 360, 400, 480, 560, 640, 800, 960, 1120, 1280, 1600, 2000, 2400,
    3200, 4000

Every sent jet makes one lookup in the jet LUT of the crossing's bank. Let b
be the \|ieta\| bin of the seed column and k the compressed jet ET. The jet
LUT word at address {b, k[4:1]} (b in the high bits) holds two 10-bit
factors with 8 fraction bits, the factor of k[0] = 0 in [9:0] and that of
k[0] = 1 in [19:10]. The calibrated ET is min((raw ET x f) >> 8, 8191),
13 bits. An uncorrectable word, or a crossing whose LUT ready bit is 0,
gives f = 256 and sets the LUT flag. An uncorrectable pile-up entry sets the
LUT flag of every jet of the crossing and leaves f as looked up. Calibration
never reorders the list, which stays in raw-ET order.

Energy sums
~~~~~~~~~~~

The sums use one coefficient pair per core row i, SUM_COEF[i] of the
crossing's bank, a cosine C(i) and a sine S(i). Each is a signed 16-bit
two's complement number with 14 fraction bits, so the codes 0x4000 and
0xC000 are +1.0 and -1.0. The most negative code, 0x8000, is -2.0 and is
used as it stands. The region's phi position is set by software through
these registers and the block assumes nothing about them.

Tower sums count core towers only, so that neighbouring regions never count
a tower twice. A core tower enters when its E (after validity gating and
pile-up subtraction) is greater than SUM_THR of the crossing's bank,
compared at 9 bits. A tower equal to the threshold stays out, and an invalid
tower adds 0. For core row i (phi index i):

- the row sum T(i) is the sum of E over the towers of the row that enter,
  exact (at most 28 x 511 = 14,308, 14 bits),
- ET is the sum of T(i) over the core rows, exact in 17 bits,
- Ex is round(sum over i of T(i) x C(i)) and Ey is round(sum over i of
  T(i) x S(i)).

Jet sums count the sent jets of the crossing (the first 12 of the jet sort,
4 in the reduced build) whose calibrated ET, J, is greater than HT_THR of
the crossing's bank, compared at 13 bits. Let p be the jet's seed phi index.

- HT is the sum of J over those jets, exact in 17 bits,
- MHTx is round(sum of J x C(p)) and MHTy is round(sum of J x S(p)) over
  the same jets,
- the jet count is that of the jet summary word, and the HT count is the
  number of jets that enter HT.

Every product is exact and the products are summed exactly before rounding,
so each vector sum is rounded once. round(x) of a sum x with 14 fraction
bits gives the nearest integer, and a tie goes away from zero: it is
floor((x + 2^13) / 2^14) for x >= 0 and -floor((-x + 2^13) / 2^14) for
x < 0. So +0.5 rounds to 1, -0.5 to -1 and -0.4999 to 0. Results are in
units of 0.5 GeV, like the towers. Ex, Ey, MHTx and MHTy are signed and
lie within -262,144 to 262,143 (19 bits), since their magnitude is at most
8 x 14,308 x 2 and 12 x 8,191 x 2. No sum saturates.

Every sum is 0 in a crossing with no tower or jet above its threshold. A
crossing with a link down gives partial tower sums, since invalid towers
add 0, and its sums frame says so in the header and the summary. A crossing
with an uncorrectable pile-up entry sums unsubtracted towers, and a jet
whose factor defaulted to 1.0 enters the jet sums with that factor. Both are
flagged in the summary.

Output frames
-------------

Links 0 and 1 carry the tau candidates, links 2 and 3 the e/gamma
candidates, links 4 and 5 the jets, link 6 the energy sums and link 7 the
di-tau pair. After lock,
each output link sends one frame per crossing, ten words on ten consecutive
cycles with ``valid`` high and ``sof`` on word 0, so ``valid`` stays high
from the first frame on while the block is locked. Word 0 of crossing n
leaves at cycle R(n) + 46 on links 0 to 5, at R(n) + 51 on link 6,
because the jet sums need the last calibrated jets, and at R(n) + 54 on
link 7, because the pair result needs the neighbours' frames.

Latency is counted from the last word of the crossing on the latest link to
word 0 of its output frames, with L set so that this link sits at the near
edge of the deskew window (A = 3). That word is on the pins at R(n) + 6, so
the latency is 40 cycles on links 0 to 5, 45 cycles on link 6 and 48 cycles
on link 7, in every run, error runs included, whatever the exchange inputs
carry.

Link j of a kind is link j (tau), link 2 + j (e/gamma) or link 4 + j (jets),
for j = 0 or 1.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header
   * - 1
     - tower-valid mask bits [31:0]
   * - 2 to 7
     - candidates of its kind, rank 6j + (w - 2) on link j of the kind (rank
       (NumOut/2) j + (w - 2) in the reduced build, other words zero)
   * - 8
     - summary
   * - 9
     - CRC-32 of words 0 to 8, same code as the input

Header:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - BX number of the crossing
   * - [12]
     - BC0 (BX number 0)
   * - [13]
     - link index j within its kind
   * - [17:14]
     - tower-valid mask bits [35:32] (zero in the reduced build)
   * - [18]
     - pre-sort or sort overflow (tau links), pre-sort or e/gamma sort
       overflow (e/gamma links), or jet sort overflow (jet links) in this
       crossing
   * - [19]
     - configuration bank of the crossing
   * - [20]
     - LUT ready bit of the crossing (see Local timing)
   * - [21]
     - at least one link invalid in this crossing
   * - [24:22]
     - frame kind, 0 tau, 1 e/gamma, 2 jets, 3 energy sums, 4 di-tau
   * - [30:25]
     - region ID of the crossing
   * - [31]
     - playback: the crossing was played back from the spy RAM

The headers of the eight links of a crossing differ only in bits [13],
[18] (jet and sums links only) and [24:22], because the tau and e/gamma
sort overflows are equal, and the eight tower-valid masks are equal.

Bit k of the tower-valid mask is set when link k's towers were valid.

Tau candidate word, all zero for an empty slot:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31]
     - valid
   * - [30:19]
     - calibrated ET
   * - [18:14]
     - core eta index
   * - [13:11]
     - core phi index
   * - [10]
     - tight isolation
   * - [9]
     - loose isolation
   * - [8]
     - quality: a LUT lookup for this candidate was uncorrectable, or the LUT
       ready bit of the crossing is 0
   * - [7]
     - quality: merged secondary
   * - [6]
     - quality: invalid tower in the isolation window
   * - [5]
     - quality: invalid tower in the core
   * - [4:0]
     - zero

Summary word on link 0: seed count [6:0] (saturating), pre-sort overflow
[13:7], sort overflow [18:14], nTT [26:19], compressed nTT [29:27], zero
[31:30].

Summary word on link 1: calibration SEC [0] and DED [1], isolation SEC [2]
and DED [3], pile-up SEC [4] and DED [5] (each set when a lookup of this
crossing saw that event), configuration bank [6], invalid-link count [12:7],
unmerged count [19:13], zero [31:20].

E/gamma candidate word, all zero for an empty slot:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31]
     - valid
   * - [30:19]
     - cluster ET
   * - [18:14]
     - core eta index
   * - [13:11]
     - core phi index
   * - [10]
     - shower-shape pass
   * - [9]
     - H/E pass
   * - [8]
     - quality: an e/gamma lookup for this candidate was uncorrectable, the
       LUT ready bit of the crossing is 0, or a pile-up entry of the crossing
       was uncorrectable
   * - [7]
     - quality: merged secondary
   * - [6]
     - quality: invalid tower in the 3 x 3 cluster window
   * - [5]
     - fine-grain bit of the seed tower
   * - [4:0]
     - zero

Summary word on link 2: seed count [6:0] (saturating), pre-sort overflow
[13:7], e/gamma sort overflow [18:14], zero [31:19]. Seed count and pre-sort
overflow equal those of link 0.

Summary word on link 3: shower-shape SEC [0] and DED [1], H/E SEC [2] and DED
[3], pile-up SEC [4] and DED [5] (each set when a lookup of this crossing
saw that event), configuration bank [6], invalid-link count [12:7], zero
[31:13].

Jet word, all zero for an empty slot:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31]
     - valid
   * - [30:18]
     - calibrated ET
   * - [17:13]
     - seed eta index (core column)
   * - [12:10]
     - seed phi index (core row)
   * - [9]
     - quality: LUT flag (see Jet ET and quality)
   * - [8]
     - quality: invalid tower in the window
   * - [7:0]
     - zero

Words 2 to 7 of jet link j carry jet ranks 6j + (w - 2) ((NumOut/2) j +
(w - 2) in the reduced build, other words zero).

Summary word on link 4: jet count [6:0], zero [13:7], jet sort overflow
[18:14], zero [31:19].

Summary word on link 5: jet LUT SEC [0] and DED [1], zero [3:2], pile-up
SEC [4] and DED [5], configuration bank [6], invalid-link count [12:7], zero
[31:13]. The SEC and DED bits are set when a lookup of this crossing saw
that event, as on links 1 and 3.

The sums frame on link 6 has the header, mask, summary and CRC words of the
other frames, with link index 0 in header bit [13] and the jet sort overflow
in bit [18]. Words 2 to 7 hold the sums (see Energy sums). A signed sum is
sign-extended to 32 bits, and an unsigned one has zeros above its field.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 2
     - ET [16:0]
   * - 3
     - Ex, signed
   * - 4
     - Ey, signed
   * - 5
     - HT [16:0]
   * - 6
     - MHTx, signed
   * - 7
     - MHTy, signed

Summary word on link 6: jet LUT SEC [0] and DED [1], zero [3:2], pile-up SEC
[4] and DED [5], configuration bank [6], invalid-link count [12:7], jet
count [19:13], HT count [26:20], zero [31:27]. Bits [12:0] equal those of
link 5 in the same crossing.

The di-tau frame on link 7 has the header and mask words of the other
frames, with link index 0 in header bit [13] and the tau pre-sort or sort
overflow in bit [18], as on the tau links. Its other words are given in
Di-tau exchange.

Di-tau exchange
---------------

Each region receives the tau frames of its two neighbours in phi and sends on
link 7 the best pair of taus whose leading leg is one of its own, with the
number of qualifying pairs. The integrator fans out tau links 0 and 1 of
every region to the exchange inputs of the region below and of the region
above it. All regions share ``clk_i``, ``bc0_i``, ORBIT_LEN and RELEASE_LAT,
so a neighbour sends crossing n on its links 0 and 1 at R(n) + 46, as we do.
The path from a neighbour's output flops to our exchange inputs must take
at most two cycles.

.. list-table::
   :header-rows: 1

   * - Lane
     - Input
     - Expected region ID
     - Expected link index
     - Source
   * - 0
     - link 0 of the region below
     - EXCH_ID [5:0]
     - 0
     - below
   * - 1
     - link 1 of the region below
     - EXCH_ID [5:0]
     - 1
     - below
   * - 2
     - link 0 of the region above
     - EXCH_ID [13:8]
     - 0
     - above
   * - 3
     - link 1 of the region above
     - EXCH_ID [13:8]
     - 1
     - above

Exchange frames
~~~~~~~~~~~~~~~

Every released crossing n is judged on every exchange lane. Its frame on a
lane starts with the last cycle c in R(n) + 46 to R(n) + 48 in which the
lane's input has ``valid`` and ``sof`` high. The frame is the ten words on the
pins in cycles c to c + 9, whatever else arrives. So a word 0 up to two
cycles late is accepted, and one that comes at R(n) + 45 or R(n) + 49 is
not. The frame gets exactly one class, the first that applies:

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Condition
   * - window
     - 1
     - no cycle of R(n) + 46 to R(n) + 48 has ``valid`` and ``sof`` high
   * - framing
     - 2
     - a cycle of c + 1 to c + 9 has ``valid`` low or ``sof`` high
   * - CRC
     - 3
     - word 9 differs from the CRC-32 of words 0 to 8 (the code of the input
       frames)
   * - ID
     - 4
     - header kind [24:22] is not 0, link index [13] is not the lane's, or
       region ID [30:25] differs from the lane's expected ID
   * - BX
     - 5
     - header BX [11:0] or BC0 [12] differs from crossing n's
   * - playback
     - 6
     - header bit [31] is set
   * - bank
     - 7
     - header bank [19] differs from crossing n's configuration bank
   * - good
     - 0
     - none of the above

Window, framing, CRC, ID and BX frames are bad frames. A playback or bank
frame is unusable but not bad. The playback bit says that the neighbour's
taus come from a replayed crossing, and a bank mismatch that the neighbour
judged its taus with another configuration (after one region relocks, its
orbit count differs from ours). The header check of crossing n reads EXCH_ID
in cycle R(n) + 49. Words 2 to 1 + NumOut/2 of the frame carry the
neighbour's taus in its rank order. The other words are covered by the CRC
and otherwise ignored.

Exchange lane state
~~~~~~~~~~~~~~~~~~~

Each exchange lane is DOWN, ALIGNING or UP, with the rules of the input
lanes. For every crossing, in order:

1. Alignment, at BX 0 only. A DOWN lane whose frame is not of class window
   goes ALIGNING with its good-frame count at 0. Any other lane is left as
   it is.
2. The frame is classed as above.
3. Use. The lane is used in crossing n only if it is UP after step 1, its
   frame is good, bit l of the crossing's exchange mask is clear and the
   crossing was not played back (tag bit, see Local timing).
4. Update. DOWN stays DOWN. ALIGNING: a bad frame returns to DOWN, a good
   frame counts, and the ninth good frame in a row makes the lane UP with
   its bad-frame count at 0. UP: a BX frame takes the lane DOWN at once, any
   other bad frame counts and the fourth in a row takes it DOWN, and a good
   frame clears the count. Playback and bank frames change nothing, neither
   the state nor either count.

So one window, framing, CRC or ID error drops only that crossing's taus, and
a lane that aligns on the BC0 frame of BX 0 is UP for BX 9. Reset and
relock put every exchange lane DOWN with its good-frame and bad-frame counts
at zero, in the cycle in which the input lanes go DOWN. Crossings already
released are still judged, on the DOWN lanes. The lane counters count frames
by class while the lane is ALIGNING or UP after step 1, and their sticky
bits follow those counts (see Register map). The exchange mask does not
change the state machine.

Positions and keys
~~~~~~~~~~~~~~~~~~

A tau word (see Output frames) gives calibrated ET, eta index and phi
index. Its relative phi is the phi index for our own taus, the phi index
minus the number of core rows for the region below, and the phi index plus
the number of core rows for the region above (-8 to -1 and 8 to 15 in the
full build, -4 to -1 and 4 to 7 in the reduced build). Differences are exact
across the wrap of the phi ring, because only adjacent regions meet.

The key of a tau orders it by calibrated ET, greater first, then by lower
relative phi, then by lower eta index. Two taus of one region never have
equal keys, and neither do taus of two regions. Every region computes the
same key for one tau, so both regions of a boundary agree on which of two
taus leads. Own taus arrive in key order, since the sort uses the same
order.

Pair rule
~~~~~~~~~

A pair is an ordered pair of taus (leading leg a, sub-leading leg b) with
key(a) greater than key(b), where a is one of our own taus and b is one of
our own taus or a tau of a used lane. With deta = \|eta(a) - eta(b)\| and
dphi = \|relative phi(a) - relative phi(b)\|, the pair qualifies when all of
these hold:

- both words have the valid bit set,
- both calibrated ETs are greater than DITAU_THR of the crossing's bank,
- a passes the leading working point and b the sub-leading working point of
  DITAU_WP. A working point has two bits: bit 0 requires the loose bit of
  the tau word, bit 1 the tight bit, so 0 is none, 1 loose, 2 tight and 3
  both,
- deta > 1 or dphi > 2 (the merge reach, so a deposit that two regions both
  kept never pairs with itself),
- if b is a neighbour's tau and both words have the merged bit set, also
  deta > 2 or dphi > 4 (a secondary next to the boundary can be merged by
  both regions),
- DR2 = deta^2 + dphi^2 is at least DR2 min and at most DR2 max of
  DITAU_DR2.

DR2 is exact in 11 bits, so an eta field above the core range gives its
true value, and a pair beyond 1,023 never qualifies. Within the core DR2 is
at most 27^2 + 15^2 = 954. A pair whose sub-leading leg has the greater key
is the neighbour's to report, and two neighbour taus never pair here, so a
pair inside one region or across one boundary is reported by exactly one
region when the regions share the pair-rule settings.

The count is the number of qualifying pairs, at most 66 + 12 x 24 = 354
(6 + 4 x 8 = 38 in the reduced build). The best pair is the qualifying pair
with the greatest sub-leading key, and among pairs with that sub-leading
leg the greatest leading key. Two qualifying pairs can only tie when a
neighbour frame holds two words with equal keys, which a neighbour never
sends. Such a tie goes to the lower lane, then the lower word.

Di-tau frame
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, kind 4
   * - 1
     - tower-valid mask bits [31:0]
   * - 2 to 4
     - zero
   * - 5
     - exchange status
   * - 6
     - leading leg of the best pair
   * - 7
     - sub-leading leg of the best pair
   * - 8
     - pair summary
   * - 9
     - CRC-32 of words 0 to 8

A leg word is the tau word as we sent it or as the lane received it, with
bits [1:0] replaced by its source: 1 own, 2 below, 3 above. With no
qualifying pair both leg words are zero.

The pair summary holds the count in [8:0] and the DR2 of the best pair in
[26:16] (0 with no pair). The other bits are zero.

The exchange status holds lane l in bits [8l + 7:8l]: [0] used in this
crossing, [2:1] the lane state after step 1 (0 DOWN, 1 ALIGNING, 2 UP),
[5:3] the class code of this crossing's frame, [7:6] zero. So a used lane
shows UP and class 0.

The frame leaves at the same cycle in every crossing whatever the exchange
lanes carry, and no word of a frame that failed a check, or of a lane that
is not used, reaches the leg words or the count.

Protected LUTs
--------------

The calibration LUT (1,024 x 10 bits), the isolation LUT (2,048 x 18 bits),
the shower-shape LUT (2,048 x 32 bits), the H/E LUT (256 x 16 bits), the
jet LUT (256 x 20 bits, two factors a word) and, where built, the pile-up LUT
(8 x 18 x 8 bits) each have two banks. One
is active and one is the shadow that software writes. Every entry is protected
by SECDED (Hamming code plus overall parity).

The two e/gamma LUTs and the jet LUT follow every rule of this section.
Their own figures are these:

.. list-table::
   :header-rows: 1

   * - LUT
     - Words per bank
     - Data bits
     - Code bits
     - Replicas
     - Default word
     - Capture code
     - Scrub pass of the looked-up bank
   * - shower shape
     - 2,048 (512 reduced)
     - 32
     - 39
     - 2
     - 0
     - 3
     - 1,024 crossings (128 reduced)
   * - H/E
     - 256 (64 reduced)
     - 16
     - 22
     - 2
     - 0
     - 4
     - 128 crossings (16 reduced)
   * - jet
     - 256 (64 reduced)
     - 20
     - 26
     - 2
     - 0x40100 (both factors 256), codeword 0x1012013
     - 5
     - 128 crossings (16 reduced)

In each core row, calibration port p reads replica p for the kept seed of
pre-sort rank p of that row, where rank 0 has the greatest seed-tower ET and
ties go to the lower column (see Row pre-sort). So a calibration capture
names the replica of the seed's rank in its row. Ranks 0 to 5 of the e/gamma
sort (0 and 1 in the reduced build) read
replica 0 of each e/gamma LUT, and the other ranks replica 1. The default
word is 0, whose codeword is 0, so after init every candidate fails both
decisions. Ranks 0 to 5 of the jet sort (0 and 1 in the reduced build)
read replica 0 of the jet LUT, and the other ranks replica 1. The capture
address is the word address. The init pass writes all six LUTs before
INIT_DONE is set. When more than one LUT captures in the same cycle,
calibration is taken first, then isolation, pile-up, shower shape, H/E and
jet.

- Lookups correct a single-bit error and count it. An uncorrectable
  (double-bit) error returns the default (factor 256, thresholds 0, pile-up
  0, both jet factors 256), sets the candidate's LUT quality bit, counts, captures the LUT, bank,
  replica and address in LUT_ERR_CAPTURE if it is empty, and sets the LUT
  sticky error. Each read port has its own copy (replica) of each bank.
- The pile-up LUT has one replica per bank. Its lookup reads the 18 entries
  of one nTT bin at once, and each entry with an error counts as one event.
  Its capture address is the window index 32b + i of the entry, with
  replica 0.
- Init. After reset a hardware pass writes the default to every address of
  every replica of both banks and then sets LUT_STATUS.INIT_DONE. The pass
  ends between 2,048 and 4,200 cycles after reset in the full and min
  builds, and 512 cycles after reset in the reduced build. A crossing whose
  LUT ready bit is 0 uses the defaults, with the LUT quality bit set.
  A window access to a LUT waits until that LUT's own init pass is over
  (cycle W of the Scrub schedule table).
- Code. Codeword bit 0 is the overall even parity. Bit p >= 1 is Hamming
  position p, check bit k sits at position 2^k and covers every position with
  bit k set, and the data bits fill the other positions in ascending order.
  So 10 data bits give 15 code bits, 18 give 24 and 8 give 13, and the
  default calibration codeword (factor 256) is 0x2112. Odd parity with a
  syndrome inside the word flips that bit. Even parity with a nonzero
  syndrome, or a syndrome beyond the word, is uncorrectable.
- Scrub. Every bank of every LUT has its own scrubber, which reads one
  address at a time and writes back the corrected word when it finds a
  single-bit error. It runs in the active bank between lookups, in the
  shadow bank also while a commit is pending, and across the swap. A
  write-back only rewrites the word its read found, with the corrected code,
  so no lookup of either bank sees a changed value. A read and its
  write-back are one atomic pair, and window accesses to that bank wait until
  it completes, so a write-back never undoes a register write. An
  uncorrectable word is reported and never written back. The exact schedule
  is given below.
- Commit. Software writes the shadow bank through the windows, then writes
  an orbit number to LUT_COMMIT. The configuration group (all LUTs, SEED_THR,
  NTT_THR, EG_THR, JET_THR, SUM_THR, HT_THR, SUM_COEF, DITAU_THR, DITAU_WP,
  DITAU_DR2 and LINK_MASK) swaps banks at the release of the first BX 0
  that comes at least three cycles after the LUT_COMMIT handshake and whose
  orbit number is that number or later (modulo 2^32, within half the range).
  A LUT_COMMIT handshaken in R(m) - 2 or R(m) - 1 therefore cannot swap at
  the release of crossing m, although LUT_STATUS already shows it pending in
  R(m) - 1. Orbit numbers are local counts since the last lock, so two
  regions whose locks differ swap at different times for one number.
  The swap is a bit of the crossing tag, so every lookup and threshold of one
  crossing uses one bank. When crossing m is the first of the new bank,
  LUT_STATUS shows the new active bank from R(m) on. The commit is pending
  up to R(m) + 63 and no longer in R(m) + 64, so a shadow or LUT_COMMIT write
  handshaken in R(m) + 64 is taken. By then every crossing of the retiring
  bank has made its last configuration read, and the shadow bank holds the
  retired contents. The last configuration read of crossing n is that of the
  pair rule (DITAU_THR, DITAU_WP and DITAU_DR2) for its last neighbour tau,
  in cycle R(n) + 57 (R(n) + 53 in the reduced build), after the isolation
  and e/gamma decisions, the jet factors and HT_THR, so the retiring bank is
  read for the last time at R(m) + 47.

Scrub schedule
~~~~~~~~~~~~~~

Cycle 0 is the cycle that begins on the clock edge that releases the reset
inside the block. The init pass of a LUT writes address a (pile-up: nTT bin
a) in cycle a, in every replica of both banks, so it is over from cycle W.

.. list-table::
   :header-rows: 1

   * - LUT
     - W
     - W, reduced build
   * - calibration
     - 1,024
     - 256
   * - isolation
     - 2,048
     - 512
   * - pile-up
     - 8
     - 8
   * - shower shape
     - 2,048
     - 512
   * - H/E
     - 256
     - 64
   * - jet
     - 256
     - 64

LUT_STATUS.INIT_DONE is set when all six are over, from cycle 2,048 (512 in
the reduced build).

A scrub pair of a bank reads one address of every replica of that bank in
cycle t and writes back, in cycle t + 1, each replica whose word had a
single-bit error. A read in cycle t means the address is presented in cycle t
and sampled on the edge that ends it. The scrub address of each bank is 0
after reset, advances by one after every pair and wraps from the last address
to 0. Pile-up entries are taken in window-index order, entries 0 to 17 (0
to 3 in the reduced build) of bin 0, then bin 1, up to bin 7. Each physical
bank keeps its scrub address across a swap.

A bank starts a pair in cycle t when all of these hold:

- the LUT's init pass is over (t >= W),
- no lookup reads the bank in cycle t or t + 1 (every LUT but pile-up,
  which is held in flops and is scrubbed beside its lookups),
- the bank did not start a pair in cycle t - 1,
- no window access to the bank is issued in cycle t.

Lookups take fixed slots. Calibration, isolation, shower shape, H/E and jet
look up with every port in every slot of every released crossing, from the bank
of the crossing's tag, whether or not the slot holds a candidate and also for
crossings whose LUT ready bit is 0. Pile-up looks up once per crossing, and
only for crossings whose LUT ready bit is 1. Port p reads replica p.

.. list-table::
   :header-rows: 1

   * - LUT
     - Lookup cycles of crossing n
   * - calibration
     - R(n) + 29 + i, all RowKeep ports, for core row i (0 to 7, reduced 0 to
       3)
   * - isolation
     - R(n) + 43 + k, both ports, for k = 0 to 5 (reduced 0 to 1), port 0
       for rank k and port 1 for rank k + 6 (reduced k + 2)
   * - pile-up
     - R(n) + 13, all entries of the crossing's nTT bin
   * - shower shape and H/E
     - R(n) + 43 + k, both ports of both LUTs, for k = 0 to 5 (reduced 0 to
       1), port 0 for e/gamma rank k and port 1 for e/gamma rank k + 6
       (reduced k + 2)
   * - jet
     - R(n) + 43 + k, both ports, for k = 0 to 5 (reduced 0 to 1), port 0
       for jet rank k and port 1 for jet rank k + 6 (reduced k + 2)

While crossings are released back to back, the bank that the released
crossings look up therefore scrubs at fixed cycles of every crossing, and a
bank without lookups starts a pair every other cycle.

.. list-table::
   :header-rows: 1

   * - LUT
     - Pairs in the looked-up bank
     - Reduced build
   * - calibration
     - R(n) + 37
     - R(n) + 33, 35 and 37
   * - isolation
     - R(n) + 49 and 51
     - R(n) + 45, 47, 49 and 51
   * - pile-up
     - every other cycle
     - every other cycle
   * - shower shape, H/E and jet
     - R(n) + 49 and 51
     - R(n) + 45, 47, 49 and 51

Before the lock, after a relock and around the swap the same four
conditions apply with the lookups that are actually made. The phase of the
every-other-cycle pairs is set at cycle W and shifted by window accesses.
For example, when crossing n is the first of the new bank, crossings are
released back to back and no window access is made, the retiring bank of
the shower-shape, H/E and jet LUTs makes its last lookups at R(n) + 38 (reduced
R(n) + 34) and starts pairs at R(n) + 39, 41, 43 and so on (reduced R(n) +
35, 37 and so on). The new bank keeps its every-other-cycle phase, with no
pair at R(n) + 42 or later until its first looked-up crossing pairs at
R(n) + 49 (reduced R(n) + 45).

A window access reaches its LUT two cycles after its AXI handshake, or one
cycle after BVALID or RVALID of the window access ahead of it rises,
whichever is later. A write goes to the shadow bank. A read goes to the
shadow bank, or to the bank that LUT_STATUS shows active for the active-bank
windows. The LUT issues the access in the first cycle from its arrival in
which the bank has no lookup (every LUT but pile-up) and is not in the
second cycle of a scrub pair, whether or not that pair writes back. A pair
that would have started in the issue cycle waits. In a bank without lookups
it starts one cycle later. In the looked-up bank it takes the next cycle
that meets the four conditions, so a calibration window read issued at
R(n) + 37 drops that crossing's pair, and an isolation, shower-shape, H/E or
jet read issued at R(n) + 49 or 51 leaves one pair, at R(n) + 50 or 49.
BVALID rises two cycles after the issue of a write and RVALID three cycles
after the issue of a read. For example, a PU_SHADOW write handshaken in
cycle h with no other window access in flight is issued in h + 2, or in
h + 3 when h + 2 is the second cycle of a pair, and BVALID rises in h + 4 or
h + 5. A refused access is answered without being issued and has no effect
on the scrubber.

Error counting
~~~~~~~~~~~~~~

Every read that finds an error counts one event per word read:

- a calibration, isolation, shower-shape, H/E or jet lookup of a port whose
  slot holds a candidate (an e/gamma candidate for shower shape and H/E, a
  jet for the jet LUT), once its LUT's
  init pass is over (also for a crossing whose LUT ready bit is 0),
- a pile-up lookup, once for each of its entries with an error,
- a scrub read, once for each replica of the bank with an error.

So a single-bit upset is counted by every candidate lookup that reads it
before it is rewritten, plus once by the scrub read of the pair that
rewrites it. A pile-up lookup in the write-back cycle still sees the upset.
An uncorrectable word is counted by every candidate lookup of it and again by
every scrub read of it, pass after pass, until a window write replaces it.
Window reads and lookups of empty slots count nothing and capture nothing.

Let S(t) be the number of corrected events found by the reads of cycle t in
all six LUTs. Each field of LUT_ERR_COUNT is fed by a backlog b, 0 after
reset, that passes on at most one event per cycle:

- in cycle t + 3 the pending number is p = b + S(t),
- if p > 0, one event is passed on in that cycle and b becomes
  min(p - 1, 65,535), otherwise b stays 0,
- an event passed on in cycle c is added to the field on the edge that ends
  cycle c + 1, so a register read whose AR handshake is in cycle c + 2 or
  later sees it.

With an empty backlog, an event found by a read of cycle t is therefore
passed on in cycle t + 3 and seen by a read with its AR handshake in cycle
t + 5 or later. Every LUT has the same delay, so the events reach the
backlog in the order of their read cycles.

The uncorrectable field works the same way with the uncorrectable events. An
event found when the backlog already holds 65,535 events is lost. A write to
LUT_ERR_COUNT with its handshake in cycle c + 1 leaves the field at 1 if an
event was passed on in cycle c, and at 0 otherwise. The LUT sticky error is
set by every uncorrectable event passed on, in the same cycle as the count.

LUT_ERR_CAPTURE takes the first uncorrectable word found by the reads of
cycle t, in this order: calibration, isolation, pile-up, shower shape, H/E,
jet, and within a LUT the lookups in port order (pile-up: entry order), then the
scrub reads of bank 0 and of bank 1 in replica order. It is written on the
edge that ends cycle t + 4 without waiting for the backlog, and is kept only
when the register is empty or being cleared in that cycle. A read with its
AR handshake in cycle t + 5 or later sees it. Across cycles the earliest
read cycle wins, whatever the LUT. For example, an uncorrectable
calibration word read at R(n + 1) + 29 is captured ahead of a shower-shape
word read at R(n) + 43, because R(n + 1) + 29 is R(n) + 39 with crossings
back to back.

Register map
------------

The slave decodes address bits [17:0] and ignores the rest. Every register is
32 bits. Reserved bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00000
     - ID
     - RO
     - 0x44544155
     - ASCII "DTAU"
   * - 0x00004
     - CAPS
     - RO
     - build
     - [0] spy built, [1] pile-up built, [2] e/gamma built, [3] jets built,
       [4] energy sums built, [5] di-tau exchange built, [6] readout built,
       [7] link test built (2 to 7 are 1 in every build), [13:8] links,
       [20:16] grid rows, [29:24] grid columns
   * - 0x00008
     - CTRL
     - RW
     - 0
     - [0] RELOCK, write 1 to relock, reads 0
   * - 0x0000C
     - STATUS
     - RO
     - 0
     - [0] locked, [1] release timeline running
   * - 0x00010
     - ORBIT_LEN
     - RW
     - 3564
     - [11:0] crossings per orbit, used from the next lock (a write whose
       32-bit value is outside 16 to 4095 is refused)
   * - 0x00014
     - RELEASE_LAT
     - RW
     - 64
     - [9:0] L in cycles, used from the next lock
   * - 0x00018
     - SEED_THR
     - RW, shadowed
     - 0
     - [8:0] seed threshold
   * - 0x0001C
     - NTT_THR
     - RW, shadowed
     - 0
     - [8:0] nTT threshold
   * - 0x00020
     - LINK_MASK0
     - RW, shadowed
     - 0
     - [31:0] mask of links 31 to 0, bits of links not built kept as
       written and without effect
   * - 0x00024
     - LINK_MASK1
     - RW, shadowed
     - 0
     - [3:0] mask of links 35 to 32, kept as written and without effect in
       the reduced build
   * - 0x00028
     - ORBIT_COUNT
     - RO
     - 0
     - local orbit counter
   * - 0x00030
     - ERR_STICKY
     - W1C
     - 0
     - see below
   * - 0x00034
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per sticky bit
   * - 0x00038
     - LUT_STATUS
     - RO
     - 0
     - [0] init done, [1] commit pending, [2] active bank
   * - 0x0003C
     - LUT_COMMIT
     - RW
     - 0
     - orbit number of the swap, reads the last accepted value
   * - 0x00040
     - LUT_ERR_COUNT
     - RO, write clears
     - 0
     - [15:0] corrected errors, [31:16] uncorrectable errors, saturating
   * - 0x00044
     - LUT_ERR_CAPTURE
     - RO, write clears
     - 0
     - [31] valid, [30:29] LUT code bits [1:0], [28] bank, [27:26] replica,
       [25] LUT code bit [2], [10:0] address. LUT codes are 0 calibration,
       1 isolation, 2 pile-up, 3 shower shape, 4 H/E and 5 jet
   * - 0x00048
     - DROP_COUNT
     - RO, write clears
     - 0
     - [15:0] pre-sort overflow, [31:16] sort overflow, saturating sums
   * - 0x0004C
     - SPY_CTRL
     - RW
     - 0
     - [0] ARM, [1] PLAYBACK, [2] CAPTURE_DONE (RO), [3] BUSY (RO), see
       Spy and playback
   * - 0x00050
     - EG_THR
     - RW, shadowed
     - 0
     - [8:0] e/gamma tower threshold
   * - 0x00054
     - EG_DROP_COUNT
     - RO, write clears
     - 0
     - [15:0] e/gamma sort overflow, saturating sum
   * - 0x00058
     - JET_THR
     - RW, shadowed
     - 0
     - [8:0] jet seed threshold
   * - 0x0005C
     - JET_DROP_COUNT
     - RO, write clears
     - 0
     - [15:0] jet sort overflow, saturating sum
   * - 0x00060
     - SUM_THR
     - RW, shadowed
     - 0
     - [8:0] tower threshold of the tower sums
   * - 0x00064
     - HT_THR
     - RW, shadowed
     - 0
     - [12:0] calibrated jet ET threshold of the jet sums
   * - 0x00068
     - REGION_ID
     - RW
     - 0
     - [5:0] region ID sent in every output header
   * - 0x0006C
     - EXCH_ID
     - RW
     - 0
     - [5:0] expected region ID of the region below, [13:8] of the region
       above
   * - 0x00070
     - EXCH_MASK
     - RW
     - 0
     - [3:0] exchange lanes left unused, bit l for lane l
   * - 0x00074
     - DITAU_THR
     - RW, shadowed
     - 0
     - [11:0] calibrated ET threshold of both legs
   * - 0x00078
     - DITAU_WP
     - RW, shadowed
     - 0
     - [1:0] working point of the leading leg, [3:2] of the sub-leading leg
       (bit 0 loose, bit 1 tight required)
   * - 0x0007C
     - DITAU_DR2
     - RW, shadowed
     - 0x03FF0000
     - [9:0] DR2 min, [25:16] DR2 max
   * - 0x00080 + 4i
     - SUM_COEF[i]
     - RW, shadowed
     - 0
     - [15:0] C(i), [31:16] S(i) of core row i, signed with 14 fraction
       bits (i below 8, 4 in the reduced build)
   * - 0x000A0
     - READOUT_CTRL
     - RW
     - see fields
     - [0] ENABLE (reset 0), [13:4] L1A_LAT in crossings (reset 20), [21:16]
       BUSY_ON (reset Fp - K), [29:24] BUSY_OFF (reset Fp / 4), see Readout.
       A write is refused when L1A_LAT is below 6 or above D + 107, BUSY_ON
       is 0 or above Fp - K, or BUSY_OFF is 0 or above BUSY_ON
   * - 0x000A4
     - READOUT_STATUS
     - RO, write clears the marks
     - 0xC0000000
     - [5:0] payload occupancy P, [13:8] descriptor occupancy Q, [21:16]
       highest P, [29:24] highest Q, [30] ``busy_o``, [31] not synchronised
   * - 0x000A8
     - READOUT_EVENT
     - RO
     - 0
     - [23:0] event number of the next L1A, [31] pending gap bit
   * - 0x000AC
     - READOUT_L1A_COUNT
     - RO, write clears
     - 0
     - [15:0] L1As, [31:16] fragments sent, saturating
   * - 0x000B0
     - READOUT_LOSS_COUNT
     - RO, write clears
     - 0
     - [15:0] truncated fragments, [31:16] lost L1As, saturating
   * - 0x000B4
     - READOUT_SKIP_COUNT
     - RO, write clears
     - 0
     - [15:0] fragments without data (truncated ones not included), [31:16]
       skipped L1As, saturating
   * - 0x000B8
     - READOUT_ECC_COUNT
     - RO, write clears
     - 0
     - [15:0] corrected pairs, [31:16] uncorrectable pairs, saturating
   * - 0x000C0
     - LINK_TEST0
     - RW
     - 0
     - [31:0] input lanes 0 to 31 under test (see Link test), bits of lanes
       not built read zero
   * - 0x000C4
     - LINK_TEST1
     - RW
     - 0
     - [3:0] input lanes 32 to 35 under test, bits of lanes not built read
       zero
   * - 0x000C8
     - EXCH_TEST
     - RW
     - 0
     - [3:0] exchange lanes under test
   * - 0x000CC
     - OUT_TEST
     - RW
     - 0
     - [7:0] output links under test
   * - 0x000D0
     - OUT_TEST_INJECT
     - WO, reads 0
     - 0
     - [7:0] output links whose next pattern word gets one flipped bit
   * - 0x00100 + 4k
     - LINK_STATUS[k]
     - RO, write clears
     - 0
     - [1:0] state (0 DOWN, 1 ALIGNING, 2 UP), [2] out of window, [11:4] CRC
       errors, [19:12] BX mismatches, [27:20] framing errors, [31:28] ID
       errors, all counts saturating
   * - 0x00200 + 8l
     - EXCH_STATUS[l]
     - RO, write clears
     - 0
     - [1:0] state of exchange lane l (0 DOWN, 1 ALIGNING, 2 UP), [6:4]
       class code of the last frame judged, [15:8] CRC errors, [23:16]
       framing errors, [31:24] window errors, counts saturating
   * - 0x00204 + 8l
     - EXCH_COUNT[l]
     - RO, write clears
     - 0
     - [7:0] ID errors, [15:8] BX mismatches, [23:16] playback frames,
       [31:24] bank frames of exchange lane l, counts saturating
   * - 0x00400 + 16k + 4w
     - PRBS_STATUS[k][w]
     - RO, write clears
     - 0
     - checker of input lane k (see Link test, Counts): w = 0 STATE, [1:0]
       state, [15:8] lock losses N; w = 1 ERRORS, E; w = 2 WORDS_LO, W
       [31:0]; w = 3 WORDS_HI, [15:0] the holding register
   * - 0x00800 + 16l + 4w
     - EXCH_PRBS_STATUS[l][w]
     - RO, write clears
     - 0
     - checker of exchange lane l, same four words
   * - 0x01000 + 4a
     - CAL_SHADOW[a]
     - RW, shadowed
     - 256 after init
     - [9:0] calibration factor
   * - 0x02000 + 4a
     - ISO_SHADOW[a]
     - RW, shadowed
     - 0 after init
     - [17:9] tight, [8:0] loose threshold
   * - 0x04000 + 4(32b + i)
     - PU_SHADOW[b][i]
     - RW, shadowed
     - 0 after init
     - [7:0] pile-up value of nTT bin b and \|ieta\| bin i
   * - 0x05000, 0x06000, 0x08000
     - CAL_ACTIVE, ISO_ACTIVE, PU_ACTIVE
     - RO
     - 
     - active-bank copies of the three windows above
   * - 0x0A000 + 4a
     - EG_SHAPE_SHADOW[a]
     - RW, shadowed
     - 0 after init
     - [31:0] shower-shape decisions of word a
   * - 0x0C000 + 4a
     - EG_SHAPE_ACTIVE[a]
     - RO
     - 
     - active-bank copy of EG_SHAPE_SHADOW
   * - 0x0E000 + 4a
     - EG_HOE_SHADOW[a]
     - RW, shadowed
     - 0 after init
     - [15:0] H/E decisions of word a
   * - 0x0F000 + 4a
     - EG_HOE_ACTIVE[a]
     - RO
     - 
     - active-bank copy of EG_HOE_SHADOW
   * - 0x10000 + 4a
     - JET_SHADOW[a]
     - RW, shadowed
     - 0x40100 after init
     - [9:0] factor of even compressed jet ET, [19:10] factor of odd
       compressed jet ET, of word a
   * - 0x11000 + 4a
     - JET_ACTIVE[a]
     - RO
     - 
     - active-bank copy of JET_SHADOW
   * - 0x20000 + 4(512x + 8k + w)
     - SPY[x][k][w]
     - RW
     - 
     - payload word w + 1 of link k in crossing x (0 to 63); words 288 and
       289 of each crossing hold its link validity [31:0] and [35:32]

Sticky error bits, in ERR_STICKY and IRQ_ENABLE:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - misplaced or missing ``bc0_i``
   * - 1
     - CRC error on a counted frame of an unmasked link
   * - 2
     - framing error on a counted frame of an unmasked link
   * - 3
     - link ID error on a counted frame of an unmasked link
   * - 4
     - BX mismatch on a counted frame of an unmasked link
   * - 5
     - an unmasked link out of the deskew window at BX 0
   * - 6
     - an unmasked lane leaving UP for DOWN (not by relock)
   * - 7
     - uncorrectable error in any of the six LUTs
   * - 8
     - pre-sort, sort, e/gamma sort or jet sort overflow in a crossing
   * - 9
     - CRC error on a counted exchange frame of an unmasked lane
   * - 10
     - framing error on a counted exchange frame of an unmasked lane
   * - 11
     - ID error on a counted exchange frame of an unmasked lane
   * - 12
     - BX mismatch on a counted exchange frame of an unmasked lane
   * - 13
     - window error on a counted exchange frame of an unmasked lane
   * - 14
     - an unmasked exchange lane leaving UP for DOWN (not by relock)
   * - 15
     - a counted playback or bank frame of an unmasked exchange lane
   * - 16
     - a lost L1A
   * - 17
     - ``l1a_i`` or ``ecr_i`` while locked in a phase other than 0
   * - 18
     - an uncorrectable pair in a readout fragment

Crossing n's overflow is added to DROP_COUNT, EG_DROP_COUNT and
JET_DROP_COUNT, and sets bit 8, on the edge that ends R(n) + 42, so a read
with its AR handshake in R(n) + 43 or later sees it. Bit 0 is set on the
edge that ends the cycle after a misplaced ``bc0_i``, or after a BX 0 phase
0 cycle without one, and bit 17 on the edge that ends cycle c + 1 of a
strobe in cycle c, as the readout counts. ``irq_o`` is high in cycle t + 1
when a sticky bit and its enable are both set in cycle t.

Access rules
~~~~~~~~~~~~

- Handshakes. The slave has one write and one read in flight. It takes AW
  and W together, in one cycle, and answers on B. It takes AR and answers on
  R. A new write is taken only after the previous B handshake, and a new read
  only after the previous R handshake. B and R wait for ready for as long as
  the master holds it low.
- Ready. Let t be the first cycle in which AWVALID and WVALID are both high,
  that is later than the cycle of the previous B handshake and later than
  the second rising edge of ``clk_i`` after ``rst_ni`` rises. AWREADY and
  WREADY are high together in cycle t + 1 and in no other cycle, so the
  write is taken in cycle t + 1. ARREADY follows the same rule with ARVALID
  and the previous R handshake. For example, a read whose ARVALID rises in
  the cycle after an R handshake is taken one cycle later. Register and
  window accesses have the same ready cycle, and only the response of a
  window access waits for the RAM port. The read ready does not depend on
  the write channel, nor the write ready on the read channel.
- Responses. SLVERR is returned, and nothing changes, for: an unmapped
  address, a write to a read-only register (RO, except the write-clears
  registers), a write with WSTRB other than 0xF, an ORBIT_LEN value outside
  its range, a window or register of an option that is not built, a write to
  a shadowed register or window while a commit is pending, a write to
  LUT_COMMIT while a commit is pending, a READOUT_CTRL value outside its
  range, a spy window access that arrives while
  SPY_CTRL.BUSY is 1, a write to SPY_CTRL that has ARM or PLAYBACK 1 while
  the other is 1 or written as 1, and a window read that meets an
  uncorrectable word (the data is then 0). A link beyond NumLinks, a LUT
  address beyond the build's LUT size and any address with bits [1:0] not
  zero are unmapped. So is a PRBS status window of a lane beyond NumLinks.
- Waits. Window accesses may hold their response for a bounded number of
  cycles while the RAM port is busy (at most 64 cycles once init is done).
- Timing. A register write takes effect on the clock edge that ends its
  AW/W handshake, and a read returns the value held in the cycle of its AR
  handshake (CTRL.RELOCK and SPY_CTRL differ, see Local timing and Spy and
  playback). So a read and a write taken in the same cycle on one register
  return the old value. A register access, not a window, has its B or R
  response in the cycle after its handshake.
- Shadowed registers. A write goes to the shadow bank and a read returns the
  shadow bank. Crossings use the bank named by their tag.
- Sticky bits. A write of 1 clears a bit. A hardware set in the same cycle
  wins, so the bit stays set.
- Counters. A write clears. An increment in the same cycle wins over the
  clear, so the counter holds the increment of that cycle (1 for an event
  counter, the crossing's overflow for DROP_COUNT, EG_DROP_COUNT and
  JET_DROP_COUNT).
- LUT windows. A window write updates every replica of the shadow bank. A
  window read returns the corrected word of replica 0. Scrub pairs and window
  accesses to one replica never overlap. A shadow write made while a commit is
  pending is refused, so it can never be split by the swap. The four e/gamma
  windows follow the same rules as the other LUT windows. Shower-shape word a
  is mapped for a below 2,048 (512 in the reduced build) and H/E word a below
  256 (64), and H/E window bits [31:16] read as zero and ignore writes.
  The two jet windows follow the same rules. Jet word a is mapped for a
  below 256 (64 in the reduced build), and bits [31:20] read as zero and
  ignore writes.
- Sum coefficients. SUM_COEF[i] is mapped for i below the number of core
  rows. Every bit is used, so a read returns the last value written.
- Relock. A write of 1 to CTRL.RELOCK while unlocked restarts the wait for
  ``bc0_i`` and puts every lane and exchange lane DOWN with its good-frame
  and bad-frame counts at zero. While locked it acts as given in Local
  timing. For example, with the lock in cycle t0 and the write handshaken in
  t0 + 2, STATUS.locked still reads 1 in t0 + 3 and ``busy_o`` rises in
  t0 + 5.
- Link status. A write to LINK_STATUS[k] clears its counts. The state and
  the out-of-window flag are not changed.
- Exchange status. A write to EXCH_STATUS[l] or EXCH_COUNT[l] clears the
  counts of that register. The state and the last class are not changed.
  The lane state after crossing n is seen by a read with its AR handshake in
  R(n) + 59 or later. The counts and the last class move on the edge that
  ends R(n) + 59, so a read with its AR handshake in R(n) + 60 or later sees
  them. The counts do not depend on the exchange mask. The mask in the tag
  of a frame's crossing keeps that frame from sticky bits 9 to 15, besides
  leaving the lane unused (see Exchange lane state).
- Region and exchange registers. REGION_ID, EXCH_ID and EXCH_MASK are not
  shadowed. REGION_ID and EXCH_MASK are sampled into the crossing tag (see
  Local timing) and EXCH_ID is read by the header check (see Exchange
  frames).
- Readout registers. L1A_LAT is used from the next lock, and ENABLE,
  BUSY_ON and BUSY_OFF at once. The L1A, truncated, lost, no-data and
  skipped counts, READOUT_EVENT and the not-synchronised flag move on the
  edge that ends cycle c + 1 of their L1A or ECR, and the fragments sent on
  the edge that ends the cycle after the handshake of a fragment's last
  word. The error counts and sticky bit 18 of a fragment have moved by the
  edge that ends the handshake of its trailer word. A write to
  READOUT_STATUS sets each high-water mark to its occupancy after the edge
  that ends the cycle after the write's handshake. Until that edge the
  marks still rise with the occupancies.
- Link test registers. LINK_TEST0, LINK_TEST1, EXCH_TEST and OUT_TEST are
  not shadowed and act as Link test states. A write to a PRBS status word
  clears the counts of its checker, not its state, by the counter rule of
  Link test, Counts.
- Spy. A spy window access is refused when SPY_CTRL.BUSY is 1 in its
  arrival cycle (see Spy and playback), so no access waits for a capture or
  a playback to end. SPY_CTRL itself is always served.

Spy and playback
----------------

In builds that have it (full and reduced) a RAM of 64 crossings sits between
the release and the grid. It holds, for every crossing, the eight payload
words of every link and the link validity. Capture fills it from the released
crossings, and playback feeds its contents to the grid in place of the
released ones. Link states, counters, sticky errors and the BX check keep
following the real links in both modes. Neither mode moves the latency or the
schedule.

SPY_CTRL has four fields:

.. list-table::
   :header-rows: 1

   * - Bit
     - Field
     - Meaning
   * - 0
     - ARM
     - capture armed or running
   * - 1
     - PLAYBACK
     - playback on
   * - 2
     - CAPTURE_DONE
     - read only, set when a capture has stored its 64th crossing
   * - 3
     - BUSY
     - read only, ARM or PLAYBACK is 1, or a crossing is still being captured
       or played back

SPY_CTRL is reached through the window path of the register block, so its
timing differs from the other registers. A SPY_CTRL access or a spy window
access arrives at the spy in the cycle in which a LUT window access would
reach its LUT (see Protected LUTs, Scrub schedule), and a read taken in the
same cycle as a write goes first. A SPY_CTRL write takes effect on the edge
that ends its arrival cycle and a read returns the value held in that cycle.
Bits [31:4] read as zero, and writes to them and to CAPTURE_DONE and BUSY
are ignored.

We decide per crossing, in its release cycle R, whether it is captured,
played back or passed as it is. The choice holds for the whole crossing, so a
crossing is never split between modes:

- Capture. A write of ARM = 1 while ARM is 0 clears CAPTURE_DONE and arms a
  capture. The first crossing whose release cycle comes after the write is
  stored as RAM crossing 0, and the next 63 as crossings 1 to 63. The words
  are stored as released, whatever the frame class, and the validity is the
  tower validity of each link (see Link state machine). On the edge that ends
  cycle R + 10 of crossing 63, CAPTURE_DONE is set and ARM is cleared.
  Crossings are counted across a relock. A capture armed before lock waits
  for the first release.
- Cancel. A write of ARM = 0 while ARM is 1 cancels the capture. Crossings
  already started are stored whole, CAPTURE_DONE stays 0 and the rest of the
  RAM keeps its old contents. A write that takes effect on the edge that
  ends R + 10 of crossing 63 is judged against ARM and PLAYBACK as held
  before that edge, so a cancel there leaves the capture complete with
  CAPTURE_DONE set, and PLAYBACK = 1 is refused.
- Playback. A write of PLAYBACK = 1 while PLAYBACK is 0 starts playback. The
  first crossing whose release cycle comes after the write is crossing x = 0,
  and crossing x takes the payload and validity of RAM crossing x mod 64.
  Crossings are counted across a relock. A write of PLAYBACK = 0 ends
  playback, and a crossing released before that write is still played back
  whole.
- Refused writes. A write that has ARM and PLAYBACK both 1, has ARM 1 while
  PLAYBACK is 1, or has PLAYBACK 1 while ARM is 1 gets SLVERR and changes
  nothing. Capture and playback therefore never run together. A write of 1 to a bit
  that is already 1 changes nothing, so it neither restarts a capture nor
  resets the playback count.
- BUSY. BUSY is 1 while ARM or PLAYBACK is 1, and after both are 0 until
  cycle R + 10 of the last crossing captured or played back. A spy window
  access is refused when BUSY is 1 in its arrival cycle.
- Reset. A reset clears ARM, PLAYBACK, CAPTURE_DONE and BUSY and ends any
  capture or playback. The RAM contents are unknown after power-up. The slot
  (RAM crossing) of a crossing released in the ten cycles before the reset
  asserts, or in the cycle it asserts, may be left partly written, and every
  other slot keeps its contents. A window write that has had no response
  when the reset asserts either stores its word whole or leaves it as it
  was, and the rest of its row is kept. The first access after reset is
  served normally.

A replayed crossing enters the grid with the stored payload, and its tower
validity is the stored validity bit of each link, with no link mask applied
again. Its tag has the playback bit set, which every output header shows
in bit [31], and no exchange lane is used in it, because the exchange inputs
belong to the live crossing. nTT, the tower-valid mask and the invalid-link count of the output
frames follow the replayed validity.

The SPY window holds word 512x + 8k + w at byte address 0x20000 +
4(512x + 8k + w):

.. list-table::
   :header-rows: 1

   * - Word within crossing x
     - Content
   * - 8k + w, k below NumLinks, w = 0 to 7
     - payload word w + 1 of link k, all 32 bits
   * - 288
     - validity of links 31 to 0, bit k for link k (links 3 to 0 in the
       reduced build, other bits zero)
   * - 289
     - validity of links 35 to 32 in [3:0] (zero in the reduced build), other
       bits zero

Every other word of a crossing is unmapped. Bits that read as zero ignore
writes. A window write of one word leaves every other word unchanged.

Readout
-------

On every level-1 accept (L1A) the block sends a fragment on the DAQ port
that holds words 0 to 8 of the eight output frames of the accepted crossing,
as the framers formed them. They are the words that left on ``link_tx_o``,
except on a link under test (see Link test), whose frames are recorded all
the same. A latency buffer keeps the frames of
the last D crossings, a derandomizer queues the fragments, and ``busy_o``
throttles the timing system before anything is lost. The readout never
stalls the trigger path and never moves a trigger output, so every output
frame and its latency are the same as without it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Symbol
     - full and min
     - reduced
   * - crossings held by the latency buffer
     - D
     - 512
     - 16
   * - fragments with data held by the derandomizer
     - Fp
     - 16
     - 4
   * - fragments queued in all (descriptors)
     - Fd
     - 32
     - 8
   * - L1As the timing system may still send after busy rises
     - K
     - 8
     - 2
   * - readout latency, L1A to fragment word 0
     - F
     - 24 cycles
     - 24 cycles

Strobes
~~~~~~~

``l1a_i`` and ``ecr_i`` are one-cycle strobes from the timing system. The
timing unit is locked in cycle c when STATUS.locked read in cycle c would be
1, so the lock cycle t0 itself is not locked and cycle t0 + 10m is for every
m > 0 until the lock drops.

- While locked, a strobe counts only in phase 0 of a local BX, that is in a
  cycle t0 + 10m. A strobe of either kind in any other phase is ignored and
  sets sticky bit 17.
- While unlocked there is no phase. Every ``l1a_i`` strobe is an L1A whose
  fragment has no data, and every ``ecr_i`` strobe is an ECR.
- Strobes are ignored while reset is asserted and until it has been released
  inside, and are taken from the first cycle after that.

The event number E is 24 bits. Every L1A takes E as its event number and E
then increments modulo 2^24, whatever happens to the L1A (queued, lost or
skipped), so the DAQ can count the L1As it missed. An ECR sets E to 0 and
clears the not-synchronised flag, which reset sets. When an ECR and an L1A
count in the same cycle, the ECR applies first, so that L1A has event number
0 and no not-synchronised flag. An ECR changes nothing else.

Accepted crossing
~~~~~~~~~~~~~~~~~

An L1A counted in cycle t0 + 10m of a lock (local crossing m) accepts
crossing n = m - A of that lock, where A is READOUT_CTRL.L1A_LAT sampled in
the lock cycle, like ORBIT_LEN and RELEASE_LAT. Its BX and orbit are those of
the crossing tag, n mod OL and the number of BX wraps since lock. For n < 0,
and for every L1A while unlocked, both are 0.

Let L be the release latency in use (RELEASE_LAT, or 1 when it is 0) and
q = floor((L + 1) / 10). Crossing n is recorded for the L1A when

- n >= 0, and
- 6 + q <= A <= D + 5 + q.

The bounds come from the buffer schedule. Word 8 of link 7 of crossing n
leaves at R(n) + 62, and the buffer writes pair p of every link of crossing
n at R(n) + 55 + 2p (p below 4) and at R(n) + 62 (p = 4). The reads of an
L1A take rows 0 to 4 in cycles R(k) + 53, 54, 56, 58 and 60 of the first
crossing k with R(k) + 53 at or after cycle c + 2, which is k = m - 5 - q,
so they never meet a write. Crossing n is complete
before them when n <= k - 1, and crossing n + D overwrites each row after
it is read when n >= k - D. With RELEASE_LAT at its reset value of 64, A runs
from 12 to 523 (12 to 27 in the reduced build). For any other A, for n < 0
and while unlocked, the fragment has no data. An L1A never reads a crossing
that is not complete or has been overwritten.

Decision
~~~~~~~~

An L1A in cycle c is decided with the register values and occupancies held
in cycle c + 1, so a register write whose handshake is in cycle c or earlier
applies to it. In this order:

#. READOUT_CTRL.ENABLE is 0. The L1A is skipped. Nothing is queued, it
   counts in SKIPPED, and the pending gap bit is set.
#. The descriptor occupancy Q is Fd. The L1A is lost. It counts in LOST,
   sets sticky bit 16 and the pending gap bit.
#. Otherwise a fragment is queued. Its gap flag is the pending gap bit, which
   then clears. It has no data when its crossing is not recorded (NO_DATA
   count). A recorded crossing with the payload occupancy P equal to Fp
   gives a truncated fragment, header only (TRUNCATED count). Any other
   fragment carries the crossing's data.

Every L1A counts in L1As. The pending gap bit survives ECR and is cleared
only by reset and by the next fragment queued.

P counts the queued fragments with data, and Q all queued fragments. A
fragment is queued until the handshake of its last word. Both change on the
edge that ends cycle c + 1 of a queued L1A (Q + 1, and P + 1 for data) and
on the edge that ends the handshake cycle of a fragment's last word (Q - 1,
and P - 1 for data). So a fragment that ends in cycle c + 1 does not make
room for an L1A in cycle c.

Busy
~~~~

``busy_o`` comes from a flop. A hold flag H, 0 after reset, follows the
occupancies with hysteresis on P:

- H is set for cycle t + 1 when P >= BUSY_ON or Q >= Fd - K in cycle t,
- H is cleared for cycle t + 1 when P < BUSY_OFF and Q < Fd - K in cycle t,
- otherwise H keeps its value.

``busy_o`` is high in cycle t + 1 when the timing unit is unlocked in cycle
t, or when H is set for cycle t + 1. It does not depend on
READOUT_CTRL.ENABLE: with ENABLE clear and fragments still queued,
``busy_o`` keeps following the occupancies, and with nothing queued H
clears by the rules above. It is high while reset is asserted and until it
has been released inside. So an L1A in cycle c that brings P to BUSY_ON
raises ``busy_o`` in cycle c + 3.

The timing system's reaction rule: when ``busy_o`` rises in cycle b, it
sends no L1A in cycle b + 10K or later while ``busy_o`` stays high, so at
most K more L1As follow (80 cycles in the full and min builds, 20 in the
reduced build). With BUSY_ON at most Fp - K, as the register enforces, a
timing system that keeps this rule never meets a truncated or lost L1A,
whatever software writes to READOUT_CTRL (ENABLE, BUSY_ON and BUSY_OFF) and
whenever it writes it.

Fragment
~~~~~~~~

A fragment with data has 77 words, and one without (no data or truncated) has
5.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header
   * - 1
     - event number in [23:0], other bits zero
   * - 2
     - orbit number of the accepted crossing
   * - 3 + 16p + 2k + h
     - word 2p + h of link k, for p = 0 to 3, k = 0 to 7, h = 0 or 1
   * - 67 + k
     - word 8 of link k
   * - 75 (3 without data)
     - trailer: [15:0] number of words in the fragment (77 or 5), [16] at
       least one pair corrected, [17] at least one pair uncorrectable,
       [31:24] output test bits of the crossing (zero without data), other
       bits zero
   * - 76 (4 without data)
     - CRC-32 of every earlier word of the fragment, same code as the links

Header:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [11:0]
     - BX number of the accepted crossing
   * - [12]
     - no data
   * - [13]
     - truncated
   * - [14]
     - gap: lost or skipped L1As came before this one
   * - [15]
     - not synchronised: no ECR since reset
   * - [21:16]
     - REGION_ID held in cycle c + 1
   * - [23:22]
     - zero
   * - [31:24]
     - fragment marker 0xA5

Word 2p and word 2p + 1 of one link are stored as one pair, with 64 data
bits (word 2p in [31:0], word 2p + 1 in [63:32]) protected by the SECDED
code of the Protected LUTs (72 bits). The pair of word 8 holds word 8 in
[31:0] and zero in [63:32], except that the pair of word 8 of link 0
holds the crossing's output test bits in [39:32]. Bit i of them is 1 when
at least one of words 0 to 8 of link i of that crossing did not leave the
pins as the framer formed it, because the link sent a pattern word or
``valid`` low in its cycle (see Link test). They travel in the trailer
because that pair is decoded after the header has left. The readout decodes every pair of a fragment
once, on its way to the port. A single-bit error is corrected and sent
corrected, and an uncorrectable pair is sent with its stored data bits. Each
pair with an error counts once in READOUT_ECC_COUNT, and an uncorrectable one
sets sticky bit 18. Because a pair is decoded only as it leaves, the error
flags are in the trailer, not in the header.

Storage
~~~~~~~

Backdoor tests need the layout of the two RAMs. Each RAM word is a row of 576
bits, with the pair of link k in bits [72k + 71:72k].

- The latency buffer keeps pair p of crossing n at address p x D + (n mod
  D), crossings counted from the lock.
- The derandomizer keeps pair p of a fragment with data at address
  p x Fp + s. Fragments with data take payload slots s = 0, 1, ... in turn,
  from 0 after reset, modulo Fp.

Port
~~~~

``daq_tx_o`` carries ``data`` (32 bits), ``valid``, ``sof`` on word 0 and
``eof`` on the last word of a fragment. A word moves in a cycle with
``valid`` and ``daq_ready_i`` both high. While ``valid`` is high and
``daq_ready_i`` low, ``data``, ``sof`` and ``eof`` hold. Once word 0 is on
the port, ``valid`` stays high until the handshake of the last word, so a
fragment has no gap while ``daq_ready_i`` stays high. Fragments leave in the
order of their L1As.

Word 0 of a fragment is on the port (``valid`` high) in the first cycle that
is at or after c + F and after the handshake of the last word of the fragment
before it, where c is the cycle of its L1A. So with nothing queued and the
DAQ ready, word 0 leaves F = 24 cycles after the L1A. A fragment with data
then holds the port for 77 cycles, so with ``daq_ready_i`` always high an L1A
every eight crossings is sustained, every fragment leaves 24 cycles after
its L1A, and nothing is truncated or lost. Each L1A is queued 19 cycles
before the fragment ahead of it ends, so P reaches 2 for those cycles. That
keeps ``busy_o`` low with the BUSY_ON reset value of the full and min builds
(8), and raises it for those cycles with that of the reduced build (2).

State, reset, relock and the enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Reset
     - Relock
     - ENABLE cleared
   * - queued fragments, P, Q, payload slot
     - emptied, 0
     - kept and sent
     - kept and sent
   * - ``daq_tx_o`` valid, ``busy_o``
     - low, high
     - fragments continue, busy high while unlocked
     - fragments continue, busy follows the occupancies and the lock
   * - event number, not-synchronised flag
     - 0, set
     - kept
     - kept, L1As still counted
   * - pending gap bit
     - clear
     - kept
     - set by every skipped L1A
   * - recorded crossings
     - none until written after the next lock
     - none until written after the next lock
     - kept
   * - counters, high-water marks, READOUT_CTRL
     - 0, 0, reset values
     - kept
     - kept
   * - RAM contents
     - unknown, never read before they are written again
     - kept
     - kept

A change of READOUT_CTRL.ENABLE takes effect for the next L1A decided after
the write, so an enable never acts in the middle of an L1A.

Link test
---------

Every input lane, every exchange lane and every output link can carry a
PRBS-31 test pattern instead of frames, so that a link can be commissioned
and its bit error rate measured while the trigger runs on the others. An
input or exchange lane under test feeds a checker and is taken out of the
trigger. An output link under test sends the pattern instead of its frames,
while the readout keeps recording the frames that the framer formed.

Pattern
~~~~~~~

The pattern is the bit sequence b(0), b(1), ... with

    b(i) = b(i - 28) XOR b(i - 31)   for i >= 31

(the PRBS-31 polynomial x^31 + x^28 + 1). Word j of the pattern holds
b(32j + i) in data bit i, so bit 0 is the earliest bit of a word. A
generator starts after reset from b(0) to b(30) all 1, so word 0 is
0x7FFFFFFF and word 1 is 0x38000000. Bits 31 to 1 of any pattern word are 31
consecutive bits of the sequence, which fix every later word. A state of 31
zero bits is the lock-up state of the recurrence: it predicts only zeros.

Output links
~~~~~~~~~~~~

Output link i is under test while bit i of OUT_TEST is 1. Each link has its
own generator, which advances by one word in every cycle that the link sends
a pattern word and holds otherwise.

- Set. With the OUT_TEST write's handshake in cycle w, the link carries
  pattern words from cycle w + 2 on, with ``valid`` high and ``sof`` low in
  every cycle, whether the timing unit is locked or not. A frame in progress
  is cut off.
- Clear. With the handshake in cycle w, the link carries ``valid`` low from
  cycle w + 2 until the first cycle at or after w + 2 in which it would carry
  word 0 of a frame, and frames from that cycle on. A receiver therefore
  never sees part of a frame after the pattern.
- Inject. A write to OUT_TEST_INJECT with its handshake in cycle w flips data
  bit 0 of the word on ``link_tx_o[i]`` in cycle w + 2, for every i whose bit
  is 1 in the written value and whose link carries a pattern word in that
  cycle. The generator is not disturbed, so a far-end checker counts exactly
  one error per flipped word. Other links ignore the write.

The frames, their words and their latency are unchanged on every link not
under test. The readout records the words that the framers formed, whatever
OUT_TEST is (see Readout, Fragment).

Checkers
~~~~~~~~

There is one checker per input lane and one per exchange lane. Input lane k
is under test while bit k of LINK_TEST0 or LINK_TEST1 is 1, and exchange
lane l while bit l of EXCH_TEST is 1. A checker examines the word that its
lane's input register holds in cycle u, which was on the pins in cycle
u - 1, when the test bit is 1 in cycle u and ``valid`` was high. Words with
``valid`` low are skipped and change nothing. With the test bit 0 the
checker is OFF, and it forgets any state and run.

A checker is in one of three states:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - OFF
     - 0
     - the lane is not under test
   * - SEARCH
     - 1
     - looking for the pattern
   * - LOCKED
     - 2
     - running its own generator and counting errors

An examined word in SEARCH is compared with the word predicted from the
checker's loaded state, if it has one. A match adds one to the run. Any
other word reloads the state from its bits 31 to 1 and sets the run to 0, or,
when those 31 bits are all zero, leaves the checker with no state. The
eighth match in a row locks the checker. A constant word (all zero, all one
or any other) never matches its prediction, so a constant input never
locks, and neither does a stream of empty frames.

An examined word in LOCKED is compared with the checker's own next pattern
word, and the checker then advances its generator by one word whatever it
received, so one flipped bit on the line counts exactly one bit error. A
word with at least one bit in error is an errored word. Sixteen errored
words in a row lose the lock: the checker returns to SEARCH with no state
and adds one to its lock-loss count. A shorter burst is counted in full.
Clearing the test bit from LOCKED is not a lock loss.

The state of a word examined in cycle u is seen by a STATUS read with its AR
handshake in cycle u + 1 or later. After a LINK_TEST or EXCH_TEST write
handshaken in cycle w, a STATUS read with its AR handshake in w + 1 still
shows the state from before the write. From w + 2 on it shows OFF for a bit
that the write cleared, or SEARCH for a bit that it set.

Counts
~~~~~~

Each checker has a 32-bit bit error count E, a 48-bit word count W and an
8-bit lock-loss count N, all saturating, and all 0 after reset.

- Fate. The fate of a word is decided when it is examined. A word examined
  in LOCKED (test bit 1 in that cycle) is counted in full: W grows by 1 and
  E by the number of its bits in error, even if the test bit is cleared
  after the compare.
- Delay. A word examined in cycle u is added to E and W on the edge that
  ends cycle u + 2, so a read with its AR handshake in cycle u + 3 or later
  sees it. A lock loss found in cycle u is added to N on the edge that ends
  cycle u.
- Clear. A write to any of the four words of a checker's status window, with
  its handshake in cycle c, clears E, W and N on the edge that ends cycle c.
  The words examined in cycles c - 1 and c are dropped and never counted.
  An add on that same edge wins over the clear, so the count then holds that
  add alone (all the bits of that word, not 1). Words examined in cycle
  c + 1 and later are counted. A lock loss in cycle c leaves N at 1.
- Hold. The counts only move while words are examined under test, so they
  hold when the test bit is cleared. A measurement is: set the test bit,
  wait, clear the bit, read.
- High word. Each checker has a 16-bit holding register, 0 after reset. A
  read of WORDS_LO returns W [31:0] and loads W [47:32], as held in the
  same cycle, into the holding register. A read of WORDS_HI returns the
  holding register. So WORDS_LO followed by WORDS_HI reads one consistent
  value of a running count. A clear does not change the holding register.

Lanes under test
~~~~~~~~~~~~~~~~

A lane under test is out of the trigger, exactly as a dropped link.

- Errors. A lane counts and flags a frame in the cycle in which it judges
  it (an input lane at the release start for the window and at the tenth
  released word for the class, an exchange lane at R(n) + 58). When the
  test bit is 1 in that cycle, the lane moves none of its counters
  (LINK_STATUS or EXCH_STATUS and EXCH_COUNT), sets no sticky error bit and
  leaves the last class of EXCH_STATUS as it was. So the errors stop from
  the cycle after the write that sets the bit until the cycle of the write
  that clears it.
- State and validity. Let X(n) be the lane's test bit held in cycle
  R(n) - 1 for an input lane, and in cycle R(n) + 44 for an exchange lane.
  For a crossing n with X(n) = 1 the lane skips the alignment step and the
  window check of its state machine (the out-of-window flag holds), goes
  DOWN, or stays DOWN, with its counts at zero, and its towers are invalid
  in crossing n (an exchange lane is not used for crossing n and keeps its
  last class). Leaving UP this way sets no sticky bit. Crossings with X(n) = 0 follow the normal
  rules, so a crossing never uses part of a frame.
- Leaving test. From the first crossing with X(n) = 0 the lane is DOWN and
  rejoins by the normal rule: the next BC0 frame in the window, then eight
  good frames. Its towers are valid again no later than crossing n + OL + 8
  when its frames are good from crossing n on.
- A lane under test counts in the invalid-link count of the output headers
  as a down lane does, and every candidate whose core or window touches its
  towers carries the invalid-tower quality bits.
- LINK_TEST and the link mask are independent. A relock puts the lane DOWN
  as usual and does not touch the test bit, the checker or its counts.

Reset clears every test bit, every count and every holding register, and
sets every checker to OFF.
