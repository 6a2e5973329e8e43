#!/usr/bin/env python3
# ============================================================================
# reset_compare.py : Netlist outputs after reset against the RTL's
# ============================================================================
"""usage: reset_compare.py PORTS GATE_TRACE RTL_TRACE...

An output bit is defined by reset in a cycle when every RTL trace, each from
a different initial state, holds the same value there. Each such bit must be
known and equal in the netlist trace. A one-bit output must be defined by
reset in every cycle.
"""

import sys


def read_ports(path):
    outputs = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if len(words) != 3 or words[0] not in ("input", "output") or not words[2].isdigit():
                sys.exit(f"unparsed port line in {path}: {line.rstrip()}")
            if words[0] == "output":
                outputs.append((words[1], int(words[2])))
    if not outputs:
        sys.exit(f"no output in {path}")
    return outputs


def read_trace(path, width):
    rows = []
    ended = False
    with open(path) as f:
        for line in f:
            if not line.startswith("trace "):
                continue
            words = line.split()
            if words[1] == "end":
                ended = True
                break
            if len(words) != 3 or not words[1].isdigit() or int(words[1]) != len(rows):
                sys.exit(f"unparsed trace line in {path}: {line[:80].rstrip()}")
            value = words[2]
            if len(value) != width or set(value) - set("01xz"):
                sys.exit(f"trace line {len(rows)} of {path} is not {width} bits")
            rows.append(value)
    if not ended or not rows:
        sys.exit(f"{path} ends before its trace does")
    return rows


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    outputs = read_ports(sys.argv[1])
    width = sum(w for _, w in outputs)
    gate = read_trace(sys.argv[2], width)
    refs = [read_trace(p, width) for p in sys.argv[3:]]
    if len(refs) < 2:
        sys.exit("at least two RTL traces are needed")
    for path, ref in zip(sys.argv[3:], refs):
        if len(ref) != len(gate):
            sys.exit(f"{path} has {len(ref)} cycles, the netlist trace {len(gate)}")

    # Per port: bits defined in every cycle, wrong bits and first wrong cycle
    errors = 0
    defined_total = 0
    print(f"{'port':32} {'bits':>6} {'defined':>8} {'wrong':>6} {'first':>6}")
    offset = 0
    for name, w in outputs:
        defined = [True] * w
        wrong = set()
        first = None
        for cycle in range(len(gate)):
            for b in range(w):
                i = offset + b
                values = {ref[cycle][i] for ref in refs}
                if len(values) != 1 or values <= {"x", "z"}:
                    defined[b] = False
                    continue
                if gate[cycle][i] != refs[0][cycle][i]:
                    wrong.add(b)
                    if first is None:
                        first = cycle
        count = sum(defined)
        defined_total += count
        flag = ""
        if wrong:
            errors += 1
            flag = "  ERROR: unknown or unequal in the netlist"
        elif w == 1 and count == 0:
            errors += 1
            flag = "  ERROR: one-bit output not defined by reset in the RTL"
        print(f"{name:32} {w:6} {count:8} {len(wrong):6} {'-' if first is None else first:>6}{flag}")
        offset += w

    cycles = len(gate) - 1
    if errors:
        print(f"reset check: {errors} outputs fail over {cycles} cycles after reset")
        sys.exit(1)
    print(f"reset check: {defined_total} of {width} output bits defined by reset in every cycle, "
          f"all known and equal in the netlist over {cycles} cycles after reset")


if __name__ == "__main__":
    main()
