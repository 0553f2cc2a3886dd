"""Register table check against a model of the register map."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import post  # noqa: E402
import regs_header  # noqa: E402

EPOCH = 1024
GROUPS = ("epoch", "short", "long")
DRP, CT, LIM, CAP, EST, ALLOC, DVFS = range(7)
ALLOC_DONE = 700
FLOOR_SUM_MAX = 0xFFFFF

# Earliest publish of the allocator: estimate at 292, averager one cycle, capping controller 32, allocator 320
ALLOC_EARLIEST = 292 + 1 + 32 + 320

# Address ranges the model covers completely, every other word inside them is unmapped
COVERED = ((0x004, 0x010), (0x018, 0x038), (0x0AC, 0x0B0), (0x100, 0xBC4), (0xBD0, 0xBE8))

TABLES = ("LIM_FAST_MW", "LIM_SHORT_MW", "LIM_LONG_MW", "LIM_ENABLE", "WIN_SHORT_LEN", "WIN_LONG_LEN",
          "AVG_SHORT_SHIFT", "AVG_LONG_SHIFT", "CAP_KP", "CAP_KI", "CAP_MIN_MW", "CAP_MAX_MW", "CAP_GAIN",
          "EST_WEIGHT", "EST_LEAK", "EST_DYN_SCALE", "EST_LEAK_SCALE", "ALLOC_MANUAL", "ALLOC_WEIGHT",
          "ALLOC_FLOOR_MW", "ALLOC_CEIL_MW", "ALLOC_MANUAL_TARGET", "ALLOC_PCOEF", "ALLOC_VSQ", "DVFS_VF")

# Registers the test reads but never writes, so the model keeps their reset values
READ_ONLY_HERE = ("DVFS_REQ_GAP", "DVFS_VREG_ERR_LO", "DVFS_VREG_ERR_HI", "DVFS_PLL_ERR_LO", "DVFS_PLL_ERR_HI")

# Window values as low and high words, with the window and the value each word reads
WINDOW_WORDS = {"WIN_SHORT_LAST": ("short", "last"), "WIN_SHORT_NEXT": ("short", "next"),
                "WIN_LONG_LAST": ("long", "last"), "WIN_LONG_NEXT": ("long", "next")}

# Minimum counts of a run, so that a run that drove too little fails
MINIMUM = {
    "reads compared": 3000,
    "commits applied": 20,
    "writes refused while pending": 20,
    "writes refused by a lock": 10,
    "unprivileged writes refused": 10,
    "unmapped transfers": 50,
    "target writes refused": 5,
    "transfers set up in reset": 1,
    "transfers in a boundary cycle": 10,
    "manual targets compared": 20,
    "floor sums compared": 5,
    "short commits applied": 10,
    "long commits applied": 2,
    "zero lengths refused": 3,
    "reads with an uncommitted shadow": 200,
    "reads of a committed merge over an uncommitted shadow": 10,
    "reads of a commit after a reset cleared the shadow": 3,
    "window words compared": 100,
    "window reads one or two cycles after their boundary": 2,
    "VF writes accepted": 20,
    "VF entries changed after the sequencer ran": 10,
    "VF writes refused while enabled": 3,
    "request rises checked": 10,
    "VF writes refused in the start-up gap": 3,
    "VF writes in the last gap cycle": 2,
    "VF writes in the first cycle after the gap": 2,
    "busy reads set up in the last gap cycle": 2,
    "busy reads set up in the first cycle after the gap": 2,
    "domain error words compared": 20,
}


class Register:
    def __init__(self, name, base, count, access, klass, bits, reset, lock):
        self.name = name
        self.base = base
        self.count = count
        self.access = access
        self.klass = klass
        self.bits = bits
        self.reset = reset if isinstance(reset, list) else [reset] * count
        self.lock = lock


def register_map(variant):
    """The part of the map that the test drives, from the register tables of the specification."""
    na = 16 if variant == "rail" else 64
    vf = [((0x50 + 8 * q) << 8) | (0x40 + 12 * q) for q in range(16)]
    word = 0xFFFFFFFF
    return [
        Register("LIM_COMMIT", 0x004, 1, "WO", None, 0x1, 0, LIM),
        Register("LIM_PENDING", 0x008, 1, "RO", None, 0x7, 0, None),
        Register("LOCK", 0x00C, 1, "W1S", "direct", 0x7F, 0, None),
        Register("WIN_SHORT_LAST_LO", 0x018, 1, "RO", None, word, 0, None),
        Register("WIN_SHORT_LAST_HI", 0x01C, 1, "RO", None, word, 0, None),
        Register("WIN_SHORT_NEXT_LO", 0x020, 1, "RO", None, word, 0x1000, None),
        Register("WIN_SHORT_NEXT_HI", 0x024, 1, "RO", None, word, 0, None),
        Register("WIN_LONG_LAST_LO", 0x028, 1, "RO", None, word, 0, None),
        Register("WIN_LONG_LAST_HI", 0x02C, 1, "RO", None, word, 0, None),
        Register("WIN_LONG_NEXT_LO", 0x030, 1, "RO", None, word, 0x4000, None),
        Register("WIN_LONG_NEXT_HI", 0x034, 1, "RO", None, word, 0, None),
        Register("ALLOC_FLOOR_SUM_MW", 0x0AC, 1, "RO", None, 0xFFFFF, 0, None),
        Register("LIM_FAST_MW", 0x100, 1, "RW", "epoch", 0xFFFFF, 200000, LIM),
        Register("LIM_SHORT_MW", 0x104, 1, "RW", "short", 0xFFFFF, 180000, LIM),
        Register("LIM_LONG_MW", 0x108, 1, "RW", "long", 0xFFFFF, 160000, LIM),
        Register("LIM_ENABLE", 0x10C, 1, "RW", "epoch", 0x7FFFFF, 0x7, LIM),
        Register("WIN_SHORT_LEN", 0x110, 1, "RW", "short", 0xFF, 4, LIM),
        Register("WIN_LONG_LEN", 0x114, 1, "RW", "long", 0xFF, 16, LIM),
        Register("AVG_SHORT_SHIFT", 0x118, 1, "RW", "short", 0xF, 1, LIM),
        Register("AVG_LONG_SHIFT", 0x11C, 1, "RW", "long", 0xF, 3, LIM),
        Register("CAP_KP", 0x120, 1, "RW", "epoch", 0xFFFF, 0x1400, CAP),
        Register("CAP_KI", 0x124, 1, "RW", "epoch", 0xFFFF, 0x0600, CAP),
        Register("CAP_MIN_MW", 0x128, 1, "RW", "epoch", 0xFFFFF, 0, CAP),
        Register("CAP_MAX_MW", 0x12C, 1, "RW", "epoch", 0xFFFFF, 0xFFFFF, CAP),
        Register("EST_DYN_SCALE", 0x130, 1, "RW", "epoch", 0xFFFF, 0, EST),
        Register("EST_LEAK_SCALE", 0x134, 1, "RW", "epoch", 0xFFFF, 0, EST),
        Register("ALLOC_MANUAL", 0x138, 1, "RW", "epoch", 0x1, 0, ALLOC),
        Register("CAP_GAIN", 0x180, 23, "RW", "epoch", 0xFFFF, 0x0100, CAP),
        Register("EST_WEIGHT", 0x200, 128, "RW", "epoch", 0xFFF, 0, EST),
        Register("EST_LEAK", 0x400, 128, "RW", "epoch", 0xFFFF, 0, EST),
        Register("ALLOC_WEIGHT", 0x600, na, "RW", "epoch", 0xFF, 128, ALLOC),
        Register("ALLOC_FLOOR_MW", 0x700, na, "RW", "epoch", 0xFFFF, 0, ALLOC),
        Register("ALLOC_CEIL_MW", 0x800, na, "RW", "epoch", 0xFFFF, 0xFFFF, ALLOC),
        Register("ALLOC_MANUAL_TARGET", 0x900, na, "RW", "epoch", 0xF, 0, ALLOC),
        Register("ALLOC_TARGET", 0xA00, na, "RO", None, 0xF, 0, None),
        Register("ALLOC_PCOEF", 0xB00, 16, "RW", "epoch", 0xFFFF, 0, ALLOC),
        Register("ALLOC_VSQ", 0xB40, 16, "RW", "epoch", 0xFFFF, 0, ALLOC),
        Register("DVFS_VF", 0xB80, 16, "RW", "direct", 0xFFFF, vf, DVFS),
        Register("DVFS_CTRL", 0xBC0, 1, "RW", "direct", 0x1, 0, DVFS),
        Register("DVFS_REQ_GAP", 0xBD0, 1, "RW", "direct", 0xFFFF, 300, DVFS),
        Register("DVFS_STATUS", 0xBD4, 1, "RO", None, 0x1, 1, None),
        Register("DVFS_VREG_ERR_LO", 0xBD8, 1, "W1C", None, word, 0, None),
        Register("DVFS_VREG_ERR_HI", 0xBDC, 1, "W1C", None, word, 0, None),
        Register("DVFS_PLL_ERR_LO", 0xBE0, 1, "W1C", None, word, 0, None),
        Register("DVFS_PLL_ERR_HI", 0xBE4, 1, "W1C", None, word, 0, None),
    ]


def header_mismatches(registers, variant):
    """Differences between the model's map and the register header."""
    header = regs_header.load(variant).regs
    problems = []
    for reg in registers:
        entry = header.get(reg.name)
        if entry is None:
            problems.append(f"{reg.name} is not in the header")
            continue
        klass = (reg.klass or "none").upper()
        seen = (entry["addr"], entry["count"], entry["access"], entry["class"], entry["bits"], entry["reset"])
        wanted = (reg.base, reg.count, reg.access, klass, reg.bits, reg.reset)
        if entry["stride"] != 4 or seen != wanted:
            problems.append(f"{reg.name}: header {seen}, specification {wanted}")
    return problems


def lane_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class Block:
    """Register block state of one reset segment."""

    def __init__(self, registers, variant):
        self.registers = registers
        self.na = 16 if variant == "rail" else 64
        self.by_addr = {}
        for reg in registers:
            for index in range(reg.count):
                self.by_addr[reg.base + 4 * index] = (reg, index)
        self.addr_of = {reg.name: reg.base for reg in registers}
        self.reset()

    def reset(self):
        # Shadow copies that the reset clears before a commit applied them
        self.cleared = set()
        if hasattr(self, "shadow"):
            self.cleared = {addr for addr, value in self.shadow.items()
                            if self.by_addr[addr][0].klass in GROUPS and value != self.active[addr]}
        self.active = {}
        self.shadow = {}
        for addr, (reg, index) in self.by_addr.items():
            if reg.access == "RW":
                self.active[addr] = reg.reset[index]
                self.shadow[addr] = reg.reset[index]
        self.lock = 0
        self.pending = dict.fromkeys(GROUPS, False)
        self.next_epoch = 0
        self.next_short = self.value("WIN_SHORT_LEN") * EPOCH
        self.next_long = self.value("WIN_LONG_LEN") * EPOCH
        self.last = {"short": 0, "long": 0}
        self.holding = dict.fromkeys(WINDOW_WORDS, 0)
        self.done = -1

        # Shadow copies merged from partial strobes over an uncommitted shadow, before and after a commit
        self.merged = set()
        self.applied = {"merge": set(), "cleared": set()}

        # Allocator results per epoch from the model, None where the run is not in manual mode
        self.targets = {0: [0] * self.na}
        self.floor_sum = {0: 0}
        self.switch = {}

        # First read of each automatic target, keyed by the epoch of its run and the domain
        self.first_read = {}

    def value(self, name, index=0):
        return self.active[self.addr_of[name] + 4 * index]

    def apply(self, group):
        for addr, (reg, _) in self.by_addr.items():
            if reg.klass == group:
                self.active[addr] = self.shadow[addr]
                for kind, marked in (("merge", self.merged), ("cleared", self.cleared)):
                    if addr in marked:
                        self.applied[kind].add(addr)
                    else:
                        self.applied[kind].discard(addr)
        self.merged = {addr for addr in self.merged if self.by_addr[addr][0].klass != group}
        self.cleared = {addr for addr in self.cleared if self.by_addr[addr][0].klass != group}

    def gap(self):
        return max(self.value("DVFS_REQ_GAP"), 1)

    def window(self, name, setup):
        """Value of a window word read with its setup phase in cycle setup, after boundaries up to setup - 1."""
        base = name[:-3]
        window, kind = WINDOW_WORDS[base]
        if name.endswith("_HI"):
            return self.holding[base]
        last = self.last[window]
        if kind == "last":
            value = last
        elif last > 0 and setup - last <= 2:
            value = last
        else:
            value = self.next_short if window == "short" else self.next_long
        self.holding[base] = value >> 32
        return value & 0xFFFFFFFF

    def end_of_cycle(self, cycle, commit=False, stats=None):
        """Boundaries of one cycle, then the commit written in it."""
        was = dict(self.pending)
        hit = {"epoch": cycle == self.next_epoch, "short": cycle == self.next_short,
               "long": cycle == self.next_long}
        for group in GROUPS:
            if hit[group] and was[group]:
                self.apply(group)
                self.pending[group] = False
                if stats is not None:
                    stats["commits applied" if group == "epoch" else f"{group} commits applied"] += 1
                    if group == "epoch" and self.lock & (1 << CAP | 1 << EST | 1 << ALLOC):
                        stats["epoch commits applied with a table group locked"] += 1
        if hit["short"]:
            self.next_short = cycle + self.value("WIN_SHORT_LEN") * EPOCH
            self.last["short"] = cycle
        if hit["long"]:
            self.next_long = cycle + self.value("WIN_LONG_LEN") * EPOCH
            self.last["long"] = cycle
        if hit["epoch"]:
            self.next_epoch = cycle + EPOCH
            self.epoch_begins(cycle // EPOCH)
        if commit:
            for group in GROUPS:
                if not was[group]:
                    self.pending[group] = True
        self.done = cycle

    def epoch_begins(self, epoch):
        """Expected allocator results of the run of this epoch, from the tables in force in it."""
        if epoch == 0:
            return
        if self.value("ALLOC_MANUAL") & 1:
            self.targets[epoch] = [self.value("ALLOC_MANUAL_TARGET", k) for k in range(self.na)]
        else:
            self.targets[epoch] = [None] * self.na
        total = sum(self.value("ALLOC_FLOOR_MW", k) for k in range(self.na))
        self.floor_sum[epoch] = min(total, FLOOR_SUM_MAX)

    def advance(self, last, stats):
        """Run the ends of every boundary cycle up to and including cycle last."""
        if last < self.done:
            raise ValueError(f"time went back from cycle {self.done} to {last}")
        while True:
            boundary = min(self.next_epoch, self.next_short, self.next_long)
            if boundary > last:
                break
            self.end_of_cycle(boundary, stats=stats)
        self.done = max(self.done, last)


class Checker:
    def __init__(self, variant):
        self.variant = variant
        self.registers = register_map(variant)
        self.block = Block(self.registers, variant)
        self.errors = []
        self.stats = {key: 0 for key in MINIMUM}
        self.stats.update({"writes accepted": 0, "partial writes merged over an uncommitted shadow": 0,
                           "automatic targets read again": 0,
                           "reads refused": 0, "commits written in a boundary cycle": 0,
                           "shadow writes in a boundary cycle of their pending group": 0,
                           "epoch commits applied with a table group locked": 0})
        self.accepted = {name: 0 for name in TABLES}
        self.changed_seen = set()
        self.reset_low = None
        self.release = None

        # Regulator and PLL ports from the log, and DVFS_CTRL.ENABLE by the tick it is in force from
        self.nf = 16 if variant == "rail" else 64
        self.port_state = {}
        self.quiet_since = 0
        self.enable_from = [(0, 0)]
        self.ran = False

    def fail(self, tick, text):
        self.errors.append(f"tick {tick}: {text}")

    def covered(self, addr):
        return any(low <= addr < high for low, high in COVERED)

    def in_reset(self, tick):
        return self.release is None or self.release > tick >= self.reset_low

    def cycle_of(self, tick):
        return tick - self.release

    # Results the allocator publishes in the ambiguous range may read as either value
    def result(self, epoch, setup_phase, old, new, key, seen, tick, what):
        field = FLOOR_SUM_MAX if key == "floor" else 0xF
        if seen & ~field:
            self.fail(tick, f"{what} reads 0x{seen:08x} with bits above its field")
            return None
        if setup_phase < ALLOC_EARLIEST or epoch == 0:
            return "old"
        if setup_phase >= ALLOC_DONE:
            return "new"
        if new is None or old is None or seen == old == new:
            return "either"
        switch = self.block.switch.setdefault(epoch, [None, None])
        if seen == new and seen != old:
            if switch[0] is not None and switch[0] >= setup_phase:
                self.fail(tick, f"{what} changed back to the old value at epoch cycle {switch[0]}")
            switch[1] = setup_phase if switch[1] is None else min(switch[1], setup_phase)
            return "new"
        if seen == old and seen != new:
            if switch[1] is not None and switch[1] <= setup_phase:
                self.fail(tick, f"{what} reads the old value after the new one at epoch cycle {switch[1]}")
            switch[0] = setup_phase if switch[0] is None else max(switch[0], setup_phase)
            return "old"
        return "mismatch"

    def check_target(self, tick, setup, index, seen):
        block = self.block
        epoch, phase = divmod(setup, EPOCH)
        old_list = block.targets.get(epoch - 1, [0] * block.na) if epoch > 0 else block.targets[0]
        new_list = block.targets.get(epoch)
        old = old_list[index]
        new = new_list[index] if new_list is not None else None
        what = f"ALLOC_TARGET({index}) set up at epoch {epoch} cycle {phase}"
        verdict = self.result(epoch, phase, old, new, "target", seen, tick, what)
        if verdict is None:
            return
        if verdict == "old":
            expected = old
        elif verdict == "new":
            expected = new
        elif verdict == "either":
            return
        else:
            self.fail(tick, f"{what} reads {seen}, expected {old} or {new}")
            return
        if expected is None:
            # Compare with the first read of the same run, a check of the design against itself
            run = epoch - 1 if verdict == "old" else epoch
            first = block.first_read.get((run, index))
            if first is None:
                block.first_read[(run, index)] = seen
            else:
                self.stats["automatic targets read again"] += 1
                if seen != first:
                    self.fail(tick, f"{what} reads {seen}, but {first} earlier from the run of epoch {run}")
            return
        self.stats["manual targets compared"] += 1
        if seen != expected:
            self.fail(tick, f"{what} reads {seen}, expected {expected}")

    def check_floor_sum(self, tick, setup, seen):
        block = self.block
        epoch, phase = divmod(setup, EPOCH)
        old = block.floor_sum.get(epoch - 1, 0) if epoch > 0 else 0
        new = block.floor_sum.get(epoch)
        what = f"ALLOC_FLOOR_SUM_MW set up at epoch {epoch} cycle {phase}"
        verdict = self.result(epoch, phase, old, new, "floor", seen, tick, what)
        if verdict in ("old", "new"):
            expected = old if verdict == "old" else new
            self.stats["floor sums compared"] += 1
            if seen != expected:
                self.fail(tick, f"{what} reads {seen}, expected {expected}")
        elif verdict == "mismatch":
            self.fail(tick, f"{what} reads {seen}, expected {old} or {new}")

    def read(self, tick, addr, data, err):
        setup_tick = tick - 1
        word = addr & ~3
        if not self.covered(word):
            self.fail(tick, f"read of 0x{addr:03x} is outside the modelled map")
            return
        mapped = word in self.block.by_addr
        if self.in_reset(setup_tick) or not mapped:
            self.stats["transfers set up in reset" if self.in_reset(setup_tick) else "unmapped transfers"] += 1
            self.stats["reads refused"] += 1
            if not err or data != 0:
                self.fail(tick, f"read of 0x{addr:03x} answers PSLVERR {err} with 0x{data:08x}, "
                                f"expected PSLVERR 1 with zero data")
            return
        setup = self.cycle_of(setup_tick)
        block = self.block
        block.advance(setup - 1, self.stats)
        reg, index = block.by_addr[word]
        name = f"{reg.name}({index})" if reg.count > 1 else reg.name
        if err:
            self.fail(tick, f"read of {name} answers PSLVERR")
            return
        self.stats["reads compared"] += 1
        if reg.name == "ALLOC_TARGET":
            self.check_target(tick, setup, index, data)
            return
        if reg.name == "ALLOC_FLOOR_SUM_MW":
            self.check_floor_sum(tick, setup, data)
            return
        if reg.name == "LIM_PENDING":
            expected = sum(1 << bit for bit, group in enumerate(GROUPS) if block.pending[group])
        elif reg.name == "LOCK":
            expected = block.lock
        elif reg.access == "WO":
            expected = 0
        elif reg.name[:-3] in WINDOW_WORDS:
            expected = block.window(reg.name, setup)
            self.stats["window words compared"] += 1
            window = WINDOW_WORDS[reg.name[:-3]][0]
            if reg.name.endswith("NEXT_LO") and block.last[window] > 0 and setup - block.last[window] <= 2:
                self.stats["window reads one or two cycles after their boundary"] += 1
        elif reg.name == "DVFS_STATUS":
            expected = self.busy(setup_tick)
            if expected is None:
                self.stats["busy reads left to the sequencer"] = self.stats.get("busy reads left to the sequencer", 0) + 1
                expected = data
            elif setup > block.gap():
                key = f"busy reads after the gap reading {expected}"
                self.stats[key] = self.stats.get(key, 0) + 1
            if setup == block.gap():
                self.stats["busy reads set up in the last gap cycle"] += 1
            elif setup == block.gap() + 1:
                self.stats["busy reads set up in the first cycle after the gap"] += 1
        elif reg.access == "W1C":
            expected = 0
            self.stats["domain error words compared"] += 1
        else:
            expected = block.active[word]
            if expected != reg.reset[index]:
                self.changed_seen.add(word)
            if reg.klass in GROUPS and block.shadow[word] != expected:
                self.stats["reads with an uncommitted shadow"] += 1
            for kind, key in (("merge", "reads of a committed merge over an uncommitted shadow"),
                              ("cleared", "reads of a commit after a reset cleared the shadow")):
                if word in block.applied[kind]:
                    block.applied[kind].discard(word)
                    self.stats[key] += 1
        if data != expected:
            self.fail(tick, f"{name} set up in cycle {setup} reads 0x{data:08x}, expected 0x{expected:08x}")

    def write(self, tick, addr, data, strb, prot, err):
        setup_tick = tick - 1
        word = addr & ~3
        if not self.covered(word):
            self.fail(tick, f"write to 0x{addr:03x} is outside the modelled map")
            return
        block = self.block
        mapped = word in block.by_addr
        if self.in_reset(setup_tick) or not mapped:
            self.stats["transfers set up in reset" if self.in_reset(setup_tick) else "unmapped transfers"] += 1
            if not err:
                self.fail(tick, f"write to 0x{addr:03x} was served, expected PSLVERR")
            return
        cycle = self.cycle_of(tick)
        block.advance(cycle - 1, self.stats)
        reg, index = block.by_addr[word]
        name = f"{reg.name}({index})" if reg.count > 1 else reg.name
        boundary = cycle in (block.next_epoch, block.next_short, block.next_long)
        if boundary:
            self.stats["transfers in a boundary cycle"] += 1
            if reg.name == "LIM_COMMIT":
                self.stats["commits written in a boundary cycle"] += 1
            elif reg.klass in GROUPS and block.pending[reg.klass]:
                self.stats["shadow writes in a boundary cycle of their pending group"] += 1
        mask = lane_mask(strb) & reg.bits
        old = block.shadow.get(word, 0)
        merged = (old & ~mask) | (data & mask)
        reason = None
        if not prot & 1:
            reason = "unprivileged writes refused"
        elif reg.access == "RO":
            reason = "target writes refused" if reg.name == "ALLOC_TARGET" else "read-only writes refused"
        elif reg.lock is not None and block.lock >> reg.lock & 1:
            reason = "writes refused by a lock"
        elif reg.klass in GROUPS and block.pending[reg.klass]:
            reason = "writes refused while pending"
        elif reg.name in ("WIN_SHORT_LEN", "WIN_LONG_LEN") and merged == 0:
            reason = "zero lengths refused"
        elif reg.name in READ_ONLY_HERE:
            self.fail(tick, f"write to {name}: the test never writes it and the model keeps its reset value")
            return
        elif reg.name == "DVFS_VF" and block.value("DVFS_CTRL") & 1:
            reason = "VF writes refused while enabled"
        elif reg.name == "DVFS_VF" and cycle <= block.gap():
            reason = "VF writes refused in the start-up gap"
        elif reg.name == "DVFS_VF" and self.busy(tick) == 1:
            reason = "VF writes refused during a handshake"
        elif reg.name == "DVFS_VF" and self.busy(tick) is None and err:
            # Only the sequencer knows whether a P-state command still waits, so the answer decides
            reason = "VF writes refused while settling, as the design answered"
        if reg.name == "DVFS_VF" and prot & 1 and not block.lock >> DVFS & 1:
            if cycle == block.gap():
                self.stats["VF writes in the last gap cycle"] += 1
            elif cycle == block.gap() + 1:
                self.stats["VF writes in the first cycle after the gap"] += 1
        if reason is not None:
            self.stats[reason] = self.stats.get(reason, 0) + 1
            if not err:
                self.fail(tick, f"write of 0x{data:08x} strobes {strb:04b} to {name} in cycle {cycle} was served, "
                                f"expected PSLVERR ({reason})")
            block.end_of_cycle(cycle, stats=self.stats)
            return
        if err:
            self.fail(tick, f"write of 0x{data:08x} strobes {strb:04b} to {name} in cycle {cycle} "
                            f"answers PSLVERR, expected none")
            block.end_of_cycle(cycle, stats=self.stats)
            return
        self.stats["writes accepted"] += 1
        if reg.name == "DVFS_VF":
            self.stats["VF writes accepted"] += 1
            if self.ran and merged != block.active[word]:
                self.stats["VF entries changed after the sequencer ran"] += 1
            if self.busy(tick) is None:
                self.stats["VF writes taken while settling, as the design answered"] = \
                    self.stats.get("VF writes taken while settling, as the design answered", 0) + 1
        if reg.name == "DVFS_CTRL":
            self.enable_from.append((tick + 1, merged & 1))
            self.ran = self.ran or bool(merged & 1)
        if reg.name in self.accepted:
            self.accepted[reg.name] += 1
        commit = reg.name == "LIM_COMMIT" and data & 1 and strb & 1
        block.end_of_cycle(cycle, commit=commit, stats=self.stats)
        if reg.name == "LOCK":
            block.lock |= data & mask
        elif reg.access == "RW":
            if reg.klass in GROUPS:
                self.mark_merge(block, reg, word, data, mask, merged)
            block.shadow[word] = merged
            if reg.klass == "direct":
                block.active[word] = merged

    def mark_merge(self, block, reg, word, data, mask, merged):
        """Follow a shadow value that only a merge into the shadow copy, not the active copy, gives."""
        block.cleared.discard(word)
        over_active = (block.active[word] & ~mask) | (data & mask)
        if mask and mask != reg.bits and merged != over_active:
            block.merged.add(word)
            self.stats["partial writes merged over an uncommitted shadow"] += 1
        elif mask == reg.bits:
            block.merged.discard(word)

    def enabled(self, tick):
        return [value for start, value in self.enable_from if start <= tick][-1]

    def port(self, tick, words):
        """Follow every request and acknowledge, and check that a request rises only after a cycle with enable set."""
        key = (words[0], int(words[2]))
        req, ack = int(words[3]), int(words[5])
        was_req, _ = self.port_state.get(key, (0, 0))
        if self.release is not None and req and not was_req:
            self.stats["request rises checked"] += 1
            if not self.enabled(tick - 1):
                self.fail(tick, f"{words[0]} {words[2]} raises its request with DVFS_CTRL.ENABLE 0 in the cycle before")
        was_high = any(req or ack for req, ack in self.port_state.values())
        self.port_state[key] = (req, ack)
        high = any(req or ack for req, ack in self.port_state.values())
        if was_high and not high:
            self.quiet_since = tick
        elif high:
            self.quiet_since = None

    def busy(self, tick):
        """Sequencer busy in a cycle: 1, 0, or None where only the sequencer knows.

        A request high at the port is an engine in Rise, and an acknowledge high two cycles before is
        seen high, so the engine is still in Fall. Once every port has been low for the synchronizer,
        the step to Idle and the longest wait of a P-state command for its grant, nothing is busy.
        """
        if self.cycle_of(tick) <= self.block.gap():
            return 1
        if self.quiet_since is None or self.quiet_since > tick - 2:
            return 1
        if tick < self.quiet_since + self.nf + 8:
            return None
        return 0

    def run(self, log):
        last = 0
        ended = False
        for number, line in enumerate(log.read_text().splitlines(), 1):
            words = line.split()
            if not words or words[0] not in ("RST", "WR", "RD", "END", "ABORT", "VREG", "PLL"):
                continue
            try:
                tick = int(words[1])
                if tick < last:
                    raise ValueError("tick goes back")
                last = tick
                if words[0] == "RST":
                    if words[2] == "0":
                        # Apply the boundaries before the reset, so that only uncommitted shadows count as cleared
                        if self.release is not None and tick > self.release:
                            self.block.advance(self.cycle_of(tick) - 1, self.stats)
                        self.reset_low = tick
                        self.block.reset()
                        self.enable_from.append((tick, 0))
                        self.ran = False
                    else:
                        self.release = tick
                elif words[0] == "WR":
                    addr, data, strb = int(words[2], 16), int(words[3], 16), int(words[4], 16)
                    self.write(tick, addr, data, strb, int(words[5]), int(words[6]))
                elif words[0] == "RD":
                    self.read(tick, int(words[2], 16), int(words[3], 16), int(words[5]))
                elif words[0] in ("VREG", "PLL"):
                    self.port(tick, words)
                elif words[0] == "ABORT":
                    self.fail(tick, "a transfer was dropped by reset, which the test never plans")
                else:
                    ended = True
            except (IndexError, ValueError) as err:
                self.fail(0, f"bench.log line {number} cannot be read ({err}): {line}")
        if not ended:
            self.fail(last, "bench.log has no END line")

    def coverage(self):
        """Stimulus that every run must reach."""
        for key, least in MINIMUM.items():
            if self.stats[key] < least:
                self.errors.append(f"stimulus: {key} {self.stats[key]}, at least {least} needed")
        for name, count in self.accepted.items():
            if count < 5:
                self.errors.append(f"stimulus: {count} writes to {name} accepted, at least 5 needed")
        unseen = [f"0x{addr:03x}" for addr, (reg, _) in self.block.by_addr.items()
                  if reg.name in TABLES and addr not in self.changed_seen]
        if unseen:
            self.errors.append(f"stimulus: {len(unseen)} table elements never read with a committed value "
                               f"other than reset, first {unseen[:8]}")


def main():
    args = post.arguments(__doc__)

    checker = Checker(args.variant)
    print(f"{args.test}: checking the model's map of {len(checker.block.by_addr)} words against the header")
    checker.errors += header_mismatches(checker.registers, args.variant)
    log = Path(args.case_dir) / "bench.log"
    if not log.exists():
        print(f"{log} is missing")
        return 1
    print(f"{args.test}: replaying {log}")
    checker.run(log)
    checker.coverage()
    for key, count in checker.stats.items():
        print(f"  {key}: {count}")
    print(f"  table elements read with a committed non-reset value: {len(checker.changed_seen)}")
    for error in checker.errors[:30]:
        print(f"ERROR {error}")
    if checker.errors:
        print(f"{args.test}: {len(checker.errors)} errors")
        return 1
    print(f"{args.test}: every read matches the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
