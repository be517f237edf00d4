# Compounding model

from dataclasses import dataclass, field

import numpy as np

from .szb_image import FIRST, LAST, MIDDLE, SINGLE

FLAG_CMP_SAT = 1 << 5
HALF_MIN = -32768
HALF_MAX = 32767
POSITION_NAMES = {SINGLE: "single", FIRST: "first", MIDDLE: "middle", LAST: "last"}


def compound_samples(lines, shift, iq=False):
    """Published samples of one beam's group and the clipped output samples.

    lines holds the group's lines first to last, each an int64 array of its
    published values (RF samples, or I and Q interleaved for IQ). Each half is
    summed exactly, rounded half up by the shift and clipped to 16 bits.
    Returns (data, clipped) with clipped one flag per output sample (per I, Q
    pair for IQ).
    """
    total = np.sum(np.stack([np.asarray(line, dtype=np.int64) for line in lines]), axis=0)
    if shift > 0:
        total = (total + (1 << (shift - 1))) >> shift
    data = np.clip(total, HALF_MIN, HALF_MAX)
    clipped_half = data != total
    clipped = clipped_half.reshape(-1, 2).any(axis=1) if iq else clipped_half
    return data, clipped


@dataclass
class CompoundLine:
    """A line that szb_cmp emits: a single line or a group's compound line.

    group_size is K for descriptor word 3 (1 for a single line), tag the tag of
    the last line (the caller's object), members the tags of every line of the
    group, first to last, flags the OR of their flags with CMP_SAT when a half
    was clipped, and saturated the count of clipped output samples.
    """
    beam: int
    group_size: int
    data: np.ndarray
    flags: int
    saturated: int
    tag: object
    members: list


@dataclass
class _Group:
    size: int = 0
    total: list = field(default_factory=list)
    flags: int = 0
    members: list = field(default_factory=list)


class Compounder:
    """szb_cmp across all beams, fed with lines in the order they end and with the cuts.

    line() takes one beam's line and returns the CompoundLine it emits, or None.
    cut() is the sequencer's group cut at a boundary. drop_compound and
    cmp_sat_count follow the registers from the last reset().
    """

    def __init__(self):
        self.reset()

    def reset(self):
        """Reset closes every open group without counting it and clears both counters."""
        self.groups = {}
        self.drop_compound = 0
        self.cmp_sat_count = 0
        self.events = []

    @property
    def open_beams(self):
        return sorted(self.groups)

    def cut(self, reason="cut"):
        """Cut every open group, counting once per beam, and return the beams cut."""
        beams = sorted(self.groups)
        for beam in beams:
            self.drop_compound += 1
            self.events.append((reason, beam, list(self.groups[beam].members)))
        self.groups = {}
        return beams

    def line(self, beam, position, shift, data, flags, tag=None, iq=False):
        position &= 3
        data = np.asarray(data, dtype=np.int64)
        group = self.groups.get(beam)
        if position in (SINGLE, FIRST) and group is not None:
            self.drop_compound += 1
            self.events.append(("cut by a " + POSITION_NAMES[position] + " line", beam, list(group.members)))
            del self.groups[beam]
            group = None
        if position == SINGLE:
            return CompoundLine(beam, 1, data.copy(), flags, 0, tag, [tag])
        if position == FIRST:
            self.groups[beam] = _Group(1, [data.copy()], flags, [tag])
            return None
        if group is None:
            self.drop_compound += 1
            self.events.append(("discarded " + POSITION_NAMES[position], beam, [tag]))
            return None
        group.size += 1
        group.total.append(data.copy())
        group.flags |= flags
        group.members.append(tag)
        if position == MIDDLE:
            return None
        del self.groups[beam]
        output, clipped = compound_samples(group.total, shift, iq)
        saturated = int(np.count_nonzero(clipped))
        self.cmp_sat_count += saturated
        flags = group.flags | (FLAG_CMP_SAT if saturated else 0)
        return CompoundLine(beam, group.size, output, flags, saturated, tag, group.members)


@dataclass
class PlannedGroup:
    """Firing numbers of one published unit (a single line or a whole group) and its beam count."""
    numbers: list
    beams: int

    @property
    def size(self):
        return len(self.numbers)

    @property
    def last(self):
        return self.numbers[-1]


@dataclass
class GroupPlan:
    """Result of plan_groups: published units, cut groups, discarded lines and DROP_COMPOUND."""
    published: list = field(default_factory=list)
    cut: list = field(default_factory=list)
    discarded: list = field(default_factory=list)
    open: PlannedGroup = None
    drop_compound: int = 0


def plan_groups(firings, stopped=False):
    """Which lines szb_cmp publishes, for firings in the order they play.

    firings holds (number, position, beams) per firing of one run of the
    sequencer, across swaps and restarts. The sequencer cuts an open group at
    the boundary of a firing that does not continue it, which is a single or
    first entry (entry 0 after a swap, RUN or the release of the holdoff).
    stopped says that the sequencer stopped after the last firing (STOP, a
    transmit fault or the holdoff), which cuts a group still open. Each cut
    group counts once per beam, and a middle or last without an open group
    counts once per beam. A group still open at the end without a stop is
    returned as open, neither published nor counted.
    """
    plan = GroupPlan()
    group = None
    for number, position, beams in firings:
        position &= 3
        if position in (SINGLE, FIRST) and group is not None:
            plan.cut.append(group)
            plan.drop_compound += group.beams
            group = None
        if position == SINGLE:
            plan.published.append(PlannedGroup([number], beams))
        elif position == FIRST:
            group = PlannedGroup([number], beams)
        elif group is None:
            plan.discarded.append(PlannedGroup([number], beams))
            plan.drop_compound += beams
        else:
            group.numbers.append(number)
            if position == LAST:
                plan.published.append(group)
                group = None
    if group is not None:
        if stopped:
            plan.cut.append(group)
            plan.drop_compound += group.beams
        else:
            plan.open = group
    return plan
