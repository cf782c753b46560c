#!/usr/bin/env python3
"""Equivalence of each kept module of the layout netlist to its RTL, one eqcheck job a module."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

MODULE_LINE = re.compile(r"module\s+(\S+?)\s*\(")
INSTANCE_LINE = re.compile(r"^  (\S+) (\\\S+ |\S+)\s*\(")
BOX_COMMENT = re.compile(r"^// (\S+): (\w+)(?: #\((.*)\))?\s*$")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
VERDICT = re.compile(r"Verdict: (.*)$")


def read_modules(path):
    modules = {}
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE_LINE.match(line)
                if match:
                    name = match[1]
                    lines = [line]
            else:
                lines.append(line)
                if line.startswith("endmodule"):
                    modules[name] = lines
                    name = None
    return modules


def rtl_name(module):
    return re.sub(r"(__[0-9a-f]+|\$\d+)$", "", module)


def instances(lines, names):
    """Instances of the named modules as (line index, module, instance), and the count of other cells."""
    found = []
    cells = 0
    for index, line in enumerate(lines):
        match = INSTANCE_LINE.match(line)
        if not match or match[1] in ("input", "output", "inout", "wire", "assign", "module"):
            continue
        if match[1] in names:
            found.append((index, match[1], match[2].strip()))
        else:
            cells += 1
    return found, cells


def read_boxes(boxes_path, ref_path):
    """Box module and parameters of each box instance of a reference."""
    parameters = {}
    box_names = set()
    for line in boxes_path.read_text().splitlines():
        comment = BOX_COMMENT.match(line)
        if comment:
            parameters[comment[1]] = (comment[2], PARAMETER.findall(comment[3] or ""))
        match = MODULE_LINE.match(line)
        if match:
            box_names.add(match[1])
    for name in box_names:
        parameters.setdefault(name, (rtl_name(name), []))
    placed = {}
    with open(ref_path) as handle:
        for line in handle:
            match = INSTANCE_LINE.match(line)
            if match and match[1] in box_names:
                placed[match[2].strip()] = match[1]
    return parameters, placed


def session_rss_kb(session):
    """Processes of a session and their RSS in kB"""
    found = {}
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            fields = Path(entry.path, "stat").read_text().rsplit(")", 1)[1].split()
            if int(fields[3]) == session:
                found[int(entry.name)] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE") // 1024
        except (OSError, IndexError, ValueError):
            continue
    return found


def end_session(session):
    for pid in session_rss_kb(session):
        try:
            os.kill(pid, signal.SIGKILL)
        except OSError:
            pass


def run_measured(command, cwd, log, limit_s):
    """Runs a command with its output in log. Gives exit code, wall seconds and the peak of the
    summed RSS of its session's processes in MB, sampled each second, or -9 as code after limit_s."""
    start = time.monotonic()
    peak = 0
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        code = None
        while code is None:
            try:
                code = process.wait(timeout=1)
            except subprocess.TimeoutExpired:
                peak = max(peak, sum(session_rss_kb(process.pid).values()))
                if limit_s and time.monotonic() - start > limit_s:
                    end_session(process.pid)
                    process.wait()
                    code = -9
    return code, time.monotonic() - start, peak / 1024


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("workdir")
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--keep", required=True, help="kept modules, parted by commas")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--job", required=True, help="job file with @TOP@, @LIBS@ and @BUDGET@")
    parser.add_argument("--budget", type=int, default=1800, help="wall budget of each job in seconds")
    parser.add_argument("--from-reset", default="",
                        help="RTL modules whose jobs name the reset, parted by commas")
    parser.add_argument("--reset", default="rst_ni=0", help="the reset input and its active level")
    parser.add_argument("--x-choice", default="",
                        help="RTL modules whose unknown values the netlist may fill freely, parted by commas")
    parser.add_argument("--only", default="", help="modules of the netlist to run, parted by commas")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()

    root = Path.cwd()
    work = Path(args.workdir).resolve()
    keep = args.keep.split(",")
    modules = read_modules(args.netlist)
    if args.top not in modules:
        print(f"no module {args.top} in {args.netlist}")
        return 1
    template = Path(args.job).read_text()
    libs = ", ".join(f"'{lib}'" for lib in args.lib)
    only = set(filter(None, args.only.split(",")))
    from_reset = set(filter(None, args.from_reset.split(",")))
    x_choice = set(filter(None, args.x_choice.split(",")))
    if x_choice and "golden_x: free" not in template:
        print(f"{args.job}: no 'golden_x: free' line for --x-choice to change")
        return 1
    reset_name, reset_level = args.reset.split("=")

    # Top down, so that each module gets the parameters of its place from its parent's reference
    queue = [(args.top, rtl_name(args.top), [])]
    placed_as = {}
    results = []
    while queue:
        module, rtl, parameters = queue.pop(0)
        if module in placed_as:
            if placed_as[module] != (rtl, parameters):
                results.append((module, rtl, 0, "refused", 0.0, 0.0,
                                "places with unlike parameters share this module"))
            continue
        placed_as[module] = (rtl, parameters)
        lines = modules[module]
        children, cells = instances(lines, modules)

        folder = work / module.replace("$", "_")
        shutil.rmtree(folder, ignore_errors=True)
        (folder / "in").mkdir(parents=True)

        # Reference: the RTL module at the parameters of its place, kept modules below as boxes
        command = [args.gatesyn, "ref", "--top", rtl, "--ignore-assertions", "--boxes-by-parameters",
                   "--threads", "2", "-o", str(folder / "in" / "ref.v"),
                   "--findings", str(folder / "findings.txt")]
        for lib in args.lib:
            command += ["--lib", lib]
        for name in args.define:
            command += ["-D", name]
        for name, value in parameters:
            command += ["-G", f"{name}={value}"]
        for name in keep:
            if name != rtl:
                command += ["--blackbox", name]
        command += ["-f", str(root / args.filelist)]
        code, _, _ = run_measured(command, root, folder / "ref.log", 0)
        if code != 0:
            results.append((module, rtl, cells, f"reference refused ({code})", 0.0, 0.0, "see ref.log"))
            continue
        box_parameters, placed = read_boxes(folder / "in" / "ref.v.boxes", folder / "in" / "ref.v")

        # Candidate: the netlist module under the reference's names, its kept modules as the same boxes
        candidate = list(lines)
        candidate[0] = candidate[0].replace(module, rtl, 1)
        missing = []
        for index, child, instance in children:
            box = placed.pop(instance, None)
            if box is None or box_parameters[box][0] != rtl_name(child):
                missing.append(instance)
                continue
            candidate[index] = candidate[index].replace(child, box, 1)
            queue.append((child, *box_parameters[box]))
        missing += sorted(placed)
        (folder / "in" / "net.v").write_text("".join(candidate))
        if missing:
            results.append((module, rtl, cells, "refused", 0.0, 0.0,
                            "boxes on one side only: " + " ".join(missing)))
            continue

        if only and module not in only:
            results.append((module, rtl, cells, "not run", 0.0, 0.0, "left out by --only"))
            continue
        job = template.replace("@TOP@", rtl).replace("@LIBS@", libs).replace("@BUDGET@", str(args.budget))
        if rtl in from_reset:
            job += f"reset: {{{reset_name}: {reset_level}}}\nreset_cycles: 1\n"
        if rtl in x_choice:
            job = job.replace("golden_x: free", "golden_x: dont_care")
        (folder / "job.yml").write_text(job)
        print(f"{module}: {cells} cells, {len(children)} boxes", flush=True)
        code, wall, rss = run_measured([args.eqcheck, "--config", "job.yml"], folder, folder / "eqcheck.log",
                                       args.budget + 120)
        verdict = "no verdict line"
        for line in (folder / "eqcheck.log").read_text(errors="replace").splitlines():
            match = VERDICT.search(line)
            if match:
                verdict = match[1]
        status = {0: "equivalent", 1: "different", 2: "no answer", -9: "time-out"}.get(code, f"exit {code}")
        if rtl in from_reset:
            status += " from reset"
        if rtl in x_choice:
            status += " where the RTL is known"
        results.append((module, rtl, cells, status, wall, rss, verdict))
        print(f"  {status} in {wall:.0f} s, {rss:.0f} MB", flush=True)

    left_out = sorted(set(modules) - set(placed_as))
    for module in left_out:
        results.append((module, rtl_name(module), 0, "left out", 0.0, 0.0, "not below the top"))

    with open(work / "summary.tsv", "w") as out:
        out.write("module\trtl\tparameters\tcells\tresult\twall_s\trss_mb\tverdict\n")
        for module, rtl, cells, status, wall, rss, verdict in results:
            values = ",".join(f"{name}={value}" for name, value in placed_as.get(module, (rtl, []))[1]) or "-"
            out.write(f"{module}\t{rtl}\t{values}\t{cells}\t{status}\t{wall:.0f}\t{rss:.0f}\t{verdict}\n")
    failed = [row for row in results if not row[3].startswith("equivalent")]
    for row in failed:
        print(f"{row[0]}: {row[3]}: {row[6]}")
    print(f"{len(results) - len(failed)} of {len(results)} modules equivalent")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
