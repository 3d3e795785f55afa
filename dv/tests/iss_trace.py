#!/usr/bin/env python3
# ============================================================================
# iss_trace.py
# Commit log and memory image conversion for the testbench
# ============================================================================

import re
import sys

COMMIT = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
EXCEPTION = re.compile(r"core\s+\d+:\s+exception\s+(\S+),\s+epc\s+0x([0-9a-f]+)")
TVAL = re.compile(r"core\s+\d+:\s+tval\s+0x([0-9a-f]+)")
FETCH = re.compile(r"core\s+\d+:\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)")
WRITE = re.compile(r"(x\d+|c\d+_\w+|f\d+|v\d+|mem)\s+0x([0-9a-f]+)(?:\s+0x([0-9a-f]+))?")

CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

MRET = 0x30200073
SRET = 0x10200073
MSTATUS_MPP = 0x1800

FLAG_SATP = 1
FLAG_VTYPE = 2
FLAG_STORE = 4


def symbols(path):
    table = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                table[fields[2]] = int(fields[0], 16)
    return table


# wreg: first integer or floating-point register written, 0x40 + n for xn,
# 0x80 + n for fn, 0 for none
def record(kind, pc, encoding, priv, flags=0, satp=0, vtype=0, rs1=0, rs2=0,
           maddr=0, mdata=0, msize=0, cause=0, tval=0, wreg=0):
    return (f"{kind} {pc:x} {encoding:x} {priv:x} {flags:x} {satp:x} {vtype:x} "
            f"{rs1:x} {rs2:x} {maddr:x} {mdata:x} {msize:x} {cause:x} {tval:x} {wreg:x}")


# Spike log to one record per instruction: C for a commit, T for a trap.
# The run ends at the store to tohost.
def trace(log_path, sym_path, out_path):
    table = symbols(sym_path)
    entry = table["_start"]
    tohost = table["tohost"]
    regs = [0] * 32
    started = False
    pending = None
    out = []
    done = False
    # Privilege in force and mstatus, followed across traps and xrets,
    # because a trap record has no privilege field in the log
    priv_now = 3
    mstatus = 0
    with open(log_path, errors="replace") as handle:
        lines = handle.readlines()
    i = 0
    while i < len(lines) and not done:
        line = lines[i]
        i += 1
        match = COMMIT.search(line)
        if match:
            priv = int(match.group(1))
            pc = int(match.group(2), 16)
            encoding = int(match.group(3), 16)
            if not started:
                if pc != entry:
                    continue
                started = True
            if priv != priv_now:
                sys.exit(f"privilege {priv} at {pc:x}, followed as {priv_now}")
            mstatus_before = mstatus
            rs1 = regs[(encoding >> 15) & 31]
            rs2 = regs[(encoding >> 20) & 31]
            flags = satp = vtype = maddr = mdata = msize = wreg = 0
            for write in WRITE.finditer(match.group(4)):
                name, first, second = write.group(1), write.group(2), write.group(3)
                if name.startswith("x"):
                    index = int(name[1:])
                    if index:
                        regs[index] = int(first, 16)
                        if not wreg:
                            wreg = 0x40 + index
                elif name.startswith("f") and not wreg:
                    wreg = 0x80 + int(name[1:])
                elif name == "c768_mstatus":
                    mstatus = int(first, 16)
                elif name == "c384_satp":
                    flags |= FLAG_SATP
                    satp = int(first, 16)
                elif name == "c3105_vtype":
                    flags |= FLAG_VTYPE
                    vtype = int(first, 16)
                elif name == "mem" and second is not None:
                    flags |= FLAG_STORE
                    maddr = int(first, 16)
                    mdata = int(second, 16)
                    msize = len(second) // 2
            if encoding == MRET:
                priv_now = (mstatus_before >> 11) & 3
            elif encoding == SRET:
                priv_now = (mstatus_before >> 8) & 1
            else:
                priv_now = priv
            out.append(record("C", pc, encoding, priv, flags, satp, vtype, rs1, rs2,
                              maddr, mdata, msize, wreg=wreg))
            if flags & FLAG_STORE and maddr == tohost:
                done = True
            continue
        match = FETCH.search(line)
        if match:
            pending = (int(match.group(1), 16), int(match.group(2), 16))
            continue
        match = EXCEPTION.search(line)
        if match and started:
            cause = CAUSES.get(match.group(1))
            if cause is None:
                sys.exit(f"unknown exception {match.group(1)}")
            epc = int(match.group(2), 16)
            tval = 0
            if i < len(lines):
                tval_match = TVAL.search(lines[i])
                if tval_match:
                    tval = int(tval_match.group(1), 16)
                    i += 1
            encoding = pending[1] if pending and pending[0] == epc else 0
            if cause in (1, 12):
                encoding = 0
            out.append(record("T", epc, encoding, priv_now, cause=cause, tval=tval))
            # Every trap is taken in M mode, with MPP set to the privilege
            # it came from
            mstatus = (mstatus & ~MSTATUS_MPP) | (priv_now << 11)
            priv_now = 3
            continue
    if not done:
        sys.exit("log ends before the store to tohost")
    with open(out_path, "w") as handle:
        handle.write("\n".join(out) + "\n")


# objcopy verilog output (bytes) to lines of address and 64-bit word
def image(hex_path, out_path):
    memory = {}
    address = 0
    with open(hex_path) as handle:
        for token in handle.read().split():
            if token.startswith("@"):
                address = int(token[1:], 16)
            else:
                memory[address] = int(token, 16)
                address += 1
    words = {}
    for byte_address, value in memory.items():
        base = byte_address & ~7
        words[base] = words.get(base, 0) | (value << (8 * (byte_address & 7)))
    with open(out_path, "w") as handle:
        for base in sorted(words):
            handle.write(f"{base:x} {words[base]:016x}\n")


if __name__ == "__main__":
    if len(sys.argv) == 5 and sys.argv[1] == "trace":
        trace(sys.argv[2], sys.argv[3], sys.argv[4])
    elif len(sys.argv) == 4 and sys.argv[1] == "image":
        image(sys.argv[2], sys.argv[3])
    else:
        sys.exit("usage: iss_trace.py trace LOG SYMBOLS OUT | image HEX OUT")
