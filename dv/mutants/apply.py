#!/usr/bin/env python3
# =============================================================================
# apply.py : find a mutant row's line and write the mutated copy
# =============================================================================

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def row(ident):
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == ident:
            if len(fields) != 8:
                sys.exit(f"apply: row {ident} has {len(fields)} fields, not 8")
            return fields
    sys.exit(f"apply: no row {ident} in {TABLE.relative_to(ROOT)}")


def matches(path, old):
    lines = path.read_text().splitlines(keepends=True)
    return [n for n, text in enumerate(lines, 1) if text.rstrip("\r\n").strip() == old.strip()]


def drawn_lines(ident, file):
    """The file's lines as the row was drawn from, or None without history."""
    def git(*args):
        done = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
        return done.stdout if done.returncode == 0 else None

    # Oldest commit that adds or changes the row, which is the one that added it
    commits = git("log", "--format=%H", "-G", f"^{ident}\t", "--", str(TABLE.relative_to(ROOT)))
    if not commits or not commits.split():
        return None
    text = git("show", f"{commits.split()[-1]}:{file}")
    return text.splitlines() if text is not None else None


def closest(candidates, ident, file, number, old):
    """The one candidate whose neighbouring lines match the drawn file best."""
    drawn = drawn_lines(ident, file)
    if drawn is None or not (0 < number <= len(drawn)) or drawn[number - 1] != old:
        return None
    scores = []
    for path, line in candidates:
        lines = path.read_text().splitlines()
        score = 0
        for offset in (-3, -2, -1, 1, 2, 3):
            before, now = number - 1 + offset, line - 1 + offset
            if 0 <= before < len(drawn) and 0 <= now < len(lines):
                score += drawn[before].strip() == lines[now].strip()
        scores.append(score)
    best = max(scores)
    if best == 0 or scores.count(best) != 1:
        return None
    return candidates[scores.index(best)]


def locate(ident, file, number, old):
    """Where the old text is now, as (path, line), or the reason it is not."""
    path = ROOT / file
    if path.is_file():
        lines = path.read_text().splitlines()
        if 0 < number <= len(lines) and lines[number - 1] == old:
            return path, number, None
        found = matches(path, old)
        if len(found) == 1:
            return path, found[0], None
        if len(found) > 1:
            pick = closest([(path, line) for line in found], ident, file, number, old)
            if pick:
                return pick[0], pick[1], None
            return None, None, f"ambiguous: old text on {len(found)} lines of {file}"

    # The file may have been split or renamed within its folder
    folder = path.parent
    found = []
    if folder.is_dir():
        for other in sorted(folder.glob("*.sv")):
            found += [(other, n) for n in matches(other, old)]
    if len(found) == 1:
        return found[0][0], found[0][1], None
    if len(found) > 1:
        pick = closest(found, ident, file, number, old)
        if pick:
            return pick[0], pick[1], None
        places = ", ".join(f"{p.relative_to(ROOT)}:{n}" for p, n in found)
        return None, None, f"ambiguous: old text at {places}"
    return None, None, f"gone: old text is nowhere in {folder.relative_to(ROOT)}"


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: apply.py ID [COPY_ROOT]")
    ident, file, number, old, new = row(sys.argv[1])[:5]
    path, line, reason = locate(ident, file, int(number), old)
    if reason:
        print(reason)
        sys.exit(2 if reason.startswith("gone") else 3)

    relative = path.relative_to(ROOT)
    if len(sys.argv) == 3:
        target = Path(sys.argv[2]) / relative
        lines = target.read_text().splitlines(keepends=True)
        text = lines[line - 1]
        # Keep the line's present indentation if it has moved
        indent = text[: len(text) - len(text.lstrip())]
        ending = text[len(text.rstrip("\r\n")) :]
        lines[line - 1] = indent + new.strip() + ending
        target.write_text("".join(lines))
    print(f"{relative}:{line}")


if __name__ == "__main__":
    main()
