"""Build and run a cocotb testbench on Poppy (default) or Verilator, and check its results."""

from __future__ import annotations

import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TEAM_SIM = "poppy"
SIMS = (TEAM_SIM, "verilator")
LOG_TAIL = 60
# A model of the whole top takes minutes to compile on a loaded machine
VERILATOR_BUILD_S = 3600


def _sim_name(sim):
    name = sim or os.environ.get("KL_SIM") or TEAM_SIM
    name = name.lower()
    if name in ("default", "team"):
        name = TEAM_SIM
    if name not in SIMS:
        raise AssertionError(f"unknown simulator '{name}', expected one of {SIMS}")
    return name


def _repo_path(text):
    path = Path(os.path.expandvars(text))
    return path if path.is_absolute() else REPO / path


def expand_sources(sources, seen=None):
    """Flatten .sv paths and .f lists into (files, include dirs, defines).

    Paths inside a .f file are relative to the repository root. A .f file
    may hold comments (// or #), +incdir+DIR, +define+NAME[=VALUE] and
    -f FILE lines.
    """
    seen = set() if seen is None else seen
    files, incdirs, defines = [], [], {}
    for source in sources:
        path = _repo_path(str(source))
        if path.suffix != ".f":
            if not path.is_file():
                raise AssertionError(f"source file missing: {path}")
            files.append(path)
            continue
        if path in seen:
            continue
        seen.add(path)
        if not path.is_file():
            raise AssertionError(f"file list missing: {path}")
        tokens = []
        for line in path.read_text().splitlines():
            line = re.sub(r"(//|#).*", "", line).strip()
            tokens.extend(line.split())
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if token in ("-f", "-F"):
                index += 1
                sub_files, sub_incdirs, sub_defines = expand_sources([tokens[index]], seen)
                files += sub_files
                incdirs += sub_incdirs
                defines.update(sub_defines)
            elif token.startswith("+incdir+"):
                incdirs += [_repo_path(item) for item in token[8:].split("+") if item]
            elif token.startswith("+define+"):
                for item in token[8:].split("+"):
                    if item:
                        name, _, value = item.partition("=")
                        defines[name] = value or None
            else:
                sub_files, _, _ = expand_sources([token], seen)
                files += sub_files
            index += 1
    unique = []
    for path in files:
        if path not in unique:
            unique.append(path)
    return unique, incdirs, defines


def _cocotb_env(toplevel, test_module, test_dir, results, seed, testcase, extra_env):
    import cocotb_tools.config
    import find_libpython

    env = dict(os.environ)
    libpython = env.get("LIBPYTHON_LOC") or find_libpython.find_libpython()
    if libpython is None:
        raise AssertionError("libpython not found, cocotb cannot start")
    paths = [str(test_dir), str(REPO / "tools"), str(REPO / "dv" / "model"), str(REPO / "dv")]
    paths += [item for item in sys.path if item]
    env.update(
        {
            "GPI_USERS": f"{libpython};{cocotb_tools.config.pygpi_entry_point()}",
            "PYGPI_PYTHON_BIN": sys.executable,
            "PYTHONPATH": os.pathsep.join(paths),
            "COCOTB_TEST_MODULES": test_module,
            "COCOTB_TOPLEVEL": toplevel,
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RESULTS_FILE": str(results),
            "COCOTB_RANDOM_SEED": str(seed),
        }
    )
    # Rewrite asserts only in test modules, so compiled library code such as galois keeps working
    env.setdefault("COCOTB_REWRITE_ASSERTION_FILES", "test_*.py")
    env.pop("COCOTB_TEST_FILTER", None)
    if testcase:
        names = [testcase] if isinstance(testcase, str) else list(testcase)
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(re.escape(name) for name in names) + r")$"
    env.update({key: str(value) for key, value in (extra_env or {}).items()})
    return env


def _define_args(defines, prefix):
    args = []
    for name, value in defines.items():
        args.append(f"{prefix}{name}" if value is None else f"{prefix}{name}={value}")
    return args


def _poppy_commands(toplevel, files, incdirs, defines, parameters, seed, random_init, random_module, specify):
    import cocotb_tools.config

    cmd = [TEAM_SIM, "sim", "--top", toplevel, "--seed", str(seed), "--timescale", "1ns/1ps"]
    cmd += ["-vpi", str(cocotb_tools.config.lib_name_path("vpi", "icarus"))]
    if not specify:
        cmd += ["-nospecify"]
    if random_init:
        cmd += [f"--two-state=random:{seed}", "--two-state-module", random_module or toplevel]
    cmd += [f"+incdir+{path}" for path in incdirs]
    cmd += _define_args(defines, "+define+")
    cmd += [f"-G{name}={value}" for name, value in parameters.items()]
    cmd += [str(path) for path in files]
    return [cmd]


def _build_root():
    """Folder of the shared Verilator models: KL_BUILD_DIR, else build/ of the repository."""
    text = os.environ.get("KL_BUILD_DIR")
    return _repo_path(text) if text else REPO / "build"


def _tool_version(tool):
    try:
        return subprocess.run([tool, "--version"], capture_output=True, text=True).stdout.strip()
    except OSError:
        return f"{tool} missing"


def _build_jobs():
    """C++ build jobs: KL_VERILATOR_JOBS, else the cores this process may run on, as nproc counts them."""
    if os.environ.get("KL_VERILATOR_JOBS"):
        return os.environ["KL_VERILATOR_JOBS"]
    try:
        return str(len(os.sched_getaffinity(0)))
    except AttributeError:
        return str(os.cpu_count() or 2)


def _verilator_build(toplevel, files, incdirs, defines, parameters, env, log, timeout_s, compiled=False):
    """Build the Verilator model once per set of sources, defines and parameters, and return its binary.

    Every test of a testbench runs the same model with its own seed and test
    filter, so parallel pytest workers share one build. The build folder is
    keyed by the content of every source, and a lock keeps two workers from
    building it at once. compiled=True builds the same model with Poppy's
    compiled mode (poppy verilate), which takes Verilator's options but
    counts no coverage.
    """
    import fcntl

    import cocotb_tools.config

    libs = cocotb_tools.config.libs_dir
    main_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    tool = [TEAM_SIM, "verilate"] if compiled else ["verilator"]
    build = tool + ["-cc", "--exe", "-Mdir", "obj_dir", "--top-module", toplevel]
    build += ["--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", toplevel]
    build += ["--timescale", "1ns/1ps", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    if not compiled:
        build += ["--coverage-line", "--coverage-user"]
    build += ["--x-assign", "unique", "--x-initial", "unique"]
    build += ["-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
    build += [f"-I{path}" for path in incdirs]
    build += _define_args(defines, "-D")
    build += [f"-G{name}={value}" for name, value in parameters.items()]
    build += [str(main_cpp)] + [str(path) for path in files]

    digest = hashlib.sha256()
    digest.update(_tool_version(tool[0]).encode())
    digest.update("\0".join(build).encode())
    for path in files:
        digest.update(path.read_bytes())
    folder = f"{TEAM_SIM}-verilate" if compiled else "verilator"
    cache = _build_root() / folder / f"{toplevel}-{digest.hexdigest()[:16]}"
    cache.mkdir(parents=True, exist_ok=True)
    binary = cache / "obj_dir" / toplevel
    done = cache / "done"

    make = ["make", "-j", _build_jobs(), "-C", "obj_dir", "-f", "Vtop.mk"]
    with open(cache / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if done.is_file() and binary.is_file():
            with open(log, "w") as out:
                out.write(f"# reusing the Verilator model built in {cache}\n")
            return binary, None, 0
        shutil.rmtree(cache / "obj_dir", ignore_errors=True)
        failed_cmd, code = _run([build, make], cache, env, log, timeout_s)
        if failed_cmd is None:
            done.write_text("\n".join(str(path) for path in files) + "\n")
        return binary, failed_cmd, code


def _tail(log):
    try:
        lines = log.read_text(errors="replace").splitlines()
    except OSError:
        return "(no log)"
    return "\n".join(lines[-LOG_TAIL:])


def _log_lines(log, pattern):
    try:
        lines = log.read_text(errors="replace").splitlines()
    except OSError:
        return []
    return [line.strip() for line in lines if pattern.match(line)]


ERROR_LINE = re.compile(r"\s*(%?Error|ERROR|FATAL|Fatal)\b")


def _errors(log):
    return _log_lines(log, ERROR_LINE)[:5]


ASSERTION_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?(ERROR: \S+\.s?vh?:\d+|%Error: \S+\.s?vh?:\d+)")


def _assertion_errors(log):
    """Lines where the design reported $error or a failed assertion, which the simulator may not turn into an exit code."""
    return _log_lines(log, ASSERTION_LINE)


def _run(commands, cwd, env, log, timeout_s, append=False):
    deadline = time.monotonic() + timeout_s
    with open(log, "a" if append else "w") as out:
        for cmd in commands:
            out.write("$ " + " ".join(cmd) + "\n")
            out.flush()
            try:
                proc = subprocess.Popen(
                    cmd, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                    stdin=subprocess.DEVNULL, start_new_session=True,
                )
            except FileNotFoundError as err:
                raise AssertionError(f"cannot start {cmd[0]}: {err}") from err
            try:
                code = proc.wait(timeout=max(deadline - time.monotonic(), 0.01))
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                raise AssertionError(f"{cmd[0]} timed out after {timeout_s} s\n{_tail(log)}")
            if code != 0:
                return cmd[0], code
    return None, 0


def read_results(results):
    """Return (names of passed tests, names and messages of failed tests) from cocotb's XML."""
    if not results.is_file():
        raise AssertionError(f"results file missing: {results}")
    try:
        root = ET.parse(results).getroot()
    except ET.ParseError as err:
        raise AssertionError(f"results file unreadable: {results}: {err}") from err
    passed, failed = [], []
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        problems = case.findall("failure") + case.findall("error")
        if problems:
            message = problems[0].get("message") or problems[0].text or ""
            failed.append(f"{name}: {message.strip().splitlines()[0] if message.strip() else '?'}")
        elif case.find("skipped") is None:
            passed.append(name)
    return passed, failed


def _raise_problems(problems, log):
    """Raises AssertionError with the run's problems and the design's error lines, if any."""
    design_errors = _assertion_errors(log)
    if design_errors:
        problems.append(f"{len(design_errors)} design error or assertion lines, first ones:")
        problems += design_errors[:5]
    if problems:
        raise AssertionError("\n".join(problems) + f"\n(log {log})\n{_tail(log)}")


def run_plain(toplevel, sources, build_dir, plusargs=(), seed=1, timeout_s=600, specify=True, threads=None):
    """Compile and run a plain SystemVerilog testbench on Poppy (poppy sim), from X and without VPI.

    Raises AssertionError on a non-zero exit, a time-out, and an error or assertion line in the
    log, and returns the log (sim.log in build_dir). With /usr/bin/time present, its wall time
    and peak memory go to time.txt beside it.
    """
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "sim.log"
    files, incdirs, defines = expand_sources(sources)
    if shutil.which(TEAM_SIM) is None:
        raise AssertionError(f"simulator '{TEAM_SIM}' is not on PATH")
    cmd = [TEAM_SIM, "sim", "--top", toplevel, "--seed", str(seed), "--timescale", "1ns/1ps"]
    if not specify:
        cmd += ["-nospecify"]
    if threads:
        cmd += ["--threads", str(threads)]
    cmd += [f"+incdir+{path}" for path in incdirs]
    cmd += _define_args(defines, "+define+")
    cmd += [str(path) for path in files]
    cmd += [f"+{arg}" for arg in plusargs]
    if Path("/usr/bin/time").is_file():
        cmd = ["/usr/bin/time", "-f", "wall %e s, peak memory %M kB", "-o", str(build_dir / "time.txt")] + cmd
    failed_cmd, code = _run([cmd], build_dir, dict(os.environ), log, timeout_s)
    problems = []
    if failed_cmd is not None:
        problems.append(f"{TEAM_SIM} exited with {code}")
        problems += _errors(log)
    _raise_problems(problems, log)
    return log


def run_cocotb(toplevel, sources, test_module, test_dir, build_dir, seed=1, parameters=None,
               defines=None, testcase=None, sim=None, timeout_s=600, extra_env=None,
               random_init=True, random_module=None, specify=True, compiled=None):
    """Compile and run a cocotb testbench and raise AssertionError unless every test passed.

    sources: .sv paths and .f lists, absolute or relative to the repository root.
    sim: None (KL_SIM or the team simulator) or "verilator", which also writes
    coverage.dat into build_dir. random_init starts every register at a random
    value drawn from seed; random_module names the module it applies to on the
    team simulator (default: toplevel). specify=False turns off the specify
    blocks of cell models, for a netlist run without delays or timing checks.
    compiled=True runs the team simulator's compiled mode instead of poppy sim,
    with the whole model starting random as on Verilator; None takes it from
    KL_SIM_COMPILED=1, and it is ignored when the simulator is Verilator.
    """
    name = _sim_name(sim)
    if compiled is None:
        compiled = os.environ.get("KL_SIM_COMPILED") == "1"
    compiled = compiled and name == TEAM_SIM
    if compiled and (random_module not in (None, toplevel) or not specify):
        raise AssertionError("the compiled mode starts the whole model random and keeps no specify blocks")
    build_dir = Path(build_dir).resolve() / name
    test_dir = Path(test_dir).resolve()
    if build_dir.exists():
        shutil.rmtree(build_dir)
    build_dir.mkdir(parents=True)
    results = build_dir / "results.xml"
    log = build_dir / "sim.log"

    files, incdirs, file_defines = expand_sources(sources)
    if not files:
        raise AssertionError("no source files given")
    all_defines = dict(file_defines)
    all_defines.update(defines or {})
    parameters = dict(parameters or {})
    env = _cocotb_env(toplevel, test_module, test_dir, results, seed, testcase, extra_env)

    if shutil.which(name) is None:
        raise AssertionError(f"simulator '{name}' is not on PATH")
    if name == "verilator" or compiled:
        env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")
        binary, failed_cmd, code = _verilator_build(
            toplevel, files, incdirs, all_defines, parameters, env, log, max(timeout_s, VERILATOR_BUILD_S),
            compiled=compiled,
        )
        if failed_cmd is not None:
            raise AssertionError(f"{failed_cmd} exited with {code} building the model (log {log})\n{_tail(log)}")
        run = [str(binary), f"+verilator+seed+{max(seed, 1)}"]
        run += ["+verilator+rand+reset+2" if random_init else "+verilator+rand+reset+0"]
        if not compiled:
            run += [f"+verilator+coverage+file+{build_dir / 'coverage.dat'}"]
        failed_cmd, code = _run([run], build_dir, env, log, timeout_s, append=True)
    else:
        commands = _poppy_commands(
            toplevel, files, incdirs, all_defines, parameters, seed, random_init, random_module, specify
        )
        failed_cmd, code = _run(commands, build_dir, env, log, timeout_s)
    if failed_cmd is not None and not results.is_file():
        raise AssertionError(f"{failed_cmd} exited with {code}, no results (log {log})\n{_tail(log)}")
    passed, failed = read_results(results)
    problems = []
    if failed:
        problems.append("failed tests:\n  " + "\n  ".join(failed))
    if failed_cmd is not None:
        problems.append(f"{failed_cmd} exited with {code}")
        problems += _errors(log)
    if not passed and not failed:
        problems.append("no test ran")
    if name == "verilator" and passed and not (build_dir / "coverage.dat").is_file():
        problems.append("the Verilator run wrote no coverage.dat")
    _raise_problems(problems, log)
    return passed
