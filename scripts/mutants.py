#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
#
# draw  picks lines of the shipped RTL once, through shuf with the committed
#       random source, half in control logic and half in datapath, gives each
#       a fault from a fixed list of operators and writes dv/mutants.tsv.
#       A table that exists only grows (--add), and --since REV limits the
#       draw to lines added or changed after commit REV.
# run   applies each row to a copy of the tree in build/mutants/ID/, builds
#       and runs the row's test there, --jobs rows at once, then reports.
# row   does the same for one row and writes its outcome to
#       build/mutants/ID.status, so that make can schedule rows as targets.
# list  prints the ids of the rows that run and report take.
# report prints the outcome of each row and records it in the table. A row
#       without an outcome fails. A survivor passes only when
#       dv/mutants_waivers.txt lists it. A listed row whose reason begins with
#       "equivalent" and that has a proof in formal/mutants/ is proved
#       equivalent (with --proofs, only when build/mutants/ID.proof holds
#       pass), and every other listed row is a waiver, two at most.
# proved prints the rows with a proof, for formal/mutants/run.sh.
# selftest checks the drop-term operator on fixed cases and every table row
#       against the operators, without writing the table.
#
# The drop-term operator removes the operator and right-hand term of the
# last binary &&, ||, &, |, ^, ~^, + or - outside an index. An operator
# counts as binary only after an operand, so a unary reduction (|mask, &a,
# ~|a, ~&a, ^a), a sign or an update such as += is never taken for one.

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = "dv/mutants.tsv"
RANDOM_SOURCE = "dv/mutants_random_source.txt"
ENABLED = "dv/mutants_enabled.txt"
WAIVERS = "dv/mutants_waivers.txt"
WAIVERS_MAX = 2
PROOF_DIR = "formal/mutants"
DRAW_ROOT = "rtl"
DRAW_EXCLUDED = ("rtl/gen/", "rtl/cfg/", "rtl/ram/models/")
TOP_FILE = "rtl/sk_ldpc_top.sv"
LINK_DIR = "rtl/if/"
TOP_TEST = "top:clean_stop:1"
COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test", "status")
TREE = ("Makefile", "tools", "rtl", "dv", "scripts")
DEFAULT_TEST = "top:smoke_bg1:1"
HEADER = """\
# =============================================================================
# mutants.tsv : deliberate one-line test bugs and the test that catches each
# =============================================================================
# Every row is a fault put in on purpose to measure the tests. It is applied
# only to a copy of the tree in build/mutants/ID/, never to the sources.
# Rows come from scripts/mutants.py draw and only ever grow. A row leaves only
# when it does not build or its line is gone. Status: not-run, killed,
# survived (a wall-clock time-out counts as survived), did-not-build,
# line-gone. Test: unit:NAME (every seed of dv/unit/NAME) or top:NAME:SEED.
"""

# -----------------------------------------------------------------------------
# Line classes
# -----------------------------------------------------------------------------
CONTROL_WORDS = re.compile(
    r"\b(state\w*|S_[A-Z0-9_]+|\w*count\w*|\w*cnt\w*|\w*ptr\w*|\w*head\w*|\w*tail\w*|"
    r"\w*valid\w*|\w*ready\w*|\w*fire\w*|\w*busy\w*|\w*done\w*|\w*last\w*|\w*start\w*|"
    r"\w*stop\w*|\w*lock\w*|\w*grant\w*|\w*pending\w*|\w*full\w*|\w*empty\w*|\w*push\w*|"
    r"\w*pop\w*|\w*claim\w*|\w*release\w*|\w*wait\w*|\w*timer\w*|\w*score\w*|\w*iter\w*|"
    r"\w*_en|\w*idle\w*|\w*clear\w*|\w*flight\w*|\w*accept\w*|\w*resp\w*|\w*complete\w*|"
    r"\w*owns?\b|\w*active\w*|\w*take\w*|\w*phase\w*|\w*step\w*|\w*left\w*|\w*owner\w*|\w*order\w*|\w*settle\w*)\b")
SKIP_LINE = re.compile(
    r"\brst_n\b|^\s*(for\s*\(|//|module\b|endmodule|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
    r"inout\b|logic\b|bit\b|int\b|genvar\b|function\b|endfunction|return\b|end\b|begin\b|"
    r"default\b|else\s*begin|\)|\.|`|[a-z_]+_t\s+\w|[a-z_]+_e\s+\w|sk_\w+\s)")
STATEMENT = re.compile(r"(\bassign\b|<=|[^=!<>]=[^=]|\bif\s*\(|\?)")


def line_class(text):
    """Control for FSMs, counters, handshakes and scoreboards, else datapath."""
    target = text
    match = re.match(r"^\s*(?:assign\s+)?([\w\.\[\]]+)\s*(?:<=|=)([^=].*)", text)
    if match:
        target = match.group(1)
        counter = re.match(r"\s*" + re.escape(target) + r"\s*[-+]", match.group(2))
        if counter:
            return "control"
    return "control" if CONTROL_WORDS.search(target) else "datapath"


# -----------------------------------------------------------------------------
# Operators, in their fixed order
# -----------------------------------------------------------------------------
def code_part(text):
    """The text before a trailing comment."""
    return text.split("//", 1)[0]


def op_swap_logic(text):
    code = code_part(text)
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            index = code.index(old)
            return text[:index] + new + text[index + 2:]
    return None


def matching_close(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def op_invert_condition(text):
    match = re.search(r"\bif\s*\(", code_part(text))
    if not match:
        return None
    start = match.end() - 1
    end = matching_close(text, start)
    if end is None:
        return None
    return text[:start + 1] + "!(" + text[start + 1:end] + "))" + text[end + 1:]


COMPARISONS = [
    (re.compile(r"=="), "!="),
    (re.compile(r"!="), "=="),
    (re.compile(r">="), ">"),
    (re.compile(r"(?<![-=>])>(?![>=])"), ">="),
    (re.compile(r"(?<![<])<(?![<=])"), "<="),
]


def op_comparison(text):
    code = code_part(text)
    for pattern, new in COMPARISONS:
        match = pattern.search(code)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def op_constant(text):
    code = code_part(text)
    for match in re.finditer(r"(\d+)'([dh])([0-9a-fA-F]+)|(?<![\w'\[:])(\d+)(?![\w':\]])", code):
        if match.group(1):
            width, base, value = int(match.group(1)), match.group(2), int(match.group(3), 16 if match.group(2) == "h" else 10)
            changed = value + 1 if value + 1 < 2 ** width else value - 1
            literal = f"{width}'{base}{changed:x}" if base == "h" else f"{width}'d{changed}"
            return text[:match.start()] + literal + text[match.end():]
        if "[" in code[:match.start()] and "]" in code[match.end():] and code[:match.start()].count("[") > code[:match.start()].count("]"):
            continue
        value = int(match.group(4))
        return text[:match.start()] + str(value + 1) + text[match.end():]
    return None


# Tokens that hold |, &, ^, + or -, longest first, so that a reduction
# (~&, ~|), an implication or an update (|=, ++) is one token
OPERATOR_TOKEN = re.compile(
    r"\|->|\|=>|<->|->|\+:|-:|\+\+|--|[-+|&^]=|~\^|\^~|~&|~\||&&|\|\||[-+|&^]")
DROP_TOKENS = ("&&", "||", "&", "|", "^", "~^", "^~", "+", "-")
OPERAND_END = re.compile(r"[\w)\]}'\"]\s*$")
KEYWORD_END = re.compile(r"\b(?:assign|begin|case|else|inside|return)\s*$")


def binary_operator(code, token):
    """True when the token follows an operand, so it is not a unary reduction or sign."""
    before = code[:token.start()]
    return (token.group() in DROP_TOKENS and before.count("[") <= before.count("]")
            and OPERAND_END.search(before) is not None and KEYWORD_END.search(before) is None)


def op_drop_term(text):
    code = code_part(text)
    match = None
    for token in OPERATOR_TOKEN.finditer(code):
        if binary_operator(code, token):
            match = token
    if not match:
        return None
    start = len(code[:match.start()].rstrip())
    term = len(code) - len(code[match.end():].lstrip())
    depth = 0
    end = term
    while end < len(code):
        char = code[end]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char in ";,?:" and depth == 0:
            break
        elif char == " " and depth == 0 and code[end:end + 3] in (" &&", " ||"):
            break
        end += 1
    while end > term and code[end - 1] == " ":
        end -= 1
    if end == term:
        return None
    return text[:start] + text[end:]


def op_stuck_bit(text):
    code = code_part(text)
    sides = code.split("<=", 1) if "<=" in code else code.split("=", 1)
    if len(sides) < 2:
        return None
    offset = len(sides[0]) + (2 if "<=" in code else 1)
    match = re.search(r"\b[a-z_][\w\.]*\[[\w']+\](?!\s*[\[\.])", sides[1])
    if not match:
        return None
    return text[:offset + match.start()] + "1'b0" + text[offset + match.end():]


OPERATORS = (
    ("invert-condition", op_invert_condition),
    ("swap-and-or", op_swap_logic),
    ("comparison", op_comparison),
    ("constant", op_constant),
    ("drop-term", op_drop_term),
    ("stuck-at-0", op_stuck_bit),
)


def faults_of(text):
    faults = []
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new != text:
            faults.append((name, new))
    return faults


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
DROP_TERM_CASES = (
    ("assign any = |mask;", None),
    ("x = |y;", None),
    ("assign odd = ^data;", None),
    ("value = -offset;", None),
    ("total += 4'(part);", None),
    ("assign pick = (|live) ? a : b;", None),
    ("assign hit = (|a) & b;", "assign hit = (|a);"),
    ("assign hit = a & (|b);", "assign hit = a;"),
    ("assign busy = run || (|pending);", "assign busy = run;"),
    ("assign low = ~&a | b;", "assign low = ~&a;"),
    ("assign none = a & ~|b;", "assign none = a;"),
    ("assign same = a ~^ b;", "assign same = a;"),
    ("assign ok = a && b[3] && !c;", "assign ok = a && b[3];"),
    ("count <= count + 1'b1;", "count <= count;"),
)
BROKEN = re.compile(r"[|&^~!?]\s*[;),?:]|[-+]\s*[;),?]|=\s*;|\(\s*\)")


def selftest(args):
    """Drop-term cases, then every table row against the operators, read only."""
    failures = []
    for text, expected in DROP_TERM_CASES:
        seen = op_drop_term(text)
        if seen != expected:
            failures.append(f"drop-term of '{text}' gives {seen!r}, not {expected!r}")
    rows = read_table(os.path.join(REPO, TABLE))
    for row in rows:
        if (row["operator"], row["new"]) not in faults_of(row["old"]):
            failures.append(f"{row['id']}: {row['operator']} no longer turns its old text into its new text")
        if BROKEN.search(code_part(row["new"])):
            failures.append(f"{row['id']}: new text '{row['new']}' leaves an operator without its term")
    for failure in failures:
        print(f"mutants: selftest, {failure}")
    print(f"mutants: selftest, {len(DROP_TERM_CASES)} drop-term cases and {len(rows)} rows of {TABLE}, "
          f"{len(failures)} failures")
    return 1 if failures else 0


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path, columns=COLUMNS):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(columns):
                raise ValueError(f"{os.path.basename(path)}: row {fields[0]} holds {len(fields)} fields")
            rows.append(dict(zip(columns, fields)))
    return rows


def write_table(path, rows, columns=COLUMNS, header=HEADER):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(header)
        handle.write("\t".join(columns) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in columns) + "\n")


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def unit_files():
    """Shipped RTL: no checkers, bind files, packages, generated tables or RAM models."""
    listed = subprocess.run(["git", "ls-files", DRAW_ROOT], cwd=REPO, check=True,
                            capture_output=True, text=True).stdout.split()
    return sorted(path for path in listed if path.endswith(".sv")
                  and not path.startswith(DRAW_EXCLUDED)
                  and not re.search(r"_(chk|bind|pkg)\.sv$", path))


def test_files():
    """Files each unit test lists itself, and the modules it tests."""
    def expand(path):
        with open(os.path.join(REPO, path), encoding="utf-8") as handle:
            return [word for word in handle.read().split()
                    if word.endswith((".sv", ".v")) and not word.startswith(("-", "+", "//"))]

    tests = {}
    for name in sorted(os.listdir(os.path.join(REPO, "dv/unit"))):
        listing = f"dv/unit/{name}/files.f"
        if os.path.exists(os.path.join(REPO, listing)):
            duts = []
            dut_list = os.path.join(REPO, f"dv/unit/{name}/dut.txt")
            if os.path.exists(dut_list):
                duts = open(dut_list, encoding="utf-8").read().split()
            tests[name] = (set(expand(listing)), duts)
    return tests


def instantiates(parent, module, sources):
    """True when the parent module's own file instances the module."""
    if parent not in sources:
        return False
    with open(os.path.join(REPO, sources[parent]), encoding="utf-8") as handle:
        return re.search(r"^\s*" + re.escape(module) + r"\s*(#|\w)", handle.read(), re.M) is not None


def test_for(path, tests):
    """The unit test of the module, of its parent, else a top-level test."""
    module = os.path.splitext(os.path.basename(path))[0]
    for name, (files, duts) in tests.items():
        if module in duts:
            return f"unit:{name}"
    if path == TOP_FILE or path.startswith(LINK_DIR):
        return TOP_TEST
    sources = {os.path.splitext(os.path.basename(item))[0]: item for item in unit_files()}
    for name, (files, duts) in tests.items():
        if any(instantiates(dut, module, sources) for dut in duts):
            return f"unit:{name}"
    for name, (files, _) in tests.items():
        if path in files:
            return f"unit:{name}"
    return DEFAULT_TEST


def committed(path):
    """A file's lines as committed, so a draw ignores unfinished edits."""
    return subprocess.run(["git", "show", f"HEAD:{path}"], cwd=REPO, check=True,
                          capture_output=True, text=True).stdout.split("\n")


def changed_lines(since):
    """Lines of the committed RTL that are new or changed after commit since."""
    result = subprocess.run(["git", "diff", "--unified=0", since, "HEAD", "--", DRAW_ROOT], cwd=REPO,
                            check=True, capture_output=True, text=True)
    changed = set()
    path = None
    for text in result.stdout.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            changed.update(f"{path}:{number}" for number in range(first, first + count))
    return changed


def candidates(since=None):
    lines = {"control": [], "datapath": []}
    allowed = changed_lines(since) if since else None
    for path in unit_files():
        for number, text in enumerate(committed(path), 1):
            if SKIP_LINE.search(text) or not STATEMENT.search(code_part(text)):
                continue
            if allowed is not None and f"{path}:{number}" not in allowed:
                continue
            if faults_of(text):
                lines[line_class(text)].append(f"{path}:{number}")
    return lines


def shuffled(items):
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], cwd=REPO, check=True,
                            input="\n".join(items) + "\n", capture_output=True, text=True)
    return result.stdout.split()


def draw(args):
    table = os.path.join(REPO, TABLE)
    rows = read_table(table)
    if rows and not args.add:
        print(f"mutants: {TABLE} is drawn already; --add N draws more rows")
        return 1
    per_class = (args.add or args.count) // 2
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    tests = test_files()
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, lines in sorted(candidates(args.since).items()):
        picked = [line for line in shuffled(lines) if line not in taken][:per_class]
        for location in sorted(picked, key=lambda item: (item.split(":")[0], int(item.split(":")[1]))):
            path, number = location.rsplit(":", 1)
            text = committed(path)[int(number) - 1]
            faults = faults_of(text)
            name, new = faults[int(number) % len(faults)]
            rows.append({"id": f"m{next_id:02d}", "file": path, "line": number, "class": kind,
                         "operator": name, "old": text.strip(), "new": new.strip(),
                         "test": test_for(path, tests), "status": "not-run"})
            next_id += 1
    write_table(table, rows)
    print(f"mutants: {len(rows)} rows in {TABLE}")
    return 0


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def copy_tree(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for item in TREE:
        source = os.path.join(REPO, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, item),
                            ignore=shutil.ignore_patterns("build", ".*"))
        elif os.path.exists(source):
            shutil.copy2(source, folder)


def apply_fault(folder, row):
    """Puts the row's fault into the copy; False when its line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    lines = open(path, encoding="utf-8").read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def test_targets(test):
    """Build and run targets of the Makefile for one test of the table."""
    kind, name, *rest = test.split(":")
    if kind == "unit":
        seeds = []
        seeds_file = os.path.join(REPO, f"dv/unit/{name}/seeds.txt")
        if os.path.exists(seeds_file):
            seeds = [word for text in open(seeds_file, encoding="utf-8")
                     for word in text.split("#", 1)[0].split()]
        build = [f"build/compile/unit/{name}/result"]
        runs = [f"build/test/{name}/seed{seed}/result" for seed in (seeds or ["1"])]
    else:
        build = [f"build/compile/top/{name}-{rest[0]}/result"]
        runs = [f"build/top/{name}-{rest[0]}/result"]
    return build, runs


def make(folder, targets, limit):
    """Runs make on the copy alone, False on a time-out.

    The environment drops the caller's make flags, so a row run under make -j
    keeps to the one job slot that started it instead of joining the caller's
    job server, and its simulations then take one thread (SIM_THREADS). A
    time-out ends the whole process group, simulations included.
    """
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    single = ["SIM_THREADS=1"] if "jobserver-auth" in os.environ.get("MAKEFLAGS", "") else []
    process = subprocess.Popen(["make", "-k", "-C", folder, "BUILD_DIR=build", *single, *targets],
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                               env=environment, start_new_session=True)
    try:
        process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return False
    return True


def results(folder, targets):
    values = []
    for target in targets:
        path = os.path.join(folder, target)
        values.append(open(path).read().strip() if os.path.exists(path) else "fail")
    return values


def listed_survivors():
    """Rows of the waiver list with their reasons."""
    listed = {}
    if os.path.exists(os.path.join(REPO, WAIVERS)):
        with open(os.path.join(REPO, WAIVERS), encoding="utf-8") as handle:
            for text in handle:
                words = text.split("#", 1)[0].split(None, 1)
                if words:
                    listed[words[0]] = words[1].strip() if len(words) > 1 else ""
    return listed


def has_proof(mutant, reason):
    """An equivalence claim backed by an eqy script or a miter of its own."""
    return reason.startswith("equivalent") and any(
        os.path.exists(os.path.join(REPO, PROOF_DIR, f"{mutant}.{kind}")) for kind in ("eqy", "sby"))


def proved(args):
    """Rows with a proof, of the rows given or of every listed survivor."""
    print(" ".join(mutant for mutant, reason in listed_survivors().items()
                   if has_proof(mutant, reason) and (not args.ids or mutant in args.ids)))
    return 0


def picked_rows(rows, ids, every):
    """Rows of the given ids, else every row whose test is enabled."""
    enabled = set()
    with open(os.path.join(REPO, ENABLED), encoding="utf-8") as handle:
        for text in handle:
            enabled.update(text.split("#", 1)[0].split())
    return [row for row in rows if (not ids or row["id"] in ids)
            and (every or row["test"].split(":")[1] in enabled)]


def status_path(build, mutant, kind="status"):
    return os.path.join(REPO, build, "mutants", f"{mutant}.{kind}")


def run_row(row, build, limit):
    """Outcome of one row in its own copy of the tree."""
    folder = os.path.join(REPO, build, "mutants", row["id"])
    copy_tree(folder)
    if not apply_fault(folder, row):
        return "line-gone"
    build_targets, runs = test_targets(row["test"])
    if not make(folder, build_targets, limit) or "pass" not in results(folder, build_targets):
        return "did-not-build"
    if not make(folder, runs, limit):
        return "survived"
    return "killed" if "fail" in results(folder, runs) else "survived"


def record(build, row, status):
    """Writes the outcome beside the row's copy, whole or not at all."""
    path = status_path(build, row["id"])
    with open(path + ".part", "w", encoding="utf-8") as handle:
        handle.write(status + "\n")
    os.replace(path + ".part", path)


def list_rows(args):
    print(" ".join(row["id"] for row in picked_rows(read_table(os.path.join(REPO, TABLE)), args.ids, args.all)))
    return 0


def one_row(args):
    rows = {row["id"]: row for row in read_table(os.path.join(REPO, TABLE))}
    if args.id not in rows:
        print(f"mutants: no row {args.id} in {TABLE}")
        return 1
    path = status_path(args.build, args.id)
    if os.path.exists(path):
        os.remove(path)
    record(args.build, rows[args.id], run_row(rows[args.id], args.build, args.limit))
    return 0


def report(args):
    """Outcomes of the picked rows and of their proofs, into the table.

    A row without an outcome fails, and so does a proof that did not pass.
    """
    table = os.path.join(REPO, TABLE)
    rows = read_table(table)
    waivers = listed_survivors()
    proofs = {mutant for mutant, reason in waivers.items() if has_proof(mutant, reason)}
    if len(set(waivers) - proofs) > WAIVERS_MAX or not all(waivers.values()):
        print(f"mutants: {WAIVERS} holds more than {WAIVERS_MAX} waivers without a proof or one without a reason")
        return 1
    failed = 0
    for row in picked_rows(rows, args.ids, args.all):
        path = status_path(args.build, row["id"])
        status = open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "no-result"
        waived = status == "survived" and row["id"] in waivers
        kind = "proved equivalent" if row["id"] in proofs else "waived"
        note = f" ({kind})" if waived else ""
        print(f"{row['id']}  {row['file']}:{row['line']}  {row['operator']:17} {row['test']:24} {status}{note}")
        if status != "no-result":
            row["status"] = status
        if not (status == "killed" or waived):
            failed += 1
        if args.proofs and row["id"] in proofs:
            path = status_path(args.build, row["id"], "proof")
            proof = open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "no result"
            if proof != "pass":
                print(f"mutants: the proof of {row['id']} did not pass ({proof}), see formal/mutants/{row['id']}.log")
                failed += 1
    write_table(table, rows)
    return 1 if failed else 0


def run(args):
    """Every picked row, --jobs at once, then the report without proofs."""
    picked = picked_rows(read_table(os.path.join(REPO, TABLE)), args.ids, args.all)
    os.makedirs(os.path.join(REPO, args.build, "mutants"), exist_ok=True)

    def run_one(row):
        path = status_path(args.build, row["id"])
        if os.path.exists(path):
            os.remove(path)
        record(args.build, row, run_row(row, args.build, args.limit))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(run_one, picked))
    args.proofs = False
    return report(args)


def main():
    parser = argparse.ArgumentParser(description="One-line RTL faults against the tests")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", type=int, default=0, help="rows to add to a drawn table")
    draw_parser.add_argument("--since", help="draw only lines added or changed after this commit")
    for name in ("run", "list", "report"):
        sub = commands.add_parser(name)
        sub.add_argument("--all", action="store_true", help="every row, not only enabled tests")
        sub.add_argument("--build", default="build")
        sub.add_argument("ids", nargs="*")
        if name == "run":
            sub.add_argument("--limit", type=int, default=900, help="wall-clock seconds a step")
            sub.add_argument("--jobs", type=int, default=1, help="rows run at once, each in its own copy")
        if name == "report":
            sub.add_argument("--proofs", action="store_true", help="also require a passed proof of each proved row")
    row_parser = commands.add_parser("row")
    row_parser.add_argument("--build", default="build")
    row_parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds a step")
    row_parser.add_argument("id")
    proved_parser = commands.add_parser("proved")
    proved_parser.add_argument("ids", nargs="*")
    commands.add_parser("selftest")
    args = parser.parse_args()
    os.chdir(REPO)
    return {"draw": draw, "run": run, "list": list_rows, "row": one_row, "report": report,
            "proved": proved, "selftest": selftest}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
