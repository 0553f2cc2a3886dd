#!/usr/bin/env python3
"""Droop model, raise counts and guardband moves of the long run."""

import bisect
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

import dvfs_gb_ref as gbd
import lat_ref as ref
import post
from droop_model import DROOP_LATENCY, WARN_LATENCY
from run_tests import parse_regs_header

HERE = Path(__file__).resolve().parent
EPOCH = ref.EPOCH_CYCLES
REQUIRED = re.compile(r"MARK \d+ (\d+) droops and at least (\d+) warnings over (\d+) cycles")
COUNTS = re.compile(
    r"warning trips: (\d+) raised the level in force, (\d+) raised none; "
    r"droop crossings: (\d+) raised the level in force, (\d+) raised none; "
    r"(\d+) warning raises checked at (\d+) cycles and (\d+) droop raises at (\d+)")
GB_REQUIRED = re.compile(r"MARK \d+ guardband +(adaptive|fixed) with at least (\d+) level changes")
GB_SUMMARY = re.compile(r"guardband: \d+ boundaries .*?, (\d+) level changes, (\d+) raise, (\d+) lower "
                        r"and (\d+) max pulses.*?levels of (\d+) boundaries read back")
MARGIN = re.compile(r"MARK \d+ detector margin: (\d+) acknowledges, (\d+) ambiguous, (\d+) unresolved, "
                    r"lowest code (\d+), largest term (\d+)")
CROSSINGS = re.compile(r"droop model: \d+ cycles modelled, (\d+) crossings")


def required(path):
    """Droops and warnings that must raise the level in force and the cycles of the run, from the
    test's MARK line."""
    for line in open(path, errors="replace"):
        match = REQUIRED.match(line)
        if match:
            return int(match.group(1)), int(match.group(2)), int(match.group(3))
    raise SystemExit("bench.log has no line with the required droops and warnings")


# Guardband levels of the regulator moves

class RunLog:
    """Ports, transfers and level reads of the bench log, in timebase cycles."""

    def __init__(self, path, registers):
        addr = {name: registers[name]["addr"] for name in
                ("GB_LEVELS", "GB_STEP", "DVFS_VF", "DVFS_CTRL", "DVFS_VREG_ERR_LO", "ALLOC_MANUAL",
                 "ALLOC_MANUAL_TARGET", "LIM_COMMIT")}
        self.releases = 0
        self.release = None
        self.vreg = defaultdict(list)
        self.level_reads = []
        self.writes = defaultdict(list)
        self.margin = None
        by_addr = {}
        for name in addr:
            count = registers[name]["count"]
            for element in range(count):
                by_addr[addr[name] + 4 * element] = (name, element)
        for line in open(path, errors="replace"):
            if not line.startswith(("VREG ", "RD ", "WR ", "RST ", "MARK ")):
                continue
            fields = line.split()
            if fields[0] != "RST" and self.release is None:
                continue
            if fields[0] == "RST":
                if fields[2] == "1":
                    self.releases += 1
                    self.release = int(fields[1])
            elif fields[0] == "VREG":
                cycle = int(fields[1]) - self.release
                self.vreg[int(fields[2])].append((cycle, int(fields[3]), int(fields[4], 16), int(fields[5])))
            elif fields[0] == "RD":
                if int(fields[2], 16) == addr["GB_LEVELS"] and fields[5] == "0":
                    self.level_reads.append((int(fields[1]) - 1 - self.release, int(fields[3], 16)))
            elif fields[0] == "WR":
                where = by_addr.get(int(fields[2], 16))
                if where is not None and fields[6] == "0":
                    self.writes[where[0]].append((int(fields[1]) - self.release, where[1],
                                                  int(fields[3], 16), int(fields[4], 16)))
            elif fields[0] == "MARK":
                match = MARGIN.match(line)
                if match:
                    self.margin = [int(x) for x in match.groups()]


class Settings:
    """Values of one direct register by cycle: a write of cycle c is in force from c + 1."""

    def __init__(self, writes, reset):
        self.cycles = [-1]
        self.values = [list(reset)]
        for cycle, element, data, _ in writes:
            values = list(self.values[-1])
            values[element] = data
            self.cycles.append(cycle + 1)
            self.values.append(values)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]


def manual_targets(log, registers, epochs):
    """Manual targets used by the allocator run of every epoch, None where the targets are
    not manual. A commit completing in cycle c applies at the first boundary after c."""
    shadow = list(registers["ALLOC_MANUAL_TARGET"]["reset"])
    manual_shadow = registers["ALLOC_MANUAL"]["reset"][0]
    active = (list(shadow), manual_shadow)
    pending = None
    events = sorted([(c, "target", e, d) for c, e, d, _ in log.writes["ALLOC_MANUAL_TARGET"]] +
                    [(c, "manual", e, d) for c, e, d, _ in log.writes["ALLOC_MANUAL"]] +
                    [(c, "commit", e, d) for c, e, d, s in log.writes["LIM_COMMIT"] if d & 1 and s & 1])
    position = 0
    targets = {}
    for epoch in range(epochs):
        boundary = epoch * EPOCH
        while position < len(events) and events[position][0] < boundary:
            cycle, what, element, data = events[position]
            position += 1
            if what == "target":
                shadow[element] = data & 0xF
            elif what == "manual":
                manual_shadow = data & 1
            elif pending is None:
                pending = (list(shadow), manual_shadow)
        if pending is not None and epoch > 0:
            active = pending
            pending = None
        targets[epoch] = list(active[0]) if active[1] else None
    return targets


class Regulator:
    """Port replay of one regulator: the kind, pair and code of every request."""

    def __init__(self, d):
        self.d = d
        self.req = 0
        self.ack = 0
        self.ack_low_from = -10
        self.acked = False
        self.ack_rise = None
        self.timeouts = 0
        self.error_from = None
        self.cleared = False
        self.mode = "boot"
        self.pair = (0, 0)
        self.vlb = 0
        self.held_epoch = None
        self.code = None
        self.move = None
        self.last_level = None


class MoveCheck:
    """Every regulator request against the level and index rules of the specification."""

    def __init__(self, log, registers, variant):
        self.log = log
        self.variant = variant
        nf, self.nv, _ = ref.build_sizes(variant)
        self.per = nf // self.nv
        self.failures = []
        self.counts = defaultdict(int)
        last = max((events[-1][0] for events in log.vreg.values() if events), default=0)
        self.epochs = last // EPOCH + 1
        self.vf = Settings(log.writes["DVFS_VF"], registers["DVFS_VF"]["reset"])
        self.step = Settings(log.writes["GB_STEP"], registers["GB_STEP"]["reset"])
        self.enable = Settings(log.writes["DVFS_CTRL"], registers["DVFS_CTRL"]["reset"])
        self.targets = manual_targets(log, registers, self.epochs + 1)
        self.levels = {}
        for setup, word in log.level_reads:
            self.levels.setdefault((setup - 1) // EPOCH, gbd.cluster_levels(word))
        self.clears = defaultdict(list)
        for cycle, _, data, _ in log.writes["DVFS_VREG_ERR_LO"]:
            for d in range(min(32, self.nv)):
                if data >> d & 1:
                    self.clears[d].append(cycle)

    def fail(self, text):
        self.failures.append(text)

    def loaded_epoch(self, cycle):
        epoch, offset = divmod(cycle, EPOCH)
        return epoch if offset >= gbd.LEVEL_LOAD_CYCLE else epoch - 1

    def level_target(self, d, cycle):
        """LT of a regulator in a cycle, None where the levels of that boundary were not read."""
        epoch = self.loaded_epoch(cycle)
        if epoch < 0:
            return 0
        levels = self.levels.get(epoch)
        return None if levels is None else gbd.domain_levels(self.variant, levels)[d]

    def voltage_target(self, d, cycle):
        epoch = self.loaded_epoch(cycle)
        targets = self.targets.get(epoch) if epoch >= 0 else None
        return None if targets is None else max(targets[d * self.per:(d + 1) * self.per])

    def code_of(self, q, level, start):
        table = [(w >> 8 & 0xFF, w & 0xFF) for w in self.vf.at(start)]
        return gbd.gb_code(table, q, level, self.step.at(start - 1)[0] & 0x1F)

    def resolve(self, code, start):
        table = [(w >> 8 & 0xFF, w & 0xFF) for w in self.vf.at(start)]
        pairs = gbd.pairs_of(table, code, self.step.at(start - 1)[0] & 0x1F)
        return pairs[0] if len(pairs) == 1 else None

    def run(self):
        expected = {}
        rises = {}
        for d in range(self.nv):
            state = Regulator(d)
            events = self.log.vreg.get(d, [])
            checks = iter(range(self.epochs))
            check = next(checks)
            for cycle, req, code, ack in events:
                while check is not None and check * EPOCH + gbd.LEVEL_LOAD_CYCLE < cycle:
                    self.start_check(state, check, expected)
                    check = next(checks, None)
                if ack and not state.ack and req and state.req:
                    state.acked = True
                    state.ack_rise = cycle
                if state.ack and not ack:
                    state.ack_low_from = cycle
                if req and not state.req:
                    rises[(d, cycle)] = code
                    self.request(state, cycle, code)
                elif state.req and not req:
                    self.withdraw(state, cycle)
                state.req, state.ack = req, ack
            while check is not None:
                self.start_check(state, check, expected)
                check = next(checks, None)
        for (d, cycle), code in sorted(expected.items()):
            self.counts["starts at cycle 646 checked"] += 1
            seen = rises.get((d, cycle))
            if seen != code:
                self.fail(f"regulator {d} was idle, not held and not in error in cycle {cycle - 1} "
                          f"(epoch cycle 646) and wanted a move: expected its request to rise in "
                          f"cycle {cycle} with code {code:#04x}, "
                          + ("none rose" if seen is None else f"it rose with code {seen:#04x}"))

    def start_check(self, state, epoch, expected):
        """At epoch cycle 646 a regulator that is idle, not held and not in error starts the move it
        wants, which fits whenever its index does not fall."""
        cycle = epoch * EPOCH + gbd.LEVEL_LOAD_CYCLE
        if not self.enable.at(cycle)[0] & 1 or state.mode != "normal" or state.req:
            return
        if state.timeouts or state.error_from is not None or state.ack or state.ack_low_from + 3 > cycle:
            return
        if state.held_epoch == epoch:
            self.counts["held at cycle 646"] += 1
            return
        level = self.level_target(state.d, cycle)
        q = self.voltage_target(state.d, cycle)
        if level is None or q is None or (q, level) == state.pair:
            return
        if q < state.pair[0]:
            self.counts["lowerings left to the PLLs"] += 1
            return
        expected[(state.d, cycle + 1)] = self.code_of(q, level, cycle)

    def request(self, state, rise, code):
        start = rise - 1
        d = state.d
        where = f"regulator {d} request rising in cycle {rise}"
        if state.error_from is not None:
            clears = [c for c in self.clears[d] if c >= state.error_from and c < rise]
            if not clears:
                self.fail(f"{where} while in error with no clear")
            state.error_from = None
            state.timeouts = 0
            state.mode = "fresh"
            q = state.vlb
            want = self.code_of(q, state.last_level or 0, start)
            self.counts["recoveries"] += 1
            if code != want:
                self.fail(f"{where}: recovery code {code:#04x}, expected {want:#04x} (index {q} at "
                          f"level {state.last_level} of the failed move)")
            state.move = (q, state.last_level or 0)
        elif state.timeouts == 1:
            self.counts["retries"] += 1
            if code != state.code:
                self.fail(f"{where}: retry code {code:#04x}, expected the code {state.code:#04x} "
                          f"of the move it repeats")
        else:
            level = self.level_target(d, start)
            kind = "boot moves" if state.mode == "boot" else "new moves"
            self.counts[kind] += 1
            if level is None:
                self.counts["moves with the levels of their boundary not read"] += 1
                state.move = self.resolve(code, start) or state.pair
            else:
                q = 0 if state.mode == "boot" else self.voltage_target(d, start)
                if q is None:
                    pair = self.resolve(code, start)
                    self.counts["new moves with automatic targets, level checked"] += 1
                    if pair is None or pair[1] != level:
                        self.fail(f"{where}: code {code:#04x} gives the pairs {pair}, none at the "
                                  f"level target {level}")
                    state.move = pair or (state.pair[0], level)
                else:
                    want = self.code_of(q, level, start)
                    if code != want:
                        self.fail(f"{where}: code {code:#04x}, expected {want:#04x} (index {q} at "
                                  f"level {level}, loaded in epoch {self.loaded_epoch(start)})")
                    state.move = (q, level)
            if state.last_level is not None and state.move[1] != state.last_level:
                self.counts["new moves at another level than the move before"] += 1
            state.last_level = state.move[1]
            state.vlb = min(state.vlb, state.move[0])
        state.code = code
        state.acked = False

    def withdraw(self, state, fall):
        if state.acked:
            state.pair = state.move
            state.vlb = state.move[0]
            state.mode = "normal"
            state.timeouts = 0
            state.held_epoch = (state.ack_rise + 3) // EPOCH
            return
        state.timeouts += 1
        self.counts["timeouts"] += 1
        if state.timeouts == 2:
            state.error_from = fall
            self.counts["errors"] += 1


def guardband_required(path):
    """Mode of the guardband and the level changes it must make, from the test's MARK line."""
    for line in open(path, errors="replace"):
        match = GB_REQUIRED.match(line)
        if match:
            return match.group(1), int(match.group(2))
    raise SystemExit("bench.log has no line with the guardband mode")


def check_moves(path, variant, cycles, mode, model_lines):
    """Levels of every boundary and the code of every regulator request, with the counts."""
    failures = []
    started = time.process_time()
    _, registers = parse_regs_header(variant=variant)
    log = RunLog(path, registers)
    if log.releases != 1:
        failures.append(f"the log has {log.releases} reset releases, the move replay expects one")
        return failures, 0
    moves = MoveCheck(log, registers, variant)
    moves.run()
    counts = dict(moves.counts)

    # Levels read after every boundary
    epochs = cycles // EPOCH
    missing = [n for n in range(epochs) if n not in moves.levels]
    print(f"long run: levels read after {epochs - len(missing)} of {epochs} boundaries", flush=True)
    if missing:
        failures.append(f"the levels of {len(missing)} boundaries were not read, the first in epoch {missing[0]}")
    words = [word for setup, word in log.level_reads if setup >= EPOCH]
    levels = [(word >> (2 * k)) & 3 for word in words for k in range(ref.NCLUSTER)]
    mean = sum(levels) / len(levels) if levels else 0.0
    if mode == "fixed" and any(level != 3 for level in levels):
        failures.append("a cluster read another level than the fixed GB_MAX 3")

    # Level changes and crossings counted by the droop model
    text = "".join(model_lines)
    summary = GB_SUMMARY.findall(text)
    crossings = CROSSINGS.findall(text)
    if len(summary) != 1 or len(crossings) != 1:
        failures.append("the droop model printed no guardband summary or no crossing count")
        changes = raises = lowers = read_back = crossed = 0
    else:
        changes, raises, lowers, _, read_back = (int(x) for x in summary[0])
        crossed = int(crossings[0])
    per_thousand = 1000.0 * crossed / epochs if epochs else 0.0
    print(f"long run: guardband {mode}, {raises} raises and {lowers} lowers ({changes} level changes), "
          f"{read_back} boundaries read back by the model, mean level {mean:.3f}, "
          f"{crossed} crossings, {per_thousand:.1f} per 1,000 epochs", flush=True)

    # Regulator moves
    print("long run: regulator requests " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())),
          flush=True)
    for text_line in moves.failures[:post.SHOW]:
        print(f"  MOVE {text_line}", flush=True)
    if moves.failures:
        failures.append(f"{len(moves.failures)} regulator requests broke the level rules")
    if counts.get("new moves", 0) == 0 or counts.get("starts at cycle 646 checked", 0) == 0:
        failures.append("no new move or no start at epoch cycle 646 was checked")
    if counts.get("retries", 0) == 0 or counts.get("recoveries", 0) == 0:
        failures.append("the run had no retry or no recovery")
    if log.margin is None:
        failures.append("the bench logged no detector margin summary")
    elif log.margin[2] or log.margin[4] <= 0:
        failures.append(f"detector margin: {log.margin[2]} acknowledged codes unresolved, "
                        f"largest term {log.margin[4]}")
    print(f"long run: move replay took {time.process_time() - started:.1f} CPU s", flush=True)
    return failures, raises + lowers


def main():
    args = post.arguments(__doc__)
    droops, warnings, cycles = required(post.bench_log(args))
    mode, changes_required = guardband_required(post.bench_log(args))

    # Run the droop model and keep its output
    print(f"long run: droop model on {args.case_dir}", flush=True)
    command = [sys.executable, str(HERE / "droop_model.py"), "--variant", args.variant,
               "--seed", str(args.seed), "--case-dir", args.case_dir, "--test", args.test]
    lines = []
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as model:
        for line in model.stdout:
            print(line, end="", flush=True)
            lines.append(line)
    failures = []
    if model.returncode != 0:
        failures.append(f"droop model exited {model.returncode}")

    # Count only the events that raised the level in force
    found = COUNTS.findall("".join(lines))
    if len(found) != 1:
        failures.append(f"droop model printed {len(found)} lines of warning and droop counts, expected 1")
    else:
        warn_raised, warn_none, droop_raised, droop_none, warn_timed, warn_lat, droop_timed, droop_lat = (
            int(x) for x in found[0])
        print(f"long run: {warn_raised} warning trips raised the level in force ({warn_none} raised none), "
              f"{droop_raised} droop crossings raised it ({droop_none} raised none), "
              f"{warn_timed} and {droop_timed} raises timed at the ports, "
              f"at least {warnings} warning and {droops} droop raises required", flush=True)
        if warn_lat != WARN_LATENCY or droop_lat != DROOP_LATENCY:
            failures.append(f"latencies checked were {warn_lat} and {droop_lat}, "
                            f"expected {WARN_LATENCY} and {DROOP_LATENCY}")
        if warn_raised < warnings:
            failures.append(f"{warn_raised} warning trips raised the level, fewer than the {warnings} required")
        if droop_raised < droops:
            failures.append(f"{droop_raised} droop crossings raised the level, fewer than the {droops} required")
        if warn_timed < warnings or droop_timed < droops:
            failures.append(f"{warn_timed} warning and {droop_timed} droop raises timed at the ports, "
                            "fewer than required")
    gb_failures, changes = check_moves(post.bench_log(args), args.variant, cycles, mode, lines)
    failures += gb_failures
    if mode == "adaptive" and changes < changes_required:
        failures.append(f"{changes} guardband level changes, fewer than the {changes_required} required")
    if mode == "fixed" and changes:
        failures.append(f"{changes} guardband level changes with the adaptation off")
    for text in failures:
        print(f"  FAILED {text}", flush=True)
    return post.verdict("long run", failures)


if __name__ == "__main__":
    sys.exit(main())
