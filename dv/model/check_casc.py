# Two-chip line check

import argparse
import math
import os
import sys
import traceback

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import szb_geometry as geometry
from .build_case import load_case
from .check_commit import SETUP_FRAMES, SLOTS, CommitChecker, parse_commits
from .szb_afe_log import AfeLogError, afe_samples, read_afe_log
from .szb_casc_model import (CAUSE_NAMES, FLAG_CASCADE_ERROR, FLAG_CASCADED, LINK_CYCLES, LOSS_CYCLES,
                             SYNC_LATENCY, cascade_lines, miss_count)
from .szb_check import FLAG_NAMES, PREDICTED_FLAGS, Checker, RunFormatError, parse_run, rounding_floor
from .szb_iqd_model import is_iq
from .szb_rx_model import ReceiveInput, finish_lines, gain_at, tree_sums

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
# The root holds the leaf's pass once the leaf's next status word has crossed the link
STATUS_DELAY = LINK_CYCLES + 2 * 10
# The transmit starts a few cycles into its frame, and the testbench polls CASC_STATUS every 64 cycles
READY_EARLY = 20
READY_LATE = STATUS_DELAY + 64 + 40
# A boundary comes a few cycles after the cycle of its frame's slot 0
STOP_SLACK = 20
# A leaf's boundary follows the root's by the announcement, at most AnnounceDeadlineFrames later
ANNOUNCE_DEADLINE = 16 * 10


def read_casc_log(path):
    """Records of casc.txt: REG <chip> <name> <value>, and the other records as field lists."""
    registers = {}
    records = []
    ended = False
    with open(path) as handle:
        for raw in handle:
            fields = raw.split()
            if not fields:
                continue
            if fields[0] == "REG":
                registers[(fields[1], fields[2])] = int(fields[3], 16)
            elif fields[0] == "END":
                ended = True
            else:
                records.append(fields)
    return registers, records, ended


class CascChecker(Checker):
    predicted_flags = PREDICTED_FLAGS | FLAG_CASCADE_ERROR | FLAG_CASCADED

    def __init__(self, root_case, root_dir, leaf_case, leaf_dir, policy):
        super().__init__(root_case, root_dir, REPO_ROOT)
        self.leaf_case = load_case(leaf_case)
        self.leaf_dir = leaf_dir
        self.policy = policy
        self.leaf_generators = {}
        self.trees = {}
        self.misses_seen = 0
        self.flagged_lines = 0
        self.last_firing_flags = None
        self.line_flags = []

    # Leaf samples and sessions
    def leaf_receive(self, receive):
        # Keep the receive input itself, because an id() can be reused once it is freed
        key = (self.session_index, receive)
        cached = getattr(self, "_leaf_key", None)
        if cached is None or cached[0] != key[0] or cached[1] is not receive:
            session = self.leaf_sessions[self.session_index]
            images = self.case.images
            firings = [type(firing)(firing.number, firing.start, firing.bank,
                                    self.leaf_case.images[images.index(firing.image)])
                       for firing in receive.firings]
            self._leaf = ReceiveInput(
                samples=self.leaf_samples, lock_index=session.lock_index, lock_afe=session.lock_afe,
                track=receive.track, shift=receive.shift, dc_initial=receive.dc_initial,
                periodic=receive.periodic, firings=firings,
                first_firing_known=receive.first_firing_known)
            self._leaf_key = key
        return self._leaf

    def leaf_taps(self, image_index, profile_index, beams, transmit):
        saved = self.case, self.generators
        self.case, self.generators = self.leaf_case, self.leaf_generators
        try:
            return self.generator(image_index, profile_index, beams, transmit)
        finally:
            self.case, self.generators = saved

    # Expected root lines: both trees summed before the one saturation
    def expected(self, receive, record):
        image_index = record["image"]
        entry = record["entry"]
        beams = min(entry.beams, self.case.build.beams)
        profile = self.case.images[image_index].rx_profiles[entry.rx]
        leaf_profile = self.leaf_case.images[image_index].rx_profiles[entry.rx]
        _, (delay, phase, weight, _, _) = self.generator(image_index, entry.rx, entry.beams,
                                                         self.transmit_of(record))
        root_tree = tree_sums(receive, profile, record["start"], (delay, phase, weight), self.coefficients)
        _, (delay, phase, weight, _, _) = self.leaf_taps(image_index, entry.rx, entry.beams,
                                                         self.transmit_of(record))
        leaf_tree = tree_sums(self.leaf_receive(receive), leaf_profile, record["start"],
                              (delay, phase, weight), self.coefficients)
        self.trees[(self.session_index, record["start"])] = (root_tree, leaf_tree, profile, beams)
        return cascade_lines(root_tree, leaf_tree, profile, beams)

    def check_line(self, line, record, result, group_size=1):
        if line.flags & FLAG_CASCADE_ERROR and self.policy.get("misses", "none") != "none":
            root_tree, leaf_tree, profile, beams = self.trees[(self.session_index, record["start"])]
            if is_iq(profile):
                self.fail(f"descriptor {line.descriptor}: CASCADE_ERROR on an IQ line, which the "
                          f"checker cannot split into missed samples")
                return False

            # Take every sample as either the whole sum or the root's alone
            seen = line.samples()[:profile.count]
            whole = result.data
            alone = finish_lines(root_tree, profile, beams)[line.beam].data
            missed = np.zeros(root_tree.sums.shape, dtype=bool)
            missed[line.beam] = (seen != whole) & (seen == alone)
            result = cascade_lines(root_tree, leaf_tree, profile, beams, missed)[line.beam]

            # A miss where the leaf's sum changes no output sample cannot be told from the data
            result.flags |= FLAG_CASCADE_ERROR
            count = miss_count(missed, beams)
            self.misses_seen += count
            self.flagged_lines += 1
            print(f"check_casc: descriptor {line.descriptor} (firing {line.firing}, beam {line.beam}): "
                  f"CASCADE_ERROR, {count} samples without the leaf's sum")
        return super().check_line(line, record, result, group_size)

    # Float64 delay-and-sum of the whole array
    def figures(self, receive, records, results, members):
        per_profile = {}
        leaf_receive = self.leaf_receive(receive)
        chips = ((self.case, receive, self.generator),
                 (self.leaf_case, leaf_receive, self.leaf_taps))
        for number in sorted(members):
            record = records[number]
            entry = record["entry"]
            profile = self.case.images[record["image"]].rx_profiles[entry.rx]
            depth = geometry.depths(profile)
            gain = gain_at(profile.gain, depth).astype(np.float64) / 4096.0
            stats = per_profile.setdefault((record["image"], entry.rx),
                                           {"signal": 0.0, "error": 0.0, "lines": 0, "delay": 0.0,
                                            "points": 0.0, "channels": [], "floor": 0.0,
                                            "chip_delay": [0.0, 0.0], "active_deepest": None})
            stats["iq"] = is_iq(profile)
            trees = self.trees.get((self.session_index, record["start"]))
            if trees is None:
                continue
            reference = [np.zeros(len(depth)) for _ in results[number]]
            deepest = [np.zeros(0) for _ in results[number]]
            for chip_index, (case, chip_receive, taps_of) in enumerate(chips):
                image = case.images[record["image"]]
                chip_profile = image.rx_profiles[entry.rx]
                tree = trees[chip_index]
                generator, (_, _, weight, fine, active) = taps_of(record["image"], entry.rx, entry.beams,
                                                                  self.transmit_of(record))
                stimulus = case.stimulus
                mapping = image.element_map
                unmasked = set(image.mask)

                def signal(element, index, chip_receive=chip_receive, stimulus=stimulus, mapping=mapping,
                           unmasked=unmasked):
                    channel = mapping[element]
                    if channel not in unmasked:
                        return np.zeros_like(index)
                    afe = chip_receive.lock_afe + (index - chip_receive.lock_index)
                    value = stimulus.channel_signal(channel, afe)
                    if not chip_receive.periodic:
                        value = np.where((afe >= 0) & (afe <= stimulus.length - 1), value, 0.0)
                    return value

                for beam in range(len(reference)):
                    settings = chip_profile.beams[beam]
                    wave = image.tx_profiles[entry.tx].wave
                    exact = geometry.delay(chip_profile, image.positions_um, settings, depth,
                                           case.build.channels, wave=wave)
                    if active[:, beam, :].any():
                        error = np.abs(fine[:, beam, :] / 256.0 - exact)
                        worst = float(error[active[:, beam, :]].max())
                        stats["delay"] = max(stats["delay"], worst)
                        stats["chip_delay"][chip_index] = max(stats["chip_delay"][chip_index], worst)
                    points = generator.exact_points(beam)[:, :-1]
                    starts = generator.segment_starts()[:-1]
                    exact_points = geometry.delay(chip_profile, image.positions_um, settings, starts,
                                                  case.build.channels, wave=wave)
                    stats["points"] = max(stats["points"], float(np.abs(points / 256.0 - exact_points).max()))
                    taps = weight[:, beam, :] * tree.good[:, beam, :]
                    reference[beam] += geometry.delay_and_sum(signal, taps, exact, record["start"]) * gain
                    deepest[beam] = np.concatenate([deepest[beam], taps[:, -1].astype(np.float64)])

            # Elements that add to the deepest sample, over both chips
            for beam, last in enumerate(deepest):
                active_count = int(np.count_nonzero(last))
                if stats["active_deepest"] is None or active_count < stats["active_deepest"]:
                    stats["active_deepest"] = active_count
                if last.any():
                    stats["channels"].append(last.sum() ** 2 / np.sum(last ** 2))
            for beam, result in enumerate(results[number]):
                line_signal = float(np.sum(reference[beam] ** 2))
                line_error = float(np.sum((result.rf - reference[beam]) ** 2))
                stats["signal"] += line_signal
                stats["error"] += line_error
                stats["lines"] += 1
                stats["floor"] += rounding_floor(len(reference[beam]))
                if line_signal > rounding_floor(len(reference[beam])):
                    ratio = 10 * math.log10(line_signal / max(line_error, 1e-30))
                    if "lowest" not in stats or ratio < stats["lowest"][0]:
                        stats["lowest"] = (ratio, beam, number)
        return per_profile

    def report_figures(self, per_profile):
        super().report_figures(per_profile)
        elements = 2 * self.case.build.channels
        for (image_index, profile_index), stats in sorted(per_profile.items()):
            label = f"image {image_index} profile {profile_index}"
            root_delay, leaf_delay = stats["chip_delay"]
            print(f"check_casc: {label}: worst delay error {root_delay:.4f} samples on the root, "
                  f"{leaf_delay:.4f} on the leaf")
            active = stats["active_deepest"]
            print(f"check_casc: {label}: {active} of {elements} elements add to the deepest sample of "
                  f"every line")
            if self.policy.get("all_active_at_depth") and active != elements:
                self.fail(f"{label}: {active} of {elements} elements add to the deepest sample, the case "
                          f"needs every element")

    # Whole run
    def run(self):
        self.leaf_samples = afe_samples(self.leaf_case, self.leaf_dir, self.fail)
        path = os.path.join(self.leaf_dir, "lines.txt")
        try:
            leaf_run = parse_run(path)
        except (OSError, RunFormatError) as error:
            self.fail(f"leaf lines.txt: {error}")
            return self.finish()
        if not leaf_run.ended:
            self.fail("leaf lines.txt has no END record")
        if any(session.lines for session in leaf_run.sessions):
            self.fail("the leaf published lines")
        self.leaf_sessions = leaf_run.sessions
        self.leaf_counters = leaf_run.counters
        if self.leaf_counters.get("published", 0):
            self.fail(f"leaf LINES_PUBLISHED {self.leaf_counters['published']}")
        self.session_index = 0

        # Sessions begin at each LOCK, and the first ones after the start follow the root's resets
        self.root_resets = 0
        path = os.path.join(os.path.dirname(self.run_dir), "casc.txt")
        if os.path.isfile(path):
            _, records, _ = read_casc_log(path)
            self.root_resets = sum(1 for fields in records if fields[:2] == ["RESET", "root"])
        return super().run()

    def stops_allowed(self):
        """A root that stops on a leaf's fault is run again after the clear."""
        return super().stops_allowed() or "leaf_fault_after_lines" in self.case.tb

    def banks(self, session):
        """Passes alternate the banks, from bank 0 after a reset of the root.

        A session that a sync restart began without a reset of the root goes on
        from the root's last bank, so its first pass is taken in either bank.
        """
        if self.session_index == 0 or self.root_reset_before(self.session_index):
            return super().banks(session)
        saved = session.commits
        bank_image = []
        for tag, code, bank_after in saved:
            matches = [i for i, image_tag in enumerate(self.case.tags) if image_tag == tag]
            if not matches:
                self.fail(f"COMMIT tag {tag} is not a tag of the case")
                continue
            index = matches[0]
            if code != self.case.expect_codes[index]:
                self.fail(f"commit tag {tag}: code {code}, expected {self.case.expect_codes[index]}")
            if code == 0:
                if bank_image and bank_after == bank_image[-1][0]:
                    self.fail(f"commit tag {tag}: active bank {bank_after} did not swap")
                bank_image.append((bank_after, index))
        return bank_image

    def root_reset_before(self, index):
        """Whether the root was reset between session index - 1 and session index."""
        return 0 < index <= self.root_resets

    def firings(self, session, bank_image):
        """A restart without a reset of the root goes on with its firing numbers."""
        records = super().firings(session, bank_image)
        if self.session_index > 0 and not self.root_reset_before(self.session_index) and session.lines:
            first = min(line.firing for line in session.lines)
            for number in [number for number, record in records.items()
                           if number < first and record.get("inferred")]:
                del records[number]
        return records

    def check_session(self, session, counters):
        # A sync restart without a reset of the root leaves its descriptor numbers running
        if session.lines and session.lines[0].descriptor != 0 and self.session_index > 0 \
                and not self.root_reset_before(self.session_index):
            offset = session.lines[0].descriptor
            print(f"check_casc: session {self.session_index} continues the descriptors from {offset}")
            for line in session.lines:
                line.descriptor -= offset
            if counters is not None:
                counters = dict(counters, published=counters["published"] - offset)
        if self.session_index >= len(self.leaf_sessions):
            self.fail(f"root session {self.session_index} has no leaf session")
            self.session_index += 1
            return
        if not session.lines:
            self.fail(f"session {self.session_index}: the root published no line")
            self.session_index += 1
            return
        leaf = self.leaf_sessions[self.session_index]
        print(f"check_casc: session {self.session_index}: leaf lock index {leaf.lock_index} at AFE sample "
              f"{leaf.lock_afe}, {len(leaf.commits)} commits")
        for tag, code, _ in leaf.commits:
            matches = [index for index, image_tag in enumerate(self.leaf_case.tags) if image_tag == tag]
            if not matches:
                self.fail(f"leaf COMMIT tag {tag} is not a tag of the case")
            elif code != self.leaf_case.expect_codes[matches[0]]:
                self.fail(f"leaf commit tag {tag}: code {code}, expected "
                          f"{self.leaf_case.expect_codes[matches[0]]}")
        super().check_session(session, counters)
        if session.lines:
            last = max(line.firing for line in session.lines)
            self.last_firing_flags = (last, sum(1 for line in session.lines
                                                if line.firing == last and line.flags & FLAG_CASCADE_ERROR))
        for line in session.lines:
            if not line.flags & FLAG_CASCADED:
                self.fail(f"descriptor {line.descriptor}: root line without CASCADED")
            self.line_flags.append((self.session_index, line.firing, line.beam, line.flags, line.count))
        self.session_index += 1


def flag_names(flags):
    return [name for bit, name in FLAG_NAMES.items() if flags >> bit & 1]


def check_flag_pattern(checker, policy, misses, fail):
    """Lines that carry CASCADE_ERROR, firing by firing, and the lines after them."""
    firings = {}
    for session, firing, beam, flags, count in checker.line_flags:
        firings.setdefault((session, firing), []).append((beam, flags, count))
    flagged = sorted(key for key, lines in firings.items()
                     if any(flags & FLAG_CASCADE_ERROR for _, flags, _ in lines))
    by_flag = {name: sum(1 for *_, flags, _ in checker.line_flags if name in flag_names(flags))
               for name in FLAG_NAMES.values()}
    print(f"check_casc: {len(checker.line_flags)} root lines in {len(firings)} firings, flags "
          f"{ {name: count for name, count in by_flag.items() if count} }, firings with CASCADE_ERROR "
          f"{[firing for _, firing in flagged]}")

    # Each fault flags every line of its own firing, and the firings after the last are whole
    wanted = policy.get("flagged_firings")
    if wanted is not None:
        if len(flagged) != wanted:
            fail(f"{len(flagged)} firings carry CASCADE_ERROR, the case injects faults into {wanted}")
        for key in flagged:
            partial = [beam for beam, flags, _ in firings[key] if not flags & FLAG_CASCADE_ERROR]
            if partial:
                fail(f"firing {key[1]}: beams {partial} lack CASCADE_ERROR while the firing's other "
                     f"lines carry it")
        if flagged:
            session, last = flagged[-1]
            later = sorted(firing for other, firing in firings if other == session and firing > last)
            print(f"check_casc: firings after the last flagged one {later}")
            if not later:
                fail(f"no firing was published after firing {last}, the last with CASCADE_ERROR")

    # A root that stops on a cascade error flags the lines of the firing in flight, and only those
    if policy.get("in_flight_flagged") and firings:
        last = max(firings)
        print(f"check_casc: firing {last[1]} was in flight at the stop")
        if flagged != [last] or any(not flags & FLAG_CASCADE_ERROR for _, flags, _ in firings[last]):
            fail(f"firings {[firing for _, firing in flagged]} carry CASCADE_ERROR, the stop flags every line "
                 f"of firing {last[1]} alone")

    # A miss flags its line, so the count is bounded by the samples of flagged lines
    if policy.get("miss_bound") and misses is not None:
        bound = sum(count for *_, flags, count in checker.line_flags if flags & FLAG_CASCADE_ERROR)
        print(f"check_casc: CASC_MISS_COUNT {misses}, at most {bound} by the flagged lines' samples")
        if misses > bound:
            fail(f"CASC_MISS_COUNT {misses} exceeds the {bound} samples of the lines with CASCADE_ERROR")

        # A stop on the leaf's fault misses nothing, because the leaf finishes its line
        if "miss_count" in policy and misses != policy["miss_count"]:
            fail(f"CASC_MISS_COUNT {misses}, the case expects {policy['miss_count']}")

        # A firing that the leaf does not play misses in every sample of its lines
        if policy.get("miss_whole_lines") and misses != bound:
            fail(f"CASC_MISS_COUNT {misses}, the lines with CASCADE_ERROR miss the leaf in all {bound} samples")

    # A fault that the leaf reports reaches the root's lines
    if policy.get("tx_fault_lines") == "required" and not by_flag["TX_FAULT"]:
        fail("the leaf latched a transmit fault while running, but no root line carries TX_FAULT")


def duty_window(spec):
    """Duty window W of the leaf's safety unit in cycles, from the testbench's limits."""
    settings = dict(spec.get("tb", {}))
    settings.update(spec.get("leaf_tb", {}))
    block_log2 = int(str(settings.get("safe_duty_block_log2", "A")), 16)
    blocks = int(str(settings.get("safe_duty_blocks", "8")), 16)
    return (blocks + 1) << min(max(block_log2, 4), 24)


def check_start_ready(spec, checker, records, leaf_dir, fail):
    """The root sees the leaf start-ready a duty window after the boundary that would follow its last firing."""
    readies = [(int(fields[1]), int(fields[2])) for fields in records if fields[0] == "READY"]
    if not readies:
        fail("the case checks when the leaf is start-ready, but casc.txt has no READY record")
        return
    pris = {entry.pri for image in checker.leaf_case.images for entry in image.entries}
    if len(pris) != 1:
        fail(f"the start-ready check needs one PRI in every list, the case has {sorted(pris)}")
        return
    pri = pris.pop()
    window = duty_window(spec)
    try:
        fires = [cycle for cycle, _ in read_afe_log(os.path.join(leaf_dir, "afe.txt")).fires]
    except (OSError, AfeLogError) as error:
        fail(f"leaf afe.txt: {error}")
        return
    for stopped, seen in readies:
        played = [cycle for cycle in fires if cycle < stopped]
        if not played:
            fail(f"no leaf transmit before the stop at cycle {stopped}")
            continue
        boundary = played[-1] + SLOTS * (pri - SETUP_FRAMES)
        low = boundary + window - READY_EARLY
        high = boundary + window + READY_LATE
        print(f"check_casc: leaf's last transmit at cycle {played[-1]}, next boundary about {boundary}, "
              f"duty window {window}, root saw it start-ready at cycle {seen} "
              f"({seen - boundary - window:+d} cycles from the window's end, allowed {-READY_EARLY} to "
              f"+{READY_LATE})")
        if not low <= seen <= high:
            fail(f"the root saw the leaf start-ready at cycle {seen}, expected {low} to {high}")


def check_stop_after_line(policy, records, root_dir, fail):
    """A root that stops on a cascade error starts no firing whose boundary follows the error."""
    kind = policy["stop_after"]
    if kind == "sync":
        events = [int(fields[1]) for fields in records if fields[0] == "SYNC" and fields[2] == "0"]
        latest = SYNC_LATENCY
    else:
        events = [int(fields[2]) for fields in records if fields[0] == "FAULT" and fields[1] == kind]
        latest = LINK_CYCLES + LOSS_CYCLES
    if not events:
        fail(f"the case stops the root on a {kind} event, but casc.txt records none")
        return
    event = events[-1]
    try:
        fires = [cycle for cycle, _ in read_afe_log(os.path.join(root_dir, "afe.txt")).fires]
    except (OSError, AfeLogError) as error:
        fail(f"root afe.txt: {error}")
        return
    before = [cycle for cycle in fires if cycle <= event]
    late = [cycle for cycle in fires if cycle - SLOTS * SETUP_FRAMES > event + latest + STOP_SLACK]
    print(f"check_casc: {kind} event at cycle {event}, cause by cycle {event + latest}, last root transmit "
          f"before it at {before[-1] if before else None}, {len(fires) - len(before)} after it, "
          f"{len(late)} with their boundary after the cause")
    if late:
        fail(f"the root started firings at cycles {late[:4]} after the {kind} error at cycle {event}")


def check_lockstep(root_dir, leaf_dir, fail, skips=0, required=None):
    """Both chips' pulsers start every firing in the same cycle."""
    try:
        root = read_afe_log(os.path.join(root_dir, "afe.txt"))
        leaf = read_afe_log(os.path.join(leaf_dir, "afe.txt"))
    except (OSError, AfeLogError) as error:
        fail(f"afe.txt: {error}")
        return
    root_fires = [cycle for cycle, _ in root.fires]
    leaf_fires = [cycle for cycle, _ in leaf.fires]
    only_root = sorted(set(root_fires) - set(leaf_fires))
    only_leaf = sorted(set(leaf_fires) - set(root_fires))
    print(f"check_casc: lockstep: {len(root_fires)} root transmits, {len(leaf_fires)} leaf transmits, "
          f"{len(only_root)} only on the root, {len(only_leaf)} only on the leaf")
    if not root_fires:
        fail("no transmit on the root")
    if len(only_root) > skips:
        fail(f"root transmits with no leaf transmit in the same cycle: {only_root[:8]}, the case allows {skips}")
    if only_leaf:
        fail(f"leaf transmits with no root transmit in the same cycle: {only_leaf[:8]}")
    if required is not None and len(only_root) != required:
        fail(f"{len(only_root)} firings on the root alone, the leaf must refuse exactly {required}")


class CascCommitChecker(CommitChecker):
    """Commit timing of the root, with the pass taken when the root holds both chips' passes."""

    tool = "check_commit"

    def __init__(self, case_path, run_dir, leaf_dir):
        super().__init__(case_path, run_dir)
        self.leaf_dir = leaf_dir

    def load_commits(self, path):
        releases, commits, ended = parse_commits(path)
        leaf_path = os.path.join(self.leaf_dir, "commits.txt")
        if not os.path.isfile(leaf_path):
            self.fail(f"{leaf_path} is missing")
            return releases, commits, ended
        _, leaf_commits, leaf_ended = parse_commits(leaf_path)
        if not leaf_ended:
            self.fail("leaf commits.txt has no END record")
        for commit in commits:
            if commit.get("result") != 0:
                continue
            twins = [leaf for leaf in leaf_commits if leaf["tag"] == commit["tag"] and "pending" in leaf]
            if not twins or "pending" not in commit:
                self.fail(f"tag {commit['tag']}: the leaf's pass was not seen while running")
                continue
            leaf_low, leaf_high = twins[0]["pending"]
            low, high = commit["pending"]
            commit["pending"] = (max(low, leaf_low), max(high, leaf_high + STATUS_DELAY))
            self.say(f"tag {commit['tag']}: root pass {low} to {high}, leaf pass {leaf_low} to {leaf_high}, "
                     f"both held by the root from {commit['pending'][0]} to {commit['pending'][1]}")
            if "swap" in commit and "swap" in twins[0]:
                root_swap, leaf_swap = commit["swap"], twins[0]["swap"]
                commit["leaf_swap"] = leaf_swap
                self.say(f"tag {commit['tag']}: swap seen on the root {root_swap}, on the leaf {leaf_swap}")
            elif "swap" in commit:
                self.fail(f"tag {commit['tag']}: the root swapped, but the leaf's swap was not seen")
        return releases, commits, ended

    def measure(self, commit, release, records, after):
        figure = super().measure(commit, release, records, after)
        if figure is None:
            return None
        tag = figure["tag"]

        # The swap comes within one PRI of the cycle in which the root holds both passes
        bound = figure["pri"] + figure["resolution"]
        self.say(f"tag {tag}: swap {figure['pass_to_swap']} cycles after the root holds both passes, "
                 f"PRI {figure['pri']}, bound {bound}")
        if figure["pass_to_swap"] > bound:
            self.fail(f"tag {tag}: swap {figure['pass_to_swap']} cycles after the root holds both passes, "
                      f"more than the PRI of {figure['pri']} cycles")

        # The leaf swaps at the boundary that the root announces after its own swap
        if "leaf_swap" in commit:
            root_low, root_high = commit["swap"]
            leaf_low, leaf_high = commit["leaf_swap"]
            self.say(f"tag {tag}: the leaf swapped between {leaf_low} and {leaf_high}, the root between "
                     f"{root_low} and {root_high}")
            if leaf_high < root_low or leaf_low > root_high + ANNOUNCE_DEADLINE:
                self.fail(f"tag {tag}: the leaf swapped between cycles {leaf_low} and {leaf_high}, not at the "
                          f"boundary that the root announced after its swap between {root_low} and {root_high}")
        return figure


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a two-chip run against the cascade model")
    parser.add_argument("case")
    parser.add_argument("run_dir")
    args = parser.parse_args(argv)
    import json
    with open(args.case) as handle:
        spec = json.load(handle)
    policy = spec["model"].get("cascade", {})
    root_dir = os.path.join(args.run_dir, "root")
    leaf_dir = os.path.join(args.run_dir, "leaf")
    root_case = os.path.join(root_dir, "case.json")
    leaf_case = os.path.join(leaf_dir, "case.json")
    failed = 0
    try:
        checker = CascChecker(root_case, root_dir, leaf_case, leaf_dir, policy)
        failed |= checker.run()
        errors = []
        check_lockstep(root_dir, leaf_dir, errors.append, int(spec.get("tb", {}).get("lockstep_skips", 0)),
                       policy.get("root_alone_firings"))

        # Cascade registers at the end of the run
        path = os.path.join(args.run_dir, "casc.txt")
        if not os.path.isfile(path):
            errors.append(f"{path} is missing")
        else:
            registers, records, ended = read_casc_log(path)
            if not ended:
                errors.append("casc.txt has no END record")
            misses = registers.get(("root", "CASC_MISS_COUNT"))
            print(f"check_casc: CASC_MISS_COUNT {misses}, {checker.misses_seen} missed samples in "
                  f"{checker.flagged_lines} flagged lines")
            for chip in ("root", "leaf"):
                required = set(policy.get(f"{chip}_causes", []))
                allowed = required | set(policy.get(f"{chip}_causes_allowed", []))
                cause = registers.get((chip, "CASC_CAUSE"))
                if cause is None:
                    errors.append(f"casc.txt lacks {chip} CASC_CAUSE")
                    continue
                names = {name for bit, name in enumerate(CAUSE_NAMES) if cause >> bit & 1}
                print(f"check_casc: {chip} CASC_CAUSE {cause:#04x} {sorted(names)} at the end, required "
                      f"{sorted(required)}, allowed {sorted(allowed)}")
                if not required <= names or not names <= allowed:
                    errors.append(f"{chip} CASC_CAUSE {sorted(names)}, required {sorted(required)}, "
                                  f"allowed {sorted(allowed)}")
            # Causes read at the events of the run, before the testbench cleared them
            for chip in ("root", "leaf"):
                wanted = set(policy.get(f"{chip}_event_causes", []))
                seen = set()
                for fields in records:
                    if fields[0] == "CAUSE" and fields[1] == chip:
                        value = int(fields[2], 16)
                        seen |= {name for bit, name in enumerate(CAUSE_NAMES) if value >> bit & 1}
                print(f"check_casc: {chip} causes read at the events {sorted(seen)}, required {sorted(wanted)}")
                if not wanted <= seen:
                    errors.append(f"{chip} causes at the events {sorted(seen)} lack {sorted(wanted - seen)}")
            drops = registers.get(("leaf", "CASC_DROP_COUNT"))
            print(f"check_casc: leaf CASC_DROP_COUNT {drops}, root CASC_DROP_COUNT "
                  f"{registers.get(('root', 'CASC_DROP_COUNT'))}")
            if policy.get("leaf_drops") == "required" and not drops:
                errors.append("the case stalls the link, but the leaf counted no dropped frame")
            if policy.get("leaf_drops", "none") == "none" and drops:
                errors.append(f"leaf CASC_DROP_COUNT {drops} where the case expects none")
            mode = policy.get("misses", "none")
            if misses is None:
                errors.append("casc.txt lacks the root's CASC_MISS_COUNT")
            elif mode == "none" and (misses or checker.flagged_lines):
                errors.append(f"CASC_MISS_COUNT {misses} and {checker.flagged_lines} CASCADE_ERROR lines "
                              f"where the case expects none")
            elif mode == "required" and not checker.flagged_lines:
                errors.append("the case injects a link fault, but no line carries CASCADE_ERROR")
            elif mode == "required" and checker.flagged_lines < policy.get("min_flagged", 1):
                errors.append(f"{checker.flagged_lines} lines carry CASCADE_ERROR, the case needs "
                              f"{policy.get('min_flagged', 1)}")
            elif mode != "none" and misses < checker.misses_seen:
                errors.append(f"CASC_MISS_COUNT {misses} below the {checker.misses_seen} samples that "
                              f"lack the leaf's sum")
            check_flag_pattern(checker, policy, misses, errors.append)

            # SYNCED at the end, which only reset, a CASC_CTRL write or SYNC_ERROR clears
            for chip, wanted in policy.get("synced_at_end", {}).items():
                status = registers.get((chip, "CASC_STATUS"))
                synced = None if status is None else bool(status & 1)
                print(f"check_casc: {chip} SYNCED {synced} at the end, expected {wanted}")
                if synced != wanted:
                    errors.append(f"{chip} SYNCED is {synced} at the end, the case expects {wanted}")
            if "periodic_edges_min" in policy:
                edges = sum(1 for fields in records if fields[0] == "SYNC" and fields[2] == "0")
                print(f"check_casc: {edges} sync edges on the time base while running")
                if edges < policy["periodic_edges_min"]:
                    errors.append(f"{edges} sync edges while running, the case needs {policy['periodic_edges_min']}")
            if policy.get("stop_after"):
                check_stop_after_line(policy, records, root_dir, errors.append)
            if policy.get("start_ready"):
                check_start_ready(spec, checker, records, leaf_dir, errors.append)
        if policy.get("last_firing_whole") and checker.last_firing_flags is not None:
            number, flagged = checker.last_firing_flags
            print(f"check_casc: last published firing {number}: {flagged} lines with CASCADE_ERROR")
            if flagged:
                errors.append(f"the last firing {number} after the faults is not whole")
        for message in errors:
            print(f"check_casc: ERROR {message}")
        failed |= bool(errors)
        failed |= CascCommitChecker(root_case, root_dir, leaf_dir).run()
    except Exception as error:
        traceback.print_exc()
        print(f"check_casc: ERROR checker crashed: {type(error).__name__}: {error}")
        failed = 1
    print("check_casc: FAIL" if failed else "check_casc: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
