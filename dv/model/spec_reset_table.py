#!/usr/bin/env python3
"""Reset value of every register element, taken from the register tables of the interface specification (pre script)."""

import argparse
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

import lat_ref as ref  # noqa: E402

SPEC = ROOT / "doc" / "interface.rst"
TABLES = ("Control and status", "Epoch results", "Limits, windows and capping",
          "Estimator and allocator tables", "DVFS", "Droop", "Current and thermal limiter")

# Live words that must be read before the first result, the start-up gap first
EARLY_ACCESS = ("RO", "W1C")
FIRST = ("DVFS_STATUS",)


class SpecError(Exception):
    pass


def list_tables(text):
    """Every list-table of the document as (title, header, rows), each row a list of cells."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        title = match.group(1).strip()
        rows = []
        i += 1
        while i < len(lines) and (lines[i].startswith(" ") or not lines[i].strip()):
            line = lines[i]
            row = re.match(r"   \* - (.*)$", line)
            cell = re.match(r"     - (.*)$", line)
            if row:
                rows.append([row.group(1).strip()])
            elif cell and rows:
                rows[-1].append(cell.group(1).strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            i += 1
        if rows:
            tables.append((title, rows[0], rows[1:]))
    return tables


def names_of(cell):
    """Register names of a name cell and the element count phrase after them."""
    names = re.findall(r"``([A-Z0-9_]*)(?:\((\w)\))?``", cell)
    if not names:
        raise SpecError(f"no register name in {cell!r}")
    first = names[0][0]
    out = [first]
    for name, _ in names[1:]:
        # a second name given as ``_HI`` replaces the suffix of the first
        out.append(re.sub(r"_LO$", "", first) + name if name.startswith("_") else name)
    rest = re.sub(r"``[^`]*``,?", "", cell).strip()
    return out, names[0][1], rest


def element_count(phrase, variant):
    nf, nv, na = ref.build_sizes(variant)
    sizes = {"NA": na, "NV": nv, "NF": nf}
    match = re.search(r"(\d+) to (\d+)$", phrase)
    if match:
        return int(match.group(2)) - int(match.group(1)) + 1
    match = re.fullmatch(r"\w < (NA|NV|NF)", phrase)
    if match:
        return sizes[match.group(1)]
    raise SpecError(f"element range {phrase!r} not understood")


def addresses_of(cell):
    """Base addresses and the stride of an address cell."""
    match = re.fullmatch(r"(0x[0-9A-F]+) \+ (\d+)\w", cell)
    if match:
        return [int(match.group(1), 16)], int(match.group(2))
    return [int(a.strip(), 16) for a in cell.split(",")], 0


def reset_values(cell, contents, count, variant):
    """Reset value of each element, or of each of two named words."""
    match = re.fullmatch(r"vcode (0x[0-9A-F]+) \+ (\d+)q, fcode (0x[0-9A-F]+) \+ (\d+)q", cell)
    if match:
        if not contents.startswith("[15:8] voltage code, [7:0] frequency code"):
            raise SpecError(f"VF entry layout not found in {contents!r}")
        v0, vs, f0, fs = (int(match.group(1), 16), int(match.group(2)),
                          int(match.group(3), 16), int(match.group(4)))
        return [((v0 + vs * q) << 8) | (f0 + fs * q) for q in range(count)]
    match = re.fullmatch(r"(\d+) \(i \+ 1\)", cell)
    if match:
        return [int(match.group(1)) * (i + 1) for i in range(count)]
    match = re.fullmatch(r"(0x[0-9A-F]+) \(rail\), (0x[0-9A-F]+) \(ivr\)", cell)
    if match:
        return [int(match.group(1 if variant == "rail" else 2), 16)] * count
    match = re.fullmatch(r"(\d+) \((0x[0-9A-F]+)\)", cell)
    if match:
        if int(match.group(1)) != int(match.group(2), 16):
            raise SpecError(f"reset {cell!r} disagrees with itself")
        return [int(match.group(1))] * count
    words = [w.strip() for w in cell.split(",")]
    try:
        values = [int(w, 0) for w in words]
    except ValueError:
        raise SpecError(f"reset value {cell!r} not understood") from None
    return values if len(values) > 1 else values * count


def register_rows(variant):
    """(address, reset, name, access) of every element in the register tables."""
    tables = list_tables(SPEC.read_text())
    out = []
    for title in TABLES:
        # a title may go on in parentheses
        found = [(h, r) for t, h, r in tables if t == title or t.startswith(title + " (")]
        if len(found) != 1:
            raise SpecError(f"register table {title!r} found {len(found)} times")
        header, rows = found[0]
        column = {name: header.index(name) for name in ("Address", "Name", "Access", "Reset",
                                                        "Contents")}
        if not rows:
            raise SpecError(f"register table {title!r} has no rows")
        for row in rows:
            if len(row) != len(header):
                raise SpecError(f"{title}: row {row[:2]} has {len(row)} cells")
            names, index, phrase = names_of(row[column["Name"]])
            bases, stride = addresses_of(row[column["Address"]])
            count = element_count(phrase, variant) if index else 1
            resets = reset_values(row[column["Reset"]], row[column["Contents"]],
                                  count if index else len(names), variant)
            access = row[column["Access"]]
            if index:
                if len(bases) != 1 or not stride:
                    raise SpecError(f"{title}: array {names[0]} has no base and stride")
                out += [(bases[0] + stride * i, resets[i], f"{names[0]}({i})", access)
                        for i in range(count)]
            else:
                if len(bases) != len(names) or len(resets) != len(names):
                    raise SpecError(f"{title}: {names} do not match their addresses or resets")
                out += [(a, r, n, access) for a, r, n in zip(bases, resets, names)]
        print(f"spec_reset_table: {title}: {len(rows)} rows", flush=True)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", required=True, choices=["rail", "ivr"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", default="")
    args = parser.parse_args()
    try:
        rows = register_rows(args.variant)
    except SpecError as err:
        print(f"spec_reset_table: {err}")
        return 1
    addresses = [a for a, _, _, _ in rows]
    if len(set(addresses)) != len(addresses):
        print("spec_reset_table: an address appears twice in the tables")
        return 1

    def order(row):
        name = row[2]
        return (name not in FIRST, row[3] not in EARLY_ACCESS, row[0])

    path = Path(args.case_dir) / "spec_resets.txt"
    with path.open("w") as handle:
        for addr, reset, name, access in sorted(rows, key=order):
            # the timebase counts from 0 in cycle 0, so its low word reads the setup cycle
            value = "T" if name == "TIMEBASE_LO" else f"{reset:08x}"
            kind = "live" if access in EARLY_ACCESS else "setting"
            handle.write(f"{addr:03x} {value} {name} {kind}\n")
    print(f"spec_reset_table: {len(rows)} register elements written to {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
