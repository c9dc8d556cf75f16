#!/usr/bin/env python3
# Reset structure check

import json
import re
import sys

# Reset rule. The reset network that syn/elab.sh writes from the flattened
# design fails unless all of these hold:
#   1. Every top-level input whose name contains "rst" is listed in
#      RESET_INPUTS, and every listed input exists.
#   2. Every gbf_rst_sync instance is a chain of two flops (meta, stable) on
#      one rising clock, both cleared to 0 by its arst_n at level 0, with meta
#      taking 1 and stable taking meta.
#   3. The asynchronous reset pin of every other flop is traced back through
#      buffers, inverters, AND gates of active-low signals and OR gates of
#      active-high signals. Every source found must be the stable flop of a
#      synchronizer clocked by the flop's own clock, and must assert the reset
#      when it is low. A top-level input, a constant or any other driver fails.
#   4. Each of those sources also matches the synchronizer pattern of the
#      first row of RESET_OWNERS whose pattern matches the flop's path, so a
#      flop takes its reset from one reset input, and a flop inside a link
#      FIFO only from that FIFO's own synchronizers. Every row matches one or
#      more flops.
#   5. The arst_n of every synchronizer, traced the same way, has exactly the
#      sources and the clock that its row of SYNCHRONIZERS gives. Every
#      synchronizer matches one row, and every row matches one or more
#      synchronizers. The rows of the link FIFOs set their release order. The
#      read-side synchronizer (clk) takes lnk_rst_n AND the output of
#      u_core_rst_sync, and the write-side synchronizer (lnk_clk) takes the
#      output of the read-side synchronizer of its own FIFO.
#   6. A top-level reset input, followed forward through the same gates,
#      reaches nothing but the arst_n of synchronizers.
# A flop with both set and reset, a latch, a gate bit that cannot be mapped or
# an unreadable netlist fails the check.

RESET_INPUTS = ("rst_n", "lnk_rst_n")

# Path of the instance, clock, and the sources of its arst_n
SYNCHRONIZERS = (
    (r"u_core_rst_sync", "clk", {"input rst_n"}),
    (r"u_lnk\.u_lnk_rst_sync", "lnk_clk", {"input lnk_rst_n"}),
    (r"u_lnk\.u_core_rst_sync", "lnk_clk", {"sync u_core_rst_sync"}),
    (
        r"(?P<fifo>u_lnk\.g_port\[\d+\]\.u_(data|hdr)_fifo)\.u_rd_rst_sync",
        "clk",
        {"input lnk_rst_n", "sync u_core_rst_sync"},
    ),
    (
        r"(?P<fifo>u_lnk\.g_port\[\d+\]\.u_(data|hdr)_fifo)\.u_wr_rst_sync",
        "lnk_clk",
        {"sync {fifo}.u_rd_rst_sync"},
    ),
)

# Path of the flop, and the synchronizers its reset may come from
RESET_OWNERS = (
    (r"(?P<fifo>u_lnk\.g_port\[\d+\]\.u_(data|hdr)_fifo)\..+", r"{fifo}\.u_(rd|wr)_rst_sync"),
    (r"u_lnk\.g_port\[\d+\]\.u_rx\..+", r"u_lnk\.u_lnk_rst_sync"),
    (r"u_lnk\.g_port\[\d+\]\.lnk_hwm(_gray)?", r"u_lnk\.u_core_rst_sync"),
    (r".+", r"u_core_rst_sync"),
)

FLOPS = {"$aldff": "ALOAD", "$aldffe": "ALOAD", "$adff": "ARST", "$adffe": "ARST"}
BUFFERS = {"$pos", "$buf"}
INVERTERS = {"$not", "$logic_not"}
AND_GATES = {"$and", "$logic_and", "$reduce_and"}
OR_GATES = {"$or", "$logic_or", "$reduce_or", "$reduce_bool"}
GATES = BUFFERS | INVERTERS | AND_GATES | OR_GATES
UNSUPPORTED = {"$dffsr", "$dffsre", "$dlatch", "$adlatch", "$dlatchsr", "$sr"}
SHOWN = 20


class Netlist:
    def __init__(self, path):
        with open(path) as handle:
            modules = json.load(handle)["modules"]
        if list(modules) != ["gbf_top"]:
            raise ValueError(f"expected the flattened module gbf_top, found {sorted(modules)}")
        module = modules["gbf_top"]
        self.cells = module["cells"]
        self.ports = module["ports"]
        self.names = {}
        for name, net in module["netnames"].items():
            for bit in net["bits"]:
                if isinstance(bit, int) and (bit not in self.names or net.get("hide_name") == 0):
                    self.names[bit] = name
        self.inputs = {}
        for name, port in self.ports.items():
            if port["direction"] == "input":
                for bit in port["bits"]:
                    self.inputs[bit] = name
        self.outputs = set()
        for port in self.ports.values():
            if port["direction"] != "input":
                self.outputs.update(bit for bit in port["bits"] if isinstance(bit, int))

        # Index drivers and readers by bit
        self.driver = {}
        self.readers = {}
        for name, cell in self.cells.items():
            for pin, bits in cell["connections"].items():
                direction = cell["port_directions"].get(pin)
                for index, bit in enumerate(bits):
                    if not isinstance(bit, int):
                        continue
                    if direction == "output":
                        self.driver[bit] = (name, pin, index)
                    else:
                        self.readers.setdefault(bit, []).append((name, pin, index))

    def label(self, bit):
        if not isinstance(bit, int):
            return f"constant {bit}"
        return self.names.get(bit, f"bit {bit}")


def parameter(cell, name):
    value = cell["parameters"].get(name)
    if value is None:
        raise ValueError(f"{cell['type']} has no {name} parameter")
    return int(value, 2) if isinstance(value, str) else int(value)


def plain(pattern):
    return pattern.replace("\\", "")


def short(name):
    return name[len("$driver$") :] if name.startswith("$driver$") else name


def gate_inputs(cell, index):
    """Return the input bits that decide output bit index of a gate."""
    kind = cell["type"]
    connections = cell["connections"]
    if kind in BUFFERS or kind == "$not":
        inputs = [connections["A"]]
    elif kind in ("$and", "$or"):
        inputs = [connections["A"], connections["B"]]
    elif kind in ("$logic_and", "$logic_or", "$logic_not"):
        inputs = [connections["A"]] + ([connections["B"]] if "B" in connections else [])
        if index != 0 or any(len(bits) != 1 for bits in inputs):
            return None
        return [bits[0] for bits in inputs]
    else:
        if index != 0:
            return None
        return list(connections["A"])
    if any(index >= len(bits) for bits in inputs):
        return None
    return [bits[index] for bits in inputs]


class Checker:
    def __init__(self, netlist):
        self.net = netlist
        self.failures = []
        self.syncs = {}
        self.sync_of_output = {}

    def fail(self, message):
        self.failures.append(message)

    def trace(self, bit, level, owner):
        """Return the sources of a reset net as (kind, name, level) tuples."""
        net = self.net
        sources = set()
        pending = [(bit, level)]
        seen = set()
        while pending:
            bit, level = pending.pop()
            if (bit, level) in seen:
                continue
            seen.add((bit, level))
            if not isinstance(bit, int):
                self.fail(f"{owner}: reset pin reaches {net.label(bit)}")
                continue
            if bit in net.inputs:
                sources.add(("input", net.inputs[bit], level))
                continue
            if bit not in net.driver:
                self.fail(f"{owner}: reset net {net.label(bit)} has no driver")
                continue
            name, pin, index = net.driver[bit]
            cell = net.cells[name]
            kind = cell["type"]
            if bit in self.sync_of_output:
                sources.add(("sync", self.sync_of_output[bit], level))
                continue
            if kind not in GATES:
                self.fail(f"{owner}: reset net {net.label(bit)} is driven by {kind} {short(name)}")
                continue
            inputs = gate_inputs(cell, index)
            if inputs is None:
                self.fail(f"{owner}: cannot read bit {index} of {kind} {short(name)}")
                continue
            if kind in INVERTERS:
                level = 1 - level
            elif kind in AND_GATES and level != 0:
                self.fail(f"{owner}: {kind} {short(name)} needs every input to assert the reset")
                continue
            elif kind in OR_GATES and level != 1:
                self.fail(f"{owner}: {kind} {short(name)} needs every input to assert the reset")
                continue
            pending.extend((source, level) for source in inputs)
        return sources

    def flop_reset(self, name, cell):
        """Return the clock bit, reset bit and active level of a flop."""
        kind = cell["type"]
        connections = cell["connections"]
        pin = FLOPS[kind]
        if parameter(cell, "CLK_POLARITY") != 1:
            self.fail(f"{short(name)}: clocked on the falling edge")
        if len(connections["CLK"]) != 1 or len(connections[pin]) != 1:
            raise ValueError(f"{short(name)}: clock or reset pin is wider than one bit")
        if kind in ("$aldff", "$aldffe"):
            level = parameter(cell, "ALOAD_POLARITY")
            if any(isinstance(bit, int) for bit in connections["AD"]):
                self.fail(f"{short(name)}: asynchronous load of a signal, not a reset value")
        else:
            level = parameter(cell, "ARST_POLARITY")
        return connections["CLK"][0], connections[pin][0], level

    def find_synchronizers(self):
        instances = {}
        for name, cell in self.net.cells.items():
            source = cell.get("attributes", {}).get("src", "")
            if not re.search(r"(^|/)gbf_rst_sync\.v:", source):
                continue
            match = re.fullmatch(r"\$driver\$(.+)\.(meta|stable)", name)
            if not match or cell["type"] not in FLOPS:
                raise ValueError(f"unexpected {cell['type']} {name} from gbf_rst_sync.v")
            instances.setdefault(match.group(1), {})[match.group(2)] = (name, cell)

        # Check the two-flop chain of each instance
        for path, flops in sorted(instances.items()):
            if set(flops) != {"meta", "stable"}:
                self.fail(f"synchronizer {path}: has only {', '.join(sorted(flops))}")
                continue
            meta_clock, meta_reset, meta_level = self.flop_reset(*flops["meta"])
            clock, reset, level = self.flop_reset(*flops["stable"])
            meta = flops["meta"][1]["connections"]
            stable = flops["stable"][1]["connections"]
            if (meta_clock, meta_reset, meta_level) != (clock, reset, level) or level != 0:
                self.fail(f"synchronizer {path}: flops differ in clock or reset, or reset is not active low")
            if meta.get("AD") != ["0"] or stable.get("AD") != ["0"]:
                self.fail(f"synchronizer {path}: flops do not reset to 0")
            if meta["D"] != ["1"] or stable["D"] != meta["Q"]:
                self.fail(f"synchronizer {path}: not a chain of two flops from 1")
            self.syncs[path] = {"clock": clock, "reset": reset}
            self.sync_of_output[stable["Q"][0]] = path

    def check_inputs(self):
        inputs = {name for name, port in self.net.ports.items() if port["direction"] == "input"}
        for name in sorted(inputs):
            if "rst" in name and name not in RESET_INPUTS:
                self.fail(f"top-level input {name} is not a known reset input")
        for name in RESET_INPUTS:
            if name not in inputs:
                self.fail(f"top-level reset input {name} not found")

    def check_flops(self):
        used = set()
        count = 0
        for name, cell in sorted(self.net.cells.items()):
            kind = cell["type"]
            if kind in UNSUPPORTED:
                self.fail(f"{short(name)}: {kind} is not read by this check")
                continue
            if kind not in FLOPS:
                continue
            match = re.fullmatch(r"\$driver\$(.+)\.(meta|stable)", name)
            if match and match.group(1) in self.syncs:
                continue
            count += 1
            clock, reset, level = self.flop_reset(name, cell)
            owner = short(name)
            for index, row in enumerate(RESET_OWNERS):
                match = re.fullmatch(row[0], owner)
                if match:
                    break
            used.add(index)
            groups = {key: re.escape(value) for key, value in match.groupdict().items()}
            allowed = RESET_OWNERS[index][1].format(**groups)
            for origin, source, source_level in sorted(self.trace(reset, level, owner)):
                if origin == "input":
                    self.fail(f"{owner}: top-level input {source} reaches the reset pin without a synchronizer")
                    continue
                if source_level != 0:
                    self.fail(f"{owner}: synchronizer {source} reaches the reset pin inverted")
                if self.syncs[source]["clock"] != clock:
                    self.fail(
                        f"{owner}: clocked by {self.net.label(clock)}, reset by synchronizer {source}"
                        f" on {self.net.label(self.syncs[source]['clock'])}"
                    )
                if not re.fullmatch(allowed, source):
                    self.fail(f"{owner}: reset by {source}, expected {plain(allowed)}")
        for index, row in enumerate(RESET_OWNERS):
            if index not in used:
                self.fail(f"no flop matches {plain(row[0])}")
        return count

    def check_sync_inputs(self):
        used = set()
        for path, sync in sorted(self.syncs.items()):
            rows = [(index, re.fullmatch(row[0], path)) for index, row in enumerate(SYNCHRONIZERS)]
            rows = [(index, match) for index, match in rows if match]
            if len(rows) != 1:
                self.fail(f"synchronizer {path}: matches {len(rows)} rows of the table, not one")
                continue
            index, match = rows[0]
            used.add(index)
            _, clock, expected = SYNCHRONIZERS[index]
            expected = {source.format(**match.groupdict()) for source in expected}
            clocks = [bit for bit, name in self.net.inputs.items() if name == clock]
            if clocks != [sync["clock"]]:
                self.fail(f"synchronizer {path}: clocked by {self.net.label(sync['clock'])}, expected {clock}")
            found = set()
            for kind, source, level in self.trace(sync["reset"], 0, f"synchronizer {path}"):
                if level != 0:
                    self.fail(f"synchronizer {path}: {kind} {source} reaches arst_n inverted")
                found.add(f"{kind} {source}")
            if found != expected:
                self.fail(
                    f"synchronizer {path}: arst_n comes from {', '.join(sorted(found)) or 'nothing'},"
                    f" expected {', '.join(sorted(expected))}"
                )
        for index, row in enumerate(SYNCHRONIZERS):
            if index not in used:
                self.fail(f"no synchronizer matches {plain(row[0])}")

    def check_fanout(self):
        net = self.net
        allowed = {sync["reset"] for sync in self.syncs.values()}
        sync_cells = {f"$driver${path}.{flop}" for path in self.syncs for flop in ("meta", "stable")}
        for name in RESET_INPUTS:
            port = net.ports.get(name)
            if port is None:
                continue
            pending = list(port["bits"])
            seen = set()
            while pending:
                bit = pending.pop()
                if bit in seen:
                    continue
                seen.add(bit)
                if bit in net.outputs:
                    self.fail(f"top-level input {name} reaches output {net.label(bit)}")
                for cell_name, pin, index in net.readers.get(bit, []):
                    cell = net.cells[cell_name]
                    if cell_name in sync_cells and pin == FLOPS.get(cell["type"]) and bit in allowed:
                        continue
                    if cell["type"] in GATES:
                        outputs = cell["connections"]["Y"]
                        pending.extend(out for out in outputs if isinstance(out, int))
                        continue
                    self.fail(f"top-level input {name} reaches pin {pin} of {cell['type']} {short(cell_name)}")


def main():
    if len(sys.argv) != 2:
        print("usage: reset_structure.py NETLIST.json")
        return 2
    try:
        checker = Checker(Netlist(sys.argv[1]))
        checker.check_inputs()
        checker.find_synchronizers()
        checker.check_sync_inputs()
        flops = checker.check_flops()
        checker.check_fanout()
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"FAIL reset_structure: cannot read {sys.argv[1]}: {error!r}")
        return 1

    # Report
    failures = checker.failures
    if failures or flops == 0:
        if flops == 0:
            failures.append("no flop with an asynchronous reset found")
        for message in failures[:SHOWN]:
            print(f"FAIL reset_structure: {message}")
        if len(failures) > SHOWN:
            print(f"FAIL reset_structure: {len(failures) - SHOWN} more failures not shown")
        return 1
    print(
        f"PASS reset_structure: {flops} flops reset through {len(checker.syncs)} synchronizers,"
        f" inputs {', '.join(RESET_INPUTS)}"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
