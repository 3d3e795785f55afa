#!/usr/bin/env python3
# ============================================================================
# long_gen.py
# Writes the long hot-loop programs of dv/tests/cases
# ============================================================================

"""Writes hotlN.S, hot loops whose bodies are built of blocks of 12 to 20
instructions. Every block but the last ends with a taken jump or a taken
forward branch to the next block, which starts at a drawn parcel of a later
line, and the last block closes the loop with a backward branch to
loop_head. 16-bit instructions are mixed in, and no instruction pair of the
body can fuse. Each kind adds its own instructions to the body: a CSR read,
a stack adjustment with a net delta per pass, a vsetvl ahead of a vector
add, or an inner loop of one block. The pass count covers a warm-up of
8,000 cycles and 21,000 measured cycles at six uops per cycle. The output
depends only on the seed of each file.

Usage: long_gen.py [output folder]
"""

import random
import sys
from pathlib import Path

LINE = 64

# Registers the random ops may write. s0 counts the passes, s1 the inner
# loop, a6 and a7 hold the vsetvl operands.
WIDE = ["a1", "a2", "a3", "a4", "a5", "t0", "t1", "t2", "t3", "t4", "s4", "s5", "s6", "s7"]
NARROW = ["a1", "a2", "a3", "a4", "a5"]

# Cycles of the warm-up and of the measurement, at six uops per cycle
WARM_CYCLES = 8000
MEASURED_CYCLES = 21000

# Files written, as name, seed, kind, blocks of the outer body and the range
# of its uop count
PROGRAMS = [
    ("hotl1", 131, "plain", 5, (66, 80)),
    ("hotl2", 137, "plain", 12, (180, 200)),
    ("hotl3", 139, "rom", 4, (52, 62)),
    ("hotl4", 149, "stack", 4, (52, 62)),
    ("hotl5", 151, "vsetvl", 4, (52, 62)),
    ("hotl6", 157, "nested", 5, (66, 80)),
]

DESCRIPTIONS = {
    "plain": "Hot loop of {uops} uops in {blocks} blocks",
    "rom": "Hot loop of {uops} uops in {blocks} blocks with a CSR read",
    "stack": "Hot loop of {uops} uops in {blocks} blocks, sp moved by -16 a pass",
    "vsetvl": "Hot loop of {uops} uops in {blocks} blocks with a vsetvl",
    "nested": "Hot loop of {uops} uops around an inner loop of {inner} uops",
}

# Trips of the inner loop of the nested kind
INNER_TRIPS = 8


class Writer:
    def __init__(self, rng, head_parcel):
        self.rng = rng
        self.lines = []
        self.offset = 2 * head_parcel
        if head_parcel:
            self.lines.append(f"  .fill {head_parcel}, 2, 0x0001")
        self.rvc = False
        self.where = {}
        self.branches = []

    def mode(self, rvc):
        if rvc != self.rvc:
            self.lines.append("  .option rvc" if rvc else "  .option norvc")
            self.rvc = rvc

    def put(self, text, size):
        self.mode(size == 2)
        self.lines.append("  " + text)
        self.offset += size

    def label(self, name, exported=False):
        if exported:
            self.lines.append(f"  .globl {name}")
        self.lines.append(f"{name}:")
        self.where[name] = self.offset

    def comment(self, text):
        self.lines.append(f"  /* {text} */")

    # Never executed, so the padding holds c.nop
    def pad_to_line(self, parcel):
        gap = (-self.offset) % LINE + 2 * parcel
        if gap == 0:
            gap = LINE + 2 * parcel
        self.lines.append(f"  .fill {gap // 2}, 2, 0x0001")
        self.offset += gap

    # No op below can start a fusion pair (no lui, auipc, slli or load)
    def wide_op(self):
        r = self.rng
        rd = r.choice(WIDE)
        rs1 = r.choice(WIDE)
        rs2 = r.choice(WIDE)
        kind = r.randrange(10)
        if kind == 0:
            text = f"add   {rd}, {rs1}, {rs2}"
        elif kind == 1:
            text = f"xor   {rd}, {rs1}, {rs2}"
        elif kind == 2:
            text = f"or    {rd}, {rs1}, {rs2}"
        elif kind == 3:
            text = f"addi  {rd}, {rs1}, {r.randint(-64, 63)}"
        elif kind == 4:
            text = f"xori  {rd}, {rs1}, {r.randint(-64, 63)}"
        elif kind == 5:
            text = f"srli  {rd}, {rs1}, {r.randint(0, 63)}"
        elif kind == 6:
            text = f"addiw {rd}, {rs1}, {r.randint(-64, 63)}"
        elif kind == 7:
            text = f"mul   {rd}, {rs1}, {rs2}"
        elif kind == 8:
            text = f"sltu  {rd}, {rs1}, {rs2}"
        else:
            text = f"sub   {rd}, {rs1}, {rs2}"
        self.put(text, 4)

    def narrow_op(self):
        r = self.rng
        kind = r.randrange(7)
        rd = r.choice(WIDE)
        if kind == 0:
            imm = r.choice([i for i in range(-32, 32) if i != 0])
            text = f"c.addi {rd}, {imm}"
        elif kind == 1:
            text = f"c.li  {rd}, {r.randint(-32, 31)}"
        elif kind == 2:
            text = f"c.mv  {rd}, {r.choice(WIDE)}"
        elif kind == 3:
            text = f"c.add {rd}, {r.choice(WIDE)}"
        elif kind == 4:
            text = f"c.xor {r.choice(NARROW)}, {r.choice(NARROW)}"
        elif kind == 5:
            text = f"c.or  {r.choice(NARROW)}, {r.choice(NARROW)}"
        else:
            text = f"c.sub {r.choice(NARROW)}, {r.choice(NARROW)}"
        self.put(text, 2)

    def random_op(self):
        if self.rng.random() < 0.7:
            self.wide_op()
        else:
            self.narrow_op()

    # Taken jump or forward branch on s0, which is at least 1 in the body.
    # A compressed branch is written as c.bnez and checked for range once
    # the target is placed.
    def forward(self, target):
        kind = self.rng.randrange(4)
        if kind == 0:
            self.put(f"j     {target}", 4)
        elif kind == 1:
            self.put(f"c.j   {target}", 2)
        elif kind == 2:
            self.put(f"bnez  s0, {target}", 4)
        else:
            self.branches.append((self.offset, target))
            self.put(f"c.bnez s0, {target}", 2)

    def check_ranges(self):
        for offset, target in self.branches:
            distance = self.where[target] - offset
            if not -256 <= distance < 256:
                return False
        return True


def body(w, kind, sizes, inner_size):
    """The blocks of the loop. Returns the uops of one pass and those
    outside the inner loop."""
    r = w.rng
    uops = 0
    inner_uops = 0
    count = len(sizes)
    inner_block = count // 2 if kind == "nested" else -1
    for index, size in enumerate(sizes):
        name = "loop_head" if index == 0 else f"block{index}"
        following = "loop_head" if index == count - 1 else f"block{index + 1}"
        if index > 0:
            w.pad_to_line(r.randrange(LINE // 2))
        w.comment(f"block {index}, {size} instructions")
        w.label(name, exported=True)

        # Instructions of the kind, placed among the random ops
        special = {}
        if kind == "rom" and index == 1:
            special[r.randrange(2, size - 3)] = ("csrr  a1, mscratch", 4, 2)
        if kind == "stack" and index == 2:
            special[r.randrange(2, size - 3)] = ("addi  sp, sp, -16", 4, 1)
        if kind == "vsetvl" and index == 0:
            special[r.randrange(1, size - 3)] = ("vsetvl t5, a6, a7", 4, 1)
        if kind == "vsetvl" and index == 2:
            special[r.randrange(1, size - 3)] = ("vadd.vv v8, v16, v24", 4, 1)
        if index == inner_block:
            special[size - 2] = (f"li    s1, {INNER_TRIPS}", 4, 1)
        if index == count - 1:
            special[size - 2] = ("addi  s0, s0, -1", 4, 1)

        for position in range(size - 1):
            if position in special:
                text, length, parts = special[position]
                w.put(text, length)
                uops += parts
            else:
                w.random_op()
                uops += 1

        if index == count - 1:
            w.put("bnez  s0, loop_head", 4)
            uops += 1
            continue
        if index != inner_block:
            w.forward(following)
            uops += 1
            continue

        # Inner loop on a later line, left by falling through into the rest
        # of the outer block
        w.put("j     inner_head", 4)
        uops += 1
        w.pad_to_line(r.randrange(LINE // 2))
        w.comment(f"inner loop, {inner_size} instructions, {INNER_TRIPS} trips")
        w.label("inner_head", exported=True)
        decrement = r.randrange(1, inner_size - 2)
        for position in range(inner_size - 1):
            if position == decrement:
                w.put("addi  s1, s1, -1", 4)
            else:
                w.random_op()
        w.put("bnez  s1, inner_head", 4)
        inner_uops = INNER_TRIPS * inner_size
        uops += inner_uops
        rest = r.randint(12, 20)
        w.comment(f"rest of block {index}, {rest} instructions")
        for _ in range(rest - 1):
            w.random_op()
        w.forward(following)
        uops += rest
    return uops, uops - inner_uops


def program(name, seed, kind, blocks, uop_range):
    rng = random.Random(seed)
    inner_size = rng.randint(12, 16) if kind == "nested" else 0
    head_parcel = rng.randrange(LINE // 2)
    low, high = uop_range
    while True:
        sizes = [rng.randint(12, 20) for _ in range(blocks)]
        w = Writer(rng, head_parcel)
        uops, outer_uops = body(w, kind, sizes, inner_size)
        if low <= outer_uops <= high and w.check_ranges():
            break
    passes = -(-(WARM_CYCLES + MEASURED_CYCLES) * 6 // uops) + 60
    title = DESCRIPTIONS[kind].format(uops=uops, blocks=blocks, inner=inner_size)
    out = [
        "/* " + "=" * 76,
        f" * {name}.S",
        f" * {title}, written by long_gen.py",
        " * " + "=" * 76 + " */",
        "",
        '#include "common.h"',
        "",
        "  program_start",
        "",
        f"  li    s0, {passes}",
    ]
    if kind == "vsetvl":
        out += ["  li    a6, 64", "  li    a7, 0xD0", "  vsetvli t5, a6, e32, m1, ta, ma"]
    out += [
        "  j     loop_head",
        "",
        "  .balign 64",
        "  .option push",
        "  .option norelax",
        "  .option norvc",
    ]
    out += w.lines
    out += [
        "  .option pop",
        "",
        "  program_exit",
        "  skip_handler",
        "  program_data",
        "",
    ]
    return "\n".join(out), uops, passes


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).parent / "cases"
    for name, seed, kind, blocks, uop_range in PROGRAMS:
        text, uops, passes = program(name, seed, kind, blocks, uop_range)
        (folder / f"{name}.S").write_text(text)
        print(f"{name}: {kind}, {uops} uops a pass, {passes} passes")


if __name__ == "__main__":
    main()
