#!/usr/bin/env python3
"""Netlist split for the channel engine library, with the testbench probes."""

import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(([^;]*)\);", re.MULTILINE)
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($", re.MULTILINE)
CHANNEL = re.compile(r"^\\g_chan\[(\d+)\]\.u_chan$")
CHANNEL_MODULE = "aq_chan"
PROBE = "o_probe_reread_issued"


def modules(text):
    """Return {name: (ports, body, start, end)} of every module in the netlist."""
    found = {}
    for match in MODULE.finditer(text):
        end = text.index("\nendmodule", match.end()) + len("\nendmodule")
        ports = {port.strip().lstrip("\\") for port in match.group(2).split(",")}
        found[match.group(1)] = (ports, text[match.end():end], match.start(), end)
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


def below(found, top, stop=None):
    """Return the netlist modules under top in definition order, without those under stop."""
    reached = {top}
    pending = [top]
    while pending:
        for module in instances(found[pending.pop()][1]).values():
            if module in found and module != stop and module not in reached:
                reached.add(module)
                pending.append(module)
    return sorted(reached, key=lambda name: found[name][2])


def add_probe_port(text):
    """Bring the scheduler's re-read pulse out of the channel engine."""
    header = re.compile(rf"^module {CHANNEL_MODULE}\s*\(([^;]*)\);", re.MULTILINE)
    match = header.search(text)
    if not match:
        sys.exit(f"probes: no module {CHANNEL_MODULE} after the rename")
    added = [
        f"module {CHANNEL_MODULE} ({match.group(1)}, {PROBE});",
        f"  output {PROBE};",
        f"  assign {PROBE} = u_sched.o_reread_issued;",
    ]
    return text[:match.start()] + "\n".join(added) + text[match.end():]


def connect_probes(text, channels):
    """Connect the probe port of every channel engine to a wire of aq_top."""
    for number in sorted(channels):
        instance = re.compile(
            rf"^  {CHANNEL_MODULE}\s+\\g_chan\[{number}\]\.u_chan\s*\($", re.MULTILINE)
        match = instance.search(text)
        if not match:
            sys.exit(f"probes: no instance of {CHANNEL_MODULE} for channel {number}")
        wire = f"probe_reread_issued_{number}"
        text = (text[:match.start()] + f"  wire {wire};\n" + match.group(0) +
                f"\n    .{PROBE}({wire})," + text[match.end():])
    return text


def rtl_names(count):
    """Return generate blocks that carry the re-read pulses under their RTL names."""
    lines = [
        "",
        f"  for (genvar ch = 0; ch < {count}; ch++) begin : g_chan",
        "    if (1) begin : u_chan",
        "      if (1) begin : u_sched",
        "        wire o_reread_issued;",
    ]
    for number in range(count):
        lines += [
            f"        if (ch == {number}) begin : g_channel_{number}",
            f"          assign o_reread_issued = probe_reread_issued_{number};",
            "        end",
        ]
    lines += ["      end", "    end", "  end"]
    return "\n".join(lines)


def write(path, text, found, names):
    """Write the listed modules of a netlist text to a file."""
    with open(path, "w", encoding="utf-8") as output:
        for name in names:
            output.write(text[found[name][2]:found[name][3]] + "\n\n")
    print(f"probes: wrote {path} with {len(names)} modules")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: probes.py netlist.v top.v channel.v")
    with open(sys.argv[1], encoding="utf-8") as netlist:
        text = netlist.read()
    found = modules(text)
    if "aq_top" not in found:
        sys.exit("probes: the netlist has no module aq_top")
    if CHANNEL_MODULE in found:
        sys.exit(f"probes: the netlist already has a module {CHANNEL_MODULE}")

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
            channels[int(match.group(1))] = module
    if not channels or sorted(channels) != list(range(len(channels))):
        sys.exit(f"probes: channel engines found: {sorted(channels)}")
    shared = set(channels.values())
    if len(shared) != 1:
        sys.exit(f"probes: the channel engines are {len(shared)} modules, not one")
    print(f"probes: {len(channels)} channel engines, each an instance of {channels[0]}")

    # Rename the channel engine and add its probe port
    # The engine is built as a library of its own, and nothing outside a
    # library can reach into it, so the scheduler's re-read pulse leaves the
    # engine on a port of its own.
    text = text.replace(channels[0] + " ", CHANNEL_MODULE + " ")
    text = add_probe_port(text)
    text = connect_probes(text, channels)
    found = modules(text)
    end = found["aq_top"][3] - len("\nendmodule")
    text = text[:end] + rtl_names(len(channels)) + text[end:]
    found = modules(text)
    print(f"probes: renamed the channel engine to {CHANNEL_MODULE}, with the port {PROBE}")

    # Split the netlist at the channel engine
    write(sys.argv[2], text, found, below(found, "aq_top", stop=CHANNEL_MODULE))
    write(sys.argv[3], text, found, below(found, CHANNEL_MODULE))


if __name__ == "__main__":
    main()
