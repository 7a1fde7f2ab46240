#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis and timing figures of a make synth run
# =============================================================================
"""Prints, for each unit and in total, the cell count, area and RAM macros,
the arrays over 4,096 bits left in flip-flops, the worst setup slack and the
ten worst paths. Exits non-zero when a report is missing or unparsed, when
an array over 4,096 bits with one read and one write port is not behind a
RAM wrapper, or when setup timing fails."""

import os
import re
import sys


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        sys.exit(f"synth: report {path} is missing")
    with open(path) as f:
        return f.read()


def group(pin):
    # Register or port name without bit index, flip-flop suffix or pin
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"_reg$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def unit_figures(folder):
    stat = read(folder, "stat.txt")
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat, re.M)
    area = re.search(r"Chip area for module '[^']*': ([0-9.]+)", stat)
    if not cells or not area:
        sys.exit(f"synth: cell count or area not found in {folder}/stat.txt")
    macros = {}
    for count, _, name in re.findall(r"^\s*(\d+)\s+(\S+)\s+(fake\w+)\s*$", stat, re.M):
        macros[name] = macros.get(name, 0) + int(count)

    arrays = [line for line in read(folder, "memories.txt").splitlines() if line.strip()]

    wns = re.search(r"wns max (-?[0-9.]+)", read(folder, "wns.txt"))
    tns = re.search(r"tns max (-?[0-9.]+)", read(folder, "tns.txt"))
    vio = re.search(r"failing_endpoints (\d+)", read(folder, "violations.txt"))
    if not wns or not tns or not vio:
        sys.exit(f"synth: slack reports of {folder} unparsed")

    paths = []
    for line in read(folder, "paths.txt").splitlines():
        match = re.match(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[0-9.]+)\s*$", line)
        if match:
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        sys.exit(f"synth: no path in {folder}/paths.txt")

    # The worst path gives the slack also when it is positive, where the
    # reported WNS reads zero
    return dict(cells=int(cells.group(1)), area=float(area.group(1)), macros=macros,
                arrays=arrays, wns=min(p[0] for p in paths), tns=float(tns.group(1)),
                failing=int(vio.group(1)), paths=paths)


def main():
    root = sys.argv[1]
    units = sys.argv[2:]
    figures = {u: unit_figures(os.path.join(root, u)) for u in units}
    failed = []

    print(f"{'unit':<12} {'cells':>10} {'area um2':>12} {'macros':>7} "
          f"{'WNS ps':>9} {'TNS ps':>12} {'failing':>8}")
    for u in units:
        f = figures[u]
        print(f"{u:<12} {f['cells']:>10,} {f['area']:>12,.1f} {sum(f['macros'].values()):>7} "
              f"{f['wns']:>9.1f} {f['tns']:>12.1f} {f['failing']:>8}")
    total_cells = sum(f["cells"] for f in figures.values())
    total_area = sum(f["area"] for f in figures.values())
    macros = {}
    for f in figures.values():
        for name, count in f["macros"].items():
            macros[name] = macros.get(name, 0) + count
    worst = min(f["wns"] for f in figures.values())
    print(f"{'total':<12} {total_cells:>10,} {total_area:>12,.1f} {sum(macros.values()):>7} "
          f"{worst:>9.1f}")

    print("RAM macros:")
    for name in sorted(macros):
        print(f"  {name:<22} {macros[name]:>4}")

    # A table without write ports is a ROM and becomes logic, an array with
    # several ports is a register file and stays in flip-flops
    print("arrays over 4,096 bits outside the macros:")
    for u in units:
        for line in figures[u]["arrays"]:
            ports = re.search(r"(\d+) read, (\d+) write ports", line)
            if not ports:
                sys.exit(f"synth: unparsed array line: {line}")
            if ports.group(2) == "0":
                kind = "ROM in logic"
            elif ports.group(1) == "1" and ports.group(2) == "1":
                kind = "NOT BEHIND A RAM WRAPPER"
                failed.append(f"array not behind a RAM wrapper in {u}: {line.split()[0]}")
            else:
                kind = "register file in flip-flops"
            print(f"  {u}: {line}  ({kind})")

    # Paths between the same two registers or ports count once, at their
    # worst slack, whatever the bit
    worst_pair = {}
    failing_pairs = 0
    for unit in units:
        for slack, start, end in figures[unit]["paths"]:
            key = (unit, group(start), group(end))
            if key not in worst_pair or slack < worst_pair[key][0]:
                worst_pair[key] = (slack, start, end)
    ranked = sorted((v[0], k[0], k[1], k[2]) for k, v in worst_pair.items())
    failing_pairs = sum(1 for r in ranked if r[0] < 0.0)
    print(f"ten worst paths at 3,000 ps by start and end register "
          f"({failing_pairs} failing pairs):")
    print(f"  {'slack ps':>8}  {'unit':<10} startpoint -> endpoint")
    for slack, unit, start, end in ranked[:10]:
        print(f"  {slack:>8.1f}  {unit:<10} {start} -> {end}")
    with open(os.path.join(root, "failing_paths.txt"), "w") as f:
        for slack, unit, start, end in ranked:
            if slack < 0.0:
                f.write(f"{slack:.1f} {unit} {start} {end}\n")

    if worst < 0.0:
        failed.append(f"setup timing fails, worst slack {worst:.1f} ps")
    for reason in failed:
        print(f"synth: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
