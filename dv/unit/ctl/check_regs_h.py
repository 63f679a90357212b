#!/usr/bin/env python3
"""Check sw/wci_regs.h against the addresses and register blocks of rtl/pkg, in both builds."""

import os
import re
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import wci_regs  # noqa: E402

HEADER = os.path.join(ROOT, "sw", "wci_regs.h")

# layouts whose blocks share one word count and one set of field macros, each field in the low bits of its word
SHARED_MACROS = {"aco_section": ("WCI_ACO_SECTION_WORDS", "WCI_ACO_%s_WORD", "WCI_ACO_COEF_MASK")}


def evaluate(expressions, build, work):
    """Compile a probe that prints every expression through the header and return the values."""
    lines = ["#include <stdio.h>", '#include "%s"' % HEADER, "int main(void) {"]
    for expression in expressions:
        lines.append('  printf("%%lu\\n", (unsigned long)(%s));' % expression)
    lines += ["  return 0;", "}"]
    source = os.path.join(work, "probe_%s.c" % build)
    binary = os.path.join(work, "probe_%s" % build)
    with open(source, "w") as probe:
        probe.write("\n".join(lines) + "\n")
    flags = ["-DWCI_BUILD_SMALL"] if build == "small" else []
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", *flags, "-o", binary, source], check=True)
    output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    return [int(value) for value in output.split()]


def package_checks(build):
    checks = []
    constants = wci_regs.package_constants(build)
    pkg = open(os.path.join(ROOT, "rtl", "pkg", "wci_pkg.sv")).read()
    for name, value in re.findall(r"ADDR_(\w+) = 16'h([0-9A-Fa-f]+);", pkg):
        checks.append(("WCI_%s" % name, int(value, 16)))
    block_id = re.search(r"BLOCK_ID = 32'h([0-9A-Fa-f_]+);", pkg).group(1)
    checks.append(("WCI_ID_VALUE", int(block_id.replace("_", ""), 16)))
    for name, value in re.findall(r"IRQ_(\w+)\s*= \d+'d(\d+)", pkg):
        checks.append(("WCI_IRQ_%s" % name, 1 << int(value)))
    checks.append(("WCI_IRQ_ALL", (1 << constants["IRQ_COUNT"]) - 1))
    for name, value in re.findall(r"REGION_(\w+) = 4'h([0-9A-Fa-f]);", pkg):
        checks.append(("WCI_TABLE_%s" % name, int(value, 16) << 12))
    for name, value in re.findall(r"REGION_(\w+) = 2'b([01]{2});", pkg):
        checks.append(("WCI_TABLE_%s" % name, int(value, 2) << 14))
    for key in ("CHANNEL_COUNT", "ELECTRODE_COUNT", "TREE_COUNT", "TREE_NODES", "STRATEGY_COUNT"):
        checks.append(("WCI_" + key, constants[key]))

    # gain table of the acoustic output
    aco = open(os.path.join(ROOT, "rtl", "pkg", "wci_aco_types.svh")).read()
    aco_constants = wci_regs.package_constants(build, aco)
    checks.append(("WCI_ACO_GAIN_ENTRIES", aco_constants["ACO_GAIN_ENTRIES"]))
    checks.append(("WCI_ACO_GAIN_MASK", (1 << aco_constants["ACO_GAIN_W"]) - 1))
    return checks


class LayoutBlock(wci_regs.RegBlock):
    """A register block read for its field layout only, the header has no reset values."""

    def _parse_reset(self, text, constants):
        return 0


def register_blocks(build):
    """Every block of wci_block_e in package order, also those the model does not list yet."""
    pkg = open(os.path.join(ROOT, "rtl", "pkg", "wci_pkg.sv")).read()
    enum = re.search(r"typedef enum[^{]*\{(.*?)\}\s*wci_block_e;", pkg, re.S).group(1)
    names = [name.lower() for name in re.findall(r"BLOCK_(\w+)\s*=", enum)]
    missing = [name for name in names if name not in wci_regs.BLOCKS]
    if names[: len(wci_regs.BLOCKS)] != wci_regs.BLOCKS:
        raise ValueError("block order of the model differs from wci_block_e")
    wci_regs.BLOCKS.extend(missing)
    return [LayoutBlock(name, build) for name in names]


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(work, exist_ok=True)
    text = open(HEADER).read()
    names = set(re.findall(r"^#define (\w+)", text, re.M))
    functions = set(re.findall(r"^#define (\w+)\(", text, re.M))
    errors = 0
    for build in ("large", "small"):
        checks = package_checks(build)
        arrays = []
        for block in register_blocks(build):
            prefix = "WCI_%s_" % block.name.upper()
            shared = SHARED_MACROS.get(block.layout_name)
            checks.append((prefix + "BASE", block.address(0)))
            checks.append((shared[0] if shared else prefix + "WORDS", block.words))
            checks.append(("WCI_BLOCK_ADDR(WCI_BLOCK_%s, 1)" % block.name.upper(), block.address(1)))
            for field, (position, width) in block.layout.items():
                if field.startswith("reserved"):
                    continue
                if shared:
                    checks.append((shared[1] % field.upper(), position // 32))
                    checks.append((shared[2], ((1 << width) - 1) << (position % 32)))
                    continue
                macro = prefix + field.upper()
                if macro + "_COUNT" in names:
                    arrays.append((macro, position, width))
                elif macro + "_SHIFT" in names:
                    checks.append((macro + "_WORD", position // 32))
                    checks.append((macro + "_SHIFT", position % 32))
                    checks.append((macro + "_MASK", ((1 << width) - 1) << (position % 32)))
                else:
                    print("%s: %s is not defined" % (build, macro))
                    errors += 1

        # array element i sits at the field position plus i element widths
        counts = evaluate([macro + "_COUNT" for macro, _, _ in arrays], build, work)
        for (macro, position, width), count in zip(arrays, counts):
            element = width // count
            if element * count != width:
                print("%s: %s_COUNT %d does not divide %d bits" % (build, macro, count, width))
                errors += 1
                continue
            for index in range(count):
                bit = position + index * element
                word = macro + "_WORD"
                word = "%s(%d)" % (word, index) if word in functions else word
                checks.append((word, bit // 32))
                checks.append(("%s_SHIFT(%d)" % (macro, index), bit % 32))
                checks.append(("%s_MASK(%d)" % (macro, index), ((1 << element) - 1) << (bit % 32)))

        # an undefined macro would stop the probe from compiling, so it is reported on its own
        for expression, _ in checks:
            if re.match(r"\w+", expression).group(0) not in names:
                print("%s: %s is not defined" % (build, expression))
                errors += 1
        checks = [(expression, value) for expression, value in checks if re.match(r"\w+", expression).group(0) in names]
        values = evaluate([expression for expression, _ in checks], build, work)
        for (expression, expected), value in zip(checks, values):
            if value != expected:
                print("%s: %s is 0x%X, expected 0x%X" % (build, expression, value, expected))
                errors += 1
        print("%s: %d header values checked" % (build, len(checks)))
    if errors:
        print("FAIL: %d header errors" % errors)
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
