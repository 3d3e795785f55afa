#!/usr/bin/env python3
# ============================================================================
# restart_gen.py
# Writes the restart-run programs of dv/tests/cases
# ============================================================================

"""Writes rrunN.S, loops of blocks whose branches go either way at random.

Each block draws a bit from a multiplicative generator and branches on it
to an alternate path in a line of its own, or falls through. Both paths
end with a jump to the next block, whose head also sits in a line of its
own, so the loop spans about two lines per block and holds more taken
sites than the L0 BTB. Many paths start with that jump, so a restart to
them is followed at once by a redirect of fetch. Heads and paths start at
drawn parcels, some with a 32-bit instruction at parcel 15. The output
depends only on the seed of each file.

Usage: restart_gen.py [output folder]
"""

import random
import sys
from pathlib import Path

# Files written, as name, seed, blocks and passes
PROGRAMS = [
    ("rrun1", 1, 24, 150),
    ("rrun2", 2, 28, 130),
    ("rrun3", 3, 20, 180),
]

# Registers the random body may write. s1 counts the passes, a0 holds the
# drawn bit, s2 and s3 the generator.
WIDE = ["a1", "a2", "a3", "a4", "a5", "a6", "a7", "t0", "t1", "t2", "t3", "t4"]
NARROW = ["a1", "a2", "a3", "a4", "a5"]


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.offset = 0
        self.rvc = False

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

    # A line of its own, entered at a drawn parcel. The bytes ahead of the
    # entry are never executed.
    def new_line(self, parcel):
        self.lines.append("  .balign 64")
        self.offset = 0
        if parcel:
            self.lines.append(f"  .space {2 * parcel}")
            self.offset = 2 * parcel

    def wide_op(self):
        r = self.rng
        rd = r.choice(WIDE)
        rs1 = r.choice(WIDE)
        kind = r.randrange(6)
        if kind == 0:
            text = f"add   {rd}, {rs1}, {r.choice(WIDE)}"
        elif kind == 1:
            text = f"xor   {rd}, {rs1}, {r.choice(WIDE)}"
        elif kind == 2:
            text = f"addi  {rd}, {rs1}, {r.randint(-64, 63)}"
        elif kind == 3:
            text = f"slli  {rd}, {rs1}, {r.randint(0, 63)}"
        elif kind == 4:
            text = f"srli  {rd}, {rs1}, {r.randint(0, 63)}"
        else:
            text = f"sub   {rd}, {rs1}, {r.choice(WIDE)}"
        self.put(text, 4)

    def narrow_op(self):
        r = self.rng
        kind = r.randrange(4)
        rd = r.choice(WIDE)
        if kind == 0:
            text = f"c.addi {rd}, {r.choice([i for i in range(-32, 32) if i != 0])}"
        elif kind == 1:
            text = f"c.mv  {rd}, {r.choice(WIDE)}"
        elif kind == 2:
            text = f"c.xor {r.choice(NARROW)}, {r.choice(NARROW)}"
        else:
            text = "c.nop"
        self.put(text, 2)

    def body(self, count):
        for _ in range(count):
            if self.rng.random() < 0.6:
                self.wide_op()
            else:
                self.narrow_op()


def entry_parcel(rng):
    """Parcel of a head or path start, often the last one of a window."""
    return rng.choice([15, 15, 31, 31, 14, 30, rng.randrange(32)])


def path(w, name, next_head, trap, lead=""):
    """Alternate or fall-through path of a block, ending at the next head."""
    r = w.rng
    if trap:
        # The trap site is the first instruction of the path, so a restart
        # to it is trapped before anything on the path retires
        w.label(lead)
        w.label(name, True)
        w.wide_op()
    elif r.random() < 0.45:
        w.label(name)
        w.put(f"j     {next_head}", 4)
        return
    else:
        w.label(name)
        # A 32-bit op at parcel 15 straddles into the next window
        if w.offset % 32 == 30:
            w.wide_op()
        w.body(r.randint(0, 3))
    w.put(f"j     {next_head}", 4)


def program(name, seed, blocks, passes):
    rng = random.Random(seed)
    w = Writer(rng)
    traps = set(rng.sample(range(blocks), 4))
    w.lines += [
        "/* ============================================================================",
        f" * {name}.S",
        " * Restarts to blocks in lines of their own, written by restart_gen.py",
        " * ============================================================================ */",
        "",
        '#include "common.h"',
        "",
        "  /* Padding ahead of aligned lines must keep its size */",
        "  .option norelax",
        "  program_start",
        "",
        f"  li    s1, {passes}",
        f"  li    s2, {rng.getrandbits(31) | 1}",
        "  li    s3, 0x5851f42d4c957f2d",
        "  j     pass_head",
        "",
        "  .balign 64",
        "  .globl stress_begin",
        "stress_begin:",
    ]

    # Heads and alternate paths in lines of their own, in a shuffled order
    pieces = []
    for index in range(blocks):
        pieces.append(("head", index))
        pieces.append(("alt", index))
    rng.shuffle(pieces)
    pieces.remove(("head", 0))
    pieces.insert(0, ("head", 0))
    trap_count = 0
    for kind, index in pieces:
        next_head = f"head_{index + 1}" if index + 1 < blocks else "pass_end"
        w.new_line(entry_parcel(rng))
        w.lines.append(f"  /* block {index}, {kind} */")
        if kind == "alt":
            path(w, f"alt_{index}", next_head, False)
            continue
        if index == 0:
            w.label("pass_head", True)
        w.label(f"head_{index}")
        w.put("mul   s2, s2, s3", 4)
        w.put("addi  s2, s2, 1", 4)
        w.put(f"srli  a0, s2, {rng.randint(33, 60)}", 4)
        w.put("andi  a0, a0, 1", 4)
        w.put(f"{rng.choice(['bnez', 'beqz'])}  a0, alt_{index}", 4)
        trap = index in traps
        path(w, f"trap_site_{trap_count}" if trap else f"fall_{index}", next_head, trap, f"fall_{index}")
        if trap:
            trap_count += 1

    w.new_line(0)
    w.label("pass_end", True)
    w.put("addi  s1, s1, -1", 4)
    w.put("bnez  s1, pass_head", 4)
    w.label("stress_end", True)
    w.put("nop", 4)
    w.mode(True)
    w.lines += [
        "",
        "  program_exit",
        "  skip_handler",
        "",
        "  /* Handler of the traps that the back end injects */",
        "  .balign 64",
        "  .globl irq_handler",
        "irq_handler:",
        "  nop",
        "  c.nop",
        "  nop",
        "  mret",
        "",
        "  program_data",
    ]
    return "\n".join(w.lines) + "\n"


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).parent / "cases"
    for name, seed, blocks, passes in PROGRAMS:
        (folder / f"{name}.S").write_text(program(name, seed, blocks, passes))


if __name__ == "__main__":
    main()
