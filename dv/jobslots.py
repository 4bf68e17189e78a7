import os
import re
import shutil
import tempfile
import threading

# GNU make 4.4 and later name a FIFO in MAKEFLAGS, which each process opens for itself.
# The older form, a pair of inherited descriptors, is not taken, because a read on it
# cannot be made non-blocking without changing it for make as well.
JOBSERVER = re.compile(r"--jobserver-auth=fifo:(\S+)")
POLL_S = 0.2


class Slots:
    """Cores that a runner may keep busy at once.

    A runner has one core of its own and takes a jobserver token for every further core.
    Under make -j it takes the tokens of make's jobserver, so that every step that make
    runs side by side stays within one budget. Otherwise it makes a jobserver of its own
    with jobs cores. A make that the runner starts with makeflags() joins the same
    jobserver. Never more than jobs cores are held.
    """

    def __init__(self, jobs):
        self.limit = max(1, jobs)
        self.cond = threading.Condition()
        self.tokens = []
        self.fd = None
        self.folder = None
        self.flags = None
        if self.limit == 1:
            pass
        elif (match := JOBSERVER.search(os.environ.get("MAKEFLAGS", ""))):
            try:
                self.fd = os.open(match[1], os.O_RDWR | os.O_NONBLOCK)
                self.flags = f"-j{self.limit} --jobserver-auth=fifo:{match[1]}"
            except OSError:
                self.fd = None
        else:
            self.folder = tempfile.mkdtemp(prefix="jobslots")
            fifo = os.path.join(self.folder, "fifo")
            os.mkfifo(fifo)
            self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
            os.write(self.fd, b"+" * (self.limit - 1))
            self.flags = f"-j{self.limit} --jobserver-auth=fifo:{fifo}"
        self.own_free = 1 if self.fd is not None else self.limit
        self.own = self.own_free

    # MAKEFLAGS for a make that joins the jobserver, None when there is none
    def makeflags(self):
        return self.flags

    def _grab(self, wanted):
        got = 0
        while got < wanted and self.own_free > 0:
            self.own_free -= 1
            got += 1
        while got < wanted and self.fd is not None and \
                self.own - self.own_free + len(self.tokens) < self.limit:
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                break
            if not token:
                break
            self.tokens.append(token)
            got += 1
        return got

    def take(self, wanted=1):
        """At least one core and at most wanted, waiting for the first."""
        with self.cond:
            while True:
                got = self._grab(max(1, wanted))
                if got:
                    return got
                # Tokens freed by other processes raise no notice here, so they are polled
                self.cond.wait(POLL_S if self.fd is not None else None)

    def give(self, count=1):
        with self.cond:
            for _ in range(count):
                if self.tokens:
                    os.write(self.fd, self.tokens.pop())
                else:
                    self.own_free += 1
            self.cond.notify_all()

    def close(self):
        with self.cond:
            while self.tokens:
                os.write(self.fd, self.tokens.pop())
            if self.fd is not None:
                os.close(self.fd)
                self.fd = None
            if self.folder is not None:
                shutil.rmtree(self.folder, ignore_errors=True)
                self.folder = None
