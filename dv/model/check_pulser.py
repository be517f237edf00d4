# Pulser trace check

import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .build_case import expected_code
from .check_commit import CommitFormatError, parse_commits
from .szb_check import RunFormatError, parse_run
from .szb_verdict import RunVerdict, read_records, run_checker
from .szb_tx_model import (CTRL_RUN, REG_CTRL, REG_TX_CLEAR, REG_TX_CTRL, REG_TX_KICK,
                           SETUP_FRAMES, SLOTS, Firing, Limits, SafetyModel, Write,
                           build_requests, cause_text, duty_window, restart_frames)

FLAG_TX_FAULT = 1 << 3
FLAG_TX_ABORTED = 1 << 4
CLAMP_LIMIT = 4
WRITE_LEAD = 2
RESET_SETTLE = 16
MAX_REPORTED = 8
TX_REGISTERS = (REG_CTRL, REG_TX_CTRL, REG_TX_KICK, REG_TX_CLEAR)


class TraceFormatError(Exception):
    pass


def say(message):
    print(f"check_pulser: {message}", flush=True)


def parse_trace(path, channels):
    """Records of pulser.txt: resets, probe changes, output changes and register writes."""
    trace = {"resets": [], "probes": [], "changes": [], "writes": [], "pending": [], "forces": [],
             "end": None}
    for number, fields, raw in read_records(path):
        try:
            kind = fields[0]
            cycle = int(fields[1])
            if kind == "RESET":
                trace["resets"].append((cycle, int(fields[2])))
            elif kind == "PROBE":
                trace["probes"].append((cycle, int(fields[2])))
            elif kind == "P":
                hv = int(fields[2], 16)
                vector = int(fields[3], 16)
                codes = tuple((vector >> (2 * channel)) & 3 for channel in range(channels))
                trace["changes"].append((cycle, hv, codes))
            elif kind == "W":
                trace["writes"].append(Write(cycle, int(fields[2], 16), int(fields[3], 16),
                                             int(fields[4])))
            elif kind == "PENDING":
                trace["pending"].append((cycle, int(fields[2])))
            elif kind == "FORCE":
                hv = None if fields[2] == "-" else int(fields[2], 16)
                codes = None
                if fields[3] != "-":
                    vector = int(fields[3], 16)
                    codes = tuple((vector >> (2 * channel)) & 3 for channel in range(channels))
                trace["forces"].append((cycle, hv, codes))
            elif kind == "RELEASE":
                trace["forces"].append((cycle, None, None))
            elif kind == "END":
                trace["end"] = cycle
            else:
                raise TraceFormatError(f"line {number}: unknown record {kind}")
        except (ValueError, IndexError) as error:
            raise TraceFormatError(f"line {number}: {error}: {raw.strip()}") from error
    return trace


def write_effect(logged, offset):
    """Block cycle from which a write logged at testbench cycle P applies.

    Its access phase ends in cycle E = P - 1, and a transmit register write
    acts in cycle E - 2, so it holds from cycle E - 1.
    """
    return logged - offset - WRITE_LEAD


def cut_runs(runs, start, end):
    """Runs with the cycles from start up to end (None for no end) taken out."""
    kept = []
    for first, stop, code in runs:
        if first < start:
            kept.append((first, min(stop, start), code))
        if end is not None and stop > end:
            kept.append((max(first, end), stop, code))
    return [run for run in kept if run[0] < run[1]]


def apply_forces(requests, forces, channels):
    """Replace the requests with the codes and HV level that the testbench forced.

    Each FORCE record holds from its cycle to the next record, and a RELEASE
    record gives the requests back to the transmit path.
    """
    never = 1 << 62
    for index, (start, hv, codes) in enumerate(forces):
        end = forces[index + 1][0] if index + 1 < len(forces) else never
        if codes is not None:
            for channel in range(channels):
                runs = cut_runs(requests.runs[channel], start, end)
                if codes[channel]:
                    runs.append((start, end, codes[channel]))
                requests.runs[channel] = sorted(runs)
        if hv is not None:
            runs = cut_runs(requests.hv_runs, start, end)
            if hv:
                runs.append((start, end, hv))
            requests.hv_runs = sorted(runs)
    return requests


def value_at(changes, cycle):
    """Output of a change list in one cycle."""
    current = None
    for at, hv, codes in changes:
        if at > cycle:
            break
        current = (hv, codes)
    return current


class PulserChecker(RunVerdict):
    tool = "check_pulser"

    def __init__(self, case_path, run_dir):
        super().__init__(case_path, run_dir)
        self.channels = self.case.build.channels
        self.limits = Limits.from_tb(self.case.tb)
        self.settings = self.case.model.get("transmit", {})

    # Firings from the published lines
    def direct_records(self, session, bank_image):
        """Firings taken straight from the line headers when each line index names one entry."""
        records = {}
        for line in session.lines:
            images = [index for bank, index in bank_image if bank == line.bank]
            matches = [(index, position) for index in images
                       for position, entry in enumerate(self.case.images[index].entries)
                       if entry.line == line.line_index and entry.rx == line.rx_profile]
            if len({(index, self.case.images[index].entries[position].tx)
                    for index, position in matches}) != 1:
                return None
            index, position = matches[0]
            records[line.firing] = {"start": line.start_frame, "bank": line.bank, "image": index,
                                    "entry": self.case.images[index].entries[position]}
        return records

    def firings(self, session):
        bank_image = self.lines.banks(session)
        records = self.direct_records(session, bank_image) if self.settings.get("restarts") else None
        if records is None:
            records = self.lines.firings(session, bank_image)
        else:
            say(f"{len(records)} firings taken from the line headers, each line index naming one entry")
        self.reconstruction_errors()
        firings = []
        for number, record in sorted(records.items()):
            if "image" not in record:
                continue
            image = self.case.images[record["image"]]
            entry = record["entry"]
            if entry.tx >= len(image.tx_profiles):
                self.fail(f"firing {number}: transmit profile {entry.tx} is not in the image")
                continue
            firings.append(Firing(number, record["start"], image, image.tx_profiles[entry.tx]))
        return firings, records

    def holdoff_changes(self, probes, writes, offset, delay):
        """STATUS.HOLDOFF from each probe change on, in block cycles."""
        return [(cycle - offset + delay, 1) for cycle, _ in probes]

    def expected(self, firings, writes, holdoff, end, probes=(), forces=()):
        requests = apply_forces(build_requests(firings, self.channels), forces, self.channels)
        model = SafetyModel(self.channels, self.limits)
        return model.run(requests, writes, holdoff, [firing.announce for firing in firings], end,
                         probes)

    @staticmethod
    def first_drive(changes):
        for cycle, hv, codes in changes:
            if hv or any(codes):
                return cycle
        return None

    def compare(self, expected, observed, offset, start, end):
        """Compare the two change lists over block cycles start to end."""
        seen = [(cycle - offset, hv, codes) for cycle, hv, codes in observed]
        initial = value_at(seen, start)
        seen = [(start, initial[0], initial[1])] + [item for item in seen if start < item[0] < end]
        wanted = [item for item in expected if item[0] < end]
        initial = value_at(wanted, start)
        wanted = [(start, initial[0], initial[1])] + [item for item in wanted if start < item[0]]
        mismatches = []
        cycles = sorted({item[0] for item in seen} | {item[0] for item in wanted})
        for cycle in cycles:
            have = value_at(seen, cycle)
            want = value_at(wanted, cycle)
            if have != want:
                mismatches.append((cycle, want, have))
        return mismatches, len(wanted)

    def describe(self, cycle, want, have):
        parts = []
        if want[0] != have[0]:
            parts.append(f"hv_sel expected {want[0]} seen {have[0]}")
        differ = [c for c in range(self.channels) if want[1][c] != have[1][c]]
        for channel in differ[:4]:
            parts.append(f"channel {channel} expected {want[1][channel]:02b} seen {have[1][channel]:02b}")
        if len(differ) > 4:
            parts.append(f"{len(differ) - 4} more channels")
        return f"cycle {cycle}: " + ", ".join(parts)

    # Clamp latency after each fault and after a probe change
    def clamp_latency(self, observed, offset, cycle):
        """Cycles from a cycle until every output is at clamp for good, and the outputs driving just before.

        The clamp that counts is the one in force at or after the cycle. When the
        outputs were already at clamp in the cycle, it starts at the change that
        clamped them, so the latency is negative if that came earlier.
        """
        seen = [(at - offset, hv, codes) for at, hv, codes in observed]

        def clamped(value):
            return value is not None and not value[0] and not any(value[1])

        def driving_at(at):
            value = value_at(seen, at)
            return 0 if value is None else sum(1 for code in value[1] if code) + (1 if value[0] else 0)

        start = None
        if clamped(value_at(seen, cycle)):
            earlier = [item[0] for item in seen if item[0] <= cycle]
            start = earlier[-1] if earlier else cycle
        else:
            for at, hv, codes in seen:
                if at > cycle and not hv and not any(codes):
                    start = at
                    break
        if start is None:
            return None, driving_at(cycle - 1)
        return start - cycle, driving_at(start - 1)

    def check_flags(self, session, firings, records, fault_cycles, holdoff_cycle, runs=()):
        by_number = {firing.number: firing for firing in firings}
        announces = sorted((firing.announce, firing.number) for firing in firings)

        def current(cycle):
            numbers = [number for at, number in announces if at <= cycle]
            return numbers[-1] if numbers else None

        def line_over(number, cycle):
            """True when the firing's newest line sample is older than the cycle."""
            record = records[number]
            profile = self.case.images[record["image"]].rx_profiles[record["entry"].rx]
            return cycle >= SLOTS * (record["start"] + profile.latency + profile.start + profile.count - 1)

        # A flag raised after the line's last sample cannot reach its header, so
        # either value is taken then
        fault_firings = {current(cycle) for cycle in fault_cycles} - {None}
        loose = {current(cycle) for cycle in fault_cycles if current(cycle) and line_over(current(cycle), cycle)}
        abort_firing = current(holdoff_cycle) if holdoff_cycle is not None else None
        if abort_firing is not None and line_over(abort_firing, holdoff_cycle):
            loose.add(abort_firing)
        for number in sorted(loose):
            say(f"firing {number}: the flag comes after its line's last sample, so it is not required")
        wrong = 0
        for line in session.lines:
            want = (FLAG_TX_FAULT if line.firing in fault_firings else 0) | \
                (FLAG_TX_ABORTED if line.firing == abort_firing else 0)
            have = line.flags & (FLAG_TX_FAULT | FLAG_TX_ABORTED)
            if line.firing in loose:
                have &= ~want
                want = 0
            if have != want:
                wrong += 1
                if wrong <= MAX_REPORTED:
                    self.fail(f"firing {line.firing} beam {line.beam}: transmit flags {have:#x}, "
                              f"expected {want:#x}")
        say(f"{len(session.lines) - wrong} of {len(session.lines)} lines carry the expected "
            f"TX_FAULT and TX_ABORTED flags")
        stop_firing = max(fault_firings | ({abort_firing} - {None}), default=None)
        if stop_firing is not None:
            # Firings after a RUN accepted once the sequencer stopped are a new run
            stop_announce = by_number[stop_firing].announce if stop_firing in by_number else None
            resume = min((cycle for cycle in runs if stop_announce is not None and cycle > stop_announce),
                         default=None)
            later = sorted(number for number in by_number if number > stop_firing and
                           (resume is None or by_number[number].announce < resume))
            if resume is not None:
                say(f"RUN accepted at cycle {resume} after firing {stop_firing}, later firings allowed")
            if later:
                self.fail(f"firings {later[:MAX_REPORTED]} started after firing {stop_firing}, "
                          f"where the sequencer should have stopped")
            else:
                say(f"the sequencer stopped after firing {stop_firing}")
            if stop_firing not in {line.firing for line in session.lines}:
                self.fail(f"firing {stop_firing} published no line")

    def check_pass_window(self, pending, offset, firings):
        """A timed commit must pass in the setup window of a firing with the given HV level."""
        level = self.settings.get("pass_before_hv")
        if level is None:
            return
        if len(pending) != 1 or not pending[0][1]:
            self.fail(f"the timed commit left no pending swap ({pending})")
            return
        cycle = pending[0][0] - offset
        windows = [firing for firing in firings if firing.profile.hv_level == level
                   and SLOTS * (firing.start_frame - 128) <= cycle < SLOTS * firing.start_frame]
        if not windows:
            self.fail(f"the commit passed at cycle {cycle}, outside the setup window of every "
                      f"firing with HV level {level}")
            return
        firing = windows[0]
        say(f"the commit passed at cycle {cycle}, {SLOTS * firing.start_frame - cycle} cycles before "
            f"firing {firing.number} with HV level {level}")

    def check_restarts(self, records, writes, offset):
        """The first boundary after each accepted RUN that follows a stop keeps the RUN rule."""
        boundaries = {number: record["start"] - SETUP_FRAMES for number, record in records.items()
                      if "entry" in record}
        checked = 0
        for write in writes:
            if write.addr != REG_CTRL or not write.data & CTRL_RUN or write.error:
                continue
            run_end = write.cycle - 1 - offset
            before = [number for number, frame in boundaries.items() if SLOTS * frame < run_end]
            if not before:
                continue
            last = max(before)
            stop = boundaries[last] + records[last]["entry"].pri
            if SLOTS * stop > run_end:
                say(f"RUN ending at cycle {run_end} came while firing {last} was running")
                continue
            if last + 1 not in boundaries:
                self.fail(f"no firing after the RUN ending at cycle {run_end}")
                continue
            earliest, latest = restart_frames(stop, run_end, self.limits)
            frame = boundaries[last + 1]
            checked += 1
            say(f"RUN ending at cycle {run_end} after the stop boundary at frame {stop}: first "
                f"boundary at frame {frame}, allowed {earliest} to {latest} "
                f"(duty window {duty_window(self.limits)} cycles)")
            if not earliest <= frame <= latest:
                self.fail(f"firing {last + 1}: first boundary after RUN at frame {frame}, "
                          f"expected frame {earliest} to {latest}")
        wanted = self.settings.get("runs_after_stop")
        if wanted is not None and checked != wanted:
            self.fail(f"{checked} RUNs after a stop checked, the case expects {wanted}")

    def live_commits(self, offset):
        """Commits of the images that are checked on the live duty estimate, in block cycles."""
        if not any(self.case.live_duty):
            return []
        commits_path = os.path.join(self.run_dir, "commits.txt")
        if not self.have_files(commits_path):
            return []
        try:
            _, commits, _ = parse_commits(commits_path)
        except CommitFormatError as error:
            self.fail(str(error))
            return []
        live = []
        for index, image in enumerate(self.case.images):
            if not self.case.live_duty[index]:
                continue
            tag = self.case.tags[index] & 0xFF
            found = [commit for commit in commits if commit["tag"] == tag and "result" in commit]
            if not found:
                self.fail(f"tag {tag}: no result of a commit written while running")
            for commit in found:
                # End a pass at the read that showed it, before the new list's firings
                last = commit["pending"][1] if "pending" in commit else commit["posted"]
                live.append((index, commit, commit["issued"] - offset, last - offset))
        return live

    def check_live_codes(self, live, outcome):
        """The code of a commit on the live duty estimate, from the model's estimate in the run.

        The validator samples the estimate between the COMMIT write and the
        read that showed the result, so the model's code must be the same over
        that whole span.
        """
        for index, commit, first, last in live:
            image = self.case.images[index]
            estimates = [outcome.estimates[cycle] for cycle in range(first, last + 1)
                         if cycle in outcome.estimates]
            if last < first or len(estimates) != last + 1 - first:
                self.fail(f"tag {commit['tag']}: model estimates missing between cycles {first} and {last}")
                continue
            low, high = min(estimates), max(estimates)
            codes = {expected_code(image, self.case.build, image.probe_id, self.limits, used)
                     for used in (low, high)}
            say(f"tag {commit['tag']}: model duty estimate {low} to {high} from the COMMIT write at "
                f"cycle {first} to the read that showed the result at cycle {last}, model code "
                f"{sorted(codes)}, code seen {commit['result']}, the case expects "
                f"{self.case.expect_codes[index]}")
            if len(codes) != 1:
                self.fail(f"tag {commit['tag']}: the model's code changes within the span, so the case "
                          f"does not decide it")
                continue
            code = codes.pop()
            if code != self.case.expect_codes[index]:
                self.fail(f"tag {commit['tag']}: the model gives code {code}, the case expects "
                          f"{self.case.expect_codes[index]}")
            if commit["result"] != code:
                self.fail(f"tag {commit['tag']}: code {commit['result']}, the model gives {code}")

    # Properties that need no model
    def properties(self, observed, offset, firings):
        bad_codes = [cycle for cycle, _, codes in observed if 3 in codes]
        if bad_codes:
            self.fail(f"pulser code 11 driven at cycles {bad_codes[:MAX_REPORTED]}")
        announces = sorted(firing.announce + offset for firing in firings)
        longest = 0
        counts = [0] * self.channels
        previous = None
        for cycle, _, codes in observed + [(None, 0, (0,) * self.channels)]:
            if previous is not None:
                span_end = cycle if cycle is not None else previous[0] + 1
                # Restart the counts at the announcements inside the span
                for channel, code in enumerate(previous[2]):
                    if code:
                        counts[channel] += span_end - previous[0]
                        longest = max(longest, counts[channel])
                if any(previous[0] < at <= span_end for at in announces):
                    counts = [0] * self.channels
            previous = (cycle, None, codes)
        say(f"longest burst seen {longest} pulse cycles, limit {self.limits.burst_max}")
        if longest > self.limits.burst_max:
            self.fail(f"a burst of {longest} pulse cycles exceeds burst_max {self.limits.burst_max}")

    def run(self):
        lines_path = os.path.join(self.run_dir, "lines.txt")
        trace_path = os.path.join(self.run_dir, "pulser.txt")
        say(f"case {self.case.name}, reading {trace_path}")
        if not self.have_files(lines_path, trace_path):
            return self.finish()
        try:
            run = parse_run(lines_path)
            trace = parse_trace(trace_path, self.channels)
        except (RunFormatError, TraceFormatError) as error:
            self.fail(str(error))
            return self.finish()
        if trace["end"] is None:
            self.fail("pulser.txt has no END record")
            return self.finish()
        if len(run.sessions) != 1:
            self.fail(f"{len(run.sessions)} sessions in lines.txt, the pulser check takes one")
            return self.finish()
        session = run.sessions[0]
        releases = [cycle for cycle, level in trace["resets"] if level == 1]
        if not releases:
            self.fail("pulser.txt shows no release of reset")
            return self.finish()
        self.check_session(session, trace, releases[-1])
        return self.finish()

    def check_session(self, session, trace, release):
        """Compare the trace with the model from the start of the block's time base at release."""
        firings, records = self.firings(session)
        say(f"{len(firings)} firings from the lines, {len(trace['changes'])} output changes, "
            f"{len(trace['writes'])} register writes, reset released at cycle {release}")

        # Find the cycle offset from the first driven output
        writes = [write for write in trace["writes"] if write.addr in TX_REGISTERS]
        probes = trace["probes"][1:]
        end = trace["end"]

        def shifted(offset):
            return [Write(write_effect(write.cycle, offset), write.addr, write.data, write.error)
                    for write in writes]

        def holdoff_for(offset, delay):
            return self.holdoff_changes(probes, shifted(offset), offset, delay)

        # The gate register follows the holdoff by one cycle, so a holdoff taken at most four
        # cycles after the probe change closes the gate within the five cycles of the ports
        delays = list(range(1, self.settings.get("probe_delay_max", 4) + 1)) if probes else [0]
        def forced(offset):
            return [(cycle - offset, hv, codes) for cycle, hv, codes in trace["forces"]]

        if trace["forces"]:
            say(f"{len(trace['forces'])} forced request records from the testbench")
        offset = release
        outcome = self.expected(firings, shifted(offset), holdoff_for(offset, delays[-1]), end - offset,
                                forces=forced(offset))
        expected_first = self.first_drive(outcome.changes)
        observed_first = self.first_drive(trace["changes"])
        if expected_first is None or observed_first is None:
            if expected_first != observed_first:
                self.fail(f"the model drives first at {expected_first}, the trace at {observed_first}")
                return
            say("no output is driven, in the model or in the trace")
        else:
            offset = observed_first - expected_first
            say(f"block cycle 0 is testbench cycle {offset}, {offset - release} cycles after the "
                f"release of reset")
            if not 0 <= offset - release <= RESET_SETTLE:
                self.fail(f"first driven output at cycle {observed_first} does not fit the firing "
                          f"timing: cycle 0 would be {offset - release} cycles after the release")

        # Model run and comparison, with the holdoff latency that explains the trace
        best = None
        samples = [cycle - offset for cycle, _ in trace["pending"]]
        live = self.live_commits(offset)
        spans = [cycle for _, _, first, last in live for cycle in range(first, last + 1)]
        for delay in delays:
            outcome = self.expected(firings, shifted(offset), holdoff_for(offset, delay), end - offset,
                                    samples + spans, forced(offset))
            mismatches, total = self.compare(outcome.changes, trace["changes"], offset, 0,
                                             end - offset)
            if best is None or len(mismatches) < len(best[1]):
                best = (delay, mismatches, total, outcome)
            if not mismatches:
                break
        delay, mismatches, total, outcome = best
        if probes:
            say(f"holdoff taken {delay} cycles after the probe change (the synchronizer)")
        for cycle, want, have in mismatches[:MAX_REPORTED]:
            self.fail(self.describe(cycle, want, have))
        say(f"{total - min(len(mismatches), total)} of {total} expected output changes match the model"
            f", {len(mismatches)} cycles differ")

        # Register write responses
        moved = shifted(offset)
        checked = 0
        for write, error in zip(sorted(moved, key=lambda item: item.cycle), outcome.write_errors):
            if error is None:
                continue
            checked += 1
            if write.error != error:
                self.fail(f"write of {write.data:#010x} to {write.addr:#05x} at cycle {write.cycle}: "
                          f"PSLVERR {write.error}, expected {error}")
        say(f"{checked} transmit register writes checked for PSLVERR")

        # Faults and clamp latency
        for fault in outcome.faults:
            latency, driving = self.clamp_latency(trace["changes"], offset, fault.cycle)
            say(f"{cause_text(fault.causes)} violation at cycle {fault.cycle}: every output at clamp "
                f"{latency} cycles after it, {driving} outputs driving until then (limit {CLAMP_LIMIT})")
            if latency is None or latency > CLAMP_LIMIT:
                self.fail(f"outputs not at clamp within {CLAMP_LIMIT} cycles of the "
                          f"{cause_text(fault.causes)} violation at cycle {fault.cycle}")
        for clear in outcome.clears:
            say(f"fault cleared by the write in cycle {clear}")
        wanted = self.settings.get("faults")
        if wanted is not None:
            kinds = [cause_text(fault.causes) for fault in outcome.faults]
            if kinds != wanted:
                self.fail(f"the model gives faults {kinds}, the case expects {wanted}")
        holdoff_cycle = None
        for cycle, probe in probes:
            holdoff_cycle = cycle - offset + delay
            latency, driving = self.clamp_latency(trace["changes"], offset, cycle - offset)
            say(f"probe change to {probe} at cycle {cycle - offset}: every output at clamp "
                f"{latency} cycles later, {driving} outputs driving until then")
            if driving == 0 and self.settings.get("burst_at_probe_change", False):
                self.fail("no output was driving when the probe changed")
        self.check_pass_window(trace["pending"], offset, firings)
        say(f"largest H + on_c + 1 of a requested pulse in the model: {outcome.peak_estimate} "
            f"(duty_max {self.limits.duty_max})")
        for cycle in sorted(set(samples) & set(outcome.estimates)):
            say(f"duty estimate of the model at cycle {cycle}: {outcome.estimates[cycle]} "
                f"(duty_max {self.limits.duty_max})")
        self.check_live_codes(live, outcome)
        fault_cycles = [fault.cycle for fault in outcome.faults]
        runs = [write.cycle for write in shifted(offset) if write.addr == REG_CTRL and
                write.data & CTRL_RUN and not write.error]
        self.check_flags(session, firings, records, fault_cycles, holdoff_cycle, runs)
        self.check_restarts(records, writes, offset)
        self.properties(trace["changes"], offset, firings)
        driven = sum(1 for _, _, codes in trace["changes"] if any(codes))
        minimum = self.settings.get("min_pulse_changes", 0)
        if driven < minimum:
            self.fail(f"{driven} output changes with a pulse, the case needs at least {minimum}")


def main(argv=None):
    return run_checker(PulserChecker, "Check the pulser trace of a run against the model", argv)


if __name__ == "__main__":
    sys.exit(main())
