#!/usr/bin/env python3
# =============================================================================
# jmasm.py : assembler for program store sources
# =============================================================================
"""Assembles a .jmp program source into the .hex file that the testbench loads.

Usage: jmasm.py SOURCE.jmp [OUTPUT.hex]

Source lines (a '#' starts a comment):
  const NAME VALUE
  class CLASS entry CHANNEL:STATE new CHANNEL:STATE
  [@INDEX] MATCH... => ACTION...

Entries take consecutive indices in file order unless '@INDEX' is given, so an
earlier line wins over a later one that also matches.

Match fields: chan= state= event= eop= z= c= n= v= port= flow= l3= l4=
class=VALUE/MASK, data="text" (ASCII, '?' matches any byte) or data=hex
(two digits a byte, 'x' for a free nibble), both from window byte 0, and
byteK=VALUE for window byte K.

Action fields: next= event= goto=C call=C call=flow return
seek=hold|end|forward:N|absolute:N|l3:N|l4:N|payload:N|reg:N
op=add|sub|and|or|xor|shl|shr|mov|cmp|tst|keep|drop|snap|event|timeout|finish
dest= a= b= (registers F0-F15, T0-T15, G0-G15, win.hi, win.lo, len,
off, l3, l4, payload, port, time.lo, time.hi, class, searches; a number is the
immediate), ring=N|hash,
shift=N (timeout), imm=N.
"""

import os
import sys

L3 = {"other": 0, "ipv4": 1, "ipv6": 2, "malformed": 3}
L4 = {"none": 0, "tcp": 1, "udp": 2, "other": 3}
CHAN_OPS = {"stay": 0, "goto": 1, "call": 2, "return": 3}
SEEKS = {"hold": 0, "forward": 1, "absolute": 2, "l3": 3, "l4": 4, "payload": 5, "reg": 6, "end": 7}
OPCODES = {"nop": 0, "add": 1, "sub": 2, "and": 3, "or": 4, "xor": 5, "shl": 6, "shr": 7, "mov": 8, "cmp": 9,
           "tst": 10, "keep": 16, "drop": 17, "snap": 18, "event": 19, "timeout": 20, "finish": 21}
SOURCES = {"win.hi": 0x31, "win.lo": 0x32, "len": 0x33, "off": 0x34, "l3": 0x35, "l4": 0x36, "payload": 0x37,
           "port": 0x38, "time.lo": 0x39, "time.hi": 0x3A, "class": 0x3B, "searches": 0x3C}
FLOW_CHANNEL = 0xFFF

# Search key fields: (low bit, width), 112 bits in all
KEY = {"data": (48, 64), "state": (36, 12), "chan": (24, 12), "class": (12, 12), "event": (8, 4), "z": (7, 1),
       "c": (6, 1), "n": (5, 1), "v": (4, 1), "eop": (3, 1), "port": (1, 2), "flow": (0, 1)}

# Action fields: (low bit, width), 96 bits in all
ACTION = {"next_state": (84, 12), "next_channel": (72, 12), "next_event": (68, 4), "chan_op": (66, 2),
          "seek_op": (63, 3), "seek_amount": (49, 14), "opcode": (44, 5), "dest": (38, 6), "src_a": (32, 6),
          "src_b": (26, 6), "immediate": (2, 24)}


class AsmError(Exception):
    pass


def number(text, consts):
    text = consts.get(text, text)
    try:
        return int(str(text), 0)
    except ValueError:
        raise AsmError("not a number: %s" % text)


def put(word, fields, name, value):
    low, width = fields[name]
    if value < 0 or value >= (1 << width):
        raise AsmError("%s = %d does not fit in %d bits" % (name, value, width))
    mask = ((1 << width) - 1) << low
    return (word & ~mask) | (value << low)


def split_fields(text):
    """Splits on blanks outside double quotes."""
    fields, current, quoted = [], "", False
    for char in text:
        if char == '"':
            quoted = not quoted
        if char.isspace() and not quoted:
            if current:
                fields.append(current)
            current = ""
        else:
            current += char
    if current:
        fields.append(current)
    return fields


def strip_comment(line):
    quoted = False
    for position, char in enumerate(line):
        if char == '"':
            quoted = not quoted
        elif char == "#" and not quoted:
            return line[:position]
    return line


def data_field(text):
    """Window bytes from byte 0: returns (value, mask) of the 64-bit data field."""
    value, mask = 0, 0
    if text.startswith('"'):
        body = text.strip('"').encode().decode("unicode_escape")
        if len(body) > 8:
            raise AsmError("data string longer than 8 bytes: %s" % text)
        for index, char in enumerate(body):
            if char != "?":
                shift = 56 - 8 * index
                value |= ord(char) << shift
                mask |= 0xFF << shift
        return value, mask
    digits = text.lower().removeprefix("0x")
    if len(digits) > 16 or len(digits) % 2:
        raise AsmError("data needs whole bytes, at most 8: %s" % text)
    for index, digit in enumerate(digits):
        if digit not in "x?":
            shift = 60 - 4 * index
            value |= int(digit, 16) << shift
            mask |= 0xF << shift
    return value, mask


def operand(text, consts, immediate):
    text = text.strip()
    if text[0].isdigit() or text[0] == "-" or text in consts:
        return 0x30, number(text, consts)
    upper = text.upper()
    for prefix, base in (("F", 0x00), ("T", 0x10), ("G", 0x20)):
        if upper.startswith(prefix) and upper[1:].isdigit() and int(upper[1:]) < 16:
            return base + int(upper[1:]), immediate
    if text.lower() in SOURCES:
        return SOURCES[text.lower()], immediate
    raise AsmError("unknown operand %s" % text)


def assemble_match(fields, consts):
    value, mask = 0, 0
    for field in fields:
        name, _, text = field.partition("=")
        if name == "data":
            data_value, data_mask = data_field(text)
            value |= data_value << 48
            mask |= data_mask << 48
        elif name.startswith("byte") and name[4:].isdigit():
            index = int(name[4:])
            shift = 48 + 56 - 8 * index
            value |= number(text, consts) << shift
            mask |= 0xFF << shift
        elif name == "class":
            class_value, _, class_mask = text.partition("/")
            value = put(value, KEY, "class", number(class_value, consts))
            mask = put(mask, KEY, "class", number(class_mask, consts) if class_mask else 0xFFF)
        elif name == "l3":
            value |= L3[text] << (12 + 8)
            mask |= 0x3 << (12 + 8)
        elif name == "l4":
            value |= L4[text] << (12 + 6)
            mask |= 0x3 << (12 + 6)
        elif name in KEY:
            value = put(value, KEY, name, number(text, consts))
            mask = put(mask, KEY, name, (1 << KEY[name][1]) - 1)
        else:
            raise AsmError("unknown match field %s" % field)
    return value, mask


def assemble_action(fields, consts):
    word = 0
    immediate = None

    def set_immediate(new):
        nonlocal immediate
        if immediate is not None and immediate != new:
            raise AsmError("two immediates in one action")
        immediate = new

    names = [field.partition("=")[0] for field in fields]
    for name in set(names):
        if names.count(name) > 1:
            raise AsmError("field %s given twice" % name)
    for field in fields:
        name, _, text = field.partition("=")
        if name == "next":
            word = put(word, ACTION, "next_state", number(text, consts))
        elif name == "event":
            word = put(word, ACTION, "next_event", number(text, consts))
        elif name in ("goto", "call"):
            channel = FLOW_CHANNEL if text == "flow" else number(text, consts)
            word = put(word, ACTION, "chan_op", CHAN_OPS[name])
            word = put(word, ACTION, "next_channel", channel)
        elif name == "return":
            word = put(word, ACTION, "chan_op", CHAN_OPS["return"])
        elif name == "seek":
            kind, _, amount = text.partition(":")
            word = put(word, ACTION, "seek_op", SEEKS[kind])
            word = put(word, ACTION, "seek_amount", number(amount, consts) if amount else 0)
        elif name == "op":
            word = put(word, ACTION, "opcode", OPCODES[text])
        elif name in ("dest", "a", "b"):
            address, new = operand(text, consts, None)
            if new is not None:
                set_immediate(new)
            word = put(word, ACTION, {"dest": "dest", "a": "src_a", "b": "src_b"}[name], address)
        elif name == "ring":
            set_immediate(0x10 if text == "hash" else number(text, consts))
        elif name in ("shift", "imm"):
            set_immediate(number(text, consts))
        else:
            raise AsmError("unknown action field %s" % field)
    if immediate is not None:
        word = put(word, ACTION, "immediate", immediate & 0xFFFFFF)
    return word


def class_index(text, consts):
    if "." in text:
        l3, l4 = text.split(".")
        return L3[l3] * 4 + L4[l4]
    return number(text, consts)


def frame(text, consts):
    channel, _, state = text.partition(":")
    channel = FLOW_CHANNEL if channel == "flow" else number(channel, consts)
    return channel, number(state, consts)


def assemble(path):
    consts, classes, entries = {}, [], {}
    next_index = 0
    with open(path) as source:
        for line_number, raw in enumerate(source, 1):
            line = strip_comment(raw).strip()
            if not line:
                continue
            try:
                fields = split_fields(line)
                if fields[0] == "const":
                    consts[fields[1]] = str(number(fields[2], consts))
                elif fields[0] == "class":
                    if len(fields) != 6 or fields[2] != "entry" or fields[4] != "new":
                        raise AsmError("class CLASS entry CHANNEL:STATE new CHANNEL:STATE")
                    classes.append((class_index(fields[1], consts), frame(fields[3], consts),
                                    frame(fields[5], consts)))
                else:
                    if fields[0].startswith("@"):
                        next_index = number(fields[0][1:], consts)
                        fields = fields[1:]
                    if "=>" not in fields:
                        raise AsmError("entry without '=>'")
                    split = fields.index("=>")
                    if next_index in entries:
                        raise AsmError("entry %d given twice" % next_index)
                    if next_index > 511:
                        raise AsmError("more than 512 entries")
                    value, mask = assemble_match(fields[:split], consts)
                    entries[next_index] = (value, mask, assemble_action(fields[split + 1:], consts))
                    next_index += 1
            except (AsmError, KeyError, IndexError) as error:
                raise SystemExit("%s:%d: %s" % (path, line_number, error))
    return classes, entries


def main(argv):
    if len(argv) not in (2, 3):
        raise SystemExit(__doc__)
    source = argv[1]
    output = argv[2] if len(argv) == 3 else os.path.splitext(source)[0] + ".hex"
    classes, entries = assemble(source)
    with open(output, "w") as out:
        out.write("# generated by dv/programs/jmasm.py from %s; do not edit\n" % os.path.basename(source))
        for index, entry, new_flow in classes:
            out.write("class %x %03x %03x %03x %03x\n" % (index, entry[0], entry[1], new_flow[0], new_flow[1]))
        for index in sorted(entries):
            value, mask, action = entries[index]
            out.write("entry %03x %028x %028x %024x\n" % (index, value, mask, action))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
