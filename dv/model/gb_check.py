#!/usr/bin/env python3
"""Check a guardband epoch-loop test against the models (post script)."""

import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import droop_model  # noqa: E402
import dvfs_check  # noqa: E402
import dvfs_gb_ref as gbd  # noqa: E402
import dvfs_ref as dv  # noqa: E402
import ep_check  # noqa: E402
import ep_log  # noqa: E402
import gb_ref as gr  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
DRP_CROSS_BIT = 9
# A level read is compared only where the model's level holds this many cycles around it
READ_MARGIN = 3


# Lines of the log that the guardband replay reads
REPLAY_KINDS = ("RST", "DRP", "WR", "RD", "EVR", "IRQ", "VREG", "PLL", "END")
LEVELS_WORD = gr.page_registers("rail")["GB_LEVELS"][0]


def replay_events(lines):
    """(tick, kind, fields) of the lines the replay reads, the last tick and the unparsed lines.

    RD fields are the address, data, protection and PSLVERR as integers, the
    others stay text, as droop_model.py reads them.
    """
    events = []
    unparsed = []
    end_tick = None
    for number, raw in enumerate(lines, 1):
        fields = raw.split()
        if not fields or fields[0] not in REPLAY_KINDS:
            continue
        try:
            tick = int(fields[1])
            if fields[0] == "END":
                end_tick = tick
            elif fields[0] == "RD":
                events.append((tick, "RD", (int(fields[2], 16), int(fields[3], 16),
                                            int(fields[4]), int(fields[5]))))
            elif fields[0] == "DRP":
                codes = [tuple(int(x) for x in item.split(":")) for item in fields[2:]]
                events.append((tick, "DRP", codes))
            else:
                events.append((tick, fields[0], fields[2:]))
        except (ValueError, IndexError):
            unparsed.append(f"line {number}: {raw.strip()}")
    events.sort(key=lambda event: event[0])
    return events, end_tick, unparsed


class LevelReplay:
    """The guardband unit of gb_ref.py on the crossings and trips of the droop model's front end.

    The front end steps on the detector codes of the DRP lines with the
    droop settings written, and the page model takes every write and read,
    so every GB_LEVELS read is compared with the unit's levels in its setup
    cycle, as droop_model.py does in the other guardband tests.
    """

    def __init__(self, variant, registers, macros):
        self.page = gr.PageModel(variant, registers)
        self.settings = droop_model.Settings(registers, macros)
        self.front = droop_model.DroopPath()
        self.failures = []
        self.boundaries = set()
        self.read_back = set()
        self.level_reads = 0

    def run(self, lines):
        events, end_tick, unparsed = replay_events(lines)
        for text in unparsed[:ep_check.SHOW_LIMIT]:
            self.failures.append(f"replay cannot parse {text}")
        if end_tick is None:
            self.failures.append("the log has no END line, the replay has no last cycle")
            return
        by_tick = {}
        for tick, kind, fields in events:
            if kind == "RD":
                by_tick.setdefault(tick - 1, []).append(("READ", fields))
            elif kind in ("RST", "DRP", "WR"):
                by_tick.setdefault(tick, []).append((kind, fields))
        self.step_all(by_tick, end_tick - 1)
        self.failures += self.page.finish(events, end_tick - 1)

    def step_all(self, by_tick, last_tick):
        codes = [48] * ref.NCLUSTER
        pending = []
        pipe = [None, None]
        in_reset = True
        release = 0
        ticks = sorted(by_tick)
        tick = ticks[0] if ticks else last_tick + 1
        while tick <= last_tick:
            for write in pending:
                self.settings.write(*write)
            pending = []
            reset_now = None
            setup_in_reset = in_reset
            reads = []
            for kind, fields in by_tick.get(tick, []):
                if kind == "RST":
                    reset_now = int(fields[0])
                elif kind == "DRP":
                    for k, code in fields:
                        codes[k] = code
                elif kind == "WR":
                    addr, data, strb = int(fields[0], 16), int(fields[1], 16), int(fields[2], 16)
                    prot, err = int(fields[3]), int(fields[4])
                    if err == 0:
                        pending.append((addr, data, strb))
                    self.page.write(tick, tick - release, addr & ~3, data, strb, prot, err,
                                    setup_in_reset)
                else:
                    reads.append(fields)

            # Reset or release
            if reset_now is not None:
                in_reset = reset_now == 0
                if not in_reset:
                    release = tick
                self.front.reset()
                self.page.reset()
                self.settings.reset()
                pending = []
                pipe = [None, None]

            # Reads see the unit as it stands in their setup cycle
            cycle = tick - release
            self.page.begin_cycle(cycle)
            for addr, data, prot, err in reads:
                word = addr & ~3
                if not self.page.owns(word):
                    continue
                self.page.read(tick, word, data, prot, err, in_reset)
                if word == LEVELS_WORD and not in_reset:
                    self.level_reads += 1
                    self.read_back.add((release, cycle // EPOCH))
            if in_reset:
                tick += 1
                continue

            # The unit counts the front end's outputs of two cycles ago
            front = pipe[0] or (ref.NCLUSTER * [0], ref.NCLUSTER * [0], ref.NCLUSTER * [0])
            self.page.step(tick, cycle, *front[:3])
            if cycle % EPOCH == 0 and cycle > 0:
                self.boundaries.add((release, cycle // EPOCH))
            pipe = [pipe[1], self.front.front_end(codes, self.settings, cycle)]
            tick += 1

    def check_coverage(self):
        """Every boundary from epoch 1 to the last of the run must have its levels read back."""
        missing = [epoch for _, epoch in sorted(self.boundaries - self.read_back)]
        if missing:
            self.failures.append(f"GB_LEVELS was not read after the boundaries of epochs "
                                 f"{missing[:10]}, so their levels are not checked")
        if self.level_reads == 0:
            self.failures.append("no GB_LEVELS read was compared with the replay")


def decided_levels(log, variant):
    """Cluster and domain levels of every boundary, from the GB_LEVELS read of its epoch."""
    clusters = {}
    domains = {}
    for epoch, values in log.results.items():
        word = values.get(("GB_LEVELS", 0))
        if word is None:
            continue
        clusters[epoch] = gbd.cluster_levels(word)
        domains[epoch] = gbd.domain_levels(variant, clusters[epoch])
    return clusters, domains


class GbChain(ep_check.Checker):
    """The epoch chain with the (index, level) pairs of the voltage reports and the price levels.

    The levels decided at each boundary are the guardband unit's own, read
    from GB_LEVELS, as every unit of the chain is fed the results of the
    unit before it. The sequencer's levels and codes are replayed from the
    regulator ports.
    """

    def __init__(self, log, hdr, meta, variant, label=""):
        super().__init__(log, hdr, meta, variant, label)
        self.clusters, self.decided = decided_levels(log, variant)
        self.targets = gbd.LevelTargets(self.decided)
        self.vlevel = {}
        self.unresolved = []
        for d in range(self.nv):
            self.vidx[d], self.vlevel[d], self.vcode[d], missed = gbd.pair_timeline(
                log, d, self.table_at, self.step_at, self.targets, self.index_hint)
            self.unresolved += [(d, cycle, code, pairs) for cycle, code, pairs in missed]

    def index_hint(self, d, cycle):
        """Voltage targets of regulator d from the allocator targets read in the log, those in
        force in a cycle first, for codes that several P-states share."""
        per = self.na // self.nv
        epoch, offset = divmod(cycle, EPOCH)
        if offset < dvfs_check.TARGET_CYCLE:
            epoch -= 1
        hints = []
        for e in (epoch, epoch - 1):
            values = self.log.results.get(e, {})
            found = [values.get(("ALLOC_TARGET", f)) for f in range(d * per, (d + 1) * per)]
            if None not in found:
                hints.append(max(found))
        return hints

    def table_at(self, cycle):
        return ep_log.vf_table(self.regs.at(cycle))

    def step_at(self, cycle):
        return ep_log.gb_step(self.regs.at(cycle))

    def check_pairs(self):
        for d, cycle, code, pairs in self.unresolved[:ep_check.SHOW_LIMIT]:
            self.fail(f"regulator {d} acknowledged code {code:#04x} in cycle {cycle}, which "
                      f"gives the (index, level) pairs {pairs}, none at the level in force")
        if len(self.unresolved) > ep_check.SHOW_LIMIT:
            self.fail(f"{len(self.unresolved)} acknowledged codes left unresolved in all")

    def vrep(self, epoch):
        """Voltage reports with the acknowledged (index, level) pair before and after."""
        if epoch in self.vreps:
            return self.vreps[epoch]
        first = (epoch - 1) * EPOCH
        last = first + EPOCH - 1
        reps = []
        for d in range(self.nv):
            changes = [c for c, _ in self.vidx[d].changes(first + 1, last)]
            changes += [c for c, _ in self.vlevel[d].changes(first + 1, last)]
            n_old = min(changes) - first if changes else EPOCH
            code = self.vcode[d].at(last)
            if code is None:
                code = self.table_at(last)[0][0]
            reps.append({"old_idx": self.vidx[d].at(first), "new_idx": self.vidx[d].at(last),
                         "old_level": self.vlevel[d].at(first),
                         "new_level": self.vlevel[d].at(last), "n_old": n_old, "vcode": code})
        self.vreps[epoch] = reps
        return reps

    def alloc_levels(self, epoch):
        grant = epoch * EPOCH + ep_check.ALLOC_START
        decided = self.decided.get(epoch)
        if decided is None:
            self.fail(f"epoch {epoch}: GB_LEVELS was not read, the price levels are unknown")
            decided = [0] * self.nv
        acknowledged = [self.vlevel[d].at(grant) for d in range(self.nv)]
        return ref.price_level(decided, acknowledged)

    def request_index(self, d, cycle, code):
        """P-state of a request from its code at the level target in force, the allocator
        targets deciding a code that several P-states share, and the lowest of them, which
        gives the strictest ceiling, when they do not."""
        pairs = gbd.pairs_of(self.table_at(cycle), code, self.step_at(cycle))
        want = [q for q, level in pairs if level == self.targets.at(d, cycle - 1)]
        options = sorted(set(want or [q for q, _ in pairs]))
        if len(options) > 1:
            named = [q for q in self.index_hint(d, cycle - 1) if q in options]
            return named[0] if named else options[0]
        return options[0] if options else 0

    # Guardband unit with the adaptation off

    def check_fixed_levels(self):
        """With GB_CTRL 0 in a boundary cycle every cluster takes the GB_MAX of that cycle."""
        compared = 0
        for epoch in self.epochs:
            regs = self.regs.at(epoch * EPOCH)
            if regs["GB_CTRL"][0] & 1 or epoch not in self.clusters:
                continue
            want = [regs["GB_MAX"][0] & 3] * ref.NCLUSTER
            self.compare(f"epoch {epoch} GB_LEVELS with GB_CTRL 0", self.clusters[epoch], want)
            compared += 1
        print(f"gb_check: {compared} boundaries with the adaptation off, every level "
              f"compared with GB_MAX", flush=True)
        if compared == 0:
            self.fail("no boundary ran with the adaptation off")

    def level_reports(self):
        """Counts of the voltage reports whose level changed inside the counted epoch."""
        level_only = 0
        both = 0
        for epoch in self.epochs:
            for rep in self.vrep(epoch):
                if rep["n_old"] >= EPOCH or rep["old_level"] == rep["new_level"]:
                    continue
                if rep["old_idx"] == rep["new_idx"]:
                    level_only += 1
                else:
                    both += 1
        print(f"gb_check: {level_only} voltage reports with a level change alone inside the "
              f"counted epoch, {both} with the index and the level", flush=True)
        return level_only, both


class GbDvfsChecker(dvfs_check.DvfsChecker):
    """Sequencer checks with the level of every move.

    Every new move must carry the level target in force in its start cycle
    and the recovery after an error clear the level of the move that failed.
    A retry keeps its code, which the engine replay checks.
    """

    def __init__(self, log, chain, hdr, variant, case, lines=None):
        self.level_targets = chain.targets
        super().__init__(log, chain, hdr, variant, case, lines)

    def regulator_domain(self, d, engine):
        guard = gbd.Guard(d, self.level_targets, self.chain.step_at)
        return dv.Domain(engine, self.table, 0, 0, min, lambda cycle, mode, held, bound,
                         d=d: self.regulator_wanted(d, cycle, mode, held, bound), guard)

    def level_move(self, d, start):
        domain = self.vstate[d]
        return domain.start_levels.get(start, 0) != domain.level.at(start)

    def level_wanted(self, d, cycle):
        return self.level_targets.at(d, cycle) != self.vstate[d].level.at(cycle)

    def start_index(self, where, domain, table, start, code, field):
        if field == 0:
            return domain.starts[start]
        return super().start_index(where, domain, table, start, code, field)

    def check_levels(self):
        """Count the moves by kind and the level each carried."""
        counts = {"new": 0, "level_changes": 0, "level_raise_same_index": 0,
                  "level_lower_same_index": 0, "fresh": 0, "fresh_kept_level": 0,
                  "retries": 0, "retry_level_pending": 0}
        for d, engine in enumerate(self.vreg):
            domain = self.vstate[d]
            for start, _code in engine.starts:
                level = domain.start_levels.get(start)
                q = domain.starts.get(start)
                if level is None or q is None:
                    continue
                mode = domain.mode.at(start)
                held_level = domain.level.at(start)
                if mode == "fresh":
                    counts["fresh"] += 1
                    counts["fresh_kept_level"] += int(level != self.level_targets.at(d, start))
                    continue
                counts["new"] += 1
                counts["level_changes"] += int(level != held_level)
                if mode == "normal" and q == domain.index.at(start):
                    if level > held_level:
                        counts["level_raise_same_index"] += 1
                    elif level < held_level:
                        counts["level_lower_same_index"] += 1
            last_level = 0
            starts = {start + 1: domain.start_levels.get(start, 0) for start, _ in engine.starts}
            for rise, _fall, _code in engine.requests:
                if rise in starts:
                    last_level = starts[rise]
                    continue
                kind = engine.predicted.get(rise, (None, None, None))[2]
                if kind == "retry":
                    counts["retries"] += 1
                    pending = last_level != self.level_targets.at(d, rise)
                    counts["retry_level_pending"] += int(pending)
        print(f"gb_check: regulator moves by kind {counts}", flush=True)
        return counts

    def check_vlevel_reads(self):
        """GB_VLEVELS against the acknowledged level of every domain in the setup cycle."""
        compared = 0
        for cycle, name, element, value in self.log.reads:
            if name != "GB_VLEVELS":
                continue
            setup = cycle + 1
            for d in range(16 * element, min(16 * element + 16, self.nv)):
                level = self.vstate[d].level
                if any(abs(c - setup) <= READ_MARGIN for c in level.cycles[1:]):
                    continue
                compared += 1
                seen = (value >> (2 * (d % 16))) & 3
                if seen != level.at(setup):
                    self.fail(f"GB_VLEVELS[{element}] read in cycle {setup}: domain {d} at "
                              f"level {seen}, the model's acknowledged level is "
                              f"{level.at(setup)}")
        print(f"gb_check: {compared} acknowledged levels compared in GB_VLEVELS reads",
              flush=True)
        if compared == 0:
            self.fail("no GB_VLEVELS read could be compared")


def check_replay(chain, hdr, variant, lines):
    """Compare the cluster levels of every boundary with the guardband unit's replay."""
    replay = LevelReplay(variant, hdr.regs, hdr.macros)
    replay.run(lines)
    replay.check_coverage()
    print(f"gb_check: replay {replay.page.summary()}", flush=True)
    print(f"gb_check: cluster levels of {len(replay.boundaries & replay.read_back)} of "
          f"{len(replay.boundaries)} boundaries compared with the replay in {replay.level_reads} "
          f"GB_LEVELS reads",
          flush=True)
    for text in replay.failures:
        chain.fail(text)
    return replay


def bench_lines(case):
    with open(case / "bench.log", errors="replace") as handle:
        return handle.readlines()


def check_no_crossing(chain, lines):
    """No droop crossing, throttle or event-log entry, with the detector margin in use."""
    throttled = [line.split()[1] for line in lines
                 if line.startswith("THR ") and set(line.split()[2]) != {"0"}]
    if throttled:
        chain.fail(f"the throttle rose at the core ports in tick {throttled[0]} with no droop")
    margins = [line.split() for line in lines if line.startswith("GBM ")]
    if not margins:
        chain.fail("the bench logged no detector margin summary")
        return
    _, _, acks, ambiguous, unresolved, low, top = margins[-1]
    print(f"gb_check: detector margin from {acks} acknowledges ({ambiguous} ambiguous, "
          f"{unresolved} unresolved), lowest detector code {low}, largest margin term {top}",
          flush=True)
    if int(top) <= 0:
        chain.fail("the detector margin term never rose above 0, the test shows nothing")
    if int(unresolved):
        chain.fail(f"{unresolved} acknowledged codes gave the bench no P-state")
    last = max(chain.epochs)
    for name, mask in (("IRQ_STATUS", 1 << DRP_CROSS_BIT), ("DRP_EVENT_COUNT", 0xFFFFFFFF)):
        reads = [v for c, n, _, v in chain.log.reads if n == name and c >= last * EPOCH]
        if not reads:
            chain.fail(f"{name} was not read at the end")
        elif reads[-1] & mask:
            chain.fail(f"{name} reads {reads[-1]:#x} at the end, a droop crossed")


def show_kinds(failures):
    """Count the failures by their text with the numbers left out, first one of each shown."""
    kinds = {}
    for text in failures:
        key = re.sub(r"0x[0-9a-f]+|\d+", "#", text)
        kinds.setdefault(key, [0, text])[0] += 1
    for key, (count, first) in sorted(kinds.items(), key=lambda item: -item[1][0]):
        print(f"gb_check: {count} failures like: {first}", flush=True)


def main():
    args, case, meta, hdr = ep_check.post_args("gb_check", __doc__)
    log = ep_log.BenchLog(case / "bench.log", args.variant)
    chain = GbChain(log, hdr, meta, args.variant)
    checks = meta["check"]
    dvfs_check.check_chain(chain, log)
    chain.check_pairs()
    print(f"gb_check: levels read at {len(chain.decided)} boundaries", flush=True)
    check_replay(chain, hdr, args.variant, bench_lines(case))
    if checks.get("fixed"):
        chain.check_fixed_levels()
    if checks.get("distinct_levels"):
        spread = [e for e, levels in chain.clusters.items() if len(set(levels)) >= 3]
        print(f"gb_check: {len(spread)} boundaries with at least three distinct cluster "
              f"levels", flush=True)
        if not spread:
            chain.fail("the clusters never held three different levels")
    level_only, both = chain.level_reports()
    if checks.get("level_vchange") and (level_only == 0 or both == 0):
        chain.fail("no voltage report changed its level inside the counted epoch, alone "
                   "and with the index")
    if checks.get("closed_loop"):
        chain.closed_loop(meta["step_epoch"])
    problems = []
    if checks.get("dvfs"):
        checker = GbDvfsChecker(log, chain, hdr, args.variant, case)
        dvfs_check.check_sequencer(checker, meta, settled=False)
        counts = checker.check_levels()
        checker.check_vlevel_reads()
        if counts["level_changes"] == 0:
            checker.fail("no new move changed the level")
        if checks.get("need_retry") and counts["retry_level_pending"] == 0:
            checker.fail("no retry kept its level while another level was in force")
        if checks.get("need_fresh") and counts["fresh_kept_level"] == 0:
            checker.fail("no recovery kept the level of the failed move against a new target")
        if checks.get("level_only") and (counts["level_raise_same_index"] == 0 or
                                         counts["level_lower_same_index"] == 0):
            checker.fail("no level-only raise or no level-only lowering at the held index")
        if checks.get("saturation"):
            saturated = sum(1 for engine in checker.vreg for _, code in engine.starts
                            if code == gbd.CODE_MAX)
            print(f"gb_check: {saturated} starts at the saturated code 255", flush=True)
            if saturated == 0:
                checker.fail("no move requested the saturated code 255")
        problems = checker.problems
    if checks.get("no_crossing"):
        check_no_crossing(chain, bench_lines(case))
    failures = len(chain.failures) + len(problems)
    show_kinds(chain.failures + list(problems))
    print(f"gb_check: {chain.checked} epoch-chain values compared, {failures} failures")
    return post.verdict("gb_check", failures)


if __name__ == "__main__":
    sys.exit(main())
