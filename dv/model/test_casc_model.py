# Cascade model self-tests

import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .build_case import auto_latency
from .szb_casc_model import (FLAG_CASCADE_ERROR, FLAG_CASCADED, cascade_lines, leaf_latency,
                             leaf_swap_bound, miss_count, split_elements)
from .szb_dgen_model import DelayGenerator
from .szb_image import REDUCED, Beam, Build, Image, RxProfile, gain_curve, hann_window, linear_positions
from .szb_rx_model import (BEAM_SUM_MAX, FLAG_SUM_SAT, Firing, ReceiveInput, TreeSums, finish_lines,
                           load_coefficients, tree_sums)

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PAIR = Build("pair", 32, 4, 2, 16, 16, 4096, 4096)
START_FRAME = 300
LEAD = 10


def profile_for(positions, elements, build):
    profile = RxProfile(speed=1540 * 32, fnumber=16, start=20, count=300,
                        beams=[Beam(origin_um=(0, 0), angle=0, t0=0),
                               Beam(origin_um=(-1200, 0), angle=2000, t0=0)] * 2,
                        gain=gain_curve(0.5))
    profile.aperture = list(range(elements))
    profile.latency = auto_latency(profile, positions, elements, build, 2, "auto", 2)
    return profile


def chip_image(build, positions, profile, latency):
    chip_profile = RxProfile(**{**profile.__dict__, "latency": latency,
                                "aperture": list(range(build.channels))})
    image = Image(build=build, element_map=list(range(build.channels)),
                  mask=list(range(build.channels)), positions_um=list(positions),
                  window=hann_window(), rx_profiles=[chip_profile])
    return image, chip_profile


def trees(samples, amplitude_scale=1.0):
    """Tree sums of the root half, the leaf half and the whole 32-element array."""
    coefficients = load_coefficients(REPO_ROOT)
    positions = linear_positions(32, 300)
    pair_profile = profile_for(positions, 32, PAIR)
    root_latency = pair_profile.latency + LEAD
    root_elements, leaf_elements = split_elements(32)
    result = {}
    for name, build, elements, latency in (
            ("pair", PAIR, list(range(32)), root_latency),
            ("root", REDUCED, root_elements, root_latency),
            ("leaf", REDUCED, leaf_elements, leaf_latency(root_latency, LEAD))):
        image, profile = chip_image(build, [positions[e] for e in elements], pair_profile, latency)
        receive = ReceiveInput(samples=(samples[:, elements] * amplitude_scale).astype(np.int64),
                               lock_index=0, lock_afe=0,
                               firings=[Firing(1, START_FRAME, 0, image)])
        generator = DelayGenerator(image, profile, 2, build.channels, slots=2)
        delay, phase, weight, _, _ = generator.taps()
        result[name] = (tree_sums(receive, profile, START_FRAME, (delay, phase, weight), coefficients),
                        profile)
    return result


def echo_samples(length=2000):
    rng = np.random.default_rng(7)
    time = np.arange(length)[:, None]
    carrier = np.cos(2 * np.pi * 0.25 * time + rng.uniform(0, 2 * np.pi, 32)[None, :])
    envelope = np.exp(-((time - 700) % 400 - 200) ** 2 / (2 * 30.0 ** 2))
    return np.round(3000 * carrier * envelope + rng.integers(-40, 41, (length, 32))).astype(np.int64)


def test_halves_equal_whole_array():
    samples = echo_samples()
    result = trees(samples)
    pair_tree, pair_profile = result["pair"]
    root_tree, root_profile = result["root"]
    leaf_tree, _ = result["leaf"]
    assert np.array_equal(root_tree.sums + leaf_tree.sums, pair_tree.sums)
    expected = finish_lines(pair_tree, pair_profile, 2)
    seen = cascade_lines(root_tree, leaf_tree, root_profile, 2)
    for beam in range(2):
        assert np.array_equal(seen[beam].data, expected[beam].data)
        assert seen[beam].flags == expected[beam].flags | FLAG_CASCADED
        assert np.abs(seen[beam].data).max() > 100


def test_leaf_lead_leaves_sums_unchanged():
    samples = echo_samples()
    result = trees(samples)
    leaf_tree, leaf_profile = result["leaf"]
    root_tree, _ = result["root"]
    assert leaf_profile.latency == result["root"][1].latency - LEAD
    for tree in (leaf_tree, root_tree):
        assert (tree.good | (tree.weights == 0)).all()


def test_missed_sample_adds_zero_and_flags():
    samples = echo_samples()
    result = trees(samples)
    root_tree, root_profile = result["root"]
    leaf_tree, _ = result["leaf"]
    missed = np.zeros(root_tree.sums.shape, dtype=bool)
    missed[1, 50:53] = True
    whole = cascade_lines(root_tree, leaf_tree, root_profile, 2)
    seen = cascade_lines(root_tree, leaf_tree, root_profile, 2, missed)
    alone = finish_lines(root_tree, root_profile, 2)
    assert np.array_equal(seen[0].data, whole[0].data)
    assert seen[0].flags & FLAG_CASCADE_ERROR == 0
    assert seen[1].flags & FLAG_CASCADE_ERROR
    assert np.array_equal(seen[1].data[50:53], alone[1].data[50:53])
    keep = np.ones(len(seen[1].data), dtype=bool)
    keep[50:53] = False
    assert np.array_equal(seen[1].data[keep], whole[1].data[keep])
    assert miss_count(missed, 2) == 3


def synthetic_tree(sums):
    sums = np.array(sums, dtype=np.int64)[None, :]
    shape = (1, 1, sums.shape[1])
    return TreeSums(sums=sums, depth=np.arange(sums.shape[1]), positions=np.zeros(shape, dtype=np.int64),
                    good=np.ones(shape, dtype=bool), weights=np.ones(shape, dtype=np.int64),
                    overflow=np.zeros(shape, dtype=bool), rx_error=False)


def test_one_saturation_after_the_sum():
    profile = RxProfile(start=0, count=3, gain=gain_curve(0.05))
    gain = int(profile.gain[0])
    root = synthetic_tree([600000, 400000, -600000])
    leaf = synthetic_tree([-300000, 400000, 250000])

    # Saturating each chip's sum first would clip the root's 600,000
    line = cascade_lines(root, leaf, profile, 1)[0]
    assert list(line.data) == [(300000 * gain + 2048) >> 12, (BEAM_SUM_MAX * gain + 2048) >> 12,
                               (-350000 * gain + 2048) >> 12]
    assert line.beam_sum_saturations == 1
    assert line.flags & FLAG_SUM_SAT
    assert line.flags & FLAG_CASCADED
    clean = cascade_lines(root, synthetic_tree([-300000, 0, 250000]), profile, 1)[0]
    assert clean.beam_sum_saturations == 0 and not clean.flags & FLAG_SUM_SAT


def test_leaf_flags_ored_into_root():
    profile = RxProfile(start=0, count=2, gain=gain_curve(0.01))
    root = synthetic_tree([10, 20])
    leaf = synthetic_tree([5, 5])
    leaf.rx_error = True
    line = cascade_lines(root, leaf, profile, 1)[0]
    assert line.flags & 1
    assert line.flags & FLAG_CASCADE_ERROR == 0


def duty_list(pris, bursts):
    """A list whose entry i has PRI pris[i] frames and a transmit of bursts[i] pulse cycles."""
    from types import SimpleNamespace
    profiles = [SimpleNamespace(segments=[(burst, 1)]) for burst in bursts]
    entries = [SimpleNamespace(pri=pri, tx=index) for index, pri in enumerate(pris)]
    return SimpleNamespace(entries=entries, tx_profiles=profiles)


def test_leaf_swap_bound_between_walk_and_swap_check():
    from .szb_tx_model import Limits, duty_walk
    limits = Limits(burst_max=1000, duty_block_log2=15, duty_blocks=1, duty_max=1 << 20)
    image = duty_list([768, 768], [1000, 1000])
    walk = duty_walk(image, limits)
    bound = leaf_swap_bound(image, image, limits)
    # Same list on both sides: at most one firing more than the walk, below the swap check
    assert walk.walk <= bound <= walk.walk + 1000
    assert bound < walk.swap


def test_leaf_swap_bound_follows_the_heavier_list():
    from .szb_tx_model import Limits
    limits = Limits(burst_max=4000, duty_block_log2=15, duty_blocks=1, duty_max=1 << 20)
    light = duty_list([768, 768], [500, 500])
    heavy_opening = duty_list([768, 768, 768], [4000, 500, 500])
    base = leaf_swap_bound(light, light, limits)
    # A heavy first entry in the new list adds at the split just before its boundary
    assert leaf_swap_bound(light, heavy_opening, limits) >= base + 3500
    # An old list that is heavy everywhere counts in every split
    assert leaf_swap_bound(duty_list([768], [2000]), light, limits) > base
