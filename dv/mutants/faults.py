#!/usr/bin/env python3
"""Logic lines of RTL files and the one-line faults that apply to them.

faults.py lines FILE...          prints FILE, LINE, CLASS and OPERATOR:SITES for every line
                                 that holds logic and takes at least one fault
faults.py apply FILE LINE OP K   prints the line and the line with fault OP at site K (from 1)
"""

import os
import re
import sys

# FAULT OPERATORS
OPERATORS = ("invert", "swap", "off_by_one", "drop_enable", "state", "eq_ne", "and_or", "lt_le")
DATAPATH_OPERATORS = ("invert", "swap", "off_by_one", "eq_ne", "and_or", "lt_le")
CONNECTION_OPERATORS = ("invert", "drop_enable", "eq_ne", "and_or", "lt_le")

# LINE PATTERNS
DECLARATION = re.compile(
    r"^(?:(?:localparam|parameter|typedef|module|endmodule|import|package|endpackage|function|"
    r"endfunction|task|endtask|genvar|input|output|inout|for|generate|endgenerate|initial|final|"
    r"bind)\b|(?:const\s+)?(?:logic|wire|reg|bit|byte|int|integer|[A-Za-z_]\w*_t)\b"
    r"(?:\s+(?:signed|unsigned))?(?:\s*\[[^\]]*\])*\s+[A-Za-z_])")
CHECKING = re.compile(r"\b(?:assert|assume|cover|property|sequence|rst_n)\b|"
                      r"\$(?:display|error|fatal|finish|info|warning)")
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "we", "state", "busy", "full", "empty", "take", "pop",
    "push", "go", "issue", "advance", "done", "stall", "stop", "credit", "hit", "match", "grant",
    "req", "ack", "fire", "accept", "idle", "active", "pending", "start", "last", "first", "kill",
    "flush", "clear", "wait", "quiet", "drain", "sel", "select", "allow", "reject", "error", "load",
    "want", "room", "turn"}
LABEL = re.compile(r"^\s*[\w']+(?:\s*,\s*[\w']+)*\s*:(?!=)\s*")
IF_START = re.compile(r"\bif\s*\(")
TARGET = re.compile(r"(?:assign\s+)?([A-Za-z_]\w*(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*)"
                    r"\s*(<=|=)(?![=>])\s*")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\(")
OPERAND = (r"(?<![\w'$.])(?:\d+'[sS]?[bBdDhHoO][0-9a-fA-F_]+|\d+|[A-Za-z_]\w*'\([^()]*\)|"
           r"[A-Za-z_]\w*(?:\s*\[[^\[\]]*\]|\s*\.\s*[A-Za-z_]\w*)*)(?![\w'(])")
COMPARE = re.compile(r"(?P<a>" + OPERAND + r")\s*(?P<op><=|>=|<(?!<)|>(?!>)|-(?![-:>=]))"
                     r"\s*(?P<b>" + OPERAND + r")")
SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)(?![\w])")
UNSIZED = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
LOW_PRECEDENCE = re.compile(r"\s*(?:\Z|[),;?:}]|&&|\|\||&|\||\^)")
BELOW_RELATION = re.compile(r"\s*(?:\Z|[),;?:}]|&&|\|\||&|\||\^|==|!=)")
BELOW_SUM = re.compile(r"\s*(?:\Z|[),;?:}+<>=!&|^]|-(?![-:>=]))")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return -1


def enum_members(path):
    """Members of every enum typedef in the file and in the shared package."""
    enums = []
    package = os.path.join(os.path.dirname(path), "amp_pkg.sv")
    for source in dict.fromkeys([path, package]):
        if not os.path.exists(source):
            continue
        text = re.sub(r"//[^\n]*", "", open(source).read())
        for body in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}", text):
            enums.append([item.split("=")[0].strip() for item in body.split(",") if item.strip()])
    return enums


def single_bits(path):
    """Names declared as one-bit logic in the file."""
    names = set()
    for text in open(path):
        match = re.match(r"\s*(?:input|output)?\s*(?:var\s+)?(?:logic|wire|reg|bit)\s+"
                         r"([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*[;,]?\s*(?://.*)?$",
                         text)
        if match:
            names.update(name.strip() for name in match.group(1).split(","))
    return names


def base_name(target):
    return re.sub(r"\[[^\]]*\]", "", target).split(".")[-1].lower()


class Line:
    """One logic line: its condition, the right-hand side and what the line drives."""

    def __init__(self, text, single_bits=()):
        self.single_bits = single_bits
        self.text = code_of(text)
        self.regions = []
        self.condition = None
        self.right_side = None
        self.target = ""
        self.connection = False
        code = self.text
        position = 0
        label = LABEL.match(code)
        if label and not re.match(r"\s*(?:if|else|end|begin)\b", code):
            position = label.end()

        connection = CONNECTION.match(code)
        if connection:
            self.connection = True
            self.target = connection.group(1)
            close = closing_paren(code, connection.end() - 1)
            if close > 0:
                self.regions.append((connection.end(), close))
            return

        found_if = IF_START.search(code, position)
        if found_if:
            close = closing_paren(code, found_if.end() - 1)
            if close < 0:
                self.regions.append((found_if.end(), len(code)))
                return
            self.condition = (found_if.end(), close)
            self.regions.append(self.condition)
            position = close + 1

        rest = code[position:]
        keywords = re.match(r"\s*(?:(?:end|else|begin)\b\s*)*", rest)
        offset = position + keywords.end()
        if re.match(r"return\b", code[offset:]):
            end = code.rfind(";")
            self.right_side = (offset + len("return"), end if end > offset else len(code))
            self.regions.append(self.right_side)
            return
        target = TARGET.match(code, offset)
        if target:
            self.target = target.group(1)
            end = code.rfind(";")
            self.right_side = (target.end(), end if end > target.end() else len(code))
            self.regions.append(self.right_side)

    def is_control(self):
        return self.condition is not None or self.drives_flag()

    def drives_flag(self):
        words = set(base_name(self.target).split("_"))
        return bool(words & CONTROL_WORDS) or self.target in self.single_bits

    def region_start(self, position):
        return any(low == position for low, _ in self.regions)

    def inside(self, start, end):
        return any(low <= start and end <= high for low, high in self.regions)

    def bracket_depth(self, position):
        return self.text[:position].count("[") - self.text[:position].count("]")

    def in_system_call(self, position):
        depth = 0
        for index in range(position - 1, -1, -1):
            depth += {")": 1, "(": -1}.get(self.text[index], 0)
            if depth < 0:
                return re.search(r"\$\w+\s*$", self.text[:index]) is not None
        return False

    def in_cast_width(self, position):
        depth = 0
        for index in range(position, len(self.text)):
            depth += {"(": 1, ")": -1}.get(self.text[index], 0)
            if depth < 0:
                return self.text[index + 1:index + 2] == "'"
        return False

    def sites(self, operator, enums):
        """Each site is (start, end, replacement), in the order of the line."""
        method = getattr(self, "sites_" + operator)
        return [site for site in method(enums) if self.inside(site[0], site[1])]

    def sites_eq_ne(self, enums):
        return [(m.start(), m.end(), "!=" if m.group() == "==" else "==")
                for m in re.finditer(r"(?<![=!<>])(?:==|!=)(?!=)", self.text)]

    def sites_and_or(self, enums):
        return [(m.start(), m.end(), "||" if m.group() == "&&" else "&&")
                for m in re.finditer(r"&&|\|\|", self.text)]

    def sites_lt_le(self, enums):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return [(m.start(), m.end(), swap[m.group()])
                for m in re.finditer(r"(?<![<>\-=!])(?:<=|>=|<|>)(?![<>=])", self.text)]

    def sites_invert(self, enums):
        code = self.text
        found = [(m.start(), m.end(), "") for m in re.finditer(r"!(?!=)\s*", code)]
        for match in re.finditer(OPERAND + r"(?=\s*\?)", code):
            before = code[:match.start()].rstrip()
            if self.region_start(match.start()) or before.endswith(("(", ",", "?", ":")):
                found.append((match.start(), match.start(), "!"))
        if self.condition:
            low, high = self.condition
            found.append((low, high, "!(" + code[low:high].strip() + ")"))
        return sorted(found)

    def sites_drop_enable(self, enums):
        code = self.text
        found = []
        if self.condition and code[self.condition[0]:self.condition[1]].strip() != "1'b1":
            found.append((self.condition[0], self.condition[1], "1'b1"))
        for match in re.finditer(r"\s*&&\s*!?\s*", code):
            end = match.end()
            if code[end:end + 1] == "(":
                close = closing_paren(code, end)
                end = close + 1 if close > 0 else -1
            else:
                operand = re.compile(OPERAND).match(code, end)
                end = operand.end() if operand else -1
            if end > 0 and LOW_PRECEDENCE.match(code, end):
                found.append((match.start(), end, ""))
        return found

    def sites_state(self, enums):
        if not self.right_side or not re.search(r"(?:^|_)state(?:_q|_d|_next)?$",
                                                base_name(self.target)):
            return []
        low, high = self.right_side
        value = self.text[low:high].strip()
        found = []
        for members in enums:
            if value in members:
                found.extend((low, high, other) for other in members if other != value)
        return found

    def sites_swap(self, enums):
        code = self.text
        found = []
        for match in COMPARE.finditer(code):
            a, op, b = match.group("a"), match.group("op"), match.group("b")
            if a == b or self.bracket_depth(match.start()) != 0:
                continue
            before = code[:match.start()].rstrip()
            left = self.region_start(match.start()) or before.endswith(("(", ",", "?", ":", "{"))
            if op != "-" and before.endswith(("&", "|", "^")):
                left = True
            if before.endswith(("==", "!=", "<=", ">=")) and not self.region_start(match.start()):
                left = False
            right = (BELOW_SUM if op == "-" else BELOW_RELATION).match(code, match.end())
            if left and right:
                found.append((match.start(), match.end(), b + " " + op + " " + a))
        return found

    def sites_off_by_one(self, enums):
        code = self.text
        found = []
        sized = []
        for match in SIZED.finditer(code):
            sized.append((match.start(), match.end()))
            if self.bracket_depth(match.start()) or self.in_system_call(match.start()):
                continue
            width, radix = int(match.group(1)), {"b": 2, "d": 10, "h": 16, "o": 8}[
                match.group(3).lower()]
            value = int(match.group(4).replace("_", ""), radix)
            for new in (value + 1, value - 1):
                if 0 <= new < 2 ** width:
                    digits = {2: format(new, "0%db" % width), 10: str(new), 16: "%x" % new,
                              8: "%o" % new}[radix]
                    found.append((match.start(), match.end(), "%d'%s%s%s" % (
                        width, match.group(2), match.group(3), digits)))
        for match in UNSIZED.finditer(code):
            if any(low <= match.start() < high for low, high in sized):
                continue
            if self.bracket_depth(match.start()) or self.in_system_call(match.start()) or \
                    self.in_cast_width(match.start()):
                continue
            value = int(match.group(1))
            found.extend((match.start(), match.end(), str(new))
                         for new in (value + 1, value - 1) if new >= 0)
        return found


def logic_lines(path):
    """Line numbers and texts of the lines that hold logic."""
    skipping = 0
    in_comment = False
    in_type = False
    for number, text in enumerate(open(path), start=1):
        text = text.rstrip("\n")
        stripped = code_of(text).strip()
        if in_comment or stripped.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if re.match(r"`ifn?def\b", stripped) and (skipping or "SYNTHESIS" in stripped):
            skipping += 1
            continue
        if stripped.startswith("`endif") and skipping:
            skipping -= 1
            continue
        if skipping or not stripped or stripped.startswith("`") or "\t" in text:
            continue
        if re.match(r"typedef\b", stripped) and "{" in stripped and "}" not in stripped:
            in_type = True
        if in_type:
            in_type = "}" not in stripped
            continue
        if DECLARATION.match(stripped) or CHECKING.search(stripped):
            continue
        yield number, text


def allowed_operators(line):
    if line.connection:
        return CONNECTION_OPERATORS
    return OPERATORS if line.is_control() else DATAPATH_OPERATORS


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "lines":
        for path in sys.argv[2:]:
            enums = enum_members(path)
            bits = single_bits(path)
            for number, text in logic_lines(path):
                line = Line(text, bits)
                counts = ["%s:%d" % (op, len(line.sites(op, enums)))
                          for op in allowed_operators(line) if line.sites(op, enums)]
                if counts:
                    print("\t".join([path, str(number),
                                     "control" if line.is_control() else "datapath",
                                     ",".join(counts)]))
    elif len(sys.argv) == 6 and sys.argv[1] == "apply":
        path, number, operator, site = sys.argv[2], int(sys.argv[3]), sys.argv[4], int(sys.argv[5])
        text = open(path).read().split("\n")[number - 1]
        start, end, replacement = Line(text, single_bits(path)).sites(operator, enum_members(path))[site - 1]
        print(text.strip() + "\t" + (text[:start] + replacement + text[end:]).strip())
    else:
        sys.exit("usage: faults.py lines FILE... | faults.py apply FILE LINE OPERATOR SITE")


if __name__ == "__main__":
    main()
