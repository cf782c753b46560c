#!/usr/bin/env python3
"""Equivalence of the laid-out netlist to the synthesized netlist it was built from, registers paired."""

import argparse
import re
import shutil
import sys
from collections import Counter
from pathlib import Path

from eq_modules import run_measured

# Cells of the layout that carry no logic: taps, fill and decoupling
FILL_CELL = re.compile(r"^(TAPCELL|FILLER|FILLERxp5|DECAPx\d+)_ASAP7_75t_[RLS]+$")
REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|DHL|DLL|SDF|ICG)\w*_ASAP7_75t_[RLS]+$")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+ |\S+)\s*\(")
MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1"}
VERDICT = re.compile(r"Verdict: (.*)$")


def statements(handle):
    """Statements of a netlist, each up to its semicolon"""
    text = []
    for line in handle:
        text.append(line)
        if line.rstrip().endswith(";") or line.startswith("endmodule"):
            yield "".join(text)
            text = []
    if text:
        yield "".join(text)


def register_names(path, top):
    """Flat names of the registers below the top, levels joined by '/'"""
    own = {}
    children = {}
    module = None
    with open(path) as handle:
        for statement in statements(handle):
            header = MODULE.search(statement)
            if header:
                module = header[1]
                own[module] = []
                children[module] = []
                continue
            match = INSTANCE.match(statement)
            if module is None or not match or match[1] in KEYWORDS:
                continue
            name = match[2].strip().lstrip("\\")
            if REGISTER_CELL.match(match[1]):
                own[module].append(name)
            else:
                children[module].append((match[1], name))

    def flat(name, prefix):
        names = [prefix + register for register in own[name]]
        for child, instance in children[name]:
            if child in own:
                names += flat(child, f"{prefix}{instance}/")
        return names

    return flat(top, "")


def removed_registers(path):
    """Registers that the layout record gives as removed"""
    removed = set()
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 3:
            continue
        if fields[2] == "removed":
            removed.add(fields[0].replace("\\", ""))
    return removed


def strip_fill(source, target):
    """Copies the netlist without fill and tap cells; refuses one that has a connection."""
    removed = Counter()
    connected = []
    with open(source) as handle, open(target, "w") as out:
        for statement in statements(handle):
            match = INSTANCE.match(statement)
            if match and match[1] not in KEYWORDS and FILL_CELL.match(match[1]):
                if re.search(r"\.\w+\s*\(\s*[^\s)]", statement):
                    connected.append(match[2].strip())
                removed[match[1]] += 1
                continue
            out.write(statement)
    return removed, connected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("golden", help="the synthesized netlist")
    parser.add_argument("candidate", help="the netlist written by the layout flow")
    parser.add_argument("workdir")
    parser.add_argument("--registers", required=True,
                        help="the layout's record of register changes (write_register_changes)")
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--job", required=True, help="job file with @TOP@, @LIBS@ and @BUDGET@")
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    for path in (args.golden, args.candidate, args.registers):
        if not Path(path).is_file():
            print(f"missing file: {path}")
            return 1
    work = Path(args.workdir).resolve()
    shutil.rmtree(work, ignore_errors=True)
    (work / "in").mkdir(parents=True)
    shutil.copyfile(args.golden, work / "in" / "golden.v")
    removed, connected = strip_fill(args.candidate, work / "in" / "routed.v")
    for cell, count in sorted(removed.items()):
        print(f"left out: {count} {cell}")
    if connected:
        print(f"fill or tap cells with connections: {' '.join(connected[:10])}")
        return 1

    # Every register of the routed netlist has its namesake in the synthesized one, and every
    # register that has none there is one that the layout's record gives as removed
    golden = register_names(work / "in" / "golden.v", args.top)
    routed = set(register_names(work / "in" / "routed.v", args.top))
    removed = removed_registers(args.registers)
    missing = sorted(set(golden) - routed)
    added = sorted(routed - set(golden))
    unrecorded = [name for name in missing if name not in removed]
    print(f"registers: {len(golden)} synthesized, {len(routed)} laid out, "
          f"{len(missing)} removed by the layout ({len(removed)} in its record)")
    (work / "removed.txt").write_text("".join(name + "\n" for name in missing))
    if len(set(golden)) != len(golden) or added or unrecorded:
        print(f"registers without a namesake: {len(added)} laid out, {len(unrecorded)} synthesized "
              f"and not in the record: {' '.join((added + unrecorded)[:10])}")
        return 1

    libs = ", ".join(f"'{lib}'" for lib in args.lib)
    job = Path(args.job).read_text()
    job = job.replace("@TOP@", args.top).replace("@LIBS@", libs).replace("@BUDGET@", str(args.budget))
    (work / "job.yml").write_text(job)

    code, wall, rss = run_measured([args.eqcheck, "--config", "job.yml"], work, work / "eqcheck.log",
                                   args.budget + 120)
    verdict = "no verdict line"
    for line in (work / "eqcheck.log").read_text(errors="replace").splitlines():
        match = VERDICT.search(line)
        if match:
            verdict = match[1]
    status = {0: "equivalent", 1: "different", 2: "no answer", -9: "time-out"}.get(code, f"exit {code}")
    print(f"{status} in {wall:.0f} s, {rss:.0f} MB: {verdict}")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
