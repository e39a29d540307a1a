#!/usr/bin/env python3

import argparse
import atexit
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "dv/mutants/random_source.bin"
EXCLUDED = {"rtl/tu_pkg.sv", "rtl/tu_tm.sv"}
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "result", "note"]

# UNIT TESTS
TESTS = [
    (r"rtl/tu_(ram_|fifo|rst_sync)", "test-ram"),
    (r"rtl/tu_qm", "test-qm"),
    (r"rtl/tu_class_", "test-class"),
    (r"rtl/tu_node_", "test-node"),
    (r"rtl/tu_cfg", "test-cfg"),
    (r"rtl/tu_port", "test-port"),
    (r"rtl/tu_shaper", "test-shaper"),
    (r"rtl/tu_admit", "test-admit"),
    (r"rtl/tu_meter", "test-admit"),
    (r"rtl/tu_stats", "test-stats"),
    (r"rtl/tu_init_sweep", "test-qm"),
    (r"rtl/tu_tick", "test-admit"),
]

# CONTROL NAMES
CONTROL_WORDS = {
    "valid", "ready", "enable", "en", "busy", "done", "hold", "kill", "squash", "stall",
    "pending", "grant", "ack", "full", "empty", "error", "bad", "init", "phase", "running",
    "flag", "strict", "pause", "paused", "park", "parked", "listed", "live", "apply",
    "command", "take", "ok", "overflow", "match", "hit", "hazard", "drain", "idle", "write",
    "we", "push", "pop", "pick", "set", "release", "clear", "start", "wait", "select", "stale",
    "member", "active", "first", "last", "fire", "state", "next_state", "go",
}

LHS = r"(?:\{[^}]*\}|[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*)"
ASSIGNMENT = re.compile(r"^(?:\w+\s*:\s*)?(?:assign\s+)?(" + LHS + r")\s*(<=|=)\s*(.*)$")
RESET = re.compile(r"^if \(!rst_n\w*\)")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
SKIPPED_STARTS = re.compile(
    r"^(?:logic|bit|int|localparam|parameter|typedef|input|output|inout|for\b|genvar|function|"
    r"endfunction|return|module|endmodule|import|begin|end\b|endcase|case\b|unique|default\s*:|"
    r"\.\w+\s*\(|\$|always|initial|generate|endgenerate|\w+\s*:\s*(?:assert|assume|cover)|"
    r"/\*|\*)"
)
DECLARATION = re.compile(r"^[A-Za-z_]\w*(?:::\w+)?(?:\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(?:[;,=]|$)")


# OPERATORS
# Each entry: name, pattern, replacement. The first match outside brackets is changed.
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r" < ", " <= "),
    ("le_to_lt", r" <= ", " < "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("drop_negation", r"!(?=[A-Za-z_(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("constant_plus_one", r"(?<![\w'.])(\d+)'d(\d+)\b|(?<![\w'.$])(\d+)\b(?!')", None),
    ("invert_condition", None, None),
    ("swap_mux_arms", None, None),
]


# Selects and cast widths are left alone, so that a fault never changes a width.
def masked(text):
    hidden = [False] * len(text)
    depth = 0
    for position, character in enumerate(text):
        if character == "[":
            depth += 1
        hidden[position] = depth != 0
        if character == "]":
            depth -= 1
    for match in re.finditer(r"\([^()]*\)'", text):
        for position in range(match.start(), match.end()):
            hidden[position] = True
    return hidden


def condition_end(code):
    depth = 0
    for position in range(code.index("("), len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            return position + 1
    return len(code)


def bump_constant(match):
    if match.group(1) is not None:
        return f"{match.group(1)}'d{int(match.group(2)) + 1}"
    return str(int(match.group(3)) + 1)


def invert_condition(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$", code)
    if not match:
        return None
    depth = 0
    for character in match.group(2):
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth < 0:
            return None
    if depth != 0:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def swap_mux_arms(code, start):
    region = code[start:]
    if region.count("?") != 1 or region.count(":") != 1 or "[" in region:
        return None
    match = re.search(r"\?\s*(.+?)\s*:\s*(.+?)(\s*;)?$", region)
    if not match or match.group(1) == match.group(2):
        return None
    arms = f"? {match.group(2)} : {match.group(1)}{match.group(3) or ''}"
    return code[: start + match.start()] + arms


def mutate(code, start, operator):
    name, pattern, replacement = operator
    condition = CONDITION.match(code)
    if name == "invert_condition":
        return invert_condition(code) if condition else None
    if name == "swap_mux_arms":
        return None if condition else swap_mux_arms(code, start)
    end = condition_end(code) if condition else len(code)
    hidden = masked(code)
    for match in re.finditer(pattern, code[start:end]):
        position = start + match.start()
        if hidden[position]:
            continue
        text = bump_constant(match) if replacement is None else replacement
        mutated = code[:position] + text + code[start + match.end() :]
        if mutated != code:
            return mutated
    return None


# CANDIDATE LINES
def control_name(lhs):
    base = re.sub(r"\[[^\]]*\]", "", lhs).lower()
    words = set(re.split(r"[^a-z0-9]+", base))
    return bool(words & CONTROL_WORDS)


def committed_text(relative):
    return subprocess.run(["git", "-C", str(ROOT), "show", f"HEAD:{relative}"],
                          capture_output=True, text=True, check=True).stdout


def candidates(relative):
    in_assertions = False
    in_ports = False
    in_braces = False
    in_constant_function = False
    statement_kind = None
    for number, raw in enumerate(committed_text(relative).splitlines(), start=1):
        code = raw.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        if stripped.startswith("module "):
            in_ports = True
        if in_ports:
            if stripped.startswith(");"):
                in_ports = False
            continue
        # Enum, struct and literal bodies, and functions that only size the RAM tiling
        if in_braces:
            in_braces = not stripped.startswith("}")
            continue
        if stripped.endswith("{"):
            in_braces = True
            continue
        if re.match(r"^function automatic int unsigned", stripped):
            in_constant_function = True
        if in_constant_function:
            in_constant_function = not stripped.startswith("endfunction")
            continue

        if (not stripped or stripped.startswith("`") or SKIPPED_STARTS.match(stripped)
                or RESET.match(stripped)):
            statement_kind = None
            continue
        indent = len(code) - len(code.lstrip())
        start = 0
        assignment = ASSIGNMENT.match(stripped)
        if CONDITION.match(stripped):
            kind = "control"
        elif assignment:
            start = assignment.start(3)
            control = control_name(assignment.group(1)) or re.search(
                r" (?:&&|\|\||==|!=|<|>|<=|>=) |!|^1'b[01];$", assignment.group(3))
            kind = "control" if control else "datapath"
        elif DECLARATION.match(stripped):
            statement_kind = None
            continue
        elif statement_kind and re.match(r"^(?:&&|\|\||\?|:|&|\||\+|-|\^|\()", stripped):
            kind = statement_kind
        else:
            statement_kind = None
            continue
        statement_kind = None if stripped.endswith(";") or stripped.endswith("begin") else kind
        faults = [op for op in OPERATORS if mutate(stripped, start, op) is not None]
        if faults:
            yield {"file": relative, "line": number, "kind": kind, "code": stripped,
                   "indent": indent, "start": start, "faults": faults}


def test_for(relative):
    for pattern, test in TESTS:
        if re.match(pattern, relative):
            return test
    sys.exit(f"no test for {relative}")


random_source = RANDOM_SOURCE


# A named seed stands for the SHA-256 counter stream of its name, so that a draw can
# be repeated from the name alone.
def seed_source(name):
    stream = tempfile.NamedTemporaryFile(prefix="draw-", delete=False)
    for block in range(1 << 15):
        stream.write(hashlib.sha256(f"{name}:{block}".encode()).digest())
    stream.close()
    atexit.register(pathlib.Path(stream.name).unlink)
    return pathlib.Path(stream.name)


def shuffled(items):
    text = "".join(f"{item}\n" for item in items)
    result = subprocess.run(["shuf", f"--random-source={random_source}"], input=text,
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def pick_numbers(count):
    result = subprocess.run(["shuf", "-r", "-n", str(count), "-i", "0-65535",
                             f"--random-source={random_source}"],
                            capture_output=True, text=True, check=True)
    return [int(value) for value in result.stdout.split()]


# TABLE
def read_table():
    header = []
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or line.startswith("id\t"):
                header.append(line)
            elif line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


# ROWS OF CHANGED FILES
def committed_codes(relative):
    try:
        text = committed_text(relative)
    except subprocess.CalledProcessError:
        return None
    return [raw.split("//", 1)[0].strip() for raw in text.splitlines()]


# A row whose old text is no longer the code of any line of its file leaves the
# table. A row whose line moved is given the nearest line with that code.
def prune(rows):
    kept = []
    for row in rows:
        codes = committed_codes(row["file"])
        found = [n for n, code in enumerate(codes or [], start=1) if code == row["old"]]
        if not found:
            print(f"draw: {row['id']} leaves the table, its line in {row['file']} is gone")
            continue
        line = min(found, key=lambda n: abs(n - int(row["line"])))
        if line != int(row["line"]):
            print(f"draw: {row['id']} moved from line {row['line']} to {line} of {row['file']}")
            row["line"] = str(line)
        kept.append(row)
    return kept


def changed_files(revision):
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "--name-only", "--diff-filter=AMR",
                             revision, "HEAD", "--", "rtl/"],
                            capture_output=True, text=True, check=True)
    return set(result.stdout.split())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--files", default=r"rtl/tu_\w+\.sv",
                        help="pattern of the files to draw from, so a new unit adds rows of its own")
    parser.add_argument("--since", metavar="REVISION",
                        help="drop the rows whose line is gone, then give the files added or "
                        "changed since REVISION their share of --total rows")
    parser.add_argument("--total", type=int, default=30,
                        help="rows shared out over all candidate lines by --since")
    parser.add_argument("--seed", metavar="NAME",
                        help="draw from the stream of this name instead of random_source.bin")
    arguments = parser.parse_args()
    global random_source
    if arguments.seed:
        random_source = seed_source(arguments.seed)

    header, rows = read_table()
    if not header:
        header = [
            "# Deliberate test bugs. Each row is applied only to a copy of the tree under "
            "build/mutants/<id>/ and never to rtl/.",
            "# Rows are drawn by draw.py and only appended. A row leaves only if it does not "
            "build or its line is gone.",
            "\t".join(COLUMNS),
        ]
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    if arguments.since:
        rows = prune(rows)
    used = {(row["file"], row["old"]) for row in rows}

    # Lines come from the last commit, so that work in progress never enters the table.
    listing = subprocess.run(["git", "-C", str(ROOT), "ls-tree", "--name-only", "HEAD", "rtl/"],
                             capture_output=True, text=True, check=True).stdout.split()
    sources = sorted(path for path in listing
                     if re.fullmatch(r"rtl/tu_\w+\.sv", path) and path not in EXCLUDED
                     and re.fullmatch(arguments.files, path))
    pool = {}
    for source in sources:
        for candidate in candidates(source):
            pool[f"{candidate['file']}:{candidate['line']}"] = candidate

    wanted = {"control": arguments.control, "datapath": arguments.datapath}
    quota = None
    if arguments.since:
        # Each file added or changed since the revision gets its share of the total by its
        # candidate lines, and its own live rows count toward that share.
        changed = changed_files(arguments.since)
        quota = {}
        for source in sorted(changed):
            lines = sum(1 for candidate in pool.values() if candidate["file"] == source)
            share = round(arguments.total * lines / len(pool)) if pool else 0
            live = sum(1 for row in rows if row["file"] == source)
            if lines:
                print(f"draw: {source} changed since {arguments.since}, {lines} of {len(pool)} "
                      f"candidate lines, share {share}, {live} live rows")
            if share > live:
                quota[source] = share - live
        pool = {key: candidate for key, candidate in pool.items() if candidate["file"] in quota}
        missing = sum(quota.values())
        wanted = {"control": (missing + 1) // 2, "datapath": missing // 2}

    # A file whose quota is left after the split by kind takes lines of either kind.
    drawn = []
    passes = ("control", "datapath") + (("either",) if quota is not None else ())
    for kind in passes:
        keys = [key for key, candidate in pool.items() if kind in ("either", candidate["kind"])]
        for key in shuffled(keys):
            if kind != "either" and wanted[kind] == 0:
                break
            candidate = pool[key]
            if (candidate["file"], candidate["code"]) in used:
                continue
            if quota is not None:
                if quota[candidate["file"]] == 0:
                    continue
                quota[candidate["file"]] -= 1
                if kind == "either":
                    wanted[max(wanted, key=wanted.get)] -= 1
            used.add((candidate["file"], candidate["code"]))
            drawn.append(candidate)
            if kind != "either":
                wanted[kind] -= 1
    if any(wanted.values()):
        sys.exit(f"too few candidate lines: {wanted}")

    for candidate, number in zip(drawn, pick_numbers(len(drawn))):
        operator = candidate["faults"][number % len(candidate["faults"])]
        rows.append({
            "id": f"m{next_id:02d}",
            "file": candidate["file"],
            "line": str(candidate["line"]),
            "kind": candidate["kind"],
            "operator": operator[0],
            "old": candidate["code"],
            "new": mutate(candidate["code"], candidate["start"], operator),
            "test": test_for(candidate["file"]),
            "result": "",
            "note": "",
        })
        next_id += 1

    lines = header + ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw: {len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
