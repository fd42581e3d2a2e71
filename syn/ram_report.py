#!/usr/bin/env python3
"""RAM macros and flop arrays of a synthesized top, against the design's budgets."""

import argparse
import collections
import json
import re

# Memory budget table (Kbit), with the wrapper instances that belong to each row
RAM_BUDGET = [
    ("Receive buffer", 128, r"^u_rxp\.u_buf\.u_ring$"),
    ("DMA landing buffer", 192, r"^u_dma\.u_land\.u_land_ram$"),
    ("QP context", 144, r"^u_ctx\.u_bank\.g_ram\[[012]\]\.u_ram$"),
    ("CQ and SRQ context", 16, r"^u_ctx\.u_bank\.g_ram\[3\]\.u_ram$"),
    ("WQE store", 80, r"^u_sch\.u_store_(low|high)$"),
    ("Translation cache", 38, r"^u_mtt\.u_xlate\.u_frame_ram$"),
    ("Receive WQE cache", 8, r"^u_rsp\.u_prefetch\.u_cache\.u_data$"),
    ("Key cache", 7, r"^u_mtt\.u_keys\.u_body_ram$"),
    ("Address-handle cache", 6, r"^u_ctx\.u_ah\.u_ram$"),
]
SRAM_BUDGET_KBIT = 640
FLOP_ARRAY_BUDGET_KBIT = 40
WRAPPERS = ("cps_ram_sp", "cps_ram_1r1w")
REGISTER_NAME = re.compile(r"_q\d*$")


def load_tree(path):
    with open(path) as handle:
        tree = json.load(handle)
    nodes = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            if "addr" in node:
                nodes[node["addr"]] = node
            stack.extend(v for v in node.values() if isinstance(v, (dict, list)))
        elif isinstance(node, list):
            stack.extend(node)
    return tree, nodes


def parameter_values(module):
    values = {}
    for item in module.get("stmtsp", []):
        if item["type"] == "VAR" and item.get("isParam"):
            for const in item.get("valuep", []):
                match = re.search(r"'h([0-9a-fA-F]+)$", const.get("name", ""))
                if const["type"] == "CONST" and match:
                    values[item["name"]] = int(match.group(1), 16)
    return values


def type_shape(nodes, address):
    """Width in bits of a type, and whether it is an array of words."""
    dtype = nodes[address]
    kind = dtype["type"]
    if kind in ("REFDTYPE", "TYPEDEF") and dtype.get("refDTypep") in nodes:
        return type_shape(nodes, dtype["refDTypep"])
    if kind in ("PACKARRAYDTYPE", "UNPACKARRAYDTYPE"):
        high, low = (int(x) for x in dtype["declRange"].strip("[]").split(":"))
        count = abs(high - low) + 1
        element_width, _ = type_shape(nodes, dtype["refDTypep"])
        words = kind == "UNPACKARRAYDTYPE" or element_width > 1
        return count * element_width, words
    if kind == "BASICDTYPE":
        if "range" in dtype:
            high, low = (int(x) for x in dtype["range"].split(":"))
            return abs(high - low) + 1, False
        return {"int": 32, "integer": 32, "byte": 8, "shortint": 16, "longint": 64}.get(
            dtype.get("keyword"), 1
        ), False
    if kind in ("STRUCTDTYPE", "UNIONDTYPE"):
        widths = [type_shape(nodes, m["dtypep"])[0] for m in dtype.get("membersp", [])]
        return (sum(widths) if kind == "STRUCTDTYPE" else max(widths, default=0)), False
    if kind == "ENUMDTYPE":
        return type_shape(nodes, dtype["refDTypep"])
    return 0, False


def walk(tree, nodes, top):
    """Wrapper instances with their parameters, and register arrays, by instance path."""
    modules = {m["addr"]: m for m in tree["modulesp"]}
    rams = []
    arrays = {}

    def visit(items, path, module_name):
        for item in items:
            kind = item["type"]
            if kind == "CELL":
                module = modules[item["modp"]]
                inner = path + [item["name"]]
                if module["origName"] in WRAPPERS:
                    rams.append((".".join(inner), module["origName"], parameter_values(module)))
                visit(module.get("stmtsp", []), inner, module["origName"])
            elif kind == "GENBLOCK":
                inner = path + [item["name"]]
                visit(item.get("stmtsp", []) + item.get("itemsp", []), inner, module_name)
            elif kind == "VAR" and item.get("varType") == "VAR" and REGISTER_NAME.search(
                item["name"]
            ):
                width, words = type_shape(nodes, item["dtypep"])
                if words:
                    arrays[".".join(path + [item["name"]])] = (module_name, width)

    top_module = next(m for m in tree["modulesp"] if m["name"] == top)
    visit(top_module.get("stmtsp", []), [], top)
    return rams, arrays


def variable_of(register):
    name = register.replace("/", ".")
    name = re.sub(r"\$.*$", "", name)
    return re.sub(r"(\[\d+\])+$", "", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tree", required=True, help="Verilator --json-only tree")
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", required=True, help="macros.tsv of synthesis")
    parser.add_argument("--registers", required=True, help="registers.txt of synthesis")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    tree, nodes = load_tree(args.tree)
    rams, arrays = walk(tree, nodes, args.top)

    macros = collections.defaultdict(collections.Counter)
    with open(args.macros) as handle:
        next(handle)
        for line in handle:
            instance, cell, _ = line.rstrip("\n").split("\t")
            wrapper = re.sub(r"\.g_macros\..*$", "", instance.replace("/", "."))
            macros[wrapper][cell] += 1

    register_bits = collections.Counter()
    with open(args.registers) as handle:
        for line in handle:
            register_bits[variable_of(line.strip())] += 1

    lines = [f"# RAM and flop arrays of {args.top}", ""]
    lines += ["## RAM wrappers", ""]
    lines += ["| Instance | Kind | Depth x Width | Kbit | Mapped to | Macro Kbit |",
              "|---|---|---|---|---|---|"]
    logical = {}
    physical = {}
    for path, kind, values in rams:
        depth, width = values["Depth"], values["Width"]
        logical[path] = depth * width
        cells = macros.get(path, {})
        physical[path] = sum(count * int(re.search(r"(\d+)x(\d+)$", cell).group(1))
                             * int(re.search(r"(\d+)x(\d+)$", cell).group(2))
                             for cell, count in cells.items())
        mapped = ", ".join(f"{count} x {cell}" for cell, count in sorted(cells.items()))
        if not mapped:
            flops = register_bits.get(path + ".g_flops.mem_q", 0)
            mapped = f"{flops} flops" if flops else "nothing (removed by synthesis)"
        lines.append(f"| {path} | {kind} | {depth} x {width} | {depth * width / 1024:.1f} | "
                     f"{mapped} | {physical[path] / 1024:.1f} |")

    lines += ["", "## Against the RAM budget", ""]
    lines += ["| RAM | Budget Kbit | Logical Kbit | Macro Kbit | Instances |",
              "|---|---|---|---|---|"]
    claimed = set()
    for label, budget, pattern in RAM_BUDGET:
        members = [p for p in logical if re.search(pattern, p)]
        claimed.update(members)
        lines.append(f"| {label} | {budget} | {sum(logical[p] for p in members) / 1024:.1f} | "
                     f"{sum(physical[p] for p in members) / 1024:.1f} | {len(members)} |")
    others = [p for p in logical if p not in claimed and physical[p] > 0]
    lines.append(f"| Other macros | - | {sum(logical[p] for p in others) / 1024:.1f} | "
                 f"{sum(physical[p] for p in others) / 1024:.1f} | {len(others)} |")
    total_macro = sum(physical.values()) / 1024
    lines += ["", f"Macro bits in all: {total_macro:.1f} Kbit of {SRAM_BUDGET_KBIT} Kbit "
              f"({'within' if total_macro <= SRAM_BUDGET_KBIT else 'over'} budget)."]

    lines += ["", "## Flop arrays", ""]
    lines += ["Register variables declared as arrays of words, with the flip-flops that "
              "synthesis kept for them.", ""]
    by_unit = collections.Counter()
    kept = []
    for path, (module, width) in arrays.items():
        bits = register_bits.get(path, 0)
        if bits:
            by_unit[path.split(".")[0]] += bits
            kept.append((bits, path, module, width))
    lines += ["| Unit | Flop-array bits |", "|---|---|"]
    for unit, bits in sorted(by_unit.items()):
        lines.append(f"| {unit} | {bits} |")
    total_arrays = sum(by_unit.values()) / 1024
    lines += ["", f"Flop arrays in all: {total_arrays:.1f} Kbit of {FLOP_ARRAY_BUDGET_KBIT} "
              f"Kbit ({'within' if total_arrays <= FLOP_ARRAY_BUDGET_KBIT else 'over'} budget)."]
    lines += ["", "| Bits | Array | Module | Declared bits |", "|---|---|---|---|"]
    for bits, path, module, width in sorted(kept, reverse=True)[:25]:
        lines.append(f"| {bits} | {path} | {module} | {width} |")

    all_flops = collections.Counter(v.split(".")[0] for v in register_bits.elements())
    lines += ["", "## All flip-flops by unit", "", "| Unit | Flip-flops |", "|---|---|"]
    for unit, bits in sorted(all_flops.items()):
        lines.append(f"| {unit} | {bits} |")
    lines += ["", f"Flip-flops in all: {sum(all_flops.values())}."]

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
