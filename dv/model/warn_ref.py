"""Early droop warning reference model."""

import operator

NCORE = 64
NCLUSTER = 16
NGROUP = 4
AVG_MAX = 256 * 60
COUNT_MAX = 0xFFFF
PAGE_BASE = 0x1000
WARN_TRIP = 1 << 11
NEVER = 1 << 30

# Register page of the warning: address, count, access, implemented bits, reset
REGISTERS = {
    "WARN_CTRL": (0x1000, 1, "RW", 0x1, 0),
    "WARN_SCOPE": (0x1004, 1, "RW", 0x1, 0),
    "WARN_LEVEL": (0x1008, 1, "RW", 0x7, 2),
    "WARN_SHIFT": (0x100C, 1, "RW", 0x73, 0x52),
    "WARN_HOLD": (0x1010, 1, "RW", 0xFFF, 64),
    "WARN_BLANK": (0x1014, 1, "RW", 0xFFF, 256),
    "WARN_WINDOW": (0x1018, 1, "RW", 0xFFF, 128),
    "WARN_THRESH": (0x1040, 16, "RW", 0x3F3F, 0x0408),
    "WARN_TRIPPED": (0x1080, 1, "RO", 0xFFFF, 0),
    "WARN_AVG": (0x10C0, 16, "RO", 0x3FFF3FFF, 0),
    "WARN_COUNT": (0x1100, 16, "WC", 0xFFFF, 0),
    "WARN_HIT": (0x1140, 16, "WC", 0xFFFF, 0),
    "DRP_UNWARNED": (0x1180, 16, "WC", 0xFFFF, 0),
}
COUNTERS = ("WARN_COUNT", "WARN_HIT", "DRP_UNWARNED")

# Every word of the page, by address
WORDS = {}
for _name, (_base, _count, _access, _bits, _reset) in REGISTERS.items():
    for _index in range(_count):
        WORDS[_base + 4 * _index] = (_name, _index)


def header_mismatches(registers, page=None):
    """Differences between a register page (the warning page unless given) and the register header."""
    problems = []
    for name, (base, count, access, bits, reset) in (REGISTERS if page is None else page).items():
        entry = registers.get(name)
        if entry is None:
            problems.append(f"{name} is not in the header")
            continue
        seen = (entry["addr"], entry["count"], entry["access"], entry["bits"], entry["reset"])
        wanted = (base, count, access, bits, [reset] * count)
        if entry["count"] > 1 and entry["stride"] != 4 or seen != wanted:
            problems.append(f"{name}: header {seen}, specification {wanted}")
    return problems


def lane_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def cluster_rates(rates, gated):
    """Rate of every cluster from the 64 core rates and the power-gate mask."""
    return [sum(0 if gated >> c & 1 else rates[c] for c in range(4 * k, 4 * k + 4))
            for k in range(NCLUSTER)]


def slow_shift_effective(fast_shift, slow_shift):
    return max(slow_shift, fast_shift + 1)


def average_next(value, rate, shift):
    return value - (value >> shift) + (rate << (8 - shift))


def flag_next(w, h, d, rise, rearm, blanked, hold):
    """New flag, new hold count and the trip of one enabled cluster, first matching row."""
    if rise == 0:
        return 0, 0, False
    if not w and not blanked and d >= 256 * rise:
        return 1, hold, True
    if not w:
        return 0, 0, False
    if h == 0 and d < 256 * max(1, min(rearm, rise)):
        return 0, 0, False
    if h != 0:
        return 1, h - 1, False
    return 1, 0, False


def stats_next(c, p, trip, cross, window):
    """New window count and credit, and the hit and unwarned pulses of one sample."""
    warned = c != 0
    hit = cross and warned and p
    unwarned = cross and not warned
    c_next = window if trip else (c - 1 if c else 0)
    p_next = 1 if trip else (0 if hit else p)
    return c_next, p_next, bool(hit), bool(unwarned)


def channel_next(level, count, trip, escalate, hold, target, floor, dwell):
    """Sequencer channel update with the warning floor: new level, new dwell count and the row taken."""
    if trip or escalate:
        return max(target, floor), 0, "trip"
    if floor > level:
        return floor, 0, "warn"
    if hold or level <= floor:
        return level, 0, "hold"
    if count + 1 >= max(dwell, 1):
        return level - 1, 0, "step"
    return level, count + 1, "dwell"


class Settings:
    """The warning settings as the register block drives them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {}
        for name, (base, count, access, bits, reset) in REGISTERS.items():
            if access == "RW":
                for index in range(count):
                    self.values[(name, index)] = reset
        self.decode()

    def write(self, word, data, strb):
        name, index = WORDS[word]
        mask = lane_mask(strb) & REGISTERS[name][3]
        old = self.values[(name, index)]
        self.values[(name, index)] = (old & ~mask) | (data & mask)
        self.decode()

    def decode(self):
        v = self.values
        self.enable = v[("WARN_CTRL", 0)] & 1
        self.scope_group = v[("WARN_SCOPE", 0)] & 1
        self.level = v[("WARN_LEVEL", 0)] & 0x7
        self.fast_shift = v[("WARN_SHIFT", 0)] & 0x3
        self.slow_shift = v[("WARN_SHIFT", 0)] >> 4 & 0x7
        self.hold = v[("WARN_HOLD", 0)] & 0xFFF
        self.blank = v[("WARN_BLANK", 0)] & 0xFFF
        self.window = v[("WARN_WINDOW", 0)] & 0xFFF
        self.rise = [v[("WARN_THRESH", k)] & 0x3F for k in range(NCLUSTER)]
        self.rearm = [v[("WARN_THRESH", k)] >> 8 & 0x3F for k in range(NCLUSTER)]

    def floors(self, flags):
        """Warning floor of every group channel from the flags the sequencer sees."""
        if not any(flags):
            return [0] * NGROUP
        result = []
        for g in range(NGROUP):
            high = any(flags[k] for k in range(NCLUSTER) if not self.scope_group or k // 4 == g)
            result.append(self.level if high else 0)
        return result


def refusal(word, write, prot, setup_in_reset, lock_drp):
    """Reason for PSLVERR of a transfer to the page or above it, or None when it is served."""
    if word not in WORDS:
        return "unmapped"
    if setup_in_reset:
        return "no setup phase"
    if not write:
        return None
    access = REGISTERS[WORDS[word][0]][2]
    if not prot & 1:
        return "unprivileged"
    if access == "RO":
        return "read-only"
    if access == "RW" and lock_drp:
        return "locked"
    return None


class WarnUnit:
    """Cycle model of the warning unit and its counters in the register block."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.rate = [0] * NCLUSTER
        self.valid = 0
        self.loaded = 0
        self.fast = [0] * NCLUSTER
        self.slow = [0] * NCLUSTER
        self.fixed = None
        self.levels = None
        self.flag = [0] * NCLUSTER
        self.hold = [0] * NCLUSTER
        self.blank = [0] * NGROUP
        self.level_before = [0] * NGROUP
        self.trip = [0] * NCLUSTER
        self.cross = [0] * NCLUSTER
        self.window = [0] * NCLUSTER
        self.credit = [0] * NCLUSTER
        self.pulses = ([0] * NCLUSTER, [0] * NCLUSTER, [0] * NCLUSTER)
        self.counters = {name: [0] * NCLUSTER for name in COUNTERS}
        self.trips = 0
        self.hits = 0
        self.unwarned = 0

    def read(self, name, index):
        """Value a read returns with its setup phase in the present cycle."""
        if name == "WARN_TRIPPED":
            return sum(bit << k for k, bit in enumerate(self.flag))
        if name == "WARN_AVG":
            return self.fast[index] | self.slow[index] << 16
        return self.counters[name][index]

    def rise_levels(self, cfg):
        """Rise of the averages that trips each cluster with its flag low, or NEVER where none can."""
        key = (cfg.rise, list(cfg.rise), [bool(b) for b in self.blank])
        cached = self.levels
        if cached is None or cached[0] is not key[0] or cached[1] != key[1] or cached[2] != key[2]:
            levels = [256 * rise if rise and not key[2][k // 4] else NEVER for k, rise in enumerate(cfg.rise)]
            self.levels = cached = key + (levels,)
        return cached[3]

    def step(self, rates, cfg, cross, level, clears=()):
        """Advance one cycle.

        rates are the cluster rates of this cycle's sample, cfg the settings in force, cross the
        front end's o_cross and level the sequencer's o_level of this cycle, and clears the
        counters whose WC write has its access phase in this cycle.
        """
        # Statistics stage on the trips and crossings of three cycles ago
        trip = self.trip
        if any(trip) or any(self.cross) or any(self.window):
            trip_evt = list(trip)
            hit_evt = [0] * NCLUSTER
            unwarned_evt = [0] * NCLUSTER
            window = self.window
            credit = self.credit
            crossed = self.cross
            for k in range(NCLUSTER):
                # A cluster with no trip, no crossing and no window open keeps its state
                if not (trip[k] or crossed[k] or window[k]):
                    continue
                window[k], credit[k], hit, unwarned = stats_next(window[k], credit[k], trip[k], crossed[k], cfg.window)
                hit_evt[k] = int(hit)
                unwarned_evt[k] = int(unwarned)
        else:
            trip_evt = hit_evt = unwarned_evt = [0] * NCLUSTER

        # Counters take the pulses of this cycle after a clear
        irq_set = any(self.pulses[0])
        if clears or irq_set or any(self.pulses[1]) or any(self.pulses[2]):
            for name, pulses in zip(COUNTERS, self.pulses):
                for k in range(NCLUSTER):
                    if (name, k) in clears:
                        self.counters[name][k] = 0
                    self.counters[name][k] = min(COUNT_MAX, self.counters[name][k] + pulses[k])
            self.trips += sum(self.pulses[0])
            self.hits += sum(self.pulses[1])
            self.unwarned += sum(self.pulses[2])
        self.pulses = (trip_evt, hit_evt, unwarned_evt)

        # Flags on the averages of W2 and the blanking counts of this cycle
        trip_now = [0] * NCLUSTER
        if cfg.enable:
            # Leave the flags as they are while every flag is low and no rise reaches its code
            if any(self.flag) or any(self.hold) or any(
                    map(operator.ge, map(operator.sub, self.fast, self.slow), self.rise_levels(cfg))):
                flag = self.flag
                hold = self.hold
                blank = self.blank
                fast = self.fast
                slow = self.slow
                for k in range(NCLUSTER):
                    rise = cfg.rise[k]
                    if not rise:
                        flag[k] = 0
                        hold[k] = 0
                    elif not flag[k]:
                        # The first two rows of flag_next, for a cluster whose flag is low
                        if not blank[k // 4] and fast[k] - slow[k] >= 256 * rise:
                            flag[k] = 1
                            hold[k] = cfg.hold
                            trip_now[k] = 1
                        else:
                            flag[k] = 0
                            hold[k] = 0
                    else:
                        flag[k], hold[k], tripped = flag_next(
                            1, hold[k], fast[k] - slow[k], rise, cfg.rearm[k], blank[k // 4] != 0, cfg.hold)
                        trip_now[k] = int(tripped)
        elif any(self.flag) or any(self.hold):
            self.flag = [0] * NCLUSTER
            self.hold = [0] * NCLUSTER
        self.trip = trip_now
        self.cross = list(cross)

        # Blanking after a level decrease
        for g in range(NGROUP):
            if level[g] < self.level_before[g]:
                self.blank[g] = cfg.blank
            elif self.blank[g]:
                self.blank[g] -= 1
        self.level_before = list(level)

        # Averages from the rates of W1
        if self.valid and not self.loaded:
            self.fast = [256 * r for r in self.rate]
            self.slow = list(self.fast)
            self.loaded = 1
        elif self.loaded:
            fast_shift = cfg.fast_shift
            slow_shift = slow_shift_effective(fast_shift, cfg.slow_shift)
            rate = self.rate

            # Averages that the last cycle left unchanged stay so while the rates and shifts do
            fixed = self.fixed
            if not (fixed and fixed[0] is self.fast and fixed[1] is self.slow and fixed[2] == fast_shift
                    and fixed[3] == slow_shift and fixed[4] == rate):
                fast_up = 8 - fast_shift
                slow_up = 8 - slow_shift
                fast = [a - (a >> fast_shift) + (r << fast_up) for a, r in zip(self.fast, rate)]
                slow = [a - (a >> slow_shift) + (r << slow_up) for a, r in zip(self.slow, rate)]
                unchanged = fast == self.fast and slow == self.slow
                self.fast = fast
                self.slow = slow
                self.fixed = (fast, slow, fast_shift, slow_shift, rate) if unchanged else None

        # W1 takes this cycle's sample
        self.rate = list(rates)
        self.valid = 1
        return irq_set

    def quiet(self, rates, cfg):
        """True when, with these rates and settings held, no later cycle changes any state."""
        if not self.loaded or self.rate != list(rates):
            return False
        if any(self.flag) or any(self.hold) or any(self.blank) or any(self.trip) or any(self.cross):
            return False
        if any(self.window) or any(self.level_before) or any(any(p) for p in self.pulses):
            return False
        slow_shift = slow_shift_effective(cfg.fast_shift, cfg.slow_shift)
        for k in range(NCLUSTER):
            if self.fast[k] >> cfg.fast_shift != self.rate[k] << (8 - cfg.fast_shift):
                return False
            if self.slow[k] >> slow_shift != self.rate[k] << (8 - slow_shift):
                return False
            if cfg.enable and cfg.rise[k] and self.fast[k] - self.slow[k] >= 256 * cfg.rise[k]:
                return False
        return True
