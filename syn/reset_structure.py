#!/usr/bin/env python3
# Reset structure check

import json
import re
import sys

# Reset rule. The reset network that syn/elab.sh writes from the flattened
# design fails unless all of these hold:
#   1. Every top-level input whose name contains "rst" is listed in
#      RESET_INPUTS, and every listed input exists.
#   2. Every gbf_rst_sync and gbf_rst_cross instance is a chain of two flops
#      (meta, stable) on one rising clock, both cleared to 0 by its arst_n at
#      level 0, with stable taking meta. In gbf_rst_sync meta takes 1, and in
#      gbf_rst_cross meta takes srst_n, whose reset therefore asserts on the
#      second clock. The arst_n of a gbf_rst_cross may be tied to 1.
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
#   5. Every synchronizer has the wrapper and the clock that its row of
#      SYNCHRONIZERS gives, its arst_n traced the same way has exactly the
#      sources of the row, and the srst_n of a gbf_rst_cross, traced through
#      gates of any polarity, has exactly the sources of the row. Every
#      synchronizer matches one row, and every row matches one or more
#      synchronizers. The rows of the link FIFOs set their release order: the
#      write-side synchronizers (lnk_clk) take the read-side reset of their
#      own FIFO on srst_n.
#   6. A top-level reset input, followed forward through the same gates,
#      reaches nothing but the arst_n of synchronizers and the srst_n of
#      gbf_rst_cross instances.
#   7. A reset input of the other clock domain (RESET_DOMAINS) never reaches
#      the arst_n of a synchronizer, traced back through the arst_n of the
#      synchronizers it comes from. It may enter a domain only through the
#      srst_n of a gbf_rst_cross on that domain's clock, so each side of a
#      link FIFO and every flop reset from the other domain see that reset on
#      an edge of their own clock.
# A flop with both set and reset, a latch, a gate bit that cannot be mapped or
# an unreadable netlist fails the check.

RESET_INPUTS = ("rst_n", "lnk_rst_n")

# Clock of the domain that each reset input belongs to
RESET_DOMAINS = {"rst_n": "clk", "lnk_rst_n": "lnk_clk"}

# Path of the instance, wrapper, clock, and the sources of its arst_n and of
# its srst_n
FIFO = r"(?P<fifo>u_lnk\.g_port\[\d+\]\.u_(data|hdr)_fifo)"
SYNCHRONIZERS = (
    (r"u_core_rst_sync", "sync", "clk", {"input rst_n"}, set()),
    (r"u_lnk\.u_lnk_rst_sync", "cross", "lnk_clk", {"input lnk_rst_n"}, {"sync u_core_rst_sync"}),
    (r"u_lnk\.u_core_rst_sync", "cross", "lnk_clk", set(), {"sync u_core_rst_sync"}),
    (
        FIFO + r"\.u_rd_rst_sync",
        "cross",
        "clk",
        {"sync u_core_rst_sync"},
        {"input lnk_rst_n", "sync {fifo}.u_rd_rst_sync", "sync {fifo}.u_wr_seen_sync"},
    ),
    (FIFO + r"\.u_wr_seen_sync", "cross", "clk", set(), {"sync {fifo}.u_wr_rst_sync"}),
    (FIFO + r"\.u_wr_rst_sync", "cross", "lnk_clk", set(), {"sync {fifo}.u_rd_rst_sync"}),
    (FIFO + r"\.u_wr_port_sync", "cross", "lnk_clk", {"input lnk_rst_n"}, {"sync {fifo}.u_rd_rst_sync"}),
)
WRAPPERS = {"gbf_rst_sync": "sync", "gbf_rst_cross": "cross"}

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
            wrapper = re.search(r"(?:^|/)(gbf_rst_sync|gbf_rst_cross)\.v:", source)
            if not wrapper:
                continue
            match = re.fullmatch(r"\$driver\$(.+)\.(meta|stable)", name)
            if not match or cell["type"] not in FLOPS:
                raise ValueError(f"unexpected {cell['type']} {name} from {wrapper.group(1)}.v")
            flops = instances.setdefault(match.group(1), {})
            flops["kind"] = WRAPPERS[wrapper.group(1)]
            flops[match.group(2)] = (name, cell)

        # Check the two-flop chain of each instance
        for path, flops in sorted(instances.items()):
            kind = flops.pop("kind")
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
            if stable["D"] != meta["Q"] or (kind == "sync" and meta["D"] != ["1"]):
                self.fail(f"synchronizer {path}: not a chain of two flops from {'1' if kind == 'sync' else 'srst_n'}")
            if not isinstance(reset, int) and (kind == "sync" or reset != "1"):
                self.fail(f"synchronizer {path}: arst_n tied to {reset}")
            self.syncs[path] = {"clock": clock, "reset": reset, "kind": kind, "srst": meta["D"][0]}
            self.sync_of_output[stable["Q"][0]] = path

    def trace_srst(self, bit, owner):
        """Return the sources of the srst_n of a gbf_rst_cross through gates of any polarity."""
        net = self.net
        sources = set()
        pending = [bit]
        seen = set()
        while pending:
            bit = pending.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if not isinstance(bit, int):
                sources.add(f"constant {bit}")
            elif bit in net.inputs:
                sources.add(f"input {net.inputs[bit]}")
            elif bit in self.sync_of_output:
                sources.add(f"sync {self.sync_of_output[bit]}")
            elif bit not in net.driver:
                self.fail(f"{owner}: srst_n net {net.label(bit)} has no driver in the reset network")
            else:
                name, _, index = net.driver[bit]
                cell = net.cells[name]
                inputs = gate_inputs(cell, index) if cell["type"] in GATES else None
                if inputs is None:
                    self.fail(f"{owner}: srst_n net {net.label(bit)} is driven by {cell['type']} {short(name)}")
                    continue
                pending.extend(inputs)
        return sources

    def async_inputs(self, path, stack=()):
        """Return the reset inputs that reach the arst_n of a synchronizer without a clock edge."""
        sync = self.syncs[path]
        if "inputs" in sync:
            return sync["inputs"]
        inputs = set()
        if isinstance(sync["reset"], int) and path not in stack:
            for kind, source, _ in self.trace(sync["reset"], 0, f"synchronizer {path}"):
                if kind == "input":
                    inputs.add(source)
                else:
                    inputs |= self.async_inputs(source, stack + (path,))
        sync["inputs"] = inputs
        return inputs

    def check_domains(self):
        clocks = {bit: name for bit, name in self.net.inputs.items()}
        for path, sync in sorted(self.syncs.items()):
            clock = clocks.get(sync["clock"], self.net.label(sync["clock"]))
            for source in sorted(self.async_inputs(path)):
                if RESET_DOMAINS.get(source) != clock:
                    self.fail(
                        f"synchronizer {path} on {clock}: input {source} of the"
                        f" {RESET_DOMAINS.get(source, 'unknown')} domain reaches arst_n asynchronously,"
                        f" not through the srst_n of a gbf_rst_cross on {clock}"
                    )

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
            _, kind, clock, expected, expected_srst = SYNCHRONIZERS[index]
            expected = {source.format(**match.groupdict()) for source in expected}
            expected_srst = {source.format(**match.groupdict()) for source in expected_srst}
            if sync["kind"] != kind:
                self.fail(f"synchronizer {path}: is a gbf_rst_{sync['kind']}, expected gbf_rst_{kind}")
            clocks = [bit for bit, name in self.net.inputs.items() if name == clock]
            if clocks != [sync["clock"]]:
                self.fail(f"synchronizer {path}: clocked by {self.net.label(sync['clock'])}, expected {clock}")
            found = set()
            if isinstance(sync["reset"], int):
                for source_kind, source, level in self.trace(sync["reset"], 0, f"synchronizer {path}"):
                    if level != 0:
                        self.fail(f"synchronizer {path}: {source_kind} {source} reaches arst_n inverted")
                    found.add(f"{source_kind} {source}")
            if found != expected:
                self.fail(
                    f"synchronizer {path}: arst_n comes from {', '.join(sorted(found)) or 'nothing'},"
                    f" expected {', '.join(sorted(expected)) or 'nothing'}"
                )
            if sync["kind"] == "cross":
                found = self.trace_srst(sync["srst"], f"synchronizer {path}")
                if found != expected_srst:
                    self.fail(
                        f"synchronizer {path}: srst_n comes from {', '.join(sorted(found)) or 'nothing'},"
                        f" expected {', '.join(sorted(expected_srst)) or 'nothing'}"
                    )
        for index, row in enumerate(SYNCHRONIZERS):
            if index not in used:
                self.fail(f"no synchronizer matches {plain(row[0])}")

    def check_fanout(self):
        net = self.net
        allowed = {sync["reset"] for sync in self.syncs.values()}
        allowed_srst = {sync["srst"] for sync in self.syncs.values() if sync["kind"] == "cross"}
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
                    if cell_name in sync_cells and pin == "D" and bit in allowed_srst:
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
        checker.check_domains()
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
