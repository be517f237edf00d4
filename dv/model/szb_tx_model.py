# Transmit and safety model

from dataclasses import dataclass, field

import numpy as np

TX_LATENCY = 8
HV_LEAD = 3
SEGMENT_MIN = 8
SEGMENTS = 64
SLOTS = 10
SETUP_FRAMES = 128

CODE_CLAMP = 0
CODE_BAD = 3

# Registers and keys
REG_CTRL = 0x008
REG_TX_CTRL = 0x060
REG_TX_KICK = 0x064
REG_TX_CLEAR = 0x068
CTRL_RUN = 1
KICK_KEY = 0x4B49434B
CLEAR_KEY = 0x434C5246

# Cause bits of TX_STATUS
CAUSE_BURST = 1
CAUSE_DUTY = 2
CAUSE_HV = 4
CAUSE_CODE = 8
CAUSE_WATCHDOG = 16
CAUSE_NAMES = {CAUSE_BURST: "BURST", CAUSE_DUTY: "DUTY", CAUSE_HV: "HV", CAUSE_CODE: "CODE",
               CAUSE_WATCHDOG: "WATCHDOG"}


def cause_text(causes):
    names = [name for bit, name in CAUSE_NAMES.items() if causes & bit]
    return "+".join(names) if names else "none"


@dataclass
class Limits:
    burst_max: int = 0xFFFF
    duty_block_log2: int = 10
    duty_blocks: int = 8
    duty_max: int = 0xFFFFFF
    hv_max: int = 3
    watchdog_timeout: int = 0xFFFFFF

    @property
    def block_log2(self):
        return min(max(self.duty_block_log2, 4), 24)

    @property
    def block(self):
        return 1 << self.block_log2

    @classmethod
    def from_tb(cls, tb):
        """Limits as the testbench drives them, from the hex plusargs of a case."""
        def value(name, fallback):
            raw = tb.get(f"safe_{name}")
            return fallback if raw is None else int(str(raw), 16)
        defaults = cls()
        return cls(**{name: value(name, getattr(defaults, name)) for name in
                      ("burst_max", "duty_block_log2", "duty_blocks", "duty_max", "hv_max",
                       "watchdog_timeout")})


# Waveform of a transmit profile
def played_segments(profile):
    """(played duration, code) of every segment up to the first duration 0."""
    played = []
    for duration, level in profile.segments[:SEGMENTS]:
        if duration == 0:
            break
        played.append((max(duration, SEGMENT_MIN), level & 3))
    return played


def waveform_length(profile):
    return sum(duration for duration, _ in played_segments(profile))


def pulse_cycles(profile):
    return sum(duration for duration, code in played_segments(profile) if code in (1, 2))


def channel_plan(image, profile, channels):
    """Delay of every active pulser channel, after the element map."""
    if waveform_length(profile) == 0:
        return {}
    plan = {}
    for element in profile.enable:
        if element >= channels:
            continue
        channel = image.element_map[element]
        if channel < channels:
            plan[channel] = profile.delays[element] & 0x3FFF
    return plan


def transmit_end(image, profile, channels):
    """E_k, the largest d + len over the active channels, or 0."""
    plan = channel_plan(image, profile, channels)
    length = waveform_length(profile)
    return max((delay + length for delay in plan.values()), default=0)


@dataclass
class Firing:
    number: int
    start_frame: int
    image: object
    profile: object

    @property
    def announce(self):
        return SLOTS * (self.start_frame - SETUP_FRAMES)


@dataclass
class Requests:
    """Requested codes per channel as (start, end, code) runs, end exclusive, and HV runs."""
    channels: int
    runs: list = field(default_factory=list)
    hv_runs: list = field(default_factory=list)

    def __post_init__(self):
        if not self.runs:
            self.runs = [[] for _ in range(self.channels)]


def build_requests(firings, channels):
    """Requests of the transmit path for a sequence of firings in start order."""
    requests = Requests(channels)
    ordered = sorted(firings, key=lambda firing: firing.start_frame)
    for index, firing in enumerate(ordered):
        cut = ordered[index + 1].announce if index + 1 < len(ordered) else None
        base = SLOTS * firing.start_frame + TX_LATENCY
        segments = played_segments(firing.profile)
        for channel, delay in channel_plan(firing.image, firing.profile, channels).items():
            at = base + delay
            for duration, code in segments:
                start, end = at, at + duration
                at = end
                if cut is not None:
                    end = min(end, cut)
                if code != CODE_CLAMP and start < end:
                    requests.runs[channel].append((start, end, code))
        # The request holds the level up to and including cycle TxLatency + E_k after 10 T_k
        hv_end = base + transmit_end(firing.image, firing.profile, channels) + 1
        level = firing.profile.hv_level & 3
        if level:
            requests.hv_runs.append((SLOTS * firing.start_frame + HV_LEAD, hv_end, level))
    for runs in requests.runs:
        runs.sort()
    requests.hv_runs.sort()
    return requests


@dataclass
class Write:
    cycle: int
    addr: int
    data: int
    error: int = 0


@dataclass
class Fault:
    cycle: int
    causes: int
    channels: list


@dataclass
class Outcome:
    changes: list = field(default_factory=list)
    faults: list = field(default_factory=list)
    write_errors: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    causes: int = 0
    latched: bool = False
    estimates: dict = field(default_factory=dict)
    peak_estimate: int = 0


class SafetyModel:
    """Safety gate and limits, one cycle of pulser_o at a time, skipping quiet stretches."""

    def __init__(self, channels, limits):
        self.channels = channels
        self.limits = limits

    def run(self, requests, writes, holdoff, announcements, end, probes=()):
        """Outputs from cycle 0 up to cycle end.

        writes are register writes with the cycle from which they take effect,
        holdoff is a list of (cycle, value) from which STATUS.HOLDOFF holds the
        value, and announcements are the cycles where burst counts restart.
        """
        self.requests = requests
        self.writes = sorted(writes, key=lambda item: item.cycle)
        self.holdoff_changes = sorted(holdoff)
        self.announcements = sorted(announcements)
        self.outcome = Outcome(write_errors=[None] * len(self.writes))
        self.probes = set(probes)
        self.reset_state()

        # Cycles at which the quiet skip must stop
        points = set(self.announcements) | self.probes
        for runs in requests.runs:
            for start, stop, _ in runs:
                points.update((start, stop))
        for start, stop, _ in requests.hv_runs:
            points.update((start, stop))
        points.update(item.cycle - 1 for item in self.writes)
        points.update(cycle - 1 for cycle, _ in self.holdoff_changes)
        self.points = sorted(point for point in points if point > 0)
        self.point_index = 0

        cycle = 0
        while cycle < end:
            self.step(cycle)
            cycle = self.skip(cycle + 1, end)
        self.outcome.causes = self.causes
        self.outcome.latched = self.fault
        return self.outcome

    def reset_state(self):
        channels = self.channels
        self.enable = False
        self.holdoff = False
        self.fault = False
        self.causes = 0
        self.count = 0
        self.count_before = 0
        self.violation_before = False
        self.gate = False
        self.burst = np.zeros(channels, dtype=np.int64)
        self.on = np.zeros(channels, dtype=np.int64)
        self.history = [0] * self.limits.duty_blocks
        self.block_index = 0
        self.run_pointers = [0] * channels
        self.hv_pointer = 0
        self.write_pointer = 0
        self.holdoff_pointer = 0
        self.announce_pointer = 0
        self.last_output = None

    # Requests of one cycle
    def request_at(self, cycle):
        request = np.zeros(self.channels, dtype=np.int64)
        for channel, runs in enumerate(self.requests.runs):
            pointer = self.run_pointers[channel]
            while pointer < len(runs) and runs[pointer][1] <= cycle:
                pointer += 1
            self.run_pointers[channel] = pointer
            if pointer < len(runs) and runs[pointer][0] <= cycle:
                request[channel] = runs[pointer][2]
        hv_runs = self.requests.hv_runs
        while self.hv_pointer < len(hv_runs) and hv_runs[self.hv_pointer][1] <= cycle:
            self.hv_pointer += 1
        hv = 0
        if self.hv_pointer < len(hv_runs) and hv_runs[self.hv_pointer][0] <= cycle:
            hv = hv_runs[self.hv_pointer][2]
        return request, hv

    def roll_blocks(self, cycle):
        current = cycle >> self.limits.block_log2
        if current != self.block_index:
            if self.limits.duty_blocks:
                gap = current - self.block_index
                newest = [0] * min(gap - 1, self.limits.duty_blocks) + [int(self.on.max())]
                self.history = (newest + self.history)[:self.limits.duty_blocks]
            self.on[:] = 0
            self.block_index = current

    def step(self, cycle):
        limits = self.limits
        outcome = self.outcome
        self.roll_blocks(cycle)
        while self.announce_pointer < len(self.announcements) and \
                self.announcements[self.announce_pointer] <= cycle:
            self.burst[:] = 0
            self.announce_pointer += 1
        request, hv = self.request_at(cycle)
        bound = sum(self.history)

        # Checks on the requests of this cycle
        # WATCHDOG fails on the count of the cycle before; VIOLATION shows the count of this one
        pulsing = (request == 1) | (request == 2)
        watchdog_fail = self.enable and self.count_before >= limits.watchdog_timeout
        watchdog_reached = self.enable and self.count >= limits.watchdog_timeout
        hv_fail = hv > limits.hv_max
        burst_fail = pulsing & (self.burst >= limits.burst_max)
        duty_fail = pulsing & (bound + self.on + 1 > limits.duty_max)
        code_fail = request == CODE_BAD
        causes = CAUSE_WATCHDOG if watchdog_fail else 0
        failed = np.zeros(self.channels, dtype=bool)
        if self.gate:
            failed = burst_fail | duty_fail | code_fail
            causes |= (CAUSE_BURST if burst_fail.any() else 0) | (CAUSE_DUTY if duty_fail.any() else 0) \
                | (CAUSE_CODE if code_fail.any() else 0) | (CAUSE_HV if hv_fail else 0)
        violation = watchdog_reached or hv_fail or bool(code_fail.any()) or \
            bool((burst_fail | duty_fail).any())

        # Outputs of this cycle, all at clamp when any check fails
        open_outputs = self.gate and not causes
        drive = np.where(pulsing, request, 0) if open_outputs else np.zeros_like(request)
        hv_out = hv if open_outputs else 0
        output = (int(hv_out), tuple(int(code) for code in drive))
        if output != self.last_output:
            outcome.changes.append((cycle, output[0], output[1]))
            self.last_output = output
        if causes and (not self.fault or causes & ~self.causes):
            outcome.faults.append(Fault(cycle, causes, [int(c) for c in np.nonzero(failed)[0]]))
        if cycle in self.probes:
            outcome.estimates[cycle] = bound + int(self.on.max())
        if pulsing.any():
            outcome.peak_estimate = max(outcome.peak_estimate, bound + int(self.on[pulsing].max()) + 1)
        driven = drive != 0
        self.burst += driven
        self.on += driven

        # Register writes in this cycle, seen from the next
        kick = clear = False
        enable_next = self.enable
        while self.write_pointer < len(self.writes) and self.writes[self.write_pointer].cycle <= cycle + 1:
            index = self.write_pointer
            item = self.writes[index]
            self.write_pointer += 1
            error = None
            if item.addr == REG_TX_CTRL:
                enable_next = bool(item.data & 1)
                error = 0
            elif item.addr == REG_TX_KICK:
                kick = item.data == KICK_KEY
                error = 0 if kick else 1
            elif item.addr == REG_TX_CLEAR:
                # Refused on a violation in the cycle before or in this one
                clear = item.data == CLEAR_KEY and not violation and not self.violation_before
                error = 0 if clear else 1
            elif item.addr == REG_CTRL and item.data & CTRL_RUN and (self.fault or causes):
                error = 1
            outcome.write_errors[index] = error

        # Latch, gate and watchdog for the next cycle
        latched = self.fault or bool(causes)
        if clear and self.fault:
            outcome.clears.append(cycle)
        if clear:
            self.fault = bool(causes)
            self.causes = causes
        else:
            self.fault = latched
            self.causes |= causes
        self.gate = self.enable and not self.holdoff and not latched
        self.count_before = self.count
        self.violation_before = violation
        self.count = 0 if (kick or not self.enable) else min(self.count + 1, limits.watchdog_timeout)
        self.enable = enable_next
        while self.holdoff_pointer < len(self.holdoff_changes) and \
                self.holdoff_changes[self.holdoff_pointer][0] <= cycle + 1:
            self.holdoff = bool(self.holdoff_changes[self.holdoff_pointer][1])
            self.holdoff_pointer += 1

    def skip(self, cycle, end):
        """Next cycle that needs a step, passing over quiet cycles in one go."""
        if self.last_output is None or self.last_output[0] or any(self.last_output[1]):
            return cycle
        while self.point_index < len(self.points) and self.points[self.point_index] < cycle:
            self.point_index += 1
        target = self.points[self.point_index] if self.point_index < len(self.points) else end
        target = min(target, end)
        if self.enable:
            if self.count_before >= self.limits.watchdog_timeout:
                return cycle
            target = min(target, cycle + max(self.limits.watchdog_timeout - self.count, 0))
        if target <= cycle + 1:
            return cycle
        request, hv = self.request_at(cycle)
        if request.any() or hv:
            return cycle

        # Nothing is driven or counted in between, the registers hold and no violation persists
        self.violation_before = False
        if self.enable:
            self.count_before = min(self.count + target - 1 - cycle, self.limits.watchdog_timeout)
            self.count = min(self.count + target - cycle, self.limits.watchdog_timeout)
        else:
            self.count_before = self.count = 0
        self.gate = self.enable and not self.holdoff and not self.fault
        return target


# First boundary after a RUN
def duty_window(limits):
    """W, the duty window of the safety unit in cycles."""
    return (limits.duty_blocks + 1) * limits.block


def restart_frames(stop_frame, run_end, limits):
    """Earliest and latest frame of the first boundary after a RUN.

    The boundary is the next frame start F with 10 (F - S) >= W, S being the
    frame of the stop boundary. It comes no later than the first frame start
    at or after run_end, the last cycle of the RUN write's access phase, or the
    first F that meets the window, whichever is later.
    """
    quiet = stop_frame + -(-duty_window(limits) // SLOTS)
    return quiet, max(-(-run_end // SLOTS), quiet)


# Validator checks on transmit profiles and the list
def segment_fault(profile):
    """A played segment shorter than 8 cycles or with level 3."""
    for duration, level in profile.segments[:SEGMENTS]:
        if duration == 0:
            break
        if duration < SEGMENT_MIN or level & 3 == 3:
            return True
    return False


def enabled_end(profile, channels):
    """E of the validator, over the enabled elements of the build."""
    length = waveform_length(profile)
    enabled = [element for element in profile.enable if element < channels]
    if not enabled or length == 0:
        return 0
    return max((profile.delays[element] & 0x3FFF) + length for element in enabled)


@dataclass
class DutyWalk:
    window_frames: int
    laps: int
    rest: int
    peak: int
    worst: int
    opening: int
    lap_bursts: int
    walk: int
    swap: int


SWAP_FIRINGS = 2
GROUP_SWAP_FIRINGS = 17


def duty_walk(image, limits, duty_used=0, group=False):
    """Duty bound of the list as it plays and wraps, and the check across a swap.

    group is the GROUP bit of the commit command: the old bank then counts 17
    firings of twice burst_max before the swap instead of two.
    """
    entries = image.entries
    bursts = [pulse_cycles(image.tx_profiles[entry.tx]) for entry in entries]
    pris = [entry.pri for entry in entries]
    blocks = limits.duty_blocks
    window = (blocks + 1) * limits.block
    window_frames = -(-window // SLOTS)
    lap_frames = sum(pris)
    lap_bursts = sum(bursts)
    laps, rest = divmod(window_frames, lap_frames)
    count = len(entries)
    peak = max(bursts)
    starts = [0]
    for index in range(2 * count + 1):
        starts.append(starts[-1] + pris[index % count])
    worst = 0
    for first in range(count):
        total = bursts[first] + laps * lap_bursts
        for later in range(first + 1, first + count + 1):
            if starts[later] - starts[first + 1] < rest:
                total += bursts[later % count]
        worst = max(worst, total)
    opening = sum(bursts[index] for index in range(count) if starts[index] < rest)
    walk = worst + blocks * peak
    old_firings = GROUP_SWAP_FIRINGS if group else SWAP_FIRINGS
    swap = duty_used + 2 * old_firings * limits.burst_max + opening + laps * lap_bursts + blocks * peak
    return DutyWalk(window_frames, laps, rest, peak, worst, opening, lap_bursts, walk, swap)


def validator_codes(image, channels, limits, duty_used=0, group=False):
    """Codes of the transmit checks: BAD_PRI for the transmit end, TX_LIMIT and DUTY."""
    codes = []
    used = sorted({entry.tx for entry in image.entries if entry.tx < len(image.tx_profiles)})
    for index in used:
        profile = image.tx_profiles[index]
        if segment_fault(profile) or pulse_cycles(profile) > limits.burst_max \
                or (profile.hv_level & 3) > limits.hv_max:
            codes.append(14)
        shortest = min(entry.pri for entry in image.entries if entry.tx == index)
        if TX_LATENCY + enabled_end(profile, channels) > SLOTS * (shortest - SETUP_FRAMES):
            codes.append(11)
    if image.entries and all(entry.tx < len(image.tx_profiles) for entry in image.entries):
        walk = duty_walk(image, limits, duty_used, group)
        if walk.walk > limits.duty_max or walk.swap > limits.duty_max:
            codes.append(15)
    return codes
