"""Directed scenario files: one action a line, with optional expectations."""

from dataclasses import dataclass, field

from .codes import Ev, Msg, Rtype, Side
from .layouts import EventMsg, OrderMsg, SeqItem, SessionCfg


@dataclass
class Step:
    verb: str
    port: int = None
    args: dict = field(default_factory=dict)
    line: int = 0


def _value(text):
    if text in ("buy", "sell"):
        return Side.BUY if text == "buy" else Side.SELL
    return int(text, 0)


def parse(text):
    steps = []
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        step = Step(verb=words[0], line=number)
        for word in words[1:]:
            if "=" in word:
                key, value = word.split("=", 1)
                step.args[key] = value if key in ("code", "type") else _value(value)
            elif word in ("buy", "sell"):
                step.args["side"] = _value(word)
            elif step.port is None and word.isdigit():
                step.port = int(word)
            else:
                step.args["name"] = word
        steps.append(step)
    return steps


def load(path):
    with open(path) as handle:
        return parse(handle.read())


def order_message(step, timestamp, session_seq):
    args = step.args
    msg_type = {"new": Msg.NEW_ORDER, "cancel": Msg.CANCEL, "replace": Msg.REPLACE, "mass": Msg.MASS_CANCEL,
                "hb": Msg.HEARTBEAT}[step.verb]
    return OrderMsg(timestamp=timestamp, session_seq=args.get("seq", session_seq), msg_type=msg_type,
                    instrument=args.get("instr", 0), side=args.get("side", Side.BUY),
                    ord_type=args.get("market", 0), tif=args.get("tif", 0), post_only=args.get("post", 0),
                    mc_instr_filter=int("instr" in args and step.verb == "mass"),
                    mc_side_filter=int("side" in args and step.verb == "mass"),
                    clordid=args.get("id", 0), orig_or_display=args.get("orig", args.get("display", 0)),
                    price=args.get("price", 0), quantity=args.get("qty", 0))


def event_message(step, timestamp):
    args = step.args
    if step.verb == "cmd":
        code = Ev["CMD_" + args["name"]]
        return EventMsg(timestamp=timestamp, code=code, session=args.get("session", 0),
                        instrument=args.get("instr", 0), arg=args.get("arg", 0))
    code = {"up": Ev.PORT_UP, "down": Ev.PORT_DOWN, "dead": Ev.PORT_DEAD, "slow": Ev.SLOW_CONSUMER, "tick": Ev.TICK,
            "stall": Ev.JOURNAL_STALL}[step.verb]
    arg = SessionCfg.unpack(args.get("cfg", 0)).pack() if code == Ev.PORT_UP else 0
    return EventMsg(timestamp=timestamp, code=code, session=step.port or 0, arg=arg)


def sequence(steps, start=1_700_000_000_000_000_000, spacing=10):
    """Sequenced items for a scenario replayed straight into the model, in file order."""
    items = []
    session_seq = {}
    timestamp = start
    for step in steps:
        timestamp += spacing
        if step.verb in ("new", "cancel", "replace", "mass"):
            next_seq = session_seq.get(step.port, 1)
            msg = order_message(step, timestamp, next_seq)
            session_seq[step.port] = next_seq + 1
            items.append(SeqItem(len(items) + 1, False, step.port, msg.pack()))
        elif step.verb in ("up", "down", "dead", "slow", "cmd", "tick", "stall"):
            msg = event_message(step, timestamp)
            if step.verb == "up":
                session_seq[step.port] = 1
            port = msg.session if msg.code in (Ev.PORT_UP, Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER,
                                               Ev.CMD_KILL_SESSION, Ev.CMD_UNKILL_SESSION) else 0
            items.append(SeqItem(len(items) + 1, True, port, msg.pack()))
    return items


def expectations(steps):
    """(port, rtype, fields) for every expect line, in file order."""
    result = []
    for step in steps:
        if step.verb == "expect":
            fields = dict(step.args)
            rtype = Rtype[fields.pop("name")]
            result.append((step.port, rtype, fields))
    return result
