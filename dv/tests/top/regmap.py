"""Register map of mgn_top read from the register tables in doc/regs/."""
import os
import pathlib
import re

WINDOW_BASES = {
    "ctl": 0x0000,
    "fe": 0x1000,
    "snap": 0x2000,
    "cgen": 0x3000,
    "wipe": 0x4000,
    "fft": 0x5000,
    "det": 0x6000,
    "pk": 0x7000,
    "icm": 0x8000,
    "gpc": 0x9000,
    "trk": 0xA000,
    "lpa": 0xB000,
}

ACCESS_TYPES = ("RW", "RO", "WO", "W1C", "W1P")


class Register:
    def __init__(self, window, name, offset, access, reset, fields):
        self.window = window
        self.name = name
        self.offset = offset
        self.address = WINDOW_BASES[window] + offset
        self.access = access
        self.reset = reset
        self.fields = fields

    def __repr__(self):
        return f"{self.window}.{self.name}@0x{self.address:04x}({self.access}, reset {self.reset})"


def _clean(text):
    return re.sub(r"\s+", " ", text.replace("``", "")).strip()


def _parse_int(text):
    text = _clean(text)
    if re.fullmatch(r"0x[0-9A-Fa-f_]+", text):
        return int(text.replace("_", ""), 16)
    if re.fullmatch(r"[0-9]+", text):
        return int(text)
    return None


def _rows(lines):
    """Yield the rows of every list-table as lists of cell texts."""
    row = None
    cell = None
    in_table = False
    for line in lines:
        if line.strip().startswith(".. list-table::"):
            in_table = True
            row = None
            continue
        if not in_table:
            continue
        if line.strip() == "":
            continue
        if not line.startswith("   "):
            if row is not None:
                yield row
            row = None
            in_table = False
            continue
        match = re.match(r"^(\s*)\* - ?(.*)$", line)
        if match:
            if row is not None:
                yield row
            row = [match.group(2)]
            continue
        match = re.match(r"^(\s*)- ?(.*)$", line)
        if match and row is not None:
            row.append(match.group(2))
            continue
        if row is not None and not line.strip().startswith(":"):
            row[-1] += " " + line.strip()
    if row is not None:
        yield row


def parse_window(path):
    """Registers of one window document; a window with no register table gives []."""
    window = pathlib.Path(path).stem
    registers = []
    header = None
    for row in _rows(pathlib.Path(path).read_text().splitlines()):
        cells = [_clean(cell) for cell in row]
        if cells[:4] == ["Offset", "Name", "Access", "Reset"]:
            header = cells
            continue
        if header is None or len(cells) < 4:
            continue
        offset_text, name_text, access, reset_text = cells[:4]
        fields = cells[4] if len(cells) > 4 else ""
        if access not in ACCESS_TYPES:
            raise ValueError(f"{path}: unknown access type {access!r} for {name_text}")
        # a data port onto a memory (cgen MEM_DATA) has no reset value
        reset = None if reset_text == "none" else _parse_int(reset_text)
        if reset is None and reset_text != "none":
            raise ValueError(f"{path}: reset value {reset_text!r} of {name_text} is not a number")
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)([a-z])", offset_text)
        if array:
            base = int(array.group(1), 16)
            stride = int(array.group(2))
            names = re.fullmatch(r"([A-Z0-9_]*?)(\d+) to ([A-Z0-9_]*?)(\d+)", name_text)
            if not names or names.group(1) != names.group(3):
                raise ValueError(f"{path}: cannot expand register array {name_text!r}")
            first, last = int(names.group(2)), int(names.group(4))
            for index in range(first, last + 1):
                registers.append(Register(window, f"{names.group(1)}{index}", base + stride * index,
                                          access, reset, fields))
            continue
        offset = _parse_int(offset_text)
        if offset is None:
            raise ValueError(f"{path}: offset {offset_text!r} of {name_text} is not a number")
        registers.append(Register(window, name_text, offset, access, reset, fields))
    return registers


def load(root=None):
    """Every register of every documented window, keyed by window then name."""
    root = pathlib.Path(root or os.environ.get("MGN_ROOT", "."))
    regmap = {}
    for path in sorted((root / "doc" / "regs").glob("*.rst")):
        if path.stem in WINDOW_BASES:
            regmap[path.stem] = {reg.name: reg for reg in parse_window(path)}
    return regmap


def address(regmap, window, name):
    return regmap[window][name].address
