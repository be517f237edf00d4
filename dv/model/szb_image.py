# Bank image and firing list builder

import math
import zlib
from dataclasses import dataclass, field

import numpy as np

MAGIC = 0x535A4246
WINDOW_ENTRIES = 64
GAIN_POINTS = 64
FIR_HALF = 16
MAX_ELEMENTS = 128
TX_PROFILE_WORDS = 128
RX_PROFILE_WORDS = 64
TX_BASE = 256
MAP_BASE = 16
MASK_BASE = 48
WINDOW_BASE = 64
POSITION_BASE = 128
LIST_DEPTH = 4096
SAMPLE_RATE = 42.5e6


@dataclass(frozen=True)
class Build:
    name: str
    channels: int
    lanes: int
    beams: int
    tx_profiles: int
    rx_profiles: int
    image_words: int
    accumulator_depth: int

    @property
    def rx_base(self):
        return TX_BASE + TX_PROFILE_WORDS * self.tx_profiles

    @property
    def used_words(self):
        return self.rx_base + RX_PROFILE_WORDS * self.rx_profiles


FULL = Build("full", 128, 16, 4, 64, 64, 16384, 16384)
REDUCED = Build("reduced", 16, 2, 2, 16, 16, 4096, 4096)
BUILDS = {"full": FULL, "reduced": REDUCED}


@dataclass
class Beam:
    origin_um: tuple = (0, 0)
    angle: int = 0
    t0: int = 0


@dataclass
class RxProfile:
    speed: int = 1540 * 32
    fnumber: int = 32
    start: int = 0
    count: int = 256
    latency: int = 0
    fmt: int = 0
    decimation: int = 0
    shift: int = 0
    nco: int = 0
    beams: list = field(default_factory=list)
    aperture: list = field(default_factory=list)
    fir: list = field(default_factory=lambda: [0] * FIR_HALF)
    gain: list = field(default_factory=lambda: [4096] * GAIN_POINTS)


FOCUSED = 0
PLANE = 1
DIVERGING = 2


@dataclass
class Wave:
    """Transmit wave of a transmit profile (words 101 to 104).

    kind is FOCUSED, PLANE or DIVERGING (3 is kept as given so that the
    validator model can reject it), angle the plane-wave angle in units of
    2 pi / 65,536 rad, source_um the virtual source (x_v, z_v) in micrometres
    and t_w the wave time offset in samples with 8 fraction bits.
    """
    kind: int = FOCUSED
    angle: int = 0
    source_um: tuple = (0, 0)
    t_w: int = 0


@dataclass
class TxProfile:
    delays: list = field(default_factory=lambda: [0] * MAX_ELEMENTS)
    enable: list = field(default_factory=list)
    segments: list = field(default_factory=lambda: [(20, 1), (20, 2)])
    hv_level: int = 0
    wave: Wave = field(default_factory=Wave)


SINGLE = 0
FIRST = 1
MIDDLE = 2
LAST = 3


@dataclass
class Entry:
    """Firing-list entry; position is the compound position (SINGLE to LAST)."""
    tx: int = 0
    rx: int = 0
    line: int = 0
    pri: int = 4096
    beams: int = 1
    position: int = SINGLE

    def words(self):
        word0 = (self.tx & 0xFF) | (self.rx & 0xFF) << 8 | (self.line & 0xFFFF) << 16
        word1 = (self.pri & 0xFFFFF) | (self.beams & 0x7) << 20 | (self.position & 3) << 23
        return word0, word1

    @classmethod
    def from_words(cls, word0, word1):
        return cls(tx=word0 & 0xFF, rx=(word0 >> 8) & 0xFF, line=(word0 >> 16) & 0xFFFF,
                   pri=word1 & 0xFFFFF, beams=(word1 >> 20) & 0x7, position=(word1 >> 23) & 3)


@dataclass
class Image:
    build: Build
    probe_id: int = 0
    element_map: list = field(default_factory=list)
    mask: list = field(default_factory=list)
    positions_um: list = field(default_factory=list)
    window: list = field(default_factory=lambda: [65535] * WINDOW_ENTRIES)
    tx_profiles: list = field(default_factory=list)
    rx_profiles: list = field(default_factory=list)
    entries: list = field(default_factory=list)


# Field packing helpers
def _u16(value):
    value = int(value)
    if not -32768 <= value <= 65535:
        raise ValueError(f"value {value} does not fit 16 bits")
    return value & 0xFFFF


def _s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def _pack_pairs(words, base, values):
    for index, value in enumerate(values):
        word = base + index // 2
        shift = 16 * (index % 2)
        words[word] |= _u16(value) << shift


def _unpack_pairs(words, base, count, signed=False):
    values = []
    for index in range(count):
        value = (int(words[base + index // 2]) >> (16 * (index % 2))) & 0xFFFF
        values.append(_s16(value) if signed else value)
    return values


def _pack_bits(words, base, bits):
    for bit in bits:
        words[base + bit // 32] |= 1 << (bit % 32)


def _unpack_bits(words, base, count):
    return [bit for bit in range(count) if (int(words[base + bit // 32]) >> (bit % 32)) & 1]


def crc32_words(words):
    data = np.asarray(words, dtype="<u4").tobytes()
    return zlib.crc32(data) & 0xFFFFFFFF


def list_words(entries):
    flat = []
    for entry in entries:
        flat.extend(entry.words())
    return flat


def encode_image(image):
    build = image.build
    words = [0] * build.used_words

    # Header
    words[0] = MAGIC
    words[1] = image.probe_id & 0xFF
    words[2] = (len(image.tx_profiles) & 0xFF) | (len(image.rx_profiles) & 0xFF) << 8
    words[3] = len(image.entries) & 0x1FFF

    # Probe section
    for element, channel in enumerate(image.element_map):
        words[MAP_BASE + element // 4] |= (channel & 0xFF) << (8 * (element % 4))
    _pack_bits(words, MASK_BASE, image.mask)
    _pack_pairs(words, WINDOW_BASE, image.window)
    for element, (x_um, z_um) in enumerate(image.positions_um):
        words[POSITION_BASE + element] = _u16(x_um) | _u16(z_um) << 16

    # Transmit profiles
    for index, profile in enumerate(image.tx_profiles):
        base = TX_BASE + TX_PROFILE_WORDS * index
        _pack_pairs(words, base, [delay & 0x3FFF for delay in profile.delays])
        _pack_bits(words, base + 64, profile.enable)
        segments = [(duration & 0x3FFF) | (level & 3) << 14 for duration, level in profile.segments]
        _pack_pairs(words, base + 68, segments[:64])
        words[base + 100] = profile.hv_level & 3
        wave = profile.wave
        words[base + 101] = wave.kind & 3
        words[base + 102] = _u16(wave.angle)
        words[base + 103] = _u16(wave.source_um[0]) | _u16(wave.source_um[1]) << 16
        words[base + 104] = int(wave.t_w) & 0xFFFFFFFF

    # Receive profiles
    for index, profile in enumerate(image.rx_profiles):
        base = build.rx_base + RX_PROFILE_WORDS * index
        words[base + 0] = (profile.speed & 0xFFFF) | (profile.fnumber & 0xFF) << 16
        words[base + 1] = (profile.start & 0xFFFF) | (profile.count & 0xFFFF) << 16
        words[base + 2] = (profile.latency & 0xFFFF) | (profile.fmt & 3) << 16 \
            | (profile.decimation & 3) << 18 | (profile.shift & 7) << 20
        words[base + 3] = profile.nco & 0xFFFFFFFF
        for beam_index, beam in enumerate(profile.beams[:4]):
            words[base + 4 + 3 * beam_index] = _u16(beam.origin_um[0]) | _u16(beam.origin_um[1]) << 16
            words[base + 5 + 3 * beam_index] = _u16(beam.angle)
            words[base + 6 + 3 * beam_index] = int(beam.t0) & 0xFFFFFFFF
        _pack_bits(words, base + 16, profile.aperture)
        _pack_pairs(words, base + 20, profile.fir)
        _pack_pairs(words, base + 28, profile.gain)

    # Checksums over the image with words 4 and 5 as zero
    words[4] = crc32_words(words)
    words[5] = crc32_words(list_words(image.entries))
    return np.array(words, dtype=np.uint32)


def _s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def decode_image(words, build, list_entries=None):
    words = [int(word) for word in words]
    image = Image(build=build)
    image.probe_id = words[1] & 0xFF
    tx_count = words[2] & 0xFF
    rx_count = (words[2] >> 8) & 0xFF

    # Probe section
    image.element_map = [(words[MAP_BASE + e // 4] >> (8 * (e % 4))) & 0xFF for e in range(build.channels)]
    image.mask = _unpack_bits(words, MASK_BASE, build.channels)
    image.window = _unpack_pairs(words, WINDOW_BASE, WINDOW_ENTRIES)
    image.positions_um = [(_s16(words[POSITION_BASE + e]), _s16(words[POSITION_BASE + e] >> 16))
                          for e in range(build.channels)]

    # Transmit profiles
    for index in range(min(tx_count, build.tx_profiles)):
        base = TX_BASE + TX_PROFILE_WORDS * index
        profile = TxProfile()
        profile.delays = _unpack_pairs(words, base, MAX_ELEMENTS)
        profile.enable = _unpack_bits(words, base + 64, build.channels)
        raw = _unpack_pairs(words, base + 68, 64)
        profile.segments = []
        for segment in raw:
            if segment & 0x3FFF == 0:
                break
            profile.segments.append((segment & 0x3FFF, segment >> 14))
        profile.hv_level = words[base + 100] & 3
        source = words[base + 103]
        profile.wave = Wave(kind=words[base + 101] & 3, angle=_s16(words[base + 102]),
                            source_um=(_s16(source), _s16(source >> 16)), t_w=_s32(words[base + 104]))
        image.tx_profiles.append(profile)

    # Receive profiles
    for index in range(min(rx_count, build.rx_profiles)):
        image.rx_profiles.append(decode_rx_profile(words, build, index))

    if list_entries is not None:
        image.entries = list(list_entries)
    return image


def decode_rx_profile(words, build, index):
    base = build.rx_base + RX_PROFILE_WORDS * index
    profile = RxProfile()
    profile.speed = words[base] & 0xFFFF
    profile.fnumber = (words[base] >> 16) & 0xFF
    profile.start = words[base + 1] & 0xFFFF
    profile.count = (words[base + 1] >> 16) & 0xFFFF
    profile.latency = words[base + 2] & 0xFFFF
    profile.fmt = (words[base + 2] >> 16) & 3
    profile.decimation = (words[base + 2] >> 18) & 3
    profile.shift = (words[base + 2] >> 20) & 7
    profile.nco = words[base + 3]
    profile.beams = []
    for beam_index in range(4):
        origin = words[base + 4 + 3 * beam_index]
        profile.beams.append(Beam(origin_um=(_s16(origin), _s16(origin >> 16)),
                                  angle=_s16(words[base + 5 + 3 * beam_index]),
                                  t0=_s32(words[base + 6 + 3 * beam_index])))
    profile.aperture = _unpack_bits(words, base + 16, MAX_ELEMENTS)
    profile.fir = _unpack_pairs(words, base + 20, FIR_HALF, signed=True)
    profile.gain = _unpack_pairs(words, base + 28, GAIN_POINTS)
    return profile


def decode_list(list_values):
    return [Entry.from_words(int(value) & 0xFFFFFFFF, int(value) >> 32) for value in list_values]


# Hex files
def write_image_hex(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{int(word):08x}\n")


def write_list_hex(path, entries):
    with open(path, "w") as handle:
        for entry in entries:
            word0, word1 = entry.words()
            handle.write(f"{word1:08x}{word0:08x}\n")


def read_image_hex(path):
    with open(path) as handle:
        return np.array([int(line, 16) for line in handle if line.strip()], dtype=np.uint32)


def read_list_hex(path):
    with open(path) as handle:
        return decode_list([int(line, 16) for line in handle if line.strip()])


# Probe helpers
ROUNDINGS = ("even", "away")


def whole_um(value, rounding="even"):
    """Position rounded to a whole micrometre, ties to even or away from zero."""
    if rounding == "even":
        return int(round(value))
    if rounding == "away":
        return int(math.copysign(math.floor(abs(value) + 0.5), value))
    raise ValueError(f"unknown position rounding {rounding!r}, expected one of {', '.join(ROUNDINGS)}")


def linear_positions(elements, pitch_um, rounding="even"):
    centre = (elements - 1) / 2
    return [(whole_um((e - centre) * pitch_um, rounding), 0) for e in range(elements)]


def hann_window():
    return [int(round(65535 * 0.5 * (1 + math.cos(math.pi * i / WINDOW_ENTRIES))))
            for i in range(WINDOW_ENTRIES)]


def rect_window():
    return [65535] * WINDOW_ENTRIES


def gain_curve(start=1.0, end=None):
    end = start if end is None else end
    values = []
    for index in range(GAIN_POINTS):
        value = start + (end - start) * index / (GAIN_POINTS - 1)
        values.append(min(65535, max(0, int(round(value * 4096)))))
    return values


def angle_units(degrees):
    return int(round(degrees / 360.0 * 65536))


def speed_units(metres_per_second):
    return int(round(metres_per_second * 32))


def fnumber_units(fnumber):
    return int(round(fnumber * 16))
