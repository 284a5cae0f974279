#!/usr/bin/env python3
# =============================================================================
# share.py : merge identical module bodies of an elaborated design
# =============================================================================
# The slang front end gives every instance its own module. Modules whose bodies
# match once internal names are numbered in order are merged into one, named
# after the source module, so every lane and every repeated submodule is
# synthesized once.
import collections
import hashlib
import re
import sys

source, target = sys.argv[1:3]

# Split into modules, each with the attribute lines before it
modules = {}
pending = []
current = None
for line in open(source).read().splitlines(keepends=True):
    if current is None and line.startswith("attribute "):
        pending.append(line)
    elif line.startswith("module "):
        current = line.split()[1]
        modules[current] = pending + [line]
        pending = []
    elif current is not None:
        modules[current].append(line)
        if line.rstrip() == "end":
            current = None
    else:
        pending = []
modules = {name: "".join(lines) for name, lines in modules.items()}

# Children of each module
cell_type = re.compile(r"^(\s*cell )(\S+)( \S+)$", re.M)
children = {
    name: {m.group(2) for m in cell_type.finditer(body)} & modules.keys()
    for name, body in modules.items()
}

# Children before parents
order = []
done = set()


def visit(name):
    if name in done:
        return
    done.add(name)
    for child in sorted(children[name]):
        visit(child)
    order.append(name)


for name in modules:
    visit(name)

# Body hash with the module's own name removed and generated names numbered
generated = re.compile(r"(?<![\w\\$])\$[^\s]+")
merged = {}
digest_of = {}
first_of = {}
instances = collections.Counter()
for name in order:
    body = cell_type.sub(lambda m: m.group(1) + merged.get(m.group(2), m.group(2)) + m.group(3),
                         modules[name])
    modules[name] = body
    seen = {}
    key = generated.sub(lambda m: seen.setdefault(m.group(0), f"$n{len(seen)}"),
                        re.sub(r"^module \S+$", "module", body, flags=re.M))
    base = name.split("$")[0]
    digest = f"{base}#{hashlib.sha1(key.encode()).hexdigest()}"
    digest_of[name] = digest
    first_of.setdefault(digest, name)
    merged[name] = digest
    instances[digest] += 1

# Names: the source module's, numbered where its instances differ
variants = collections.defaultdict(list)
for name in order:
    digest = digest_of[name]
    if first_of[digest] == name:
        variants[digest.split("#")[0]].append(digest)
final = {}
for base, digests in variants.items():
    for index, digest in enumerate(digests):
        final[digest] = base if len(digests) == 1 else f"{base}_{index}"

# Generated names numbered in order within their module, so a module's text
# does not depend on what the front end elaborated before it
def number_names(body):
    names = {}

    def number(match):
        return names.setdefault(match.group(0), f"$g{len(names)}")

    token = re.compile(r'(?<![^\s{"])\$[^\s"]+')

    lines = []
    for line in body.splitlines(keepends=True):
        if line.lstrip().startswith("attribute "):
            lines.append(line)
            continue
        cell = re.match(r"(\s*cell \S+ )(\S+)(\n)$", line)
        if cell:
            line = cell.group(1) + token.sub(number, cell.group(2)) + cell.group(3)
        else:
            line = token.sub(number, line)
        lines.append(line)
    return "".join(lines)


# Merged bodies, children renamed
bodies = {}
for name in order:
    digest = digest_of[name]
    if first_of[digest] != name:
        continue
    body = re.sub(r"^module \S+$", lambda m: f"module {final[digest]}", modules[name], count=1,
                  flags=re.M)
    body = cell_type.sub(
        lambda m: m.group(1) + final.get(m.group(2), m.group(2)) + m.group(3), body)
    bodies[final[digest]] = number_names(body.rstrip("\n") + "\n")
uses = {final[digest_of[name]]: {final[digest_of[child]] for child in children[name]}
        for name in order}

# One file per module with the modules below it, rewritten only when its
# text changes, so make rebuilds only the units that changed
for top in bodies:
    wanted = []
    stack = [top]
    while stack:
        name = stack.pop()
        if name not in wanted:
            wanted.append(name)
            stack.extend(sorted(uses[name]))
    text = "".join(bodies[name] for name in reversed(wanted))
    path = f"{target}/{top.lstrip(chr(92))}.il"
    try:
        same = open(path).read() == text
    except FileNotFoundError:
        same = False
    if not same:
        open(path, "w").write(text)

# Merged modules and the instances each stands for
with open(f"{target}/shared.txt", "w") as out:
    for base, digests in sorted(variants.items()):
        for digest in digests:
            out.write(f"{final[digest].lstrip(chr(92)):40s} {instances[digest]:4d}\n")
