#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys

import equiv_job

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(.*?^endmodule\b[^\n]*\n?", re.S | re.M)
VARIANT = re.compile(r"__[0-9a-f]+$")
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAMETER = re.compile(r"\.(\w+)\((.*?)\)(?:,\s*|$)")


def parse_args():
    parser = argparse.ArgumentParser(
        description="Prove each module of a hierarchical netlist against its RTL, with the "
                    "modules below it as black boxes on both sides.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="file list of the RTL")
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", nargs="+", default=[])
    parser.add_argument("--macro-lib", nargs="*", default=[])
    parser.add_argument("--drop-cells", nargs="*", default=[])
    parser.add_argument("--clock", nargs="+", default=["clk"])
    parser.add_argument("--reset", nargs="*", default=[])
    parser.add_argument("--control-rule", default="off")
    parser.add_argument("--threads", type=int, default=2, help="threads of each proof")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run side by side")
    parser.add_argument("--wall", type=int, default=1800, help="budget of each proof in seconds")
    parser.add_argument("--only", nargs="*", default=[], help="modules of the netlist to prove")
    return parser.parse_args()


def split_modules(text):
    modules = {}
    for match in MODULE.finditer(text):
        modules[match.group(1)] = match.group(0)
    return modules


def children(modules, name):
    """Instances of other modules of the netlist, as instance name and module."""
    found = []
    for match in equiv_job.INSTANCE.finditer(modules[name]):
        cell, instance = match.group(1), match.group(2)
        if cell in modules and cell != name:
            found.append((instance.lstrip("\\").strip(), cell))
    return found


def rtl_name(module):
    return VARIANT.sub("", module.lstrip("\\"))


def parameter_words(text):
    """-G words for the parameters that a box note of the reference gives."""
    words = []
    for name, value in PARAMETER.findall(text):
        sized = re.fullmatch(r"\d+'[sS]?([hdbo])([0-9a-fA-F_]+)", value.strip())
        if sized:
            base = {"h": 16, "d": 10, "b": 2, "o": 8}[sized.group(1)]
            value = str(int(sized.group(2).replace("_", ""), base))
        words += ["-G", f"{name}={value}"]
    return words


def reference(args, module, parameters, boxes, folder):
    """Write the reference of one RTL module, with the given modules as black boxes."""
    os.makedirs(folder, exist_ok=True)
    command = ["gatesyn", "ref", "--top", module]
    for library in args.macro_lib:
        command += ["--lib", library]
    if boxes:
        command += ["--blackbox", " ".join(sorted(boxes)), "--boxes-by-parameters"]
    command += parameters
    command += ["-o", os.path.join(folder, "ref.v"), "--findings", os.path.join(folder, "ref.findings"),
                "-f", args.files]
    with open(os.path.join(folder, "ref.log"), "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        sys.exit(f"equiv_units: no reference for {module}, see {folder}/ref.log")
    with open(os.path.join(folder, "ref.v")) as handle:
        text = handle.read()
    notes = {}
    boxes_path = os.path.join(folder, "ref.v.boxes")
    if os.path.exists(boxes_path):
        with open(boxes_path) as handle:
            for match in BOX_NOTE.finditer(handle.read()):
                notes[match.group(1)] = parameter_words(match.group(3))
    placed = {}
    for match in equiv_job.INSTANCE.finditer(text):
        placed[match.group(2).lstrip("\\").strip()] = match.group(1)
    return placed, notes


def renamed_instances(text, names):
    """Give each instance of a kept module the box name of the reference."""
    def replace(match):
        instance = match.group(2).lstrip("\\").strip()
        if instance not in names:
            return match.group(0)
        start = match.start(1) - match.start(0)
        end = match.end(1) - match.start(0)
        return match.group(0)[:start] + names[instance] + match.group(0)[end:]
    return equiv_job.INSTANCE.sub(replace, text)


def prove(args, name, folder):
    job = os.path.join(folder, "job")
    command = [sys.executable, os.path.join(os.path.dirname(__file__), "equiv_job.py"),
               "--work", job, "--ref", os.path.join(folder, "ref.v"),
               "--netlist", os.path.join(folder, "net.v"), "--top", rtl_name(name),
               "--netlist-top", name.lstrip("\\"),
               "--lib", *args.lib, "--macro-lib", *args.macro_lib,
               "--control-rule", args.control_rule,
               "--threads", str(args.threads), "--wall", str(args.wall)]
    # Each module takes the clocks and resets of the lists that are among its ports.
    with open(os.path.join(folder, "net.v")) as handle:
        header = re.match(r"\s*module\s+\S+?\s*\((.*?)\);", handle.read(), re.S)
    ports = set(re.findall(r"[A-Za-z_][A-Za-z0-9_$]*", header.group(1))) if header else set()
    resets = [word for word in args.reset if word.split("=")[0] in ports]
    if resets:
        command += ["--reset", *resets]
    command += ["--clock", *[clock for clock in args.clock if clock in ports]]
    log_path = os.path.join(folder, "equiv.log")
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if status == 0:
            status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=job, stdout=log,
                                    stderr=subprocess.STDOUT).returncode
    code = None
    try:
        with open(os.path.join(job, "report.json")) as handle:
            code = json.load(handle).get("exit_code")
    except (OSError, ValueError):
        pass
    verdict = {0: "proved", 1: "differed", 2: "no answer"}.get(code, "failed to run")
    if code is None or code != status:
        verdict = "failed to run" if code is None else verdict
    with open(os.path.join(folder, "verdict"), "w") as handle:
        handle.write(verdict + "\n")
    return name, verdict


def main():
    args = parse_args()
    work = os.path.realpath(args.work)
    with open(args.netlist) as handle:
        netlist, dropped = equiv_job.drop_physical(handle.read(), args.drop_cells)
    for cell, count in sorted(dropped.items()):
        print(f"equiv_units: dropped {count} instances of {cell}")
    modules = split_modules(netlist)
    if args.top not in modules:
        sys.exit(f"equiv_units: no module {args.top} in {args.netlist}")

    # From the top down, the reference of each module names the parameters of the modules
    # below it, and its instance names pair them with the variants of the netlist.
    parameters = {args.top: []}
    order = []
    pending = [args.top]
    while pending:
        name = pending.pop(0)
        if name in order:
            continue
        order.append(name)
        below = children(modules, name)
        folder = os.path.join(work, rtl_name(name) if name == args.top else name.lstrip("\\"))
        shutil.rmtree(folder, ignore_errors=True)
        placed, notes = reference(args, rtl_name(name), parameters[name],
                                  {rtl_name(cell) for _, cell in below}, folder)
        names = {}
        for instance, cell in below:
            if instance not in placed:
                sys.exit(f"equiv_units: instance {instance} of {name} is not in its reference")
            names[instance] = placed[instance]
            words = notes.get(placed[instance], [])
            if parameters.setdefault(cell, words) != words:
                sys.exit(f"equiv_units: {cell} stands for two sets of parameters")
            pending.append(cell)
        text = renamed_instances(modules[name], names)
        with open(os.path.join(folder, "net.v"), "w") as handle:
            handle.write(text)
        with open(os.path.join(folder, "unit.txt"), "w") as handle:
            handle.write(f"{name}\t{rtl_name(name)}\t{' '.join(parameters[name])}\n")

    chosen = [name for name in order if not args.only or name in args.only or rtl_name(name) in args.only]
    folders = {name: os.path.join(work, rtl_name(name) if name == args.top else name.lstrip("\\"))
               for name in chosen}
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, args, name, folders[name]) for name in chosen]
        for future in concurrent.futures.as_completed(futures):
            name, verdict = future.result()
            verdicts[name] = verdict
            print(f"{name}: {verdict}", flush=True)

    with open(os.path.join(work, "verdicts.txt"), "w") as handle:
        for name in order:
            if name in verdicts:
                handle.write(f"{name}\t{verdicts[name]}\n")
    failed = [name for name, verdict in verdicts.items() if verdict != "proved"]
    print(f"equiv_units: {len(verdicts) - len(failed)} of {len(verdicts)} modules proved")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
