#!/usr/bin/env python3
"""Self-tests of the voltage-guardband model on hand-worked cases."""

import functools
import sys

import gb_ref as gr
import selftest

SUITE = selftest.Suite("guardband")
check = SUITE.check
run_checks = SUITE.run
ZERO = [0] * gr.NCLUSTER
ON = gr.RESET_CONFIG._replace(enable=1, max_level=3)


def one(k, value=1):
    flags = [0] * gr.NCLUSTER
    flags[k] = value
    return flags


def boundary(unit, cfg, cross=ZERO, tripped=ZERO, severity=ZERO, clears=()):
    return unit.step(True, cfg, cross, tripped, severity, clears)


def cycle(unit, cross=ZERO, tripped=ZERO, severity=ZERO, clears=(), cfg=None):
    return unit.step(False, cfg or unit.copy, cross, tripped, severity, clears)


def crossings(unit, k, n):
    for _ in range(n):
        cycle(unit, cross=one(k))


def enabled(cfg=ON):
    """A unit after reset and its first enabled boundary, which loads the period."""
    unit = gr.GuardbandUnit()
    boundary(unit, cfg)
    return unit


@check
def reset_state_is_release_one_one():
    unit = gr.GuardbandUnit()
    assert unit.level == ZERO and unit.period_left == 0 and unit.copy == gr.RESET_CONFIG
    # enable 0 and GB_MAX 0 at reset: crossings and severe trips change nothing
    for _ in range(5):
        boundary(unit, gr.RESET_CONFIG, cross=[1] * 16)
        crossings(unit, 3, 10)
        cycle(unit, tripped=[1] * 16, severity=[7] * 16)
        assert unit.level == ZERO and unit.count == ZERO and unit.severe == ZERO
        assert unit.period_left == 0 and not any(unit.raise_evt) and not unit.max_evt
    assert unit.read("GB_LEVELS") == 0 and unit.counters["GB_RAISES"] == ZERO


@check
def first_enabled_boundary_loads_period():
    unit = enabled(ON._replace(period=5))
    assert unit.period_left == 5 and unit.totals["period ends"] == 0
    for left in (4, 3, 2, 1):
        boundary(unit, ON._replace(period=5))
        assert unit.period_left == left
    # the fifth boundary ends the period and reloads it
    boundary(unit, ON._replace(period=5))
    assert unit.period_left == 5 and unit.totals["period ends"] == 1


@check
def period_zero_is_256_and_one_ends_every_boundary():
    unit = enabled(ON._replace(period=0))
    assert unit.period_left == 256
    unit = enabled(ON._replace(period=1))
    assert unit.period_left == 1
    for n in range(1, 4):
        boundary(unit, ON._replace(period=1))
        assert unit.period_left == 1 and unit.totals["period ends"] == n


@check
def count_saturates_at_255():
    unit = enabled()
    crossings(unit, 2, 300)
    assert unit.count[2] == 255 and unit.read("GB_COUNT", 2) == 255
    assert unit.count[1] == 0


@check
def raise_by_one_at_high():
    unit = enabled()
    crossings(unit, 0, 3)
    boundary(unit, ON)
    # three crossings stay under GB_HIGH 4
    assert unit.level[0] == 0 and unit.count[0] == 3
    cycle(unit, cross=one(0))
    boundary(unit, ON)
    assert unit.level[0] == 1 and unit.count[0] == 0 and unit.raise_evt == one(0)
    assert unit.read("GB_LEVELS") == 1 and unit.raised[0] == 1
    # the pulse is counted at the end of b+1 and is gone in b+2
    irq = cycle(unit)
    assert not irq and unit.counters["GB_RAISES"][0] == 1 and not any(unit.raise_evt)


@check
def high_zero_raises_at_every_boundary():
    unit = enabled(ON._replace(high=0))
    # the first enabled boundary raises too
    levels = [unit.level[5]]
    for _ in range(4):
        boundary(unit, ON._replace(high=0))
        levels.append(unit.level[5])
    assert levels == [1, 2, 3, 3, 3]
    assert unit.max_evt == 1 and unit.raise_evt == ZERO


@check
def severe_goes_to_max():
    cfg = ON._replace(severe=5)
    unit = enabled(cfg)
    # severity 4 while tripped sets nothing, 5 sets the flag
    cycle(unit, tripped=one(7), severity=one(7, 4))
    assert unit.severe[7] == 0
    cycle(unit, tripped=one(7), severity=one(7, 5))
    assert unit.severe[7] == 1 and unit.read("GB_SEVERE_FLAGS") == 1 << 7
    # a severity that is not tripped is not read
    cycle(unit, severity=one(8, 7))
    assert unit.severe[8] == 0
    boundary(unit, cfg)
    assert unit.level[7] == 3 and unit.raise_evt == one(7) and unit.severe[7] == 0 and unit.count[7] == 0


@check
def severe_setting_zero_is_off():
    unit = enabled()
    cycle(unit, tripped=[1] * 16, severity=[7] * 16)
    assert unit.severe == ZERO


@check
def droop_deepening_after_its_crossing():
    # Codes 45, 43, 41 cross at severity 1, then 37, 33 and 30 reach 3, 5 and 7 while tripped
    cfg = ON._replace(severe=7)
    unit = enabled(cfg)
    k = 9
    for n, severity in enumerate((1, 1, 1, 3, 5, 7)):
        cycle(unit, cross=one(k, int(n == 0)), tripped=one(k), severity=one(k, severity))
        assert unit.severe[k] == int(severity == 7), (n, unit.severe[k])
    assert unit.count[k] == 1
    boundary(unit, cfg)
    assert unit.level[k] == 3 and unit.raise_evt == one(k)

    # The same droop stopping at 33 leaves the flag clear and the level at 0
    unit = enabled(cfg)
    for n, severity in enumerate((1, 1, 1, 3, 5)):
        cycle(unit, cross=one(k, int(n == 0)), tripped=one(k), severity=one(k, severity))
    boundary(unit, cfg)
    assert unit.level[k] == 0 and unit.severe[k] == 0 and unit.count[k] == 1


@check
def lower_after_calm_periods():
    cfg = ON._replace(period=2, calm=2, high=10, max_level=3)
    unit = enabled(cfg._replace(high=0))
    boundary(unit, cfg._replace(high=0))
    assert unit.level[0] == 2 and unit.period_left == 1 and unit.raised[0] == 1
    levels = []
    for _ in range(10):
        boundary(unit, cfg)
        levels.append((unit.level[0], unit.calm[0], unit.lower_evt[0]))
    # the first period end follows a raise and is not calm, then a lowering at every second one
    assert levels == [(2, 0, 0), (2, 0, 0), (2, 1, 0), (2, 1, 0), (1, 0, 1), (1, 0, 0), (1, 1, 0), (1, 1, 0),
                      (0, 0, 1), (0, 0, 0)], levels


@check
def busy_period_clears_calm():
    cfg = ON._replace(period=1, calm=3, low=2, high=10)
    unit = enabled(cfg._replace(high=0))
    boundary(unit, cfg._replace(high=0))
    assert unit.level[4] == 2
    boundary(unit, cfg)
    crossings(unit, 4, 2)
    boundary(unit, cfg)
    assert unit.calm[4] == 2
    # three crossings are above GB_LOW 2
    crossings(unit, 4, 3)
    boundary(unit, cfg)
    assert unit.calm[4] == 0 and unit.level[4] == 2 and unit.count[4] == 0


@check
def calm_zero_acts_as_one():
    cfg = ON._replace(period=1, calm=0, high=10)
    unit = enabled(cfg._replace(high=0))
    boundary(unit, cfg._replace(high=0))
    assert unit.level[0] == 2 and unit.raised[0] == 0
    boundary(unit, cfg)
    assert unit.level[0] == 1 and unit.lower_evt[0] == 1
    boundary(unit, cfg)
    assert unit.level[0] == 0


@check
def calm_count_saturates_at_15():
    cfg = ON._replace(period=1, calm=15, high=10, min_level=1, max_level=1)
    unit = enabled(cfg)
    assert unit.level[0] == 1
    calms = []
    for _ in range(16):
        boundary(unit, cfg)
        calms.append(unit.calm[0])
    # the fifteenth calm period reaches GB_CALM, the lowering is clamped at GB_MIN, the count clears
    assert calms[:15] == list(range(1, 15)) + [0] and calms[15] == 1, calms
    assert unit.level[0] == 1 and unit.totals["lower pulses"] == 0


@check
def raise_in_period_is_not_calm():
    cfg = ON._replace(period=3, calm=1, high=1)
    unit = enabled(cfg)
    boundary(unit, cfg)
    cycle(unit, cross=one(3))
    boundary(unit, cfg)
    assert unit.level[3] == 1 and unit.raised[3] == 1 and unit.period_left == 1
    # the period end with a count of 0 is not calm for the raised cluster
    boundary(unit, cfg)
    assert unit.totals["period ends"] == 1 and unit.level[3] == 1 and unit.calm[3] == 0
    assert unit.raised[3] == 0 and unit.lower_evt == ZERO
    boundary(unit, cfg)
    boundary(unit, cfg)
    boundary(unit, cfg)
    assert unit.level[3] == 0 and unit.lower_evt[3] == 1


@check
def raise_at_period_end_starts_clean():
    cfg = ON._replace(period=2, calm=1, high=1)
    unit = enabled(cfg)
    boundary(unit, cfg)
    cycle(unit, cross=one(6))
    boundary(unit, cfg)
    # the raise wins over the period end and leaves no raised flag
    assert unit.totals["period ends"] == 1 and unit.level[6] == 1 and unit.raised[6] == 0
    assert unit.raise_evt == one(6)
    boundary(unit, cfg)
    boundary(unit, cfg)
    assert unit.level[6] == 0 and unit.lower_evt[6] == 1


@check
def crossing_in_boundary_cycle_counts_next():
    cfg = ON._replace(high=2, period=1)
    unit = enabled(cfg)
    crossings(unit, 1, 2)
    # a raise and a period end in this boundary, and a crossing in it
    boundary(unit, cfg, cross=one(1), tripped=one(1), severity=one(1, 7))
    assert unit.level[1] == 1 and unit.count[1] == 1
    boundary(unit, cfg)
    assert unit.level[1] == 1 and unit.count[1] == 0
    # the severe trip of a boundary cycle sets the flag for the next decision
    cfg = cfg._replace(severe=3)
    boundary(unit, cfg, tripped=one(1), severity=one(1, 3))
    assert unit.severe[1] == 1 and unit.level[1] == 1
    boundary(unit, cfg)
    assert unit.level[1] == 3


@check
def settings_in_force_between_boundaries():
    unit = enabled(ON)
    # GB_SEVERE written between boundaries is used only from the next one
    cycle(unit, tripped=one(0), severity=one(0, 7), cfg=ON._replace(severe=1))
    assert unit.severe[0] == 0
    boundary(unit, ON._replace(severe=1))
    cycle(unit, tripped=one(0), severity=one(0, 1), cfg=ON)
    assert unit.severe[0] == 1
    # GB_CTRL.ENABLE written 0 between boundaries still counts until the boundary
    cycle(unit, cross=one(2), cfg=gr.RESET_CONFIG)
    assert unit.count[2] == 1


@check
def enable_off_gives_max():
    cfg = ON._replace(max_level=2, high=1)
    unit = enabled(cfg)
    crossings(unit, 0, 1)
    cycle(unit, tripped=one(0), severity=one(0, 7))
    off = cfg._replace(enable=0, severe=1)
    boundary(unit, off, cross=one(0), tripped=one(0), severity=one(0, 7))
    # nothing of the boundary cycle counts, no pulse, every level at GB_MAX
    assert unit.level == [2] * 16 and unit.count == ZERO and unit.severe == ZERO and unit.period_left == 0
    assert unit.raise_evt == ZERO and not unit.max_evt
    crossings(unit, 0, 5)
    assert unit.count[0] == 0
    boundary(unit, off._replace(max_level=1))
    assert unit.level == [1] * 16 and unit.lower_evt == ZERO
    # enable again: the first boundary loads the period without ending one
    boundary(unit, cfg._replace(period=3))
    assert unit.period_left == 3 and unit.totals["period ends"] == 0 and unit.level == [1] * 16


@check
def min_above_max():
    cfg = ON._replace(min_level=3, max_level=1)
    unit = enabled(cfg)
    assert unit.level == [1] * 16 and unit.raise_evt == ZERO
    cfg = ON._replace(min_level=2, max_level=3)
    boundary(unit, cfg)
    assert unit.level == [2] * 16 and unit.raise_evt == ZERO
    # GB_MAX below the level pulls it down without a lower pulse
    boundary(unit, cfg._replace(max_level=0))
    assert unit.level == ZERO and unit.lower_evt == ZERO


@check
def raise_at_max_pulses_max_event():
    cfg = ON._replace(max_level=1, high=1)
    unit = enabled(cfg)
    cycle(unit, cross=one(11))
    boundary(unit, cfg)
    assert unit.level[11] == 1 and unit.raise_evt == one(11) and not unit.max_evt
    cycle(unit, cross=one(11))
    crossings(unit, 12, 0)
    boundary(unit, cfg)
    assert unit.level[11] == 1 and unit.raise_evt == ZERO and unit.max_evt == 1 and unit.count[11] == 0
    # o_max_evt of b+1 sets the interrupt bit at the end of b+1
    assert cycle(unit) and not cycle(unit)


@check
def lower_rule_at_lowest_level():
    cfg = ON._replace(period=1, calm=1)
    unit = enabled(cfg)
    boundary(unit, cfg)
    assert unit.level == ZERO and unit.lower_evt == ZERO and unit.calm == ZERO


@check
def counter_clear_against_pulse():
    cfg = ON._replace(high=1)
    unit = enabled(cfg)
    cycle(unit, cross=one(0))
    boundary(unit, cfg)
    # the clear in the pulse's cycle reads 1, a clear one cycle later reads 0
    cycle(unit, clears={("GB_RAISES", 0)})
    assert unit.counters["GB_RAISES"][0] == 1
    cycle(unit, clears={("GB_RAISES", 0)})
    assert unit.counters["GB_RAISES"][0] == 0


@check
def counters_saturate():
    unit = enabled(ON._replace(high=1))
    unit.counters["GB_LOWERS"][2] = gr.STAT_MAX - 1
    unit.lower_evt = one(2)
    cycle(unit)
    assert unit.counters["GB_LOWERS"][2] == gr.STAT_MAX
    unit.lower_evt = one(2)
    cycle(unit)
    assert unit.counters["GB_LOWERS"][2] == gr.STAT_MAX


def header(variant):
    registers = {}
    for name, (base, count, access, bits, reset) in gr.page_registers(variant).items():
        registers[name] = {"addr": base, "count": count, "stride": 4, "access": access, "bits": bits,
                           "reset": [reset] * count}
    for name, addr in (("LOCK", 0x00C), ("DVFS_CTRL", 0xBC0), ("DVFS_REQ_GAP", 0xBD0), ("LIM_COMMIT", 0x080),
                       ("IRQ_STATUS", 0x040), ("IRQ_ENABLE", 0x044)):
        registers[name] = {"addr": addr, "count": 1, "stride": 4, "access": "RW", "bits": 0xFFFFFFFF, "reset": [0]}
    return registers


@check
def page_map_of_both_builds():
    rail = gr.PageModel("rail", header("rail"))
    ivr = gr.PageModel("ivr", header("ivr"))
    assert rail.problems == [] and ivr.problems == []
    assert 0x1430 in rail.words and 0x1434 not in rail.words and 0x143C in ivr.words
    assert 0x1444 in rail.words and 0x15FC not in rail.words and 0x16BC in rail.words and 0x16C0 not in rail.words
    assert rail.refusal(None, False, 1, False) == "unmapped"
    assert rail.refusal("GB_LEVELS", True, 1, False) == "read-only"
    assert rail.refusal("GB_CTRL", True, 0, False) == "unprivileged"
    rail.lock = 1 << gr.LOCK_DVFS
    assert rail.refusal("GB_STEP", True, 1, False) and rail.refusal("GB_RAISES", True, 1, False) is None
    assert rail.refusal("GB_EST_SCALE", True, 1, False) is None
    rail.lock = 1 << gr.LOCK_EST
    assert rail.refusal("GB_EST_SCALE", True, 1, False) and rail.refusal("ALLOC_VSQ_GB", True, 1, False) is None
    # a header that moves a register is a mismatch
    moved = header("rail")
    moved["GB_MAX"] = dict(moved["GB_MAX"], addr=0x1420)
    assert any("GB_MAX" in text for text in gr.PageModel("rail", moved).problems)
    # a header of release 1.1 leaves the page unmapped
    old = {name: value for name, value in header("rail").items() if not name.startswith(("GB_", "ALLOC_VSQ_GB"))}
    assert not gr.PageModel("rail", old).present


def replay(model, plan, cycles):
    """Run the page model from reset release over cycles, with plan[cycle] a list of actions.

    An action is ("wr", word, data), ("rd", word, expected), ("rd_err", word), ("cross", k) or
    ("trip", k, severity). Gives the problems.
    """
    model.reset()
    tick0 = 100
    for u in range(cycles):
        tick = tick0 + u
        model.begin_cycle(u)
        cross = [0] * 16
        tripped = [0] * 16
        severity = [0] * 16
        for action in plan.get(u, []):
            if action[0] == "wr":
                model.write(tick, u, action[1], action[2], 0xF, 1, 0, False)
            elif action[0] == "rd":
                model.read(tick, action[1], action[2], 1, 0, False)
            elif action[0] == "rd_err":
                model.read(tick, action[1], 0, 1, 1, False)
            elif action[0] == "cross":
                cross[action[1]] = 1
            elif action[0] == "trip":
                tripped[action[1]] = 1
                severity[action[1]] = action[2]
        model.step(tick, u, cross, tripped, severity)
    return model.problems


@check
def page_reads_at_their_setup_cycle():
    plan = {
        1: [("wr", 0x1400, 1)], 5: [("wr", 0x1408, 1)],
        # the period written in the cycle before the first enabled boundary is loaded there
        1023: [("wr", 0x1404, 3)],
        1024: [("rd", 0x1424, 0)],
        1025: [("rd", 0x1424, 3)],
        1500: [("cross", 4)],
        # GB_MAX written in the cycle before the boundary lets the raise through
        2047: [("wr", 0x141C, 2), ("cross", 4)],
        2048: [("cross", 4), ("rd", 0x142C, 0), ("rd", 0x1450, 2)],
        2049: [("rd", 0x142C, 1 << 8), ("rd", 0x1450, 1), ("rd", 0x14D0, 0), ("rd", 0x1424, 2)],
        2050: [("rd", 0x14D0, 1), ("rd", 0x141C, 2), ("rd_err", 0x1434), ("rd_err", 0x17FC)],
    }
    model = gr.PageModel("rail", header("rail"))
    problems = replay(model, plan, 2060)
    assert problems == [], problems
    assert model.stats["reads compared"] == 10 and model.stats["reads refused"] == 2, model.stats
    # a level read one cycle early fails
    plan[2048].append(("rd", 0x142C, 1 << 8))
    problems = replay(gr.PageModel("rail", header("rail")), plan, 2060)
    assert len(problems) == 1 and "GB_LEVELS" in problems[0], problems


@check
def table_commit_with_the_epoch_group():
    plan = {
        10: [("wr", 0x1604, 900)], 11: [("rd", 0x1604, 1024)],
        20: [("wr", 0x080, 1)], 22: [("wr", 0x1608, 5)],
        1024: [("rd", 0x1604, 1024)], 1025: [("rd", 0x1604, 900), ("rd", 0x1608, 1024)],
    }
    model = gr.PageModel("rail", header("rail"))
    problems = replay(model, plan, 1030)
    # the write while the group is pending must answer PSLVERR, and the replay gave none
    assert len(problems) == 1 and "epoch group pending" in problems[0], problems


def droop_model_log(replace=None):
    """Run the droop model on a hand-worked bench log, with one line replaced, and give its exit code and output."""
    zeros = "0" * 64
    lines = [
        "RST 1 0", "RST 10 1",
        "DRP 10 " + " ".join(f"{k}:48" for k in range(16)),
        f"IR 10 {zeros}", "PG 10 0000000000000000", f"THR 10 {zeros}", "IRQ 10 0",
        # enable, GB_HIGH 0 and GB_MAX 2 in force from cycle 3, 5 and 7, and the max interrupt enabled
        "WR 12 1400 00000001 f 1 0", "WR 14 1408 00000000 f 1 0", "WR 16 141c 00000002 f 1 0",
        "WR 18 044 00001000 f 1 0",
        # GB_HIGH 0 raises every cluster at boundary 1 (tick 1034), seen from 1035, counted at the end of 1035
        "RD 1035 142c 00000000 1 0", "RD 1037 142c 55555555 1 0", "RD 1039 1424 00000010 1 0",
        "RD 1041 14c0 00000001 1 0",
        "RD 2060 142c aaaaaaaa 1 0",
        # the raise at GB_MAX of boundary 3 (tick 3082) pulses in 3083 and sets bit 12 at its end
        "EVR 3083 040 00000000 0", "IRQ 3084 1", "EVR 3085 040 00001000 0", "RD 3087 14c0 00000002 1 0",
        # rail has one word of acknowledged levels, and a read-only word refuses writes
        "RD 3089 1434 00000000 1 1", "WR 3091 1424 ffffffff f 1 1", "RD 3093 1430 00000000 1 0",
        "WR 3095 040 00001000 f 1 0", "IRQ 3096 0",
        "END 3200",
    ]
    return selftest.replay_log("droop_model.py", lines, replace)


@check
def droop_model_guardband_log():
    code, text = droop_model_log()
    assert code == 0, text
    assert "page 7 reads compared" in text and "1 reads and 1 writes refused" in text, text
    assert "1 GB_MAX_RAISE sets, 2 IRQ_STATUS reads compared" in text, text
    # a level one cycle early, a counter one pulse short, bit 12 clear, a served unmapped word, o_irq late
    for old, new, message in (("RD 1035 142c 00000000 1 0", "RD 1035 142c 55555555 1 0", "GB_LEVELS set up"),
                              ("RD 3087 14c0 00000002 1 0", "RD 3087 14c0 00000001 1 0", "GB_RAISES(0) set up"),
                              ("EVR 3085 040 00001000 0", "EVR 3085 040 00000000 0", "GB_MAX_RAISE 0, expected 1"),
                              ("RD 3089 1434 00000000 1 1", "RD 3089 1434 00000000 1 0", "expected PSLVERR"),
                              ("IRQ 3084 1", "IRQ 3085 1", "o_irq 0 with only GB_MAX_RAISE enabled")):
        code, text = droop_model_log((old, new))
        assert code == 1 and message in text, (old, text)


@functools.cache
def rail_header():
    import regs_header

    return regs_header.load("rail")


def level_replay(replace=None, drop=None):
    """Run the epoch-loop level replay on a hand-worked log, with one line replaced or dropped."""
    # Import gb_check here because the droop model, which it imports, imports this file
    import gb_check

    lines = [
        "RST 1 0", "RST 10 1",
        "DRP 10 " + " ".join(f"{k}:48" for k in range(16)),
        # enable, GB_HIGH 2, GB_MAX 3 and GB_SEVERE 4, taken at boundary 1 (tick 1034), which counts nothing
        "WR 12 1400 00000001 f 1 0", "WR 14 1408 00000002 f 1 0", "WR 16 141c 00000003 f 1 0",
        "WR 18 1414 00000004 f 1 0", "DRP 20 5:30", "DRP 24 5:48", "RD 1040 142c 00000000 1 0",
        # two crossings of cluster 3 under trip code 32, re-armed at 48
        "DRP 1100 3:30", "DRP 1104 3:48", "DRP 1200 3:31", "DRP 1204 3:48",
        # one crossing of cluster 9 at depth 12, severity 4
        "DRP 1300 9:20", "DRP 1304 9:48",
        # boundary 2 (tick 2058) raises cluster 3 by one and cluster 9 to GB_MAX, boundary 3 keeps both
        "RD 2070 142c 000c0040 1 0", "RD 3094 142c 000c0040 1 0",
        "END 3120",
    ]
    if replace:
        lines = [replace[1] if line == replace[0] else line for line in lines]
    lines = [line for line in lines if line != drop]
    header = rail_header()
    replay = gb_check.LevelReplay("rail", header.regs, header.macros)
    replay.run(lines)
    replay.check_coverage()
    return replay.failures, sorted(epoch for _, epoch in replay.read_back)


@check
def epoch_loop_level_replay():
    failures, epochs = level_replay()
    assert failures == [] and epochs == [1, 2, 3], failures
    # a level changed, a boundary left unread, a droop too shallow to be severe, and a level read from a
    # crossing before the first enabled boundary
    failures, _ = level_replay(replace=("RD 3094 142c 000c0040 1 0", "RD 3094 142c 00080040 1 0"))
    assert len(failures) == 1 and "cluster 9 at 2 against 3" in failures[0], failures
    failures, _ = level_replay(drop="RD 3094 142c 000c0040 1 0")
    assert len(failures) == 1 and "epochs [3]" in failures[0], failures
    failures, _ = level_replay(replace=("DRP 1300 9:20", "DRP 1300 9:30"))
    assert len(failures) == 2 and "cluster 9 at 3 against 0" in failures[0], failures
    failures, _ = level_replay(replace=("RD 1040 142c 00000000 1 0", "RD 1040 142c 00000400 1 0"))
    assert len(failures) == 1 and "cluster 5 at 1 against 0" in failures[0], failures


if __name__ == "__main__":
    sys.exit(SUITE.main())
