#!/usr/bin/env python3
"""Stimulus programs of the directed estimator, averager and capping tests (pre script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_program as ep  # noqa: E402
import lat_ref as ref  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
MW_MAX = (1 << 20) - 1

# Late commands run after the result reads of the ivr build (14 + 64 reads of 3 cycles from 700)
LATE_CYCLE = 960


def probe(prog):
    """Read the result and status words in epoch 0, as the epoch checks require."""
    resume = prog.cursor
    prog.at(EPOCH - 24)
    prog.add("PROBE")
    prog.at(resume)


def commit_by_boundary(prog, epoch):
    """Fail the program when its setup commit does not complete before a boundary."""
    if prog.cursor >= epoch * EPOCH:
        raise SystemExit(f"spec_ep_program: setup runs to cycle {prog.cursor}, past the "
                         f"boundary of epoch {epoch}")


def counts(prog, table):
    """Replace the bench cores' counts from the next epoch cycle 8 on.

    table maps (core, event) to a count, and every other count is 0.
    """
    prog.add("COUNT -1 -1 0")
    for (core, event), value in sorted(table.items()):
        prog.add(f"COUNT {core} {event} {value}")


def gate(prog, present):
    """Gate every core that is not in the present list."""
    for core in range(ref.NCORE):
        prog.add(f"GATE {core} {0 if core in present else 1}")


# Capping controller with no limit enabled


def prog_cap_no_limit(prog):
    """LIM_ENABLE 0 under changing gains, clamps and fast limit, then enabled again."""
    ep.setup_tables(prog)
    prog.activity(-1, 700)
    plan = {
        2: {"LIM_ENABLE": 0},
        5: {"CAP_KP": 0, "CAP_KI": 0},
        7: {"CAP_KI": 1},
        9: {"CAP_KI": 0x10, "CAP_MAX_MW": 100000},
        11: {"LIM_FAST_MW": 50000, "CAP_KP": 0x0800},
        13: {"CAP_MIN_MW": 60000},
        15: {"CAP_MIN_MW": 0, "CAP_MAX_MW": MW_MAX, "LIM_FAST_MW": 200000,
             "CAP_KP": 0x1400, "CAP_KI": 0x0600, "LIM_ENABLE": 0x7},
    }

    def hook(p, epoch):
        writes = plan.get(epoch)
        if not writes:
            return
        p.at(epoch * EPOCH + ep.HOOK_CYCLE)
        for name, value in writes.items():
            p.write(name, value)
        p.commit()
        p.activity(-1, p.rng.randrange(300, 1001))

    ep.run_epochs(prog, 1, 18, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"no_limit_epochs": 10}


# Capping controller with two or more equal headrooms

TIE_PHASES = [
    # (kind, settings of the epoch group, rail limits, expected binding index)
    ("positive", {"LIM_ENABLE": (1 << 0) | (1 << 4) | (1 << 5)},
     {1: 1500, 2: 1500}, 4),
    ("negative", {"LIM_ENABLE": (1 << 0) | (1 << 4) | (1 << 5)},
     {1: 500, 2: 500}, 4),
    ("scaled", {"LIM_ENABLE": (1 << 4) | (1 << 6), "CAP_GAIN": {4: 0x200}},
     {1: 500, 3: 1000}, 4),
    ("zero", {"LIM_ENABLE": (1 << 3) | (1 << 7) | (1 << 22), "CAP_GAIN": {4: 0x100, 7: 0, 22: 0}},
     {0: 1000, 1: 0xFFF, 2: 0xFFF, 3: 0xFFF}, 3),
    ("top", {"LIM_ENABLE": (1 << 0) | (1 << 1), "CAP_GAIN": {0: 0xFFFF, 1: 0xFFFF},
             "LIM_FAST_MW": MW_MAX}, {}, 0),
    ("single_top", {"LIM_ENABLE": 1 << 1}, {}, 1),
    ("bottom", {"LIM_ENABLE": (1 << 0) | (1 << 1), "LIM_FAST_MW": 0, "LIM_SHORT_MW": 0,
                "EST_DYN_SCALE": 0xFFFF}, {}, 0),
]
TIE_SAMPLES = [1000, 1000, 1000, 2000]


def prog_cap_tie(prog):
    """Equal scaled headrooms at positive, negative, zero and both saturated values."""
    # every rail current and both power windows are known, the estimator reads 0 until the last phase
    setup = {"WIN_SHORT_LEN": 1, "LIM_SHORT_MW": MW_MAX}
    for q in range(ref.NPSTATE):
        prog.write("EST_WEIGHT", 4095, 8 * q)
    for name, value in setup.items():
        prog.write(name, value)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    for rail, value in enumerate(TIE_SAMPLES):
        prog.add(f"CUR {rail} {value}")
    prog.activity(-1, 500)
    phases = {}
    epoch = 4
    for kind, settings, rails, bind in TIE_PHASES:
        phases[epoch] = (kind, settings, rails, bind)
        epoch += 2
    last = epoch + 1

    def hook(p, epoch):
        if epoch not in phases:
            return
        kind, settings, rails, _ = phases[epoch]
        p.at(epoch * EPOCH + ep.HOOK_CYCLE)
        # the epoch group in force keeps what earlier phases set unless named again
        for name, value in settings.items():
            if isinstance(value, dict):
                for index, element in value.items():
                    p.write(name, element, index)
            else:
                p.write(name, value)
        p.commit()
        for rail, limit in rails.items():
            p.write("CT_CUR_LIMIT", limit, rail)

    ep.run_epochs(prog, 1, last, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"tie_phases": {str(e + 1): [k, b] for e, (k, _, _, b) in phases.items()}}


# Capping controller worked example

CAP_EXAMPLE_EPOCH = 3


def prog_cap_example(prog):
    """The capping controller's worked example run through the block.

    All 64 cores count 1520 of event 0 at weight 1000, so with dyn_scale
    0x8000 the epoch power is 64 * 1520 * 1000 >> 9 = 190000 mW. A grant
    range of 150000 to 150000 leaves I at 150000 * 4096, and the example's
    range and gains are committed for the run of CAP_EXAMPLE_EPOCH.
    """
    floors = [1250] * 16 if prog.variant == "rail" else [20000] + [0] * 63
    setup = {"EST_DYN_SCALE": 0x8000, "EST_LEAK_SCALE": 0, "LIM_ENABLE": 0x1,
             "CAP_KP": 0x0800, "CAP_KI": 0x0400, "CAP_MIN_MW": 150000,
             "CAP_MAX_MW": 150000}
    for q in range(ref.NPSTATE):
        prog.write("EST_WEIGHT", 1000, 8 * q)
    for k, floor in enumerate(floors):
        prog.write("ALLOC_FLOOR_MW", floor, k)
    for name, value in setup.items():
        prog.write(name, value)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    counts(prog, {(core, 0): 1520 for core in range(ref.NCORE)})

    def hook(p, epoch):
        if epoch == CAP_EXAMPLE_EPOCH - 1:
            p.at(epoch * EPOCH + ep.HOOK_CYCLE + 100)
            p.write("CAP_MIN_MW", 0)
            p.write("CAP_MAX_MW", MW_MAX)
            p.commit()

    ep.run_epochs(prog, 1, CAP_EXAMPLE_EPOCH + 4, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"cap_example_epoch": CAP_EXAMPLE_EPOCH}


# Estimator worked example

EST_RAISE_EPOCH = 4
EST_CHANGE_CYCLE = 256


def prog_est_example(prog):
    """The estimator's worked examples run through the block.

    Core 0 counts 1000 of event 0 and every other count is 0. Its regulator
    holds index 2 and is raised to index 5 by manual targets, with the
    acknowledge placed at the port three cycles before epoch cycle 256 of the
    counted epoch, so n_old is 256. Every leakage entry is 1000, so each
    present core leaks 1000 whatever its voltage and thermal code.
    """
    setup = {"EST_DYN_SCALE": 0x8000, "EST_LEAK_SCALE": 0x0400, "ALLOC_MANUAL": 1}
    prog.write("EST_WEIGHT", 100, 8 * 2)
    prog.write("EST_WEIGHT", 300, 8 * 5)
    for index in range(128):
        prog.write("EST_LEAK", 1000, index)
    for k in range(prog.na):
        prog.write("ALLOC_MANUAL_TARGET", 2, k)
    for name, value in setup.items():
        prog.write(name, value)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    counts(prog, {(0, 0): 1000})
    prog.write("DVFS_CTRL", 1)

    def hook(p, epoch):
        if epoch == EST_RAISE_EPOCH - 1:
            p.at(epoch * EPOCH + ep.HOOK_CYCLE)
            for k in range(p.na):
                p.write("ALLOC_MANUAL_TARGET", 5, k)
            p.commit()
        if epoch == EST_RAISE_EPOCH:
            # the acknowledge is seen two cycles after the port and takes effect one later
            p.at(epoch * EPOCH + 600)
            p.add(f"VACKAT 0 {EST_CHANGE_CYCLE - 3}")

    ep.run_epochs(prog, 1, EST_RAISE_EPOCH + 4, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"est_example_epoch": EST_RAISE_EPOCH + 2,
                         "est_change_cycle": EST_CHANGE_CYCLE}


# Estimator leakage example and interpolation

# Each step is (hook epoch, writes, thermal code or None, first epoch it holds, last epoch)
LEAK_CORNER = {8 * 3 + 1: 1000, 8 * 4 + 1: 2000, 8 * 3 + 2: 3000, 8 * 4 + 2: 6000}


def leak_core(table, vcode, therm):
    """One core's leakage, written out from the specification's formula."""
    i, fv, j, ft = vcode >> 4, vcode & 0xF, therm >> 7, therm & 0x7F
    i1, j1 = min(i + 1, 15), min(j + 1, 7)
    return (table[8 * i + j] * (16 - fv) * (128 - ft) + table[8 * i1 + j] * fv * (128 - ft)
            + table[8 * i + j1] * (16 - fv) * ft + table[8 * i1 + j1] * fv * ft) >> 11


def prog_est_leak_example(prog):
    """The leakage example at v 0x38 and t 0x0C0, then the same cores at other codes.

    The dynamic scale is 0 and the sequencer stays disabled, so every core
    reports vf[0].vcode and the epoch power is the leakage alone. Entry 0 of
    the VF table carries the voltage code, written after the start-up gap.
    """
    leak_scale = 0x0400
    # every cluster takes its first thermal sample after this
    prog.add("THERM -1 192")
    for index in range(128):
        prog.write("EST_LEAK", 1000, index)
    prog.write("EST_LEAK_SCALE", leak_scale)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    prog.at(600)
    prog.write("DVFS_VF", (0x38 << 8) | 0x40, 0)
    table = [1000] * 128
    steps = [(None, 0x38, 192, 1, 2)]
    corner = dict(table=list(table))
    for index, value in LEAK_CORNER.items():
        corner["table"][index] = value

    def hook(p, epoch):
        p.at(epoch * EPOCH + ep.HOOK_CYCLE)
        if epoch == 2:
            for index, value in LEAK_CORNER.items():
                p.write("EST_LEAK", value, index)
            p.commit()
        if epoch == 3:
            p.add("THERM -1 224")
        if epoch == 6:
            p.write("DVFS_VF", (0x3C << 8) | 0x40, 0)

    # the thermal code moved in epoch 3 is sampled by every cluster before epoch 5
    steps += [(corner["table"], 0x38, 192, 3, 3), (corner["table"], 0x38, 224, 5, 6),
              (corner["table"], 0x3C, 224, 7, 8)]
    expected = {}
    for step_table, vcode, therm, first, last in steps:
        per_core = leak_core(step_table or table, vcode, therm)
        for epoch in range(first, last + 1):
            expected[str(epoch)] = {"leak": (ref.NCORE * per_core * leak_scale) >> 16,
                                    "vcode": vcode, "therm": therm}
    ep.run_epochs(prog, 1, 9, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"est_leak_expected": expected}


# Estimator saturation

# Weights 2048 for event 0, 1 for event 1 and 4095 for the others at every voltage index,
# dyn_scale 0x8000, so dyn_mw = (2048 * S0 + S1 + 4095 * S2..7) >> 9 over present cores.
# Every leakage entry is 0x8000 with leak_scale 0x8000, so each present core adds 16384 mW.
SAT_WEIGHT = [2048, 1] + [4095] * 6
SAT_LEAK = 0x8000
HALF = list(range(32))


def spread(total, cores):
    """Counts of event 0 over some cores that add up to a total."""
    each, extra = divmod(total, len(cores))
    return {(core, 0): each + (1 if n < extra else 0) for n, core in enumerate(cores)}


def sat_plan():
    """(present cores, counts, dyn, leak, total) of each planned epoch, by the specification's rules."""
    plan = [
        (list(range(64)), {}),
        (list(range(63)), {}),
        (HALF, spread(262144, HALF)),
        (HALF, spread(131072, HALF)),
        (HALF, {**spread(131071, HALF), (0, 1): 1536}),
        (HALF, {**spread(262143, HALF), (0, 1): 1536}),
        (HALF, {**spread(262144, HALF), (0, 1): 512}),
        (list(range(64)), {(c, e): 65535 for c in range(64) for e in range(8)}),
        ([], {}),
        (list(range(48)), {(c, 2): 1000 for c in range(48)}),
    ]
    out = []
    for present, table in plan:
        acc = sum(SAT_WEIGHT[e] * v for (c, e), v in table.items() if c in present)
        dyn_raw = (acc * 0x8000) >> 24
        leak_raw = (len(present) * ((SAT_LEAK * 2048) >> 11) * 0x8000) >> 16
        dyn = min(dyn_raw, MW_MAX)
        leak = min(leak_raw, MW_MAX)
        out.append({"present": present, "counts": table, "dyn": dyn, "leak": leak,
                    "total": min(dyn + leak, MW_MAX), "dyn_raw": dyn_raw,
                    "leak_raw": leak_raw, "total_raw": dyn + leak})
    return out


SAT_FIRST_EPOCH = 2


def prog_est_saturation(prog):
    """Epoch powers at, just below and far above 0xFFFFF in each of the three results."""
    for q in range(ref.NPSTATE):
        for e in range(ref.NEVENT):
            prog.write("EST_WEIGHT", SAT_WEIGHT[e], 8 * q + e)
    for index in range(128):
        prog.write("EST_LEAK", SAT_LEAK, index)
    prog.write("EST_DYN_SCALE", 0x8000)
    prog.write("EST_LEAK_SCALE", 0x8000)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    plan = sat_plan()
    expected = {}
    for number, item in enumerate(plan):
        epoch = SAT_FIRST_EPOCH + number
        # gating is sampled at epoch cycle 0 and the counts replaced at cycle 8
        prog.at((epoch - 1) * EPOCH + LATE_CYCLE)
        gate(prog, item["present"])
        counts(prog, item["counts"])
        expected[str(epoch)] = {k: item[k] for k in ("dyn", "leak", "total", "dyn_raw",
                                                     "leak_raw", "total_raw")}
    last = SAT_FIRST_EPOCH + len(plan)
    prog.at((last - 1) * EPOCH + LATE_CYCLE)
    gate(prog, list(range(64)))
    ep.run_epochs(prog, 1, last)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"est_expected": expected}


# Averager with a shift of 0


def prog_avg_shift0(prog):
    """Shift 0 on both windows, left for the largest shift and taken again."""
    ep.setup_tables(prog, {"AVG_SHORT_SHIFT": 0, "WIN_SHORT_LEN": 1,
                           "AVG_LONG_SHIFT": 0, "WIN_LONG_LEN": 1})
    rng = prog.rng
    plan = {8: {"AVG_SHORT_SHIFT": 15}, 10: {"AVG_SHORT_SHIFT": 0},
            18: {"AVG_LONG_SHIFT": 15}, 20: {"AVG_LONG_SHIFT": 0}}

    def hook(p, epoch):
        base = epoch * EPOCH
        p.at(base + 120)
        p.activity(-1, rng.choice([100, 1000, rng.randrange(100, 1001)]))
        if epoch in plan:
            p.at(base + ep.HOOK_CYCLE)
            for name, value in plan[epoch].items():
                p.write(name, value)
            p.commit()

    ep.run_epochs(prog, 1, 24, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"shift0_epochs": {"short": 10, "long": 6}}


# Throttle tree arbiter

# Domains whose targets move together in a hook epoch, and their new P-state
ARBITER_MOVES = {3: ([5, 9], 2), 5: ([2, 12], 1), 7: ([1, 3, 14], 1), 9: (None, 4),
                 11: ([0, 15], 2), 13: ([6, 7, 8], 5)}


def prog_thr_arbiter(prog):
    """P-state commands of several PLLs that lock in one cycle, from manual targets.

    The boot locks and the raises of every domain contend in one cycle, and
    each lowering of a few domains starts at once, so their PLLs lock
    together and the arbiter orders their commands.
    """
    prog.write("ALLOC_MANUAL", 1)
    for k in range(prog.na):
        prog.write("ALLOC_MANUAL_TARGET", 3, k)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    prog.write("DVFS_CTRL", 1)

    def hook(p, epoch):
        if epoch not in ARBITER_MOVES:
            return
        domains, pstate = ARBITER_MOVES[epoch]
        p.at(epoch * EPOCH + ep.HOOK_CYCLE)
        for k in domains if domains is not None else range(p.na):
            p.write("ALLOC_MANUAL_TARGET", pstate, k)
        p.commit()

    ep.run_epochs(prog, 1, 16, hook)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"arbiter": True}


# PLL whose device holds its acknowledge, last in the arbiter's order from reset
RETRY_PLL = 15
RETRY_HOLD = 3
RETRY_TIMEOUT = 4
RETRY_GAP = 1
RETRY_ENABLE = 400


def prog_pstate_retry(prog):
    """Boot locks of every PLL in one cycle, one of them retried while its command waits.

    Every PLL locks in the cycle after its request rises, and the held
    acknowledge of one PLL times out its Fall phase. With a gap of 1 the
    retry is acknowledged while the command of the first lock still waits
    behind the others in the arbiter.
    """
    prog.add("PLLTIME 0 0")
    prog.write("DVFS_PLL_TIMEOUT", RETRY_TIMEOUT)
    prog.write("DVFS_REQ_GAP", RETRY_GAP)
    prog.write("ALLOC_MANUAL", 1)
    prog.commit()
    commit_by_boundary(prog, 1)
    probe(prog)
    prog.add(f"PHOLD {RETRY_PLL} {RETRY_HOLD}")
    prog.at(RETRY_ENABLE)
    prog.write("DVFS_CTRL", 1)
    ep.run_epochs(prog, 1, 3)
    prog.meta["check"] = {"chain": True}
    prog.meta["spec"] = {"retry_pll": RETRY_PLL}


PROGRAMS = {
    "spec_cap_no_limit": prog_cap_no_limit,
    "spec_cap_tie": prog_cap_tie,
    "spec_cap_example": prog_cap_example,
    "spec_est_example": prog_est_example,
    "spec_est_saturation": prog_est_saturation,
    "spec_est_leak_example": prog_est_leak_example,
    "spec_thr_arbiter": prog_thr_arbiter,
    "spec_avg_shift0": prog_avg_shift0,
    "spec_pstate_retry_wait": prog_pstate_retry,
}


def main():
    return ep.run_programs("spec_ep_program", __doc__, PROGRAMS)

if __name__ == "__main__":
    sys.exit(main())
