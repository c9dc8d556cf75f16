#!/usr/bin/env python3
# State lemmas of a reset fault miter
import re
import sys

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$dffsr", "$dffsre"}


def fail(message):
    print(f"lemmas: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    if len(sys.argv) < 3:
        fail("usage: lemmas.py DESIGN.il OUT.vh PLANTED [LOOSE ...]")
    design, out, planted, loose = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]

    # Collect the registers and memories of the unit as built
    names = []
    rams = []
    for text in open(design):
        fields = text.split()
        if len(fields) >= 3 and fields[0] == "cell" and fields[1] in FLOPS:
            match = re.fullmatch(r"\\?\$driver\$good\.(.+)", fields[2])
            if match:
                names.append(match.group(1))
            elif fields[2].startswith("\\good.") or "$good." in fields[2]:
                fail(f"register cell without a known name: {fields[2]}")
        elif len(fields) >= 2 and fields[0] == "memory" and fields[-1].startswith("\\good."):
            size = int(fields[fields.index("size") + 1])
            offset = int(fields[fields.index("offset") + 1]) if "offset" in fields else 0
            base = fields[-1][len("\\good."):]
            wrapper = re.fullmatch(r"(.+)\.g_behavioural\.mem", base)
            if wrapper:
                rams.append(wrapper.group(1))
            else:
                names += [f"{base}[{index}]" for index in range(offset, offset + size)]
    if not names:
        fail(f"no registers of copy good in {design}")

    # Leave out the planted register, and compare the loose ones at the start
    # only. Both are given as patterns of whole names, array indices aside.
    def matches(pattern, name):
        return re.fullmatch(rf"(?:{pattern})(?:\[\d+\])*", name) is not None

    for pattern in [planted] + loose:
        if not any(matches(pattern, name) for name in names):
            fail(f"{pattern} matches no register")

    # Drop the read registers of the RAM wrappers, whose read data is cut
    names = [name for name in names if not any(name.startswith(ram + ".g_behavioural.") for ram in rams)]
    start = sorted(name for name in names if not matches(planted, name))
    kept = [name for name in start if not any(matches(pattern, name) for pattern in loose)]

    with open(out, "w") as handle:
        handle.write("// Equal state of both copies\n")
        handle.write("always @(*) begin\n")
        for name in start:
            handle.write(f"  if (!started) assume (good.{name} == fault.{name});\n")
        handle.write("end\n\n")
        handle.write("always @(*) begin\n")
        for name in kept:
            handle.write(f"  assert (good.{name} == fault.{name});\n")
        handle.write("end\n")

        # Give both copies of a RAM the same read data, which holds while
        # both see the same writes and reads
        for ram in sorted(rams):
            handle.write("\nalways @(*) begin\n")
            handle.write(f"  assume (good.{ram}.rd_data == fault.{ram}.rd_data);\n")
            handle.write(f"  assert (good.{ram}.wr_en == fault.{ram}.wr_en);\n")
            handle.write(f"  if (good.{ram}.wr_en) assert (good.{ram}.wr_addr == fault.{ram}.wr_addr);\n")
            handle.write(f"  if (good.{ram}.wr_en) assert (good.{ram}.wr_data == fault.{ram}.wr_data);\n")
            handle.write(f"  assert (good.{ram}.rd_en == fault.{ram}.rd_en);\n")
            handle.write(f"  if (good.{ram}.rd_en) assert (good.{ram}.rd_addr == fault.{ram}.rd_addr);\n")
            handle.write("end\n")
    print(f"lemmas: {len(kept)} registers compared in every clock, {len(start) - len(kept)} at the start only, "
          f"{len(names) - len(start)} planted, {len(rams)} RAMs cut, in {out}")


if __name__ == "__main__":
    main()
