"""Check the job netlists of a whole build before the flow joins them, and sum their areas."""

import re
import sys

INSTANCE = re.compile(r"^  (\S+)\s+(\S+)\s*\($")
CHIP_AREA = re.compile(r"Chip area for (?:top )?module '.*': ([0-9.]+)")
SEQUENTIAL = re.compile(r"of which used for sequential elements: ([0-9.]+)")
UNKNOWN = re.compile(r"Area for cell type \\?(\S+) is unknown")


def read_netlist(path):
    modules = {}
    module = None
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                module = line.split()[1].split("(")[0].lstrip("\\")
                modules[module] = []
            elif line.startswith("endmodule"):
                module = None
            elif module is not None:
                match = INSTANCE.match(line)
                if match:
                    modules[module].append(match.group(1).lstrip("\\"))
    return modules


def main():
    top, jobs_dir, stat_out = sys.argv[1:4]
    with open(f"{jobs_dir}/jobs.txt") as listing:
        jobs = [line.split()[0] for line in listing if line.strip()]

    # Every module is defined once, in one job
    defined = {}
    instances = {}
    for job in jobs:
        netlist = f"{jobs_dir}/{job}/results/asap7/{job}/base/1_2_yosys.v"
        for module, types in read_netlist(netlist).items():
            if module in defined:
                sys.exit(f"join: module {module} is defined in {defined[module]} and {netlist}")
            defined[module] = netlist
            instances[module] = types
    if top not in defined:
        sys.exit(f"join: no job defines {top}")

    # Every module is used below the top, and every cell is counted from the top down
    used = {top}
    counts = {}

    def leaf_cells(module):
        if module not in counts:
            total = 0
            for cell_type in instances[module]:
                if cell_type in defined:
                    used.add(cell_type)
                    total += leaf_cells(cell_type)
                else:
                    total += 1
            counts[module] = total
        return counts[module]

    cells = leaf_cells(top)
    unused = sorted(set(defined) - used)
    if unused:
        sys.exit("join: modules outside the hierarchy of " + top + ": " + " ".join(unused))

    # A cell without a library area in a job's statistics is a unit of another job
    stats = {}
    for job in jobs:
        with open(f"{jobs_dir}/{job}/reports/asap7/{job}/base/synth_stat.txt") as text:
            stats[job] = text.read()
        missing = sorted(set(UNKNOWN.findall(stats[job])) - set(defined))
        if missing:
            sys.exit(f"join: no job defines {' '.join(missing)}, used in job {job}")

    # Area of the whole build, from each job's statistics
    area = 0.0
    sequential = 0.0
    with open(stat_out, "w") as out:
        for job in jobs:
            stat = f"{jobs_dir}/{job}/reports/asap7/{job}/base/synth_stat.txt"
            content = stats[job]
            areas = CHIP_AREA.findall(content)
            sequentials = SEQUENTIAL.findall(content)
            if not areas or not sequentials:
                sys.exit(f"join: {stat} lacks the chip area")
            area += float(areas[-1])
            sequential += float(sequentials[-1])
            out.write(f"==== job {job}\n\n{content}\n")
        out.write(f"=== {top}, joined from {len(jobs)} jobs ===\n\n")
        out.write(f"   Standard cells and macros: {cells}\n")
        out.write(f"   Chip area for top module '\\{top}': {area:.6f}\n")
        out.write(f"     of which used for sequential elements: {sequential:.6f}\n")
    print(f"join: {len(jobs)} jobs, {len(defined)} modules, {cells} cells, area {area:.1f}")


if __name__ == "__main__":
    main()
