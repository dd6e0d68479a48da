#!/usr/bin/env python3
"""One-line RTL mutants: draw them into dv/mutants.tsv, or run them.

  mutants.py draw [--count 30]   add a new draw of lines to the table
      [--files "F .."]           only from these RTL files (names without rtl/ and .sv)
      [--since REV]              only from lines added or changed since commit REV
      [--prefer WORD]            catching tests named with WORD first
  mutants.py run --units "U .."  run the mutants of these units ("all" for every one)
      [--ids "m001 .."]          only these rows of them
  mutants.py repoint             follow each row's old text to where it now stands in rtl/
  mutants.py list                print the table

MUTANT_WORK names the folder of the copies, runs and draw files (build/mutants by default).
TEST_SECONDS, if set, names the folder of make test, whose seconds order the baseline runs and whose
passing run of a catching test stands for its baseline when TEST_CACHE names that run's cache and
nothing it read has changed since. A baseline that runs uses TEST_CACHE and the file lists of
TEST_SECONDS, so that it finds the compile of make test.
@CACHE@ in TEST_SIM stands for a compile cache of the run's own, deleted with its copy.
"""

import argparse
import csv
import hashlib
import heapq
import os
import random
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants.tsv"
TEST_LIST = REPO / "dv" / "tests.list"
WORK = Path(os.environ.get("MUTANT_WORK") or REPO / "build" / "mutants").resolve()
RUNNER = REPO / "scripts" / "run_tests.sh"
COLUMNS = ["id", "draw", "unit", "kind", "operator", "file", "line", "old", "new", "test", "waiver"]

UNITS = [
    "ff_scf",
    "ff_csr",
    "ff_llr_buf",
    "ff_hyp_sched",
    "ff_rate_rec",
    "ff_frozen",
    "ff_sc_core",
    "ff_psum",
    "ff_flip",
    "ff_crc",
    "ff_dci_out",
    "ff_scl",
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|enable|\ben_|_en\b|start|done|busy|count|cnt|ptr|pointer|req\b|_req|ack|"
    r"grant|stall|last|first|full|empty|idle|abort|owner|phase|step|retry|attempt|release|"
    r"arm|quiesce|push|pop|head|tail|seq|pending|stop|hold|load|issue|retire|wrap|beat|room|"
    r"write|read\b|_we\b|\bwe_|grant|select|sel\b|flush|clear|kick|go\b|run\b",
    re.IGNORECASE,
)
SKIPPED_LINE = re.compile(
    r"^\s*(//|`|import\b|localparam\b|parameter\b|typedef\b|module\b|endmodule\b|input\b|"
    r"output\b|inout\b|function\b|endfunction\b|generate\b|endgenerate\b|genvar\b|case\b|"
    r"unique\b|priority\b|default\s*:|end\b|begin\b|for\b|\)|\.)"
)
DEFAULT_FILL = re.compile(r"^\s*[\w.\[\]:+]+\s*=\s*'[01]\s*;")
GENERATE_CONDITION = re.compile(r"^\s*(else\s+)?if\s*\(.*\bbegin\s*:\s*\w+")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
ASSERTION_START = re.compile(r"\b(assert|assume|cover|property|sequence)\b|`ifndef\s+SYNTHESIS")


def operators():
    """Fixed list of fault operators: name, pattern, replacement."""

    def swap(old, new):
        return (re.compile(old), new)

    return [
        ("eq_to_ne", *swap(r"(?<![=!<>])==(?!=)", "!=")),
        ("ne_to_eq", *swap(r"!=(?!=)", "==")),
        ("lt_to_le", *swap(r"(?<![<\-])<(?![<=])", "<=")),
        ("gt_to_ge", *swap(r"(?<![->])>(?![>=])", ">=")),
        ("ge_to_gt", *swap(r">=", ">")),
        ("plus_one_to_minus_one", *swap(r"\+(\s*1(?:'b1|'d1)?)(?![\w'.])", r"-\1")),
        ("minus_one_to_plus_one", *swap(r"(?<![\[\w])-(\s*1(?:'b1|'d1)?)(?![\w'.:])|(?<=\w)-(\s*1(?:'b1|'d1)?)(?![\w'.:])", r"+\1\2")),
        ("and_to_or", *swap(r"&&", "||")),
        ("or_to_and", *swap(r"\|\|", "&&")),
        ("zero_to_one", *swap(r"1'b0", "1'b1")),
        ("one_to_zero", *swap(r"1'b1", "1'b0")),
        ("fill_zero_to_one", *swap(r"(?<![\w])'0\b", "'1")),
        ("fill_one_to_zero", *swap(r"(?<![\w])'1\b", "'0")),
        ("drop_negation", *swap(r"!(?!=)\s*(?=[\w(])", "")),
        ("invert_condition", re.compile(r"\bif\s*\("), "if (!"),
        ("drop_term", re.compile(r"(?<=[\w)\]])\s*[&|^+](?![&|=])\s*[\w.]+(?:\[[^\]]*\])?(?=\s*[;)])"), ""),
    ]


def mutate(text, rng):
    """Pick one applicable operator and apply it at one place."""
    choices = []
    for name, pattern, replacement in operators():
        for match in pattern.finditer(text):
            choices.append((name, match, replacement))
    if not choices:
        return None
    name, match, replacement = rng.choice(choices)
    if name == "invert_condition":
        close = matching_paren(text, match.end() - 1)
        if close is None:
            return None
        condition = text[match.end() : close]
        return name, text[: match.start()] + "if (!(" + condition + "))" + text[close + 1 :]
    return name, text[: match.start()] + match.expand(replacement) + text[match.end() :]


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(
            handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\", lineterminator="\n"
        )
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def rtl_files():
    files = []
    for path in sorted((REPO / "rtl").glob("*.sv")):
        first = path.read_text().split("\n", 1)[0].lower()
        if path.stem.endswith("_pkg") or "generated" in first:
            continue
        files.append(path)
    return files


def unit_of_files(files):
    """Each file's unit: itself if it is a unit, else the unit that instantiates it."""
    names = {path.stem for path in files}
    parents = {}
    for path in files:
        for child in re.findall(r"^\s*(ff_\w+)\s*(?:#\s*\(|\w+\s*\()", path.read_text(), re.MULTILINE):
            if child in names and child != path.stem:
                parents.setdefault(child, path.stem)
    units = {}
    for name in names:
        current, seen = name, set()
        while current not in UNITS and current in parents and current not in seen:
            seen.add(current)
            current = parents[current]
        units[name] = current if current in UNITS else "ff_scf"
    return units


def candidate_lines(path):
    """Lines of logic, leaving out declarations, loop headers, reset values and assertions."""
    in_assertions = False
    in_reset = False
    for number, text in enumerate(path.read_text().split("\n"), start=1):
        if ASSERTION_START.search(text):
            in_assertions = True
        if re.match(r"\s*endmodule\b", text):
            in_assertions = False
        if RESET_BRANCH.search(text):
            in_reset = True
            continue
        if in_reset and re.search(r"\belse\b", text):
            in_reset = False
        skipped = SKIPPED_LINE.match(text) or DEFAULT_FILL.match(text) or GENERATE_CONDITION.match(text)
        if in_assertions or in_reset or skipped or not text.strip():
            continue
        code = text.split("//", 1)[0]
        if any(pattern.search(code) for _, pattern, _ in operators()):
            yield number, text


def test_lines(list_path, seen=None):
    """Lines of the test list, with include lines expanded."""
    seen = seen or set()
    if list_path in seen or not list_path.exists():
        return []
    seen.add(list_path)
    lines = []
    for raw in list_path.read_text().split("\n"):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "include":
            lines.extend(test_lines(REPO / words[1], seen))
        else:
            lines.append(line)
    return lines


def list_sources(list_path, seen=None):
    seen = seen or set()
    sources = []
    if not list_path.exists() or list_path in seen:
        return sources
    seen.add(list_path)
    words = list_path.read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            sources.extend(list_sources(REPO / words[index], seen))
        elif not word.startswith(("-", "+", "//", "#")):
            sources.append(os.path.normpath(word))
        index += 1
    return sources


def catching_test(file_name, unit, prefer=None):
    """A test that compiles this file and is not an expected failure: first one named after the
    file (ring_wr_* for ff_ring_wr), then one named after its unit, then any; fewest sources first.
    With prefer, a test with that word in its name goes ahead of the others."""
    short_names = [Path(file_name).stem.removeprefix("ff_") + "_", unit.removeprefix("ff_") + "_"]
    best = None
    for order, line in enumerate(test_lines(TEST_LIST)):
        words = line.split()
        if "xfail" in words:
            continue
        sources = list_sources(REPO / words[1])
        if file_name not in sources:
            continue
        tier = next((index for index, prefix in enumerate(short_names) if words[0].startswith(prefix)), 2)
        preferred = prefer is None or prefer in words[0].split("_")
        key = (not preferred, tier, len(sources), order)
        if best is None or key < best[0]:
            best = (key, words[0])
    return best[1] if best else "none"


def changed_lines(path, since):
    """Numbers of the lines of path added or changed since commit since (all of a new file)."""
    diff = subprocess.run(
        ["git", "-C", str(REPO), "diff", "-U0", since, "--", str(path.relative_to(REPO))],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        numbers.update(range(int(start), int(start) + int(count or 1)))
    return numbers


def random_source(seed_word, path):
    """A byte stream for shuf, fixed by the seed word."""
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed_word}/{block}".encode()).digest())
    return path


def shuffle(items, count, source):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[:-1]


def draw(arguments):
    rows = read_table()
    draw_number = 1 + max((int(row["draw"]) for row in rows), default=0)
    taken = {(row["file"], row["old"]) for row in rows}
    files = rtl_files()
    units = unit_of_files(files)
    if arguments.files:
        wanted = set(arguments.files.split())
        unknown = wanted - {path.stem for path in files}
        if unknown:
            sys.exit(f"no RTL file {' '.join(sorted(unknown))}")
        files = [path for path in files if path.stem in wanted]

    pools = {"control": [], "datapath": []}
    for path in files:
        name = str(path.relative_to(REPO))
        changed = changed_lines(path, arguments.since) if arguments.since else None
        for number, text in candidate_lines(path):
            if (name, text) in taken or (changed is not None and number not in changed):
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//", 1)[0]) else "datapath"
            pools[kind].append(f"{name}:{number}")

    source = random_source(f"flatfish-mutants-{draw_number}", WORK / f"random-{draw_number}.bin")
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for kind in ("control", "datapath"):
        picked = shuffle(pools[kind], arguments.count // 2, source)
        for entry in picked:
            name, number = entry.rsplit(":", 1)
            text = (REPO / name).read_text().split("\n")[int(number) - 1]
            rng = random.Random(f"flatfish-mutants-{draw_number}-{entry}")
            result = mutate(text, rng)
            if result is None:
                continue
            operator, new_text = result
            row = {
                "id": f"m{next_id:03d}",
                "draw": str(draw_number),
                "unit": units[Path(name).stem],
                "kind": kind,
                "operator": operator,
                "file": name,
                "line": number,
                "old": text,
                "new": new_text,
                "test": catching_test(name, units[Path(name).stem], arguments.prefer),
                "waiver": "",
            }
            next_id += 1
            added.append(row)
    write_table(rows + added)
    for row in added:
        print(f"{row['id']} {row['unit']:<13} {row['kind']:<8} {row['file']}:{row['line']} -> {row['test']}")
    print(f"{len(added)} mutants added to {TABLE.relative_to(REPO)}")


def test_line(name):
    for line in test_lines(TEST_LIST):
        if line.split()[0] == name:
            return line
    return None


CPU_SECONDS = {}
CPU_LOCK = threading.Lock()


def run_child(kind, command, **options):
    """Run command and add the CPU seconds of it and its children to those of kind."""
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    with CPU_LOCK:
        CPU_SECONDS[kind] = CPU_SECONDS.get(kind, 0.0) + usage.ru_utime + usage.ru_stime
    return process.returncode


def run_test(kind, root, line, out, simulator, timeout, cache, models=None):
    """Run one test line under root with its compile cache in cache and its expanded file lists in
    models (its own folder if None); returns (status, reason, seconds)."""
    out.mkdir(parents=True, exist_ok=True)
    name = line.split()[0]
    list_path = out / f"{name}.list"
    list_path.write_text(line + "\n")
    simulator = simulator.replace("@CACHE@", str(cache))
    environment = dict(os.environ, ROOT=str(root), TEST_SIM=simulator, JOBS="1", TEST_TIMEOUT=str(timeout))
    environment.pop("TEST_BUILD", None)
    environment.pop("TEST_FILTER", None)
    environment.pop("TEST_INPUTS", None)
    environment.pop("MODEL_DIR", None)
    if models is not None:
        environment["MODEL_DIR"] = str(models)
    run_child(
        kind, [str(RUNNER), str(list_path), str(out)], env=environment, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL
    )
    folder = out / name

    def field(file_name, default):
        path = folder / file_name
        return path.read_text().strip() if path.exists() else default

    return field("status", "fail"), field("reason", "not run"), int(field("seconds", "0"))


def split_pre(line):
    """The test line without its pre-command, and the pre-command's words."""
    words = line.split()
    if "pre:" not in words:
        return line, []
    index = words.index("pre:")
    return " ".join(words[:index]), words[index + 1 :]


def make_vectors(line, folder):
    """Run the test's pre-command once in folder, as the test runner would in the test's folder, so
    that the baseline and every mutant read the same generated inputs; returns the line that copies
    them in, or None with the log's path when the command fails."""
    head, pre = split_pre(line)
    if not pre:
        return line, None
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    log = folder.with_suffix(".log")
    if pre[0].endswith(".py") and (REPO / pre[0]).is_file():
        command = [os.environ.get("PYTHON", "python3"), str(REPO / pre[0]), *pre[1:]]
    else:
        command = ["bash", "-c", " ".join(pre)]
    with log.open("w") as handle:
        # one BLAS thread, as the test runner gives its generators
        environment = dict(os.environ, ROOT=str(REPO), OPENBLAS_NUM_THREADS="1", OMP_NUM_THREADS="1", MKL_NUM_THREADS="1")
        code = run_child("vectors", command, cwd=folder, env=environment, stdout=handle, stderr=subprocess.STDOUT)
    if code != 0:
        return None, log
    return f"{head} pre: cp -R {folder}/. .", None


def last_seconds(name):
    """Seconds of the test in the last baseline, else in the run of the test list in TEST_SECONDS."""
    folders = [WORK / "baseline"]
    if os.environ.get("TEST_SECONDS"):
        folders.append(Path(os.environ["TEST_SECONDS"]))
    for folder in folders:
        try:
            return int((folder / name / "seconds").read_text())
        except (OSError, ValueError):
            continue
    return 0


def mirror(root, row):
    """A copy of the repository's rtl/ beside links to everything else, with the mutant applied."""
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for entry in REPO.iterdir():
        if entry.name in ("build", ".git", "rtl") or WORK.is_relative_to(entry):
            continue
        (root / entry.name).symlink_to(entry)
    shutil.copytree(REPO / "rtl", root / "rtl", symlinks=False)

    path = root / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number] == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if not matches:
            return "line gone"
        if len(matches) > 1:
            return f"line moved to one of {', '.join(map(str, matches))}"
        number = matches[0] - 1
    lines[number] = row["new"]
    path.write_text("\n".join(lines))
    return None


def earlier_pass(name, line, simulator, vectors):
    """Seconds of a passing run of the test in the folder TEST_SECONDS (that of make test), if it ran
    the same command with the cache TEST_CACHE, read the same generated inputs, and neither the
    simulator nor its file list nor any file of rtl/ or dv/ has changed since it started; else None."""
    if not os.environ.get("TEST_SECONDS") or not os.environ.get("TEST_CACHE"):
        return None
    tests = Path(os.environ["TEST_SECONDS"]).resolve()
    folder = tests / name
    try:
        if (folder / "status").read_text().strip() != "pass" or (folder / "xfail").read_text().strip() != "0":
            return None
        seconds = int((folder / "seconds").read_text())
        command = (folder / "command").read_text().split()
        started = min(entry.stat(follow_symlinks=False).st_mtime for entry in os.scandir(folder))
    except (OSError, ValueError):
        return None

    # same command
    words = split_pre(line)[0].split()
    if not all(word.startswith("+") for word in words[4:]):
        return None
    files, top, seed = words[1:4]
    model = tests / "models" / f"{files.removesuffix('.f').replace('/', '_')}-{top}"
    filled = simulator.replace("@CACHE@", os.environ["TEST_CACHE"])
    for key, value in (
        ("@FILES@", str(model / "files.f")),
        ("@TOP@", top),
        ("@SEED@", seed),
        ("@PLUSARGS@", " ".join(words[4:])),
        ("@DIR@", str(folder)),
        ("@MODEL@", str(model)),
    ):
        filled = filled.replace(key, value)
    if filled.split() != command:
        return None

    # same generated inputs
    if vectors.is_dir():
        for path in vectors.rglob("*"):
            if path.is_file():
                copy = folder / path.relative_to(vectors)
                if not copy.is_file() or copy.read_bytes() != path.read_bytes():
                    return None

    # nothing read has changed since
    listed = subprocess.run(
        ["git", "-C", str(REPO), "ls-files", "-z", "--cached", "--others", "--exclude-standard", "rtl", "dv"],
        capture_output=True,
        text=True,
    )
    if listed.returncode != 0:
        return None
    paths = [REPO / entry for entry in listed.stdout.split("\0") if entry]
    try:
        paths.append(model / "files.f")
        paths.extend(Path(word) for word in (model / "files.f").read_text().split() if word.startswith("/"))
    except OSError:
        return None
    program = shutil.which(simulator.split()[0])
    if program is None:
        return None
    paths.extend([Path(program), RUNNER])
    for path in paths:
        try:
            if path.stat().st_mtime >= started:
                return None
        except OSError:
            return None
    return seconds


def run_mutant(row, line, simulator, compile_only, timeout):
    root = WORK / row["id"]
    problem = mirror(root / "tree", row)
    if problem == "line gone":
        return row, "line gone", f"{row['file']} no longer holds the line"
    if problem:
        return row, "line moved", problem
    cache = root / "cache"
    try:
        check = compile_only + " && echo 'TEST PASSED'"
        status, reason, _ = run_test("compile checks", root / "tree", split_pre(line)[0], root / "compile", check, 600, cache)
        if status != "pass":
            return row, "no build", reason
        status, reason, _ = run_test("mutant runs", root / "tree", line, root / "run", simulator, timeout, cache)
    finally:
        shutil.rmtree(cache, ignore_errors=True)
    if status == "pass":
        return row, "survived", ""
    if reason.startswith("time-out"):
        return row, "time-out", reason
    if reason.startswith(("exit", "no pass line")):
        return row, "killed", reason.split(",")[0]
    return row, "no run", reason


class Pool:
    """Worker threads that take the ready task of the highest priority; a task may add tasks."""

    def __init__(self, workers):
        self.workers = workers
        self.queue = []
        self.pending = 0
        self.order = 0
        self.errors = []
        self.condition = threading.Condition()

    def add(self, priority, action):
        with self.condition:
            heapq.heappush(self.queue, (-priority, self.order, action))
            self.order += 1
            self.pending += 1
            self.condition.notify()

    def work(self):
        while True:
            with self.condition:
                while not self.queue and self.pending:
                    self.condition.wait()
                if not self.queue:
                    return
                _, _, action = heapq.heappop(self.queue)
            try:
                action()
            except Exception as error:
                self.errors.append(error)
            finally:
                with self.condition:
                    self.pending -= 1
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if self.errors:
            raise self.errors[0]


def run(arguments):
    simulator = os.environ.get("TEST_SIM")
    compile_only = os.environ.get("SIM_COMPILE_ONLY")
    if not simulator or not compile_only:
        sys.exit("TEST_SIM and SIM_COMPILE_ONLY name the simulator commands")
    rows = read_table()
    if not rows:
        sys.exit(f"no mutants in {TABLE.relative_to(REPO)}")
    wanted = arguments.units.split()
    if not wanted:
        print("no units named, no mutants run")
        print("0 killed, 0 survived")
        return 0
    if wanted != ["all"]:
        unknown = set(wanted) - set(UNITS)
        if unknown:
            sys.exit(f"no unit {' '.join(sorted(unknown))}")
        for unit in sorted(set(wanted) - {row["unit"] for row in rows}):
            print(f"no mutants of {unit} in the table")
        rows = [row for row in rows if row["unit"] in wanted]
    if arguments.ids:
        named = arguments.ids.split()
        missing = sorted(set(named) - {row["id"] for row in rows})
        if missing:
            sys.exit(f"no row {' '.join(missing)} among the mutants of the units named")
        rows = [row for row in rows if row["id"] in named]
    limit = int(os.environ.get("TEST_TIMEOUT", "300"))
    # every run takes one core, so no more runs than cores
    cores = len(os.sched_getaffinity(0))
    jobs = max(1, min(int(os.environ.get("JOBS") or cores), cores))

    # each catching test runs once on the unchanged design, after its pre-command has made the
    # inputs that its mutants reuse, and the rows of a test start as soon as its baseline passes
    lines = {row["test"]: test_line(row["test"]) for row in rows}
    names = sorted(name for name, line in lines.items() if line is not None)
    by_test = {name: [row for row in rows if row["test"] == name] for name in names}
    results = [(row, "no test", f"test {row['test']} is not in the list") for row in rows if lines[row["test"]] is None]
    baseline = {}
    left = [len(names)]
    lock = threading.Lock()
    pool = Pool(jobs)
    # the baselines compile into the cache of make test, with their file lists expanded where make
    # test expands them, since the cache keys on the path of the list
    baseline_cache = Path(os.environ.get("TEST_CACHE") or WORK / "baseline" / "cache")
    baseline_models = Path(os.environ["TEST_SECONDS"]) / "models" if os.environ.get("TEST_SECONDS") else None

    def run_baseline(name):
        line, log = make_vectors(lines[name], WORK / "vectors" / name)
        earlier = None if line is None else earlier_pass(name, lines[name], simulator, WORK / "vectors" / name)
        if line is None:
            status, reason, seconds = "fail", f"pre-command, log {log}", 0
        elif earlier is not None:
            status, reason, seconds = "pass", f"in {Path(os.environ['TEST_SECONDS']) / name}, {earlier} s", earlier
        else:
            status, reason, seconds = run_test(
                "baselines", REPO, line, WORK / "baseline", simulator, limit, baseline_cache, baseline_models
            )
        # a short test can take minutes on a machine shared with other runs, so no limit is under
        # three minutes
        timeout = min(limit, max(180, 4 * seconds))
        with lock:
            baseline[name] = (status, reason)
            left[0] -= 1
            if not left[0] and not os.environ.get("TEST_CACHE"):
                shutil.rmtree(baseline_cache, ignore_errors=True)
        for row in by_test[name]:
            if status != "pass":
                with lock:
                    results.append((row, "no baseline", reason))
                continue

            def action(row=row):
                result = run_mutant(row, line, simulator, compile_only, timeout)
                with lock:
                    results.append(result)

            pool.add(timeout, action)

    for name in names:
        pool.add(limit + last_seconds(name), lambda name=name: run_baseline(name))
    pool.run()
    for name in names:
        status, reason = baseline[name]
        print(f"baseline {name}: {status} {reason}".rstrip())

    # a row that got no outcome fails the run
    done = {result[0]["id"] for result in results}
    results.extend((row, "no run", "no outcome recorded") for row in rows if row["id"] not in done)
    results.sort(key=lambda result: result[0]["id"])
    # a survivor passes when the table proves or waives it; any other outcome but a kill fails
    counts = {}
    excused = {"proved": 0, "waived": 0}
    failed = 0
    for row, outcome, detail in results:
        counts[outcome] = counts.get(outcome, 0) + 1
        note = detail
        if outcome == "survived" and row.get("waiver"):
            kind = "proved" if row["waiver"].startswith("proved") else "waived"
            excused[kind] += 1
            note = f"{kind}: {row['waiver']}" if kind == "waived" else row["waiver"]
        elif outcome != "killed":
            failed += 1
        print(f"{row['id']} {outcome:<11} {row['unit']:<13} {row['file']}:{row['line']} {row['test']} {note}".rstrip())
    others = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()) if outcome not in ("killed", "survived"))
    print(
        f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
        + f" ({excused['proved']} proved, {excused['waived']} waived)"
        + (f", {others}" if others else "")
    )
    print("CPU seconds: " + ", ".join(f"{kind} {seconds:.0f}" for kind, seconds in CPU_SECONDS.items()))
    return 1 if failed else 0


def mirror_one(arguments):
    rows = [row for row in read_table() if row["id"] == arguments.id]
    if not rows:
        sys.exit(f"no mutant {arguments.id}")
    problem = mirror(Path(arguments.out).resolve(), rows[0])
    if problem:
        sys.exit(f"{arguments.id}: {problem} in {rows[0]['file']}")


def repoint(_arguments):
    """A row whose line has moved takes its new place, within its file first, then in another file
    of rtl/; a row whose text stands at several places or nowhere is only reported."""
    rows = read_table()
    texts = {}
    for path in sorted((REPO / "rtl").glob("*.sv")):
        texts[str(path.relative_to(REPO))] = path.read_text().split("\n")
    for row in rows:
        lines = texts.get(row["file"], [])
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        places = [(row["file"], index + 1) for index, text in enumerate(lines) if text == row["old"]]
        if not places:
            places = [
                (name, index + 1) for name, other in texts.items() for index, text in enumerate(other) if text == row["old"]
            ]
        if len(places) != 1:
            found = ", ".join(f"{name}:{line}" for name, line in places) or "nowhere"
            print(f"{row['id']} {row['file']}:{row['line']} not moved, the text stands at {found}")
            continue
        print(f"{row['id']} {row['file']}:{row['line']} -> {places[0][0]}:{places[0][1]}")
        row["file"], row["line"] = places[0][0], str(places[0][1])
    write_table(rows)


def show(_arguments):
    for row in read_table():
        print(f"{row['id']} {row['unit']:<13} {row['kind']:<8} {row['operator']:<22} {row['file']}:{row['line']} {row['test']}")
        print(f"    - {row['old'].strip()}")
        print(f"    + {row['new'].strip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--files", default="")
    draw_parser.add_argument("--since", default="")
    draw_parser.add_argument("--prefer", default=None)
    draw_parser.set_defaults(action=draw)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.set_defaults(action=run)
    mirror_parser = commands.add_parser("mirror")
    mirror_parser.add_argument("id")
    mirror_parser.add_argument("out")
    mirror_parser.set_defaults(action=mirror_one)
    repoint_parser = commands.add_parser("repoint")
    repoint_parser.set_defaults(action=repoint)
    list_parser = commands.add_parser("list")
    list_parser.set_defaults(action=show)
    arguments = parser.parse_args()
    return arguments.action(arguments) or 0


if __name__ == "__main__":
    sys.exit(main())
