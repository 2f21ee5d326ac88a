#!/usr/bin/env python3
"""Verilator with coverage

Usage: coverage_wrap.py VERILATOR ROOT DATA_DIR ARGS...

Runs Verilator with line and user coverage and the cover modules of the RTL
units in the build, then replaces the built binary by a script that gives
every run its own data file in DATA_DIR.
"""

import os
import subprocess
import sys

# Cover module for each unit, added when the unit is part of the build
COVER_MODULES = {
    "aq_seq.sv": "dv/tb/aq_cov_seq.sv",
    "aq_agen.sv": "dv/tb/aq_cov_agen.sv",
    "aq_prog_check.sv": "dv/tb/aq_cov_check.sv",
    "aq_log.sv": "dv/tb/aq_cov_log.sv",
    "aq_sched.sv": "dv/tb/aq_cov_sched.sv",
    "aq_ra.sv": "dv/tb/aq_cov_ra.sv",
}


def sources(args):
    """List the source files named on the command line and in its -f lists"""
    names = []
    index = 0
    while index < len(args):
        arg = args[index]
        if arg in ("-f", "-F") and index + 1 < len(args):
            path = args[index + 1]
            if os.path.exists(path):
                with open(path) as handle:
                    for line in handle:
                        names.extend(line.split("//")[0].split())
            index += 2
            continue
        names.append(arg)
        index += 1
    return names


def option(args, names, default):
    for index, arg in enumerate(args[:-1]):
        if arg in names:
            return args[index + 1]
    return default


def main():
    verilator, root, data = sys.argv[1:4]
    args = sys.argv[4:]
    binary = "--binary" in args
    flags = []
    modules = []
    if binary:
        # Count RTL lines only: testbench lines would bloat the C++ of the top-level build
        config = os.path.join(os.path.dirname(os.path.dirname(data)), "testbench_off.vlt")
        # Write it under a name of its own and rename, because benches build side by side
        with open(f"{config}.{os.getpid()}", "w") as handle:
            handle.write('`verilator_config\ncoverage_off -file "*dv/*"\n')
        os.replace(f"{config}.{os.getpid()}", config)
        flags = ["--coverage-line", "--coverage-user", config]
        present = {os.path.basename(name) for name in sources(args)}
        for unit, module in COVER_MODULES.items():
            if unit in present:
                modules.append(os.path.join(root, module))

    # Cover modules go last, after the package they import
    result = subprocess.run([verilator] + flags + args + modules)
    if result.returncode != 0 or not binary:
        return result.returncode

    # Put a script in place of the binary that names a fresh data file on every run
    mdir = option(args, ("-Mdir", "--Mdir"), "obj_dir")
    top = option(args, ("--top-module", "--top"), "top")
    exe = os.path.join(mdir, option(args, ("-o",), "V" + top))
    if not os.path.isabs(exe):
        exe = os.path.join(os.getcwd(), exe)
    os.replace(exe, exe + ".cov")
    tag = os.path.relpath(exe, os.getcwd()).replace("/", "_").replace(".", "_")
    with open(exe, "w") as handle:
        handle.write("#!/usr/bin/env bash\n")
        handle.write(f'file=$(mktemp "{data}/{tag}_XXXXXX.dat")\n')
        handle.write(f'exec "{exe}.cov" "$@" +verilator+coverage+file+"$file"\n')
    os.chmod(exe, 0o755)
    return 0


if __name__ == "__main__":
    sys.exit(main())
