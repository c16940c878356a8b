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
# bins that a core obeying the interface cannot reach, each with its reason
EXCLUDED = {
    "cg_req.Evict.other_owner":
        "an Evict comes from a clean holder, so no other core owns the line when it is sent, "
        "and an owner that appears later has snooped the sender, which is sampled as no_holder",
    "cg_req.ReadShared.requester_holds":
        "a core reads only a line it does not hold, and the sample leaves the requester out",
    "cg_req.ReadUnique.requester_holds":
        "a core reads only a line it does not hold (a sharer sends Upgrade), and the sample leaves the requester out",
    "cg_req.Upgrade.no_holder":
        "an Upgrade comes from a sharer, so a sample without other holders is requester_holds",
    "cg_req.WriteBack.no_holder":
        "a WriteBack comes from the owner, so a sample without other holders is requester_holds",
    "cg_req.WriteBack.sharers":
        "a WriteBack comes from the owner in M, and no core shares a line that another owns",
}

missed = None
for log in logs:
    reports = [t for t in open(log) if t.startswith("COVER empty bins:")]
    if not reports:
        sys.exit(f"coverage: {log} has no COVER empty bins line")
    empty = set(reports[-1].split(":", 1)[1].split()) - {"none"}
    missed = empty if missed is None else missed & empty
missed = missed or set()
for name, reason in sorted(EXCLUDED.items()):
    print(f"cover bin excluded: {name} ({reason})")
hit_excluded = sorted(set(EXCLUDED) - missed)
for name in hit_excluded:
    print(f"cover bin excluded but hit: {name}")
unhit = sorted(missed - set(EXCLUDED))
for name in unhit:
    print(f"cover bin never hit: {name}")
print(f"coverage: {len(unhit)} cover bins never hit by any test, {len(EXCLUDED)} excluded")

ok = line_pct >= TARGET and branch_pct >= TARGET and not unhit and not hit_excluded
print(f"coverage: {'PASS' if ok else 'FAIL'} (target {TARGET:.0f}% of lines and of branches, every bin hit or excluded)")
sys.exit(0 if ok else 1)
