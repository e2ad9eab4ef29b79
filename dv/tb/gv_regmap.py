"""Gavotte-CC register map as seen by software, with reset values and write rules."""

from dataclasses import dataclass

BUILDS = {
    "large": {"qpn_bits": 18, "lines": 4096, "nodes": 4096, "tpb": 12583, "gbps": 400},
    "small": {"qpn_bits": 14, "lines": 1024, "nodes": 1024, "tpb": 50332, "gbps": 100},
}

TC_COUNT = 8
CNP_QUEUE_DEPTH = 64
TOMBSTONES = 16
SWEEP_INTERVAL_MIN = 96
TB_SHIFT_MAX = 10
ALPHA_GAIN_MAX = 10
SLACK_LIMIT = 4096
TIMER_MAX = 1 << 15
NP_INTERVAL_MAX = (1 << 15) - 7 * (1 << 12)

COUNTERS = [
    "CE_RX",
    "CNP_SENT",
    "CE_SUPP_INTERVAL",
    "CE_SUPP_FULL",
    "CE_SUPP_INVALID",
    "CNP_RX",
    "CNP_HANDLED",
    "CNP_IGN_INVALID",
    "CNP_IGN_HOLDOFF",
    "RX_RANGE_DROP",
    "RX_OTHER",
    "DOORBELLS",
    "DB_MERGED",
    "DB_RETURNED",
    "DB_INVALID",
    "GRANTS",
    "COMPLETIONS",
    "CPL_STRAY",
    "CACHE_HITS",
    "CACHE_MISSES",
    "EVICTIONS",
    "SWEEP_VISITS",
]
COUNTER_BASE = 0x100

# Command opcodes and error codes
OP_CREATE = 1
OP_MODIFY = 2
OP_DESTROY = 3
OP_READ = 4
OP_SCRUB = 5

ERR_OK = 0
ERR_RANGE = 1
ERR_INVAL = 2
ERR_EXISTS = 3
ERR_ARG = 4
ERR_STATE = 5
ERR_FATAL = 6

# STATUS and IRQ bits
STATUS_INIT_BUSY = 1 << 0
STATUS_FATAL = 1 << 1
STATUS_CMD_BUSY = 1 << 2
STATUS_QP_VALID_ANY = 1 << 3
STATUS_SCRUB_BUSY = 1 << 4
STATUS_SWEEP_LATE = 1 << 5
IRQ_FATAL = 1 << 0
IRQ_CMD_DONE = 1 << 1
IRQ_SWEEP_LATE = 1 << 2


@dataclass(frozen=True)
class Reg:
    name: str
    addr: int
    access: str  # RO, RW, W1C, WO
    mask: int
    reset: object  # int, or None when the value is not fixed by reset
    static: bool = False


def build_value(build):
    figures = BUILDS[build]
    large = 1 if build == "large" else 0
    line_bits = figures["lines"].bit_length() - 1
    return figures["qpn_bits"] | (large << 8) | (line_bits << 16)


def register_list(build):
    figures = BUILDS[build]
    pool = figures["nodes"]
    regs = [
        Reg("ID", 0x000, "RO", 0xFFFFFFFF, 0x47564343),
        Reg("BUILD", 0x004, "RO", 0xFFFFFFFF, build_value(build)),
        Reg("CTRL", 0x008, "RW", 0x1, 0),
        Reg("STATUS", 0x00C, "RO", 0x3F, None),
        Reg("IRQ_STATUS", 0x010, "W1C", 0x7, 0),
        Reg("IRQ_ENABLE", 0x014, "RW", 0x7, 0),
        Reg("ERR_ADDR_LO", 0x018, "RO", 0xFFFFFFFF, 0),
        Reg("ERR_ADDR_HI", 0x01C, "RO", 0xFF, 0),
        Reg("ERR_INFO", 0x020, "RO", 0x0703FFFF, 0),
        Reg("TB_SHIFT", 0x040, "RW", 0xF, 4, True),
        Reg("TIMER", 0x044, "RW", 0xFFFF, 64, True),
        Reg("ALPHA_GAIN", 0x048, "RW", 0xF, 4, True),
        Reg("STAGE_F", 0x04C, "RW", 0x3FF, 5, True),
        Reg("RATE_AI", 0x050, "RW", 0xFFFFF, 0x00400, True),
        Reg("RATE_HAI", 0x054, "RW", 0xFFFFF, 0x01000, True),
        Reg("RATE_MIN", 0x058, "RW", 0xFFFFF, 0x00100, True),
        Reg("RATE_MAX", 0x05C, "RW", 0xFFFFF, 0xFFFFF, True),
        Reg("QP_COUNT", 0x060, "RW", 0x7FFFF, 1 << figures["qpn_bits"], True),
        Reg("CTX_BASE_LO", 0x064, "RW", 0xFFFFFFE0, 0, True),
        Reg("CTX_BASE_HI", 0x068, "RW", 0xFF, 0, True),
        Reg("NP_INTERVAL", 0x080, "RW", 0xFFFF, 32),
        Reg("HOLDOFF", 0x084, "RW", 0xFFFF, 16),
        Reg("RATE_INIT", 0x088, "RW", 0xFFFFF, 0xFFFFF),
        Reg("ALPHA_INIT", 0x08C, "RW", 0x3FF, 1023),
        Reg("BYTE_THRESH", 0x090, "RW", 0xFFFFFF, 0x100000),
        Reg("TPB", 0x094, "RW", 0xFFFFFFFF, figures["tpb"]),
        Reg("SLACK", 0x098, "RW", 0xFFFF, 0),
        Reg("GRANT_BYTES", 0x09C, "RW", 0xFFFF, 4096),
        Reg("ALLOW_MIN", 0x0A0, "RW", 0xFFFF, 64),
        Reg("CNP_TC", 0x0A4, "RW", 0x7, 7),
        Reg("SWEEP_INTERVAL", 0x0A8, "RW", 0xFFFFFF, SWEEP_INTERVAL_MIN),
    ]
    for tc in range(TC_COUNT):
        regs.append(Reg(f"QUANTUM{tc}", 0x0C0 + 4 * tc, "RW", 0xFFFF, 4096))
    for tc in range(TC_COUNT):
        regs.append(Reg(f"NODE_QUOTA{tc}", 0x0E0 + 4 * tc, "RW", 0x1FFF, pool))
    for index, name in enumerate(COUNTERS):
        regs.append(Reg(name, COUNTER_BASE + 4 * index, "RO", 0xFFFFFFFF, 0))
    regs += [
        Reg("CMD_QPN", 0x200, "RW", 0x3FFFF, 0),
        Reg("CMD_ARG", 0x204, "RW", 0x307, 0),
        Reg("CMD_RATE", 0x208, "RW", 0xFFFFF, 0),
        Reg("CMD", 0x20C, "WO", 0x7, 0),
        Reg("CMD_STATUS", 0x210, "RO", 0xF3, 0),
    ]
    for index in range(5):
        regs.append(Reg(f"CMD_DATA{index}", 0x220 + 4 * index, "RO", 0xFFFFFFFF, 0))
    regs.append(Reg("CMD_STAMP", 0x234, "RO", 0xFFFFFFFF, 0))
    return regs


class RegisterMap:
    """Name and address lookup for one build."""

    def __init__(self, build):
        self.build = build
        self.figures = BUILDS[build]
        self.regs = register_list(build)
        self.by_name = {reg.name: reg for reg in self.regs}
        self.by_addr = {reg.addr: reg for reg in self.regs}

    def addr(self, name):
        return self.by_name[name].addr

    def __getitem__(self, name):
        return self.by_name[name]

    def unmapped_addresses(self):
        """Word addresses inside the 4 KB window that hold no register."""
        return [a for a in range(0, 0x1000, 4) if a not in self.by_addr]


def rule_violations(values, build):
    """Names of the configuration rules broken by a set of register values."""
    qpn_bits = BUILDS[build]["qpn_bits"]
    pool = BUILDS[build]["nodes"]
    broken = []

    def rule(name, ok):
        if not ok:
            broken.append(name)

    rule("TB_SHIFT", values["TB_SHIFT"] <= TB_SHIFT_MAX)
    rule("TIMER", 1 <= values["TIMER"] <= TIMER_MAX)
    rule("HOLDOFF", values["HOLDOFF"] <= values["TIMER"])
    rule("NP_INTERVAL", values["NP_INTERVAL"] <= NP_INTERVAL_MAX)
    rule("ALPHA_GAIN", values["ALPHA_GAIN"] <= ALPHA_GAIN_MAX)
    rule("RATE_MIN", values["RATE_MIN"] >= 1)
    rule("RATE_MIN_MAX", values["RATE_MIN"] <= values["RATE_MAX"])
    rule("RATE_MIN_INIT", values["RATE_MIN"] <= values["RATE_INIT"])
    rule("RATE_INIT_MAX", values["RATE_INIT"] <= values["RATE_MAX"])
    rule("QP_COUNT", 1 <= values["QP_COUNT"] <= (1 << qpn_bits))
    rule("BYTE_THRESH", values["BYTE_THRESH"] >= 1)
    rule("SLACK", values["SLACK"] < SLACK_LIMIT)
    rule("ALLOW_MIN", values["ALLOW_MIN"] >= 1)
    rule("SWEEP_INTERVAL", values["SWEEP_INTERVAL"] >= SWEEP_INTERVAL_MIN)
    rule(
        "SWEEP_RATE",
        values["QP_COUNT"] * values["SWEEP_INTERVAL"] <= 3 << (13 + min(values["TB_SHIFT"], 15)),
    )
    for tc in range(TC_COUNT):
        rule(f"QUANTUM{tc}", values[f"QUANTUM{tc}"] >= 1)
        rule(f"NODE_QUOTA{tc}", values[f"NODE_QUOTA{tc}"] <= pool)
    return broken


# Registers that each rule reads, for checking only the rules a write touches
RULE_INPUTS = {
    "TB_SHIFT": {"TB_SHIFT"},
    "TIMER": {"TIMER"},
    "HOLDOFF": {"HOLDOFF", "TIMER"},
    "NP_INTERVAL": {"NP_INTERVAL"},
    "ALPHA_GAIN": {"ALPHA_GAIN"},
    "RATE_MIN": {"RATE_MIN"},
    "RATE_MIN_MAX": {"RATE_MIN", "RATE_MAX"},
    "RATE_MIN_INIT": {"RATE_MIN", "RATE_INIT"},
    "RATE_INIT_MAX": {"RATE_INIT", "RATE_MAX"},
    "QP_COUNT": {"QP_COUNT"},
    "BYTE_THRESH": {"BYTE_THRESH"},
    "SLACK": {"SLACK"},
    "ALLOW_MIN": {"ALLOW_MIN"},
    "SWEEP_INTERVAL": {"SWEEP_INTERVAL"},
    "SWEEP_RATE": {"QP_COUNT", "SWEEP_INTERVAL", "TB_SHIFT"},
}
for _tc in range(TC_COUNT):
    RULE_INPUTS[f"QUANTUM{_tc}"] = {f"QUANTUM{_tc}"}
    RULE_INPUTS[f"NODE_QUOTA{_tc}"] = {f"NODE_QUOTA{_tc}"}
