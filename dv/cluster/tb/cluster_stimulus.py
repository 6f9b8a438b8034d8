from khb_cluster_model import header_word, make_record, record_word, service_word, summary_word

COLUMNS = 16
REGIONS = 2048


def hit(column, region, stamp, hit_map=0b0001, tots=(1, 2, 3, 4), uncorrectable=False):
    return record_word(make_record(region, hit_map, tots, stamp), column, uncorrectable)


def random_hit(rng, column, region, stamp, uncorrectable=False):
    hit_map = rng.randrange(16)
    tots = [rng.randrange(16) for _ in range(4)]
    return hit(column, region, stamp, hit_map, tots, uncorrectable)


def event_words(tag, crossing, window, records, count=None, truncated=0, **flags):
    count = len(records) if count is None else count
    return [header_word(tag, crossing, window), summary_word(tag, count, truncated, **flags)] + list(records)


def event_stream(source, sizes):
    words = []
    for size in sizes:
        words += source.event(size=size)
    return words


def service_stream(start, count):
    return [service_word(1 + number % 2, (start + number) * 4 % 0x1000, start + number) for number in range(count)]


def clustered_hits(rng, count, crossing, window, spread=1.0):
    records = []
    while len(records) < count:
        column = rng.randrange(COLUMNS)
        region = rng.randrange(REGIONS)
        stamp = (crossing + rng.randrange(window)) % 512
        for _ in range(min(count - len(records), rng.randint(1, 5))):
            step_column = column + rng.choice((-1, 0, 0, 1)) if rng.random() < spread else column
            step_region = region + rng.choice((-1, 0, 0, 1)) if rng.random() < spread else region
            step_column = min(COLUMNS - 1, max(0, step_column))
            step_region = min(REGIONS - 1, max(0, step_region))
            records.append(random_hit(rng, step_column, step_region, stamp))
    rng.shuffle(records)
    return records


class EventSource:
    def __init__(self, rng, window=4, start=0):
        self.rng = rng
        self.window = window
        self.tag = 0
        self.crossing = start

    def take(self):
        tag, crossing = self.tag, self.crossing
        self.tag = (self.tag + 1) % 256
        self.crossing = (self.crossing + self.rng.randint(1, 60)) % 512
        return tag, crossing

    def event(self, size=0, build=None, count=None, window=None, **flags):
        window = window or self.window
        tag, crossing = self.take()
        if build is None:
            records = clustered_hits(self.rng, size, crossing, window)
        else:
            records = build(crossing, window)
        return event_words(tag, crossing, window, records, count, **flags)
