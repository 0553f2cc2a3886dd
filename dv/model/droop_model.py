#!/usr/bin/env python3
"""Droop path reference model."""

import bisect
import operator
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import gb_ref as gr  # noqa: E402
import post  # noqa: E402
import test_gb_ref  # noqa: E402
import test_warn_ref  # noqa: E402
import warn_ref as wr  # noqa: E402
from run_tests import parse_regs_header  # noqa: E402

NCLUSTER = 16
NGROUP = 4
NRAIL = 4
NCORE = 64
MAX_REPORT = 20
ZERO_PORTS = "0" * NCORE
ZERO_CLUSTERS = (0,) * NCLUSTER
ZERO_GROUPS = (0,) * NGROUP
ZERO_RAILS = (0,) * NRAIL
FE_IDLE = (ZERO_CLUSTERS, ZERO_CLUSTERS, ZERO_CLUSTERS, 0, 0, [], (ZERO_GROUPS, ZERO_GROUPS))

# Event log and its registers
EVENT_DEPTH = 32
DROP_MAX = 0xFFFF
EVENT_VALID = 1 << 31
EVENT_CLUSTER_SHIFT = 16
EVENT_REGS = {
    "DRP_EVENT_LOG": 0xEC0,
    "DRP_EVENT_TS_LO": 0xEC4,
    "DRP_EVENT_TS_HI": 0xEC8,
    "DRP_EVENT_DROPPED": 0xECC,
    "DRP_EVENT_COUNT": 0xED0,
    "IRQ_STATUS": 0x040,
    "IRQ_ENABLE": 0x044,
}
EVT_OVERFLOW = 1 << 10
IRQ_BITS = 0x1FFF
LOCK_ADDR = 0x00C
GROUP_LEVEL_ADDR = 0xE84

# Cycles from a sample to the core ports
WARN_LATENCY = 7
DROOP_LATENCY = 6
LATENCY = {"warning": WARN_LATENCY, "droop": DROOP_LATENCY}


class Settings:
    """Register copies that the droop path and the limiter read."""

    def __init__(self, registers, macros):
        self.registers = registers
        self.macros = macros
        self.values = {}
        self.by_addr = {}
        names = [
            "DRP_THRESH",
            "DRP_FILTER",
            "DRP_SCOPE",
            "DRP_RELEASE_DWELL",
            "DRP_SEV_DEPTH",
            "CT_CUR_LIMIT",
            "CT_TRIP_COUNT",
            "CT_RELEASE_COUNT",
            "CT_CUR_LEVEL",
            "DVFS_VF",
        ]
        for name in names:
            if name not in registers:
                raise SystemExit(f"register {name} is not in the header")
            reg = registers[name]
            for element in range(reg["count"]):
                self.by_addr[reg["addr"] + reg["stride"] * element] = (name, element)
        self.reset()

    def reset(self):
        for name, element in self.by_addr.values():
            self.values[(name, element)] = self.registers[name]["reset"][element]
        self.decode()

    def field(self, name, field, value):
        shift = self.macros.get(f"LAT_{name}_{field}_SHIFT", 0)
        mask = self.macros.get(f"LAT_{name}_{field}_MASK")
        if mask is None:
            raise SystemExit(f"field {name}.{field} is not in the header")
        return (value & mask) >> shift

    def write(self, addr, data, strb):
        key = self.by_addr.get(addr & ~3)
        if key is None:
            return False
        name = key[0]
        lanes = 0
        for lane in range(4):
            if strb >> lane & 1:
                lanes |= 0xFF << (8 * lane)
        mask = lanes & self.registers[name]["bits"]
        old = self.values[key]
        self.values[key] = (old & ~mask) | (data & mask)
        self.decode()
        return True

    def decode(self):
        v = self.values
        self.version = getattr(self, "version", 0) + 1
        self.trip = [self.field("DRP_THRESH", "TRIP", v[("DRP_THRESH", k)]) for k in range(NCLUSTER)]
        self.rearm = [self.field("DRP_THRESH", "REARM", v[("DRP_THRESH", k)]) for k in range(NCLUSTER)]
        self.filter_en = v[("DRP_FILTER", 0)] & 1
        self.scope_group = v[("DRP_SCOPE", 0)] & 1
        self.dwell = v[("DRP_RELEASE_DWELL", 0)] & 0xFFFF
        self.sev_depth = [v[("DRP_SEV_DEPTH", i)] & 0x3F for i in range(6)]
        self.cur_limit = [v[("CT_CUR_LIMIT", r)] & 0xFFF for r in range(NRAIL)]
        self.trip_count = v[("CT_TRIP_COUNT", 0)] & 0xF
        self.release_count = v[("CT_RELEASE_COUNT", 0)] & 0xF
        self.cur_level = v[("CT_CUR_LEVEL", 0)] & 0x7
        self.vf_fcode = [v[("DVFS_VF", q)] & 0xFF for q in range(16)]


class DroopPath:
    """Cycle model of the front end, sequencer, limiter and tree."""

    def __init__(self):
        self.default_wcfg = wr.Settings()

        # Events that raise the level in force, (kind, sample cycle, {group: new level}), over every reset
        self.raised = []
        self.counts = {"warn raised": 0, "warn none": 0, "droop raised": 0, "droop none": 0}
        self.reset()

    def reset(self):
        self.tripped = [0] * NCLUSTER
        self.below_1 = [0] * NCLUSTER
        self.below_2 = [0] * NCLUSTER
        # Front-end outputs of the last two samples:
        # (cross, tripped, severity, scope, timebase, [(cluster, code)], (cross by group, severity by group))
        self.fe_pipe = [None, None]
        self.fe_static = None
        self.logged = None
        self.level = [0] * NGROUP
        self.dwell_count = [0] * NGROUP
        self.hold = [0] * NRAIL
        self.over_count = [0] * NRAIL
        self.under_count = [0] * NRAIL
        # o_level of the last cycles, newest last, for the tree delay
        self.level_out = [[0] * NGROUP for _ in range(4)]
        self.crossings = 0
        self.escalations = 0
        self.cur_trips = 0
        self.warn = wr.WarnUnit()

    def quiet(self, codes, cfg):
        if any(self.tripped) or any(self.below_1) or any(self.below_2) or any(self.hold):
            return False
        if any(self.level) or any(any(row) for row in self.level_out):
            return False
        for f in self.fe_pipe:
            if f is not None and (any(f[0]) or any(f[1])):
                return False
        return all(map(operator.gt, codes, cfg.trip))

    def front_end(self, codes, cfg, timebase):
        """Front-end outputs of this cycle's sample, with the crossings and severities by group."""
        # Reuse the outputs while the codes and settings stay those of a cycle that changed no state
        static = self.fe_static
        if static is not None and static[0] == cfg.version and static[1] == codes:
            out = static[2]
            return (out[0], out[1], out[2], out[3], timebase, out[5], out[6])

        cross = [0] * NCLUSTER
        severity = [0] * NCLUSTER
        steady = True
        for k in range(NCLUSTER):
            c = codes[k]
            trip = cfg.trip[k]
            below = 1 if c <= trip else 0
            if below != self.below_1[k]:
                steady = False
            depth = trip - c if below else 0
            level = 1
            for j in range(2, 8):
                if depth >= cfg.sev_depth[j - 2]:
                    level = j
            armed = not self.tripped[k]
            crossing = armed and below
            if crossing and cfg.filter_en:
                crossing = self.below_1[k] or self.below_2[k]
            if crossing:
                self.tripped[k] = 1
                self.crossings += 1
                steady = False
            elif self.tripped[k] and c > trip and c >= cfg.rearm[k]:
                self.tripped[k] = 0
                steady = False
            cross[k] = 1 if crossing else 0
            severity[k] = level if self.tripped[k] else 0
            self.below_2[k] = self.below_1[k]
            self.below_1[k] = below
        entries = [(k, codes[k] & 0x3F) for k in range(NCLUSTER) if cross[k]]

        # Combine the clusters of each group's scope
        scope = cfg.scope_group
        if scope:
            cross_by_group = [any(cross[4 * g:4 * g + 4]) for g in range(NGROUP)]
            severity_by_group = [max(severity[4 * g:4 * g + 4]) for g in range(NGROUP)]
        else:
            cross_by_group = [any(cross)] * NGROUP
            severity_by_group = [max(severity)] * NGROUP
        out = (cross, list(self.tripped), severity, scope, timebase, entries, (cross_by_group, severity_by_group))

        # With no crossing, no re-arm and the history equal to the sample, the same codes and
        # settings give these outputs again and leave the state as it is
        self.fe_static = (cfg.version, list(codes), out) if steady else None
        return out

    def step(self, codes, cfg, cur_sample, timebase=0, rates=None, wcfg=None, clears=()):
        """Advance one cycle. cur_sample maps rail to the sample of this cycle.

        rates are the cluster rates of this cycle's sample and wcfg the warning settings in force,
        clears the warning counters whose WC write has its access phase in this cycle. The return
        value is the ports and whether a warning trip pulse sets IRQ_STATUS.WARN_TRIP at the end
        of the cycle.
        """
        if wcfg is None:
            wcfg = self.default_wcfg
        if rates is None:
            rates = ZERO_CLUSTERS
        # Front end on the sample of this cycle
        fe_now = self.front_end(codes, cfg, timebase)

        # Current limiter on the samples of this cycle
        cur_trip = ZERO_RAILS
        cur_hold = self.hold
        if cur_sample:
            cur_trip = [0] * NRAIL
            cur_hold = list(self.hold)
            trip_n = max(cfg.trip_count, 1)
            release_m = max(cfg.release_count, 1)
            for r, x in cur_sample.items():
                over = x > cfg.cur_limit[r]
                if not self.hold[r]:
                    if over and self.over_count[r] + 1 >= trip_n:
                        cur_trip[r] = 1
                        self.cur_trips += 1
                        self.hold[r] = 1
                        self.over_count[r] = 0
                        self.under_count[r] = 0
                    elif over:
                        self.over_count[r] += 1
                    else:
                        self.over_count[r] = 0
                else:
                    if not over and self.under_count[r] + 1 >= release_m:
                        self.hold[r] = 0
                        self.under_count[r] = 0
                    elif not over:
                        self.under_count[r] += 1
                    else:
                        self.under_count[r] = 0

        # Sequencer on the front-end outputs of two cycles ago
        fe = self.fe_pipe[0]
        if fe is None:
            fe = FE_IDLE
        f_cross, f_tripped, f_sev, f_scope, f_time, f_entries, (f_cross_by_group, f_sev_by_group) = fe

        # Crossings leave the front end together with their log entries
        self.logged = (f_time, f_entries) if f_entries else None
        dwell = max(cfg.dwell, 1)
        flags = self.warn.flag
        floors = wcfg.floors(flags) if any(flags) else ZERO_GROUPS
        new_level = list(self.level)
        rows = [None] * NGROUP
        targets = [0] * NGROUP
        for g in range(NGROUP):
            level = self.level[g]
            sev = f_sev_by_group[g]
            trip = f_cross_by_group[g] or bool(cur_trip[g])
            escalate = sev > level
            hold = sev > 0 or bool(cur_hold[g])
            target = level
            if cur_trip[g]:
                target = max(target, cfg.cur_level)
            if sev > target:
                target = sev
            if escalate and not trip and target > level:
                self.escalations += 1
            floor = floors[g]
            if not trip and not escalate and not level and not floor:
                new_level[g], self.dwell_count[g], rows[g] = 0, 0, "hold"
            else:
                new_level[g], self.dwell_count[g], rows[g] = wr.channel_next(
                    level, self.dwell_count[g], trip, escalate, hold, target, floor, dwell)
            targets[g] = target
        if f_entries or any(self.warn.trip):
            self.count_raises(f_cross, f_scope, wcfg, floors, rows, targets, new_level, timebase)
        irq_set = self.warn.step(rates, wcfg, f_cross, self.level, clears)
        self.level = new_level
        self.fe_pipe = [self.fe_pipe[1], fe_now]

        # Tree: ports now show o_level of three cycles ago
        ports = self.level_out[0]
        self.level_out = self.level_out[1:] + [new_level]
        return ports, irq_set

    def count_raises(self, cross, droop_scope, wcfg, floors, rows, targets, new_level, timebase):
        """Sort the warning trips and droop crossings seen by the sequencer in this cycle.

        Only an event that raises the level in force counts toward the latency figures. A
        warning raises a group when the floor alone lifts it, a crossing when its trip row
        lifts it.
        """
        for k in range(NCLUSTER):
            if self.warn.trip[k]:
                groups = {g: new_level[g] for g in range(NGROUP)
                          if (not wcfg.scope_group or k // 4 == g) and new_level[g] > self.level[g]
                          and new_level[g] == floors[g] and (rows[g] == "warn" or floors[g] > targets[g])}
                self.counts["warn raised" if groups else "warn none"] += 1
                if groups:
                    self.raised.append(("warning", timebase - 3, groups))
            if cross[k]:
                groups = {g: new_level[g] for g in range(NGROUP)
                          if (not droop_scope or k // 4 == g) and rows[g] == "trip" and targets[g] > self.level[g]}
                self.counts["droop raised" if groups else "droop none"] += 1
                if groups:
                    self.raised.append(("droop", timebase - 2, groups))


def port_string(group_levels):
    return "".join(str(group_levels[c // 16]) for c in range(NCORE))


def read_log(path):
    events = []
    end_tick = None
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        try:
            if kind == "END":
                end_tick = int(fields[1])
            elif kind in ("RST", "DRP", "WR", "CUR", "THR", "PS", "PLL", "VREG", "EVR", "IRQ"):
                events.append((int(fields[1]), kind, fields[2:]))
            elif kind == "IR":
                if len(fields) != 3 or len(fields[2]) != NCORE:
                    raise ValueError(kind)
                events.append((int(fields[1]), kind, [int(digit, 16) for digit in fields[2]]))
            elif kind == "PG":
                if len(fields) != 3 or len(fields[2]) != NCORE // 4:
                    raise ValueError(kind)
                events.append((int(fields[1]), kind, int(fields[2], 16)))
            elif kind == "RD":
                addr, data, prot, err = int(fields[2], 16), int(fields[3], 16), int(fields[4]), int(fields[5])
                events.append((int(fields[1]), kind, (addr, data, prot, err)))
            elif kind in ("MARK", "ERROR", "EP", "THM", "TLM", "ABORT"):
                continue
            else:
                raise ValueError(kind)
        except (ValueError, IndexError):
            raise SystemExit(f"bench.log:{number}: cannot parse '{line.strip()}'")
    if end_tick is None:
        raise SystemExit("bench.log has no END line, the simulation did not finish")
    events.sort(key=lambda e: e[0])
    return events, end_tick


def domain_error_ticks(path, variant):
    """Ticks from each domain error flag to the end of the gap after its clear.

    Every regulator and PLL handshake of each reset stretch is replayed
    through its engine. GB_STEP is refused while a flag is set, and the
    engine is busy in the gap that the clear starts.
    """
    checker = post.PortChecker(variant)
    checker.fail = checker.problems.append
    windows = []
    stretches, _ = post.read_stretches(path)
    for seg in stretches:
        for engine in checker.engines_of(seg).values():
            for start, stop in engine.errors:
                last = seg.end
                if stop is not None:
                    later = [cycle for cycle, state in engine.states
                             if cycle > stop and state not in post.dv.BUSY_STATES]
                    last = later[0] - 1 if later else seg.end
                windows.append((seg.release + start, seg.release + last))
    print(f"droop model: {len(windows)} domain errors replayed for the GB_STEP rule, "
          f"{len(checker.problems)} handshake replay notes", flush=True)
    return windows


def main():
    args = post.arguments(__doc__, [
        ("--log", {"default": "bench.log"}),
        ("--trace", {"default": None, "help": "print the model state in ticks FIRST:LAST"})])

    macros, registers = parse_regs_header(variant=args.variant)
    cfg = Settings(registers, macros)
    path = Path(args.case_dir) / args.log
    if not path.exists():
        raise SystemExit(f"{path} is missing")
    events, end_tick = read_log(path)
    trace = [int(x) for x in args.trace.split(":")] if args.trace else None
    print(f"droop model: {len(events)} events up to tick {end_tick}", flush=True)
    page_problems = [f"WARN: {text}" for text in wr.header_mismatches(registers)]

    # Run the warning model's self-tests first, all but the one that runs this script
    ran, failures = test_warn_ref.run_checks(skip={"droop_model_warning_log"}, verbose=False)
    print(f"droop model: {ran - len(failures)} of {ran} warning model self-tests passed", flush=True)
    page_problems += failures
    ran, failures = test_gb_ref.run_checks(skip={"droop_model_guardband_log"}, verbose=False)
    print(f"droop model: {ran - len(failures)} of {ran} guardband model self-tests passed", flush=True)
    page_problems += failures

    # Group the inputs by tick, and the reads of the warning page and the group levels by setup phase
    by_tick = {}
    observed = {}
    ps_events = []
    pll_events = []
    rate_lines = 0
    for tick, kind, fields in events:
        if kind in ("EVR", "IRQ", "VREG"):
            continue
        if kind == "THR":
            observed[tick] = fields[0]
        elif kind == "PS":
            ps_events.append((tick, int(fields[0], 16), fields[1]))
        elif kind == "PLL":
            pll_events.append((tick, fields))
        elif kind == "RD":
            word = fields[0] & ~3
            if word >= wr.PAGE_BASE or word == GROUP_LEVEL_ADDR:
                by_tick.setdefault(tick - 1, []).append(("READ", (tick,) + fields))
        else:
            rate_lines += kind == "IR"
            by_tick.setdefault(tick, []).append((kind, fields))

    model = DroopPath()
    guardband = gr.PageModel(args.variant, registers)
    codes = [48] * NCLUSTER
    rates = [0] * NCORE
    gated = 0
    crates = wr.cluster_rates(rates, gated)
    wcfg = wr.Settings()
    lock_drp = 0
    in_reset = True
    pending_writes = []
    pending_warn = []
    expected = {}
    last_ports = None
    last_levels = None
    input_ticks = sorted(by_tick)
    next_input = 0
    tick = input_ticks[0] if input_ticks else 0
    steps = 0
    raises = 0
    last_tick = end_tick - 1
    release_tick = 0
    log_pushes = {}
    warn_sets = set()
    raised = []
    page = {"reads compared": 0, "transfers refused": 0, "writes served": 0, "counter clears": 0}

    while tick <= last_tick:
        # Writes completed in the previous tick are in force from this one
        for addr, data, strb in pending_writes:
            cfg.write(addr, data, strb)
        for word, data, strb in pending_warn:
            wcfg.write(word, data, strb)
        pending_writes = []
        pending_warn = []
        cur_sample = {}
        reset_now = None
        setup_in_reset = in_reset
        lock_now = lock_drp
        clears = set()
        reads = []
        for kind, fields in by_tick.get(tick, []):
            if kind == "RST":
                reset_now = int(fields[0])
            elif kind == "DRP":
                for item in fields:
                    k, value = item.split(":")
                    codes[int(k)] = int(value)
            elif kind == "IR":
                rates = fields
                crates = wr.cluster_rates(rates, gated)
            elif kind == "PG":
                gated = fields
                crates = wr.cluster_rates(rates, gated)
            elif kind == "WR":
                addr, data, strb, prot, err = int(fields[0], 16), int(fields[1], 16), int(fields[2], 16), \
                    int(fields[3]), int(fields[4])
                word = addr & ~3
                if err == 0:
                    pending_writes.append((addr, data, strb))
                    if word == LOCK_ADDR and data & 1 and strb & 1:
                        lock_drp = 1
                if guardband.write(tick, tick - release_tick, word, data, strb, prot, err, setup_in_reset):
                    pass
                elif word >= wr.PAGE_BASE:
                    page_write(tick, word, data, strb, prot, err, setup_in_reset, lock_now, pending_warn, clears,
                               page, page_problems)
            elif kind == "CUR":
                cur_sample[int(fields[0])] = int(fields[1])
            elif kind == "READ":
                reads.append(fields)
        while next_input < len(input_ticks) and input_ticks[next_input] <= tick:
            next_input += 1

        if reset_now == 0:
            in_reset = True
            model.reset()
            guardband.reset()
            cfg.reset()
            wcfg.reset()
            lock_drp = 0
            pending_writes = []
            pending_warn = []
            raised = [event for event in raised if event[1] + LATENCY[event[0]] < tick]
        elif reset_now == 1:
            in_reset = False
            release_tick = tick
            model.reset()
            guardband.reset()
            cfg.reset()
            wcfg.reset()
            lock_drp = 0
            last_ports = None
            last_levels = None
        guardband.begin_cycle(tick - release_tick)
        for read in reads:
            if guardband.owns(read[1] & ~3):
                guardband.read(read[0] - 1, read[1] & ~3, read[2], read[3], read[4], in_reset)
            else:
                page_read(read, in_reset, lock_now, model, wcfg, page, page_problems)
        if in_reset:
            tick = input_ticks[next_input] if next_input < len(input_ticks) else last_tick + 1
            continue

        front = model.fe_pipe[0] or ([0] * NCLUSTER, [0] * NCLUSTER, [0] * NCLUSTER)
        guardband.step(tick, tick - release_tick, *front[:3])
        ports, irq_set = model.step(codes, cfg, cur_sample, tick - release_tick, crates, wcfg, clears)
        if irq_set:
            warn_sets.add(tick)
        for kind, sample, groups in model.raised:
            raised.append((kind, release_tick + sample, groups))
        model.raised = []

        # The log's own flop stage puts the write one cycle after the sequencer sees the crossing
        if model.logged:
            log_pushes[tick + 1] = model.logged
        steps += 1
        if trace and trace[0] <= tick <= trace[1]:
            print(f"trace {tick}: codes {codes} rates {crates} dwell {cfg.dwell} level {model.level} "
                  f"n {model.dwell_count} warn {model.warn.flag} ports {ports}")
        if last_levels is None or ports != last_levels:
            text = port_string(ports)
            if last_ports is None or text != last_ports:
                expected[tick] = text
                if last_ports is not None and any(a > b for a, b in zip(text, last_ports)):
                    raises += 1
            last_ports = text
            last_levels = ports

        # Skip cycles in which nothing can change
        if (not pending_writes and not pending_warn and not any(ports) and model.warn.quiet(crates, wcfg)
                and model.quiet(codes, cfg) and guardband.quiet()):
            following = input_ticks[next_input] if next_input < len(input_ticks) else last_tick + 1
            following = min(following, guardband.next_boundary(tick, tick - release_tick))
            tick = max(tick + 1, following)
        else:
            tick += 1

    # Compare the throttle events
    mismatches = []
    for t in sorted(set(expected) | set(observed)):
        if t > last_tick:
            continue
        want = expected.get(t)
        seen = observed.get(t)
        if want != seen:
            mismatches.append((t, want, seen))
    print(
        f"droop model: {steps} cycles modelled, {model.crossings} crossings, "
        f"{model.escalations} escalations, {model.cur_trips} current trips, "
        f"{len(expected)} throttle events expected ({raises} raises), {len(observed)} seen",
        flush=True,
    )
    for t, want, seen in mismatches[:MAX_REPORT]:
        print(f"MISMATCH tick {t}: expected {want}, seen {seen}")
    if mismatches:
        print(f"droop model: {len(mismatches)} mismatching throttle events")

    latency_problems = check_latency(raised, observed, last_tick, model.counts, rate_lines)
    for text in latency_problems[:MAX_REPORT]:
        print(text)
    print(f"droop model: warning page {page['reads compared']} reads compared, {page['transfers refused']} "
          f"transfers refused, {page['writes served']} writes served, {page['counter clears']} counter clears, "
          f"{model.warn.trips} trip pulses after the last reset",
          flush=True)
    for text in page_problems[:MAX_REPORT]:
        print(text)
    if page_problems:
        print(f"droop model: {len(page_problems)} warning-page mismatches")

    if guardband.step_writes:
        guardband.error_ticks = domain_error_ticks(path, args.variant)
    gb_problems = guardband.finish(events, last_tick)
    print(f"droop model: {guardband.summary()}", flush=True)
    for text in gb_problems[:MAX_REPORT]:
        print(text)
    if gb_problems:
        print(f"droop model: {len(gb_problems)} guardband-page mismatches")
    page_problems += gb_problems

    problems = check_pstates(args.variant, events, registers, last_tick)
    for text in problems[:MAX_REPORT]:
        print(text)
    log_problems = check_event_log(events, log_pushes, registers, last_tick, warn_sets)
    for text in log_problems[:MAX_REPORT]:
        print(text)
    if log_problems:
        print(f"droop model: {len(log_problems)} event-log mismatches")
    problems += log_problems + latency_problems + page_problems
    if mismatches or problems:
        print("droop model: FAILED")
        return 1
    print("droop model: every throttle event, P-state landing, event-log read and warning-page transfer matches")
    return 0


def page_write(tick, word, data, strb, prot, err, setup_in_reset, lock_drp, pending, clears, page, problems):
    """Check the answer to a write of the warning page or above it, and take a served write."""
    reason = wr.refusal(word, True, prot, setup_in_reset, lock_drp)
    if reason is not None:
        page["transfers refused"] += 1
        if not err:
            problems.append(f"WARN tick {tick}: write of 0x{data:08x} to 0x{word:04x} was served, "
                            f"expected PSLVERR ({reason})")
        return
    if err:
        problems.append(f"WARN tick {tick}: write of 0x{data:08x} to 0x{word:04x} answered PSLVERR, expected none")
    page["writes served"] += 1
    name, index = wr.WORDS[word]
    if wr.REGISTERS[name][2] == "WC":
        clears.add((name, index))
        page["counter clears"] += 1
    else:
        pending.append((word, data, strb))


def page_read(read, in_reset, lock_drp, model, wcfg, page, problems):
    """Check a read of the warning page, above it or of DRP_GROUP_LEVEL in its setup cycle."""
    tick, addr, data, prot, err = read
    word = addr & ~3
    if word == GROUP_LEVEL_ADDR:
        reason = "no setup phase" if in_reset else None
        name = "DRP_GROUP_LEVEL"
        want = sum(level << (4 * g) for g, level in enumerate(model.level))
    else:
        reason = wr.refusal(word, False, prot, in_reset, lock_drp)
        if reason is None:
            name, index = wr.WORDS[word]
            if wr.REGISTERS[name][2] == "RW":
                want = wcfg.values[(name, index)]
            else:
                want = model.warn.read(name, index)
            name = f"{name}({index})" if wr.REGISTERS[name][1] > 1 else name
    if reason is not None:
        page["transfers refused"] += 1
        if not err or data:
            problems.append(f"WARN tick {tick}: read of 0x{word:04x} answered PSLVERR {err} with 0x{data:08x}, "
                            f"expected PSLVERR with zero data ({reason})")
        return
    page["reads compared"] += 1
    if err:
        problems.append(f"WARN tick {tick}: read of {name} answered PSLVERR")
    elif data != want:
        problems.append(f"WARN tick {tick}: {name} set up in tick {tick - 1} reads 0x{data:08x}, "
                        f"expected 0x{want:08x}")


def check_latency(raised, observed, last_tick, counts, rate_lines):
    """Check that every group raised by a warning or a droop changed at its ports exactly on time."""
    problems = []
    ticks = sorted(observed)

    def ports_at(t):
        index = bisect.bisect_right(ticks, t) - 1
        return observed[ticks[index]] if index >= 0 else None

    checked = {"warning": 0, "droop": 0}
    for kind, sample, groups in raised:
        port_tick = sample + LATENCY[kind]
        if port_tick > last_tick:
            continue
        checked[kind] += 1
        now = ports_at(port_tick)
        before = ports_at(port_tick - 1)
        for g, level in sorted(groups.items()):
            cores = range(16 * g, 16 * g + 16)
            late = now is None or any(int(now[c]) != level for c in cores)
            early = before is not None and any(int(before[c]) == level for c in cores)
            if late or early:
                seen_now = now[16 * g:16 * g + 16] if now else None
                seen_before = before[16 * g:16 * g + 16] if before else None
                problems.append(f"LATENCY: {kind} of sample tick {sample} raises group {g} to {level}, expected at "
                                f"every port of the group in tick {port_tick} and not before, seen {seen_now} "
                                f"after {seen_before}")
    print(f"droop model: {rate_lines} issue-rate lines, warning trips: {counts['warn raised']} raised the level "
          f"in force, {counts['warn none']} raised none; droop crossings: {counts['droop raised']} raised the level "
          f"in force, {counts['droop none']} raised none; {checked['warning']} warning raises checked at "
          f"{WARN_LATENCY} cycles and {checked['droop']} droop raises at {DROOP_LATENCY}", flush=True)
    return problems


def check_pstates(variant, events, registers, last_tick):
    """Check the address set and code of every P-state landing against the PLL locks."""
    nf = 16 if variant == "rail" else 64
    cores_per_f = NCORE // nf
    vf_reg = registers["DVFS_VF"]
    vf_bits = vf_reg["bits"]

    def reset_table():
        return [value & 0xFF for value in vf_reg["reset"]]

    vf_words = list(vf_reg["reset"])
    have_pll = any(kind == "PLL" for _, kind, _ in events)
    pending = {}
    last_code = {}
    ack_prev = {}
    problems = []
    landings = 0
    for tick, kind, fields in events:
        if kind == "RST":
            vf_words = list(vf_reg["reset"])
            pending.clear()
            last_code.clear()
        elif kind == "WR":
            addr, data, strb, _prot, err = fields
            addr = int(addr, 16) & ~3
            offset = addr - vf_reg["addr"]
            if int(err) == 0 and 0 <= offset < 4 * vf_reg["count"] and offset % 4 == 0:
                lanes = 0
                for lane in range(4):
                    if int(strb, 16) >> lane & 1:
                        lanes |= 0xFF << (8 * lane)
                mask = lanes & vf_bits
                q = offset // 4
                vf_words[q] = (vf_words[q] & ~mask) | (int(data, 16) & mask)
        elif kind == "PLL":
            f, req, code, ack = int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3])
            if ack and not ack_prev.get(f, 0) and req:
                table = [w & 0xFF for w in vf_words]
                q = table.index(code) if code in table else None
                pending[f] = (tick, q, code)
            ack_prev[f] = ack
        elif kind == "PS":
            landings += 1
            mask, codes = int(fields[0], 16), fields[1]
            cores = [c for c in range(NCORE) if mask >> c & 1]
            first = cores[0] if cores else 0
            domain = first // cores_per_f
            want = [domain * cores_per_f + i for i in range(cores_per_f)]
            if cores != want:
                problems.append(f"PSTATE tick {tick}: update mask {mask:016x} is not one domain")
                continue
            values = {int(codes[c], 16) for c in cores}
            if len(values) != 1:
                problems.append(f"PSTATE tick {tick}: cores of domain {domain} got different codes")
                continue
            value = values.pop()
            if not have_pll:
                continue
            if domain in pending:
                ack_tick, q, code = pending.pop(domain)
                if q is None:
                    problems.append(f"PSTATE tick {tick}: PLL {domain} locked at code {code:02x}, which is not in the VF table")
                elif value != q:
                    problems.append(f"PSTATE tick {tick}: domain {domain} got P{value}, its PLL locked at P{q}")
                if tick < ack_tick + 6:
                    problems.append(f"PSTATE tick {tick}: landed {tick - ack_tick} cycles after the lock at the port, at least 6 expected")
                last_code[domain] = value
            elif last_code.get(domain) != value:
                problems.append(f"PSTATE tick {tick}: domain {domain} got P{value} with no PLL lock before it")
    if have_pll:
        for domain, (ack_tick, q, _code) in pending.items():
            if ack_tick + 6 + nf + 4 <= last_tick:
                problems.append(f"PSTATE: PLL {domain} locked at tick {ack_tick} and no P-state landed")
    print(f"droop model: {landings} P-state landings checked" + ("" if have_pll else " for addressing only (no PLL log)"))
    return problems


class EventLog:
    """Event log, drop count, holding register and the overflow interrupt."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.entries = []
        self.dropped = 0
        self.holding = (0, 0, 0)
        self.overflow = 0
        self.warn_trip = 0
        self.enable = 0

    def irq(self):
        """Predicted o_irq, or None while a source other than the overflow and the warning trip is enabled."""
        if self.enable & ~(EVT_OVERFLOW | wr.WARN_TRIP) & IRQ_BITS:
            return None
        if self.overflow and self.enable & EVT_OVERFLOW:
            return 1
        return 1 if self.warn_trip and self.enable & wr.WARN_TRIP else 0

    def end_cycle(self, pop, pushed, writes, warn_set=False):
        """Apply the pop, the crossings, the writes and a warning trip at the edge that ends a cycle."""
        free = EVENT_DEPTH - len(self.entries)
        if pop:
            self.holding = self.entries.pop(0)
        written = pushed[:free]
        drops = len(pushed) - len(written)
        self.entries += written
        for name, data, strb in writes:
            if name == "DRP_EVENT_DROPPED":
                self.dropped = 0
            elif name == "IRQ_STATUS" and strb >> 1 & 1:
                if data & EVT_OVERFLOW:
                    self.overflow = 0
                if data & wr.WARN_TRIP:
                    self.warn_trip = 0
            elif name == "IRQ_ENABLE":
                lanes = 0
                for lane in range(4):
                    if strb >> lane & 1:
                        lanes |= 0xFF << (8 * lane)
                mask = lanes & IRQ_BITS
                self.enable = (self.enable & ~mask) | (data & mask)
        self.dropped = min(DROP_MAX, self.dropped + drops)
        if drops:
            self.overflow = 1
        if warn_set:
            self.warn_trip = 1
        return len(written), drops


def check_event_log(events, log_pushes, registers, last_tick, warn_sets=frozenset()):
    """Replay the event log and IRQ_STATUS.WARN_TRIP, and compare every logged read and o_irq with them.

    warn_sets are the ticks whose trip pulse sets IRQ_STATUS.WARN_TRIP at their end.
    """
    problems = []
    for name, addr in EVENT_REGS.items():
        if name in registers and registers[name]["addr"] != addr:
            problems.append(f"EVTLOG: header puts {name} at 0x{registers[name]['addr']:03x}, the specification at 0x{addr:03x}")
    if problems:
        return problems
    names = {addr: name for name, addr in EVENT_REGS.items()}

    # Gather the reads, writes, resets and o_irq changes by tick
    reads = {}
    writes = {}
    resets = {}
    irq_seen = {}
    for tick, kind, fields in events:
        if kind == "EVR":
            addr = int(fields[0], 16) & ~3
            if addr in names:
                reads.setdefault(tick, []).append((names[addr], int(fields[1], 16), int(fields[2])))
        elif kind == "WR":
            addr = int(fields[0], 16) & ~3
            if addr in names and int(fields[4]) == 0:
                writes.setdefault(tick, []).append((names[addr], int(fields[1], 16), int(fields[2], 16)))
        elif kind == "RST":
            resets[tick] = int(fields[0])
        elif kind == "IRQ":
            irq_seen[tick] = int(fields[0])
    ticks = set(reads) | set(writes) | set(log_pushes) | set(resets) | set(irq_seen) | set(warn_sets)
    ticks |= {t + 1 for t in set(writes) | set(log_pushes) | set(warn_sets)}

    log = EventLog()
    in_reset = True
    irq_now = None
    compared = 0
    irq_compared = 0
    logged = 0
    dropped = 0
    pops = 0
    overflows = 0
    irq_rises = [0, 0]
    irq_want_prev = 0
    for tick in sorted(t for t in ticks if t <= last_tick):
        if tick in resets:
            in_reset = resets[tick] == 0
            log.reset()
        if tick in irq_seen:
            if irq_now is not None and irq_seen[tick] and not irq_now:
                irq_rises[1] += 1
            irq_now = irq_seen[tick]
        if in_reset:
            for name, data, err in reads.get(tick, []):
                compared += 1
                if not err:
                    problems.append(f"EVTLOG tick {tick}: read of {name} with its setup phase in reset answered without PSLVERR")
            irq_now = None
            continue

        # Interrupt in this cycle
        irq_want = log.irq()
        if irq_want is not None:
            if irq_want and not irq_want_prev:
                irq_rises[0] += 1
            irq_want_prev = irq_want
            if irq_now is None:
                if irq_seen:
                    problems.append(f"EVTLOG tick {tick}: o_irq was not logged in this cycle")
            else:
                irq_compared += 1
                if irq_now != irq_want:
                    problems.append(f"EVTLOG tick {tick}: o_irq expected {irq_want}, seen {irq_now}")
        else:
            irq_want_prev = 0

        # Reads whose setup phase is this cycle
        pop = False
        for name, data, err in reads.get(tick, []):
            compared += 1
            if name == "DRP_EVENT_LOG":
                if log.entries and not err:
                    _, cluster, code = log.entries[0]
                    want = EVENT_VALID | cluster << EVENT_CLUSTER_SHIFT | code
                    pop = True
                elif log.entries:
                    want = EVENT_VALID | log.entries[0][1] << EVENT_CLUSTER_SHIFT | log.entries[0][2]
                else:
                    want = 0
            elif name == "DRP_EVENT_TS_LO":
                want = log.holding[0] & 0xFFFFFFFF
            elif name == "DRP_EVENT_TS_HI":
                want = log.holding[0] >> 32 & 0xFFFFFFFF
            elif name == "DRP_EVENT_DROPPED":
                want = log.dropped
            elif name == "DRP_EVENT_COUNT":
                want = len(log.entries)
            elif name == "IRQ_STATUS":
                want = (EVT_OVERFLOW if log.overflow else 0) | (wr.WARN_TRIP if log.warn_trip else 0)
                data &= EVT_OVERFLOW | wr.WARN_TRIP
            else:
                continue
            if err:
                problems.append(f"EVTLOG tick {tick}: read of {name} answered PSLVERR")
            elif data != want:
                problems.append(f"EVTLOG tick {tick}: {name} expected 0x{want:08x}, seen 0x{data:08x}")
        if pop:
            pops += 1

        # Edge that ends this cycle
        pushed = []
        if tick in log_pushes:
            timebase, entries = log_pushes[tick]
            pushed = [(timebase, k, code) for k, code in entries]
        written, drops = log.end_cycle(pop, pushed, writes.get(tick, []), tick in warn_sets)
        logged += written
        dropped += drops
        if drops:
            overflows += 1

    print(
        f"droop model: event log {logged} entries written, {dropped} crossings dropped in {overflows} cycles, "
        f"{pops} pops, {compared} reads compared, o_irq compared in {irq_compared} cycles "
        f"({irq_rises[0]} rises expected, {irq_rises[1]} seen)",
        flush=True,
    )
    return problems


if __name__ == "__main__":
    sys.exit(main())
