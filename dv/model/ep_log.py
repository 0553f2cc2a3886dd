"""Bench log of an epoch-loop test, as timelines the model can replay."""

import bisect
from collections import defaultdict

import lat_ref as ref

EPOCH = ref.EPOCH_CYCLES

# Register classes that commit at a boundary
SHADOW_CLASSES = ("EPOCH", "SHORT", "LONG")


class Timeline:
    """Value of a signal from the cycle of each change on."""

    def __init__(self, initial):
        self.cycles = [-1]
        self.values = [initial]

    def set(self, cycle, value):
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        elif value != self.values[-1]:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self, first, last):
        """(cycle, value) of the changes in first..last."""
        lo = bisect.bisect_left(self.cycles, first)
        hi = bisect.bisect_right(self.cycles, last)
        return list(zip(self.cycles[lo:hi], self.values[lo:hi]))


def split_resets(path):
    """Lines of a bench log cut at every reset release after the first.

    Each part holds one release and the lines up to the next one, so the
    reset that ends a part stays with it.
    """
    parts = [[]]
    released = False
    with open(path, errors="replace") as handle:
        for raw in handle:
            fields = raw.split()
            if fields[:1] == ["RST"] and fields[2:3] == ["1"]:
                if released:
                    parts.append([])
                released = True
            parts[-1].append(raw)
    return parts


def read_segments(path, variant):
    """(lines, BenchLog) of every reset segment of a bench log.

    A segment that the next reset cuts short ends in the cycle before that
    reset, unless the log gives its end.
    """
    parts = split_resets(path)
    segments = []
    for number, lines in enumerate(parts):
        log = BenchLog(lines, variant)
        if number < len(parts) - 1 and log.end_cycle is None and log.reset_cycle is not None:
            log.end_cycle = log.reset_cycle - 1
        segments.append((lines, log))
    return segments


class BenchLog:
    """Everything the epoch-loop checks read from bench.log.

    The source is a path or the lines of one reset segment.
    """

    def __init__(self, source, variant):
        self.variant = variant
        _, self.nv, self.na = ref.build_sizes(variant)
        self.nf = self.na
        self.release_tick = None
        self.reset_cycle = None
        self.resets = 0
        self.errors = []
        self.writes = []
        self.results = defaultdict(dict)
        self.reads = []
        self.timed_reads = []
        self.pg = Timeline(0)
        self.beats = defaultdict(dict)
        self.therm = defaultdict(list)
        self.cur = defaultdict(list)
        self.vack = defaultdict(lambda: Timeline(0))
        self.vreq = defaultdict(lambda: Timeline((0, 0)))
        self.pack = defaultdict(lambda: Timeline(0))
        self.preq = defaultdict(lambda: Timeline((0, 0)))
        self.epoch_strobes = []
        self.irq = Timeline(0)
        self.plant_power = {}
        self.pstate_landings = []
        self.end_cycle = None
        self.unparsed = []
        self._parse(source)

    def _parse(self, source):
        if isinstance(source, list):
            self._lines(source)
            return
        with open(source, errors="replace") as handle:
            self._lines(handle)

    def _lines(self, lines):
        for number, raw in enumerate(lines, 1):
            fields = raw.split()
            if not fields:
                continue
            try:
                self._line(fields)
            except (ValueError, IndexError) as err:
                self.unparsed.append(f"line {number}: {raw.strip()} ({err})")

    def _line(self, f):
        kind = f[0]
        if kind == "RST":
            if f[2] == "1":
                self.resets += 1
                self.release_tick = int(f[1])
            elif self.release_tick is not None and self.reset_cycle is None:
                # first reset after the release, in cycles of this segment
                self.reset_cycle = int(f[1]) - self.release_tick
        elif kind == "ERROR":
            self.errors.append(" ".join(f[1:]))
        elif kind == "WR":
            tick = int(f[1])
            self.writes.append({"cycle": tick - self.release_tick,
                                "addr": int(f[2], 16), "data": int(f[3], 16),
                                "strb": int(f[4], 16), "slverr": int(f[6])})
        elif kind == "RES":
            epoch, cycle, name, elem = int(f[1]), int(f[2]), f[3], int(f[4])
            value = int(f[5], 16)
            # epoch 0 has no results, a read there only probes the reset values
            if epoch >= 1:
                self.results[epoch][(name, elem)] = value
            self.reads.append((cycle, name, elem, value))
        elif kind == "RDAT":
            # reads placed in an exact cycle, logged with the cycle of their setup phase
            self.timed_reads.append((int(f[1]), int(f[2], 16), int(f[3], 16)))
        elif kind == "S_PG":
            self.pg.set(int(f[1]), int(f[2], 16))
        elif kind == "S_BEAT":
            self.beats[int(f[1])][int(f[2])] = int(f[3], 16)
        elif kind == "S_THM":
            self.therm[int(f[2])].append((int(f[1]), int(f[3])))
        elif kind == "S_CUR":
            self.cur[int(f[2])].append((int(f[1]), int(f[3])))
        elif kind == "S_VACK":
            self.vack[int(f[2])].set(int(f[1]), int(f[3]))
        elif kind == "S_VREQ":
            self.vreq[int(f[2])].set(int(f[1]), (int(f[3]), int(f[4])))
        elif kind == "S_PACK":
            self.pack[int(f[2])].set(int(f[1]), int(f[3]))
        elif kind == "S_PREQ":
            self.preq[int(f[2])].set(int(f[1]), (int(f[3]), int(f[4])))
        elif kind == "S_PWR":
            self.plant_power[int(f[1])] = float(f[2])
        elif kind == "S_IRQ":
            self.irq.set(int(f[1]), int(f[2]))
        elif kind == "S_EP":
            self.epoch_strobes.append((int(f[1]), int(f[2], 16)))
        elif kind == "S_PS":
            self.pstate_landings.append((int(f[1]), int(f[2], 16), f[3]))
        elif kind == "EPEND":
            self.end_cycle = int(f[1])

    # Port timelines

    def gated(self, core, cycle):
        return (self.pg.at(cycle) >> core) & 1 == 1

    def present_at(self, cycle):
        mask = self.pg.at(cycle)
        return [((mask >> c) & 1) == 0 for c in range(ref.NCORE)]

    def latest(self, samples, cycle, default=0):
        """Latest sample taken before the given cycle."""
        value = default
        for at, code in samples:
            if at < cycle:
                value = code
            else:
                break
        return value

    def epoch_beats(self, epoch):
        """Counts, absent, missing and the out-of-slot list of one epoch."""
        base = epoch * EPOCH
        counts = [[0] * ref.NEVENT for _ in range(ref.NCORE)]
        missing = []
        absent = []
        oos = []
        for cycle in range(base, base + EPOCH):
            for core in self.beats.get(cycle, {}):
                slot = ref.slot_of_cycle(cycle - base)
                if slot is None or slot[0] != core:
                    oos.append((cycle, core))
        for core in range(ref.NCORE):
            for beat in range(4):
                cycle = base + ref.slot_cycle(core, beat)
                if self.gated(core, cycle):
                    absent.append((core, beat))
                    continue
                word = self.beats.get(cycle, {}).get(core)
                if word is None:
                    missing.append((cycle, core, beat))
                    continue
                counts[core][2 * beat] = word & 0xFFFF
                counts[core][2 * beat + 1] = word >> 16
        return counts, absent, missing, oos

    def completed_acks(self, domain):
        """Cycle and code of every regulator handshake that an acknowledge completes.

        An acknowledge that rises at the port in cycle p completes the
        handshake when the request is high in p and still high in p + 2.
        """
        acks = self.vack[domain]
        for cycle, value in zip(acks.cycles[1:], acks.values[1:]):
            if value != 1:
                continue
            req, vcode = self.vreq[domain].at(cycle)
            if req == 1 and self.vreq[domain].at(cycle + 2)[0] == 1:
                yield cycle, vcode

    def voltage_timeline(self, domain, vf_at):
        """Acknowledged voltage index and code of a regulator, by cycle.

        An acknowledge that rises at the port in cycle p while the request
        is high completes the handshake, and the new index is in force from
        p + 3. vf_at(cycle) gives the VF table in force.
        """
        index = Timeline(0)
        code = Timeline(None)
        for cycle, vcode in self.completed_acks(domain):
            table = vf_at(cycle)
            matches = [q for q in range(ref.NPSTATE) if table[q][0] == vcode]
            if not matches:
                continue
            index.set(cycle + 3, matches[0])
            code.set(cycle + 3, vcode)
        return index, code


class RegisterModel:
    """Shadow and active copies with commits at their boundaries."""

    def __init__(self, hdr):
        self.hdr = hdr
        self.by_addr = {}
        for name, reg in hdr.regs.items():
            for i in range(reg["count"]):
                self.by_addr[reg["addr"] + reg["stride"] * i] = (name, i)
        self.active = {name: list(reg["reset"]) for name, reg in hdr.regs.items()}
        self.shadow = {name: list(v) for name, v in self.active.items()}
        self.history = []
        self.boundaries = {"SHORT": [], "LONG": []}

    def klass(self, name):
        return self.hdr.regs[name]["class"]

    def replay(self, writes, horizon):
        """Run the writes and the boundaries up to the horizon cycle."""
        pending = {"EPOCH": False, "SHORT": False, "LONG": False}
        window = {group: ref.Window(self.active[f"WIN_{group}_LEN"][0])
                  for group in ("SHORT", "LONG")}
        self._snapshot(-1)
        events = sorted(writes, key=lambda w: w["cycle"])
        position = 0
        for cycle in range(0, horizon + 1):
            groups = []
            if cycle % EPOCH == 0:
                groups.append("EPOCH")
            for group in ("SHORT", "LONG"):
                if cycle == window[group].next:
                    groups.append(group)
            applied = []
            for group in groups:
                if pending[group]:
                    for name in self.active:
                        if self.klass(name) == group:
                            self.active[name] = list(self.shadow[name])
                    pending[group] = False
                    applied.append(group)
            committed = False
            changed = False
            while position < len(events) and events[position]["cycle"] <= cycle:
                write = events[position]
                position += 1
                if write["slverr"] or write["addr"] not in self.by_addr:
                    continue
                name, index = self.by_addr[write["addr"]]
                if name == "LIM_COMMIT":
                    if write["data"] & 1 and write["strb"] & 1:
                        committed = True
                    continue
                value = self._merge(self.shadow[name][index], write)
                if self.klass(name) in SHADOW_CLASSES:
                    self.shadow[name][index] = value
                else:
                    self.active[name][index] = value
                    self.shadow[name][index] = value
                    changed = True
            # the next boundary uses the length in force after this one
            for group in ("SHORT", "LONG"):
                if cycle == window[group].next:
                    self.boundaries[group].append(cycle)
                    window[group].boundary(self.active[f"WIN_{group}_LEN"][0] & 0xFF)
            # a commit in the cycle that applies a pending group leaves it clear
            if committed:
                for group in pending:
                    if group not in applied:
                        pending[group] = True
            if applied or changed:
                self._snapshot(cycle)
        self.next_boundary = {group: w.next for group, w in window.items()}

    @staticmethod
    def _merge(old, write):
        value = old
        for lane in range(4):
            if write["strb"] >> lane & 1:
                mask = 0xFF << (8 * lane)
                value = (value & ~mask) | (write["data"] & mask)
        return value

    def _snapshot(self, cycle):
        # values loaded at the end of a cycle are in force from the next one
        self.history.append((cycle + 1, {k: list(v) for k, v in self.active.items()}))

    def at(self, cycle):
        """Active registers in force in a cycle."""
        chosen = self.history[0][1]
        for start, snap in self.history:
            if start <= cycle:
                chosen = snap
            else:
                break
        return chosen


def est_cfg(regs):
    weight = [[regs["EST_WEIGHT"][8 * q + e] & 0xFFF for e in range(8)]
              for q in range(16)]
    leak = [[regs["EST_LEAK"][8 * r + c] & 0xFFFF for c in range(8)]
            for r in range(16)]
    cfg = {"weight": weight, "leak": leak,
           "dyn_scale": regs["EST_DYN_SCALE"][0] & 0xFFFF,
           "leak_scale": regs["EST_LEAK_SCALE"][0] & 0xFFFF}
    if "GB_EST_SCALE" in regs:
        cfg["gb_scale"] = [[regs["GB_EST_SCALE"][16 * (level - 1) + q] & 0xFFF
                            for q in range(16)] for level in range(1, ref.GB_LEVELS)]
    return cfg


def cap_cfg(regs):
    return {"limit_mw": [regs["LIM_FAST_MW"][0], regs["LIM_SHORT_MW"][0],
                         regs["LIM_LONG_MW"][0]],
            "limit_en": regs["LIM_ENABLE"][0], "gain": list(regs["CAP_GAIN"]),
            "kp": regs["CAP_KP"][0], "ki": regs["CAP_KI"][0],
            "min_mw": regs["CAP_MIN_MW"][0], "max_mw": regs["CAP_MAX_MW"][0]}


def ct_cfg(regs):
    return {"cur_limit": list(regs["CT_CUR_LIMIT"]),
            "therm_limit": list(regs["CT_THERM_LIMIT"])}


def alloc_cfg(regs):
    return {"manual": regs["ALLOC_MANUAL"][0] & 1,
            "manual_target": [v & 0xF for v in regs["ALLOC_MANUAL_TARGET"]],
            "weight": [v & 0xFF for v in regs["ALLOC_WEIGHT"]],
            "floor_mw": [v & 0xFFFF for v in regs["ALLOC_FLOOR_MW"]],
            "ceil_mw": [v & 0xFFFF for v in regs["ALLOC_CEIL_MW"]],
            "pcoef": [v & 0xFFFF for v in regs["ALLOC_PCOEF"]],
            "vsq": [v & 0xFFFF for v in regs["ALLOC_VSQ"]],
            "vsq_gb": ([[regs["ALLOC_VSQ_GB"][16 * (level - 1) + q] & 0xFFFF
                         for q in range(16)] for level in range(1, ref.GB_LEVELS)]
                       if "ALLOC_VSQ_GB" in regs else None)}


def vf_table(regs):
    return [((w >> 8) & 0xFF, w & 0xFF) for w in regs["DVFS_VF"]]


def gb_step(regs):
    """GB_STEP in force, 0 in a map without the guardband page."""
    return regs["GB_STEP"][0] & 0x1F if "GB_STEP" in regs else 0
