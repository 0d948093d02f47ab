#!/usr/bin/env python3
# RTL mutant draw and run

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new", "waiver", "moved"]
TABLE_ROWS = 30
MOST_WAIVED = 2

# Units and the bench a mutant runs against. Units without a bench run one top-level test.
UNITS = {"key": None, "trie": "unit/trie", "res": None, "acl": "unit/acl",
         "rupd": "unit/rupd", "alloc": "unit/rupd", "aupd": "unit/aupd", "ctl": None}
TOP_TESTS = {"fhd_ctl_regs": "registers 1", "fhd_res_host": "host_vs_prefix 1"}
TOP_DEFAULT = "random 6"

# Benches whose unchanged build takes longest start first
ORDER = ["top", "unit/rupd", "unit/aupd", "unit/acl", "unit/trie"]

CONTROL = re.compile(r"state|valid|ready|req|ack|done|busy|idle|start|pending|phase|fence|grant|"
                     r"stall|hold|full|empty|(^|_)en($|_)|enable|(^|_)we($|_)|push|pop|count|fire|"
                     r"last|sweep|step|wait|retry|accept|take|active|issue|kill|flush|load|run|publish|apply")
ENABLE = re.compile(r"(^|_)(en|enable|valid|ready|we|req|write|read|push|pop|start|grant|fire|take|"
                    r"accept|load|issue)($|_)")
SKIP = re.compile(r"^(?:(?:logic|wire|input|output|inout|localparam|parameter|typedef|import|module|"
                  r"function|task|return|int|genvar|for|foreach|assert|assume|cover|initial|case|unique|"
                  r"endcase|always\w*|fhd_\w+)\b|[.$])")
ASSIGN = re.compile(r"^(?:assign\s+)?([A-Za-z_][\w.]*)(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*\s*(<=|=)(?!=)\s*")
LABEL = re.compile(r"^(?:[\w']|::)+(?:\s*,\s*(?:[\w']|::)+)*\s*:(?!:)\s*")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
COMPARE = re.compile(r"(?<![<>=!])(==|!=|<=|>=|<|>)(?![<>=])")
SWAPS = {"==": "!=", "!=": "==", "<=": "<", ">=": ">", "<": "<=", ">": ">="}
FLIPS = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}

# The first failure message of a testbench: a FAIL or ERROR line of a check or of the cycle
# watchdog, or a Verilator %Error or %Fatal from an assertion or $fatal
FAILURE = re.compile(r"^(?:FAIL|ERROR)\b|%Error|%Fatal")


def code_of(text):
    return text.split("//")[0].strip()


def depth_at(text, index):
    return sum((c in "([{") - (c in ")]}") for c in text[:index])


def closing(text, index):
    depth = 0
    for position in range(index, len(text)):
        depth += (text[position] in "([{") - (text[position] in ")]}")
        if depth == 0:
            return position
    return None


# Wait for a process and return its exit code and the CPU seconds of it and its children
def reap(process):
    status, usage = os.wait4(process.pid, 0)[1:]
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


# Find the part of a statement that a fault may change: an if condition or the right-hand side
def regions(code):
    head = LABEL.match(code)
    start = head.end() if head and not code.startswith(("if", "else", "end")) else 0
    match = CONDITION.match(code[start:])
    if match:
        close_at = closing(code, start + match.end() - 1)
        return ("if", start + match.end(), close_at, "") if close_at else None
    match = ASSIGN.match(code[start:])
    if match and code.endswith(";"):
        return ("assign", start + match.end(), len(code) - 1, match.group(1))
    return None


def op_invert(code, kind, lo, hi, name):
    if kind == "if":
        return code[:lo] + "!(" + code[lo:hi] + ")" + code[hi:]
    return code[:lo] + code[lo + 1:] if code[lo] == "!" else None


def op_ternary(code, kind, lo, hi, name):
    ask = code.find("?", lo, hi)
    if ask < 0:
        return None
    base, colon = depth_at(code, ask), None
    for position in range(ask + 1, hi + 1):
        depth, char = depth_at(code, position), code[position] if position < hi else ";"
        if colon is None and char == ":" and depth == base:
            colon = position
        elif colon is not None and (depth < base or (depth == base and char in ";,?")):
            if char == "?":
                return None
            first, second = code[ask + 1:colon].strip(), code[colon + 1:position].strip()
            return code[:ask + 1] + " " + second + " : " + first + code[position:]
    return None


def op_compare(code, kind, lo, hi, name):
    match = COMPARE.search(code, lo, hi)
    if not match or code[match.start() - 1] == "-":
        return None
    return code[:match.start()] + SWAPS[match.group(1)] + code[match.end():]


def op_constant(code, kind, lo, hi, name):
    for match in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'])(\d+)(?![\w'])", code[lo:hi]):
        if depth_at(code, lo + match.start()) != depth_at(code, lo) or "[" in code[lo:lo + match.start()]:
            continue
        if match.group(4):
            new = str(int(match.group(4)) + 1)
        else:
            value = int(match.group(3).replace("_", ""), {"d": 10, "h": 16, "b": 2}[match.group(2)]) + 1
            new = "%d'd%d" % (max(int(match.group(1)), value.bit_length()), value)
        return code[:lo + match.start()] + new + code[lo + match.end():]
    return None


def op_index(code, kind, lo, hi, name):
    for match in re.finditer(r"\w\[", code[lo:hi]):
        close_at = closing(code, lo + match.end() - 1)
        if close_at and not re.search(r":|\[", code[lo + match.end():close_at]):
            return code[:close_at] + " + 1" + code[close_at:]
    return None


def op_drop_term(code, kind, lo, hi, name):
    match = re.compile(r"&&|\|\|").search(code, lo, hi)
    if not match:
        return None
    base, start, end = depth_at(code, match.start()), match.start(), match.end()
    while start > lo and not (code[start - 1] == "(" and depth_at(code, start - 1) == base - 1):
        start -= 1
    while end < hi and not (code[end] == ")" and depth_at(code, end) == base - 1):
        end += 1
    group = code[start:end]
    cuts = [m for m in re.finditer(r"&&|\|\||\?|,", group) if depth_at(code, start + m.start()) == base]
    if any(m.group(0) != match.group(0) for m in cuts):
        return None
    return code[:start] + group[:cuts[-1].start()].rstrip() + code[end:]


def op_flip(code, kind, lo, hi, name):
    value = code[lo:hi].strip()
    return code[:lo] + FLIPS[value] + code[hi:] if value in FLIPS else None


def op_stick_enable(code, kind, lo, hi, name):
    value = code[lo:hi].strip()
    if kind != "assign" or not ENABLE.search(name.split(".")[-1]) or re.fullmatch(r"[\d']\w*", value):
        return None
    return code[:lo] + "1'b1" + code[hi:]


OPERATORS = {"invert condition": op_invert, "swap ?: arms": op_ternary, "change comparison": op_compare,
             "constant plus one": op_constant, "index plus one": op_index, "drop a && or || term": op_drop_term,
             "flip a constant": op_flip, "stick enable": op_stick_enable}


# List every line of a unit file that an operator can change, with its class and operators
def candidates(path):
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        code = code_of(raw)
        if not code or SKIP.match(code) or re.search(r"unused|rst_n|: g_", code):
            continue
        if closing("(" + code + ")", 0) != len(code) + 1:
            continue
        spot = regions(code) if code.endswith((";", "begin", ")")) or CONDITION.match(code) else None
        if not spot:
            continue
        operators = [label for label, op in OPERATORS.items() if op(code, *spot) not in (None, code)]
        control = spot[0] == "if" or bool(CONTROL.search(spot[3].split(".")[-1].lower()))
        if operators:
            yield number, code, "control" if control else "data", operators


def unit_files():
    for unit in UNITS:
        for path in sorted((ROOT / "rtl").glob("fhd_%s*.sv" % unit)):
            if not path.stem.endswith(("_pkg", "_if")):
                yield unit, path


# Shuffle with shuf from a byte stream seeded by the draw seed and a label
def shuffle(items, seed, label):
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(("%s:%s:%d" % (seed, label, block)).encode()).digest())
        source.flush()
        return subprocess.run(["shuf", "--random-source=" + source.name], input="\n".join(items) + "\n",
                              capture_output=True, text=True, check=True).stdout.splitlines()


def read_table():
    lines = TABLE.read_text().splitlines()
    header = "".join(line + "\n" for line in lines if line.startswith("#"))
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith(("#", "id\t"))]
    return header, rows


def write_table(header, rows):
    text = header + "\t".join(COLUMNS) + "\n"
    TABLE.write_text(text + "".join("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows))


# Lines of a file whose code is exactly the row's old text
def places(row):
    path = ROOT / row["file"]
    if not path.exists():
        return []
    return [number for number, text in enumerate(path.read_text().split("\n"), start=1)
            if code_of(text) == row["old"]]


def summary(rows):
    control = sum(row["class"] == "control" for row in rows)
    waived = sum(row["waiver"] != "-" for row in rows)
    print("table: %d rows, %d control and %d data, %d waived" % (len(rows), control, len(rows) - control, waived))
    problems = []
    if len(rows) < TABLE_ROWS:
        problems.append("the table needs at least %d rows" % TABLE_ROWS)
    if control not in (len(rows) // 2, (len(rows) + 1) // 2):
        problems.append("half the rows must be in control logic")
    if waived > MOST_WAIVED:
        problems.append("at most %d rows may be waived" % MOST_WAIVED)
    for problem in problems:
        print("table: " + problem)
    return len(problems)


def draw(args):
    header, rows = read_table()
    used = re.findall(r"^# Draw with seed (\S+?):", header, re.M)
    seed = args.seed or str(1 + max([int(s) for s in used if s.isdigit()] or [0]))
    count = args.count if args.count is not None else TABLE_ROWS - len(rows)
    if seed in used or count < 1:
        print("draw: every draw takes a new seed (seed %s) and adds rows (count %d)" % (seed, count))
        return 1
    if any(int(row["line"]) not in places(row) for row in rows):
        print("draw: a row is not at its recorded line, so run scripts/mutants.py repoint first")
        return 1

    # Collect lines in the given files or line ranges, leaving out live rows and repeated text
    limits = [re.fullmatch(r"(.+?)(?::(\d+)-(\d+))?", text).groups() for text in args.files]
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {"control": {}, "data": {}}
    for unit, path in unit_files():
        file = str(path.relative_to(ROOT))
        texts = [code_of(text) for text in path.read_text().splitlines()]
        for number, code, klass, operators in candidates(path):
            inside = not limits or any(file == name and (not first or int(first) <= number <= int(last))
                                       for name, first, last in limits)
            if inside and texts.count(code) == 1 and (file, code) not in taken:
                pool[klass]["%s:%d" % (file, number)] = (unit, code, operators)
    print("draw: seed %s, %d control and %d data lines" % (seed, len(pool["control"]), len(pool["data"])))

    # Split the count so that the table comes as close to half control as it can
    control = sum(row["class"] == "control" for row in rows)
    want = {"control": min(max((len(rows) + count) // 2 - control, 0), count, len(pool["control"]))}
    want["data"] = min(count - want["control"], len(pool["data"]))
    want["control"] = min(count - want["data"], len(pool["control"]))
    if want["control"] + want["data"] < count:
        print("draw: only %d lines for %d rows" % (want["control"] + want["data"], count))
        return 1

    # Draw the lines of each class and pick each one's operator
    numbers = [int(row["id"][1:]) for row in rows] + [int(n) for n in re.findall(r"^# m(\d+) left", header, re.M)]
    number = 1 + max(numbers or [0])
    for klass in ("control", "data"):
        for key in shuffle(sorted(pool[klass]), seed, klass)[:want[klass]]:
            file, line = key.split(":")
            unit, code, operators = pool[klass][key]
            operator = shuffle(operators, seed, key)[0]
            test = UNITS[unit] or TOP_TESTS.get(Path(file).stem, TOP_DEFAULT)
            rows.append(dict(id="m%02d" % number, unit=unit, file=file, line=line, old=code,
                             new=OPERATORS[operator](code, *regions(code)), operator=operator, test=test,
                             waiver="-", moved="-", **{"class": klass}))
            print("draw: m%02d %s %s %s:%s %s" % (number, unit, klass, file, line, operator))
            number += 1
    where = ", ".join(args.files) or "every unit file"
    write_table(header + "# Draw with seed %s: %d control and %d data rows from %s\n"
                % (seed, want["control"], want["data"], where), rows)
    return 0


# Point each row at the line that now holds its text, the nearest one to the recorded line
# (the later of two at the same distance), and take out rows whose text is gone
def repoint(args):
    header, rows = read_table()
    kept = []
    for row in rows:
        found, recorded = places(row), int(row["line"])
        if recorded in found:
            kept.append(row)
        elif not found:
            header += "# %s left the table because its line is gone: its text is no longer in %s\n" % (
                row["id"], row["file"])
            print("repoint: %s left the table, its text is no longer in %s" % (row["id"], row["file"]))
        else:
            line = min(found, key=lambda number: (abs(number - recorded), -number))
            row["line"], row["moved"] = str(line), "from line %d%s" % (recorded, "" if len(found) == 1 else
                                                                         ", nearest of lines %s" % ", ".join(map(str, found)))
            kept.append(row)
            print("repoint: %s moved to %s:%d (%s)" % (row["id"], row["file"], line, row["moved"]))
    write_table(header, kept)
    print("repoint: %d rows checked, %d left the table" % (len(rows), len(rows) - len(kept)))
    return 1 if summary(kept) else 0


# Verilate into a side folder, copy over only the files whose text changed and compile, so a
# copy seeded with the unchanged build recompiles only the changed code. Grouping of the C++
# files is turned off, because it follows the build jobs and would put a bench into two files.
def verilate(real, args):
    last = lambda flag, default: args[len(args) - args[::-1].index(flag)] if flag in args else default
    mdir, jobs, top = last("-Mdir", "obj_dir"), last("-j", "1"), last("--top-module", "")
    flags = [flag for index, arg in enumerate(args) if arg == "-MAKEFLAGS" for flag in args[index + 1].split()]
    fresh = mdir.rstrip("/") + ".fresh"
    shutil.rmtree(fresh, ignore_errors=True)
    command = [real] + [word for arg in args for word in (["--cc", "--exe", "--main"] if arg == "--binary" else [arg])]
    if subprocess.run(command + ["--output-groups", "0", "-Mdir", fresh]).returncode:
        return 1

    # Name the repository instead of the copy, because the benches pass absolute source paths
    # and a path that differs from the unchanged build would recompile every file
    copy = os.environ.get("FHD_MUTANT_SOURCE")
    for path in Path(fresh).iterdir():
        if copy and path.suffix in (".cpp", ".h"):
            path.write_bytes(path.read_bytes().replace(copy.encode(), str(ROOT).encode()))
    Path(mdir).mkdir(parents=True, exist_ok=True)
    subprocess.run(["rsync", "-rc", fresh + "/", mdir + "/"], check=True)

    # Light C++ optimization changes how fast a test runs, never its result
    make = ["make", "-C", mdir, "-f", "V%s.mk" % top, "-j", jobs] + flags
    return subprocess.run(make + ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"], stdout=subprocess.DEVNULL).returncode


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def bench_of(row):
    return row["test"] if row["test"].startswith("unit/") else "top"


class Runner:
    def __init__(self, args):
        self.work = Path(args.build).resolve() / "mutants"
        self.jobs, self.timeout, self.started = args.jobs, args.timeout, time.time()
        real = shutil.which("verilator")
        wrapper = self.work / "bin/verilator"
        if real is None or Path(real).resolve() == wrapper.resolve():
            sys.exit("mutants: no verilator on PATH")
        wrapper.parent.mkdir(parents=True, exist_ok=True)

        # Replace the wrapper in one step, because another run may be using it
        text = '#!/bin/sh\nexec %s %s verilate %s "$@"\n' % (sys.executable, Path(__file__).resolve(), real)
        if not wrapper.exists() or wrapper.read_text() != text:
            temporary = wrapper.with_name("verilator.%d" % os.getpid())
            temporary.write_text(text)
            temporary.chmod(0o755)
            os.replace(temporary, wrapper)
        self.path = {False: "%s:%s" % (wrapper.parent, os.environ["PATH"])}
        self.path[True] = "%s:%s" % (ROOT / "dv/coverage/bin", self.path[False])
        self.tests = {}
        for line in (ROOT / "dv/tests/tests.txt").read_text().splitlines():
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                self.tests.setdefault(" ".join(fields[:2]), fields[2:])

    def say(self, text, why=""):
        print("%s%s (%.0f s)" % (text, ", " + why if why else "", time.time() - self.started), flush=True)

    # Build through the wrapper, and through the coverage wrapper in front of it where the
    # unchanged build collects coverage
    def environment(self, copy, jobs, coverage):
        return dict(os.environ, FHD_MUTANT_SOURCE=str(copy / "src"), PATH=self.path[coverage],
                    FHD_COVERAGE_JOBS=str(jobs))

    # Copy the tracked files, apply the row and build its bench, on top of a copy of the
    # unchanged build when there is one. Return the copy, or None, the result, why and the
    # CPU seconds of the build.
    def prepare(self, row, jobs, base, coverage):
        copy = self.work / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        (copy / "src").mkdir(parents=True)
        files = subprocess.run(["git", "ls-files", "-z"], cwd=ROOT, capture_output=True, check=True).stdout
        subprocess.run(["rsync", "-a", "--from0", "--files-from=-", "./", str(copy / "src")],
                       cwd=ROOT, input=files, check=True)
        if "old" in row:
            path = copy / "src" / row["file"]
            lines = path.read_text().split("\n") if path.exists() else []
            line = int(row["line"])
            if line > len(lines) or code_of(lines[line - 1]) != row["old"]:
                return None, "moved", "its text is not at line %d, so run scripts/mutants.py repoint" % line, 0
            lines[line - 1] = lines[line - 1].replace(row["old"], row["new"], 1)
            path.write_text("\n".join(lines))
        if base:
            shutil.copytree(base, copy / "build", symlinks=True, ignore=shutil.ignore_patterns("*.fresh"))

        bench = bench_of(row)
        folder, target = (copy / "src", "tb") if bench == "top" else (copy / "src/dv" / bench, "build")
        make = ["make", "-s", "-C", str(folder), target, "BUILD=%s" % (copy / "build"), "JOBS=%d" % jobs]
        expired = []
        with open(copy / "log", "w") as log:
            process = subprocess.Popen(make, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                       env=self.environment(copy, jobs, coverage))
            timer = threading.Timer(3600, lambda: (expired.append(True), stop(process)))
            timer.start()
            status, cpu = reap(process)
            timer.cancel()
        if status or expired:
            errors = [line.strip() for line in open(copy / "log", errors="replace") if re.search(r"error", line, re.I)]
            why = "time-out" if expired else errors[0][:160] if errors else "exit %s" % status
            return None, "no build", "%s, log %s" % (why, copy / "log"), cpu
        return copy, "", "", cpu

    # Run the row's test in its copy. A mutant's test stops at the first failure message, and an
    # unchanged test runs to its end. A bench that finds its build out of date rebuilds it through
    # the same wrappers.
    def test(self, row, copy, coverage):
        unchanged = "old" not in row
        if bench_of(row) == "top":
            name, seed = row["test"].split()
            command = [str(copy / "build/tb/Vfhd_tb"), "+test=" + name, "+seed=" + seed, "+verilator+seed+" + seed,
                       "+verilator+rand+reset+2", "+ram_seed=" + seed] + self.tests.get(row["test"], [])
        else:
            command = ["make", "-s", "-C", str(copy / "src/dv" / row["test"]), "run",
                       "BUILD=%s" % (copy / "build"), "JOBS=2"]
        start, lines, failure, expired = time.time(), [], None, []
        with open(copy / "test.log", "w") as log:
            process = subprocess.Popen(["stdbuf", "-oL"] + command, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, start_new_session=True,
                                       env=self.environment(copy, 2, coverage))
            timer = threading.Timer(self.timeout, lambda: (expired.append(True), stop(process)))
            timer.start()
            for raw in process.stdout:
                line = raw.decode(errors="replace")
                log.write(line)
                lines.append(line)
                if FAILURE.search(line) and not unchanged:
                    failure = line.strip()
                    stop(process)
                    break
            timer.cancel()
            process.stdout.close()
            status, cpu = reap(process)
        seconds = time.time() - start

        # Sort the outcome. A wall-clock time-out or a crash with no failure message is never a kill.
        text = "".join(lines)
        closing_line = re.findall(r"^(?:\w+: )?\d+ passed, (\d+) failed", text, re.M)
        found = re.search(r"^.*(FAIL|ERROR|Error|Assertion|watchdog|timeout after).*$", text, re.M)
        if failure:
            return "killed", failure[:120], seconds, cpu
        if expired:
            return "time-out", "no result within %d s" % self.timeout, seconds, cpu
        if status == 0 and closing_line and closing_line[-1] == "0":
            return "survived", "", seconds, cpu
        if found and not unchanged:
            return "killed", found.group(0).strip()[:120], seconds, cpu
        return "failed unchecked", "exit %d" % status, seconds, cpu

    # Build a bench unchanged, or wait for the build of it that scripts/mutants.py base makes.
    # Return whether it built and whether it collects coverage.
    def base(self, bench, how):
        name = "base_" + bench.replace("unit/", "")
        ready = self.work / name / "ready"
        if how == "wait":
            self.say("mutants: waiting for the unchanged %s (%s)" % (bench, ready))
            while not ready.exists():
                time.sleep(10)
            status, kind = ready.read_text().split()[:2]
            return status == "0", kind == "coverage"
        start, coverage = time.time(), how == "coverage"
        copy, result, why, cpu = self.prepare(dict(id=name, test=bench), max(2, self.jobs), None, coverage)
        ready.write_text("%d %s\n" % (copy is None, how))
        self.say("mutants: unchanged %s %s in %.0f s, CPU %.0f s" % (
            bench, "built" if copy else result, time.time() - start, cpu), why)
        return copy is not None, coverage

    def row(self, row, built, coverage):
        start = time.time()
        outcome = dict(result="not run", why="its bench does not build unchanged", build=0, run=0, build_cpu=0, run_cpu=0)
        if built:
            base = self.work / ("base_" + bench_of(row).replace("unit/", "")) / "build"
            # A row whose fault changes the bench's root header recompiles the whole bench, and the
            # route update bench is the largest, so a row builds with up to four threads
            threads = min(4, max(2, self.jobs))
            copy, outcome["result"], outcome["why"], outcome["build_cpu"] = self.prepare(row, threads, base, coverage)
            outcome["build"] = time.time() - start
            if copy:
                outcome["result"], outcome["why"], outcome["run"], outcome["run_cpu"] = self.test(row, copy, coverage)
                shutil.rmtree(copy / "build", ignore_errors=True)
        self.say("mutant %s %s %s:%s %s, build %.0f s (CPU %.0f s), run %.0f s (CPU %.0f s)" % (
            row["id"], outcome["result"], row["file"], row["line"], row["test"], outcome["build"],
            outcome["build_cpu"], outcome["run"], outcome["run_cpu"]), outcome["why"])
        return outcome

    def check(self, bench, test, built, coverage):
        if not built:
            self.say("mutants: unchanged %s not run, its bench does not build" % test)
            return False
        copy = self.work / ("base_" + bench.replace("unit/", ""))
        result, why, seconds, cpu = self.test(dict(test=test), copy, coverage)
        self.say("mutants: unchanged %s %s in %.0f s, CPU %.0f s" % (
            test, "passed" if result == "survived" else result, seconds, cpu), why)
        return result == "survived"


def run(args):
    header, rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
        if len(rows) != len(set(args.ids)):
            print("mutants: no row %s" % ", ".join(sorted(set(args.ids) - {row["id"] for row in rows})))
            return 1
    runner = Runner(args)
    benches = sorted({bench_of(row) for row in rows}, key=ORDER.index)
    print("mutants: %d rows, benches %s, %d at once" % (len(rows), " ".join(benches), args.jobs), flush=True)

    # Build each bench unchanged, then run its unchanged tests and its rows
    pool = ThreadPoolExecutor(args.jobs)
    checks, outcomes = [], {}

    def bench_then_rows(bench):
        built, coverage = runner.base(bench, "wait" if bench in args.reuse else "plain")
        for test in sorted({row["test"] for row in rows if bench_of(row) == bench}):
            checks.append(pool.submit(runner.check, bench, test, built, coverage))
        for row in rows:
            if bench_of(row) == bench:
                outcomes[row["id"]] = pool.submit(runner.row, row, built, coverage)

    # A bench built elsewhere is waited for in a thread of its own, so that no row slot idles
    waiting = [threading.Thread(target=bench_then_rows, args=(bench,)) for bench in benches if bench in args.reuse]
    for thread in waiting:
        thread.start()
    for future in [pool.submit(bench_then_rows, bench) for bench in benches if bench not in args.reuse]:
        future.result()
    for thread in waiting:
        thread.join()
    pool.shutdown(wait=True)

    # Every unchanged test must pass, and every row must build and be killed or waived
    clean = sum(check.result() for check in checks)
    failed, killed, waived = len(checks) - clean, 0, 0
    for row in rows:
        outcome = outcomes[row["id"]].result()
        if outcome["result"] == "killed":
            killed += 1
        elif row["waiver"] != "-" and outcome["result"] in ("survived", "time-out", "failed unchecked"):
            print("mutants: %s %s, waived: %s" % (row["id"], outcome["result"], row["waiver"]))
            waived += 1
        else:
            print("mutants: %s FAILED, %s %s" % (row["id"], outcome["result"], outcome["why"]))
            failed += 1
    if not args.ids:
        failed += summary(rows)
    runner.say("mutants: %d killed, %d waived, %d failed" % (killed, waived, failed))
    print("%d passed, %d failed" % (clean + killed + waived, failed))
    return 1 if failed else 0


# Build one bench unchanged with coverage collection, for the CI targets that share it
def base(args):
    return 0 if Runner(args).base(args.bench, "coverage")[0] else 1


def main():
    if sys.argv[1:2] == ["verilate"]:
        return verilate(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser(description="Draw RTL mutants and run them against their tests")
    modes = parser.add_subparsers(dest="mode", required=True)
    draw_parser = modes.add_parser("draw", help="draw rows and add them to the table")
    draw_parser.add_argument("--seed", help="a seed no earlier draw used, by default the next number")
    draw_parser.add_argument("--count", type=int, help="rows to add, by default up to %d rows" % TABLE_ROWS)
    draw_parser.add_argument("--files", nargs="*", default=[], metavar="FILE[:FIRST-LAST]",
                             help="draw only from these unit files, or these line ranges of them")
    modes.add_parser("repoint", help="follow moved lines and take out rows whose text is gone")
    run_parser = modes.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("ids", nargs="*")
    base_parser = modes.add_parser("base", help="build one bench unchanged, with coverage, for other targets")
    base_parser.add_argument("bench", choices=ORDER)
    for sub in (run_parser, base_parser):
        sub.add_argument("--build", default=str(ROOT / "build"))
        sub.add_argument("--jobs", type=int, default=4, help="rows at once, up to four build threads each")
        sub.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test run, s")
    run_parser.add_argument("--reuse", action="append", default=[], metavar="BENCH",
                            help="wait for the unchanged build of BENCH from scripts/mutants.py base")
    args = parser.parse_args()
    return {"draw": draw, "repoint": repoint, "run": run, "base": base}[args.mode](args)


if __name__ == "__main__":
    sys.exit(main())
