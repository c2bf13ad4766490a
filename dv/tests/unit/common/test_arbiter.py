"""Round-robin and weighted round-robin arbiters against a Python model."""


import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_bench import bench_random, run_bench, start, value


class ArbiterModel:
    """Cyclic search from a pointer; a client keeps the pointer for up to its weight in grants."""

    def __init__(self, count):
        self.count = count
        self.pointer = 0
        self.holder = None
        self.streak = 0

    def grant(self, requests):
        for offset in range(self.count):
            client = (self.pointer + offset) % self.count
            if (requests >> client) & 1:
                return client
        return None

    def accept(self, client, weight):
        streak = self.streak + 1 if self.holder == client else 1
        if streak >= max(weight, 1):
            self.pointer = (client + 1) % self.count
            self.holder = None
            self.streak = 0
        else:
            self.pointer = client
            self.holder = client
            self.streak = streak


async def run_arbiter(dut, weighted):
    count = len(dut.req_i)
    weight_bits = len(dut.weight_i) // count if weighted else 0
    rng = bench_random(41 if weighted else 40)
    model = ArbiterModel(count)
    dut.req_i.value = 0
    dut.ready_i.value = 0
    weights = [1] * count
    if weighted:
        weights = [rng.randrange(1 << weight_bits) for _ in range(count)]
        weights[0] = 0
        dut.weight_i.value = sum(w << (weight_bits * i) for i, w in enumerate(weights))
        dut._log.info("weights %s", weights)
    await start(dut)

    # Random requests and ready against the model
    for cycle in range(5000):
        await FallingEdge(dut.clk_i)
        requests = rng.getrandbits(count) if rng.random() < 0.8 else 0
        if rng.random() < 0.3:
            requests = (1 << count) - 1
        ready = int(rng.random() < 0.7)
        dut.req_i.value = requests
        dut.ready_i.value = ready
        await ReadOnly()
        grant = value(dut.gnt_o)
        want = model.grant(requests)
        assert grant == (0 if want is None else 1 << want), \
            f"cycle {cycle}: requests {requests:#x} grant {grant:#x}, model {want}"
        if want is not None and ready:
            model.accept(want, weights[want])
        if cycle % 1000 == 0:
            dut._log.info("cycle %d: grants match the model", cycle)

    # Every client always requesting: grants per round follow the weights
    totals = [0] * count
    rounds = 40
    per_round = sum(max(w, 1) for w in weights)
    await FallingEdge(dut.clk_i)
    dut.req_i.value = (1 << count) - 1
    dut.ready_i.value = 1
    # Finish the current streak and return the pointer to client 0
    while model.pointer != 0 or model.holder is not None:
        want = model.grant((1 << count) - 1)
        model.accept(want, weights[want])
        await FallingEdge(dut.clk_i)
    for _ in range(rounds * per_round):
        await ReadOnly()
        grant = value(dut.gnt_o)
        assert grant != 0 and grant & (grant - 1) == 0, f"grant {grant:#x} not one-hot"
        client = grant.bit_length() - 1
        totals[client] += 1
        model.accept(client, weights[client])
        await FallingEdge(dut.clk_i)
    expected = [rounds * max(w, 1) for w in weights]
    dut._log.info("grants under full load %s, expected %s", totals, expected)
    assert totals == expected, f"grants {totals}, expected {expected}"


@cocotb.test()
async def plain_arbiter(dut):
    """Round robin: grant order and equal shares."""
    await run_arbiter(dut, weighted=False)


@cocotb.test()
async def weighted_arbiter(dut):
    """Weighted round robin: grant order and shares in proportion to the weights."""
    await run_arbiter(dut, weighted=True)


def test_rr_arbiter():
    run_bench("rr_arbiter_n5", "nsp_rr_arbiter", "test_arbiter", parameters={"Num": 5},
              testcase="plain_arbiter")


def test_wrr_arbiter():
    run_bench("wrr_arbiter_n4", "nsp_wrr_arbiter", "test_arbiter",
              parameters={"Num": 4, "WeightW": 3}, testcase="weighted_arbiter")
