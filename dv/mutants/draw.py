#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults into mutants.tsv
# =============================================================================

import random
import re
import subprocess
import sys
from pathlib import Path

SEED = "jember-mutants-1"
CONTROL_COUNT = 15
DATAPATH_COUNT = 15

# Later draws over the lines that a change adds
ADDED_SEED = "jember-mutants-added"

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
TESTS = ROOT / "dv/unit/tests.txt"

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|import|"
    r"package|endpackage|module|endmodule|function|endfunction|input|output|inout|struct|"
    r"enum|union|`|for\s*\(|always|end\b|else\s*begin|begin|endcase|default\s*:\s*$)"
)
TYPED_NAME = re.compile(r"^\s*\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,]?\s*$")
PARAMETER_PORT = re.compile(r"^\s*\.?[A-Z][A-Z0-9_]*\s*[(=]")
ASSIGNMENT = re.compile(
    r"^\s*(assign\s+)?[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*\s*(<=|=)(?!=)"
)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\s*\(")
PORT = re.compile(r"^\s*\.(\w+)\s*\(")
CONTROL_WORDS = set(
    "valid ready en enable state count counter pointer ptr busy full empty pending lock locked "
    "grant request req ack credit head tail level fire push pop alloc free stall hit miss done "
    "start last first select sel wait hold flush clear error drop retire issue barrier irq we "
    "re timer budget token advance take room bypass owed active idle kill abort commit phase "
    "pick choose refuse accept admit issued running searching sent flight inflight".split()
)
RESET = re.compile(r"^\s*if\s*\(\s*!\s*rst_n\w*\s*\)")

# The RAM wrappers' macro branch and macro choice are built only by synthesis,
# because simulation elaborates their flop model.
SYNTHESIS_ONLY = r"begin\s*:\s*g_macro\b|function\b.*\bbest_macro\b"
TERM = r"(!|~)?([A-Za-z_][\w]*(\.\w+|\[[^\[\]]*\])*|\([^()]*\))"

# =============================================================================
# Fault operators
# =============================================================================


def swap(pattern, table):
    def apply(text):
        return [
            (m.start(), m.end(), table[m.group(0)]) for m in re.finditer(pattern, text)
        ]

    return apply


def invert(text):
    match = CONDITION.match(text)
    if match and match.group(3) == "if":
        depth = 0
        for index in range(match.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                inner = text[match.end() : index]
                return [(match.end(), index, f"!({inner})")]
        return []
    return [(m.start(), m.end(), "") for m in re.finditer(r"[!~](?![=^&|])", text)]


def drop_term(text):
    pattern = r"\s*(&&|\|\||(?<![&|])[&|](?![&|=])|(?<![+])\+(?![+:])|\^)\s*" + TERM
    found = []
    for m in re.finditer(pattern, text):
        after = text[m.end() :].lstrip()
        if after[:1] in ("", ")", ";", ",", "}", "?") or after[:2] in ("&&", "||"):
            found.append((m.start(), m.end(), ""))
    return found


def off_by_one(text):
    found = []
    for m in re.finditer(r"(?<![\w'.$])(\d+'[sS]?[dDhH])?([0-9A-Fa-f_]+)(?![\w'])", text):
        size, digits = m.group(1), m.group(2).replace("_", "")
        if not size and not digits.isdigit():
            continue
        base = 16 if size and size[-1] in "hH" else 10
        value = int(digits, base) + 1
        if size and value >= 1 << int(re.match(r"\d+", size).group(0)):
            value -= 2
        new = format(value, "X" if base == 16 else "d")
        found.append((m.start(), m.end(), (size or "") + new))
    return found


OPERATORS = {
    "eq": swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "relation": swap(
        r"(?<![<>=!-])(<=|>=)(?!=)|(?<![<>-])<(?![<=])|(?<![<>=-])>(?![>=])",
        {"<": "<=", ">": ">=", "<=": "<", ">=": ">"},
    ),
    "arith": swap(r"(?<=[\w)\]}'\s])(?<![+-])[+-](?![+\-:=>])", {"+": "-", "-": "+"}),
    "logic": swap(r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "bitwise": swap(r"(?<![&|~])[&|](?![&|=])", {"&": "|", "|": "&"}),
    "invert": invert,
    "constant": swap(
        r"1'b[01]|(?<![\w)])'[01](?![\w(])",
        {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"},
    ),
    "drop": drop_term,
    "off_by_one": off_by_one,
}

# =============================================================================
# Candidate lines
# =============================================================================


def region(code):
    """Span of a line that a fault may touch, and whether it is control."""
    condition = CONDITION.match(code)
    assignment = ASSIGNMENT.match(code)
    port = PORT.match(code)
    if condition:
        start, name = condition.start(3), ""
    elif assignment:
        start, name = assignment.end(), code[: assignment.end()]
    elif port:
        start, name = port.end(), port.group(1)
    elif re.match(r"^\s*return\b", code):
        start, name = code.index("return") + 6, ""
    else:
        return None, None
    tested = re.search(r"\?.*:|&&|\|\||[=!]=|(?<![<>])[<>]=?(?![<>])|!(?!=)", code[start:])
    words = re.split(r"[^a-z0-9]+", re.sub(r"\[[^\]]*\]|^\s*assign\s+", "", name.lower()))
    if condition or tested or CONTROL_WORDS & set(words):
        return start, "control"
    return start, "datapath"


def simulated(lines):
    """Lines that simulation elaborates: no assertions and no synthesis-only code."""
    keep = [True] * len(lines)
    stack = []
    closing = None
    for index, line in enumerate(lines):
        directive = re.match(r"\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", line)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(name == "SYNTHESIS")
            elif word == "else" and stack:
                stack[-1] = not stack[-1] if stack[-1] is not None else None
            elif word == "endif" and stack:
                stack.pop()
            keep[index] = False
            continue
        if closing is None and re.search(SYNTHESIS_ONLY, line):
            indent = len(line) - len(line.lstrip())
            closing = re.compile(rf"^ {{{indent}}}end")
        elif closing is not None and closing.match(line):
            closing = None
            keep[index] = False
        keep[index] = keep[index] and closing is None and not any(stack)
    return keep


def candidates(path):
    lines = path.read_text().splitlines()
    keep = simulated(lines)
    in_header = False
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0].rstrip()
        if re.match(r"\s*module\b", code):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;\s*$", code)
            continue
        if not keep[number - 1] or not code.strip() or re.search(r'[\t$"]', line):
            continue
        if DECLARATION.match(code) or TYPED_NAME.match(code) or PARAMETER_PORT.match(code):
            continue
        if re.search(r"begin\s*:\s*g_", code) or RESET.match(code):
            continue
        start, kind = region(code)
        if start is None:
            continue
        faults = {}
        for name, operator in OPERATORS.items():
            hits = [(a + start, b + start, new) for a, b, new in operator(code[start:])]
            if hits:
                faults[name] = hits
        if faults:
            yield number, line, kind, faults


def share(weights, total, floor=1):
    """Shares of total in proportion to weights, each at least floor."""
    quota = {key: total * weight / sum(weights.values()) for key, weight in weights.items()}
    result = {key: max(floor, int(value)) for key, value in quota.items()}
    while sum(result.values()) < total:
        key = max(quota, key=lambda k: quota[k] - result[k])
        result[key] += 1
    while sum(result.values()) > total:
        key = min((k for k in result if result[k] > floor), key=lambda k: quota[k] - result[k])
        result[key] -= 1
    return result


def shuf(items, count, seed):
    script = f'shuf -n {count} --random-source=<(yes "{seed}")'
    done = subprocess.run(
        ["bash", "-c", script], input="\n".join(items) + "\n", capture_output=True, text=True
    )
    if done.returncode != 0:
        sys.exit(f"draw: shuf failed: {done.stderr}")
    return done.stdout.split()


def unit_test(unit, listed):
    """Own unit test if listed, else the listed test that builds this unit."""
    if unit in listed:
        return f"tb_{unit}"
    for test in listed:
        tb_list = ROOT / f"dv/unit/{test}/tb.f"
        if tb_list.exists() and f"rtl/{unit}/{unit}.f" in tb_list.read_text():
            return f"tb_{test}"
    return f"tb_{unit}"


# =============================================================================
# Draw
# =============================================================================


def listed_tests():
    return [t for t in re.sub(r"#.*", "", TESTS.read_text()).split()]


def candidate_pool(accept=lambda key: True):
    """Candidate lines by unit and class, each as file:line -> (line, faults)."""
    pool = {}
    for unit_dir in sorted(p for p in (ROOT / "rtl").iterdir() if p.is_dir()):
        for path in sorted(unit_dir.glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            for number, line, kind, faults in candidates(path):
                key = f"{path.relative_to(ROOT)}:{number}"
                if accept(key):
                    pool.setdefault(unit_dir.name, {}).setdefault(kind, {})[key] = (line, faults)
    return pool


def by_place(key):
    return (key.split(":")[0], int(key.split(":")[1]))


def draw_all():
    if TABLE.exists():
        sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists; the draw is made once")
    listed = listed_tests()
    pool = candidate_pool()

    sizes = {unit: sum(len(v) for v in kinds.values()) for unit, kinds in pool.items()}
    units = share(sizes, CONTROL_COUNT + DATAPATH_COUNT)
    fraction = {u: len(pool[u].get("control", {})) / sizes[u] for u in pool}
    control = share({u: units[u] * fraction[u] + 1e-9 for u in pool}, CONTROL_COUNT, floor=0)
    for unit in pool:
        control[unit] = min(control[unit], units[unit], len(pool[unit].get("control", {})))
    while sum(control.values()) < CONTROL_COUNT:
        unit = max(
            (u for u in pool if control[u] < min(units[u], len(pool[u].get("control", {})))),
            key=lambda u: units[u] * fraction[u] - control[u],
        )
        control[unit] += 1

    choice = random.Random(SEED)
    rows = []
    for unit in sorted(pool):
        counts = {"control": control[unit], "datapath": units[unit] - control[unit]}
        for kind, count in counts.items():
            lines = pool[unit].get(kind, {})
            for key in sorted(shuf(list(lines), count, f"{SEED} {unit} {kind}"), key=by_place):
                line, faults = lines[key]
                operator = choice.choice(sorted(faults))
                start, end, new = choice.choice(faults[operator])
                path, number = key.split(":")
                rows.append([path, number, line, line[:start] + new + line[end:], kind,
                             operator, unit_test(unit, listed)])

    with TABLE.open("w") as table:
        table.write(
            "# Deliberate test bugs: each row is applied to a copy of rtl/ only, never to the\n"
            f"# design. Drawn by dv/mutants/draw.py with shuf, seed \"{SEED}\".\n"
        )
        table.write("id\tfile\tline\told\tnew\tclass\toperator\ttest\n")
        for index, row in enumerate(rows, 1):
            table.write("\t".join([f"m{index:02d}"] + row) + "\n")

    for unit in sorted(pool):
        print(f"{unit:10s} candidates {sizes[unit]:5d}  drawn {units[unit]:2d}"
              f"  control {control[unit]:2d}")


# =============================================================================
# Later draws over added lines
# =============================================================================


def git(*args):
    done = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    if done.returncode != 0:
        sys.exit(f"draw: git {' '.join(args)} failed: {done.stderr.strip()}")
    return done.stdout


def added_lines(base):
    """file:line of every line of rtl/ that HEAD adds to base."""
    added = set()
    path = None
    for text in git("diff", "-U0", "--no-color", "--no-ext-diff", base, "HEAD", "--", "rtl/").splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[6:]
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text)
        if hunk and path:
            first, count = int(hunk.group(1)), int(hunk.group(3) or "1")
            added.update(f"{path}:{number}" for number in range(first, first + count))
    return added


def table_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if re.match(r"^m\d+$", fields[0]):
            if len(fields) != 8:
                sys.exit(f"draw: row {fields[0]} has {len(fields)} fields, not 8")
            rows.append(fields)
    return rows


def draw_added(base, count):
    """Append count rows over the lines added since base, half of them control."""
    if not TABLE.exists():
        sys.exit(f"draw: {TABLE.relative_to(ROOT)} missing; make the first draw")
    if git("status", "--porcelain", "--", "rtl/", str(TABLE.relative_to(ROOT))).strip():
        sys.exit("draw: rtl/ or the table differs from HEAD; commit first")
    commit = git("rev-parse", "--verify", f"{base}^{{commit}}").strip()
    marker = f"# Rows drawn by dv/mutants/draw.py --added {commit[:7]} "
    if marker in TABLE.read_text():
        sys.exit(f"draw: the lines added since {commit[:7]} are drawn already")

    rows = table_rows()
    taken = {f"{row[1]}:{row[2]}" for row in rows}
    added = added_lines(commit)
    pool = candidate_pool(lambda key: key in added and key not in taken)

    counts = {"control": count // 2, "datapath": count - count // 2}
    drawn = {}
    for kind, number in counts.items():
        lines = {k: v for unit in pool.values() for k, v in unit.get(kind, {}).items()}
        if len(lines) < number:
            sys.exit(f"draw: {len(lines)} added {kind} lines, {number} wanted")
        drawn[kind] = sorted(shuf(sorted(lines, key=by_place), number,
                                  f"{ADDED_SEED} {commit} {kind}"), key=by_place)
        drawn[kind] = [(key, lines[key]) for key in drawn[kind]]

    listed = listed_tests()
    choice = random.Random(f"{ADDED_SEED} {commit}")
    first = max(int(row[0][1:]) for row in rows) + 1
    new_rows = []
    for kind in counts:
        for key, (line, faults) in drawn[kind]:
            operator = choice.choice(sorted(faults))
            start, end, new = choice.choice(faults[operator])
            path, number = key.split(":")
            unit = Path(path).parts[1]
            new_rows.append([f"m{first + len(new_rows):02d}", path, number, line,
                             line[:start] + new + line[end:], kind, operator,
                             unit_test(unit, listed)])

    text = TABLE.read_text()
    if not text.endswith("\n"):
        text += "\n"
    text += (f"{marker}{count}, seed \"{ADDED_SEED}\", over the lines\n"
             f"# of rtl/ added since that commit: {new_rows[0][0]} to {new_rows[-1][0]}.\n")
    text += "".join("\t".join(row) + "\n" for row in new_rows)
    TABLE.write_text(text)

    for unit in sorted(pool):
        sizes = {kind: len(pool[unit].get(kind, {})) for kind in counts}
        print(f"{unit:10s} added candidates  control {sizes['control']:4d}"
              f"  datapath {sizes['datapath']:4d}")
    for row in new_rows:
        print(f"{row[0]} {row[1]}:{row[2]} {row[5]} {row[6]} {row[7]}")


def main():
    if len(sys.argv) == 1:
        draw_all()
    elif len(sys.argv) == 4 and sys.argv[1] == "--added" and sys.argv[3].isdigit():
        draw_added(sys.argv[2], int(sys.argv[3]))
    else:
        sys.exit("usage: draw.py [--added BASE COUNT]")


if __name__ == "__main__":
    main()
