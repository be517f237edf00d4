#!/usr/bin/env python3
"""Build bank images and firing lists for the validator unit test."""

import argparse
import copy
import math
import os
import random
import sys
import zlib

CONFIGS = {
    "full": dict(channels=128, beams=4, tx=64, rx=64, image_words=16384, pitch=300, acc_depth=16384),
    "reduced": dict(channels=16, beams=2, tx=16, rx=16, image_words=4096, pitch=2540,
                    acc_depth=4096),
}
LIST_ENTRIES = 4096
MAGIC = 0x535A4246
PROBE = 0x5A
FS_HZ = 42.5e6
FILL_IMAGE = 0xA5A5A5A5
FILL_LIST = 0xFFFFFFFFFFFFFFFF

PASS, FETCH_ERROR, BAD_MAGIC, BAD_IMAGE_CRC, BAD_LIST_CRC, BAD_FORMAT = 0, 1, 2, 3, 4, 5
BAD_MAP, MASKED_ELEMENT, BAD_SPEED, BAD_FNUMBER, RING_RANGE = 6, 7, 8, 9, 10
BAD_PRI, BAD_PROBE, UNSUPPORTED, TX_LIMIT, DUTY = 11, 12, 13, 14, 15
BAD_GROUP, BAD_WAVE = 16, 17

# Compound positions and transmit wave kinds
SINGLE, FIRST, MIDDLE, LAST = 0, 1, 2, 3
FOCUSED, PLANE, DIVERGING = 0, 1, 2
GROUP_MAX = 16
SHIFT_MAX = 4
ANGLE_MAX = 8192

# Transmit timing of the interface specification
TX_LATENCY = 8
TX_SEGMENT_MIN = 8
SETUP_FRAMES = 128

# Safety limits and live duty estimate of a case, unless it sets its own
LIMITS = dict(burst_max=4000, hv_max=2, block_log2=16, blocks=8, duty_max=(1 << 24) - 1,
              duty_used=0, group_swap=0)

# A ring slack below this many samples is too close to call for a conservative check
AMBIGUOUS = 0.25

# Largest ring distance, newest written sample minus the oldest sample of a window
RING_LAST = 1023


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def s32(value):
    value &= 0xFFFFFFFF
    return value - 0x100000000 if value & 0x80000000 else value


class Bank:
    """One bank image and firing list, with field helpers."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.tx_base = 256
        self.rx_base = 256 + 128 * cfg["tx"]
        self.used_words = self.rx_base + 64 * cfg["rx"]
        self.image = [0] * self.used_words
        self.entries = []
        self.length = None
        self.fix_crc = True
        self.limits = dict(LIMITS)

    # Header and probe section
    def set_header(self, tx_count, rx_count):
        self.image[0] = MAGIC
        self.image[1] = PROBE
        self.image[2] = tx_count | (rx_count << 8)

    def set_map(self, mapping):
        for word in range(32):
            self.image[16 + word] = 0
        for element, channel in enumerate(mapping):
            self.image[16 + element // 4] |= (channel & 0xFF) << (8 * (element % 4))

    def get_map(self):
        n = self.cfg["channels"]
        return [(self.image[16 + e // 4] >> (8 * (e % 4))) & 0xFF for e in range(n)]

    def set_mask(self, channels):
        for word in range(4):
            self.image[48 + word] = 0
        for channel in channels:
            self.image[48 + channel // 32] |= 1 << (channel % 32)

    def set_position(self, element, x, z):
        self.image[128 + element] = (x & 0xFFFF) | ((z & 0xFFFF) << 16)

    def position(self, element):
        word = self.image[128 + element]
        return s16(word), s16(word >> 16)

    # Profiles
    def tx_addr(self, index):
        return self.tx_base + 128 * index

    def rx_addr(self, index):
        return self.rx_base + 64 * index

    def set_tx(self, index, enabled, segments=((8, 1), (8, 2)), delays=None, hv=1, kind=FOCUSED,
               angle=0, source=(0, 0), offset=0):
        base = self.tx_addr(index)
        for word in range(64):
            self.image[base + word] = ((7 * word) & 0x3FFF) | (((7 * word + 3) & 0x3FFF) << 16)
        for element, delay in (delays or {}).items():
            shift = 16 * (element % 2)
            word = self.image[base + element // 2] & ~(0x3FFF << shift)
            self.image[base + element // 2] = word | ((delay & 0x3FFF) << shift)
        for word in range(4):
            self.image[base + 64 + word] = 0
        for element in enabled:
            self.image[base + 64 + element // 32] |= 1 << (element % 32)
        for word in range(32):
            self.image[base + 68 + word] = 0
        for number, (duration, level) in enumerate(segments):
            self.image[base + 68 + number // 2] |= \
                ((duration & 0x3FFF) | ((level & 3) << 14)) << (16 * (number % 2))
        self.image[base + 100] = hv
        self.set_wave(index, kind, angle, source, offset)

    def set_wave(self, index, kind=FOCUSED, angle=0, source=(0, 0), offset=0):
        base = self.tx_addr(index)
        self.image[base + 101] = kind & 3
        self.image[base + 102] = angle & 0xFFFF
        self.image[base + 103] = (source[0] & 0xFFFF) | ((source[1] & 0xFFFF) << 16)
        self.image[base + 104] = offset & 0xFFFFFFFF

    def wave(self, index):
        base = self.tx_addr(index)
        source = self.image[base + 103]
        return (self.image[base + 101] & 3, s16(self.image[base + 102]),
                (s16(source), s16(source >> 16)), s32(self.image[base + 104]))

    def set_rx(self, index, speed=49280, fnumber=16, start=0, count=2000, latency=600, fmt=0,
               beams=None, aperture=None, shift=0):
        base = self.rx_addr(index)
        self.image[base + 0] = speed | (fnumber << 16)
        self.image[base + 1] = start | (count << 16)
        self.image[base + 2] = latency | (fmt << 16) | ((shift & 7) << 20)
        self.image[base + 3] = 0x01000000
        for b in range(4):
            x, z, angle, t0 = beams[b] if beams is not None and b < len(beams) else (0, 0, 0, 0)
            self.image[base + 4 + 3 * b] = (x & 0xFFFF) | ((z & 0xFFFF) << 16)
            self.image[base + 5 + 3 * b] = angle & 0xFFFF
            self.image[base + 6 + 3 * b] = t0 & 0xFFFFFFFF
        if aperture is None:
            aperture = range(self.cfg["channels"])
        for word in range(4):
            self.image[base + 16 + word] = 0
        for element in aperture:
            self.image[base + 16 + element // 32] |= 1 << (element % 32)
        for word in range(8):
            self.image[base + 20 + word] = 0x00100020
        for word in range(32):
            self.image[base + 28 + word] = 0x10001000

    def rx_field(self, index, word):
        return self.image[self.rx_addr(index) + word]

    def set_rx_field(self, index, word, value):
        self.image[self.rx_addr(index) + word] = value & 0xFFFFFFFF

    def set_beam_t0(self, index, beam, t0):
        self.set_rx_field(index, 6 + 3 * beam, t0)

    @staticmethod
    def entry(tx, rx, pri, beams, line=0, cpos=SINGLE):
        return (tx & 0xFF) | ((rx & 0xFF) << 8) | ((line & 0xFFFF) << 16) | \
            ((pri & 0xFFFFF) << 32) | ((beams & 7) << 52) | ((cpos & 3) << 55)

    # Checksums and files
    def finish(self):
        length = len(self.entries) if self.length is None else self.length
        self.image[3] = length & 0x1FFF
        if self.fix_crc:
            words = list(self.image)
            words[4] = 0
            words[5] = 0
            self.image[4] = zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words))
            covered = self.entries[:min(length, LIST_ENTRIES)]
            self.image[5] = zlib.crc32(b"".join(
                (e & 0xFFFFFFFF).to_bytes(4, "little") + (e >> 32).to_bytes(4, "little")
                for e in covered))

    def write(self, image_path, list_path):
        with open(image_path, "w") as handle:
            handle.write("// Generated by build_images.py\n")
            for addr in range(self.cfg["image_words"]):
                word = self.image[addr] if addr < self.used_words else FILL_IMAGE
                handle.write(f"{word:08x}\n")
        with open(list_path, "w") as handle:
            handle.write("// Generated by build_images.py\n")
            for index in range(LIST_ENTRIES):
                entry = self.entries[index] if index < len(self.entries) else FILL_LIST
                handle.write(f"{entry:016x}\n")


# Reference evaluation of the validation table
def transmit_term(bank, tx, rx, beam, depth):
    """Transmit term T = tau - r of a pair and beam at one depth sample, float64."""
    kind, angle, (xv, zv), _ = bank.wave(tx)
    speed = (bank.rx_field(rx, 0) & 0xFFFF) / 32.0
    k = FS_HZ / speed * 1e-6
    origin = bank.rx_field(rx, 4 + 3 * beam)
    ox, oz = s16(origin), s16(origin >> 16)
    theta = s16(bank.rx_field(rx, 5 + 3 * beam)) * 2.0 * math.pi / 65536.0
    r = depth / 2.0
    if kind == PLANE:
        alpha = angle * 2.0 * math.pi / 65536.0
        return k * (ox * math.sin(alpha) + oz * math.cos(alpha)) + r * (math.cos(theta - alpha) - 1.0)
    if kind == DIVERGING:
        return (math.hypot(k * (ox - xv) + r * math.sin(theta), k * (oz - zv) + r * math.cos(theta))
                - k * math.hypot(xv, zv) - r)
    return 0.0


# Fixed-point evaluation of the transmit terms, as the validation specification gives it
TERM_MARGIN = 8
CORDIC_ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 32) for i in range(24)]


def cordic(angle):
    """Sine and cosine of a 16-bit angle with 20 fraction bits."""
    angle = s16(angle)
    fold = abs(angle) > 16384
    z = s32((((angle >> 15) & 1) ^ fold) << 31 | (angle & 0x7FFF) << 16)
    x, y = 40752055, 0
    for i in range(24):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
    sin, cos = (y + 32) >> 6, (x + 32) >> 6
    return (-sin, -cos) if fold else (sin, cos)


def pair_model(kind, angle, source, offset, speed, origin, sin, cos, start, count):
    """Newest-bound and oldest-bound additions of one pair and beam, in 1/256 sample, and
    whether the pair fails the virtual-source bound."""
    xv, zv = source
    ox, oz = origin
    scale = ((1360 << 31) // speed + 1) >> 1
    first = min(start, 16383)
    last = first if count == 0 else min(start + count - 1, 16383)
    offset = min(max(offset, -(1 << 25)), (1 << 25) - 1)
    diverging = kind == DIVERGING
    near = diverging and 17 * (oz - zv) < 4 * speed
    dx, dz = ox - (xv if diverging else 0), oz - (zv if diverging else 0)
    mag = math.isqrt((xv * xv + zv * zv) << 8) if diverging else 0
    wx = (scale * dx + (1 << 21)) >> 22
    wz = (scale * dz + (1 << 21)) >> 22
    v = (scale * mag + (1 << 25)) >> 26

    def along(depth, unit):
        return (depth * unit + (1 << 12)) >> 13

    if kind == PLANE:
        wave_sin, wave_cos = cordic(angle)
        cd = (cos * wave_cos + sin * wave_sin + (1 << 19)) >> 20
        a = (wx * wave_sin + wz * wave_cos + (1 << 19)) >> 20
        return (offset + a + along(first, cd - (1 << 20)) + TERM_MARGIN,
                TERM_MARGIN - offset - a - along(last, cd - (1 << 20)), near)
    if diverging:
        root_first = math.isqrt((wx + along(first, sin)) ** 2 + (wz + along(first, cos)) ** 2)
        root_last = math.isqrt((wx + along(last, sin)) ** 2 + (wz + along(last, cos)) ** 2)
        return (offset - v - 128 * first + root_first + TERM_MARGIN,
                v + 128 * last - offset - root_last + TERM_MARGIN, near)
    return offset, -offset, near


def transmit_terms_fixed(bank, tx, rx, beam):
    """Newest-bound and oldest-bound additions of a pair and beam, in 1/256 sample."""
    kind, angle, source, offset = bank.wave(tx)
    origin = bank.rx_field(rx, 4 + 3 * beam)
    sin, cos = cordic(bank.rx_field(rx, 5 + 3 * beam))
    depth = bank.rx_field(rx, 1)
    newest, oldest, _ = pair_model(kind if kind != 3 else FOCUSED, angle, source, offset,
                                   bank.rx_field(rx, 0) & 0xFFFF, (s16(origin), s16(origin >> 16)),
                                   sin, cos, depth & 0xFFFF, depth >> 16)
    return newest, oldest


def pair_vectors(path, count, seed):
    """Random pairs and beams with their additions, for the transmit term pipeline test."""
    rng = random.Random(seed)
    with open(path, "w") as handle:
        for number in range(count):
            kind = rng.choice([FOCUSED, PLANE, DIVERGING, DIVERGING])
            speed = rng.randrange(44800, 52801)
            origin = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
            theta = rng.randrange(-ANGLE_MAX, ANGLE_MAX + 1)
            angle = rng.randrange(-ANGLE_MAX, ANGLE_MAX + 1)
            source = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
            if number % 5 == 0:
                # Near the virtual-source bound
                source = (source[0], max(origin[1] - -(-4 * speed // 17) + rng.randrange(-2, 3),
                                         -32768))
            offset = rng.choice([rng.randrange(-(1 << 31), 1 << 31), rng.randrange(-99999, 99999)])
            start = rng.choice([0, rng.randrange(0, 16384), rng.randrange(0, 65536)])
            depth_count = rng.choice([0, 1, rng.randrange(1, 16385 - min(start, 16384))
                                      if start < 16384 else 1, rng.randrange(0, 65536)])
            sin, cos = cordic(theta)
            newest, oldest, near = pair_model(kind, angle, source, offset, speed, origin, sin, cos,
                                              start, depth_count)
            if kind == PLANE:
                table_a, table_b = cordic(angle)
            else:
                table_a, table_b = source
            mag = math.isqrt((source[0] ** 2 + source[1] ** 2) << 8)
            fields = [kind, table_a & 0x3FFFFF, table_b & 0x3FFFFF, mag, offset & 0xFFFFFFFF,
                      ((1360 << 31) // speed + 1) >> 1, speed, start, depth_count, origin[0] & 0xFFFF,
                      origin[1] & 0xFFFF, sin & 0x3FFFFF, cos & 0x3FFFFF, newest & 0xFFFFFFF,
                      oldest & 0xFFFFFFF, int(near)]
            handle.write(" ".join(f"{f:x}" for f in fields) + "\n")
    print(f"build_images: {count} transmit term vectors written to {path}")


def transmit_error(bank, tx, rx, beam):
    """Largest difference of the fixed-point additions, less their margin, from float64, in
    samples."""
    newest, oldest = (value - TERM_MARGIN for value in transmit_terms_fixed(bank, tx, rx, beam))
    start, count = bank.rx_field(rx, 1) & 0xFFFF, bank.rx_field(rx, 1) >> 16
    offset = bank.wave(tx)[3] / 256.0
    exact_newest = offset + transmit_term(bank, tx, rx, beam, start)
    exact_oldest = -offset - transmit_term(bank, tx, rx, beam, start + max(count, 1) - 1)
    return max(abs(newest / 256.0 - exact_newest), abs(oldest / 256.0 - exact_oldest))


def wave_extras(bank, rx, beam_count, pair_tx):
    """Per beam, the largest transmit additions to the oldest and newest bounds, in samples."""
    start = bank.rx_field(rx, 1) & 0xFFFF
    count = bank.rx_field(rx, 1) >> 16
    extras = []
    for b in range(beam_count):
        oldest, newest = -math.inf, -math.inf
        for tx in pair_tx:
            offset = bank.wave(tx)[3] / 256.0
            oldest = max(oldest, -offset - transmit_term(bank, tx, rx, b, start + max(count, 1) - 1))
            newest = max(newest, offset + transmit_term(bank, tx, rx, b, start))
        extras.append((0.0, 0.0) if not pair_tx else (oldest, newest))
    return extras


def ring_values(bank, index, beam_count, pair_tx=()):
    """Largest values of the oldest-sample and newest-sample bounds of a profile, float64."""
    cfg = bank.cfg
    word0 = bank.rx_field(index, 0)
    speed = (word0 & 0xFFFF) / 32.0
    fnumber = ((word0 >> 16) & 0xFF) / 16.0
    start = bank.rx_field(index, 1) & 0xFFFF
    count = bank.rx_field(index, 1) >> 16
    last_range = (start + count - 1) / 2.0
    k = FS_HZ / speed * 1e-6 if speed > 0 else 0.0
    aperture = [(bank.rx_field(index, 16 + e // 32) >> (e % 32)) & 1 for e in range(cfg["channels"])]
    oldest_max = -math.inf
    newest_max = -math.inf
    skip_newest_max = -math.inf
    extras = wave_extras(bank, index, beam_count, pair_tx)
    for b in range(beam_count):
        oldest_extra, newest_extra = extras[b]
        origin = bank.rx_field(index, 4 + 3 * b)
        ox, oz = s16(origin), s16(origin >> 16)
        theta = s16(bank.rx_field(index, 5 + 3 * b)) * 2.0 * math.pi / 65536.0
        ux, uz = math.sin(theta), math.cos(theta)
        t0 = s32(bank.rx_field(index, 6 + 3 * b)) / 256.0
        for e in range(cfg["channels"]):
            if not aperture[e]:
                continue
            ex, ez = bank.position(e)
            oldest = k * ((ex - ox) * ux + (ez - oz) * uz) - t0 + 3.0 + oldest_extra
            oldest_max = max(oldest_max, oldest)
            lateral = abs(ex - ox)
            entry = start / 2.0 if lateral == 0 else max(start / 2.0, 2.0 * fnumber * k * lateral + 8.0)
            fx, fz = k * ox + entry * ux, k * oz + entry * uz
            newest = math.hypot(fx - k * ex, fz - k * ez) - entry + t0 + 5.0 + newest_extra
            if entry <= last_range:
                newest_max = max(newest_max, newest)
            elif entry <= last_range + 1.0:
                skip_newest_max = max(skip_newest_max, newest)
    return oldest_max, newest_max, skip_newest_max


def tx_values(bank, index):
    """Segment check, waveform length, burst length, HV level and transmit end of a profile."""
    img = bank.image
    base = bank.tx_addr(index)
    bad, length, burst = False, 0, 0
    for number in range(64):
        half = (img[base + 68 + number // 2] >> (16 * (number % 2))) & 0xFFFF
        duration, level = half & 0x3FFF, half >> 14
        if duration == 0:
            break
        bad |= duration < TX_SEGMENT_MIN or level == 3
        length += duration
        burst += duration if level else 0
    n = bank.cfg["channels"]
    delays = [(img[base + e // 2] >> (16 * (e % 2))) & 0x3FFF for e in range(n)
              if (img[base + 64 + e // 32] >> (e % 32)) & 1]
    end = TX_LATENCY + (max(delays) + length if delays and length else 0)
    return bad, length, burst, img[base + 100] & 3, end


def duty_values(bank, listed, used_tx):
    """Duty bound of the list as it plays and wraps, and of its opening after a swap."""
    limits = bank.limits
    block_log2 = min(max(limits["block_log2"], 4), 24)
    window = (limits["blocks"] + 1) << block_log2
    frames = -(-window // 10)
    count = len(listed)
    bursts = {tx: tx_values(bank, tx)[2] for tx in used_tx}
    pri = [(e >> 32) & 0xFFFFF for e in listed]
    burst = [bursts.get(e & 0xFF, 0) for e in listed]
    lap = sum(pri)
    if lap == 0:
        return None
    laps = frames // lap * sum(burst)
    rest = frames % lap
    boundaries = limits["blocks"] * max(bursts.values(), default=0)

    def window_sum(first):
        """Burst cycles of the entries from first on, up to one lap, starting within rest frames."""
        total, offset = 0, 0
        for step in range(count):
            if offset >= rest:
                break
            total += burst[(first + step) % count]
            offset += pri[(first + step) % count]
        return total

    opening = laps + window_sum(0) + boundaries
    playing = max(burst[t] + laps + window_sum(t + 1) for t in range(count)) + boundaries
    old_firings = 17 if limits["group_swap"] else 2
    swap = opening + limits["duty_used"] + old_firings * 2 * limits["burst_max"]
    return playing, swap


def evaluate(bank, probe):
    """Lowest failing code, and whether a ring bound is too close to call."""
    cfg = bank.cfg
    img = bank.image
    failed = set()
    ambiguous = False
    if img[0] != MAGIC:
        failed.add(BAD_MAGIC)
    words = list(img)
    words[4] = words[5] = 0
    if zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words)) != img[4]:
        failed.add(BAD_IMAGE_CRC)
    length = img[3] & 0x1FFF
    listed = [bank.entries[i] if i < len(bank.entries) else FILL_LIST
              for i in range(min(length, LIST_ENTRIES))]
    crc = zlib.crc32(b"".join((e & 0xFFFFFFFF).to_bytes(4, "little") + (e >> 32).to_bytes(4, "little")
                              for e in listed))
    if crc != img[5]:
        failed.add(BAD_LIST_CRC)
    tx_count, rx_count = img[2] & 0xFF, (img[2] >> 8) & 0xFF
    if not 1 <= tx_count <= cfg["tx"] or not 1 <= rx_count <= cfg["rx"]:
        failed.add(BAD_FORMAT)
    if not 1 <= length <= LIST_ENTRIES:
        failed.add(BAD_FORMAT)
    used_tx, beams_of, pri_of = set(), {}, {}
    pairs, grouped = {}, set()
    if group_bad(listed):
        failed.add(BAD_GROUP)
    for entry in listed:
        tx, rx = entry & 0xFF, (entry >> 8) & 0xFF
        pri, beams = (entry >> 32) & 0xFFFFF, (entry >> 52) & 7
        if tx >= tx_count or rx >= rx_count or not 1 <= beams <= cfg["beams"]:
            failed.add(BAD_FORMAT)
        if tx < cfg["tx"]:
            used_tx.add(tx)
        if tx < cfg["tx"] and rx < cfg["rx"]:
            pairs.setdefault(rx, set()).add(tx)
        if rx < cfg["rx"] and (entry >> 55) & 3 != SINGLE:
            grouped.add(rx)
        if rx < cfg["rx"]:
            beams_of[rx] = max(beams_of.get(rx, 0), min(beams, cfg["beams"]))
            pri_of[rx] = min(pri_of.get(rx, 1 << 20), pri)
    n = cfg["channels"]
    mapping = bank.get_map()
    if sorted(mapping) != list(range(n)):
        failed.add(BAD_MAP)
    mask = [(img[48 + c // 32] >> (c % 32)) & 1 for c in range(n)]
    element_ok = [mapping[e] < n and mask[mapping[e]] for e in range(n)]
    for tx in used_tx:
        base = bank.tx_addr(tx)
        for e in range(n):
            if (img[base + 64 + e // 32] >> (e % 32)) & 1 and not element_ok[e]:
                failed.add(MASKED_ELEMENT)
    for rx, beam_count in beams_of.items():
        speed = bank.rx_field(rx, 0) & 0xFFFF
        fnumber = (bank.rx_field(rx, 0) >> 16) & 0xFF
        start, count = bank.rx_field(rx, 1) & 0xFFFF, bank.rx_field(rx, 1) >> 16
        latency, fmt = bank.rx_field(rx, 2) & 0xFFFF, (bank.rx_field(rx, 2) >> 16) & 3
        shift = (bank.rx_field(rx, 2) >> 20) & 7
        if count == 0 or start + count > 16384 or latency + start < 2 or shift > SHIFT_MAX:
            failed.add(BAD_FORMAT)
        if rx in grouped and count > cfg["acc_depth"]:
            failed.add(BAD_GROUP)
        for e in range(n):
            if (bank.rx_field(rx, 16 + e // 32) >> (e % 32)) & 1 and not element_ok[e]:
                failed.add(MASKED_ELEMENT)
        if not 44800 <= speed <= 52800:
            failed.add(BAD_SPEED)
        if fnumber < 16:
            failed.add(BAD_FNUMBER)
        pair_tx = sorted(pairs.get(rx, ()))
        oldest, newest, skip_newest = ring_values(bank, rx, beam_count, pair_tx)
        for tx in pair_tx:
            kind, _, (_, zv), _ = bank.wave(tx)
            for b in range(beam_count):
                oz = s16(bank.rx_field(rx, 4 + 3 * b) >> 16)
                if kind == DIVERGING and 17 * (oz - zv) < 4 * speed:
                    failed.add(BAD_WAVE)
        oldest += latency
        if oldest > RING_LAST or newest > latency:
            failed.add(RING_RANGE)
        elif (oldest > RING_LAST - AMBIGUOUS or newest > latency - AMBIGUOUS
              or skip_newest > latency - AMBIGUOUS):
            ambiguous = True
        if pri_of[rx] < latency + start + count + 160:
            failed.add(BAD_PRI)
        if fmt > 1:
            failed.add(UNSUPPORTED)
        for b in range(beam_count):
            if abs(s16(bank.rx_field(rx, 5 + 3 * b))) > 8192:
                failed.add(UNSUPPORTED)
    for tx in used_tx:
        kind, angle, (_, zv), _ = bank.wave(tx)
        if kind == 3 or (kind == PLANE and abs(angle) > ANGLE_MAX) or (kind == DIVERGING and zv >= 0):
            failed.add(BAD_WAVE)
    for tx in used_tx:
        bad, length, burst, hv, end = tx_values(bank, tx)
        if bad or burst > bank.limits["burst_max"] or hv > bank.limits["hv_max"]:
            failed.add(TX_LIMIT)
    for entry in listed:
        tx, pri = entry & 0xFF, (entry >> 32) & 0xFFFFF
        if tx in used_tx and tx_values(bank, tx)[4] > 10 * (pri - SETUP_FRAMES):
            failed.add(BAD_PRI)
    if listed:
        duty = duty_values(bank, listed, used_tx)
        if duty is not None and max(duty) > bank.limits["duty_max"]:
            failed.add(DUTY)
    if (img[1] & 0xFF) != probe:
        failed.add(BAD_PROBE)
    return (min(failed) if failed else PASS), failed, ambiguous


def group_bad(listed):
    """Whether the compound positions of the list break the group rules."""
    open_group = None
    for index, entry in enumerate(listed):
        cpos = (entry >> 55) & 3
        fields = ((entry >> 8) & 0xFF, (entry >> 16) & 0xFFFF, (entry >> 52) & 7)
        if cpos in (MIDDLE, LAST):
            if open_group is None or open_group[0] >= GROUP_MAX or open_group[1] != fields:
                return True
            open_group = (open_group[0] + 1, fields)
        elif open_group is not None:
            return True
        if cpos == FIRST:
            open_group = (1, fields)
        elif cpos == LAST:
            open_group = None
    return open_group is not None


# Test banks
def base_bank(cfg, seed=1):
    rng = random.Random(seed)
    n = cfg["channels"]
    bank = Bank(cfg)
    bank.set_header(4, 4)
    mapping = list(range(n))
    rng.shuffle(mapping)
    bank.set_map(mapping)
    bank.set_mask(range(n))
    for word in range(32):
        bank.image[64 + word] = (2 * word * 1000) | ((2 * word + 1) * 1000 << 16)
    pitch = cfg["pitch"]
    for e in range(n):
        bank.set_position(e, round((e - (n - 1) / 2) * pitch), 0)
    for t in range(4):
        bank.set_tx(t, range(n))
    for r in range(4):
        bank.set_rx(r, beams=[(0, 0, 0, 0)] * 4)
    bank.entries = [Bank.entry(t % 4, t % 4, 4000, cfg["beams"], line=t) for t in range(8)]
    return bank


def phased_bank(cfg, latency=1000):
    """A 45-degree steered line from the array centre, t0 set to the edge delay."""
    bank = base_bank(cfg)
    n = cfg["channels"]
    half = (n - 1) / 2 * cfg["pitch"]
    k = FS_HZ / (49280 / 32.0) * 1e-6
    t0 = round(k * half * math.sin(math.pi / 4) * 256)
    bank.set_rx(0, fnumber=16, start=0, count=4000, latency=latency,
                beams=[(0, 0, 8192, t0)] * 4)
    bank.entries = [Bank.entry(0, 0, 8000, cfg["beams"], line=i) for i in range(4)]
    return bank


def edge_bank(cfg, latency=600):
    """An unsteered line from the edge element of a linear array."""
    bank = base_bank(cfg)
    x0, _ = bank.position(0)
    bank.set_rx(0, fnumber=16, start=0, count=8000, latency=latency, beams=[(x0, 0, 0, 0)] * 4)
    bank.entries = [Bank.entry(0, 0, 9000, cfg["beams"], line=i) for i in range(4)]
    return bank


def axis_bank(cfg, latency, t0):
    """A one-element aperture on the unsteered beam axis from depth zero."""
    bank = base_bank(cfg)
    element = cfg["channels"] // 2
    x0, _ = bank.position(element)
    bank.set_rx(0, start=0, count=2000, latency=latency, beams=[(x0, 0, 0, t0)] * 4,
                aperture=[element])
    bank.entries = [Bank.entry(0, 0, latency + 2000 + 160, cfg["beams"], line=i)
                    for i in range(4)]
    return bank


def with_t0(bank, t0):
    for b in range(4):
        bank.set_beam_t0(0, b, t0)
    return bank


def listed_tx(bank, rx=0):
    return sorted({e & 0xFF for e in bank.entries if ((e >> 8) & 0xFF) == rx})


def oldest_t0(bank, over):
    """Time offset that puts the oldest bound at 1023 + over samples (to within 1/256)."""
    latency = bank.rx_field(0, 2) & 0xFFFF
    oldest0, _, _ = ring_values(with_t0(bank, 0), 0, bank.cfg["beams"], listed_tx(bank))
    return math.ceil((latency + oldest0 - RING_LAST - over) * 256)


def newest_t0(bank, over):
    """Time offset that puts the newest bound at L + over samples (to within 1/256)."""
    latency = bank.rx_field(0, 2) & 0xFFFF
    _, newest0, _ = ring_values(with_t0(bank, 0), 0, bank.cfg["beams"], listed_tx(bank))
    return math.floor((latency - newest0 + over) * 256)


def worst_bank(cfg):
    """Every profile used with every beam and element, the whole list."""
    bank = base_bank(cfg)
    bank.set_header(cfg["tx"], cfg["rx"])
    for t in range(cfg["tx"]):
        bank.set_tx(t, range(cfg["channels"]))
    for r in range(cfg["rx"]):
        bank.set_rx(r, start=r, count=3000, latency=700,
                    beams=[(0, 0, (b - 1) * 2000, 64 * b) for b in range(4)])
    bank.entries = [Bank.entry(i % cfg["tx"], i % cfg["rx"], 5000, cfg["beams"], line=i)
                    for i in range(LIST_ENTRIES)]
    return bank


def group_entries(cfg, sizes, rx=0, pri=4000, line=0):
    """Entries of consecutive groups of the given sizes, a size of 1 being a single line."""
    entries = []
    for number, size in enumerate(sizes):
        for position in range(size):
            cpos = SINGLE if size == 1 else FIRST if position == 0 else \
                LAST if position == size - 1 else MIDDLE
            entries.append(Bank.entry(position % 4, rx, pri, cfg["beams"], line=line + number,
                                      cpos=cpos))
    return entries


def compound_worst_bank(cfg):
    """Every transmit profile diverging, every pair used, the whole list in groups of 16."""
    bank = worst_bank(cfg)
    tx_count, rx_count = cfg["tx"], cfg["rx"]
    for t in range(tx_count):
        bank.set_tx(t, range(cfg["channels"]), kind=DIVERGING,
                    source=(round((t - tx_count / 2) * 200), -15000), offset=-t)
    entries = []
    for index in range(LIST_ENTRIES):
        group, position = divmod(index, GROUP_MAX)
        tx = (position + GROUP_MAX * (group // rx_count)) % tx_count
        cpos = FIRST if position == 0 else LAST if position == GROUP_MAX - 1 else MIDDLE
        entries.append(Bank.entry(tx, group % rx_count, 5000, cfg["beams"], line=group, cpos=cpos))
    bank.entries = entries
    return bank


def wave_bank(cfg, maker, kind, angle=0, source=(0, 0), offset=0):
    """A ring test geometry whose entries use transmit profile 0 with the given wave."""
    bank = maker(cfg)
    bank.set_tx(0, range(cfg["channels"]), kind=kind, angle=angle, source=source, offset=offset)
    return bank


def random_ring_bank(cfg, rng):
    """A random geometry with its latency placed near one of the two ring bounds."""
    n = cfg["channels"]
    bank = base_bank(cfg, seed=rng.randrange(1 << 30))
    half = (n - 1) / 2 * cfg["pitch"]
    radius = rng.choice([None, 30000, 60000])
    for e in range(n):
        x = round((e - (n - 1) / 2) * cfg["pitch"])
        z = 0 if radius is None else -round(x * x / (2 * radius))
        bank.set_position(e, x, z)
    start = rng.randrange(0, 3000)
    count = rng.randrange(100, 16384 - start)
    beams = []
    for _ in range(4):
        origin = rng.randrange(-round(half), round(half) + 1)
        beams.append((origin, rng.choice([0, 0, rng.randrange(-3000, 3000)]),
                      rng.randrange(-8192, 8193), rng.randrange(-100 * 256, 500 * 256)))
    aperture = [e for e in range(n) if rng.random() < 0.8]
    bank.set_rx(0, speed=rng.randrange(44800, 52801), fnumber=rng.randrange(16, 49), start=start,
                count=count, latency=0, beams=beams, aperture=aperture)
    beam_count = rng.randrange(1, cfg["beams"] + 1)
    place_latency(bank, rng, start, count, beam_count)
    return bank


def place_latency(bank, rng, start, count, beam_count, pair_tx=()):
    """Set receive profile 0's latency near a ring bound, with a list of one entry."""
    oldest, newest, _ = ring_values(bank, 0, beam_count, pair_tx)
    if rng.random() < 0.5:
        latency = math.ceil(newest) + rng.randrange(-2, 3)
    else:
        latency = math.floor(RING_LAST - oldest) + rng.randrange(-2, 3)
    latency = min(max(latency, 2), 0xFFFF)
    bank.set_rx_field(0, 2, latency)
    bank.entries = [Bank.entry(0, 0, latency + start + count + 160, beam_count)]


def random_wave_bank(cfg, rng):
    """A random geometry and transmit wave with the latency placed near one of the ring bounds."""
    bank = random_ring_bank(cfg, rng)
    speed = bank.rx_field(0, 0) & 0xFFFF
    origin_z = min(s16(bank.rx_field(0, 4 + 3 * b) >> 16) for b in range(cfg["beams"]))
    if rng.random() < 0.5:
        wave = dict(kind=PLANE, angle=rng.randrange(-ANGLE_MAX, ANGLE_MAX + 1))
    else:
        nearest = origin_z - -(-4 * speed // 17)
        wave = dict(kind=DIVERGING, source=(rng.randrange(-30000, 30001),
                                            max(nearest - rng.randrange(0, 20000), -32768)))
    bank.set_tx(0, range(cfg["channels"]), offset=rng.randrange(-300 * 256, 300 * 256), **wave)
    entry = bank.entries[0]
    start, count = bank.rx_field(0, 1) & 0xFFFF, bank.rx_field(0, 1) >> 16
    beam_count = (entry >> 52) & 7
    bank.set_rx_field(0, 2, 0)
    place_latency(bank, rng, start, count, beam_count, [0])
    return bank


def cases(cfg, random_count, duty_count):
    n = cfg["channels"]
    out = []

    def add(name, bank, expected, probe=PROBE, exact=False):
        bank.finish()
        code, failed, ambiguous = evaluate(bank, probe)
        if code != expected or (ambiguous and not exact):
            sys.exit(f"build_images: case {name} evaluates to {code} {sorted(failed)}"
                     f"{' (ambiguous ring slack)' if ambiguous else ''}, meant {expected}")
        if expected != PASS and len(failed) != 1 and not name.startswith("lowest_"):
            sys.exit(f"build_images: case {name} fails {sorted(failed)}, meant one check")
        out.append((name, code, probe, bank))

    add("pass_basic", base_bank(cfg), PASS)

    bank = base_bank(cfg)
    bank.set_header(4, 4)
    bank.image[0] ^= 1
    add("bad_magic", bank, BAD_MAGIC)

    bank = base_bank(cfg)
    bank.finish()
    bank.fix_crc = False
    bank.image[4] ^= 0x00010000
    add("bad_image_crc", bank, BAD_IMAGE_CRC)

    bank = base_bank(cfg)
    bank.finish()
    bank.fix_crc = False
    bank.image[5] ^= 0x80000000
    add("bad_list_crc", bank, BAD_LIST_CRC)

    bank = base_bank(cfg)
    bank.finish()
    bank.fix_crc = False
    bank.entries[3] ^= 1 << 40
    add("bad_list_crc_entry", bank, BAD_LIST_CRC)

    # Format
    bank = base_bank(cfg)
    bank.set_header(0, 4)
    add("format_tx_count_zero", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_header(4, cfg["rx"] + 1)
    add("format_rx_count_over", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.entries = []
    add("format_length_zero", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.entries = [Bank.entry(i % 4, i % 4, 4000, 1, line=i) for i in range(LIST_ENTRIES)]
    bank.length = LIST_ENTRIES + 1
    add("format_length_over", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_tx(4, range(n))
    bank.entries[5] = Bank.entry(4, 1, 4000, 1)
    add("format_tx_index", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_rx(4)
    bank.entries[6] = Bank.entry(1, 4, 4000, 1)
    add("format_rx_index", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.entries[2] = Bank.entry(1, 2, 4000, 0)
    add("format_beams_zero", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.entries[2] = Bank.entry(1, 2, 4000, cfg["beams"] + 1)
    add("format_beams_over", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_rx_field(1, 1, 100)
    add("format_count_zero", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_rx(2, start=14385, count=2000, latency=600)
    bank.entries = [Bank.entry(0, 2, 30000, cfg["beams"])]
    add("format_depth_over", bank, BAD_FORMAT)
    bank = base_bank(cfg)
    bank.set_rx(2, start=14384, count=2000, latency=600)
    bank.entries = [Bank.entry(0, 2, 30000, cfg["beams"])]
    add("pass_depth_limit", bank, PASS)
    bank = base_bank(cfg)
    bank.set_rx(3, start=0, latency=1, beams=[(0, 0, 0, -200 * 256)] * 4)
    add("format_latency_start", bank, BAD_FORMAT)

    # Map and mask
    bank = base_bank(cfg)
    mapping = bank.get_map()
    mapping[1] = mapping[0]
    bank.set_map(mapping)
    add("map_duplicate", bank, BAD_MAP)
    bank = base_bank(cfg)
    mapping = bank.get_map()
    mapping[n - 1] = n
    bank.set_map(mapping)
    for index in range(4):
        bank.set_rx(index, aperture=range(n - 1))
        bank.set_tx(index, range(n - 1))
    add("map_range", bank, BAD_MAP)
    bank = base_bank(cfg)
    channel = bank.get_map()[5]
    bank.set_mask([c for c in range(n) if c != channel])
    for t in range(4):
        bank.set_tx(t, [e for e in range(n) if e != 5])
    add("masked_rx", bank, MASKED_ELEMENT)
    bank = base_bank(cfg)
    channel = bank.get_map()[5]
    bank.set_mask([c for c in range(n) if c != channel])
    for r in range(4):
        bank.set_rx(r, aperture=[e for e in range(n) if e != 5])
    add("masked_tx", bank, MASKED_ELEMENT)
    bank = base_bank(cfg)
    channel = bank.get_map()[5]
    bank.set_mask([c for c in range(n) if c != channel])
    for r in range(4):
        bank.set_rx(r, aperture=[e for e in range(n) if e != 5])
    for t in range(4):
        bank.set_tx(t, [e for e in range(n) if e != 5])
    bank.set_tx(3, range(n))
    bank.set_rx(3, aperture=range(n))
    bank.entries = [e for e in bank.entries if (e & 0xFF) != 3 and ((e >> 8) & 0xFF) != 3]
    add("pass_masked_unused", bank, PASS)

    # Speed and F-number
    for name, speed, expected in (("speed_low", 44799, BAD_SPEED), ("speed_high", 52801, BAD_SPEED),
                                  ("pass_speed_min", 44800, PASS), ("pass_speed_max", 52800, PASS)):
        bank = base_bank(cfg)
        bank.set_rx(1, speed=speed)
        add(name, bank, expected)
    bank = base_bank(cfg)
    bank.set_rx(2, fnumber=15)
    add("fnumber_low", bank, BAD_FNUMBER)

    # Ring range
    add("pass_phased_45", phased_bank(cfg), PASS)
    add("pass_edge_line", edge_bank(cfg), PASS)
    for maker, label in ((phased_bank, "phased"), (edge_bank, "edge")):
        bank = maker(cfg)
        add(f"ring_{label}_oldest_one_over", with_t0(bank, oldest_t0(bank, 1.0)), RING_RANGE)
        bank = maker(cfg)
        add(f"ring_{label}_oldest_just_over", with_t0(bank, oldest_t0(bank, 1 / 256)), RING_RANGE)
        bank = maker(cfg)
        add(f"pass_{label}_oldest_quarter", with_t0(bank, oldest_t0(bank, -0.25)), PASS)
        bank = maker(cfg)
        add(f"ring_{label}_newest_one_over", with_t0(bank, newest_t0(bank, 1.0)), RING_RANGE)
        bank = maker(cfg)
        add(f"ring_{label}_newest_just_over", with_t0(bank, newest_t0(bank, 4 / 256)), RING_RANGE)
        bank = maker(cfg)
        add(f"pass_{label}_newest_quarter", with_t0(bank, newest_t0(bank, -0.25)), PASS)

    # One element on the beam axis, where the fixed-point geometry is exact
    for latency, t0, expected, name in (
            (1020, 0, PASS, "pass_ring_1023"), (1020, -256, RING_RANGE, "ring_1024"),
            (3000, 1980 * 256, PASS, "pass_ring_1023_late"),
            (3000, 1979 * 256, RING_RANGE, "ring_1024_late"),
            (5, 0, PASS, "pass_newest_smallest_latency"), (4, 0, RING_RANGE, "ring_newest_latency_below"),
            (9, 896, PASS, "pass_newest_smallest_offset"),
            (8, 896, RING_RANGE, "ring_newest_offset_below")):
        add(name, axis_bank(cfg, latency, t0), expected, exact=True)

    bank = edge_bank(cfg, latency=160)
    bank.set_rx_field(0, 1, 2000 << 16)
    add("pass_edge_short_line", bank, PASS)
    bank = edge_bank(cfg, latency=40)
    bank.set_rx_field(0, 1, 2000 << 16)
    add("ring_edge_short_line", bank, RING_RANGE)

    # PRI
    bank = base_bank(cfg)
    bank.entries[1] = Bank.entry(1, 1, 600 + 0 + 2000 + 160, 1)
    add("pass_pri_limit", bank, PASS)
    bank = base_bank(cfg)
    bank.entries[1] = Bank.entry(1, 1, 600 + 0 + 2000 + 159, 1)
    add("pri_below", bank, BAD_PRI)

    # Transmit waveforms against the safety limits
    def tx_case(name, expected, segments=((8, 1), (8, 2)), hv=1, **limits):
        bank = base_bank(cfg)
        bank.set_tx(1, range(n), segments=segments, hv=hv)
        bank.limits.update(limits)
        add(name, bank, expected)

    tx_case("pass_tx_burst_limit", PASS, segments=((500, 1), (100, 0), (500, 2)), burst_max=1000)
    tx_case("tx_burst_over", TX_LIMIT, segments=((500, 1), (100, 0), (501, 2)), burst_max=1000)
    tx_case("pass_tx_segment_min", PASS, segments=((8, 1), (8, 0), (8, 2)))
    tx_case("tx_segment_short", TX_LIMIT, segments=((8, 1), (7, 0), (8, 2)))
    tx_case("tx_level_three", TX_LIMIT, segments=((8, 1), (8, 3)))
    tx_case("pass_tx_after_end", PASS, segments=((8, 1), (0, 0), (3, 3)))
    tx_case("pass_tx_64_segments", PASS, segments=[(8, 1 + i % 2) for i in range(64)])
    tx_case("pass_tx_hv_limit", PASS, hv=2, hv_max=2)
    tx_case("tx_hv_over", TX_LIMIT, hv=3, hv_max=2)
    tx_case("pass_tx_hv_zero", PASS, hv=0, hv_max=1)
    bank = base_bank(cfg)
    for index in range(4):
        bank.set_tx(index, range(n), hv=0)
    bank.limits.update(hv_max=0)
    bank.set_tx(2, range(n), hv=1)
    add("tx_hv_over_zero", bank, TX_LIMIT)
    bank = base_bank(cfg)
    bank.set_tx(3, range(n), segments=((4, 3),), hv=3)
    bank.entries = [e for e in bank.entries if (e & 0xFF) != 3]
    add("pass_tx_unused_bad", bank, PASS)

    # Transmit end against the next setup window, the disabled element 4 delayed the most
    for extra, expected, name in ((0, PASS, "pass_tx_end_limit"), (1, BAD_PRI, "tx_end_over")):
        bank = base_bank(cfg)
        bank.set_rx(1, count=100, latency=600)
        pri = 600 + 100 + 160
        delays = {e: 0 for e in range(n)}
        delays[3], delays[4] = 1000, 16383
        length = 10 * (pri - SETUP_FRAMES) - TX_LATENCY - 1000 + extra
        bank.set_tx(1, [e for e in range(n) if e != 4], segments=((16, 1), (length - 16, 0)),
                    delays=delays)
        bank.entries[1] = Bank.entry(1, 1, pri, 1)
        add(name, bank, expected)

    # Duty: a B-mode run then a Doppler ensemble, with the heaviest window in the Doppler part
    def duty_bank(doppler_tx=1, length=24, **limits):
        bank = base_bank(cfg)
        bank.set_tx(1, range(n), segments=((1000, 1), (1000, 2)))
        bank.set_tx(2, range(n), segments=((1000, 1), (1001, 2)))
        bank.entries = [Bank.entry(0, 0, 2800, 1, line=i) for i in range(length * 2 // 3)]
        bank.entries += [Bank.entry(doppler_tx, 0, 2800, 1, line=i)
                         for i in range(length - len(bank.entries))]
        bank.limits.update(dict(burst_max=2001, block_log2=16, blocks=4, duty_max=24080))
        bank.limits.update(limits)
        return bank

    add("pass_duty_list_limit", duty_bank(), PASS)
    add("duty_list_over", duty_bank(duty_max=24079), DUTY)
    bank = duty_bank()
    bank.entries[20] = Bank.entry(2, 0, 2800, 1)
    add("duty_list_entry_over", bank, DUTY)
    add("pass_duty_swap_limit", duty_bank(duty_used=24080 - 16196), PASS)
    add("duty_swap_over", duty_bank(duty_used=24080 - 16195), DUTY)
    # Group mode counts 17 old firings of two bursts each instead of 2
    bank = duty_bank(duty_max=100000, group_swap=1)
    bank.finish()
    used = {e & 0xFF for e in bank.entries}
    group_used = 100000 - duty_values(bank, bank.entries, used)[1]
    assert group_used > 0
    add("pass_duty_group_swap_limit", duty_bank(duty_max=100000, group_swap=1,
                                                duty_used=group_used), PASS)
    add("duty_group_swap_over", duty_bank(duty_max=100000, group_swap=1,
                                          duty_used=group_used + 1), DUTY)
    add("pass_duty_single_swap_group_over", duty_bank(duty_max=100000, group_swap=0,
                                                      duty_used=group_used + 1), PASS)
    for name, limits in (("laps", dict(block_log2=22, blocks=15)),
                         ("short", dict(block_log2=4, blocks=1)),
                         ("clip_low", dict(block_log2=1, blocks=2)),
                         ("clip_high", dict(block_log2=40, blocks=0)),
                         ("no_history", dict(block_log2=20, blocks=0))):
        bank = duty_bank(length=3, **limits)
        bank.finish()
        used = {e & 0xFF for e in bank.entries}
        bank.limits["duty_max"] = max(duty_values(bank, bank.entries, used))
        add(f"pass_duty_{name}_limit", bank, PASS)
        bank = duty_bank(length=3, **limits)
        bank.limits["duty_max"] = max(duty_values(bank, bank.entries, used)) - 1
        add(f"duty_{name}_over", bank, DUTY)

    # Random lists and limits near the duty bound
    rng = random.Random(1215)
    for number in range(duty_count):
        bank = base_bank(cfg)
        for index in range(4):
            segments = [(rng.randrange(8, 400), rng.randrange(3)) for _ in range(rng.randrange(1, 12))]
            bank.set_tx(index, range(n), segments=segments)
        bank.entries = [Bank.entry(rng.randrange(4), rng.randrange(4), rng.randrange(2760, 9000), 1)
                        for _ in range(rng.choice([rng.randrange(1, 48), rng.randrange(1, 600)]))]
        bank.limits.update(dict(block_log2=rng.randrange(4, 25), blocks=rng.randrange(16),
                                duty_used=rng.randrange(5000)))
        used = {e & 0xFF for e in bank.entries}
        bank.limits["duty_max"] = min(max(duty_values(bank, bank.entries, used)) +
                                      rng.choice([-1, 0, 0, 1, -100]), (1 << 24) - 1)
        bank.finish()
        code, _, _ = evaluate(bank, PROBE)
        add(f"random_duty_{number}", bank, code)

    # Probe and unsupported requests
    add("bad_probe", base_bank(cfg), BAD_PROBE, probe=PROBE ^ 1)
    for decimation in range(4):
        bank = base_bank(cfg)
        bank.set_rx(2, fmt=1 | (decimation << 2))
        add(f"pass_iq_decimation_{1 << decimation}", bank, PASS)
    for fmt in (2, 3):
        bank = base_bank(cfg)
        bank.set_rx(2, fmt=fmt)
        add(f"unsupported_format_{fmt}", bank, UNSUPPORTED)
    bank = base_bank(cfg)
    bank.set_rx(2, beams=[(0, 0, 0, 0), (0, 0, 8193, 0)])
    add("unsupported_angle", bank, UNSUPPORTED)
    bank = base_bank(cfg)
    bank.set_rx(2, beams=[(0, 0, -8192, 0), (0, 0, 8192, 0)])
    add("pass_angle_limit", bank, PASS)
    bank = base_bank(cfg)
    bank.set_rx(2, beams=[(0, 0, 0, 0)] + [(0, 0, 20000, 0)] * 3)
    bank.entries = [Bank.entry(2, 2, 4000, 1) if ((e >> 8) & 0xFF) == 2 else e for e in bank.entries]
    add("pass_angle_beyond_count", bank, PASS)

    # Unused profiles are not checked, and the lowest code wins
    bank = base_bank(cfg)
    bank.set_rx_field(3, 0, 0)
    bank.set_rx_field(3, 2, 0x30000)
    bank.entries = [e for e in bank.entries if ((e >> 8) & 0xFF) != 3]
    add("pass_unused_rx", bank, PASS)
    bank = base_bank(cfg)
    bank.set_rx(1, speed=40000, fmt=2)
    add("lowest_speed_probe_iq", bank, BAD_SPEED, probe=PROBE ^ 2)

    add("pass_worst_case", worst_bank(cfg), PASS)

    # Compound groups
    bank = base_bank(cfg)
    bank.entries = group_entries(cfg, [1, 2, 1, 3, 4]) + bank.entries
    add("pass_group_mixed", bank, PASS)
    for name, sizes, expected in (("pass_group_16", [GROUP_MAX], PASS),
                                  ("group_17", [GROUP_MAX + 1], BAD_GROUP),
                                  ("pass_group_16_twice", [1, GROUP_MAX, GROUP_MAX, 1], PASS),
                                  ("group_17_after_16", [GROUP_MAX, GROUP_MAX + 1], BAD_GROUP)):
        bank = base_bank(cfg)
        bank.entries = group_entries(cfg, sizes)
        add(name, bank, expected)
    for name, index, cpos in (("group_middle_after_single", 1, MIDDLE),
                              ("group_last_after_single", 0, LAST),
                              ("group_single_inside", 3, SINGLE),
                              ("group_first_inside", 3, FIRST)):
        bank = base_bank(cfg)
        bank.entries = group_entries(cfg, [1, 4, 1])
        bank.entries[index] = (bank.entries[index] & ~(3 << 55)) | (cpos << 55)
        add(name, bank, BAD_GROUP)
    bank = base_bank(cfg)
    bank.entries = group_entries(cfg, [3, 2])
    bank.entries = bank.entries[1:] + bank.entries[:1]
    add("group_wrap_start", bank, BAD_GROUP)
    bank = base_bank(cfg)
    bank.entries = group_entries(cfg, [2, 3])[:-1]
    add("group_wrap_end", bank, BAD_GROUP)
    bank = base_bank(cfg)
    bank.entries = group_entries(cfg, [2, 1, 3])
    bank.length = 4
    add("group_wrap_length", bank, BAD_GROUP)
    for name, field in (("group_two_rx", 8), ("group_two_lines", 16), ("group_two_beam_counts", 52)):
        bank = base_bank(cfg)
        bank.entries = group_entries(cfg, [4])
        width = {8: 0xFF, 16: 0xFFFF, 52: 7}[field]
        value = (bank.entries[2] >> field) & width
        value = 1 if field == 52 and cfg["beams"] > 1 else value ^ 1
        bank.entries[2] = (bank.entries[2] & ~(width << field)) | (value << field)
        add(name, bank, BAD_GROUP)
    acc = cfg["acc_depth"]
    for name, count, expected in (("pass_group_acc_depth", acc, PASS),
                                  ("group_acc_depth_over", acc + 1, BAD_GROUP)):
        if acc + 1 > 16384 and expected != PASS:
            continue
        bank = base_bank(cfg)
        bank.set_rx(1, start=0, count=count, latency=600)
        bank.entries = group_entries(cfg, [2], rx=1, pri=600 + count + 160)
        add(name, bank, expected)
    bank = base_bank(cfg)
    bank.set_rx(1, count=acc + 1 if acc < 16384 else 16384, latency=600)
    bank.entries = [Bank.entry(0, 1, 600 + 16384 + 160, cfg["beams"])] + group_entries(cfg, [2])
    add("pass_single_beyond_acc_depth", bank, PASS)
    for name, shift, expected in (("pass_shift_4", SHIFT_MAX, PASS), ("shift_5", SHIFT_MAX + 1, BAD_FORMAT),
                                  ("shift_7", 7, BAD_FORMAT)):
        bank = base_bank(cfg)
        bank.set_rx(2, shift=shift)
        add(name, bank, expected)

    # Transmit wave fields
    for name, wave, expected in (
            ("wave_kind_3", dict(kind=3), BAD_WAVE),
            ("pass_plane_angle_limit", dict(kind=PLANE, angle=ANGLE_MAX), PASS),
            ("pass_plane_angle_limit_negative", dict(kind=PLANE, angle=-ANGLE_MAX), PASS),
            ("plane_angle_over", dict(kind=PLANE, angle=ANGLE_MAX + 1), BAD_WAVE),
            ("plane_angle_over_negative", dict(kind=PLANE, angle=-ANGLE_MAX - 1), BAD_WAVE),
            ("pass_focused_ignores_angle", dict(kind=FOCUSED, angle=20000, source=(5, 7)), PASS),
            ("pass_diverging_behind", dict(kind=DIVERGING, source=(0, -20000)), PASS)):
        bank = base_bank(cfg)
        bank.set_tx(2, range(n), **wave)
        add(name, bank, expected)
    bank = base_bank(cfg)
    bank.set_tx(3, range(n), kind=3)
    bank.entries = [e for e in bank.entries if (e & 0xFF) != 3]
    add("pass_wave_unused_bad", bank, PASS)
    for name, zv, expected in (("diverging_source_on_array", 0, BAD_WAVE),
                               ("diverging_source_in_front", 1, BAD_WAVE)):
        bank = base_bank(cfg)
        for r in range(4):
            bank.set_rx(r, beams=[(0, 20000, 0, 0)] * 4, latency=1300)
        bank.entries = [Bank.entry(t % 4, t % 4, 5000, cfg["beams"], line=t) for t in range(8)]
        bank.set_tx(2, range(n), kind=DIVERGING, source=(0, zv))
        add(name, bank, expected)

    # Virtual-source bound, 17 (oz - zv) >= 4 c, at a speed where it is met exactly
    speed = 17 * 2899
    for name, zv, expected in (("pass_source_bound", -(4 * speed // 17), PASS),
                               ("source_bound_one_over", -(4 * speed // 17) + 1, BAD_WAVE)):
        bank = base_bank(cfg)
        bank.set_rx(1, speed=speed)
        bank.set_tx(1, range(n), kind=DIVERGING, source=(1000, zv))
        add(name, bank, expected)
    bank = base_bank(cfg)
    bank.set_rx(1, beams=[(0, -5000, 0, 0)] * 4, latency=700)
    bank.set_tx(1, range(n), kind=DIVERGING, source=(0, -1000))
    add("source_in_front_of_beam_origin", bank, BAD_WAVE)
    for beam_count, expected, name in ((2, BAD_WAVE, "source_bound_second_beam"),
                                       (1, PASS, "pass_source_bound_beyond_count")):
        bank = base_bank(cfg)
        bank.set_rx(1, speed=speed, beams=[(0, 0, 0, 0), (0, -1, 0, 0), (0, 0, 0, 0), (0, 0, 0, 0)])
        bank.set_tx(1, range(n), kind=DIVERGING, source=(1000, -(4 * speed // 17)))
        bank.entries = [Bank.entry(1, 1, 4000, beam_count)] + \
            [e for e in bank.entries if ((e >> 8) & 0xFF) != 1]
        add(name, bank, expected)

    # Ring bounds with a transmit term, at the bound less a quarter sample and one sample over
    waves = ((phased_bank, "phased", (("plane", dict(kind=PLANE, angle=7000)),
                                      ("plane_offset", dict(kind=PLANE, angle=6000, offset=-300)))),
             (edge_bank, "edge", (("plane", dict(kind=PLANE, angle=1000)),
                                  ("plane_offset", dict(kind=PLANE, angle=-1500, offset=-300)))))
    common = (("diverging", dict(kind=DIVERGING, source=(4000, -14000))),
              ("diverging_offset", dict(kind=DIVERGING, source=(-9000, -30000), offset=700)),
              ("focused_offset", dict(kind=FOCUSED, offset=-2000)))
    for maker, shape, own in waves:
        for label, wave in own + common:
            for bound, finder in (("oldest", oldest_t0), ("newest", newest_t0)):
                for over, expected, suffix in ((-0.25, PASS, "quarter"), (1.0, RING_RANGE, "one_over")):
                    bank = wave_bank(cfg, maker, **wave)
                    bank = with_t0(bank, finder(bank, over))
                    tag = "pass_" if expected == PASS else ""
                    add(f"{tag}wave_{label}_{shape}_{bound}_{suffix}", bank, expected)

    add("pass_compound_worst_case", compound_worst_bank(cfg), PASS)

    # Random banks near the ring bounds, too-close cases drawn again
    def add_random_ring(prefix, seed, count, make_bank):
        rng = random.Random(seed)
        built = 0
        while built < count:
            bank = make_bank(cfg, rng)
            bank.finish()
            code, failed, ambiguous = evaluate(bank, PROBE)
            if ambiguous or not failed <= {RING_RANGE}:
                continue
            add(f"{prefix}_{built}", bank, code)
            built += 1

    # Random geometries near the ring bounds
    add_random_ring("random_ring", 2026, random_count, random_ring_bank)

    # Random lists of groups, most of them well formed, a few with one entry changed
    rng = random.Random(2028)
    for number in range(random_count // 3):
        sizes = [rng.choice([1, 1, 2, 3, rng.randrange(2, GROUP_MAX + 1)])
                 for _ in range(rng.randrange(1, 30))]
        bank = base_bank(cfg)
        bank.entries = group_entries(cfg, sizes, rx=rng.randrange(4), line=rng.randrange(1000))
        if rng.random() < 0.6:
            index = rng.randrange(len(bank.entries))
            bank.entries[index] = (bank.entries[index] & ~(3 << 55)) | (rng.randrange(4) << 55)
        bank.finish()
        code, _, _ = evaluate(bank, PROBE)
        add(f"random_group_{number}", bank, code)

    # Random geometries and waves near the ring bounds
    add_random_ring("random_wave_ring", 2027, random_count // 2, random_wave_bank)

    # Largest difference of the fixed-point transmit terms from float64
    worst, pairs = 0.0, 0
    for _, _, _, bank in out:
        listed = bank.entries[:min(bank.image[3] & 0x1FFF, LIST_ENTRIES)]
        named = {(e & 0xFF, (e >> 8) & 0xFF, min((e >> 52) & 7, cfg["beams"])) for e in listed}
        for tx, rx, beams in named:
            if tx < cfg["tx"] and rx < cfg["rx"] and bank.wave(tx)[0] in (PLANE, DIVERGING):
                kind, angle, _, _ = bank.wave(tx)
                for beam in range(beams):
                    if abs(s16(bank.rx_field(rx, 5 + 3 * beam))) <= ANGLE_MAX and \
                            (kind != PLANE or abs(angle) <= ANGLE_MAX):
                        worst = max(worst, transmit_error(bank, tx, rx, beam))
                        pairs += 1
    print(f"build_images: transmit terms of {pairs} pairs and beams within {worst * 256:.2f}/256 "
          f"sample of float64")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", choices=sorted(CONFIGS), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--random", type=int, default=60, help="random ring cases")
    parser.add_argument("--random-duty", type=int, default=12, help="random duty cases")
    parser.add_argument("--pair-vectors", type=int, default=0,
                        help="write this many transmit term vectors instead of the cases")
    args = parser.parse_args()
    cfg = CONFIGS[args.config]
    if args.pair_vectors:
        os.makedirs(args.out, exist_ok=True)
        pair_vectors(os.path.join(args.out, "pair_vectors.txt"), args.pair_vectors, 1961)
        return
    os.makedirs(args.out, exist_ok=True)
    built = cases(cfg, args.random, args.random_duty)
    manifest = os.path.join(args.out, "cases.txt")
    with open(manifest, "w") as handle:
        for name, code, probe, bank in built:
            image_path = os.path.join(args.out, f"{name}.image.hex")
            list_path = os.path.join(args.out, f"{name}.list.hex")
            bank.write(image_path, list_path)
            limits = " ".join(str(bank.limits[key]) for key in
                              ("burst_max", "hv_max", "block_log2", "blocks", "duty_max", "duty_used",
                               "group_swap"))
            handle.write(f"{name} {code} {probe:02x} {image_path} {list_path} {limits}\n")
            print(f"build_images: {args.config} {name} expects code {code}")
    print(f"build_images: {len(built)} cases written to {manifest}")


if __name__ == "__main__":
    main()
