#!/usr/bin/env python3
import argparse
import random
import sys

MASK = (1 << 64) - 1


class Function:
    def __init__(self, name, chunks, align):
        self.name = name
        self.chunks = chunks
        self.align = align


def make_function(rng, name, body_bytes, cold_bytes, children):
    chunks = []
    size = 0
    while size < body_bytes:
        kind = rng.choices(["alu", "skip", "jump", "loop", "call"],
                           weights=[3, 4, 8, 1, 0.5 if children else 0])[0]
        chunk = {"kind": kind, "step": rng.choice([i for i in range(-32, 32) if i]),
                 "bit": rng.randrange(4), "count": rng.randrange(2, 5),
                 "shift": rng.randrange(1, 31)}
        if kind == "jump":
            chunk["cold"] = rng.randrange(cold_bytes // 2, cold_bytes + 1) & ~1
            size += chunk["cold"]
        if kind == "call":
            chunk["callee"] = rng.choice(children)
        chunks.append(chunk)
        size += 14
    return Function(name, chunks, rng.choice([2, 4, 4, 8, 64]))


def emit_cold(rng, lines, length):
    while length >= 4:
        if rng.random() < 0.4:
            lines.append(f"  c.addi a3, {rng.randrange(1, 31)}")
            length -= 2
        else:
            lines.append(f"  addi a3, a3, {rng.randrange(32, 2047)}")
            length -= 4
    if length:
        lines.append("  c.nop")


def emit_function(rng, function, lines):
    lines.append(f"  .balign {function.align}")
    lines.append(f"{function.name}:")
    calls = any(chunk["kind"] == "call" for chunk in function.chunks)
    if calls:
        lines.append("  addi sp, sp, -16")
        lines.append("  sd ra, 8(sp)")
    for index, chunk in enumerate(function.chunks):
        label = f"{function.name}_{index}"
        lines.append(f"  addi a5, a5, {chunk['step']}")
        if chunk["kind"] == "alu":
            lines.append(f"  srli t2, a4, {chunk['shift']}")
            lines.append("  xor a4, a4, t2")
            lines.append("  add a4, a4, a5")
        elif chunk["kind"] == "skip":
            lines.append(f"  andi t0, a5, {1 << chunk['bit']}")
            lines.append(f"  bnez t0, {label}_skip")
            lines.append("  xor a4, a4, a5")
            lines.append("  slli a4, a4, 1")
            lines.append(f"{label}_skip:")
            lines.append("  add a4, a4, a5")
        elif chunk["kind"] == "jump":
            lines.append("  xor a4, a4, a5")
            lines.append(f"  j {label}_end")
            emit_cold(rng, lines, chunk["cold"])
            lines.append(f"{label}_end:")
        elif chunk["kind"] == "loop":
            lines.append(f"  li t1, {chunk['count']}")
            lines.append(f"{label}_loop:")
            lines.append("  addi a4, a4, 3")
            lines.append("  addi t1, t1, -1")
            lines.append(f"  bnez t1, {label}_loop")
        elif chunk["kind"] == "call":
            lines.append(f"  call {chunk['callee'].name}")
    if calls:
        lines.append("  ld ra, 8(sp)")
        lines.append("  addi sp, sp, 16")
    lines.append("  ret")


# Model of the emitted code, whose result the program checks
def run_function(function, state):
    a4, a5 = state
    for chunk in function.chunks:
        a5 = (a5 + chunk["step"]) & MASK
        kind = chunk["kind"]
        if kind == "alu":
            a4 = (a4 ^ (a4 >> chunk["shift"])) & MASK
            a4 = (a4 + a5) & MASK
        elif kind == "skip":
            if not a5 & (1 << chunk["bit"]):
                a4 = ((a4 ^ a5) << 1) & MASK
            a4 = (a4 + a5) & MASK
        elif kind == "jump":
            a4 ^= a5
        elif kind == "loop":
            a4 = (a4 + 3 * chunk["count"]) & MASK
        elif kind == "call":
            a4, a5 = run_function(chunk["callee"], (a4, a5))
    return a4, a5


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--functions", type=int, required=True)
    parser.add_argument("--function-bytes", type=int, required=True)
    parser.add_argument("--cold-bytes", type=int, required=True)
    parser.add_argument("--leaves", type=int, default=16)
    parser.add_argument("--calls", type=int, required=True)
    parser.add_argument("--dispatch", choices=["direct", "table"], required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # FUNCTIONS
    leaves = [make_function(rng, f"leaf_{i}", args.function_bytes // 4, args.cold_bytes, [])
              for i in range(args.leaves)]
    functions = [make_function(rng, f"func_{i}",
                               rng.randrange(args.function_bytes // 2, 3 * args.function_bytes // 2),
                               args.cold_bytes, leaves)
                 for i in range(args.functions)]
    layout = leaves + functions
    rng.shuffle(layout)

    # CALL ORDER
    if args.dispatch == "direct":
        order = []
        while len(order) < args.calls:
            permutation = list(functions)
            rng.shuffle(permutation)
            order.extend(permutation)
        order = order[:args.calls]
    else:
        table = list(functions)
        rng.shuffle(table)
        order = [table[i % len(table)] for i in range(args.calls)]

    state = (0x1234_5678_9abc_def0, 0x0f0f_0f0f_0000_0001)
    for function in order:
        state = run_function(function, state)
    expected = state[0]

    lines = ["  .option rvc", "  .text", "  .globl main", "  .balign 4", "main:",
             "  addi sp, sp, -16", "  sd ra, 8(sp)",
             "  li a4, 0x123456789abcdef0", "  li a5, 0x0f0f0f0f00000001"]
    if args.dispatch == "direct":
        for function in order:
            lines.append(f"  call {function.name}")
    else:
        lines += ["  li s2, %d" % args.calls,
                  "main_pass:",
                  "  la s1, call_table",
                  "  li s3, %d" % len(table),
                  "main_call:",
                  "  ld t0, 0(s1)",
                  "  jalr t0",
                  "  addi s2, s2, -1",
                  "  beqz s2, main_done",
                  "  addi s1, s1, 8",
                  "  addi s3, s3, -1",
                  "  bnez s3, main_call",
                  "  j main_pass",
                  "main_done:"]
    lines += ["  li t0, 0x%016x" % expected,
              "  li a0, 0",
              "  beq a4, t0, main_exit",
              "  li a0, 1",
              "main_exit:",
              "  ld ra, 8(sp)",
              "  addi sp, sp, 16",
              "  ret"]
    for function in layout:
        emit_function(rng, function, lines)
    if args.dispatch == "table":
        lines += ["  .section .rodata", "  .balign 8", "call_table:"]
        lines += [f"  .dword {function.name}" for function in table]
    with open(args.out, "w") as handle:
        handle.write("# Generated by gen_callgraph.py with seed %d. Do not edit.\n" % args.seed)
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
