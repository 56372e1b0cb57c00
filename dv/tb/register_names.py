# =============================================================================
# register_names.py
# House-style check of register names in always_ff blocks
# =============================================================================
"""Lists every non-blocking assignment whose target does not end in _q.

A target is the name in front of any select or field, so ``err_q.valid <=``
passes and ``close_valid_o <=`` does not. The scan follows begin and end, so
a block ends where its nesting returns to zero or at its single statement.
"""

import re
from pathlib import Path

ALWAYS_FF = re.compile(r"\balways_ff\b")
TARGET = re.compile(r"([A-Za-z_]\w*)\s*(?:\[[^=;]*\])?(?:\.[\w.]+)?\s*<=")


def misnamed_registers(paths):
    found = []
    for path in paths:
        inside = False
        depth = 0
        for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
            code = line.split("//")[0]
            if ALWAYS_FF.search(code):
                inside = True
                depth = 0
            if not inside:
                continue
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            for match in TARGET.finditer(code):
                if not match.group(1).endswith("_q"):
                    found.append(f"{Path(path).name}:{number} {match.group(1)}")
            if depth <= 0 and not ALWAYS_FF.search(code) and re.search(r"\bend\b|;", code):
                inside = False
    return found
