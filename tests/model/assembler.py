"""Two-pass assembler for the 14-bit instruction table of "PIC16FCORE Extended - a PIC16F
microcontroller core in VHDL": labels, EQU, ORG, DW, `f,d` and `f,b` operand forms, and
INCLUDE "file" (one level, from include_dir) for routines that programs share.
assemble(text) returns a list of words indexed by address (gaps filled with fill_word)."""

import re
from pathlib import Path

PROGRAM_WORDS = 2048
WORD_MASK = 0x3FFF

# Byte-oriented group: mnemonic -> insn[11:8]
BYTE_OPS = {
    "SUBWF": 0x2, "DECF": 0x3, "IORWF": 0x4, "ANDWF": 0x5, "XORWF": 0x6, "ADDWF": 0x7,
    "MOVF": 0x8, "COMF": 0x9, "INCF": 0xA, "DECFSZ": 0xB, "RRF": 0xC, "RLF": 0xD,
    "SWAPF": 0xE, "INCFSZ": 0xF,
}
BIT_OPS = {"BCF": 0x0, "BSF": 0x1, "BTFSC": 0x2, "BTFSS": 0x3}
# Literal group: mnemonic -> insn[13:8] base
LITERAL_OPS = {
    "MOVLW": 0x30, "RETLW": 0x34, "IORLW": 0x38, "ANDLW": 0x39, "XORLW": 0x3A,
    "SUBLW": 0x3C, "ADDLW": 0x3E,
}
FIXED_OPS = {"NOP": 0x0000, "RETURN": 0x0008, "RETFIE": 0x0009, "CLRW": 0x0100}
DESTINATIONS = {"W": 0, "F": 1}


class AssemblyError(ValueError):
    """Raised with the line number and text of the offending source line."""


def _split_operands(text):
    return [part.strip() for part in text.split(",")] if text.strip() else []


def _evaluate(expression, symbols, here, line_number):
    """Integer expression: numbers (0x, 0b, decimal, 'c'), symbols, $, + - * ( )."""
    def number(token):
        if token == "$":
            return here
        if re.fullmatch(r"'.'", token):
            return ord(token[1])
        if re.fullmatch(r"0[xX][0-9a-fA-F]+|0[bB][01]+|[0-9]+", token):
            return int(token, 0)
        if re.fullmatch(r"[0-9a-fA-F]+[hH]", token):
            return int(token[:-1], 16)
        key = token.upper()
        if key in symbols:
            return symbols[key]
        raise AssemblyError(f"line {line_number}: unknown symbol {token!r}")

    tokens = re.findall(
        r"'.'|\$|[A-Za-z_][A-Za-z0-9_]*|0[xXbB][0-9a-fA-F]+|[0-9a-fA-F]+[hH]|\d+|[-+*()]",
        expression)
    if not tokens or "".join(tokens) != re.sub(r"\s+", "", expression):
        raise AssemblyError(f"line {line_number}: bad expression {expression!r}")
    position = 0

    def expression_value():
        nonlocal position
        result = term_value()
        while position < len(tokens) and tokens[position] in "+-":
            operator = tokens[position]
            position += 1
            operand = term_value()
            result = result + operand if operator == "+" else result - operand
        return result

    def term_value():
        nonlocal position
        result = factor_value()
        while position < len(tokens) and tokens[position] == "*":
            position += 1
            result *= factor_value()
        return result

    def factor_value():
        nonlocal position
        if position >= len(tokens):
            raise AssemblyError(f"line {line_number}: bad expression {expression!r}")
        token = tokens[position]
        position += 1
        if token == "-":
            return -factor_value()
        if token == "(":
            result = expression_value()
            if position >= len(tokens) or tokens[position] != ")":
                raise AssemblyError(f"line {line_number}: missing ) in {expression!r}")
            position += 1
            return result
        return number(token)

    result = expression_value()
    if position != len(tokens):
        raise AssemblyError(f"line {line_number}: bad expression {expression!r}")
    return result


def _parse_lines(text, include_dir=None, including=None):
    """Yield (line_number, label, mnemonic, operand text); an included file's lines are
    numbered "N of FILE"."""
    for number, raw in enumerate(text.splitlines(), start=1):
        line_number = f"{number} of {including}" if including else number
        line = raw.split(";", 1)[0].strip()
        if not line:
            continue
        label = None
        match = re.match(r"([A-Za-z_][A-Za-z0-9_]*)\s*:\s*(.*)$", line)
        if match:
            label, line = match.group(1), match.group(2).strip()
        if not line:
            yield line_number, label, None, ""
            continue
        parts = line.split(None, 1)
        # "NAME EQU value" defines a symbol
        if len(parts) == 2 and parts[1].upper().startswith("EQU"):
            yield line_number, None, "EQU", parts[0] + "," + parts[1][3:].strip()
            continue
        if parts[0].upper() == "INCLUDE":
            if label:
                yield line_number, label, None, ""
            yield from _include(parts[1] if len(parts) > 1 else "", include_dir, including,
                                line_number)
            continue
        yield line_number, label, parts[0].upper(), parts[1] if len(parts) > 1 else ""


def _include(operand_text, include_dir, including, line_number):
    """The lines of INCLUDE "name": a file in include_dir, itself without INCLUDE."""
    match = re.fullmatch(r'"([^"]+)"', operand_text.strip())
    if not match:
        raise AssemblyError(f'line {line_number}: INCLUDE takes "file"')
    if including:
        raise AssemblyError(f"line {line_number}: INCLUDE inside an included file")
    if include_dir is None:
        raise AssemblyError(f"line {line_number}: INCLUDE without an include folder")
    path = Path(include_dir) / match.group(1)
    if not path.is_file():
        raise AssemblyError(f"line {line_number}: no file {path}")
    yield from _parse_lines(path.read_text(), include_dir, path.name)


def _encode(mnemonic, operands, symbols, here, line_number):
    def value(index, limit, name):
        if index >= len(operands):
            raise AssemblyError(f"line {line_number}: {mnemonic} needs {name}")
        result = _evaluate(operands[index], symbols, here, line_number)
        if not 0 <= result < limit:
            raise AssemblyError(f"line {line_number}: {name} {result:#x} out of range")
        return result

    def expect_count(count):
        if len(operands) != count:
            raise AssemblyError(f"line {line_number}: {mnemonic} takes {count} operand(s)")

    def destination(index):
        if index >= len(operands):
            return 1  # the usual default: result to f
        token = operands[index].upper()
        if token in DESTINATIONS:
            return DESTINATIONS[token]
        return value(index, 2, "destination")

    if mnemonic in FIXED_OPS:
        expect_count(0)
        return FIXED_OPS[mnemonic]
    if mnemonic == "MOVWF":
        expect_count(1)
        return 0x0080 | value(0, 128, "f")
    if mnemonic == "CLRF":
        expect_count(1)
        return 0x0180 | value(0, 128, "f")
    if mnemonic == "MOVLB":
        expect_count(1)
        return 0x0040 | value(0, 32, "bank")
    if mnemonic in BYTE_OPS:
        if len(operands) not in (1, 2):
            raise AssemblyError(f"line {line_number}: {mnemonic} takes f[,d]")
        return (BYTE_OPS[mnemonic] << 8) | (destination(1) << 7) | value(0, 128, "f")
    if mnemonic in BIT_OPS:
        expect_count(2)
        return 0x1000 | (BIT_OPS[mnemonic] << 10) | (value(1, 8, "bit") << 7) | value(0, 128, "f")
    if mnemonic in ("CALL", "GOTO"):
        expect_count(1)
        return (0x2000 if mnemonic == "CALL" else 0x2800) | value(0, PROGRAM_WORDS, "address")
    if mnemonic in LITERAL_OPS:
        expect_count(1)
        literal = _evaluate(operands[0], symbols, here, line_number)
        if not -128 <= literal <= 255:
            raise AssemblyError(f"line {line_number}: literal {literal} out of range")
        return (LITERAL_OPS[mnemonic] << 8) | (literal & 0xFF)
    raise AssemblyError(f"line {line_number}: unknown mnemonic {mnemonic}")


def assemble_with_symbols(text, fill_word=0x0000, include_dir=None):
    """Return (words, symbols, used_addresses); words covers 0 .. highest used address."""
    lines = list(_parse_lines(text, include_dir))
    symbols = {}
    # Pass 1: addresses of labels, values of EQU
    address = 0
    for line_number, label, mnemonic, operand_text in lines:
        if label:
            if label.upper() in symbols:
                raise AssemblyError(f"line {line_number}: {label} defined twice")
            symbols[label.upper()] = address
        if mnemonic == "EQU":
            name, expression = operand_text.split(",", 1)
            symbols[name.upper()] = _evaluate(expression, symbols, address, line_number)
        elif mnemonic == "ORG":
            address = _evaluate(operand_text, symbols, address, line_number)
        elif mnemonic == "DW":
            address += len(_split_operands(operand_text))
        elif mnemonic is not None:
            address += 1
    # Pass 2: encode
    image = {}
    address = 0
    for line_number, _label, mnemonic, operand_text in lines:
        if mnemonic in (None, "EQU"):
            continue
        if mnemonic == "ORG":
            address = _evaluate(operand_text, symbols, address, line_number)
            continue
        if mnemonic == "DW":
            words = [_evaluate(item, symbols, address, line_number) & WORD_MASK
                     for item in _split_operands(operand_text)]
        else:
            words = [_encode(mnemonic, _split_operands(operand_text), symbols, address,
                             line_number)]
        for word in words:
            if not 0 <= address < PROGRAM_WORDS:
                raise AssemblyError(
                    f"line {line_number}: address {address:#x} outside program memory")
            if address in image:
                raise AssemblyError(f"line {line_number}: address {address:#x} assembled twice")
            image[address] = word
            address += 1
    size = max(image) + 1 if image else 0
    words = [image.get(index, fill_word) for index in range(size)]
    return words, symbols, set(image)


def assemble(text, fill_word=0x0000, include_dir=None):
    """Assemble source text to a list of 14-bit words, index = program address."""
    return assemble_with_symbols(text, fill_word, include_dir)[0]
