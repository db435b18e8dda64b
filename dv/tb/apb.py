ID = 0x000
BUILD = 0x004
LIMITS = 0x008
PROF_NK = 0x010
PROF_CTL = 0x014
COMMIT = 0x018
STATUS = 0x01C
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
CNT_CW = 0x030
CNT_CORR = 0x034
CNT_RESCUE = 0x038
CNT_TIMEOUT = 0x03C
CNT_FAIL = 0x040
CNT_FRAMING = 0x044
CNT_OVERRUN = 0x048
CNT_CLEAR = 0x04C
CNT_ERS = 0x050
CNT_ERS_DROP = 0x054
HBANK0 = 0x1000
HBANK1 = 0x2000

COUNTERS = [CNT_CW, CNT_CORR, CNT_RESCUE, CNT_TIMEOUT, CNT_FAIL, CNT_FRAMING, CNT_OVERRUN]
ERS_COUNTERS = [CNT_ERS, CNT_ERS_DROP]
COMMIT_RX = 1
COMMIT_TX = 2

# an access queued in the cycle after edge X completes at X + 3, and each
# further queued access two edges later
QUEUE_TO_DONE = 3
ACCESS_CYCLES = 2


def nk_word(profile):
    return (profile.n & 0x3FF) | (profile.k & 0x3FF) << 16 | (profile.ers_max & 0x3F) << 26


def ctl_word(profile):
    return ((profile.t & 0x1F) | (profile.eta & 0x7) << 8 | (profile.soft_en & 1) << 12
            | (profile.hbank & 0x3) << 16 | (profile.ilv & 0x3) << 20
            | (profile.tag & 0xFF) << 24)


class Registers:
    def __init__(self, bench):
        self.bench = bench
        self.master = bench.apb

    def _queue(self, write, addr, data=0, strb=0xF):
        self.bench.apb_issued += 1
        count = self.bench.apb_issued
        if write:
            self.master.write_nowait(addr, data, strb)
        else:
            self.master.read_nowait(addr)
        return count

    async def write(self, addr, data, strb=0xF):
        return await self.bench.apb_done(self._queue(True, addr, data, strb))

    async def read(self, addr):
        return await self.bench.apb_done(self._queue(False, addr))

    def queue(self, accesses):
        """Queue (write, addr, data, strb) accesses back to back; returns their transfer counts."""
        return [self._queue(*access) for access in accesses]

    async def commit(self, profile, directions=COMMIT_RX | COMMIT_TX):
        await self.write(PROF_NK, nk_word(profile))
        await self.write(PROF_CTL, ctl_word(profile))
        return await self.write(COMMIT, directions)

    async def commit_at(self, profile, edge, directions=COMMIT_RX | COMMIT_TX):
        """A commit whose COMMIT write completes exactly at the given edge."""
        queued = edge - QUEUE_TO_DONE - 2 * ACCESS_CYCLES
        bench = self.bench
        if bench.now() >= queued or self.master.queue_tx:
            raise AssertionError(f"commit at edge {edge} must be planned before edge {queued}")
        await bench.falling_after(queued)
        counts = self.queue([(True, PROF_NK, nk_word(profile), 0xF),
                             (True, PROF_CTL, ctl_word(profile), 0xF),
                             (True, COMMIT, directions, 0xF)])
        record = await bench.apb_done(counts[-1])
        if record.edge != edge:
            raise AssertionError(f"commit planned at edge {edge} completed at edge {record.edge}")
        return record

    async def write_at(self, addr, data, edge, strb=0xF):
        bench = self.bench
        queued = edge - QUEUE_TO_DONE
        if bench.now() >= queued or self.master.queue_tx:
            raise AssertionError(f"write at edge {edge} must be planned before edge {queued}")
        await bench.falling_after(queued)
        record = await bench.apb_done(self._queue(True, addr, data, strb))
        if record.edge != edge:
            raise AssertionError(f"write planned at edge {edge} completed at edge {record.edge}")
        return record

    async def read_at(self, addr, edge):
        bench = self.bench
        queued = edge - QUEUE_TO_DONE
        if bench.now() >= queued or self.master.queue_tx:
            raise AssertionError(f"read at edge {edge} must be planned before edge {queued}")
        await bench.falling_after(queued)
        record = await bench.apb_done(self._queue(False, addr))
        if record.edge != edge:
            raise AssertionError(f"read planned at edge {edge} completed at edge {record.edge}")
        return record
