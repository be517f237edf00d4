#!/usr/bin/env python3
"""Stimulus and checks for the delay generator unit test."""

import argparse
import math
import os
import sys
import types

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))))

from dv.model.szb_dgen_model import DelayGenerator  # noqa: E402
from dv.model.szb_image import Beam, RxProfile, Wave  # noqa: E402

FS = 42.5e6
SETUP_FRAMES = 128
LOAD_RX = 384
LOAD_TX_WAVE = 256 + 101
RING = 1024
WINDOW_BASE = 64
POSITION_BASE = 128
PHASE_BITS = 6
PRIME_FRAMES = 4
REC_SAMPLE = 5

BUILDS = {
    "reduced": {"elems": 16, "beams": 2},
    "full": {"elems": 128, "beams": 4},
}

# Fixed-point model written from the delay arithmetic specification
CORDIC_STEPS = 30
ARCTAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 32) for i in range(CORDIC_STEPS)]
CORDIC_GAIN = 1.0
for _i in range(CORDIC_STEPS):
    CORDIC_GAIN /= math.sqrt(1 + 2.0 ** (-2 * _i))
CORDIC_X0 = round(CORDIC_GAIN * 2 ** 30)


def cordic(theta):
    x, y, z = CORDIC_X0, 0, theta * 2 ** 16
    for i in range(CORDIC_STEPS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ARCTAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ARCTAN[i]
    return x, y


FOCUSED, PLANE, DIVERGING = 0, 1, 2
FOCUSED_WAVE = {"kind": FOCUSED, "angle": 0, "source": (0, 0), "offset": 0}


def model_tau(prof, b, m, fx, fz):
    """Transmit term TAU with 12 fraction bits, from the coherent compounding rules."""
    wave = prof["wave"]
    k_scale = (1360 << 32) // prof["speed"]
    if wave["kind"] == FOCUSED:
        return 2048 * m
    if wave["kind"] == PLANE:
        ca, sa = cordic(wave["angle"])
        cd, _ = cordic(prof["beams"][b]["angle"] - wave["angle"])
        ox, oz = prof["beams"][b]["origin"]
        a_b = (((k_scale * ox) >> 20) * sa + ((k_scale * oz) >> 20) * ca + 2 ** 29) >> 30
        return a_b + ((m * cd + 2 ** 18) >> 19)
    xv, zv = wave["source"]
    vx = (k_scale * xv) >> 20
    vz = (k_scale * zv) >> 20
    gx = (fx >> 20) - vx
    gz = (fz >> 20) - vz
    return math.isqrt(gx * gx + gz * gz) - math.isqrt(vx * vx + vz * vz)


def model_exact(prof, b, e, m):
    k_scale = (1360 << 32) // prof["speed"]
    cos_b, sin_b = cordic(prof["beams"][b]["angle"])
    ox, oz = prof["beams"][b]["origin"]
    x, z = prof["positions"][e]
    fx = k_scale * ox + 2 * m * sin_b
    fz = k_scale * oz + 2 * m * cos_b
    dx = (fx >> 20) - ((k_scale * x) >> 20)
    dz = (fz >> 20) - ((k_scale * z) >> 20)
    root = math.isqrt(dx * dx + dz * dz)
    tau = model_tau(prof, b, m, fx, fz)
    return ((tau + root + 8) >> 4) + prof["beams"][b]["t0"] + prof["wave"]["offset"]


def model_weight(prof, nb, b, e, seg_start):
    if b >= nb or not prof["enable"][e]:
        return 0, False
    k_scale = (1360 << 32) // prof["speed"]
    a = abs(prof["positions"][e][0] - prof["beams"][b]["origin"][0])
    p = k_scale * prof["fnum"] * a
    if seg_start > 16:
        d = seg_start - 16
        active = p <= d * 2 ** 34
        idx = min(63, p // (d * 2 ** 28))
    else:
        active = a == 0
        idx = 0
    return (prof["window"][idx] if active else 0), active


def float_tau(prof, k, fx, fz, r):
    """Transmit term of the float64 reference, in samples."""
    wave = prof["wave"]
    if wave["kind"] == FOCUSED:
        return r
    if wave["kind"] == PLANE:
        alpha = wave["angle"] * 2 * math.pi / 65536
        return fx * math.sin(alpha) + fz * math.cos(alpha)
    xv, zv = [k * v * 1e-6 for v in wave["source"]]
    return math.hypot(fx - xv, fz - zv) - math.hypot(xv, zv)


def float_delay(prof, b, e, m):
    k = FS / (prof["speed"] / 32.0)
    theta = prof["beams"][b]["angle"] * 2 * math.pi / 65536
    ox, oz = [v * 1e-6 for v in prof["beams"][b]["origin"]]
    x, z = [v * 1e-6 for v in prof["positions"][e]]
    r = m / 2
    fx = k * ox + r * math.sin(theta)
    fz = k * oz + r * math.cos(theta)
    offset = (prof["beams"][b]["t0"] + prof["wave"]["offset"]) / 256
    return float_tau(prof, k, fx, fz, r) + math.hypot(fx - k * x, fz - k * z) + offset


def ring_terms(prof, wave, nb):
    """Largest newest-sample and oldest-sample terms of the ring bounds, without t_w.

    The bounds are those of the validation specification with the transmit
    term T = tau - r of the coherent compounding specification, in float64.
    """
    k = FS / (prof["speed"] / 32.0)
    trial = dict(prof, wave=wave)
    first = prof["start"] / 2
    last = (prof["start"] + prof["count"] - 1) / 2
    newest = -math.inf
    oldest = -math.inf
    for b in range(nb):
        beam = prof["beams"][b]
        theta = beam["angle"] * 2 * math.pi / 65536
        ux, uz = math.sin(theta), math.cos(theta)
        ox, oz = [k * v * 1e-6 for v in beam["origin"]]
        t0 = beam["t0"] / 256

        def transmit(r):
            fx, fz = ox + r * ux, oz + r * uz
            return float_tau(trial, k, fx, fz, r) - r

        t_first, t_last = transmit(first), transmit(last)
        for e in range(len(prof["positions"])):
            if not prof["enable"][e]:
                continue
            ex, ez = [k * v * 1e-6 for v in prof["positions"][e]]
            oldest = max(oldest, (ex - ox) * ux + (ez - oz) * uz - t0 - t_last + 3)
            lateral = abs(ex - ox)
            entry = first if lateral == 0 else max(first, 2 * prof["fnum"] / 16 * lateral + 8)
            if entry > last:
                continue
            fx, fz = ox + entry * ux, oz + entry * uz
            newest = max(newest, math.hypot(fx - ex, fz - ez) - entry + t0 + t_first + 5)
    return newest, oldest


def ring_offset(prof, wave, nb):
    """The largest t_w in 1/256 sample that meets both ring bounds, or None."""
    newest, oldest = ring_terms(prof, wave, nb)
    high = math.floor(256 * (prof["latency"] - newest))
    low = math.ceil(256 * (prof["latency"] + oldest - (RING - 1)))
    return high if high >= low else None


def linear_array(n, pitch):
    return [(round((e - (n - 1) / 2) * pitch), 0) for e in range(n)]


def hann_window():
    return [max(1, round(65535 * (0.5 + 0.5 * math.cos(math.pi * i / 64))) - 3 * i) for i in range(64)]


def profiles(build):
    n = BUILDS[build]["elems"]
    nbeams = BUILDS[build]["beams"]
    window = hann_window()
    steer = [0, 8192, -8192, 2731]
    out = []

    # DR-01 corners
    for speed in (44800, 52800):
        for pitch in (100, 300):
            for between in (False, True):
                pos = linear_array(n, pitch)
                centre = n // 2
                beams = []
                for b in range(nbeams):
                    angle = steer[(b + (2 if between else 0)) % 4] if nbeams == 2 else steer[b]
                    ox = pos[centre - 2 * b][0]
                    if between:
                        ox = (pos[centre - 2 * b][0] + pos[centre - 2 * b - 1][0]) // 2
                    t0 = 3000 if angle < 0 else 0
                    beams.append({"origin": (ox, 0), "angle": angle, "t0": t0})
                start = 5 if pitch == 100 else 11
                out.append({
                    "name": f"corner c={speed / 32:.0f} pitch={pitch / 1000} {'between' if between else 'on'}",
                    "speed": speed, "fnum": 16, "start": start, "count": 150 if n > 16 else 300,
                    "latency": 30, "positions": pos, "beams": beams, "window": window,
                    "enable": [1] * n, "nb": nbeams, "edge": None,
                })

    # DR-04 centre, edge and just beyond
    speed, fnum, start = 48000, 24, 3
    k_scale = (1360 << 32) // speed
    seg = 6
    d = start + 16 * seg - 16
    a_edge = (d * 2 ** 34) // (k_scale * fnum)
    pos = [(0, 0)] * n
    pos = [(-20 * e - 1, 0) for e in range(n)]
    pos[0] = (0, 0)
    pos[1] = (a_edge, 0)
    pos[2] = (a_edge + 1, 0)
    pos[3] = (-a_edge, 0)
    pos[4] = (-a_edge - 1, 0)
    beams = [{"origin": (0, 0), "angle": 0, "t0": 0} for _ in range(nbeams)]
    out.append({
        "name": "DR-04 aperture centre, edge and beyond", "speed": speed, "fnum": fnum,
        "start": start, "count": 16 * (seg + 2), "latency": 20, "positions": pos, "beams": beams,
        "window": [1000 + 7 * i for i in range(64)], "enable": [1] * n, "nb": nbeams,
        "edge": {"seg": seg, "centre": 0, "edge": [1, 3], "beyond": [2, 4]},
    })

    # Sound speed changed between two firings
    pos = linear_array(n, 200)
    beams = [{"origin": (pos[n // 2][0], 0), "angle": steer[b % 4] // 2, "t0": 512} for b in range(nbeams)]
    for speed in (44800, 52800):
        out.append({
            "name": f"speed change to {speed / 32:.0f} m/s", "speed": speed, "fnum": 20, "start": 7,
            "count": 200, "latency": 40, "positions": pos, "beams": beams, "window": window,
            "enable": [1] * n, "nb": nbeams, "edge": None,
        })

    # One-element aperture at depth zero with the smallest line latency, so
    # the first priming record comes in frame T_k + 1
    pos = linear_array(n, 250)
    beams = [{"origin": pos[3 + b], "angle": steer[b % 4], "t0": 0} for b in range(nbeams)]
    enable = [1] * n
    enable[n - 1] = 0
    out.append({
        "name": "one-element aperture at depth zero", "speed": 49600, "fnum": 16, "start": 0,
        "count": 64, "latency": 5, "positions": pos, "beams": beams, "window": window,
        "enable": enable, "nb": max(1, nbeams - 1), "edge": None, "single": True,
    })
    for prof in out:
        prof["wave"] = FOCUSED_WAVE
    out += wave_profiles(out[:8])
    return out


def largest_angle(prof):
    """The plane-wave angle of largest magnitude, at most 8,192, that the ring allows."""
    for magnitude in range(8192, -1, -1):
        for angle in (magnitude, -magnitude):
            wave = {"kind": PLANE, "angle": angle, "source": (0, 0), "offset": 0}
            if ring_offset(prof, wave, prof["nb"]) is not None:
                return angle
    raise ValueError(f"{prof['name']}: the ring allows no plane wave")


def wave_profiles(corners):
    """Plane and diverging waves at every corner of the accuracy sweep."""
    out = []
    for corner in corners:
        nb = corner["nb"]
        beams = corner["beams"][:nb]
        steepest = max(beams, key=lambda beam: abs(beam["angle"]))["angle"]

        # Virtual source at the bound, on the side away from the steepest beam,
        # where the chord of |F - k v| bends most
        depth = -(-4 * corner["speed"] // 17)
        z_bound = min(beam["origin"][1] for beam in beams) - depth
        x_bound = round(math.tan(math.pi / 6) * depth) * (-1 if steepest >= 0 else 1)
        waves = [(f"plane {angle * 360 / 65536:+.2f} deg", PLANE, angle, (0, 0))
                 for angle in (0, 2731, -2731, largest_angle(corner))]
        waves.append(("diverging at the bound", DIVERGING, 0, (x_bound, z_bound)))
        waves.append(("diverging far", DIVERGING, 0, (9000, -32768)))
        for label, kind, angle, source in waves:
            if kind == DIVERGING:
                for beam in beams:
                    if 17 * (beam["origin"][1] - source[1]) < 4 * corner["speed"]:
                        raise ValueError(f"{corner['name']}: source {source} inside the bound")
            wave = {"kind": kind, "angle": angle, "source": source, "offset": 0}
            offset = ring_offset(corner, wave, nb)
            if offset is None:
                raise ValueError(f"{corner['name']}: the ring allows no {label}")
            wave["offset"] = offset
            name = f"{label} {corner['name'][len('corner '):]}"
            out.append(dict(corner, name=name, wave=wave))
    return out


def load_words(prof, n, nbeams):
    words = []
    for i in range(32):
        words.append((WINDOW_BASE + i, prof["window"][2 * i] | (prof["window"][2 * i + 1] << 16)))
    for e in range(n):
        x, z = prof["positions"][e]
        words.append((POSITION_BASE + e, (x & 0xFFFF) | ((z & 0xFFFF) << 16)))
    rx = [0] * 64
    rx[0] = prof["speed"] | (prof["fnum"] << 16)
    rx[1] = prof["start"] | (prof["count"] << 16)
    rx[2] = prof["latency"]
    for b in range(nbeams):
        ox, oz = prof["beams"][b]["origin"]
        rx[4 + 3 * b] = (ox & 0xFFFF) | ((oz & 0xFFFF) << 16)
        rx[5 + 3 * b] = prof["beams"][b]["angle"] & 0xFFFF
        rx[6 + 3 * b] = prof["beams"][b]["t0"] & 0xFFFFFFFF
    for e in range(n):
        if prof["enable"][e]:
            rx[16 + e // 32] |= 1 << (e % 32)
    for w in range(64):
        words.append((LOAD_RX + w, rx[w]))
    wave = prof["wave"]
    words.append((LOAD_TX_WAVE, wave["kind"]))
    words.append((LOAD_TX_WAVE + 1, wave["angle"] & 0xFFFF))
    words.append((LOAD_TX_WAVE + 2, (wave["source"][0] & 0xFFFF) | ((wave["source"][1] & 0xFFFF) << 16)))
    words.append((LOAD_TX_WAVE + 3, wave["offset"] & 0xFFFFFFFF))
    return words


def schedule(build):
    n = BUILDS[build]["elems"]
    nbeams = BUILDS[build]["beams"]
    frame = 50
    plan = []
    for prof in profiles(build):
        boundary = frame
        start_frame = boundary + SETUP_FRAMES
        done_frame = boundary + 64
        last = start_frame + prof["latency"] + prof["start"] + prof["count"] - 1
        plan.append((prof, boundary, start_frame, done_frame))
        frame = last + 10
    return plan, frame, n, nbeams


def write_stimulus(build, path):
    plan, end, n, nbeams = schedule(build)
    with open(path, "w") as f:
        for prof, boundary, _, done_frame in plan:
            f.write(f"F {boundary} {done_frame} {prof['nb']}\n")
            for addr, data in load_words(prof, n, nbeams):
                f.write(f"W {addr} {data & 0xFFFFFFFF:08x}\n")
            f.write(f"D 0 {done_frame}\n")
        f.write(f"E {end}\n")
    print(f"check_dgen: wrote {len(plan)} firings to {path}")


def project_taps(prof, n, nbeams):
    """p, ph, w and D(m) of the project's delay generator model, shape (elements, beams, count)."""
    image = types.SimpleNamespace(positions_um=prof["positions"], window=prof["window"])
    beams = [Beam(origin_um=beam["origin"], angle=beam["angle"], t0=beam["t0"])
             for beam in prof["beams"][:nbeams]]
    profile = RxProfile(speed=prof["speed"], fnumber=prof["fnum"], start=prof["start"],
                        count=prof["count"], latency=prof["latency"], beams=beams,
                        aperture=[e for e in range(n) if prof["enable"][e]])
    wave = prof["wave"]
    wave = Wave(kind=wave["kind"], angle=wave["angle"], source_um=wave["source"], t_w=wave["offset"])
    generator = DelayGenerator(image, profile, prof["nb"], n, slots=nbeams, wave=wave)
    delay, phase, weight, fine, _ = generator.taps()
    return delay, phase, weight, fine


def read_dump(path, nbeams):
    records = {}
    with open(path) as f:
        lines = f.read().split("\n")
    i = 0
    while i < len(lines):
        fields = lines[i].split()
        i += 1
        if not fields:
            continue
        if fields[0] != "R":
            raise ValueError(f"unparsed dump line {i}: {lines[i - 1][:60]}")
        frame, kind, valid, first, last, depth, newest = (int(v) for v in fields[1:8])
        taps = []
        while i < len(lines) and lines[i].startswith("T"):
            vals = [int(v, 16) for v in lines[i].split()[1:]]
            if len(vals) != 2 * nbeams:
                raise ValueError(f"short tap line {i + 1}")
            beams = []
            for b in range(nbeams):
                tap, accum = vals[2 * b], vals[2 * b + 1]
                delay = ((tap >> (PHASE_BITS + 16)) + 2 ** 15) % 2 ** 16 - 2 ** 15
                beams.append([delay, (tap >> 16) % 2 ** PHASE_BITS, tap & 0xFFFF, accum])
            taps.append(beams)
            i += 1
        records[frame] = (kind, valid, first, last, depth, newest, taps)
    return records


def check(build, dump):
    plan, end, n, nbeams = schedule(build)
    records = read_dump(dump, nbeams)
    failures = []
    expected_frames = set()
    summary = []
    for prof, _, t_k, _ in plan:
        name = prof["name"]
        nb = prof["nb"]
        m0, count, lat = prof["start"], prof["count"], prof["latency"]
        segments = (count + 15) // 16
        exact = [[[model_exact(prof, b, e, m0 + 16 * s) for s in range(segments + 1)]
                  for b in range(nbeams)] for e in range(n)]
        project = project_taps(prof, n, nbeams)
        project_errors = 0
        previous = {}
        falls = 0
        worst_active = 0.0
        worst_inactive = 0.0
        worst_point = 0.0
        active_taps = 0
        checked = 0
        errors = 0
        print(f"check_dgen: checking '{name}' ({count} depths, {nb} beams, "
              f"t_w {prof['wave']['offset']})")
        frames = [(t_k + lat + m0 - PRIME_FRAMES + i, 1 + i, m0) for i in range(PRIME_FRAMES)]
        frames += [(t_k + lat + m, REC_SAMPLE, m) for m in range(m0, m0 + count)]
        for frame, kind, m in frames:
            expected_frames.add(frame)
            rec = records.get(frame)
            if rec is None:
                failures.append(f"{name}: no record at frame {frame}")
                errors += 1
                continue
            rkind, valid, first, last, depth, newest, taps = rec
            want_line = (kind, 1, int(m == m0), int(m == m0 + count - 1), m, (t_k + lat + m) % 2 ** 32)
            if (rkind, valid, first, last, depth, newest) != want_line:
                failures.append(f"{name}: frame {frame} record {rec[:6]} expected {want_line}")
                errors += 1
            s, j = divmod(m - m0, 16)
            for e in range(n):
                for b in range(nbeams):
                    delay, phase, weight, accum = taps[e][b]
                    checked += 1

                    # Fixed-point model, bit for bit
                    d_model = (16 * exact[e][b][s] + j * (exact[e][b][s + 1] - exact[e][b][s])) >> 4
                    d_design = ((accum - 32) % 2 ** 28) >> 4
                    if d_design != d_model % 2 ** 24:
                        errors += 1
                        if errors < 20:
                            failures.append(f"{name}: m={m} e={e} b={b} D={d_design} model {d_model % 2 ** 24}")

                    # Output fields against the design's own D
                    d_full = d_model + ((d_design - d_model + 2 ** 23) % 2 ** 24 - 2 ** 23)
                    q = (d_full + 2) >> 2
                    p = ((q >> PHASE_BITS) + 2 ** 15) % 2 ** 16 - 2 ** 15
                    ph = q % 2 ** PHASE_BITS
                    if (delay, phase) != (p, ph):
                        errors += 1
                        if errors < 20:
                            failures.append(f"{name}: m={m} e={e} b={b} p,ph=({delay},{phase}) expected ({p},{ph})")

                    # The project's model, bit for bit
                    index = m - m0
                    want = tuple(int(v[e, b, index]) for v in project)
                    if (delay, phase, weight, d_design) != want[:3] + (want[3] % 2 ** 24,):
                        errors += 1
                        project_errors += 1
                        if project_errors < 10:
                            failures.append(f"{name}: m={m} e={e} b={b} p,ph,w,D=({delay},{phase},"
                                            f"{weight},{d_design}) project model {want}")

                    # Weight by the integer aperture rule
                    w_model, active = model_weight(prof, nb, b, e, m0 + 16 * s)
                    if weight != w_model:
                        errors += 1
                        if errors < 20:
                            failures.append(f"{name}: m={m} e={e} b={b} w={weight} expected {w_model}")

                    # Count depth steps at which an active tap's delay falls
                    if kind == REC_SAMPLE and active and previous.get((e, b), d_full) > d_full:
                        falls += 1
                    previous[(e, b)] = d_full if kind == REC_SAMPLE and active else previous.get((e, b), d_full)

                    # Geometry against float64
                    err = abs(d_full / 256 - float_delay(prof, b, e, m))
                    if kind == REC_SAMPLE and j == 0:
                        worst_point = max(worst_point, err)
                    if kind == REC_SAMPLE and active:
                        active_taps += 1
                        worst_active = max(worst_active, err)
                    elif kind == REC_SAMPLE:
                        worst_inactive = max(worst_inactive, err)

        # DR-04 named checks
        edge = prof["edge"]
        if edge is not None:
            m = m0 + 16 * edge["seg"]
            rec = records.get(t_k + lat + m)
            if rec is not None:
                taps = rec[6]
                want = [(edge["centre"], prof["window"][0])]
                want += [(e, prof["window"][63]) for e in edge["edge"]]
                want += [(e, 0) for e in edge["beyond"]]
                for e, w in want:
                    got = taps[e][0][2]
                    status = "ok" if got == w else "WRONG"
                    print(f"check_dgen:   DR-04 segment {edge['seg']} element {e} "
                          f"a={abs(prof['positions'][e][0])} um weight {got} expected {w} {status}")
                    if got != w:
                        failures.append(f"{name}: DR-04 element {e} weight {got} expected {w}")
                        errors += 1

        # One-element aperture at depth zero
        if prof.get("single"):
            rec = records.get(t_k + lat + m0)
            if rec is not None:
                taps = rec[6]
                for b in range(nbeams):
                    live = [(e, taps[e][b][2]) for e in range(n) if taps[e][b][2] != 0]
                    origin = prof["positions"].index(prof["beams"][b]["origin"])
                    want = [(origin, prof["window"][0])] if b < nb else []
                    status = "ok" if live == want else "WRONG"
                    print(f"check_dgen:   depth {m0} beam {b} live elements {live} expected {want} {status}")
                    if live != want:
                        failures.append(f"{name}: beam {b} live elements {live} expected {want}")
                        errors += 1

        if active_taps == 0:
            failures.append(f"{name}: no active tap, so the delay target was not checked")
            errors += 1
        if worst_point >= 1 / 256:
            failures.append(f"{name}: exact point error {worst_point:.5f} not below 1/256")
            errors += 1
        if worst_active > 1 / 16:
            failures.append(f"{name}: active delay error {worst_active:.5f} above 1/16")
            errors += 1
        summary.append((name, worst_point, worst_active, worst_inactive, checked, errors,
                        prof["wave"]["kind"]))
        print(f"check_dgen:   exact points {worst_point:.5f}, active taps {worst_active:.5f}, "
              f"inactive taps {worst_inactive:.5f} samples, {checked} taps "
              f"({active_taps} active), {errors} errors, {project_errors} against the project model, "
              f"{falls} falling active delays")

    extra = sorted(set(records) - expected_frames)
    if extra:
        failures.append(f"{len(extra)} records outside the lines, first at frame {extra[0]}")

    print("check_dgen: profile                                   exact pt  active   inactive")
    for name, pt, act, ina, _, _, _ in summary:
        print(f"check_dgen: {name:40s} {pt:8.5f} {act:8.5f} {ina:9.5f}")
    print("check_dgen: largest errors per transmit kind, in samples")
    for kind, label in ((FOCUSED, "focused"), (PLANE, "plane"), (DIVERGING, "diverging")):
        rows = [row for row in summary if row[6] == kind]
        print(f"check_dgen: {label:40s} {max(r[1] for r in rows):8.5f} "
              f"{max(r[2] for r in rows):8.5f} {max(r[3] for r in rows):9.5f} ({len(rows)} profiles)")
    for line in failures[:40]:
        print(f"check_dgen: error: {line}")
    ok = not failures
    print(f"check_dgen: {build} {'PASS' if ok else 'FAIL'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check"))
    parser.add_argument("--build", choices=tuple(BUILDS), default="reduced")
    parser.add_argument("--file", required=True)
    args = parser.parse_args()
    if args.mode == "gen":
        write_stimulus(args.build, args.file)
        return 0
    try:
        return 0 if check(args.build, args.file) else 1
    except (OSError, ValueError) as err:
        print(f"check_dgen: error: {err}")
        print(f"check_dgen: {args.build} FAIL")
        return 1


if __name__ == "__main__":
    sys.exit(main())
