#!/usr/bin/env python3
# ============================================================================
# port_driver.py : output port driven straight from a flip-flop
# ============================================================================
import argparse
import glob
import gzip
import pathlib
import re
import sys


class CheckError(Exception):
    pass


def read_text(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        return handle.read()


def line_of(text, position):
    return text.count("\n", 0, position) + 1


# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------
LIB_TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{}();:,]|(?P<join>\\[ \t]*\n)|[^\s{}();:,"\\]+|\S', re.S)
LIB_WORD = re.compile(r"[A-Za-z_][\w.\[\]-]*")
LIB_VALUE = re.compile(r'"[\s\S]*"|[^\s{}();:,"\\]+')


def strip_comments(text):
    # Blank each comment out, keeping its newlines, so that line numbers hold
    return re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)


def read_liberty(path, cells):
    """Add every cell of one Liberty file to cells: pin directions and sequential groups."""
    text = strip_comments(read_text(path))
    tokens = [(match.group(0), match.start()) for match in LIB_TOKEN.finditer(text) if not match.group("join")]
    stack = []
    position = 0
    count = 0

    def fail(message, at):
        raise CheckError(f"{path}:{line_of(text, at)}: {message}")

    while position < len(tokens):
        word, at = tokens[position]
        if word == "}":
            if not stack:
                fail("unbalanced '}'", at)
            group = stack.pop()
            if "owner" in group:
                for name in group["names"]:
                    group["owner"][name] = group.get("direction")
            position += 1
            continue
        if not LIB_WORD.fullmatch(word):
            fail(f"unparsed text {word!r}", at)
        following = tokens[position + 1][0] if position + 1 < len(tokens) else ""

        if following == ":":
            if position + 2 >= len(tokens):
                fail(f"attribute {word} without a value", at)
            value = tokens[position + 2][0]
            if not LIB_VALUE.fullmatch(value):
                fail(f"attribute {word} without a value", at)
            value = value.strip('"')
            position += 3
            if position < len(tokens) and tokens[position][0] == ";":
                position += 1
            if word == "direction" and stack and stack[-1]["kind"] in ("pin", "bus", "bundle"):
                stack[-1]["direction"] = value
            continue

        if following != "(":
            fail(f"unparsed statement at {word!r}", at)
        arguments = []
        position += 2
        while position < len(tokens) and tokens[position][0] != ")":
            if tokens[position][0] != ",":
                if not LIB_VALUE.fullmatch(tokens[position][0]):
                    fail(f"unparsed text {tokens[position][0]!r} in the arguments of {word}", at)
                arguments.append(tokens[position][0].strip('"'))
            position += 1
        if position >= len(tokens):
            fail(f"'{word} (' without ')'", at)
        position += 1
        closing = tokens[position][0] if position < len(tokens) else ""
        if closing != "{":
            # Complex attribute, whose ';' is optional
            if closing == ";":
                position += 1
            continue
        position += 1

        group = {"kind": word, "names": arguments}
        if word == "cell" and len(stack) == 1:
            if len(arguments) != 1:
                fail("cell group without one name", at)
            if arguments[0] in cells:
                fail(f"cell {arguments[0]} is defined a second time", at)
            group["pins"] = {}
            group["sequential"] = set()
            cells[arguments[0]] = group
            count += 1
        elif word in ("pin", "bus", "bundle") and stack and stack[-1]["kind"] == "cell":
            group["owner"] = stack[-1]["pins"]
        elif word in ("ff", "ff_bank", "latch", "latch_bank", "statetable") and stack and \
                stack[-1]["kind"] == "cell":
            stack[-1]["sequential"].add(word)
        stack.append(group)

    if stack:
        fail(f"{len(stack)} group(s) left open at the end", len(text))
    if count == 0:
        raise CheckError(f"{path}: no cell")


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
NET_TOKEN = re.compile(r"\\\S+|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[A-Za-z_][\w$]*|[()\[\]{}.,;:=#]|\S")
DIRECTIONS = ("input", "output", "inout")


class Netlist:
    def __init__(self, path):
        self.path = path
        self.text = re.sub(r"//[^\n]*", "", strip_comments(read_text(path)))
        self.tokens = [(match.group(0), match.start()) for match in NET_TOKEN.finditer(self.text)]
        self.position = 0
        self.module = None
        self.ports = {}
        self.ranges = {}
        self.instances = []
        self.aliases = []
        self.parse()

    # Token stream
    def fail(self, message):
        at = self.tokens[min(self.position, len(self.tokens) - 1)][1] if self.tokens else 0
        raise CheckError(f"{self.path}:{line_of(self.text, at)}: {message}")

    def peek(self):
        return self.tokens[self.position][0] if self.position < len(self.tokens) else ""

    def take(self, expected=None):
        word = self.peek()
        if word == "":
            self.fail("unexpected end of file")
        if expected is not None and word != expected:
            self.fail(f"expected {expected!r}, found {word!r}")
        self.position += 1
        return word

    def name(self):
        word = self.take()
        if not (word.startswith("\\") or re.fullmatch(r"[A-Za-z_][\w$]*", word)):
            self.fail(f"expected a name, found {word!r}")
        return word

    def number(self):
        word = self.take()
        if not word.isdigit():
            self.fail(f"expected a number, found {word!r}")
        return int(word)

    # Statements
    def parse(self):
        while self.peek():
            if self.module is not None:
                self.fail("more than one module, the netlist is not flat")
            self.take("module")
            self.module = self.name()
            if self.peek() == "(":
                self.take("(")
                while self.peek() != ")":
                    self.name()
                    if self.peek() == ",":
                        self.take(",")
                self.take(")")
            self.take(";")
            while self.peek() != "endmodule":
                self.statement()
            self.take("endmodule")
        if self.module is None:
            self.fail("no module")

    def statement(self):
        word = self.peek()
        if word in DIRECTIONS or word == "wire":
            self.take()
            bits = self.range()
            while True:
                net = self.name()
                self.ranges[net] = bits
                if word in DIRECTIONS:
                    self.ports[net] = word
                if self.peek() != ",":
                    break
                self.take(",")
            self.take(";")
        elif word == "assign":
            self.take()
            target = self.expression()
            self.take("=")
            source = self.expression()
            self.take(";")
            if len(target) != len(source):
                self.fail("assignment of unequal widths")
            self.aliases.extend(zip(target, source))
        else:
            cell = self.name()
            if self.peek() == "#":
                self.fail(f"parameters on an instance of {cell}")
            instance = self.name()
            self.take("(")
            pins = {}
            while self.peek() != ")":
                self.take(".")
                pin = self.name()
                self.take("(")
                pins[pin] = self.expression() if self.peek() != ")" else []
                self.take(")")
                if self.peek() == ",":
                    self.take(",")
                elif self.peek() != ")":
                    self.fail(f"expected ',' or ')' after pin {pin}")
            self.take(")")
            self.take(";")
            self.instances.append((cell, instance, pins))

    def range(self):
        if self.peek() != "[":
            return None
        self.take("[")
        high = self.number()
        self.take(":")
        low = self.number()
        self.take("]")
        step = 1 if low >= high else -1
        return list(range(high, low + step, step))

    def expression(self):
        """Bits of one connection, most significant first."""
        word = self.peek()
        if word == "{":
            self.take("{")
            bits = []
            while True:
                bits.extend(self.expression())
                if self.peek() != ",":
                    break
                self.take(",")
            self.take("}")
            return bits
        if "'" in word:
            self.take()
            width = word.split("'")[0]
            return ["'constant"] * (int(width) if width else 1)
        net = self.name()
        if self.peek() == "[":
            self.take("[")
            high = self.number()
            low = high
            if self.peek() == ":":
                self.take(":")
                low = self.number()
            self.take("]")
            if net not in self.ranges:
                self.fail(f"undeclared net {net}")
            step = 1 if low >= high else -1
            return [f"{net}[{bit}]" for bit in range(high, low + step, step)]
        if net not in self.ranges:
            self.fail(f"undeclared net {net}")
        bits = self.ranges[net]
        return [net] if bits is None else [f"{net}[{bit}]" for bit in bits]


# ----------------------------------------------------------------------------
# Trace
# ----------------------------------------------------------------------------
def pin_direction(cells, cell, pin, where):
    if cell not in cells:
        raise CheckError(f"{where}: cell {cell} is in no Liberty file")
    direction = cells[cell]["pins"].get(pin)
    if direction is None:
        raise CheckError(f"{where}: cell {cell} has no pin {pin} in its Liberty")
    return direction


def trace(netlist, cells, port):
    if netlist.ports.get(port) != "output":
        raise CheckError(f"{netlist.path}: no output port {port}")
    if netlist.ranges[port] is not None:
        raise CheckError(f"{netlist.path}: port {port} is a bus")

    drivers = {}
    instances = {}
    for cell, instance, pins in netlist.instances:
        if instance in instances:
            raise CheckError(f"{netlist.path}: instance {instance} appears twice")
        instances[instance] = pins
        for pin, bits in pins.items():
            if not bits:
                continue
            if pin_direction(cells, cell, pin, f"{netlist.path}: {instance}") in ("output", "inout"):
                for bit in bits:
                    drivers.setdefault(bit, []).append((cell, instance, pin))
    source_of = {}
    for target, source in netlist.aliases:
        source_of.setdefault(target, []).append(source)

    path = []
    net = port
    seen = set()
    while True:
        if net in seen:
            raise CheckError(f"loop through {net}")
        seen.add(net)
        found = drivers.get(net, [])
        aliases = source_of.get(net, [])
        if len(found) + len(aliases) > 1:
            raise CheckError(f"net {net} has {len(found) + len(aliases)} drivers")
        if aliases:
            net = aliases[0]
            if net == "'constant":
                raise CheckError("tied to a constant")
            path.append(f"assign {net}")
            continue
        if not found:
            kind = netlist.ports.get(net.split("[")[0])
            if kind in ("input", "inout"):
                raise CheckError(f"driven by the {kind} port {net}")
            raise CheckError(f"net {net} has no driver")

        cell, instance, pin = found[0]
        library = cells[cell]
        inputs = [name for name, direction in library["pins"].items() if direction == "input"]
        path.append(f"{instance} ({cell}) {pin}")
        if library["sequential"] & {"ff", "ff_bank"}:
            if library["pins"][pin] != "output":
                raise CheckError(f"driven by pin {pin} of {instance} ({cell}), not an output")
            return path
        if library["sequential"]:
            raise CheckError(f"driven by {instance} ({cell}), a sequential cell without a flip-flop")
        if len(inputs) != 1:
            raise CheckError(f"driven by {instance} ({cell}), a cell of {len(inputs)} inputs")
        connection = instances[instance].get(inputs[0], [])
        if len(connection) != 1:
            raise CheckError(f"input {inputs[0]} of {instance} is not connected to one net")
        net = connection[0]
        if net == "'constant":
            raise CheckError(f"input {inputs[0]} of {instance} is tied to a constant")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--port", required=True)
    parser.add_argument("--liberty-dir", required=True, type=pathlib.Path)
    parser.add_argument("--liberty", nargs="+", required=True, metavar="PATTERN",
                        help="file name patterns in the Liberty folder, each matching at least one file")
    parser.add_argument("--macros", type=pathlib.Path,
                        help="list of macro names, each with its own NAME.lib in the Liberty folder")
    args = parser.parse_args()

    try:
        files = []
        for pattern in args.liberty:
            matches = sorted(glob.glob(str(args.liberty_dir / pattern)))
            if not matches:
                raise CheckError(f"no Liberty file matches {args.liberty_dir / pattern}")
            files.append(pathlib.Path(matches[0]))
        if args.macros is not None:
            for line in args.macros.read_text().splitlines():
                name = line.strip()
                if name and not name.startswith("#"):
                    files.append(args.liberty_dir / f"{name}.lib")
        cells = {}
        for path in files:
            read_liberty(path, cells)
        netlist = Netlist(args.netlist)
        path = trace(netlist, cells, args.port)
    except (CheckError, OSError, UnicodeDecodeError) as error:
        print(f"{args.port}: fails, {error}")
        return 1

    stages = sum(1 for step in path if not step.startswith("assign")) - 1
    print(f"{args.port}: driven from a flip-flop through {stages} buffer or inverter stage(s)")
    for step in path:
        print(f"  {step}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
