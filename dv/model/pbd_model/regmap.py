"""Register offsets read from the C register header."""

import os
import re

DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*(//.*|/\*.*)?$")
SUFFIX = re.compile(r"(?<=[0-9a-fA-F])[uUlL]+\b")
CAST = re.compile(r"\(\s*(?:uint\d+_t|unsigned(?: int| long)*|int)\s*\)")

# Names the testbench itself uses while the test runs
TB_NAMES = [
    "ID",
    "CONTROL",
    "STATUS",
    "IRQ_STATUS",
    "IRQ_ENABLE",
    "DESC_PRODUCER",
    "DESC_CONSUMER",
    "REPORT_PRODUCER",
    "REPORT_CONSUMER",
    "MAX_LATENCY",
    "FRAME_PERIOD",
    "FRAME_REFERENCE_LO",
    "FRAME_REFERENCE_HI",
    "SAMPLES_DROPPED",
    "PAGES_IN_USE",
    "REPORTS_DISCARDED",
    "DESC_BASE_LO",
    "DESC_BASE_HI",
    "DESC_SIZE_LOG2",
    "REPORT_BASE_LO",
    "REPORT_BASE_HI",
    "REPORT_SIZE_LOG2",
]

# Other spellings of register names, tried when the first is absent
ALIASES = {
    "CONTROL": ["CTRL"],
    "FRAME_REFERENCE_LO": ["FRAME_REF_LO"],
    "FRAME_REFERENCE_HI": ["FRAME_REF_HI"],
    "SAMPLES_DROPPED": ["DROPPED_SAMPLES"],
}

# Strides of the register arrays in the register map, for headers that give only a base
ARRAY_STRIDES = {"UW_LENGTH": 4, "UW_SYMBOLS": 4, "APSK_RATIO": 4, "APSK_LABELS_LO": 8, "APSK_LABELS_HI": 8, "REPORT_COUNT": 4}


class RegisterMap:
    """Evaluates the header's object-like and function-like macros with a PBD_ prefix."""

    def __init__(self, header_path, prefix="PBD_"):
        if not os.path.exists(header_path):
            raise FileNotFoundError(f"register header {header_path} not found")
        self.prefix = prefix
        self.macros = {}
        with open(header_path) as handle:
            for line in handle:
                match = DEFINE.match(line)
                if match:
                    name, _, arguments, body = match.group(1), match.group(2), match.group(3), match.group(4)
                    parameters = [item.strip() for item in arguments.split(",")] if arguments else None
                    self.macros[name] = (parameters, body)

    def spelling(self, name):
        """The header's spelling of a register or field name."""
        for candidate in [name] + ALIASES.get(name, []):
            if self.prefix + candidate in self.macros:
                return candidate
        for register, others in ALIASES.items():
            if name.startswith(register + "_"):
                for other in others:
                    candidate = other + name[len(register):]
                    if self.prefix + candidate in self.macros:
                        return candidate
        return name

    def has(self, name):
        return self.prefix + self.spelling(name) in self.macros

    def value(self, name, *arguments):
        return self._evaluate(self.prefix + self.spelling(name), arguments)

    def _evaluate(self, full_name, arguments):
        parameters, body = self.macros[full_name]
        expression = CAST.sub("", SUFFIX.sub("", body))
        if parameters:
            if len(parameters) != len(arguments):
                raise ValueError(f"{full_name} takes {len(parameters)} arguments")
            for parameter, argument in zip(parameters, arguments):
                expression = re.sub(rf"\b{parameter}\b", f"({int(argument)})", expression)
        elif arguments:
            raise ValueError(f"{full_name} takes no index")

        def expand(match):
            word = match.group(0)
            if word in self.macros and self.macros[word][0] is None:
                return f"({self._evaluate(word, ())})"
            return word

        expression = re.sub(r"\b[A-Za-z_]\w*\b", expand, expression)
        return int(eval(expression, {"__builtins__": {}}, {}))

    def address(self, name, *index):
        """Offset of a register, or of element index of a register array."""
        full_name = self.prefix + self.spelling(name)
        if full_name not in self.macros:
            raise KeyError(f"register header lacks {name}")
        parameters = self.macros[full_name][0]
        if parameters is None and index:
            return self.value(name) + ARRAY_STRIDES[name] * index[0]
        return self.value(name, *index)

    def uw_word_index(self, entry, word):
        """Index arguments of a UW word, for a header that indexes by entry and word or by word."""
        parameters = self.macros[self.prefix + "UW_SYMBOLS"][0]
        return (entry, word) if parameters and len(parameters) == 2 else (8 * entry + word,)

    def field(self, register, name):
        for candidate in (f"{register}_{name}", f"{register}_{name}_MASK", f"{register}_{name}_BIT"):
            if self.has(candidate):
                value = self.value(candidate)
                if candidate.endswith("_BIT") and value < 32:
                    return 1 << value
                return value
        raise KeyError(f"no field {register}.{name} in the register header")

    def program(self):
        return Program(self)

    def tb_names(self):
        """Every object-like macro without its prefix, plus the idle bit, for the testbench."""
        missing = [name for name in TB_NAMES if not self.has(name)]
        if missing:
            raise KeyError(f"register header lacks {missing}")
        lines = []
        for full_name, (parameters, _) in sorted(self.macros.items()):
            if parameters is None and full_name.startswith(self.prefix):
                try:
                    lines.append(f"{full_name[len(self.prefix):]} {self._evaluate(full_name, ()):x}")
                except (SyntaxError, NameError, TypeError, ValueError):
                    continue
        for name in TB_NAMES:
            lines.append(f"{name} {self.address(name):x}")
        lines.append(f"STATUS_IDLE {self.field('STATUS', 'IDLE'):x}")
        lines.append(f"UNDEFINED_ADDRESS {0x07FC:x}")
        if self.has("REPORT_COUNT"):
            lines.append(f"REPORT_COUNT_BASE {self.address('REPORT_COUNT', 0):x}")
        return "\n".join(lines) + "\n"


class Program:
    """APB access list that the testbench plays in order."""

    def __init__(self, registers):
        self.registers = registers
        self.lines = []

    def write(self, name, value, *index):
        self.lines.append(f"W {self.registers.address(name, *index):x} {value & 0xFFFFFFFF:x}")

    def check(self, name, value, mask=0xFFFFFFFF, *index):
        self.lines.append(f"R {self.registers.address(name, *index):x} {value & 0xFFFFFFFF:x} {mask:x}")

    def error(self, address):
        self.lines.append(f"E {address:x}")

    def text(self):
        return "\n".join(self.lines) + "\n"
