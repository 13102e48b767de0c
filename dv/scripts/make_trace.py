#!/usr/bin/env python3
"""Turn an instruction-set simulator's execution log into a branch trace.

Writes NAME.image (every instruction of the program: pc, length, branch type,
direct target) and NAME.trace (every executed control-flow instruction: pc,
compressed flag, branch type, taken, next pc, instructions since the previous
record). Branch types use the encoding of br_type_e in bkw_pkg.
"""
import re
import subprocess
import sys

BR_NONE, BR_COND, BR_JUMP, BR_CALL, BR_RET, BR_IND, BR_INDCALL = range(7)
LINK = {"ra", "t0", "x1", "x5"}
COND = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "beqz", "bnez", "blez",
        "bgez", "bltz", "bgtz", "bgt", "ble", "bgtu", "bleu",
        "c.beqz", "c.bnez"}


def classify(mnemonic, operands):
    ops = [o.strip() for o in operands.split(",")] if operands else []
    target = 0
    if mnemonic in COND:
        return BR_COND, int(ops[-1].split()[0], 16)
    if mnemonic in ("j", "c.j"):
        return BR_JUMP, int(ops[0].split()[0], 16)
    if mnemonic in ("jal", "c.jal"):
        if len(ops) == 1:
            return BR_CALL, int(ops[0].split()[0], 16)
        rd = ops[0]
        target = int(ops[1].split()[0], 16)
        return (BR_CALL if rd in LINK else BR_JUMP), target
    if mnemonic in ("ret",):
        return BR_RET, 0
    if mnemonic in ("jr", "c.jr"):
        base = ops[0].split("(")[-1].rstrip(")")
        return (BR_RET if base in LINK else BR_IND), 0
    if mnemonic in ("jalr", "c.jalr"):
        if len(ops) == 1:
            base = ops[0].split("(")[-1].rstrip(")")
            return BR_INDCALL, 0
        rd = ops[0]
        base = ops[1].split("(")[-1].rstrip(")")
        if rd in LINK:
            return BR_INDCALL, 0
        if rd in ("zero", "x0"):
            return (BR_RET if base in LINK else BR_IND), 0
        return BR_IND, 0
    return BR_NONE, target


def read_image(elf, objdump):
    text = subprocess.run([objdump, "-d", "-M", "no-aliases", elf], check=True,
                          capture_output=True, text=True).stdout
    text_alias = subprocess.run([objdump, "-d", elf], check=True,
                                capture_output=True, text=True).stdout
    line_re = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(.*)$")
    image = {}
    for line in text_alias.splitlines():
        match = line_re.match(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        length = len(match.group(2)) // 2
        mnemonic = match.group(3)
        operands = match.group(4).split("#")[0].strip()
        br_type, target = classify(mnemonic, operands)
        image[pc] = (length, br_type, target)
    for line in text.splitlines():
        match = line_re.match(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        mnemonic = match.group(3)
        operands = match.group(4).split("#")[0].strip()
        if mnemonic in ("jalr", "c.jalr", "c.jr", "jal", "c.jal") and pc in image:
            length, _, target = image[pc]
            br_type, raw_target = classify(mnemonic, operands)
            image[pc] = (length, br_type, raw_target or target)
    return image


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: make_trace.py ELF EXEC_LOG OBJDUMP OUT_PREFIX")
    elf, log, objdump, prefix = sys.argv[1:]
    image = read_image(elf, objdump)

    pcs = []
    pc_re = re.compile(r"/([0-9a-f]{16})/")
    with open(log) as handle:
        for line in handle:
            if not line.startswith("Trace"):
                continue
            match = pc_re.search(line)
            if not match:
                sys.exit(f"unparsed log line: {line.strip()}")
            pcs.append(int(match.group(1), 16))
    if not pcs:
        sys.exit("empty execution log")

    with open(prefix + ".image", "w") as out:
        for pc in sorted(image):
            length, br_type, target = image[pc]
            out.write(f"{pc:x} {length} {br_type} {target:x}\n")

    records = 0
    since = 0
    taken_pcs = set()
    with open(prefix + ".trace", "w") as out:
        for index, pc in enumerate(pcs):
            since += 1
            if pc not in image:
                sys.exit(f"executed pc {pc:x} is not in the program image")
            length, br_type, _ = image[pc]
            if br_type == BR_NONE or index + 1 == len(pcs):
                continue
            next_pc = pcs[index + 1]
            taken = 1 if next_pc != pc + length else 0
            out.write(f"{pc:x} {1 if length == 2 else 0} {br_type} {taken} {next_pc:x} {since}\n")
            records += 1
            if taken:
                taken_pcs.add(pc)
            since = 0
        out.write(f"end {since}\n")
    if records == 0:
        sys.exit("no control-flow instruction in the trace")
    print(f"{prefix}.trace: {len(pcs)} instructions, {records} branch records, "
          f"{len(taken_pcs)} distinct taken branches")


if __name__ == "__main__":
    main()
