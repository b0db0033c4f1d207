import argparse
import json
import re
import sys
from pathlib import Path

import numpy as np

import cn_desc
import cn_mapper
import cn_model

CASE_DIR = Path(__file__).resolve().parent.parent / "tests" / "cases"
OUTPUT_FILL = 0xEE                # marks output bytes the layer has not written
RING_BYTES = 0x1000


# TENSORS

def choose_scale(acc, rng, target=40.0):
    """Per-channel multiplier and shift that spread the outputs over the int8 range."""
    sigma = np.maximum(acc.reshape(-1, acc.shape[-1]).std(axis=0), 1.0)
    scale = target / sigma
    shift = np.clip(np.floor(np.log2(32768.0 / scale)), 0, 47).astype(np.int64)
    multiplier = np.clip(np.round(scale * 2.0 ** shift), 1, 65535).astype(np.int64)
    bias = rng.integers(-sigma // 2, sigma // 2 + 1).astype(np.int64)
    return bias, multiplier, shift


def quant_fields(layer):
    quant = layer.get("quant", {})
    zero_point = quant.get("zero_point", 0)
    clamp = quant.get("clamp", [zero_point if quant.get("relu") else -128, 127])
    return quant.get("pad_value", 0), zero_point, clamp


def make_tensors(layer, rng, x=None):
    if layer.get("format", "int8") != "int8" or "pool" in layer:
        return cn_model.make_format_tensors(layer, rng, choose_scale, x)
    pad_value, zero_point, clamp = quant_fields(layer)
    shape = layer["shape"]
    t = {"pad_value": pad_value, "zero_point": zero_point, "clamp": clamp}
    if layer["kind"] == "conv":
        if x is None:
            x = rng.integers(-128, 128, (1, shape["H"], shape["W"], shape["C"]), dtype=np.int8)
        x = x.reshape(1, shape["H"], shape["W"], shape["C"])
        w = rng.integers(-128, 128, (shape["M"], shape["C"], shape["R"], shape["S"]), dtype=np.int8)
        stride = (shape.get("stride", 1),) * 2
        dilation = (shape.get("dilation", 1),) * 2
        acc = cn_model.conv2d_acc(x, w, stride, dilation, tuple(shape["pads"]), 1, pad_value)
    elif layer["kind"] == "depthwise":
        if x is None:
            x = rng.integers(-128, 128, (1, shape["H"], shape["W"], shape["C"]), dtype=np.int8)
        x = x.reshape(1, shape["H"], shape["W"], shape["C"])
        w = rng.integers(-128, 128, (shape["C"], 1, shape["R"], shape["S"]), dtype=np.int8)
        acc = cn_model.depthwise_acc(x, w, pads=tuple(shape["pads"]), pad_value=pad_value)
    else:
        if x is None:
            x = rng.integers(-128, 128, (shape["B"], shape["K"]), dtype=np.int8)
        x = x.reshape(shape["B"], shape["K"])
        w = rng.integers(-128, 128, (shape["N"], shape["K"]), dtype=np.int8)
        acc = cn_model.matmul_acc(x, w)
    bias, multiplier, shift = choose_scale(acc, rng)
    y = cn_model.requantize(acc, bias, multiplier, shift, zero_point, clamp[0], clamp[1])
    t.update(x=x, w=w, bias=bias, multiplier=multiplier, shift=shift, acc=acc, y=y)
    return t


# DRAM IMAGES

class Image:
    def __init__(self):
        self.blocks = {}

    def write(self, address, data):
        for k, byte in enumerate(data):
            a = address + k
            self.blocks.setdefault(a & ~31, bytearray(32))[a & 31] = byte

    def copy(self):
        other = Image()
        other.blocks = {a: bytearray(b) for a, b in self.blocks.items()}
        return other

    def write_hex(self, path, title):
        with open(path, "w") as f:
            f.write(f"# {title}\n")
            for a in sorted(self.blocks):
                f.write(f"{a:010x} {int.from_bytes(self.blocks[a], 'little'):064x}\n")


def write_expect(path, image, mask_bytes, title):
    masks = {}
    for a in mask_bytes:
        masks[a & ~31] = masks.get(a & ~31, 0) | 1 << (a & 31)
    with open(path, "w") as f:
        f.write(f"# {title}\n")
        for a in sorted(masks):
            data = int.from_bytes(image.blocks.get(a, bytes(32)), "little")
            f.write(f"{a:010x} {data:064x} {masks[a]:08x}\n")


# CASES

def corrupt(words, change):
    word = change["word"]
    words[word] = (words[word] & ~change.get("clear_bits", 0)) | change.get("set_bits", 0)
    return words


def build_case(path, out_root):
    spec = json.loads(path.read_text())
    name = path.stem
    rng = np.random.default_rng(spec.get("seed", 1))
    base = int(spec.get("base", "0x100000"), 16)
    dram = cn_mapper.DramAllocator(base + 4 * RING_BYTES)
    image = Image()
    layers = {}
    values = {f"ring{r}": f"{base + r * RING_BYTES:x}" for r in range(4)}
    reports = []

    for layer_name, layer in spec["layers"].items():
        source = layer.get("input_from")
        x = layers[source]["tensors"]["y"] if source else None
        tensors = make_tensors(layer, rng, x)
        if source:
            tensors["x_addr"] = layers[source]["mapping"].regions["output"][0]
        if layer.get("output_to"):
            tensors["y_addr"] = layers[layer["output_to"]]["mapping"].regions["output"][0]
        mapping = cn_mapper.map_layer(layer_name, layer, tensors, dram)
        desc_addr = dram.take(cn_desc.DESC_WORDS * 4, 512)
        words = mapping.descriptor.pack()
        for change in layer.get("corrupt", []):
            words = corrupt(words, change)
        image.write(desc_addr, cn_desc.words_to_bytes(words))
        for address, data in mapping.images:
            image.write(address, data)
        out_addr, out_len = mapping.regions["output"]
        image.write(out_addr, bytes([OUTPUT_FILL]) * out_len)
        layers[layer_name] = {"mapping": mapping, "tensors": tensors, "desc": desc_addr, "spec": layer}
        values[f"{layer_name}.desc"] = f"{desc_addr:x}"
        for region, (address, length) in mapping.regions.items():
            values[f"{layer_name}.{region}"] = f"{address:x} {length:x}"
        values[f"{layer_name}.macs"] = str(mapping.macs)
        values[f"{layer_name}.read_bytes"] = str(mapping.read_bytes)
        reports.append(mapping.report() + (", descriptor corrupted after mapping" if layer.get("corrupt") else ""))

    expected = image.copy()
    checked = set()
    for layer_name in spec.get("completes", []):
        out_addr, out_len = layers[layer_name]["mapping"].regions["output"]
        expected.write(out_addr, layers[layer_name]["tensors"]["y"].tobytes())
        checked.update(range(out_addr, out_addr + out_len))
    for layer_name in spec.get("unchanged", []):
        out_addr, out_len = layers[layer_name]["mapping"].regions["output"]
        checked.update(range(out_addr, out_addr + out_len))

    script = []
    for line in spec["script"]:
        script.append(re.sub(r"\{([\w.]+)\}", lambda m: values[m.group(1)], line))

    case_dir = out_root / name
    case_dir.mkdir(parents=True, exist_ok=True)
    title = f"generated by dv/model/gen_cases.py from dv/tests/cases/{path.name}"
    image.write_hex(case_dir / "dram.hex", title)
    write_expect(case_dir / "expect.hex", expected, checked, title)
    (case_dir / "script.txt").write_text(f"# {title}\n" + "\n".join(script) + "\n")
    np.savez(case_dir / "tensors.npz", **{f"{n}.{k}": np.asarray(v) for n, e in layers.items()
                                           for k, v in e["tensors"].items()},
             **{f"{n}.layer": np.asarray(json.dumps(e["spec"])) for n, e in layers.items()})
    return name, reports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    paths = sorted(CASE_DIR.glob("*.json"))
    if args.cases:
        paths = [p for p in paths if p.stem in args.cases]
    if not paths:
        print("no cases found")
        print("0 passed, 0 failed")
        return 1
    failed = 0
    for path in paths:
        try:
            name, reports = build_case(path, args.out)
        except cn_mapper.MappingError as error:
            print(f"{path.stem}: mapping refused: {error}")
            failed += 1
            continue
        for report in reports:
            print(f"{name}: {report}")
    print(f"{len(paths) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
