#!/usr/bin/env python3
import argparse
import struct
import sys

IMAGE_BASE = 0x8000_0000
IMAGE_LIMIT = 0x8100_0000
WORD_BYTES = 8
PT_LOAD = 1
SHT_SYMTAB = 2


class Elf:
    def __init__(self, path):
        with open(path, "rb") as handle:
            self.data = handle.read()
        if self.data[:4] != b"\x7fELF" or self.data[4] != 2 or self.data[5] != 1:
            raise ValueError(f"{path}: not a little-endian ELF64 file")
        (self.entry, self.phoff, self.shoff) = struct.unpack_from("<QQQ", self.data, 24)
        (self.phentsize, self.phnum, self.shentsize, self.shnum) = struct.unpack_from(
            "<HHHH", self.data, 54)

    def segments(self):
        """Yields (physical address, bytes) of every loadable segment with file data."""
        for index in range(self.phnum):
            offset = self.phoff + index * self.phentsize
            (kind, _flags, file_offset, _vaddr, paddr, filesz, _memsz, _align) = struct.unpack_from(
                "<IIQQQQQQ", self.data, offset)
            if kind == PT_LOAD and filesz:
                yield paddr, self.data[file_offset:file_offset + filesz]

    def symbols(self):
        table = {}
        for index in range(self.shnum):
            offset = self.shoff + index * self.shentsize
            (_name, kind, _flags, _addr, sym_offset, size, link, _info, _align,
             entsize) = struct.unpack_from("<IIQQQQIIQQ", self.data, offset)
            if kind != SHT_SYMTAB:
                continue
            str_header = self.shoff + link * self.shentsize
            str_offset = struct.unpack_from("<Q", self.data, str_header + 24)[0]
            for entry in range(size // entsize):
                (name, _info, _other, _shndx, value, _size) = struct.unpack_from(
                    "<IBBHQQ", self.data, sym_offset + entry * entsize)
                end = self.data.index(b"\0", str_offset + name)
                table[self.data[str_offset + name:end].decode()] = value
        return table

    def memory(self):
        """Returns the loadable bytes as a dictionary from address to byte."""
        memory = {}
        for address, payload in self.segments():
            if address < IMAGE_BASE or address + len(payload) > IMAGE_LIMIT:
                raise ValueError(f"segment at {address:#x} lies outside the image window")
            for index, value in enumerate(payload):
                memory[address + index] = value
        return memory


def write_hex(memory, path):
    words = {}
    for address, value in memory.items():
        index = (address - IMAGE_BASE) // WORD_BYTES
        shift = 8 * ((address - IMAGE_BASE) % WORD_BYTES)
        words[index] = words.get(index, 0) | (value << shift)
    lines = []
    expected = None
    for index in sorted(words):
        if index != expected:
            lines.append(f"@{index:08x}")
        lines.append(f"{words[index]:016x}")
        expected = index + 1
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("hex")
    args = parser.parse_args()
    memory = Elf(args.elf).memory()
    if not memory:
        print(f"FAIL {args.elf}: no loadable bytes", file=sys.stderr)
        return 1
    write_hex(memory, args.hex)
    return 0


if __name__ == "__main__":
    sys.exit(main())
