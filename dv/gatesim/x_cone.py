#!/usr/bin/env python3
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "rd_out"}

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bBhHdD][0-9a-fA-FxXzZ_]+|\d+|[\[\]{}:,]")


class Module:
    def __init__(self, name):
        self.name = name
        self.widths = {}  # net name -> (msb, lsb)
        self.inputs = set()
        self.outputs = set()
        self.drivers = {}  # (net, bit) -> driver
        self.instances = {}  # instance name -> (type, {pin: bits})


def tokens(text):
    return TOKEN.findall(text)


def clean(name):
    return name[1:] if name.startswith("\\") else name


def bits_of(module, text):
    """Bits of an expression, most significant first, as (net, bit) or None."""
    result = []
    stream = tokens(text)
    position = 0

    def term():
        nonlocal position
        token = stream[position]
        position += 1
        if token == "{":
            parts = []
            while stream[position] != "}":
                if stream[position] == ",":
                    position += 1
                    continue
                parts.extend(term())
            position += 1
            return parts
        if re.match(r"\d+'", token):
            width = int(token.split("'")[0])
            return [None] * width
        name = clean(token)
        if position < len(stream) and stream[position] == "[":
            high = int(stream[position + 1])
            if stream[position + 2] == ":":
                low = int(stream[position + 3])
                position += 5
            else:
                low = high
                position += 3
            step = -1 if high >= low else 1
            return [(name, bit) for bit in range(high, low + step, step)]
        msb, lsb = module.widths.get(name, (0, 0))
        step = -1 if msb >= lsb else 1
        return [(name, bit) for bit in range(msb, lsb + step, step)]

    while position < len(stream):
        if stream[position] == ",":
            position += 1
            continue
        result.extend(term())
    return result


def parse(path):
    modules = {}
    module = None
    text = open(path).read()
    text = re.sub(r"\(\*.*?\*\)", "", text)
    statements = text.split(";")
    declaration = re.compile(r"^\s*(input|output|wire|inout)\s*(\[(\d+):(\d+)\])?\s*(\\\S+|\w+)\s*$", re.S)
    header = re.compile(r"^\s*module\s+(\\\S+|\w+)", re.S)
    cell = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\((.*)\)\s*$", re.S)
    assign = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*)$", re.S)
    for statement in statements:
        statement = statement.strip()
        if statement.startswith("endmodule"):
            statement = statement[len("endmodule"):].strip()
            module = None
            if not statement:
                continue
        match = header.match(statement)
        if match:
            module = Module(clean(match.group(1)))
            modules[module.name] = module
            continue
        if module is None:
            continue
        match = declaration.match(statement)
        if match:
            kind, _, msb, lsb, name = match.groups()
            name = clean(name)
            if msb is not None:
                module.widths[name] = (int(msb), int(lsb))
            else:
                module.widths.setdefault(name, (0, 0))
            if kind == "input":
                module.inputs.add(name)
            elif kind == "output":
                module.outputs.add(name)
            continue
        match = assign.match(statement)
        if match:
            left = bits_of(module, match.group(1))
            right = bits_of(module, match.group(2))
            for target, source in zip(left, right):
                module.drivers[target] = ("assign", source)
            continue
        match = cell.match(statement)
        if match:
            kind, name, body = match.groups()
            pins = {}
            for pin, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", body):
                pins[pin] = expression
            module.instances[clean(name)] = (clean(kind), pins)
    return modules


def resolve(modules):
    for module in modules.values():
        for name, (kind, pins) in module.instances.items():
            child = modules.get(kind)
            bits = {pin: bits_of(module, expression) for pin, expression in pins.items()}
            module.instances[name] = (kind, bits)
            for pin, pin_bits in bits.items():
                if child is not None:
                    if pin not in child.outputs:
                        continue
                    msb, lsb = child.widths[pin]
                    step = -1 if msb >= lsb else 1
                    for bit, target in zip(range(msb, lsb + step, step), pin_bits):
                        if target is not None:
                            module.drivers[target] = ("port", name, pin, bit)
                elif pin in OUTPUT_PINS:
                    for target in pin_bits:
                        if target is not None:
                            module.drivers[target] = ("cell", name, kind)


# Flops and RAM outputs behind the port, up to DEPTH register stages back,
# each with the stage at which it was first reached.
def cone(modules, top, port, depth):
    found = {}
    seen = set()
    module = modules[top]
    msb, lsb = module.widths[port]
    step = -1 if msb >= lsb else 1
    stack = [((), top, (port, bit), 1) for bit in range(msb, lsb + step, step)]
    stack.reverse()
    queue = []
    while stack or queue:
        if not stack:
            stack, queue = queue[::-1], []
        path, name, net, level = stack.pop()
        if (path, net) in seen or net is None:
            continue
        seen.add((path, net))
        module = modules[name]
        driver = module.drivers.get(net)
        if driver is None:
            if net[0] in module.inputs and path:
                parent_path = path[:-1]
                parent = top
                for instance in parent_path:
                    parent = modules[parent].instances[instance][0]
                kind, bits = modules[parent].instances[path[-1]]
                msb, lsb = module.widths[net[0]]
                step = -1 if msb >= lsb else 1
                offsets = list(range(msb, lsb + step, step))
                connection = bits.get(net[0], [])
                if net[1] in offsets and offsets.index(net[1]) < len(connection):
                    stack.append((parent_path, parent, connection[offsets.index(net[1])], level))
            continue
        if driver[0] == "assign":
            stack.append((path, name, driver[1], level))
        elif driver[0] == "port":
            _, instance, pin, bit = driver
            stack.append((path + (instance,), module.instances[instance][0], (pin, bit), level))
        else:
            _, instance, kind = driver
            register = kind.startswith(("DFF", "DHL", "DLL", "SDF", "fakeram"))
            if register:
                found.setdefault((path, instance), (kind, level))
                if level == depth:
                    continue
            for pin, bits in module.instances[instance][1].items():
                if pin in OUTPUT_PINS or pin in ("CLK", "clk"):
                    continue
                for bit in bits:
                    if register:
                        queue.append((path, name, bit, level + 1))
                    else:
                        stack.append((path, name, bit, level))
    return found


def reference(path, instance):
    parts = ["u_top"] + list(path) + [instance]
    return ".".join(part if re.fullmatch(r"[A-Za-z_]\w*", part) else "\\" + part + " " for part in parts)


def main():
    netlist, output, depth = sys.argv[1], sys.argv[2], int(sys.argv[3])
    ports = sys.argv[4:]
    modules = parse(netlist)
    resolve(modules)
    lines = ["task x_probe;", "  input integer index;", "  begin", "    case (index)"]
    for index, port in ports_with_index(ports):
        found = cone(modules, "zvj_top", port, depth)
        print(f"{port}: {len(found)} flops and RAM outputs within {depth} register stages")
        lines.append(f"      {index}: begin")
        for (path, instance), (kind, level) in sorted(found.items(), key=lambda item: (item[1][1], item[0])):
            pin = "rd_out" if kind.startswith("fakeram") else ("QN" if "QN" in kind or kind.startswith("SDF") else "Q")
            signal = f"{reference(path, instance)}.{pin}"
            label = "/".join(list(path) + [instance])
            lines.append(f"        if (^{signal} === 1'bx) $display(\"  {port} <- stage {level} {label} unknown\");")
        lines.append("      end")
    lines += ["      default: ;", "    endcase", "  end", "endtask"]
    with open(output, "w") as file:
        file.write("\n".join(lines) + "\n")


def ports_with_index(ports):
    for entry in ports:
        index, port = entry.split("=")
        yield int(index), port


if __name__ == "__main__":
    main()
