#!/usr/bin/env python3
# Mutant row locator
import collections
import glob
import os
import re
import sys

COLUMNS = ["id", "file", "line", "old", "new", "test", "status", "above", "below"]


def norm(text):
    return " ".join(text.split())


def fail(message):
    print(f"locate: {message}", file=sys.stderr)
    sys.exit(2)


class Table:
    def __init__(self, path):
        self.path = path
        self.lines = []
        self.rows = {}
        with open(path) as handle:
            for number, text in enumerate(handle.read().splitlines(), 1):
                if text.startswith("#") or not text.strip():
                    self.lines.append(text)
                    continue
                fields = text.split("\t")

                # Rows drawn before the context columns have seven fields
                if len(fields) == 7:
                    fields += ["-", "-"]
                if len(fields) != len(COLUMNS) or not fields[2].isdigit():
                    fail(f"{path}:{number}: expected {len(COLUMNS)} tab-separated fields with a line number: {text}")
                if fields[0] in self.rows:
                    fail(f"{path}:{number}: row {fields[0]} appears twice")
                self.rows[fields[0]] = fields
                self.lines.append(fields)

    def write(self):
        header = "# " + "\t".join(COLUMNS)
        with open(self.path + ".tmp", "w") as handle:
            for entry in self.lines:
                if isinstance(entry, list):
                    handle.write("\t".join(entry) + "\n")
                elif entry.startswith("# id\t"):
                    handle.write(header + "\n")
                else:
                    handle.write(entry + "\n")
        os.replace(self.path + ".tmp", self.path)


class Sources:
    def __init__(self, root):
        self.root = root
        self.cache = {}

    def lines(self, path):
        if path not in self.cache:
            with open(os.path.join(self.root, path)) as handle:
                self.cache[path] = [norm(text) for text in handle.read().splitlines()]
        return self.cache[path]

    def unit_files(self, path):
        parts = path.split("/")
        if len(parts) < 3 or parts[0] != "rtl":
            fail(f"{path} is not a file of an rtl/<unit>/ folder")
        folder = os.path.join(self.root, parts[0], parts[1])
        found = glob.glob(os.path.join(folder, "**", "*.v"), recursive=True)
        return sorted(os.path.relpath(name, self.root) for name in found)


# Return the nearest line above and below the target that is unique in the
# unit's files, with the number of other copies of the old text in between
def contexts(sources, files, path, target, old):
    counts = collections.Counter(text for name in files for text in sources.lines(name))
    lines = sources.lines(path)
    found = []
    for step in (-1, 1):
        context = "-"
        skipped = 0
        index = target + step
        while 0 <= index < len(lines):
            if lines[index] == old:
                skipped += 1
            elif lines[index] and counts[lines[index]] == 1:
                context = lines[index] if not skipped else f"{{skip {skipped}}} {lines[index]}"
                break
            index += step
        found.append(context)
    return found


def split_context(context):
    match = re.match(r"\{skip (\d+)\} (.*)$", context)
    return (int(match.group(1)), match.group(2)) if match else (0, context)


# Find the row's line among the copies of its old text in the unit's files
def locate(sources, row):
    old = norm(row[3])
    files = sources.unit_files(row[1])
    copies = [(name, index) for name in files for index, text in enumerate(sources.lines(name)) if text == old]
    if not copies:
        return "gone", None, f"old text is in no file of {os.path.dirname(row[1])}/"

    # Keep the copy that each context line names
    places = {}
    for name in files:
        for index, text in enumerate(sources.lines(name)):
            places.setdefault(text, []).append((name, index))
    candidates = copies
    used = 0
    for context, step in ((row[7], 1), (row[8], -1)):
        skipped, context = split_context(norm(context))
        if context == "-" or len(places.get(context, [])) != 1:
            continue
        used += 1
        name, at = places[context][0]
        ordered = sorted((index for other, index in copies if other == name and (index - at) * step > 0),
                         key=lambda index: (index - at) * step)
        match = [(name, ordered[skipped])] if skipped < len(ordered) else []
        candidates = [place for place in candidates if place in match]
    where = ", ".join(f"{name}:{index + 1}" for name, index in copies)
    if len(candidates) == 1:
        return "ok", candidates[0], ""
    if not candidates:
        return "stale", None, f"its context lines name no single copy of the old text ({where})"
    return "stale", None, f"old text stands on {len(copies)} lines ({where}) and " + (
        "no context line is left" if not used else "its context lines do not single one out"
    )


# Replace the old text on a line whose spacing may differ from the table's
def respace(line, old, new):
    indent = len(line) - len(line.lstrip())
    body = line.strip()
    compact = []
    position = []
    for at, char in enumerate(body):
        if char.isspace():
            if compact and compact[-1] != " ":
                compact.append(" ")
                position.append(at)
            continue
        compact.append(char)
        position.append(at)
    compact_old, compact_new = norm(old), norm(new)
    if "".join(compact) != compact_old:
        return None
    head = 0
    while head < min(len(compact_old), len(compact_new)) and compact_old[head] == compact_new[head]:
        head += 1
    tail = 0
    while (tail < min(len(compact_old), len(compact_new)) - head and
           compact_old[-1 - tail] == compact_new[-1 - tail]):
        tail += 1
    start = position[head] if head < len(position) else len(body)
    end = position[len(compact_old) - tail] if tail else len(body)
    return line[:indent] + body[:start] + compact_new[head:len(compact_new) - tail] + body[end:]


def command_check(table_path, root):
    table = Table(table_path)
    sources = Sources(root)
    for row in table.rows.values():
        verdict, place, detail = locate(sources, row)
        if verdict == "ok" and place[0] != row[1]:
            verdict = "moved"
            detail = f"its line is now {place[0]}:{place[1] + 1}, run dv/mutants/run.sh --repoint"
        name, line = (place[0], place[1] + 1) if place else (row[1], row[2])
        print("\t".join([row[0], verdict, name, str(line), detail]))


def command_repoint(table_path, root, fixes):
    table = Table(table_path)
    sources = Sources(root)
    forced = {}
    for fix in fixes:
        row_id, _, place = fix.partition("=")
        name, _, line = place.rpartition(":")
        if row_id not in table.rows or not line.isdigit():
            fail(f"cannot read {fix}, expected ID=rtl/<unit>/<file>.v:LINE for a row of the table")
        forced[row_id] = (name, int(line) - 1)

    moved = stale = gone = 0
    for row in table.rows.values():
        if row[0] in forced:
            name, index = forced[row[0]]
            if not os.path.isfile(os.path.join(root, name)) or index >= len(sources.lines(name)) or \
                    sources.lines(name)[index] != norm(row[3]):
                fail(f"{name}:{index + 1} does not hold the old text of {row[0]}")
            verdict, place, detail = "ok", (name, index), "set by hand"
        else:
            verdict, place, detail = locate(sources, row)
        if verdict == "gone":
            print(f"{row[0]} gone: {detail}, removed from the table")
            table.lines.remove(row)
            gone += 1
            continue
        if verdict != "ok":
            print(f"{row[0]} stale: {detail}, check it and set it with --repoint ID=FILE:LINE")
            stale += 1
            continue

        # Take the file's spacing and recompute the context lines
        name, index = place
        with open(os.path.join(root, name)) as handle:
            text = handle.read().splitlines()[index]
        new = respace(text, row[3], row[4])
        if new is None:
            fail(f"cannot place the new text of {row[0]} on {name}:{index + 1}")
        files = sources.unit_files(name)
        above, below = contexts(sources, files, name, index, norm(row[3]))
        updated = [row[0], name, str(index + 1), text.strip(), new.strip(), row[5], row[6], above, below]
        if updated[1:3] != row[1:3]:
            moved += 1
            print(f"{row[0]} re-pointed: {row[1]}:{row[2]} -> {name}:{index + 1}" + (f" ({detail})" if detail else ""))
        row[:] = updated
    table.write()
    print(f"repoint: {len(table.rows) - gone} rows, {moved} re-pointed, {stale} stale, {gone} gone and removed")
    return 1 if stale else 0


def command_apply(path, line, old, new):
    with open(path) as handle:
        text = handle.read().split("\n")
    index = int(line) - 1
    mutated = respace(text[index], old, new) if 0 <= index < len(text) else None
    if mutated is None or mutated == text[index]:
        fail(f"{path}:{line} does not hold the old text")
    text[index] = mutated
    with open(path, "w") as handle:
        handle.write("\n".join(text))


def command_context(path, line, old, root):
    sources = Sources(root)
    files = sources.unit_files(path)
    print("\t".join(contexts(sources, files, path, int(line) - 1, norm(old))))


def main(argv):
    usage = "usage: locate.py check TABLE | repoint TABLE [ID=FILE:LINE ...] | apply FILE LINE OLD NEW | context FILE LINE OLD"
    if len(argv) < 2:
        fail(usage)
    root = os.environ.get("ROOT", ".")
    if argv[1] == "check" and len(argv) == 3:
        command_check(argv[2], root)
    elif argv[1] == "repoint" and len(argv) >= 3:
        return command_repoint(argv[2], root, argv[3:])
    elif argv[1] == "apply" and len(argv) == 6:
        command_apply(*argv[2:])
    elif argv[1] == "context" and len(argv) == 5:
        command_context(*argv[2:], root)
    else:
        fail(usage)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
