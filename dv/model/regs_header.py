"""Register map from the software header, through the runner's parser."""

import importlib.util
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def _runner():
    spec = importlib.util.spec_from_file_location("lat_run_tests",
                                                  ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


class RegisterMap:
    """Addresses and reset values of one build."""

    def __init__(self, variant="rail"):
        self.macros, self.regs = _runner().parse_regs_header(variant=variant)

    def addr(self, name, index=0):
        reg = self.regs[name]
        if not 0 <= index < reg["count"]:
            raise IndexError(f"{name}({index}) is outside its {reg['count']} entries")
        return reg["addr"] + reg["stride"] * index

    def count(self, name):
        return self.regs[name]["count"]

    def reset(self, name, index=0):
        return self.regs[name]["reset"][index]

    def field(self, name, field, value):
        shift = self.macros[f"LAT_{name}_{field}_SHIFT"]
        mask = self.macros[f"LAT_{name}_{field}_MASK"]
        return (value & mask) >> shift


def load(variant="rail"):
    return RegisterMap(variant)
