#!/usr/bin/env python3
"""Expected BUILD_ID word of a build (pre script of build_id)."""

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import lat_ref as ref  # noqa: E402

ADDR = 0x038

# Field table of Build identification: name, low bit, width
FIELDS = (
    ("CORES", 0, 8),
    ("FDOMS", 8, 8),
    ("VDOMS", 16, 8),
    ("MINOR", 24, 4),
    ("MAJOR", 28, 3),
    ("VARIANT", 31, 1),
)

MAJOR = 1
MINOR = 1

# Words stated beside the field table, compared with the packed fields
STATED = {"rail": 0x11041040, "ivr": 0x91404040}


def field_values(variant):
    nf, nv, _ = ref.build_sizes(variant)
    return {"CORES": ref.NCORE, "FDOMS": nf, "VDOMS": nv, "MINOR": MINOR, "MAJOR": MAJOR,
            "VARIANT": 1 if variant == "ivr" else 0}


def pack(values):
    word = 0
    for name, low, width in FIELDS:
        value = values[name]
        if not 0 <= value < 1 << width:
            raise ValueError(f"{name} = {value} does not fit in {width} bits")
        word |= value << low
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", required=True, choices=["rail", "ivr"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", required=True)
    args = parser.parse_args()

    values = field_values(args.variant)
    word = pack(values)
    shown = ", ".join(f"{name} {values[name]}" for name, _, _ in FIELDS)
    print(f"build_id: {args.variant} build fields {shown}", flush=True)
    print(f"build_id: packed word 0x{word:08x}, stated word 0x{STATED[args.variant]:08x}",
          flush=True)
    if word != STATED[args.variant]:
        print("build_id: the packed fields and the stated word differ")
        return 1

    # The test reads the address and the word from the case folder
    path = Path(args.case_dir) / "build_id.txt"
    path.write_text(f"{ADDR:03x} {word:08x}\n")
    print(f"build_id: expected value written to {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
