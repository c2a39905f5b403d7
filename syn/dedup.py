#!/usr/bin/env python3
# Merge identical modules of an RTLIL design

import collections
import sys

DECLARED = {"wire": -1, "memory": -1, "cell": 2, "process": 1}
NAME_ONLY = ("\\src", "\\hdlname")


# Split the file into its header and module blocks (attributes, module line, body)
def read_modules(path):
    header, modules, order = [], {}, []
    pending = []
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                if line.startswith("attribute "):
                    pending.append(line)
                elif line.startswith("module "):
                    name = line.split()[1]
                    current = {"attrs": pending, "line": line, "body": []}
                    pending = []
                elif not order:
                    header.extend(pending + [line])
                    pending = []
                else:
                    raise SystemExit(f"dedup: unexpected line outside a module: {line.strip()}")
            elif line.rstrip("\n") == "end":
                modules[name] = current
                order.append(name)
                current = None
            else:
                current["body"].append(line)
    if current is not None or pending:
        raise SystemExit(f"dedup: {path} ends inside a module")
    return header, modules, order


# Key of a module body with its private names numbered in order of declaration
def module_key(module):
    names = {}
    for line in module["body"]:
        words = line.split()
        if words and words[0] in DECLARED:
            name = words[DECLARED[words[0]]]
            if name.startswith("$") and name not in names:
                names[name] = f"$n{len(names)}"
    # Number private strings too (memory names of MEMID)
    strings = {}
    key = [line for line in module["attrs"] if line.split()[1] not in NAME_ONLY]
    for line in module["body"]:
        words = line.split()
        if words[:1] == ["attribute"] and words[1] in NAME_ONLY:
            continue
        for index, word in enumerate(words):
            if word in names:
                words[index] = names[word]
            elif word.startswith('"$'):
                words[index] = strings.setdefault(word, f'"$s{len(strings)}"')
        key.append(" ".join(words))
    return "\n".join(key)


# Point every cell of a merged type at the module that stays
def retarget(module, renamed):
    for index, line in enumerate(module["body"]):
        words = line.split()
        if len(words) == 3 and words[0] == "cell" and words[1] in renamed:
            indent = line[:len(line) - len(line.lstrip())]
            module["body"][index] = f"{indent}cell {renamed[words[1]]} {words[2]}\n"


def main():
    if len(sys.argv) != 2:
        print("usage: dedup.py DESIGN.rtlil")
        return 2
    path = sys.argv[1]
    header, modules, order = read_modules(path)
    before = len(order)

    # Merge bottom up until no two modules are alike
    while True:
        groups = collections.defaultdict(list)
        for name in order:
            if "$" not in name:
                continue
            base = name.split("$", 1)[0]
            groups[(base, module_key(modules[name]))].append(name)
        renamed = {}
        for names in groups.values():
            for name in names[1:]:
                renamed[name] = names[0]
        if not renamed:
            break
        order = [name for name in order if name not in renamed]
        for name in order:
            retarget(modules[name], renamed)

    with open(path, "w") as handle:
        handle.writelines(header)
        for name in order:
            module = modules[name]
            handle.writelines(module["attrs"] + [module["line"]] + module["body"] + ["end\n"])
    print(f"dedup: {path}: {before} modules, {len(order)} after merging identical ones")
    return 0


if __name__ == "__main__":
    sys.exit(main())
