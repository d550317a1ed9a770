# APB3 requester

from collections import deque
from dataclasses import dataclass

ADDRESS_MASK = 0xFFF
DATA_MASK = 0xFFFF_FFFF


@dataclass(eq=False)
class ApbTransfer:
    addr: int
    write: bool
    wdata: int = 0
    rdata: int | None = None
    slverr: bool | None = None
    setup_cycle: int | None = None
    access_cycle: int | None = None
    done: bool = False
    dropped: bool = False

    def __str__(self):
        operation = f"write {self.wdata:#010x} to" if self.write else "read of"
        text = f"APB {operation} {self.addr:#05x}"
        if self.done:
            data = "" if self.write else f" data {self.rdata:#010x}"
            text += f" in cycle {self.access_cycle}:{data} error {int(self.slverr)}"
        return text


class ApbAgent:
    """Queued APB3 transfers, one phase per cycle.

    A transfer spends one cycle in its setup phase and at least one in its
    access phase, which ends in the first cycle that samples pready high.
    Back-to-back transfers go from one access phase straight into the next
    setup phase, as the protocol allows.
    """

    def __init__(self, log=None):
        self.log = log
        self.queue = deque()
        self.current = None
        self.phase = None
        self.completed = []
        self.wait_cycles = 0

    def write(self, addr, data):
        return self.submit(ApbTransfer(addr & ADDRESS_MASK, True, data & DATA_MASK))

    def read(self, addr):
        return self.submit(ApbTransfer(addr & ADDRESS_MASK, False))

    def submit(self, transfer):
        """Queue a transfer made by the caller."""
        self.queue.append(transfer)
        return transfer

    @property
    def idle(self):
        return self.current is None and not self.queue

    def drive(self):
        """Port values to hold for the coming cycle."""
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            self.phase = "setup"
        transfer = self.current
        if transfer is None:
            return {
                "apb_psel_i": 0,
                "apb_penable_i": 0,
                "apb_pwrite_i": 0,
                "apb_paddr_i": 0,
                "apb_pwdata_i": 0,
            }
        return {
            "apb_psel_i": 1,
            "apb_penable_i": int(self.phase == "access"),
            "apb_pwrite_i": int(transfer.write),
            "apb_paddr_i": transfer.addr,
            "apb_pwdata_i": transfer.wdata if transfer.write else 0,
        }

    def sample(self, cycle, pready, prdata, pslverr):
        """Outputs of the cycle that the last drive() values were held in."""
        transfer = self.current
        if transfer is None:
            return None
        if self.phase == "setup":
            transfer.setup_cycle = cycle
            self.phase = "access"
            return None
        if not pready:
            self.wait_cycles += 1
            return None
        transfer.rdata = int(prdata) & DATA_MASK
        transfer.slverr = bool(pslverr)
        transfer.access_cycle = cycle
        transfer.done = True
        self.completed.append(transfer)
        self.current = None
        self.phase = None
        if self.log is not None:
            self.log.debug("%s", transfer)
        return transfer

    def reset(self):
        """Drop every queued transfer and the one in flight."""
        for transfer in ([self.current] if self.current else []) + list(self.queue):
            transfer.dropped = True
        self.current = None
        self.phase = None
        self.queue.clear()
