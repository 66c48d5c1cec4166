"""Split an elaborated whole build into one synthesis job a unit plus one for the top."""

import os
import re
import sys

# Cells of these kinds count by their width when jobs are ordered by size
WIDTH_PARAMETERS = ("\\Y_WIDTH", "\\WIDTH", "\\A_WIDTH")


def read_modules(path):
    modules = {}
    attributes = []
    module = None
    cell = None
    with open(path) as rtlil:
        for line in rtlil:
            words = line.split()
            if not words:
                continue
            if line.startswith("attribute "):
                attributes.append(words[1])
            elif line.startswith("module "):
                module = {"cells": [], "size": 0, "blackbox": "\\blackbox" in attributes}
                modules[words[1]] = module
                attributes = []
            elif line.startswith("end"):
                module = None
            elif module is not None and words[0] == "cell":
                cell = {"type": words[1], "name": words[2], "size": 1}
                module["cells"].append(cell)
            elif cell is not None and words[0] == "parameter" and words[1] in WIDTH_PARAMETERS:
                cell["size"] = max(cell["size"], int(words[-1]) if words[-1].isdigit() else 1)
    return modules


def subtree_size(modules, name):
    total = 0
    for cell in modules[name]["cells"]:
        child = modules.get(cell["type"])
        if child is None:
            total += cell["size"]
        elif not child["blackbox"]:
            total += subtree_size(modules, cell["type"])
    return total


def plain(name):
    return re.sub(r"[^A-Za-z0-9]+", "_", name).strip("_")


def main():
    rtlil, top, jobs_dir = sys.argv[1:4]
    modules = read_modules(rtlil)

    # The wrapper holds exactly one instance of ime_top, whose children are the units
    top_id = "\\" + top
    inner = [c for c in modules[top_id]["cells"]
             if c["type"] in modules and not modules[c["type"]]["blackbox"]]
    if len(inner) != 1:
        sys.exit(f"split: {top} has {len(inner)} module instances, expected one ime_top")
    inner_id = inner[0]["type"]

    units = []
    for cell in modules[inner_id]["cells"]:
        child = modules.get(cell["type"])
        if child is None or child["blackbox"]:
            continue
        job = plain(cell["name"])
        base = cell["type"].lstrip("\\").split("$")[0]
        units.append((job, cell["type"], f"{base}_{job}", subtree_size(modules, cell["type"])))

    names = [u[2] for u in units]
    taken = {m.lstrip("\\") for m in modules}
    clashes = sorted({n for n in names if names.count(n) > 1 or n in taken})
    if clashes:
        sys.exit("split: job module names clash: " + " ".join(clashes))
    if "top" in [u[0] for u in units]:
        sys.exit("split: a unit instance is named top")

    # Each job's checkpoint goes where the flow's canonicalize step would write it
    def checkpoint(job):
        folder = f"{jobs_dir}/{job}/results/asap7/{job}/base"
        os.makedirs(folder, exist_ok=True)
        return f"{folder}/1_1_yosys_canonicalize.rtlil"

    script = [f"read_rtlil {rtlil}"]
    for job, module, name, size in units:
        script += [f"rename {module} {name}", f"chtype -map {module} {name}"]
    script.append("design -save full")
    for job, module, name, size in units:
        script += [f"hierarchy -top {name}", f"write_rtlil {checkpoint(job)}", "design -load full"]

    # The top job keeps ime_top as its own module, as the whole run does, and sees the
    # units as boxes of zero cost so that the flow's size-based ungrouping can run.
    unit_names = " ".join(names)
    script += [
        f"blackbox {unit_names}",
        f"setattr -mod -set gate_cost_equivalent 0 " + " ".join("=" + n for n in names),
        f"setattr -mod -set keep_hierarchy 1 {inner_id}",
        f"hierarchy -top {top}",
        f"write_rtlil {checkpoint('top')}",
    ]
    with open(f"{jobs_dir}/split.ys", "w") as out:
        out.write("\n".join(script) + "\n")

    # Largest first
    with open(f"{jobs_dir}/jobs.txt", "w") as out:
        for job, module, name, size in sorted(units, key=lambda u: -u[3]):
            out.write(f"{job} {name} {size}\n")
        out.write(f"top {top} 0\n")


if __name__ == "__main__":
    main()
