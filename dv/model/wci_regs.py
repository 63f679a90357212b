import os
import re

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))

BLOCKS = ["ctl", "pdm", "fe", "fft", "env", "feat", "tree", "arb", "sel", "map", "stim", "link"]
# blocks kept out of blocks(), by their index
LATER_BLOCKS = {"aco": 13, "aco_section1": 14, "aco_section2": 15}
REG_BLOCK_BASE = 0x0100
REG_BLOCK_STRIDE = 0x20

ADDR = {
    "ID": 0x00, "BUILD": 0x04, "CTRL": 0x08, "STATUS": 0x0C, "IRQ_STATUS": 0x10, "IRQ_ENABLE": 0x14,
    "CLEAR": 0x18, "DROP_COUNT": 0x1C, "FRAME_COUNT": 0x20, "SEQUENCE": 0x24, "FAULT": 0x28,
    "COMPLIANCE": 0x2C, "TELEMETRY": 0x30, "BIL_PHASE": 0x34, "BIL_FREQ": 0x38, "BIL_DISCARD": 0x3C,
    "BIL_PEER": 0x40, "ACO_STATUS": 0x44,
}
CTRL_COMMIT = 1 << 0
CTRL_SWAP = 1 << 1
CTRL_TELEMETRY = 1 << 2
CLEAR_IMAGE_ERROR = 1 << 0
CLEAR_LOCKOUT = 1 << 1
CLEAR_OVERFLOW = 1 << 2
CLEAR_FAULTS = 1 << 3
CLEAR_COMPLIANCE = 1 << 4
CLEAR_TELEMETRY = 1 << 5
CLEAR_ACOUSTIC = 1 << 6
IRQ_ACO_OVERLOAD = 11
ACO_TABLE = 0x6000

# blocks laid out by the struct of another name: types file and layout
SHARED_LAYOUTS = {"aco_section1": ("aco", "aco_section"), "aco_section2": ("aco", "aco_section")}


def package_constants(build, types=""):
    text = open(os.path.join(ROOT, "rtl/pkg/wci_cfg_pkg_%s.sv" % build)).read()
    text += open(os.path.join(ROOT, "rtl/pkg/wci_pkg.sv")).read()
    text += types
    constants = {}
    for match in re.finditer(r"localparam\s+(?:int unsigned|bit|int)\s+(\w+)\s*=\s*([^;]+);", text):
        name, value = match.groups()
        value = value.replace("1'b", "").strip()
        try:
            constants[name] = int(eval(expression(value, constants)))
        except Exception:
            pass
    return constants


def expression(text, constants):
    text = text.replace("$clog2", "clog2")
    for name in sorted(constants, key=len, reverse=True):
        text = re.sub(r"\b%s\b" % name, str(constants[name]), text)
    return text


def clog2(value):
    return max(0, (int(value) - 1).bit_length())


TYPE_WIDTHS = {"strategy_t": "STRATEGY_W", "level_t": "LEVEL_W", "electrode_mask_t": "ELECTRODE_COUNT",
               "channel_mask_t": "CHANNEL_COUNT", "sample_t": "SAMPLE_W", "feature_t": "FEATURE_W"}


def dimension_width(dimensions, constants):
    width = 1
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dimensions):
        high = eval(expression(high, dict(constants, clog2=clog2)), {"clog2": clog2})
        low = eval(expression(low, constants), {"clog2": clog2})
        width *= abs(high - low) + 1
    return width


class RegBlock:
    def __init__(self, name, build):
        self.name = name
        self.index = BLOCKS.index(name) if name in BLOCKS else LATER_BLOCKS[name]
        source = SHARED_LAYOUTS.get(name, (name, name))[0]
        text = open(os.path.join(ROOT, "rtl/pkg/wci_%s_types.svh" % source)).read()
        constants = package_constants(build, text)
        body = re.search(r"typedef struct packed \{([^{}]*)\}\s*wci_%s_cfg_t;" % self.layout_name, text).group(1)
        self.fields = []
        for line in body.splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            match = re.match(r"(logic|bit|\w+_t|\w+_e)\s*(signed)?\s*((?:\[[^\]]+\])*)\s*(\w+);", line)
            if not match:
                raise ValueError("cannot parse field: %s" % line)
            kind, _, dimensions, field = match.groups()
            if kind in ("logic", "bit"):
                width = dimension_width(dimensions, constants)
            elif kind in TYPE_WIDTHS:
                width = constants[TYPE_WIDTHS[kind]] * dimension_width(dimensions, constants)
            elif kind.endswith("_e"):
                enum = re.search(r"typedef enum logic \[(\d+):0\][^;]*\}\s*%s;" % kind, text, re.S)
                width = int(enum.group(1)) + 1
            else:
                raise ValueError("unknown field type %s" % kind)
            self.fields.append((field, width))
        self.words = int(re.search(r"%s_CFG_WORDS\s*=\s*(\d+)" % self.layout_name.upper(), text).group(1))
        total = sum(width for _, width in self.fields)
        if total != 32 * self.words:
            raise ValueError("%s block has %d bits for %d words" % (name, total, self.words))
        self.layout = {}
        position = total
        for field, width in self.fields:
            position -= width
            self.layout[field] = (position, width)
        self.reset = self._parse_reset(text, constants)

    @property
    def layout_name(self):
        return SHARED_LAYOUTS.get(self.name, (self.name, self.name))[1]

    def _parse_reset(self, text, constants):
        body = re.search(r"%s_CFG_RESET\s*=\s*'\{(.*?)\};" % self.layout_name.upper(), text, re.S).group(1)
        value = 0
        for match in re.finditer(r"(\w+)\s*:\s*([^,]+?)\s*(?:,|$)", body):
            field, literal = match.groups()
            value = self.set(value, field, literal_value(literal, self.layout[field][1], constants))
        return value

    def set(self, value, field, field_value):
        position, width = self.layout[field]
        mask = ((1 << width) - 1) << position
        return (value & ~mask) | ((int(field_value) & ((1 << width) - 1)) << position)

    def get(self, value, field):
        position, width = self.layout[field]
        return (value >> position) & ((1 << width) - 1)

    def word(self, value, k):
        return (value >> (32 * k)) & 0xFFFFFFFF

    def address(self, k):
        return REG_BLOCK_BASE + REG_BLOCK_STRIDE * self.index + 4 * k


def literal_value(text, width, constants):
    text = text.strip()
    if text in ("'0", "'{default: '0}"):
        return 0
    if text == "'1":
        return (1 << width) - 1
    repeat = re.match(r"\{(\d+)\{(.+)\}\}$", text)
    if repeat:
        count, inner = repeat.groups()
        inner_value = literal_value(inner, 0, constants)
        inner_width = width // int(count)
        value = 0
        for _ in range(int(count)):
            value = (value << inner_width) | inner_value
        return value
    cast = re.match(r"(\d+)'\((.+)\)$", text)
    if cast:
        return int(eval(expression(cast.group(2), constants))) & ((1 << int(cast.group(1))) - 1)
    sized = re.match(r"(\d+)?'[sS]?([bdhBDH])([0-9a-fA-F_]+)$", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    return int(eval(expression(text, constants)))


def blocks(build):
    return {name: RegBlock(name, build) for name in BLOCKS}
