from bisect import insort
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
    return np.array(split_lanes(word, lanes), dtype=np.int64)


def split_lanes(word, lanes):
    return [(((word >> (16 * lane)) & MASK16) ^ 0x8000) - 0x8000 for lane in range(lanes)]


def as_list(values):
    return values if isinstance(values, list) else values.tolist()


def unsigned_reader(handle):
    """Reads a port as an unsigned integer, with ValueError on X or Z bits.

    The loop reads the DAC port every cycle, and the simulator's bit string costs far less
    than a LogicArray.
    """
    read = handle._handle.get_signal_val_binstr
    return lambda: int(read(), 2)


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
            over = [bool(flag) or bool((mask >> lane) & 1) for lane, flag in enumerate(over)]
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
            self.revise(cycle, getattr(self.tracker, "rewound", ()))
            self.pipe.append(self.tracker.contributions())
            self.tracker.advance()
        if clip:
            self.dac_clip_cycles.append(cycle)
        if self.cycle_base is None:
            self.cycle_base = cycle
        self.log_i.append(as_list(adc_i))
        self.log_q.append(as_list(adc_q))
        self.log_over.append(bool(any(over)))
        self.log_valid.append(valid)
        self.log_lock.append(lock)
        self.log_clip.append(clip)

    def revise(self, cycle, rewound):
        """Clip flags and feedline tones of earlier beats that the tracker has dated anew.

        The tones of a beat up to L - 1 cycles back still wait in the pipe, while older ones
        have already reached the ADC port.
        """
        for earlier, clip, tones in rewound:
            index = earlier - self.cycle_base
            if clip != self.log_clip[index]:
                self.log_clip[index] = clip
                if clip:
                    insort(self.dac_clip_cycles, earlier)
                else:
                    self.dac_clip_cycles.remove(earlier)
            back = cycle - earlier
            if back < len(self.pipe):
                self.pipe[len(self.pipe) - back] = tones

    async def run(self):
        dut = self.dut
        lanes = self.lanes
        self.drive_idle()
        adc_i_port, adc_q_port, adc_over_port = dut.adc_i, dut.adc_q, dut.adc_over
        adc_valid_port, lo_lock_port = dut.adc_valid, dut.lo_lock
        read_reset = unsigned_reader(dut.rst_n)
        read_dac_i = unsigned_reader(dut.dac_i)
        read_dac_q = unsigned_reader(dut.dac_q)
        rising = RisingEdge(dut.clk)
        read_only = ReadOnly()

        # A port is written only when its value changes, which saves the scheduler's
        # work and, in quiet cycles, the write callback. Nothing else drives these ports.
        last_i = last_q = last_over = 0
        last_valid = last_lock = 1
        while True:
            await rising
            self.cycle += 1
            cycle = self.cycle
            beat = self.next_adc(cycle)
            adc_i, adc_q, over, valid, lock = beat
            word_i = pack_lanes(adc_i)
            if word_i != last_i:
                adc_i_port.value = last_i = word_i
            word_q = pack_lanes(adc_q)
            if word_q != last_q:
                adc_q_port.value = last_q = word_q
            over_mask = sum(1 << lane for lane, flag in enumerate(over) if flag)
            if over_mask != last_over:
                adc_over_port.value = last_over = over_mask
            valid = int(valid)
            if valid != last_valid:
                adc_valid_port.value = last_valid = valid
            lock = int(lock)
            if lock != last_lock:
                lo_lock_port.value = last_lock = lock

            await read_only
            try:
                in_reset = not read_reset()
                dac_i = np.array(split_lanes(read_dac_i(), lanes), dtype=np.int64)
                dac_q = np.array(split_lanes(read_dac_q(), lanes), dtype=np.int64)
            except ValueError:
                self.unknown_dac += 1
                in_reset = True
                dac_i = dac_q = None
            self.take_dac(cycle, dac_i, dac_q, in_reset, beat)
