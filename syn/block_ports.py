#!/usr/bin/env python3
"""Block ports of one unit

Writes the Tcl lists block_inputs and block_outputs that syn/constraint.sdc
reads: the ports of a unit that the block wires straight to its own ports or
to a flop of its own glue logic.
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile

FLOP_TYPES = {"$dff", "$sdff", "$dffe", "$sdffe", "$sdffce"}
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))


def fail(message):
    print(f"block_ports: {message}", file=sys.stderr)
    sys.exit(1)


def read_block(block, file_list, params):
    """Elaborate the block with its hierarchy kept and return yosys JSON."""
    overrides = " ".join(f"-G {param}" for param in params)
    with tempfile.TemporaryDirectory(dir="/tmp") as scratch:
        netlist = os.path.join(scratch, "block.json")
        script = (
            f"read_slang -D SYNTHESIS -D BBL_ASAP7_MACROS --ignore-assertions --keep-hierarchy "
            f"--compat=vcs -Irtl/include -f {file_list} syn/bbl_macros_bb.v --top {block} "
            f"{overrides}; hierarchy -top {block}; select -module {block}; opt_expr; opt_clean; "
            f"opt_dff; opt_clean; select -clear; write_json {netlist}"
        )
        result = subprocess.run(
            ["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True, text=True
        )
        if result.returncode != 0:
            fail(f"yosys could not read {block}:\n{result.stderr}")
        with open(netlist) as handle:
            return json.load(handle)


def unit_ports(design, block, unit, instance=None):
    """Split the unit's ports by what the block connects them to."""
    modules = design["modules"]
    top = modules.get(block)
    if top is None:
        fail(f"no module {block} in the elaborated design")

    # Mark the bits of the block's own ports
    block_in = set()
    block_out = set()
    for port in top["ports"].values():
        target = block_in if port["direction"] == "input" else block_out
        target.update(bit for bit in port["bits"] if isinstance(bit, int))

    # Note which cell reads every bit, and the flops of the block's own glue
    readers = {}
    flop_q = set()
    instances = []
    for name, cell in top["cells"].items():
        module = modules.get(cell["type"])
        directions = cell.get("port_directions", {})
        if module is not None:
            directions = {p: v["direction"] for p, v in module["ports"].items()}
        is_flop = cell["type"] in FLOP_TYPES
        for port, bits in cell["connections"].items():
            if directions.get(port) == "input":
                for bit in bits:
                    readers.setdefault(bit, []).append((is_flop and port == "D", name))
            elif is_flop and port == "Q":
                flop_q.update(bit for bit in bits if isinstance(bit, int))
        if cell["type"].split("$")[0] == unit and instance in (None, name):
            instances.append((name, cell, module))

    if len(instances) != 1:
        which = f"instances named {instance}" if instance else "instances"
        fail(f"{block} holds {len(instances)} {which} of {unit}, expected one")
    name, cell, module = instances[0]

    # Keep a port when every bit of it meets a block port or a glue flop
    # with nothing but wire in between
    inputs = []
    outputs = []
    for port, info in module["ports"].items():
        bits = cell["connections"].get(port, [])
        if not bits or any(not isinstance(bit, int) for bit in bits):
            continue
        if info["direction"] == "input":
            if all(bit in block_in or bit in flop_q for bit in bits):
                inputs.append(port)
        elif info["direction"] == "output":
            if all(
                (bit in block_out or bit in readers)
                and all(is_data for is_data, _ in readers.get(bit, []))
                for bit in bits
            ):
                outputs.append(port)
    return name, sorted(inputs), sorted(outputs)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--block", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the block")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--instance", help="the instance, where the block holds the unit more than once")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    print(f"block_ports: {args.unit} in {args.block}")
    design = read_block(args.block, args.file_list, args.param)
    instance, inputs, outputs = unit_ports(design, args.block, args.unit, args.instance)

    # Write the lists
    with open(args.out, "w") as handle:
        handle.write(f"# Ports of {args.unit} ({args.block}.{instance}) wired to {args.block} ports\n")
        handle.write(f"set block_inputs {{{' '.join(inputs)}}}\n")
        handle.write(f"set block_outputs {{{' '.join(outputs)}}}\n")
    print(f"block_ports: {len(inputs)} inputs and {len(outputs)} outputs face {args.block}, in {args.out}")


if __name__ == "__main__":
    main()
