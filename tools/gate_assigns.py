#!/usr/bin/env python3
"""Rewrites the combinational cells of a synthesized netlist as assign statements.

usage: gate_assigns.py NETLIST OUTPUT LIBERTY ..
"""
import gzip
import re
import sys


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_body(text, start):
    depth = 0
    for index in range(text.index("{", start), len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start:index + 1]
    raise ValueError("unbalanced group")


# Output functions of every combinational cell. A cell with a register or
# latch group, or with an output whose function is not given, is left as an
# instance, so it needs a model of its own.
def read_cells(paths):
    cells = {}
    for path in paths:
        text = read_text(path)
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w]+)\"?\s*\)", text):
            body = group_body(text, match.start())
            if re.search(r"\b(ff|latch|ff_bank|latch_bank|statetable)\s*\(", body):
                continue
            outputs = {}
            complete = True
            for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)", body):
                pin_body = group_body(body, pin.start())
                if not re.search(r"direction\s*:\s*\"?output", pin_body):
                    continue
                function = re.search(r"\bfunction\s*:\s*\"([^\"]*)\"", pin_body)
                if function is None:
                    complete = False
                    break
                outputs[pin.group(1)] = function.group(1)
            if complete and outputs:
                cells[match.group(1)] = outputs
    return cells


# Liberty function to Verilog, with each pin replaced by its net
def translate(function, nets, cell):
    tokens = re.findall(r"\w+|[!'*&+|^()]", function)
    position = 0

    def operand():
        nonlocal position
        token = tokens[position]
        position += 1
        if token == "!":
            text = "~" + operand()
        elif token == "(":
            text = "(" + expression() + ")"
            position += 1
        elif token in ("0", "1"):
            text = "1'b" + token
        elif token in nets:
            text = "(" + nets[token] + ")"
        else:
            raise ValueError(f"{cell}: pin {token} of '{function}' is not connected")
        while position < len(tokens) and tokens[position] == "'":
            position += 1
            text = "~" + text
        return text

    def product():
        nonlocal position
        text = operand()
        while position < len(tokens) and tokens[position] not in ("+", "|", "^", ")"):
            if tokens[position] in ("*", "&"):
                position += 1
            text += " & " + operand()
        return text

    def expression():
        nonlocal position
        text = product()
        while position < len(tokens) and tokens[position] in ("+", "|", "^"):
            operator = "^" if tokens[position] == "^" else "|"
            position += 1
            text += f" {operator} " + product()
        return text

    return expression()


# Netlist statements, with escaped names kept whole
# Names may hold a dollar sign after their first character
TOKEN = re.compile(r"\\\S+|\w[\w$]*|'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|\S")


def statements(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    current = []
    for match in TOKEN.finditer(text):
        token = match.group(0)
        current.append(token)
        if token == ";" or token in ("endmodule",):
            yield current
            current = []
    if current:
        yield current


def join(tokens):
    text = ""
    for token in tokens:
        if token.startswith("\\"):
            text += token + " "
        elif token.startswith("'") and text.endswith(" "):
            text = text[:-1] + token
        else:
            text += token
            if token in (",", ";") or re.match(r"\w", token):
                text += " "
    # An escaped name ends at white space, so its space stays
    return text if tokens and tokens[-1].startswith("\\") else text.rstrip()


def connections(tokens, cell):
    # NAME ( .PIN ( NET ) , .. ) ;
    nets = {}
    index = tokens.index("(")
    while index < len(tokens):
        if tokens[index] == ".":
            pin = tokens[index + 1]
            if tokens[index + 2] != "(":
                raise ValueError(f"{cell}: unexpected connection of {pin}")
            depth = 0
            net = []
            index += 2
            while True:
                token = tokens[index]
                depth += {"(": 1, ")": -1}.get(token, 0)
                if depth == 0:
                    break
                if not (token == "(" and depth == 1):
                    net.append(token)
                index += 1
            if net:
                nets[pin] = join(net)
        index += 1
    return nets


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__.strip())
    netlist, output, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    cells = read_cells(libraries)
    if not cells:
        sys.exit("gate-assigns: no combinational cell in the libraries")
    rewritten = kept = 0
    with open(output, "w") as out:
        for tokens in statements(read_text(netlist)):
            cell = tokens[0]
            if cell in cells and len(tokens) > 2 and tokens[2] == "(":
                nets = connections(tokens, cell)
                for pin, function in cells[cell].items():
                    if pin in nets:
                        out.write(f"  assign {nets[pin]} = {translate(function, nets, cell)};\n")
                rewritten += 1
            else:
                if re.match(r"\w+_ASAP7_75t_R$", cell):
                    kept += 1
                out.write(join(tokens) + "\n")
    print(f"gate-assigns: {rewritten} cells written as assigns, {kept} cell instances kept")


if __name__ == "__main__":
    main()
