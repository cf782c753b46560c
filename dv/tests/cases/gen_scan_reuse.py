#!/usr/bin/env python3
"""Write the scan-and-reuse trace: per set, a cyclic scan of 24 lines with a
hot line of four reused between every two scan accesses. Addresses are for the
full build (2,048 sets of 64-byte lines)."""

import sys

SET_BITS = 11
SETS = [1 + 32 * k for k in range(16)]
SCAN_LINES = 24
HOT_LINES = 4
PASSES = 12
SCAN_PC = 0x1234
HOT_PC = 0x5678


def addr(tag, set_index):
    return (tag << (SET_BITS + 6)) | (set_index << 6)


def main(path):
    with open(path, "w") as out:
        step = 0
        for _ in range(PASSES):
            for position in range(SCAN_LINES):
                for set_index in SETS:
                    out.write(f"R {addr(100 + position, set_index):012x} {SCAN_PC:04x}\n")
                    hot = step % HOT_LINES
                    out.write(f"R {addr(hot, set_index):012x} {HOT_PC:04x}\n")
                step += 1


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "scan_reuse.trace")
