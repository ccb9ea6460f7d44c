# ============================================================================
# cores.py : one core for each running simulation
# ============================================================================

import contextlib
import os
import queue


class Cores:
    """Hands each running job a core of its own, shared round robin when the
    jobs outnumber the cores."""

    def __init__(self, jobs):
        cores = sorted(os.sched_getaffinity(0))
        # Start from a core drawn from the process id, so that two runs of
        # fewer jobs than cores on one machine seldom share their cores
        start = os.getpid() % len(cores)
        self.free = queue.Queue()
        for slot in range(max(jobs, 1)):
            self.free.put(cores[(start + slot) % len(cores)])

    @contextlib.contextmanager
    def pinned(self, argv):
        core = self.free.get()
        try:
            yield ["taskset", "-c", str(core)] + argv
        finally:
            self.free.put(core)
