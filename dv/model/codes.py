"""Enumerated codes and sizes of Arberth-ME, as in rtl/ame_pkg.sv."""

from enum import IntEnum

NUM_PORTS = 8
NUM_INSTR = 64
NUM_ORDERS = 16384
WINDOW_TICKS = 512
EGRESS_DEPTH = 256
WIRE_NO_HANDLE = 0xFFFF
MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1


class Msg(IntEnum):
    NONE = 0x00
    NEW_ORDER = 0x01
    CANCEL = 0x02
    REPLACE = 0x03
    MASS_CANCEL = 0x04
    HEARTBEAT = 0x05


class Side(IntEnum):
    BUY = 0
    SELL = 1


class OrdType(IntEnum):
    LIMIT = 0
    MARKET = 1


class Tif(IntEnum):
    DAY = 0
    IOC = 1
    FOK = 2
    RSVD = 3


class Ev(IntEnum):
    NONE = 0x00
    TICK = 0x01
    PORT_UP = 0x02
    PORT_DOWN = 0x03
    PORT_DEAD = 0x04
    SLOW_CONSUMER = 0x05
    JOURNAL_STALL = 0x06
    CMD_INSTR_STATE = 0x10
    CMD_SET_TICK = 0x11
    CMD_SET_BANDS = 0x12
    CMD_SET_LIMITS = 0x13
    CMD_SET_REF_PRICE = 0x14
    CMD_RECENTER = 0x15
    CMD_KILL_INSTR = 0x16
    CMD_KILL_SESSION = 0x17
    CMD_UNKILL_SESSION = 0x18
    CMD_RESUME_ALL = 0x19


class StateCmd(IntEnum):
    CLOSE = 0
    PREOPEN = 1
    OPEN = 2
    HALT = 3
    RESUME = 4


class Stp(IntEnum):
    CANCEL_RESTING = 0
    CANCEL_AGGRESSOR = 1
    CANCEL_BOTH = 2
    RSVD = 3


class PortState(IntEnum):
    DOWN = 0
    JOINING = 1
    LIVE = 2
    LEAVING = 3
    DEAD = 4


class Rsn(IntEnum):
    NONE = 0
    SESSION_DISABLED = 1
    SESSION_KILLED = 2
    SEQ_DUPLICATE = 3
    SEQ_GAP = 4
    THROTTLED = 5
    BAD_FIELD = 6
    ZERO_QTY = 7
    FEATURE_ABSENT = 8
    NOT_SUPPORTED = 9
    INSTR_STATE = 16
    TICK = 17
    STATIC_BAND = 18
    MAX_QTY = 19
    WINDOW = 20
    DUPLICATE_ID = 21
    UNKNOWN_ORDER = 22
    POST_ONLY_CROSS = 23
    ICEBERG_PEAK = 24
    CALL_PHASE = 25
    RECENTER_REFUSED = 26
    BAD_COMMAND = 27
    USER_CANCEL = 32
    IOC_REMAINDER = 33
    FOK_KILL = 34
    MARKET_REMAINDER = 35
    MAP_FULL = 36
    LEVEL_FULL = 37
    LEVEL_TOTAL = 38
    STORE_FULL = 39
    STP = 40
    MASS_CANCEL = 41
    DISCONNECT = 42
    SESSION_KILL = 43
    INSTR_KILL = 44
    BAND_BREACH = 45


class InstrState(IntEnum):
    CLOSED = 0
    PREOPEN = 1
    CONTINUOUS = 2
    HALTED = 3
    VOLATILITY = 4


class Oc(IntEnum):
    INPUT = 0
    ACCEPTED = 1
    REJECTED = 2
    FILL = 3
    CANCELLED = 4
    REPLACED = 5
    MASS_DONE = 6
    SESSION = 7
    STATE = 8
    AUCTION = 9
    SNAPSHOT = 10
    LEVEL = 11


class Rtype(IntEnum):
    NONE = 0x00
    ACCEPTED = 0x01
    REJECTED = 0x02
    FILL = 0x03
    FILL_SELF = 0x04
    CANCELLED = 0x05
    REPLACED = 0x06
    MASS_DONE = 0x07
    SESSION = 0x08
    DISCONNECTED = 0x09
    JNL_TRADE = 0x20
    JNL_INPUT_MSG = 0x21
    JNL_INPUT_EVENT = 0x22
    JNL_STATE = 0x23


class Md(IntEnum):
    NONE = 0x00
    LEVEL = 0x01
    TRADE = 0x02
    STATE = 0x03
    AUCTION = 0x04
    SNAP_BEGIN = 0x05
    SNAP_LEVEL = 0x06
    SNAP_END = 0x07


# Enum type names in ame_pkg.sv and the prefix our names drop
SV_ENUMS = {
    "msg_type_e": (Msg, "MSG_"),
    "side_e": (Side, "SIDE_"),
    "ord_type_e": (OrdType, "ORD_"),
    "tif_e": (Tif, "TIF_"),
    "event_code_e": (Ev, "EV_"),
    "state_cmd_e": (StateCmd, "STATE_CMD_"),
    "stp_action_e": (Stp, "STP_"),
    "port_state_e": (PortState, "PORT_"),
    "reason_e": (Rsn, "RSN_"),
    "instr_state_e": (InstrState, "INSTR_"),
    "outcome_kind_e": (Oc, "OC_"),
    "record_type_e": (Rtype, "RPT_"),
    "md_type_e": (Md, "MD_"),
}
