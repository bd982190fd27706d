#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

HOLD = re.compile(r"(^|/)hold\d+$")


def output_pins(lefs):
    outputs = collections.defaultdict(set)
    for lef in lefs:
        macro = pin = None
        for line in Path(lef).read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] == "MACRO":
                macro = words[1]
            elif len(words) >= 2 and words[0] == "PIN":
                pin = words[1]
            elif words[:2] == ["DIRECTION", "OUTPUT"] and macro and pin:
                outputs[macro].add(pin)
    return outputs


def split_bus(text):
    text = text.strip()
    if text.startswith("{"):
        return [part.strip() for part in text[1:-1].split(",") if part.strip()]
    return [text] if text else []


def read_netlist(path, outputs):
    driver = {}
    sinks = collections.defaultdict(list)
    cells = {}
    inputs = set()
    body = Path(path).read_text()
    for match in re.finditer(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        if match.group(1):
            for bit in range(int(match.group(2)), int(match.group(1)) + 1):
                inputs.add(f"{match.group(3)}[{bit}]")
        else:
            inputs.add(match.group(3))
    instance = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
    connection = re.compile(r"\.(\w+)\(((?:\{[^}]*\})|[^()]*)\)")
    for match in instance.finditer(body):
        cell, name, pins = match.group(1), match.group(2), match.group(3)
        if cell in ("module", "input", "output", "wire", "assign"):
            continue
        name = name.lstrip("\\")
        cells[name] = cell
        for pin, net_text in connection.findall(pins):
            nets = split_bus(net_text)
            for bit, net in enumerate(reversed(nets)):
                net = net.lstrip("\\").strip()
                label = pin if len(nets) == 1 else f"{pin}[{bit}]"
                if pin in outputs.get(cell, ()):
                    driver[net] = (name, label)
                else:
                    sinks[net].append((name, label))
    for port in inputs:
        driver.setdefault(port, (port, "port"))
    return driver, sinks, cells


def fold(name):
    name = re.sub(r"\$\S*$", "", name.replace("\\", ""))
    return re.sub(r"\[\d+\]", "[*]", name)


def main():
    parser = argparse.ArgumentParser(
        description="hold buffers of a routed netlist by the registers and ports they serve"
    )
    parser.add_argument("netlist")
    parser.add_argument("lefs", nargs="+")
    parser.add_argument("--top", type=int, default=25)
    args = parser.parse_args()

    outputs = output_pins(args.lefs)
    if not outputs:
        sys.exit("no output pins found in the LEF files")
    driver, sinks, cells = read_netlist(args.netlist, outputs)
    buffers = [name for name in cells if HOLD.search(name)]
    named = re.findall(r"^\s*\w+\s+\\?\S*hold\d+\s*\(", Path(args.netlist).read_text(), re.M)
    if len(named) != len(buffers):
        sys.exit(f"read {len(buffers)} of the {len(named)} hold buffers of the netlist")

    inputs_of = collections.defaultdict(list)
    outputs_of = collections.defaultdict(list)
    for net, (name, pin) in driver.items():
        outputs_of[name].append(net)
    for net, loads in sinks.items():
        for name, pin in loads:
            inputs_of[name].append(net)

    # Buffers are looked through both ways, and forward so is the logic up to the next register,
    # macro or port, because a hold buffer often sits before the reset gate of a flop.
    def buffer(name):
        return cells.get(name, "").startswith("BUF")

    def stops(name):
        cell = cells.get(name, "")
        return cell.startswith(("DFF", "DHL", "fakeram")) or name not in cells

    def start_of(name):
        seen = set()
        while name not in seen:
            seen.add(name)
            nets = inputs_of.get(name, [])
            source, pin = driver.get(nets[0], ("undriven", "")) if nets else ("undriven", "")
            if pin == "port":
                return {fold(source)}
            if not buffer(source):
                return {f"{fold(source)}/{fold(pin)}"}
            name = source
        return {"loop"}

    def ends_of(name, depth=6):
        found = set()
        stack = [(name, 0)]
        seen = set()
        while stack:
            current, level = stack.pop()
            if current in seen:
                continue
            seen.add(current)
            loads = [load for net in outputs_of.get(current, []) for load in sinks.get(net, [])]
            if not loads:
                found.add("output port")
            for load, pin in loads:
                if stops(load) or level >= depth:
                    found.add(f"{fold(load)}/{fold(pin)}")
                else:
                    stack.append((load, level + (0 if buffer(load) else 1)))
        return found

    by_end = collections.Counter()
    by_start = collections.Counter()
    by_pair = collections.Counter()
    for name in buffers:
        starts = sorted(start_of(name))
        ends = sorted(ends_of(name))
        share = 1.0 / (len(starts) * len(ends))
        for start in starts:
            by_start[start] += share * len(ends)
            for end in ends:
                by_end[end] += share
                by_pair[(start, end)] += share

    print(f"hold buffers: {len(buffers)}")
    for title, counter in (("endpoint", by_end), ("startpoint", by_start)):
        print(f"\nby {title}")
        for key, count in counter.most_common(args.top):
            print(f"{count:8.0f}  {key}")
    print("\nby startpoint and endpoint")
    for (start, end), count in by_pair.most_common(args.top):
        print(f"{count:8.0f}  {start} -> {end}")


if __name__ == "__main__":
    main()
