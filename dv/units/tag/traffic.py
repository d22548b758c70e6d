from records import ECLASSES, LANES, SETS, TBANKS
from tag_bench import line_address


class Traffic:
    """Random passes over a few crowded sets and a cold address space."""

    def __init__(self, tb, hot_sets=4, lines_per_set=6, cold=0.15, share=0.3, lane_rate=0.8,
                 error_rate=0.0, invalidate=0.0, error_pass=0.0, resets=0, stalls=0.0, copies=0.1,
                 class_mix=0.1):
        self.tb = tb
        self.rng = tb.rng
        self.cold = cold
        self.share = share
        self.lane_rate = lane_rate
        self.error_rate = error_rate
        self.invalidate = invalidate
        self.error_pass = error_pass
        self.resets = resets
        self.stalls = stalls
        self.copies = copies
        self.class_mix = class_mix
        self.next_cold = 1 << 20
        self.recent = []
        self.reuse = 0.4
        places = [(tbank, set_index) for tbank in range(TBANKS) for set_index in range(SETS)]
        self.hot = {}
        for tbank, set_index in self.rng.sample(places, hot_sets):
            self.hot[(tbank, set_index)] = [
                line_address(tbank, set_index, 1 + self.rng.randrange(1 << 16)) for _ in range(lines_per_set)
            ]
        self.count = 0

    def configure(self):
        tb = self.tb
        tb.memory.latency = (2, 80)
        tb.memory.gap = (0, 4)
        tb.memory.rate = 0.9
        rate = self.error_rate
        tb.memory.errors = lambda address, serial: (self.rng.random() < rate, self.rng.random() < rate)
        tb.fr_rate = 0.7
        tb.ps_rate = 0.8
        tb.consumer.rate = 0.6
        tb.consumer.credit_rate = 0.8

    def line(self, used):
        """(tbank, set, address) in a tag bank not in used."""
        recent = [line for line in self.recent if line[0] not in used]
        if self.recent and self.rng.random() < self.copies:
            # corner placement: a recent line looked up in another tag bank of its group
            tbank, set_index, address = self.rng.choice(self.recent)
            others = [bank for bank in range(TBANKS) if bank // 4 == tbank // 4 and bank != tbank and bank not in used]
            if others:
                return self.rng.choice(others), set_index, address
        if recent and self.rng.random() < self.reuse:
            return self.rng.choice(recent)
        line = self.new_line(used)
        self.recent = (self.recent + [line])[-16:]
        return line

    def new_line(self, used):
        hot = [place for place in self.hot if place[0] not in used]
        if hot and self.rng.random() >= self.cold:
            tbank, set_index = self.rng.choice(hot)
            return tbank, set_index, self.rng.choice(self.hot[(tbank, set_index)])
        tbank = self.rng.choice([bank for bank in range(TBANKS) if bank not in used])
        set_index = self.rng.randrange(SETS)
        self.next_cold += 1
        return tbank, set_index, line_address(tbank, set_index, self.next_cold)

    def make(self):
        self.count += 1
        name = f"random {self.count}"
        if self.rng.random() < self.error_pass:
            lines = []
            if self.rng.random() < 0.5:
                lines = [(lane, *self.line(set())) for lane in range(LANES)]
            return self.tb.make_pass(lines, err=True, name=name)
        lines = []
        chosen = {}
        for lane in range(LANES):
            if self.rng.random() >= self.lane_rate:
                continue
            used = set()
            for _ in range(self.rng.randint(1, 4)):
                if chosen and self.rng.random() < self.share:
                    tbank, set_index, address = self.rng.choice(list(chosen.values()))
                    if tbank in used:
                        continue
                else:
                    tbank, set_index, address = self.line(used)
                used.add(tbank)
                chosen[(lane, tbank)] = (tbank, set_index, address)
                lines.append((lane, tbank, set_index, address))
        eclass = self.rng.choice(ECLASSES) if self.rng.random() < self.class_mix else ECLASSES[0]
        return self.tb.make_pass(lines, name=name, eclass=eclass)

    def passes(self, count):
        return [self.make() for _ in range(count)]

    async def run(self, count):
        tb = self.tb
        reset_points = sorted(self.rng.sample(range(count // 4, count), self.resets))
        sent = 0
        while sent < count:
            if reset_points and sent >= reset_points[0]:
                reset_points.pop(0)
                await tb.cycles(self.rng.randint(0, 40))
                batch = self.passes(8)
                sent += len(batch)
                await tb.reset(self.rng.randint(1, 4), then=batch)
                continue
            if len(tb.to_send) < 4:
                batch = self.passes(4)
                sent += len(batch)
                tb.send(*batch)
            if self.rng.random() < self.invalidate:
                tb.invalidate_at(tb.cycle + 1)
            if self.rng.random() < self.stalls:
                await self.stall()
            if self.rng.random() < 0.01:
                tb.consumer.rate = self.rng.choice((0.1, 0.6, 1.0))
                tb.fr_rate = self.rng.choice((0.2, 0.7, 1.0))
                tb.ps_rate = self.rng.choice((0.3, 0.8, 1.0))
            await tb.cycles(1)
        tb.consumer.rate = 1.0
        tb.fr_rate = 1.0

    async def stall(self):
        """Hold back memory under cold misses, or credits under hits, with passes still coming."""
        tb = self.tb
        memory = self.rng.random() < 0.5
        saved = self.cold, self.reuse, tb.ps_rate, tb.consumer.rate
        if memory:
            tb.memory.hold = True
            self.cold, self.reuse = 1.0, 0.0
        else:
            tb.consumer.credit_allow = 0
            self.reuse = 1.0
            tb.ps_rate = tb.consumer.rate = 1.0
        for _ in range(self.rng.randint(300, 600)):
            if len(tb.to_send) < 4:
                tb.send(*self.passes(4))
            await tb.cycles(1)
        tb.memory.hold = False
        tb.consumer.credit_allow = None
        self.cold, self.reuse, tb.ps_rate, tb.consumer.rate = saved
