"""Further top-level tests of ame_top: error paths, rules and a long random run."""

import os
import random
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.codes import MASK32, NUM_PORTS, Ev, Msg, Rsn, Rtype, Side, StateCmd
from model.layouts import CmdWord, JournalRecord, OrderMsg, Report, SessionCfg
from model.traffic import TrafficMix
from tb_env import (REG_CMD, REG_CMD_ARG_HI, REG_CMD_ARG_LO, REG_CMD_LEVEL, REG_DROP_COUNT, REG_EGRESS_DROP,
                    REG_FEATURES, REG_FUTURE_BOUND, REG_HIGH_WATER, REG_ID, REG_PORT_ENABLE, REG_RELEASED,
                    REG_SESSION_CFG, REG_SESSION_REJECTS, REG_SILENCE_BOUND, REG_STALL_BOUND, REG_STATUS,
                    REG_TICK_INTERVAL, Env, Segment)
from tb_top import BUILD, ID_VALUE, AmeTest, pause_pattern, random_traffic, wait_sent

REG_SNAPSHOT_DEPTH = 0x034
HIGH_WATER_RESET = 224
CMD_DEPTH = 8
# The internal event queue and its release slot
EVENT_DEPTH = 16 + 1
CMD_PROBE_LIMIT = 80
QUIET = 10 ** 9


@dataclass
class Access:
    address: int
    write: bool
    data: int
    prdata: int
    pslverr: int
    waits: int


class ApbProbe:
    """Single APB transfers driven pin by pin, so that pslverr and wait states can be collected and compared."""

    def __init__(self, dut):
        self.dut = dut
        self.log = []

    async def access(self, address, write=False, data=0, strobe=0xF, limit=16):
        dut = self.dut

        # The host releases the bus on the edge after its own transfer, so we
        # start one edge later to avoid driving the same cycle.
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = int(write)
        dut.apb_paddr_i.value = address
        dut.apb_pwdata_i.value = data & MASK32
        dut.apb_pstrb_i.value = strobe
        dut.apb_pprot_i.value = 0
        await RisingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1

        waits = 0
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.apb_pready_o.value):
                break
            waits += 1
            if waits >= limit:
                raise AssertionError(f"APB {'write' if write else 'read'} of {address:#05x}: no pready "
                                     f"in {limit} cycles")
        result = Access(address, write, data, int(dut.apb_prdata_o.value), int(dut.apb_pslverr_o.value), waits)

        await RisingEdge(dut.clk_i)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = 0
        dut.apb_paddr_i.value = 0
        dut.apb_pwdata_i.value = 0
        dut.apb_pstrb_i.value = 0
        self.log.append(result)
        return result

    async def read(self, address):
        return await self.access(address)

    async def write(self, address, data, strobe=0xF):
        return await self.access(address, True, data, strobe)


class Errors(list):
    def expect(self, condition, text):
        if not condition:
            self.append(text)

    def raise_if_any(self, title):
        if self:
            raise AssertionError(f"{title}:\n  " + "\n  ".join(self[:40]))


def reports(env, port):
    return [Report.from_beats(f.beats) for f in env.rpt[port].frames]


def responses(env, port, clordids):
    """First accept or reject of each client order ID on a port, as a reason (0 for an accept)."""
    found = {}
    for rep in reports(env, port):
        if rep.clordid in clordids and rep.clordid not in found and rep.rtype in (Rtype.ACCEPTED, Rtype.REJECTED):
            found[rep.clordid] = rep.reason if rep.rtype == Rtype.REJECTED else 0
    return [found.get(c) for c in clordids]


def new_order(clordid, side, price, quantity, instrument, session_seq=0, **extra):
    return OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=side, price=price, quantity=quantity,
                    clordid=clordid, session_seq=session_seq, **extra)


def cancel(clordid, orig, instrument, session_seq=0):
    return OrderMsg(msg_type=Msg.CANCEL, instrument=instrument, clordid=clordid, orig_or_display=orig,
                    session_seq=session_seq)


def journal_inputs(model):
    return [r.item for r in model.journal if r.is_input]


def event_codes(model):
    return [item.message().code for item in journal_inputs(model) if item.is_event]


class CheckTest(AmeTest):
    """AmeTest with a hook that runs while the block is still initialising."""

    async def run_phase(self):
        self.raise_objection()
        trace = BUILD / type(self).__name__ / f"trace_{os.environ.get('AME_FEATURES', '1111')}.txt"
        self.env = Env(self.dut, self.rng, self.features, trace)
        await self.env.start()
        await self.during_init(self.env)
        await self.env.host.wait_init()
        await self.check_identity()
        await self.body(self.env)
        self.drop_objection()

    async def during_init(self, env):
        pass

    async def settle(self, env, ports, cycles=60):
        await wait_sent(env, ports)
        await env.cycles(cycles)

    def feature_bits(self):
        return sum(int(self.features[name]) << i for i, name in enumerate(("auction", "iceberg", "stp", "snapshot")))


# Ingress errors


@pyuvm.test()
class IngressErrorTest(CheckTest):
    """Malformed frames and bad stamps on one port while seven others trade, with DROP_COUNT read back."""

    PORT = 3

    def frame(self, msg):
        return msg.to_bytes()

    async def body(self, env):
        port = self.PORT
        gateway = env.gateways[port]
        others = [p for p in range(NUM_PORTS) if p != port]
        env.future_bound = 2000
        await env.host.write64(REG_FUTURE_BOUND, env.future_bound)
        await env.join(*others)
        await self.open_instruments(env, (1, 2))
        await random_traffic(env, self.rng, others, 30, TrafficMix(instruments=(1, 2)), gaps=(0, 16))

        # Join with the gateway quiet, then read t_up from the journal
        gateway.heartbeat_every = QUIET
        await env.join(port)
        t_up = await self.join_time(env, port)
        good = 0
        drops = 0

        def post_good(price, timestamp=None):
            nonlocal good
            good += 1
            gateway.post(new_order(100 + good, Side.BUY, price, 1, 2, session_seq=good), timestamp=timestamp)

        def bad(timestamp, **fields):
            values = dict(msg_type=Msg.NEW_ORDER, instrument=2, side=Side.BUY, price=190, quantity=1,
                          clordid=900 + drops, session_seq=good + 1)
            values.update(fields)
            return OrderMsg(timestamp=timestamp, **values)

        # Stamps below and at the join time
        gateway.post_frame(self.frame(bad(t_up - 5)))
        gateway.post_frame(self.frame(bad(t_up)))
        drops += 2
        post_good(180, timestamp=t_up + 1)
        await self.settle(env, (port,))

        # Short frame, long frames and bad tkeep
        now = env.time.now
        gateway.post_frame(self.frame(bad(now))[:24])
        gateway.post_frame(self.frame(bad(now)) + bytes(8))
        gateway.post_frame(self.frame(bad(now)) * 2 + bytes(8))
        gateway.post_frame(self.frame(bad(now))[:8])
        drops += 4
        post_good(181)
        keep = [1] * 32
        for beat, mask in ((2, 0x0F), (0, 0xFE), (3, 0x00)):
            pattern = list(keep)
            pattern[8 * beat:8 * beat + 8] = [(mask >> i) & 1 for i in range(8)]
            gateway.post_frame(self.frame(bad(env.time.now)), keep=pattern)
            drops += 1
        post_good(182)
        await self.settle(env, (port,))

        # Unknown message types
        for msg_type in (0x00, 0x06, 0xFF):
            gateway.post_frame(self.frame(bad(env.time.now, msg_type=msg_type)))
            drops += 1
        post_good(183)
        await self.settle(env, (port,))

        # Regression below the watermark, then a stamp equal to it
        watermark = gateway.last_stamp
        gateway.post_frame(self.frame(bad(watermark - 10)))
        drops += 1
        post_good(184, timestamp=watermark)
        await self.settle(env, (port,))

        # Beyond FUTURE_BOUND, then just inside it
        now = env.time.now
        gateway.post_frame(self.frame(bad(now + 3 * env.future_bound)))
        drops += 1
        post_good(185, timestamp=now + env.future_bound // 2)
        post_good(186)
        await self.settle(env, (port,), cycles=2 * env.future_bound // 2)

        gateway.heartbeat_every = 40
        await wait_sent(env, others)
        model = await self.finish(env)

        errors = Errors()
        counted = await env.host.read(REG_DROP_COUNT + 4 * port)
        errors.expect(counted == drops, f"DROP_COUNT[{port}] reads {counted}, {drops} malformed or badly stamped "
                                        f"messages were sent")
        errors.expect(env.drops_expected[port] == drops,
                      f"ingress rules give {env.drops_expected[port]} drops on port {port}, {drops} were sent")
        released = [i for i in journal_inputs(model) if not i.is_event and i.port == port]
        errors.expect(len(released) == good, f"port {port}: {len(released)} messages released, {good} good ones sent")
        answers = responses(env, port, [100 + n for n in range(1, good + 1)])
        errors.expect(answers == [0] * good, f"port {port}: good messages answered {answers}")
        carried = {i.port for i in journal_inputs(model) if not i.is_event}
        errors.expect(carried >= set(others), f"ports {sorted(set(others) - carried)} had nothing released")
        trades = sum(1 for r in model.journal if r.report.rtype == Rtype.JNL_TRADE)
        errors.expect(trades > 5, f"only {trades} trades among the other ports")
        errors.raise_if_any("ingress errors")

    async def join_time(self, env, port, limit=4000):
        for _ in range(limit // 8):
            for frame in env.jnl.frames:
                record = JournalRecord.from_beats(frame.beats)
                if record.is_input and record.item.is_event:
                    event = record.item.message()
                    if event.code == Ev.PORT_UP and event.session == port:
                        return event.timestamp
            await env.cycles(8)
        raise AssertionError(f"port-up of port {port} was not journaled within {limit} cycles")


# Registers


RESET_VALUES = [
    ("PORT_ENABLE", REG_PORT_ENABLE, 0),
    ("SILENCE_BOUND lo", REG_SILENCE_BOUND, 0),
    ("SILENCE_BOUND hi", REG_SILENCE_BOUND + 4, 0),
    ("FUTURE_BOUND lo", REG_FUTURE_BOUND, 0),
    ("FUTURE_BOUND hi", REG_FUTURE_BOUND + 4, 0),
    ("TICK_INTERVAL lo", REG_TICK_INTERVAL, 0),
    ("TICK_INTERVAL hi", REG_TICK_INTERVAL + 4, 0),
    ("HIGH_WATER", REG_HIGH_WATER, HIGH_WATER_RESET),
    ("STALL_BOUND", REG_STALL_BOUND, 0),
    ("SNAPSHOT_DEPTH", REG_SNAPSHOT_DEPTH, 0),
    ("CMD_ARG_LO", REG_CMD_ARG_LO, 0),
    ("CMD_ARG_HI", REG_CMD_ARG_HI, 0),
    ("CMD_LEVEL", REG_CMD_LEVEL, 0),
    ("RELEASED lo", REG_RELEASED, 0),
    ("RELEASED hi", REG_RELEASED + 4, 0),
    ("SESSION_REJECTS", REG_SESSION_REJECTS, 0),
] + [(f"SESSION_CFG[{n}]", REG_SESSION_CFG + 4 * n, 0) for n in range(NUM_PORTS)] \
  + [(f"DROP_COUNT[{n}]", REG_DROP_COUNT + 4 * n, 0) for n in range(NUM_PORTS)] \
  + [(f"EGRESS_DROP[{n}]", REG_EGRESS_DROP + 4 * n, 0) for n in range(NUM_PORTS)]

READ_ONLY = [REG_ID, REG_FEATURES, REG_STATUS, REG_CMD_LEVEL, REG_RELEASED, REG_RELEASED + 4, REG_SESSION_REJECTS] \
    + [REG_DROP_COUNT + 4 * n for n in range(NUM_PORTS)] + [REG_EGRESS_DROP + 4 * n for n in range(NUM_PORTS)]

UNDEFINED = [0x00C, 0x038, 0x03C, 0x070, 0x07C, 0x08C, 0x0FC, 0x140, 0x144, 0x200, 0x800, 0xFFC]

# Immediate registers, written and read back before any port joins. The tick
# interval is written high word first so that no value in force can tick.
READ_BACK = [
    ("SILENCE_BOUND lo", REG_SILENCE_BOUND, 0x89ABCDEF, 0),
    ("SILENCE_BOUND hi", REG_SILENCE_BOUND + 4, 0x01234567, 0),
    ("FUTURE_BOUND lo", REG_FUTURE_BOUND, 0x5A5A5A5A, 0),
    ("FUTURE_BOUND hi", REG_FUTURE_BOUND + 4, 0xA5A5A5A5, 0),
    ("TICK_INTERVAL hi", REG_TICK_INTERVAL + 4, 0x00000100, 0),
    ("TICK_INTERVAL lo", REG_TICK_INTERVAL, 0x00001234, 0),
    ("HIGH_WATER", REG_HIGH_WATER, 0xA5, HIGH_WATER_RESET),
    ("STALL_BOUND", REG_STALL_BOUND, 0xDEADBEEF, 0),
    ("SNAPSHOT_DEPTH", REG_SNAPSHOT_DEPTH, 0x3C, 0),
    ("CMD_ARG_LO", REG_CMD_ARG_LO, 0xCAFEF00D, 0),
    ("CMD_ARG_HI", REG_CMD_ARG_HI, 0x0BADC0DE, 0),
] + [(f"SESSION_CFG[{n}]", REG_SESSION_CFG + 4 * n, 0x9E3779B9 ^ (n * 0x01010101), 0) for n in range(NUM_PORTS)]

BAD_CODES = [0x00, 0x01, 0x02, 0x05, 0x06, 0x07, 0x0F, 0x1A, 0x1F, 0x20, 0x80, 0xFF]


@pyuvm.test()
class RegisterTest(CheckTest):
    """Reset values, read-back, every pslverr case and a full command queue, through a pin-level APB probe."""

    async def during_init(self, env):
        probe = ApbProbe(self.dut)
        errors = Errors()
        status = await probe.read(REG_STATUS)
        errors.expect(status.prdata == 0, f"STATUS reads {status.prdata:#x} while initialising")
        identity = await probe.read(REG_ID)
        errors.expect(identity.prdata == ID_VALUE, f"ID reads {identity.prdata:#x}")
        features = await probe.read(REG_FEATURES)
        errors.expect(features.prdata & 0xF == self.feature_bits(),
                      f"FEATURES reads {features.prdata:#x}, build has {self.feature_bits():#x}")
        for name, address, value in RESET_VALUES:
            access = await probe.read(address)
            errors.expect(access.prdata == value, f"{name} resets to {access.prdata:#x}, expected {value:#x}")
        for port in range(NUM_PORTS):
            errors.expect(int(getattr(self.dut, f"in{port}_tready_o").value) == 0,
                          f"in{port}_tready_o high while initialising")
        for output in env.outputs():
            errors.expect(int(getattr(self.dut, f"{output.prefix}_tvalid_o").value) == 0,
                          f"{output.prefix}_tvalid_o high while initialising")
        self.check_accesses(probe, errors)
        errors.raise_if_any("reset values")

    def check_accesses(self, probe, errors, refused=()):
        for access in probe.log:
            kind = "write" if access.write else "read"
            errors.expect(access.waits == 0, f"{kind} of {access.address:#05x} took {access.waits} wait states")
            expected = int(any(access is r for r in refused))
            errors.expect(access.pslverr == expected,
                          f"{kind} of {access.address:#05x} data {access.data:#x}: pslverr {access.pslverr}, "
                          f"expected {expected}")
        probe.log = []

    async def body(self, env):
        probe = ApbProbe(self.dut)
        errors = Errors()
        status = await probe.read(REG_STATUS)
        errors.expect(status.prdata == 1, f"STATUS reads {status.prdata:#x} after initialisation")

        # Immediate registers hold whole words, pstrb is ignored
        for name, address, value, _ in READ_BACK:
            await probe.write(address, value, strobe=0x1)
        for name, address, value, _ in READ_BACK:
            # Without the snapshot option SNAPSHOT_DEPTH ignores writes
            expected = 0 if address == REG_SNAPSHOT_DEPTH and not self.feature_bits() & 0x8 else value
            access = await probe.read(address)
            errors.expect(access.prdata == expected,
                          f"{name} reads {access.prdata:#x} after a write of {value:#x}, expected {expected:#x}")
        for name, address, _, reset in READ_BACK:
            await probe.write(address, reset)
        for name, address, _, reset in READ_BACK:
            access = await probe.read(address)
            errors.expect(access.prdata == reset, f"{name} reads {access.prdata:#x} after a write of {reset:#x}")
        self.check_accesses(probe, errors)

        # Undefined addresses and read-only registers
        refused = []
        for address in UNDEFINED:
            refused.append(await probe.read(address))
            refused.append(await probe.write(address, 0xFFFFFFFF))
        for address in READ_ONLY:
            refused.append(await probe.write(address, 0x5A5A5A5A))
        kept = [(REG_ID, ID_VALUE), (REG_STATUS, 1), (REG_CMD_LEVEL, 0), (REG_RELEASED, 0), (REG_RELEASED + 4, 0),
                (REG_SESSION_REJECTS, 0)] + [(REG_DROP_COUNT + 4 * n, 0) for n in range(NUM_PORTS)] \
            + [(REG_EGRESS_DROP + 4 * n, 0) for n in range(NUM_PORTS)]
        for address, value in kept:
            access = await probe.read(address)
            errors.expect(access.prdata == value, f"register {address:#05x} reads {access.prdata:#x} after a "
                                                  f"refused write, expected {value:#x}")
        features = await probe.read(REG_FEATURES)
        errors.expect(features.prdata & 0xF == self.feature_bits(), "FEATURES changed by a refused write")

        # Command codes that are not software commands, sessions above 7
        for code in BAD_CODES:
            refused.append(await probe.write(REG_CMD, CmdWord(code=code, instrument=1, session=0).pack()))
        for code in (Ev.CMD_KILL_SESSION, Ev.CMD_SET_TICK, Ev.CMD_RESUME_ALL):
            for session in (8, 0x80, 0xFF):
                refused.append(await probe.write(REG_CMD, CmdWord(code=code, instrument=1, session=session).pack()))

        # A read of the write-only CMD is not among the refused cases
        await probe.read(REG_CMD)
        level = await probe.read(REG_CMD_LEVEL)
        errors.expect(level.prdata == 0, f"CMD_LEVEL reads {level.prdata} after refused commands")
        self.check_accesses(probe, errors, refused)
        errors.raise_if_any("register access")

        await self.full_queue(env, probe)
        model = await self.finish(env)
        written = [word for _, word, _ in env.host.commands]
        codes = [c for c in event_codes(model) if c >= Ev.CMD_INSTR_STATE]
        assert codes == [w.code for w in written], f"commands sequenced {codes}, accepted {written}"

    async def full_queue(self, env, probe):
        """A live port that sends nothing holds every command back, so the queue fills."""
        errors = Errors()
        gateway = env.gateways[0]
        gateway.heartbeat_every = QUIET
        await env.join(0)
        for _ in range(100):
            if (await env.host.read(REG_STATUS) >> 8) & 1:
                break
            await env.cycles(8)
        else:
            raise AssertionError("port 0 did not go live")
        enabled = await env.host.read(REG_PORT_ENABLE)
        errors.expect(enabled == 1, f"PORT_ENABLE reads {enabled:#x} with port 0 live")

        accepted = 0
        refused = []
        levels = []
        for index in range(CMD_PROBE_LIMIT):
            await probe.write(REG_CMD_ARG_LO, 100 + index)
            await probe.write(REG_CMD_ARG_HI, 0)
            word = CmdWord(code=Ev.CMD_SET_REF_PRICE, instrument=20, session=0)
            access = await probe.write(REG_CMD, word.pack())
            if access.pslverr:
                refused.append(access)
                break
            env.host.commands.append((env.time.edge, word, 100 + index))
            accepted += 1
            levels.append((await probe.read(REG_CMD_LEVEL)).prdata)
        released = await env.host.read64(REG_RELEASED)
        errors.expect(released == 1, f"{released} items released while port 0 was silent, only its port-up may go")
        # The sequencer stamps commands into its internal event queue and
        # release slot until both are full, and only then does the command
        # queue fill.
        depth = EVENT_DEPTH + CMD_DEPTH
        errors.expect(accepted == depth, f"{accepted} commands taken before pslverr, the queues hold "
                                         f"{EVENT_DEPTH} + {CMD_DEPTH}")
        errors.expect(levels == [0] * EVENT_DEPTH + list(range(1, CMD_DEPTH + 1)),
                      f"CMD_LEVEL after each taken command reads {levels}")
        level = await probe.read(REG_CMD_LEVEL)
        errors.expect(level.prdata == CMD_DEPTH, f"CMD_LEVEL reads {level.prdata} after the refused write")
        self.check_accesses(probe, errors, refused)

        gateway.heartbeat_every = 40
        await env.cycles(400)
        level = await probe.read(REG_CMD_LEVEL)
        errors.expect(level.prdata == 0, f"CMD_LEVEL reads {level.prdata} once the port sends heartbeats")
        self.check_accesses(probe, errors)
        errors.raise_if_any("command queue")


# Session rules


@pyuvm.test()
class SessionRulesTest(CheckTest):
    """Sequence numbers, throttle windows, kill and unkill, software disconnects and sessions without orders."""

    INSTR = 3

    async def body(self, env):
        self.errors = Errors()
        configs = {3: SessionCfg(throttle_shift=14, throttle_limit=3), 4: SessionCfg(cancel_on_disconnect=1),
                   5: SessionCfg(cancel_on_disconnect=0)}
        for port, cfg in configs.items():
            await env.host.session_cfg(port, cfg)
        await env.join(0, 1, 2, 3, 4, 5, 6)
        await self.open_instruments(env, (self.INSTR,))

        await self.sequence_numbers(env)
        await self.kill(env)
        await self.throttle(env)
        await self.disconnect(env)
        await self.no_orders(env)
        self.model = await self.finish(env)
        self.check(env)
        self.errors.raise_if_any("session rules")

    async def sequence_numbers(self, env):
        numbers = [1, 2, 2, 4, 3, 3, 4]
        for index, number in enumerate(numbers):
            env.gateways[1].post(new_order(10 + index, Side.BUY, 150 + index, 2, self.INSTR, session_seq=number))
        await self.settle(env, (1,))
        self.expect_answers = {1: ([10 + i for i in range(7)], [0, 0, Rsn.SEQ_DUPLICATE, Rsn.SEQ_GAP, 0,
                                                                 Rsn.SEQ_DUPLICATE, 0])}

    async def kill(self, env):
        gateway = env.gateways[2]
        for number in range(1, 4):
            gateway.post(new_order(20 + number, Side.BUY, 160 + number, 3, self.INSTR, session_seq=number))
        await self.settle(env, (2,))
        await env.host.command(Ev.CMD_KILL_SESSION, session=2)
        await env.cycles(60)
        gateway.post(new_order(31, Side.BUY, 165, 1, self.INSTR, session_seq=4))
        gateway.post(cancel(32, 21, self.INSTR, session_seq=5))
        await self.settle(env, (2,))
        await env.host.command(Ev.CMD_UNKILL_SESSION, session=2)
        await env.cycles(60)
        gateway.post(new_order(33, Side.BUY, 166, 1, self.INSTR, session_seq=4))
        gateway.post(new_order(34, Side.BUY, 167, 1, self.INSTR, session_seq=6))
        gateway.post(new_order(35, Side.BUY, 168, 1, self.INSTR, session_seq=5))
        await self.settle(env, (2,))
        self.expect_answers[2] = ([21, 22, 23, 31, 32, 33, 34, 35],
                                  [0, 0, 0, Rsn.SESSION_KILLED, Rsn.SESSION_KILLED, 0, Rsn.SEQ_GAP, 0])

    async def throttle(self, env):
        gateway = env.gateways[3]
        window = 1 << 14
        start = ((env.time.now + 800) // window + 1) * window
        gateway.post(new_order(41, Side.BUY, 140, 1, self.INSTR, session_seq=1), timestamp=start + 10)
        gateway.post(new_order(42, Side.BUY, 141, 1, self.INSTR, session_seq=2), timestamp=start + 20)
        await self.settle(env, (3,))

        # Reconnect inside the same window: the count carries over
        await env.leave(3)
        await env.cycles(80)
        await env.join(3)
        gateway.post(new_order(43, Side.BUY, 142, 1, self.INSTR, session_seq=1))
        gateway.post(new_order(44, Side.BUY, 143, 1, self.INSTR, session_seq=2))
        await self.settle(env, (3,))
        if gateway.last_stamp >= start + window:
            raise AssertionError("throttle case left its window before the reconnect was done")

        # Next window: a duplicate does not count
        following = start + window
        for clordid, number in ((45, 3), (46, 3), (47, 4), (48, 5), (49, 6), (50, 7)):
            gateway.post(new_order(clordid, Side.BUY, 100 + clordid, 1, self.INSTR, session_seq=number),
                         timestamp=following + 5 + clordid)
        await self.settle(env, (3,))
        self.expect_answers[3] = (list(range(41, 51)), [0, 0, 0, Rsn.THROTTLED, 0, Rsn.SEQ_DUPLICATE, 0, 0,
                                                        Rsn.THROTTLED, Rsn.THROTTLED])

    async def disconnect(self, env):
        for port in (4, 5):
            for number in (1, 2):
                env.gateways[port].post(new_order(number, Side.SELL, 200 + 2 * port + number, 5, self.INSTR,
                                                  session_seq=number))
        await self.settle(env, (4, 5))
        await env.leave(4, 5)
        await env.cycles(120)

        # Port 5 kept its orders, so they trade while it is down
        env.gateways[0].post(new_order(60, Side.BUY, 212, 7, self.INSTR))
        await self.settle(env, (0,), cycles=200)
        await env.join(5)
        env.gateways[5].post(cancel(3, 2, self.INSTR, session_seq=1))
        await self.settle(env, (5,))

    async def no_orders(self, env):
        for session in (6, 7):
            await env.host.command(Ev.CMD_KILL_SESSION, session=session)
        await env.cycles(60)
        for session in (6, 7):
            await env.host.command(Ev.CMD_UNKILL_SESSION, session=session)
        await env.cycles(60)

    def check(self, env):
        errors = self.errors
        for port, (clordids, reasons) in self.expect_answers.items():
            seen = responses(env, port, clordids)
            errors.expect(seen == [int(r) for r in reasons],
                          f"port {port}: answers {seen} to client IDs {clordids}, expected {[int(r) for r in reasons]}")

        # Kill cancels the three resting orders
        killed = [r for r in reports(env, 2) if r.rtype == Rtype.CANCELLED and r.reason == Rsn.SESSION_KILL]
        errors.expect(sorted(r.price for r in killed) == [161, 162, 163],
                      f"kill cancelled {[(r.price, r.quantity) for r in killed]}")

        # cancel_on_disconnect on for port 4, off for port 5
        port4 = [r for r in reports(env, 4) if r.rtype == Rtype.CANCELLED]
        errors.expect([r.reason for r in port4] == [Rsn.DISCONNECT] * 2,
                      f"port 4 cancels {[(r.reason, r.price) for r in port4]}, expected two with DISCONNECT")
        port5 = reports(env, 5)
        fills = [r for r in port5 if r.rtype == Rtype.FILL]
        errors.expect([(r.price, r.quantity) for r in fills] == [(211, 5), (212, 2)],
                      f"port 5 fills while down {[(r.price, r.quantity) for r in fills]}")
        user = [r for r in port5 if r.rtype == Rtype.CANCELLED]
        errors.expect([(r.reason, r.quantity) for r in user] == [(Rsn.USER_CANCEL, 3)],
                      f"port 5 cancels {[(r.reason, r.quantity) for r in user]}, expected the rest of its order")

        # Session events for sessions without orders
        for session in (6, 7):
            seen = [(r.rtype, r.quantity) for r in reports(env, session)
                    if r.rtype in (Rtype.MASS_DONE, Rtype.SESSION)]
            want = [(Rtype.MASS_DONE, 0), (Rtype.SESSION, Ev.CMD_KILL_SESSION),
                    (Rtype.SESSION, Ev.CMD_UNKILL_SESSION)]
            if session == 6:
                want = [(Rtype.SESSION, Ev.PORT_UP)] + want
            errors.expect(seen == want, f"session {session} reports {seen}, expected {want}")


# Instrument rules


@pyuvm.test()
class InstrumentRulesTest(CheckTest):
    """State commands, entry checks, window and recenter, and the dynamic band with its latched reference."""

    breach_checks = True

    async def body(self, env):
        self.errors = Errors()
        self.expected = []
        self.next_id = 1000
        await env.join(0, 1)
        await self.states(env)
        await self.entry_checks(env)
        await self.recenter(env)
        await self.dynamic_band(env)
        model = await self.finish(env)
        self.check(env, model)
        self.errors.raise_if_any("instrument rules")

    async def command(self, env, code, instrument, arg=0, outcome=None):
        await env.host.command(code, instrument=instrument, arg=arg)
        self.expected.append(("command", instrument, code, arg, outcome))
        await env.cycles(30)

    async def orders(self, env, port, rows):
        """rows of (side, price, quantity, instrument, expected reason or None for an accept)."""
        ids = []
        for side, price, quantity, instrument, reason in rows:
            self.next_id += 1
            env.gateways[port].post(new_order(self.next_id, side, price, quantity, instrument))
            ids.append(self.next_id)
            self.expected.append(("order", port, self.next_id, reason))
        await self.settle(env, (port,), cycles=40)
        return ids

    async def cancel_order(self, env, port, orig, instrument, reason=Rsn.USER_CANCEL):
        self.next_id += 1
        env.gateways[port].post(cancel(self.next_id, orig, instrument))
        self.expected.append(("cancel", port, self.next_id, orig, reason))
        await self.settle(env, (port,), cycles=40)

    async def states(self, env):
        instr = 10
        state = Ev.CMD_INSTR_STATE
        bad = Rsn.BAD_COMMAND
        await self.orders(env, 0, [(Side.BUY, 100, 1, instr, Rsn.INSTR_STATE)])
        await self.command(env, state, instr, StateCmd.HALT, bad)
        await self.command(env, state, instr, StateCmd.RESUME, bad)
        await self.command(env, state, instr, StateCmd.PREOPEN, 1)
        await self.command(env, state, instr, StateCmd.PREOPEN, bad)
        bid, = await self.orders(env, 0, [(Side.BUY, 100, 4, instr, None)])
        await self.orders(env, 1, [(Side.SELL, 101, 2, instr, None)])
        await self.command(env, state, instr, StateCmd.OPEN, 2)
        await self.command(env, state, instr, StateCmd.OPEN, bad)
        await self.command(env, state, instr, StateCmd.PREOPEN, bad)
        await self.orders(env, 0, [(Side.BUY, 101, 1, instr, None)])
        await self.command(env, state, instr, StateCmd.HALT, 3)
        await self.command(env, state, instr, StateCmd.HALT, bad)
        await self.command(env, state, instr, StateCmd.OPEN, bad)
        await self.orders(env, 0, [(Side.BUY, 101, 1, instr, Rsn.INSTR_STATE)])
        await self.cancel_order(env, 0, bid, instr)
        await self.command(env, state, instr, StateCmd.RESUME, 2)
        await self.command(env, state, instr, StateCmd.CLOSE, 0)
        await self.cancel_order(env, 1, bid, instr, Rsn.UNKNOWN_ORDER)
        await self.command(env, state, instr, StateCmd.PREOPEN, 1)
        await self.command(env, state, instr, StateCmd.HALT, 3)
        await self.command(env, state, instr, StateCmd.RESUME, 1)
        await self.orders(env, 0, [(Side.BUY, 99, 1, instr, None)])
        await self.command(env, state, instr, StateCmd.CLOSE, 0)
        await self.command(env, state, instr, 5, bad)
        await self.command(env, state, instr, 7, bad)
        await self.orders(env, 0, [(Side.BUY, 99, 1, instr, Rsn.INSTR_STATE)])

    async def entry_checks(self, env):
        instr = 11
        await self.command(env, Ev.CMD_SET_REF_PRICE, instr, 200, 0)
        await self.command(env, Ev.CMD_INSTR_STATE, instr, StateCmd.OPEN, 2)
        await self.command(env, Ev.CMD_SET_TICK, instr, 1, 2)
        ids = await self.orders(env, 0, [(Side.BUY, 201, 5, instr, Rsn.TICK), (Side.BUY, 200, 5, instr, None)])
        self.resting = ids[1]
        await self.command(env, Ev.CMD_SET_BANDS, instr, 10, 2)
        await self.orders(env, 0, [(Side.BUY, 212, 1, instr, Rsn.STATIC_BAND), (Side.BUY, 211, 1, instr, Rsn.TICK),
                                   (Side.BUY, 210, 1, instr, None), (Side.BUY, 188, 1, instr, Rsn.STATIC_BAND),
                                   (Side.BUY, 190, 1, instr, None)])
        await self.command(env, Ev.CMD_SET_LIMITS, instr, 50, 2)
        await self.orders(env, 0, [(Side.BUY, 200, 51, instr, Rsn.MAX_QTY), (Side.BUY, 200, 50, instr, None),
                                   (Side.BUY, 212, 51, instr, Rsn.STATIC_BAND)])
        await self.command(env, Ev.CMD_SET_BANDS, instr, 0, 2)
        await self.orders(env, 0, [(Side.BUY, 512, 1, instr, Rsn.WINDOW), (Side.BUY, 510, 1, instr, None),
                                   (Side.BUY, -2, 1, instr, Rsn.WINDOW), (Side.BUY, 512, 51, instr, Rsn.MAX_QTY)])
        env.gateways[0].post(new_order(self.resting, Side.BUY, 198, 1, instr))
        self.expected.append(("order", 0, self.resting, Rsn.DUPLICATE_ID))
        await self.settle(env, (0,), cycles=40)

    async def recenter(self, env):
        instr = 11
        ids = await self.orders(env, 0, [(Side.BUY, 70, 1, instr, None)])
        await self.command(env, Ev.CMD_INSTR_STATE, instr, StateCmd.HALT, 3)
        await self.command(env, Ev.CMD_RECENTER, instr, 512, Rsn.RECENTER_REFUSED)
        await self.command(env, Ev.CMD_RECENTER, instr, 128, Rsn.RECENTER_REFUSED)
        await self.cancel_order(env, 0, ids[0], instr)
        await self.command(env, Ev.CMD_RECENTER, instr, 128, 3)
        await self.command(env, Ev.CMD_INSTR_STATE, instr, StateCmd.RESUME, 2)
        await self.orders(env, 0, [(Side.BUY, 638, 1, instr, None), (Side.BUY, 640, 1, instr, Rsn.WINDOW),
                                   (Side.BUY, 126, 1, instr, Rsn.WINDOW), (Side.BUY, 128, 1, instr, None)])

    async def dynamic_band(self, env):
        # Without the auction option the interruption takes cancels only
        in_call = None if self.features["auction"] else Rsn.INSTR_STATE

        # Asks 4 and 8 ticks above a reference of 100 with a band of 5
        await self.band_setup(env, 12)
        await self.orders(env, 1, [(Side.SELL, 104, 3, 12, None), (Side.SELL, 108, 3, 12, None)])
        self.breach_first, = await self.orders(env, 0, [(Side.BUY, 110, 6, 12, None)])
        self.breach_after, = await self.orders(env, 0, [(Side.BUY, 110, 3, 12, in_call)])

        # A sweep that would walk the band along
        await self.band_setup(env, 13)
        await self.orders(env, 1, [(Side.SELL, 104, 2, 13, None), (Side.SELL, 105, 2, 13, None),
                                   (Side.SELL, 108, 2, 13, None)])
        self.breach_walk, = await self.orders(env, 0, [(Side.BUY, 110, 6, 13, None)])

        # Sell side, and a band that stops the first fill
        await self.band_setup(env, 14)
        await self.orders(env, 1, [(Side.BUY, 96, 2, 14, None), (Side.BUY, 94, 2, 14, None),
                                   (Side.SELL, 110, 2, 14, None)])
        self.breach_sell, = await self.orders(env, 0, [(Side.SELL, 90, 4, 14, None)])
        self.breach_none, = await self.orders(env, 0, [(Side.BUY, 112, 2, 14, in_call)])

    async def band_setup(self, env, instr):
        await self.command(env, Ev.CMD_SET_REF_PRICE, instr, 100, 0)
        await self.command(env, Ev.CMD_SET_BANDS, instr, 5 << 32, 0)
        await self.command(env, Ev.CMD_INSTR_STATE, instr, StateCmd.OPEN, 2)

    def check(self, env, model):
        errors = self.errors

        # Commands in journal order: state report or reject, after the trades of an uncross
        outcomes = []
        for index, record in enumerate(model.journal):
            if record.is_input and record.item.is_event and record.item.message().code >= Ev.CMD_INSTR_STATE:
                answers = [later for later in model.journal[index + 1:]
                           if later.is_input or later.report.rtype != Rtype.JNL_TRADE][:1]
                following = answers[0].report if answers and not answers[0].is_input else None
                if following is not None and following.rtype == Rtype.JNL_STATE:
                    outcomes.append(following.quantity)
                elif following is not None and following.rtype == Rtype.REJECTED:
                    outcomes.append(following.reason)
                else:
                    outcomes.append(None)
        wanted = [int(e[4]) for e in self.expected if e[0] == "command"]
        errors.expect(outcomes == wanted, f"command outcomes {outcomes}, expected {wanted}")

        for entry in self.expected:
            if entry[0] == "order":
                _, port, clordid, reason = entry
                seen = [r for r in reports(env, port) if r.clordid == clordid and r.rtype in (Rtype.ACCEPTED,
                                                                                              Rtype.REJECTED)]
                want = int(reason or 0)
                answers = [r.reason if r.rtype == Rtype.REJECTED else 0 for r in seen]
                errors.expect(want in answers, f"port {port} order {clordid}: answers {answers}, expected {want}")
            elif entry[0] == "cancel":
                _, port, clordid, orig, reason = entry
                seen = [r for r in reports(env, port) if (r.rtype == Rtype.REJECTED and r.clordid == clordid)
                        or (r.rtype == Rtype.CANCELLED and r.reason == Rsn.USER_CANCEL and r.clordid == orig)]
                errors.expect([r.reason for r in seen][:1] == [int(reason)],
                              f"port {port} cancel {clordid} of {orig}: {[(r.rtype, r.reason) for r in seen]}")

        if not self.breach_checks:
            return

        # With the auction option a limit remainder rests in the interruption that the breach started
        rests = self.features["auction"]
        self.check_band(env, self.breach_first, [(104, 3)], 0 if rests else 3)
        self.check_band(env, self.breach_after, [], 0)
        self.check_band(env, self.breach_walk, [(104, 2), (105, 2)], 0 if rests else 2)
        self.check_band(env, self.breach_sell, [(96, 2)], 0 if rests else 2)
        self.check_band(env, self.breach_none, [], 0)

    def check_band(self, env, clordid, fills, breach):
        seen = [r for r in reports(env, 0) if r.clordid == clordid]
        got = [(r.price, r.quantity) for r in seen if r.rtype == Rtype.FILL]
        cancelled = [(r.reason, r.quantity) for r in seen if r.rtype == Rtype.CANCELLED]
        self.errors.expect(got == fills, f"order {clordid}: fills {got}, expected {fills}")
        want = [(Rsn.BAND_BREACH, breach)] if breach else []
        self.errors.expect(cancelled == want, f"order {clordid}: cancels {cancelled}, expected {want}")


@pyuvm.test()
class CallPhaseTest(InstrumentRulesTest):
    """In pre-open, also when resumed into it from a halt, an order that would cross rests, or is rejected without
    the auction option."""

    breach_checks = False

    async def body(self, env):
        self.errors = Errors()
        self.expected = []
        self.next_id = 2000
        instr = 10
        state = Ev.CMD_INSTR_STATE
        cross = None if self.features["auction"] else Rsn.CALL_PHASE
        await env.join(0, 1)
        await self.command(env, state, instr, StateCmd.PREOPEN, 1)
        await self.orders(env, 0, [(Side.BUY, 100, 4, instr, None)])
        await self.orders(env, 1, [(Side.SELL, 100, 2, instr, cross), (Side.SELL, 99, 2, instr, cross),
                                   (Side.SELL, 101, 2, instr, None)])
        await self.orders(env, 0, [(Side.BUY, 101, 1, instr, cross), (Side.BUY, 102, 1, instr, cross),
                                   (Side.BUY, 100, 1, instr, None)])
        await self.command(env, state, instr, StateCmd.HALT, 3)
        await self.command(env, state, instr, StateCmd.RESUME, 1)
        await self.orders(env, 1, [(Side.SELL, 100, 1, instr, cross)])
        await self.command(env, state, instr, StateCmd.OPEN, 2)
        await self.orders(env, 1, [(Side.SELL, 100, 5, instr, None)])
        model = await self.finish(env)
        self.check(env, model)
        self.errors.raise_if_any("call phase")


@pyuvm.test()
class LevelTotalTest(CheckTest):
    """A remainder that would overflow the 32-bit level total is cancelled with LEVEL_TOTAL."""

    async def body(self, env):
        await env.join(0, 1)
        await self.open_instruments(env, (15,))
        env.gateways[0].post(new_order(1, Side.BUY, 150, 0x80000000, 15))
        env.gateways[0].post(new_order(2, Side.BUY, 150, 0x7FFFFFFF, 15))
        await self.settle(env, (0,))
        for clordid, side, quantity in ((3, Side.BUY, 1), (4, Side.SELL, 1), (5, Side.BUY, 1), (6, Side.BUY, 2)):
            env.gateways[1].post(new_order(clordid, side, 150, quantity, 15))
        await self.settle(env, (1,))
        await self.finish(env)
        cancels = [(r.clordid, r.reason, r.quantity) for r in reports(env, 1) if r.rtype == Rtype.CANCELLED]
        want = [(3, Rsn.LEVEL_TOTAL, 1), (6, Rsn.LEVEL_TOTAL, 2)]
        assert cancels == want, f"remainder cancels {cancels}, expected {want}"


@pyuvm.test()
class GlobalHaltTest(CheckTest):
    """A journal stall halts every instrument until resume-all, cancels are taken, and a second stall raises nothing."""

    async def body(self, env):
        errors = Errors()
        env.segment = Segment(stall_allowed=True)
        await env.join(0, 1)
        await self.open_instruments(env, (1, 2))
        env.gateways[1].post(new_order(1, Side.SELL, 220, 5, 2))
        await self.settle(env, (1,))

        await env.host.write(REG_STALL_BOUND, 40)
        env.jnl.sink.pause = True
        for index in range(6):
            env.gateways[0].post(new_order(10 + index, Side.BUY, 190 + index, 1, 1 + index % 2))
        await env.cycles(600)
        status = await env.host.read(REG_STATUS)
        errors.expect(status & 2, f"STATUS reads {status:#x} with the journal held for 600 cycles")
        env.jnl.sink.pause = False
        await self.settle(env, (0,), cycles=200)

        # Halted: new orders rejected on every instrument, cancels taken
        env.gateways[0].post(new_order(20, Side.BUY, 195, 1, 1))
        env.gateways[0].post(new_order(21, Side.SELL, 230, 1, 2))
        env.gateways[1].post(cancel(2, 1, 2))
        await self.settle(env, (0, 1))

        # A second hold while halted raises no event
        env.jnl.sink.pause = True
        env.gateways[0].post(new_order(22, Side.BUY, 196, 1, 1))
        await env.cycles(400)
        env.jnl.sink.pause = False
        await self.settle(env, (0,), cycles=200)

        await env.host.command(Ev.CMD_RESUME_ALL)
        await env.cycles(100)
        status = await env.host.read(REG_STATUS)
        errors.expect(not status & 2, f"STATUS reads {status:#x} after resume-all")
        env.gateways[0].post(new_order(23, Side.BUY, 197, 1, 1))
        await self.settle(env, (0,))
        model = await self.finish(env)

        stalls = event_codes(model).count(Ev.JOURNAL_STALL)
        errors.expect(stalls == 1, f"{stalls} journal-stall events, expected one")
        answers = responses(env, 0, [20, 21, 22, 23])
        want = [Rsn.INSTR_STATE, Rsn.INSTR_STATE, Rsn.INSTR_STATE, 0]
        errors.expect(answers == want, f"orders around the halt answered {answers}, expected {want}")
        cancels = [r for r in reports(env, 1) if r.rtype == Rtype.CANCELLED and r.reason == Rsn.USER_CANCEL]
        errors.expect(len(cancels) == 1, "the cancel during the global halt was not taken")
        errors.raise_if_any("global halt")


# Long random run


@pyuvm.test()
class LongRandomTest(CheckTest):
    """Eight ports and eight instruments, several thousand messages, output backpressure below the high-water mark."""

    async def body(self, env):
        ports = list(range(NUM_PORTS))
        instruments = tuple(range(8))
        messages = int(os.environ.get("AME_LONG_MESSAGES", "500"))
        env.tick_interval = 5000
        await env.host.write64(REG_TICK_INTERVAL, env.tick_interval)
        for port in ports:
            await env.host.session_cfg(port, SessionCfg(cancel_on_disconnect=port % 2))
        await env.join(*ports)
        await self.open_instruments(env, instruments)

        pauses = random.Random(self.rng.random())
        for port in env.outputs():
            port.sink.set_pause_generator(pause_pattern(random.Random(pauses.random()), 0.3))
        held = {port.prefix: 0 for port in env.outputs()}
        sampler = cocotb.start_soon(self.sample_holds(env, held))

        mix = TrafficMix(instruments=instruments, spread=10, new_weight=66, cancel_weight=22, mass_weight=4,
                         reject_weight=8)
        await random_traffic(env, self.rng, ports, messages, mix, gaps=(0, 12))
        await wait_sent(env, ports, limit=390000)
        sampler.cancel()
        for port in env.outputs():
            port.sink.clear_pause_generator()
            port.sink.pause = False
        await env.host.write64(REG_TICK_INTERVAL, 0)
        model = await self.finish(env)

        items = journal_inputs(model)
        kinds = {}
        for item in items:
            if not item.is_event:
                kind = item.message().msg_type
                kinds[kind] = kinds.get(kind, 0) + 1
        fills = sum(1 for r in model.journal if r.report.rtype == Rtype.JNL_TRADE)
        env.log.info("long run: %d items, message types %s, %d fills, holds sampled %s", len(items), kinds, fills,
                     held)
        errors = Errors()
        errors.expect(kinds.get(Msg.NEW_ORDER, 0) > 2000, f"only {kinds.get(Msg.NEW_ORDER, 0)} new orders")
        errors.expect(kinds.get(Msg.CANCEL, 0) > 500 and kinds.get(Msg.MASS_CANCEL, 0) > 50,
                      f"too few cancels or mass cancels {kinds}")
        errors.expect(fills > 500, f"only {fills} fills")
        errors.expect(all(held[f"rpt{p}"] for p in ports) and held["jnl"] and held["md"],
                      f"some outputs were never held back: {held}")
        errors.raise_if_any("long random run")

    async def sample_holds(self, env, held):
        while True:
            await ClockCycles(env.dut.clk_i, 7)
            for port in env.outputs():
                if int(getattr(env.dut, f"{port.prefix}_tvalid_o").value) and \
                        not int(getattr(env.dut, f"{port.prefix}_tready_i").value):
                    held[port.prefix] += 1


# Build options


@pyuvm.test()
class IcebergBuildTest(CheckTest):
    """A display quantity is FEATURE_ABSENT without the iceberg option, and with it an iceberg under the peak rule."""

    async def body(self, env):
        await env.join(0)
        await self.open_instruments(env, (4,))
        built = self.features["iceberg"]

        # The iceberg ratio shift is 0, so only a display at or above the quantity passes the peak rule
        rows = [
            (dict(orig_or_display=5), Rsn.ICEBERG_PEAK if built else Rsn.FEATURE_ABSENT),
            (dict(orig_or_display=20), 0 if built else Rsn.FEATURE_ABSENT),
            (dict(orig_or_display=5, tif=1), Rsn.BAD_FIELD),
            (dict(orig_or_display=5, quantity=0), Rsn.ZERO_QTY),
            (dict(orig_or_display=5, reserved=1), Rsn.BAD_FIELD),
            (dict(orig_or_display=5, ord_type=1, post_only=1), Rsn.BAD_FIELD),
            (dict(tif=1), 0),
            (dict(), 0),
        ]
        for index, (fields, _) in enumerate(rows):
            values = dict(quantity=20)
            values.update(fields)
            env.gateways[0].post(new_order(1 + index, Side.BUY, 190, instrument=4, **values))
        await self.settle(env, (0,))
        await self.finish(env)
        answers = responses(env, 0, [1 + i for i in range(len(rows))])
        want = [int(reason) for _, reason in rows]
        assert answers == want, f"display-quantity orders answered {answers}, expected {want}"
