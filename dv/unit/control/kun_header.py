# =============================================================================
# kun_header.py
# Reads the C register header into Python values
# =============================================================================

import re
from pathlib import Path

DEFINE = re.compile(r"^\s*#\s*define\s+([A-Z_][A-Z0-9_]*)(\(([a-z_, ]*)\))?\s*(.*?)\s*$")
TOKEN = re.compile(r"0[xX][0-9a-fA-F]+[uU]?|\d+[uU]?|[A-Za-z_]\w*|<<|>>|[-+*()|&~]")


class Header:
    """Object-like and one-level function-like macros of a register header."""

    def __init__(self, path):
        self.path = Path(path)
        self.objects = {}
        self.functions = {}
        for line in self.path.read_text().splitlines():
            match = DEFINE.match(line)
            if not match:
                continue
            name, _, params, body = match.groups()
            body = body.split("//")[0].strip()
            if params is not None:
                args = [arg.strip() for arg in params.split(",") if arg.strip()]
                self.functions[name] = (args, body)
            elif body:
                self.objects[name] = body

    def _eval(self, body, bindings):
        out = []
        position = 0
        for token in TOKEN.finditer(body):
            gap = body[position:token.start()]
            if gap.strip():
                raise ValueError(f"unexpected text {gap!r} in {body!r}")
            position = token.end()
            text = token.group(0)
            if re.fullmatch(r"0[xX][0-9a-fA-F]+[uU]?|\d+[uU]?", text):
                out.append(str(int(text.rstrip("uU"), 0)))
            elif text in bindings:
                out.append(f"({bindings[text]})")
            elif text in self.objects:
                out.append(f"({self.value(text)})")
            elif re.fullmatch(r"[A-Za-z_]\w*", text):
                raise KeyError(f"unknown name {text} in {body!r}")
            else:
                out.append(text)
        if body[position:].strip():
            raise ValueError(f"unexpected text in {body!r}")
        return eval(" ".join(out), {"__builtins__": {}}, {})  # noqa: S307

    def _expand_calls(self, body, bindings):
        # one level of function-like macro calls inside a body
        for name, (args, inner) in self.functions.items():
            pattern = re.compile(rf"\b{name}\s*\(([^()]*)\)")
            while pattern.search(body):
                call = pattern.search(body)
                value = self.call(name, *[self._eval(arg, bindings) for arg in
                                          call.group(1).split(",")])
                body = body[:call.start()] + str(value) + body[call.end():]
        return body

    def value(self, name):
        if name not in self.objects:
            raise KeyError(f"{name} is not defined in {self.path.name}")
        return self._eval(self._expand_calls(self.objects[name], {}), {})

    def call(self, name, *values):
        if name not in self.functions:
            raise KeyError(f"{name}() is not defined in {self.path.name}")
        args, body = self.functions[name]
        bindings = dict(zip(args, (str(v) for v in values)))
        return self._eval(self._expand_calls(body, bindings), bindings)

    def has(self, name):
        return name in self.objects


def register_offset(header, reg):
    """Offset of a table register as the header gives it."""
    match = re.fullmatch(r"DEV(\d)_(BASE_LO|BASE_HI|LIMIT_LO|LIMIT_HI)", reg.name)
    if match:
        return header.call(f"KUN_DEV_{match.group(2)}_OFFSET", int(match.group(1)))
    match = re.fullmatch(r"CNT_(STALL|BANK)(\d)", reg.name)
    if match:
        return header.call(f"KUN_CNT_{match.group(1)}_OFFSET", int(match.group(2)))
    return header.value(f"KUN_{reg.name}_OFFSET")
