#!/usr/bin/env python3
"""Merge identical module bodies in an RTLIL file.

The slang front end names every instance as a module of its own, so ABC would
map each copy of a unit again. Two modules are merged when their text is the
same after their names, their submodule types and the numbered names of the
front end are replaced consistently. Submodules are merged first, so parents
that differ only in the copy they instantiate merge on the next pass.
"""

import hashlib
import re
import sys

MODULE = re.compile(r"((?:^attribute [^\n]*\n)*)^module (\S+)\n(.*?)^end\n", re.S | re.M)
TOKEN = re.compile(r"\$\S+")
NUMBERED = re.compile(r"(^\$|\$)\d")
CELL = re.compile(r"^(\s*cell )(\S+)( \S+)$", re.M)


def normalize(body, alias):
    """Return the body with submodule types aliased and numbered names renumbered."""
    body = CELL.sub(lambda m: m.group(1) + alias.get(m.group(2), m.group(2)) + m.group(3), body)
    order = {}

    def renumber(match):
        token = match.group(0)
        if not NUMBERED.search(token):
            return token
        return order.setdefault(token, "$#%d" % len(order))

    return TOKEN.sub(renumber, body)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: merge_modules.py IN.il OUT.il")
    text = open(sys.argv[1]).read()
    matches = list(MODULE.finditer(text))
    bodies = {m.group(2): m.group(1) + m.group(3) for m in matches}
    print("merge_modules: read %d modules" % len(bodies))

    # Alias each module to the first module with the same normalized body
    alias = {}
    rounds = 0
    while True:
        rounds += 1
        first = {}
        new_alias = {}
        for name, body in bodies.items():
            # Only the front end's per-instance copies, never library cells
            if "$" not in name:
                continue
            digest = hashlib.sha1(normalize(body, alias).encode()).hexdigest()
            keeper = first.setdefault(digest, name)
            if keeper != name:
                new_alias[name] = keeper
        if new_alias == alias:
            break
        alias = new_alias
        if rounds > 50:
            sys.exit("merge_modules: no fixed point after 50 rounds")

    # Write the kept modules with their submodule types redirected
    out = [text[: matches[0].start()]] if matches else [text]
    for m in matches:
        name = m.group(2)
        if name in alias:
            continue
        body = CELL.sub(lambda c: c.group(1) + alias.get(c.group(2), c.group(2)) + c.group(3), m.group(3))
        out.append("%smodule %s\n%send\n" % (m.group(1), name, body))
    with open(sys.argv[2], "w") as handle:
        handle.write("".join(out))

    kept = len(bodies) - len(alias)
    print("merge_modules: %d modules merged into others in %d rounds, %d kept" % (len(alias), rounds, kept))


if __name__ == "__main__":
    main()
