import zlib

import numpy as np

from .config import (FRAME_WORDS, KIND_EG, KIND_JET, KIND_LSB, KIND_TAU, PLAYBACK_BIT, REGION_ID_LSB,
                     REGION_ID_MASK, TOWER_SLOTS)


def crc32_words(words):
    return zlib.crc32(b"".join(int(w).to_bytes(4, "little") for w in words)) & 0xFFFFFFFF


def header_word(bx, link, bc0=None):
    if bc0 is None:
        bc0 = bx == 0
    return (bx & 0xFFF) | int(bool(bc0)) << 12 | (link & 0x3F) << 13


def input_frame(header, slots):
    words = [header & 0xFFFFFFFF]
    for w in range(8):
        words.append(int(slots[2 * w]) & 0xFFFF | (int(slots[2 * w + 1]) & 0xFFFF) << 16)
    words.append(crc32_words(words))
    return words


def payload_slots(words):
    slots = []
    for w in words[1:9]:
        slots.append(w & 0xFFFF)
        slots.append(w >> 16 & 0xFFFF)
    return slots


# TOWER MAPPING

def tower_position(cfg, link, slot):
    tower = link * cfg.towers_per_link + slot
    return tower % cfg.grid_rows, tower // cfg.grid_rows


def link_slots(cfg, grid, link):
    slots = [0] * TOWER_SLOTS
    for slot in range(cfg.towers_per_link):
        row, col = tower_position(cfg, link, slot)
        slots[slot] = int(grid[row, col])
    return slots


def link_columns(cfg, link):
    cols = set()
    for slot in range(cfg.towers_per_link):
        cols.add(tower_position(cfg, link, slot)[1])
    return sorted(cols)


def ieta(cfg, col):
    half = cfg.grid_cols // 2
    return col - half if col < half else col - half + 1


def ieta_bin(cfg, col):
    return abs(ieta(cfg, col)) - 1


# OUTPUT WORDS

def frame_header(cfg, xing, index, overflow, kind):
    """Word 0 of an output frame, shared by every kind."""
    mask = xing.link_valid_mask
    any_invalid = mask != (1 << cfg.num_links) - 1
    region_id = getattr(xing, "region_id", 0)
    playback = getattr(xing, "playback", False)
    return ((xing.bx & 0xFFF) | int(xing.bx == 0) << 12 | index << 13
            | (mask >> 32 & 0xF) << 14 | int(overflow) << 18 | xing.bank << 19
            | int(xing.lut_ready) << 20 | int(any_invalid) << 21 | kind << KIND_LSB
            | (region_id & REGION_ID_MASK) << REGION_ID_LSB | int(playback) << PLAYBACK_BIT)


def candidate_word(cand):
    if cand is None:
        return 0
    return (1 << 31 | (cand.cal_et & 0xFFF) << 19 | (cand.eta & 0x1F) << 14
            | (cand.phi & 0x7) << 11 | int(cand.tight) << 10 | int(cand.loose) << 9
            | int(cand.q_lut) << 8 | int(cand.merged) << 7 | int(cand.q_window) << 6
            | int(cand.q_core) << 5)


def eg_candidate_word(cand):
    if cand is None:
        return 0
    return (1 << 31 | (cand.et & 0xFFF) << 19 | (cand.eta & 0x1F) << 14
            | (cand.phi & 0x7) << 11 | int(cand.shape_pass) << 10 | int(cand.hoe_pass) << 9
            | int(cand.q_lut) << 8 | int(cand.merged) << 7 | int(cand.q_cluster) << 6
            | int(cand.fine_grain) << 5)


def jet_word(jet):
    if jet is None:
        return 0
    return (1 << 31 | (jet.cal_et & 0x1FFF) << 18 | (jet.eta & 0x1F) << 13 | (jet.phi & 0x7) << 10
            | int(jet.q_lut) << 9 | int(jet.q_window) << 8)


def output_frames(cfg, xing, result):
    """Frames of links 0 and 1 (tau) and 2 and 3 (e/gamma)."""
    mask = xing.link_valid_mask
    invalid = cfg.num_links - bin(mask).count("1")
    frames = []
    per_link = cfg.num_out // 2
    for link in range(4):
        egamma = link >= 2
        index = link % 2
        if egamma:
            overflow = result.presort_overflow > 0 or result.eg_sort_overflow > 0
            sent, word_of = result.eg_sent, eg_candidate_word
        else:
            overflow = result.presort_overflow > 0 or result.sort_overflow > 0
            sent, word_of = result.sent, candidate_word
        header = frame_header(cfg, xing, index, overflow, KIND_EG if egamma else KIND_TAU)
        words = [header, mask & 0xFFFFFFFF]
        for slot in range(6):
            rank = per_link * index + slot
            cand = sent[rank] if slot < per_link and rank < len(sent) else None
            words.append(word_of(cand))
        if link == 0:
            summary = (min(result.seeds, 127) | min(result.presort_overflow, 127) << 7
                       | min(result.sort_overflow, 31) << 14 | (result.ntt & 0xFF) << 19
                       | result.ntt_comp << 27)
        elif link == 1:
            summary = (result.lut_flags | xing.bank << 6 | invalid << 7
                       | min(result.unmerged, 127) << 13)
        elif link == 2:
            summary = (min(result.seeds, 127) | min(result.presort_overflow, 127) << 7
                       | min(result.eg_sort_overflow, 31) << 14)
        else:
            summary = result.eg_lut_flags | xing.bank << 6 | invalid << 7
        words.append(summary)
        words.append(crc32_words(words))
        assert len(words) == FRAME_WORDS
        frames.append(words)
    return frames


def grid_from_slots(cfg, slots_by_link):
    grid = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
    for link, slots in enumerate(slots_by_link):
        for slot in range(cfg.towers_per_link):
            row, col = tower_position(cfg, link, slot)
            grid[row, col] = slots[slot]
    return grid


def jet_frames(cfg, xing, result):
    """Frames of links 4 and 5."""
    mask = xing.link_valid_mask
    invalid = cfg.num_links - bin(mask).count("1")
    overflow = result.jet_sort_overflow > 0
    sent = result.jet_sent
    per_link = cfg.num_out // 2
    frames = []
    for index in range(2):
        header = frame_header(cfg, xing, index, overflow, KIND_JET)
        words = [header, mask & 0xFFFFFFFF]
        for slot in range(6):
            rank = per_link * index + slot
            jet = sent[rank] if slot < per_link and rank < len(sent) else None
            words.append(jet_word(jet))
        if index == 0:
            summary = min(len(result.jets), 127) | min(result.jet_sort_overflow, 31) << 14
        else:
            summary = result.jet_lut_flags | xing.bank << 6 | invalid << 7
        words.append(summary)
        words.append(crc32_words(words))
        frames.append(words)
    return frames
