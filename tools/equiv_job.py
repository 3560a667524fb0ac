#!/usr/bin/env python3
import argparse
import fnmatch
import gzip
import os
import re
import shutil
import sys

# A cell instance in a flat netlist: cell type, instance name, the text of its connections.
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\].]*)\s*\((.*?)\);",
                      re.S | re.M)
CONNECTION = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)


def parse_args():
    parser = argparse.ArgumentParser(description="Lay out one eqcheck job and its inputs.")
    parser.add_argument("--work", required=True, help="work folder of the checker")
    parser.add_argument("--ref", required=True, help="reference written by gatesyn ref")
    parser.add_argument("--netlist", required=True, help="netlist to prove")
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist-top", help="top module of the netlist, if it differs from --top")
    parser.add_argument("--ref-extra", nargs="*", default=[], help="more files of the reference")
    parser.add_argument("--netlist-extra", nargs="*", default=[], help="more files of the netlist")
    parser.add_argument("--lib", nargs="+", default=[], help="cell libraries")
    parser.add_argument("--macro-lib", nargs="*", default=[], help="macro libraries, compared at their pins")
    parser.add_argument("--clock", nargs="*", default=["clk"], help="clocks, none for a module without one")
    parser.add_argument("--hints", nargs="*", default=[], help="stage folders of synthesis")
    parser.add_argument("--drop-cells", nargs="*", default=[],
                        help="patterns of physical-only cells, dropped where they have no connection")
    parser.add_argument("--control-rule", default="off")
    parser.add_argument("--reset", nargs="*", default=[], help="reset inputs and their active values, as NAME=0")
    parser.add_argument("--reset-cycles", type=int, default=4, help="ticks for which the reset is held")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600)
    return parser.parse_args()


def liberty_outputs(paths):
    """Output pins and buses of each cell of the macro libraries, with their widths."""
    outputs = {}
    for path in paths:
        text = read_text(path)
        widths = {match.group(1): int(match.group(2)) for match in
                  re.finditer(r"\btype\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?bit_width\s*:\s*(\d+)", text)}
        for cell in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)", text):
            end = text.find("\ncell", cell.end())
            body = text[cell.end():end if end > 0 else len(text)]
            pins = {}
            for pin in re.finditer(r"\b(pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)\s*\{([^{}]*)", body):
                if not re.search(r"direction\s*:\s*\"?output", pin.group(3)):
                    continue
                bus_type = re.search(r"bus_type\s*:\s*\"?(\w+)", pin.group(3))
                if pin.group(1) == "pin":
                    pins[pin.group(2)] = 1
                elif bus_type and bus_type.group(1) in widths:
                    pins[pin.group(2)] = widths[bus_type.group(1)]
                else:
                    sys.exit(f"equiv_job: no width for bus {pin.group(2)} of {cell.group(1)} in {path}")
            outputs[cell.group(1)] = pins
    return outputs


def drop_physical(text, patterns):
    """Remove instances of physical-only cells. One with a connection stops the run."""
    dropped = {}

    def replace(match):
        cell, name, body = match.groups()
        if not any(fnmatch.fnmatchcase(cell, pattern) for pattern in patterns):
            return match.group(0)
        if body.strip():
            sys.exit(f"equiv_job: {name} of physical-only cell {cell} has connections: {body.strip()[:80]}")
        dropped[cell] = dropped.get(cell, 0) + 1
        return ""

    return INSTANCE.sub(replace, text), dropped


def instance_names(text, cells):
    return {match.group(2) for match in INSTANCE.finditer(text) if match.group(1) in cells}


def cut_boxes(text, outputs, chosen):
    """Take the chosen macros out of a flat design and leave their outputs at x."""
    cut = []
    declarations = []

    def replace(match):
        cell, name, body = match.groups()
        if cell not in outputs or not chosen(name):
            return match.group(0)
        cut.append(name)
        ties = []
        for pin, net in CONNECTION.findall(body):
            if pin not in outputs[cell] or not net:
                continue
            width = outputs[cell][pin]
            plain = re.fullmatch(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*", net)
            declared = re.search(r"^\s*wire\s+(?:\[[^]]*\]\s+)?" + re.escape(net) + r"\s*;", text, re.M)
            if plain and not declared:
                declarations.append(f"  wire [{width - 1}:0] {net} ;\n")
            ties.append(f"  assign {net} = {width}'b{'x' * width};")
        return "\n".join(ties)

    text = INSTANCE.sub(replace, text)
    if declarations:
        header = re.search(r"^\s*module\s[^;]*;\n", text, re.M)
        text = text[:header.end()] + "".join(declarations) + text[header.end():]
    return text, cut


def read_text(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:2] == b"\x1f\x8b":
        data = gzip.decompress(data)
    return data.decode()


def trim_ladder(folder, cut, outputs):
    """Cut the same macros out of the early stages, or leave such a stage out of the ladder.

    A stage whose boxes differ from those of the reference makes the checker drop the whole
    ladder. Up to the last stage that names a cut macro, each plain stage loses those macros as
    the reference did, and a packed stage, or one that does not name them all by their flat
    names, is left out. The hints guide the search and are not believed, so either keeps the
    proof sound.
    """
    ladder_path = os.path.join(folder, "ladder.txt")
    if not cut or not os.path.exists(ladder_path):
        return [], []
    with open(ladder_path) as handle:
        lines = handle.readlines()
    stages = [line.split("\t") for line in lines if line.startswith("stage\t")]
    names = {name.lstrip("\\") for name in cut}
    last = -1
    texts = {}
    for index, stage in enumerate(stages):
        texts[stage[1]] = read_text(os.path.join(folder, stage[2]))
        if any(name in texts[stage[1]] for name in names):
            last = index
    left_out = []
    trimmed = []
    for stage in stages[:last + 1]:
        # A packed stage refers back to its own earlier text by offset, so it is never edited.
        if texts[stage[1]].startswith("//short"):
            left_out.append(stage[1])
            continue
        text, done = cut_boxes(texts[stage[1]], outputs, lambda name: name.lstrip("\\") in names)
        if not done or any(name in text for name in names):
            left_out.append(stage[1])
            continue
        with open(os.path.join(folder, stage[2]), "w") as handle:
            handle.write(text)
        trimmed.append(stage[1])
    with open(ladder_path, "w") as handle:
        handle.writelines(line for line in lines
                          if not (line.startswith("stage\t") and line.split("\t")[1] in left_out))
    return left_out, trimmed


def quoted_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    args = parse_args()
    work = os.path.realpath(args.work)
    inputs = os.path.join(work, "in")
    os.makedirs(inputs, exist_ok=True)

    with open(args.netlist) as handle:
        netlist = handle.read()
    netlist, dropped = drop_physical(netlist, args.drop_cells)
    with open(os.path.join(inputs, "net.v"), "w") as handle:
        handle.write(netlist)
    for cell, count in sorted(dropped.items()):
        print(f"equiv_job: dropped {count} instances of {cell}")

    outputs = liberty_outputs(args.macro_lib)
    with open(args.ref) as handle:
        reference = handle.read()
    # Synthesis drops a macro whose read data reaches nothing, but the checker pairs every box.
    # Under golden_x: free the netlist has to agree whatever the read data of a cut macro holds.
    paired = instance_names(netlist, outputs)
    reference, cut = cut_boxes(reference, outputs, lambda name: name not in paired)
    ref_path = os.path.join(inputs, "ref.v")
    if os.path.realpath(args.ref) != ref_path or cut:
        with open(ref_path, "w") as handle:
            handle.write(reference)
    with open(os.path.join(inputs, "unpaired_boxes.txt"), "w") as handle:
        handle.writelines(name + "\n" for name in cut)
    for name in cut:
        print(f"equiv_job: macro absent from the netlist, its outputs left at x: {name}")

    boxes = args.ref + ".boxes"
    if os.path.exists(boxes) and os.path.realpath(boxes) != ref_path + ".boxes":
        shutil.copy(boxes, ref_path + ".boxes")
    hints = []
    for index, folder in enumerate(args.hints):
        target = os.path.join(inputs, "stages" if index == 0 else f"stages{index}")
        if os.path.realpath(folder) != target:
            shutil.rmtree(target, ignore_errors=True)
            shutil.copytree(folder, target)
        left_out, trimmed = trim_ladder(target, cut, outputs)
        folder = os.path.relpath(target, work)
        if trimmed:
            print(f"equiv_job: macros cut from the stages in {folder}: {' '.join(trimmed)}")
        if left_out:
            print(f"equiv_job: stages left out of the ladder in {folder}: {' '.join(left_out)}")
        hints.append(os.path.relpath(target, work))

    extras = {"ref": [], "net": []}
    for side, paths in (("ref", args.ref_extra), ("net", args.netlist_extra)):
        for index, path in enumerate(paths):
            target = os.path.join(inputs, f"{side}_extra{index}.v")
            shutil.copy(path, target)
            extras[side].append(f"'in/{side}_extra{index}.v'")
    lines = [
        "input_paths:",
        "  - [" + ", ".join(["'in/ref.v'"] + extras["ref"] + ["'in/ref.v.boxes'"]) + "]",
        "  - [" + ", ".join(["'in/net.v'"] + extras["net"] + ["'in/ref.v.boxes'"]) + "]",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.netlist_top or args.top}'",
        f"liberty_files: {quoted_list(args.lib + args.macro_lib)}",
        "mode: replace",
        f"control_rule: {args.control_rule}",
        "golden_x: free",
        "coarse_cells: true",
    ]
    if args.clock:
        lines.append(f"clock: {quoted_list(args.clock)}")
    if args.reset:
        lines.append("reset: {" + ", ".join(word.replace("=", ": ") for word in args.reset) + "}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    if hints:
        lines.append(f"hints: {quoted_list(hints)}")
    lines += [
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: report.json",
    ]
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
