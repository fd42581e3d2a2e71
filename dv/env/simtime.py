"""One small timing interface for the environment, on cocotb or on a virtual clock.

Environment code awaits sim.sleep(), sim.event() and sim.start() only, so the same driver,
link model and scoreboard run against the engine in the simulator and against two models in
plain Python.
"""

import heapq
import itertools


class _Handle:
    def __init__(self):
        self.cancelled = False

    def cancel(self):
        self.cancelled = True


class _Yield:
    """Awaitable that hands a request to the virtual scheduler."""

    def __init__(self, request):
        self.request = request

    def __await__(self):
        return (yield self.request)


class VirtualEvent:
    def __init__(self, sim):
        self.sim = sim
        self.is_set = False
        self.waiters = []

    def set(self):
        self.is_set = True
        waiters, self.waiters = self.waiters, []
        for task in waiters:
            self.sim._schedule(self.sim.now_ns, task, None)

    def clear(self):
        self.is_set = False

    async def wait(self):
        if not self.is_set:
            await _Yield(("wait", self))


class VirtualTask:
    def __init__(self, sim, coro):
        self.sim = sim
        self.coro = coro
        self.done = VirtualEvent(sim)
        self.result = None
        self.error = None
        self.killed = False

    def kill(self):
        self.killed = True

    async def join(self):
        await self.done.wait()
        if self.error is not None:
            raise self.error
        return self.result


class VirtualSim:
    """Discrete-event scheduler in nanoseconds. run() returns when nothing is left to do."""

    clock_ns = 3.0

    def __init__(self):
        self.now_ns = 0.0
        self.queue = []
        self.seq = itertools.count()
        self.failure = None

    def now(self):
        return self.now_ns

    def _schedule(self, t, task, value):
        heapq.heappush(self.queue, (t, next(self.seq), task, value))

    def start(self, coro):
        task = VirtualTask(self, coro)
        self._schedule(self.now_ns, task, None)
        return task

    def event(self):
        return VirtualEvent(self)

    async def sleep(self, ns):
        await _Yield(("sleep", max(0.0, ns)))

    async def cycles(self, n):
        await self.sleep(n * self.clock_ns)

    def call_later(self, ns, fn):
        handle = _Handle()

        async def later():
            await self.sleep(ns)
            if not handle.cancelled:
                fn()

        self.start(later())
        return handle

    async def join(self, task):
        return await task.join()

    def run(self, until_ns=None, stop=None):
        while self.queue and not (stop is not None and stop.done.is_set):
            t, _, task, value = heapq.heappop(self.queue)
            if until_ns is not None and t > until_ns:
                heapq.heappush(self.queue, (t, next(self.seq), task, value))
                break
            self.now_ns = t
            if task.killed:
                continue
            try:
                request = task.coro.send(value)
            except StopIteration as finished:
                task.result = finished.value
                task.done.set()
                continue
            except Exception as exc:  # noqa: BLE001 - reported by join() or run()
                task.error = exc
                task.done.set()
                if self.failure is None:
                    self.failure = exc
                continue
            kind, arg = request
            if kind == "sleep":
                self._schedule(self.now_ns + arg, task, None)
            elif kind == "wait":
                arg.waiters.append(task)
        if self.failure is not None:
            raise self.failure

    def run_main(self, coro, until_ns=None):
        task = self.start(coro)
        self.run(until_ns, stop=task)
        if not task.done.is_set:
            raise TimeoutError(f"main task still waiting at {self.now_ns:.0f} ns")
        if task.error is not None:
            raise task.error
        return task.result


class CocotbSim:
    """The same interface on the running simulator."""

    clock_ns = 3.0

    def __init__(self, clock):
        import cocotb
        from cocotb.triggers import ClockCycles, Event, Timer
        from cocotb.utils import get_sim_time

        self._cocotb = cocotb
        self._Timer = Timer
        self._Event = Event
        self._ClockCycles = ClockCycles
        self._get_sim_time = get_sim_time
        self.clock = clock

    def now(self):
        return self._get_sim_time("ns")

    def start(self, coro):
        return self._cocotb.start_soon(coro)

    def event(self):
        return self._Event()

    async def sleep(self, ns):
        if ns > 0:
            await self._Timer(round(ns * 1000), "ps")

    async def cycles(self, n):
        await self._ClockCycles(self.clock, n)

    async def join(self, task):
        return await task

    def call_later(self, ns, fn):
        handle = _Handle()

        async def later():
            await self.sleep(ns)
            if not handle.cancelled:
                fn()

        self.start(later())
        return handle
