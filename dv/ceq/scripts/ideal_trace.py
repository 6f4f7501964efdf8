#!/usr/bin/env python3
"""Trace of a stimulus file on an ideal kpd_ceq (the model, no stalls), with the testbench's timing.

The threads are scheduled as in tb_ceq_top, so the cycle of every APB access
and RE beat is the one the testbench gives when the block never stalls. The
model answers the reads and makes the LLR beats, which leave after a fixed
delay. This checks the generator, the model and the trace checks without RTL.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import ceq_model as cm  # noqa: E402

OUTPUT_DELAY = 20


def load(path):
    threads = {"A": [], "S": [], "R": []}
    for line in open(path):
        words = line.split()
        if not words or words[0] == "H":
            continue
        if words[0] in threads:
            threads[words[0]].append(words[1:])
        else:
            for queue in threads.values():
                queue.append(words)
    return threads


class Ideal:
    def __init__(self, threads, trace):
        self.threads = threads
        self.trace = trace
        self.model = cm.CeqModel()
        self.cycle = 0
        self.rst_n = 0
        self.waiting = 0
        self.released = 0
        self.idle = 0
        self.apb = None
        self.apb_fire = False
        self.beat = None
        self.in_fire = False
        self.ready = 1
        self.queue = []
        self.reset_start = None

    def barrier(self):
        ticket = self.released
        self.waiting += 1
        while self.released == ticket:
            yield

    def quiesce(self, n):
        while self.idle < n:
            yield

    def apb_thread(self):
        for words in self.threads["A"]:
            if words[0] in ("W", "R"):
                self.apb = [words[0], int(words[1], 16),
                            int(words[2], 16) if words[0] == "W" else int(words[2]), False]
                yield
                self.apb[3] = True
                yield
                while not self.apb_fire:
                    yield
                self.apb = None
            elif words[0] == "I":
                for _ in range(int(words[1])):
                    yield
            else:
                yield from self.common(words, "A")

    def re_thread(self):
        for words in self.threads["S"]:
            if words[0] == "B":
                for _ in range(int(words[1])):
                    yield
                self.beat = (int(words[2], 16), int(words[3]), int(words[4], 16))
                yield
                while not self.in_fire:
                    yield
                self.beat = None
            elif words[0] == "I":
                for _ in range(int(words[1])):
                    yield
            else:
                yield from self.common(words, "S")

    def ready_thread(self):
        for words in self.threads["R"]:
            if words[0] in ("L", "H"):
                self.ready = int(words[0] == "H")
                for _ in range(int(words[1])):
                    yield
                self.ready = 1
            else:
                if words[0] in ("Q", "X"):
                    self.ready = 1
                yield from self.common(words, "R")

    def common(self, words, thread):
        kind = words[0]
        yield from self.barrier()
        if kind == "Q":
            yield from self.quiesce(int(words[1]))
        elif kind == "X":
            n = int(words[1])
            if thread == "S":
                self.rst_n = 0
            if thread == "A":
                n -= int(words[2])
            for _ in range(n):
                yield
            if thread == "S":
                self.rst_n = 1

    def posedge(self):
        self.apb_fire = False
        self.in_fire = False
        if not self.rst_n:
            if self.reset_start is None:
                self.reset_start = self.cycle
            self.queue = []
        else:
            if self.reset_start is not None:
                self.trace.append("RST %d %d" % (self.reset_start, self.cycle - 1))
                self.model.flush()
                self.model.reset()
                self.reset_start = None
            if self.apb is not None and self.apb[3]:
                self.apb_fire = True
                kind, addr, arg, _ = self.apb
                if kind == "W":
                    err = self.model.apb_write(self.cycle, addr, arg)
                    self.trace.append("AW %d %03x %08x %d" % (self.cycle, addr, arg, err))
                else:
                    value, err = self.model.apb_read(self.cycle, addr)
                    self.trace.append("AR %d %03x %08x %d %d %d" % (self.cycle, addr, value, err,
                                                                   arg, self.model.irq()))
            if self.beat is not None:
                self.in_fire = True
                tuser, tlast, tdata = self.beat
                self.trace.append("IN %d %08x %d %x" % (self.cycle, tuser, tlast, tdata))
                before = len(self.model.out)
                self.model.beat(self.cycle, tuser, tlast, tdata)
                for beat in self.model.out[before:]:
                    self.queue.append((self.cycle + OUTPUT_DELAY, beat))
            if self.queue and self.queue[0][0] <= self.cycle and self.ready:
                beat = self.queue.pop(0)[1]
                self.trace.append("OUT %d %08x %d %024x" % (self.cycle, beat.tuser, beat.tlast,
                                                            beat.tdata))
            if not self.ready:
                self.trace.append("OR %d %d" % (self.cycle, self.cycle))
            self.idle = 0 if (self.beat is not None or self.queue) else self.idle + 1
        if self.waiting == 3:
            self.waiting = 0
            self.released += 1
            self.idle = 0
        self.cycle += 1

    def run(self):
        for _ in range(4):
            self.posedge()
        self.rst_n = 1
        threads = [self.apb_thread(), self.re_thread(), self.ready_thread()]
        alive = list(threads)
        while alive:
            for t in list(alive):
                try:
                    next(t)
                except StopIteration:
                    alive.remove(t)
            self.posedge()
        self.trace.append("END %d" % self.cycle)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("stim")
    parser.add_argument("trace")
    args = parser.parse_args()
    trace = []
    Ideal(load(args.stim), trace).run()
    with open(args.trace, "w") as f:
        f.write("\n".join(trace) + "\n")


if __name__ == "__main__":
    main()
