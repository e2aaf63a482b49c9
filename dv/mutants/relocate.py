#!/usr/bin/env python3
"""Moves each row of the mutation table to where its line now stands.

A row's line is followed from the table's own newest commit, whose line
numbers held against the RTL of that commit, or else from the newest commit
of its file in which the row's line number still holds the row's old text,
through diff to the working tree: a line that diff keeps unchanged moves with its neighbours, and a line
that was edited or deleted is gone, unless its text stands exactly once in
both versions (a line put back elsewhere when its block was rewritten). Rows whose line moved get the new number; rows whose line is gone are
listed and left for the table's owner to take out. A row whose text now
stands more than once in its file is left where it is when the move is
ambiguous, and the script fails until that line is set by hand in the table.
It also fails on a row whose file is missing from the table's newest commit
or from the working tree, which it lists as unrelocatable.
Usage: relocate.py [--write]
"""
import difflib
import os
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"


def git(*args):
    return subprocess.run(["git", *args], check=True, capture_output=True, text=True).stdout


def exists(commit, path):
    return subprocess.run(["git", "cat-file", "-e", f"{commit}:{path}"],
                          capture_output=True).returncode == 0


def anchor(path, line, old):
    """Newest version of path whose line holds old, as (text, line), or None.

    Rows drawn before the run applied them exactly may name a line that never
    held their text in a commit. They are anchored where the earlier run put
    them: the one occurrence of the text in HEAD, or line None when there are
    several.
    """
    table_commit = git("log", "-1", "--format=%H", "--", TABLE).split()
    for commit in table_commit + git("log", "--format=%H", "--", path).split():
        # The file's history includes the commits that deleted or renamed it
        if not exists(commit, path):
            continue
        text = git("show", f"{commit}:{path}")
        lines = text.splitlines()
        if line <= len(lines) and lines[line - 1] == old:
            return text, line
    if not exists("HEAD", path):
        return None
    text = git("show", f"HEAD:{path}")
    hits = [n + 1 for n, body in enumerate(text.splitlines()) if body == old]
    if len(hits) != 1:
        return None if not hits else (text, None)
    return text, hits[0]


def line_map(old_text, new_text):
    old, new = old_text.splitlines(), new_text.splitlines()
    mapping = {}
    matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
    for tag, i1, i2, j1, _ in matcher.get_opcodes():
        if tag == "equal":
            for k in range(i2 - i1):
                mapping[i1 + k + 1] = j1 + k + 1
    return mapping


def ambiguous(old_text, line, new_lines, at, old):
    """Diff pairs equal lines by their neighbours, so a copy of the row's text
    added nearby (an abort clear of the same register, say) can take the row.
    With several copies, a move is trusted only if they are as many as before
    and the row keeps its rank among them.
    """
    if line is None:
        return True
    after = [n + 1 for n, body in enumerate(new_lines) if body == old]
    if len(after) < 2:
        return False
    if at is None:
        return True
    before = [n + 1 for n, body in enumerate(old_text.splitlines()) if body == old]
    return len(before) != len(after) or before.index(line) != after.index(at)


def main():
    write = "--write" in sys.argv[1:]
    lines = open(TABLE).read().splitlines()
    table_commit = git("log", "-1", "--format=%H", "--", TABLE).strip()
    out, moved, gone, by_hand, lost = [], [], [], [], []
    for text in lines:
        if text.startswith("#") or not text.strip():
            out.append(text)
            continue
        fields = text.split("\t")
        row_id, path, line, old = fields[0], fields[2], int(fields[3]), fields[4]
        # Without the file in both there is nothing to follow the line through
        if table_commit and not exists(table_commit, path) or not os.path.isfile(path):
            lost.append(row_id)
            out.append(text)
            continue
        current_text = open(path).read()
        current = current_text.splitlines()
        base = anchor(path, line, old)
        at = None if base is None or base[1] is None else line_map(base[0], current_text).get(base[1])
        if base is not None and ambiguous(base[0], base[1], current, at, old):
            by_hand.append(row_id)
            out.append(text)
            continue
        note = ""
        if at is None and base is not None:
            # Diff shows a line as deleted when the block around it was
            # rewritten and the line put back elsewhere. A line that stands
            # exactly once in both versions is followed to its new place.
            before = [n for n, body in enumerate(base[0].splitlines()) if body == old]
            after = [n + 1 for n, body in enumerate(current) if body == old]
            if len(before) == 1 and len(after) == 1:
                at, note = after[0], " (out of a rewritten block)"
        if at is None or current[at - 1] != old:
            gone.append(row_id)
            out.append(text)
            continue
        if at != line:
            moved.append(f"{row_id}:{line}->{at}{note}")
            fields[3] = str(at)
        out.append("\t".join(fields))
    print("moved:", " ".join(moved) or "none")
    print("gone:", " ".join(gone) or "none")
    if by_hand:
        print("ambiguous, set the line by hand:", " ".join(by_hand))
    if lost:
        print("unrelocatable, file missing from the table's commit or the tree:", " ".join(lost))
    if write:
        open(TABLE, "w").write("\n".join(out) + "\n")
    return 1 if by_hand or lost else 0


if __name__ == "__main__":
    sys.exit(main())
