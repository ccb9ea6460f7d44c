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


# One pool for the runners whose simulations are started from several
# functions: set up once in main, then every pinned call draws from it
_shared = None


def setup(jobs):
    global _shared
    _shared = Cores(jobs)


@contextlib.contextmanager
def pin(argv):
    if _shared is None:
        yield argv
    else:
        with _shared.pinned(argv) as pinned_argv:
            yield pinned_argv
