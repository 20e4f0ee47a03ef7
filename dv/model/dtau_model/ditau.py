from dataclasses import dataclass

# TAU WORD FIELDS
VALID_BIT = 31
ET_LSB = 19
ET_MASK = 0xFFF
ETA_LSB = 14
ETA_MASK = 0x1F
PHI_LSB = 11
PHI_MASK = 0x7
TIGHT_BIT = 10
LOOSE_BIT = 9
MERGED_BIT = 7

# LEG SOURCES
SOURCE_OWN = 1
SOURCE_BELOW = 2
SOURCE_ABOVE = 3
LANE_SOURCES = (SOURCE_BELOW, SOURCE_BELOW, SOURCE_ABOVE, SOURCE_ABOVE)
NUM_LANES = 4

# PAIR RULE LIMITS
THR_MASK = 0xFFF
WP_MASK = 0x3
DR2_LIMIT_MASK = 0x3FF
DR2_RESET = 0x03FF0000
MERGE_ETA = 1                 # a pair needs deta > 1 or dphi > 2
MERGE_PHI = 2
CROSS_ETA = 2                 # two merged legs of two regions need deta > 2 or dphi > 4
CROSS_PHI = 4
COUNT_BITS = 9
DR2_BITS = 11


@dataclass(frozen=True)
class PairRule:
    thr: int = 0
    wp_lead: int = 0
    wp_sub: int = 0
    dr2_min: int = 0
    dr2_max: int = DR2_LIMIT_MASK

    @classmethod
    def from_registers(cls, thr, wp, dr2):
        return cls(thr & THR_MASK, wp & WP_MASK, wp >> 2 & WP_MASK, dr2 & DR2_LIMIT_MASK,
                   dr2 >> 16 & DR2_LIMIT_MASK)

    def registers(self):
        return (self.thr & THR_MASK, (self.wp_lead & WP_MASK) | (self.wp_sub & WP_MASK) << 2,
                (self.dr2_min & DR2_LIMIT_MASK) | (self.dr2_max & DR2_LIMIT_MASK) << 16)


RESET_RULE = PairRule.from_registers(0, 0, DR2_RESET)


@dataclass(frozen=True)
class DitauResult:
    lead: int = 0
    sub: int = 0
    count: int = 0
    dr2: int = 0

    @property
    def summary(self):
        return self.count | self.dr2 << 16


NO_PAIR = DitauResult()


@dataclass(frozen=True)
class Leg:
    word: int
    source: int
    lane: int                 # -1 for our own taus
    index: int                # rank for our own taus, word 2 + index of the lane frame
    rel_phi: int

    @property
    def valid(self):
        return bool(self.word >> VALID_BIT & 1)

    @property
    def et(self):
        return self.word >> ET_LSB & ET_MASK

    @property
    def eta(self):
        return self.word >> ETA_LSB & ETA_MASK

    @property
    def key(self):
        return (self.et, -self.rel_phi, -self.eta)

    # Equal keys only come from a neighbour frame with two equal words, and
    # then the lower lane and the lower word win. Our own taus sort ahead of
    # every lane.
    @property
    def order(self):
        return (-self.lane, -self.index)

    @property
    def tagged(self):
        return (self.word & ~0x3 & 0xFFFFFFFF) | self.source


def tau_word(et, eta, phi, tight=False, loose=False, merged=False, valid=True, flags=0):
    return ((int(valid) << VALID_BIT) | (et & ET_MASK) << ET_LSB | (eta & ETA_MASK) << ETA_LSB
            | (phi & PHI_MASK) << PHI_LSB | int(tight) << TIGHT_BIT | int(loose) << LOOSE_BIT
            | int(merged) << MERGED_BIT | flags)


def relative_phi(cfg, word, source):
    phi = word >> PHI_LSB & PHI_MASK
    if source == SOURCE_BELOW:
        return phi - cfg.core_rows
    if source == SOURCE_ABOVE:
        return phi + cfg.core_rows
    return phi


def passes_wp(word, wp):
    if wp & 1 and not word >> LOOSE_BIT & 1:
        return False
    if wp & 2 and not word >> TIGHT_BIT & 1:
        return False
    return True


def pair_dr2(lead, sub):
    deta = abs(lead.eta - sub.eta)
    dphi = abs(lead.rel_phi - sub.rel_phi)
    return deta, dphi, deta * deta + dphi * dphi


def qualifies(rule, lead, sub):
    if lead.source != SOURCE_OWN or lead.key <= sub.key:
        return False
    if not (lead.valid and sub.valid):
        return False
    if lead.et <= rule.thr or sub.et <= rule.thr:
        return False
    if not (passes_wp(lead.word, rule.wp_lead) and passes_wp(sub.word, rule.wp_sub)):
        return False

    deta, dphi, dr2 = pair_dr2(lead, sub)
    if not (deta > MERGE_ETA or dphi > MERGE_PHI):
        return False
    both_merged = lead.word >> MERGED_BIT & sub.word >> MERGED_BIT & 1
    if sub.source != SOURCE_OWN and both_merged and not (deta > CROSS_ETA or dphi > CROSS_PHI):
        return False
    return rule.dr2_min <= dr2 <= rule.dr2_max


def legs(cfg, own_words, lane_words, lane_used):
    own = [Leg(word, SOURCE_OWN, -1, rank, relative_phi(cfg, word, SOURCE_OWN))
           for rank, word in enumerate(own_words)]
    neighbours = []
    for lane in range(NUM_LANES):
        if not lane_used[lane]:
            continue
        source = LANE_SOURCES[lane]
        neighbours += [Leg(word, source, lane, index, relative_phi(cfg, word, source))
                       for index, word in enumerate(lane_words[lane])]
    return own, neighbours


def qualifying_pairs(cfg, rule, own_words, lane_words, lane_used):
    own, neighbours = legs(cfg, own_words, lane_words, lane_used)
    return [(lead, sub) for lead in own for sub in own + neighbours if qualifies(rule, lead, sub)]


def pair_result(cfg, rule, own_words, lane_words, lane_used):
    assert len(own_words) == cfg.num_out
    assert len(lane_words) == NUM_LANES and len(lane_used) == NUM_LANES
    assert all(len(words) == cfg.num_out // 2 for words in lane_words)

    pairs = qualifying_pairs(cfg, rule, own_words, lane_words, lane_used)
    if not pairs:
        return NO_PAIR
    lead, sub = max(pairs, key=lambda pair: (pair[1].key, pair[0].key, pair[1].order, pair[0].order))
    return DitauResult(lead.tagged, sub.tagged, len(pairs), pair_dr2(lead, sub)[2])
