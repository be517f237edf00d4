# Two-chip cascade model

import numpy as np

from .szb_rx_model import finish_lines, tree_flags

FLAG_CASCADE_ERROR = 1 << 6
FLAG_CASCADED = 1 << 7
CASC_SUM_BITS = 24
LEAD_MIN = 9
LEAD_MAX = 15
LINK_CYCLES = 64
LOSS_CYCLES = 84
SYNC_LATENCY = 4
SYNC_PERIOD_FRAMES = 64
WINDOW_FRAMES = 8
FIFO_FRAMES = 16
ROLE_SINGLE = 0
ROLE_ROOT = 1
ROLE_LEAF = 2

CAUSE_NAMES = ("LINK_LOSS", "PEER_UNHEALTHY", "FRAME_WINDOW", "SYNC_ERROR", "ANNOUNCE_LATE",
               "ANNOUNCE_ENTRY", "ANNOUNCE_TAG", "LEAF_DROP")


def leaf_latency(root_latency, lead):
    """Line latency of the leaf's profile for a root latency and a cascade lead in frames."""
    return root_latency - lead


def lead_inside(lead):
    return LEAD_MIN <= lead <= LEAD_MAX


def leaf_sums(tree):
    """The leaf's exact tree sums as the link carries them, 24-bit signed."""
    sums = np.asarray(tree.sums, dtype=np.int64)
    limit = 1 << (CASC_SUM_BITS - 1)
    if (sums < -limit).any() or (sums >= limit).any():
        raise ValueError("a leaf tree sum does not fit the 24 bits of a beam word")
    return sums


def cascade_lines(root_tree, leaf_tree, profile, beams, missed=None):
    """Root lines of one firing: both trees' sums added before the one saturation and the gain.

    missed (beams, count) marks leaf samples that did not arrive in time, which
    add 0 and set CASCADE_ERROR. The leaf's RX_ERROR and DELAY_RANGE are ORed
    into the root's flags, and every root line is CASCADED.
    """
    leaf = leaf_sums(leaf_tree)
    if missed is None:
        missed = np.zeros(leaf.shape, dtype=bool)
    total = root_tree.sums + np.where(missed, 0, leaf)
    extra = []
    for beam in range(beams):
        flags = FLAG_CASCADED | tree_flags(leaf_tree, beam)
        if missed[beam].any():
            flags |= FLAG_CASCADE_ERROR
        extra.append(flags)
    return finish_lines(root_tree, profile, beams, total=total, extra_flags=extra)


def miss_count(missed, beams):
    """CASC_MISS_COUNT increments: once per beam and depth sample that added 0."""
    return int(np.asarray(missed)[:beams].sum())


def split_elements(total, root_first=True):
    """Element numbers of the whole array held by the root and by the leaf."""
    half = total // 2
    lower, upper = list(range(half)), list(range(half, total))
    return (lower, upper) if root_first else (upper, lower)


def _starts(entries, count):
    """Start frames of count firings of a list from its entry 0, wrapping."""
    starts = [0]
    for index in range(count - 1):
        starts.append(starts[-1] + entries[index % len(entries)].pri)
    return starts


def leaf_swap_bound(old_image, new_image, limits):
    """Duty bound of a running leaf's swap at a boundary it cannot know.

    For every split of the duty window into p frames before the boundary and
    the rest after it, the old list's largest on-time in any p frames plus the
    new list's opening on-time in the rest, with one burst of the larger peak
    per block boundary as in the duty walk. A firing that starts before the
    old part and transmits into it counts whole, so the bound is an upper one.
    """
    from .szb_tx_model import SLOTS, pulse_cycles
    old_bursts = [pulse_cycles(old_image.tx_profiles[entry.tx]) for entry in old_image.entries]
    new_bursts = [pulse_cycles(new_image.tx_profiles[entry.tx]) for entry in new_image.entries]
    window_frames = -(-(limits.duty_blocks + 1) * limits.block // SLOTS)
    old_pri = min(entry.pri for entry in old_image.entries)
    firings = window_frames // old_pri + 2 * len(old_image.entries) + 2
    old_starts = _starts(old_image.entries, firings + len(old_image.entries))
    new_count = window_frames // min(entry.pri for entry in new_image.entries) + 2
    new_starts = _starts(new_image.entries, new_count)
    peak = max(old_bursts + new_bursts)

    def old_most(frames):
        """Largest sum of old bursts that start in any interval of frames, plus the one before it."""
        if frames <= 0:
            return 0
        best = 0
        for first in range(len(old_image.entries)):
            total = old_bursts[(first - 1) % len(old_bursts)]
            for later in range(first, first + firings):
                if old_starts[later] - old_starts[first] < frames:
                    total += old_bursts[later % len(old_bursts)]
            best = max(best, total)
        return best

    def new_opening(frames):
        return sum(new_bursts[index % len(new_bursts)] for index, start in enumerate(new_starts)
                   if start < frames)

    worst = max(old_most(split) + new_opening(window_frames - split) for split in range(window_frames + 1))
    return worst + limits.duty_blocks * peak
