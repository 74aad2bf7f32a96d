#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : register table against the C register header
# -----------------------------------------------------------------------------
import os
import re
import subprocess
import sys
import tempfile

SPEC = "doc/interface.rst"
HEADER = "sw/dh_regs.h"
WIDTH = 32
FULL = (1 << WIDTH) - 1


class CheckError(Exception):
    pass


def bits(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def hexs(value):
    return f"0x{value:08X}"


# =============================================================================
# Specification tables
# =============================================================================
def simple_tables(lines):
    """Yields (first line number, header cells, rows) of every RST simple table."""
    border = re.compile(r"^=+( +=+)+\s*$")
    i = 0
    while i < len(lines):
        if not border.match(lines[i]):
            i += 1
            continue
        spans = [m.span() for m in re.finditer(r"=+", lines[i])]
        ends = [j for j in range(i + 1, len(lines)) if lines[j].strip() == lines[i].strip()]
        if len(ends) < 2:
            raise CheckError(f"{SPEC}:{i + 1}: table without its closing border")
        head, tail = ends[0], ends[1]
        header = [cell(lines[i + 1], spans, k) for k in range(len(spans))]
        rows = []
        for j in range(head + 1, tail):
            if not lines[j].strip():
                continue
            cells = [cell(lines[j], spans, k) for k in range(len(spans))]
            if cells[0] or not rows:
                rows.append((j + 1, cells))
            else:
                joined = [" ".join(filter(None, pair)) for pair in zip(rows[-1][1], cells)]
                rows[-1] = (rows[-1][0], joined)
        yield i + 1, header, rows
        i = tail + 1


def cell(line, spans, k):
    start = spans[k][0]
    end = spans[k + 1][0] if k + 1 < len(spans) else len(line)
    if start > 0 and len(line) > start and line[start - 1] != " ":
        raise CheckError(f"text crosses a column border: {line.strip()}")
    return line[start:end].strip()


def find_table(tables, header):
    for number, cells, rows in tables:
        if cells == header:
            return number, rows
    raise CheckError(f"{SPEC}: no table with the columns {' '.join(header)}")


def read_parameters(tables):
    _, rows = find_table(tables, ["Parameter", "Default", "Range", "Effect"])
    params = {}
    for number, (name, default, _, _) in rows:
        m = re.fullmatch(r"``(\w+)``", name)
        if not m or not default.isdigit():
            raise CheckError(f"{SPEC}:{number}: parameter row not understood: {name} {default}")
        params[m.group(1)] = int(default)
    return params


# =============================================================================
# Register rows
# =============================================================================
class Register:
    def __init__(self, name, line):
        self.name = name
        self.line = line
        self.offset = None      # function of (n, k)
        self.indices = ""       # "", "n" or "nk"
        self.access = "RW"
        self.reset = None
        self.value = None       # constant contents of a read-only register
        self.fields = {}        # mask -> description
        self.note_reset = False
        self.strides = (0, 0)

    def half(self, suffix, word, fields):
        other = Register(self.name + suffix, self.line)
        other.__dict__.update({k: v for k, v in self.__dict__.items() if k not in ("name", "fields")})
        other.offset = lambda n, k: self.offset(n, k) + word
        other.fields = fields
        return other


def parse_offset(text, number):
    m = re.fullmatch(r"0x([0-9A-Fa-f]+)(?:\+0x([0-9A-Fa-f]+)n)?(?:\+(\d+)k)?", text)
    if not m:
        raise CheckError(f"{SPEC}:{number}: offset not understood: {text}")
    base = int(m.group(1), 16)
    part = int(m.group(2), 16) if m.group(2) else 0
    counter = int(m.group(3)) if m.group(3) else 0
    return (lambda n, k: base + part * n + counter * k), part, counter


def parse_number(text):
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def parse_range(text, number):
    """A bit range [h:l] or [b], or one indexed by p or k such as [4p+2:4p]."""
    m = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if m:
        high = int(m.group(1))
        low = int(m.group(2)) if m.group(2) else high
        if high < low or high >= WIDTH:
            raise CheckError(f"{SPEC}:{number}: bit range [{text}] out of order or too wide")
        return [bits(high, low)]
    term = r"(\d*)([pk])(?:\+(\d+))?"
    m = re.fullmatch(term + ":" + term, text)
    if not m or m.group(2) != m.group(5):
        raise CheckError(f"{SPEC}:{number}: bit range [{text}] not understood")

    def at(scale, offset, index):
        return int(scale or 1) * index + int(offset or 0)

    masks = []
    index = 0
    while at(m.group(1), m.group(3), index) < WIDTH:
        high = at(m.group(1), m.group(3), index)
        low = at(m.group(4), m.group(6), index)
        if high < low:
            raise CheckError(f"{SPEC}:{number}: bit range [{text}] out of order")
        masks.append(bits(high, low))
        index += 1
    return masks


def parse_fields(reg, text, number, registers):
    """Fields of one row, per word of the register (+0, +4)."""
    m = re.match(r"(RO|W1C|W)\.\s*", text)
    if m:
        reg.access = m.group(1)
        text = text[m.end():]

    m = re.fullmatch(r"same bits as (\w+)", text)
    if m:
        if m.group(1) not in registers:
            raise CheckError(f"{SPEC}:{number}: {reg.name} refers to unknown register {m.group(1)}")
        return {0: dict(registers[m.group(1)].fields)}

    # literals are names, so brackets inside them are no bit ranges
    plain = re.sub(r"``[^`]*``", lambda lit: "~" * len(lit.group(0)), text)
    if plain.count("[") != plain.count("]") or "`" in plain:
        raise CheckError(f"{SPEC}:{number}: unbalanced bracket or literal in: {text}")

    words = {}
    constants = {}
    for m in re.finditer(r"\[([^\[\]]*)\]", plain):
        after = plain[m.end():]
        if re.match(r"\s+in\s+\[", after):
            continue
        offset = re.match(r"\s+at\s+\+(\d+)", after)
        word = int(offset.group(1)) if offset else 0
        if word not in (0, 4):
            raise CheckError(f"{SPEC}:{number}: word at +{word} not understood")
        description = re.split(r",|\.\s", text[m.end():])[0].strip()
        if not description or description.startswith("at +"):
            before = text[:m.start()].split(",")[-1].strip()
            description = re.sub(r"\s+in$", "", before) or f"[{m.group(1)}]"
        for mask in parse_range(m.group(1), number):
            taken = words.setdefault(word, {})
            if any(mask & other for other in taken):
                raise CheckError(f"{SPEC}:{number}: {reg.name} lists bits {hexs(mask)} in two fields")
            taken[mask] = description
        value = re.match(r"\s+(0x[0-9A-Fa-f]+)\b", after)
        if value:
            constants[m.group(1)] = (bits_of(m.group(1)), parse_number(value.group(1)))

    if not words:
        if reg.access != "RO":
            raise CheckError(f"{SPEC}:{number}: {reg.name} has no bit range: {text}")
        words = {0: {FULL: text}}
    if constants:
        reg.value = 0
        for low, value in constants.values():
            reg.value |= value << low
    return words


def bits_of(text):
    return int(text.split(":")[-1])


def read_registers(lines, tables, params):
    number, rows = find_table(tables, ["Offset", "Name", "Reset", "Fields"])
    registers = {}
    for line, (offset_text, name_text, reset_text, fields_text) in rows:
        m = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\((n|n,k)\))?", name_text)
        if not m:
            raise CheckError(f"{SPEC}:{line}: register name not understood: {name_text}")
        name, indices = m.group(1), (m.group(2) or "").replace(",", "")
        offset, part_stride, counter_stride = parse_offset(offset_text, line)
        if ("n" in indices) != (part_stride > 0) or ("k" in indices) != (counter_stride > 0):
            raise CheckError(f"{SPEC}:{line}: {name_text} and offset {offset_text} disagree")

        reg = Register(name, line)
        reg.indices = indices
        reg.offset = offset
        reg.strides = (part_stride, counter_stride)
        if reset_text == "RO":
            reg.access = "RO"
        elif reset_text == "see note":
            reg.note_reset = True
        elif re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", reset_text):
            reg.reset = parse_number(reset_text)
        else:
            raise CheckError(f"{SPEC}:{line}: reset value not understood: {reset_text}")

        words = parse_fields(reg, fields_text, line, registers)
        if len(words) == 1 and 0 in words:
            reg.fields = words[0]
            registers[name] = reg
            continue
        # a register of two words is listed as its _LO and _HI halves
        for word, suffix in ((0, "_LO"), (4, "_HI")):
            if not words.get(word):
                raise CheckError(f"{SPEC}:{line}: {name} has no bits at +{word}")
            registers[name + suffix] = reg.half(suffix, word, words[word])

    for reg in registers.values():
        if reg.note_reset:
            reg.reset = note_reset(lines, number, reg, params)
    return registers


def note_reset(lines, table_line, reg, params):
    """Reset given in prose after the table, e.g. 'X resets to reserve 0 and pool cap 8'."""
    text = " ".join(line.strip() for line in lines[table_line:table_line + 80])
    m = re.search(rf"\b{reg.name} resets to ([^.]*)\.", text)
    if not m:
        raise CheckError(f"{SPEC}:{reg.line}: no sentence gives the reset of {reg.name}")
    value = 0
    for item in re.split(r",\s*|\s+and\s+", m.group(1)):
        im = re.fullmatch(r"(.+?)\s+(0x[0-9A-Fa-f]+|\d+|``\w+``)", item.strip())
        if not im:
            raise CheckError(f"{SPEC}:{reg.line}: reset of {reg.name} not understood: {item}")
        label, number = im.group(1), im.group(2).strip("`")
        if number in params:
            number = str(params[number])
        masks = [mask for mask, text in reg.fields.items() if text.endswith(label)]
        if len(masks) != 1:
            raise CheckError(f"{SPEC}:{reg.line}: reset of {reg.name} names no single field: {label}")
        low = (masks[0] & -masks[0]).bit_length() - 1
        value |= parse_number(number) << low
    return value


# =============================================================================
# Header
# =============================================================================
def read_defines(path):
    """Defines as name -> (parameters or None, body, section title)."""
    with open(path) as handle:
        text = re.sub(r"\\\n", " ", handle.read())
    defines = {}
    section = ""
    lines = text.splitlines()
    for i, line in enumerate(lines):
        if re.match(r"/\*\s*=+", line) and i + 1 < len(lines):
            title = re.match(r"\s*\*\s+(\w[^*]*)$", lines[i + 1])
            if title:
                section = title.group(1).strip()
        m = re.match(r"#define\s+(DH_\w+)(\(([^)]*)\))?\s+(.*)$", line)
        if m:
            params = [p.strip() for p in m.group(3).split(",")] if m.group(2) else None
            defines[m.group(1)[3:]] = (params, m.group(4).strip(), section)
    return defines


def evaluate(expressions):
    """Values of C expressions over the header, computed by the C compiler."""
    source = ["#include <stdio.h>", f'#include "{os.path.abspath(HEADER)}"', "int main(void) {"]
    for expression in expressions:
        source.append(f'  printf("%llu\\n", (unsigned long long)({expression}));')
    source += ["  return 0;", "}"]
    with tempfile.TemporaryDirectory() as work:
        program = os.path.join(work, "regs")
        with open(program + ".c", "w") as handle:
            handle.write("\n".join(source) + "\n")
        command = ["cc", "-std=c99", "-Wall", "-Werror", "-o", program, program + ".c"]
        try:
            build = subprocess.run(command, capture_output=True, text=True)
        except FileNotFoundError:
            raise CheckError("missing tool: cc")
        if build.returncode != 0:
            raise CheckError(f"{HEADER} does not compile:\n{build.stderr}")
        run = subprocess.run([program], capture_output=True, text=True, check=True)
    values = [int(v) for v in run.stdout.split()]
    return dict(zip(expressions, values))


# =============================================================================
# Comparison
# =============================================================================
def owner(name, registers):
    """Registers a field define belongs to, by its longest register or group prefix."""
    parts = name.split("_")
    for cut in range(len(parts) - 1, 0, -1):
        prefix = "_".join(parts[:cut])
        if prefix in registers:
            return prefix, [prefix]
        group = sorted(r for r in registers if r.startswith(prefix + "_"))
        if group:
            return prefix, group
    return None, []


def compare(registers, defines, params):
    problems = []
    ports = range(params["NumPorts"])
    partitions = range(params["NumPartitions"])

    if not any(section == "Register offsets" for _, _, section in defines.values()):
        raise CheckError(f"{HEADER}: no section titled Register offsets")

    # which header defines are what
    offsets = {}
    field_defs = []
    for name, (args, body, section) in defines.items():
        if section == "Register offsets":
            if re.search(r"_(BASE|STRIDE|MASK|WIDTH)$", name):
                pass
            elif args is None and re.fullmatch(r"0x[0-9A-Fa-f]+u", body):
                offsets[name] = args
            elif args in (["n"], ["n", "k"]):
                offsets[name] = args
        if name.endswith("_MASK") or re.fullmatch(r"\(1u << \d+\)", body):
            field_defs.append(name)

    for name in offsets:
        if name not in registers:
            problems.append(f"register {name}: in {HEADER}, not in the specification")
    for name, reg in registers.items():
        if name not in offsets:
            problems.append(f"register {name}: in the specification, not in {HEADER}")
        elif offsets[name] != (list(reg.indices) or None):
            problems.append(f"register {name}: indexed by ({','.join(reg.indices)}) in the "
                            f"specification, by ({','.join(offsets[name] or [])}) in {HEADER}")

    # expressions for one compile
    wanted = []
    for name, reg in registers.items():
        if name in offsets and offsets[name] == (list(reg.indices) or None):
            for n, k in index_points(reg, partitions):
                wanted.append(call(name, reg.indices, n, k))
        if f"{name}_RESET" in defines:
            wanted.append(reset_call(f"{name}_RESET", defines, params))
        if constant_define(name, defines):
            wanted.append(f"DH_{name}_VALUE")
    field_values = {}
    for name in field_defs:
        args = defines[name][0]
        if args is None:
            wanted.append(f"DH_{name}")
        elif args == ["p"]:
            prefix, _ = owner(name, registers)
            for p in ports:
                wanted.append(f"DH_{name}({p})")
                if prefix and f"{prefix}_REG" in defines:
                    wanted.append(f"DH_{prefix}_REG({p})")
        else:
            problems.append(f"field define {name}: parameters ({', '.join(args)}) not understood")
    shifts = [name for name, (args, _, _) in defines.items()
              if name.endswith("_SHIFT") and args is None and f"{name[:-6]}_MASK" in defines]
    wanted += [f"DH_{name}" for name in shifts]
    values = evaluate(wanted)

    # offsets
    for name, reg in registers.items():
        if name not in offsets or offsets[name] != (list(reg.indices) or None):
            continue
        for n, k in index_points(reg, partitions):
            got = values[call(name, reg.indices, n, k)]
            if got != reg.offset(n, k):
                spec = reg.offset(n, k)
                problems.append(f"register {name}{point(reg, n, k)}: offset 0x{spec:03X} "
                                f"in the specification, 0x{got:03X} in {HEADER}")

    # reset and constant values
    for name, reg in registers.items():
        reset = f"{name}_RESET"
        if reset in defines:
            got = values[reset_call(reset, defines, params)]
            if reg.reset is None:
                problems.append(f"register {name}: reset {hexs(got)} in {HEADER}, "
                                "none in the specification")
            elif got != reg.reset:
                problems.append(f"register {name}: reset {hexs(reg.reset)} in the specification, "
                                f"{hexs(got)} in {HEADER}")
        elif reg.access in ("RW", "W1C"):
            problems.append(f"register {name}: reset {hexs(reg.reset)} in the specification, "
                            f"no {reset} in {HEADER}")
        if constant_define(name, defines) or reg.value is not None:
            got = values[f"DH_{name}_VALUE"] if constant_define(name, defines) else None
            if got != reg.value:
                spec = hexs(reg.value) if reg.value is not None else "none"
                head = hexs(got) if got is not None else "none"
                problems.append(f"register {name}: value {spec} in the specification, "
                                f"{head} in {HEADER}")

    # field masks, per register
    header_fields = {name: {} for name in registers}
    offset_names = {}
    for name, reg in registers.items():
        if not reg.indices:
            offset_names[reg.offset(0, 0)] = name
    for name in field_defs:
        args = defines[name][0]
        prefix, targets = owner(name, registers)
        if not targets:
            problems.append(f"field define {name}: names no register of the specification")
            continue
        if args is None:
            for target in targets:
                header_fields[target][values[f"DH_{name}"]] = name
        elif args == ["p"]:
            for p in ports:
                target = prefix
                if f"{prefix}_REG" in defines:
                    target = offset_names.get(values[f"DH_{prefix}_REG({p})"])
                if target not in header_fields:
                    problems.append(f"field define {name}({p}): in no register of the specification")
                    continue
                header_fields[target][values[f"DH_{name}({p})"]] = f"{name}({p})"

    for name, reg in registers.items():
        spec, head = reg.fields, header_fields[name]
        for mask in sorted(set(spec) - set(head)):
            if mask != FULL:
                problems.append(f"register {name}: field {hexs(mask)} ({spec[mask]}) "
                                f"in the specification, not in {HEADER}")
        for mask in sorted(set(head) - set(spec)):
            problems.append(f"register {name}: field {hexs(mask)} ({head[mask]}) "
                            f"in {HEADER}, not in the specification")

    # each shift must be the lowest bit of its mask
    for name in shifts:
        mask, shift = values[f"DH_{name[:-6]}_MASK"], values[f"DH_{name}"]
        if mask >> shift & 1 == 0 or mask & ((1 << shift) - 1):
            problems.append(f"field define {name}: {shift} is not the low bit of {hexs(mask)}")
    return problems


def constant_define(name, defines):
    """DH_X_VALUE holds the contents of a constant register, DH_X_VALUE(...) builds a write."""
    return f"{name}_VALUE" in defines and defines[f"{name}_VALUE"][0] is None


def index_points(reg, partitions):
    counters = range(reg.strides[0] // reg.strides[1]) if "k" in reg.indices else [0]
    if "n" not in reg.indices:
        return [(0, 0)]
    return [(n, k) for n in partitions for k in counters]


def call(name, indices, n, k):
    if indices == "nk":
        return f"DH_{name}({n}, {k})"
    if indices == "n":
        return f"DH_{name}({n})"
    return f"DH_{name}"


def point(reg, n, k):
    return "" if not reg.indices else f"({n})" if reg.indices == "n" else f"({n},{k})"


def reset_call(name, defines, params):
    """A reset that takes a parameter, e.g. DH_PART_TRK_RESET(trackers), gets its default."""
    args = defines[name][0]
    if not args:
        return f"DH_{name}"
    values = []
    for arg in args:
        match = [v for p, v in params.items() if p.lower().endswith(arg.lower())]
        if len(match) != 1:
            raise CheckError(f"{HEADER}: no parameter for the argument {arg} of DH_{name}")
        values.append(str(match[0]))
    return f"DH_{name}({', '.join(values)})"


# =============================================================================
# Main
# =============================================================================
def main():
    global SPEC, HEADER
    if len(sys.argv) == 3:
        SPEC, HEADER = sys.argv[1:]
    elif len(sys.argv) != 1:
        print(f"usage: {sys.argv[0]} [specification header]")
        return 2
    try:
        for path in (SPEC, HEADER):
            if not os.path.isfile(path):
                raise CheckError(f"missing file: {path}")
        with open(SPEC) as handle:
            lines = handle.read().splitlines()
        tables = list(simple_tables(lines))
        params = read_parameters(tables)
        for needed in ("NumPorts", "NumPartitions"):
            if needed not in params:
                raise CheckError(f"{SPEC}: parameter {needed} not in the parameter table")
        registers = read_registers(lines, tables, params)
        problems = compare(registers, read_defines(HEADER), params)
    except CheckError as error:
        print(f"check_regs: {error}")
        return 1
    for problem in problems:
        print(f"check_regs: {problem}")
    if problems:
        print(f"check_regs: {len(problems)} differences between {SPEC} and {HEADER}")
        return 1
    print(f"check_regs: {len(registers)} registers agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
