"""Register map, fields, interrupt causes and link states, read from the tables of doc/interface.rst."""

import dataclasses
import pathlib
import re


@dataclasses.dataclass
class Field:
    name: str
    low: int
    width: int
    reset: int = 0

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low

    def get(self, value):
        return (value >> self.low) & ((1 << self.width) - 1)

    def put(self, value, field_value):
        return (value & ~self.mask) | ((field_value << self.low) & self.mask)


@dataclasses.dataclass
class Register:
    name: str
    offset: int
    access: str
    reset: int
    fields: dict = dataclasses.field(default_factory=dict)

    def __getitem__(self, name):
        return self.fields[name]


class RegisterMapError(Exception):
    pass


@dataclasses.dataclass
class RegisterMap:
    registers: dict
    causes: dict
    link_states: dict

    def __getitem__(self, name):
        if name not in self.registers:
            raise RegisterMapError(f"register {name} is not in doc/interface.rst")
        return self.registers[name]

    def cause(self, name):
        if name not in self.causes:
            raise RegisterMapError(f"interrupt cause {name} is not in doc/interface.rst")
        return self.causes[name]

    def by_offset(self):
        return sorted(self.registers.values(), key=lambda item: item.offset)


def _literal(text):
    return re.sub(r"``([^`]*)``", r"\1", text).strip()


def _number(text):
    text = _literal(text).replace("_", "")
    match = re.fullmatch(r"0x([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(1), 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def _tables(text):
    """Every list-table of the document as (title, header cells, rows of cells)."""
    lines = text.splitlines()
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"^\s*\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        title = _literal(match.group(1))
        rows, current = [], None
        index += 1
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
            cell = lines[index].strip()
            if cell.startswith("* - "):
                current = [cell[4:].strip()]
                rows.append(current)
            elif cell == "* -":
                current = [""]
                rows.append(current)
            elif cell.startswith("- ") and current is not None:
                current.append(cell[2:].strip())
            elif cell == "-" and current is not None:
                current.append("")
            elif cell and current is not None and not cell.startswith(":"):
                current[-1] = (current[-1] + " " + cell).strip()
            index += 1
        if rows:
            tables.append((title, [c.lower() for c in rows[0]], rows[1:]))
    return tables


def _bits(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", _literal(text))
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def load(root):
    path = pathlib.Path(root) / "doc" / "interface.rst"
    if not path.exists():
        raise RegisterMapError("doc/interface.rst is missing, so the register map is unknown")
    text = path.read_text()
    tables = _tables(text)

    # register map, with the active block given as one row over a range of offsets
    registers = {}
    for title, header, rows in tables:
        if title.lower() != "register map":
            continue
        for offset_text, name_text, access, reset_text, *_ in rows:
            offsets = [_number(x) for x in re.findall(r"0x[0-9a-fA-F]+", offset_text)]
            names = re.findall(r"``([A-Z0-9_]+)``", name_text)
            access = _literal(access).upper()
            for number, name in enumerate(names):
                registers[name] = Register(name, offsets[0] + 4 * number, access, _number(reset_text)
                                           if _number(reset_text) is not None else -1)
    if not registers:
        raise RegisterMapError("doc/interface.rst has no table titled Register map")
    for name, register in registers.items():
        if register.reset < 0 and name.startswith("ACTIVE_") and "CFG_" + name[7:] in registers:
            register.reset = registers["CFG_" + name[7:]].reset

    # field tables have a register column; configuration fields also describe the active copy
    for title, header, rows in tables:
        if "register" not in header or "bits" not in header or "field" not in header:
            continue
        column = {name: header.index(name) for name in header}
        for row in rows:
            owner = _literal(row[column["register"]])
            name = _literal(row[column["field"]])
            reset = _number(row[column["reset"]]) if "reset" in column else 0
            if " of lane i" in name:
                expanded = []
                for lane in range(4):
                    bits = re.sub(r"(\d*)i", lambda m: str(int(m.group(1) or 1) * lane),
                                  _literal(row[column["bits"]]))
                    bits = re.sub(r"(\d+)\+(\d+)", lambda m: str(int(m.group(1)) + int(m.group(2))), bits)
                    expanded.append((f"{name.split()[0]}{lane}", bits))
            else:
                expanded = [(name.split()[0], _literal(row[column["bits"]]))]
            for field_name, bits_text in expanded:
                bits = _bits(bits_text)
                if bits is None or owner not in registers:
                    continue
                targets = [owner] + (["ACTIVE_" + owner[4:]] if owner.startswith("CFG_") else [])
                for target in targets:
                    if target in registers:
                        registers[target].fields[field_name] = Field(field_name, bits[0], bits[1], reset or 0)

    causes = {}
    for title, header, rows in tables:
        if title.lower().startswith("interrupt causes"):
            for row in rows:
                causes[_literal(row[1])] = int(_literal(row[0]))

    states = {}
    match = re.search(r"The link states are (.*?)\.\s", text, re.S)
    if match:
        for number, name in re.findall(r"(\d+) ([a-zA-Z][a-zA-Z ()]*?)(?:,| and |$)", match.group(1).replace("\n", " ")):
            states[name.strip()] = int(number)
    return RegisterMap(registers, causes, states)
