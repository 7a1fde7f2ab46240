#!/usr/bin/env python3
# =============================================================================
# summary.py : synthesis and timing figures of a make synth run
# =============================================================================
"""Usage: summary.py BUILD_DIR [--top TOP] UNIT...

Exits non-zero when a unit did not finish, a report is missing or unparsed,
an array over 4,096 bits is left in flip-flops, a unit of the top level is
timed as a stub, or setup timing fails."""

import os
import re
import sys

MAX_BITS = 4096
FLOP_RE = re.compile(r"^\s*(?:DFF|ASYNC_DFF)\w*\s+\\?(\S+)\s*\(")
FLOP_CELL_RE = re.compile(r"^(?:DFF|ASYNC_DFF)\w*_ASAP7")
MACRO_RE = re.compile(r"_(\d+)x(\d+)$")


class ReportError(Exception):
    pass


def read(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"report {path} is missing")
    with open(path) as handle:
        return handle.read()


def group(pin):
    # Register or port name without bit index, flip-flop suffix or pin
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"_reg$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def flop_groups(netlist):
    # Flip-flops counted by register name. Only the indices of the register
    # itself are dropped, so generated instances stay apart.
    groups = {}
    with open(netlist) as handle:
        for line in handle:
            match = FLOP_RE.match(line)
            if match:
                name = re.sub(r"_reg$", "", match.group(1))
                name = re.sub(r"(\[\d+\])+$", "", name)
                groups[name] = groups.get(name, 0) + 1
    return groups


def stat_figures(folder):
    stat = read(folder, "stat.txt")
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", stat, re.M)
    area = re.search(r"Chip area for module '[^']*': ([0-9.]+)", stat)
    if not cells or not area:
        raise ReportError(f"cell count or area not found in {folder}/stat.txt")
    types = {}
    for count, _, name in re.findall(r"^\s*(\d+)\s+(\S+)\s+([A-Za-z_]\w*)\s*$", stat, re.M):
        types[name] = types.get(name, 0) + int(count)
    macros = {name: count for name, count in types.items() if name.startswith("fake")}
    return int(cells.group(1)), float(area.group(1)), macros, types


def flop_count(types):
    return sum(count for name, count in types.items() if FLOP_CELL_RE.match(name))


def macro_bits(macros):
    bits = 0
    for name, count in macros.items():
        size = MACRO_RE.search(name)
        if not size:
            raise ReportError(f"RAM macro {name} has no size in its name")
        bits += count * int(size.group(1)) * int(size.group(2))
    return bits


def timing_figures(folder):
    tns = re.search(r"tns max (-?[0-9.]+)", read(folder, "tns.txt"))
    vio = re.search(r"failing_endpoints (\d+)", read(folder, "violations.txt"))
    if not tns or not vio:
        raise ReportError(f"slack reports of {folder} unparsed")
    paths = []
    for line in read(folder, "paths.txt").splitlines():
        match = re.match(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[0-9.]+)\s*$", line)
        if match:
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        raise ReportError(f"no path in {folder}/paths.txt")
    # The worst path gives the slack also when it is positive, where the
    # reported WNS reads zero
    return dict(wns=min(p[0] for p in paths), tns=float(tns.group(1)),
                failing=int(vio.group(1)), paths=paths)


def array_findings(folder, top):
    findings = []
    for line in read(folder, "memories.txt").splitlines():
        if not line.strip():
            continue
        ports = re.search(r"(\d+) read, (\d+) write ports", line)
        if not ports:
            raise ReportError(f"unparsed array line in {folder}/memories.txt: {line}")
        if ports.group(2) == "0":
            kind = "ROM in logic"
        elif ports.group(1) == "1" and ports.group(2) == "1":
            kind = "1R1W array not behind a RAM wrapper"
        else:
            kind = "register file in flip-flops"
        findings.append((line.split()[0], kind, line))
    netlist = os.path.join(folder, f"{top}.v")
    if not os.path.isfile(netlist):
        raise ReportError(f"netlist {netlist} is missing")
    for name, bits in sorted(flop_groups(netlist).items()):
        if bits > MAX_BITS:
            findings.append((name, "register in flip-flops", f"{name} {bits} bits"))
    return findings


def unit_row(root, unit):
    folder = os.path.join(root, unit)
    status = "not run"
    if os.path.isfile(os.path.join(folder, "status.txt")):
        status = read(folder, "status.txt").strip()
    runtime = None
    if os.path.isfile(os.path.join(folder, "runtime.txt")):
        runtime = int(read(folder, "runtime.txt").strip())
    row = dict(unit=unit, status=status, runtime=runtime)
    if status != "done":
        return row
    cells, area, macros, types = stat_figures(folder)
    row.update(cells=cells, area=area, macros=macros, flops=flop_count(types),
               ram_bits=macro_bits(macros))
    row.update(timing_figures(folder))
    row["arrays"] = array_findings(folder, unit)
    return row


def worst_pairs(rows):
    # Paths between the same two registers or ports count once, at their
    # worst slack, whatever the bit
    worst = {}
    for row in rows:
        for slack, start, end in row["paths"]:
            key = (row["unit"], group(start), group(end))
            if key not in worst or slack < worst[key]:
                worst[key] = slack
    return sorted((slack, key[0], key[1], key[2]) for key, slack in worst.items())


def print_paths(title, ranked):
    failing = sum(1 for r in ranked if r[0] < 0.0)
    print(f"{title} ({failing} failing pairs):")
    print(f"  {'slack ps':>8}  {'run':<10} startpoint -> endpoint")
    for slack, unit, start, end in ranked[:10]:
        print(f"  {slack:>8.1f}  {unit:<10} {start} -> {end}")


def main():
    args = sys.argv[1:]
    if len(args) < 2:
        sys.exit(__doc__)
    root = args.pop(0)
    top = None
    if args[0] == "--top":
        top = args[1]
        args = args[2:]
    units = args
    failed = []

    # Units on their own
    rows = []
    for unit in units:
        try:
            rows.append(unit_row(root, unit))
        except ReportError as error:
            failed.append(str(error))
            rows.append(dict(unit=unit, status="unparsed", runtime=None))
    done = [row for row in rows if row["status"] == "done"]

    print("Units, each synthesized and timed on its own (ports at 600 ps):")
    print(f"  {'unit':<10} {'cells':>9} {'flops':>7} {'area um2':>10} {'macros':>6} "
          f"{'RAM bits':>9} {'WNS ps':>8} {'failing':>7} {'time s':>6}  worst path")
    for row in rows:
        runtime = f"{row['runtime']:>6}" if row["runtime"] is not None else f"{'-':>6}"
        if row["status"] != "done":
            print(f"  {row['unit']:<10} {'did not finish: ' + row['status']:<71} {runtime}")
            failed.append(f"{row['unit']} did not finish ({row['status']})")
            continue
        slack, start, end = min(row["paths"])
        print(f"  {row['unit']:<10} {row['cells']:>9,} {row['flops']:>7,} {row['area']:>10,.1f} "
              f"{sum(row['macros'].values()):>6} {row['ram_bits']:>9,} {row['wns']:>8.1f} "
              f"{row['failing']:>7} {runtime}  {group(start)} -> {group(end)}")

    print_paths("Ten worst paths of the unit runs by start and end point", worst_pairs(done))

    # Whole design
    whole = None
    if top:
        folder = os.path.join(root, top)
        try:
            cells, area, macros, types = stat_figures(folder)
            whole = timing_figures(folder)
            arrays = array_findings(folder, top)
            placed = {}
            for line in read(folder, "units.txt").splitlines():
                fields = line.split()
                if len(fields) != 2 or fields[1] not in ("netlist", "stub"):
                    raise ReportError(f"unparsed line in {folder}/units.txt: {line}")
                placed[fields[0]] = fields[1]
        except ReportError as error:
            failed.append(str(error))
            whole = None
    if top and whole:
        stubs = [u for u in units if placed.get(u) != "netlist"]
        glue_cells = cells - sum(types.get(u, 0) for u in units)
        by_unit = {row["unit"]: row for row in done}
        total_cells = glue_cells + sum(by_unit[u]["cells"] for u in units if u not in stubs)
        total_area = area + sum(by_unit[u]["area"] for u in units if u not in stubs)
        total_macros = dict(macros)
        for u in units:
            if u not in stubs:
                for name, count in by_unit[u]["macros"].items():
                    total_macros[name] = total_macros.get(name, 0) + count
        glue_flops = flop_count(types)
        glue_bits = macro_bits(macros)
        total_flops = glue_flops + sum(by_unit[u]["flops"] for u in units if u not in stubs)
        total_bits = glue_bits + sum(by_unit[u]["ram_bits"] for u in units if u not in stubs)
        print(f"Whole design, {top} timed with the unit netlists:")
        print(f"  {'part':<22} {'cells':>10} {'flops':>8} {'RAM bits':>10} {'area um2':>12}")
        for u in units:
            if u not in stubs:
                row = by_unit[u]
                print(f"  {u:<22} {row['cells']:>10,} {row['flops']:>8,} "
                      f"{row['ram_bits']:>10,} {row['area']:>12,.1f}")
        print(f"  {'top-level logic':<22} {glue_cells:>10,} {glue_flops:>8,} "
              f"{glue_bits:>10,} {area:>12,.1f}")
        print(f"  {'whole design':<22} {total_cells:>10,} {total_flops:>8,} "
              f"{total_bits:>10,} {total_area:>12,.1f}")
        print("  RAM macros:")
        for name in sorted(total_macros):
            print(f"    {name:<22} {total_macros[name]:>4}")
        print(f"  worst setup slack {whole['wns']:.1f} ps, total {whole['tns']:.1f} ps, "
              f"{whole['failing']} failing endpoints")
        if stubs:
            print(f"  not timed, no netlist: {' '.join(stubs)}")
            failed.append(f"whole design timed without {', '.join(stubs)}")
        whole["unit"] = top
        print_paths(f"Ten worst paths of {top} by start and end point", worst_pairs([whole]))
        if whole["wns"] < 0.0:
            failed.append(f"{top} setup timing fails, worst slack {whole['wns']:.1f} ps")
        done.append(dict(unit=top, arrays=arrays))

    # Arrays left in flip-flops
    print(f"Arrays over {MAX_BITS:,} bits outside the macros:")
    for row in done:
        for name, kind, line in row["arrays"]:
            print(f"  {row['unit']}: {line}  ({kind})")
            if kind != "ROM in logic":
                failed.append(f"{kind} in {row['unit']}: {name}")

    # Failing paths of every run, worst first
    timed = [row for row in done if "paths" in row] + ([whole] if whole else [])
    with open(os.path.join(root, "failing_paths.txt"), "w") as handle:
        for slack, unit, start, end in worst_pairs(timed):
            if slack < 0.0:
                handle.write(f"{slack:.1f} {unit} {start} {end}\n")

    for row in rows:
        if row["status"] == "done" and row["wns"] < 0.0:
            failed.append(f"{row['unit']} setup timing fails, worst slack {row['wns']:.1f} ps")
    for reason in failed:
        print(f"synth: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
