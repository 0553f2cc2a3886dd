#!/usr/bin/env python3
"""Check the DVFS traffic test against the models (post script)."""

import bisect
import sys
from functools import partial
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import dvfs_ref as dv  # noqa: E402
import ep_check  # noqa: E402
import ep_log  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
NCORE = ref.NCORE

# Allocator latency from the grant to the targets (interface specification,
# Budget allocator, Timing)
ALLOC_LATENCY = 320

# Landings the test must check in each build
LANDING_FLOOR = {"rail": 600, "ivr": 2000}

# The allocator's o_valid is the sequencer's i_target_valid, so the targets published
# in epoch cycle 645 are used from epoch cycle 646 on and never before (DVFS sequencer,
# Domain modes). A start in cycle 646 already follows them.
TARGET_CYCLE = ep_check.ALLOC_START + ALLOC_LATENCY + 1

# Epoch cycles in which the checks once accepted either target, for the count of the
# starts that the exact cycle decides
OLD_WINDOW_END = 700

# A read or a refusal is compared only where no engine changes this close to it
MARGIN = 2
SHOW = 25


class DvfsChecker:
    def __init__(self, log, chain, hdr, variant, case, lines=None):
        self.log = log
        self.chain = chain
        self.hdr = hdr
        self.variant = variant
        self.nf, self.nv, _ = ref.build_sizes(variant)
        self.f_per_v = self.nf // self.nv
        self.cores_per_f = NCORE // self.nf
        self.regs = chain.regs
        self.end = log.end_cycle if log.end_cycle is not None else 0
        self.problems = []
        self.counts = {}
        self.reads = []
        self.vf_notes = []
        self.starts = None
        self.target_runs = None
        self.decided = 0
        if lines is None:
            with open(case / "bench.log", errors="replace") as handle:
                self.read_extra(handle)
        else:
            self.read_extra(lines)

    def fail(self, text):
        self.problems.append(text)
        if len(self.problems) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    def count(self, key, amount=1):
        self.counts[key] = self.counts.get(key, 0) + amount

    def read_extra(self, lines):
        """DVFS register reads and table-write attempts that the test logs itself."""
        status = self.hdr.addr("DVFS_STATUS")
        release = None
        for raw in lines:
            fields = raw.split()
            if not fields:
                continue
            if fields[0] == "RST" and fields[2] == "1":
                release = int(fields[1])
            elif fields[0] == "RD" and int(fields[2], 16) == status and fields[5] == "0":
                # the setup phase is the cycle before the access phase
                self.reads.append((int(fields[1]) - release - 1, "DVFS_STATUS", 0,
                                   int(fields[3], 16)))
            elif fields[0] == "DV_RD":
                self.reads.append((int(fields[1]), fields[2], int(fields[3]),
                                   int(fields[4], 16)))
            elif fields[0] == "DV_VF":
                self.vf_notes.append((int(fields[1]), fields[2], int(fields[3])))

    # Register values in force

    def snapshot(self, cycle):
        if self.starts is None:
            self.starts = [start for start, _ in self.regs.history]
        index = max(bisect.bisect_right(self.starts, cycle) - 1, 0)
        return self.regs.history[index][1]

    def reg(self, name, cycle, element=0):
        return self.snapshot(cycle)[name][element]

    def table(self, cycle):
        return ep_log.vf_table(self.snapshot(cycle))

    def writes(self):
        """(cycle, address, data, strobe) of the writes that did not answer PSLVERR."""
        return [(w["cycle"], w["addr"], w["data"], w["strb"]) for w in self.log.writes
                if not w["slverr"]]

    # Handshake engines

    def build_engines(self):
        # The engines compare every cycle of a phase with the timeout or gap in force, so
        # these come from the writes, which give their change points
        writes = self.writes()
        gap = post.register_line(self.hdr.regs["DVFS_REQ_GAP"], writes)
        self.vreg = []
        self.pll = []
        for engines, count, kind, name, req, ack in (
                (self.vreg, self.nv, "regulator", "VREG", self.log.vreq, self.log.vack),
                (self.pll, self.nf, "PLL", "PLL", self.log.preq, self.log.pack)):
            timeout = post.register_line(self.hdr.regs[f"DVFS_{name}_TIMEOUT"], writes)
            for index in range(count):
                word = self.hdr.addr(post.error_word(kind == "PLL", index))
                clears = post.clear_cycles(writes, word, index % 32)
                engines.append(dv.Engine(f"{kind} {index}", dv.seen_ack(ack[index]),
                                         dv.request_intervals(req[index]), clears, timeout,
                                         gap, self.end))
        for engine in self.vreg + self.pll:
            for text in engine.problems:
                self.fail(text)
            self.count("starts", len(engine.starts))
            self.count("acknowledges", len(engine.acks))
            # the engine runs on to the end of a phase, which may lie past the end of the log
            self.count("timeouts", len([t for t in engine.timeouts if t <= self.end]))
            self.count("retries", engine.retries)
            self.count("errors", len([e for e, _ in engine.errors if e <= self.end]))
            self.count("unexpected", len(engine.unexpected))
        print(f"dvfs_check: {self.counts['starts']} starts, {self.counts['acknowledges']} "
              f"acknowledges, {self.counts['timeouts']} timeouts, {self.counts['retries']} "
              f"retries, {self.counts['errors']} errors, {self.counts['unexpected']} "
              f"unexpected acknowledges replayed through the handshake engines", flush=True)

        # Bounds and modes, with every code resolved to its P-state
        self.vstate = [self.regulator_domain(d, e) for d, e in enumerate(self.vreg)]
        self.fstate = [dv.Domain(e, self.table, 1, 0xFF, max, partial(self.pll_wanted, f))
                       for f, e in enumerate(self.pll)]
        for domain in self.vstate + self.fstate:
            for text in domain.problems:
                self.fail(text)
        shared = {"regulator": sum(d.shared for d in self.vstate),
                  "PLL": sum(d.shared for d in self.fstate)}
        self.count("shared_starts", sum(shared.values()))
        print(f"dvfs_check: {shared['regulator']} regulator and {shared['PLL']} PLL starts on a "
              f"code that several P-states share, resolved through the start rules", flush=True)

    def regulator_domain(self, d, engine):
        """Index, bound and mode of regulator d, replayed from its engine."""
        return dv.Domain(engine, self.table, 0, 0, min, partial(self.regulator_wanted, d))

    # P-state landings at the core ports

    def check_landings(self):
        landings = {f: [] for f in range(self.nf)}
        for cycle, mask, codes in self.log.pstate_landings:
            cores = [c for c in range(NCORE) if mask >> c & 1]
            domain = cores[0] // self.cores_per_f if cores else -1
            want = list(range(domain * self.cores_per_f, (domain + 1) * self.cores_per_f))
            values = {int(codes[c], 16) for c in cores}
            if cores != want or len(values) != 1:
                self.fail(f"P-state landing in cycle {cycle} on mask {mask:016x} is not "
                          f"one whole domain with one code")
                continue
            landings[domain].append((cycle, values.pop()))
        self.grants = {f: [] for f in range(self.nf)}
        checked = 0
        raises = 0
        lowers = 0
        for f in range(self.nf):
            pending = list(landings[f])
            previous = 0
            for ack, code, kind in self.pll[f].acks:
                q = self.fstate[f].acks[ack]
                if q is None:
                    if not dv.matches(self.table(ack), code, 1):
                        self.fail(f"PLL {f} locked at code {code:#04x} in cycle {ack}, which "
                                  f"is not in the VF table")
                    continue
                first = ack + 4
                last = ack + 3 + self.nf
                if first > self.end:
                    break
                while pending and pending[0][0] < first:
                    cycle, value = pending.pop(0)
                    self.fail(f"domain {f}: P{value} landed in cycle {cycle} with no lock "
                              f"before it")
                if not pending or pending[0][0] > last:
                    if last <= self.end:
                        self.fail(f"domain {f}: lock at P{q} seen in cycle {ack}, no landing "
                                  f"in cycles {first} to {last}")
                    continue
                cycle, value = pending.pop(0)
                self.grants[f].append((ack, cycle - 3))
                if value != q:
                    self.fail(f"domain {f}: P{value} landed in cycle {cycle}, the PLL "
                              f"locked at P{q} (code {code:#04x}) in cycle {ack}")
                    continue
                checked += 1
                raises += int(q > previous)
                lowers += int(q < previous)
                previous = q
            for cycle, value in pending:
                self.fail(f"domain {f}: P{value} landed in cycle {cycle} with no lock "
                          f"before it")
        self.count("landings", checked)
        self.count("landing_raises", raises)
        self.count("landing_lowers", lowers)
        print(f"dvfs_check: {checked} P-state landings checked against the PLL locks "
              f"({raises} raises, {lowers} lowerings), "
              f"{len(self.log.pstate_landings)} seen at the ports", flush=True)

    def ps_waiting(self, f, cycle):
        return any(ack < cycle <= grant for ack, grant in self.grants[f])

    # Start rules

    def targets(self):
        out = {}
        for epoch, (info, _present, _regs) in self.chain.alloc_runs.items():
            out[epoch] = info["target"]
        return out

    def boot_of(self, cycle):
        return self.reg("DVFS_BOOT_PSTATE", cycle) & 0xF

    def window(self, cycle):
        """Bounds for target_choices that leave no epoch cycle with both targets."""
        return TARGET_CYCLE, TARGET_CYCLE - 1

    def choices(self, f, cycle):
        """Targets of PLL f in force in a cycle."""
        if self.target_runs is None:
            self.target_runs = self.targets()
        return [self.boot_of(cycle) if t is None else t[f]
                for t in dv.target_choices(self.target_runs, cycle, *self.window(cycle))]

    def sides(self, cycle, value):
        """What a start would request under the targets before and after this epoch's load."""
        if self.target_runs is None:
            self.target_runs = self.targets()
        boot = self.boot_of(cycle)
        options = dv.target_choices(self.target_runs, cycle, 0, EPOCH - 1)
        return [value([boot] * self.nf if t is None else t) for t in options]

    def target_side(self, cycle, wants, q):
        """Note for a failure when the start followed the targets of the other side of 646,
        and a count of the starts that the exact cycle decides."""
        old, new = wants
        offset = cycle % EPOCH
        if old == new:
            return ""
        if TARGET_CYCLE <= offset <= OLD_WINDOW_END and q == new:
            self.decided += 1
        if offset >= TARGET_CYCLE and q == old:
            return (f", the targets before epoch cycle {TARGET_CYCLE}, although the new "
                    f"ones are in force from it")
        if offset < TARGET_CYCLE and q == new:
            return (f", the targets published in this epoch, which are in force only from "
                    f"epoch cycle {TARGET_CYCLE}")
        return ""

    def ceiling(self, d, cycle):
        """Ceiling of regulator d, the frequency of its low bound or its pending code if lower."""
        table = self.table(cycle)
        return min(table[self.vstate[d][1].at(cycle)][1], self.vstate[d].pending.at(cycle))

    def regulator_boot(self, d, cycle):
        """Boot P-state of regulator d, or P0 while a PLL on it runs above the boot frequency."""
        table = self.table(cycle)
        boot = self.boot_of(cycle)
        plls = range(d * self.f_per_v, (d + 1) * self.f_per_v)
        fits = all(self.fstate[f][1].at(cycle) <= table[boot][1] for f in plls)
        return boot if fits else 0

    def regulator_wanted(self, d, cycle, mode, held, bound):
        """P-states that regulator d may start to in a mode, bound being its low bound."""
        if mode == "boot":
            return {self.regulator_boot(d, cycle)}
        if mode == "fresh":
            return {bound}
        plls = range(d * self.f_per_v, (d + 1) * self.f_per_v)
        per_epoch = [self.choices(f, cycle) for f in plls]
        return {max(column) for column in zip(*per_epoch)}

    def pll_boot(self, f, cycle):
        """Boot P-state of PLL f, or P0 while the boot P-state is above its regulator's ceiling."""
        table = self.table(cycle)
        boot = self.boot_of(cycle)
        return boot if table[boot][1] <= self.ceiling(f // self.f_per_v, cycle) else 0

    def pll_wanted(self, f, cycle, mode, held, bound=None):
        """P-states that PLL f may start to in a mode, held being its locked P-state."""
        if mode == "boot":
            return {self.pll_boot(f, cycle)}
        if mode == "fresh":
            return {min(t, held) for t in self.choices(f, cycle)}
        return set(self.choices(f, cycle))

    def level_move(self, d, start):
        """A start of regulator d that keeps its index to change its level (guardband checks)."""
        return False

    def level_wanted(self, d, cycle):
        """Regulator d wants a move at its held index for a new level (guardband checks)."""
        return False

    def start_index(self, where, domain, table, start, code, field):
        """P-state of a start, or None once the failure is reported."""
        q = domain.starts[start]
        if q is None and not dv.matches(table, code, field):
            self.fail(f"{where}: code {code:#04x} is not in the VF table")
        return q

    def check_starts(self):
        vstarts = {}
        for d, engine in enumerate(self.vreg):
            index, bound, mode = self.vstate[d]
            for start, code in engine.starts:
                vstarts.setdefault(d, set()).add(start)
                table = self.table(start)
                where = f"regulator {d} start in cycle {start}"
                q = self.start_index(where, self.vstate[d], table, start, code, 0)
                if q is None:
                    continue
                self.count("regulator_starts")
                self.count(f"regulator_{mode.at(start)}")
                if not self.reg("DVFS_CTRL", start) & 1:
                    self.fail(f"{where}: the sequencer is disabled")
                plls = range(d * self.f_per_v, (d + 1) * self.f_per_v)
                m = mode.at(start)
                wanted = self.regulator_wanted(d, start, m, index.at(start), bound.at(start))
                if m == "boot":
                    if any(self.fstate[f][2].at(start) == "boot" for f in plls):
                        self.fail(f"{where}: a PLL of the regulator is still in boot mode")
                elif m == "normal" and q == index.at(start) and not self.level_move(d, start):
                    self.fail(f"{where}: requests P{q}, which it already holds")
                side = ""
                if m == "normal":
                    side = self.target_side(start, self.sides(
                        start, lambda t, plls=plls: max(t[f] for f in plls)), q)
                if q not in wanted:
                    self.fail(f"{where} ({m} mode): requests P{q}, expected "
                              f"{' or '.join(f'P{w}' for w in sorted(wanted))}{side}")
                for f in plls:
                    fhb = self.fstate[f][1].at(start)
                    if fhb > table[q][1]:
                        self.fail(f"{where}: requests P{q} (frequency {table[q][1]:#04x}) "
                                  f"while PLL {f} may still run at {fhb:#04x}")
                if q < index.at(start):
                    self.count("voltage_lowerings")
                elif q > index.at(start):
                    self.count("voltage_raises")

                # one voltage change an epoch, counted where the acknowledge takes effect
                before = [a for a, _, _ in engine.acks if a < start]
                if before and (before[-1] + 1) // EPOCH == start // EPOCH:
                    self.fail(f"{where}: the acknowledge of cycle {before[-1]} holds the "
                              f"regulator to the end of its epoch")

        for f, engine in enumerate(self.pll):
            d = f // self.f_per_v
            vindex, vbound, vmode = self.vstate[d]
            index, bound, mode = self.fstate[f]
            for start, code in engine.starts:
                table = self.table(start)
                where = f"PLL {f} start in cycle {start}"
                q = self.start_index(where, self.fstate[f], table, start, code, 1)
                if q is None:
                    continue
                self.count("pll_starts")
                self.count(f"pll_{mode.at(start)}")
                if not self.reg("DVFS_CTRL", start) & 1:
                    self.fail(f"{where}: the sequencer is disabled")
                if self.ps_waiting(f, start):
                    self.fail(f"{where}: its P-state command is still waiting for a grant")
                if start in vstarts.get(d, set()):
                    self.fail(f"{where}: regulator {d} starts in the same cycle")
                m = mode.at(start)
                ceiling = self.ceiling(d, start)
                held = index.at(start)
                wanted = self.pll_wanted(f, start, m, held)
                if table[q][1] > ceiling:
                    self.fail(f"{where}: frequency {table[q][1]:#04x} above the ceiling "
                              f"{ceiling:#04x} of regulator {d} (low bound "
                              f"P{vbound.at(start)}, pending code "
                              f"{self.vstate[d].pending.at(start):#04x})")
                if m != "boot":
                    if m == "normal" and q == held:
                        self.fail(f"{where}: requests P{q}, which it already holds")
                    if m == "normal" and q > held and vmode.at(start) != "normal":
                        self.fail(f"{where}: raises to P{q} with regulator {d} in "
                                  f"{vmode.at(start)} mode")
                side = ""
                if m == "normal":
                    side = self.target_side(start, self.sides(start, lambda t, f=f: t[f]), q)
                elif m == "fresh":
                    side = self.target_side(start, self.sides(start, lambda t, f=f, held=held:
                                                              min(t[f], held)), q)
                if q not in wanted:
                    self.fail(f"{where} ({m} mode): requests P{q}, expected "
                              f"{' or '.join(f'P{w}' for w in sorted(wanted))}{side}")

                # A raise needs an acknowledged voltage that carries its frequency. The
                # ceiling comes from the low bound, which never sits above the acknowledged
                # index, so with codes that never fall this follows from the ceiling rule.
                # P-states that share a code may therefore raise before their own voltage.
                # A boot start counts the P0 voltage held at reset release as acknowledged.
                if q > held:
                    self.count("frequency_raises")
                    voltage = vindex.at(start)
                    if table[q][1] > table[voltage][1]:
                        self.fail(f"{where}: raises to P{q} (frequency {table[q][1]:#04x}) "
                                  f"before regulator {d} acknowledged a voltage for it, the "
                                  f"acknowledged P{voltage} carries {table[voltage][1]:#04x}")
                    elif q > voltage:
                        self.count("early_raises")
                elif q < held:
                    self.count("frequency_lowerings")
        print(f"dvfs_check: {self.counts.get('regulator_starts', 0)} regulator starts "
              f"({self.counts.get('voltage_raises', 0)} raises, "
              f"{self.counts.get('voltage_lowerings', 0)} lowerings) and "
              f"{self.counts.get('pll_starts', 0)} PLL starts "
              f"({self.counts.get('frequency_raises', 0)} raises, "
              f"{self.counts.get('frequency_lowerings', 0)} lowerings) checked against the "
              f"start rules, the safe bounds and the model's targets", flush=True)
        modes = {key: value for key, value in self.counts.items()
                 if key.split("_")[-1] in ("boot", "fresh", "normal")}
        print(f"dvfs_check: starts by mode {modes}", flush=True)

        self.count("target_cycle_decided", self.decided)
        print(f"dvfs_check: new targets in force from epoch cycle {TARGET_CYCLE}, "
              f"{self.decided} starts from epoch cycle {TARGET_CYCLE} to {OLD_WINDOW_END} "
              f"followed new targets that differ from the old ones", flush=True)

    # Prompt starts

    def idle_stretches(self, engine):
        """(first, last, started) of every Idle stretch, the start in its last cycle."""
        out = []
        states = engine.states
        for number, (cycle, state) in enumerate(states):
            if state != dv.IDLE:
                continue
            following = states[number + 1] if number + 1 < len(states) else None
            if following is None:
                out.append((cycle, self.end, False))
            elif following[1] == dv.RISE:
                out.append((cycle, following[0] - 1, True))
        return out

    def change_points(self, tracks, extra):
        points = set(extra)
        for track in tracks:
            points.update(track.cycles[1:])
        for write in self.log.writes:
            points.add(write["cycle"] + 1)
        for epoch in range(self.end // EPOCH + 2):
            points.update({epoch * EPOCH, epoch * EPOCH + TARGET_CYCLE})
        return sorted(points)

    def check_prompt_starts(self):
        """A domain whose start conditions hold in an Idle cycle starts in that cycle.

        The conditions are those of Starting a request, with the targets of
        each epoch in force from epoch cycle 646.
        """
        targets = self.targets()
        vstarts = [{start for start, _ in e.starts} for e in self.vreg]

        def choices(cycle):
            boot = self.reg("DVFS_BOOT_PSTATE", cycle) & 0xF
            return dv.target_choices(targets, cycle, *self.window(cycle)), boot

        def pll_ready(f, cycle):
            d = f // self.f_per_v
            if not self.reg("DVFS_CTRL", cycle) & 1 or self.ps_waiting(f, cycle):
                return False
            if cycle in vstarts[d]:
                return False
            table = self.table(cycle)
            index, _bound, mode = self.fstate[f]
            _vindex, _vbound, vmode = self.vstate[d]
            m = mode.at(cycle)
            ceiling = self.ceiling(d, cycle)
            if m == "boot":
                return table[self.pll_boot(f, cycle)][1] <= ceiling
            held = index.at(cycle)
            options, boot = choices(cycle)
            for option in options:
                want = boot if option is None else option[f]
                if m == "fresh":
                    want = min(want, held)
                elif want == held or (want > held and vmode.at(cycle) != "normal"):
                    return False
                if table[want][1] > ceiling:
                    return False
            return True

        def vreg_ready(d, cycle):
            if not self.reg("DVFS_CTRL", cycle) & 1:
                return False
            engine = self.vreg[d]
            before = [a for a, _, _ in engine.acks if a < cycle]
            if before and (before[-1] + 1) // EPOCH == cycle // EPOCH:
                return False
            table = self.table(cycle)
            index, bound, mode = self.vstate[d]
            plls = range(d * self.f_per_v, (d + 1) * self.f_per_v)
            m = mode.at(cycle)
            options, boot = choices(cycle)
            for option in options:
                if m == "boot":
                    if any(self.fstate[f][2].at(cycle) == "boot" for f in plls):
                        return False
                    want = self.regulator_boot(d, cycle)
                elif m == "fresh":
                    want = bound.at(cycle)
                else:
                    want = max(boot if option is None else option[f] for f in plls)
                    if want == index.at(cycle) and not self.level_wanted(d, cycle):
                        return False
                if any(self.fstate[f][1].at(cycle) > table[want][1] for f in plls):
                    return False
            return True

        late = 0
        stretches = 0
        kinds = [("regulator", d, self.vreg[d], vreg_ready,
                  self.change_points([*self.vstate[d]] + [t for f in
                                     range(d * self.f_per_v, (d + 1) * self.f_per_v)
                                     for t in self.fstate[f]],
                                     [a + 1 for a, _, _ in self.vreg[d].acks]))
                 for d in range(self.nv)]
        kinds += [("PLL", f, self.pll[f], pll_ready,
                   self.change_points([*self.fstate[f]] + [*self.vstate[f // self.f_per_v]],
                                      [g + 1 for _, g in self.grants[f]] +
                                      [s + 1 for s in vstarts[f // self.f_per_v]]))
                  for f in range(self.nf)]
        for kind, number, engine, ready, points in kinds:
            for first, last, started in self.idle_stretches(engine):
                stretches += 1
                stop = last - 1 if started else last
                candidates = [first] * (first <= stop) + points[bisect.bisect_right(points, first):
                                              bisect.bisect_right(points, stop)]
                for cycle in candidates:
                    if ready(number, cycle):
                        late += 1
                        self.fail(f"{kind} {number}: its start conditions hold in cycle "
                                  f"{cycle}, but it " +
                                  (f"started only in cycle {last}" if started else
                                   "did not start before the end of the test"))
                        break
        self.count("stretches", stretches)
        print(f"dvfs_check: {stretches} Idle stretches checked for a start that was due "
              f"earlier, {late} late", flush=True)

    # Status, interrupt and table refusals

    def error_word(self, engines, word_index, cycle):
        value = 0
        for number, engine in enumerate(engines):
            if number // 32 == word_index and engine.in_error(cycle):
                value |= 1 << (number % 32)
        return value

    def irq_timeline(self):
        """IRQ_STATUS bits 5 and 6 by cycle (Interrupts)."""
        sets5 = set()
        for engine in self.vreg + self.pll:
            for start, _ in engine.errors:
                sets5.add(start)
        sets6 = set()
        for engine in self.vreg + self.pll:
            for cycle in engine.unexpected:
                sets6.add(cycle + 1)
        addr = self.hdr.addr("IRQ_STATUS")
        clears = [(w["cycle"], w["data"]) for w in self.log.writes
                  if w["addr"] == addr and not w["slverr"] and w["strb"] & 1]
        events = sorted([(c, "set", 5) for c in sets5] + [(c, "set", 6) for c in sets6] +
                        [(c, "clear", data) for c, data in clears])
        status = {5: dv.Track(0), 6: dv.Track(0)}
        current = {5: 0, 6: 0}
        cycles = sorted({c for c, _, _ in events})
        for cycle in cycles:
            sets = {bit for c, kind, bit in events if c == cycle and kind == "set"}
            cleared = {bit for c, kind, data in events if c == cycle and kind == "clear"
                       for bit in (5, 6) if data >> bit & 1}
            for bit in (5, 6):
                if bit in sets:
                    current[bit] = 1
                elif bit in cleared:
                    current[bit] = 0
                status[bit].set(cycle + 1, current[bit])
        return status

    def check_status(self):
        status = self.irq_timeline()
        compared = 0
        skipped = 0
        set_seen = {"DVFS_VREG_ERR": 0, "DVFS_PLL_ERR": 0, "IRQ": 0}
        for cycle, name, element, value in self.reads:
            if name.startswith("DVFS_VREG_ERR") or name.startswith("DVFS_PLL_ERR"):
                engines = self.vreg if name.startswith("DVFS_VREG") else self.pll
                if any(e.in_error(cycle - MARGIN) != e.in_error(cycle + MARGIN) or
                       e.in_error(cycle) != e.in_error(cycle + MARGIN) for e in engines):
                    skipped += 1
                    continue
                want = self.error_word(engines, 1 if name.endswith("HI") else 0, cycle)
                compared += 1
                if value != want:
                    self.fail(f"{name} read in cycle {cycle}: {value:#010x}, expected "
                              f"{want:#010x}")
                if value:
                    set_seen[name[:-3]] += 1
            elif name == "IRQ_STATUS":
                for bit in (5, 6):
                    want = status[bit].at(cycle)
                    near = status[bit].at(cycle - MARGIN) != status[bit].at(cycle + MARGIN)
                    if near:
                        skipped += 1
                        continue
                    compared += 1
                    if (value >> bit & 1) != want:
                        self.fail(f"IRQ_STATUS bit {bit} read in cycle {cycle}: "
                                  f"{value >> bit & 1}, expected {want}")
                    if bit == 5 and want:
                        set_seen["IRQ"] += 1
            elif name == "DVFS_STATUS":
                around = {self.busy(c) for c in range(cycle - MARGIN, cycle + MARGIN + 1)}
                if len(around) != 1 or None in around:
                    skipped += 1
                    continue
                compared += 1
                if value & 1 != int(around.pop()):
                    self.fail(f"DVFS_STATUS read in cycle {cycle}: busy {value & 1}, "
                              f"expected {int(self.busy(cycle))}")
            elif name in ("DVFS_VIDX", "DVFS_FIDX"):
                states = self.vstate if name == "DVFS_VIDX" else self.fstate
                track = states[element][0]
                if len({track.at(c) for c in range(cycle - MARGIN, cycle + MARGIN + 1)}) > 1:
                    skipped += 1
                    continue
                compared += 1
                if value & 0xF != track.at(cycle):
                    self.fail(f"{name}[{element}] read in cycle {cycle}: P{value & 0xF}, "
                              f"expected P{track.at(cycle)}")

        # o_irq follows the enabled status bits, and only DVFS_ERR is enabled
        enable_addr = self.hdr.addr("IRQ_ENABLE")
        enables = {w["data"] & 0xFFF for w in self.log.writes
                   if w["addr"] == enable_addr and not w["slverr"]}
        irq_compared = 0
        if enables == {0x20}:
            first = min(w["cycle"] for w in self.log.writes
                        if w["addr"] == enable_addr) + 1
            points = sorted(set(self.log.irq.cycles[1:]) | set(status[5].cycles[1:]))
            for cycle in points:
                if cycle < first or cycle > self.end:
                    continue
                irq_compared += 1
                if self.log.irq.at(cycle) != status[5].at(cycle):
                    self.fail(f"o_irq is {self.log.irq.at(cycle)} in cycle {cycle}, "
                              f"IRQ_STATUS.DVFS_ERR is {status[5].at(cycle)} with only it "
                              f"enabled")
        else:
            self.fail(f"IRQ_ENABLE was written with {sorted(enables)}, the o_irq check "
                      f"needs exactly 0x20")
        self.count("status_compared", compared)
        self.count("status_set", set_seen["DVFS_VREG_ERR"] + set_seen["DVFS_PLL_ERR"])
        print(f"dvfs_check: {compared} status, index and interrupt reads compared "
              f"({skipped} left out beside a change), regulator error seen set in "
              f"{set_seen['DVFS_VREG_ERR']} reads, PLL error in {set_seen['DVFS_PLL_ERR']}, "
              f"DVFS_ERR in {set_seen['IRQ']}, o_irq compared at {irq_compared} changes",
              flush=True)
        return set_seen

    def busy(self, cycle):
        """Sequencer busy: an engine in Gap, Low, Rise or Fall, or a command waiting."""
        engines = [e.busy(cycle) for e in self.vreg + self.pll]
        if None in engines:
            return None
        return any(engines) or any(self.ps_waiting(f, cycle) for f in range(self.nf))

    def refusal(self, cycle):
        """PSLVERR that a DVFS_VF write in an access cycle must answer, with its reasons."""
        enabled = self.reg("DVFS_CTRL", cycle) & 1
        busy = self.busy(cycle)
        if busy is None:
            return None
        error = any(e.in_error(cycle) for e in self.vreg + self.pll)
        return bool(enabled or busy or error), enabled, busy, error

    def check_vf_writes(self):
        """Every DVFS_VF write refused exactly when the register rules say (APB transfers)."""
        base = self.hdr.addr("DVFS_VF")
        kinds = {"enabled": 0, "busy": 0, "error": 0, "served": 0}
        undecided = 0
        for write in self.log.writes:
            if not base <= write["addr"] < base + 4 * ref.NPSTATE:
                continue
            cycle = write["cycle"]
            around = [self.refusal(c) for c in (cycle - 1, cycle, cycle + 1)]

            # an engine that changes state beside the write leaves the cycle of the decision open
            if None in around or len({r[0] for r in around}) != 1:
                undecided += 1
                continue
            refuse, enabled, busy, error = around[1]
            if write["slverr"] != int(refuse):
                self.fail(f"DVFS_VF write in cycle {cycle}: PSLVERR {write['slverr']}, "
                          f"expected {int(refuse)} (enabled {enabled}, busy {int(busy)}, "
                          f"domain error {int(error)})")
            if not refuse:
                kinds["served"] += 1
            elif error and not enabled and not busy:
                kinds["error"] += 1
            elif busy and not enabled:
                kinds["busy"] += 1
            else:
                kinds["enabled"] += 1
        attempts = {}
        for _, why, _ in self.vf_notes:
            attempts[why] = attempts.get(why, 0) + 1
        print(f"dvfs_check: DVFS_VF writes decided {kinds}, {undecided} left undecided "
              f"beside a change of the sequencer, test attempts {attempts}", flush=True)
        return kinds

    def check_settled(self, meta):
        """Every domain sits at the model's target after the settle epochs."""
        targets = self.targets()
        last = max(targets) if targets else None
        reads = [(c, e, v) for c, n, e, v in self.reads
                 if n == "DVFS_FIDX" and c >= meta["epochs"] * EPOCH]
        if last is None or len(reads) != self.nf:
            self.fail(f"the final DVFS_FIDX reads are missing ({len(reads)} of {self.nf})")
            return
        for cycle, f, value in reads:
            if value & 0xF != targets[last][f]:
                self.fail(f"DVFS_FIDX[{f}] reads P{value & 0xF} in cycle {cycle} after "
                          f"{meta['epochs'] - meta['settle_from'] + 1} settle epochs, the "
                          f"model's target is P{targets[last][f]}")
        print(f"dvfs_check: {len(reads)} domains checked at the model's final targets",
              flush=True)


def run(name, checker_class, description):
    """Parse the post-script arguments and run the epoch chain and the sequencer checks."""
    args, case, meta, hdr = ep_check.post_args(name, description)
    log = ep_log.BenchLog(case / "bench.log", args.variant)
    chain = ep_check.Checker(log, hdr, meta, args.variant)
    check_chain(chain, log)
    checker = checker_class(log, chain, hdr, args.variant, case)
    seen, kinds = check_sequencer(checker, meta)
    return args, meta, chain, checker, seen, kinds


def check_chain(chain, log):
    """Epoch chain against the reference model, which gives every allocator target."""
    chain.check_alignment()
    if log.errors:
        chain.fail(f"bench reported {len(log.errors)} errors, first: {log.errors[0]}")
    if not chain.epochs:
        chain.fail("no epoch results in the log")
        return
    chain.check_result_status()
    chain.check_reset_status()
    chain.check_estimator()
    chain.check_averager()
    chain.check_cap()
    chain.check_alloc()
    chain.check_dvfs_bounds()


def check_sequencer(checker, meta, settled=True):
    """Every sequencer check, and the final targets when the run ends settled."""
    checker.build_engines()
    checker.check_landings()
    checker.check_starts()
    checker.check_prompt_starts()
    seen = checker.check_status()
    kinds = checker.check_vf_writes()
    if settled:
        checker.check_settled(meta)
    return seen, kinds


def verdict(name, chain, checker):
    """Print the closing lines and give the exit status."""
    failures = len(chain.failures) + len(checker.problems)
    print(f"{name}: {chain.checked} epoch-chain values compared, {failures} failures")
    return post.verdict(name, failures)


def main():
    args, meta, chain, checker, seen, kinds = run("dvfs_check", DvfsChecker, __doc__)

    # The stimulus must have reached every case it is written for
    floor = LANDING_FLOOR[args.variant]
    landings = checker.counts.get("landings", 0)
    print(f"dvfs_check: {landings} P-state landings checked, floor {floor}", flush=True)
    if landings < floor:
        checker.fail(f"only {landings} P-state landings checked, the floor is {floor}")
    for key in ("enabled", "busy", "error", "served"):
        if kinds[key] == 0:
            checker.fail(f"no DVFS_VF write of the {key} case was made")
    if seen["DVFS_VREG_ERR"] == 0 or seen["DVFS_PLL_ERR"] == 0 or seen["IRQ"] == 0:
        checker.fail(f"a domain error was not seen in its status register {seen}")
    if checker.counts.get("retries", 0) == 0:
        checker.fail("no handshake was retried after a timeout")

    return verdict("dvfs_check", chain, checker)


if __name__ == "__main__":
    sys.exit(main())
