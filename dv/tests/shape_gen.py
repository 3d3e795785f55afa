#!/usr/bin/env python3
# ============================================================================
# shape_gen.py
# Writes the random-shape loop programs of dv/tests/cases
# ============================================================================

"""Writes shapeN.S (loops only), shapefN.S (loops with illegal words),
shapewN.S (loops whose code the program rewrites between passes) and
shapeaN.S (loops of two address spaces at one virtual address).

Every block is a counted loop whose head, skip branch and closing branch
sit at drawn parcels of their 32-byte windows, most often with the branch
ending at parcel 13 or 14 and an instruction at parcel 15 behind it. Some
blocks hold a run of 32-bit ops that straddles every window end. The
directions come from a multiplicative generator in the program, so the
predictors keep missing. In shapewN each block holds a site of 4 to 8 bytes
near a window end with two layouts, which move a branch or turn it into
other instructions, and each pass ends by writing one of them into every
site and running fence.i. The output depends only on the seed of each file.

Usage: shape_gen.py [output folder]
"""

import random
import sys
from pathlib import Path

WINDOW = 32

# Registers the random body may write. s0 counts the block's loop, s1 the
# passes, a0 holds the drawn bit, s2 and s3 the generator.
WIDE = ["a1", "a2", "a3", "a4", "a5", "a6", "a7", "t0", "t1", "t2", "t3", "t4", "s4", "s5", "s6", "s7"]
NARROW = ["a1", "a2", "a3", "a4", "a5"]

# Illegal words of doc/uop.rst, section 11, by length
ILLEGAL_16 = [0x0000, 0x0004, 0x8000, 0x2001, 0x9C41]
ILLEGAL_32 = [0x0000000B, 0x0000702B, 0x04000033, 0x0000A063, 0xFFFFFFFF, 0x0000001F, 0x0000007F]

# Files written, as name, seed, blocks, passes and kind: plain, illegal
# words drawn, illegal words in every block at parcel (block mod 16), 32
# bits in the first sixteen blocks and 16 bits in the next sixteen,
# rewritten sites, rewritten sites whose layouts stay inside their window,
# or every branch ending at parcel 14 ahead of a 32-bit instruction and
# every loop head and skip target a 32-bit instruction at parcel 15
PROGRAMS = [
    ("shape1", 11, 12, 120, None),
    ("shape2", 23, 14, 110, None),
    ("shape3", 37, 10, 140, None),
    ("shape4", 41, 16, 90, None),
    ("shapef1", 53, 10, 40, "drawn"),
    ("shapef2", 67, 12, 36, "drawn"),
    ("shapef3", 71, 9, 44, "drawn"),
    ("shapef4", 83, 32, 12, "sweep"),
    ("shapew1", 97, 12, 100, "rewrite"),
    ("shapew2", 101, 14, 90, "rewrite"),
    ("shapew3", 103, 12, 100, "inside"),
    ("shapet1", 109, 12, 110, "tail"),
    ("shapet2", 113, 16, 90, "tail"),
]

# Programs of two address spaces, as name, seed, blocks and passes per entry
ASID_PROGRAMS = [
    ("shapea1", 107, 10, 6),
]

# Register numbers of the ABI names used in the sites
REGISTERS = {"zero": 0, "t0": 5, "t1": 6, "t2": 7, "s0": 8, "s1": 9, "a0": 10, "a1": 11, "a2": 12, "a3": 13,
             "a4": 14, "a5": 15, "a6": 16, "a7": 17, "s4": 20, "s5": 21, "s6": 22, "s7": 23, "t3": 28, "t4": 29}


def encode_branch(nonzero, register, offset):
    """bnez or beqz, B format."""
    o = offset & 0x1FFF
    return (((o >> 12) & 1) << 31 | ((o >> 5) & 0x3F) << 25 | REGISTERS[register] << 15 | int(nonzero) << 12 |
            ((o >> 1) & 0xF) << 8 | ((o >> 11) & 1) << 7 | 0x63)


def encode_compressed_branch(nonzero, register, offset):
    """c.bnez or c.beqz, CB format."""
    if not -256 <= offset < 256:
        raise ValueError(f"c.b offset {offset} out of range")
    o = offset & 0x1FF
    return ((6 + int(nonzero)) << 13 | ((o >> 8) & 1) << 12 | ((o >> 3) & 3) << 10 | (REGISTERS[register] - 8) << 7 |
            ((o >> 6) & 3) << 5 | ((o >> 1) & 3) << 3 | ((o >> 5) & 1) << 2 | 1)


def encode_addi(rd, rs1, imm):
    return (imm & 0xFFF) << 20 | REGISTERS[rs1] << 15 | REGISTERS[rd] << 7 | 0x13


def encode_compressed_addi(rd, imm):
    return ((imm >> 5) & 1) << 12 | REGISTERS[rd] << 7 | (imm & 0x1F) << 2 | 1


# Site layouts, as the parcel of the first byte and two lists of pieces
# (kind, bytes) with kinds branch, alu and nop. The pieces of each layout
# add up to the same length.
SITES = [
    (15, [("cbranch", 2), ("nop", 2)], [("alu", 4)]),
    (14, [("branch", 4)], [("calu", 2), ("calu", 2)]),
    (13, [("branch", 4), ("calu", 2)], [("calu", 2), ("alu", 4)]),
    (14, [("branch", 4), ("nop", 2)], [("calu", 2), ("alu", 4)]),
    (13, [("calu", 2), ("branch", 4)], [("alu", 4), ("cbranch", 2)]),
    (15, [("branch", 4)], [("cbranch", 2), ("calu", 2)]),
    (13, [("branch", 4), ("alu", 4)], [("calu", 2), ("calu", 2), ("branch", 4)]),
]
INSIDE = [SITES[1], SITES[2], SITES[4]]


class Writer:
    def __init__(self, rng, prefix=""):
        self.rng = rng
        self.prefix = prefix
        self.lines = []
        self.offset = 0
        self.rvc = False
        self.labels = 0
        self.where = {}
        self.sites = []
        self.tail = False

    def parcel(self):
        return (self.offset % WINDOW) // 2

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

    def local(self):
        self.labels += 1
        return f".L{self.prefix}shape{self.labels}"

    def comment(self, text):
        self.lines.append(f"  /* {text} */")

    # ALU ops of the body
    def wide_op(self):
        r = self.rng
        rd = r.choice(WIDE)
        rs1 = r.choice(WIDE + ["s2"])
        rs2 = r.choice(WIDE + ["s2"])
        kind = r.randrange(11)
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
            text = f"slli  {rd}, {rs1}, {r.randint(0, 63)}"
        elif kind == 6:
            text = f"srli  {rd}, {rs1}, {r.randint(0, 63)}"
        elif kind == 7:
            text = f"addiw {rd}, {rs1}, {r.randint(-64, 63)}"
        elif kind == 8:
            text = f"mul   {rd}, {rs1}, {rs2}"
        elif kind == 9:
            text = f"sltu  {rd}, {rs1}, {rs2}"
        else:
            text = f"sub   {rd}, {rs1}, {rs2}"
        self.put(text, 4)

    def narrow_op(self):
        r = self.rng
        kind = r.randrange(8)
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
            text = f"c.slli {rd}, {r.randint(1, 63)}"
        elif kind == 5:
            text = f"c.xor {r.choice(NARROW)}, {r.choice(NARROW)}"
        elif kind == 6:
            text = f"c.and {r.choice(NARROW)}, {r.choice(NARROW)}"
        else:
            text = "c.nop"
        self.put(text, 2)

    def body(self, count, wide_share=0.7):
        for _ in range(count):
            if self.rng.random() < wide_share:
                self.wide_op()
            else:
                self.narrow_op()

    # Random ops up to a parcel of the current or next window
    def pad_to(self, parcel):
        while self.parcel() != parcel:
            distance = (2 * parcel - self.offset % WINDOW) % WINDOW
            if distance >= 4 and self.rng.random() < 0.7:
                self.wide_op()
            else:
                self.narrow_op()

    # Instruction at parcel 15 behind a branch ending at 13 or 14
    def tail_op(self):
        if self.rng.random() < 0.7 or self.tail:
            self.wide_op()
        else:
            self.narrow_op()


def branch_end(rng):
    """Parcel at which a shaped branch ends, and its width."""
    end = rng.choices([13, 14, 15, rng.randrange(16)], weights=[4, 5, 2, 3])[0]
    wide = rng.random() < 0.65
    return end, wide


def place_branch(w, end, wide):
    """Pads so that the branch that follows ends at parcel end. A wide
    branch that would start at parcel 15 of the previous window straddles."""
    start = (end - 1) % 16 if wide else end
    w.pad_to(start)


def block(w, index, illegal):
    r = w.rng
    head = f"{w.prefix}block{index}_head"
    skip = w.local()
    w.comment(f"block {index}")

    # Loop count of 1 to 4 and the head at a drawn parcel
    shift = 20 + (index * 7) % 36
    w.put(f"srli  s0, s2, {shift}", 4)
    w.put("andi  s0, s0, 3", 4)
    w.put("addi  s0, s0, 1", 4)
    head_parcel = r.choices([0, 1, 7, 13, 14, 15, r.randrange(16)], weights=[2, 1, 1, 2, 2, 4, 3])[0]
    w.pad_to(15 if w.tail else head_parcel)
    w.label(head, exported=True)
    if index % 3 == 0:
        w.label(f"{w.prefix}trap_site_{index // 3}", exported=True)
    w.tail_op()
    w.put("mul   s2, s2, s3", 4)
    w.put("addi  s2, s2, 1", 4)
    w.put("c.addi s0, -1", 2)
    w.body(r.randint(0, 4))

    # Run of 32-bit ops from an odd parcel, which straddles every window end
    if r.random() < 0.4:
        w.pad_to(r.choice([1, 3, 9, 13, 15]))
        for _ in range(r.randint(8, 16)):
            w.wide_op()

    # Illegal word, taken on every iteration
    if illegal == "sweep" or (illegal == "drawn" and r.random() < 0.6):
        if illegal == "sweep":
            w.pad_to(index % 16)
            wide = (index // 16) % 2 == 0
        else:
            w.pad_to(r.choices([0, 1, 13, 14, 15, r.randrange(16)], weights=[2, 1, 1, 2, 4, 3])[0])
            wide = r.random() < 0.6
        if wide:
            w.put(f".4byte 0x{r.choice(ILLEGAL_32):08x}", 4)
        else:
            w.put(f".2byte 0x{r.choice(ILLEGAL_16):04x}", 2)
        w.tail_op()

    # Skip branch taken on a drawn bit, to a later point of the loop body
    # or out of the loop to the next block
    w.put(f"srli  a0, s2, {33 + r.randrange(28)}", 4)
    w.put("andi  a0, a0, 1", 4)
    end, wide = branch_end(r)
    place_branch(w, 14 if w.tail else end, wide)
    out = r.random() < 0.3
    target = f"{w.prefix}block{index}_out" if out else skip
    if wide:
        w.put(f"beqz  a0, {target}", 4)
    else:
        w.put(f"c.beqz a0, {target}", 2)
    w.tail_op()
    if illegal in ("rewrite", "inside"):
        w.put(f"srli  a0, s2, {20 + r.randrange(28)}", 4)
        w.put("andi  a0, a0, 1", 4)
        site(w, index, target, INSIDE if illegal == "inside" else SITES)
    w.body(r.randint(1, 6))
    if not out:
        parcel = r.choice([0, 14, 15, r.randrange(16)])
        w.pad_to(15 if w.tail else parcel)
    w.label(skip)
    w.tail_op()

    # Closing branch
    end, wide = branch_end(r)
    place_branch(w, 14 if w.tail else end, wide)
    if wide:
        w.put(f"bnez  s0, {head}", 4)
    else:
        w.put(f"c.bnez s0, {head}", 2)
    w.label(f"{w.prefix}block{index}_out")
    w.tail_op()


def site_piece(w, kind, size, offset, target):
    """Halfwords of one piece of a site at byte offset, the branch resolved
    later against its target label."""
    r = w.rng
    rd = r.choice(WIDE)
    if kind == "nop":
        return [0x0001]
    if kind == "calu":
        return [encode_compressed_addi(rd, r.choice([i for i in range(-32, 32) if i != 0]))]
    if kind == "alu":
        word = encode_addi(rd, r.choice(WIDE), r.randint(-2048, 2047))
        return [word & 0xFFFF, word >> 16]
    return [(kind, offset, target)] + ([None] if size == 4 else [])


def site(w, index, target, shapes):
    """A site of two layouts at a window end, the first one in place."""
    r = w.rng
    start, first, second = r.choice(shapes)
    w.pad_to(start)
    name = f".Lsite{index}"
    w.label(name)
    layouts = []
    for pieces in (first, second):
        halfwords = []
        offset = w.offset
        for kind, size in pieces:
            halfwords += site_piece(w, kind, size, offset, target)
            offset += size
        layouts.append(halfwords)
    w.lines.append(("site", len(w.sites)))
    w.offset += 2 * len(layouts[0])
    w.sites.append((name, layouts))


def resolve_site(w, halfwords):
    """Branch pieces encoded once their targets are placed."""
    out = []
    for k, value in enumerate(halfwords):
        if isinstance(value, tuple):
            kind, offset, target = value
            distance = w.where[target] - offset
            if kind == "cbranch":
                out.append(encode_compressed_branch(True, "a0", distance))
            else:
                word = encode_branch(True, "a0", distance)
                out += [word & 0xFFFF, word >> 16]
        elif value is not None:
            out.append(value)
    return out


def rewrite_pass(w):
    """Writes a drawn layout into every site, then fence.i."""
    lines = ["  /* site layouts of the next pass */"]
    for number, (name, layouts) in enumerate(w.sites):
        lines += [
            f"  la    t0, {name}",
            f"  la    t1, .Llayout{number}",
            f"  srli  a0, s2, {24 + number % 30}",
            "  andi  a0, a0, 1",
            "  slli  a0, a0, 3",
            "  add   t1, t1, a0",
        ]
        for k in range(len(layouts[0])):
            lines += [f"  lhu   t2, {2 * k}(t1)", f"  sh    t2, {2 * k}(t0)"]
    lines.append("  fence.i")
    return lines


def layout_table(w):
    lines = ["", "  .section .data", "  .balign 8"]
    for number, (name, layouts) in enumerate(w.sites):
        lines.append(f".Llayout{number}:")
        for halfwords in layouts:
            words = resolve_site(w, halfwords)
            words += [0x0001] * (4 - len(words))
            lines.append("  .2byte " + ", ".join(f"0x{h:04x}" for h in words))
    return lines


def program(name, seed, blocks, passes, illegal):
    rng = random.Random(seed)
    w = Writer(rng)
    w.tail = illegal == "tail"
    kind = {"drawn": "with illegal words", "sweep": "with illegal words", "rewrite": "of rewritten loops",
            "inside": "of rewritten loops"}.get(illegal, "of loops")
    out = [
        "/* " + "=" * 76,
        f" * {name}.S",
        f" * Random-shape stress {kind}, written by shape_gen.py",
        " * " + "=" * 76 + " */",
        "",
        '#include "common.h"',
        "",
        "  program_start",
        "",
        f"  li    s1, {passes}",
        f"  li    s2, {rng.randrange(1, 1 << 31)}",
        "  li    s3, 0x5851f42d4c957f2d",
        "  j     pass_head",
        "",
        "  .balign 64",
        "  .option push",
        "  .option norvc",
    ]
    w.label("stress_begin", exported=True)
    w.label("pass_head", exported=True)
    for index in range(blocks):
        block(w, index, illegal)
    w.comment("pass loop")
    w.put("addi  s1, s1, -1", 4)
    end, wide = branch_end(rng)
    place_branch(w, end, wide)
    w.put("beqz  s1, pass_done", 4)
    w.mode(False)
    if w.sites:
        w.lines += rewrite_pass(w)
    w.put("j     pass_head", 4)
    w.label("stress_end", exported=True)
    w.mode(False)
    for line in w.lines:
        if isinstance(line, tuple):
            halfwords = resolve_site(w, w.sites[line[1]][1][0])
            out.append("  .2byte " + ", ".join(f"0x{h:04x}" for h in halfwords))
        else:
            out.append(line)
    out += [
        "  .option pop",
        "",
        "pass_done:",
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
    ]
    if w.sites:
        out += layout_table(w)
    out += [
        "",
        "  program_data",
        "",
    ]
    return "\n".join(out)


def space_body(rng, prefix, blocks, passes):
    """One address space's loops, entered at the start of its page and left
    by ecall once its passes are done."""
    w = Writer(rng, prefix)
    lines = [
        "  .option push",
        "  .option norvc",
        f"  li    s1, {passes}",
        "  li    s3, 0x5851f42d4c957f2d",
        f"  j     {prefix}pass_head",
        "  .balign 64",
    ]
    w.label(f"{prefix}pass_head", exported=True)
    for index in range(blocks):
        block(w, index, None)
    w.comment("pass loop")
    w.put("addi  s1, s1, -1", 4)
    end, wide = branch_end(rng)
    place_branch(w, end, wide)
    w.put(f"bnez  s1, {prefix}pass_head", 4)
    w.put("ecall", 4)
    w.mode(False)
    return lines + w.lines + ["  .option pop"]


def program_asid(name, seed, blocks, passes):
    """Loops of two address spaces at one virtual address, entered in turn
    from machine mode, the way asid.S does with straight code."""
    rng = random.Random(seed)
    out = [
        "/* " + "=" * 76,
        f" * {name}.S",
        " * Random-shape loops of two address spaces, written by shape_gen.py",
        " * " + "=" * 76 + " */",
        "",
        '#include "common.h"',
        "",
        "#define CODE_VA   0x40000000",
        "#define CODE_A    0x80010000",
        "#define CODE_B    0x80011000",
        "#define ROOT_A    0x80020000",
        "#define LEVEL1_A  0x80021000",
        "#define LEVEL0_A  0x80022000",
        "#define ROOT_B    0x80023000",
        "#define LEVEL1_B  0x80024000",
        "#define LEVEL0_B  0x80025000",
        "#define SATP_A    (SATP_SV39 | (1 << 44) | (ROOT_A >> 12))",
        "#define SATP_B    (SATP_SV39 | (2 << 44) | (ROOT_B >> 12))",
        "",
        "  program_start",
        "",
        "  li    s10, 16",
        f"  li    s2, {rng.randrange(1, 1 << 31)}",
        "  li    s8, SATP_A",
        "  li    s9, SATP_B",
        "  li    t0, MSTATUS_MPP",
        "  csrc  mstatus, t0",
        "",
        "enter:",
        "  csrw  satp, s8",
        "  li    t0, MSTATUS_MPP_S",
        "  csrs  mstatus, t0",
        "  li    t0, CODE_VA",
        "  csrw  mepc, t0",
        "  mret",
        "",
        "  /* ecall from S: swap the address spaces and enter again */",
        "  .balign 4",
        "trap_vector:",
        "  csrr  t0, mcause",
        "  li    t1, 9",
        "  bne   t0, t1, failed",
        "  mv    t0, s8",
        "  mv    s8, s9",
        "  mv    s9, t0",
        "  addi  s10, s10, -1",
        "  bnez  s10, enter",
        "  program_exit",
        "failed:",
        "  j     failed",
        "",
        "  .section .text.page0, \"ax\", @progbits",
    ]
    out += space_body(rng, "a_", blocks, passes)
    out += ["", "  .section .text.page1, \"ax\", @progbits"]
    out += space_body(rng, "b_", blocks, passes)
    out += [
        "",
        "  .section .pagetable, \"aw\", @progbits",
        "  .balign 4096",
        "  .dword 0",
        "  .dword PTE_TABLE(LEVEL1_A)",
        "  .space 4096 - 16",
        "  .dword PTE_TABLE(LEVEL0_A)",
        "  .space 4096 - 8",
        "  .dword PTE_CODE(CODE_A)",
        "  .space 4096 - 8",
        "  .dword 0",
        "  .dword PTE_TABLE(LEVEL1_B)",
        "  .space 4096 - 16",
        "  .dword PTE_TABLE(LEVEL0_B)",
        "  .space 4096 - 8",
        "  .dword PTE_CODE(CODE_B)",
        "  .space 4096 - 8",
        "",
        "  program_data",
        "",
    ]
    return "\n".join(out)


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).parent / "cases"
    for name, seed, blocks, passes, illegal in PROGRAMS:
        (folder / f"{name}.S").write_text(program(name, seed, blocks, passes, illegal))
    for name, seed, blocks, passes in ASID_PROGRAMS:
        (folder / f"{name}.S").write_text(program_asid(name, seed, blocks, passes))


if __name__ == "__main__":
    main()
