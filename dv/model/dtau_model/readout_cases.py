import zlib

from . import readout
from .config import (FRAGMENT_MARKER, FRAGMENT_WORDS, OUTPUT_LINKS, REG_READOUT_CTRL,
                     SHORT_FRAGMENT_WORDS)
from .readout import Ctrl, link_word_cycle


def quiet_readout(sc):
    """No random strobes and the DAQ always ready, for cases that place their own."""
    sc.timing.off()
    sc.daq.always_high()


def ctrl_word(sc, l1a_lat=None, busy_on=None, busy_off=None, enable=True):
    """READOUT_CTRL with the given fields, the smallest recorded L1A_LAT and the reset
    busy thresholds by default."""
    reset = readout.ctrl_reset(sc.cfg)
    if l1a_lat is None:
        l1a_lat = readout.lat_window(sc.cfg, sc.latency)[0]
    return Ctrl(enable, l1a_lat, reset.busy_on if busy_on is None else busy_on,
                reset.busy_off if busy_off is None else busy_off).word


def set_ctrl(sc, **fields):
    return sc.write(REG_READOUT_CTRL, ctrl_word(sc, **fields), note="READOUT_CTRL")


def decode(words):
    """Fields of one fragment, read from its words as the DAQ takes them."""
    header = words[0]
    length = len(words)
    assert header >> 24 == FRAGMENT_MARKER and header >> 22 & 3 == 0, hex(header)
    assert words[1] >> 24 == 0, hex(words[1])
    trailer = words[-2]
    assert trailer & 0xFFFF == length and trailer >> 18 & 0x3F == 0, (hex(trailer), length)
    assert words[-1] == zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words[:-1]))
    fields = dict(bx=header & 0xFFF, no_data=header >> 12 & 1, truncated=header >> 13 & 1,
                  gap=header >> 14 & 1, not_sync=header >> 15 & 1, region=header >> 16 & 0x3F,
                  event=words[1], orbit=words[2], corrected=trailer >> 16 & 1,
                  uncorrectable=trailer >> 17 & 1, out_test=trailer >> 24, links=None)
    if length == SHORT_FRAGMENT_WORDS:
        assert fields["no_data"] or fields["truncated"]
        assert fields["out_test"] == 0, hex(trailer)
        return fields
    assert length == FRAGMENT_WORDS and not fields["no_data"] and not fields["truncated"]
    links = [[0] * 9 for _ in range(OUTPUT_LINKS)]
    for row in range(4):
        for link in range(OUTPUT_LINKS):
            base = 3 + 16 * row + 2 * link
            links[link][2 * row:2 * row + 2] = words[base:base + 2]
    for link in range(OUTPUT_LINKS):
        links[link][8] = words[67 + link]
    fields["links"] = links
    return fields


def sent(model, record):
    """Words of the fragment of an L1A record, as the DAQ took them."""
    fragment = record.fragment
    assert fragment is not None and fragment.end is not None, f"L1A at {record.cycle} not sent"
    return model.readout.sent_words(fragment)


def link_words(model, xing):
    """Words 0 to 8 of the eight frames of a crossing, taken from link_tx_o, or from the
    framer where a link under test sent the pattern or nothing in their place."""
    frames = []
    for link in range(OUTPUT_LINKS):
        words = []
        for word in range(9):
            cycle = link_word_cycle(xing.release, link, word)
            if model.prbs.out_mode(link, cycle)[0] != "frame":
                words.append(xing.frames[link][word])
                continue
            value, _ = model.outputs[cycle][link]
            words.append(value)
        frames.append(words)
    return frames


def in_lock(model, lock):
    return {x.number: x for x in model.crossings if x.lock == lock}
