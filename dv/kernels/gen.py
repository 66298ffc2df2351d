#!/usr/bin/env python3
import argparse
import importlib
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

CASES = HERE.parent / "tests" / "cases"

# kernel name and the seed of its input data
KERNELS = {
    "k_fir": 11,
    "k_lms": 12,
    "k_sad": 13,
    "k_acs": 14,
    "k_iir": 15,
    "k_fft": 16,
}


def main():
    parser = argparse.ArgumentParser(description="write the kernel test cases")
    parser.add_argument("kernels", nargs="*", help="kernels to write (all when none is given)")
    parser.add_argument("-o", "--out", default=str(CASES), help="folder of the cases")
    args = parser.parse_args()

    names = args.kernels or list(KERNELS)
    unknown = [name for name in names if name not in KERNELS]
    if unknown:
        parser.error(f"unknown kernel {', '.join(unknown)}")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name in names:
        module = importlib.import_module(name)
        path = out / f"{name}.eas"
        path.write_text(module.generate(KERNELS[name]))
        print(f"wrote {path}")


if __name__ == "__main__":
    main()
