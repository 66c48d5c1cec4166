#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into dv/mutants/table.tsv once, then run them.

draw: for each named unit with fewer rows than its share, shuf picks the missing lines from
the unit's RTL (half control, half data, no reset branch or loop header, no line that carries
or carried a row), and the first operator of a fixed list that fits the line gives the
fault. Rows are only ever added.
relocate: a row whose line moved (same text, one place in its unit) gets the new place.
run: each row of the named units is applied to a copy of the tree and its test is run
there. A row is killed when the copy builds and its test fails (assertion, mismatch or
the cycle watchdog). A build error or a wall-clock time-out is reported, never a kill.
A row that survives its test passes only if dv/mutants/proofs.tsv names a make target that
proves it equivalent and that target passes.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Share of the 30 mutants and the test that must catch them
UNITS = {
    "ime_aes": (3, "test-aes"),
    "ime_ghash": (2, "test-ghash"),
    "ime_line_dp": (3, "test-line-dp"),
    "ime_ctr_cache": (3, "test-ctr-cache"),
    "ime_tree_lvl": (4, "test-tree"),
    "ime_pverify": (3, "test-tree"),
    "ime_root": (2, "test-root"),
    "ime_mem_mst": (2, "test-mem-mst"),
    "ime_axi_slv": (3, "test-axi-slv"),
    "ime_csr": (2, "test-csr"),
    "ime_reenc": (2, "test-reenc"),
    "ime_recover": (1, "test-recover"),
}

# Fixed operator list, tried in a per-row order until one fits the line
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("lt-le", r" < ", " <= "),
    ("gt-ge", r" > ", " >= "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("fill-zero", r"'1\b", "'0"),
    ("zero-fill", r"'0\b", "'1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-inv", r"~", ""),
    ("xor-or", r" \^ ", " | "),
    ("bitand-bitor", r" & ", " | "),
    ("bitor-bitand", r" \| ", " & "),
    ("plus-minus", r" \+ ", " - "),
    ("minus-plus", r" - ", " + "),
]

# Data lines move wide values (blocks, keys, pads, tags, hashes, counters), every other
# logic line is control. Port connections and reset branches are not drawn.
DATA_WORDS = re.compile(
    r"(data|block|key|pad|cipher|tag|hash|entry|mask|msg|sum|prod|power|round|sbox|word|"
    r"line|node|major|minor|mac|chain_value|xor)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|\.|input|output|inout|parameter|localparam|typedef|logic|"
                  r"module|endmodule|import|assert|assume|cover|else \$error|`|\w+ :$)")


def unit_files(unit):
    rtl = os.path.join(ROOT, "rtl")
    names = sorted(os.listdir(rtl))
    own = [n for n in names if n == unit + ".sv" or n.startswith(unit + "_")]
    # A prefix shared with another unit (ime_aes and ime_aes_x) stays with the longer name
    others = [u for u in UNITS if u != unit and u.startswith(unit + "_")]
    return [os.path.join("rtl", n) for n in own
            if n.endswith(".sv") and not any(n.startswith(o) for o in others)]


def candidates(path):
    rows = []
    in_checks = False
    reset_depth = 0
    reset_single = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            line = text.rstrip("\n")
            if "`ifndef SYNTHESIS" in line:
                in_checks = True
            if in_checks:
                if "`endif" in line:
                    in_checks = False
                continue
            code = line.split("//")[0]

            # Reset branches: a changed reset value is mostly equivalent, so none is drawn
            opens = len(re.findall(r"\bbegin\b", code))
            closes = len(re.findall(r"\bend\b", code))
            if reset_depth > 0:
                reset_depth += opens - closes
                continue
            if reset_single:
                reset_single = code.strip() == ""
                continue
            if re.search(r"\bif\s*\(\s*!\s*rst_n", code):
                if opens:
                    reset_depth = opens - closes
                else:
                    reset_single = True
                continue

            if not code.strip() or SKIP.match(code) or "rst_n" in code or \
                    re.match(r"\s*for\s*\(", code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "data" if DATA_WORDS.search(code) and not re.search(r"\b(if|case)\b", code) \
                else "control"
            rows.append((path, number, kind, line))
    return rows


def seeded_bytes(seed, size=1 << 16):
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(seeded_bytes(seed))
    try:
        text = "\n".join(str(i) for i in range(len(items))) + "\n"
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input=text, capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return [items[int(i)] for i in result.stdout.split()]


def mutate(line, seed):
    order = sorted(OPERATORS, key=lambda op: hashlib.sha256(f"{seed}:{op[0]}".encode()).digest())
    code, sep, comment = line.partition("//")
    for _, pattern, replacement in order:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def read_tsv(path, columns):
    """Rows of a tab-separated file with a header line, each as a dict of its columns."""
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = handle.read().splitlines()
    rows = []
    for text in lines[1:]:
        fields = text.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"mutants: unparsed line in {os.path.basename(path)}: {text!r}")
        rows.append(dict(zip(columns, fields)))
    return rows


def read_table():
    # Two rows with one id would share a work folder and clobber each other's copy
    rows = read_tsv(TABLE, COLUMNS)
    ids = [row["id"] for row in rows]
    repeated = sorted({i for i in ids if ids.count(i) > 1}, key=int)
    if repeated:
        sys.exit(f"mutants: rows {' '.join(repeated)} appear more than once in {TABLE}")
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def read_removed():
    return read_tsv(REMOVED, COLUMNS + ["reason"])


def draw(units):
    rows = read_table()
    removed = read_removed()
    next_id = max((int(row["id"]) for row in rows + removed), default=0) + 1
    for unit in units:
        share, test = UNITS[unit]
        live = [row for row in rows if row["unit"] == unit]
        gone = [row for row in removed if row["unit"] == unit]
        want = share - len(live)
        if want <= 0:
            print(f"mutants: {unit} has its {share} rows, rows are never redrawn")
            continue

        # Lines that carry or carried a row are not drawn again
        used = {(row["file"], int(row["line"])) for row in live + gone}
        pool = [c for path in unit_files(unit) for c in candidates(path)
                if (c[0], c[1]) not in used]
        if not pool:
            sys.exit(f"mutants: no candidate lines for {unit}")
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        have_control = sum(1 for row in live if row["kind"] == "control")
        want_control = max(0, min(want, (share + 1) // 2 - have_control))
        salt = f"{unit}:{len(live) + len(gone)}" if live or gone else unit
        picked = shuf_pick(control, want_control, salt + ":control")
        picked += shuf_pick(data, want - len(picked), salt + ":data")
        if len(picked) < want:
            rest = [c for c in pool if c not in picked]
            picked += shuf_pick(rest, want - len(picked), salt + ":rest")
        for path, number, kind, line in picked:
            new = mutate(line, f"{unit}:{number}")
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                         "kind": kind, "old": line.strip(), "new": new.strip(),
                         "test": test, "waiver": "-"})
            next_id += 1
        print(f"mutants: drew {len(picked)} rows for {unit}")
    write_table(rows)


def locate(row, root=ROOT):
    """Where the row's line stands now: its own line, else the one line of its unit's files
    with the same text. Code that moved keeps its mutant; a line that is gone or no longer
    unique is reported as gone."""
    path = os.path.join(root, row["file"])
    number = int(row["line"])
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.read().split("\n")
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return row["file"], number
    found = []
    for name in unit_files(row["unit"]):
        with open(os.path.join(root, name)) as handle:
            for index, text in enumerate(handle, start=1):
                if text.strip() == row["old"]:
                    found.append((name, index))
    return found[0] if len(found) == 1 else None


def relocate():
    rows = read_table()
    for row in rows:
        where = locate(row)
        if where is None:
            print(f"mutants: row {row['id']} line gone, move it to removed.tsv by hand")
        elif where != (row["file"], int(row["line"])):
            print(f"mutants: row {row['id']} moved to {where[0]}:{where[1]}")
            row["file"], row["line"] = where[0], where[1]
    write_table(rows)


def run_one(row, build):
    """Run one row in its own copy of the sources. Only the row's log is kept, in
    <build>/mNN.log, because a copy's bench build takes about 700 MB and the rows would
    otherwise fill the disk."""
    work = os.path.join(build, f"m{int(row['id']):02d}")
    shutil.rmtree(work, ignore_errors=True)
    try:
        return run_copy(row, work)
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run_copy(row, work):
    os.makedirs(work)
    for item in ("rtl", "dv", "syn", "scripts", "Makefile"):
        source = os.path.join(ROOT, item)
        target = os.path.join(work, item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    where = locate(row, work)
    if where is None:
        return row, "line-gone", ""
    path = os.path.join(work, where[0])
    number = where[1]
    with open(path) as handle:
        lines = handle.read().split("\n")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    try:
        result = subprocess.run(["make", "--no-print-directory", row["test"], "BUILD=build",
                                 "JOBS=2"], cwd=work, capture_output=True, text=True,
                                timeout=900)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    log = result.stdout + result.stderr
    with open(work + ".log", "w") as handle:
        handle.write(log)
    # The test ran when its testbench printed a verdict, an assertion or its watchdog fired
    ran = re.search(r"\d+ passed, \d+ failed|Assertion failed|Verilog \$stop|watchdog", log)
    if not ran:
        return row, "no-build", log[-2000:]
    return row, ("killed" if result.returncode != 0 else "survived"), ""


def read_proofs():
    """Rows proved equivalent, each with the make target that runs its proof."""
    return {row["id"]: row["target"] for row in read_tsv(PROOFS, ["id", "target"])}


def prove(target):
    try:
        result = subprocess.run(["make", "--no-print-directory", target], cwd=ROOT,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return False, f"{target}: time-out"
    return result.returncode == 0, (result.stdout + result.stderr)[-2000:]


def run(units, build, workers, test_order):
    rows = [row for row in read_table() if row["unit"] in units]
    missing = [u for u in units if u not in {row["unit"] for row in rows}]
    if missing:
        sys.exit(f"mutants: no rows drawn for {' '.join(missing)}")
    os.makedirs(build, exist_ok=True)
    build = os.path.abspath(build)

    # The proofs take minutes, so they start with the rows instead of after them. A proof's
    # result is only read for a row that survives its test.
    proofs = read_proofs()
    targets = sorted({proofs[row["id"]] for row in rows if row["id"] in proofs})

    # A test's rows are spread evenly over the run, and at each point the slowest test goes
    # first. The first row of a test then leaves the bench's unchanged objects in ccache for
    # the later ones.
    count = {}
    for row in rows:
        count[row["test"]] = count.get(row["test"], 0) + 1
    seen = {}
    keys = []
    for row in rows:
        seen[row["test"]] = seen.get(row["test"], 0) + 1
        order = test_order.index(row["test"]) if row["test"] in test_order else len(test_order)
        keys.append(((seen[row["test"]] - 1) / count[row["test"]], order, int(row["id"])))
    schedule = [row for _, row in sorted(zip(keys, rows), key=lambda item: item[0])]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(targets))) as proof_pool:
        running = {target: proof_pool.submit(prove, target) for target in targets}
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            verdicts = {row["id"]: (verdict, detail) for row, verdict, detail in
                        pool.map(lambda r: run_one(r, build), schedule)}

        results = []
        for row in rows:
            verdict, detail = verdicts[row["id"]]
            waived = row["waiver"] != "-"
            print(f"mutant {row['id']:>3} {row['unit']:<14} {row['file']}:{row['line']} "
                  f"{verdict}{' (waived: ' + row['waiver'] + ')' if waived else ''}")
            if detail:
                print(detail)
            results.append((row, verdict, waived))

        # A survivor with a proof of equivalence passes once its proof target passes
        for index, (row, verdict, waived) in enumerate(results):
            target = proofs.get(row["id"])
            if verdict != "survived" or not target:
                continue
            passed, detail = running[target].result()
            print(f"mutant {row['id']:>3} proof {target}: "
                  f"{'equivalent' if passed else 'not proved'}")
            if not passed:
                print(detail)
            else:
                results[index] = (row, "proved", waived)

    passed = sum(1 for _, verdict, _ in results if verdict in ("killed", "proved"))
    bad = [r for r, verdict, waived in results
           if verdict not in ("killed", "proved") and not waived]
    waived = [r for r, verdict, waived in results
              if verdict not in ("killed", "proved") and waived]
    proved = [r["id"] for r, verdict, _ in results if verdict == "proved"]
    if proved:
        print(f"mutants: rows {' '.join(proved)} survive and are proved equivalent, "
              f"counted as passed")
    if waived:
        print(f"mutants: rows {' '.join(r['id'] for r in waived)} survive and are waived as "
              f"equivalent, counted as skipped")
    print(f"{passed} passed, {len(bad)} failed" + (f", {len(waived)} skipped" if waived else ""))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=["draw", "run", "relocate"])
    parser.add_argument("--units", default="")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--workers", type=int,
                        default=max(1, min(4, (os.cpu_count() or 2) // 2)))
    parser.add_argument("--test-order", default="",
                        help="tests by their wall time in make test, slowest first")
    args = parser.parse_args()
    if args.action == "relocate":
        relocate()
        return 0
    units = args.units.split()
    unknown = [u for u in units if u not in UNITS]
    if unknown or not units:
        sys.exit(f"mutants: unknown or missing units: {' '.join(unknown) or '(none)'}")
    if args.action == "draw":
        draw(units)
        return 0
    return run(units, args.build, args.workers, args.test_order.split())


if __name__ == "__main__":
    sys.exit(main())
