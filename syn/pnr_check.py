"""Check one routed unit's summary line and add it to the layout summary."""

import re
import sys
from pathlib import Path

FIELDS = ("setup_wc", "setup_bc", "hold_wc", "hold_bc", "recovery_wc", "removal_bc")
PATTERN = re.compile(
    r"^(?P<name>\S+) cells (?P<cells>\d+) flops (?P<flops>\d+) macros (?P<macros>\d+) "
    + " ".join(rf"{field} (?P<{field}>-?[0-9.]+)" for field in FIELDS)
    + r" unrouted (?P<unrouted>\d+) drc (?P<drc>\d+)$"
)


def main() -> int:
    name, run_dir = sys.argv[1], Path(sys.argv[2])
    lines = (run_dir / "summary.txt").read_text().splitlines()
    if len(lines) != 1:
        print(f"pnr: {name} summary has {len(lines)} lines, not one")
        return 1
    match = PATTERN.match(lines[0])
    if not match or match["name"] != name:
        print(f"pnr: {name} summary line not understood: {lines[0]}")
        return 1
    seconds = (run_dir / "seconds.txt").read_text().strip()
    line = f"{lines[0]} seconds {seconds}"

    misses = [f"{field} {match[field]} ps" for field in FIELDS if float(match[field]) < 0]
    if int(match["unrouted"]):
        misses.append(f"{match['unrouted']} unrouted nets")
    if int(match["drc"]):
        misses.append(f"{match['drc']} router violations")

    summary = run_dir.parent / "summary.txt"
    kept = [row for row in summary.read_text().splitlines() if not row.startswith(name + " ")] \
        if summary.exists() else []
    summary.write_text("\n".join(kept + [line]) + "\n")
    print(f"pnr: {line}")
    if misses:
        print(f"pnr: {name} misses: {', '.join(misses)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
