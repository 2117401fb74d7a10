#!/usr/bin/env python3
# assembler of the microcode test scripts: python3 dv/tests/uc_asm.py dv/tests/cases
import sys
CMD = dict(PREAB=6, REFAB=7, MRW=9, MRR=10, MPC=15)
COND = dict(ALWAYS=0, DEBT=1, SELF_REF=2, POLL_MATCH=3, TSP0=4, TSP1=5, TSP2=6, DERATE=7)
WREG = dict(DRAM_RESET=0, PHY_SP=1, TIMEOUT=2, SCRATCH0=3, SCRATCH1=4)

class Prog:
    def __init__(s, base): s.base, s.items, s.labels = base, [], {}
    def label(s, n): s.labels[n] = s.base + len(s.items)
    def emit(s, f, c): s.items.append((f, c))
    def words(s):
        out = []
        for f, c in s.items:
            w = f(s.labels) if callable(f) else f
            out.append((w & 0xffffffff, c))
        return out

def cmd(c, ma=0, op=0, swap=0, ch=3, rank=3, bank=0):
    return (1 << 28) | (CMD[c] << 24) | (ch << 22) | (rank << 20) | (swap << 18) | (bank << 15) | (ma << 9) | op
def wait(n): return (2 << 28) | n
def wreg(r, v): return (5 << 28) | (WREG[r] << 24) | v
def br(cond, lab, neg=0): return lambda L: (6 << 28) | (COND[cond] << 24) | (neg << 23) | L[lab]
def djnz(r, lab): return lambda L: (11 << 28) | (WREG[r] << 24) | L[lab]
def poll(src, mask, val, lab): return lambda L: (3 << 28) | (src << 26) | (mask << 18) | (val << 10) | L[lab]
def phy(op, sel, lab): return lambda L: (4 << 28) | (op << 26) | (sel << 24) | L[lab]
QUIESCE, RELEASE = 0x90000000, 0xA0000000
def end(abort=0): return abort
ILLEGAL = 0xF0000000

BASE = dict(init=0x000, fc_sp0=0x040, fc_sp1=0x080, fc_sp2=0x0c0, abort=0x100, phyupd=0x120)
# mode registers per set point: MR1, MR2, MR3, MR11, MR12, MR14, MR22
MRS = {
    0: [(1, 0x74, "nWR 40, BL16"), (2, 0x3f, "RL 36, WL 18"), (3, 0x31, "PDDS RZQ/6, PU-CAL VDDQ/2.5"),
        (11, 0x04, "DQ ODT RZQ/4"), (12, 0x4d, "VREF CA"), (14, 0x4d, "VREF DQ"), (22, 0x00, "SoC ODT off")],
    1: [(1, 0x34, "nWR 20, BL16"), (2, 0x1b, "RL 20, WL 10"), (3, 0x31, "PDDS RZQ/6, PU-CAL VDDQ/2.5"),
        (11, 0x04, "DQ ODT RZQ/4"), (12, 0x4d, "VREF CA"), (14, 0x4d, "VREF DQ"), (22, 0x00, "SoC ODT off")],
    2: [(1, 0x14, "nWR 10, BL16"), (2, 0x09, "RL 10, WL 6"), (3, 0x31, "PDDS RZQ/6, PU-CAL VDDQ/2.5"),
        (11, 0x00, "ODT off"), (12, 0x4d, "VREF CA"), (14, 0x4d, "VREF DQ"), (22, 0x00, "SoC ODT off")],
}
TFC = {0: 134, 1: 67, 2: 34}  # 250 ns in cycles of the target clock

def init():
    p = Prog(BASE['init'])
    p.emit(QUIESCE, "init: take both buses before the dram leaves reset")
    p.emit(wreg('TIMEOUT', 65535), "a phy busy from before the reset must settle in this time")
    p.emit(phy(0, 0, 'lost'), "phy to set point 0, it may be elsewhere after a reset")
    p.emit(wreg('TIMEOUT', 0xffffff), "")
    p.emit(wait(200), "reset held low")
    p.emit(wreg('DRAM_RESET', 1), "release dram reset")
    p.emit(wait(2000), "tINIT3 and tINIT5, shortened for simulation")
    p.emit(wreg('PHY_SP', 0), "phy at set point 0")
    p.emit(wreg('SCRATCH1', 1), "SCRATCH1 = operating FSP + 1")
    p.emit(cmd('MRW', 13, 0x00), "MR13: FSP-OP 0, FSP-WR 0")
    for ma, op, c in MRS[0]:
        p.emit(cmd('MRW', ma, op), f"MR{ma}: {c}")
    p.emit(cmd('MPC', 0, 0x4f), "ZQCal start")
    p.emit(cmd('MPC', 0, 0x51), "ZQCal latch, held off by tZQCAL")
    p.emit(RELEASE, "")
    p.emit(end(), "")
    p.label('lost')
    p.emit(ILLEGAL, "phy lost: halt and keep the buses")
    return p

def fc(sp):
    p = Prog(BASE[f'fc_sp{sp}'])
    p.emit(QUIESCE, f"switch to set point {sp}")
    p.emit(br('SELF_REF', 'refuse'), "no switch while a rank is in self-refresh")
    p.emit(cmd('PREAB'), "precharge all")
    p.label('debt')
    p.emit(br('DEBT', 'mrw', 1), "pay refresh debt")
    p.emit(cmd('REFAB'), "")
    p.emit(br('ALWAYS', 'debt'), "")
    p.label('mrw')
    p.emit(wreg('TIMEOUT', 4096), "handshake limit")
    p.emit(djnz('SCRATCH1', 'to_fsp0'), "FSP1 operating: write FSP0")
    # fsp0 operating, target goes to fsp1
    p.emit(wreg('SCRATCH1', 1), "FSP0 still operating")
    p.emit(cmd('MRW', 13, 0x40), "MR13: FSP-OP 0, FSP-WR 1")
    for ma, op, c in MRS[sp]:
        p.emit(cmd('MRW', ma, op), f"MR{ma}: {c}")
    p.emit(cmd('MRW', 13, 0xc0, swap=1), "MR13: FSP-OP 1, swap to target")
    p.emit(phy(0, 0, 'abort'), "frequency change to target")
    p.emit(wreg('SCRATCH1', 2), "FSP1 operating")
    p.emit(br('ALWAYS', 'settle'), "")
    p.label('to_fsp0')
    p.emit(wreg('SCRATCH1', 2), "FSP1 still operating")
    p.emit(cmd('MRW', 13, 0x80), "MR13: FSP-OP 1, FSP-WR 0")
    for ma, op, c in MRS[sp]:
        p.emit(cmd('MRW', ma, op), f"MR{ma}: {c}")
    p.emit(cmd('MRW', 13, 0x00, swap=1), "MR13: FSP-OP 0, swap to target")
    p.emit(phy(0, 0, 'abort'), "frequency change to target")
    p.emit(wreg('SCRATCH1', 1), "FSP0 operating")
    p.label('settle')
    p.emit(wait(TFC[sp]), "tFC")
    p.emit(RELEASE, "")
    p.emit(end(), "")
    p.label('refuse')
    p.emit(RELEASE, "")
    p.emit(end(1), "report an abort")
    p.labels['abort'] = BASE['abort']
    return p

def abort():
    p = Prog(BASE['abort'])
    p.emit(wreg('TIMEOUT', 65535), "abort: the phy must settle in this time")
    p.emit(poll(2, 0x01, 0x01, 'stuck'), "wait for init_complete, no command before")
    p.emit(djnz('SCRATCH1', 'origin_fsp1'), "SCRATCH1 still names the origin FSP")
    p.emit(wreg('SCRATCH1', 1), "")
    p.emit(cmd('MRW', 13, 0x00, swap=2), "MR13: FSP-OP 0, swap to origin")
    p.emit(br('ALWAYS', 'back'), "")
    p.label('origin_fsp1')
    p.emit(wreg('SCRATCH1', 2), "")
    p.emit(cmd('MRW', 13, 0xc0, swap=2), "MR13: FSP-OP 1, swap to origin")
    p.label('back')
    p.emit(wreg('TIMEOUT', 4096), "")
    p.emit(phy(0, 1, 'check'), "frequency change back to origin")
    p.label('check')
    p.emit(wreg('TIMEOUT', 65535), "a withdrawn request leaves the phy at its last set point")
    p.emit(poll(2, 0x01, 0x01, 'stuck'), "")
    p.emit(wait(134), "tFC at the fastest clock")
    p.emit(RELEASE, "")
    p.emit(end(1), "")
    p.label('stuck')
    p.emit(ILLEGAL, "phy lost: halt and keep the buses")
    return p

def phyupd():
    p = Prog(BASE['phyupd'])
    p.emit(QUIESCE, "phy update")
    p.emit(wreg('TIMEOUT', 4096), "")
    p.emit(phy(2, 0, 'done'), "acknowledge while the buses are quiet")
    p.label('done')
    p.emit(RELEASE, "")
    p.emit(end(), "")
    return p

progs = dict(init=init(), fc_sp0=fc(0), fc_sp1=fc(1), fc_sp2=fc(2), abort=abort(), phyupd=phyupd())
outdir = sys.argv[1]
image = {}
for name, p in progs.items():
    ws = p.words()
    with open(f"{outdir}/{name}.hex", "w") as f:
        f.write("// generated by dv/tests/uc_asm.py, edit the generator\n")
        for i, (w, c) in enumerate(ws):
            a = p.base + i
            note = f"{a:03x}" + (f" {c}" if c else "")
            if i == 0:
                note = f"{a:03x} load at 0x{p.base:03x}: " + c
            f.write(f"{w:08x} // {note}\n")
            image[a] = (w, c)
    assert len(ws) <= 0x40 or name == 'init', name
    print(name, hex(p.base), len(ws))
top = max(image)
entries = ", ".join(f"{n} {b}" for n, b in BASE.items())
with open(f"{outdir}/boot.hex", "w") as f:
    f.write("// generated by dv/tests/uc_asm.py, edit the generator\n")
    for a in range(top + 1):
        w, c = image.get(a, (ILLEGAL, "unused"))
        if a == 0:
            c = f"entries in decimal: {entries}"
        f.write(f"{w:08x} // {a:03x}" + (f" {c}" if c else "") + "\n")
