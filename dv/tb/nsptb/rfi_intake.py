"""nsp_rfi intake pace"""

GRAIN_SAMPLES = 8

# Cycles of nsp_rfi's collector: a grain's state and mask reads until its feed starts, the feed of
# one channel a cycle, the lane pipeline until the first channel leaves it, and the lanes, the
# grain's eight writes and the state store until its bank is free again after the feed. The
# finished span is handed on two cycles after the last store.
RFI_READ = 6
RFI_FEED = 32
RFI_FORWARD = 34
RFI_TAIL = 43
RFI_SPAN_END = 2

# Lane feed of the collector's two banks, one grain after the other
RFI_GRAIN = (RFI_READ + RFI_FEED + RFI_TAIL) / 2


class RfiIntake:
    """Ready of nsp_rfi's collector for its input beats, with its span buffers always free.

    Two input slots each take one grain of a channel group. A grain's feed starts once its bank
    has read the states, after the previous feed, and, for a grain of the same group as the one
    before it (spans of 16 and 32 samples), once that grain's first channel has left the lanes.
    A slot is free again when its feed ends, and its bank only once the lanes, the writes and the
    state store are done, so the collector takes a grain every RFI_GRAIN cycles at every span.
    """

    def __init__(self):
        self.expect_header = True
        self.span_free = 0
        self.slot_free = [0, 0]
        self.bank_free = [0, 0]
        self.fill = 0
        self.samples = 0
        self.feed_start = -RFI_FEED
        self.group = None

    def ready(self, cycle):
        if self.expect_header:
            return cycle >= self.span_free
        return cycle >= self.slot_free[self.fill]

    def take(self, cycle, beat):
        """Take one beat with is_header, last and group fields in the given cycle."""
        if beat["is_header"]:
            self.group = None
            if beat["last"]:
                self.span_free = cycle + RFI_SPAN_END
            else:
                self.expect_header = False
            return
        self.samples += 1
        if self.samples < GRAIN_SAMPLES:
            return
        self.samples = 0

        # Start the feed after the state read, the previous feed and a forwarded state
        slot = self.fill
        start = max(cycle + 1, self.bank_free[slot]) + RFI_READ
        start = max(start, self.feed_start + RFI_FEED + 1)
        if beat["group"] == self.group:
            start = max(start, self.feed_start + RFI_FORWARD)
        self.group = beat["group"]
        self.feed_start = start

        # Free the slot after the feed and the bank after the store
        self.slot_free[slot] = start + RFI_FEED + 1
        self.bank_free[slot] = start + RFI_FEED + RFI_TAIL
        self.fill ^= 1
        if beat["last"]:
            self.expect_header = True
            self.span_free = self.bank_free[slot] + RFI_SPAN_END
