"""Row stream scoreboard"""


class RowScoreboard:
    """Compares each work item on the far-to-boxcar stream with the next item the
    reference model expects, in the global work order."""

    HEADER_FIELDS = ("beam", "grain", "level", "epoch", "state", "prime_start", "flush")

    def __init__(self, expected_items, log=None, limit=20):
        self.expected = iter(expected_items)
        self.log = log
        self.limit = limit
        self.compared = 0
        self.mismatches = []

    def __call__(self, item):
        self.compare(item)

    def compare(self, item):
        try:
            expected = next(self.expected)
        except StopIteration:
            self._mismatch(f"unexpected item {item['header']} at cycle {item['cycle']}")
            return
        header = item["header"]
        for name in self.HEADER_FIELDS:
            if name in expected["header"] and header[name] != expected["header"][name]:
                self._mismatch(f"item at cycle {item['cycle']}: header {name} {header[name]}, "
                               f"expected {expected['header'][name]}")
        rows = {(row["subband"], row["row"]): row for row in item["rows"]}
        expected_rows = {(row["subband"], row["row"]): row for row in expected["rows"]}
        if rows.keys() != expected_rows.keys():
            missing = sorted(expected_rows.keys() - rows.keys())[:4]
            extra = sorted(rows.keys() - expected_rows.keys())[:4]
            self._mismatch(f"item {header}: rows missing {missing}, unexpected {extra}")
        for key in rows.keys() & expected_rows.keys():
            got, want = rows[key], expected_rows[key]
            wanted = [int(value) & 0xFFFF for value in want["sample"]]
            if list(got["sample"]) != wanted or got["count"] != want["count"]:
                self._mismatch(f"beam {header['beam']} grain {header['grain']} level "
                               f"{header['level']} row {key}: samples {got['sample']} count "
                               f"{got['count']}, expected {wanted} count {want['count']}")
        self.compared += 1
        if self.log is not None and self.compared % 64 == 0:
            self.log.info("row scoreboard compared %d items", self.compared)

    def _mismatch(self, text):
        self.mismatches.append(text)
        if self.log is not None and len(self.mismatches) <= self.limit:
            self.log.error(text)

    def check(self):
        remaining = sum(1 for _ in self.expected)
        assert not self.mismatches, f"{len(self.mismatches)} row mismatches, first: {self.mismatches[0]}"
        return remaining
