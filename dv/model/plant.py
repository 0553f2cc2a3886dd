"""Floating-point plant of the closed power loop and its calibration."""

import json
import math
from pathlib import Path

import lat_ref as ref

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_CASE = ROOT / "dv" / "tests" / "cases" / "closed_loop.json"

# Epoch cycle at which the allocator targets reach the DVFS sequencer
EST_VALID_CYCLE = 292
AVG_LATENCY = 1
CAP_LATENCY = 32
ALLOC_LATENCY = 320
TARGET_CYCLE = EST_VALID_CYCLE + AVG_LATENCY + CAP_LATENCY + ALLOC_LATENCY

# Counts the bench's core emits per epoch are activity * fcode * (e + 1) / 64
COUNT_SUM_PER_ACT_FCODE = 1000.0 * 36.0 / 64.0


def load_case(path=DEFAULT_CASE):
    with open(path) as handle:
        return json.load(handle)


class Plant:
    """Cores, regulators and PLLs as the bench models them."""

    def __init__(self, case, vf):
        self.case = case
        self.bench = case["bench"]
        self.vf = vf
        self.temp_c = case["temp_c"]

    def volts(self, q):
        return self.bench["volt_base"] + self.bench["volt_step"] * self.vf[q][0]

    def mhz(self, q):
        return self.bench["mhz_step"] * self.vf[q][1]

    def core_power(self, q_freq, q_volt, activity):
        """Power of one core in mW, activity in 0 to 1."""
        volts = self.volts(q_volt)
        dyn = (self.bench["dyn_mw_at_full"] * activity * volts * volts *
               self.mhz(q_freq) / self.bench["dyn_ref_mhz"])
        leak = (self.bench["leak_mw"] * volts *
                (1.0 + (self.temp_c - 45.0) / 50.0))
        return dyn + leak

    def volt_index(self, variant, target, present):
        """Voltage P-state of every allocation domain."""
        if variant == "ivr":
            return list(target)
        n = ref.domain_cores(variant, present)
        volt = [0] * len(target)
        for g in range(ref.NRAIL):
            top = max((target[k] for k in range(4 * g, 4 * g + 4) if n[k]),
                      default=0)
            for k in range(4 * g, 4 * g + 4):
                volt[k] = top
        return volt

    def power(self, variant, target, present, activity):
        n = ref.domain_cores(variant, present)
        volt = self.volt_index(variant, target, present)
        return sum(n[k] * self.core_power(target[k], volt[k], activity[k])
                   for k in range(len(target)))

    def switch_cycle(self, variant, old, new, present):
        """Epoch cycle at which a set of new targets is running."""
        bench = self.bench
        volt_old = self.volt_index(variant, old, present)
        volt_new = self.volt_index(variant, new, present)
        rise = max([self.vf[b][0] - self.vf[a][0]
                    for a, b in zip(volt_old, volt_new)] + [0])
        cycle = TARGET_CYCLE + bench["sequencer_cycles"]
        if rise > 0:
            cycle += (bench["vreg_ack_latency"] + bench["vreg_slew_cycles"] * rise
                      + bench["sync_cycles"])
        if any(a != b for a, b in zip(old, new)):
            cycle += bench["pll_lock_cycles"] + bench["sync_cycles"]
        return min(cycle, ref.EPOCH_CYCLES)

    def epoch_power(self, variant, old, new, present, activity):
        frac = self.switch_cycle(variant, old, new, present) / ref.EPOCH_CYCLES
        return (frac * self.power(variant, old, present, activity) +
                (1.0 - frac) * self.power(variant, new, present, activity))


def vf_reset(hdr):
    """Voltage and frequency codes of the reset VF table."""
    table = []
    for q in range(ref.NPSTATE):
        word = hdr.reset("DVFS_VF", q)
        table.append(((word >> 8) & 0xFF, word & 0xFF))
    return table


def calibration(plant):
    """Estimator and allocator tables that match the bench's cores.

    The estimator weight of every event at voltage index q is the dynamic
    energy per count at V(q). Leakage is tabulated in 1/16 mW. The
    allocator prices P(q, r) = pcoef[q] * vsq[r] >> 16 with vsq = V^2 in
    Q2.14 and leakage folded into pcoef at the pricing temperature, which
    over-prices a cluster held at a higher rail voltage and never
    under-prices it.
    """
    bench = plant.bench
    dyn_scale = plant.case["dyn_scale"]
    leak_scale = plant.case["leak_scale"]
    per_count = (bench["dyn_mw_at_full"] * bench["mhz_step"] /
                 bench["dyn_ref_mhz"] / COUNT_SUM_PER_ACT_FCODE)
    weight = []
    for q in range(ref.NPSTATE):
        volts = plant.volts(q)
        value = round(per_count * volts * volts * (1 << 24) / dyn_scale)
        weight.append([min(value, 0xFFF)] * ref.NEVENT)
    leak = []
    for row in range(16):
        volts = bench["volt_base"] + bench["volt_step"] * 16 * row
        line = []
        for col in range(8):
            temp = 128 * col / 4.0
            mw = bench["leak_mw"] * volts * (1.0 + (temp - 45.0) / 50.0)
            line.append(min(max(round(mw * 65536 / leak_scale), 0), 0xFFFF))
        leak.append(line)
    price_factor = 1.0 + (plant.case["pricing_temp_c"] - 45.0) / 50.0
    vsq = []
    pcoef = []
    for q in range(ref.NPSTATE):
        volts = plant.volts(q)
        vsq.append(round(volts * volts * (1 << 14)))
        dyn_per_v2 = (bench["dyn_mw_at_full"] * plant.mhz(q) /
                      bench["dyn_ref_mhz"])
        leak_per_v2 = bench["leak_mw"] * price_factor / volts
        pcoef.append(math.ceil(4.0 * (dyn_per_v2 + leak_per_v2)))
    assert max(vsq) <= 0xFFFF and max(pcoef) <= 0xFFFF, "price table overflow"
    return {"weight": weight, "leak": leak, "dyn_scale": dyn_scale,
            "leak_scale": leak_scale, "pcoef": pcoef, "vsq": vsq}


def gb_calibration(plant, step):
    """GB_EST_SCALE and ALLOC_VSQ_GB rows for the codes that each level requests.

    A level raises row q's code to min(255, vcode + L * step), so the
    estimator scale is the square of that voltage over the table voltage in
    Q2.10 and the allocator row is its square in Q2.14, as ALLOC_VSQ is.
    Level 0 is the table itself.
    """
    bench = plant.bench
    scale = []
    vsq = []
    for level in range(ref.GB_LEVELS):
        scale_row = []
        vsq_row = []
        for q in range(ref.NPSTATE):
            code = min(255, plant.vf[q][0] + level * step)
            volts = bench["volt_base"] + bench["volt_step"] * code
            ratio = volts / plant.volts(q)
            scale_row.append(min(round(ratio * ratio * ref.GB_UNIT), 0xFFF))
            vsq_row.append(round(volts * volts * (1 << 14)))
        scale.append(scale_row)
        vsq.append(vsq_row)
    assert max(max(row) for row in vsq) <= 0xFFFF, "guardband price table overflow"
    return {"scale": scale, "vsq": vsq}
