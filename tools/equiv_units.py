#!/usr/bin/env python3
import argparse
import concurrent.futures
import functools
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
    parser.add_argument("--synthesized", help="netlist of synthesis that the layout started from, "
                        "which shows the driver of a module input that the layout left undriven")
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
    wrapped = os.path.exists(os.path.join(folder, "cut_ref.v"))
    top = f"{rtl_name(name)}_cut" if wrapped else rtl_name(name)
    command = [sys.executable, os.path.join(os.path.dirname(__file__), "equiv_job.py"),
               "--work", job, "--ref", os.path.join(folder, "ref.v"),
               "--netlist", os.path.join(folder, "net.v"), "--top", top,
               "--netlist-top", top if wrapped else name.lstrip("\\"),
               "--lib", *args.lib, "--macro-lib", *args.macro_lib,
               "--control-rule", args.control_rule,
               "--threads", str(args.threads), "--wall", str(args.wall)]
    # Each module takes the clocks and resets of the lists that are among its ports.
    with open(os.path.join(folder, "net.v")) as handle:
        ports = set(port_names(handle.read()))
    resets = [word for word in args.reset if word.split("=")[0] in ports]
    if resets:
        command += ["--reset", *resets]
    if wrapped:
        command += ["--ref-extra", os.path.join(folder, "cut_ref.v"),
                    "--netlist-extra", os.path.join(folder, "cut_net.v")]
    command += ["--clock", *[clock for clock in args.clock if clock in ports]]
    log_path = os.path.join(folder, "equiv.log")
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if status == 0:
            status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=job, stdout=log,
                                    stderr=subprocess.STDOUT).returncode
    code = None
    wall = None
    try:
        with open(os.path.join(job, "report.json")) as handle:
            report = json.load(handle)
        code = report.get("exit_code")
        wall = report.get("resources", {}).get("wall_s")
    except (OSError, ValueError, AttributeError):
        pass
    # Only a report and an exit status that agree count.
    verdict = {0: "proved", 1: "differed", 2: "no answer"}.get(code, "failed to run")
    if code != status:
        verdict = "failed to run"
    with open(os.path.join(folder, "verdict"), "w") as handle:
        handle.write(verdict + "\n")
    return name, verdict, wall


NAME = r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*"
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(" + NAME + r")\s*;", re.M)


def module_folder(work, top, name):
    return os.path.join(work, rtl_name(name) if name == top else name.lstrip("\\"))


def port_names(text):
    """The ports of the first module of a text, in the order of its header."""
    header = re.search(r"^\s*module\s+\S+?\s*\((.*?)\);", text, re.S | re.M)
    return re.findall(NAME, header.group(1)) if header else []


def body_of(text):
    """A module without its header and declarations."""
    return DECLARATION.sub("", text.split(";", 1)[1])


def assignment_reads(body, declared):
    """The bits that the right-hand sides of the assignments of a module body name."""
    read = set()
    for source in re.findall(r"^\s*assign\s+.*?=\s*(.*?);", body, re.M | re.S):
        for word in re.findall(r"(?:" + NAME + r")(?:\s*\[\d+(?::\d+)?\])?", source):
            read.update(expand(word, declared))
    return read


@functools.lru_cache(maxsize=None)
def declarations(text):
    """Direction or wire, and the bits, of each name that a module declares."""
    found = {}
    for kind, high, low, name in DECLARATION.findall(text):
        name = name.strip()
        if high:
            step = -1 if int(high) >= int(low) else 1
            bits = [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
        else:
            bits = [name]
        if kind != "wire" or name not in found:
            found[name] = (kind, bits)
    return found


def expand(expression, declared):
    """The bits of a connection, most significant first."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        bits = []
        for item in re.findall(r"\\\S+\s|[^,{}\s][^,{}]*", expression[1:-1]):
            bits += expand(item, declared)
        return bits
    constant = re.fullmatch(r"(\d+)'[bB]([01xz_]+)", expression)
    if constant:
        return [f"1'b{bit}" for bit in constant.group(2).replace("_", "")]
    part = re.fullmatch(r"(" + NAME + r")\s*\[(\d+):(\d+)\]", expression)
    if part:
        high, low = int(part.group(2)), int(part.group(3))
        step = -1 if high >= low else 1
        return [f"{part.group(1).strip()}[{index}]" for index in range(high, low + step, step)]
    if expression in declared:
        return declared[expression][1]
    return [expression]


def connections(text, modules, cell_outputs):
    """Each instance's pins as lists of bits, and the set of bits that something drives."""
    declared = declarations(text)
    pins = {}
    driven = {bit for kind, bits in declared.values() if kind == "input" for bit in bits}
    for match in equiv_job.INSTANCE.finditer(text):
        cell, instance, body = match.groups()
        instance = instance.lstrip("\\").strip()
        child = declarations(modules[cell]) if cell in modules else None
        pins[instance] = {}
        for pin, net in equiv_job.CONNECTION.findall(body):
            bits = expand(net, declared)
            pins[instance][pin] = (cell, bits)
            if child is not None:
                if child.get(pin, ("input", []))[0] == "output":
                    driven.update(bits)
            elif pin in cell_outputs.get(cell, {}):
                driven.update(bits)
    for target in re.findall(r"^\s*assign\s+(.*?)\s*=", text, re.M):
        driven.update(expand(target, declared))
    return pins, driven


def read_set(name, modules, cell_outputs, memo):
    """The input bits of a module that anything in it may read.

    A bit counts as read where a cell or an assignment names it, where a kept module below reads
    the pin it goes to, and everywhere the whole port or a part select of it is named.
    """
    if name in memo:
        return memo[name]
    text = modules[name]
    declared = declarations(text)
    body = body_of(text)
    read = assignment_reads(body, declared)
    for match in equiv_job.INSTANCE.finditer(body):
        cell, _, connection = match.groups()
        for pin, net in equiv_job.CONNECTION.findall(connection):
            bits = expand(net, declared)
            if cell in modules:
                child_bits = declarations(modules[cell]).get(pin, ("", []))[1]
                child_read = read_set(cell, modules, cell_outputs, memo)
                read.update(bit for bit, child_bit in zip(bits, child_bits) if child_bit in child_read)
                if len(bits) != len(child_bits):
                    read.update(bits)
            else:
                read.update(bits)
    memo[name] = read
    return read


def bridge_undriven(name, modules, synthesized, cell_outputs):
    """Assignments for inputs of kept modules that the layout left undriven.

    The writer of the hierarchical layout leaves an input of a kept module without a driver where
    that module never reads the bit, since only the physical net keeps its driver. The checker
    refuses such a pin as a compare point. Each one is joined again to the pin that drove it in
    the synthesized netlist, and only where the module below does not read the bit, so the
    netlist keeps its function and the proof of the module below still covers the bit.
    """
    text = modules[name]
    pins, driven = connections(text, modules, cell_outputs)
    if name not in synthesized:
        return [], []
    guide_pins, _ = connections(synthesized[name], synthesized, cell_outputs)
    guide_drivers = {}
    for instance, by_pin in guide_pins.items():
        for pin, (cell, bits) in by_pin.items():
            child = declarations(synthesized[cell]) if cell in synthesized else None
            if child is not None and child.get(pin, ("input", []))[0] == "output" or \
                    child is None and pin in cell_outputs.get(cell, {}):
                for index, bit in enumerate(bits):
                    guide_drivers[bit] = (instance, pin, index)
    for kind, bits in declarations(synthesized[name]).values():
        if kind == "input":
            for bit in bits:
                guide_drivers[bit] = (None, bit, 0)
    assignments, refused = [], []
    memo = {}
    for instance, by_pin in pins.items():
        for pin, (cell, bits) in by_pin.items():
            if cell not in modules:
                continue
            kind, port_bits = declarations(modules[cell]).get(pin, ("", []))
            if kind != "input":
                continue
            for index, bit in enumerate(bits):
                if bit in driven or bit.startswith("1'b"):
                    continue
                where = f"{instance}.{pin} bit {len(bits) - 1 - index}"
                if len(bits) != len(port_bits):
                    refused.append(f"{where}: the pin has {len(port_bits)} bits")
                    continue
                if port_bits[index] in read_set(cell, modules, cell_outputs, memo):
                    refused.append(f"{where}: undriven and read")
                    continue
                guide = guide_pins.get(instance, {}).get(pin)
                source = guide_drivers.get(guide[1][index]) if guide else None
                if source is None:
                    refused.append(f"{where}: no driver in the synthesized netlist")
                    continue
                if source[0] is None:
                    target = source[1]
                else:
                    found = pins.get(source[0], {}).get(source[1])
                    target = found[1][source[2]] if found else None
                if target is None or target not in driven:
                    refused.append(f"{where}: its driver in the synthesized netlist is gone")
                    continue
                assignments.append((bit, target, where))
    return assignments, refused


def undriven_outputs(text, modules, cell_outputs):
    """Output bits of a module that nothing in it drives."""
    _, driven = connections(text, modules, cell_outputs)
    return [bit for kind, bits in declarations(text).values() if kind == "output"
            for bit in bits if bit not in driven]


def read_in_parent(parent_text, instance, pin, index, modules, cell_outputs, memo):
    """Whether anything in the module above reads a bit of an output pin of a kept module."""
    key = ("uses", id(parent_text))
    if key not in memo:
        pins, _ = connections(parent_text, modules, cell_outputs)
        declared = declarations(parent_text)
        uses = {}
        for other, by_pin in pins.items():
            for other_pin, (cell, bits) in by_pin.items():
                for place, bit in enumerate(bits):
                    uses.setdefault(bit, []).append((other, other_pin, cell, place, len(bits)))
        outputs = {bit for kind, bits in declared.values() if kind == "output" for bit in bits}
        memo[key] = (pins, uses, outputs, assignment_reads(body_of(parent_text), declared))
    pins, uses, outputs, assigned = memo[key]
    if pin not in pins.get(instance, {}):
        return False
    net = pins[instance][pin][1][index]
    if net in outputs or net in assigned:
        return True
    for other, other_pin, cell, place, width in uses.get(net, []):
        if (other, other_pin) == (instance, pin):
            continue
        if cell not in modules:
            return True
        child_bits = declarations(modules[cell]).get(other_pin, ("", []))[1]
        if len(child_bits) != width or child_bits[place] in read_set(cell, modules, cell_outputs, memo):
            return True
    return False


def cut_wrapper(text, inner, outer, dropped):
    """A module with the ports of another that passes every output bit on but the dropped ones,
    which it ties to 0."""
    declared = declarations(text)
    ports = port_names(text)
    lines = [f"module {outer}({', '.join(ports)});"]
    pins = []
    for port in ports:
        kind, bits = declared[port]
        width = f"[{len(bits) - 1}:0] " if bits[0] != port else ""
        lines.append(f"  {kind} {width}{port};")
        if kind == "output":
            lines.append(f"  wire {width}inner_{port};")
            pins.append(f".{port}(inner_{port})")
            items = ["1'b0" if bit in dropped else "inner_" + bit for bit in bits]
            value = "{" + ", ".join(items) + "}" if width else items[0]
            lines.append(f"  assign {port} = {value};")
        else:
            pins.append(f".{port}({port})")
    lines.append(f"  {inner} inner ({', '.join(pins)});")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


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
    synthesized = {}
    cell_outputs = equiv_job.liberty_outputs(args.lib + args.macro_lib)
    if args.synthesized:
        with open(args.synthesized) as handle:
            synthesized = split_modules(handle.read())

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
        folder = module_folder(work, args.top, name)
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
        if args.synthesized and below:
            assignments, refused = bridge_undriven(name, modules, synthesized, cell_outputs)
            for line in refused:
                print(f"equiv_units: {name}: {line}")
            if assignments:
                lines = "".join(f"  assign {bit} = {target};\n" for bit, target, _ in assignments)
                text = re.sub(r"\bendmodule\b", lines.replace("\\", "\\\\") + "endmodule", text, count=1)
                with open(os.path.join(folder, "bridged.txt"), "w") as handle:
                    handle.writelines(f"{where}\t{bit}\t{target}\n" for bit, target, where in assignments)
                print(f"equiv_units: {name}: {len(assignments)} unread inputs of kept modules joined "
                      f"to their drivers of synthesis, listed in {name.lstrip(chr(92))}/bridged.txt")
        with open(os.path.join(folder, "net.v"), "w") as handle:
            handle.write(text)
        with open(os.path.join(folder, "unit.txt"), "w") as handle:
            handle.write(f"{name}\t{rtl_name(name)}\t{' '.join(parameters[name])}\n")

    # The layout removes logic whose outputs nothing reads and may change what drives them, and
    # so leaves some output bits of kept modules undriven or unlike their RTL. Output bits that
    # nothing in any module above reads are left out of the proof of their module, on both sides.
    # The proofs of the modules above cover that these bits are unread, since they see each
    # module below as a box whose pins are paired. An undriven bit that is read fails.
    places = {}
    for name in order:
        for instance, cell in children(modules, name):
            places.setdefault(cell, []).append((name, instance))
    memo = {}
    for name in order:
        if name == args.top:
            continue
        undriven = set(undriven_outputs(modules[name], modules, cell_outputs))
        ports = declarations(modules[name])
        dropped = []
        read = []
        for port, (kind, bits) in ports.items():
            if kind != "output":
                continue
            for index, bit in enumerate(bits):
                readers = [parent for parent, instance in places.get(name, [])
                           if read_in_parent(modules[parent], instance, port, index, modules,
                                             cell_outputs, memo)]
                if not readers:
                    dropped.append(bit)
                elif bit in undriven:
                    read.append(f"{bit} (read in {readers[0]})")
        if read:
            print(f"equiv_units: {name}: undriven output bits that are read: {', '.join(read[:8])}")
        if not dropped:
            continue
        folder = module_folder(work, args.top, name)
        with open(os.path.join(folder, "ref.v")) as handle:
            reference_text = handle.read()
        outer = f"{rtl_name(name)}_cut"
        with open(os.path.join(folder, "cut_ref.v"), "w") as handle:
            handle.write(cut_wrapper(reference_text, rtl_name(name), outer, set(dropped)))
        with open(os.path.join(folder, "net.v")) as handle:
            net_text = handle.read()
        with open(os.path.join(folder, "cut_net.v"), "w") as handle:
            handle.write(cut_wrapper(net_text, name.lstrip("\\"), outer, set(dropped)))
        with open(os.path.join(folder, "cut.txt"), "w") as handle:
            handle.writelines(f"{bit}\t{'undriven' if bit in undriven else 'driven'}\n" for bit in dropped)
        print(f"equiv_units: {name}: {len(dropped)} output bits that nothing above reads are left out "
              f"of its proof ({len(undriven & set(dropped))} of them undriven), listed in "
              f"{name.lstrip(chr(92))}/cut.txt")

    chosen = [name for name in order if not args.only or name in args.only or rtl_name(name) in args.only]
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, args, name, module_folder(work, args.top, name))
                   for name in chosen]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, wall = future.result()
            verdicts[name] = (verdict, wall)
            print(f"{name}: {verdict}", flush=True)

    with open(os.path.join(work, "verdicts.txt"), "w") as handle:
        for name in order:
            if name in verdicts:
                verdict, wall = verdicts[name]
                seconds = f"{wall:.0f}" if isinstance(wall, (int, float)) else "-"
                handle.write(f"{name}\t{verdict}\t{seconds}\n")
    failed = [name for name, (verdict, _) in verdicts.items() if verdict != "proved"]
    print(f"equiv_units: {len(verdicts) - len(failed)} of {len(verdicts)} modules proved")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
