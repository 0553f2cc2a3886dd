"""Voltage-guardband reference model."""

from collections import namedtuple

import warn_ref as wr

NCLUSTER = 16
EPOCH = 1024
COUNT_MAX = 255
CALM_MAX = 15
STAT_MAX = 0xFFFF
PAGE_BASE = 0x1400
PAGE_END = 0x1800
GB_MAX_RAISE = 1 << 12
IRQ_MASK = 0x1FFF
SCALE_ENTRIES = 48

# LOCK bits of the groups that hold the page's writable words
LOCK_EST = 4
LOCK_ALLOC = 5
LOCK_DVFS = 6

# Start-up gap of the DVFS sequencer when DVFS_REQ_GAP is never written
GAP_RESET = 300

SETTINGS = ("GB_CTRL", "GB_PERIOD", "GB_HIGH", "GB_LOW", "GB_CALM", "GB_SEVERE", "GB_MIN", "GB_MAX",
            "GB_STEP")
TABLES = {"GB_EST_SCALE": LOCK_EST, "ALLOC_VSQ_GB": LOCK_ALLOC}
COUNTERS = ("GB_RAISES", "GB_LOWERS")

Config = namedtuple("Config", "enable period high low calm severe min_level max_level")
RESET_CONFIG = Config(0, 16, 4, 0, 4, 0, 0, 0)


def page_registers(variant):
    """Words of the page in one build: address, count, access, implemented bits, reset."""
    ivr = variant == "ivr"
    return {
        "GB_CTRL": (0x1400, 1, "RW", 0x1, 0),
        "GB_PERIOD": (0x1404, 1, "RW", 0xFF, 16),
        "GB_HIGH": (0x1408, 1, "RW", 0xFF, 4),
        "GB_LOW": (0x140C, 1, "RW", 0xFF, 0),
        "GB_CALM": (0x1410, 1, "RW", 0xF, 4),
        "GB_SEVERE": (0x1414, 1, "RW", 0x7, 0),
        "GB_MIN": (0x1418, 1, "RW", 0x3, 0),
        "GB_MAX": (0x141C, 1, "RW", 0x3, 0),
        "GB_STEP": (0x1420, 1, "RW", 0x1F, 0),
        "GB_PERIOD_LEFT": (0x1424, 1, "RO", 0x1FF, 0),
        "GB_SEVERE_FLAGS": (0x1428, 1, "RO", 0xFFFF, 0),
        "GB_LEVELS": (0x142C, 1, "RO", 0xFFFFFFFF, 0),
        "GB_VLEVELS": (0x1430, 4 if ivr else 1, "RO", 0xFFFFFFFF if ivr else 0xFF, 0),
        "GB_COUNT": (0x1440, NCLUSTER, "RO", 0xFF, 0),
        "GB_CALM_COUNT": (0x1480, NCLUSTER, "RO", 0xF, 0),
        "GB_RAISES": (0x14C0, NCLUSTER, "WC", 0xFFFF, 0),
        "GB_LOWERS": (0x1500, NCLUSTER, "WC", 0xFFFF, 0),
        "GB_EST_SCALE": (0x1600, SCALE_ENTRIES, "RW", 0xFFF, 1024),
        "ALLOC_VSQ_GB": (0x1700, SCALE_ENTRIES, "RW", 0xFFFF, 0),
    }


def page_words(variant):
    words = {}
    for name, (base, count, _access, _bits, _reset) in page_registers(variant).items():
        for index in range(count):
            words[base + 4 * index] = (name, index)
    return words


def header_mismatches(registers, variant):
    """Differences between the page of the specification and the register header."""
    return wr.header_mismatches(registers, page_registers(variant))


lane_mask = wr.lane_mask


def decode(values):
    """Unit settings from the register values."""
    return Config(values["GB_CTRL"] & 1, values["GB_PERIOD"] & 0xFF, values["GB_HIGH"] & 0xFF,
                  values["GB_LOW"] & 0xFF, values["GB_CALM"] & 0xF, values["GB_SEVERE"] & 0x7,
                  values["GB_MIN"] & 0x3, values["GB_MAX"] & 0x3)


def boundary_cluster(level, count, calm, severe, raised, period_end, cfg):
    """Decision of one cluster at an enabled boundary from its registers as they stand.

    Gives the new level, count, calm count, severe flag and raised flag before this cycle's
    flags are added, and the raise, lower and max pulses.
    """
    hi = cfg.max_level
    lo = min(cfg.min_level, hi)
    raise_evt = lower_evt = max_evt = False
    lower_rule = False
    if severe or count >= cfg.high:
        target = hi if severe else (level if level >= hi else level + 1)
        max_evt = level >= hi
        new_level = min(max(target, lo), hi)
        raise_evt = new_level > level
        return new_level, 0, 0, 0, 0 if period_end else 1, raise_evt, lower_evt, max_evt
    if period_end:
        if not raised and count <= cfg.low:
            c = min(calm + 1, CALM_MAX)
            if c >= cfg.calm:
                target = max(level - 1, 0)
                calm = 0
                lower_rule = True
            else:
                target = level
                calm = c
        else:
            target = level
            calm = 0
        count = 0
        severe = 0
        raised = 0
    else:
        target = level
    new_level = min(max(target, lo), hi)
    lower_evt = lower_rule and new_level < level
    return new_level, count, calm, severe, raised, raise_evt, lower_evt, max_evt


def level_detail(name, data, want):
    """The clusters whose level differs in a GB_LEVELS read, as text to add to its mismatch."""
    if name != "GB_LEVELS":
        return ""
    wrong = [f"cluster {k} at {data >> 2 * k & 3} against {want >> 2 * k & 3}" for k in range(NCLUSTER)
             if (data ^ want) >> 2 * k & 3]
    return " (" + ", ".join(wrong) + ")"


class GuardbandUnit:
    """Cycle model of lat_guardband and the raise and lower counters of the register block."""

    def __init__(self):
        self.totals = {"boundaries": 0, "enabled boundaries": 0, "raise pulses": 0, "lower pulses": 0,
                       "max pulses": 0, "severe sets": 0, "period ends": 0, "level changes": 0}
        self.reset()

    def reset(self):
        self.level = [0] * NCLUSTER
        self.count = [0] * NCLUSTER
        self.calm = [0] * NCLUSTER
        self.severe = [0] * NCLUSTER
        self.raised = [0] * NCLUSTER
        self.period_left = 0
        self.copy = RESET_CONFIG
        self.raise_evt = [0] * NCLUSTER
        self.lower_evt = [0] * NCLUSTER
        self.max_evt = 0
        self.counters = {name: [0] * NCLUSTER for name in COUNTERS}
        self.ever_raised = False

    def read(self, name, index=0):
        """Value a read returns with its setup phase in the present cycle."""
        if name == "GB_PERIOD_LEFT":
            return self.period_left
        if name == "GB_SEVERE_FLAGS":
            return sum(bit << k for k, bit in enumerate(self.severe))
        if name == "GB_LEVELS":
            return sum(level << (2 * k) for k, level in enumerate(self.level))
        if name == "GB_COUNT":
            return self.count[index]
        if name == "GB_CALM_COUNT":
            return self.calm[index]
        return self.counters[name][index]

    def quiet(self):
        """True when a non-boundary cycle with no crossing or trip changes nothing."""
        return not (any(self.raise_evt) or any(self.lower_evt) or self.max_evt)

    def step(self, boundary, cfg, cross, tripped, severity, clears=()):
        """Advance one cycle.

        cfg is the settings as the register block drives them in this cycle, cross, tripped and
        severity the front end's outputs of this cycle, and clears the counters whose WC write has
        its access phase in this cycle. Gives whether o_max_evt sets IRQ_STATUS.GB_MAX_RAISE at
        the end of the cycle.
        """
        # Counters take this cycle's pulses after a clear
        irq_set = bool(self.max_evt)
        for name, pulses in zip(COUNTERS, (self.raise_evt, self.lower_evt)):
            values = self.counters[name]
            for k in range(NCLUSTER):
                if (name, k) in clears:
                    values[k] = 0
                values[k] = min(STAT_MAX, values[k] + pulses[k])
        self.raise_evt = [0] * NCLUSTER
        self.lower_evt = [0] * NCLUSTER
        self.max_evt = 0

        # Boundary decision on the registers as they stand
        if boundary:
            self.copy = cfg
            self.totals["boundaries"] += 1
            before = list(self.level)
            if not cfg.enable:
                self.level = [cfg.max_level] * NCLUSTER
                self.count = [0] * NCLUSTER
                self.calm = [0] * NCLUSTER
                self.severe = [0] * NCLUSTER
                self.raised = [0] * NCLUSTER
                self.period_left = 0
                self.totals["level changes"] += sum(a != b for a, b in zip(before, self.level))
                self.ever_raised = self.ever_raised or any(self.level)
                return irq_set
            self.totals["enabled boundaries"] += 1
            period = cfg.period if cfg.period else 256
            period_end = self.period_left == 1
            self.totals["period ends"] += period_end
            self.period_left = period if self.period_left <= 1 else self.period_left - 1
            for k in range(NCLUSTER):
                (self.level[k], self.count[k], self.calm[k], self.severe[k], self.raised[k], raise_evt,
                 lower_evt, max_evt) = boundary_cluster(self.level[k], self.count[k], self.calm[k],
                                                         self.severe[k], self.raised[k], period_end, cfg)
                self.raise_evt[k] = int(raise_evt)
                self.lower_evt[k] = int(lower_evt)
                self.max_evt |= int(max_evt)
            self.totals["raise pulses"] += sum(self.raise_evt)
            self.totals["lower pulses"] += sum(self.lower_evt)
            self.totals["max pulses"] += self.max_evt
            self.totals["level changes"] += sum(a != b for a, b in zip(before, self.level))
            self.ever_raised = self.ever_raised or any(self.level)

        # Count this cycle's crossings and severe trips
        copy = self.copy
        if copy.enable and (any(cross) or any(tripped)):
            for k in range(NCLUSTER):
                self.count[k] = min(COUNT_MAX, self.count[k] + cross[k])
                if copy.severe and tripped[k] and severity[k] >= copy.severe and not self.severe[k]:
                    self.severe[k] = 1
                    self.totals["severe sets"] += 1
        return irq_set


class Busy:
    """DVFS busy as the regulator and PLL ports show it, followed as table_check.py does."""

    def __init__(self, nf):
        self.nf = nf
        self.ports = {}
        self.quiet_since = None
        self.release = None

    def port(self, tick, kind, index, req, ack):
        was_high = any(r or a for r, a in self.ports.values())
        self.ports[(kind, index)] = (req, ack)
        high = any(r or a for r, a in self.ports.values())
        if was_high and not high:
            self.quiet_since = tick
        elif high:
            self.quiet_since = None

    def busy(self, tick, cycle, gap):
        """1 busy, 0 idle, None where only the sequencer knows (a P-state command may still wait).

        A request high at a port is an engine in Rise, and an acknowledge seen high two cycles
        later keeps it in Fall. Once every port has been low for the synchronizer, the step to
        Idle and the longest wait of a P-state command for its grant, nothing is busy.
        """
        if cycle <= gap:
            return 1
        if any(r or a for r, a in self.ports.values()):
            return 1
        since = self.quiet_since if self.quiet_since is not None else self.release
        if since is None or since > tick - 2:
            return 1
        if tick < since + self.nf + 8:
            return None
        return 0


class PageModel:
    """The guardband page, IRQ_STATUS.GB_MAX_RAISE and the unit, replayed from the bench log."""

    def __init__(self, variant, registers):
        self.variant = variant
        self.registers = page_registers(variant)
        self.unit = GuardbandUnit()

        # A header without the page is a build of release 1.1, whose page is unmapped
        self.present = any(name in registers for name in self.registers)
        self.words = page_words(variant) if self.present else {}
        self.problems = [f"GB: {text}" for text in header_mismatches(registers, variant)] if self.present else []
        self.addr = {}
        for name in ("LOCK", "DVFS_CTRL", "DVFS_REQ_GAP", "LIM_COMMIT", "IRQ_STATUS", "IRQ_ENABLE"):
            if name not in registers:
                self.problems.append(f"GB: register {name} is not in the header")
                self.addr[name] = None
            else:
                self.addr[name] = registers[name]["addr"]
        self.stats = {"reads compared": 0, "level reads": 0, "reads refused": 0, "writes served": 0,
                      "writes refused": 0, "counter clears": 0, "step writes decided by ports": 0,
                      "step writes left to the sequencer": 0, "step writes in a domain error": 0,
                      "acknowledged-level reads": 0,
                      "acknowledged-level reads not predicted": 0, "irq reads compared": 0,
                      "irq cycles compared": 0, "irq sets": 0, "boundaries read back": 0,
                      "level changes not read back": 0}
        self.step_writes = []
        self.error_ticks = []
        self.irq_sets = set()
        self.levels_read = set()
        self.changed = []
        self.reset()

    def reset(self):
        self.values = {name: self.registers[name][4] for name in SETTINGS}
        self.tables = {name: [self.registers[name][4]] * SCALE_ENTRIES for name in TABLES}
        self.shadows = {name: list(values) for name, values in self.tables.items()}
        self.lock = 0
        self.dvfs_enable = 0
        self.dvfs_ran = False
        self.gap = GAP_RESET
        self.epoch_pending = 0
        self.incoming = []
        self.pending = []
        self.clears = set()
        self.cycle = 0
        self.commit_now = False
        self.unit.reset()
        self.last_boundary = None

    def fail(self, text):
        self.problems.append(f"GB {text}")

    def refusal(self, name, write, prot, setup_in_reset):
        if name is None:
            return "unmapped"
        if setup_in_reset:
            return "no setup phase"
        if not write:
            return None
        access = self.registers[name][2]
        if not prot & 1:
            return "unprivileged"
        if access == "RO":
            return "read-only"
        if name in SETTINGS and self.lock >> LOCK_DVFS & 1:
            return "locked by LOCK.DVFS"
        if name in TABLES and self.lock >> TABLES[name] & 1:
            return "locked"
        if name in TABLES and self.epoch_pending:
            return "epoch group pending"
        if name == "GB_STEP" and self.dvfs_enable:
            return "DVFS enabled"
        return None

    def write(self, tick, cycle, word, data, strb, prot, err, setup_in_reset):
        """Take a completed write of any address. Gives True for a word of the page."""
        if err == 0 and not setup_in_reset:
            self.other_write(tick, word, data, strb)
        if not self.owns(word):
            return False
        name, index = self.words.get(word, (None, 0))
        reason = self.refusal(name, True, prot, setup_in_reset)
        if reason is None and name == "GB_STEP":
            self.step_writes.append((tick, cycle, self.gap, err))
            if err:
                self.stats["writes refused"] += 1
                return True
        if reason is not None:
            self.stats["writes refused"] += 1
            if not err:
                self.fail(f"tick {tick}: write of 0x{data:08x} to 0x{word:04x} was served, expected PSLVERR "
                          f"({reason})")
            return True
        if err:
            self.fail(f"tick {tick}: write of 0x{data:08x} to {name}({index}) answered PSLVERR, expected none")
            return True
        self.stats["writes served"] += 1
        if name in COUNTERS:
            self.clears.add((name, index))
            self.stats["counter clears"] += 1
        elif name in TABLES:
            mask = lane_mask(strb) & self.registers[name][3]
            old = self.shadows[name][index]
            self.shadows[name][index] = (old & ~mask) | (data & mask)
        else:
            self.incoming.append((name, data, strb))
        return True

    def owns(self, word):
        """True for a word of the page in a build whose header holds it."""
        return self.present and PAGE_BASE <= word < PAGE_END

    def other_write(self, tick, word, data, strb):
        """Follow the registers outside the page that the page's rules read."""
        mask = lane_mask(strb)
        if word == self.addr["LOCK"]:
            self.lock |= data & mask & 0x7F
        elif word == self.addr["DVFS_CTRL"] and mask & 1:
            self.dvfs_enable = data & 1
            self.dvfs_ran = self.dvfs_ran or bool(data & 1)
        elif word == self.addr["DVFS_REQ_GAP"]:
            self.gap = (self.gap & ~mask | data & mask) & 0xFFFF
        elif word == self.addr["LIM_COMMIT"] and data & 1 and strb & 1:
            self.commit_now = True

    def read(self, tick, word, data, prot, err, in_reset):
        """Check a read of the page with its setup phase in the present cycle."""
        name, index = self.words.get(word, (None, 0))
        reason = self.refusal(name, False, prot, in_reset)
        if reason is not None:
            self.stats["reads refused"] += 1
            if not err or data:
                self.fail(f"tick {tick}: read of 0x{word:04x} answered PSLVERR {err} with 0x{data:08x}, expected "
                          f"PSLVERR with zero data ({reason})")
            return
        label = f"{name}({index})" if self.registers[name][1] > 1 else name
        if name in SETTINGS:
            want = self.values[name]
        elif name in TABLES:
            want = self.tables[name][index]
        elif name == "GB_VLEVELS":
            self.stats["acknowledged-level reads"] += 1
            if self.dvfs_ran and self.unit.ever_raised:
                self.stats["acknowledged-level reads not predicted"] += 1
                if err:
                    self.fail(f"tick {tick}: read of {label} answered PSLVERR")
                return
            want = 0
        else:
            want = self.unit.read(name, index)
        self.stats["reads compared"] += 1
        if name == "GB_LEVELS":
            self.stats["level reads"] += 1
            if self.last_boundary is not None:
                self.levels_read.add(self.last_boundary)
        if err:
            self.fail(f"tick {tick}: read of {label} answered PSLVERR")
        elif data != want:
            self.fail(f"tick {tick}: {label} set up in tick {tick} (cycle {self.cycle}) reads 0x{data:08x}, "
                      f"expected 0x{want:08x}{level_detail(name, data, want)}")

    def begin_cycle(self, cycle):
        """Apply the writes that completed in the previous cycle."""
        self.cycle = cycle
        for name, data, strb in self.pending:
            mask = lane_mask(strb) & self.registers[name][3]
            self.values[name] = (self.values[name] & ~mask) | (data & mask)
        self.pending = []

    def step(self, tick, cycle, cross, tripped, severity):
        """Run the unit and the commit of the tables over the present cycle."""
        boundary = cycle % EPOCH == 0
        if boundary:
            self.last_boundary = tick
            before = list(self.unit.level)
        irq_set = self.unit.step(boundary, decode(self.values), cross, tripped, severity, self.clears)
        if boundary and self.unit.level != before:
            self.changed.append(tick)
        if irq_set:
            self.irq_sets.add(tick)
            self.stats["irq sets"] += 1
        if boundary and self.epoch_pending:
            self.tables = {name: list(values) for name, values in self.shadows.items()}
            self.epoch_pending = 0
        elif self.commit_now:
            self.epoch_pending = 1
        self.commit_now = False
        self.clears = set()
        self.pending = self.incoming
        self.incoming = []

    def quiet(self):
        return (not self.pending and not self.incoming and not self.clears and not self.commit_now
                and self.unit.quiet())

    def next_boundary(self, tick, cycle):
        return tick + EPOCH - cycle % EPOCH

    def finish(self, events, last_tick):
        """Checks that need the whole log: GB_STEP refusals, IRQ_STATUS.GB_MAX_RAISE and o_irq."""
        self.stats["boundaries read back"] = len(self.levels_read)
        self.stats["level changes not read back"] = sum(tick not in self.levels_read for tick in self.changed)
        if self.step_writes:
            self.check_step_writes(events)
        self.check_irq(events, last_tick)
        return self.problems

    def check_step_writes(self, events):
        """Replay the ports and decide every GB_STEP write that DVFS_CTRL did not refuse."""
        nf = 16 if self.variant == "rail" else 64
        busy = Busy(nf)
        pending = sorted(self.step_writes)
        position = 0
        for tick, kind, fields in events:
            while position < len(pending) and pending[position][0] < tick:
                self.decide_step(busy, *pending[position])
                position += 1
            if kind == "RST" and fields[0] == "1":
                busy.release = tick
            elif kind in ("VREG", "PLL"):
                busy.port(tick, kind, int(fields[0]), int(fields[1]), int(fields[3]))
        for item in pending[position:]:
            self.decide_step(busy, *item)

    def decide_step(self, busy, tick, cycle, gap, err):
        if any(first <= tick <= last for first, last in self.error_ticks):
            self.stats["step writes in a domain error"] += 1
            if not err:
                self.fail(f"tick {tick}: GB_STEP write in cycle {cycle} was served while a domain error flag or "
                          f"the gap after its clear was in force, expected PSLVERR")
            return
        answer = busy.busy(tick, cycle, max(gap, 1))
        if answer is None:
            self.stats["step writes left to the sequencer"] += 1
            return
        self.stats["step writes decided by ports"] += 1
        if answer and not err:
            self.fail(f"tick {tick}: GB_STEP write in cycle {cycle} was served while DVFS was busy, expected PSLVERR")
        elif not answer and err:
            self.fail(f"tick {tick}: GB_STEP write in cycle {cycle} answered PSLVERR with DVFS disabled and idle")

    def check_irq(self, events, last_tick):
        """Replay IRQ_STATUS.GB_MAX_RAISE and compare its reads and, where only it is enabled, o_irq."""
        writes = {}
        reads = {}
        resets = {}
        irqs = {}
        for tick, kind, fields in events:
            if kind == "WR" and int(fields[4]) == 0:
                writes.setdefault(tick, []).append((int(fields[0], 16) & ~3, int(fields[1], 16), int(fields[2], 16)))
            elif kind == "EVR" and (int(fields[0], 16) & ~3) == self.addr["IRQ_STATUS"]:
                reads.setdefault(tick, []).append((int(fields[1], 16), int(fields[2])))
            elif kind == "RST":
                resets[tick] = int(fields[0])
            elif kind == "IRQ":
                irqs[tick] = int(fields[0])
        ticks = sorted(set(writes) | set(reads) | set(resets) | set(irqs) | self.irq_sets
                       | {t + 1 for t in set(writes) | self.irq_sets})
        status = 0
        enable = 0
        in_reset = True
        irq_seen = None
        compared_from = None
        for tick in ticks:
            if tick > last_tick:
                break
            if compared_from is not None:
                self.stats["irq cycles compared"] += tick - compared_from
                compared_from = None
            if tick in resets:
                in_reset = resets[tick] == 0
                status = 0
                enable = 0
            if tick in irqs:
                irq_seen = irqs[tick]
            if in_reset:
                irq_seen = None
                continue

            # o_irq holds its level until the next logged change, as do the status and enable
            if enable == GB_MAX_RAISE and irq_seen is not None:
                want = 1 if status & enable else 0
                compared_from = tick
                if irq_seen != want:
                    self.fail(f"tick {tick}: o_irq {irq_seen} with only GB_MAX_RAISE enabled, expected {want}")

            for data, err in reads.get(tick, []):
                self.stats["irq reads compared"] += 1
                if err:
                    self.fail(f"tick {tick}: IRQ_STATUS read answered PSLVERR")
                elif data & GB_MAX_RAISE != status:
                    self.fail(f"tick {tick}: IRQ_STATUS set up in tick {tick} reads GB_MAX_RAISE "
                              f"{data >> 12 & 1}, expected {status >> 12 & 1}")

            # Edge that ends the cycle: clears, then the set, which wins
            for word, data, strb in writes.get(tick, []):
                mask = lane_mask(strb)
                if word == self.addr["IRQ_STATUS"]:
                    status &= ~(data & mask & GB_MAX_RAISE)
                elif word == self.addr["IRQ_ENABLE"]:
                    enable = (enable & ~(mask & IRQ_MASK)) | (data & mask & IRQ_MASK)
            if tick in self.irq_sets:
                status = GB_MAX_RAISE
        if compared_from is not None:
            self.stats["irq cycles compared"] += last_tick + 1 - compared_from

    def summary(self):
        totals = self.unit.totals
        stats = self.stats
        if not self.present:
            return "guardband: no page in the header, so its words are checked as unmapped with the warning page"
        return (f"guardband: {totals['boundaries']} boundaries ({totals['enabled boundaries']} enabled, "
                f"{totals['period ends']} period ends), {totals['level changes']} level changes, "
                f"{totals['raise pulses']} raise, {totals['lower pulses']} lower and {totals['max pulses']} max "
                f"pulses, {totals['severe sets']} severe flags set; page {stats['reads compared']} reads compared "
                f"({stats['level reads']} of GB_LEVELS, levels of {stats['boundaries read back']} boundaries read "
                f"back, {stats['level changes not read back']} boundaries that changed a level not read back), "
                f"{stats['reads refused']} reads and {stats['writes refused']} writes refused, "
                f"{stats['writes served']} writes served, {stats['counter clears']} counter clears, GB_STEP writes "
                f"{stats['step writes decided by ports']} decided from the ports and "
                f"{stats['step writes left to the sequencer']} left to the sequencer and "
                f"{stats['step writes in a domain error']} in a domain error, "
                f"{stats['acknowledged-level reads']} GB_VLEVELS reads "
                f"({stats['acknowledged-level reads not predicted']} not predicted), {stats['irq sets']} "
                f"GB_MAX_RAISE sets, {stats['irq reads compared']} IRQ_STATUS reads compared, o_irq compared over "
                f"{stats['irq cycles compared']} cycles")
