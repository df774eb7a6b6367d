#!/usr/bin/env python3
"""Line, branch and cover point figures of rtl/ from merged Verilator data."""
import argparse
import glob
import os
import re
import sys

TARGET = 90.0
UNITS = ["port", "qos", "mapq", "sched", "refresh", "rdret", "fsw", "regs", "common", "core/top"]
BRANCH_ARMS = {"if", "elsif", "else", "cond_then", "cond_else"}
COVER_SOURCES = ("rtl/", "dv/tb/fy_tb_cover.svh")

parser = argparse.ArgumentParser()
for option in ("merged", "dat-dir", "built-benches", "plan", "exclusions", "expected-runs",
               "expected-benches", "out"):
    parser.add_argument("--" + option, required=True)
args = parser.parse_args()
errors = []


def unit_of(path):
    folder = path.split("/")[1]
    return "core/top" if folder in ("core", "top") else folder


def line_set(spans):
    lines = set()
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# DATA FILES
dat_files = [os.path.basename(f)[:-4] for f in glob.glob(os.path.join(args.dat_dir, "*.dat"))]
for run in open(args.expected_runs).read().split():
    if run not in dat_files and not any(f.startswith(run + ".") for f in dat_files):
        errors.append(f"missing coverage file of {run}")
built = open(args.built_benches).read().split() if os.path.exists(args.built_benches) else []
if not built:
    errors.append(f"no built benches listed in {args.built_benches}")
for bench in set(built):
    if not any(f == bench or f.startswith(bench + ".") for f in dat_files):
        errors.append(f"bench {bench} was built but left no coverage file")
for prefix in open(args.expected_benches).read().split():
    if not any(f.startswith(prefix) for f in dat_files):
        errors.append(f"no coverage file from a bench named {prefix}*")

# PLAN
# Cover point names of the test plan, up to its Coverage chapter. A name
# without a module, such as c_second_hit_used, stands for the point of that
# name in whichever module has it.
plan_text = open(args.plan).read().split("\nCoverage\n========")[0]
plan_points = sorted(set(re.findall(r"``((?:[a-z]\w*\.)?(?:c|cg|cp|x)_[a-z0-9_]+(?:\.[a-z]\w*)?)``",
                                    plan_text)))
if not plan_points:
    errors.append(f"no cover points found in the test plan {args.plan}")

# EXCLUSIONS
# Each line is: path | text that occurs on exactly one line of it | reason
excluded = set()
for number, text in enumerate(open(args.exclusions), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = [f.strip() for f in text.split(" | ")]
    if len(fields) != 3 or not all(fields):
        errors.append(f"exclusions line {number}: needs path | source text | reason")
        continue
    path, source, _ = fields
    hits = [i for i, l in enumerate(open(path), 1) if source in l] if os.path.exists(path) else []
    if len(hits) != 1:
        errors.append(f"exclusions line {number}: '{source}' found {len(hits)} times in {path}")
        continue
    excluded.add((path, hits[0]))

# MERGED POINTS
# Points of one source position are summed over instances and benches.
points = {}
pattern = re.compile(r"^C '(.*)' (\d+)$")
for number, text in enumerate(open(args.merged, encoding="latin-1"), 1):
    text = text.rstrip("\n")
    if number == 1 and text.startswith("# SystemC::Coverage"):
        continue
    match = pattern.match(text)
    if not match:
        errors.append(f"merged data line {number} not parsed")
        continue
    fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if f)
    if not fields.get("f", "").startswith(COVER_SOURCES):
        continue
    name = fields.get("h", "") if fields["t"] == "covergroup" else fields.get("o", "")
    key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], name)
    entry = points.setdefault(key, [0, fields.get("S", fields["l"]), set()])
    entry[0] += int(match.group(2))
    # Name parts a plan entry can be matched on
    entry[2].update(re.sub(r"\[\d+\]", "", part) for part in fields.get("h", "").split("."))
    module = re.sub(r"__\w+$", "", fields.get("page", "").split("/")[-1])
    entry[2].update((module, os.path.basename(fields["f"]).split(".")[0], fields.get("o", "")))

lines = {u: {} for u in UNITS}
branches = {u: [0, 0] for u in UNITS}
covers = []
skipped = 0
for (path, line, _, kind, comment), (count, spans, parts) in sorted(points.items()):
    if kind in ("user", "covergroup"):
        covers.append((path, line, comment, count, parts))
        continue
    if not path.startswith("rtl/"):
        continue
    if kind not in ("line", "branch"):
        errors.append(f"{path}:{line}: point type {kind} is not counted")
        continue
    if (path, line) in excluded:
        skipped += 1
        continue
    unit = unit_of(path)
    if unit not in lines:
        errors.append(f"{path}: no unit")
        continue
    for source_line in line_set(spans):
        key = (path, source_line)
        lines[unit][key] = lines[unit].get(key, False) or count > 0
    if kind == "branch" or comment == "case":
        branches[unit][0] += count > 0
        branches[unit][1] += 1


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


rows = ["unit        lines hit/total      %   branches hit/total      %"]
total_lines = [0, 0]
total_branches = [0, 0]
for unit in UNITS:
    line_hit, line_total = sum(lines[unit].values()), len(lines[unit])
    branch_hit, branch_total = branches[unit]
    total_lines = [total_lines[0] + line_hit, total_lines[1] + line_total]
    total_branches = [total_branches[0] + branch_hit, total_branches[1] + branch_total]
    figures = (percent(line_hit, line_total), percent(branch_hit, branch_total))
    rows.append(f"{unit:10} {line_hit:7}/{line_total:<7} {figures[0]:6.1f} {branch_hit:9}/{branch_total:<7}"
                f" {figures[1]:6.1f}")
    if line_total == 0 or branch_total == 0:
        errors.append(f"{unit}: no coverage points")
    elif min(figures) < TARGET:
        errors.append(f"{unit}: below {TARGET:.0f}% (lines {figures[0]:.1f}%, branches {figures[1]:.1f}%)")
figures = (percent(*total_lines), percent(*total_branches))
rows.append(f"{'total':10} {total_lines[0]:7}/{total_lines[1]:<7} {figures[0]:6.1f} "
            f"{total_branches[0]:9}/{total_branches[1]:<7} {figures[1]:6.1f}")
if min(figures) < TARGET:
    errors.append(f"total: below {TARGET:.0f}%")
rows.append(f"points excluded: {skipped}")
rows.append("")
rows.append("cover point                                             hits")
for path, line, name, count, _ in covers:
    rows.append(f"{path}:{line} {name:48} {count}")
    if count == 0:
        errors.append(f"cover point {name} ({path}:{line}) not hit")
if not covers:
    errors.append("no cover points in the data")
rows.append("")
rows.append("test plan cover point                         points   hit")
for plan_name in plan_points:
    # Covergroup data leaves out generate block labels such as g_cover_port
    wanted = {part for part in plan_name.split(".") if not part.startswith("g_")}
    found = [count for _, _, _, count, parts in covers if wanted <= parts]
    hit = sum(1 for count in found if count > 0)
    rows.append(f"{plan_name:46} {len(found):6} {hit:5}")
    if not found:
        errors.append(f"test plan cover point {plan_name} has no point in the data")
    elif hit < len(found):
        errors.append(f"test plan cover point {plan_name}: {len(found) - hit} of {len(found)} not hit")

with open(args.out, "w") as out:
    out.write("\n".join(rows + [f"ERROR {e}" for e in errors]) + "\n")
print("\n".join(rows))
for error in errors:
    print("ERROR " + error)
sys.exit(1 if errors else 0)
