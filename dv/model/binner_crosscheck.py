#!/usr/bin/env python3
"""NumPy cross-check of the binner model."""

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np

from crosscheck import LANES, Memory, decode_region_strict, encode_region, packet_bound

WRAP = 1 << 32
HALF = 1 << 31


def event(timestamp, x, y, polarity):
    return (timestamp % WRAP) | (x & 0x1FF) << 32 | (y & 0x1FF) << 41 | (polarity & 1) << 50


def marker(timestamp):
    return (timestamp % WRAP) | 1 << 63


class Reference:
    """Window of every word, then dense bins of every closed window"""

    def __init__(self):
        self.serial = -1
        self.tags = []
        self.closed = []
        self.pending = []
        self.counters = np.zeros(5, dtype=np.int64)

    def enable(self, window, width, height, timesteps, code_width, bases, t_stride):
        self.window, self.width, self.height, self.timesteps = window, width, height, timesteps
        self.code_width, self.bases, self.t_stride = code_width, bases, t_stride
        self.counters[:] = 0
        self.discard()

    def discard(self):
        self.is_open = False
        self.t = 0
        self.set = 0
        self.filling = []
        self.pending = []
        self.serial += 1

    def close(self):
        self.closed.append((self.serial, self.t))
        self.filling.append(self.serial)
        self.serial += 1
        self.counters[3] += 1
        self.t += 1
        if self.t == self.timesteps:
            self.pending.append((self.set, list(self.filling)))
            self.filling = []
            self.set ^= 1
            self.t = 0

    def word(self, value):
        timestamp = value & 0xFFFFFFFF
        x, y, polarity = value >> 32 & 0x1FF, value >> 41 & 0x1FF, value >> 50 & 1
        if not self.is_open:
            self.is_open = True
            self.start = timestamp
        else:
            distance = (timestamp - self.start) % WRAP
            if distance >= HALF:
                self.counters[1] += 1
                return
            for _ in range(distance // self.window):
                self.close()
            self.start = (self.start + distance // self.window * self.window) % WRAP
        if value >> 63:
            return
        if x >= self.width or y >= self.height:
            self.counters[2] += 1
            return
        self.tags.append((self.serial, polarity, y, x))
        self.counters[0] += 1

    def idle(self):
        if self.is_open:
            self.close()
            self.is_open = False

    def take(self):
        self.counters[4] += 1
        return self.pending.pop(0)

    def bins(self):
        bins = np.zeros((self.serial + 1, 2, 128, 128), dtype=bool)
        if self.tags:
            serial, polarity, y, x = np.array(self.tags).T
            bins[serial, polarity, y, x] = True
        return bins


def make_case(rng, number):
    """Commands of one random stream and the reference that follows them"""
    small = rng.random() < 0.8
    width = int(rng.integers(1, 25)) if small else int(rng.choice([1, 64, 65, 128]))
    height = int(rng.integers(1, 25)) if small else int(rng.choice([1, 2, 128]))
    timesteps = int(rng.integers(1, 5))
    code_width = int(rng.integers(3, 9))
    window = int(rng.choice([1, 3, 50, 1000, 77777, HALF - 1]))
    region = (-(-height // 4) + height * packet_bound(width, code_width)) * 16
    set_base = [0x100000 + 16 * int(rng.integers(0, 256)), 0x800000 + 16 * int(rng.integers(0, 256))]
    t_stride = region + 16 * int(rng.integers(0, 4))
    density = rng.choice([0.02, 0.3, 1.0])

    reference = Reference()
    settings = (window, width, height, timesteps, code_width, set_base, t_stride)
    commands = ["enable %d %d %d %d %d %x %x %x" % (window, width, height, timesteps, code_width, set_base[0],
                                                     set_base[1], t_stride)]
    reference.enable(*settings)
    timestamp = int(rng.choice([0, WRAP - 5 * window % WRAP, int(rng.integers(0, WRAP))]))
    takes = []
    for _ in range(int(rng.integers(50, 600))):
        draw = rng.random()
        if draw < 0.03:
            commands.append("idle")
            reference.idle()
        elif draw < 0.04:
            commands.append("discard")
            reference.discard()
        elif draw < 0.05:
            commands.append(commands[0])
            reference.enable(*settings)
        else:
            kind = rng.random()
            if kind < 0.04:
                step = -int(rng.integers(1, HALF + 1))
            elif kind < 0.06:
                step = int(rng.choice([HALF - 1, HALF, window - 1, window]))
            elif kind < 0.2:
                step = int(rng.integers(0, 4 * window + 1)) if window < HALF // 8 else int(rng.integers(0, HALF))
            else:
                step = int(rng.integers(0, max(2, int(window * density) // 4 + 1)))
            timestamp = (timestamp + step) % WRAP
            distance = (timestamp - reference.start) % WRAP if reference.is_open else 0
            if distance < HALF and distance // window > 64:
                timestamp = (reference.start + 64 * window + int(rng.integers(0, window))) % WRAP
            if rng.random() < 0.1:
                value = marker(timestamp)
            else:
                in_range = rng.random() < 0.9
                x, y = int(rng.integers(0, width)), int(rng.integers(0, height))
                if not in_range and rng.random() < 0.5:
                    x = int(rng.choice([width, 511, rng.integers(width, 512)]))
                elif not in_range:
                    y = int(rng.choice([height, 511, rng.integers(height, 512)]))
                value = event(timestamp, x, y, int(rng.integers(0, 2)))
            commands.append("word %x" % value)
            reference.word(value)
        if reference.pending and rng.random() < 0.3:
            set_number, windows = reference.pending[0]
            if rng.random() < 0.05:
                commands.append("take %d refused" % (set_number ^ 1))
            path = "inference%d_%d.img" % (number, len(takes))
            commands.append("take %d %s" % (set_number, path))
            takes.append((path, set_number, reference.take()[1]))
    return commands, reference, takes


def check_case(binary, workdir, rng, number):
    commands, reference, takes = make_case(rng, number)
    name = "case %d" % number
    script = os.path.join(workdir, "commands%d.txt" % number)
    with open(script, "w") as handle:
        for command in commands:
            if command.endswith(" refused"):
                command = command[:-len(" refused")] + " " + os.path.join(workdir, "refused.img")
            elif command.startswith("take "):
                parts = command.split()
                command = "take %s %s" % (parts[1], os.path.join(workdir, parts[2]))
            handle.write(command + "\n")
    run = subprocess.run([binary, script], capture_output=True, text=True)
    if run.returncode:
        print("%s: model exited with %d: %s" % (name, run.returncode, run.stderr.strip()))
        return False, 0, 0

    problems = []
    bins = reference.bins()
    windows = []
    model_bins = {}
    counters = None
    take_lines = []
    for line in run.stdout.splitlines():
        fields = line.split()
        if fields[0] == "window":
            windows.append(int(fields[5]))
            current = np.zeros((2, 128, 128), dtype=bool)
            model_bins[len(windows) - 1] = current
        elif fields[0] == "row":
            bits = int(fields[4], 16) << 64 | int(fields[3], 16)
            current[int(fields[1]), int(fields[2])] = [(bits >> column) & 1 for column in range(128)]
        elif fields[0] == "counters":
            counters = [int(field) for field in fields[1:]]
        elif fields[0] == "take":
            take_lines.append(line)
        elif fields[0] == "pending" and int(fields[1]) != len(reference.pending):
            problems.append("%s inferences wait for a chain, NumPy says %d" % (fields[1], len(reference.pending)))

    if len(windows) != len(reference.closed):
        problems.append("%d windows closed, NumPy closes %d" % (len(windows), len(reference.closed)))
    for index, (serial, t) in enumerate(reference.closed[:len(windows)]):
        if windows[index] != t:
            problems.append("window %d is timestep %d, NumPy says %d" % (index, windows[index], t))
        if not np.array_equal(model_bins[index], bins[serial]):
            problems.append("window %d: bitmap differs in %d bits" % (index, np.sum(model_bins[index] != bins[serial])))
    if counters != reference.counters.tolist():
        problems.append("counters %s, NumPy %s" % (counters, reference.counters.tolist()))

    expected_takes = []
    for command in commands:
        if command.startswith("take "):
            parts = command.split()
            expected_takes.append("take refused" if parts[-1] == "refused" else "take " + parts[1])
    actual_takes = [" ".join(line.split()[:2]) for line in take_lines]
    if actual_takes != expected_takes:
        problems.append("chain starts %s, expected %s" % (actual_takes, expected_takes))

    height, width, code_width = reference.height, reference.width, reference.code_width
    for path, set_number, serials in takes:
        if not os.path.exists(os.path.join(workdir, path)):
            problems.append("%s was not written" % path)
            continue
        memory, _ = Memory.load(os.path.join(workdir, path))
        for t, serial in enumerate(serials):
            region = reference.bases[set_number] + t * reference.t_stride
            truth = np.zeros((LANES, height, width), dtype=bool)
            truth[:2] = bins[serial][:, :height, :width]
            spikes, layout = decode_region_strict(memory, region, height, width, code_width)
            problems += ["%s t %d: %s" % (path, t, text) for text in layout]
            if not np.array_equal(spikes, truth):
                problems.append("%s t %d: decoded spikes differ from the NumPy bins" % (path, t))
            encoded = encode_region(truth, code_width)
            if memory.read(region, len(encoded)) != encoded:
                problems.append("%s t %d: region bytes differ from the NumPy encoding" % (path, t))

    for text in problems[:10]:
        print("%s: %s" % (name, text))
    return not problems, len(windows), len(takes)


def check_example(binary, workdir):
    """The window example of the interface: L = 100 and a window opened at 4,294,967,250"""
    script = os.path.join(workdir, "example.txt")
    image = os.path.join(workdir, "example.img")
    words = [event(4294967250, 1, 0, 0), event(30, 2, 0, 1), event(60, 3, 1, 0), event(4294967200, 4, 1, 1)]
    with open(script, "w") as handle:
        handle.write("enable 100 8 2 1 3 100000 200000 40\n")
        handle.writelines("word %x\n" % word for word in words)
        handle.write("take 0 %s\n" % image)
    run = subprocess.run([binary, script], capture_output=True, text=True)
    memory, _ = Memory.load(image) if run.returncode == 0 else (None, None)
    spikes, _ = decode_region_strict(memory, 0x100000, 2, 8, 3) if memory else (None, None)
    ok = run.returncode == 0 and "counters 3 1 0 1 1" in run.stdout and spikes is not None \
        and spikes[0, 0, 1] and spikes[1, 0, 2] and np.count_nonzero(spikes) == 2
    if not ok:
        print("interface example: model output\n%s" % run.stdout)
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="esn_binner binary")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=40)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)

    failures = []
    total_windows = total_inferences = 0
    with tempfile.TemporaryDirectory() as workdir:
        if not check_example(arguments.model, workdir):
            failures.append("interface example")
        for number in range(arguments.cases):
            ok, windows, inferences = check_case(arguments.model, workdir, rng, number)
            total_windows += windows
            total_inferences += inferences
            if not ok:
                failures.append("case %d" % number)

    verdict = "FAIL (%s)" % ", ".join(failures) if failures else "PASS"
    print("binner crosscheck: %d windows and %d inferences compared against NumPy, %s" %
          (total_windows, total_inferences, verdict))
    return 1 if failures or not total_inferences else 0


if __name__ == "__main__":
    sys.exit(main())
