#!/usr/bin/env python3
# ============================================================================
# lhm_patterns.py : repository image as testbench and program inputs
# ============================================================================
"""Usage: lhm_patterns.py SET IMAGE OUTPUT_DIR

Writes SET.hex (one repository word a line, for the testbench) and SET.inc
(assembler macros that load, reload and check the repository) from IMAGE, a
header written by dv/unit/lhm/lhm_patterns.py: the committed image
sw/include/nk_lhm_patterns.h or a subset of it."""
import os
import re
import sys

REPO_WORDS = 512
CR_PAT_COUNT = 0x8008
CR_REPO = 0x9000


def read_image(path):
    text = open(path).read()
    words = [int(w, 16) for w in re.findall(r"0x([0-9a-f]{16})ull", text)]
    count = int(re.search(r"NK_LHM_PAT_COUNT (\d+)", text).group(1))
    declared = int(re.search(r"NK_LHM_PAT_WORDS (\d+)", text).group(1))
    if len(words) != declared or len(words) > REPO_WORDS or not 0 < count < 256:
        sys.exit(f"lhm_patterns: {path} holds {len(words)} words, {declared} declared, "
                 f"{count} patterns")
    return count, words


def write_outputs(name, count, words, folder, source):
    upper = name.upper()
    with open(os.path.join(folder, f"{name}.hex"), "w") as hexfile:
        hexfile.write(f"// {source}: {count} patterns, {len(words)} words\n")
        for w in words:
            hexfile.write(f"{w:016x}\n")
    lines = [f"/* {source}, converted at build time */",
             f"#define LHM_{upper}_COUNT {count}",
             f"#define LHM_{upper}_WORDS {len(words)}", ""]

    lines.append(f"        .macro LHM_{upper}_LOAD")
    for i, w in enumerate(words):
        lines.append(f"        NK_CONFIG 0x{CR_REPO + 8 * i:04x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_CONFIG 0x{CR_REPO + 8 * i + 4:04x}, 0x{w >> 32:08x}")
    lines += ["        .endm", ""]

    lines.append(f"        .macro LHM_{upper}_RELOAD delay")
    lines.append(f"        NK_CONFIG_RUN \\delay, 0x{CR_PAT_COUNT:04x}, 0")
    for i, w in enumerate(words):
        lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_REPO + 8 * i:04x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_REPO + 8 * i + 4:04x}, 0x{w >> 32:08x}")
    lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_PAT_COUNT:04x}, {count}")
    lines += ["        .endm", ""]

    lines.append(f"        .macro LHM_{upper}_EXPECT_WORD index")
    for i, w in enumerate(words):
        lines.append(f"        .if \\index == {i}")
        lines.append(f"        NK_LHM_EXPECT 0x{CR_REPO + 8 * i:04x}, 0xffffffff, "
                     f"0x{w & 0xffffffff:08x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_LHM_EXPECT 0x{CR_REPO + 8 * i + 4:04x}, 0xffffffff, "
                     f"0x{w >> 32:08x}, 0x{w >> 32:08x}")
        lines.append("        .endif")
    lines += ["        .endm", ""]
    with open(os.path.join(folder, f"{name}.inc"), "w") as inc:
        inc.write("\n".join(lines))


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    name, image, folder = sys.argv[1:]
    os.makedirs(folder, exist_ok=True)
    count, words = read_image(image)
    write_outputs(name, count, words, folder, os.path.basename(image))


if __name__ == "__main__":
    main()
