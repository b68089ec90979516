#!/usr/bin/env python3
"""Fails when a Verilator coverage build frees a covergroup whose bins it still counts."""

import pathlib
import re
import sys

# A covergroup class registers its bins from its constructor
INIT = re.compile(r"^void (\w+)::init\(")
REGISTER = re.compile(r"\bregisterBins\(")
# A class handle declared inside a function body is a local of that function
LOCAL = re.compile(r"^\s+VlClassRef<(\w+)>\s+(\w+);")
FUNCTION = re.compile(r"^\S.*\b(\w+)\(.*\)\s*\{\s*$")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_groups.py OBJ_DIR")
    obj = pathlib.Path(sys.argv[1])
    sources = sorted(obj.glob("*.cpp"))
    if not sources:
        sys.exit(f"{obj}: no generated C++")

    groups = set()
    texts = {}
    for source in sources:
        lines = source.read_text(encoding="latin-1").splitlines()
        texts[source] = lines
        current = None
        for text in lines:
            match = INIT.match(text)
            if match:
                current = match.group(1)
            elif text.startswith("}"):
                current = None
            elif current and REGISTER.search(text):
                groups.add(current)

    # Coverpoints without a registering class mean that the generated code is not what
    # this check reads, so it cannot tell
    headers = " ".join(path.read_text(encoding="latin-1") for path in obj.glob("*.h"))
    if "VlCoverpointT<" in headers and not groups:
        sys.exit(f"{obj}: covergroups present, but no class that registers bins found")

    freed = []
    for source, lines in texts.items():
        function = "?"
        for text in lines:
            match = FUNCTION.match(text)
            if match:
                function = match.group(1)
            match = LOCAL.match(text)
            if match and match.group(1) in groups:
                group = match.group(1).replace("__03a__03a", "::")
                freed.append(f"{source.name}: {group} held by local {match.group(2)} in {function}")
    for entry in freed:
        print(f"FAIL covergroup freed after construction, its bins would count freed memory: {entry}")
    print(f"covergroup check: {len(groups)} groups, {len(freed)} freed after construction ({obj})")
    return 1 if freed else 0


if __name__ == "__main__":
    sys.exit(main())
