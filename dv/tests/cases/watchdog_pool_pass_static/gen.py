import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

CASE_DIR = Path(__file__).resolve().parent
REPO_DIR = CASE_DIR.parents[3]
sys.path.insert(0, str(REPO_DIR / "dv" / "model"))

import cn_desc  # noqa: E402
import cn_hw  # noqa: E402
import cn_mapper  # noqa: E402
import gen_cases  # noqa: E402
import pool_reference  # noqa: E402

BASE = 0x100000
RING = 2
WATCHDOG = 2000
ROW_BYTES = 16
OPERAND_ROW = 4                   # iact and weight word of the one step
PARAM_ROW = 8
BLOCK_ROW = 40
OUT_BASE = 2 * BLOCK_ROW          # 8-byte units
GROUPS = 8
WIDTH = HEIGHT = 16
WINDOW = 3
POOLED = WIDTH - WINDOW + 1
LANES = 8
BLOCK_BYTES = WIDTH * HEIGHT * GROUPS * LANES
POOLED_BYTES = POOLED * POOLED * GROUPS * LANES
POOL_ROW = BLOCK_ROW + BLOCK_BYTES // ROW_BYTES
ZERO_POINT = -3


def static_load(dram_base, glb_row, length):
    s = cn_desc.Stream()
    s.enable = s.static = True
    s.elem_bytes = ROW_BYTES
    s.count1 = length // ROW_BYTES
    s.stride1 = ROW_BYTES
    s.dram_base = dram_base
    s.glb_base = glb_row
    return s


def descriptor(weight_addr, param_addr, block_addr, out_addr):
    d = cn_desc.Descriptor()
    d.pe_mask = 0x0001
    d.node_mask = 0x01
    d.pooling = True
    d.routes[cn_desc.PLANE_WEIGHT0][0] = 0
    d.routes[cn_desc.PLANE_IACT0][0] = 0

    # PROLOGUE LOADS
    d.loads = [static_load(weight_addr, OPERAND_ROW, ROW_BYTES),
               static_load(block_addr, BLOCK_ROW, BLOCK_BYTES),
               static_load(param_addr, PARAM_ROW, 8 * LANES)]

    # STORE OF THE POOLED UNITS
    d.store = cn_desc.Stream(enable=True, elem_bytes=ROW_BYTES, count1=POOLED_BYTES // ROW_BYTES,
                             stride1=ROW_BYTES, dram_base=out_addr, glb_base=POOL_ROW)

    # ONE STEP ON PE 0
    # Every level runs once and none reduces, so the step both initializes and drains its entry.
    for plane in (cn_desc.PLANE_WEIGHT0, cn_desc.PLANE_IACT0):
        d.sources[plane] = cn_desc.Source(enable=True, base=OPERAND_ROW)

    # POST-PROCESSOR AND POOLING
    d.ppu = cn_desc.Ppu(enable=True, out_base=OUT_BASE, zero_point=ZERO_POINT, param_base=PARAM_ROW,
                        param_channels=LANES)
    d.pool = cn_desc.Pool(window=WINDOW, stride=1, groups=GROUPS, in_width=WIDTH, in_height=HEIGHT,
                          out_width=POOLED, out_height=POOLED)
    return d


def drained_unit(operands, params):
    """The post-processor output of the one drained word. round() of a Fraction takes ties to even."""
    x = operands.view(np.int8).astype(np.int64)
    unit = []
    for lane in range(LANES):
        bias, multiplier, shift = params[lane]
        s = (int(x[0]) * int(x[lane]) + bias + 2**31) % 2**32 - 2**31
        q = round(Fraction(s * multiplier, 1 << shift))
        unit.append(min(max(q + ZERO_POINT, -128), 127))
    return np.array(unit, dtype=np.int64)


def pooled_bytes(block):
    """block[y][x][g][lane] as int8 values, pooled group by group."""
    out = np.zeros((POOLED, POOLED, GROUPS, LANES), dtype=np.int64)
    for g in range(GROUPS):
        pooled = pool_reference.pool(block[:, :, g, :].tolist(), (HEIGHT, WIDTH), WINDOW, 1, (0, 0),
                                     (POOLED, POOLED), False, False, ZERO_POINT, "int8")
        out[:, :, g, :] = np.array(pooled)
    return out.astype(np.int8).tobytes()


def build():
    rng = np.random.default_rng(7207)
    dram = cn_mapper.DramAllocator(BASE + 4 * gen_cases.RING_BYTES)
    weight_addr = dram.take(ROW_BYTES, 256)
    param_addr = dram.take(8 * LANES, 256)
    block_addr = dram.take(BLOCK_BYTES)
    out_addr = dram.take(POOLED_BYTES)
    desc_addr = dram.take(cn_desc.DESC_WORDS * 4, 512)

    # TENSORS
    operands = rng.integers(-128, 128, ROW_BYTES, dtype=np.int64).astype(np.int8)
    block = rng.integers(-128, 128, (HEIGHT, WIDTH, GROUPS, LANES), dtype=np.int64)
    params = [(int(rng.integers(-4096, 4097)), int(rng.integers(16384, 32768)), 22) for _ in range(LANES)]
    records = b"".join(bias.to_bytes(4, "little", signed=True) + multiplier.to_bytes(2, "little")
                       + bytes([shift, 0]) for bias, multiplier, shift in params)

    d = descriptor(weight_addr, param_addr, block_addr, out_addr)
    words = d.pack()
    image = gen_cases.Image()
    image.write(desc_addr, cn_desc.words_to_bytes(words))
    image.write(weight_addr, operands.tobytes())
    image.write(param_addr, records)
    image.write(block_addr, block.astype(np.int8).tobytes())
    image.write(out_addr, bytes([gen_cases.OUTPUT_FILL]) * POOLED_BYTES)

    # EXPECTED POOLED UNITS
    # The drained word lands on group 0 of pixel (0, 0) before the pass reads the block.
    computed = block.copy()
    computed[0, 0, 0, :] = drained_unit(operands, params)
    wanted = pooled_bytes(computed)
    if wanted == pooled_bytes(block):
        raise SystemExit("the drained unit changes no pooled byte, so the case would not see it")
    expected = image.copy()
    expected.write(out_addr, wanted)

    # the transaction-level model must store the same bytes
    model = cn_hw.Dram()
    for address, data in image.blocks.items():
        model.write(address, bytes(data))
    decoded = cn_desc.unpack(words)
    if cn_hw.check_descriptor(decoded):
        raise SystemExit(f"the descriptor fails at decode with code {cn_hw.check_descriptor(decoded)}")
    cn_hw.run_descriptor(words, model)
    if model.read(out_addr, POOLED_BYTES) != wanted:
        raise SystemExit("the transaction-level model stores other pooled bytes than pool_reference.py")

    title = "generated by dv/tests/cases/watchdog_pool_pass_static/gen.py"
    image.write_hex(CASE_DIR / "dram.hex", title)
    gen_cases.write_expect(CASE_DIR / "expect.hex", expected, set(range(out_addr, out_addr + POOLED_BYTES)), title)
    readable = [(BASE, 4 * gen_cases.RING_BYTES), (desc_addr, cn_desc.DESC_WORDS * 4), (weight_addr, ROW_BYTES),
                (param_addr, 8 * LANES), (block_addr, BLOCK_BYTES)]
    with open(CASE_DIR / "writable.txt", "w") as f:
        f.write(f"# {title}\n{out_addr:010x} {POOLED_BYTES:x}\n")
    with open(CASE_DIR / "readable.txt", "w") as f:
        f.write(f"# {title}\n")
        for address, length in sorted(readable):
            f.write(f"{address:010x} {length:x}\n")

    script = [
        f"# {title}",
        "# The pooling pass writes a pooled unit every few cycles for about 16,000 cycles after the only drained",
        f"# word, and that is progress, so the tile must not fault under a WATCHDOG of {WATCHDOG:,} cycles.",
        "reg_write 008 1",
        f"reg_write 028 {WATCHDOG:X}",
        f"ring {RING} {BASE + RING * gen_cases.RING_BYTES:x} 4",
        f"entry {RING} layer {desc_addr:x} 0 1",
        f"doorbell {RING} start",
        f"wait_ring {RING} 400000",
        "mark end",
        "report_cycles start end",
        f"reg_expect 02C {WATCHDOG:X} FFFFFFFF",
        "reg_expect 040 0 80000000",
        f"expect_ring_state {RING} 0",
        "reg_expect 088 1 FFFFFFFF",
        "reg_expect 08C 1 FFFFFFFF",
        "check_dram",
    ]
    (CASE_DIR / "script.txt").write_text("\n".join(script) + "\n")


if __name__ == "__main__":
    build()
