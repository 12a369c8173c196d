import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiResp, AxiSlave

from common.runner import ROOT, run, simulator

sys.path.insert(0, str(Path(__file__).resolve().parent))
from ring_model import (  # noqa: E402
    REC_ACQ,
    REC_DIP,
    REC_DONE,
    REC_ERROR,
    REC_PAD,
    REC_SEGMENT,
    REC_SHOT,
    REC_TRACE,
    RingPlacement,
    fits,
    pack_header,
    plan_addresses,
    unpack_header,
    with_seq,
)

RINGS = 3
TRACE, REPORT, READOUT = range(RINGS)
RING_SIDE = {TRACE: 0, REPORT: 0, READOUT: 1}
RING_ID = {TRACE: 1, REPORT: 2, READOUT: 3}
OKAY, SLVERR, DECERR = 0, 2, 3


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def entry_value(address):
    """Reference memory content, unique per word."""
    return ((address * 0x9E3779B97F4A7C15) ^ 0x5DEECE66D) & ((1 << 64) - 1)


# MEMORY BEHIND THE AXI SUBORDINATE

class FaultRule:
    def __init__(self, low, high, resp, count=1, hang=False):
        self.low = low
        self.high = high
        self.resp = resp
        self.count = count
        self.hang = hang


class Target:
    """Sparse memory with error and hang injection for cocotbext-axi's AxiSlave."""

    def __init__(self):
        self.words = {}
        self.rules = []
        self.pending_resp = deque()
        self.reads = {}

    def word(self, address):
        address &= ~7
        if address in self.words:
            return self.words[address]
        return entry_value(address)

    def _rule(self, address):
        for rule in self.rules:
            if rule.count > 0 and rule.low <= address < rule.high:
                return rule
        return None

    async def write(self, address, data):
        rule = self._rule(address)
        if rule is not None:
            if rule.hang:
                await Event().wait()
            rule.count -= 1
            self.pending_resp.append(rule.resp)
            raise IOError("injected write error")
        value = self.word(address)
        shift = (address & 7) * 8
        mask = ((1 << (8 * len(data))) - 1) << shift
        value = (value & ~mask) | (int.from_bytes(data, "little") << shift)
        self.words[address & ~7] = value

    async def read(self, address, length):
        rule = self._rule(address)
        if rule is not None:
            if rule.hang:
                await Event().wait()
            rule.count -= 1
            self.pending_resp.append(rule.resp)
            raise IOError("injected read error")
        return self.word(address).to_bytes(8, "little")[:length]


def attach_decerr(slave, target):
    """Turn injected errors into the chosen response code (AxiSlave only gives SLVERR)."""
    for channel, name in ((slave.write_if.b_channel, "bresp"), (slave.read_if.r_channel, "rresp")):
        original = channel.send

        async def send(item, original=original, name=name):
            if int(getattr(item, name)) == AxiResp.SLVERR and target.pending_resp:
                setattr(item, name, AxiResp(target.pending_resp.popleft()))
            await original(item)

        channel.send = send


class Reorder:
    """Holds back a write response now and then so that another ID overtakes it."""

    def __init__(self, slave, clock):
        self.channel = slave.write_if.b_channel
        self.forward = self.channel.send
        self.clock = clock
        self.chance = 0.0
        self.held = None
        self.overtaken = 0
        self.channel.send = self.send

    async def release_later(self, item):
        for _ in range(40):
            await RisingEdge(self.clock)
        if self.held is item:
            self.held = None
            await self.forward(item)

    async def send(self, item):
        held = self.held
        if held is not None:
            self.held = None
            if int(held.bid) == int(item.bid):
                await self.forward(held)
                await self.forward(item)
            else:
                await self.forward(item)
                await self.forward(held)
                self.overtaken += 1
            return
        if random.random() < self.chance:
            self.held = item
            cocotb.start_soon(self.release_later(item))
            return
        await self.forward(item)


def random_pause(chance):
    while True:
        yield random.random() < chance


# RECORDS

class Producer:
    def __init__(self, ring):
        self.ring = ring
        self.queue = deque()
        self.beat = 0
        self.chance = 0.7
        self.holding = False

    def clear(self):
        self.queue.clear()
        self.beat = 0
        self.holding = False

    def busy(self):
        return bool(self.queue)

    def push(self, words):
        self.queue.append(list(words))

    def current(self):
        if not self.queue:
            return None
        words = self.queue[0]
        return words[self.beat], self.beat == ((words[0] >> 8) & 0xFF) - 1


class Expected:
    """Records a ring should show, in order, with the ones that may be missing."""

    def __init__(self):
        self.queue = deque()

    def add(self, words, droppable=False):
        self.queue.append({"words": words, "droppable": droppable})

    def allow_drop_all(self):
        for item in self.queue:
            item["droppable"] = True


class Bench:
    def __init__(self, dut, ring_config, seed_chance=0.7):
        self.dut = dut
        self.config = ring_config  # ring -> (base, size)
        self.target = Target()
        self.producers = [Producer(ring) for ring in range(RINGS)]
        self.expected = [Expected() for _ in range(RINGS)]
        self.placement = [RingPlacement(ring_config[ring][1]) for ring in range(RINGS)]
        self.tail = [0] * RINGS
        self.host_delay = [0] * RINGS
        self.host_pause = [False] * RINGS
        self.host_chance = [0.3] * RINGS
        self.read_records = [[] for _ in range(RINGS)]
        self.dropped = [0] * RINGS
        self.pad_pending = [None] * RINGS
        self.pads = [0] * RINGS
        self.errors = []
        self.events = []
        self.bus_fault_events = 0
        self.cycle = 0
        self.entries = deque()
        self.entries_seen = []
        self.plans = deque()
        self.entry_chance = 0.6
        self.aw_queue = deque()
        self.w_bursts = {ring: deque() for ring in range(RINGS)}
        self.word_state = {}
        self.bursts_issued = 0
        self.reads_issued = []
        self.last_head = [0] * RINGS
        self.in_reset = False
        self.init_pulse = [False] * RINGS
        self.halt_pulse = [False, False]
        self.uid = 1
        self.stop = False
        self.last_ar = 0
        self.last_aw = 0
        self.rst_level = 0
        self.bus_timeout = 0

        self.slave = AxiSlave(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, target=self.target,
                              reset_active_level=False)
        self.reorder = Reorder(self.slave, dut.clk)
        attach_decerr(self.slave, self.target)

    # SETUP

    def set_backpressure(self, chance):
        write, read = self.slave.write_if, self.slave.read_if
        for channel in (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel):
            channel.set_pause_generator(random_pause(chance))

    def drive_config(self):
        dut = self.dut
        dut.ring_base.value = pack_fields([self.config[r][0] for r in range(RINGS)], 32)
        dut.ring_size.value = pack_fields([self.config[r][1] for r in range(RINGS)], 24)
        dut.ring_tail.value = pack_fields(self.tail, 24)

    def restart_rings(self):
        self.tail = [0] * RINGS
        self.placement = [RingPlacement(self.config[r][1]) for r in range(RINGS)]
        self.pad_pending = [None] * RINGS
        self.last_head = [0] * RINGS
        self.word_state = {}

    # RECORD BUILDERS

    def record(self, ring, kind, length, droppable=False):
        uid = self.uid
        self.uid += 1
        words = [pack_header(kind, length, tag=random.getrandbits(8), aux=random.getrandbits(8), info=uid)]
        for index in range(1, length):
            words.append((uid << 48) | (index << 40) | random.getrandbits(40))
        self.producers[ring].push(words)
        self.expected[ring].add(words, droppable)
        return words

    def random_record(self, ring):
        if ring == TRACE:
            return self.record(ring, REC_TRACE, random.randint(2, 17))
        if ring == REPORT:
            kind, length = random.choice([(REC_DIP, 4), (REC_SEGMENT, 2), (REC_ERROR, 4), (REC_DONE, 2)])
            return self.record(ring, kind, length)
        if random.random() < 0.5:
            return self.record(ring, REC_SHOT, random.randint(2, 6), droppable=True)
        return self.record(ring, REC_ACQ, random.randint(2, 6))

    # CYCLE LOOP

    def drive(self):
        dut = self.dut
        dut.rst_n.value = self.rst_level
        dut.bus_timeout.value = self.bus_timeout
        valid = 0
        data = 0
        last = 0
        # Producers and the plan source share the engine's reset, so they offer
        # nothing while it is low. A beat offered in reset is sampled by the ring
        # checker at the edge on which reset is released.
        for ring, producer in enumerate(self.producers):
            beat = producer.current() if self.rst_level else None
            if beat is not None and (producer.holding or random.random() < producer.chance):
                producer.holding = True
                valid |= 1 << ring
                data |= beat[0] << (64 * ring)
                last |= int(beat[1]) << ring
        dut.rec_valid.value = valid
        dut.rec_data.value = data
        dut.rec_last.value = last
        dut.entry_ready.value = int(random.random() < self.entry_chance)
        dut.ring_tail.value = pack_fields(self.tail, 24)
        dut.ring_init.value = pack_fields([int(x) for x in self.init_pulse], 1)
        dut.sweep_halt.value = int(self.halt_pulse[0])
        dut.pulse_halt.value = int(self.halt_pulse[1])
        if self.plans and self.rst_level:
            plan = self.plans[0]
            dut.plan_valid.value = 1
            dut.plan_base.value = plan["base"]
            dut.plan_rec_slots.value = plan["rec_slots"]
            dut.plan_rec_points.value = plan["rec_points"]
            dut.plan_first_pos.value = plan["first_pos"]
            dut.plan_first_step.value = plan["first_step"]
            dut.plan_count.value = plan["count"]
            dut.plan_window.value = plan["window"]
        else:
            dut.plan_valid.value = 0

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    def sample(self):
        dut = self.dut
        self.cycle += 1
        rst = int(dut.rst_n.value)
        valids = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")
        if not rst:
            for name in valids:
                if int(getattr(dut, name).value):
                    self.fail(f"{name} high during reset")
            return

        # Producers
        valid = int(dut.rec_valid.value)
        ready = int(dut.rec_ready.value)
        for ring, producer in enumerate(self.producers):
            if (valid >> ring) & 1 and (ready >> ring) & 1:
                producer.holding = False
                producer.beat += 1
                if producer.beat == len(producer.queue[0]):
                    producer.queue.popleft()
                    producer.beat = 0

        # Reference entries
        if int(dut.plan_valid.value) and int(dut.plan_ready.value):
            plan = self.plans.popleft()
            for address in plan_addresses(plan["base"], plan["rec_slots"], plan["rec_points"], plan["first_pos"],
                                          plan["first_step"], plan["count"], plan["window"]):
                self.entries.append(address)
        if int(dut.entry_valid.value) and int(dut.entry_ready.value):
            value = int(dut.entry_data.value)
            if not self.entries:
                self.fail("reference entry without a plan")
            else:
                address = self.entries.popleft()
                self.entries_seen.append(address)
                if value != self.target.word(address):
                    self.fail(f"entry for 0x{address:08x} is 0x{value:016x}, expected 0x{self.target.word(address):016x}")

        self.monitor_axi()
        self.check_heads()
        self.host()

        # Events
        axi_error = int(dut.axi_error.value)
        for side in range(2):
            if (axi_error >> side) & 1:
                self.events.append((self.cycle, side, field(int(dut.axi_resp.value), side, 2),
                                    field(int(dut.axi_addr.value), side, 32)))
        if int(dut.event_bus_fault.value):
            self.bus_fault_events += 1
        if int(dut.fifo_overflow.value):
            self.fail("fifo_overflow raised")

    # BUS MONITOR

    def ring_of(self, address):
        for ring in range(RINGS):
            base, size = self.config[ring]
            if base <= address < base + size:
                return ring, address - base
        return None, None

    def monitor_axi(self):
        dut = self.dut
        if int(dut.m_axi_awvalid.value):
            if int(dut.m_axi_awsize.value) != 3 or int(dut.m_axi_awburst.value) != 1:
                self.fail("write burst size or type")
            if int(dut.m_axi_awcache.value) != 3 or int(dut.m_axi_awprot.value) != 0 or int(dut.m_axi_awlock.value):
                self.fail("write cache, prot or lock")
            if int(dut.m_axi_awready.value):
                address = int(dut.m_axi_awaddr.value)
                beats = int(dut.m_axi_awlen.value) + 1
                ident = int(dut.m_axi_awid.value)
                if beats > 16 or (address & 0xFFF) + 8 * beats > 0x1000:
                    self.fail(f"write burst 0x{address:08x} x{beats} breaks the burst rules")
                ring, _ = self.ring_of(address)
                if ring is None or RING_ID[ring] != ident:
                    self.fail(f"write burst 0x{address:08x} id {ident} outside its ring")
                burst = {"address": address, "beats": beats, "id": ident, "sent": 0, "words": []}
                self.aw_queue.append(burst)
                self.bursts_issued += 1
                self.last_aw = self.cycle
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            burst = next((b for b in self.aw_queue if b["sent"] < b["beats"]), None)
            if burst is None:
                # Data ahead of its address is legal; it is matched when the address arrives.
                self.early_w = getattr(self, "early_w", 0) + 1
            else:
                self.write_beat(burst)
        pending = getattr(self, "early_w", 0)
        while pending:
            burst = next((b for b in self.aw_queue if b["sent"] < b["beats"]), None)
            if burst is None:
                break
            self.write_beat(burst)
            pending -= 1
        self.early_w = pending
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            ident = int(dut.m_axi_bid.value)
            resp = int(dut.m_axi_bresp.value)
            burst = next((b for b in self.aw_queue if b["id"] == ident), None)
            if burst is None:
                self.fail(f"write response for id {ident} without a burst")
            else:
                self.aw_queue.remove(burst)
                for word in burst["words"]:
                    self.word_state[word] = "ok" if resp == OKAY else "bad"
        if int(dut.m_axi_arvalid.value):
            if int(dut.m_axi_arsize.value) != 3 or int(dut.m_axi_arburst.value) != 1:
                self.fail("read burst size or type")
            if int(dut.m_axi_arcache.value) != 3 or int(dut.m_axi_arprot.value) != 0 or int(dut.m_axi_arlock.value):
                self.fail("read cache, prot or lock")
            if int(dut.m_axi_arready.value):
                address = int(dut.m_axi_araddr.value)
                beats = int(dut.m_axi_arlen.value) + 1
                if beats > 16 or (address & 0xFFF) + 8 * beats > 0x1000:
                    self.fail(f"read burst 0x{address:08x} x{beats} breaks the burst rules")
                if int(dut.m_axi_arid.value) != 0:
                    self.fail("reference read with a nonzero id")
                self.reads_issued.append((address, beats))
                self.last_ar = self.cycle

    def write_beat(self, burst):
        address = burst["address"] + 8 * burst["sent"]
        burst["sent"] += 1
        burst["words"].append(address)
        self.word_state[address] = "pending"
        ring, offset = self.ring_of(address)
        if ring is None:
            self.fail(f"write beat at 0x{address:08x} outside every ring")
            return
        # The host owns [tail, head); a write there would overwrite unread records
        size = self.config[ring][1]
        tail, head = self.tail[ring], self.last_head[ring]
        if (offset - tail) % size < (head - tail) % size:
            self.fail(f"ring {ring} write at offset {offset} inside host area [{tail}, {head})")

    def check_heads(self):
        heads = int(self.dut.ring_head.value)
        for ring in range(RINGS):
            head = field(heads, ring, 24)
            old = self.last_head[ring]
            if head == old:
                continue
            base, size = self.config[ring]
            offset = old
            for _ in range(size // 8):
                if offset == head:
                    break
                word = self.target.word(base + offset)
                length = 1 if word & 0xFF == REC_PAD else max(1, (word >> 8) & 0xFF)
                states = [self.word_state.get(base + offset + 8 * n) for n in range(length)]
                if any(state != "ok" for state in states):
                    self.fail(f"ring {ring} head moved to {head} over the record at {offset}, beats {states}")
                    break
                offset = 0 if word & 0xFF == REC_PAD else (offset + 8 * length) % size
            else:
                self.fail(f"ring {ring} head {head} is not on a record boundary")
            if head == self.tail[ring]:
                self.fail(f"ring {ring} head caught up with the tail at {head}")
            self.last_head[ring] = head

    # HOST

    def host(self):
        for ring in range(RINGS):
            if self.host_pause[ring]:
                continue
            if random.random() > self.host_chance[ring]:
                continue
            base, size = self.config[ring]
            head = self.last_head[ring]
            if self.tail[ring] == head:
                continue
            offset = self.tail[ring]
            header = unpack_header(self.target.word(base + offset))
            if header["kind"] == REC_PAD:
                if header["length"] * 8 != size - offset:
                    self.fail(f"ring {ring} pad at {offset} has length {header['length']}")
                self.pad_pending[ring] = (offset, header["length"])
                self.pads[ring] += 1
                self.tail[ring] = 0
                continue
            length = header["length"]
            if offset + 8 * length > size:
                self.fail(f"ring {ring} record at {offset} straddles the ring end")
                self.tail[ring] = head
                continue
            words = [self.target.word(base + offset + 8 * n) for n in range(length)]
            pad_offset, pad_words, model_offset, model_seq = self.placement[ring].place(length)
            expected_pad = None if pad_offset is None else (pad_offset, pad_words)
            if expected_pad != self.pad_pending[ring]:
                self.fail(f"ring {ring} pad {self.pad_pending[ring]}, model {expected_pad}")
            self.pad_pending[ring] = None
            if model_offset != offset:
                self.fail(f"ring {ring} record at {offset}, model places it at {model_offset}")
            if header["seq"] != model_seq:
                self.fail(f"ring {ring} record seq {header['seq']}, expected {model_seq}")
            self.match(ring, words, model_seq)
            self.read_records[ring].append(words)
            new_tail = offset + 8 * length
            self.tail[ring] = 0 if new_tail == size else new_tail

    def match(self, ring, words, seq):
        queue = self.expected[ring].queue
        while queue:
            item = queue.popleft()
            if with_seq(item["words"][0], seq) == words[0] and item["words"][1:] == words[1:]:
                return
            if not item["droppable"]:
                self.fail(f"ring {ring} record {words[0]:016x} read where {item['words'][0]:016x} was due")
                return
            self.dropped[ring] += 1
        self.fail(f"ring {ring} record {words[0]:016x} was never produced")

    # HELPERS

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.drive()
            self.clear_pulses()
            await ReadOnly()
            self.sample()

    def clear_pulses(self):
        self.init_pulse = [False] * RINGS
        self.halt_pulse = [False, False]

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        self.fail(f"timed out after {limit} cycles waiting for {what}")
        self.check()

    def drained(self):
        idle = int(self.dut.ring_idle.value)
        return (
            all(not p.busy() for p in self.producers)
            and idle == 0b111
            and all(self.tail[r] == self.last_head[r] for r in range(RINGS))
        )

    def check(self):
        self.dut._log.info(
            "records read %s, dropped %s, pads %s, entries %d, write bursts %d, read bursts %d, events %d",
            [len(r) for r in self.read_records], self.dropped, self.pads, len(self.entries_seen),
            self.bursts_issued, len(self.reads_issued), len(self.events))
        assert not self.errors, "\n".join(self.errors[:20])


async def watchdog(dut, limit):
    await ClockCycles(dut.clk, limit)
    raise AssertionError(f"cycle watchdog: test still running after {limit} cycles")


async def start(dut, config, limit, backpressure=0.3):
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    cocotb.start_soon(watchdog(dut, limit))
    bench = Bench(dut, config)
    bench.set_backpressure(backpressure)
    bench.drive_config()
    dut.bus_timeout.value = 0
    dut.rec_valid.value = 0
    dut.rec_data.value = 0
    dut.rec_last.value = 0
    dut.plan_valid.value = 0
    dut.entry_ready.value = 0
    dut.ring_init.value = 0
    dut.sweep_halt.value = 0
    dut.pulse_halt.value = 0
    for name in ("plan_base", "plan_rec_slots", "plan_rec_points", "plan_first_pos", "plan_first_step",
                 "plan_count", "plan_window"):
        getattr(dut, name).value = 0
    await bench.cycles(4)
    bench.rst_level = 1
    return bench


# Trace ring straddles a 4 KB boundary, report ring is tiny, readout ring mid-sized
CONFIG = {
    TRACE: (0x1000_0F00, 640),
    REPORT: (0x2000_0000, 96),
    READOUT: (0x3000_0FC0, 256),
}


def plan(base, rec_slots, rec_points, first_pos, first_step, count, window):
    return dict(base=base, rec_slots=rec_slots, rec_points=rec_points, first_pos=first_pos,
                first_step=first_step, count=count, window=window)


# TESTS

@cocotb.test()
async def records_wrap_under_backpressure(dut):
    bench = await start(dut, CONFIG, 25000)
    bench.reorder.chance = 0.3
    # An access in the first cycle after reset
    bench.record(REPORT, REC_SEGMENT, 2)
    bench.plans.append(plan(0x4000_0FC0, 4, 64, 0, 0, 200, 0))
    bench.plans.append(plan(0x4100_0000, 16, 64, 5, 60, 40, 1))
    bench.plans.append(plan(0x4200_0FF0, 1, 40, 0, 30, 50, 1))
    for _ in range(300):
        ring = random.randrange(RINGS)
        bench.random_record(ring)
    await bench.until(bench.drained, 20000, "all rings drained")
    await bench.until(lambda: not bench.entries and not bench.plans, 5000, "reference entries")
    for ring in range(RINGS):
        assert bench.read_records[ring], f"ring {ring} carried nothing"
        assert not bench.expected[ring].queue, f"ring {ring} has records left"
    assert bench.dropped[TRACE] == 0 and bench.dropped[REPORT] == 0
    assert int(dut.shot_drops.value) == bench.dropped[READOUT]
    assert len(bench.entries_seen) == 290
    assert not bench.events, f"unexpected error events {bench.events}"
    assert bench.reorder.overtaken > 10, "write responses were not reordered"
    for ring in range(RINGS):
        assert bench.pads[ring] > 0, f"ring {ring} never wrapped with a pad"
    bench.check()


@cocotb.test()
async def shot_records_dropped_on_full_ring(dut):
    bench = await start(dut, CONFIG, 10000, backpressure=0.1)
    bench.host_pause[READOUT] = True
    size = bench.config[READOUT][1]

    # With the host stopped, the model says exactly which shots fit
    alloc = 0
    expected_drops = 0
    for _ in range(40):
        if fits(alloc, 0, size, 4):
            alloc = (alloc + 32) % size
        else:
            expected_drops += 1
        bench.record(READOUT, REC_SHOT, 4, droppable=True)
    await bench.until(lambda: not bench.producers[READOUT].busy() and int(dut.ring_idle.value) & 4, 5000,
                      "shots taken")
    assert int(dut.shot_drops.value) == expected_drops, f"{int(dut.shot_drops.value)} drops, model {expected_drops}"

    # Other readout records wait for space instead
    assert not fits(alloc, 0, size, 6)
    acq = bench.record(READOUT, REC_ACQ, 6)
    for _ in range(5):
        bench.record(READOUT, REC_SHOT, 4, droppable=True)
    await bench.cycles(500)
    assert int(dut.shot_drops.value) == expected_drops, "a record behind a waiting record was dropped"
    bench.host_pause[READOUT] = False
    await bench.until(bench.drained, 5000, "readout ring drained")
    assert any(words[1:] == acq[1:] for words in bench.read_records[READOUT]), "acquisition record lost"
    shots_read = sum(1 for words in bench.read_records[READOUT] if words[0] & 0xFF == REC_SHOT)
    assert shots_read + int(dut.shot_drops.value) == 45
    assert bench.dropped[READOUT] == int(dut.shot_drops.value)
    bench.check()


async def write_error_case(bench, ring, resp):
    dut = bench.dut
    other = READOUT if ring != READOUT else REPORT
    side = RING_SIDE[ring]
    base, size = bench.config[ring]
    for _ in range(6):
        bench.random_record(ring)
    await bench.until(bench.drained, 5000, "drain before the fault")

    # Fail the first beat written at the next placement
    placement = bench.placement[ring]
    start_offset = placement.alloc
    bench.target.rules.append(FaultRule(base + start_offset, base + start_offset + 8, resp))
    first_events = len(bench.events)
    for _ in range(4):
        bench.random_record(ring)
        bench.random_record(other)
    await bench.until(lambda: len(bench.events) > first_events, 5000, "error event")
    event = bench.events[first_events]
    assert event[1] == side, f"error raised on side {event[1]}"
    assert event[2] == resp, f"error response {event[2]}"
    assert event[3] <= base + start_offset < event[3] + 8 * 16, f"error address 0x{event[3]:08x}"

    # Halt the side after a few cycles, as the error monitor would
    await bench.cycles(5)
    bench.halt_pulse[side] = True
    bench.expected[ring].allow_drop_all()
    if ring != READOUT:
        sibling = TRACE if ring == REPORT else REPORT
        bench.expected[sibling].allow_drop_all()
        bench.producers[sibling].clear()
    bench.producers[ring].clear()
    await bench.cycles(1)
    error_record = bench.record(ring, REC_ERROR, 4)
    bench.record(ring, REC_DONE, 2)
    await bench.until(bench.drained, 5000, "drain after the fault")
    assert bench.read_records[ring][-1][0] & 0xFF == REC_DONE
    assert bench.read_records[ring][-2][1:] == error_record[1:]
    assert all(e[1] == side for e in bench.events[first_events:]), "other side saw an error"
    assert not bench.expected[other].queue
    bench.check()


@cocotb.test()
async def write_errors_stay_on_their_side(dut):
    bench = await start(dut, CONFIG, 10000)
    bench.reorder.chance = 0.3
    for ring in (TRACE, REPORT, READOUT):
        for resp in (SLVERR, DECERR):
            await write_error_case(bench, ring, resp)
    bench.check()


@cocotb.test()
async def pad_error_and_init_in_flight(dut):
    bench = await start(dut, CONFIG, 10000)
    base, size = bench.config[REPORT]

    # Walk the report ring to one word before its end
    for _ in range(size // 8):
        alloc = bench.placement[REPORT].alloc
        if alloc == size - 8:
            break
        words = (size - 8 - alloc) // 8
        bench.record(REPORT, REC_DIP, words if words >= 2 else (size - alloc) // 8)
        await bench.until(bench.drained, 5000, "report ring drained")
    else:
        bench.fail("report ring never reached its last word")
        bench.check()

    # The pad of the next record fails
    bench.target.rules.append(FaultRule(base + size - 8, base + size, DECERR))
    first_events = len(bench.events)
    bench.record(REPORT, REC_DIP, 4)
    await bench.until(lambda: len(bench.events) > first_events, 5000, "pad error event")
    assert bench.events[first_events][1:] == (0, DECERR, base + size - 8), f"event {bench.events[first_events]}"
    await bench.cycles(50)
    assert field(int(dut.ring_head.value), REPORT, 24) == size - 8, "head moved past a failed pad"
    bench.halt_pulse[0] = True
    bench.expected[REPORT].allow_drop_all()
    await bench.cycles(1)
    bench.record(REPORT, REC_ERROR, 4)
    bench.record(REPORT, REC_DONE, 2)
    await bench.until(bench.drained, 5000, "drain after the pad error")
    assert bench.read_records[REPORT][-1][0] & 0xFF == REC_DONE
    assert bench.dropped[REPORT] == 1

    # Ring init while readout bursts wait for their responses
    bench.set_backpressure(0.8)
    for _ in range(12):
        bench.record(READOUT, REC_ACQ, 6)
    await bench.until(lambda: any(b["id"] == RING_ID[READOUT] for b in bench.aw_queue), 5000, "readout burst in flight")
    bench.init_pulse[READOUT] = True
    bench.producers[READOUT].clear()
    bench.expected[READOUT].allow_drop_all()
    await bench.cycles(1)
    bench.tail[READOUT] = 0
    bench.last_head[READOUT] = 0
    bench.placement[READOUT] = RingPlacement(bench.config[READOUT][1])
    bench.pad_pending[READOUT] = None
    for _ in range(300):
        await bench.cycles(1)
        assert field(int(dut.ring_head.value), READOUT, 24) == 0, "a response from before the init moved the head"
    bench.set_backpressure(0.3)
    for _ in range(12):
        bench.random_record(READOUT)
    await bench.until(bench.drained, 5000, "drain after the init")
    assert not bench.expected[READOUT].queue
    bench.check()


@cocotb.test()
async def read_errors_and_restart(dut):
    bench = await start(dut, CONFIG, 10000)
    for resp in (SLVERR, DECERR):
        base = 0x5000_0000 if resp == SLVERR else 0x5100_0FA0
        bench.target.rules.append(FaultRule(base + 8 * 70, base + 8 * 71, resp))
        first_events = len(bench.events)
        seen_before = len(bench.entries_seen)
        bench.plans.append(plan(base, 4, 50, 0, 0, 200, 0))
        for _ in range(10):
            bench.random_record(READOUT)
        await bench.until(lambda: len(bench.events) > first_events, 5000, "read error event")
        event = bench.events[first_events]
        assert event[1] == 0 and event[2] == resp
        assert event[3] <= base + 8 * 70 < event[3] + 8 * 16, f"error address 0x{event[3]:08x}"
        await bench.cycles(30)
        late = [hex(a) for a in bench.entries_seen[seen_before:] if a >= base + 8 * 70]
        assert not late, f"entries past the failed beat: {late[:8]}"
        bench.halt_pulse[0] = True
        await bench.cycles(1)
        bench.entries.clear()
        bench.plans.append(plan(base + 0x800, 3, 30, 1, 3, 50, 1))
        await bench.until(lambda: not bench.entries and not bench.plans, 5000, "entries after restart")
        await bench.until(bench.drained, 5000, "readout drain")
        assert all(e[1] == 0 for e in bench.events[first_events:])
    bench.check()


@cocotb.test()
async def bus_timeout_sets_fault(dut):
    bench = await start(dut, CONFIG, 10000)
    bench.bus_timeout = 100
    for _ in range(5):
        bench.random_record(REPORT)
    await bench.until(bench.drained, 5000, "drain")
    base, _ = bench.config[REPORT]
    offset = bench.placement[REPORT].alloc
    bench.target.rules.append(FaultRule(base + offset, base + offset + 8, OKAY, hang=True))
    for _ in range(20):
        bench.random_record(REPORT)
        bench.random_record(TRACE)
    bench.plans.append(plan(0x4400_0000, 1, 500, 0, 0, 500, 0))
    await bench.until(lambda: int(dut.bus_fault.value), 5000, "bus fault")
    await bench.cycles(3)
    aw_count = bench.bursts_issued
    ar_count = len(bench.reads_issued)
    await bench.cycles(500)
    assert bench.bus_fault_events == 1, f"{bench.bus_fault_events} bus fault events"
    assert bench.bursts_issued <= aw_count + 1 and len(bench.reads_issued) <= ar_count + 1, "issued after the fault"
    assert int(dut.bus_fault.value) == 1

    # Only reset clears the fault
    bench.target.rules.clear()
    bench.rst_level = 0
    await bench.cycles(3)
    bench.rst_level = 1
    for producer in bench.producers:
        producer.clear()
    bench.expected = [Expected() for _ in range(RINGS)]
    bench.aw_queue.clear()
    bench.early_w = 0
    bench.entries.clear()
    bench.plans.clear()
    bench.restart_rings()
    await bench.cycles(1)
    assert int(dut.bus_fault.value) == 0
    for _ in range(10):
        bench.random_record(REPORT)
    await bench.until(bench.drained, 5000, "drain after reset")

    # A read that never returns faults the bus as well
    bench.target.rules.append(FaultRule(0x4700_0000 + 8 * 40, 0x4700_0000 + 8 * 41, OKAY, hang=True))
    bench.plans.append(plan(0x4700_0000, 1, 100, 0, 0, 100, 0))
    await bench.until(lambda: int(dut.bus_fault.value), 5000, "bus fault from a read")
    assert bench.bus_fault_events == 2, f"{bench.bus_fault_events} bus fault events"
    bench.check()


@cocotb.test()
async def reset_in_the_middle_of_a_burst(dut):
    bench = await start(dut, CONFIG, 10000, backpressure=0.5)
    for _ in range(40):
        bench.random_record(TRACE)
    bench.plans.append(plan(0x4500_0000, 1, 300, 0, 0, 300, 0))
    await bench.until(lambda: int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value)
                      and len(bench.entries_seen) > 20, 5000, "a write burst in flight")
    bench.rst_level = 0
    await bench.cycles(1)
    for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await bench.cycles(2)
    bench.rst_level = 1
    for producer in bench.producers:
        producer.clear()
    bench.expected = [Expected() for _ in range(RINGS)]
    bench.aw_queue.clear()
    bench.early_w = 0
    bench.entries.clear()
    bench.plans.clear()
    bench.restart_rings()
    # Record and plan in the first cycle after reset
    for _ in range(30):
        bench.random_record(TRACE)
        bench.random_record(READOUT)
    bench.plans.append(plan(0x4600_0FC0, 3, 20, 0, 0, 60, 0))
    await bench.until(bench.drained, 5000, "drain after reset")
    await bench.until(lambda: not bench.entries and not bench.plans, 5000, "entries after reset")
    assert int(dut.ring_idle.value) == 0b111
    bench.check()


@cocotb.test()
async def halt_drops_partial_records(dut):
    bench = await start(dut, CONFIG, 10000)
    bench.host_pause[TRACE] = True
    for _ in range(30):
        bench.random_record(TRACE)
    await bench.cycles(400)
    # Ring full and producer mid-record: halt the sweep side
    bench.halt_pulse[0] = True
    bench.expected[TRACE].allow_drop_all()
    bench.producers[TRACE].clear()
    await bench.cycles(1)
    bench.host_pause[TRACE] = False
    for _ in range(10):
        bench.random_record(TRACE)
    await bench.until(bench.drained, 5000, "drain after halt")
    assert bench.dropped[TRACE] > 0, "nothing was dropped"
    assert not bench.expected[TRACE].queue

    # A record cut after its first burst went out gives its space back
    words = bench.record(TRACE, REC_TRACE, 17, droppable=True)
    bench.producers[TRACE].queue[-1] = words[:16]
    issued = bench.bursts_issued
    await bench.until(lambda: bench.bursts_issued > issued and not bench.producers[TRACE].busy(), 2000,
                      "first burst of the cut record")
    await bench.cycles(50)
    bench.halt_pulse[0] = True
    await bench.cycles(1)
    for _ in range(10):
        bench.random_record(TRACE)
    await bench.until(bench.drained, 5000, "drain after the cut record")
    assert not bench.expected[TRACE].queue

    # Ring init returns head and sequence to zero
    bench.init_pulse[TRACE] = True
    await bench.cycles(1)
    bench.tail[TRACE] = 0
    bench.placement[TRACE] = RingPlacement(bench.config[TRACE][1])
    bench.last_head[TRACE] = 0
    await bench.cycles(1)
    assert field(int(dut.ring_head.value), TRACE, 24) == 0
    for _ in range(10):
        bench.random_record(TRACE)
    await bench.until(bench.drained, 5000, "drain after init")
    bench.check()


@cocotb.test()
async def halt_drops_issued_records(dut):
    bench = await start(dut, CONFIG, 10000, backpressure=0.0)
    responses = bench.slave.write_if.b_channel
    for _ in range(3):
        bench.record(REPORT, REC_SEGMENT, 2)
    await bench.until(bench.drained, 2000, "drain before the halt")
    head = field(int(dut.ring_head.value), REPORT, 24)

    # A record whose only burst is out, data and all, when the halt comes
    responses.clear_pause_generator()
    responses.pause = True
    issued = bench.bursts_issued
    bench.record(REPORT, REC_DIP, 4, droppable=True)
    await bench.until(lambda: bench.bursts_issued > issued and not bench.producers[REPORT].busy(), 2000,
                      "burst of the record")
    await bench.cycles(20)
    bench.halt_pulse[0] = True
    await bench.cycles(1)
    responses.pause = False
    await bench.cycles(50)
    assert field(int(dut.ring_head.value), REPORT, 24) == head, "a record issued before the halt moved the head"

    # The next record takes its space and sequence number
    bench.record(REPORT, REC_SEGMENT, 2)
    await bench.until(bench.drained, 2000, "drain after the halt")
    assert bench.dropped[REPORT] == 1, f"dropped {bench.dropped[REPORT]} records, expected the halted one"
    bench.check()


@cocotb.test()
async def latency_on_an_idle_bus(dut):
    bench = await start(dut, CONFIG, 1000, backpressure=0.0)
    await bench.cycles(5)
    marks = {}
    bench.record(REPORT, REC_SEGMENT, 2)
    bench.producers[REPORT].chance = 1.0
    head = 0
    for cycle in range(200):
        await bench.cycles(1)
        if "header" not in marks and bench.producers[REPORT].beat == 1:
            marks["header"] = cycle  # header beat taken in this cycle
        if "aw" not in marks and int(dut.m_axi_awvalid.value):
            marks["aw"] = cycle
        if "w" not in marks and int(dut.m_axi_wvalid.value):
            marks["w"] = cycle
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            marks["b"] = cycle
        if field(int(dut.ring_head.value), REPORT, 24) != head:
            marks["head"] = cycle
            break
    dut._log.info("latency marks %s", marks)
    assert marks["aw"] - marks["header"] == 4, f"address after {marks['aw'] - marks['header']} cycles"
    assert marks["w"] - marks["header"] == 5, f"data after {marks['w'] - marks['header']} cycles"
    assert marks["head"] - marks["b"] == 1, f"head after {marks['head'] - marks['b']} cycles"
    bench.check()


def test_dma():
    run(
        toplevel="tb_lr_dma",
        sources=[
            "rtl/pkg/lr_pkg.sv",
            "rtl/if/lr_stream_if.sv",
            "rtl/if/lr_job_if.sv",
            "rtl/if/lr_dma_csr_if.sv",
            "rtl/if/lr_err_event_if.sv",
            "rtl/common/lr_fifo.sv",
            "rtl/dma/lr_dma_ring.sv",
            "rtl/dma/lr_dma_write.sv",
            "rtl/dma/lr_dma_read.sv",
            "rtl/dma/lr_dma.sv",
            "rtl/checkers/lr_dma_ring_checker.sv",
            "rtl/checkers/lr_dma_write_checker.sv",
            "rtl/checkers/lr_dma_read_checker.sv",
            "dv/tests/dma/tb_lr_dma.sv",
        ],
        test_module="test_dma",
        build_dir=ROOT / "build" / "dma" / f"test_dma_{simulator()}",
    )
