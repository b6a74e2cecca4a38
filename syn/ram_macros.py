#!/usr/bin/env python3
"""Build the large RAM wrappers of an RTLIL design from ASAP7 fakeram macros.

The layout flow maps every RAM above the size limit to the platform's macros,
so synthesis builds those wrappers from the same macros and times them from
their Liberty models. The macro type of a wrapper is the one that needs the
fewest macros, then the least area.
"""

import argparse
import math
import re
import sys

MODULE_RE = re.compile(r"^module (\S+)$")
MEMORY_RE = re.compile(r"^\s*memory (?:width (\d+) )?(?:offset \d+ )?size (\d+) (\S+)$")
WIRE_RE = re.compile(r"^\s*wire (?:width (\d+) )?(?:upto )?(?:offset \d+ )?(input|output) \d+ (\S+)$")
CELL_RE = re.compile(r"cell\s*\(\s*\"?(\w+)\"?\s*\)")
AREA_RE = re.compile(r"^\s*area\s*:\s*([\d.]+)")
SIZE_RE = re.compile(r"_(\d+)x(\d+)$")

WRAPPER_KINDS = {"hmd_ram_sp": "sp", "hmd_ram_1r1w": "1r1w"}
SP_PORTS = ["clk", "en", "we", "addr", "wdata", "rdata"]
DUAL_PORTS = ["clk", "we", "waddr", "wdata", "re", "raddr", "rdata"]
BUFFER = "BUFx4_ASAP7_75t_R"
LEAF_BUFFER = "BUFx2_ASAP7_75t_R"


def log(message):
    print(f"[ram] {message}", flush=True)


class Macro:
    def __init__(self, name, kind, depth, width, area):
        self.name = name
        self.kind = kind
        self.depth = depth
        self.width = width
        self.area = area
        self.addr_width = max(1, int(math.log2(depth)))


def read_macros(paths):
    # Name, pins and area of every macro model
    macros = []
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        cell = CELL_RE.search(text)
        if not cell:
            sys.exit(f"ram: no cell in {path}")
        name = cell.group(1)
        size = SIZE_RE.search(name)
        area = None
        for line in text[cell.end():].splitlines():
            match = AREA_RE.match(line)
            if match:
                area = float(match.group(1))
                break
        if not size or area is None:
            sys.exit(f"ram: cannot read the size or area of {name} in {path}")
        if "pin(ren_in)" in text.replace(" ", ""):
            kind = "1r1w"
        elif "pin(ce_in)" in text.replace(" ", ""):
            kind = "sp"
        else:
            sys.exit(f"ram: {name} has neither the single-port nor the register-file pins")
        depth, width = int(size.group(1)), int(size.group(2))
        if depth & (depth - 1):
            sys.exit(f"ram: {name} is not a power of two deep")
        macros.append(Macro(name, kind, depth, width, area))
    return macros


def read_wrappers(path):
    # Every RAM wrapper module with its memory size and port widths
    wrappers = []
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = MODULE_RE.match(line)
            if match:
                name = match.group(1)
                base = name.lstrip("\\").split("$", 1)[0]
                base = re.sub(r"_v\d+$", "", base)
                current = None
                if base in WRAPPER_KINDS:
                    current = {"name": name, "kind": WRAPPER_KINDS[base], "memories": [],
                               "ports": {}}
                    wrappers.append(current)
                continue
            if current is None:
                continue
            if line == "end":
                current = None
                continue
            match = MEMORY_RE.match(line)
            if match:
                width = int(match.group(1) or 1)
                current["memories"].append((width, int(match.group(2))))
                continue
            match = WIRE_RE.match(line)
            if match:
                current["ports"][match.group(3).lstrip("\\")] = int(match.group(1) or 1)
    for wrapper in wrappers:
        if len(wrapper["memories"]) != 1:
            sys.exit(f"ram: {wrapper['name']} holds {len(wrapper['memories'])} memories, "
                     "expected one")
        wrapper["width"], wrapper["depth"] = wrapper["memories"][0]
        expected = SP_PORTS if wrapper["kind"] == "sp" else DUAL_PORTS
        if sorted(wrapper["ports"]) != sorted(expected):
            sys.exit(f"ram: {wrapper['name']} has ports {sorted(wrapper['ports'])}")
    return wrappers


def choose(wrapper, macros):
    # Fewest macros, then least area
    best = None
    for macro in macros:
        if macro.kind != wrapper["kind"]:
            continue
        banks = math.ceil(wrapper["depth"] / macro.depth)
        columns = math.ceil(wrapper["width"] / macro.width)
        key = (banks * columns, banks * columns * macro.area, macro.name)
        if best is None or key < best[0]:
            best = (key, macro, banks, columns)
    if best is None:
        sys.exit(f"ram: no {wrapper['kind']} macro for {wrapper['name']}")
    return best[1], best[2], best[3]


def verilog_name(name):
    name = name.lstrip("\\")
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name):
        return name
    return "\\" + name + " "


def address_slice(signal, addr_width, macro):
    # Low address bits of a macro, zero-extended when the wrapper is shallower
    if addr_width >= macro.addr_width:
        return f"{signal}[{macro.addr_width - 1}:0]"
    return f"{{{macro.addr_width - addr_width}'d0, {signal}}}"


def bank_match(signal, addr_width, macro, bank, banks):
    if banks == 1:
        return "1'b1"
    return f"({signal}[{addr_width - 1}:{macro.addr_width}] == {bank})"


def fan_out(out, signal, width, copies, name):
    # Drive each macro pin of a shared input through its own buffer, behind
    # one buffer at the wrapper input, so that neither the driver outside
    # nor one gate inside sees the pins of every macro.
    if copies == 1:
        return [signal]
    out.write(f"  wire [{width - 1}:0] {name}_root;\n")
    for bit in range(width):
        source = f"{signal}[{bit}]" if width > 1 else signal
        out.write(f"  {BUFFER} {name}_root_{bit} (.A({source}), .Y({name}_root[{bit}]));\n")
    names = []
    for copy in range(copies):
        copy_name = f"{name}_{copy}"
        out.write(f"  wire [{width - 1}:0] {copy_name};\n")
        for bit in range(width):
            out.write(f"  {LEAF_BUFFER} {copy_name}_{bit} (.A({name}_root[{bit}]), "
                      f".Y({copy_name}[{bit}]));\n")
        names.append(copy_name)
    return names


def write_wrapper(out, wrapper, macro, banks, columns):
    width = wrapper["width"]
    addr_width = wrapper["ports"]["addr" if wrapper["kind"] == "sp" else "raddr"]
    padded = columns * macro.width
    bank_width = max(1, addr_width - macro.addr_width)
    sp = wrapper["kind"] == "sp"
    ports = SP_PORTS if sp else DUAL_PORTS
    out.write(f"module {verilog_name(wrapper['name'])}({', '.join(ports)});\n")
    out.write("  input clk;\n")
    if sp:
        out.write("  input en;\n  input we;\n")
        out.write(f"  input [{addr_width - 1}:0] addr;\n")
    else:
        out.write("  input we;\n  input re;\n")
        out.write(f"  input [{addr_width - 1}:0] waddr;\n  input [{addr_width - 1}:0] raddr;\n")
    out.write(f"  input [{width - 1}:0] wdata;\n  output [{width - 1}:0] rdata;\n")
    out.write(f"  wire [{padded - 1}:0] word_in;\n")
    out.write(f"  assign word_in = {{{{{padded - width}{{1'b0}}}}, wdata}};\n" if padded > width
              else "  assign word_in = wdata;\n")
    macros = banks * columns
    if sp:
        addr = fan_out(out, "addr", addr_width, macros, "addr_copy")
        write = fan_out(out, "we", 1, macros, "we_copy")
    else:
        write_addr = fan_out(out, "waddr", addr_width, macros, "waddr_copy")
        read_addr = fan_out(out, "raddr", addr_width, macros, "raddr_copy")
    for bank in range(banks):
        out.write(f"  wire [{padded - 1}:0] word_out_{bank};\n")
        if sp:
            out.write(f"  wire select_{bank} = en & {bank_match('addr', addr_width, macro, bank, banks)};\n")
            select = fan_out(out, f"select_{bank}", 1, columns, f"select_{bank}_copy")
        else:
            out.write(f"  wire write_{bank} = we & {bank_match('waddr', addr_width, macro, bank, banks)};\n")
            out.write(f"  wire read_{bank} = re & {bank_match('raddr', addr_width, macro, bank, banks)};\n")
            write_select = fan_out(out, f"write_{bank}", 1, columns, f"write_{bank}_copy")
            read_select = fan_out(out, f"read_{bank}", 1, columns, f"read_{bank}_copy")
        for column in range(columns):
            index = bank * columns + column
            pick = index if macros > 1 else 0
            bits = f"[{(column + 1) * macro.width - 1}:{column * macro.width}]"
            out.write(f"  {macro.name} macro_{bank}_{column} (\n")
            if sp:
                out.write("    .clk(clk),\n")
                out.write(f"    .ce_in({select[column if columns > 1 else 0]}),\n")
                out.write(f"    .we_in({write[pick]}),\n")
                out.write(f"    .addr_in({address_slice(addr[pick], addr_width, macro)}),\n")
                out.write(f"    .wd_in(word_in{bits}),\n    .rd_out(word_out_{bank}{bits})\n")
            else:
                out.write("    .wclk(clk),\n    .rclk(clk),\n")
                out.write(f"    .wen_in({write_select[column if columns > 1 else 0]}),\n")
                out.write(f"    .ren_in({read_select[column if columns > 1 else 0]}),\n")
                out.write(f"    .waddr_in({address_slice(write_addr[pick], addr_width, macro)}),\n")
                out.write(f"    .raddr_in({address_slice(read_addr[pick], addr_width, macro)}),\n")
                out.write(f"    .wdata_in(word_in{bits}),\n    .wmask_in({{{macro.width}{{1'b1}}}}),\n")
                out.write(f"    .rdata_out(word_out_{bank}{bits})\n")
            out.write("  );\n")
    if banks == 1:
        out.write(f"  assign rdata = word_out_0[{width - 1}:0];\n")
    else:
        read_enable = "en & ~we" if sp else "re"
        read_addr = "addr" if sp else "raddr"
        out.write(f"  reg [{bank_width - 1}:0] bank_reg;\n")
        out.write(f"  always @(posedge clk) if ({read_enable}) "
                  f"bank_reg <= {read_addr}[{addr_width - 1}:{macro.addr_width}];\n")
        out.write(f"  reg [{width - 1}:0] read_word;\n  always @(*) begin\n")
        out.write(f"    read_word = word_out_0[{width - 1}:0];\n")
        for bank in range(1, banks):
            out.write(f"    if (bank_reg == {bank}) read_word = word_out_{bank}[{width - 1}:0];\n")
        out.write("  end\n  assign rdata = read_word;\n")
    out.write("endmodule\n\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("design", help="RTLIL file holding the RAM wrapper modules")
    parser.add_argument("--libs", required=True, help="macro Liberty files, space separated")
    parser.add_argument("--max-bits", type=int, default=4096)
    parser.add_argument("--verilog", required=True, help="replacement modules written here")
    parser.add_argument("--report", required=True, help="table of the mapping written here")
    args = parser.parse_args()

    macros = read_macros(args.libs.split())
    wrappers = read_wrappers(args.design)
    rows = []
    with open(args.verilog, "w") as out:
        out.write("// RAM wrappers built from fakeram macros, written by syn/ram_macros.py\n\n")
        for wrapper in wrappers:
            bits = wrapper["depth"] * wrapper["width"]
            name = wrapper["name"].lstrip("\\")
            size = f"{wrapper['depth']}x{wrapper['width']}"
            if bits <= args.max_bits:
                rows.append(f"{name} {wrapper['kind']} {size} {bits} flip-flops")
                log(f"{name}: {size}, {bits} bits, kept in flip-flops")
                continue
            macro, banks, columns = choose(wrapper, macros)
            write_wrapper(out, wrapper, macro, banks, columns)
            rows.append(f"{name} {wrapper['kind']} {size} {bits} {macro.name} "
                        f"{banks}x{columns} {banks * columns * macro.area:.1f}")
            log(f"{name}: {size}, {bits} bits, {banks * columns} x {macro.name} "
                f"({banks} deep, {columns} wide)")
    with open(args.report, "w") as out:
        out.write("\n".join(rows) + ("\n" if rows else ""))
    if not wrappers:
        log("no RAM wrapper in the design")


if __name__ == "__main__":
    main()
