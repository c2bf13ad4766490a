"""Sequential model of friends-of-friends clustering"""

SLOTS = 16
LEVELS = 3
HIT_COUNT_MAX = (1 << 16) - 1


def hit_point(grain, level, row, sample, width):
    """Sweep, time and width code of a hit in input-sample units."""
    return (row << level, 8 * grain + ((sample + 1) << level) - 1, width + level)


def better(a, b):
    """True when peak a ranks above peak b: higher S/N, smaller width, smaller sweep, earlier time."""
    return (a["snr"], -a["width"], -a["sweep"], -a["time"]) > \
        (b["snr"], -b["width"], -b["sweep"], -b["time"])


class ClusterModel:
    """Takes items in work order and lists the candidates and triggers they cause."""

    def __init__(self):
        self.tables = {}
        self.reach = {}
        self.order = 0
        self.beams = None
        self.candidates = []
        self.triggers = []
        self.retired = 0

    def _table(self, beam):
        return self.tables.setdefault(beam, [None] * SLOTS)

    def _candidate(self, beam, cluster, epoch, forced=False, flushed=False):
        peak = cluster["peak"]
        return {
            "beam": beam, "level": peak["level"], "epoch": epoch,
            "sweep": peak["sweep"], "sample_time": peak["time"],
            "width": peak["width"] - peak["level"], "snr": peak["snr"],
            "sweep_low": cluster["low"][0], "sweep_high": cluster["high"][0],
            "time_low": cluster["low"][1], "time_high": cluster["high"][1],
            "hits": cluster["hits"], "forced": int(forced), "flushed": int(flushed),
        }

    def _close_all(self, beam, epoch):
        table = self._table(beam)
        for slot in range(SLOTS):
            if table[slot] is not None:
                self.candidates.append(self._candidate(beam, table[slot], epoch, flushed=True))
                table[slot] = None

    def item(self, header, hits, config):
        """Run one item: header fields, a list of (row, sample, width, snr), the epoch's config."""
        beam, level, grain, epoch = header["beam"], header["level"], header["grain"], header["epoch"]
        beams = 1 << config["beams_log2"]
        if self.beams is not None and beams < self.beams:
            for dropped in range(beams, self.beams):
                self._close_all(dropped, epoch)
        self.beams = beams
        if header["flush"]:
            self._close_all(beam, epoch)
        for row, sample, width, snr in hits:
            self._hit(beam, epoch, config, hit_point(grain, level, row, sample, width), snr, level)
        self._end(beam, level, grain, epoch, config)
        self.retired += 1

    def _hit(self, beam, epoch, config, point, snr, level):
        table = self._table(beam)
        links = (config["link_sweep"], config["link_time"], config["link_width"])
        matches = [slot for slot in range(SLOTS) if table[slot] is not None and all(
            table[slot]["low"][d] - links[d] <= point[d] <= table[slot]["high"][d] + links[d]
            for d in range(3))]
        peak = {"sweep": point[0], "time": point[1], "width": point[2], "snr": snr, "level": level}
        if not matches:
            if all(cluster is not None for cluster in table):
                oldest = min(range(SLOTS), key=lambda slot: table[slot]["order"])
                self.candidates.append(self._candidate(beam, table[oldest], epoch, forced=True))
                table[oldest] = None
            slot = table.index(None)
            cluster = {"low": list(point), "high": list(point), "peak": peak, "hits": 1,
                       "triggered": False, "order": self.order}
            self.order += 1
            table[slot] = cluster
        else:
            slot = matches[0]
            cluster = table[slot]
            for other in matches[1:]:
                part = table[other]
                cluster["low"] = [min(a, b) for a, b in zip(cluster["low"], part["low"])]
                cluster["high"] = [max(a, b) for a, b in zip(cluster["high"], part["high"])]
                if better(part["peak"], cluster["peak"]):
                    cluster["peak"] = part["peak"]
                cluster["hits"] = min(cluster["hits"] + part["hits"], HIT_COUNT_MAX)
                cluster["triggered"] = cluster["triggered"] or part["triggered"]
                cluster["order"] = min(cluster["order"], part["order"])
                table[other] = None
            cluster["low"] = [min(a, b) for a, b in zip(cluster["low"], point)]
            cluster["high"] = [max(a, b) for a, b in zip(cluster["high"], point)]
            if better(peak, cluster["peak"]):
                cluster["peak"] = peak
            cluster["hits"] = min(cluster["hits"] + 1, HIT_COUNT_MAX)
        if not cluster["triggered"] and cluster["peak"]["snr"] >= config["trigger_threshold"]:
            cluster["triggered"] = True
            self.triggers.append(self._candidate(beam, cluster, epoch))

    def _end(self, beam, level, grain, epoch, config):
        reach = self.reach.setdefault(beam, [None] * LEVELS)
        reach[level] = grain
        reached = min(8 * g + 7 for g in reach if g is not None)
        table = self._table(beam)
        for slot in range(SLOTS):
            cluster = table[slot]
            if cluster is not None and cluster["high"][1] + config["link_time"] < reached:
                self.candidates.append(self._candidate(beam, cluster, epoch))
                table[slot] = None

    def lose(self, beam, slot):
        """Drop a slot whose stored words were found uncorrectable; slots 0 to 2 also hold reach."""
        self._table(beam)[slot] = None
        if slot < LEVELS:
            self.reach.setdefault(beam, [None] * LEVELS)[slot] = None
