"""Register file tests over APB, driven by cocotbext-apb."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly
from cocotbext.apb import ApbBus, ApbMaster

import ame_tb

NUM_PORTS = 8
ID_VALUE = 0x414D4531

# Register map
ID = 0x000
FEATURES = 0x004
STATUS = 0x008
PORT_ENABLE = 0x010
SILENCE_LO = 0x014
SILENCE_HI = 0x018
FUTURE_LO = 0x01C
FUTURE_HI = 0x020
TICK_LO = 0x024
TICK_HI = 0x028
HIGH_WATER = 0x02C
STALL_BOUND = 0x030
SNAPSHOT_DEPTH = 0x034
SESSION_CFG = 0x040
CMD_ARG_LO = 0x060
CMD_ARG_HI = 0x064
CMD = 0x068
CMD_LEVEL = 0x06C
RELEASED_LO = 0x080
RELEASED_HI = 0x084
SESSION_REJECTS = 0x088
DROP_COUNT = 0x100
EGRESS_DROP = 0x120

# Stored registers and the bits they keep
STORED = {SILENCE_LO: 0xFFFFFFFF, SILENCE_HI: 0xFFFFFFFF, FUTURE_LO: 0xFFFFFFFF,
          FUTURE_HI: 0xFFFFFFFF, TICK_LO: 0xFFFFFFFF, TICK_HI: 0xFFFFFFFF, HIGH_WATER: 0xFF,
          STALL_BOUND: 0xFFFFFFFF, SNAPSHOT_DEPTH: 0xFF, CMD_ARG_LO: 0xFFFFFFFF,
          CMD_ARG_HI: 0xFFFFFFFF}
STORED.update({SESSION_CFG + 4 * s: 0xFFFFFFFF for s in range(NUM_PORTS)})
RESET = {HIGH_WATER: 224}

READ_ONLY = {ID, FEATURES, STATUS, CMD_LEVEL, RELEASED_LO, RELEASED_HI, SESSION_REJECTS}
READ_ONLY.update(DROP_COUNT + 4 * p for p in range(NUM_PORTS))
READ_ONLY.update(EGRESS_DROP + 4 * p for p in range(NUM_PORTS))
DEFINED = READ_ONLY | set(STORED) | {PORT_ENABLE, CMD}

CMD_CODES = list(range(0x10, 0x1A))
CMD_RESUME_ALL = 0x19
PORT_DOWN, PORT_JOINING, PORT_LIVE, PORT_LEAVING, PORT_DEAD = range(5)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus(dut, None,
                     signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                              "pwdata": "pwdata_i", "pready": "pready_o",
                              "prdata": "prdata_o"},
                     optional_signals={"penable": "penable_i", "pstrb": "pstrb_i",
                                       "pprot": "pprot_i", "pslverr": "pslverr_o"})
        self.apb = ApbMaster(bus, dut.clk_i, seednum=ame_tb.seed())
        self.apb.return_int = True
        self.stored = {address: RESET.get(address, 0) for address in STORED}
        # Without the snapshot option SNAPSHOT_DEPTH keeps no bits
        self.masks = dict(STORED)
        if not int(dut.FeatSnapshot.value):
            self.masks[SNAPSHOT_DEPTH] = 0

    async def read(self, address, error=False):
        return await self.apb.read(address, error_expected=error)

    async def write(self, address, data, strobe=0xF, error=False):
        await self.apb.write(address, data, strb=strobe, error_expected=error)
        # pstrb is ignored, every write is a whole word
        if not error and address in self.stored:
            self.stored[address] = data & self.masks[address]

    def outputs(self):
        """Register outputs as the model expects to see them."""
        st = self.stored
        cfg = int(self.dut.session_cfg_o.value)
        return {
            "silence": (int(self.dut.silence_bound_o.value), st[SILENCE_HI] << 32 | st[SILENCE_LO]),
            "future": (int(self.dut.future_bound_o.value), st[FUTURE_HI] << 32 | st[FUTURE_LO]),
            "tick": (int(self.dut.tick_interval_o.value), st[TICK_HI] << 32 | st[TICK_LO]),
            "high_water": (int(self.dut.high_water_o.value), st[HIGH_WATER]),
            "stall": (int(self.dut.stall_bound_o.value), st[STALL_BOUND]),
            "snapshot": (int(self.dut.snapshot_depth_o.value), st[SNAPSHOT_DEPTH]),
            **{f"cfg{s}": ((cfg >> (32 * s)) & 0xFFFFFFFF, st[SESSION_CFG + 4 * s])
               for s in range(NUM_PORTS)},
        }

    async def check_outputs(self):
        # The master returns in the access cycle, the write lands on its last edge
        await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        for name, (got, want) in self.outputs().items():
            assert got == want, f"{name} output {got:#x}, expected {want:#x}"


def drive_idle(dut):
    dut.init_done_i.value = 0
    dut.journal_stall_i.value = 0
    dut.port_state_i.value = 0
    dut.port_enabled_i.value = 0
    dut.cmd_ready_i.value = 0
    dut.ingress_drop_i.value = 0
    dut.egress_drop_i.value = 0
    dut.released_i.value = 0
    dut.session_reject_i.value = 0


async def setup(dut):
    drive_idle(dut)
    bench = Bench(dut)
    await ame_tb.start(dut)
    return bench


def pack_states(states):
    value = 0
    for port, state in enumerate(states):
        value |= state << (3 * port)
    return value


@cocotb.test()
async def first_cycle_after_reset(dut):
    """A write in the setup cycle right after reset, then a read straight after it."""
    drive_idle(dut)
    for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                 "pprot_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    await ame_tb.start(dut, reset=None)
    await RisingEdge(dut.clk_i)

    # Reset goes high and the setup phase starts on the same edge
    dut.rst_ni.value = 1
    dut.psel_i.value = 1
    dut.pwrite_i.value = 1
    dut.paddr_i.value = STALL_BOUND
    dut.pwdata_i.value = 0x1234ABCD
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.pready_o.value) == 1
    assert int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)

    # Back-to-back read of the same register
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.pstrb_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.pslverr_o.value) == 0
    assert int(dut.prdata_o.value) == 0x1234ABCD
    assert int(dut.stall_bound_o.value) == 0x1234ABCD
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0

    # A read in the first cycle after a second reset
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.psel_i.value = 1
    dut.paddr_i.value = ID
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.prdata_o.value) == ID_VALUE
    assert int(dut.pslverr_o.value) == 0
    assert int(dut.stall_bound_o.value) == 0, "reset did not clear STALL_BOUND"
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def transfer_across_reset(dut):
    """A write whose setup phase falls in reset waits one cycle and then lands."""
    drive_idle(dut)
    for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                 "pprot_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    await ame_tb.start(dut, reset=None)
    await RisingEdge(dut.clk_i)

    # Setup while still in reset, access in the first cycle out of it
    dut.psel_i.value = 1
    dut.pwrite_i.value = 1
    dut.paddr_i.value = STALL_BOUND
    dut.pwdata_i.value = 0x0BADF00D
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.pready_o.value) == 0, "decoded in reset but completed"
    waited = 0
    while True:
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        waited += 1
        if int(dut.pready_o.value):
            break
        assert waited < 2, "more than one wait state"
    assert int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await RisingEdge(dut.clk_i)
    assert int(dut.stall_bound_o.value) == 0x0BADF00D


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value and the outputs match."""
    bench = await setup(dut)
    features = (int(dut.FeatAuction.value) | int(dut.FeatIceberg.value) << 1
                | int(dut.FeatStp.value) << 2 | int(dut.FeatSnapshot.value) << 3)
    expect = {ID: ID_VALUE, FEATURES: features, STATUS: 0, PORT_ENABLE: 0, CMD: 0,
              CMD_LEVEL: 0, RELEASED_LO: 0, RELEASED_HI: 0, SESSION_REJECTS: 0}
    expect.update({address: RESET.get(address, 0) for address in STORED})
    expect.update({DROP_COUNT + 4 * p: 0 for p in range(NUM_PORTS)})
    expect.update({EGRESS_DROP + 4 * p: 0 for p in range(NUM_PORTS)})
    assert set(expect) == DEFINED
    for address, value in sorted(expect.items()):
        got = await bench.read(address)
        assert got == value, f"{address:#05x} reads {got:#x}, reset value {value:#x}"
    await bench.check_outputs()
    assert int(dut.cmd_valid_o.value) == 0
    assert int(dut.port_enable_write_o.value) == 0


@cocotb.test()
async def read_write(dut):
    """Every stored register and its output, with strobes that must be ignored."""
    bench = await setup(dut)
    rng = ame_tb.rng("read-write")
    for _ in range(3):
        for address in sorted(STORED):
            await bench.write(address, rng.getrandbits(32))
            await bench.check_outputs()
    for _ in range(150):
        address = rng.choice(sorted(STORED))
        await bench.write(address, rng.getrandbits(32), strobe=rng.randrange(16))
        await bench.check_outputs()
        check = rng.choice(sorted(STORED))
        got = await bench.read(check)
        assert got == bench.stored[check], f"{check:#05x} reads {got:#x}"
    for address in sorted(STORED):
        got = await bench.read(address)
        assert got == bench.stored[address], f"{address:#05x} reads {got:#x}"


@cocotb.test()
async def bus_errors(dut):
    """pslverr on every undefined address and on writes to read-only registers."""
    bench = await setup(dut)
    rng = ame_tb.rng("bus-errors")
    for address in sorted(STORED):
        await bench.write(address, rng.getrandbits(32))

    for word in range(1 << 10):
        address = word * 4
        if address in DEFINED:
            continue
        await bench.read(address, error=True)
        await bench.write(address, rng.getrandbits(32), error=True)
    for address in (0x001, 0x002, 0x003, 0x013, 0x041, 0x06A, 0x102, 0xFFF):
        await bench.read(address, error=True)
        await bench.write(address, 0xFFFFFFFF, error=True)

    # Writes to read-only registers are refused and change nothing
    for address in sorted(READ_ONLY):
        before = await bench.read(address)
        await bench.write(address, ~before & 0xFFFFFFFF, error=True)
        after = await bench.read(address)
        assert after == before, f"{address:#05x} changed from {before:#x} to {after:#x}"

    # CMD is write-only and reads zero without an error
    assert await bench.read(CMD) == 0

    # Nothing stored moved and no side effect fired
    for address in sorted(STORED):
        assert await bench.read(address) == bench.stored[address]
    await bench.check_outputs()
    assert int(dut.cmd_valid_o.value) == 0


@cocotb.test()
async def snapshot_depth_option(dut):
    """SNAPSHOT_DEPTH keeps bits 7:0 with the snapshot option, and reads 0 without it."""
    bench = await setup(dut)
    built = int(dut.FeatSnapshot.value)
    for value in (0x01, 0xFF, 0x1234_5680, 0x0000_0040, 0xFFFF_FF00, 0x7F):
        await bench.write(SNAPSHOT_DEPTH, value)
        want = value & 0xFF if built else 0
        assert await bench.read(SNAPSHOT_DEPTH) == want
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        assert int(dut.snapshot_depth_o.value) == want, \
            f"snapshot_depth_o {int(dut.snapshot_depth_o.value):#x} after writing {value:#x}"
    await bench.check_outputs()


async def count_pulses(dut, signal, result):
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(signal.value):
            result.append(int(dut.port_enable_data_o.value))


@cocotb.test()
async def port_enable_and_status(dut):
    """PORT_ENABLE writes give one pulse each, reads follow the sequencer's enabled view, STATUS the states."""
    bench = await setup(dut)
    rng = ame_tb.rng("port-enable")
    pulses = []
    cocotb.start_soon(count_pulses(dut, dut.port_enable_write_o, pulses))

    written = []
    for _ in range(20):
        value = rng.getrandbits(32)
        await bench.write(PORT_ENABLE, value)
        written.append(value & 0xFF)

    # Strobes are ignored, an error write does nothing
    await bench.write(PORT_ENABLE, 0x5A, strobe=0x0)
    written.append(0x5A)
    await bench.write(PORT_ENABLE + 0x100, 0xFF, error=True)
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    assert pulses == written, f"pulses {pulses}, writes {written}"

    for _ in range(40):
        # The enabled view also counts requests not yet queued, so it is
        # drawn apart from the states
        states = [rng.randrange(5) for _ in range(NUM_PORTS)]
        enabled = rng.getrandbits(NUM_PORTS)
        init_done = rng.getrandbits(1)
        stall = rng.getrandbits(1)
        dut.port_state_i.value = pack_states(states)
        dut.port_enabled_i.value = enabled
        dut.init_done_i.value = init_done
        dut.journal_stall_i.value = stall
        live = sum(1 << p for p, s in enumerate(states) if s == PORT_LIVE)
        dead = sum(1 << p for p, s in enumerate(states) if s == PORT_DEAD)
        assert await bench.read(PORT_ENABLE) == enabled
        status = init_done | stall << 1 | live << 8 | dead << 16
        got = await bench.read(STATUS)
        assert got == status, f"STATUS {got:#x}, expected {status:#x} for {states}"


async def pop_commands(dut, rng, control, popped):
    while True:
        await FallingEdge(dut.clk_i)
        ready = rng.random() < control["ready"]
        dut.cmd_ready_i.value = int(ready)
        if ready and int(dut.cmd_valid_o.value):
            popped.append(int(dut.cmd_o.value))


def command_value(code, session, instrument, arg):
    # command_t is {code, session, instrument, arg}, MSB first
    return code << 80 | session << 72 | instrument << 64 | arg


@cocotb.test()
async def command_queue(dut):
    """Commands queue in order with their argument, the ninth is refused."""
    bench = await setup(dut)
    rng = ame_tb.rng("command-queue")
    popped = []
    pushed = []

    # Fill with the consumer stopped
    dut.cmd_ready_i.value = 0
    for index in range(9):
        arg = rng.getrandbits(64)
        await bench.write(CMD_ARG_LO, arg & 0xFFFFFFFF)
        await bench.write(CMD_ARG_HI, arg >> 32)
        code = CMD_CODES[index % len(CMD_CODES)]
        session, instrument = rng.randrange(8), rng.getrandbits(8)
        full = index == 8
        await bench.write(CMD, code | instrument << 8 | session << 16 | rng.getrandbits(8) << 24,
                          error=full)
        if not full:
            pushed.append(command_value(code, session, instrument, arg))
        assert await bench.read(CMD_LEVEL) == len(pushed)
    assert int(dut.cmd_valid_o.value) == 1

    # Drain, then the queue takes commands again
    control = {"ready": 0.5}
    task = cocotb.start_soon(pop_commands(dut, rng, control, popped))
    while len(popped) < len(pushed):
        await RisingEdge(dut.clk_i)
    assert popped == pushed
    assert await bench.read(CMD_LEVEL) == 0

    # Codes outside the command range are refused
    for code in (0x00, 0x01, 0x02, 0x06, 0x0F, 0x1A, 0x20, 0x7F, 0xFF):
        await bench.write(CMD, code | 0x0305 << 8, error=True)

    # So are sessions beyond the last port
    for session in (8, 11, 0x80, 0xFF):
        await bench.write(CMD, 0x17 | 0x05 << 8 | session << 16, error=True)
    assert await bench.read(CMD_LEVEL) == 0

    # Strobes are ignored on CMD as well
    control["ready"] = 0.0
    await RisingEdge(dut.clk_i)
    await bench.write(CMD, 0x10 | 0x22 << 8 | 0x05 << 16, strobe=0x2)
    assert await bench.read(CMD_LEVEL) == 1
    pushed.append(command_value(0x10, 0x05, 0x22, bench.stored[CMD_ARG_HI] << 32
                                | bench.stored[CMD_ARG_LO]))
    control["ready"] = 1.0
    while len(popped) < len(pushed):
        await RisingEdge(dut.clk_i)
    assert popped == pushed

    # Random traffic with a slow consumer, full queue answered with pslverr
    popped.clear()
    pushed.clear()
    refused = 0
    for _ in range(120):
        if rng.random() < 0.3:
            arg = rng.getrandbits(64)
            await bench.write(CMD_ARG_LO, arg & 0xFFFFFFFF)
            await bench.write(CMD_ARG_HI, arg >> 32)
        code = rng.choice(CMD_CODES + [CMD_RESUME_ALL] * 3)
        session, instrument = rng.randrange(8), rng.getrandbits(8)
        word = code | instrument << 8 | session << 16

        # The level can only fall while the consumer runs, so a full queue is
        # checked again with the consumer stopped before the refused write.
        arg_now = bench.stored[CMD_ARG_HI] << 32 | bench.stored[CMD_ARG_LO]
        full = await bench.read(CMD_LEVEL) == 8
        if full:
            control["ready"] = 0.0
            await RisingEdge(dut.clk_i)
            await RisingEdge(dut.clk_i)
            full = await bench.read(CMD_LEVEL) == 8
        await bench.write(CMD, word, error=full)
        if full:
            refused += 1
        else:
            pushed.append(command_value(code, session, instrument, arg_now))
        control["ready"] = 0.15
    while len(popped) < len(pushed):
        await RisingEdge(dut.clk_i)
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    task.cancel()
    assert popped == pushed
    assert refused > 5, f"only {refused} writes found the queue full"


async def pulse_counters(dut, rng, cycles, counts, probability):
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        ingress = rng.getrandbits(8) if rng.random() < probability else 0
        egress = rng.getrandbits(8) if rng.random() < probability else 0
        released = int(rng.random() < probability)
        reject = int(rng.random() < probability)
        dut.ingress_drop_i.value = ingress
        dut.egress_drop_i.value = egress
        dut.released_i.value = released
        dut.session_reject_i.value = reject
        for p in range(NUM_PORTS):
            counts["ingress"][p] += ingress >> p & 1
            counts["egress"][p] += egress >> p & 1
        counts["released"] += released
        counts["reject"] += reject
    await FallingEdge(dut.clk_i)
    dut.ingress_drop_i.value = 0
    dut.egress_drop_i.value = 0
    dut.released_i.value = 0
    dut.session_reject_i.value = 0


async def read_released(bench):
    low = await bench.read(RELEASED_LO)
    high = await bench.read(RELEASED_HI)
    return high << 32 | low


@cocotb.test()
async def counters(dut):
    """Counter pulses, reads while counting, and the 64-bit carry of RELEASED."""
    bench = await setup(dut)
    rng = ame_tb.rng("counters")
    counts = {"ingress": [0] * NUM_PORTS, "egress": [0] * NUM_PORTS, "released": 0, "reject": 0}

    async def check():
        for p in range(NUM_PORTS):
            got = await bench.read(DROP_COUNT + 4 * p)
            assert got == counts["ingress"][p], f"DROP_COUNT[{p}] {got}"
            got = await bench.read(EGRESS_DROP + 4 * p)
            assert got == counts["egress"][p], f"EGRESS_DROP[{p}] {got}"
        assert await read_released(bench) == counts["released"]
        assert await bench.read(SESSION_REJECTS) == counts["reject"]

    # Every input every cycle, then sparse, and reads while counting
    await pulse_counters(dut, rng, 300, counts, 1.0)
    await check()
    await pulse_counters(dut, rng, 500, counts, 0.3)
    await check()
    task = cocotb.start_soon(pulse_counters(dut, rng, 400, counts, 0.5))
    for _ in range(30):
        value = await bench.read(SESSION_REJECTS)
        assert value <= counts["reject"] + 1
    await task
    await check()

    # Carry into the high word. The counters are preset to just below the
    # wrap because four billion pulses take too long.
    regs = dut.u_regs
    for start in (0xFFFFFFF0, 0xFFFFFFFE):
        await FallingEdge(dut.clk_i)
        high = rng.getrandbits(16)
        regs.released_lo_q.value = start
        regs.released_hi_q.value = high
        regs.session_rejects_q.value = start
        counts["released"] = high << 32 | start
        counts["reject"] = start
        await pulse_counters(dut, rng, 40, counts, 1.0)
        await RisingEdge(dut.clk_i)
        assert await read_released(bench) == counts["released"]
        assert await bench.read(SESSION_REJECTS) == counts["reject"] & 0xFFFFFFFF

    # A read pair that straddles the carry still gives one consistent value.
    # The preset is swept so that the wrap falls at every point of the pair.
    for offset in range(1, 9):
        await FallingEdge(dut.clk_i)
        begin = (7 << 32) | (0x100000000 - offset)
        regs.released_lo_q.value = begin & 0xFFFFFFFF
        regs.released_hi_q.value = begin >> 32
        dut.released_i.value = 1
        value = await read_released(bench)
        for _ in range(10):
            await FallingEdge(dut.clk_i)
        dut.released_i.value = 0
        await RisingEdge(dut.clk_i)
        final = await read_released(bench)
        assert final >= 8 << 32, f"RELEASED {final:#x} did not carry"
        assert begin < value < final, (
            f"RELEASED read {value:#x} outside {begin:#x} to {final:#x}")
