"""Register map of the switch as seen on the register bus."""

VERSION = 0x0000
DEVICE_ID = 0x0004
FORWARD_CTRL = 0x0008
CPU_PAGE_LIMIT = 0x000C
AGING_PERIOD = 0x0010
STATUS = 0x0014
COMMIT = 0x0018
CUT_WORDS = 0x001C
SA_DROPS = 0x0020
LEARN_DROPS = 0x0024
EVENT_DROPS = 0x0028
INJECT_DROPS = 0x002C

TB_CTRL = 0x0100
TB_SEC_LO = 0x0104
TB_SEC_HI = 0x0108
TB_NS = 0x010C
TB_FRAC = 0x0110
TB_ADJUST_NS = 0x0114
TB_INCR_NS = 0x0118
TB_INCR_FRAC = 0x011C
TB_PPS_CTRL = 0x0120
TB_PPS_SEC_LO = 0x0124
TB_PPS_SEC_HI = 0x0128
TB_PPS_NS = 0x012C
TB_PPS_FRAC = 0x0130

TBL_CMD = 0x0200
TBL_STATUS = 0x0204
TBL_VID = 0x0208
TBL_KEY_LO = 0x020C
TBL_KEY_HI = 0x0210
TBL_MAP_LO = 0x0214
TBL_MAP_HI = 0x0218
TBL_UNTAG_LO = 0x021C
TBL_UNTAG_HI = 0x0220
TBL_PORT = 0x0224
TBL_INDEX = 0x0228

PORT_BASE = 0x1000
PORT_STRIDE = 0x40
PORT_CTRL = 0x00
PORT_CFG = 0x04
PORT_MTU = 0x08
PORT_RX_COMP = 0x0C
PORT_TX_COMP = 0x10
PORT_VID = 0x14
PORT_STATUS = 0x18

CNT_BASE = 0x4000
CNT_STRIDE = 0x100
NUM_COUNTERS = 25
COUNTERS = (
    "rx_frames", "rx_bytes", "tx_frames", "tx_bytes", "rx_64", "rx_65_127",
    "rx_128_255", "rx_256_511", "rx_512_1023", "rx_1024_1518", "rx_1519_max",
    "drop_fcs", "drop_runt", "drop_oversize", "drop_code", "drop_vlan",
    "drop_admission", "drop_cpu_limit", "drop_disabled", "tx_cut", "tx_stored",
    "tx_stomped", "decision_stomp", "speed_hold", "drop_stopped",
)

VERSION_ID = 0x54470100

TBL_OP_INSERT = 1
TBL_OP_DELETE = 2
TBL_OP_LOOKUP = 3
TBL_OP_READ_INDEX = 4
TBL_OP_VLAN_WRITE = 5
TBL_OP_VLAN_READ = 6
TBL_OP_FLUSH_DYNAMIC = 7
TBL_UC = 0
TBL_MC = 1
TBL_VLAN = 2

TBL_OK = 0
TBL_NOT_FOUND = 1
TBL_FULL = 2
TBL_EXISTS = 3
TBL_BAD_ARG = 4
TBL_EMPTY = 5

CPU_REASON_NONE = 0
CPU_REASON_UC_MISS = 1
CPU_REASON_MC_MISS = 2
CPU_REASON_BCAST = 3
CPU_REASON_IGMP = 4
CPU_REASON_PTP = 5
CPU_REASON_TABLE = 6
CPU_REASON_INJECT = 7

RESP_OKAY = 0
RESP_SLVERR = 2

# Reset values of the writable registers
GLOBAL_RESET = {
    DEVICE_ID: 0,
    FORWARD_CTRL: 0x25,
    CPU_PAGE_LIMIT: 32,
    AGING_PERIOD: 1_475_000,
    CUT_WORDS: 3,
    TB_ADJUST_NS: 0,
    TB_INCR_NS: 3,
    TB_INCR_FRAC: 0x1A6031A6,
    TB_PPS_CTRL: 0,
}
GLOBAL_MASK = {
    DEVICE_ID: 0xFF,
    FORWARD_CTRL: 0xFF,
    CPU_PAGE_LIMIT: 0x7F,
    AGING_PERIOD: 0xFFFFFFFF,
    CUT_WORDS: 0x3FF,
    TB_ADJUST_NS: 0xFFFFFFFF,
    TB_INCR_NS: 0xFF,
    TB_INCR_FRAC: 0xFFFFFFFF,
    TB_PPS_CTRL: 0xFFFF0001,
}
PORT_RESET = {
    PORT_CTRL: 0x1,
    PORT_CFG: 0x23,
    PORT_MTU: 1518,
    PORT_RX_COMP: 0,
    PORT_TX_COMP: 0,
    PORT_VID: 1,
}
MTU_MIN = 64
MTU_MAX = 9216
PORT_MASK = {
    PORT_CTRL: 0x3,
    PORT_CFG: 0x3F,
    PORT_MTU: 0x3FFF,
    PORT_RX_COMP: 0xFFFFFFFF,
    PORT_TX_COMP: 0xFFFFFFFF,
    PORT_VID: 0xFFF,
}
STAGING = (TBL_VID, TBL_KEY_LO, TBL_KEY_HI, TBL_MAP_LO, TBL_MAP_HI, TBL_UNTAG_LO,
           TBL_UNTAG_HI, TBL_PORT, TBL_INDEX)
STAGING_MASK = {
    TBL_VID: 0xFFF,
    TBL_KEY_LO: 0xFFFFFFFF,
    TBL_KEY_HI: 0xFFFF,
    TBL_MAP_LO: 0xFFFFFFFF,
    TBL_MAP_HI: 0x1,
    TBL_UNTAG_LO: 0xFFFFFFFF,
    TBL_UNTAG_HI: 0x1,
    TBL_PORT: 0x3F,
    TBL_INDEX: 0x3FFF,
}
READ_ONLY = (VERSION, STATUS, SA_DROPS, LEARN_DROPS, EVENT_DROPS, INJECT_DROPS, TBL_STATUS,
             TB_PPS_SEC_LO, TB_PPS_SEC_HI, TB_PPS_NS, TB_PPS_FRAC)
WRITE_ONLY = (COMMIT, TB_CTRL, TBL_CMD)
SNAPSHOT = (TB_SEC_LO, TB_SEC_HI, TB_NS, TB_FRAC)


def port_reg(port, offset):
    return PORT_BASE + port * PORT_STRIDE + offset


def counter_reg(port, counter):
    return CNT_BASE + port * CNT_STRIDE + COUNTERS.index(counter) * 8


def mapped(address, num_ports):
    """True for every address the register map names."""
    if address in GLOBAL_RESET or address in READ_ONLY or address in WRITE_ONLY:
        return True
    if address in SNAPSHOT or address in STAGING:
        return True
    if PORT_BASE <= address < PORT_BASE + (num_ports + 1) * PORT_STRIDE:
        return (address - PORT_BASE) % PORT_STRIDE in (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18)
    if CNT_BASE <= address < CNT_BASE + (num_ports + 1) * CNT_STRIDE:
        return (address - CNT_BASE) % CNT_STRIDE < NUM_COUNTERS * 8 and address % 4 == 0
    return False
