#!/usr/bin/env python3
"""List every register written in a clocked always block without an asynchronous reset."""

import argparse
import pathlib
import re
import sys

TOKEN = re.compile(
    r"`\w+|\d+'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|\d+"
    r"|[A-Za-z_][\w$]*|<=|>=|==|!=|===|!==|&&|\|\||<<<|>>>|<<|>>|\+:|-:|\S"
)
OPEN = {"(": ")", "[": "]", "{": "}"}
STOP = {";", "begin", "end", "else", "endcase", "default", "fork", "join"}
KEYWORDS = {"begin", "end", "if", "else", "case", "casez", "casex", "endcase", "for", "default"}


def strip_comments(text):
    # keep newlines so that token offsets still give line numbers
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))

    text = re.sub(r"/\*.*?\*/", blank, text, flags=re.S)
    return re.sub(r"//[^\n]*", blank, text)


def tokenize(text):
    tokens = []
    line = 1
    last = 0
    for match in TOKEN.finditer(text):
        line += text.count("\n", last, match.start())
        last = match.start()
        tokens.append((match.group(0), line))
    return tokens


def block_end(tokens, start):
    """Index one past the statement that begins at start."""
    if tokens[start][0] == "begin":
        depth = 0
        for index in range(start, len(tokens)):
            word = tokens[index][0]
            if word == "begin":
                depth += 1
            elif word == "end":
                depth -= 1
                if depth == 0:
                    return index + 1
        raise ValueError("unbalanced begin at line %d" % tokens[start][1])
    if tokens[start][0] == "if":
        # single if statement, possibly with else
        index = skip_group(tokens, start + 1)
        index = block_end(tokens, index)
        if index < len(tokens) and tokens[index][0] == "else":
            index = block_end(tokens, index + 1)
        return index
    index = start
    while tokens[index][0] != ";":
        index += 1
    return index + 1


def skip_group(tokens, start):
    """Index one past the bracketed group that opens at start."""
    depth = 0
    for index in range(start, len(tokens)):
        word = tokens[index][0]
        if word in OPEN:
            depth += 1
        elif word in OPEN.values():
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced group at line %d" % tokens[start][1])


def lhs_names(tokens, op_index, floor):
    """Names assigned by the lvalue that ends just before op_index."""
    index = op_index - 1
    names = []
    depth = 0
    while index >= floor:
        word = tokens[index][0]
        if word in (")", "]", "}"):
            depth += 1
        elif word in ("(", "[", "{"):
            depth -= 1
            if depth < 0:
                break
        elif depth == 0 and (word in STOP or word == ":" or word == ")"):
            break
        if depth == 0 and re.fullmatch(r"[A-Za-z_][\w$]*", word) and word not in KEYWORDS:
            names.append(word)
        index -= 1
    # concatenation: names directly inside the braces, outside any index
    if not names:
        index = op_index - 1
        if tokens[index][0] == "}":
            start = index
            level = 0
            while start >= floor:
                word = tokens[start][0]
                if word in (")", "]", "}"):
                    level += 1
                elif word in ("(", "[", "{"):
                    level -= 1
                    if level == 0:
                        break
                elif level == 1 and re.fullmatch(r"[A-Za-z_][\w$]*", word):
                    names.append(word)
                start -= 1
    return list(reversed(names))


def assignments(tokens, start, stop):
    """(name, line) for each procedural assignment between start and stop."""
    found = []
    depth = 0
    index = start
    in_rhs = False
    while index < stop:
        word = tokens[index][0]
        if word in OPEN:
            depth += 1
        elif word in OPEN.values():
            depth -= 1
        elif word == ";" and depth == 0:
            in_rhs = False
        elif depth == 0 and not in_rhs and word in ("<=", "="):
            for name in lhs_names(tokens, index, start):
                found.append((name, tokens[index][1]))
            in_rhs = True
        index += 1
    return found


def scan(path):
    text = strip_comments(path.read_text())
    tokens = tokenize(text)
    module = None
    blocks = []
    index = 0
    while index < len(tokens):
        word, line = tokens[index]
        if word == "module":
            module = tokens[index + 1][0]
        if word == "always":
            sense_start = index + 2
            sense_end = skip_group(tokens, index + 2)
            sense = " ".join(t[0] for t in tokens[sense_start:sense_end])
            body_start = sense_end
            body_end = block_end(tokens, body_start)
            clocked = "posedge" in sense or "negedge" in sense
            reset = "negedge" in sense
            if clocked and not reset:
                clock = tokens[sense_start + 2][0]
                names = []
                for name, where in assignments(tokens, body_start, body_end):
                    if name not in [n for n, _ in names]:
                        names.append((name, where))
                blocks.append(
                    {
                        "file": str(path),
                        "module": module,
                        "line": line,
                        "clock": clock,
                        "registers": names,
                    }
                )
            index = body_end
            continue
        index += 1
    return blocks


def reset_gaps(path):
    """(line, names) of reset blocks that write a register their reset branch leaves alone."""
    tokens = tokenize(strip_comments(path.read_text()))
    gaps = []
    index = 0
    while index < len(tokens):
        if tokens[index][0] != "always":
            index += 1
            continue
        sense_end = skip_group(tokens, index + 2)
        sense = " ".join(t[0] for t in tokens[index + 2 : sense_end])
        body_end = block_end(tokens, sense_end)
        if "negedge" in sense:
            start = sense_end + 1 if tokens[sense_end][0] == "begin" else sense_end
            if tokens[start][0] != "if":
                gaps.append((tokens[index][1], ["(no reset branch)"]))
            else:
                branch = skip_group(tokens, start + 1)
                branch_end = block_end(tokens, branch)
                reset = {name for name, _ in assignments(tokens, branch, branch_end)}
                rest = {name for name, _ in assignments(tokens, branch_end, body_end)}
                if rest - reset:
                    gaps.append((tokens[index][1], sorted(rest - reset)))
        index = body_end
    return gaps


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", nargs="?", default="rtl")
    parser.add_argument("--blocks", action="store_true", help="one line per block")
    parser.add_argument("--reset-gaps", action="store_true", help="reset blocks with an unreset register")
    args = parser.parse_args()

    files = sorted(pathlib.Path(args.root).rglob("*.v"))
    if args.reset_gaps:
        found = 0
        for path in files:
            for line, names in reset_gaps(path):
                print("%s:%d %s" % (path, line, " ".join(names)))
                found += 1
        print("%d reset blocks with a gap" % found, file=sys.stderr)
        return 1 if found else 0
    blocks = []
    for path in files:
        blocks.extend(scan(path))

    registers = 0
    for block in blocks:
        if args.blocks:
            names = " ".join(n for n, _ in block["registers"])
            print("%s:%d %s %s" % (block["file"], block["line"], block["module"], names))
        else:
            for name, where in block["registers"]:
                print("%s:%d\t%s\t%s\t%d" % (block["file"], block["line"], block["module"], name, where))
        registers += len(block["registers"])
    print("%d blocks, %d registers" % (len(blocks), registers), file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
