"""Post script common parts."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import dvfs_ref as dv  # noqa: E402
import lat_ref as ref  # noqa: E402
from run_tests import parse_regs_header  # noqa: E402

SHOW = 25
BEFORE_ALL = -(10**9)


def arguments(description, extra=()):
    """Arguments that the runner gives every script, followed by (flag, options) of its own."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--variant", required=True, choices=["rail", "ivr"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", default="")
    for flag, options in extra:
        parser.add_argument(flag, **options)
    return parser.parse_args()


def bench_log(args):
    """Path of the case's bench log, which must exist."""
    path = Path(args.case_dir) / "bench.log"
    if not path.exists():
        raise SystemExit(f"{path} is missing")
    return path


def verdict(name, failures):
    """Print the closing line and give the exit status."""
    if failures:
        print(f"{name}: FAIL")
        return 1
    print(f"{name}: PASS")
    return 0


def track(initial):
    """Value by cycle that may change in any cycle, before reset release included."""
    line = dv.Track(initial)
    line.cycles[0] = BEFORE_ALL
    return line


def lanes(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def register_line(reg, writes):
    """A direct register by cycle, in force from the cycle after the access phase.

    writes are (access cycle, word address, data, strobe) of the transfers
    that did not answer PSLVERR, in time order.
    """
    line = track(reg["reset"][0])
    for cycle, addr, data, strb in writes:
        if addr == reg["addr"]:
            mask = lanes(strb) & reg["bits"]
            line.set(cycle + 1, (line.values[-1] & ~mask) | (data & mask))
    return line


def clear_cycles(writes, addr, bit):
    """Access cycles of the writes that set one bit of a write-one-to-clear word."""
    return sorted(cycle for cycle, a, data, strb in writes
                  if a == addr and data >> bit & 1 and strb >> (bit // 8) & 1)


def error_word(pll, index):
    return f"DVFS_{'PLL' if pll else 'VREG'}_ERR_{'LO' if index < 32 else 'HI'}"


class Stretch:
    """Ports, transfers and o_irq from one reset release to the next reset."""

    def __init__(self, number, release, stop):
        self.number = number
        self.release = release
        self.end = stop - release
        self.vreq = defaultdict(lambda: track((0, 0)))
        self.preq = defaultdict(lambda: track((0, 0)))
        self.vack = defaultdict(lambda: track(0))
        self.pack = defaultdict(lambda: track(0))
        self.irq = None
        self.writes = []
        self.reads = []


def read_stretches(path):
    """Stretches of a bench log and the text of its MARK lines.

    An acknowledge held through a reset counts from cycle 0, which the reset
    gap covers. Requests and writes count from cycle 0. Reads and o_irq keep
    the cycles before the release.
    """
    lines = []
    marks = []
    end = None
    for number, raw in enumerate(open(path, errors="replace"), 1):
        fields = raw.split()
        if not fields:
            continue
        try:
            if fields[0] == "MARK":
                marks.append(raw.strip())
            elif fields[0] == "END":
                end = int(fields[1])
            elif fields[0] in ("RST", "VREG", "PLL", "WR", "RD", "IRQ"):
                lines.append((int(fields[1]), number, fields))
        except (ValueError, IndexError):
            raise SystemExit(f"bench.log:{number}: cannot parse '{raw.strip()}'")
    if end is None:
        raise SystemExit("bench.log has no END line, the simulation did not finish")
    lines.sort()
    releases = [tick for tick, _, f in lines if f[0] == "RST" and f[2] == "1"]
    falls = [tick for tick, _, f in lines if f[0] == "RST" and f[2] == "0"]
    stretches = []
    for number, release in enumerate(releases):
        later = [tick for tick in falls if tick > release]
        stretches.append(Stretch(number, release, (later[0] - 1) if later else end))
    if not stretches:
        raise SystemExit("bench.log has no reset release")

    for tick, number, f in lines:
        try:
            for seg in stretches:
                cycle = tick - seg.release
                if cycle > seg.end:
                    continue
                if f[0] in ("VREG", "PLL"):
                    req, ack = (seg.vreq, seg.vack) if f[0] == "VREG" else (seg.preq, seg.pack)
                    index = int(f[2])
                    ack[index].set(max(cycle, 0), int(f[5]))
                    if cycle >= 0:
                        req[index].set(cycle, (int(f[3]), int(f[4], 16)))
                elif f[0] == "WR" and int(f[6]) == 0 and cycle >= 0:
                    seg.writes.append((cycle, int(f[2], 16) & ~3, int(f[3], 16), int(f[4], 16)))
                elif f[0] == "RD":
                    # the setup phase is the cycle before the access phase
                    seg.reads.append((cycle - 1, int(f[2], 16) & ~3, int(f[3], 16), int(f[5])))
                elif f[0] == "IRQ":
                    if seg.irq is None:
                        seg.irq = track(0)
                    seg.irq.set(cycle, int(f[2]))
        except (ValueError, IndexError):
            raise SystemExit(f"bench.log:{number}: cannot parse '{' '.join(f)}'")
    return stretches, marks


class PortChecker:
    """Failures, register lines and error clears of a check on the ports of a bench log."""

    def __init__(self, variant):
        self.variant = variant
        self.nf, self.nv, _ = ref.build_sizes(variant)
        _, self.registers = parse_regs_header(variant=variant)
        self.problems = []

    def fail(self, text):
        self.problems.append(text)
        if len(self.problems) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    def verdict(self, name):
        if self.problems:
            print(f"{name}: {len(self.problems)} failures")
        return verdict(name, self.problems)

    def addr(self, name):
        if name not in self.registers:
            raise SystemExit(f"register {name} is not in the header")
        return self.registers[name]["addr"]

    def register(self, seg, name):
        return register_line(self.registers[name], seg.writes)

    def clears(self, seg, pll, index):
        """Access cycles of the writes that raise an engine's error clear."""
        return clear_cycles(seg.writes, self.addr(error_word(pll, index)), index % 32)

    def engines_of(self, seg, prefix=""):
        """Every regulator and PLL handshake of a stretch replayed through its engine."""
        gap = self.register(seg, "DVFS_REQ_GAP")
        timeouts = (self.register(seg, "DVFS_VREG_TIMEOUT"), self.register(seg, "DVFS_PLL_TIMEOUT"))
        out = {}
        for pll, count, req, ack in ((0, self.nv, seg.vreq, seg.vack),
                                     (1, self.nf, seg.preq, seg.pack)):
            for index in range(count):
                engine = dv.Engine(f"{prefix}{'PLL' if pll else 'regulator'} {index}",
                                   dv.seen_ack(ack[index]), dv.request_intervals(req[index]),
                                   self.clears(seg, pll, index), timeouts[pll], gap, seg.end)
                out[(pll, index)] = engine
                for text in engine.problems:
                    self.fail(text)
        return out
