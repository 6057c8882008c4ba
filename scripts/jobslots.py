"""Job slots shared with make through its jobserver, or counted here when make gave none."""

import os
import re
import threading


class Slots:
    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        self.local = None
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth and os.path.exists(auth.group(1)):
            self.fifo = os.open(auth.group(1), os.O_RDWR)
        else:
            self.local = threading.Semaphore(max(1, jobs) - 1)

    def acquire(self):
        # the slot that make gave this process is used first
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.fifo is not None:
            return os.read(self.fifo, 1)
        self.local.acquire()
        return b"+"

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.fifo is not None:
            os.write(self.fifo, token)
        else:
            self.local.release()
