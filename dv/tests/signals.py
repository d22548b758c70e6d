import cocotb
from cocotb.triggers import ValueChange


def signal_int(handle):
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return None


class SampledSignal:
    """A signal's value as the next rising edge samples it, kept by a value-change watcher.

    A read at a rising edge sees the value from before the edge, and every change made at
    the previous edge has settled and been seen by the watcher by then, so ``value`` equals
    such a read without a call into the simulator every cycle.
    """

    def __init__(self, handle):
        self.handle = handle
        self.value = signal_int(handle)
        cocotb.start_soon(self._watch())

    async def _watch(self):
        change = ValueChange(self.handle)
        while True:
            await change
            self.value = signal_int(self.handle)
