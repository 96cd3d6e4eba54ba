#!/usr/bin/env python3
"""Line, branch and cover point summary of merged Verilator coverage data."""
import fnmatch
import os
import re
import sys

TARGET = 90.0
COVER_FILE = "dv/coverage/af_cover_points.sv"


def read_points(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def source_lines(point):
    spans = point.get("S") or point.get("l", "")
    lines = set()
    for span in spans.split(","):
        if not span:
            continue
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path, root):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return path


def read_exclusions(path):
    rules = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3 or not columns[2].strip():
                sys.exit(f"{path}:{number}: need file, line pattern and reason, separated by tabs")
            rules.append({"file": columns[0], "pattern": columns[1], "reason": columns[2],
                          "where": f"{path}:{number}", "used": 0})
    return rules


def read_cover_list(path):
    listed = {}
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) not in (2, 3) or not columns[0].strip() or not columns[1].strip():
                sys.exit(f"{path}:{number}: need name, description and an optional exclusion reason, "
                         "separated by tabs")
            name = columns[0].strip()
            if name in listed:
                sys.exit(f"{path}:{number}: cover point {name} listed twice")
            reason = columns[2].strip() if len(columns) == 3 else ""
            listed[name] = {"description": columns[1].strip(), "reason": reason}
    if not listed:
        sys.exit(f"{path}: no cover points listed")
    return listed


def cover_report(listed, found):
    """Table of the listed cover points with their hits, and the failures."""
    lines = []
    failures = []
    width = max(len(name) for name in listed)
    for name, entry in listed.items():
        if name not in found:
            status = "MISSING"
            failures.append(f"cover point {name} is listed but not in the coverage data")
            hits = "-"
        else:
            hits = str(found[name])
            if entry["reason"] and found[name] > 0:
                status = "HIT BUT EXCLUDED"
                failures.append(f"cover point {name} is excluded but was hit, remove its exclusion")
            elif entry["reason"]:
                status = f"excluded: {entry['reason']}"
            elif found[name] == 0:
                status = "NOT HIT"
                failures.append(f"cover point {name} was never hit and has no exclusion")
            else:
                status = "hit"
        lines.append(f"  {name:{width}}  {hits:>9}  {status}")
    for name in sorted(set(found) - set(listed)):
        failures.append(f"cover point {name} is in the coverage data but not in the list")
    return lines, failures


def spans(lines, keyword, name=None):
    found = []
    start = None
    head = rf"\b{keyword}\b" + (rf".*\b{re.escape(name)}\s*[(;]" if name else "")
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if start is None and re.search(head, code) and not re.search(rf"\bend{keyword}\b", code):
            start = number
        elif start is not None and re.search(rf"\bend{keyword}\b", code):
            found.append((start, number))
            start = None
    return found


def excluded(rules, name, lines, line):
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["file"]):
            continue
        words = rule["pattern"].split()
        if words[0] in ("function", "property") and len(words) <= 2:
            hit = any(first <= line <= last for first, last in spans(lines, *words))
        else:
            hit = rule["pattern"] == "*" or (line <= len(lines) and re.search(rule["pattern"], lines[line - 1]))
        if hit:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def row(name, lines_hit, lines, branches_hit, branches):
    line_share = f"{percent(lines_hit, lines):6.1f}" if lines else f"{'-':>6}"
    branch_share = f"{percent(branches_hit, branches):6.1f}" if branches else f"{'-':>6}"
    return (f"{name:34} {f'{lines_hit}/{lines}':>11} {line_share} "
            f"{f'{branches_hit}/{branches}':>11} {branch_share}")


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: summary.py MERGED.dat EXCLUSIONS.tsv COVER_POINTS.tsv RTL.f SUMMARY.txt")
    data_path, exclusions_path, cover_path, file_list, summary_path = sys.argv[1:]
    root = os.getcwd()
    points = read_points(data_path)
    rules = read_exclusions(exclusions_path)
    listed = read_cover_list(cover_path)
    sources = {}

    # lines and branches of every RTL file
    files = {}
    cover_points = []
    found = {}
    for point in points:
        name = relative(point.get("f", ""), root)
        kind = point.get("t", "")
        if kind not in ("line", "branch"):
            if kind == "toggle":
                continue
            if name == COVER_FILE:
                if kind != "user" or not point.get("o"):
                    sys.exit(f"{data_path}: point of {COVER_FILE} line {point.get('l')} without a cover name")
                # the same point from several runs or places counts together
                found[point["o"]] = found.get(point["o"], 0) + point["count"]
            else:
                cover_points.append((point.get("h", name), point["count"]))
            continue
        if not name.startswith("rtl/"):
            continue
        if name not in sources:
            with open(os.path.join(root, name)) as source:
                sources[name] = source.read().split("\n")
        entry = files.setdefault(name, {"lines": {}, "branches": {}, "excluded": 0})
        if excluded(rules, name, sources[name], int(point["l"])):
            entry["excluded"] += 1
            continue
        for line in source_lines(point):
            entry["lines"][line] = max(entry["lines"].get(line, 0), point["count"])
        # a branch of a module placed more than once counts once, like its lines
        if kind == "branch":
            key = (int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
            entry["branches"][key] = max(entry["branches"].get(key, 0), point["count"])

    if not files:
        sys.exit(f"{data_path}: no line or branch points in rtl/")

    # files of the design that hold no point, such as packages of types, still get a row
    with open(file_list) as listing:
        for text in listing:
            name = os.path.normpath(text.strip())
            if name.startswith("rtl/") and name.endswith(".sv"):
                files.setdefault(name, {"lines": {}, "branches": {}, "excluded": 0})
    unused = [rule for rule in rules if rule["used"] == 0]

    # per-file table, with the uncovered lines of each file
    report = []
    report.append(f"{'file':34} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded':>9}")
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
    missed = []
    for name in sorted(files):
        entry = files[name]
        lines = len(entry["lines"])
        lines_hit = sum(1 for count in entry["lines"].values() if count > 0)
        branches = len(entry["branches"])
        branches_hit = sum(1 for count in entry["branches"].values() if count > 0)
        total["lines"] += lines
        total["lines_hit"] += lines_hit
        total["branches"] += branches
        total["branches_hit"] += branches_hit
        report.append(row(name, lines_hit, lines, branches_hit, branches) + f" {entry['excluded']:>9}")
        zero = sorted(line for line, count in entry["lines"].items() if count == 0)
        if zero:
            missed.append(f"{name}: {ranges(zero)}")
        zero_branches = [f"{line} {which}" for (line, _, which), count in sorted(entry["branches"].items())
                         if count == 0]
        if zero_branches:
            missed.append(f"{name} branches: {', '.join(zero_branches)}")
    line_figure = percent(total["lines_hit"], total["lines"])
    branch_figure = percent(total["branches_hit"], total["branches"])
    report.append(row("total", total["lines_hit"], total["lines"], total["branches_hit"], total["branches"]))
    verdict = [f"line coverage {line_figure:.1f}%, branch coverage {branch_figure:.1f}%, "
               f"target {TARGET:.0f}% of each: "
               + ("met" if line_figure >= TARGET and branch_figure >= TARGET else "not met")]

    table, cover_failures = cover_report(listed, found)
    hit_points = sum(1 for name in listed if found.get(name, 0) > 0)
    excluded_points = sum(1 for entry in listed.values() if entry["reason"])
    cover = [f"cover points: {hit_points} of {len(listed)} hit, {excluded_points} excluded"]
    cover += table
    if cover_points:
        cover += ["", "other cover points"]
        cover += [f"  {count:>8}  {name}" for name, count in sorted(cover_points)]

    exclusions = ["exclusions (points, file, pattern, reason)"]
    exclusions += [f"  {rule['used']:>6}  {rule['file']}  {rule['pattern']}  {rule['reason']}" for rule in rules]

    stale = [f"exclusion matches no coverage point: {rule['where']} {rule['file']} {rule['pattern']}"
             for rule in unused]

    with open(summary_path, "w") as summary:
        summary.write("\n".join(report + [""] + verdict + [""] + exclusions + [""] + cover + [""] + stale
                                + cover_failures + ["", "uncovered lines"] + missed) + "\n")
    print("\n".join(report + verdict + cover + stale + cover_failures))
    print(f"summary written to {summary_path}")
    if stale or cover_failures:
        sys.exit(1)


def ranges(numbers):
    spans = []
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == previous + 1:
            previous = number
            continue
        spans.append(str(start) if start == previous else f"{start}-{previous}")
        if number is not None:
            start = previous = number
    return ", ".join(spans)


if __name__ == "__main__":
    main()
