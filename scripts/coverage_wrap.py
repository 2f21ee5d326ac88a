#!/usr/bin/env python3
"""Verilator with coverage

coverage_wrap.py install ROOT       put a verilator wrapper in ROOT/build/coverage/bin
coverage_wrap.py run VERILATOR ROOT ARGS...
coverage_wrap.py fingerprint ROOT
coverage_wrap.py stamp ROOT PART TREE INCOMPLETE NAME=STATUS...
coverage_wrap.py check ROOT PART
"""

import hashlib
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
    "aq_chan.sv": "dv/tb/aq_cov_chan.sv",
    "aq_regs.sv": "dv/tb/aq_cov_regs.sv",
    "aq_disp.sv": "dv/tb/aq_cov_disp.sv",
}

# Only the small build is measured
SMALL_DEFINES = ("+define+AQ_BUILD_SMALL", "-DAQ_BUILD_SMALL")

# Everything that decides what the instrumented benches build and run
TREE_DIRS = ("rtl", "dv")
TREE_FILES = ("scripts/coverage_wrap.py",)
TREE_SKIP = ("dv/cov/",)


def coverage_dir(root):
    return os.path.join(root, "build", "coverage")


def sources(args):
    """List the source files and options named on the command line and in its -f lists"""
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


def fingerprint(root):
    """Hash the path and contents of every file that goes into an instrumented run"""
    paths = [name for name in TREE_FILES if os.path.isfile(os.path.join(root, name))]
    for top in TREE_DIRS:
        for folder, dirs, files in os.walk(os.path.join(root, top)):
            dirs[:] = sorted(name for name in dirs if name != "__pycache__")
            for name in files:
                path = os.path.relpath(os.path.join(folder, name), root)
                if not path.startswith(TREE_SKIP):
                    paths.append(path)
    digest = hashlib.sha256()
    for path in sorted(paths):
        digest.update(path.encode() + b"\0")
        with open(os.path.join(root, path), "rb") as handle:
            digest.update(hashlib.sha256(handle.read()).digest())
    return digest.hexdigest()


def install(root):
    """Write the verilator wrapper that runs and test scripts put first on PATH"""
    real = None
    for folder in os.environ.get("PATH", "").split(os.pathsep):
        candidate = os.path.join(folder, "verilator")
        if folder and os.path.abspath(folder) != os.path.join(coverage_dir(root), "bin") \
                and os.access(candidate, os.X_OK):
            real = candidate
            break
    if real is None:
        print("coverage: verilator is not on PATH")
        return 1
    folder = os.path.join(coverage_dir(root), "bin")
    os.makedirs(folder, exist_ok=True)
    wrapper = os.path.join(folder, "verilator")
    with open(f"{wrapper}.{os.getpid()}", "w") as handle:
        handle.write("#!/usr/bin/env bash\n")
        handle.write(f'exec python3 "{os.path.abspath(__file__)}" run "{real}" "{root}" "$@"\n')
    os.chmod(f"{wrapper}.{os.getpid()}", 0o755)
    os.replace(f"{wrapper}.{os.getpid()}", wrapper)
    print(wrapper)
    return 0


def run(verilator, root, args):
    """Build with coverage and the cover modules, for a binary of the small build only"""
    names = sources(args)
    if "--binary" not in args or not any(name in SMALL_DEFINES for name in names):
        return subprocess.run([verilator] + args).returncode

    mdir = option(args, ("-Mdir", "--Mdir"), "obj_dir")
    top = option(args, ("--top-module", "--top"), "top")
    exe = os.path.join(mdir, option(args, ("-o",), "V" + top))
    if not os.path.isabs(exe):
        exe = os.path.join(os.getcwd(), exe)

    # Put the binary of an earlier build back, because a script newer than the objects would
    # stop make from linking and would then be taken for the binary
    if os.path.isfile(exe + ".cov"):
        os.replace(exe + ".cov", exe)

    # Count RTL lines only: testbench lines would bloat the C++ of the top-level build
    config = os.path.join(coverage_dir(root), "testbench_off.vlt")
    os.makedirs(coverage_dir(root), exist_ok=True)
    with open(f"{config}.{os.getpid()}", "w") as handle:
        handle.write('`verilator_config\ncoverage_off -file "*dv/*"\n')
    os.replace(f"{config}.{os.getpid()}", config)
    flags = ["--coverage-line", "--coverage-user", config]

    # Cover modules go last, after the package they import
    present = {os.path.basename(name) for name in names}
    modules = [os.path.join(root, module) for unit, module in COVER_MODULES.items()
               if unit in present]
    result = subprocess.run([verilator] + flags + args + modules)
    if result.returncode != 0:
        return result.returncode

    # Put a script in place of the binary that gives every run its own data file
    # A run outside a test or coverage script (no AQ_COVERAGE_NAME) writes its data nowhere, so
    # that it cannot join the data of a finished run.
    data = os.path.join(coverage_dir(root), "data")
    tag = os.path.relpath(exe, root).replace("/", "_").replace(".", "_")
    os.replace(exe, exe + ".cov")
    with open(exe, "w") as handle:
        handle.write("#!/usr/bin/env bash\n")
        handle.write('if [ -z "${AQ_COVERAGE_NAME:-}" ]; then\n')
        handle.write('  file=/dev/null\n')
        handle.write("else\n")
        handle.write("  part=unit\n")
        handle.write('  [ "$AQ_COVERAGE_NAME" = top ] && part=top\n')
        handle.write(f'  mkdir -p "{data}/$part"\n')
        handle.write(f'  file=$(mktemp "{data}/$part/${{AQ_COVERAGE_NAME}}__{tag}_XXXXXX.dat")\n')
        handle.write("fi\n")
        handle.write(f'exec "{exe}.cov" "$@" +verilator+coverage+file+"$file"\n')
    os.chmod(exe, 0o755)
    return 0


def stamp(root, part, tree, incomplete, statuses):
    """Record which tree a part's data came from, whether it is whole, and each test's result"""
    folder = os.path.join(coverage_dir(root), "data", part)
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, "stamp")
    results = {}
    if os.path.isfile(path) and tree == "keep":
        with open(path) as handle:
            old = [line.split(" ", 1) for line in handle.read().splitlines()]
        fields = {key: value for key, value in old if key != "test"}
        tree = fields.get("tree", "none")
        incomplete = fields.get("incomplete", "")
        results = dict(value.split(" ", 1) for key, value in old if key == "test")
    elif tree == "keep":
        print(f"coverage: the {part} part has no stamp to update")
        return 1
    for item in statuses:
        name, _, status = item.partition("=")
        results[name] = status
    with open(f"{path}.{os.getpid()}", "w") as handle:
        handle.write(f"tree {tree}\n")
        handle.write(f"incomplete {incomplete}\n")
        for name in sorted(results):
            handle.write(f"test {name} {results[name]}\n")
    os.replace(f"{path}.{os.getpid()}", path)
    return 0


def known_failures(root):
    names = set()
    path = os.path.join(root, "dv", "known_failures.txt")
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    names.add(line.split("\t")[0].strip())
    return names


def check(root, part):
    """Say whether a part's data is from this tree, whole and from passing tests"""
    path = os.path.join(coverage_dir(root), "data", part, "stamp")
    if not os.path.isfile(path):
        print(f"coverage: the {part} part has no data stamp, so no complete run left its data")
        return 1
    fields = {}
    results = {}
    with open(path) as handle:
        for line in handle.read().splitlines():
            key, _, value = line.partition(" ")
            if key == "test":
                name, _, status = value.partition(" ")
                results[name] = status
            else:
                fields[key] = value
    if fields.get("tree") != fingerprint(root):
        print(f"coverage: the {part} part's data is stale: rtl or dv changed since it was made")
        return 1
    if fields.get("incomplete"):
        print(f"coverage: the {part} part's data is not from the whole suite: "
              f"{fields['incomplete']}")
        return 1
    expected = ["top"] if part == "top" else [
        "unit_" + name for name in sorted(os.listdir(os.path.join(root, "dv", "unit")))
        if os.path.isfile(os.path.join(root, "dv", "unit", name, "run.sh"))]
    missing = [name for name in expected if name not in results]
    if missing:
        print(f"coverage: the {part} part has no result for {' '.join(missing)}")
        return 1
    listed = known_failures(root)
    failed = [name for name in expected if results[name] != "pass" and name not in listed]
    if failed:
        print(f"coverage: the {part} part's data comes from failing runs: {' '.join(failed)}")
        return 1
    return 0


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 2
    command = sys.argv[1]
    root = os.path.abspath(sys.argv[3] if command == "run" else sys.argv[2])
    if command == "install":
        return install(root)
    if command == "run":
        return run(sys.argv[2], root, sys.argv[4:])
    if command == "fingerprint":
        print(fingerprint(root))
        return 0
    if command == "stamp" and len(sys.argv) >= 6:
        return stamp(root, sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6:])
    if command == "check" and len(sys.argv) == 4:
        return check(root, sys.argv[3])
    print(__doc__.strip())
    return 2


if __name__ == "__main__":
    sys.exit(main())
