#!/usr/bin/env python3
"""Stimulus and expected beats for the wz_ingress testbench.

The expected values follow the Stream and Descrambling sections of the
interface specification, with the scrambling sequence taken from py3gpp. A job
with DESCR_OFF set has its LLRs clamped and not descrambled. Cases in deadline
mode follow the stream policing rules of the architecture's deadline
scheduling section: only requested jobs take beats, and a cancelled stream is
discarded up to its TLAST.
"""

import argparse
import collections
import random
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrPRBS

BEAT_LLRS = 16
HISTORY = 8
NUM_SLOTS = 8
# The bench sets the tail guard far below the TAIL_GUARD_BEATS of wz_top.
TAIL_LIMIT = 256

ST_OK = 0x00
ST_DESC_ERR = 0x01
ST_BAD_TBS = 0x12
ST_DUP_TAG = 0x1F

BF_DTX = 1 << 0
BF_ABORTED = 1 << 1
BF_TRUNCATED = 1 << 6


class ScenarioError(Exception):
    pass


class Job:
    def __init__(self, idx, tag, e0, e1, n_e0, c, status=ST_OK, c_init=None, ready=True, descr_off=False,
                 requested=False):
        self.idx = idx
        self.slot = idx % NUM_SLOTS
        self.tag = tag
        self.e0 = e0
        self.e1 = e1
        self.n_e0 = n_e0
        self.c = c
        self.status = status
        self.accepted = status == ST_OK
        self.c_init = c_init if c_init is not None else (idx * 7919 + 12345) & 0x7FFFFFFF
        self.ready = ready
        self.descr_off = descr_off
        self.installed = False
        self.validated = False
        self.aborted = False
        self.state = "wait"
        self.received = []
        self.overrun = False
        self.requested = requested
        self.begun = False
        self.tail = 0  # beats dropped or discarded while current, since its last own beat

    @property
    def lengths(self):
        return [self.e0 if r < self.n_e0 else self.e1 for r in range(self.c)]

    @property
    def g(self):
        return sum(self.lengths)

    @property
    def takes_beats(self):
        return self.status not in (ST_DUP_TAG, ST_DESC_ERR)

    def line(self):
        return (f"J {self.slot} {self.idx} {self.tag} {int(self.accepted)} {self.status} "
                f"{self.c} {self.e0} {self.e1} {self.n_e0} {self.g} {self.c_init} {int(self.ready)} "
                f"{int(self.descr_off)} {int(self.requested)}")


class Scenario:
    def __init__(self, name, seed, timeout=0, dtx=0, max_gap=3, stall_pct=30, deadline=False):
        self.name = name
        self.deadline = deadline
        self.rng = random.Random(seed)
        self.timeout = timeout
        self.dtx = dtx
        self.max_gap = max_gap
        self.stall_pct = stall_pct
        self.jobs = []
        self.cmds = []

    # STIMULUS HELPERS
    def job(self, e0, e1=None, n_e0=None, c=1, tag=None, status=ST_OK, ready=True, install=True,
            descr_off=False, requested=None):
        idx = len(self.jobs)
        e1 = e0 if e1 is None else e1
        n_e0 = c if n_e0 is None else n_e0
        tag = 0x100 + 3 * idx if tag is None else tag
        if requested is None:
            requested = self.deadline and status == ST_OK
        job = Job(idx, tag, e0, e1, n_e0, c, status=status, ready=ready, descr_off=descr_off,
                  requested=requested)
        self.jobs.append(job)
        if install:
            self.cmds.append(("J", job))
        return job

    def install(self, job):
        self.cmds.append(("J", job))

    def random_lanes(self, low=-128, high=127):
        return [self.rng.randint(low, high) for _ in range(BEAT_LLRS)]

    def beat(self, tag, tlast=False, lanes=None):
        self.cmds.append(("B", tag, int(tlast), lanes if lanes is not None else self.random_lanes()))

    def stream(self, job, beats=None, tlast=True, start=0, lanes=None):
        total = -(-job.g // BEAT_LLRS)
        beats = total - start if beats is None else beats
        for n in range(beats):
            last = tlast and n == beats - 1
            self.beat(job.tag, last, lanes(start + n) if lanes else None)

    def pause(self, cycles):
        self.cmds.append(("P", cycles))

    def stall_sink(self, cycles):
        self.cmds.append(("S", cycles))

    def abort(self, job):
        self.cmds.append(("A", job))

    def cancel(self, job, abort=True):
        self.cmds.append(("K", job, abort))

    def validate(self, job, delay):
        self.cmds.append(("V", job, delay))

    def wait_done(self, job):
        self.cmds.append(("W", job))

    def free(self, job):
        self.cmds.append(("X", job))

    def rate(self, beats, cycles):
        self.cmds.append(("R", beats, cycles))

    def time_out(self):
        if self.timeout == 0:
            raise ScenarioError("timeout pause without a timeout")
        self.cmds.append(("T", self.timeout + 30))


class Model:
    """Policing, descrambling and block statistics of one scenario."""

    def __init__(self, sc):
        self.sc = sc
        self.by_idx = {}
        self.slot_job = {}
        self.cur = 0
        self.hist = collections.deque(maxlen=HISTORY)
        self.beats = []
        self.flags = []
        self.stray = 0
        self.discard = None  # closed job that took its G LLRs without TLAST
        self.cancelled = []  # cancelled jobs whose streams are discarded up to TLAST, oldest first
        self.progress = []

    # JOB ORDER
    def current(self):
        while True:
            job = self.by_idx.get(self.cur)
            if job is None or not job.installed or not job.validated:
                return None
            if job.state != "wait":
                return job
            if not job.takes_beats:
                self.close(job)
                continue
            if job.aborted or not self.streams(job):
                if job.accepted:
                    self.flags.append((job.slot, 1, 0, 0))
                    self.emit(job, "abort")
                    if self.sc.deadline and job.requested:
                        self.cancelled.append(job)
                self.close(job)
                continue
            job.state = "stream" if job.accepted else "reject"
            return job

    def streams(self, job):
        return job.takes_beats and (job.requested or not self.sc.deadline)

    def close(self, job):
        # A job that takes no beats takes its place in the history but enters no tag.
        job.state = "closed"
        self.hist.append(job.tag if self.streams(job) else None)
        self.cur += 1

    def report(self, job, first, last):
        if first or last:
            self.progress.append((job.slot, int(first), int(last)))

    def later_match(self, tag):
        idx = self.cur + 1
        while idx < self.cur + NUM_SLOTS:
            job = self.by_idx.get(idx)
            if job is None or not job.installed or not job.validated:
                return False
            if self.streams(job) and job.tag == tag:
                return True
            idx += 1
        return False

    def count_tail(self):
        # A dropped or discarded beat advances the tail guard of the current job and never its
        # inactivity timeout. The guard is off with the timeout.
        if self.sc.timeout == 0:
            return
        job = self.current()
        if job is None or job.state not in ("stream", "reject"):
            return
        job.tail += 1
        if job.tail == TAIL_LIMIT:
            self.time_out()

    def unvalidated(self):
        return any(j.installed and not j.validated and j.state != "closed" for j in self.by_idx.values())

    # EVENTS
    def install(self, job):
        # A slot is refilled only after its job has completed, which a rejected job can do
        # before its stream closes and an accepted one once it has all its LLRs.
        old = self.slot_job.get(job.slot)
        if old is not None and old.state != "closed" and old.accepted:
            raise ScenarioError(f"slot {job.slot} still holds job {old.idx}")
        self.slot_job[job.slot] = job
        self.by_idx[job.idx] = job
        job.installed = True
        job.validated = job.ready

    def validate(self, job):
        job.validated = True

    def beat(self, tag, tlast, lanes):
        if self.sc.deadline:
            # Jobs that take no stream close on their own, so a cancelled one is discarding
            # before its beat arrives.
            self.current()
        if self.discard is not None:
            job = self.discard
            if tag == job.tag:
                if not job.overrun:
                    self.flags.append((job.slot, 0, 1, 0))
                    job.overrun = True
                if tlast:
                    self.discard = None
                    if job.requested and self.sc.deadline:
                        self.report(job, False, True)
                self.count_tail()
                return
            self.discard = None
        for job in self.cancelled:
            if tag == job.tag:
                self.report(job, not job.begun, tlast)
                job.begun = True
                if tlast:
                    self.cancelled.remove(job)
                self.count_tail()
                return
        while True:
            job = self.current()
            if job is None:
                # Rule 3 waits while a fetched job is unvalidated, since it may reuse the tag.
                if tag in self.hist and not self.later_match(tag) and not self.unvalidated():
                    return
                raise ScenarioError("beat waits with no job to take it")
            if tag == job.tag:
                job.tail = 0
                if job.state == "reject":
                    if tlast:
                        self.close(job)
                    return
                self.consume(job, tlast, lanes)
                return
            if self.later_match(tag):
                if job.state == "stream":
                    self.flags.append((job.slot, 1, 0, 0))
                    self.emit(job, "fill")
                self.close(job)
                continue
            if self.unvalidated():
                raise ScenarioError("beat would wait for a validation that comes later")
            if tag not in self.hist:
                self.stray += 1
            self.count_tail()
            return

    def consume(self, job, tlast, lanes):
        if job.requested and self.sc.deadline:
            # A later stream has begun, so every cancelled one before it has ended.
            self.cancelled = []
            self.report(job, not job.begun, tlast)
            job.begun = True
        start = len(job.received)
        count = min(BEAT_LLRS, job.g - start)
        seq = job.prbs
        for i in range(count):
            value = max(lanes[i], -127)
            job.received.append(-value if seq[start + i] and not job.descr_off else value)
        if len(job.received) == job.g:
            self.emit(job, "full")
            self.close(job)
            if not tlast:
                self.discard = job
        elif tlast:
            self.flags.append((job.slot, 1, 0, 0))
            self.emit(job, "fill")
            self.close(job)

    def time_out(self):
        job = self.current()
        if job is None or job.state not in ("stream", "reject"):
            return
        if job.state == "stream":
            self.flags.append((job.slot, 1, 0, 1))
            self.emit(job, "fill")
        self.close(job)

    def abort(self, job):
        if job.state == "closed":
            return
        if self.current() is not job:
            job.aborted = True
            return
        if job.state == "stream":
            self.flags.append((job.slot, 1, 0, 0))
            self.emit(job, "abort")
            if self.sc.deadline and job.requested:
                self.cancelled.append(job)
        self.close(job)

    # OUTPUT BEATS
    def emit(self, job, mode):
        received = len(job.received)
        start = 0
        for r, length in enumerate(job.lengths):
            end = start + length
            tag = (job.slot, job.idx, r, int(r == job.c - 1))
            if mode == "abort" and received <= start:
                self.beats.append(tag + (0, 1, 1, [0] * BEAT_LLRS, length, BF_ABORTED, 0, 0))
                start = end
                continue
            values = job.received[start:min(end, received)]
            values = values + [0] * (length - len(values))
            flags = BF_TRUNCATED if received < end else 0
            mags = [abs(v) for v in values]
            sat = sum(1 for m in mags if m == 127)
            mag = sum(mags)
            if self.sc.dtx != 0 and mag < self.sc.dtx * length:
                flags |= BF_DTX
            for first in range(0, length, BEAT_LLRS):
                lanes = values[first:first + BEAT_LLRS]
                count = len(lanes)
                lanes = lanes + [0] * (BEAT_LLRS - count)
                last = first + BEAT_LLRS >= length
                self.beats.append(tag + (count, int(first == 0), int(last), lanes, length,
                                         flags if last else 0, sat if last else 0,
                                         mag if last else 0))
            start = end

    def run(self):
        for job in self.sc.jobs:
            job.prbs = nrPRBS(job.c_init, job.g).astype(np.uint8)
        for cmd in self.sc.cmds:
            kind = cmd[0]
            if kind == "J":
                self.install(cmd[1])
            elif kind == "B":
                self.beat(cmd[1], cmd[2], cmd[3])
            elif kind == "V":
                self.validate(cmd[1])
            elif kind in ("A", "K"):
                self.abort(cmd[1])
            elif kind == "T":
                self.time_out()
        for job in self.sc.jobs:
            if job.installed and job.accepted and job.state != "closed" \
                    and not (job.state == "wait" and not job.validated):
                raise ScenarioError(f"job {job.idx} never finishes")


# FILE FORMATS
def lanes_hex(lanes):
    return "".join(f"{v & 0xFF:02x}" for v in reversed(lanes))


def write_case(sc, model, out_dir):
    with open(out_dir / f"{sc.name}.stim", "w") as f:
        f.write(f"C {sc.timeout} {sc.dtx} {sc.max_gap} {sc.stall_pct} "
                f"{sc.rng.randint(1, 1 << 30)}\n")
        f.write(f"L {TAIL_LIMIT}\n")
        if sc.deadline:
            f.write("M 1\n")
        for cmd in sc.cmds:
            kind = cmd[0]
            if kind == "J":
                f.write(cmd[1].line() + "\n")
            elif kind == "B":
                f.write(f"B {cmd[1]} {cmd[2]} {lanes_hex(cmd[3])}\n")
            elif kind in ("P", "S"):
                f.write(f"{kind} {cmd[1]}\n")
            elif kind == "T":
                f.write(f"I {cmd[1]} {sc.timeout}\n")
            elif kind == "A":
                f.write(f"A {cmd[1].slot}\n")
            elif kind == "K":
                f.write(f"K {cmd[1].slot} {int(cmd[2])}\n")
            elif kind == "V":
                f.write(f"V {cmd[1].slot} {cmd[2]}\n")
            elif kind == "W":
                f.write(f"W {cmd[1].idx}\n")
            elif kind == "X":
                f.write(f"X {cmd[1].slot}\n")
            elif kind == "R":
                f.write(f"R {cmd[1]} {cmd[2]}\n")
        f.write("E\n")
    with open(out_dir / f"{sc.name}.exp", "w") as f:
        f.write(f"N {len(model.beats)} {len(model.flags)} {model.stray} {len(model.progress)}\n")
        for b in model.beats:
            slot, idx, blk, tlast, count, first, last, lanes, e, flags, sat, mag = b
            f.write(f"B {slot} {idx} {blk} {tlast} {count} {first} {last} {lanes_hex(lanes)} "
                    f"{e} {flags} {sat} {mag}\n")
        for slot, trunc, over, tout in model.flags:
            f.write(f"F {slot} {trunc} {over} {tout}\n")
        for slot, first, last in model.progress:
            f.write(f"G {slot} {first} {last}\n")


# SCENARIOS
def case_back_to_back(seed):
    sc = Scenario("back_to_back", seed)
    jobs = [sc.job(e0=37, e1=38, n_e0=2, c=5),
            sc.job(e0=5, e1=6, n_e0=3, c=9),
            sc.job(e0=16, c=3),
            sc.job(e0=250, e1=251, n_e0=1, c=3),
            sc.job(e0=1, e1=2, n_e0=4, c=12)]
    for job in jobs:
        sc.stream(job)
    return sc


def case_g_not_multiple(seed):
    sc = Scenario("g_not_multiple", seed, max_gap=0, stall_pct=0)
    jobs = [sc.job(e0=13, c=1), sc.job(e0=100, e1=101, n_e0=1, c=2), sc.job(e0=33, e1=34, n_e0=2, c=4)]
    for job in jobs:
        sc.stream(job)
    return sc


def case_saturation(seed):
    sc = Scenario("saturation", seed)
    job = sc.job(e0=70, e1=71, n_e0=1, c=3)
    sc.stream(job, lanes=lambda n: [sc.rng.choice([-128, -127, 127, 1, -1, 0]) for _ in range(BEAT_LLRS)])
    return sc


def case_descr_off(seed):
    sc = Scenario("descr_off", seed, max_gap=0, stall_pct=20)

    def extremes(_):
        return [sc.rng.choice([-128, -127, -1, 0, 1, 126, 127]) for _ in range(BEAT_LLRS)]

    a = sc.job(e0=70, e1=71, n_e0=1, c=3, descr_off=True)
    b = sc.job(e0=45, c=2)
    c = sc.job(e0=60, c=2, descr_off=True)
    d = sc.job(e0=33, e1=34, n_e0=1, c=2, descr_off=True)
    e = sc.job(e0=40, c=1)
    sc.stream(a, lanes=extremes)
    sc.stream(b, lanes=extremes)
    sc.stream(c, beats=5)
    sc.stream(d, lanes=extremes)
    sc.stream(e)
    return sc


def case_early_tlast(seed):
    sc = Scenario("early_tlast", seed)
    a = sc.job(e0=60, e1=61, n_e0=1, c=3)
    b = sc.job(e0=45, c=2)
    sc.stream(a, beats=4)
    sc.beat(a.tag)
    sc.stream(b)
    return sc


def case_overrun(seed):
    sc = Scenario("overrun", seed)
    a = sc.job(e0=40, c=2)
    b = sc.job(e0=24, e1=25, n_e0=1, c=2)
    c = sc.job(e0=50, c=1)
    sc.stream(a, tlast=False)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.beat(a.tag)
    sc.stream(b, tlast=False)
    sc.beat(b.tag)
    sc.stream(c)
    return sc


def case_foreign_tag(seed):
    sc = Scenario("foreign_tag", seed)
    a = sc.job(e0=64, e1=65, n_e0=1, c=2)
    b = sc.job(e0=30, c=2)
    sc.stream(a, beats=3, tlast=False)
    sc.beat(0x7777)
    sc.beat(0x7778, tlast=True)
    sc.stream(a, start=3)
    sc.beat(0x0BAD)
    sc.stream(b)
    return sc


def case_late_beats(seed):
    sc = Scenario("late_beats", seed)
    a = sc.job(e0=48, c=2)
    b = sc.job(e0=52, c=2, install=False)
    sc.stream(a)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.install(b)
    sc.stream(b, beats=2, tlast=False)
    sc.beat(a.tag)
    sc.stream(b, start=2)
    sc.beat(a.tag)
    return sc


def case_lost_streams(seed):
    sc = Scenario("lost_streams", seed)
    a = sc.job(e0=40, e1=41, n_e0=1, c=3)
    b = sc.job(e0=33, c=2)
    c = sc.job(e0=20, e1=21, n_e0=2, c=4)
    d = sc.job(e0=18, c=1)
    sc.stream(a, beats=2, tlast=False)
    sc.stream(c, beats=3, tlast=False)
    sc.beat(b.tag)
    sc.beat(a.tag)
    sc.stream(c, start=3)
    sc.stream(d)
    return sc


def case_timeout(seed):
    sc = Scenario("timeout", seed, timeout=100, max_gap=6)
    a = sc.job(e0=90, e1=91, n_e0=1, c=2)
    b = sc.job(e0=40, c=1)
    r = sc.job(e0=40, c=2, status=ST_BAD_TBS)
    d = sc.job(e0=77, c=1)
    sc.stream(a, beats=6, tlast=False)
    sc.pause(60)
    sc.stream(a, beats=2, start=6, tlast=False)
    sc.time_out()
    sc.beat(a.tag)
    sc.stream(b)
    sc.stream(r, beats=2, tlast=False)
    sc.time_out()
    sc.beat(r.tag)
    sc.stream(d)
    return sc


# LONG TAILS
# Tails come back to back, so the job current behind them sees no idle cycle. One longer than
# TIMEOUT and shorter than the tail guard must leave that job its own beats.
def case_late_tail(seed):
    # Job a times out and is zero-filled, then the rest of its stream arrives while job b is
    # current and is dropped by rule 3.
    sc = Scenario("late_tail", seed, timeout=60, max_gap=0)
    a = sc.job(e0=600, c=3)
    b = sc.job(e0=396, c=2, install=False)
    c = sc.job(e0=396, c=2, install=False)
    sc.stream(a, beats=8, tlast=False)
    sc.time_out()
    sc.pause(400)
    sc.install(b)
    sc.install(c)
    sc.stream(a, start=8)
    sc.stream(b)
    sc.stream(c)
    return sc


def case_overrun_tail(seed):
    sc = Scenario("overrun_tail", seed, timeout=60, max_gap=0)
    a = sc.job(e0=40, c=2)
    b = sc.job(e0=396, c=2)
    c = sc.job(e0=396, c=2)
    sc.stream(a, tlast=False)
    for n in range(150):
        sc.beat(a.tag, tlast=n == 149)
    sc.stream(b)
    sc.stream(c)
    return sc


def case_abort_tail(seed):
    sc = Scenario("abort_tail", seed, timeout=60, max_gap=0)
    a = sc.job(e0=600, c=3)
    b = sc.job(e0=396, c=2)
    sc.stream(a, beats=40, tlast=False)
    # Let the beats leave the input buffer, since the abort would close the job ahead of them.
    sc.pause(4)
    sc.abort(a)
    sc.stream(a, start=40)
    sc.stream(b)
    return sc


def case_late_tail_validate(seed):
    # The late beats of the aborted job wait at the head until job b is validated, and are then
    # dropped one a cycle.
    sc = Scenario("late_tail_validate", seed, timeout=60, max_gap=0)
    a = sc.job(e0=600, c=3)
    b = sc.job(e0=396, c=2, ready=False)
    sc.stream(a, beats=40, tlast=False)
    sc.pause(4)
    sc.abort(a)
    sc.validate(b, 40)
    sc.stream(a, start=40)
    sc.stream(b)
    return sc


def case_tail_guard(seed):
    # Stray beats drive the tail guard of accepted job a to one short of the limit, its own beat
    # restarts it, and the next run reaches the limit, so a's beat after it falls to rule 3. The
    # rejected job r then meets the same run. Its close has no output, so only the assertions
    # of the policing check it.
    sc = Scenario("tail_guard", seed, timeout=60, max_gap=0)
    a = sc.job(e0=100, c=2)
    r = sc.job(e0=40, c=2, status=ST_BAD_TBS)
    b = sc.job(e0=60, c=2)
    stray = 0x7777
    sc.stream(a, beats=2, tlast=False)
    for _ in range(TAIL_LIMIT - 1):
        sc.beat(stray)
    sc.stream(a, beats=1, start=2, tlast=False)
    for _ in range(TAIL_LIMIT):
        sc.beat(stray)
    sc.stream(a, beats=1, start=3, tlast=False)
    sc.stream(r, beats=1, tlast=False)
    for _ in range(TAIL_LIMIT):
        sc.beat(stray)
    sc.beat(r.tag, tlast=True)
    sc.stream(b)
    return sc


def case_tail_guard_overrun(seed):
    # An overrun discard that outlasts the tail guard closes job b before its beats arrive. They
    # fall to rule 3, and job c takes its own.
    sc = Scenario("tail_guard_overrun", seed, timeout=60, max_gap=0)
    a = sc.job(e0=40, c=2)
    b = sc.job(e0=60, c=2)
    c = sc.job(e0=50, c=2)
    sc.stream(a, tlast=False)
    extra = TAIL_LIMIT + 40
    for n in range(extra):
        sc.beat(a.tag, tlast=n == extra - 1)
    sc.stream(b)
    sc.stream(c)
    return sc


def case_rejected_silent(seed):
    sc = Scenario("rejected_silent", seed, timeout=40, max_gap=0, stall_pct=0)
    a = sc.job(e0=32, c=1)
    sc.job(e0=50, c=2, status=ST_BAD_TBS)
    b = sc.job(e0=45, e1=46, n_e0=1, c=2)
    sc.stream(a)
    sc.time_out()
    sc.stream(b)
    return sc


def case_rejected_then_silent(seed):
    sc = Scenario("rejected_then_silent", seed, timeout=40, max_gap=0, stall_pct=0)
    a = sc.job(e0=32, c=1)
    sc.job(e0=50, c=2, status=ST_BAD_TBS)
    sc.job(e0=45, e1=46, n_e0=1, c=2)
    sc.stream(a)
    # The first pause closes the rejected job, so the second one times out
    # the silent job behind it.
    sc.time_out()
    sc.time_out()
    return sc


def case_backpressure(seed):
    sc = Scenario("backpressure", seed, timeout=8, max_gap=0, stall_pct=20)
    a = sc.job(e0=400, e1=401, n_e0=1, c=2)
    b = sc.job(e0=100, c=1)
    sc.stream(a, beats=10, tlast=False)
    sc.stall_sink(300)
    sc.stream(a, start=10)
    sc.stall_sink(120)
    sc.stream(b)
    return sc


def case_abort(seed):
    sc = Scenario("abort", seed)
    a = sc.job(e0=50, e1=51, n_e0=1, c=3)
    b = sc.job(e0=48, c=3)
    c = sc.job(e0=30, c=2)
    d = sc.job(e0=35, c=2, status=ST_BAD_TBS)
    e = sc.job(e0=26, c=2)
    sc.stream(a, beats=4, tlast=False)
    sc.abort(a)
    sc.beat(a.tag)
    sc.stream(b, beats=3, tlast=False)
    sc.abort(c)
    sc.abort(b)
    sc.beat(c.tag)
    sc.stream(d, beats=2, tlast=False)
    sc.abort(d)
    sc.stream(e)
    return sc


def overrun_abort(name, seed, own):
    """Job 0 overruns and waits in its discard while its slot is refilled by job 8, which is
    aborted, and job 9 takes job 0's tag. With own set, job 0 itself is aborted first."""
    sc = Scenario(name, seed)
    a = sc.job(e0=40, c=2)
    silent = [sc.job(e0=20, c=1, tag=0, status=ST_DESC_ERR) for _ in range(7)]
    refill = sc.job(e0=30, c=1, install=False)
    reuse = sc.job(e0=26, c=2, tag=a.tag, install=False)
    sc.stream(a, tlast=False)
    sc.beat(a.tag)
    if own:
        sc.abort(a)
    sc.wait_done(a)
    sc.free(a)
    sc.install(refill)
    sc.abort(refill)
    sc.free(silent[0])
    sc.install(reuse)
    sc.pause(40)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.stream(reuse)
    return sc


def case_overrun_abort_refill(seed):
    return overrun_abort("overrun_abort_refill", seed, own=False)


def case_overrun_abort_own(seed):
    return overrun_abort("overrun_abort_own", seed, own=True)


def case_overrun_stop(seed):
    sc = Scenario("overrun_stop", seed, timeout=60, max_gap=0, stall_pct=0)
    a = sc.job(e0=40, c=2)
    sc.job(e0=30, c=1)
    sc.job(e0=30, c=1, status=ST_BAD_TBS)
    aborted = sc.job(e0=26, c=2)
    sc.job(e0=20, c=1)
    sc.stream(a, tlast=False)
    sc.beat(a.tag)
    sc.abort(aborted)
    for _ in range(3):
        sc.time_out()
    return sc


def case_rejected_departed(seed):
    sc = Scenario("rejected_departed", seed)
    a = sc.job(e0=40, c=2)
    first = sc.job(e0=30, c=1, status=ST_BAD_TBS)
    second = sc.job(e0=30, c=1, status=ST_BAD_TBS)
    b = sc.job(e0=36, c=2)
    sc.stream(a, beats=2, tlast=False)
    sc.free(first)
    sc.free(second)
    sc.stream(a, start=2)
    sc.stream(b, beats=1, tlast=False)
    sc.beat(second.tag)
    sc.beat(first.tag)
    sc.stream(b, start=1)
    return sc


def case_silent_departed(seed):
    # A DESC_ERR job (its tag reads as 0) and a DUP_TAG job leave the table while an earlier
    # job streams, so ingress skips them. Their places in the history hold no tag, so a later
    # beat with tag 0 is stray.
    sc = Scenario("silent_departed", seed)
    a = sc.job(e0=40, c=2)
    desc_err = sc.job(e0=30, c=1, tag=0, status=ST_DESC_ERR)
    dup = sc.job(e0=30, c=1, tag=a.tag, status=ST_DUP_TAG)
    b = sc.job(e0=36, c=2)
    sc.stream(a, beats=2, tlast=False)
    sc.free(desc_err)
    sc.free(dup)
    sc.stream(a, start=2)
    sc.stream(b, beats=1, tlast=False)
    sc.beat(desc_err.tag)
    sc.stream(b, start=1)
    return sc


def case_dtx(seed):
    sc = Scenario("dtx", seed, dtx=20)
    a = sc.job(e0=40, c=4)
    boundary = [20] * (40 * 4)
    boundary[79] = 19
    for r in range(2, 4):
        for n in range(40 * r, 40 * r + 40):
            boundary[n] = 5 if r == 2 else 60
    sc.stream(a, lanes=lambda n: [v * sc.rng.choice([-1, 1]) for v in boundary[16 * n:16 * n + 16]])
    b = sc.job(e0=33, c=2)
    sc.stream(b, beats=2)
    return sc


def case_rejected(seed):
    sc = Scenario("rejected", seed)
    a = sc.job(e0=44, c=2)
    r = sc.job(e0=60, c=2, status=ST_BAD_TBS)
    sc.job(e0=30, c=1, tag=r.tag, status=ST_DUP_TAG)
    sc.job(e0=30, c=1, tag=0, status=ST_DESC_ERR)
    b = sc.job(e0=39, e1=40, n_e0=1, c=2)
    sc.stream(a)
    sc.stream(r)
    sc.beat(r.tag)
    sc.beat(0)
    sc.stream(b)
    return sc


def case_wait_validation(seed):
    sc = Scenario("wait_validation", seed)
    a = sc.job(e0=64, c=2)
    b = sc.job(e0=36, c=2, ready=False)
    sc.stream(a, beats=3, tlast=False)
    sc.validate(b, 60)
    sc.stream(b)
    return sc


def case_reuse_unvalidated(seed):
    # Job b reuses the tag of job a, which has closed at the stream and left the table, and
    # its beats arrive while it waits 60 cycles for validation. They match the history but
    # must wait for b rather than be dropped by rule 3.
    sc = Scenario("reuse_unvalidated", seed)
    a = sc.job(e0=40, c=2)
    sc.stream(a)
    sc.wait_done(a)
    sc.free(a)
    b = sc.job(e0=36, c=2, tag=a.tag, ready=False)
    sc.validate(b, 60)
    sc.stream(b)
    return sc


def case_recycle(seed):
    sc = Scenario("recycle", seed)
    jobs = []
    for n in range(14):
        job = sc.job(e0=17 + n, e1=18 + n, n_e0=1, c=2, install=False)
        jobs.append(job)
    for n, job in enumerate(jobs):
        if n >= NUM_SLOTS:
            sc.wait_done(jobs[n - NUM_SLOTS])
            sc.free(jobs[n - NUM_SLOTS])
        sc.install(job)
        sc.stream(job)
    return sc


def case_throughput(seed):
    sc = Scenario("throughput", seed, max_gap=0, stall_pct=0)
    jobs = [sc.job(e0=1000, e1=1001, n_e0=2, c=4), sc.job(e0=40, c=5), sc.job(e0=7, e1=8, n_e0=3, c=6)]
    for job in jobs:
        beats = -(-job.g // BEAT_LLRS)
        sc.stream(job)
        sc.rate(beats, beats + job.c)
    return sc


def case_random(seed):
    sc = Scenario(f"random_{seed}", seed, stall_pct=40)
    for _ in range(7):
        c = sc.rng.randint(1, 6)
        e0 = sc.rng.randint(1, 300)
        e1 = e0 + sc.rng.randint(0, 1)
        job = sc.job(e0=e0, e1=e1, n_e0=sc.rng.randint(0, c), c=c, descr_off=sc.rng.random() < 0.3)
        sc.stream(job)
    return sc


# DEADLINE MODE
def no_stream(name, seed, lead):
    """Jobs without a request between two requested jobs, with the timeout off. With lead set,
    the first requested job comes after them and its beats wait at the port."""
    sc = Scenario(name, seed, deadline=True)
    a = None if lead else sc.job(e0=44, e1=45, n_e0=1, c=2)
    sc.job(e0=30, c=3, requested=False)
    sc.job(e0=40, c=2, status=ST_BAD_TBS)
    sc.job(e0=20, c=1, tag=0, status=ST_DESC_ERR)
    late = sc.job(e0=25, e1=26, n_e0=1, c=2, requested=False)
    sc.job(e0=20, c=1, tag=late.tag + 1, status=ST_DUP_TAG)
    b = sc.job(e0=50, e1=51, n_e0=1, c=3)
    sc.abort(late)
    if a is not None:
        sc.stream(a)
    sc.stream(b)
    return sc


def case_dl_no_stream(seed):
    return no_stream("dl_no_stream", seed, lead=False)


def case_dl_no_stream_lead(seed):
    return no_stream("dl_no_stream_lead", seed, lead=True)


def case_dl_cancel_before(seed):
    # Job a is cancelled while x still streams and job b once it is current, neither stream
    # having begun. Each answer is one TLAST beat.
    sc = Scenario("dl_cancel_before", seed, deadline=True)
    x = sc.job(e0=60, c=2)
    a = sc.job(e0=40, e1=41, n_e0=1, c=3)
    b = sc.job(e0=33, c=2)
    c = sc.job(e0=50, c=2)
    sc.stream(x, beats=3, tlast=False)
    sc.cancel(a)
    sc.stream(x, start=3)
    sc.beat(a.tag, tlast=True)
    sc.cancel(b, abort=False)
    sc.beat(b.tag, tlast=True)
    sc.stream(c)
    return sc


def case_dl_cancel_first(seed):
    sc = Scenario("dl_cancel_first", seed, deadline=True)
    a = sc.job(e0=40, c=3)
    b = sc.job(e0=36, e1=37, n_e0=1, c=2)
    sc.stream(a, beats=1, tlast=False)
    sc.cancel(a)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.stream(b)
    return sc


def case_dl_cancel_mid(seed):
    sc = Scenario("dl_cancel_mid", seed, deadline=True)
    a = sc.job(e0=50, e1=51, n_e0=1, c=3)
    b = sc.job(e0=45, c=2)
    sc.stream(a, beats=6, tlast=False)
    sc.cancel(a)
    sc.stream(a, beats=4, start=6)
    sc.stream(b)
    return sc


def case_dl_cancel_two(seed):
    # Two cancelled streams are discarded at once, one mid-stream and one not yet begun.
    sc = Scenario("dl_cancel_two", seed, deadline=True)
    a = sc.job(e0=48, c=3)
    b = sc.job(e0=30, c=2)
    c = sc.job(e0=41, e1=42, n_e0=1, c=2)
    sc.stream(a, beats=3, tlast=False)
    sc.cancel(a)
    sc.cancel(b)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.beat(b.tag, tlast=True)
    sc.stream(c)
    return sc


def case_dl_overrun_cancel(seed):
    # Job a overruns and waits in the overrun discard while job b is cancelled before its
    # stream begins.
    sc = Scenario("dl_overrun_cancel", seed, deadline=True)
    a = sc.job(e0=40, c=2)
    b = sc.job(e0=30, c=2)
    c = sc.job(e0=26, c=1)
    sc.stream(a, tlast=False)
    sc.cancel(b)
    sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.beat(b.tag, tlast=True)
    sc.stream(c)
    return sc


def case_dl_progress(seed):
    sc = Scenario("dl_progress", seed, deadline=True)
    single = sc.job(e0=10, c=1)
    early = sc.job(e0=60, e1=61, n_e0=1, c=2)
    whole = sc.job(e0=33, c=2)
    over = sc.job(e0=40, c=1)
    last = sc.job(e0=20, c=1)
    sc.stream(single)
    sc.stream(early, beats=4)
    sc.stream(whole)
    sc.stream(over, tlast=False)
    sc.beat(over.tag)
    sc.beat(over.tag, tlast=True)
    sc.stream(last)
    return sc


def case_dl_guard(seed):
    # A source that breaks the rules: a requested stream stops and is timed out, and a
    # cancelled stream never sends its TLAST, so the next stream ends its discard. A late beat
    # of the cancelled job then falls to the history.
    sc = Scenario("dl_guard", seed, timeout=80, max_gap=0, stall_pct=0, deadline=True)
    a = sc.job(e0=64, c=2)
    b = sc.job(e0=40, e1=41, n_e0=1, c=2)
    c = sc.job(e0=35, c=2)
    sc.stream(a, beats=2, tlast=False)
    sc.time_out()
    sc.stream(b, beats=2, tlast=False)
    sc.cancel(b)
    sc.stream(c, beats=2, tlast=False)
    sc.beat(b.tag, tlast=True)
    sc.stream(c, start=2)
    return sc


def case_dl_cancel_long(seed):
    # The discard of a cancelled stream takes more beats than TIMEOUT back to back while the
    # next job is current. Discarded beats hold its inactivity timeout, so it takes its own beats.
    timeout = 60
    sc = Scenario("dl_cancel_long", seed, timeout=timeout, max_gap=0, stall_pct=0, deadline=True)
    a = sc.job(e0=64, c=2)
    b = sc.job(e0=40, c=2)
    sc.stream(a, beats=2, tlast=False)
    # Let both beats leave the input buffer, since the cancel would discard one still held.
    sc.pause(4)
    sc.cancel(a)
    for _ in range(timeout + 30):
        sc.beat(a.tag)
    sc.beat(a.tag, tlast=True)
    sc.stream(b)
    return sc


def case_dl_foreign(seed):
    # Jobs without a request never claim a beat. A beat with the tag of a later one is stray,
    # and so is one that arrives after it has closed, since it enters no tag in the history.
    sc = Scenario("dl_foreign", seed, deadline=True)
    a = sc.job(e0=64, c=2)
    late = sc.job(e0=30, c=1, requested=False)
    rejected = sc.job(e0=30, c=1, status=ST_BAD_TBS)
    b = sc.job(e0=40, c=2)
    sc.stream(a, beats=2, tlast=False)
    sc.beat(late.tag)
    sc.beat(rejected.tag, tlast=True)
    sc.stream(a, start=2)
    sc.stream(b, beats=2, tlast=False)
    sc.beat(late.tag)
    sc.beat(rejected.tag)
    sc.stream(b, start=2)
    return sc


CASES = [case_back_to_back, case_g_not_multiple, case_saturation, case_descr_off, case_early_tlast,
         case_overrun,
         case_foreign_tag, case_late_beats, case_lost_streams, case_timeout, case_late_tail,
         case_overrun_tail, case_abort_tail, case_late_tail_validate, case_tail_guard,
         case_tail_guard_overrun, case_rejected_silent, case_rejected_then_silent,
         case_backpressure, case_abort, case_overrun_abort_refill, case_overrun_abort_own,
         case_overrun_stop, case_rejected_departed, case_silent_departed, case_dtx,
         case_rejected, case_wait_validation, case_reuse_unvalidated, case_recycle, case_throughput,
         case_dl_no_stream, case_dl_no_stream_lead, case_dl_cancel_before, case_dl_cancel_first,
         case_dl_cancel_mid, case_dl_cancel_two, case_dl_overrun_cancel, case_dl_progress,
         case_dl_guard, case_dl_cancel_long, case_dl_foreign]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out_dir.mkdir(parents=True, exist_ok=True)
    scenarios = [case(args.seed) for case in CASES]
    scenarios += [case_random(args.seed * 100 + n) for n in range(3)]
    names = []
    for sc in scenarios:
        model = Model(sc)
        model.run()
        write_case(sc, model, args.out_dir)
        names.append(sc.name)
    (args.out_dir / "cases.txt").write_text("\n".join(names) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
