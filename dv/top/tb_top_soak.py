"""Top-level random test that mixes call phases, session kills, bulk cancels, output stalls and a reset."""

import random

import cocotb
import pyuvm

from model.codes import Ev, Msg, StateCmd, Tif
from model.layouts import OrderMsg, SessionCfg
from tb_book import BookTest, Rtype, Side, arg_limits, scale
from tb_env import REG_HIGH_WATER, REG_STALL_BOUND, Segment
from tb_top import pause_pattern

BUY, SELL = Side.BUY, Side.SELL


@pyuvm.test()
class SessionMixRandomTest(BookTest):
    """Random orders, replaces and mass cancels from eight sessions on instruments that move between the call and
    continuous trading, while sessions are killed and unkilled, the report and market data ports are slow, and
    the market data port is held past STALL_BOUND. A reset lands in the middle of the first half."""

    PORTS = tuple(range(8))
    CONFIGS = {port: SessionCfg(cancel_on_disconnect=port % 2, stp_group=port % 3, stp_action=port % 3)
               for port in range(8)}
    STALLS = True
    CALL = (12, 13, 14)
    CONTINUOUS = (20, 21)
    SLOW = (0, 3, 6)

    async def scenario(self, env):
        # A slow port can reach the high-water mark and be shut at a point that moves with the release timing,
        # so its reports are checked as a prefix
        env.segment.lossy_ports = set(self.SLOW)
        seed = self.rng.randrange(1 << 30)
        env.log.info("SessionMixRandomTest seed %d", seed)
        rng = random.Random(seed)
        messages = scale("AME_MIX_MESSAGES", 150)

        # First half, cut by a reset
        await self.half(env, rng, messages)
        await env.cycles(rng.randint(100, 900))
        self.stop.append(True)
        await self.commander
        for port in env.outputs():
            port.sink.clear_pause_generator()
            port.sink.pause = False
        env.dut.rst_ni.value = 0
        await env.cycles(3)
        await env.check(Segment(prefix_only=True, stall_allowed=True))
        env.clear()
        env.dut.rst_ni.value = 1

        # Second half, checked to the end
        env.segment = Segment(lossy_ports=set(self.SLOW), stall_allowed=True)
        await env.host.wait_init()
        await self.check_identity()
        for port, cfg in self.CONFIGS.items():
            await env.host.session_cfg(port, cfg)
        await env.join(*self.PORTS)
        await self.half(env, rng, messages)
        await self.settle(env, cycles=400)
        self.stop.append(True)
        await self.commander
        for port in env.outputs():
            port.sink.clear_pause_generator()
            port.sink.pause = False

        # Everything open and resumed, so the last call books uncross
        await self.paced_command(env, Ev.CMD_RESUME_ALL)
        for session in sorted(self.killed):
            await self.paced_command(env, Ev.CMD_UNKILL_SESSION, session=session)
        for instrument in self.CALL + self.CONTINUOUS:
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument, arg=StateCmd.OPEN)
        await env.cycles(3000)

    async def half(self, env, rng, messages):
        await env.host.write(REG_HIGH_WATER, 200)
        for instrument in self.CALL + self.CONTINUOUS:
            await self.paced_command(env, Ev.CMD_SET_REF_PRICE, instrument, arg=200)
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument, arg=arg_limits(iceberg_shift=8))
            state = StateCmd.PREOPEN if instrument in self.CALL else StateCmd.OPEN
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument, arg=state)

        # Slow report ports stay under the high-water mark, and the market data port is slow throughout
        for port in self.SLOW:
            env.rpt[port].sink.set_pause_generator(pause_pattern(random.Random(rng.random()), 0.5))
        env.md.sink.set_pause_generator(pause_pattern(random.Random(rng.random()), 0.3))

        live = {port: [] for port in self.PORTS}
        for port in self.PORTS:
            env.gateways[port].gap = (0, rng.choice((0, 4, 12)))
            env.gateways[port].heartbeat_every = 16
            for _ in range(messages):
                self.random_message(env, rng, port, live[port])
        self.stop = []
        self.commander = cocotb.start_soon(self.commands(env, random.Random(rng.random())))

    def random_message(self, env, rng, port, live):
        instrument = rng.choice(self.CALL + self.CONTINUOUS)
        side = rng.choice((BUY, SELL))
        price = 200 + rng.randint(-10, 10) + (5 if side == BUY else -5) * int(rng.random() < 0.4)
        quantity = rng.randint(1, 20)
        roll = rng.random()
        if roll < 0.10 and live:
            orig, orig_instrument, _ = rng.choice(live)
            self.cancel(env, port, orig, orig_instrument)
        elif roll < 0.22 and live:
            index = rng.randrange(len(live))
            orig, orig_instrument, orig_side = live[index]
            live[index] = (self.replace(env, port, orig, orig_side, price, quantity, orig_instrument),
                           orig_instrument, orig_side)
        elif roll < 0.27:
            msg = OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instrument, side=side,
                           mc_instr_filter=int(rng.random() < 0.6), mc_side_filter=int(rng.random() < 0.4),
                           clordid=self.clordid(port))
            self.post(env, port, msg)
        elif roll < 0.32:
            self.ioc(env, port, side, price, quantity, instrument)
        elif roll < 0.35:
            self.order(env, port, side, price, quantity, instrument, tif=Tif.FOK)
        elif roll < 0.50:
            live.append((self.order(env, port, side, price, quantity + 10, instrument, display=rng.randint(1, 6)),
                         instrument, side))
        else:
            live.append((self.order(env, port, side, price, quantity, instrument), instrument, side))
        del live[:-40]

    async def commands(self, env, rng):
        """Session kills, call phases and opens, and market data stalls until told to stop."""
        self.killed = killed = set()
        while not self.stop:
            await env.cycles(rng.randint(60, 500))
            if self.stop:
                break
            roll = rng.random()
            if roll < 0.25:
                session = rng.choice(self.PORTS)
                code = Ev.CMD_UNKILL_SESSION if session in killed else Ev.CMD_KILL_SESSION
                killed ^= {session}
                await self.paced_command(env, code, session=session)
            elif roll < 0.55:
                await self.paced_command(env, Ev.CMD_INSTR_STATE, rng.choice(self.CALL),
                                         arg=rng.choice((StateCmd.OPEN, StateCmd.PREOPEN)))
            elif roll < 0.65:
                await self.paced_command(env, Ev.CMD_INSTR_STATE, rng.choice(self.CONTINUOUS),
                                         arg=rng.choice((StateCmd.HALT, StateCmd.RESUME, StateCmd.PREOPEN,
                                                         StateCmd.OPEN)))
            elif roll < 0.72:
                await env.host.write(REG_STALL_BOUND, 30)
                env.md.sink.clear_pause_generator()
                env.md.sink.pause = True
                await env.cycles(rng.randint(60, 300))
                env.md.sink.pause = False
                env.md.sink.set_pause_generator(pause_pattern(random.Random(rng.random()), 0.3))
                await env.cycles(rng.randint(50, 300))
                await env.host.write(REG_STALL_BOUND, 0)
                await self.paced_command(env, Ev.CMD_RESUME_ALL)

    def check(self, env):
        kills = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_KILL_SESSION]
        opens = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                 and g.msg.arg == StateCmd.OPEN and g.msg.instrument in self.CALL]
        masses = [g for g in self.groups if not g.item.is_event and g.msg.msg_type == Msg.MASS_CANCEL]
        trades = sum(1 for g in self.groups for r in g.records if r.rtype == Rtype.JNL_TRADE)
        env.log.info("second half: %d session kills, %d opens of call instruments, %d mass cancels, %d trades",
                     len(kills), len(opens), len(masses), trades)
        self.errors.expect(kills and masses and trades, "the second half had no session kill, mass cancel or trade")
