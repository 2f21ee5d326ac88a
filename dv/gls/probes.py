#!/usr/bin/env python3
"""Netlist copy with the top-level testbench probes under their RTL names."""

import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(([^;]*)\);", re.MULTILINE)
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($", re.MULTILINE)
CHANNEL = re.compile(r"^\\g_chan\[(\d+)\]\.u_chan$")


def modules(text):
    """Return {name: (ports, body)} of every module in the netlist."""
    found = {}
    for match in MODULE.finditer(text):
        end = text.index("\nendmodule", match.end())
        ports = {port.strip().lstrip("\\") for port in match.group(2).split(",")}
        found[match.group(1)] = (ports, text[match.end():end], end)
    return found


def instances(body):
    """Return {instance name: module name} of one module body."""
    return {name: module for module, name in INSTANCE.findall(body)}


def child(found, parent, name, port):
    """Check that an instance exists below a module and has a port."""
    cells = instances(found[parent][1])
    if name not in cells:
        sys.exit(f"probes: no instance {name} in {parent}")
    module = cells[name]
    if port not in found[module][0]:
        sys.exit(f"probes: {name} ({module}) has no port {port}")
    return module


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: probes.py netlist.v output.v")
    with open(sys.argv[1], encoding="utf-8") as netlist:
        text = netlist.read()
    found = modules(text)
    if "aq_top" not in found:
        sys.exit("probes: the netlist has no module aq_top")

    # Check the dispatcher ports read by the testbench
    child(found, "aq_top", "u_disp", "o_ch_adv_en")
    child(found, "aq_top", "u_disp", "i_ch_room")
    print("probes: u_disp carries o_ch_adv_en and i_ch_room")

    # Find every channel engine and its scheduler
    channels = {}
    for name, module in instances(found["aq_top"][1]).items():
        match = CHANNEL.match(name)
        if match:
            child(found, module, "u_sched", "o_reread_issued")
            channels[int(match.group(1))] = name
    if not channels or sorted(channels) != list(range(len(channels))):
        sys.exit(f"probes: channel engines found: {sorted(channels)}")
    print(f"probes: {len(channels)} channel engines, each with u_sched.o_reread_issued")

    # Add generate blocks of the RTL names
    lines = [
        "",
        f"  for (genvar ch = 0; ch < {len(channels)}; ch++) begin : g_chan",
        "    if (1) begin : u_chan",
        "      if (1) begin : u_sched",
        "        wire o_reread_issued;",
    ]
    for number, name in sorted(channels.items()):
        lines += [
            f"        if (ch == {number}) begin : g_channel_{number}",
            f"          assign o_reread_issued = {name} .u_sched.o_reread_issued;",
            "        end",
        ]
    lines += ["      end", "    end", "  end"]
    end = found["aq_top"][2]
    with open(sys.argv[2], "w", encoding="utf-8") as output:
        output.write(text[:end] + "\n".join(lines) + text[end:])
    print(f"probes: wrote {sys.argv[2]}")


if __name__ == "__main__":
    main()
