#!/usr/bin/env python3
# =============================================================================
# run_top.py : build tb_osd and run the top-level test list
# =============================================================================
"""Runs dv/tests/top.list or the lists given, or the tests named on the command line.

    python3 dv/tb/run_top.py --build build/top [--jobs 2] [--list FILE ...] [test ...]

Each parameter set of the list is built once.  Case files are made by
dv/tests/gen_cases.py for that set in the build folder, 10 superframes long
unless +case_superframes=<n> is given.  The isolation test, and every test
that names +iso_ctx=<c>, runs once to write context c's streams, then once
for every variant of +iso_variants (1 unless given), each disturbing the
other contexts and comparing.  The dark_return test runs the same way.  A
test passes when its log has a line "TEST PASSED" and every check named by
+post exits with 0; every other outcome fails.

Every run starts from a random initial state, seeded from the test name so
that a failure can be run again as it was.  The command line of each run
heads its log.

A test marked "known" names, with +known=SCRIPT:FIGURE:C[,C] (repeatable),
the figure of one check and the subcarriers whose miss of it is on the
known-issues list.  The check gets --known FIGURE:C[,C], prints such a miss
as excused and exits with 3.  The test is then counted as known, and any
other failure, in the simulation or in any check, still fails it.  An
exempt subcarrier that meets its figure is reported, and a known test that
passes outright is reported as a mark to remove.
"""

import argparse
import collections
import copy
import pathlib
import re
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Exit status of a check that failed only on the figures its +known excuses
EXIT_KNOWN = 3


def read_list(path):
    tests = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, build, expect, *plusargs = line.split()
        if "@" in build:
            unit, p = build.split("@")
            tests.append((name, (unit, int(p)), expect, plusargs))
        else:
            tests.append((name, tuple(int(v) for v in build.split(",")), expect, plusargs))
    return tests


def build(out, params, jobs):
    rtl = [line for line in (ROOT / "rtl" / "osd.f").read_text().split() if line]
    cpp = [f for f in (ROOT / "dv" / "tb" / "tb.f").read_text().split() if f.endswith(".cpp")]
    if isinstance(params[0], str):
        # one lane unit alone against its probe
        unit, p = params
        top = f"tb_osd_{unit}"
        mdir = out / f"{top}_{p}"
        sources = ["dv/tb/osd_apb_if.sv", "dv/tb/osd_port_if.sv", "dv/tb/osd_tb_pkg.sv",
                   f"dv/tb/osd_{unit}_probe.sv", f"dv/tb/{top}.sv", *cpp]
        generics = [f"-GP={p}"]
    else:
        nsc, p, ntaps, slot_cycles, lead = params
        top = "tb_osd"
        mdir = out / f"tb_{nsc}_{p}_{ntaps}_{slot_cycles}_{lead}"
        sources = ["-f", "dv/tb/tb.f"]
        generics = [f"-GNSC={nsc}", f"-GP={p}", f"-GNTAPS={ntaps}",
                    f"-GSLOT_CYCLES={slot_cycles}", f"-GLEAD={lead}"]
    exe = mdir / f"V{top}"
    # Every variable and memory starts from the random state that each run
    # seeds (run below), and explicit X assignments take random values too.
    # The C++ is written in one group per compile job.
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ps/1ps",
           "--x-assign", "unique", "--x-initial", "unique",
           "--coverage-line", "--coverage-user",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl", *rtl, *sources,
           "-CFLAGS", f"-std=c++17 -I{ROOT}/dv/model/cpp",
           "--top-module", top, *generics, "-Mdir", str(mdir),
           "-o", f"V{top}", "--output-groups", str(jobs)]
    # The compile runs after Verilator has exited, which frees its memory
    # (2 GB for the default build) before the compilers start. The
    # slow-path files hold the constructors and the coverage tables, which
    # run once, so they are compiled without optimization. They were most
    # of the build time at -O1.
    make = ["make", "-C", str(mdir), "-f", f"V{top}.mk", "-j", str(jobs),
            "OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]
    mdir.mkdir(parents=True, exist_ok=True)
    with open(mdir / "build.log", "w") as log:
        ok = all(subprocess.run(step, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
                 for step in (cmd, make))
    return exe if ok and exe.exists() else None


def cases(out, params, names, superframes=10):
    nsc, p = params[0], params[1]
    folder = out / (f"cases_{nsc}_{p}" if superframes == 10 else f"cases_{nsc}_{p}_sf{superframes}")
    missing = [n for n in names if not (folder / f"{n}.sc0.stim").exists()]
    plain = [n for n in missing if not RESEEDED.fullmatch(n)]
    if plain:
        subprocess.run([sys.executable, str(ROOT / "dv" / "tests" / "gen_cases.py"), "--nsc", str(nsc),
                        "--p", str(p), "--superframes", str(superframes), "--out", str(folder), *plain],
                       cwd=ROOT, check=True)
    for name in missing:
        if RESEEDED.fullmatch(name):
            reseeded_case(name, nsc, p, folder, superframes)
    return folder


# A case name <case>-r<k> is the named case with every channel seed moved by
# 10000 k, so one case gives several noise and phase realizations.
RESEEDED = re.compile(r"(\w+)-r(\d+)")


def reseeded_case(name, nsc, p, folder, superframes):
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import gen_cases  # noqa: E402
    base, k = RESEEDED.fullmatch(name).groups()
    case = copy.deepcopy(gen_cases.CASES[base])
    for entry in case["subcarriers"]:
        entry["seed"] += 10000 * int(k)
    gen_cases.CASES[name] = case
    gen_cases.write_case(name, nsc, p, folder, superframes)


def rand_seed(name):
    """Seed of the random initial state of a test, from 1 to 2^31 - 1."""
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


def run(exe, args, log, seed):
    # Every run keeps its own coverage counts for make coverage
    args = [*args, "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
            f"+verilator+coverage+file+{log.with_suffix('.dat')}"]
    with open(log, "w") as f:
        f.write(f"run: {exe.name} {' '.join(args)}\n")
        f.flush()
        subprocess.run([str(exe), *args], cwd=exe.parent, stdout=f, stderr=subprocess.STDOUT)
    return any(line.startswith("TEST PASSED") for line in log.read_text().splitlines())


def known_marks(expect, plusargs):
    """Excused figures of a test as {script: [FIGURE:C[,C], ...]}, and a fault of the list or None."""
    marks = collections.defaultdict(list)
    for a in plusargs:
        if a.startswith("+known="):
            script, _, rest = a.split("=", 1)[1].partition(":")
            if not rest:
                return {}, f"{a} is not +known=SCRIPT:FIGURE:C[,C]"
            marks[script].append(rest)
    scripts = [a.split("=", 1)[1].split(",") for a in plusargs if a.startswith("+post=")]
    posts = scripts[0] if scripts else []
    if expect == "known" and not marks:
        return {}, "marked known but names no excused figure (+known)"
    if expect == "pass" and marks:
        return {}, "names an excused figure (+known) but is marked pass"
    if expect not in ("pass", "known"):
        return {}, f"expectation {expect} is neither pass nor known"
    # "tb" names a figure that the testbench itself checks
    stray = sorted(set(marks) - set(posts) - {"tb"})
    if stray:
        return {}, f"+known names {', '.join(stray)}, which is not among its +post checks"
    return dict(marks), None


def post_check(exe, params, args, log, marks):
    """+post=SCRIPT[,SCRIPT] runs dv/tests/SCRIPT.py after the test.

    The script gets the build, the case and the stream dumps of the test,
    and +min_sfs=<n> as the count of whole superframes it needs, and its
    output is added to the test log. Returns (ok, excused, not needed):
    ok when every script exits with 0, or with 3 where marks excuse one of
    its figures, excused when one did exit with 3, and the lines of exempt
    subcarriers that met their figure.
    """
    opts = dict(a[1:].split("=", 1) for a in args if a.startswith("+") and "=" in a)
    if "post" not in opts:
        return True, False, []
    nsc, p, ntaps = params[:3]
    cmd = ["--case-dir", opts.get("case_dir", ""), "--case", opts.get("case", ""),
           "--nsc", str(nsc), "--p", str(p), "--ntaps", str(ntaps)]
    for key, flag in (("sts_dump", "--sts"), ("llr_dump", "--llr")):
        if key in opts:
            cmd += [flag, str(exe.parent / opts[key])]
    if "min_sfs" in opts:
        cmd += ["--min-sfs", opts["min_sfs"]]
    # The floating-point model runs with the register writes of the test
    model_cfg = []
    if "ctx_rot" in opts:
        rot = int(opts["ctx_rot"], 16)
        step, leak = rot & 0x1F, (rot >> 8) & 0x1F
        model_cfg += [f"rot_step={2.0 ** -step if step else 0.0}",
                      f"rot_leak={2.0 ** -leak if leak else 0.0}"]
    # The receiver takes the register reset of its build unless the test writes another
    if "ctx_cma_updates" in opts:
        model_cfg.append(f"cma_updates={int(opts['ctx_cma_updates'])}")
    ok = True
    excused = False
    not_needed = []
    with open(log, "a") as f:
        for script in opts["post"].split(","):
            f.write(f"post: {script}\n")
            f.flush()
            extra = ["--float", *model_cfg] if script == "fxp_penalty" else []
            for mark in marks.get(script, []):
                extra += ["--known", mark]
            result = subprocess.run([sys.executable, str(ROOT / "dv" / "tests" / f"{script}.py"), *cmd, *extra],
                                    cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            f.write(result.stdout)
            not_needed += [f"{script}: {line.split(' NOT NEEDED ', 1)[1]}"
                           for line in result.stdout.splitlines() if " EXEMPTION NOT NEEDED " in line]
            if result.returncode == EXIT_KNOWN and script in marks:
                excused = True
            else:
                ok = ok and result.returncode == 0
    return ok, excused, not_needed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "top")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--list", type=pathlib.Path, action="append",
                        help="test list, repeatable, top.list when none is given")
    parser.add_argument("tests", nargs="*")
    opts = parser.parse_args()
    out = opts.build.resolve()
    lists = opts.list or [ROOT / "dv" / "tests" / "top.list"]
    tests = [t for path in lists for t in read_list(path) if not opts.tests or t[0] in opts.tests]
    unknown = sorted(set(opts.tests) - {t[0] for t in tests})
    if unknown or not tests:
        print(f"top: no test named {' '.join(unknown)}" if unknown else "top: no test selected")
        return 1
    # One pool of job tokens for builds and tests. A build takes two
    # compile jobs where four or more are given, else one, and the largest
    # starts first with half the tokens, because its compile and then its
    # tests are the longest chain. The tests of a build start as soon as it
    # is done, so the small builds' tests fill the tokens beside the long
    # build.
    def size(params):
        return 0 if isinstance(params[0], str) else params[0] * params[1] * params[2]

    builds = sorted({params for _, params, _, _ in tests}, key=size, reverse=True)
    share = 2 if opts.jobs >= 4 else 1
    lead = max(share, opts.jobs // 2)
    exes = {}
    results = []
    case_locks = collections.defaultdict(threading.Lock)
    ready = threading.Condition()
    free = [opts.jobs]
    queue = [("build", params) for params in builds]
    running = [0]

    def case_dir(test):
        name, params, _, plusargs = test
        case = [a.split("=", 1)[1] for a in plusargs if re.match(r"\+case(\d|_return)?=", a)]
        if not case:
            return None
        # +case_superframes=<n> asks for longer case files than the usual 10
        length = [int(a.split("=", 1)[1]) for a in plusargs if a.startswith("+case_superframes=")]
        superframes = length[0] if length else 10
        with case_locks[(params[0], params[1], superframes)]:
            return cases(out, params, case, superframes)

    def one_test(test):
        name, params, expect, plusargs = test
        exe = exes[params]
        if exe is None:
            return (name, expect, "FAIL (build)", [])
        marks, fault = known_marks(expect, plusargs)
        if fault:
            return (name, expect, f"FAIL (list: {fault})", [])
        seed = rand_seed(name)
        args = [a for a in plusargs if not a.startswith("+known=")]
        # a figure of the testbench goes to it as +known_FIGURE=C[,C]
        for mark in marks.get("tb", []):
            figure, _, contexts = mark.partition(":")
            args.append(f"+known_{figure}={contexts}")
        folder = case_dir(test)
        if folder is not None:
            args.append(f"+case_dir={folder}")
        log = out / f"{name}.log"
        if ("+test=isolation" in args or "+test=dark_return" in args
                or any(a.startswith("+iso_ctx=") for a in args)):
            # one reference run, then every disturbed variant against it
            dump = out / f"{name}.ref.txt"
            variants = ["1"]
            for a in args:
                if a.startswith("+iso_variants="):
                    variants = a.split("=", 1)[1].split(",")
            ok = run(exe, args + ["+iso_variant=0", f"+dump={dump}"], out / f"{name}.ref.log", seed)
            for v in variants:
                vlog = log if v == variants[-1] else out / f"{name}.v{v}.log"
                ok = run(exe, args + [f"+iso_variant={v}", f"+iso_ref={dump}"], vlog, seed) and ok
            excused, not_needed = False, []
        else:
            ok = run(exe, args, log, seed)
            checked, excused, not_needed = post_check(exe, params, args, log, marks)
            ok = checked and ok
            if "tb" in marks:
                text = log.read_text(errors="replace")
                excused = excused or " KNOWN context " in text
                not_needed += [f"tb: {line.split(' NOT NEEDED ', 1)[1]}"
                               for line in text.splitlines() if " EXEMPTION NOT NEEDED " in line]
        if not ok:
            return (name, expect, "FAIL", not_needed)
        return (name, expect, "KNOWN" if excused else "PASS", not_needed)

    def work(task, cost):
        start = time.monotonic()
        try:
            if task[0] == "build":
                params = task[1]
                exes[params] = build(out, params, cost)
                seconds = time.monotonic() - start
                label = ",".join(str(v) for v in params) if not isinstance(params[0], str) else "@".join(map(str, params))
                print(f"build {label:18s} {'done' if exes[params] else 'FAILED'}  {seconds:.0f} s", flush=True)
                follow = [("test", t) for t in tests if t[1] == params]
            else:
                name, expect, result, not_needed = one_test(task[1])
                results.append((name, expect, result, not_needed, time.monotonic() - start))
                follow = []
        except Exception as error:  # a crash of the runner is a failure, never a skip
            print(f"top: {task[0]} failed in the runner: {error!r}", flush=True)
            if task[0] == "build":
                exes[task[1]] = None
                follow = [("test", t) for t in tests if t[1] == task[1]]
            else:
                results.append((task[1][0], task[1][2], "FAIL (runner)", [], time.monotonic() - start))
                follow = []
        with ready:
            free[0] += cost
            running[0] -= 1
            # builds stay ahead of tests, and the tests of larger builds,
            # which run longest, ahead of the rest
            queue.extend(follow)
            queue.sort(key=lambda t: (t[0] != "build", -size(t[1][1]) if t[0] == "test" else 0))
            ready.notify_all()

    with ready:
        while queue or running[0]:
            cost = 1
            if queue and queue[0][0] == "build":
                cost = lead if queue[0][1] == builds[0] else share
            if queue and free[0] >= cost:
                task = queue.pop(0)
                free[0] -= cost
                running[0] += 1
                threading.Thread(target=work, args=(task, cost), daemon=True).start()
            else:
                ready.wait()

    # Summary, the count of passes and failures on the last line
    order = {t[0]: i for i, t in enumerate(tests)}
    results.sort(key=lambda r: order[r[0]])
    counts = collections.Counter()
    to_remove = []
    for name, expect, result, not_needed, seconds in results:
        note = ""
        if result == "KNOWN":
            note = "  (only figures on the known-issues list missed)"
        elif result == "PASS" and expect == "known":
            note = "  (known mark no longer needed)"
            to_remove.append(name)
        counts[result if result in ("PASS", "KNOWN") else "FAIL"] += 1
        print(f"{name:24s} {result}{note}  {seconds:.0f} s", flush=True)
        for line in not_needed:
            print(f"{'':24s} exemption not needed, {line}")
    print(f"known: {counts['KNOWN']} with an excused figure, "
          f"known marks to remove: {' '.join(to_remove) if to_remove else 'none'}")
    print(f"{counts['PASS']} passed, {counts['FAIL']} failed")
    return 0 if counts["FAIL"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
