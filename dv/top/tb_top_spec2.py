"""Top-level tests of the report release bound, stale heartbeats, a kill across a reconnect and the timer rules."""

import pyuvm

from model.codes import Ev, Msg, Rsn, Rtype, Side
from model.layouts import JournalRecord, OrderMsg, Report
from tb_book import ACCEPT, BookTest, port_reports, reject
from tb_env import REG_DROP_COUNT, REG_TICK_INTERVAL
from tb_invariants import journal_outcomes, report_key

BUY, SELL = Side.BUY, Side.SELL
RELEASE_BOUND = 6


def report_records(env):
    """Every report with the cycle its journal record was taken, as (port, report, first beat, last beat,
    record cycle). A report whose record is not found has None for the record cycle."""
    journal = [(JournalRecord.from_beats(frame.beats), frame.last) for frame in env.jnl.frames]
    outcomes, trades = journal_outcomes(journal)
    by_session = {}
    for report, edge in outcomes:
        if report.rtype not in (Rtype.JNL_TRADE, Rtype.JNL_STATE):
            by_session.setdefault(report.session, []).append((report_key(report), edge))
    found = []
    for port in range(len(env.rpt)):
        candidates = by_session.get(port, [])
        cursor = 0
        for frame in env.rpt[port].frames:
            report = Report.from_beats(frame.beats)
            taken = None
            if report.rtype == Rtype.FILL:
                number = report.match_or_leaves2
                if 1 <= number <= len(trades):
                    taken = trades[number - 1][1]
            else:
                key = report_key(report)
                position = next((i for i in range(cursor, len(candidates)) if candidates[i][0] == key), None)
                if position is not None:
                    cursor = position + 1
                    taken = candidates[position][1]
            found.append((port, report, frame.first, frame.last, taken))
    return found


@pyuvm.test()
class ReportLatencyTest(BookTest):
    """Reports of four busy sessions leave within the release bound of their journal records."""

    PORTS = (0, 1, 2, 3)
    INSTRUMENTS = (1, 2)
    QUIET = 4
    ROUNDS = 30

    async def scenario(self, env):
        await env.cycles(200)

        # Quiet orders give the pass-through of the egress queue and port with nothing else going on
        self.quiet_ids = []
        for index in range(self.QUIET):
            self.quiet_ids.append(self.order(env, 0, BUY, 150 + index, 1, 1))
            await self.settle(env, (0,), cycles=120)

        # Asks for the IOCs to take
        env.gateways[3].gap = (0, 0)
        for index in range(self.ROUNDS * 3):
            self.order(env, 3, SELL, 210 + index % 5, 1, 1 + index % 2)
        await self.settle(env, (3,), cycles=400)
        self.load_start = env.time.edge

        # Every session sends back to back, so the journal port sets the pace
        for port in (0, 1, 2):
            env.gateways[port].gap = (0, 0)
        env.gateways[3].gap = (0, 1)
        for round_ in range(self.ROUNDS):
            for port in (0, 1, 2):
                instrument = 1 + (round_ + port) % 2
                self.ioc(env, port, BUY, 220, 1, instrument)
                resting = self.order(env, port, BUY, 100 + round_, 2, instrument)
                self.cancel(env, port, resting, instrument)
                self.order(env, port, BUY, 700, 1, instrument)
            self.order(env, 3, BUY, 120 + round_, 1, 1)
        await self.settle(env, self.PORTS, cycles=600)

    def check(self, env):
        found = report_records(env)
        missing = [(port, Rtype(report.rtype).name, report.clordid) for port, report, _, _, taken in found
                   if taken is None]
        self.errors.expect(not missing, f"reports without a journal record: {missing[:8]}")
        found = [entry for entry in found if entry[4] is not None]

        quiet = [first - taken for port, report, first, _, taken in found
                 if port == 0 and report.rtype == Rtype.ACCEPTED and report.clordid in self.quiet_ids]
        self.errors.expect(len(quiet) == self.QUIET, f"{len(quiet)} quiet accepts found, {self.QUIET} sent")
        if not quiet:
            return
        through = min(quiet)

        # The oldest release entry leaves within the bound of its record and the ones behind it follow at one a
        # cycle. The shortest quiet lag, its own release included, stands for the egress queue and port, and one
        # idle cycle is allowed between two reports of a port.
        loaded = [entry for entry in found if entry[2] > self.load_start]
        loaded.sort(key=lambda entry: (entry[4], entry[0]))
        entry_bound = None
        previous = None
        allowed = {}
        for port, report, first, last, taken in loaded:
            if taken != previous:
                entry_bound = taken + RELEASE_BOUND if entry_bound is None else max(taken + RELEASE_BOUND,
                                                                                    entry_bound + 1)
                previous = taken
            allowed[(port, first)] = entry_bound + through
        late = []
        lags = []
        port_bound = {}
        for port, report, first, last, taken in sorted(loaded, key=lambda entry: (entry[0], entry[2])):
            bound = max(allowed[(port, first)], port_bound.get(port, 0) + 5)
            port_bound[port] = bound
            lags.append(first - taken)
            if first > bound:
                late.append((port, Rtype(report.rtype).name, report.clordid, first - taken, bound - taken))
        env.log.info("report lag after its record: quiet %s, under load %d to %d over %d reports", quiet,
                     min(lags or [0]), max(lags or [0]), len(lags))
        self.errors.expect(len(lags) >= 10 * self.ROUNDS, f"only {len(lags)} reports under load")
        self.errors.expect(not late, f"{len(late)} reports left after their bound, (port, kind, id, lag, bound) "
                                     f"{late[:8]}")


@pyuvm.test()
class StaleHeartbeatTest(BookTest):
    """Heartbeats stamped below the watermark are dropped and counted, with no report, while the orders around them
    are released as usual."""

    PORTS = (0, 1)
    INSTRUMENTS = (1,)

    async def scenario(self, env):
        await env.cycles(200)
        gateway = env.gateways[0]
        gateway.gap = (0, 0)
        drops_before = await env.host.read(REG_DROP_COUNT)

        # The watermark is the first order's stamp, the heartbeats go 300 ns and 1 ns below it
        stamp = env.time.now + 400
        self.ids = [self.order(env, 0, BUY, 150, 1, 1, timestamp=stamp)]
        gateway.post(OrderMsg(msg_type=Msg.HEARTBEAT), timestamp=stamp - 300)
        self.ids.append(self.order(env, 0, BUY, 151, 1, 1, timestamp=stamp))
        gateway.post(OrderMsg(msg_type=Msg.HEARTBEAT), timestamp=stamp - 1)
        self.ids.append(self.order(env, 0, BUY, 152, 1, 1))
        self.ids.append(self.order(env, 1, SELL, 152, 1, 1, timestamp=stamp + 200))
        await self.settle(env, self.PORTS, cycles=300)
        self.drops = await env.host.read(REG_DROP_COUNT) - drops_before
        self.stale = []
        watermark = 0
        for taken in gateway.taken:
            if taken.msg.msg_type == Msg.HEARTBEAT and taken.msg.timestamp < watermark:
                self.stale.append(watermark - taken.msg.timestamp)
            watermark = max(watermark, taken.msg.timestamp)
        for clordid in self.ids[:3]:
            self.expect(0, clordid, [ACCEPT], [], note="around the stale heartbeats")
        self.expect(1, self.ids[3], [ACCEPT], [(152, 1)], note="crosses the last order")

    def check(self, env):
        self.errors.expect(self.stale == [300, 1], f"heartbeats taken by ingress {self.stale} ns below the watermark, "
                                                   f"300 and 1 sent")
        self.errors.expect(self.drops == 2, f"DROP_COUNT[0] rose by {self.drops}, the two stale heartbeats make 2")
        released = [group for group in self.groups if not group.item.is_event and group.port == 0]
        self.errors.expect([group.msg.msg_type for group in released] == [Msg.NEW_ORDER] * 3,
                           f"port 0 released {[Msg(group.msg.msg_type).name for group in released]}, three new "
                           f"orders wanted")
        # The resting side's fill carries the handle and no client order ID
        reports = [report for report in port_reports(env, 0) if report.rtype != Rtype.SESSION]
        handles = {report.clordid: report.handle for report in reports if report.rtype == Rtype.ACCEPTED}
        kinds = [(Rtype(report.rtype).name, report.clordid or report.handle) for report in reports]
        want = [("ACCEPTED", clordid) for clordid in self.ids[:3]] + [("FILL", handles.get(self.ids[2]))]
        self.errors.expect(kinds == want, f"port 0 reports {kinds}, {want} wanted")


@pyuvm.test()
class KillReconnectTest(BookTest):
    """A killed session stays killed across a port-down and port-up, until it is unkilled."""

    PORTS = (0, 1)
    INSTRUMENTS = (1,)

    async def scenario(self, env):
        await env.cycles(200)
        resting = await self.rest(env, 1, BUY, 190, 2, 1)
        await self.paced_command(env, Ev.CMD_KILL_SESSION, session=1)
        await env.cycles(200)
        killed = await self.rest(env, 1, BUY, 191, 1, 1)
        self.expect(1, killed, [reject(Rsn.SESSION_KILLED)], [], note="killed, before the reconnect")

        await env.leave(1)
        await env.cycles(200)
        await env.join(1)
        await env.cycles(200)
        after = await self.rest(env, 1, BUY, 192, 1, 1)
        self.expect(1, after, [reject(Rsn.SESSION_KILLED)], [], note="killed, after the reconnect")
        probe = await self.rest(env, 0, SELL, 190, 1, 1)
        self.expect(0, probe, [ACCEPT], [], note="the killed session's order was cancelled by the kill")

        await self.paced_command(env, Ev.CMD_UNKILL_SESSION, session=1)
        await env.cycles(200)

        # A reject for the kill comes ahead of the sequence number check, so the number is sent again
        env.gateways[1].next_seq -= 1
        unkilled = await self.rest(env, 1, BUY, 193, 1, 1)
        self.expect(1, unkilled, [ACCEPT], [(190, 1)], note="after the unkill, against the probe")
        self.resting = resting

    def check(self, env):
        reports = port_reports(env, 1)
        handle = next((report.handle for report in reports
                       if report.rtype == Rtype.ACCEPTED and report.clordid == self.resting), None)
        cancels = [report for report in reports if report.rtype == Rtype.CANCELLED and report.handle == handle]
        self.errors.expect(len(cancels) == 1 and cancels[0].reason == Rsn.SESSION_KILL,
                           f"resting order of the killed session: cancels {cancels}, one SESSION_KILL wanted")
        ups = [group for group in self.groups if group.item.is_event and group.msg.code == Ev.PORT_UP
               and group.msg.session == 1]
        self.errors.expect(len(ups) == 2, f"{len(ups)} port-up events of port 1, 2 wanted")


def ticks_expected(interval, start, end, steps=()):
    """Tick stamps of a timer run from just above start to end, with steps of time_i given as (before, after)."""
    interval = max(interval, 1024)
    ticks = []
    multiple = (start // interval + 1) * interval
    while multiple <= end:
        if not any(before < multiple <= after - interval for before, after in steps):
            ticks.append(multiple)
        multiple += interval
    return ticks


@pyuvm.test()
class TimerRulesTest(BookTest):
    """Ticks on an interval below 1,024, across an interval change and across steps of time_i of 1,024 ns and
    more, against the multiples of the interval in force."""

    PORTS = (0, 1)
    INSTRUMENTS = (1,)

    async def align(self, env, intervals, low=200, margin=600):
        """Wait until time_i is clear of every interval's multiples, so that no tick is due around a write."""
        for _ in range(20000):
            if all(low <= env.time.now % interval <= interval - margin for interval in intervals):
                return env.time.now
            await env.cycles(2)
        raise AssertionError(f"time_i never came clear of the multiples of {intervals}")

    async def interval(self, env, value, intervals):
        stamp = await self.align(env, intervals)
        await env.host.write64(REG_TICK_INTERVAL, value)
        return stamp

    async def traffic(self, env, cycles):
        """Orders on both ports while the timer runs."""
        for index in range(cycles // 400):
            self.order(env, index % 2, BUY if index % 2 else SELL, 150 if index % 2 else 250, 1, 1)
            await env.cycles(400)

    async def step(self, env, amount, interval, low=600, margin=1100):
        await self.align(env, (interval,), low=low, margin=margin)
        first = env.time.step(amount)
        await env.cycles(4)
        return env.time.at(first - 1), env.time.at(first)

    async def scenario(self, env):
        env.ticks_checked_by_test = True
        await env.cycles(200)
        self.runs = []

        # An interval below the minimum counts as 1,024
        start = await self.interval(env, 100, (1024,))
        await self.traffic(env, 6000)
        end = await self.interval(env, 0, (1024,))
        self.runs.append(("interval 100", 100, start, end, ()))

        # A change of interval while the timer runs
        start = await self.interval(env, 2048, (2048,))
        await self.traffic(env, 5000)
        change = await self.interval(env, 3000, (2048, 3000))
        await self.traffic(env, 8000)
        end = await self.interval(env, 0, (3000,))
        self.runs.append(("interval 2048 before the change", 2048, start, change, ()))
        self.runs.append(("interval 3000 after the change", 3000, change, end, ()))

        # Steps of time_i across several multiples and across one
        start = await self.interval(env, 2048, (2048,))
        await self.traffic(env, 3000)
        steps = [await self.step(env, 10000, 2048)]
        await self.traffic(env, 3000)
        steps.append(await self.step(env, 5000, 2048, low=200, margin=1300))
        await self.traffic(env, 3000)
        steps.append(await self.step(env, 1024, 2048, low=1200, margin=500))
        await self.traffic(env, 3000)
        end = await self.interval(env, 0, (2048,))
        self.runs.append(("interval 2048 with steps", 2048, start, end, tuple(steps)))
        await self.settle(env, self.PORTS, cycles=400)

    def check(self, env):
        ticks = [group.msg.timestamp for group in self.groups if group.item.is_event and group.msg.code == Ev.TICK]
        want = []
        for name, interval, start, end, steps in self.runs:
            expected = ticks_expected(interval, start, end, steps)
            seen = [tick for tick in ticks if start < tick <= end]
            env.log.info("%s: %d ticks from %d to %d, steps %s", name, len(seen), start, end, steps)
            self.errors.expect(seen == expected, f"{name}: ticks {[t - start for t in seen][:12]} after the "
                                                 f"start, expected {[t - start for t in expected][:12]}")
            want += expected
        stray = [tick for tick in ticks if tick not in want]
        self.errors.expect(not stray, f"ticks outside the runs: {stray[:8]}")
        self.errors.expect(ticks == sorted(ticks), "ticks out of order")
