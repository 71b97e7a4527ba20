# Job slots shared with make

import os
import re
import select
import threading

JOBSERVER = re.compile(r"--jobserver-auth=fifo:(\S+)")


class JobSlots:
    """Grant up to `jobs` parallel jobs in this process. Under `make -jN`
    each job past the first also takes a slot from make's job server, so
    that every stage that make runs side by side shares the same N cores.
    Without a job server the count alone limits the jobs."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.fifo = None
        self.own_free = True
        self.lock = threading.Lock()
        found = JOBSERVER.search(os.environ.get("MAKEFLAGS", ""))
        if found and self.jobs > 1:
            try:
                self.fifo = os.open(found.group(1),
                                    os.O_RDWR | os.O_NONBLOCK)
            except OSError as reason:
                print(f"jobs: job server not usable ({reason}), "
                      f"running at most {self.jobs} jobs", flush=True)

    @property
    def shared(self):
        return self.fifo is not None

    def acquire(self):
        """Block until a slot is free and return its token, None for the
        slot that make gave this process."""
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            if self.fifo is None:
                return None

            # Wait for a token, or for this process's own slot to come free
            select.select([self.fifo], [], [], 0.2)
            try:
                token = os.read(self.fifo, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.fifo is not None:
            os.write(self.fifo, token)

    def run(self, function, *args):
        """Call function(*args) while holding a slot."""
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)
