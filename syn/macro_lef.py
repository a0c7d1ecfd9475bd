#!/usr/bin/env python3
import re
import sys
from pathlib import Path

RECT = re.compile(r"^(\s*RECT\s+)[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+(\s*;.*)$")


def cover_obstructions(text):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.M)
    if not size:
        raise ValueError("no SIZE statement")
    width, height = size.group(1), size.group(2)
    lines = text.splitlines(keepends=True)
    inside = False
    for index, line in enumerate(lines):
        word = line.split()[:1]
        if word == ["OBS"]:
            inside = True
        elif inside and word == ["END"]:
            inside = False
        elif inside:
            rect = RECT.match(line)
            if rect:
                lines[index] = f"{rect.group(1)}0 0 {width} {height}{rect.group(2)}\n"
    return "".join(lines)


def main():
    if len(sys.argv) < 4:
        print("usage: macro_lef.py PLATFORM_LEF_DIR OUT_DIR MACRO...", file=sys.stderr)
        return 2
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    target.mkdir(parents=True, exist_ok=True)

    # OBSTRUCTIONS OVER THE WHOLE OUTLINE
    # The register files leave a strip of M4 open between their pins and their M4
    # obstruction, where the wide supply rails end 0.048 um inside the edge. Wires
    # that the router draws into that strip break the wide-metal spacing of the
    # rails, so every obstruction is widened to the outline, as the RAM macros of
    # the platform already have it. The pins stay reachable from the edge.
    for macro in sys.argv[3:]:
        text = (source / f"{macro}.lef").read_text()
        (target / f"{macro}.lef").write_text(cover_obstructions(text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
