"""SECDED RAM wrapper: init, corrections, write-backs against functional writes, scrub."""

import os

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

import secded_model as model
from common_bench import bench_random, run_bench, start, value

READ_LATENCY = 3


class EccRamBench:
    """Drive one cycle at a time, follow every RAM port operation and check every result."""

    def __init__(self, dut, data_width, depth):
        self.dut = dut
        self.data_width = data_width
        self.depth = depth
        self.code_width = data_width + 8
        self.contents = {}
        self.flips = {}
        self.now = 0
        self.due = {}
        self.init_running = False
        self.stats = {"reads": 0, "corrected": 0, "poisoned": 0, "writebacks": 0, "scrubs": 0,
                      "functional_writes": 0}
        self.memory_words = self._memory_handles()

    def _memory_handles(self):
        """Map each address to the storage words holding it, column by column."""
        ram = self.dut.u_ram
        if hasattr(ram, "gen_flops"):
            return lambda address: [(ram.gen_flops.mem_q[address], self.code_width)]
        macro_depth, macro_width = 256, 32

        def words(address):
            row = address // macro_depth
            handles = []
            for column in range((self.code_width + macro_width - 1) // macro_width):
                block = ram.gen_macro.gen_row[row].gen_column[column].gen_256x32.u_macro
                handles.append((block.mem[address % macro_depth], macro_width))
            return handles

        return words

    def stored(self, data):
        return data | (model.check_bits(data) << self.data_width)

    def read_memory(self, address):
        word = 0
        shift = 0
        for handle, width in self.memory_words(address):
            word |= int(handle.value) << shift
            shift += width
        return word & ((1 << self.code_width) - 1)

    def flip(self, address, position):
        """Invert one stored bit of a word in the RAM model."""
        shift = 0
        for handle, width in self.memory_words(address):
            if shift <= position < shift + width:
                handle.value = Immediate(int(handle.value) ^ (1 << (position - shift)))
                break
            shift += width
        self.flips.setdefault(address, set()).symmetric_difference_update({position})

    async def cycle(self, request=None, scrub_address=None, inject=(), init=False):
        """Run one clock cycle. request is (write, address, data) or None."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.now += 1
        for address, position in inject:
            self.flip(address, position)
        dut.init_i.value = int(init)
        dut.req_i.value = int(request is not None)
        if request is not None:
            write, address, data = request
            dut.write_i.value = int(write)
            dut.addr_i.value = address
            dut.wdata_i.value = data
        dut.scrub_req_i.value = int(scrub_address is not None)
        if scrub_address is not None:
            dut.scrub_addr_i.value = scrub_address
        await ReadOnly()
        granted = request is not None and value(dut.gnt_o)
        scrub_granted = value(dut.scrub_gnt_o)
        if scrub_granted:
            assert scrub_address is not None, "scrub grant without a request"
            assert not granted, "scrub granted with a functional request"
        self._follow_port(request if granted else None)
        self._check_outputs()
        return granted, scrub_granted

    def _follow_port(self, request):
        dut = self.dut
        ram = dut.u_ram
        if not value(ram.req_i):
            assert request is None, "functional request granted but the RAM is idle"
            return
        address = value(ram.addr_i)
        if value(ram.write_i):
            word = value(ram.wdata_i)
            if request is not None:
                write, req_address, data = request
                assert write and req_address == address, "RAM port does not carry the request"
                assert word == self.stored(data), "functional write stores a wrong codeword"
                self.contents[address] = data
                self.stats["functional_writes"] += 1
            elif self.init_running:
                assert word == 0, "init writes a non-zero word"
                self.contents[address] = 0
            else:
                # A write-back must carry the word as it stands now; a stale one would not.
                want = self.stored(self.contents.get(address, 0))
                assert word == want, \
                    f"cycle {self.now}: write-back to {address} stores {word:#x}, " \
                    f"expected {want:#x}"
                self.stats["writebacks"] += 1
            self.flips.pop(address, None)
            return
        functional = request is not None
        if functional:
            assert not request[0] and request[1] == address, "RAM port does not carry the read"
        flips = len(self.flips.get(address, ()))
        assert flips <= 2
        entry = (functional, address, self.contents.get(address), flips)
        self.due[self.now + READ_LATENCY] = entry
        if not functional:
            self.stats["scrubs"] += 1

    def _check_outputs(self):
        dut = self.dut
        entry = self.due.pop(self.now, None)
        rvalid = value(dut.rvalid_o)
        error_valid = value(dut.error_valid_o)
        if entry is None:
            assert not rvalid and not error_valid, f"cycle {self.now}: unexpected output"
            return
        functional, address, data, flips = entry
        assert rvalid == int(functional), \
            f"cycle {self.now}: rvalid {rvalid}, expected {functional}"
        if functional:
            self.stats["reads"] += 1
            poison = value(dut.rpoison_o)
            assert poison == int(flips == 2), \
                f"address {address}: poison {poison} with {flips} flips"
            if flips < 2 and data is not None:
                got = value(dut.rdata_o)
                assert got == data, f"address {address}: read {got:#x}, expected {data:#x}"
        assert error_valid == int(flips > 0), \
            f"cycle {self.now}: error_valid {error_valid} for {flips} flips at {address}"
        if flips:
            assert value(dut.error_addr_o) == address, "error reported at a wrong address"
            assert value(dut.error_uncorrectable_o) == int(flips == 2), "wrong error class"
            self.stats["corrected" if flips == 1 else "poisoned"] += 1

    async def run_init(self):
        """Pulse init and check the walk, the grant and the done flag."""
        dut = self.dut
        self.init_running = True
        await self.cycle(init=True)
        walk = 0
        while True:
            await self.cycle()
            if value(dut.init_done_o):
                break
            assert not value(dut.gnt_o), "grant during init"
            walk += 1
            assert walk <= self.depth + 2, "init does not finish"
        self.init_running = False
        assert walk == self.depth, f"init took {walk} cycles for {self.depth} words"
        assert all(self.read_memory(a) == 0 for a in range(self.depth)), "init left a non-zero word"
        self.flips.clear()
        dut._log.info("init wrote %d words", self.depth)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()


async def setup(dut):
    data_width = len(dut.wdata_i)
    depth = int(os.environ["NSP_ECC_DEPTH"])
    for name in ("init_i", "req_i", "write_i", "scrub_req_i"):
        getattr(dut, name).value = Immediate(0)
    await start(dut)
    bench = EccRamBench(dut, data_width, depth)
    await bench.idle(2)
    await bench.run_init()
    return bench


@cocotb.test()
async def ecc_writeback_order(dut):
    """Correction, functional write and write-back in every order, from reads and from scrubs."""
    bench = await setup(dut)
    rng = bench_random(61)
    target = 5
    other = 9
    for source in ("read", "scrub"):
        for filler in ("busy", "idle"):
            writebacks = bench.stats["writebacks"]
            for gap in range(0, 8):
                # Write the word, flip one bit, then correct it by a read or a scrub
                await bench.cycle(request=(True, target, rng.getrandbits(bench.data_width)))
                await bench.idle(2)
                await bench.cycle(inject=[(target, rng.randrange(bench.code_width))])
                if source == "read":
                    await bench.cycle(request=(False, target, 0))
                else:
                    granted = await bench.cycle(scrub_address=target)
                    assert granted[1], "scrub not granted on an idle port"
                # Hold the write-back with other reads, or leave the port free for it
                for _ in range(gap):
                    await bench.cycle(request=(False, other, 0) if filler == "busy" else None)
                new_data = rng.getrandbits(bench.data_width)
                await bench.cycle(request=(True, target, new_data))
                await bench.cycle(request=(False, other, 0))
                await bench.idle(6)
                # The word holds the functional data and reads clean
                assert bench.read_memory(target) == bench.stored(new_data), \
                    f"{source}, {filler} gap {gap}: memory holds {bench.read_memory(target):#x}"
                await bench.cycle(request=(False, target, 0))
                await bench.idle(4)
            done = bench.stats["writebacks"] - writebacks
            dut._log.info("%s correction, %s port, write after 0..7 cycles: %d write-backs landed "
                          "before the write, the rest were cancelled", source, filler, done)
            if filler == "busy":
                assert done == 0, "a write-back passed a functional request"
            else:
                assert 0 < done < 8, "idle gaps should let only the later write-backs land first"

    # Write-back first, then the functional write
    await bench.cycle(inject=[(target, 3)])
    await bench.cycle(request=(False, target, 0))
    before = bench.stats["writebacks"]
    await bench.idle(6)
    assert bench.stats["writebacks"] == before + 1, "no write-back on an idle port"
    assert bench.read_memory(target) == bench.stored(bench.contents[target]), "write-back wrong"
    await bench.cycle(request=(True, target, 0x1234))
    await bench.idle(4)
    assert bench.read_memory(target) == bench.stored(0x1234)

    # Functional write first, then the read: no error and no write-back
    await bench.cycle(inject=[(target, 7)])
    await bench.cycle(request=(True, target, 0x55))
    before = bench.stats["writebacks"]
    await bench.cycle(request=(False, target, 0))
    await bench.idle(6)
    assert bench.stats["writebacks"] == before, "write-back after a clean read"
    dut._log.info("directed orders done: %s", bench.stats)


@cocotb.test()
async def ecc_random(dut):
    """Random functional traffic, scrubs and injected single and double flips."""
    bench = await setup(dut)
    rng = bench_random(62)
    hot = [rng.randrange(bench.depth) for _ in range(6)]
    scrub_pointer = 0
    for step in range(12000):
        inject = []
        if rng.random() < 0.08:
            address = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(bench.depth)
            if len(bench.flips.get(address, ())) < 2:
                taken = bench.flips.get(address, set())
                position = rng.choice([p for p in range(bench.code_width) if p not in taken])
                inject.append((address, position))
        request = None
        load = 0.9 if (step // 1000) % 2 else 0.4
        if rng.random() < load:
            address = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(bench.depth)
            write = rng.random() < 0.35
            request = (write, address, rng.getrandbits(bench.data_width))
        scrub = scrub_pointer if rng.random() < 0.6 else None
        _, scrub_granted = await bench.cycle(request=request, scrub_address=scrub, inject=inject)
        if scrub_granted:
            scrub_pointer = (scrub_pointer + 1) % bench.depth
        if step % 3000 == 0:
            dut._log.info("step %d: %s", step, bench.stats)
    await bench.idle(10)
    for key in ("reads", "corrected", "poisoned", "writebacks", "scrubs"):
        assert bench.stats[key] > 20, f"too few {key}: {bench.stats}"
    dut._log.info("random traffic done: %s", bench.stats)

    # Scrub the whole memory: every single flip left is corrected and written back
    for address in range(bench.depth):
        while True:
            _, scrub_granted = await bench.cycle(scrub_address=address)
            if scrub_granted:
                break
    await bench.idle(10)
    left = {a: f for a, f in bench.flips.items() if len(f) == 1}
    assert not left, f"single flips left after a full scrub: {left}"
    dut._log.info("full scrub pass cleared every single flip")

    # A second init clears poisoned words too
    await bench.run_init()
    for address in range(bench.depth):
        await bench.cycle(request=(False, address, 0))
    await bench.idle(4)
    assert bench.stats["poisoned"] > 0


ECC_CASES = [
    ("ecc_ram_w32_d64", 32, 64),
    ("ecc_ram_w64_d256", 64, 256),
]


@pytest.mark.parametrize("name,data_width,depth", ECC_CASES)
def test_ecc_ram(name, data_width, depth, monkeypatch):
    monkeypatch.setenv("NSP_ECC_DEPTH", str(depth))
    run_bench(name, "nsp_ecc_ram", "test_ecc_ram", parameters={"DataW": data_width, "Depth": depth},
              public=True)
