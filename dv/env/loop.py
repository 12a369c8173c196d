from collections import deque

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge


from .tracker import ToneTracker

MASK16 = 0xFFFF


def pack_lanes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & MASK16) << (16 * lane)
    return word


def unpack_lanes(word, lanes):
    values = np.array([(word >> (16 * lane)) & MASK16 for lane in range(lanes)], dtype=np.int64)
    return np.where(values >= 1 << 15, values - (1 << 16), values)


class SampleLoop:
    """DAC monitor, tone tracker and feedline driver in one cycle loop.

    The ADC beat of cycle c is the feedline's answer to the tones of DAC beat c - L.
    Every beat is logged, so the model can demodulate the same stream.
    """

    def __init__(self, dut, build, feedline, loop_delay=4):
        self.dut = dut
        self.build = build
        self.lanes = build.lanes
        self.feedline = feedline
        self.loop_delay = loop_delay
        self.tracker = ToneTracker(build)
        self.cycle = 0
        self.in_reset = True
        self.lock_low = set()  # cycles with lo_lock low
        self.gaps = set()  # cycles with adc_valid low
        self.forced_over = {}  # cycle -> lane mask forced high
        self.extra_gain = 1.0
        self.cycle_hooks = []
        self.dac_clip_cycles = []
        self.unknown_dac = 0
        self._reset_log()

    def _reset_log(self):
        self.pipe = deque([[] for _ in range(self.loop_delay)], maxlen=self.loop_delay)
        self.log_i = []
        self.log_q = []
        self.log_over = []
        self.log_valid = []
        self.log_lock = []
        self.log_clip = []
        self.cycle_base = None  # cycle of the first logged beat

    # LOG ACCESS
    def stream(self, first, last):
        """Logged ADC beats, flags, lock and DAC clip for absolute cycles first..last-1."""
        lo = first - self.cycle_base
        hi = last - self.cycle_base
        assert 0 <= lo <= hi <= len(self.log_i), f"cycles {first}..{last - 1} are not all logged"
        return (
            np.array(self.log_i[lo:hi], dtype=np.int64),
            np.array(self.log_q[lo:hi], dtype=np.int64),
            np.array(self.log_over[lo:hi], dtype=bool),
            np.array(self.log_valid[lo:hi], dtype=bool),
            np.array(self.log_lock[lo:hi], dtype=bool),
            np.array(self.log_clip[lo:hi], dtype=bool),
        )

    def drive_idle(self):
        self.dut.adc_i.value = 0
        self.dut.adc_q.value = 0
        self.dut.adc_over.value = 0
        self.dut.adc_valid.value = 1
        self.dut.lo_lock.value = 1
        self.dut.trigger_in.value = 0

    # CYCLE LOOP
    def next_adc(self, cycle):
        """ADC beat for this cycle from the tones of DAC beat cycle - L, with injected faults."""
        for hook in self.cycle_hooks:
            hook(cycle, self)
        tones = self.pipe[0]
        if self.extra_gain != 1.0:
            tones = [(word, [value * self.extra_gain for value in values]) for word, values in tones]
        adc_i, adc_q, over = self.feedline.adc_beat(tones, self.lanes)
        if cycle in self.forced_over:
            mask = self.forced_over[cycle]
            over |= np.array([(mask >> lane) & 1 for lane in range(self.lanes)], dtype=bool)
        valid = cycle not in self.gaps
        lock = cycle not in self.lock_low
        return adc_i, adc_q, over, valid, lock

    def take_dac(self, cycle, dac_i, dac_q, in_reset, beat):
        """Track the DAC beat of this cycle and log the ADC beat that was driven with it."""
        adc_i, adc_q, over, valid, lock = beat
        if in_reset:
            if not self.in_reset:
                self.tracker.reset()
            self.in_reset = True
            clip = False
            self.pipe.append([])
        else:
            self.in_reset = False
            clip = self.tracker.observe(cycle, dac_i, dac_q, advance=False)
            self.pipe.append(self.tracker.contributions())
            self.tracker.advance()
        if clip:
            self.dac_clip_cycles.append(cycle)
        if self.cycle_base is None:
            self.cycle_base = cycle
        self.log_i.append(adc_i.tolist())
        self.log_q.append(adc_q.tolist())
        self.log_over.append(bool(over.any()))
        self.log_valid.append(valid)
        self.log_lock.append(lock)
        self.log_clip.append(clip)

    async def run(self):
        dut = self.dut
        self.drive_idle()
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            beat = self.next_adc(cycle)
            adc_i, adc_q, over, valid, lock = beat
            dut.adc_i.value = pack_lanes(adc_i)
            dut.adc_q.value = pack_lanes(adc_q)
            dut.adc_over.value = int(sum(int(flag) << lane for lane, flag in enumerate(over)))
            dut.adc_valid.value = int(valid)
            dut.lo_lock.value = int(lock)

            await ReadOnly()
            try:
                in_reset = not int(dut.rst_n.value)
                dac_i = unpack_lanes(dut.dac_i.value.to_unsigned(), self.lanes)
                dac_q = unpack_lanes(dut.dac_q.value.to_unsigned(), self.lanes)
            except ValueError:
                self.unknown_dac += 1
                in_reset = True
                dac_i = dac_q = None
            self.take_dac(cycle, dac_i, dac_q, in_reset, beat)
