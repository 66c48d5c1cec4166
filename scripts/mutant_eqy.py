#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy, or with Yosys's equiv passes.

The row's line is changed in a copy of its file, the unit's template gets the gold and
gate paths, and the proof runs once for each build, the builds side by side. The proof
passes only when every partition or equivalence cell is proved for every build. A failed,
unknown, timed-out or crashed proof fails it.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]


def read_row(row_id):
    with open(TABLE) as handle:
        lines = handle.read().splitlines()
    for text in lines[1:]:
        row = dict(zip(COLUMNS, text.split("\t")))
        if row["id"] == row_id:
            return row
    sys.exit(f"mutant_eqy: no row {row_id} in the table")


def write_gate(row, build):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        sys.exit(f"mutant_eqy: row {row['id']} does not match {row['file']}:{number}")
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"]
    gate = os.path.join(build, "gate", os.path.basename(row["file"]))
    os.makedirs(os.path.dirname(gate), exist_ok=True)
    with open(gate, "w") as handle:
        handle.write("\n".join(lines))
    return gate


def fill(row, template, build, name, value):
    """The template with the gold and gate paths and the build's parameter filled in."""
    gate = os.path.join(build, "gate", os.path.basename(row["file"]))
    with open(os.path.join(ROOT, template)) as handle:
        text = handle.read()
    return (text.replace("@ROOT@", ROOT).replace("@GOLD@", os.path.join(ROOT, row["file"]))
            .replace("@GATE@", gate).replace("@" + name + "@", value))


def prove(row, template, build, name, value, timeout, jobs):
    text = fill(row, template, build, name, value)
    config = os.path.join(build, f"{name.lower()}{value}.eqy")
    with open(config, "w") as handle:
        handle.write(text)
    work = os.path.join(build, f"{name.lower()}{value}")
    log_path = os.path.join(build, f"{name.lower()}{value}.log")
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", work, config], cwd=build, env=env,
                                capture_output=True, text=True, timeout=timeout)
        log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode() if isinstance(expired.stdout, bytes) else \
              (expired.stdout or "")
        code = None
    with open(log_path, "w") as handle:
        handle.write(log)
    proved = len(re.findall(r"Proved equivalence of partition", log))
    failed = re.findall(r"Could not prove equivalence of partition '([^']*)'[^\n]*", log)
    if code is None:
        return f"{name}={value}: timeout after {timeout} s, {proved} partitions proved", False
    if code != 0 or failed or "Successfully proved designs equivalent" not in log:
        detail = f", not proved: {' '.join(failed[:8])}" if failed else ""
        return f"{name}={value}: not proved (eqy exit {code}){detail}, see {log_path}", False
    return f"{name}={value}: equivalent, {proved} partitions proved", True


def sections(text):
    """The [gold] and [gate] scripts of a template, each a list of Yosys commands."""
    found = {}
    current = None
    for line in text.splitlines():
        header = re.match(r"\[([^]]+)\]\s*$", line)
        if header:
            current = header.group(1)
            found[current] = []
        elif current and line.strip() and not line.startswith("#"):
            found[current].append(line.strip())
    return found["gold"], found["gate"]


def prove_equiv(row, template, build, name, value, timeout):
    """Yosys's equivalence checker on the flattened gold and gate, for a row whose designs are
    the same logic once elaborated, where eqy's one process a partition would take long."""
    gold_script, gate_script = sections(fill(row, template, build, name, value))
    top = re.search(r"--top (\S+)", gold_script[0]).group(1)
    script = (gold_script + ["flatten", "async2sync", f"rename {top} gold", "design -stash gold"] +
              gate_script + ["flatten", "async2sync", f"rename {top} gate", "design -stash gate",
                             "design -copy-from gold -as gold gold",
                             "design -copy-from gate -as gate gate",
                             "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_struct",
                             "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"])
    config = os.path.join(build, f"{name.lower()}{value}.ys")
    with open(config, "w") as handle:
        handle.write("\n".join(script) + "\n")
    log_path = os.path.join(build, f"{name.lower()}{value}.log")
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["yosys", "-q", "-l", log_path, "-s", config], cwd=build,
                                env=env, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"{name}={value}: timeout after {timeout} s", False
    with open(log_path) as handle:
        log = handle.read()
    proved = re.search(r"Found (\d+) \$equiv cells.*?Of those cells (\d+) are proven and 0 are "
                       r"unproven", log, re.S)
    if result.returncode != 0 or not proved:
        return f"{name}={value}: not proved (yosys exit {result.returncode}), see {log_path}", False
    return f"{name}={value}: equivalent, {proved.group(2)} equivalence cells proved", True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--row", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--param", required=True, help="NAME=v1,v2 substituted as @NAME@")
    parser.add_argument("--build", default="build/eqy")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--engine", choices=["eqy", "equiv"], default="eqy")
    args = parser.parse_args()

    row = read_row(args.row)
    name, values = args.param.split("=", 1)
    build = os.path.abspath(os.path.join(args.build, f"m{int(args.row):02d}"))
    os.makedirs(build, exist_ok=True)
    write_gate(row, build)

    # Builds run side by side, each with its own job count
    values = values.split(",")
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(values)) as pool:
        results = list(pool.map(
            lambda value: prove_equiv(row, args.config, build, name, value, args.timeout)
            if args.engine == "equiv" else
            prove(row, args.config, build, name, value, args.timeout, args.jobs),
            values))
    ok = True
    for message, proved in results:
        print(f"mutant {args.row} {row['file']}:{row['line']} {message}")
        ok = ok and proved
    print(f"mutant {args.row}: {'proved equivalent' if ok else 'NOT proved equivalent'}")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
