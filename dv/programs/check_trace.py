#!/usr/bin/env python3
import argparse
import pathlib
import sys

from elf_image import IMAGE_BASE, IMAGE_LIMIT, Elf

PRIV_U, PRIV_S, PRIV_M = 0, 1, 3
PAGE = 4096
CAUSE_FETCH_ACCESS = 1
CAUSE_FETCH_PAGE = 12
MRET = 0x30200073
SRET = 0x10200073
FENCE_I = 0x100f
PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_A = 0x01, 0x02, 0x04, 0x08, 0x10, 0x40
SATP_LEVELS = {8: 3, 9: 4}


class TraceError(Exception):
    pass


class Fault(Exception):
    def __init__(self, cause, address):
        super().__init__(f"cause {cause} at {address:#x}")
        self.cause = cause
        self.address = address


def load_hex(path):
    memory = {}
    index = 0
    for line in pathlib.Path(path).read_text().split():
        if line.startswith("@"):
            index = int(line[1:], 16)
            continue
        word = int(line, 16)
        for byte in range(8):
            memory[IMAGE_BASE + 8 * index + byte] = (word >> (8 * byte)) & 0xff
        index += 1
    return memory


def load_cfg(path):
    pmp = []
    pma = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if fields[0] == "pmp" and len(fields) == 4:
            pmp.append((int(fields[2], 16), int(fields[3], 16)))
        elif fields[0] == "pma" and len(fields) == 5:
            pma.append(tuple(int(field, 16) for field in fields[1:]))
        else:
            raise TraceError(f"{path} line {number}: cannot parse '{line}'")
    if len(pmp) != 16 or not 1 <= len(pma) <= 8:
        raise TraceError(f"{path}: needs 16 pmp lines and 1 to 8 pma lines")
    for base, size, _x, _c in pma:
        if base % PAGE or size % PAGE or not size:
            raise TraceError(f"{path}: PMA region {base:#x} is not 4 KiB aligned")
    return pmp, pma


class Machine:
    def __init__(self, memory, pmp, pma):
        self.memory = memory
        self.pmp = pmp
        self.pma = pma

    def pmp_allows(self, address, size, priv, access):
        previous = 0
        for config, value in self.pmp:
            mode = (config >> 3) & 3
            if mode == 1:
                low, high = previous << 2, value << 2
            elif mode == 2:
                low, high = value << 2, (value << 2) + 4
            elif mode == 3:
                ones = 0
                while (value >> ones) & 1:
                    ones += 1
                span = 1 << (ones + 3)
                low = (value << 2) & ~(span - 1)
                high = low + span
            previous = value
            if mode == 0 or address + size <= low or address >= high:
                continue
            if address < low or address + size > high:
                return False
            if priv == PRIV_M and not config & 0x80:
                return True
            return bool(config & access)
        return priv == PRIV_M

    def read(self, address, size, priv, access):
        if not self.pmp_allows(address, size, priv, access):
            raise Fault(CAUSE_FETCH_ACCESS, address)
        if access == 4:
            if not any(base <= address < base + span and x for base, span, x, _c in self.pma):
                raise Fault(CAUSE_FETCH_ACCESS, address)
        value = 0
        for byte in range(size):
            if address + byte not in self.memory and not IMAGE_BASE <= address < IMAGE_LIMIT:
                raise Fault(CAUSE_FETCH_ACCESS, address)
            value |= self.memory.get(address + byte, 0) << (8 * byte)
        return value

    def translate(self, virtual, priv, satp):
        mode = satp >> 60
        if priv == PRIV_M or mode == 0:
            return virtual
        levels = SATP_LEVELS[mode]
        width = 12 + 9 * levels
        top = virtual >> (width - 1)
        if top not in (0, (1 << (65 - width)) - 1):
            raise Fault(CAUSE_FETCH_PAGE, virtual)
        table = (satp & ((1 << 44) - 1)) << 12
        for level in reversed(range(levels)):
            index = (virtual >> (12 + 9 * level)) & 0x1ff
            try:
                pte = self.read(table + 8 * index, 8, PRIV_S, 1)
            except Fault as fault:
                raise Fault(CAUSE_FETCH_ACCESS, virtual) from fault
            if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R) or pte >> 54:
                raise Fault(CAUSE_FETCH_PAGE, virtual)
            ppn = (pte >> 10) & ((1 << 44) - 1)
            if pte & (PTE_R | PTE_X):
                user = bool(pte & PTE_U)
                if not pte & PTE_X or not pte & PTE_A or user != (priv == PRIV_U):
                    raise Fault(CAUSE_FETCH_PAGE, virtual)
                if ppn & ((1 << (9 * level)) - 1):
                    raise Fault(CAUSE_FETCH_PAGE, virtual)
                offset = virtual & ((1 << (12 + 9 * level)) - 1)
                return (ppn << 12) | offset
            table = ppn << 12
        raise Fault(CAUSE_FETCH_PAGE, virtual)

    def fetch_parcel(self, virtual, priv, satp):
        return self.read(self.translate(virtual, priv, satp), 2, priv, 4)

    def fetch(self, virtual, priv, satp):
        """Returns the instruction bits at virtual as a hex string, or raises Fault."""
        low = self.fetch_parcel(virtual, priv, satp)
        if low & 3 != 3:
            return f"{low:04x}"
        high = self.fetch_parcel((virtual + 2) & ((1 << 64) - 1), priv, satp)
        return f"{(high << 16) | low:08x}"


def sign(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def successors(pc, bits):
    """Returns the allowed next pcs, or None when any pc is allowed."""
    value = int(bits, 16)
    if len(bits) == 8:
        opcode = value & 0x7f
        following = pc + 4
        if opcode == 0x6f:
            offset = (((value >> 31) & 1) << 20 | ((value >> 12) & 0xff) << 12
                      | ((value >> 20) & 1) << 11 | ((value >> 21) & 0x3ff) << 1)
            return {pc + sign(offset, 21)}
        if opcode == 0x67 or value in (MRET, SRET):
            return None
        if opcode == 0x63:
            offset = (((value >> 31) & 1) << 12 | ((value >> 7) & 1) << 11
                      | ((value >> 25) & 0x3f) << 5 | ((value >> 8) & 0xf) << 1)
            return {following, pc + sign(offset, 13)}
        return {following}
    quadrant, funct3 = value & 3, value >> 13
    following = pc + 2
    if quadrant == 1 and funct3 == 5:
        offset = (((value >> 12) & 1) << 11 | ((value >> 11) & 1) << 4 | ((value >> 9) & 3) << 8
                  | ((value >> 8) & 1) << 10 | ((value >> 7) & 1) << 6 | ((value >> 6) & 1) << 7
                  | ((value >> 3) & 7) << 1 | ((value >> 2) & 1) << 5)
        return {pc + sign(offset, 12)}
    if quadrant == 1 and funct3 in (6, 7):
        offset = (((value >> 12) & 1) << 8 | ((value >> 10) & 3) << 3 | ((value >> 5) & 3) << 6
                  | ((value >> 3) & 3) << 1 | ((value >> 2) & 1) << 5)
        return {following, pc + sign(offset, 9)}
    if quadrant == 2 and funct3 == 4 and (value >> 7) & 0x1f and not (value >> 2) & 0x1f:
        return None
    return {following}


def is_satp_write(bits):
    value = int(bits, 16)
    return (len(bits) == 8 and value & 0x7f == 0x73 and (value >> 12) & 7 not in (0, 4)
            and value >> 20 == 0x180)


def check(name, directory):
    base = pathlib.Path(directory) / name / name
    for suffix in ("elf", "hex", "trace", "cfg"):
        if not base.with_suffix("." + suffix).exists():
            raise TraceError(f"{base}.{suffix} was not built")
    symbols = Elf(f"{base}.elf").symbols()
    finish = symbols.get("finisher_store")
    if finish is None:
        raise TraceError("no finisher_store symbol")
    pmp, pma = load_cfg(f"{base}.cfg")
    machine = Machine(load_hex(f"{base}.hex"), pmp, pma)
    lines = pathlib.Path(f"{base}.trace").read_text().splitlines()
    if not lines:
        raise TraceError("empty trace")

    priv, satp = PRIV_M, 0
    allowed = {IMAGE_BASE}
    may_change = False
    last_satp_write = False
    counts = {"I": 0, "X": 0, "P": 0, "S": 0, "rewritten": 0}
    fences = 0
    rewritten = {}
    for number, line in enumerate(lines, 1):
        fields = line.split()
        kind = fields[0] if fields else ""
        where = f"line {number} '{line}'"
        if kind == "P" and len(fields) == 2:
            if not may_change or fields[1] not in ("0", "1", "3") or int(fields[1]) == priv:
                raise TraceError(f"{where}: unexpected privilege change")
            priv = int(fields[1])
        elif kind == "S" and len(fields) == 2 and len(fields[1]) == 16:
            if not last_satp_write:
                raise TraceError(f"{where}: satp change without a satp write")
            satp = int(fields[1], 16)
            if satp >> 60 not in (0, 8, 9):
                raise TraceError(f"{where}: unsupported satp mode")
        elif kind in ("I", "X") and len(fields) == (4 if kind == "I" else 7):
            pc = int(fields[2], 16)
            bits = fields[3]
            if int(fields[1]) != priv:
                raise TraceError(f"{where}: privilege differs from the trace state")
            if allowed is not None and pc not in allowed:
                raise TraceError(f"{where}: pc does not follow from the previous record")
            cause = int(fields[4], 16) if kind == "X" else None
            try:
                fetched = machine.fetch(pc, priv, satp)
                fault = None
            except Fault as error:
                fetched, fault = None, error
            if cause in (CAUSE_FETCH_ACCESS, CAUSE_FETCH_PAGE):
                if fault is None or fault.cause != cause or fault.address != int(fields[5], 16):
                    raise TraceError(f"{where}: the image gives {fault or 'no fetch fault'}")
                if bits != "00000000":
                    raise TraceError(f"{where}: fetch fault with instruction bits")
            elif fault is not None:
                raise TraceError(f"{where}: the image gives a fetch fault, {fault}")
            elif fetched != bits and rewritten.get(pc, 0) < fences:
                # code the program rewrote before a fence.i, taken into the image as the
                # testbench takes it
                physical = machine.translate(pc, priv, satp)
                for byte in range(len(bits) // 2):
                    machine.memory[physical + byte] = (int(bits, 16) >> (8 * byte)) & 0xff
                rewritten[pc] = fences
                counts["rewritten"] += 1
            elif fetched != bits:
                raise TraceError(f"{where}: the image holds {fetched}")
            if kind == "I" and len(bits) == 8 and int(bits, 16) & 0x707f == FENCE_I:
                fences += 1
            if kind == "X":
                allowed = {int(fields[6], 16)}
                may_change = True
            else:
                allowed = successors(pc, bits)
                may_change = int(bits, 16) in (MRET, SRET)
            last_satp_write = kind == "I" and is_satp_write(bits)
        else:
            raise TraceError(f"{where}: cannot parse")
        counts[kind] += 1
        if kind == "P":
            may_change = False
        if kind == "S":
            last_satp_write = False
    last = lines[-1].split()
    if last[0] != "I" or last[1] != "3" or int(last[2], 16) != finish:
        raise TraceError("the trace does not end with the finisher store in M mode")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()
    failed = 0
    for name in args.names:
        try:
            counts = check(name, args.dir)
            print(f"PASS program {name}: {counts['I']} instructions, {counts['X']} exceptions, "
                  f"{counts['P']} privilege and {counts['S']} satp changes, "
                  f"{counts['rewritten']} rewritten after a fence.i")
        except (TraceError, OSError, ValueError) as error:
            failed += 1
            print(f"FAIL program {name}: {error}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
