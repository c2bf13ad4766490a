"""FIFO stored in nsp_ram_1r1w against a Python queue, with the FIFO bench."""

import pytest

from common_bench import run_bench

FIFO_RAM_CASES = [
    ("fifo_w64_d100", 64, 100),
    ("fifo_w72_d128", 72, 128),
]


@pytest.mark.parametrize("name,width,depth", FIFO_RAM_CASES)
def test_fifo_sync_ram(name, width, depth, monkeypatch):
    monkeypatch.setenv("NSP_FIFO_DEPTH", str(depth))
    run_bench(name, "nsp_fifo_sync", "test_fifo", parameters={"Width": width, "Depth": depth},
              public=True)
