"""Reference model of the session stage and the record layouts it uses."""

from dataclasses import dataclass, field

NUM_SESSIONS = 8
NUM_INSTR = 64
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# Message types
MSG_NEW_ORDER = 1
MSG_CANCEL = 2
MSG_REPLACE = 3
MSG_MASS_CANCEL = 4
MSG_HEARTBEAT = 5

ORD_LIMIT = 0
ORD_MARKET = 1

TIF_DAY = 0
TIF_IOC = 1
TIF_FOK = 2
TIF_RSVD = 3

# Event codes
EV_TICK = 0x01
EV_PORT_UP = 0x02
EV_PORT_DOWN = 0x03
EV_PORT_DEAD = 0x04
EV_SLOW_CONSUMER = 0x05
EV_JOURNAL_STALL = 0x06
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

EVENT_CODES = [EV_TICK, EV_PORT_UP, EV_PORT_DOWN, EV_PORT_DEAD, EV_SLOW_CONSUMER,
               EV_JOURNAL_STALL, CMD_INSTR_STATE, CMD_SET_TICK, CMD_SET_BANDS,
               CMD_SET_LIMITS, CMD_SET_REF_PRICE, CMD_RECENTER, CMD_KILL_INSTR,
               CMD_KILL_SESSION, CMD_UNKILL_SESSION, CMD_RESUME_ALL]

# Reasons
RSN_NONE = 0
RSN_SESSION_DISABLED = 1
RSN_SESSION_KILLED = 2
RSN_SEQ_DUPLICATE = 3
RSN_SEQ_GAP = 4
RSN_THROTTLED = 5
RSN_BAD_FIELD = 6
RSN_ZERO_QTY = 7
RSN_FEATURE_ABSENT = 8
RSN_NOT_SUPPORTED = 9
RSN_DISCONNECT = 42
RSN_SESSION_KILL = 43

REASON_NAMES = {
    0: "NONE", 1: "SESSION_DISABLED", 2: "SESSION_KILLED", 3: "SEQ_DUPLICATE",
    4: "SEQ_GAP", 5: "THROTTLED", 6: "BAD_FIELD", 7: "ZERO_QTY",
    8: "FEATURE_ABSENT", 9: "NOT_SUPPORTED", 42: "DISCONNECT", 43: "SESSION_KILL",
}


def reason_name(code):
    return REASON_NAMES.get(code, str(code))


# --------------------------------------------------------------------------
# Layouts (bit offsets from the least significant bit of the packed value)
# --------------------------------------------------------------------------

@dataclass
class OrderMsg:
    timestamp: int = 0
    session_seq: int = 0
    msg_type: int = MSG_NEW_ORDER
    instrument: int = 0
    side: int = 0
    ord_type: int = ORD_LIMIT
    tif: int = TIF_DAY
    post_only: int = 0
    mc_instr_filter: int = 0
    mc_side_filter: int = 0
    reserved: int = 0
    clordid: int = 0
    orig_or_display: int = 0
    price: int = 0
    quantity: int = 1

    def pack(self):
        return ((self.timestamp & MASK64)
                | (self.session_seq & MASK32) << 64
                | (self.msg_type & 0xff) << 96
                | (self.instrument & 0xff) << 104
                | (self.side & 1) << 112
                | (self.ord_type & 1) << 113
                | (self.tif & 3) << 114
                | (self.post_only & 1) << 116
                | (self.mc_instr_filter & 1) << 117
                | (self.mc_side_filter & 1) << 118
                | (self.reserved & 0x1ff) << 119
                | (self.clordid & MASK32) << 128
                | (self.orig_or_display & MASK32) << 160
                | (self.price & MASK32) << 192
                | (self.quantity & MASK32) << 224)

    @classmethod
    def unpack(cls, value):
        return cls(timestamp=value & MASK64,
                   session_seq=(value >> 64) & MASK32,
                   msg_type=(value >> 96) & 0xff,
                   instrument=(value >> 104) & 0xff,
                   side=(value >> 112) & 1,
                   ord_type=(value >> 113) & 1,
                   tif=(value >> 114) & 3,
                   post_only=(value >> 116) & 1,
                   mc_instr_filter=(value >> 117) & 1,
                   mc_side_filter=(value >> 118) & 1,
                   reserved=(value >> 119) & 0x1ff,
                   clordid=(value >> 128) & MASK32,
                   orig_or_display=(value >> 160) & MASK32,
                   price=(value >> 192) & MASK32,
                   quantity=(value >> 224) & MASK32)


@dataclass
class EventMsg:
    timestamp: int = 0
    code: int = EV_TICK
    session: int = 0
    instrument: int = 0
    reserved: int = 0
    arg: int = 0
    reserved_hi: int = 0

    def pack(self):
        return ((self.timestamp & MASK64)
                | (self.code & 0xff) << 64
                | (self.session & 0xff) << 72
                | (self.instrument & 0xff) << 80
                | (self.reserved & ((1 << 40) - 1)) << 88
                | (self.arg & MASK64) << 128
                | (self.reserved_hi & MASK64) << 192)

    @classmethod
    def unpack(cls, value):
        return cls(timestamp=value & MASK64,
                   code=(value >> 64) & 0xff,
                   session=(value >> 72) & 0xff,
                   instrument=(value >> 80) & 0xff,
                   reserved=(value >> 88) & ((1 << 40) - 1),
                   arg=(value >> 128) & MASK64,
                   reserved_hi=(value >> 192) & MASK64)


def session_cfg(throttle_limit=0, throttle_shift=0, cancel_on_disconnect=0,
                stp_action=0, stp_group=0):
    return ((throttle_limit & 0xffff) << 16 | (throttle_shift & 0x1f) << 11
            | (cancel_on_disconnect & 1) << 10 | (stp_action & 3) << 8
            | (stp_group & 0xff))


def cfg_fields(cfg):
    return {
        "throttle_limit": (cfg >> 16) & 0xffff,
        "throttle_shift": (cfg >> 11) & 0x1f,
        "cancel_on_disconnect": (cfg >> 10) & 1,
    }


@dataclass
class SeqItem:
    gseq: int
    is_event: int
    port: int
    payload: int

    def pack(self):
        return (self.payload | (self.port & 7) << 256 | (self.is_event & 1) << 259
                | (self.gseq & MASK64) << 260)

    @classmethod
    def unpack(cls, value):
        return cls(gseq=(value >> 260) & MASK64, is_event=(value >> 259) & 1,
                   port=(value >> 256) & 7, payload=value & ((1 << 256) - 1))


@dataclass
class BookReq:
    item: SeqItem
    verdict: int
    mass_cancel: int
    cancel_reason: int
    cfg: int

    @classmethod
    def unpack(cls, value):
        return cls(cfg=value & MASK32,
                   cancel_reason=(value >> 32) & 0xff,
                   mass_cancel=(value >> 40) & 1,
                   verdict=(value >> 41) & 0xff,
                   item=SeqItem.unpack(value >> 49))


def order_item(gseq, port, msg):
    return SeqItem(gseq=gseq, is_event=0, port=port, payload=msg.pack())


def event_item(gseq, code, session, arg=0, timestamp=0, instrument=0):
    event = EventMsg(timestamp=timestamp, code=code, session=session, instrument=instrument,
                     arg=arg)
    return SeqItem(gseq=gseq, is_event=1, port=session & 7, payload=event.pack())


# --------------------------------------------------------------------------
# Model
# --------------------------------------------------------------------------

@dataclass
class SessionState:
    enabled: bool = False
    killed: bool = False
    expected: int = 1
    cfg: int = 0
    window: int = 0
    count: int = 0


@dataclass
class SessionModel:
    feat_iceberg: bool = True
    sessions: list = field(default_factory=lambda: [SessionState() for _ in range(NUM_SESSIONS)])

    def field_verdict(self, msg):
        is_new = msg.msg_type == MSG_NEW_ORDER
        is_cancel = msg.msg_type == MSG_CANCEL
        is_replace = msg.msg_type == MSG_REPLACE
        is_mass = msg.msg_type == MSG_MASS_CANCEL
        instr_checked = is_new or is_cancel or is_replace or (is_mass and msg.mc_instr_filter)
        known = is_new or is_cancel or is_replace or is_mass
        market = msg.ord_type == ORD_MARKET
        day = msg.tif == TIF_DAY
        display = msg.orig_or_display != 0
        bad_common = (not known
                      or (instr_checked and msg.instrument >= NUM_INSTR)
                      or msg.reserved != 0
                      or msg.tif == TIF_RSVD)
        bad_new = is_new and ((msg.post_only and (market or not day))
                              or (display and (market or not day)))
        bad_replace = is_replace and (market or not day or msg.post_only)
        if bad_common or bad_new or bad_replace:
            return RSN_BAD_FIELD
        if (is_new or is_replace) and msg.quantity == 0:
            return RSN_ZERO_QTY
        if is_new and display and not self.feat_iceberg:
            return RSN_FEATURE_ABSENT
        return RSN_NONE

    def step(self, item):
        """Apply one sequenced item and return (verdict, mass_cancel, cancel_reason, cfg)."""
        state = self.sessions[item.port]
        if item.is_event:
            event = EventMsg.unpack(item.payload)
            mass, reason = 0, RSN_NONE
            if event.session < NUM_SESSIONS:
                cancel_on_disconnect = cfg_fields(state.cfg)["cancel_on_disconnect"]
                if event.code == EV_PORT_UP:
                    state.enabled = True
                    state.expected = 1
                    state.cfg = event.arg & MASK32
                elif event.code == EV_SLOW_CONSUMER:
                    state.enabled = False
                    mass, reason = 1, RSN_DISCONNECT
                elif event.code in (EV_PORT_DOWN, EV_PORT_DEAD):
                    state.enabled = False
                    if cancel_on_disconnect:
                        mass, reason = 1, RSN_DISCONNECT
                elif event.code == CMD_KILL_SESSION:
                    state.killed = True
                    mass, reason = 1, RSN_SESSION_KILL
                elif event.code == CMD_UNKILL_SESSION:
                    state.killed = False
            return RSN_NONE, mass, reason, state.cfg

        msg = OrderMsg.unpack(item.payload)
        if not state.enabled:
            return RSN_SESSION_DISABLED, 0, RSN_NONE, state.cfg
        if state.killed:
            return RSN_SESSION_KILLED, 0, RSN_NONE, state.cfg
        if msg.session_seq < state.expected:
            return RSN_SEQ_DUPLICATE, 0, RSN_NONE, state.cfg
        if msg.session_seq > state.expected:
            return RSN_SEQ_GAP, 0, RSN_NONE, state.cfg
        state.expected = (state.expected + 1) & MASK32

        fields = cfg_fields(state.cfg)
        window = msg.timestamp >> fields["throttle_shift"]
        if window != state.window:
            state.window = window
            state.count = 0
        throttled = fields["throttle_limit"] != 0 and state.count >= fields["throttle_limit"]
        state.count += 1
        if throttled:
            return RSN_THROTTLED, 0, RSN_NONE, state.cfg
        return self.field_verdict(msg), 0, RSN_NONE, state.cfg
