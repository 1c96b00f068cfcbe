#!/usr/bin/env python3
import re
import sys

DECLARATION = re.compile(
    r"(input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|parameter|"
    r"localparam|typedef|genvar|module|endmodule|import|package|endpackage|function|"
    r"endfunction|task|endtask|struct|enum|union|automatic|signed|unsigned)\b")
TYPED_NAME = re.compile(r"\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,]?$")
ELABORATION_CHECK = re.compile(r"\$(error|fatal|warning|info)\b")

OPERATORS = [
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"(?<!<)<(?![<=])", "<="),
    (r"(?<![>=-])>(?![>=])", ">="),
    (r"(?<!\+)\+(?![+:=])", "-"),
    (r"(?<!-)-(?![-:=>])", "+"),
    (r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    (r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]


# comments and strings are blanked so that columns stay in place
def mask(lines):
    masked = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        while i < len(line):
            if in_block:
                if line.startswith("*/", i):
                    in_block = False
                    out.append("  ")
                    i += 2
                else:
                    out.append(" ")
                    i += 1
            elif line.startswith("/*", i):
                in_block = True
                out.append("  ")
                i += 2
            elif line.startswith("//", i):
                out.append(" " * (len(line) - i))
                break
            elif line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) - 1 if end < 0 else end
                out.append(" " * (end - i + 1))
                i = end + 1
            else:
                out.append(line[i])
                i += 1
        masked.append("".join(out))
    return masked


# brackets holding a colon are ranges, whose bounds are left alone
def range_spans(code):
    spans = []
    stack = []
    for column, char in enumerate(code):
        if char == "[":
            stack.append(column)
        elif char == "]" and stack:
            start = stack.pop()
            if ":" in code[start:column]:
                spans.append((start, column))
    return spans


def sites(code):
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            start, end = match.span()
            if match.group() in ("+", "-"):
                before = code[:start].rstrip()
                if not before or not re.match(r"[\w)\]]", before[-1]):
                    continue
                if any(low < start < high for low, high in range_spans(code)):
                    continue
            yield start, end, replacement


def candidates(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    masked = mask(lines)
    found = {}
    conditions = []
    previous = None
    for number, (line, code) in enumerate(zip(lines, masked), start=1):
        text = code.strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditions.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind == "endif" and conditions:
                conditions.pop()
            continue
        if not text or any(conditions) or text.startswith("`"):
            continue

        # an elaboration check fails the build, not the test
        if ELABORATION_CHECK.search(text):
            found.pop(previous, None)
            continue

        previous = number
        if DECLARATION.match(text) or TYPED_NAME.match(text):
            continue
        for start, end, replacement in sites(code):
            mutated = line[:start] + replacement + line[end:]
            found.setdefault(number, []).append((line.strip(), mutated.strip()))
    return found


def apply(path, number, old, new):
    with open(path) as handle:
        lines = handle.read().split("\n")

    # a line that moved keeps its row as long as its text is unique in the file
    if number > len(lines) or lines[number - 1].strip() != old:
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return None
        number = matches[0]

    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number


def main():
    if sys.argv[1] == "sites":
        for path in sys.argv[2:]:
            for number, mutations in candidates(path).items():
                for old, new in mutations:
                    print(f"{path}\t{number}\t{old}\t{new}")
    elif sys.argv[1] == "apply":
        number = apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5])
        if number is None:
            sys.exit(1)
        print(number)


if __name__ == "__main__":
    main()
