#!/usr/bin/env python3
# Mutant candidates of RTL files

import re
import sys

CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "count", "counter", "cnt",
    "pointer", "ptr", "index", "head", "tail", "depth", "credit", "credits",
    "avail", "used", "grant", "gnt", "enable", "en", "fire", "full", "empty",
}

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint",
    "longint", "signed", "unsigned", "var", "input", "output", "inout",
    "parameter", "localparam", "typedef", "genvar", "import", "export",
    "automatic", "static", "const", "enum", "struct", "union", "string",
    "real", "time", "type",
}

HEADER_WORDS = {"module", "package", "interface", "program", "function", "task"}
EXCLUDED_WORDS = {
    "assert", "assume", "cover", "restrict", "expect", "property", "sequence",
    "initial", "final",
}
LOOP_WORDS = {"for", "while", "repeat", "foreach", "forever"}
CASE_WORDS = {"case", "casez", "casex"}
STRUCTURE_WORDS = {
    "begin", "end", "else", "fork", "join", "join_any", "join_none",
    "generate", "endgenerate", "endcase", "endfunction", "endtask",
    "endmodule", "endpackage", "endinterface", "endprogram",
}
ALWAYS_WORDS = {"always", "always_ff", "always_comb", "always_latch"}

OPERATOR_TOKENS = sorted(
    [
        "<<<=", ">>>=", "===", "!==", "==?", "!=?", "<<<", ">>>", "<<=", ">>=",
        "|->", "|=>", "<->", "->>", "&&&", "==", "!=", "<=", ">=", "&&", "||",
        "<<", ">>", "->", "++", "--", "+=", "-=", "*=", "/=", "%=", "&=", "|=",
        "^=", "~&", "~|", "~^", "^~", "**", "+:", "-:", "::", "##", "'{",
    ],
    key=len,
    reverse=True,
)

TOKEN_RE = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<directive>`\w+)"
    r"|(?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+"
    r"|'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|'[01xXzZ]\b|\d[\d_]*(?:\.\d+)?)"
    r"|(?P<ident>[A-Za-z_$][\w$]*)"
    r"|(?P<op>" + "|".join(re.escape(t) for t in OPERATOR_TOKENS) + r"|.)"
)

ONE_RE = re.compile(r"^(?:1|\d*'[sS]?[bBoOdDhH]0*1)$")


class Token:
    def __init__(self, kind, text, line, column):
        self.kind = kind
        self.text = text
        self.line = line
        self.column = column


def blank_comments(text):
    """Replace comments and strings by spaces, keeping every column."""
    out = []
    i = 0
    length = len(text)
    while i < length:
        if text.startswith("//", i):
            end = text.find("\n", i)
            end = length if end < 0 else end
            out.append(" " * (end - i))
            i = end
        elif text.startswith("/*", i):
            end = text.find("*/", i + 2)
            end = length if end < 0 else end + 2
            out.append("".join(c if c == "\n" else " " for c in text[i:end]))
            i = end
        elif text[i] == '"':
            end = i + 1
            while end < length and text[end] != '"' and text[end] != "\n":
                end += 2 if text[end] == "\\" else 1
            end = min(end + 1, length)
            out.append(" " * (end - i))
            i = end
        else:
            out.append(text[i])
            i += 1
    return "".join(out)


def tokenize(code):
    tokens = []
    excluded = 0
    for number, line in enumerate(code.split("\n"), start=1):
        stripped = line.strip()

        # Leave out conditional code, which holds the assertions
        if stripped.startswith("`"):
            word = stripped.split()[0]
            if word in ("`ifdef", "`ifndef"):
                excluded += 1
            elif word == "`endif":
                excluded = max(excluded - 1, 0)
            continue
        if excluded:
            continue

        for match in TOKEN_RE.finditer(line):
            if match.lastgroup == "space":
                continue
            tokens.append(Token(match.lastgroup, match.group(), number, match.start()))
    return tokens


def one_bit_names(code):
    """Names declared as a single bit, ports included."""
    pattern = re.compile(
        r"\b(?:logic|wire|reg|bit)\s+(?:signed\s+|unsigned\s+)?([A-Za-z_]\w*)\s*[,;)=]"
    )
    return set(pattern.findall(code))


def is_control_name(names, one_bit):
    for name in names:
        if name in one_bit:
            return True
        if any(part in CONTROL_WORDS for part in name.lower().split("_")):
            return True
    return False


def matching_close(tokens, index):
    """Index of the bracket that closes the one at index."""
    pairs = {"(": ")", "[": "]", "{": "}", "'{": "}"}
    close = pairs[tokens[index].text]
    depth = 0
    for j in range(index, len(tokens)):
        text = tokens[j].text
        if text in pairs and pairs[text] == close:
            depth += 1
        elif text == close:
            depth -= 1
            if depth == 0:
                return j
    return len(tokens) - 1


def statement_end(tokens, index, stop=(";",)):
    """Index of the first stop token at bracket depth 0 from index."""
    depth = 0
    for j in range(index, len(tokens)):
        text = tokens[j].text
        if text in ("(", "[", "{", "'{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return j - 1
        elif depth == 0 and text in stop:
            return j
    return len(tokens) - 1


BOOLEAN_OPERATORS = {"&&", "||", "==", "!=", "===", "!==", "<", "<=", ">", ">="}


def is_boolean(tokens, start, end):
    """True when the expression from start to end yields a single truth value."""
    while start <= end:
        depth = 0
        top = []
        for j in range(start, end + 1):
            text = tokens[j].text
            if text in ("(", "[", "{", "'{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif depth == 0:
                top.append(text)
        if "?" in top:
            return False
        if any(text in BOOLEAN_OPERATORS for text in top):
            return True
        if tokens[start].text == "!":
            return True
        if tokens[start].text == "(" and matching_close(tokens, start) == end:
            start, end = start + 1, end - 1
            continue
        return False
    return False


def is_control_value(tokens, start, end):
    """True for a truth value, a single bit literal or a step by one."""
    if is_boolean(tokens, start, end):
        return True
    if start == end and tokens[start].text in ("1'b0", "1'b1"):
        return True
    depth = 0
    for j in range(start, end + 1):
        text = tokens[j].text
        if text in ("(", "[", "{", "'{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text in ("+", "-") and j > start:
            if is_operand_end(tokens[j - 1]) and is_one(tokens, j + 1):
                return True
    return False


def is_accumulation(tokens, start, end, names):
    """True when the expression adds to or takes from the name it drives."""
    depth = 0
    steps = False
    itself = False
    for j in range(start, end + 1):
        text = tokens[j].text
        if text in ("(", "[", "{", "'{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text in ("+", "-"):
            steps = True
        elif depth == 0 and text in names:
            itself = True
    return steps and itself


def is_operand_end(token):
    return token is not None and (
        token.kind in ("ident", "number") or token.text in (")", "]", "}")
    )


class Scanner:
    """Walks the tokens of one file and marks every token with its role."""

    def __init__(self, tokens):
        self.tokens = tokens
        # Per token: None when left out, else its kind and the names it drives
        self.role = [None] * len(tokens)

    def mark(self, start, end, role):
        for j in range(start, end + 1):
            self.role[j] = role

    def skip_label(self, index):
        if index + 1 < len(self.tokens) and self.tokens[index].text == ":":
            return index + 2
        return index

    def run(self):
        tokens = self.tokens
        stack = []
        function_names = []
        always_depth = []
        case_opens = set()
        i = 0
        while i < len(tokens):
            token = tokens[i]
            text = token.text
            procedural = bool(always_depth) or bool(function_names)
            in_case = bool(stack) and stack[-1] == "case"
            item_start = i > 0 and (tokens[i - 1].text in (";", "end", "endcase") or i - 1 in case_opens)

            # Block structure
            if text == "begin":
                stack.append("begin")
                i = self.skip_label(i + 1)
                continue
            if text == "end":
                if stack:
                    stack.pop()
                if always_depth and len(stack) == always_depth[-1]:
                    always_depth.pop()
                i = self.skip_label(i + 1)
                continue
            if text == "endcase":
                if stack:
                    stack.pop()
                i += 1
                continue
            if text in ("endfunction", "endtask"):
                if function_names:
                    function_names.pop()
                i = self.skip_label(i + 1)
                continue
            if text in STRUCTURE_WORDS or text in ("endmodule", "endpackage"):
                i = self.skip_label(i + 1)
                continue
            if text == ";":
                i += 1
                continue

            # Procedural blocks
            if text in ALWAYS_WORDS:
                j = i + 1
                if j < len(tokens) and tokens[j].text == "@":
                    j = matching_close(tokens, j + 1) + 1 if tokens[j + 1].text == "(" else j + 2

                # Leave out a block without begin, which the walk cannot follow
                if j < len(tokens) and tokens[j].text != "begin":
                    i = self.block_end(j) + 1
                    continue
                always_depth.append(len(stack))
                i = j
                continue

            # Headers of modules, packages, functions and tasks
            if text in HEADER_WORDS:
                end = self.header_end(i)
                if text in ("function", "task"):
                    names = [
                        tokens[k].text for k in range(i, end)
                        if tokens[k].kind == "ident" and not tokens[k].text.startswith("$")
                        and tokens[k + 1].text in ("(", ";")
                    ]
                    function_names.append(names[0] if names else text)
                i = end + 1
                continue

            # Assertions, initial blocks and system tasks
            if text in EXCLUDED_WORDS or (token.kind == "ident" and text.startswith("$")):
                if text == "property":
                    end = self.find_word(i, "endproperty")
                elif text == "sequence":
                    end = self.find_word(i, "endsequence")
                elif text in ("initial", "final"):
                    end = self.block_end(i + 1)
                else:
                    end = statement_end(tokens, i)
                i = end + 1
                continue

            # Declarations
            if text in DECLARATION_WORDS or text == "default" and not in_case:
                i = statement_end(tokens, i) + 1
                continue

            # Case items
            if in_case and procedural and item_start:
                end = statement_end(tokens, i, stop=(":", ";"))
                if tokens[end].text == ":":
                    self.mark(i, end, ("condition", []))
                    i = end + 1
                    continue

            # Conditions
            if text in ("unique", "unique0", "priority"):
                i += 1
                continue
            if text == "if" or text in CASE_WORDS:
                if i + 1 < len(tokens) and tokens[i + 1].text == "(":
                    close = matching_close(tokens, i + 1)
                    if procedural:
                        self.mark(i, close, ("condition", []))
                    if text in CASE_WORDS:
                        stack.append("case")
                        if close + 1 < len(tokens) and tokens[close + 1].text == "inside":
                            close += 1
                        case_opens.add(close)
                    i = close + 1
                    continue
            if text in LOOP_WORDS:
                if i + 1 < len(tokens) and tokens[i + 1].text == "(":
                    i = matching_close(tokens, i + 1) + 1
                else:
                    i += 1
                continue

            # Continuous assignments
            if text == "assign":
                end = statement_end(tokens, i)
                self.assignment(i + 1, end)
                i = end + 1
                continue

            # Function results
            if text == "return":
                end = statement_end(tokens, i)
                names = function_names[-1:] if function_names else []
                kind = "flag" if is_control_value(tokens, i + 1, end - 1) else "statement"
                self.mark(i + 1, end, (kind, names))
                i = end + 1
                continue

            # Statements that start with a name
            if token.kind == "ident" or text == "{":
                end = statement_end(tokens, i)
                shape = self.shape(i, end)
                if shape == "label":
                    i += 2
                elif shape == "instance":
                    self.instance(i, end)
                    i = end + 1
                elif shape == "declaration":
                    i = end + 1
                else:
                    self.assignment(i, end)
                    i = end + 1
                continue

            i += 1
        return self.role

    def header_end(self, index):
        """Index of the semicolon that ends a header, past its imports."""
        tokens = self.tokens
        j = index + 1
        while j < len(tokens):
            text = tokens[j].text
            if text == "import":
                j = statement_end(tokens, j) + 1
            elif text == "#" and j + 1 < len(tokens) and tokens[j + 1].text == "(":
                j = matching_close(tokens, j + 1) + 1
            elif text == "(":
                j = matching_close(tokens, j) + 1
            elif text == ";":
                return j
            else:
                j += 1
        return len(tokens) - 1

    def find_word(self, index, word):
        for j in range(index, len(self.tokens)):
            if self.tokens[j].text == word:
                return j
        return len(self.tokens) - 1

    def block_end(self, index):
        tokens = self.tokens
        if index < len(tokens) and tokens[index].text != "begin":
            return statement_end(tokens, index)
        depth = 0
        for j in range(index, len(tokens)):
            if tokens[j].text == "begin":
                depth += 1
            elif tokens[j].text == "end":
                depth -= 1
                if depth == 0:
                    return j
        return len(tokens) - 1

    def shape(self, start, end):
        """Tell a label, an instance, a declaration and an assignment apart."""
        tokens = self.tokens
        j = start
        if tokens[j].text == "{":
            return "assignment"
        if j + 1 <= end and tokens[j + 1].text == ":":
            return "label"
        j += 1
        while j <= end and tokens[j].text == "::":
            j += 2
        if j <= end and tokens[j].text == "#":
            return "instance"
        while j <= end and tokens[j].text == "[":
            j = matching_close(tokens, j) + 1
        if j <= end and tokens[j].kind == "ident":
            k = j + 1
            while k <= end and tokens[k].text == "[":
                k = matching_close(tokens, k) + 1
            if k <= end and tokens[k].text == "(":
                return "instance"
            return "declaration"
        return "assignment"

    def assignment(self, start, end):
        """Mark a statement by the names it drives."""
        tokens = self.tokens
        names = []
        depth = 0
        lvalue_depth = 1 if tokens[start].text == "{" else 0
        for j in range(start, end + 1):
            text = tokens[j].text
            if text in ("(", "[", "{", "'{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif depth <= lvalue_depth and tokens[j].kind == "ident" and not text.startswith("$"):
                if j + 1 <= end and tokens[j + 1].text == "(":
                    continue
                names.append(text)
            elif depth == 0 and text in ("=", "<=", "+=", "-=", "|=", "&=", "^=", "++", "--"):
                control = text in ("+=", "-=", "++", "--") or is_control_value(tokens, j + 1, end - 1)
                control = control or is_accumulation(tokens, j + 1, end - 1, names[:1])
                kind = "flag" if control else "statement"
                self.mark(start, end, (kind, names))
                self.role[j] = None
                return
        self.mark(start, end, ("statement", names))

    def instance(self, start, end):
        """Mark the port connections of an instance by their port names."""
        tokens = self.tokens
        j = start
        while j <= end:
            text = tokens[j].text
            if text == "#" and j + 1 <= end and tokens[j + 1].text == "(":
                j = matching_close(tokens, j + 1) + 1
                continue
            if text == "." and j + 2 <= end and tokens[j + 2].text == "(":
                close = matching_close(tokens, j + 2)
                kind = "flag" if is_control_value(tokens, j + 3, close - 1) else "statement"
                self.mark(j + 3, close - 1, (kind, [tokens[j + 1].text]))
                j = close + 1
                continue
            j += 1


def range_brackets(tokens):
    """Open brackets that hold a part select, as indices."""
    ranges = set()
    open_brackets = []
    for j, token in enumerate(tokens):
        if token.text in ("(", "[", "{", "'{"):
            open_brackets.append(j)
        elif token.text in (")", "]", "}"):
            if open_brackets:
                open_brackets.pop()
        elif token.text in (":", "+:", "-:") and open_brackets:
            opener = open_brackets[-1]
            if tokens[opener].text == "[":
                ranges.add(opener)
    return ranges


def enclosing_bracket(tokens):
    """For each token, the index of the innermost open bracket around it."""
    enclosing = []
    open_brackets = []
    for j, token in enumerate(tokens):
        enclosing.append(open_brackets[-1] if open_brackets else None)
        if token.text in ("(", "[", "{", "'{"):
            open_brackets.append(j)
        elif token.text in (")", "]", "}"):
            if open_brackets:
                open_brackets.pop()
    return enclosing


def is_one(tokens, j):
    """True when the tokens from j spell a literal one, plain, sized or cast."""
    if j >= len(tokens):
        return False
    if tokens[j].kind == "number" and ONE_RE.match(tokens[j].text.replace(" ", "")):
        return not (j + 1 < len(tokens) and tokens[j + 1].text == "'")
    if (
        j + 4 < len(tokens)
        and tokens[j].kind in ("ident", "number")
        and tokens[j + 1].text == "'"
        and tokens[j + 2].text == "("
        and tokens[j + 3].text == "1"
        and tokens[j + 4].text == ")"
    ):
        return True
    return False


def cast_widths(tokens):
    """Indices of the tokens inside the width of a cast, as in (W + 1)'(x)."""
    inside = set()
    for j, token in enumerate(tokens):
        if token.text == "(":
            close = matching_close(tokens, j)
            if close + 1 < len(tokens) and tokens[close + 1].text == "'":
                inside.update(range(j, close + 1))
    return inside


def occurrences(tokens, role, operators):
    """Yield (token index, operator name, replacement) for every place."""
    ranges = range_brackets(tokens)
    enclosing = enclosing_bracket(tokens)
    widths = cast_widths(tokens)
    for j, token in enumerate(tokens):
        if role[j] is None or j in widths:
            continue
        text = token.text
        before = tokens[j - 1] if j > 0 else None
        after = tokens[j + 1] if j + 1 < len(tokens) else None
        binary = is_operand_end(before)

        for name, (source, target) in operators.items():
            if name in ("eq", "ne", "and", "or", "lt", "le", "gt", "ge"):
                if text == source:
                    yield j, name, target
            elif name in ("plus-one", "minus-one"):
                sign = source.split()[0]
                constant = before is not None and (
                    before.kind == "number" or before.text.isupper()
                )
                if text == sign and binary and not constant and is_one(tokens, j + 1):
                    if enclosing[j] not in ranges:
                        yield j, name, target.split()[0]
            elif name in ("true", "false"):
                if token.kind == "number" and text == source:
                    yield j, name, target
            elif name == "drop-not":
                if text == "!" and not (after is not None and after.text == "rst_n"):
                    yield j, name, ""
            elif name == "drop-invert":
                if text == "~" and not (after is not None and after.text == "rst_n"):
                    yield j, name, ""
            elif name in ("bitand", "bitor"):
                if text == source:
                    yield j, name, target


def read_operators(path):
    known = {
        "eq", "ne", "and", "or", "lt", "le", "gt", "ge", "plus-one",
        "minus-one", "true", "false", "drop-not", "drop-invert", "bitand", "bitor",
    }
    operators = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            fields = [f for f in fields if f != ""]
            if len(fields) not in (2, 3) or fields[0] not in known:
                sys.exit(f"error: {path}: unknown operator line: {line.rstrip()}")
            target = fields[2] if len(fields) == 3 else ""
            operators[fields[0]] = (fields[1], "" if target == "(dropped)" else target)
    return operators


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: candidates.py OPERATORS FILE...")
    operators = read_operators(sys.argv[1])
    for path in sys.argv[2:]:
        with open(path) as handle:
            text = handle.read()
        lines = text.split("\n")
        code = blank_comments(text)
        tokens = tokenize(code)
        role = Scanner(tokens).run()
        one_bit = one_bit_names(code)

        # Apply each operator at its own place in the original line
        for j, name, replacement in occurrences(tokens, role, operators):
            token = tokens[j]
            old = lines[token.line - 1]
            if "\t" in old:
                continue
            kind, names = role[j]
            control = kind in ("condition", "flag") or is_control_name(names, one_bit)
            new = old[: token.column] + replacement + old[token.column + len(token.text):]
            print(
                "\t".join(
                    [path, str(token.line), "control" if control else "data", name, old, new]
                )
            )


if __name__ == "__main__":
    main()
