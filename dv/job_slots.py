"""Job slots shared with a parallel make."""

import contextlib
import os
import re
import select
import threading


class JobSlots:
    """Hold one make job slot for each task beyond the first.

    Under make -jN the runner takes a token from make's jobserver before it starts a second
    task at once, so that several runners and builds in one make share N slots. Without a
    jobserver it runs up to its own job count.
    """

    def __init__(self):
        self.read_fd = None
        self.write_fd = None
        self.spare = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        if auth.startswith("fifo:"):
            try:
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR)
            except OSError:
                self.read_fd = self.write_fd = None
            return
        fds = auth.split(",")
        if len(fds) == 2 and all(fd.isdigit() for fd in fds):
            try:
                for fd in fds:
                    os.fstat(int(fd))
                self.read_fd, self.write_fd = int(fds[0]), int(fds[1])
            except OSError:
                pass

    @property
    def shared(self):
        return self.read_fd is not None

    def acquire(self):
        """Return a token, or None for the slot that make gave this process."""
        with self.lock:
            if self.spare:
                self.spare = False
                return None
        if not self.shared:
            return b""
        while True:
            try:
                return os.read(self.read_fd, 1)
            except InterruptedError:
                continue
            except BlockingIOError:
                select.select([self.read_fd], [], [])

    def release(self, token):
        if token is None:
            with self.lock:
                self.spare = True
        elif token:
            os.write(self.write_fd, token)

    @contextlib.contextmanager
    def held(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)

    def run(self, function, *args):
        with self.held():
            return function(*args)
