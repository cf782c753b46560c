#!/usr/bin/env python3
"""Line and branch figures of rtl/ and cover point counts from merged Verilator coverage."""

import argparse
import os
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else"}
EXCLUDE_KINDS = BRANCH_KINDS | {"all", "block", "case"}


def read_points(path):
    """Points of a coverage data file, summed over instances and parameter sets."""
    points = defaultdict(lambda: [0, None])
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unreadable record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key][0] += int(match.group(2))
            if points[key][1] is None:
                points[key][1] = (fields.get("S", ""), fields.get("h", ""), fields.get("page", ""))
    return points


def span_lines(span, line):
    if not span:
        return {line}
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_file_list(path):
    files = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if text.endswith(".sv") or text.endswith(".v"):
                files.append(text)
    return files


def find_line(lines, pattern, after):
    """Line number of a line's text, unique in the file, or the first one
    after a unique anchor line ("anchor >> text"), or after line 'after'."""
    anchor, _, text = pattern.rpartition(" >> ")
    if anchor:
        after = find_line(lines, anchor, after)
        if after is None:
            return None
    found = [i for i, line in enumerate(lines, 1) if i > after and line.strip() == text]
    if not found or (not anchor and not after and len(found) > 1):
        return None
    return found[0]


def read_exclusions(path, sources, errors):
    """Resolve each exclusion to (file, kind, set of lines)."""
    resolved = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            if text.startswith("#") or not text.strip():
                continue
            parts = [part.strip() for part in text.rstrip("\n").split(" | ")]
            where = f"{path}:{number}"
            if len(parts) != 4 or not parts[3]:
                errors.append(f"{where}: expected 'file | kind | line text | reason'")
                continue
            name, kind, pattern, _ = parts
            if kind not in EXCLUDE_KINDS:
                errors.append(f"{where}: unknown kind '{kind}'")
                continue
            if name not in sources:
                errors.append(f"{where}: {name} is not an RTL source")
                continue
            lines = sources[name]
            first_text, _, last_text = pattern.partition(" ... ")
            start = find_line(lines, first_text, 0)
            if start is None:
                errors.append(f"{where}: '{first_text}' does not name one line of {name}")
                continue
            end = start
            if last_text:
                end = find_line(lines, last_text, start)
                if end is None:
                    errors.append(f"{where}: '{last_text}' not found after line {start}")
                    continue
            resolved.append((name, kind, set(range(start, end + 1))))
    return resolved


def excluded(point_key, exclusions):
    name, line, _, _, kind = point_key
    for ex_name, ex_kind, ex_lines in exclusions:
        if name == ex_name and line in ex_lines and ex_kind in ("all", kind):
            return True
    return False


def read_plan(path):
    plan = []
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            if text.startswith("#") or not text.strip():
                continue
            parts = [part.strip() for part in text.rstrip("\n").split(" | ")]
            plan.append(parts)
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    errors = []
    files = read_file_list(args.files)
    sources = {}
    for name in files:
        try:
            with open(name, encoding="utf-8") as source:
                sources[name] = source.read().split("\n")
        except OSError as err:
            errors.append(f"cannot read {name}: {err.strerror}")

    # Headers that a listed file includes from rtl/ count as its own lines
    for name in list(sources):
        for text in sources[name]:
            found = re.match(r'\s*`include\s+"([^"]+)"', text)
            header = found and os.path.join(os.path.dirname(name), found.group(1))
            if header and header not in sources and os.path.isfile(header):
                with open(header, encoding="utf-8") as source:
                    sources[header] = source.read().split("\n")

    try:
        points = read_points(args.data)
    except (OSError, ValueError) as err:
        print(f"coverage: {err}")
        return 1

    exclusions = read_exclusions(args.exclusions, sources, errors)

    # Line and branch figures per RTL file
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    uncovered_branches = defaultdict(list)
    dropped = defaultdict(int)
    users = []
    for key, (count, extra) in points.items():
        name, line, _, kind, comment = key
        if kind == "user":
            users.append((extra[1], comment, count, name, line))
            continue
        # The macro models under rtl/macros/ stand in for the RAM macros in
        # the wrapper test only; they are not part of the slice's RTL.
        if not name.startswith("rtl/") or name.startswith("rtl/macros/"):
            continue
        if name not in sources:
            errors.append(f"{name} has coverage but is not in {args.files}")
            continue
        if excluded(key, exclusions):
            dropped[name] += 1
            if count:
                errors.append(f"{name}:{line} {comment} is excluded but was hit {count} times")
            continue
        for number in span_lines(extra[0], line):
            line_hits[name][number] = max(line_hits[name].get(number, 0), count)
        if kind == "branch":
            branches[name][1] += 1
            if count:
                branches[name][0] += 1
            else:
                uncovered_branches[name].append((line, comment))

    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    with open(args.uncovered, "w", encoding="utf-8") as out:
        for name in files:
            if name not in sources:
                continue
            hits = line_hits.get(name, {})
            if not hits:
                print(f"{name:34} {'no points':>15}")
                continue
            lines_hit = sum(1 for count in hits.values() if count)
            branch_hit, branch_total = branches[name]
            total_lines[0] += lines_hit
            total_lines[1] += len(hits)
            total_branches[0] += branch_hit
            total_branches[1] += branch_total
            line_pct = percent(lines_hit, len(hits))
            branch_pct = percent(branch_hit, branch_total)
            low = " *" if min(line_pct, branch_pct) < args.min else ""
            print(f"{name:34} {lines_hit:5}/{len(hits):<5} {line_pct:5.1f}%"
                  f" {branch_hit:5}/{branch_total:<5} {branch_pct:5.1f}%{low}")
            missed = sorted(number for number, count in hits.items() if not count)
            missed_branches = sorted(uncovered_branches[name])
            if missed or missed_branches:
                out.write(f"== {name}\n")
                for number in missed:
                    out.write(f"{number:5} line    {sources[name][number - 1].strip()}\n")
                for number, comment in missed_branches:
                    out.write(f"{number:5} {comment:7} {sources[name][number - 1].strip()}\n")

    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    print(f"{'total':34} {total_lines[0]:5}/{total_lines[1]:<5} {line_pct:5.1f}%"
          f" {total_branches[0]:5}/{total_branches[1]:<5} {branch_pct:5.1f}%")
    print(f"excluded points: {sum(dropped.values())} in {len(dropped)} files"
          f" ({len(exclusions)} exclusions)")

    # Test plan cover points
    counts = defaultdict(int)
    for hier, comment, count, _, _ in users:
        if ".u_cover" in hier or hier.endswith("u_cover"):
            counts[comment.split(".")[-1]] += count
    failed_covers = 0
    print("\ntest plan cover points")
    for row in read_plan(args.plan):
        name, status = row[0], row[1]
        if status != "built":
            seen = f"{counts[name]:8}" if name in counts else " " * 8
            print(f"  {name:28} {seen}  {status}")
            continue
        if name not in counts:
            errors.append(f"cover point {name} is in the plan but not in the coverage data")
            continue
        verdict = "" if counts[name] else "  NOT HIT"
        failed_covers += 0 if counts[name] else 1
        print(f"  {name:28} {counts[name]:8}{verdict}")

    unit_covers = sorted((name, line, comment, count) for _, comment, count, name, line in users
                         if name.startswith("rtl/"))
    if unit_covers:
        print("\nunit cover points")
        for name, line, comment, count in unit_covers:
            print(f"  {name}:{line} {comment.split('.')[-1]:24} {count:8}")

    for error in errors:
        print(f"coverage error: {error}")
    below = line_pct < args.min or branch_pct < args.min
    if below:
        print(f"coverage: total under {args.min:.0f}%")
    if failed_covers:
        print(f"coverage: {failed_covers} test plan cover points not hit")
    return 1 if errors or below or failed_covers else 0


if __name__ == "__main__":
    sys.exit(main())
