"""Manager in front of an adapter pair, with one cell class stalled at the far egress."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.apb import ApbBus, ApbMaster

import kor_regs as adapter_regs
from tm_env import BEAT_BYTES, PG_DROPPED, PG_XOFF, Q_CFG, pg, pg_reg, q_reg
from tm_measure import FlowSource, Tracker, figure, make_env, queue_cfg, read_tag

LINK_BYTES_PER_CYCLE = 64
LINK_SHARE_TARGET = 0.95

# Ingress 0 sends lossless priority 6 to both egress ports, the case of the design review,
# and lossy priorities to each. Ingress 1 sends lossless priority 3, strict at egress 0, and
# lossy priority 0, both to egress 0 only, so nothing of ingress 1 may ever be paused.
LOSSLESS = (3, 6)
FLOWS = {
    0: [(0, 6, 2), (1, 6, 2), (0, 1, 3), (1, 2, 3)],
    1: [(0, 3, 1), (0, 0, 4)],
}


def whole_beats(rng: random.Random) -> int:
    return BEAT_BYTES * rng.randint(1, 16)


class FarEgress:
    """A cell egress port of adapter B, standing for egress port `port` of the manager.

    The priority of a cell is read from its tag, as tuser does not cross the link. The
    model is given each cell as it arrives at B with the cycles in which it left the
    manager, taken from the handshakes at adapter A's cell ingress, because its counter
    bands follow the reads of the manager and not the link.
    """

    def __init__(self, env, port: int):
        dut = env.dut
        self.env = env
        self.port = port
        self.left_taken = getattr(dut, f"a_s_cell{port}_taken")
        self.left_tkeep = getattr(dut, f"a_s_cell{port}_taken_tkeep")
        self.left_tlast = getattr(dut, f"a_s_cell{port}_taken_tlast")
        self.leaving = None
        self.left = deque()
        self.tready = getattr(dut, f"b_m_cell{port}_tready")
        self.taken = getattr(dut, f"b_m_cell{port}_taken")
        self.taken_tdata = getattr(dut, f"b_m_cell{port}_taken_tdata")
        self.taken_tkeep = getattr(dut, f"b_m_cell{port}_taken_tkeep")
        self.taken_tlast = getattr(dut, f"b_m_cell{port}_taken_tlast")
        self.taken_tuser = getattr(dut, f"b_m_cell{port}_taken_tuser")
        self.rng = random.Random(env.rng.getrandbits(32))
        self.ready_probability = 1.0
        self.stalled = False
        self.ready = None
        self.data = None
        self.cells = 0
        self.bytes = 0
        self.last_beat_edge = 0
        self.first_beats = []
        self.errors: list[str] = []
        self._set_ready(0)

    def _set_ready(self, value: int) -> None:
        if value != self.ready:
            self.tready.value = value
            self.ready = value

    def _left_manager(self, edge: int) -> None:
        count = int(self.left_tkeep.value).bit_length()
        if self.leaving is None:
            self.leaving = [edge, 0]
        self.leaving[1] += count
        if int(self.left_tlast.value):
            self.left.append((self.leaving[0], edge, self.leaving[1]))
            self.leaving = None

    def step(self, edge: int, flags: int, reset_high: bool) -> None:
        if str(self.left_taken.value) == "1":
            self._left_manager(edge)
        if str(self.taken.value) == "1":
            keep = int(self.taken_tkeep.value)
            count = keep.bit_length()
            if self.data is None:
                self.data = bytearray()
            self.data += int(self.taken_tdata.value).to_bytes(BEAT_BYTES, "little")[:count]
            self.bytes += count
            self.last_beat_edge = edge
            if int(self.taken_tlast.value):
                if int(self.taken_tuser.value):
                    self.errors.append(f"B egress {self.port} cycle {edge}: truncated cell")
                data = bytes(self.data)
                self.data = None
                self.cells += 1
                tag = read_tag(data)
                prio = tag[2] if tag else 0
                if self.left:
                    first, last, length = self.left.popleft()
                    if length != len(data):
                        self.errors.append(f"B egress {self.port} cycle {edge}: {len(data)} "
                                           f"bytes, {length} left the manager")
                    self.env.board.cell_out(self.port, prio, data, first, last)
                else:
                    self.errors.append(f"B egress {self.port} cycle {edge}: a cell of "
                                       f"{len(data)} bytes that never left the manager")
        if self.stalled:
            self._set_ready(0)
        elif self.ready_probability >= 1.0:
            self._set_ready(1)
        else:
            self._set_ready(int(self.rng.random() < self.ready_probability))


async def adapter_link_up(dut, timeout: int = 30000) -> int:
    masters = []
    for side in ("a", "b"):
        master = ApbMaster(ApbBus.from_prefix(dut, side), dut.clk)
        master.log.setLevel("WARNING")
        masters.append(master)
    start = int(dut.cycle.value)
    while True:
        states = [int.from_bytes(await master.read(adapter_regs.STATUS), "little")
                  for master in masters]
        if all(state & adapter_regs.STATUS_LINK_UP and state & 7 == adapter_regs.STATE_FLIT
               for state in states):
            return int(dut.cycle.value) - start
        assert int(dut.cycle.value) - start < timeout, \
            "adapter link not up, STATUS " + ", ".join(f"{state:#x}" for state in states)
        await ClockCycles(dut.clk, 64)


@cocotb.test()
async def test_pair_stalled_class(dut):
    env = make_env(dut, seed=7301, egress_class=FarEgress)
    dut.rst_a_n.value = 0
    dut.rst_b_n.value = 0
    await env.start()
    dut.rst_a_n.value = 1
    dut.rst_b_n.value = 1
    cycles = await adapter_link_up(dut)
    dut._log.info("adapter link up %d cycles after reset", cycles)

    await env.set_lossless([pg(port, prio) for port in range(2) for prio in LOSSLESS])
    await env.write(q_reg(3, Q_CFG), queue_cfg(1, True))
    tracker = Tracker(env, lossless=LOSSLESS)
    sources = [FlowSource(env, tracker, port, FLOWS[port], whole_beats) for port in range(2)]

    pause_all = [0, 0]
    pause_stall = [0, 0]

    def watch(edge: int, flags: int) -> None:
        for port in range(2):
            bits = env.pause_out(port)
            pause_all[port] |= bits
            pause_stall[port] |= bits

    env.cycle_hooks.append(watch)
    await env.cycles(3000)

    # Cell class 1 stalled at B: its credits stop and egress 1 of the manager backs up
    env.stall(1)
    pause_stall[:] = [0, 0]
    stall_start = env.now()
    await env.cycles(3000)
    holds_before = [env.hold_cycles(port) for port in range(2)]
    bytes_before = env.egress[0].bytes
    window_start = env.now()
    await env.cycles(5000)
    window = env.now() - window_start
    share = (env.egress[0].bytes - bytes_before) / (window * LINK_BYTES_PER_CYCLE)
    holds = [env.hold_cycles(port) - holds_before[port] for port in range(2)]
    stalled_for = env.now() - stall_start
    paused_in_stall = list(pause_stall)

    # Release and drain through the link
    for source in sources:
        source.run = False
    env.stall(1, False)
    await env.wait_sent()
    await env.drain(timeout=100000, quiet=400)

    xoff = {}
    dropped = {}
    for port in range(2):
        for prio in LOSSLESS:
            group = pg(port, prio)
            xoff[group] = await env.read(pg_reg(group, PG_XOFF), check=False)
            dropped[group] = await env.read(pg_reg(group, PG_DROPPED), check=False)

    passed = share >= LINK_SHARE_TARGET
    figure(dut._log, "adapter pair, egress 0 at B while cell class 1 is stalled at B",
           f"{share:.4f} of {LINK_BYTES_PER_CYCLE} bytes per cycle over {window} cycles",
           f">= {LINK_SHARE_TARGET}", passed)
    dut._log.info("stall of %d cycles: pause_out0 %#04x and pause_out1 %#04x in the stall, "
                  "%#04x and %#04x over the run, ingress held %s, XOFF events %s, lossless "
                  "cells missing %d, lossy cells not delivered %d, cells at B %d and %d",
                  stalled_for, paused_in_stall[0], paused_in_stall[1], pause_all[0],
                  pause_all[1], holds, xoff, tracker.lossless_missing,
                  tracker.outstanding() + tracker.skipped, env.egress[0].cells,
                  env.egress[1].cells)

    await env.finish(drain=False)
    problems = list(tracker.errors)
    for egress in env.egress:
        problems += egress.errors
    assert not problems, "\n".join(problems[:20])

    # Only PG (0, 6) sends to the stalled port, so it alone may pause
    assert paused_in_stall[0] & 1 << 6, "pause_out0[6] never set while egress 1 was stalled"
    assert pause_all[0] & ~(1 << 6) == 0, \
        f"pause_out0 {pause_all[0]:#04x}: a priority that does not send to egress 1 paused"
    assert pause_all[1] == 0, f"pause_out1 {pause_all[1]:#04x}: ingress 1 never sends to egress 1"
    assert holds == [0, 0], f"ingress tready held low {holds} cycles in the stall"
    assert all(count == 0 for count in dropped.values()), f"lossless PGs dropped {dropped}"
    assert tracker.lossless_missing == 0 and tracker.outstanding(set(LOSSLESS)) == 0
    assert passed, f"egress 0 at {share:.4f} of the link while egress 1 is stalled"
