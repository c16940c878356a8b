#!/usr/bin/env python3
import sys
from collections import defaultdict

TARGET = 90.0
EXCLUDED_DIRS = ("rtl/sim/",)

info, logs = sys.argv[1], sys.argv[2:]

lines = defaultdict(dict)
branches = defaultdict(dict)
source = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        source = text[3:]
        source = source[source.index("rtl/"):] if "rtl/" in source else source
    elif text.startswith("DA:"):
        number, count = text[3:].split(",")[:2]
        lines[source][number] = lines[source].get(number, 0) + int(count)
    elif text.startswith("BRDA:"):
        number, block, _, count = text[5:].split(",")
        key = (number, block)
        branches[source][key] = branches[source].get(key, 0) + (0 if count == "-" else int(count))

def counted(source):
    return source.startswith("rtl/") and not source.startswith(EXCLUDED_DIRS)

total = [0, 0, 0, 0]
print(f"{'file':32s} {'lines':>12s} {'branches':>12s}")
for source in sorted(s for s in set(lines) | set(branches) if counted(s)):
    line_hit = sum(1 for c in lines[source].values() if c)
    branch_hit = sum(1 for c in branches[source].values() if c)
    row = [line_hit, len(lines[source]), branch_hit, len(branches[source])]
    total = [a + b for a, b in zip(total, row)]
    print(f"{source[4:]:32s} {row[0]:5d}/{row[1]:<6d} {row[2]:5d}/{row[3]:<6d}")
if total[1] == 0 or total[3] == 0:
    sys.exit("coverage: no RTL lines or branches in " + info)
line_pct = 100.0 * total[0] / total[1]
branch_pct = 100.0 * total[2] / total[3]
print(f"coverage: lines {line_pct:.1f}% ({total[0]}/{total[1]}), branches {branch_pct:.1f}% ({total[2]}/{total[3]})")

# a bin counts as hit when some test hit it; every test must report its empty bins
missed = None
for log in logs:
    reports = [t for t in open(log) if t.startswith("COVER empty bins:")]
    if not reports:
        sys.exit(f"coverage: {log} has no COVER empty bins line")
    empty = set(reports[-1].split(":", 1)[1].split()) - {"none"}
    missed = empty if missed is None else missed & empty
for name in sorted(missed or ()):
    print(f"cover bin never hit: {name}")
print(f"coverage: {len(missed or ())} cover bins never hit by any test")

ok = line_pct >= TARGET and branch_pct >= TARGET
print(f"coverage: {'PASS' if ok else 'FAIL'} (target {TARGET:.0f}% of lines and of branches)")
sys.exit(0 if ok else 1)
