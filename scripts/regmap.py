#!/usr/bin/env python3
"""Register map table; writes rtl/include/pdc_regmap.vh and sw/pdc_regs.h."""
import sys
from pathlib import Path

# name, offset, access, [(field, msb, lsb, reset, description)]
TIMING = [
    ("T0", 0x00, [("TRCD", 7, 0), ("TRPPB", 15, 8), ("TRPAB", 23, 16), ("TRAS", 31, 24)]),
    ("T1", 0x04, [("TRC", 7, 0), ("TRRD", 15, 8), ("TFAW", 23, 16), ("TAAD", 31, 24)]),
    ("T2", 0x08, [("TCCDS", 7, 0), ("TCCDL", 15, 8), ("TCCDMW", 23, 16), ("TRTP", 31, 24)]),
    ("T3", 0x0C, [("TWTRS", 7, 0), ("TWTRL", 15, 8), ("TRTW", 23, 16), ("TWRPRE", 31, 24)]),
    ("T4", 0x10, [("RLPH", 7, 0), ("WLPH", 15, 8), ("TPBR2PBR", 23, 16), ("TPBR2ACT", 31, 24)]),
    ("T5", 0x14, [("TRFCPB", 15, 0), ("TRFCAB", 31, 16)]),
    ("T6", 0x18, [("TMRW", 7, 0), ("TMRD", 15, 8), ("TMRR", 23, 16), ("TMPC", 31, 24)]),
    ("T7", 0x1C, [("TWCKS", 7, 0), ("TXP", 15, 8), ("TCKE", 23, 16), ("TSR", 31, 24)]),
    ("T8", 0x20, [("TXSR", 15, 0), ("TXDSM", 31, 16)]),
    ("T9", 0x24, [("TREFIPB", 15, 0), ("TZQLAT", 23, 16)]),
    ("T10", 0x28, [("TZQCAL", 15, 0), ("TOSCRUN", 31, 16)]),
]
TIMING_WORDS = 11
TIMING_STRIDE = 0x40

REGS = [
    ("ID", 0x000, "ro", [("VALUE", 31, 0)]),
    ("CTRL", 0x004, "rw", [("INIT_START", 0, 0), ("TIMING_LOAD", 1, 1), ("LOAD_SEL", 3, 2),
                           ("FREQ_REQ", 4, 4), ("FREQ_TARGET", 6, 5), ("RETRAIN_REQ", 7, 7),
                           ("DEEP_SLEEP", 8, 8), ("SR_REQ", 9, 9)]),
    ("STATUS", 0x008, "ro", [("CH_INIT_DONE", 1, 0), ("CUR_SETPOINT", 3, 2), ("LIST_BUSY", 4, 4),
                             ("FREQ_BUSY", 5, 5), ("LOAD_PENDING", 6, 6), ("CH_BLOCKED", 7, 7),
                             ("CH0_POWER", 11, 8), ("CH1_POWER", 15, 12)]),
    ("INT_STATUS", 0x00C, "w1c", [("LIST_DONE", 0, 0), ("LIST_ERR", 1, 1), ("FREQ_DONE", 2, 2),
                                  ("PHY_TIMEOUT", 3, 3), ("REF_OVERFLOW", 5, 4), ("MR4_ALARM", 7, 6),
                                  ("OSC_DRIFT", 9, 8), ("RETRAIN_DONE", 10, 10), ("FREQ_ERR", 11, 11),
                                  ("MRR_TIMEOUT", 12, 12), ("CFG_ERR", 13, 13)]),
    ("INT_ENABLE", 0x010, "rw", [("MASK", 13, 0)]),
    ("MRR_DATA0", 0x014, "ro", [("DATA", 7, 0), ("MA", 15, 8), ("VALID", 31, 31)]),
    ("MRR_DATA1", 0x018, "ro", [("DATA", 7, 0), ("MA", 15, 8), ("VALID", 31, 31)]),
    ("LIST_STATUS", 0x01C, "ro", [("PC", 5, 0), ("ERR_CODE", 11, 8)]),
    ("MAP_CTRL", 0x020, "rw", [("CH_BIT", 3, 0)]),
    ("MAP_BG_HASH0", 0x024, "rw", [("MASK", 17, 0)]),
    ("MAP_BG_HASH1", 0x028, "rw", [("MASK", 17, 0)]),
    ("MAP_BA_HASH0", 0x02C, "rw", [("MASK", 17, 0)]),
    ("MAP_BA_HASH1", 0x030, "rw", [("MASK", 17, 0)]),
    ("MAP_CAPACITY", 0x034, "rw", [("MIB", 14, 0)]),
    ("QOS_URGENCY", 0x040, "rw", [("THR1", 3, 0), ("THR2", 7, 4), ("THR3", 11, 8)]),
    ("QOS_DISPLAY", 0x044, "rw", [("PORTS", 3, 0), ("CRIT_AGE", 15, 4)]),
    ("QOS_REG0", 0x048, "rw", [("LIMIT", 11, 0), ("RATE", 23, 16), ("EN", 31, 31)]),
    ("QOS_REG1", 0x04C, "rw", [("LIMIT", 11, 0), ("RATE", 23, 16), ("EN", 31, 31)]),
    ("QOS_REG2", 0x050, "rw", [("LIMIT", 11, 0), ("RATE", 23, 16), ("EN", 31, 31)]),
    ("QOS_REG3", 0x054, "rw", [("LIMIT", 11, 0), ("RATE", 23, 16), ("EN", 31, 31)]),
    ("QOS_ADMIT_AGE", 0x058, "rw", [("AGE", 11, 0)]),
    ("SCHED_WM", 0x060, "rw", [("WR_HI", 5, 0), ("WR_LO", 13, 8), ("RD_BATCH", 21, 16), ("WR_BATCH", 29, 24)]),
    ("SCHED_AGE", 0x064, "rw", [("CAP", 15, 0), ("LEAD", 31, 16)]),
    ("SCHED_PAGE", 0x068, "rw", [("POLICY", 1, 0), ("ADAPT_MIN", 15, 8), ("ADAPT_MAX", 23, 16), ("ADAPT_STEP", 27, 24)]),
    ("SCHED_WM2", 0x06C, "rw", [("EARLY_READS", 5, 0), ("REARM_READS", 13, 8)]),
    ("REF_CTRL", 0x070, "rw", [("EN", 0, 0), ("PB_EN", 1, 1), ("PAIR", 2, 2),
                               ("POSTPONE", 15, 8), ("PULLIN", 23, 16), ("AB_THRESH", 31, 24)]),
    ("REF_CTRL2", 0x074, "rw", [("URGENT", 7, 0), ("ALARM_CODE", 10, 8), ("SEQ_DEBT", 23, 16)]),
    ("REF_RATE", 0x078, "rw", [("TABLE", 31, 0)]),
    ("PWR_PD_IDLE", 0x080, "rw", [("CYCLES", 15, 0)]),
    ("PWR_SR_IDLE", 0x084, "rw", [("CYCLES", 23, 0)]),
    ("PWR_CTRL", 0x088, "rw", [("CLK_STOP_EN", 0, 0), ("DISP_TOLERANCE", 27, 16)]),
    ("MAINT_ZQ", 0x090, "rw", [("INTERVAL", 23, 0)]),
    ("MAINT_MR4", 0x094, "rw", [("INTERVAL", 23, 0)]),
    ("MAINT_OSC", 0x098, "rw", [("INTERVAL", 23, 0)]),
    ("MAINT_OSC_CTRL", 0x09C, "rw", [("THRESH", 15, 0), ("RETRAIN_EN", 16, 16)]),
    ("LIST_INIT", 0x0A0, "rw", [("START", 5, 0), ("LEN", 14, 8)]),
    ("LIST_SP0", 0x0A4, "rw", [("START", 5, 0), ("LEN", 14, 8)]),
    ("LIST_SP1", 0x0A8, "rw", [("START", 5, 0), ("LEN", 14, 8)]),
    ("LIST_SP2", 0x0AC, "rw", [("START", 5, 0), ("LEN", 14, 8)]),
    ("LIST_RETRAIN", 0x0B0, "rw", [("START", 5, 0), ("LEN", 14, 8)]),
    ("PHY_TIMEOUT", 0x0B4, "rw", [("CYCLES", 23, 0)]),
    ("MAINT_MRR", 0x0B8, "rw", [("CYCLES", 15, 0)]),
    ("SCHED_DROP", 0x0C0, "ro", [("CH0", 15, 0), ("CH1", 31, 16)]),
]
TIMING_BANKS = [("TBANK0", 0x100, "rw"), ("TBANK1", 0x140, "rw"), ("TBANK2", 0x180, "rw"),
                ("TACTIVE", 0x1C0, "ro")]
CMD_LIST = ("CMD_LIST", 0x200, 64)
CMD_FIELDS = [("TYPE", 31, 28), ("OP", 27, 23), ("CH", 22, 21), ("BANK", 19, 16),
              ("MA", 15, 8), ("DATA", 7, 0), ("WAIT", 23, 0), ("VALUE", 0, 0), ("FREQ", 1, 0)]
CMD_TYPES = [("END", 0), ("CMD", 1), ("WAIT", 2), ("PHY_INIT", 3), ("TRAIN", 4), ("RESET_PIN", 5)]
ID_VALUE = 0x50444D43
CFG_FIRST = 0x020
# reset values of whole words; every other register resets to zero
RESETS = {
    "MAP_CTRL": 2,
    "MAP_CAPACITY": 16384,
    "QOS_URGENCY": 4 | 8 << 4 | 12 << 8,
    "QOS_ADMIT_AGE": 256,
    "SCHED_WM": 24 | 8 << 8 | 16 << 16 | 16 << 24,
    "SCHED_AGE": 10500 | 9500 << 16,
    "SCHED_WM2": 8 | 16 << 8,
}
CFG_WORDS = 40
BANNER = "Generated by scripts/regmap.py from its register table. Do not edit."


def fields_of(name, fields, prefix):
    for f in fields:
        yield f"{prefix}{name}_{f[0]}", f[1], f[2]


def verilog():
    out = [f"// {BANNER}", ""]
    def lp(name, width, value):
        out.append(f"localparam [{width - 1}:0] {name} = {width}'h{value:X};")
    def field(name, msb, lsb):
        out.append(f"localparam integer {name}_MSB = {msb};")
        out.append(f"localparam integer {name}_LSB = {lsb};")
    out.append("// register offsets")
    for name, off, acc, fields in REGS:
        lp(f"PDC_REG_{name}", 12, off)
    for name, off, acc in TIMING_BANKS:
        lp(f"PDC_REG_{name}", 12, off)
    lp(f"PDC_REG_{CMD_LIST[0]}", 12, CMD_LIST[1])
    for name, value in RESETS.items():
        lp(f"PDC_RST_{name}", 32, value)
    out.append(f"localparam integer PDC_TIMING_WORDS = {TIMING_WORDS};")
    out.append(f"localparam integer PDC_TIMING_STRIDE = {TIMING_STRIDE};")
    out.append(f"localparam integer PDC_CMD_LIST_DEPTH = {CMD_LIST[2]};")
    lp("PDC_ID_VALUE", 32, ID_VALUE)
    out.append("")
    out.append("// register fields")
    for name, off, acc, fields in REGS:
        for n, m, l in fields_of(name, fields, "PDC_"):
            field(n, m, l)
    out.append("")
    out.append("// timing bank words and fields")
    for name, off, fields in TIMING:
        lp(f"PDC_TIM_{name}", 12, off)
        for n, m, l in fields_of(name, fields, "PDC_TIM_"):
            field(n, m, l)
    out.append("")
    out.append("// configuration vector: words 0x020 to 0x0BC as one flat bus")
    out.append(f"localparam integer PDC_CFG_WORDS = {CFG_WORDS};")
    out.append(f"localparam integer PDC_CFG_W = {CFG_WORDS * 32};")
    for name, off, acc, fields in REGS:
        if CFG_FIRST <= off < CFG_FIRST + 4 * CFG_WORDS:
            base = (off - CFG_FIRST) // 4 * 32
            for n, m, l in fields_of(name, fields, "PDC_CFG_"):
                field(n, base + m, base + l)
    out.append("")
    out.append("// active timing vector: the timing words as one flat bus")
    out.append(f"localparam integer PDC_TV_W = {TIMING_WORDS * 32};")
    for name, off, fields in TIMING:
        base = off // 4 * 32
        for f in fields:
            field(f"PDC_TV_{f[0]}", base + f[1], base + f[2])
    out.append("")
    out.append("// command list entries")
    for n, m, l in CMD_FIELDS:
        field(f"PDC_CL_{n}", m, l)
    for n, v in CMD_TYPES:
        lp(f"PDC_CL_TYPE_{n}", 4, v)
    return "\n".join(out) + "\n"


def c_header():
    out = [f"/* {BANNER} */", "#ifndef PDC_REGS_H", "#define PDC_REGS_H", ""]
    def d(name, value):
        out.append(f"#define {name} 0x{value:X}u")
    def field(name, msb, lsb):
        width = msb - lsb + 1
        mask = ((1 << width) - 1) << lsb
        d(f"{name}_SHIFT", lsb)
        d(f"{name}_MASK", mask)
    for name, off, acc, fields in REGS:
        d(f"PDC_{name}", off)
        for n, m, l in fields_of(name, fields, "PDC_"):
            field(n, m, l)
        out.append("")
    for name, value in RESETS.items():
        d(f"PDC_RST_{name}", value)
    for name, off, acc in TIMING_BANKS:
        d(f"PDC_{name}", off)
    d("PDC_TIMING_STRIDE", TIMING_STRIDE)
    out.append(f"#define PDC_TBANK(n) (PDC_TBANK0 + (n) * PDC_TIMING_STRIDE)")
    for name, off, fields in TIMING:
        d(f"PDC_TIM_{name}", off)
        for n, m, l in fields_of(name, fields, "PDC_TIM_"):
            field(n, m, l)
    out.append("")
    d(f"PDC_{CMD_LIST[0]}", CMD_LIST[1])
    out.append(f"#define PDC_CMD_LIST_DEPTH {CMD_LIST[2]}u")
    out.append(f"#define PDC_CMD_ENTRY(n) (PDC_CMD_LIST + (n) * 4u)")
    for n, m, l in CMD_FIELDS:
        field(f"PDC_CL_{n}", m, l)
    for n, v in CMD_TYPES:
        d(f"PDC_CL_TYPE_{n}", v)
    d("PDC_ID_VALUE", ID_VALUE)
    out += ["", "#endif", ""]
    return "\n".join(out)


def main():
    root = Path(__file__).resolve().parent.parent
    targets = {root / "rtl/include/pdc_regmap.vh": verilog(), root / "sw/pdc_regs.h": c_header()}
    check = "--check" in sys.argv
    stale = []
    for path, text in targets.items():
        if check:
            if not path.exists() or path.read_text() != text:
                stale.append(str(path.relative_to(root)))
        else:
            path.write_text(text)
    if stale:
        print("stale generated files: " + " ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
