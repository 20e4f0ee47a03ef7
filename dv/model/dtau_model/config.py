from dataclasses import dataclass


@dataclass(frozen=True)
class Config:
    name: str
    num_links: int
    grid_rows: int
    grid_cols: int
    halo_rows: int
    halo_cols: int
    et_bits: int
    iso_half_rows: int
    iso_half_cols: int
    merge_rows: int
    row_keep: int
    num_out: int
    ieta_bin_bits: int
    ntt_shift: int
    has_spy: bool
    has_pileup: bool
    jet_half: int
    readout_depth: int = 512      # D, crossings held by the latency buffer
    payload_slots: int = 16       # Fp, fragments with data in the derandomizer
    descriptors: int = 32         # Fd, fragments queued in all
    busy_reaction: int = 8        # K, L1As the timing system may send after busy rises

    @property
    def core_rows(self):
        return self.grid_rows - 2 * self.halo_rows

    @property
    def core_cols(self):
        return self.grid_cols - 2 * self.halo_cols

    @property
    def towers_per_link(self):
        return self.grid_rows * self.grid_cols // self.num_links

    @property
    def cal_words(self):
        return 1 << (self.ieta_bin_bits + COMP_ET_BITS + SHAPE_BITS)

    @property
    def iso_words(self):
        return 1 << (self.ieta_bin_bits + COMP_ET_BITS + COMP_NTT_BITS)

    @property
    def eg_shape_words(self):
        return 1 << (self.ieta_bin_bits + COMP_ET_BITS + EG_SHAPE_BITS - EG_SHAPE_SEL_BITS)

    @property
    def eg_hoe_words(self):
        return 1 << (self.ieta_bin_bits + COMP_ET_BITS)

    @property
    def pileup_bins(self):
        return self.grid_cols // 2

    @property
    def et_mask(self):
        return (1 << self.et_bits) - 1

    @property
    def jet_words(self):
        return 1 << (self.ieta_bin_bits + JET_COMP_BITS - 1)

    @property
    def jet_slots(self):
        return (self.core_cols + self.jet_half) // (self.jet_half + 1)

    # Shortest possible LUT init pass: one write per address of the deepest one-port RAM.
    @property
    def init_min_cycles(self):
        return max(self.iso_words, self.eg_shape_words)


FULL = Config("full", 36, 16, 36, 4, 4, 9, 4, 2, 2, 4, 12, 4, 5, True, True, 4)
MIN = Config("min", 36, 16, 36, 4, 4, 9, 4, 2, 2, 4, 12, 4, 5, False, False, 4)
REDUCED = Config("reduced", 4, 6, 8, 1, 1, 4, 1, 1, 2, 2, 4, 2, 2, True, True, 1,
                 readout_depth=16, payload_slots=4, descriptors=8, busy_reaction=2)
BUILDS = {"full": FULL, "min": MIN, "reduced": REDUCED}

# FIXED CONSTANTS
CYCLES_PER_BX = 10
FRAME_WORDS = 10
TOWER_SLOTS = 16
ANCHOR_AGE_MIN = 3
ANCHOR_AGE_MAX = 34
ALIGN_GOOD_FRAMES = 9
DOWN_BAD_FRAMES = 4
OUTPUT_OFFSET = 46
LAST_WORD_OFFSET = 6
COMMIT_HOLD = 64
MERGE_PASSES = 6
INIT_MAX_CYCLES = 4200
ORBIT_LEN_RESET = 3564
RELEASE_LAT_RESET = 64
ORBIT_LEN_MIN = 16
ORBIT_LEN_MAX = 4095

COMP_ET_TABLE = (8, 16, 24, 30, 36, 44, 52, 64, 80, 100, 130, 180, 260, 360, 520)
COMP_ET_BITS = 4
COMP_NTT_BITS = 3
SHAPE_BITS = 2
CAL_DEFAULT = 256
CAL_MAX = 4095
ISO_MAX = 8191
RAW_ET_MAX = 4095

# Tower slot fields beside ET
HOE_LSB = 9
HOE_MASK = 7
FINE_GRAIN_BIT = 12
OUTPUT_LINKS = 8
KIND_TAU = 0                  # frame kind in header bits [24:22]
KIND_EG = 1
KIND_JET = 2
KIND_SUMS = 3
KIND_DITAU = 4
KIND_LSB = 22
KIND_MASK = 7
REGION_ID_LSB = 25
REGION_ID_MASK = 0x3F
PLAYBACK_BIT = 31

# E/gamma
EG_SHAPE_BITS = 8
EG_SHAPE_SEL_BITS = 5         # low shape bits pick the decision bit in a shape word
EG_ET_MAX = 4095

# Jets
JET_COMP_TABLE = (10, 20, 30, 40, 50, 60, 70, 80, 100, 120, 140, 160, 180, 200, 240, 280,
                  320, 360, 400, 480, 560, 640, 800, 960, 1120, 1280, 1600, 2000, 2400,
                  3200, 4000)
JET_COMP_BITS = 5
JET_THR_BITS = 9
JET_CAL_MAX = 8191
JET_FACTOR_BITS = 10
JET_DEFAULT = CAL_DEFAULT | CAL_DEFAULT << JET_FACTOR_BITS

# Energy sums
SUMS_LINK = 6
SUMS_OFFSET = 51              # word 0 on link 6, after the last calibrated jets
COEF_BITS = 16
COEF_FRAC_BITS = 14
SUM_THR_BITS = 9
HT_THR_BITS = 13
HT_COUNT_MAX = 127

# Di-tau exchange
NUM_EXCH_LANES = 4
DITAU_LINK = 7
DITAU_OFFSET = 54             # word 0 on link 7, after the neighbours' frames
EXCH_WINDOW_FIRST = 46        # word 0 on exch_rx_i, earliest
EXCH_WINDOW_LAST = 48
EXCH_ID_READ = 49             # EXCH_ID read by the header check
EXCH_JUDGED = 59              # lane result, counters and sticky bits
EXCH_FLIGHT_MAX = 2
DITAU_THR_MASK = 0xFFF
DITAU_WP_MASK = 0xF
DITAU_DR2_MASK = 0x03FF03FF
DITAU_DR2_RESET = 0x03FF0000

# Readout
READOUT_LATENCY = 24          # F, L1A to fragment word 0 with the port free
FRAGMENT_WORDS = 77
SHORT_FRAGMENT_WORDS = 5      # no data or truncated
FRAGMENT_MARKER = 0xA5
READOUT_ROWS = 5              # word pairs 0-1, 2-3, 4-5, 6-7 and word 8 of every link
PAIR_DATA_BITS = 64
PAIR_CODE_BITS = 72
EVENT_BITS = 24
L1A_LAT_MIN = 6
L1A_LAT_ABOVE_DEPTH = 107     # L1A_LAT may reach D + 107
L1A_LAT_RESET = 20
READOUT_COUNT_MAX = 0xFFFF
LB_WRITE_OFFSET = 55          # pair p of crossing n written at R(n) + 55 + 2p, word 8 at R(n) + 62
LB_LAST_WRITE = 62
LB_READ_OFFSET = 53           # rows 0 to 4 read at R(k) + 53, 54, 56, 58 and 60
LB_READ_ROWS = (0, 1, 3, 5, 7)

# REGISTER MAP
REG_ID = 0x00000
REG_CAPS = 0x00004
REG_CTRL = 0x00008
REG_STATUS = 0x0000C
REG_ORBIT_LEN = 0x00010
REG_RELEASE_LAT = 0x00014
REG_SEED_THR = 0x00018
REG_NTT_THR = 0x0001C
REG_LINK_MASK0 = 0x00020
REG_LINK_MASK1 = 0x00024
REG_ORBIT_COUNT = 0x00028
REG_ERR_STICKY = 0x00030
REG_IRQ_ENABLE = 0x00034
REG_LUT_STATUS = 0x00038
REG_LUT_COMMIT = 0x0003C
REG_LUT_ERR_COUNT = 0x00040
REG_LUT_ERR_CAPTURE = 0x00044
REG_DROP_COUNT = 0x00048
REG_SPY_CTRL = 0x0004C
REG_EG_THR = 0x00050
REG_EG_DROP_COUNT = 0x00054
REG_JET_THR = 0x00058
REG_JET_DROP_COUNT = 0x0005C
REG_SUM_THR = 0x00060
REG_HT_THR = 0x00064
REG_REGION_ID = 0x00068
REG_EXCH_ID = 0x0006C
REG_EXCH_MASK = 0x00070
REG_DITAU_THR = 0x00074
REG_DITAU_WP = 0x00078
REG_DITAU_DR2 = 0x0007C
REG_SUM_COEF = 0x00080
REG_READOUT_CTRL = 0x000A0
REG_READOUT_STATUS = 0x000A4
REG_READOUT_EVENT = 0x000A8
REG_READOUT_L1A_COUNT = 0x000AC
REG_READOUT_LOSS_COUNT = 0x000B0
REG_READOUT_SKIP_COUNT = 0x000B4
REG_READOUT_ECC_COUNT = 0x000B8
REG_LINK_STATUS = 0x00100
REG_EXCH_STATUS = 0x00200     # + 8 per exchange lane
REG_EXCH_COUNT = 0x00204
WIN_CAL_SHADOW = 0x01000
WIN_ISO_SHADOW = 0x02000
WIN_PU_SHADOW = 0x04000
WIN_CAL_ACTIVE = 0x05000
WIN_ISO_ACTIVE = 0x06000
WIN_PU_ACTIVE = 0x08000
WIN_EG_SHAPE_SHADOW = 0x0A000
WIN_EG_SHAPE_ACTIVE = 0x0C000
WIN_EG_HOE_SHADOW = 0x0E000
WIN_EG_HOE_ACTIVE = 0x0F000
WIN_JET_SHADOW = 0x10000
WIN_JET_ACTIVE = 0x11000
WIN_SPY = 0x20000
ADDR_MASK = 0x3FFFF
ID_VALUE = 0x44544155

# SPY_CTRL fields and spy window layout
SPY_ARM = 1
SPY_PLAYBACK = 2
SPY_DONE = 4
SPY_BUSY = 8
SPY_CROSSINGS = 64
SPY_WORDS = 512               # window words per crossing
SPY_VALID_WORD = 288          # link validity [31:0], then [35:32]

# Sticky error bits
ERR_BC0 = 0
ERR_CRC = 1
ERR_FRAMING = 2
ERR_LINK_ID = 3
ERR_BX = 4
ERR_WINDOW = 5
ERR_LINK_DOWN = 6
ERR_LUT_DED = 7
ERR_OVERFLOW = 8
ERR_EXCH_CRC = 9
ERR_EXCH_FRAMING = 10
ERR_EXCH_ID = 11
ERR_EXCH_BX = 12
ERR_EXCH_WINDOW = 13
ERR_EXCH_DOWN = 14
ERR_EXCH_UNUSABLE = 15
ERR_L1A_LOST = 16
ERR_STROBE = 17
ERR_READOUT_DED = 18
ERR_BITS = 19
ERR_MASK = (1 << ERR_BITS) - 1

OKAY = 0
SLVERR = 2


def spy_addr(crossing, link, word):
    return WIN_SPY + 4 * (SPY_WORDS * crossing + 8 * link + word)


def spy_valid_addr(crossing, high=False):
    return WIN_SPY + 4 * (SPY_WORDS * crossing + SPY_VALID_WORD + int(high))


def caps_value(cfg):
    return (int(cfg.has_spy) | int(cfg.has_pileup) << 1 | 1 << 2 | 1 << 3 | 1 << 4 | 1 << 5
            | 1 << 6 | 1 << 7
            | cfg.num_links << 8
            | cfg.grid_rows << 16 | cfg.grid_cols << 24)
