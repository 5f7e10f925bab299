#!/usr/bin/env python3
# ============================================================================
# elf2hex.py : ELF loadable segments to 8-byte word hex lines
# ============================================================================
"""Writes one line per 8-byte word, "<word address> <word>" in hex, from the
PT_LOAD segments of a 64-bit little-endian ELF file."""

import struct
import sys

PT_LOAD = 1


def load_words(path):
    with open(path, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 2 or image[5] != 1:
        sys.exit(f"{path}: not a 64-bit little-endian ELF file")
    phoff, = struct.unpack_from("<Q", image, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", image, 0x36)
    words = {}
    for index in range(phnum):
        base = phoff + index * phentsize
        p_type, _, p_offset, _, p_paddr, p_filesz, p_memsz, _ = \
            struct.unpack_from("<IIQQQQQQ", image, base)
        if p_type != PT_LOAD or p_memsz == 0:
            continue
        data = image[p_offset:p_offset + p_filesz] + bytes(p_memsz - p_filesz)
        for offset, byte in enumerate(data):
            address = p_paddr + offset
            word = words.setdefault(address >> 3, bytearray(8))
            word[address & 7] = byte
    return words


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: elf2hex.py program.elf program.hex")
    words = load_words(sys.argv[1])
    with open(sys.argv[2], "w") as out:
        for address in sorted(words):
            value = int.from_bytes(words[address], "little")
            out.write(f"{address:x} {value:016x}\n")


if __name__ == "__main__":
    main()
