#!/usr/bin/env python3
import argparse
import re
import sys

from elf_image import Elf

PRIV_M = 3
PMP_ENTRIES = 16
PMP_ADDR_BITS = 54
CSR_SATP = 0x180
FETCH_FAULTS = (1, 12)
MRET = 0x30200073
SRET = 0x10200073
DEFAULT_PMA = [(0x8000_0000, 0x800_0000, 1, 1)]

# QEMU 10 keeps the privilege in bits 23:22 of the translation block flags.
TB_FLAGS_PRIV_SHIFT = 22

INSN = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s")
EXEC = re.compile(r"^Trace \d+: (0x[0-9a-f]+) \[[0-9a-f]+/([0-9a-f]+)/([0-9a-f]+)/[0-9a-f]+\]")
DUMP_FIELDS = {"mstatus", "satp", "medeleg"}
DUMP = re.compile(r"^ (mstatus|satp|medeleg)\s+([0-9a-f]+)\s*$")
TRAP = re.compile(r"^riscv_cpu_do_interrupt: hart:\d+, async:(\d+), cause:([0-9a-f]+), "
                  r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")
PMPCFG = re.compile(r"pmpcfg_csr_write hart \d+: write reg(\d+), val: 0x([0-9a-f]+)")
PMPADDR = re.compile(r"pmpaddr_csr_write hart \d+: write addr(\d+), val: 0x([0-9a-f]+)")


class LogError(Exception):
    pass


def read_events(path):
    """Returns the log as a list of exec, trap, pmpcfg and pmpaddr events."""
    events = []
    blocks = {}
    pending = None
    expect_insn = False
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("IN:"):
                expect_insn = True
                continue
            match = INSN.match(line)
            if match and expect_insn:
                pending = (int(match.group(1), 16), match.group(2))
                expect_insn = False
                continue
            match = EXEC.match(line)
            if match:
                host, pc, flags = match.group(1), int(match.group(2), 16), int(match.group(3), 16)
                if pending is not None and pending[0] == pc:
                    blocks[host] = pending
                pending = None
                # Blocks are shared between virtual aliases of one physical page, so a block
                # translated at one address can run at another without a new translation.
                if host not in blocks:
                    raise LogError(f"line {number}: executed block at {pc:#x} was never translated")
                events.append({"kind": "exec", "pc": pc, "bits": blocks[host][1],
                               "priv": (flags >> TB_FLAGS_PRIV_SHIFT) & 3, "dump": None,
                               "line": number})
                continue
            match = DUMP.match(line)
            if match and events and events[-1]["kind"] == "exec":
                if events[-1]["dump"] is None:
                    events[-1]["dump"] = {}
                events[-1]["dump"][match.group(1)] = int(match.group(2), 16)
                continue
            match = TRAP.match(line)
            if match:
                if match.group(1) != "0":
                    raise LogError(f"line {number}: asynchronous interrupt taken")
                events.append({"kind": "trap", "cause": int(match.group(2), 16),
                               "epc": int(match.group(3), 16), "tval": int(match.group(4), 16),
                               "line": number})
                pending = None
                continue
            match = PMPCFG.search(line)
            if match:
                events.append({"kind": "pmpcfg", "reg": int(match.group(1)),
                               "value": int(match.group(2), 16), "line": number})
                continue
            match = PMPADDR.search(line)
            if match:
                events.append({"kind": "pmpaddr", "index": int(match.group(1)),
                               "value": int(match.group(2), 16), "line": number})
    return events


def is_satp_write(bits):
    value = int(bits, 16)
    if len(bits) != 8 or value & 0x7f != 0x73:
        return False
    funct3 = (value >> 12) & 7
    return funct3 not in (0, 4) and (value >> 20) == CSR_SATP


def convert(events, entry, finish_pc):
    records = []
    pmp_config = [0] * PMP_ENTRIES
    pmp_address = [0] * PMP_ENTRIES
    priv = PRIV_M
    satp = 0
    started = False
    left_machine = False
    last = None      # exec event waiting for its outcome
    trap = None      # index of the trap record waiting for its handler
    changes_allowed = False
    satp_written = False

    def emit_transitions(new_priv, dump, where):
        nonlocal priv, satp, changes_allowed, satp_written, left_machine
        if dump is None and satp_written:
            raise LogError(f"line {where}: satp write not followed by a CPU state dump")
        if dump is not None and dump.get("satp", satp) != satp:
            if not satp_written:
                raise LogError(f"line {where}: satp changed without a satp write")
            satp = dump["satp"]
            records.append(f"S {satp:016x}")
        satp_written = False
        if new_priv != priv:
            if not changes_allowed:
                raise LogError(f"line {where}: privilege changed without a trap or return")
            priv = new_priv
            records.append(f"P {priv}")
            if priv != PRIV_M:
                left_machine = True
        changes_allowed = False

    def retire(event):
        nonlocal changes_allowed, satp_written
        records.append(f"I {event['priv']} {event['pc']:016x} {event['bits']}")
        value = int(event["bits"], 16)
        if value in (MRET, SRET):
            changes_allowed = True
        if is_satp_write(event["bits"]):
            satp_written = True

    def priv_after(event):
        """Privilege after a retired instruction, or None if the log cannot tell."""
        value = int(event["bits"], 16)
        if value not in (MRET, SRET):
            return event["priv"]
        if event["dump"] is None:
            return None
        status = event["dump"]["mstatus"]
        return (status >> 11) & 3 if value == MRET else (status >> 8) & 1

    for event in events:
        kind = event["kind"]
        if kind == "exec":
            if not started:
                if event["pc"] != entry:
                    continue
                started = True
            if last is not None:
                retire(last)
                if last["pc"] == finish_pc and last["priv"] == PRIV_M:
                    return records, pmp_config, pmp_address
                expected = priv_after(last)
                if trap is None and expected is not None and expected != event["priv"]:
                    raise LogError(f"line {event['line']}: block flags and mstatus disagree")
            if trap is not None:
                records[trap] = records[trap].replace("HANDLER", f"{event['pc']:016x}")
                trap = None
            if event["dump"] is not None and set(event["dump"]) != DUMP_FIELDS:
                raise LogError(f"line {event['line']}: incomplete CPU state")
            emit_transitions(event["priv"], event["dump"], event["line"])
            last = event
        elif kind == "trap" and started:
            if trap is not None:
                raise LogError(f"line {event['line']}: trap taken inside a trap handler entry")
            if last is not None and last["pc"] == event["epc"] and event["cause"] not in FETCH_FAULTS:
                fault_priv, bits = last["priv"], last["bits"]
            elif last is not None and last["pc"] == event["epc"]:
                raise LogError(f"line {event['line']}: fetch fault at an executed block")
            else:
                if last is not None:
                    retire(last)
                    fault_priv = priv_after(last)
                    if fault_priv is None:
                        raise LogError(f"line {event['line']}: fetch fault after a return needs -d cpu")
                else:
                    fault_priv = priv
                if event["cause"] not in FETCH_FAULTS:
                    raise LogError(f"line {event['line']}: cause {event['cause']} without a block")
                bits = "00000000"
                emit_transitions(fault_priv, None, event["line"])
            if fault_priv != priv:
                raise LogError(f"line {event['line']}: trap privilege does not match the trace")
            records.append(f"X {fault_priv} {event['epc']:016x} {bits} {event['cause']:02x} "
                           f"{event['tval']:016x} HANDLER")
            trap = len(records) - 1
            last = None
            changes_allowed = True
        elif kind in ("pmpcfg", "pmpaddr") and started:
            if left_machine:
                raise LogError(f"line {event['line']}: PMP written after leaving M mode")
            if kind == "pmpcfg":
                if event["reg"] % 2:
                    raise LogError(f"line {event['line']}: odd pmpcfg register on RV64")
                for byte in range(8):
                    index = event["reg"] * 4 + byte
                    value = (event["value"] >> (8 * byte)) & 0xff
                    if index >= PMP_ENTRIES:
                        if value:
                            raise LogError(f"line {event['line']}: PMP entry {index} is beyond 16")
                        continue
                    pmp_config[index] = value
            else:
                if event["index"] >= PMP_ENTRIES or event["value"] >> PMP_ADDR_BITS:
                    raise LogError(f"line {event['line']}: PMP address out of range")
                pmp_address[event["index"]] = event["value"]
    if last is not None and last["pc"] == finish_pc and last["priv"] == PRIV_M:
        retire(last)
        return records, pmp_config, pmp_address
    raise LogError("the program never reached the finisher store in M mode")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--pma", action="append", default=[],
                        help="base:size:x:c in hex, replaces the default RAM region")
    args = parser.parse_args()

    elf = Elf(args.elf)
    symbols = elf.symbols()
    if "finisher_store" not in symbols:
        print(f"FAIL {args.elf}: no finisher_store symbol", file=sys.stderr)
        return 1
    try:
        records, pmp_config, pmp_address = convert(read_events(args.log), elf.entry,
                                                   symbols["finisher_store"])
    except LogError as error:
        print(f"FAIL {args.log}: {error}", file=sys.stderr)
        return 1
    for record in records:
        if "HANDLER" in record:
            print(f"FAIL {args.log}: a trap has no handler", file=sys.stderr)
            return 1
    with open(args.trace, "w") as handle:
        handle.write("\n".join(records) + "\n")

    regions = DEFAULT_PMA
    if args.pma:
        regions = [tuple(int(field, 16) for field in text.split(":")) for text in args.pma]
    lines = [f"pmp {index} {pmp_config[index]:02x} {pmp_address[index]:016x}"
             for index in range(PMP_ENTRIES)]
    lines += [f"pma {base:016x} {size:016x} {x} {c}" for base, size, x, c in regions]
    with open(args.cfg, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
