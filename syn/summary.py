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

    return dict(cells=int(cells.group(1)), area=float(area.group(1)), macros=macros,
                arrays=arrays, wns=float(wns.group(1)), tns=float(tns.group(1)),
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

    print("arrays over 4,096 bits in flip-flops:")
    for u in units:
        for line in figures[u]["arrays"]:
            print(f"  {u}: {line}")
            ports = re.search(r"(\d+) read, (\d+) write ports", line)
            if not ports:
                sys.exit(f"synth: unparsed array line: {line}")
            if ports.group(1) == "1" and ports.group(2) == "1":
                failed.append(f"array not behind a RAM wrapper in {u}: {line.split()[0]}")

    paths = sorted((p + (u,) for u in units for p in figures[u]["paths"]))
    print("ten worst paths at 3,000 ps (slack ps, unit, startpoint, endpoint):")
    for slack, start, end, unit in paths[:10]:
        print(f"  {slack:>8.1f}  {unit:<10} {start}  ->  {end}")

    if worst < 0.0:
        failed.append(f"setup timing fails, worst slack {worst:.1f} ps")
    for reason in failed:
        print(f"synth: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
