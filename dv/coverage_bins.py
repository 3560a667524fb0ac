#!/usr/bin/env python3
# Usage: dv/coverage_bins.py DAT TEST_PLAN
# Prints every covergroup bin of a Verilator coverage data file with its count. A bin never hit
# fails unless the Cover points section of the test plan excludes it with a reason, and so does a
# cover point that the section names but the data lacks.
import re
import sys

ANONYMOUS_PREFIX = "__vlAnonCG_"
ROW_NAME = re.compile(r"^\s*\* - ``([A-Za-z0-9_.\[\]]+)``\s*$")
ROW_CELL = re.compile(r"^\s+- (.*)$")
ROW_START = re.compile(r"^\s*\* - ")


def fail(text):
    print(f"bins: {text}")
    sys.exit(1)


def read_plan(path):
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")

    # the section runs from its title to the next title of the same level
    start = None
    for index in range(len(lines) - 1):
        if lines[index] == "Cover points" and re.fullmatch(r"=+", lines[index + 1]):
            start = index + 2
            break
    if start is None:
        fail(f"no Cover points section in {path}")
    end = len(lines)
    for index in range(start, len(lines) - 1):
        if lines[index] and re.fullmatch(r"=+", lines[index + 1]):
            end = index
            break
    section = lines[start:end]

    groups = []
    exclusions = {}
    in_exclusions = False
    index = 0
    while index < len(section):
        line = section[index]
        if line == "Excluded bins" and index + 1 < len(section) and re.fullmatch(r"-+", section[index + 1]):
            in_exclusions = True
        match = ROW_NAME.match(line)
        if match and not in_exclusions:
            groups.append(match.group(1))
        elif match and in_exclusions:
            reason = []
            index += 1
            while index < len(section) and not ROW_START.match(section[index]):
                cell = ROW_CELL.match(section[index])
                text = cell.group(1) if cell else section[index].strip()
                if text:
                    reason.append(text)
                index += 1
            if not reason:
                fail(f"exclusion of {match.group(1)} gives no reason")
            exclusions[match.group(1)] = " ".join(reason)
            continue
        index += 1
    if not groups:
        fail(f"no cover point named in the Cover points section of {path}")
    return groups, exclusions


def read_bins(path):
    try:
        lines = open(path, encoding="utf-8", errors="replace").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage data file")

    bins = {}
    kinds = {}
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: line not understood: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if fields.get("t") != "covergroup":
            continue
        hierarchy = fields.get("h", "")
        parts = hierarchy.split(".")
        if len(parts) < 3:
            fail(f"{path}:{number}: covergroup point without group, point and bin: {hierarchy}")
        group = parts[-3]
        if group.startswith(ANONYMOUS_PREFIX):
            group = group[len(ANONYMOUS_PREFIX):]
        name = ".".join([group] + parts[-2:])
        bins[name] = bins.get(name, 0) + int(match.group(2))
        kinds[name] = fields.get("bin_type", "")
    return bins, kinds


def main():
    if len(sys.argv) != 3:
        fail("usage: coverage_bins.py DAT TEST_PLAN")
    groups, exclusions = read_plan(sys.argv[2])
    bins, kinds = read_bins(sys.argv[1])

    status = 0
    seen_groups = {name.split(".")[0] for name in bins}
    for group in groups:
        if group not in seen_groups:
            print(f"bins: cover point {group} never appears in the coverage data")
            status = 1
    for group in sorted(seen_groups - set(groups)):
        print(f"bins: cover point {group} is not named in the test plan")
        status = 1
    for name in exclusions:
        if name not in bins:
            print(f"bins: excluded bin {name} is not in the coverage data")
            status = 1

    counted = hit = excluded = missed = 0
    for name in sorted(bins):
        count = bins[name]
        if kinds[name] in ("ignore", "illegal"):
            print(f"{name} {count} ({kinds[name]})")
            continue
        counted += 1
        if name in exclusions:
            excluded += 1
            print(f"{name} {count} excluded: {exclusions[name]}")
            if count != 0:
                print(f"bins: excluded bin {name} was hit, so its reason is wrong")
                status = 1
        elif count == 0:
            missed += 1
            print(f"{name} {count} MISSED")
            status = 1
        else:
            hit += 1
            print(f"{name} {count}")
    print(f"bins {hit}/{counted - excluded} hit, {excluded} excluded, {missed} missed")
    sys.exit(status)


if __name__ == "__main__":
    main()
