#!/usr/bin/env python3
"""Synthesize and time the blocks of syn/blocks on ASAP7 and write the summary table."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

BOUNDARY_DELAY_PS = 150
REGIONS = 96 * 80
COLUMNS = 96
MACROS = ("fakeregfile_64x64",)


class FlowError(Exception):
    pass


def read_blocks(path):
    blocks = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3:
            raise FlowError(f"{path}: cannot parse '{line}'")
        name, params, boxes = fields
        blocks[name] = {
            "params": params,
            "boxes": [] if boxes == "-" else boxes.split(","),
        }
    return blocks


def flow_environment():
    if not os.environ.get("FLOW_HOME"):
        raise FlowError("FLOW_HOME is not set")
    return dict(os.environ, SYN_BOUNDARY_DELAY=str(BOUNDARY_DELAY_PS))


def run_tool(command, env, log, what):
    with open(log, "w") as log_file:
        result = subprocess.run(command, env=env, stdout=log_file, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    if result.returncode != 0:
        raise FlowError(f"{what} failed (exit {result.returncode}), see {log}")


def synthesize(name, block, env, out_root, ram_macros=True):
    out = out_root / name
    out.mkdir(parents=True, exist_ok=True)
    for stale in ("netlist.v", "stat.txt", "paths.txt", "timing.rpt", "model.lib"):
        (out / stale).unlink(missing_ok=True)
    block_env = dict(env, SYN_TOP=name, SYN_PARAMS=block["params"],
                     SYN_BOXES=",".join(block["boxes"]) or "-", SYN_OUT=str(out),
                     SYN_RAM_MACROS="1" if ram_macros else "0")
    start = time.monotonic()
    run_tool(["yosys", "-q", "-l", str(out / "yosys.log"), "-c", "syn/synth_block.tcl"],
             block_env, out / "yosys.out", f"yosys {name}")
    return time.monotonic() - start


BOX_INSTANCE = re.compile(r"^  (\w+) #\(\n((?:    \.\w+\([^)]*\),?\n)*)  \) ", re.MULTILINE)
BOX_PARAMETER = re.compile(r"\.(\w+)\(32'b([01]+)\)")

# Buses that a block only passes between its ports and its kept children.
# The matrix carries the discriminator, TDC and injection bits this way (over
# 860,000 at FINE_W 4), and OpenSTA stalls on that many ports, so they are
# left out of its timing run. The column's own run times these buses at its
# ports.
PIXEL_BUSES = ("i_disc", "i_tdc_hit", "i_tdc_code", "o_inject")
PASS_THROUGH = {"sgr_matrix": PIXEL_BUSES, "sgr_top": PIXEL_BUSES}


def sta_netlist(out, name, blocks):
    """Write the netlist OpenSTA reads: kept children checked and without
    parameters, pass-through buses left out."""
    boxes = blocks[name]["boxes"]

    def check(match):
        module = match.group(1)
        if module not in boxes:
            raise FlowError(f"{name}: unexpected parameterized instance of {module}")
        values = {key: int(bits, 2) for key, bits in BOX_PARAMETER.findall(match.group(2))}
        for param in blocks[module]["params"].split(","):
            if param == "-":
                continue
            key, value = param.split("=")
            if values.get(key) != int(value):
                raise FlowError(f"{name}: {module} instance has {key}={values.get(key)}, "
                                f"but its block is synthesized with {param}")
        return f"  {module} "

    text = BOX_INSTANCE.sub(check, (out / "netlist.v").read_text())
    for bus in PASS_THROUGH.get(name, ()):
        text, removed = re.subn(rf"^\s+(input|output|wire) \[\d+:0\] {bus};\n|"
                                rf"^\s+\.{bus}\({bus}(\[\d+:\d+\])?\),?\n", "", text,
                                flags=re.MULTILINE)
        text, header = re.subn(rf"(^module {name}\(.*), {bus}\b", r"\1", text,
                               count=1, flags=re.MULTILINE)
        if removed == 0 or header != 1:
            raise FlowError(f"{name}: pass-through bus {bus} not found in the netlist")
    (out / "sta_netlist.v").write_text(text)


INSTANCE_PARAMETER = re.compile(r"^    \.(\w+)\((\d+)'b([01]+)\),?$")


def gate_netlist(top, params, name, blocks, env, out_root, jobs):
    """Write one netlist of TOP in which each kept child of syn/blocks is a module
    of its own, synthesized once for the parameters that its instances get. The
    RAMs stay flops, because the register file macro has no simulation model
    with its ports."""
    start = time.monotonic()
    found = {top: params}
    done = []

    def kept(module):
        return blocks[module]["boxes"] if module in blocks else []

    def submit(pool, module):
        run_env = dict(env, SYN_NETLIST_NAME=name) if module == top else env
        return pool.submit(synthesize, module, {"params": found[module], "boxes": kept(module)},
                           run_env, out_root, False)

    def strip_parameters(module):
        """Drop the parameters of the kept instances and return the children found."""
        children = []

        def strip(match):
            child = match.group(1)
            if child not in kept(module):
                raise FlowError(f"{module}: unexpected parameterized instance of {child}")
            values = []
            for line in match.group(2).splitlines():
                value = INSTANCE_PARAMETER.match(line)
                if not value:
                    raise FlowError(f"{module}: cannot parse parameter '{line}'")
                values.append(f"{value.group(1)}={int(value.group(3), 2)}")
            values = ",".join(values) or "-"
            if found.setdefault(child, values) != values:
                raise FlowError(f"{child}: instances with different parameters")
            return f"  {child} "

        text = BOX_INSTANCE.sub(strip, (out_root / module / "netlist.v").read_text())
        (out_root / module / "gate.v").write_text(text)
        for child in re.findall(r"^  (\w+) \S+\s+\($", text, flags=re.MULTILINE):
            if child in kept(module) and child not in children:
                found.setdefault(child, "-")
                children.append(child)
        return children

    # A child starts as soon as its parent's netlist gives its parameters
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {submit(pool, top): top}
        while running:
            finished, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                module = running.pop(future)
                print(f"synth {module}: {future.result():.0f} s", flush=True)
                done.append(module)
                for child in strip_parameters(module):
                    if child not in done and child not in running.values():
                        running[submit(pool, child)] = child

    with open(out_root / "netlist.v", "w") as joined:
        for module in done:
            joined.write((out_root / module / "gate.v").read_text())
    return time.monotonic() - start


UNTIMED_LINE = re.compile(r"^Warning: There (?:are|is) (\d+) unconstrained endpoints?\.$")
UNTIMED_PIN = re.compile(r"^  \S+$")


def time_block(name, block, env, out_root):
    out = out_root / name
    models = []
    for box in block["boxes"]:
        model = out_root / box / "model.lib"
        if not model.is_file():
            raise FlowError(f"{name}: no timing model of {box}")
        models.append(str(model))
    block_env = dict(env, SYN_TOP=name, SYN_OUT=str(out), SYN_MODELS=" ".join(models))
    start = time.monotonic()
    run_tool(["sta", "-no_init", "-no_splash", "-exit", "syn/sta_block.tcl"], block_env,
             out / "sta.log", f"sta {name}")
    # Endpoints with no constraint, less the pins of the buses left out
    untimed = 0
    for line in (out / "sta.log").read_text().splitlines():
        match = UNTIMED_PIN.match(line)
        if match:
            if not any(f"/{bus}[" in line for bus in PASS_THROUGH.get(name, ())):
                untimed += 1
        elif not UNTIMED_LINE.match(line):
            raise FlowError(f"sta {name}: {line}")
    return time.monotonic() - start, untimed


STAT_CELLS = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?cells$")
STAT_CELL = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?(\S+)$")
STAT_AREA = re.compile(r"^\s+Chip area for module '\\(\S+)': ([0-9.]+)$")
STAT_OTHER = re.compile(
    r"^(|Found gzip magic in file .*|\d+\. Printing statistics\.|=== \S+ ===|\s+[+|].*|"
    r"\s+\d+\s+(-\s+)?(wires|wire bits|public wires|public wire bits|ports|port bits|memories|"
    r"memory bits|processes)|\s+Area for cell type \\\S+ is unknown!|"
    r"\s+of which used for sequential elements: .*)$")
PATH_LINE = re.compile(r"^path (-?[0-9.]+) (\d+) (\S+) (\S+)$")
FLOP_LINE = re.compile(r"^\s+DFF\S+\s+(\S+)\s+\($")
FLOP_NAME = re.compile(r"^\\(\S+?)((?:\[\d+\])*)_reg$")
PERIOD_LINE = re.compile(r"^period (\d+)$")


def parse_stat(path, name, boxes):
    cells = area = None
    flops = box_cells = macros = 0
    in_cells = False
    for line in path.read_text().splitlines():
        match = STAT_CELLS.match(line)
        if match:
            cells = int(match.group(1))
            in_cells = True
            continue
        match = STAT_AREA.match(line)
        if match and match.group(1) == name:
            area = float(match.group(2))
            continue
        match = STAT_CELL.match(line)
        if in_cells and match:
            count, cell = int(match.group(1)), match.group(2)
            if cell in boxes:
                box_cells += count
            elif cell in MACROS:
                macros += count
            elif cell.startswith("DFF"):
                flops += count
            continue
        in_cells = False
        if not STAT_OTHER.match(line):
            raise FlowError(f"{path}: cannot parse '{line}'")
    if area is None and cells == box_cells:
        area = 0.0
    if cells is None or area is None:
        raise FlowError(f"{path}: no cell count or area for {name}")
    return {"cells": cells - box_cells - macros, "flops": flops, "macros": macros, "area": area}


def parse_paths(path):
    period = None
    paths = []
    for line in path.read_text().splitlines():
        match = PERIOD_LINE.match(line)
        if match and period is None:
            period = int(match.group(1))
            continue
        match = PATH_LINE.match(line)
        if not match:
            raise FlowError(f"{path}: cannot parse '{line}'")
        paths.append({
            "slack": float(match.group(1)),
            "depth": int(match.group(2)),
            "start": match.group(3),
            "end": match.group(4),
        })
    if period is None or not paths:
        raise FlowError(f"{path}: no clock period or no timing paths")
    return period, paths


BUDGET_LINE = re.compile(r"^(input|output) (\S+) (\w+)(?:\[\d+\])? (-?[0-9.]+)$")
DELAY_LINE = re.compile(r"^(\w+) (\w+) (input|output) (\d+)$")


def read_budgets(path, boxes, budgets):
    """Worst arrival at each input and worst required margin at each output of
    the kept children, as their parent drives and loads them."""
    for line in path.read_text().splitlines():
        match = BUDGET_LINE.match(line)
        if not match:
            raise FlowError(f"{path}: cannot parse '{line}'")
        kind, cell, port, delay = match.groups()
        if cell in boxes:
            key = (cell, port, kind)
            budgets[key] = max(budgets.get(key, 0.0), float(delay))


def read_port_delays(path):
    delays = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = DELAY_LINE.match(line)
        if not match:
            raise FlowError(f"{path}: cannot parse '{line}'")
        block, port, kind, delay = match.groups()
        delays[(block, port, kind)] = int(delay)
    return delays


def write_port_delays(path, budgets, assumed, parents):
    """Rewrite the port delays of the children of the blocks just timed and keep the rest."""
    lines = [
        "# Port delays beyond the default, in ps: <block> <port> <input|output> <delay>",
        "# Written by syn/synth.py --write-port-delays from the parents' timing runs: an input",
        "# gets the latest arrival at that pin in its parent, an output the time its loads in",
        "# the parent need after it, both rounded up to 10 ps.",
    ]
    delays = {key: delay for key, delay in assumed.items() if key[0] not in parents}
    for key, delay in budgets.items():
        delays[key] = int(-(-delay // 10) * 10)
    for (block, port, kind), delay in sorted(delays.items()):
        if delay > BOUNDARY_DELAY_PS:
            lines.append(f"{block} {port} {kind} {delay}")
    path.write_text("\n".join(lines) + "\n")


def flop_groups(netlist):
    """Flops of a netlist by register, named after the register they implement."""
    groups = {}
    for line in netlist.read_text().splitlines():
        match = FLOP_LINE.match(line)
        if not match:
            continue
        name = FLOP_NAME.match(match.group(1))
        register = name.group(1) if name else "(unnamed)"
        groups[register] = groups.get(register, 0) + 1
    return groups


def cost_review(results, out_root):
    lines = []
    if "sgr_region" in results:
        groups = flop_groups(out_root / "sgr_region" / "netlist.v")
        storage = {name: count for name, count in groups.items() if name.endswith("_mem")}
        lines += ["", "## Region flops", "",
                  f"{sum(groups.values())} flops per region, of which {sum(storage.values())} "
                  f"hold the buffer entries (the _mem arrays).", "",
                  "| Register | Flops |", "|---|---:|"]
        for name, count in sorted(groups.items(), key=lambda item: -item[1])[:12]:
            lines.append(f"| {name} | {count} |")
    if "sgr_event_builder" in results:
        groups = flop_groups(out_root / "sgr_event_builder" / "netlist.v")
        merged = {}
        for name, count in groups.items():
            key = re.sub(r"\[\d+\]", "[*]", name)
            merged[key] = merged.get(key, 0) + count
        column = sum(count for name, count in merged.items() if "g_column[*]" in name)
        builder = results["sgr_event_builder"]
        lines += ["", "## Event builder flops", "",
                  f"{builder['flops']} flops and {builder['cells']} cells in the event builder, "
                  f"of which {column} flops sit in per-column logic of the merge tree "
                  f"(generate block g_column).", "",
                  "| Register (all instances) | Flops |", "|---|---:|"]
        for name, count in sorted(merged.items(), key=lambda item: -item[1])[:10]:
            lines.append(f"| {name} | {count} |")
    return lines


def write_report(results, over, assumed, out_root, complete, period, jobs, wall, fine_w):
    lines = [
        "# Synthesis at the slow corner" + (f", FINE_W {fine_w}" if fine_w else ""),
        "",
        f"ASAP7 RVT cells, SS corner NLDM libraries, clock {period} ps, default port delay "
        f"{BOUNDARY_DELAY_PS} ps. Area is in square micrometres. This run of make synth took "
        f"{wall / 60:.1f} minutes with {jobs} parallel jobs on a {os.cpu_count()}-core machine.",
        "",
        "Depth counts the cells on the worst path, a kept child counting as one. Untimed "
        "counts endpoints without a constraint, which are constant bits (the column index "
        "in each column record).",
        "",
        "| Block | Cells | Flops | Area | Worst slack (ps) | Depth | Worst path start "
        "| Worst path end | Untimed |",
        "|---|---:|---:|---:|---:|---:|---|---|---:|",
    ]
    for name, result in results.items():
        worst = result["paths"][0]
        lines.append(f"| {name} | {result['cells']} | {result['flops']} | "
                     f"{result['area']:.1f} | {worst['slack']:.0f} | {worst['depth']} | "
                     f"{worst['start']} | {worst['end']} | {result['untimed']} |")
    with_macros = [name for name, result in results.items() if result["macros"]]
    if with_macros:
        lines.append("")
        for name in with_macros:
            lines.append(f"{name} holds {results[name]['macros']} register file macros "
                         f"({', '.join(MACROS)}), counted in its area but not in its cells or "
                         f"flops. The macro library has one typical corner, timed here with the "
                         f"slow-corner cells.")

    if complete:
        per_column = ("sgr_column", "sgr_column_base")
        periphery = [name for name in results if name != "sgr_region" and name not in per_column]
        total = {}
        for key in ("cells", "flops", "area"):
            total[key] = (results["sgr_region"][key] * REGIONS +
                          sum(results[name][key] for name in per_column) * COLUMNS +
                          sum(results[name][key] for name in periphery))
        lines += [
            "",
            f"Chip estimate (region x {REGIONS}, column and column base x {COLUMNS}, periphery and matrix "
            f"once): {total['cells']:,} cells, {total['flops']:,} flops, "
            f"{total['area'] / 1e6:.2f} mm2.",
        ]

    if over:
        lines += ["", "## Port budgets exceeded", "",
                  "Ports whose parent drives or loads them later than their own run assumes. "
                  "Their block results are optimistic until syn/port_delays is rewritten "
                  "(make synth SYNTH_FLAGS=--write-port-delays) and the block is run again.", "",
                  "| Block | Port | Kind | Assumed (ps) | In the parent (ps) |",
                  "|---|---|---|---:|---:|"]
        for (block, port, kind), delay in sorted(over.items()):
            lines.append(f"| {block} | {port} | {kind} | "
                         f"{assumed.get((block, port, kind), BOUNDARY_DELAY_PS)} | {delay:.0f} |")

    lines += cost_review(results, out_root)

    failing = {name: result for name, result in results.items()
               if result["paths"][0]["slack"] < 0}
    for name, result in failing.items():
        lines += ["", f"## {name} failing paths", "",
                  "| Slack (ps) | Depth | Start | End |", "|---:|---:|---|---|"]
        for path in result["paths"]:
            if path["slack"] < 0:
                lines.append(f"| {path['slack']:.0f} | {path['depth']} | {path['start']} | "
                             f"{path['end']} |")
    text = "\n".join(lines) + "\n"
    (out_root / "report.md").write_text(text)
    print(text, end="")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", default="", help="comma-separated blocks, default all")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/synth")
    parser.add_argument("--write-port-delays", action="store_true",
                        help="rewrite syn/port_delays from the parents' timing runs "
                             "(ignored with --fine-w)")
    parser.add_argument("--fine-w", type=int,
                        help="run only the blocks whose parameters name FINE_W, at this FINE_W")
    parser.add_argument("--reuse", action="store_true",
                        help="time the netlists of an earlier run instead of synthesizing")
    parser.add_argument("--netlist", metavar="TOP",
                        help="only write the netlist of TOP for simulation, its kept children "
                             "as modules of their own")
    parser.add_argument("--params", default="-", help="parameters of the --netlist top")
    parser.add_argument("--name", help="module name of the --netlist netlist")
    args = parser.parse_args()

    if args.netlist:
        try:
            seconds = gate_netlist(args.netlist, args.params, args.name or args.netlist,
                                   read_blocks(Path("syn/blocks")), flow_environment(),
                                   Path(args.out), args.jobs)
        except FlowError as error:
            print(f"synth.py: {error}", file=sys.stderr)
            return 1
        print(f"netlist {args.netlist}: {seconds:.0f} s")
        return 0

    start = time.monotonic()
    out_root = Path(args.out)
    try:
        blocks = read_blocks(Path("syn/blocks"))
        env = flow_environment()
        selected = [name for name in args.blocks.split(",") if name] or list(blocks)
        for name in selected:
            if name not in blocks:
                raise FlowError(f"unknown block {name}")
        if args.fine_w:
            blocks = {name: dict(block, params=re.sub(r"FINE_W=\d+", f"FINE_W={args.fine_w}",
                                                      block["params"]))
                      for name, block in blocks.items() if "FINE_W=" in block["params"]}
            selected = [name for name in selected if name in blocks]
            if not selected:
                print("make synth: no selected block depends on FINE_W")
                return 0

        # A kept child needs its timing model, so run it first if it has none
        order = []

        def add(name):
            for box in blocks[name]["boxes"]:
                if box not in order and (box in selected or
                                         not (out_root / box / "model.lib").is_file()):
                    add(box)
            if name not in order:
                order.append(name)

        for name in selected:
            add(name)

        if not args.reuse:
            with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
                jobs = {name: pool.submit(synthesize, name, blocks[name], env, out_root)
                        for name in order}
                for name in order:
                    print(f"synth {name}: {jobs[name].result():.0f} s", flush=True)

        results = {}
        budgets = {}
        for name in order:
            sta_netlist(out_root / name, name, blocks)
            seconds, untimed = time_block(name, blocks[name], env, out_root)
            print(f"sta {name}: {seconds:.0f} s", flush=True)
            result = parse_stat(out_root / name / "stat.txt", name, blocks[name]["boxes"])
            period, result["paths"] = parse_paths(out_root / name / "paths.txt")
            result["untimed"] = untimed
            if blocks[name]["boxes"]:
                read_budgets(out_root / name / "budgets.txt", blocks[name]["boxes"], budgets)
            results[name] = result

        assumed = read_port_delays(Path("syn/port_delays"))
        if args.write_port_delays and not args.fine_w:
            children = {box for name in order for box in blocks[name]["boxes"]}
            write_port_delays(Path("syn/port_delays"), budgets, assumed, children)
        over = {key: delay for key, delay in budgets.items()
                if delay > assumed.get(key, BOUNDARY_DELAY_PS) + 10}
        complete = set(blocks) <= set(results) and not args.fine_w
        write_report(results, over, assumed, out_root, complete, period, args.jobs,
                     time.monotonic() - start, args.fine_w)
    except FlowError as error:
        print(f"make synth: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
