import logging
import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSink, AxiStreamSource

from .fields import entry_marks, pack_rx_data, rx_in_user, unpack_symbols

PERIOD_PS = 2084


@dataclass
class ApbRecord:
    edge: int
    write: bool
    addr: int
    data: int
    strb: int
    slverr: bool


@dataclass
class ResetRecord:
    name: str
    first: int
    release: int = None


def build_kind():
    return os.environ.get("CRS_BUILD", "large")


class Bench:
    """Clock, resets, drivers and per-cycle monitors; every rising edge of clk is numbered."""

    def __init__(self, dut, build, seed=1):
        self.dut = dut
        self.build = build
        self.w = build.w
        self.m = build.m
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")

        # per-cycle records
        self.rx_in = []
        self.rx_out = {}
        self.tx_in = []
        self.tx_out = []
        self.apb_log = []
        self.apb_issued = 0
        self.resets = []
        self.pready_low = []
        self.rx_ready_low = []
        self.irq_level = 0
        self.edge = -1
        self.t0 = 0
        self.check_from = None

        self.rx_queue = deque()
        self.rx_offer = None
        self.rx_drop = False
        self.rx_idle = Event()
        self.rx_idle.set()
        self._apb_waiters = []

    # time
    def now(self):
        """Edge index of the current time: the edge itself at a rising edge, the last one otherwise."""
        return (int(get_sim_time("ps")) - self.t0) // PERIOD_PS

    async def edge_at(self, edge):
        while self.now() < edge:
            await RisingEdge(self.dut.clk)

    async def falling_after(self, edge):
        """The falling edge in the cycle that follows the given rising edge."""
        await self.edge_at(edge)
        if self.now() == edge:
            await FallingEdge(self.dut.clk)

    # start-up
    async def start(self, max_cycles):
        dut = self.dut
        dut.rst_n.value = 1
        dut.presetn.value = 1
        dut.s_axis_rx_tvalid.value = 0
        dut.s_axis_rx_tdata.value = 0
        dut.s_axis_rx_tuser.value = 0
        dut.s_axis_tx_tvalid.value = 0
        dut.s_axis_tx_tdata.value = 0
        dut.m_axis_tx_tready.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0

        # Both resets fall before the first clock edge. The pins start with random values, and
        # one that starts low has no falling edge to reset the flops behind it.
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        dut.presetn.value = 0

        # the clock restarts with every test, so edges count from its first rising edge; it
        # starts low to avoid an edge at time zero on the random initial state
        self.t0 = int(get_sim_time("ps")) + PERIOD_PS // 2
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self._watchdog(max_cycles))
        await RisingEdge(dut.clk)

        for name in ("s_axis_tx", "m_axis_tx", "m_axis_rx"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        beat = self.w * self.m
        self.tx_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_tx"), dut.clk, byte_size=beat)
        self.tx_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_tx"), dut.clk, byte_size=beat)
        self.rx_monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(dut, "m_axis_rx"), dut.clk, byte_size=beat)
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        # PSLVERR is checked against the model from the per-cycle record
        self.apb.pslverr_present = False

        cocotb.start_soon(self._cycle())
        self.resets.append(ResetRecord("both", self.now() + 1))
        self.check_from = self.now() + 1
        await ClockCycles(dut.clk, 6)
        await Timer(PERIOD_PS // 3, unit="ps")
        dut.rst_n.value = 1
        dut.presetn.value = 1
        self.resets[-1].release = self.now() + 1
        await self.rx_ready()

    async def _watchdog(self, limit):
        await ClockCycles(self.dut.clk, limit)
        raise AssertionError(f"watchdog: test ran past {limit} cycles")

    async def rx_ready(self, limit=64):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if int(self.dut.s_axis_rx_tready.value):
                return self.now()
        raise AssertionError(f"s_axis_rx_tready stayed low for {limit} cycles")

    # per-cycle sampling and receive driving
    async def _cycle(self):
        dut = self.dut
        clk = dut.clk
        rx_ready = dut.s_axis_rx_tready
        rx_valid = dut.s_axis_rx_tvalid
        rx_data = dut.s_axis_rx_tdata
        rx_user = dut.s_axis_rx_tuser
        out_valid = dut.m_axis_rx_tvalid
        out_data = dut.m_axis_rx_tdata
        out_user = dut.m_axis_rx_tuser
        txi_valid, txi_ready, txi_data = dut.s_axis_tx_tvalid, dut.s_axis_tx_tready, dut.s_axis_tx_tdata
        txo_valid, txo_ready = dut.m_axis_tx_tvalid, dut.m_axis_tx_tready
        txo_data, txo_user = dut.m_axis_tx_tdata, dut.m_axis_tx_tuser
        psel, penable, pready = dut.apb_psel, dut.apb_penable, dut.apb_pready
        irq = dut.irq
        valid_driven = 0

        while True:
            await RisingEdge(clk)
            edge = self.now()
            self.edge = edge

            # receive input
            ready = int(rx_ready.value)
            if not ready:
                self.rx_ready_low.append(edge)
            accepted = self.rx_offer is not None and ready and not self.rx_drop
            if accepted:
                self.rx_in.append((edge, self.rx_offer))

            # receive output
            if int(out_valid.value):
                self.rx_out[edge] = (int(out_data.value), int(out_user.value))

            # transmit
            if int(txi_valid.value) and int(txi_ready.value):
                self.tx_in.append((edge, unpack_symbols(int(txi_data.value), self.m, self.w)))
            if int(txo_valid.value) and int(txo_ready.value):
                self.tx_out.append((edge, int(txo_data.value), int(txo_user.value)))

            # register block
            ready_apb = int(pready.value)
            if not ready_apb:
                self.pready_low.append(edge)
            if int(psel.value) and int(penable.value) and ready_apb:
                write = bool(int(dut.apb_pwrite.value))
                record = ApbRecord(edge, write, int(dut.apb_paddr.value),
                                   int(dut.apb_pwdata.value if write else dut.apb_prdata.value),
                                   int(dut.apb_pstrb.value), bool(int(dut.apb_pslverr.value)))
                self.apb_log.append(record)
                waiters, self._apb_waiters = self._apb_waiters, []
                for event in waiters:
                    event.set()
            self.irq_level = int(irq.value)

            # next receive entry; a beat is held until it is accepted
            if self.rx_offer is None or accepted or self.rx_drop:
                self.rx_offer = None
                self.rx_drop = False
                entry = self.rx_queue.popleft() if self.rx_queue else None
                if entry is None:
                    if valid_driven:
                        rx_valid.value = 0
                        valid_driven = 0
                    if not self.rx_queue:
                        self.rx_idle.set()
                else:
                    rx_data.value = pack_rx_data(entry["hard"], entry.get("levels"), self.m)
                    rx_user.value = rx_in_user(entry.get("sop", 0), entry.get("sop_idx", 0), entry.get("kind", 0),
                                               entry_marks(entry))
                    if not valid_driven:
                        rx_valid.value = 1
                        valid_driven = 1
                    self.rx_offer = entry

    def rx_send(self, cycles):
        """Queue a schedule; the first entry is driven after the next rising edge."""
        if cycles:
            self.rx_idle.clear()
            self.rx_queue.extend(cycles)

    def rx_replace(self, cycles):
        """Drop the queued schedule and the beat on the bus; only used while tready is low."""
        self.rx_queue.clear()
        self.rx_drop = True
        self.rx_send(cycles)

    async def rx_drain(self):
        await self.rx_idle.wait()
        while self.rx_offer is not None or self.rx_queue:
            await RisingEdge(self.dut.clk)
            await self.rx_idle.wait()

    async def settle(self, cycles=1100):
        """Let every accepted receive beat reach the output."""
        await self.rx_drain()
        await ClockCycles(self.dut.clk, cycles)

    # transmit
    def tx_send(self, symbols):
        """Queue message symbols, whole beats only."""
        if len(symbols) % self.w:
            raise ValueError("transmit input is sent in whole beats")
        words = []
        for start in range(0, len(symbols), self.w):
            word = 0
            for j, symbol in enumerate(symbols[start:start + self.w]):
                word |= int(symbol) << (j * self.m)
            words.append(word)
        self.tx_source.send_nowait(AxiStreamFrame(tdata=words))

    def tx_pause(self, source_prob=0.0, sink_prob=0.0):
        """Random gaps on the transmit input and backpressure on its output."""
        rng = random.Random(self.rng.randrange(1 << 30))

        def pattern(prob):
            while True:
                yield rng.random() < prob

        # a generator that is replaced leaves its last value behind, so no pause is cleared here
        for port, prob in ((self.tx_source, source_prob), (self.tx_sink, sink_prob)):
            port.set_pause_generator(pattern(prob) if prob else None)
            if not prob:
                port.pause = False

    async def tx_wait(self, cycles=64):
        await self.tx_source.wait()
        await ClockCycles(self.dut.clk, cycles)

    # register access
    async def apb_done(self, count):
        """Wait until the per-cycle monitor holds count completed transfers."""
        while len(self.apb_log) < count:
            event = Event()
            self._apb_waiters.append(event)
            await event.wait()
        return self.apb_log[count - 1]

    # resets
    async def reset_assert(self, name, offset_ps=None):
        """Assert one reset asynchronously, inside the current cycle."""
        if offset_ps is None:
            offset_ps = self.rng.randrange(1, PERIOD_PS - 1)
        await Timer(offset_ps, unit="ps")
        if (int(get_sim_time("ps")) - self.t0) % PERIOD_PS == 0:
            await Timer(1, unit="ps")
        getattr(self.dut, name).value = 0
        record = ResetRecord(name, self.now() + 1)
        self.resets.append(record)
        return record

    async def reset_release(self, record):
        await Timer(self.rng.randrange(1, PERIOD_PS - 1), unit="ps")
        if (int(get_sim_time("ps")) - self.t0) % PERIOD_PS == 0:
            await Timer(1, unit="ps")
        getattr(self.dut, record.name).value = 1
        record.release = self.now() + 1
        return record

    async def rst_pulse(self, cycles, name="rst_n"):
        record = await self.reset_assert(name)
        await ClockCycles(self.dut.clk, cycles)
        return await self.reset_release(record)
