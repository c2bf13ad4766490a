"""Two-port RAM wrapper against a Python dictionary, with the RAM bench."""

import pytest

from common_bench import run_bench

RAM_1R1W_CASES = [
    ("ram_1r1w_w40_d100", 40, 100, "flops"),
    ("ram_1r1w_w50_d200", 50, 200, "macro"),
    ("ram_1r1w_w100_d48", 100, 48, "macro"),
]


@pytest.mark.parametrize("name,width,depth,impl", RAM_1R1W_CASES)
def test_ram_1r1w(name, width, depth, impl, monkeypatch):
    monkeypatch.setenv("NSP_RAM_DEPTH", str(depth))
    monkeypatch.setenv("NSP_RAM_IMPL", impl)
    run_bench(name, "nsp_ram_1r1w", "test_ram", parameters={"Width": width, "Depth": depth},
              public=True, testcase="ram_1r1w")
