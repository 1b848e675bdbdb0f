"""Draw one-line RTL mutants into mutants.tsv, or run each against its test."""

import argparse
import csv
import hashlib
import os
import pathlib
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
COLUMNS = ["id", "file", "kind", "test", "status", "old", "new", "note"]
HEADER = (
    "# Deliberate test bugs. Each row is applied to a copy of the sources by `make mutants`,\n"
    "# never to the product. Rows are located by their old text, not by line number.\n"
)

# Simulation models and the package carry no logic of their own
SKIP_FILES = {"esn_pkg.sv", "esn_ram_1p.sv", "esn_ram_1r1w.sv", "esn_sync_reset.sv"}
TOP_TEST = "tb-top_smoke"
SENSOR_TEST = "sensor-smoke"
MAX_WAIVED = 2

SKIP_LINE = re.compile(
    r"^(//|module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|"
    r"localparam|parameter|typedef|genvar|for \(genvar|[a-z_]+_t\s)"
)
CONTROL_WORDS = re.compile(
    r"state|valid|ready|_en\b|enable|flush|clear|abort|count|ptr|pointer|busy|done|start|"
    r"last|full|empty|stall|fire|pending|idle|credit|head|tail|pop|push|req|ack|grant|accept|"
    r"advance|release|_ptr|^if\b|^end else if\b"
)

# Fault operators, in a fixed order. Each is a pattern and its replacement.
OPERATORS = [
    ("==", r"==", "!="),
    ("!=", r"!=", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("&", r"(?<=\s)&(?=\s)", "|"),
    ("|", r"(?<=\s)\|(?=\s)", "&"),
    ("^", r"(?<=\s)\^(?=\s)", "|"),
    ("+", r"(?<=\s)\+(?=\s)", "-"),
    ("-", r"(?<=\s)-(?=\s)", "+"),
    ("<", r"(?<=\s)<(?=\s)", "<="),
    ("<=", r"(?<=\s)<=(?=\s)", "<"),
    (">", r"(?<=\s)>(?=\s)", ">="),
    (">=", r"(?<=\s)>=(?=\s)", ">"),
    ("1'b1", r"\b1'b1\b", "1'b0"),
    ("1'b0", r"\b1'b0\b", "1'b1"),
    ("'1", r"(?<![\w'])'1\b", "'0"),
    ("'0", r"(?<![\w'])'0\b", "'1"),
    ("!x", r"!(?!=)", ""),
    ("~x", r"~(?!\^)", ""),
]
# A file that is mostly wiring gives the operators above too few lines, so in a file where they
# find fewer than WIRE_LIMIT lines a plain signal driven by an assign or connected to a port
# is inverted as well. Parameters, outputs, clock and reset are left alone.
WIRE_LIMIT = 4
WIRE_ASSIGN = re.compile(r"^(assign [\w\[\]\.:]+ = )([\w\[\]\.:]+);$")
WIRE_PORT = re.compile(r"^(\.[a-z]\w*_i\s*\()([\w\[\]\.:]+)(\),?)$")
WIRE_SKIP = re.compile(r"\b(clk_i|rst_ni)\b")
NONBLOCKING = re.compile(r"^[\w\[\]\.:+\-*' ]+?\s<=\s")
IF_HEAD = re.compile(r"^(end else if|if) \(")
RTLIL_TOKEN = re.compile(r'"(?:\\.|[^"\\])*"|\S+')
# Attributes that only name things for people
DROPPED_ATTRIBUTES = {"\\hdlname", "\\src"}
ENUMERATED_NAME = re.compile(r"(^\\|\.)_\d+_$")


def rtl_sources():
    listed = []
    for name in ("esn_core.f", "esn_mem.f", "esn_sensor.f"):
        listed += (ROOT / "rtl" / name).read_text().split("\n")
    return [name for name in (line.split("#")[0].strip() for line in listed) if name]


def rtl_files():
    return [name for name in rtl_sources() if pathlib.Path(name).name not in SKIP_FILES]


def unit_test(path):
    # The smallest unit testbench that compiles the file, else a short top-level test of a top
    # that holds it
    best = None
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        entries = [line.split("#")[0].strip() for line in files.read_text().split("\n")]
        if path in entries and (best is None or len(entries) < best[0]):
            best = (len(entries), "unit-" + files.parent.name)
    if best:
        return best[1]
    core = [line.split("#")[0].strip() for line in (ROOT / "rtl" / "esn_core.f").read_text().split("\n")]
    mem = [line.split("#")[0].strip() for line in (ROOT / "rtl" / "esn_mem.f").read_text().split("\n")]
    return TOP_TEST if path in core + mem else SENSOR_TEST


def invert_condition(text):
    head = IF_HEAD.match(text)
    if not head:
        return None
    depth = 0
    for i in range(head.end() - 1, len(text)):
        depth += {"(": 1, ")": -1}.get(text[i], 0)
        if depth == 0:
            return text[: head.end()] + "!(" + text[head.end() : i] + ")" + text[i:]
    return None


def faults(text, wiring=False):
    found = []
    skip_first_le = bool(NONBLOCKING.match(text))
    for name, pattern, replacement in OPERATORS:
        for number, match in enumerate(re.finditer(pattern, text)):
            if name == "<=" and skip_first_le and number == 0:
                continue
            found.append(text[: match.start()] + replacement + text[match.end() :])
    inverted = invert_condition(text)
    if inverted:
        found.append(inverted)
    if wiring and not found and not WIRE_SKIP.search(text):
        for pattern in (WIRE_ASSIGN, WIRE_PORT):
            wire = pattern.match(text)
            if wire:
                found.append(wire.group(1) + "~(" + wire.group(2) + ")" + text[wire.end(2):])
    return found


def candidates():
    # Lines inside reset branches are left out because the clear path reloads those flops
    pool = []
    for path in rtl_files():
        lines = [line.strip() for line in (ROOT / path).read_text().split("\n")]
        found = []
        in_reset = False
        for text in lines:
            if re.match(r"^if \(!rst_ni\)", text):
                in_reset = True
                continue
            if in_reset:
                in_reset = not text.startswith("end")
                continue
            if not text or SKIP_LINE.match(text) or lines.count(text) != 1:
                continue
            found.append((faults(text), faults(text, wiring=True), text))
        wiring = sum(bool(plain) for plain, _, _ in found) < WIRE_LIMIT
        for plain, wired, text in found:
            if wired if wiring else plain:
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pool.append((path, kind, text))
    return pool


def wiring_file(path):
    return any(entry[0] == path and not faults(entry[2]) for entry in candidates())


def read_table():
    if not TABLE.exists():
        return []
    rows = [line for line in TABLE.read_text().split("\n") if line and not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    with TABLE.open("w", newline="") as out:
        out.write(HEADER)
        writer = csv.DictWriter(out, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffle(entries, count, random_source):
    lines = ["\t".join(entry) for entry in entries]
    drawn = subprocess.run(
        ["shuf", "-n", str(max(count, 0)), "--random-source=" + random_source],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split("\n")
    return [tuple(line.split("\t")) for line in drawn if line]


def wanted_kinds(unit_rows, count, totals):
    # Each unit gets one line of each kind first, then the kind the whole table has fewer of
    kinds = []
    for _ in range(count):
        have = {kind: sum(row["kind"] == kind for row in unit_rows) + kinds.count(kind)
                for kind in ("control", "data")}
        low = min(have.values())
        tied = [kind for kind in ("control", "data") if have[kind] == low]
        kinds.append(min(tied, key=lambda kind: totals[kind] + kinds.count(kind)))
    return kinds


def draw(args):
    # The seed word fixes the draw: it is stretched with SHA-256 into shuf's random source
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    active = [row for row in rows if row["status"] not in ("no-build", "line-gone")]
    pool = [entry for entry in candidates() if entry[::2] not in taken]
    source = b"".join(hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(32768))
    chooser = random.Random(args.seed)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    drawn = []
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        if args.per_unit:
            # Units in file-list order, each topped up to PER_UNIT live rows. A unit short of
            # lines of one kind takes the other.
            totals = {kind: sum(row["kind"] == kind for row in active)
                      for kind in ("control", "data")}
            for path in rtl_files():
                unit_rows = [row for row in active if row["file"] == path]
                kinds = wanted_kinds(unit_rows, args.per_unit - len(unit_rows), totals)
                unit_pool = [entry for entry in pool if entry[0] == path]
                for kind in ("control", "data"):
                    count = kinds.count(kind)
                    own = [entry for entry in unit_pool if entry[1] == kind]
                    other = [entry for entry in unit_pool if entry[1] != kind]
                    picked = shuffle(own, count, random_source.name)
                    picked += shuffle(other, count - len(picked), random_source.name)
                    unit_pool = [entry for entry in unit_pool if entry not in picked]
                    for entry in picked:
                        totals[entry[1]] += 1
                    drawn += picked
        else:
            for kind in ("control", "data"):
                wanted = args.per_kind - sum(row["kind"] == kind for row in active)
                drawn += shuffle([entry for entry in pool if entry[1] == kind], wanted,
                                 random_source.name)
    for path, kind, old in drawn:
        test = unit_test(path)
        rows.append({
            "id": f"m{next_id:02d}", "file": path, "kind": kind, "test": test,
            "status": "drawn",
            "old": old, "new": chooser.choice(faults(old, wiring_file(path))), "note": "",
        })
        next_id += 1
    write_table(rows)


def locate(source, row):
    # The named file first, then any RTL file the line may have moved to
    for path in [source / row["file"]] + sorted((source / "rtl").glob("*.sv")):
        lines = path.read_text().split("\n") if path.exists() else []
        hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(hits) == 1:
            return path, lines, hits[0]
        if hits:
            return None
    return None


def execute(command, log_path, limit):
    # The whole process group goes on a time-out, so no simulator is left running
    with log_path.open("w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_one(row, build, limit, row_jobs=1):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    source = work / "src"
    for part in ("rtl", "dv", "include", "Makefile"):
        copy = shutil.copytree if (ROOT / part).is_dir() else shutil.copy
        copy(ROOT / part, source / part)
    found = locate(source, row)
    if not found:
        return "line-gone", 0
    path, lines, index = found
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))

    start = time.time()
    if row["status"] == "equivalent":
        return prove(row, source, work, limit), time.time() - start
    command = ["make", "-C", str(source), "BUILD=" + str(work / "build"), f"JOBS={row_jobs}",
               "COVERAGE=0", row["test"]]
    status = execute(command, work / "run.log", limit)
    if status is None:
        return "timeout", time.time() - start
    seconds = time.time() - start
    text = (work / "run.log").read_text(errors="replace")
    if row["test"].startswith("tb-"):
        binary = work / "build" / "tb" / "tb_esn_mem"
    elif row["test"].startswith("sensor-"):
        binary = work / "build" / "sensor" / "tb_esn_sensor"
    else:
        binary = work / "build" / "unit" / row["test"][5:] / ("tb_" + row["test"][5:])
    # A test that prints its FAIL line fails, whatever its exit status
    if status == 0 and re.search(r"^FAIL ", text, re.M):
        return "killed", seconds
    if status == 0:
        # A survivor that the table does not waive is tried for equivalence
        if row["status"] == "waived":
            return "survived", seconds
        result = prove(row, source, work, limit).replace("unproved", "survived")
        return result, time.time() - start
    if not binary.exists():
        # A compiler killed from outside, for example for want of memory, says nothing of the row
        if re.search(r"threw signal|signal terminated program|Killed", text):
            return "error", seconds
        return "no-build", seconds
    # A kill is the testbench's own verdict: a FAIL line (mismatch or cycle watchdog) or an
    # assertion message from SystemVerilog source. A crash or a simulator error is not one.
    if re.search(r"^FAIL |^\[.*\] .*FAIL|^%Error: \S+\.sv:\d+:(?!.*converge)", text, re.M):
        return "killed", seconds
    return "error", seconds


def yosys(script, work, name, limit):
    (work / f"{name}.ys").write_text("\n".join(script) + "\n")
    return execute(["yosys", "-q", "-l", str(work / f"{name}.log"), str(work / f"{name}.ys")],
                   work / f"{name}.out", limit)


def internal_name(token):
    # Private names, the $early names and the _N_ names of `rename -enumerate`, and the private
    # names of submodules that flatten made public
    return token[:1] in ("$", "\\") and ("$" in token or bool(ENUMERATED_NAME.search(token)))


def canonical_netlist(text):
    """Rename every internal name of an RTLIL netlist by the structure around it and sort."""
    modules = []
    module = None
    statement = None
    attributes = []
    for line in text.split("\n"):
        tokens = RTLIL_TOKEN.findall(line)
        if not tokens or tokens[0] in ("#", "autoidx") or tokens[0].startswith("#"):
            continue
        head = tokens[0]
        if module is None:
            if head == "module":
                module = {"head": attributes + [tokens], "statements": []}
                attributes = []
            elif head == "attribute":
                attributes.append(tokens)
            else:
                raise ValueError("unexpected RTLIL line: " + line)
            continue
        if statement is not None and statement[0] == "cell":
            if head == "end":
                statement[1][1:] = sorted(statement[1][1:])
                module["statements"].append(statement[1])
                statement = None
            elif head in ("parameter", "connect"):
                statement[1].append(tokens)
            else:
                raise ValueError("unexpected RTLIL line in a cell: " + line)
            continue
        if head == "attribute":
            if tokens[1] not in DROPPED_ATTRIBUTES:
                attributes.append(tokens)
        elif head in ("wire", "memory", "connect"):
            module["statements"].append([tokens] + sorted(attributes))
            attributes = []
        elif head == "cell":
            statement = ("cell", [tokens] + sorted(attributes))
            attributes = []
        elif head == "end":
            modules.append(module)
            module = None
        else:
            raise ValueError("unexpected RTLIL line: " + line)
    if module is not None or statement is not None:
        raise ValueError("truncated RTLIL netlist")
    return "\n".join(canonical_module(module) for module in modules) + "\n"


def canonical_module(module):
    # Each statement becomes a template with its internal names cut out, in order
    templates = []
    references = []
    for lines in module["statements"]:
        cut = []
        names = []
        for number, tokens in enumerate(lines):
            kept = []
            for position, token in enumerate(tokens):
                skip = number == 0 and tokens[0] == "cell" and position == 1
                content = token[1:-1].replace("\\\\", "\\") if token.startswith('"') else token
                if not skip and internal_name(content):
                    kept.append('"\0"' if token.startswith('"') else "\0")
                    names.append(content)
                else:
                    kept.append(token)
            cut.append(" ".join(kept))
        templates.append("\n".join(cut))
        references.append(names)

    # Refine the colours of names and statements until no class splits any more
    template_rank = {template: rank for rank, template in enumerate(sorted(set(templates)))}
    statement_template = [template_rank[template] for template in templates]
    names = sorted({name for names in references for name in names})
    index = {name: number for number, name in enumerate(names)}
    uses = [[] for _ in names]
    refs = []
    for number, names_used in enumerate(references):
        ids = [index[name] for name in names_used]
        refs.append(ids)
        for position, name in enumerate(ids):
            uses[name].append((number, position))
    colour = [0] * len(names)

    def rank(signatures):
        order = {signature: number for number, signature in enumerate(sorted(set(signatures)))}
        return [order[signature] for signature in signatures]

    def refine(colour):
        classes = len(set(colour))
        while True:
            statement_colour = rank([(statement_template[number],
                                      tuple(colour[name] for name in ids))
                                     for number, ids in enumerate(refs)])
            colour = rank([(colour[name], tuple(sorted((statement_colour[number], position)
                                                       for number, position in uses[name])))
                           for name in range(len(names))])
            if len(set(colour)) == classes:
                return colour
            classes = len(set(colour))

    # A tie left after refinement is broken by singling out one member and refining again. Any
    # choice gives a renaming that is one to one, so identical results remain a proof, and
    # for truly interchangeable names every choice gives the same result.
    colour = refine(colour)
    while len(set(colour)) < len(colour):
        members = {}
        for name, value in enumerate(colour):
            members.setdefault(value, []).append(name)
        tied = min(value for value, group in members.items() if len(group) > 1)
        chosen = members[tied][0]
        colour = refine(rank([(value, name == chosen) for name, value in enumerate(colour)]))

    renamed = {name: f"$c{colour[number]}" for number, name in enumerate(names)}
    texts = []
    for template, names_used in zip(templates, references):
        pieces = template.split("\0")
        text = pieces[0]
        for name, piece in zip(names_used, pieces[1:]):
            text += renamed[name] + piece
        texts.append(text)
    head = "\n".join(" ".join(tokens) for tokens in module["head"])
    return head + "\n" + "\n".join(sorted(texts)) + "\nend"


def same_netlists(top, source, work, limit, keep_hierarchy):
    # Internal names are numbered in the order their cells were made, so a fault that adds or
    # removes a cell shifts every later name, and some passes order bits by name. They are
    # numbered again before the folding, and the texts are compared after a canonical renaming
    # that does not depend on that order.
    texts = []
    for name, root in (("gold", ROOT), ("gate", source)):
        tag = ("kept_" if keep_hierarchy else "") + name
        files = " ".join(str(root / path) for path in rtl_sources())
        script = [f"read_slang --top {top}{' --keep-hierarchy' if keep_hierarchy else ''} {files}",
                  f"hierarchy -top {top}", "proc", "rename -enumerate -pattern $early%", "opt -full",
                  "opt_clean -purge"]
        if keep_hierarchy:
            script += ["flatten", "opt_clean -purge"]
        script += ["attrmap -remove src", "attrmap -modattr -remove src", "rename -enumerate",
                   f"write_rtlil {work / tag}.il"]
        status = yosys(script, work, f"netlist_{tag}", limit)
        if status is None:
            return "timeout"
        if status != 0:
            return "failed"
        texts.append((work / f"{tag}.il").read_text())
    if texts[0] == texts[1]:
        return "same"
    try:
        same = canonical_netlist(texts[0]) == canonical_netlist(texts[1])
    except ValueError as error:
        print(f"mutants: {work.name}: {error}", flush=True)
        return "different"
    return "same" if same else "different"


def tool_proof(row, source, work, limit):
    # An eqy or sby configuration in dv/mutants/proofs reads the original sources from {gold}, the
    # mutated copy from {gate} and its own harness files from {proofs}. Only a pass proves.
    for tool in ("eqy", "sby"):
        config = PROOFS / f"{row['id']}.{tool}"
        if not config.exists():
            continue
        if not shutil.which(tool):
            print(f"mutants: {row['id']}: {tool} not found", flush=True)
            return "error"
        text = config.read_text()
        for name, path in (("gold", ROOT), ("gate", source), ("proofs", PROOFS)):
            text = text.replace("{" + name + "}", str(path))
        local = work / config.name
        local.write_text(text)
        status = execute([tool, "-f", "-d", str(work / tool), str(local)], work / f"{tool}.log",
                         limit)
        if status is None:
            return "timeout"
        log = (work / f"{tool}.log").read_text(errors="replace")
        passed = status == 0 and re.search(r"DONE \(PASS|Successfully proved", log)
        return "equivalent" if passed else "unproved"
    return None


def prove(row, source, work, limit):
    result = tool_proof(row, source, work, limit)
    if result:
        return result

    # A row with a harness in dv/mutants/proofs is proved against the contract of the module's
    # callers that the harness assumes, on the original and on the mutated sources
    top = pathlib.Path(row["file"]).stem
    harness = PROOFS / (row["id"] + ".sv")
    if harness.exists():
        for name, root in (("gold", ROOT), ("gate", source)):
            files = " ".join(str(root / path) for path in rtl_sources())
            status = yosys([f"read_slang --top {harness.stem}_contract {files} {harness}",
                            f"prep -top {harness.stem}_contract", "flatten", "chformal -lower",
                            "sat -set-assumes -prove-asserts -verify"], work, f"contract_{name}",
                           limit)
            if status is None:
                return "timeout"
            if status != 0:
                return "error" if name == "gold" else "unproved"
        return "equivalent"

    # The same netlist after elaboration and constant folding is the cheapest proof, and it does
    # not map the RAM models. With the hierarchy kept, each module is folded on its own and the
    # design is flattened after, which folds a constant or an unused signal that crosses a port
    # and costs far less on a whole top. The flat elaboration is the fallback, because keeping
    # the hierarchy is experimental in read_slang.
    for keep_hierarchy in (True, False):
        compared = same_netlists(top, source, work, limit, keep_hierarchy)
        if compared == "timeout":
            return "timeout"
        if compared == "same":
            return "equivalent"
    if compared == "failed":
        return "error"

    # Combinational equivalence of the mutated module with the original, their flops matched by
    # name: every matched net must follow from the matched nets and inputs that feed it. The
    # rest of the design is left out, so a fault that only unreachable states expose fails.
    script = []
    for name, root in (("gold", ROOT), ("gate", source)):
        files = " ".join(str(root / path) for path in rtl_sources())
        script += [f"read_slang --top {top} {files}", f"prep -flatten -top {top}", "memory_map",
                   "async2sync", "opt_clean", f"rename {top} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple",
               "equiv_status -assert"]
    status = yosys(script, work, "proof", limit)
    if status is None:
        return "timeout"
    if status < 0:
        return "error"
    return "equivalent" if status == 0 else "unproved"


class Slots:
    """Job slots shared with make's FIFO jobserver, so rows fill the slots other goals leave.

    The slot make gave this script is one of them. Outside make the pool size alone limits.
    """

    def __init__(self):
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(found.group(1), os.O_RDWR) if found else None
        self.own = threading.Semaphore(1)
        self.gather = threading.Lock()

    def take(self):
        if self.own.acquire(blocking=False):
            return b""
        return os.read(self.fifo, 1) if self.fifo is not None else None

    def take_many(self, count):
        # One row at a time gathers several slots. Two rows each holding part of what they
        # need could otherwise wait on each other for good.
        if count == 1:
            return [self.take()]
        with self.gather:
            return [self.take() for _ in range(count)]

    def give(self, token):
        if token == b"":
            self.own.release()
        elif token:
            os.write(self.fifo, token)


def own_proof(row):
    return any((PROOFS / f"{row['id']}.{kind}").exists() for kind in ("eqy", "sby", "sv"))


def whole_top(row):
    # A row that builds a top-level testbench, or proves by comparing the netlists of a top
    if not row["test"].startswith(("tb-", "sensor-")):
        return False
    return row["status"] != "equivalent" or not own_proof(row)


def schedule(rows):
    # The whole-top rows first, because they are the longest, and of those the esn_sensor
    # builds, which are larger and whose smoke test runs longer. Then the rows with a proof
    # configuration of their own, then the rest in table order.
    def rank(row):
        if whole_top(row):
            return (0, not row["test"].startswith("sensor-"))
        return (1 if own_proof(row) else 2, False)
    return sorted(rows, key=rank)


RESULT_GROUPS = [
    ("killed", "killed"),
    ("proved equivalent", "equivalent"),
    ("waived survivors", "waived"),
    ("survivors", "survived"),
]
OTHER_RESULTS = ["timeout", "error", "no-build", "line-gone", "unproved"]


def summary(results):
    # results: (row, result) for every row run
    counts = {key: 0 for _, key in RESULT_GROUPS}
    other = {}
    for row, result in results:
        if result == "survived" and row["status"] == "waived":
            counts["waived"] += 1
        elif result in counts:
            counts[result] += 1
        else:
            other[result] = other.get(result, 0) + 1
    lines = [f"{label:<18} {counts[key]:4d}" for label, key in RESULT_GROUPS]
    names = OTHER_RESULTS + sorted(set(other) - set(OTHER_RESULTS))
    detail = ", ".join(f"{name} {other.get(name, 0)}" for name in names)
    lines.append(f"{'other results':<18} {sum(other.values()):4d}  ({detail})")
    lines.append(f"{'rows run':<18} {len(results):4d}")
    # A survivor passes only when the table waives it
    passed = counts["killed"] + counts["equivalent"] + counts["waived"]
    return lines, passed


def run(args):
    table = read_table()
    waived = [row["id"] for row in table if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived ({', '.join(waived)}), "
              f"at most {MAX_WAIVED} may be")
        return 1
    rows = table
    if args.only:
        only = set(args.only.split(","))
        unknown = only - {row["id"] for row in table}
        if unknown:
            print(f"mutants: no such row: {', '.join(sorted(unknown))}")
            return 1
        rows = [row for row in rows if row["id"] in only]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    slots = Slots()
    top_jobs = max(1, min(args.top_jobs, args.jobs))

    # Each worker takes the first waiting row it may start. A whole-top row waits while
    # TOP_BUILDS of them run, because each build peaks at about 2 GB, and the workers run
    # other rows meanwhile.
    waiting = schedule(rows)
    tops_running = 0
    turn = threading.Condition()
    results = []

    def next_row():
        nonlocal tops_running
        with turn:
            while waiting:
                for index, row in enumerate(waiting):
                    if not whole_top(row) or tops_running < max(1, args.top_builds):
                        tops_running += whole_top(row)
                        return waiting.pop(index)
                turn.wait()
            return None

    def work():
        nonlocal tops_running
        while True:
            row = next_row()
            if row is None:
                return
            top = whole_top(row)
            tokens = slots.take_many(top_jobs if top else 1)
            try:
                result, seconds = run_one(row, build, args.timeout,
                                          top_jobs if top else args.row_jobs)
            except Exception as error:
                print(f"mutants: {row['id']}: {error!r}", flush=True)
                result, seconds = "error", 0
            finally:
                for token in tokens:
                    slots.give(token)
            # A settled row's copy and build go at once, because the whole table's builds
            # would take about 25 GB of disk
            log = build / row["id"] / "run.log"
            tail = []
            if result in ("killed", "equivalent"):
                for part in ("src", "build"):
                    shutil.rmtree(build / row["id"] / part, ignore_errors=True)
            elif result != "survived" and log.exists():
                tail = log.read_text(errors="replace").strip().split("\n")[-4:]
            with turn:
                tops_running -= top
                turn.notify_all()
                results.append((row, result))
                print(f"{row['id']} {row['test']:<18} {result:<9} {seconds:5.0f} s  "
                      f"{row['file']}: {row['new']}", flush=True)
                for line in tail:
                    print(f"  | {line}", flush=True)

    workers = [threading.Thread(target=work) for _ in range(max(1, args.jobs))]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()

    lines, passed = summary(results)
    failed = len(rows) - passed
    for line in lines:
        print("mutants: " + line)
    missing = sorted({row["id"] for row in rows} - {row["id"] for row, _ in results})
    if missing:
        print(f"mutants: not run: {', '.join(missing)}")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="add rows until each kind has PER_KIND live rows")
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--per-kind", type=int, default=15)
    drawing.add_argument("--per-unit", type=int, default=0,
                         help="instead, add rows until every unit has PER_UNIT live rows")
    running = commands.add_parser("run", help="apply each row to a copy and run its test")
    running.add_argument("--build", required=True)
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=2400)
    running.add_argument("--row-jobs", type=int, default=1,
                         help="compile jobs of each row's own build")
    running.add_argument("--top-jobs", type=int, default=2,
                         help="compile jobs, and job slots, of each whole-top row")
    running.add_argument("--top-builds", type=int, default=3,
                         help="whole-top rows that may run at once")
    running.add_argument("--only", help="comma-separated row ids")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
